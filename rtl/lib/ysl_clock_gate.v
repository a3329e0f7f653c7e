// Latch-and-AND clock gate.
module ysl_clock_gate #(
    parameter FLOPS = 1  // flops behind the gate, read by the power testbench
) (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

`ifdef YSL_SYNTH_CELLS
  sg13g2_lgcp_1 u_cell (
      .CLK (clk),
      .GATE(en | test_en),
      .GCLK(gclk)
  );
`else
  reg enable_latch;

  // Transparent while clk is low
  always @(clk or en or test_en) begin
    if (!clk) begin
      enable_latch = en | test_en;
    end
  end

  assign gclk = clk & enable_latch;
`endif

endmodule
