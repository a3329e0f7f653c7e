// Latch-and-AND model of the clock gate cell, whose liberty function Yosys cannot read.
module sg13g2_lgcp_1 (
    output wire GCLK,
    input  wire CLK,
    input  wire GATE
);

  reg enable_latch;

  // The latch is open while CLK is low, as in the cell's statetable.
  always @(CLK or GATE) if (!CLK) enable_latch = GATE;

  assign GCLK = CLK & enable_latch;

endmodule
