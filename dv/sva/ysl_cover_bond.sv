// Cover points of lane-set changes in ysl_bond_ctrl, bound from bind_cover.sv.
`include "ysl_defs.vh"
module ysl_cover_bond (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        link_up,
    input logic [                 2:0] op,
    input logic [                 2:0] op_next,
    input logic                        mark_taken,
    input logic                        fail_switch,
    input logic [`YSL_LANE_MASK_W-1:0] tx_set,
    input logic [`YSL_LANE_MASK_W-1:0] target,
    input logic [  `YSL_NUM_LANES-1:0] lane_active,
    input logic                        lctl_rx_valid,
    input logic [                 3:0] lctl_rx_type
);

  // Operation codes of ysl_bond_ctrl
  localparam logic [2:0] OP_IDLE = 3'd0;
  localparam logic [2:0] OP_SETTLE = 3'd1;
  localparam logic [2:0] OP_DOWN = 3'd2;
  localparam logic [2:0] OP_LOST = 3'd3;
  localparam logic [2:0] OP_BOUND = 3'd4;
  localparam logic [2:0] OP_MARK = 3'd5;

  function automatic logic [2:0] set_size(input logic [`YSL_LANE_MASK_W-1:0] set);
    return 3'(set[0]) + 3'(set[1]) + 3'(set[2]) + 3'(set[3]);
  endfunction

  logic rst_prev = 1'b0;
  logic live;
  assign live = rst_n && rst_prev;

  // CAUSE OF THE SWITCH
  // Kept from the cycle the operation heads for its frame boundary, so the switch can be told
  // apart as planned, failover, wake of the last lane or a follow of the far end's LFAIL.
  logic in_switch;
  logic heading;
  logic from_lost;
  logic follow;
  logic [`YSL_NUM_LANES-1:0] active_prev;

  assign in_switch = (op == OP_BOUND) || (op == OP_MARK);
  assign heading = ((op_next == OP_BOUND) || (op_next == OP_MARK)) && !in_switch;

  always_ff @(negedge clk) begin
    rst_prev    <= rst_n;
    active_prev <= lane_active;
    if (heading) begin
      from_lost <= (op == OP_LOST);
      follow    <= lctl_rx_valid && (lctl_rx_type == `YSL_SCW_LFAIL) && !fail_switch;
    end
  end

  logic change;
  logic planned;
  logic failover;
  logic wake;
  logic [2:0] old_size;
  logic [2:0] new_size;

  assign change   = live && link_up && mark_taken && (target != tx_set);
  assign wake     = change && from_lost;
  assign failover = change && !from_lost && fail_switch;
  assign planned  = change && !from_lost && !fail_switch && !follow;
  assign old_size = set_size(tx_set);
  assign new_size = set_size(target);

  // PLANNED CHANGES
  cov_set_up_1_to_2 :
  cover property (@(negedge clk) planned && (old_size == 3'd1) && (new_size == 3'd2));
  cov_set_up_2_to_4 :
  cover property (@(negedge clk) planned && (old_size == 3'd2) && (new_size == 3'd4));
  cov_set_down_2_to_1 :
  cover property (@(negedge clk) planned && (old_size == 3'd2) && (new_size == 3'd1));
  cov_set_down_4_to_2 :
  cover property (@(negedge clk) planned && (old_size == 3'd4) && (new_size == 3'd2));

  // FAILOVER AND WAKE
  cov_set_failover_2_to_1 :
  cover property (@(negedge clk) failover && (old_size == 3'd2) && (new_size == 3'd1));
  cov_set_failover_4_to_2 :
  cover property (@(negedge clk) failover && (old_size == 3'd4) && (new_size == 3'd2));
  cov_set_follow_lfail :
  cover property (@(negedge clk) change && !from_lost && !fail_switch && follow);
  cov_set_wake_last_lane :
  cover property (@(negedge clk) wake && (old_size == 3'd1) && (new_size == 3'd1));

  // LANE LOST DURING A CHANGE
  // A lane of the old or the new set leaves ACTIVE while a planned change is under way.
  logic lost_now;
  assign lost_now = live && link_up && (((tx_set | target) & active_prev & ~lane_active) != '0);

  cov_cc3_loss_while_waking :
  cover property (@(negedge clk) lost_now && (op == OP_SETTLE));
  cov_cc3_loss_while_asking_down :
  cover property (@(negedge clk) lost_now && (op == OP_DOWN));
  cov_cc3_loss_at_planned_switch :
  cover property (@(negedge clk) lost_now && in_switch && !fail_switch);

endmodule
