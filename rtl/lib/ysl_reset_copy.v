// Registered copies of a reset or link-reset level, one per flop group.
module ysl_reset_copy #(
    parameter COPIES = 1
) (
    input  wire              clk,
    input  wire              d,
    output wire [COPIES-1:0] q
);

  // The copies are plain flops without a reset of their own: each follows its
  // input one cycle later, so every copy of one instance agrees in every cycle.
  // The keep attribute stops synthesis from merging the identical copies.
  (* keep *) reg [COPIES-1:0] copy_reg;

  always @(posedge clk) begin
    copy_reg <= {COPIES{d}};
  end

  assign q = copy_reg;

endmodule
