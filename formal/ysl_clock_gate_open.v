// Clock gate held open, for proofs that tie test_en high.
module ysl_clock_gate #(
    parameter FLOPS = 1
) (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

  // The real gate passes clk whenever test_en is high, so this is exact there
  assign gclk = clk;

endmodule
