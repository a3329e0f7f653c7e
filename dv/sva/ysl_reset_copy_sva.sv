// Every reset copy follows one reset or link-reset source of ysl_top one cycle later.
`include "ysl_defs.vh"
module ysl_reset_copy_sva #(
    parameter int COPIES = 1
) (
    input logic              clk,
    input logic              d,
    input logic [COPIES-1:0] q
);

  localparam int SOURCES = 3 + `YSL_NUM_LANES;

  // The source of a copy is found by elimination: a source drops out in the first cycle in
  // which it differs from d, and at least one must be left. With each copy one cycle behind
  // its source, all copies of one domain then agree in every cycle.
  logic [SOURCES-1:0] source;
  logic [SOURCES-1:0] match_reg = '1;
  logic               started_reg = 1'b0;

  assign source = {
    ysl_top.link_reset, ysl_top.tx_lane_rst_n_reg, ysl_top.rx_lane_rst_n_reg, ysl_top.rst_n_reg
  };

  always @(posedge clk) begin
    match_reg   <= match_reg & ~(source ^{SOURCES{d}});
    started_reg <= 1'b1;
  end

  one_source :
  assert property (@(posedge clk) match_reg != '0)
  else $error("reset: %m copies a signal that is not one reset or link-reset source of ysl_top");

  copies_agree :
  assert property (@(posedge clk) started_reg |-> q == {COPIES{q[0]}})
  else $error("reset: copies of %m disagree (%b)", q);

  copy_follows_source :
  assert property (@(posedge clk) started_reg |-> q[0] == $past(d))
  else $error("reset: %m is not its source one cycle later");

endmodule
