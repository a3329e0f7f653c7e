// Registered copies of a reset or link-reset level, one per flop group.
module ysl_reset_copy #(
    parameter COPIES = 1
) (
    input  wire              clk,
    input  wire              d,
    output wire [COPIES-1:0] q
);

  // Each copy is a plain flop without a reset of its own, so every copy of
  // one instance follows its input one cycle later and all agree in every
  // cycle. Synthesis merges identical flops, including the bits of one vector,
  // so each copy is a separate register that carries the keep attribute.
  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      (* keep *) reg copy_reg;

      (* keep *)
      always @(posedge clk) begin
        copy_reg <= d;
      end

      assign q[copy] = copy_reg;
    end
  endgenerate

endmodule
