// Cover points of the link-reset causes in ysl_mgmt_link, bound from bind_cover.sv.
module ysl_cover_mgmt (
    input logic clk,
    input logic rst_n,
    input logic link_reset,
    input logic soft_reset,
    input logic nack_over,
    input logic replay_over,
    input logic flow_over,
    input logic link_lost,
    input logic fresh_over,
    input logic esc_enable,
    input logic flow_error
);

  logic rst_prev = 1'b0;

  always_ff @(negedge clk) begin
    rst_prev <= rst_n;
  end

  // A cause starts a link reset only while none is under way.
  logic start;
  assign start = rst_n && rst_prev && !link_reset;

  // CAUSES
  cov_reset_cause_software :
  cover property (@(negedge clk) start && soft_reset);
  cov_reset_cause_nack_limit :
  cover property (@(negedge clk) start && nack_over);
  cov_reset_cause_no_progress :
  cover property (@(negedge clk) start && replay_over);
  cov_reset_cause_flow_error :
  cover property (@(negedge clk) start && flow_over);
  cov_reset_cause_wake_timeout :
  cover property (@(negedge clk) start && link_lost);
  cov_reset_cause_fresh_init :
  cover property (@(negedge clk) start && fresh_over);

  // ESCALATION OFF
  cov_reset_flow_error_escalation_off :
  cover property (@(negedge clk) start && flow_error && !esc_enable);

endmodule
