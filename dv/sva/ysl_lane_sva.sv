// Checker for ysl_lane, bound from bind_lane.sv.
`include "ysl_defs.vh"
module ysl_lane_sva (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       tx_lane_clk,
    input logic                       tx_lane_rst_n,
    input logic                       link_reset,
    input logic                       enable,
    input logic [      `YSL_LS_W-1:0] state,
    input logic                       tx_valid,
    input logic [                2:0] tx_num,
    input logic [                3:0] tx_level,
    input logic [                2:0] rx_avail,
    input logic [    `YSL_BEAT_W-1:0] rx_data,
    input logic [  `YSL_BEAT_K_W-1:0] rx_k,
    input logic [                2:0] rx_pop,
    input logic [     `YSL_PHY_W-1:0] phy_tx_data,
    input logic [   `YSL_PHY_K_W-1:0] phy_tx_k,
    input logic                       phy_powerdown,
    input logic [`YSL_EVT_LANE_W-1:0] evt
);

  logic [3:0] lane_word;
  logic       tx_reset_seen = 1'b0;  // an earlier TX clock edge was in reset

  always_ff @(posedge tx_lane_clk) tx_reset_seen <= !tx_lane_rst_n;

  // head left after the last pop
  logic                     rx_active_prev = 1'b0;
  logic [              2:0] rx_kept_prev = 3'd0;
  logic [  `YSL_BEAT_W-1:0] rx_data_prev;
  logic [`YSL_BEAT_K_W-1:0] rx_k_prev;
  logic [              3:0] rx_word_kept;

  always_ff @(posedge clk) begin
    rx_active_prev <= rst_n && state == `YSL_LS_ACTIVE;
    rx_kept_prev   <= (rx_pop <= rx_avail) ? rx_avail - rx_pop : 3'd0;
    rx_data_prev   <= rx_data >> (32 * rx_pop);
    rx_k_prev      <= rx_k >> (4 * rx_pop);
  end

  always_comb begin
    for (int word = 0; word < 4; word++) begin
      rx_word_kept[word] = (rx_data[word*32+:32] == rx_data_prev[word*32+:32]) &&
          (rx_k[word*4+:4] == rx_k_prev[word*4+:4]);
    end
  end

  always_comb begin
    for (int word = 0; word < 4; word++) begin
      lane_word[word] = (word < rx_avail) && (rx_k[word*4+:4] == `YSL_K_CTRL) &&
          (rx_data[word*32+:8] == `YSL_KS_LANE);
    end
  end

  // CORE SIDE, TX
  tx_num_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid |-> tx_num inside {3'd1, 3'd2, 3'd4});

  tx_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && state == `YSL_LS_ACTIVE |-> {1'b0, tx_level, 1'b0} + 6'(tx_num) <= 6'd26);

  tx_level_counts_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && state == `YSL_LS_ACTIVE && tx_level <= 4'd11 |=> 5'(tx_level) * 2 >= 5'($past(
      tx_num
  )));

  // CORE SIDE, RX
  rx_avail_range :
  assert property (@(posedge clk) rx_avail <= 3'd4);

  rx_pop_within_avail :
  assert property (@(posedge clk) disable iff (!rst_n) rx_pop <= rx_avail);

  rx_only_when_active :
  assert property (@(posedge clk) state != `YSL_LS_ACTIVE |-> rx_avail == 3'd0);

  rx_head_keeps_unpopped :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_active_prev && state == `YSL_LS_ACTIVE |-> rx_avail >= rx_kept_prev);

  rx_head_moves_by_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_active_prev && state == `YSL_LS_ACTIVE |->
      (rx_word_kept | ~(4'b1111 >> (3'd4 - rx_kept_prev))) == 4'b1111);

  rx_no_lane_words :
  assert property (@(posedge clk) disable iff (!rst_n) lane_word == 4'd0);

  rx_nothing_in_reset :
  assert property (@(posedge clk) !rst_n |-> rx_avail == 3'd0);

  // PHY
  tx_zero_in_reset :
  assert property (@(posedge tx_lane_clk) !tx_lane_rst_n && tx_reset_seen |->
      phy_tx_data == '0 && phy_tx_k == '0);

  powerdown_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(enable) |-> phy_powerdown);

  powerdown_in_standby :
  assert property (@(posedge clk) disable iff (!rst_n) state == `YSL_LS_STANDBY |-> phy_powerdown);

  // STATE MACHINE
  active_from_init3 :
  assert property (@(posedge clk) disable iff (!rst_n) state == `YSL_LS_ACTIVE && $past(
      state
  ) != `YSL_LS_ACTIVE |-> $past(
      state
  ) == `YSL_LS_INIT3);

  standby_from_active :
  assert property (@(posedge clk) disable iff (!rst_n) state == `YSL_LS_STANDBY && $past(
      state
  ) != `YSL_LS_STANDBY |-> $past(
      state
  ) == `YSL_LS_ACTIVE);

  off_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(enable) |-> state == `YSL_LS_OFF);

  link_reset_leaves_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_reset && enable |=> state != `YSL_LS_ACTIVE);

  down_event_leaves_active :
  assert property (@(posedge clk) disable iff (!rst_n) evt[`YSL_EV_LN_DOWN] |-> $past(
      state
  ) == `YSL_LS_ACTIVE && state != `YSL_LS_ACTIVE);

endmodule
