// Multi-flop synchronizer for levels and Gray-coded values.
module ysl_sync #(
    parameter             WIDTH       = 1,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}},
    parameter             STAGES      = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  // The first stage is named meta_reg so that constraints can find it.
  reg [WIDTH-1:0] meta_reg;
  reg [WIDTH-1:0] stage_reg[0:STAGES-2];

  integer index;

  always @(posedge clk) begin
    if (!rst_n) begin
      meta_reg <= RESET_VALUE;
      for (index = 0; index < STAGES - 1; index = index + 1) begin
        stage_reg[index] <= RESET_VALUE;
      end
    end else begin
      meta_reg     <= d;
      stage_reg[0] <= meta_reg;
      for (index = 1; index < STAGES - 1; index = index + 1) begin
        stage_reg[index] <= stage_reg[index-1];
      end
    end
  end

  assign q = stage_reg[STAGES-2];

endmodule
