// Cover points of the QoS decision in ysl_qos, bound from bind_cover.sv.
`include "ysl_defs.vh"
module ysl_cover_qos (
    input logic                      clk,
    input logic                      rst_n,
    input logic [               5:0] clear,
    input logic [   `YSL_NUM_CH-1:0] tx_ready,
    input logic [   `YSL_NUM_CH-1:0] allowed_next,
    input logic [   `YSL_NUM_CH-1:0] eligible,
    input logic [ `YSL_NUM_CH*4-1:0] prio,
    input logic [`YSL_NUM_CH*18-1:0] credit,
    input logic [              15:0] limit,
    input logic                      grant_next,
    input logic [               2:0] winner,
    input logic                      grant_take
);

  localparam int NUM_CH = `YSL_NUM_CH;
  localparam int CREDIT_W = 18;

  // Keys of the precedence rule, in order
  localparam logic [2:0] KEY_ALONE = 3'd0;
  localparam logic [2:0] KEY_SIGN = 3'd1;
  localparam logic [2:0] KEY_PRIORITY = 3'd2;
  localparam logic [2:0] KEY_CREDIT = 3'd3;
  localparam logic [2:0] KEY_ROUND_ROBIN = 3'd4;

  logic rst_prev = 1'b0;
  logic live;
  assign live = rst_n && rst_prev && !(|clear);

  // INPUTS OF THE DECISION
  // The winner of cycle t is chosen from the eligible set and the credits of cycle t-1.
  logic [NUM_CH-1:0] eligible_seen;
  logic [NUM_CH*4-1:0] prio_seen;
  logic [NUM_CH*CREDIT_W-1:0] credit_seen;

  // DECIDING KEY
  // For each rival the first key that tells it from the winner, and over all rivals the
  // deepest of those.
  logic [2:0] key;
  logic [2:0] rival_key;
  logic [CREDIT_W-1:0] own_credit;
  logic [CREDIT_W-1:0] rival_credit;

  always_comb begin
    key = KEY_ALONE;
    own_credit = credit_seen[winner*CREDIT_W+:CREDIT_W];
    for (int chan = 0; chan < NUM_CH; chan++) begin
      rival_credit = credit_seen[chan*CREDIT_W+:CREDIT_W];
      if (rival_credit[CREDIT_W-1] != own_credit[CREDIT_W-1]) rival_key = KEY_SIGN;
      else if (prio_seen[chan*4+:4] != prio_seen[winner*4+:4]) rival_key = KEY_PRIORITY;
      else if (rival_credit != own_credit) rival_key = KEY_CREDIT;
      else rival_key = KEY_ROUND_ROBIN;
      if (eligible_seen[chan] && (chan[2:0] != winner) && (rival_key > key)) key = rival_key;
    end
  end

  // The key of a grant is kept until the take that uses it, two cycles later.
  logic [2:0] key_granted;
  logic [2:0] key_taken;

  always_ff @(negedge clk) begin
    rst_prev      <= rst_n;
    eligible_seen <= eligible;
    prio_seen     <= prio;
    credit_seen   <= credit;
    key_granted   <= key;
    key_taken     <= key_granted;
  end

  cov_qos_key_alone :
  cover property (@(negedge clk) live && grant_take && (key_taken == KEY_ALONE));
  cov_qos_key_sign :
  cover property (@(negedge clk) live && grant_take && (key_taken == KEY_SIGN));
  cov_qos_key_priority :
  cover property (@(negedge clk) live && grant_take && (key_taken == KEY_PRIORITY));
  cov_qos_key_credit :
  cover property (@(negedge clk) live && grant_take && (key_taken == KEY_CREDIT));
  cov_qos_key_round_robin :
  cover property (@(negedge clk) live && grant_take && (key_taken == KEY_ROUND_ROBIN));

  // SATURATED CREDIT, TOP PRIORITY BARRED
  // A ready channel of the highest priority among the ready ones holds the full credit limit
  // while the schedule bars it, and another channel is granted.
  logic [NUM_CH-1:0] barred_top;

  always_comb begin
    for (int chan = 0; chan < NUM_CH; chan++) begin
      barred_top[chan] = tx_ready[chan] && !allowed_next[chan] &&
          (credit[chan*CREDIT_W+:CREDIT_W] == {2'b00, limit});
      for (int other = 0; other < NUM_CH; other++) begin
        if (tx_ready[other] && (prio[other*4+:4] > prio[chan*4+:4])) barred_top[chan] = 1'b0;
      end
    end
  end

  cov_cc5_saturated_top_barred :
  cover property (@(negedge clk) live && grant_next && (|barred_top));

endmodule
