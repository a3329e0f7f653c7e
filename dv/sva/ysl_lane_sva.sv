// Checker for ysl_lane, bound from bind_lane.sv.
`include "ysl_defs.vh"
module ysl_lane_sva (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       tx_lane_clk,
    input logic                       tx_lane_rst_n,
    input logic                       rx_lane_clk,
    input logic                       rx_lane_rst_n,
    input logic                       link_reset_input,
    input logic                       link_reset,
    input logic [               12:0] core_reset_copy,
    input logic [                5:0] tx_reset_copy,
    input logic [                7:0] rx_reset_copy,
    input logic [                7:0] cfg_err_threshold,
    input logic [                7:0] err_threshold_reg,
    input logic                       tx_gen,
    input logic                       rx_fresh_new,
    input logic                       rx_own_fresh,
    input logic                       enable,
    input logic                       standby_req,
    input logic                       standby_allow,
    input logic                       standby_committed,
    input logic                       standby_seen,
    input logic                       lane_healthy,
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
  logic       core_started = 1'b0;  // the copies have been loaded once
  logic       tx_started = 1'b0;
  logic       rx_started = 1'b0;

  always_ff @(posedge tx_lane_clk) tx_reset_seen <= !tx_lane_rst_n;
  always_ff @(posedge clk) core_started <= 1'b1;

  // Flops start from random values, so state checks wait for the first reset
  // that the copies have taken
  logic core_reset_done = 1'b0;

  always_ff @(posedge clk) if (core_started && !core_reset_copy[0]) core_reset_done <= 1'b1;
  always_ff @(posedge tx_lane_clk) tx_started <= 1'b1;
  always_ff @(posedge rx_lane_clk) rx_started <= 1'b1;

  // RESET COPIES
  // Every copy equals its reset one cycle earlier. The cycle in which the
  // reset has just changed is left out, because a testbench that drives the
  // reset in the clock edge races the copy flops.
  core_copies_agree :
  assert property (@(posedge clk) core_started |-> core_reset_copy == {13{core_reset_copy[0]}});

  core_copies_follow_reset :
  assert property (@(posedge clk) core_started && rst_n == $past(
      rst_n
  ) |-> core_reset_copy[0] == $past(
      rst_n
  ));

  tx_copies_agree :
  assert property (@(posedge tx_lane_clk) tx_started |-> tx_reset_copy == {6{tx_reset_copy[0]}});

  tx_copies_follow_reset :
  assert property (@(posedge tx_lane_clk) tx_started && tx_lane_rst_n == $past(
      tx_lane_rst_n
  ) |-> tx_reset_copy[0] == $past(
      tx_lane_rst_n
  ));

  rx_copies_agree :
  assert property (@(posedge rx_lane_clk) rx_started |-> rx_reset_copy == {8{rx_reset_copy[0]}});

  rx_copies_follow_reset :
  assert property (@(posedge rx_lane_clk) rx_started && rx_lane_rst_n == $past(
      rx_lane_rst_n
  ) |-> rx_reset_copy[0] == $past(
      rx_lane_rst_n
  ));

  link_reset_copy_follows :
  assert property (@(posedge clk) core_started && link_reset_input == $past(
      link_reset_input
  ) |-> link_reset == $past(
      link_reset_input
  ));

  threshold_registered :
  assert property (@(posedge clk) core_started && cfg_err_threshold == $past(
      cfg_err_threshold
  ) |-> err_threshold_reg == $past(
      cfg_err_threshold
  ));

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

  // LINK RESET GENERATION
  // The generation toggles once at the start of every link reset, and a
  // lane reports a fresh INIT word as new only while this end holds link
  // state.
  logic tx_gen_prev = 1'b0;
  logic link_reset_prev = 1'b0;
  logic rx_own_fresh_prev = 1'b0;
  logic gen_changed;
  logic link_reset_rose;

  always_ff @(posedge clk) begin
    tx_gen_prev     <= tx_gen;
    link_reset_prev <= link_reset;
  end

  always_ff @(posedge rx_lane_clk) rx_own_fresh_prev <= rx_own_fresh;

  assign gen_changed     = tx_gen != tx_gen_prev;
  assign link_reset_rose = link_reset && !link_reset_prev;

  gen_toggles_at_link_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !core_reset_done) gen_changed |-> $past(
      link_reset_rose
  ));

  gen_follows_link_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !core_reset_done)
      link_reset_rose |=> gen_changed);

  new_fresh_only_when_up :
  assert property (@(posedge rx_lane_clk) disable iff (!rx_lane_rst_n || !rx_started)
      rx_fresh_new |-> !rx_own_fresh_prev);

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
  assert property (@(posedge clk) core_reset_done |-> rx_avail <= 3'd4);

  // A pop that reaches a lane after it has left ACTIVE is ignored.
  rx_pop_within_avail :
  assert property (@(posedge clk) disable iff (!rst_n) state == `YSL_LS_ACTIVE |-> rx_pop <= rx_avail);

  rx_only_when_active :
  assert property (@(posedge clk) core_reset_done && state != `YSL_LS_ACTIVE |-> rx_avail == 3'd0);

  rx_head_keeps_unpopped :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_active_prev && state == `YSL_LS_ACTIVE |-> rx_avail >= rx_kept_prev);

  rx_head_moves_by_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_active_prev && state == `YSL_LS_ACTIVE |->
      (rx_word_kept | ~(4'b1111 >> (3'd4 - rx_kept_prev))) == 4'b1111);

  rx_no_lane_words :
  assert property (@(posedge clk) disable iff (!rst_n) lane_word == 4'd0);

  // The head empties in the second cycle of rst_n, when the copies have
  // taken the reset.
  rx_nothing_in_reset :
  assert property (@(posedge clk) core_started && $past(!rst_n) && !rst_n |=> rx_avail == 3'd0);

  // PHY
  tx_zero_in_reset :
  assert property (@(posedge tx_lane_clk) !tx_lane_rst_n && tx_reset_seen |->
      phy_tx_data == '0 && phy_tx_k == '0);

  // enable is registered on entry, so it acts two cycles after it changes
  powerdown_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(enable, 2) |-> phy_powerdown);

  powerdown_in_reset :
  assert property (@(posedge clk) core_started && $past(!rst_n) && !rst_n |-> phy_powerdown);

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

  // STANDBY is taken only after this end has committed to it. A lane still
  // healthy takes it only after STANDBY has been received for 64 cycles.
  logic [6:0] flush_count = 7'd0;

  always_ff @(posedge clk) begin
    if (!rst_n || state != `YSL_LS_ACTIVE || !standby_committed || !standby_seen) begin
      flush_count <= 7'd0;
    end else if (flush_count != 7'd64) begin
      flush_count <= flush_count + 7'd1;
    end
  end

  standby_when_committed :
  assert property (@(posedge clk) disable iff (!rst_n) state == `YSL_LS_STANDBY && $past(
      state
  ) != `YSL_LS_STANDBY |-> $past(
      standby_committed
  ));

  standby_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) state == `YSL_LS_STANDBY && $past(
      state
  ) != `YSL_LS_STANDBY && $past(
      lane_healthy
  ) |-> $past(
      flush_count
  ) == 7'd64);

  // a commitment follows this end's own request or an allowed answer
  committed_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) standby_committed && !$past(
      standby_committed
  ) |-> $past(
      standby_req
  ) || $past(
      standby_allow
  ));

  // a commitment is never withdrawn while the lane stays ACTIVE
  committed_until_exit :
  assert property (@(posedge clk) disable iff (!rst_n) standby_committed && state == `YSL_LS_ACTIVE
      |=> standby_committed || state != `YSL_LS_ACTIVE);

  // LANE_DOWN counts every exit from ACTIVE other than to STANDBY
  down_counted :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      state
  ) == `YSL_LS_ACTIVE && state != `YSL_LS_ACTIVE && state != `YSL_LS_STANDBY |->
      evt[`YSL_EV_LN_DOWN]);

  down_only_on_exit :
  assert property (@(posedge clk) disable iff (!rst_n) evt[`YSL_EV_LN_DOWN] |-> $past(
      state
  ) == `YSL_LS_ACTIVE && state != `YSL_LS_ACTIVE && state != `YSL_LS_STANDBY);

  off_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(enable, 2) |-> state == `YSL_LS_OFF);

  link_reset_leaves_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_reset && enable |=> state != `YSL_LS_ACTIVE);

  down_event_leaves_active :
  assert property (@(posedge clk) disable iff (!rst_n) evt[`YSL_EV_LN_DOWN] |-> $past(
      state
  ) == `YSL_LS_ACTIVE && state != `YSL_LS_ACTIVE);

endmodule
