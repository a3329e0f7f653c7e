// Checker for ysl_bond, bound from bind_bond.sv.
`include "ysl_defs.vh"
module ysl_bond_sva (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    link_reset,
    input logic                                    tx_beat_valid,
    input logic [                 `YSL_BEAT_W-1:0] tx_beat_data,
    input logic [               `YSL_BEAT_K_W-1:0] tx_beat_k,
    input logic                                    tx_beat_mark,
    input logic                                    tx_beat_ready,
    input logic                                    bound_req,
    input logic                                    bound_ack,
    input logic                                    rx_beat_valid,
    input logic [                 `YSL_BEAT_W-1:0] rx_beat_data,
    input logic [               `YSL_BEAT_K_W-1:0] rx_beat_k,
    input logic [              `YSL_NUM_LANES-1:0] ln_tx_valid,
    input logic [            `YSL_NUM_LANES*3-1:0] ln_tx_num,
    input logic [  `YSL_NUM_LANES*`YSL_BEAT_W-1:0] ln_tx_data,
    input logic [`YSL_NUM_LANES*`YSL_BEAT_K_W-1:0] ln_tx_k,
    input logic [            `YSL_NUM_LANES*4-1:0] ln_tx_level,
    input logic [            `YSL_NUM_LANES*3-1:0] ln_rx_avail,
    input logic [            `YSL_NUM_LANES*3-1:0] ln_rx_pop,
    input logic [    `YSL_NUM_LANES*`YSL_LS_W-1:0] ln_state,
    input logic [              `YSL_NUM_LANES-1:0] ln_enable,
    input logic                                    link_up,
    input logic                                    retry_hold,
    input logic [            `YSL_LANE_MASK_W-1:0] tx_mask,
    input logic [            `YSL_LANE_MASK_W-1:0] rx_mask,
    input logic                                    tx_set_change,
    input logic [             `YSL_EVT_BOND_W-1:0] evt,
    input logic [              `YSL_NUM_LANES-1:0] lane_active,
    input logic [            `YSL_LANE_MASK_W-1:0] lane_en,
    input logic                                    mark_done,
    input logic                                    mark_req,
    input logic [            `YSL_LANE_MASK_W-1:0] mark_mask,
    input logic                                    beat_sent,
    input logic                                    beat_mark,
    input logic [                 `YSL_BEAT_W-1:0] beat_data,
    input logic [               `YSL_BEAT_K_W-1:0] beat_k,
    input logic                                    skid_valid,
    input logic                                    release_expired,
    input logic [                            10:0] reset_copies,
    input logic [                             7:0] link_copies
);

  // TXFRM HANDSHAKE
  // The payload of a beat that waits stays put.
  beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      tx_beat_valid && !tx_beat_ready |=>
      tx_beat_valid && $stable(
      tx_beat_data
  ) && $stable(
      tx_beat_k
  ) && $stable(
      tx_beat_mark
  ));

  bound_ack_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) bound_ack |-> $past(bound_req));

  // SKID REGISTER
  // tx_beat_ready is low while the skid register holds a beat, so a beat
  // never arrives with both registers full. Beats leave in the order they
  // came, each exactly once.
  skid_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> !tx_beat_ready);

  logic [`YSL_BEAT_W+`YSL_BEAT_K_W-1:0] beat_queue[$];
  logic                                 queue_ok;

  always_ff @(posedge clk) begin
    queue_ok <= 1'b1;
    if (!rst_n || link_reset) begin
      beat_queue.delete();
    end else begin
      if (tx_beat_valid && tx_beat_ready) beat_queue.push_back({tx_beat_k, tx_beat_data});
      if (beat_sent) begin
        if (beat_queue.size() == 0 || beat_queue[0] != {beat_k, beat_data}) queue_ok <= 1'b0;
        if (beat_queue.size() != 0) void'(beat_queue.pop_front());
      end
    end
  end

  beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset) queue_ok);

  beats_held_at_most_two :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset) beat_queue.size() <= 2);

  // RESET COPIES
  // Every registered copy of one reset agrees with the others in every
  // cycle after the first, in which the copies still hold their power-up
  // values.
  logic copies_loaded = 1'b0;

  always_ff @(posedge clk) copies_loaded <= 1'b1;

  reset_copies_agree :
  assert property (@(posedge clk) copies_loaded |-> reset_copies == '0 || reset_copies == '1);

  link_copies_agree :
  assert property (@(posedge clk) copies_loaded |-> link_copies == '0 || link_copies == '1);

  link_copy_lags :
  assert property (@(posedge clk) disable iff (!rst_n) link_copies[0] == $past(link_reset));

  logic [`YSL_NUM_LANES-1:0] active_lanes;

  // LANE FIFOS
  for (genvar lane = 0; lane < `YSL_NUM_LANES; lane++) begin : g_lane
    logic [3:0] level;
    logic [2:0] num;
    logic [2:0] avail;
    logic [2:0] pop;
    logic       active;

    assign level  = ln_tx_level[lane*4+:4];
    assign num    = ln_tx_num[lane*3+:3];
    assign avail  = ln_rx_avail[lane*3+:3];
    assign pop    = ln_rx_pop[lane*3+:3];
    assign active = (ln_state[lane*`YSL_LS_W+:`YSL_LS_W] == `YSL_LS_ACTIVE);
    assign active_lanes[lane] = active;

    tx_num_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        ln_tx_valid[lane] |-> num inside {3'd1, 3'd2, 3'd4});

    // values of the cycle before
    logic [2:0] pop_prev;
    logic [2:0] avail_prev;
    logic       active_prev;
    logic [3:0] level_prev;
    logic [2:0] sent_prev;

    always_ff @(posedge clk) begin
      pop_prev    <= pop;
      avail_prev  <= avail;
      active_prev <= active;
      level_prev  <= level;
      sent_prev   <= ln_tx_valid[lane] ? num : 3'd0;
    end

    // The decision counted the level and the words in the output register
    // of the cycle before, which together cover every word in the lane FIFO.
    tx_fill_limit :
    assert property (@(posedge clk) disable iff (!rst_n || link_reset)
        ln_tx_valid[lane] && active && active_prev |->
        {1'b0, level_prev, 1'b0} + 6'(sent_prev) + 6'(num) <= 6'd26);

    // The lane consumes the pop in the cycle it sees it, so a pop only takes
    // words after those already being popped in the cycle before.
    rx_pop_within_avail :
    assert property (@(posedge clk) disable iff (!rst_n) active |-> pop <= avail);

    rx_pop_after_previous :
    assert property (@(posedge clk) disable iff (!rst_n)
        active && active_prev && pop != 3'd0 |-> 4'(pop) + 4'(pop_prev) <= 4'(avail_prev));

    marker_form :
    assert property (@(posedge clk) disable iff (!rst_n)
        ln_tx_valid[lane] && ln_tx_k[lane*`YSL_BEAT_K_W+:4] == `YSL_K_CTRL &&
        ln_tx_data[lane*`YSL_BEAT_W+:8] == `YSL_KS_MARK |->
        num == 3'd1 && ln_tx_data[lane*`YSL_BEAT_W+24+:8] == ~ln_tx_data[lane*`YSL_BEAT_W+8+:8] &&
        ln_tx_data[lane*`YSL_BEAT_W+12+:4] == `YSL_MARK_TAG);
  end

  // BEAT RULES
  // Counted in cycles: a marker beat goes out at least every 256 beats, and
  // a cycle with no word to any lane at least every 512.
  int unsigned beats_since_mark = 0;
  int unsigned busy_cycles = 0;
  logic        marker_pending = 1'b0;  // a marker went out since the last beat

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      beats_since_mark <= 0;
      busy_cycles      <= 0;
    end else begin
      if (mark_done) beats_since_mark <= 0;
      else if (beat_sent) beats_since_mark <= beats_since_mark + 1;
      if (|ln_tx_valid) busy_cycles <= busy_cycles + 1;
      else busy_cycles <= 0;
    end
    if (!rst_n || link_reset || beat_sent) marker_pending <= 1'b0;
    else if (mark_done) marker_pending <= 1'b1;
  end

  marker_interval :
  assert property (@(posedge clk) disable iff (!rst_n) beats_since_mark <= 256);

  empty_beat_interval :
  assert property (@(posedge clk) disable iff (!rst_n) busy_cycles < 512);

  mark_request_honoured :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      beat_sent && beat_mark && |(tx_mask & active_lanes) |-> marker_pending);

  // A sent beat or marker reaches the lanes from the output register in the
  // next cycle.
  sent_reaches_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      (beat_sent && |(tx_mask & lane_active)) || (mark_done && |(tx_mask & lane_active)) |=>
      |ln_tx_valid);

  // SET CHANGE
  // tx_set_change marks the first cycle of every new transmit set that a
  // marker beat switched to.
  set_change_on_switch :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      tx_set_change |-> $past(mark_done) && tx_mask != $past(tx_mask));

  switch_raises_set_change :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      link_up && $past(link_up) && tx_mask != $past(tx_mask) |-> tx_set_change);

  // MARKER MASKS
  // Every marker names the set that the beats after it are striped over.
  // Once the link is up a marker that any lane carries names no lane that
  // has left ACTIVE.
  marker_names_set_in_use :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      mark_done |=> tx_mask == $past(mark_mask));

  marker_names_live_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      mark_done && link_up && (mark_mask & lane_active) != '0 |-> (mark_mask & ~lane_active) == '0);

  // RESTART AFTER THE WHOLE SET
  // Once every lane of the set has left ACTIVE with the link up, no beat
  // reaches a lane until a marker that names lanes that are back has gone
  // out, and that marker is a failover switch.
  logic set_gone = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || link_reset || !link_up) set_gone <= 1'b0;
    else if (mark_done && (mark_mask & lane_active) != '0) set_gone <= 1'b0;
    else if ((tx_mask & lane_active) == '0) set_gone <= 1'b1;
  end

  restart_no_beat_before_marker :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      set_gone && beat_sent |-> (tx_mask & lane_active) == '0);

  restart_marker_switches :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      set_gone && link_up && mark_done && (mark_mask & lane_active) != '0 |=> evt[`YSL_EV_SWITCH]);

  // RX BEATS
  logic [3:0] marker_out;

  always_comb begin
    for (int word = 0; word < 4; word++) begin
      marker_out[word] = (rx_beat_k[word*4+:4] == `YSL_K_CTRL) &&
          (rx_beat_data[word*32+:8] == `YSL_KS_MARK);
    end
  end

  no_markers_out :
  assert property (@(posedge clk) disable iff (!rst_n) rx_beat_valid |-> marker_out == 4'd0);

  // LANE ENABLES
  // A lane that a set uses stays enabled while its LANE_EN bit is clear,
  // until both sets have left it or the release time has run out. A lane
  // that no set uses follows its bit.
  logic [1:0] out_of_reset = 2'b00;  // rst_n high in the last two cycles

  always_ff @(posedge clk) out_of_reset <= {out_of_reset[0], rst_n};

  for (genvar lane = 0; lane < `YSL_NUM_LANES; lane++) begin : g_enable
    enable_kept_in_use :
    assert property (@(posedge clk) disable iff (!rst_n || link_reset)
        link_up && lane_en != '0 && !release_expired && (tx_mask[lane] || rx_mask[lane]) |=>
        ln_enable[lane]);

    enable_follows_bit :
    assert property (@(posedge clk) disable iff (!rst_n || link_reset)
        &out_of_reset && !(tx_mask[lane] || rx_mask[lane]) |=> ln_enable[lane] == $past(
        lane_en[lane]
    ));
  end

  // LINK STATE
  link_falls_for_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      link_up
  ) |-> $past(
      link_reset, 2
  ) || evt[`YSL_EV_LINK_LOST]);

  hold_needs_link :
  assert property (@(posedge clk) disable iff (!rst_n) retry_hold |-> $past(link_up));

  masks_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      $countones(tx_mask) inside {1, 2, 4} && $countones(rx_mask) inside {1, 2, 4});

endmodule
