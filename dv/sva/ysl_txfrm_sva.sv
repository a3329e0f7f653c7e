// Checker for ysl_txfrm, bound from bind_txfrm.sv.
`include "ysl_defs.vh"
module ysl_txfrm_sva (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       link_reset,
    input logic                       link_up,
    input logic                       grant_valid,
    input logic [                2:0] grant_chan,
    input logic                       grant_take,
    input logic [    `YSL_NUM_CH-1:0] tx_ready,
    input logic [  `YSL_NUM_CH*7-1:0] tx_len,
    input logic                       frm_start,
    input logic [                2:0] frm_start_chan,
    input logic [                6:0] frm_start_len,
    input logic                       frm_rd_en,
    input logic [                2:0] frm_rd_num,
    input logic                       bc_tx_valid,
    input logic                       bc_tx_pop,
    input logic [      `YSL_NUM_CH:0] fct_req,
    input logic                       fct_sent,
    input logic [                3:0] fct_sent_chan,
    input logic                       ack_due,
    input logic                       nack_due,
    input logic                       ack_sent,
    input logic                       nack_sent,
    input logic [`YSL_BEAT_WORDS-1:0] st_wr_en,
    input logic                       st_bc_wr,
    input logic                       st_fct_wr,
    input logic [                1:0] item_valid,
    input logic [                3:0] item_kind,
    input logic [   2*`YSL_SEQ_W-1:0] item_seq,
    input logic [     `YSL_SEQ_W-1:0] snc_tx,
    input logic                       rp_req,
    input logic                       rp_start,
    input logic                       rp_active,
    input logic                       rp_valid,
    input logic                       rp_ready,
    input logic                       lctl_req,
    input logic                       lctl_sent,
    input logic                       bound_req,
    input logic                       bound_ack,
    input logic                       tx_beat_valid,
    input logic [    `YSL_BEAT_W-1:0] tx_beat_data,
    input logic [  `YSL_BEAT_K_W-1:0] tx_beat_k,
    input logic                       tx_beat_mark,
    input logic                       tx_beat_ready,

    // internal queue and item state
    input logic [ 5:0] queue_count,
    input logic [ 2:0] push_num,
    input logic [ 3:0] take,
    input logic [ 2:0] unreported_reg,
    input logic [10:0] pend_data_reg,
    input logic        frm_rd_valid,
    input logic [ 2:0] back_type,
    input logic        stage_push,
    input logic        replay_push,
    input logic [ 5:0] inflight_reg,
    input logic [11:0] stage_count,
    input logic        beat_valid,
    input logic        skid_valid,
    input logic        skid_load,
    input logic        skid_select_0,
    input logic        skid_select_1,
    input logic        skid_select_2,
    input logic        accept,
    input logic        ctrl_dropped,
    input logic        ctrl_placed,
    input logic [31:0] ctrl_word,
    input logic [31:0] beat_word_0,
    input logic [ 3:0] beat_k_0,

    // reset copies of every module of the unit
    input logic [1:0] rst_copy_top,
    input logic [1:0] rst_copy_src,
    input logic [3:0] rst_copy_queue,
    input logic       rst_copy_pack,
    input logic       rst_copy_finish,
    input logic [1:0] link_copy_top,
    input logic [1:0] link_copy_src,
    input logic [3:0] link_copy_queue,
    input logic       link_copy_pack,
    input logic       link_copy_finish
);

  localparam int QUEUE_DEPTH = 48;

  // BEAT CLASSES
  function automatic int crc8_words(input logic [127:0] data, input logic [15:0] k);
    int count = 0;
    for (int slot = 0; slot < 4; slot++) begin
      if (k[slot*4+:4] == `YSL_K_CTRL && data[slot*32+:8] == `YSL_KS_SCW) count++;
    end
    return count;
  endfunction

  function automatic int frame_ends(input logic [127:0] data, input logic [15:0] k);
    int count = 0;
    for (int slot = 0; slot < 4; slot++) begin
      if (k[slot*4+:4] == `YSL_K_CTRL &&
          (data[slot*32+:8] == `YSL_KS_EDF || data[slot*32+:8] == `YSL_KS_EBF))
        count++;
    end
    return count;
  endfunction

  function automatic bit all_null(input logic [127:0] data, input logic [15:0] k);
    bit result = 1'b1;
    for (int slot = 0; slot < 4; slot++) begin
      if (k[slot*4+:4] != `YSL_K_CTRL || data[slot*32+:32] != `YSL_WORD_NULL) result = 1'b0;
    end
    return result;
  endfunction

  function automatic bit lower_token(input logic [8:0] request, input logic [3:0] chan);
    bit result = 1'b0;
    for (int index = 0; index < 9; index++) begin
      if (index < chan && request[index]) result = 1'b1;
    end
    return result;
  endfunction

  logic [9:0] rst_copies;
  logic [9:0] link_copies;
  assign rst_copies = {rst_copy_top, rst_copy_src, rst_copy_queue, rst_copy_pack, rst_copy_finish};
  assign link_copies = {
    link_copy_top, link_copy_src, link_copy_queue, link_copy_pack, link_copy_finish
  };

  // RESET COPIES
  // The copies and the state start from random values, so nothing is checked before
  // rst_n was low, and the unit's own logic counts as live only once its copy of rst_n
  // has been low at a clock edge.
  logic rst_seen_reg = 1'b0;
  logic settled_reg = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) rst_seen_reg <= 1'b1;
    if (rst_seen_reg && !rst_copies[0]) settled_reg <= 1'b1;
  end

  // The unit acts on its own copies of both resets.
  logic live;
  assign live = settled_reg && rst_copies[0] && !link_copies[0];

  reset_copies_agree :
  assert property (@(posedge clk) rst_seen_reg |-> rst_copies == {10{rst_copies[0]}} &&
      link_copies == {10{link_copies[0]}});

  // Inputs one cycle old, for checks of registered outputs.
  logic rst_n_reg;
  logic link_reset_reg;
  logic link_run_reg;

  always_ff @(posedge clk) begin
    rst_n_reg      <= rst_n;
    link_reset_reg <= link_reset;
    link_run_reg   <= link_up && !link_copies[0];
  end

  reset_copy_follows_input :
  assert property (@(posedge clk) settled_reg |->
      rst_copies[0] == rst_n_reg && link_copies[0] == link_reset_reg);

  // ITEM NUMBERS
  logic [`YSL_SEQ_W-1:0] reported_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      reported_reg <= '0;
    end else if (item_valid[1]) begin
      reported_reg <= item_seq[2*`YSL_SEQ_W-1:`YSL_SEQ_W];
    end else if (item_valid[0]) begin
      reported_reg <= item_seq[`YSL_SEQ_W-1:0];
    end
  end

  item_first_in_order :
  assert property (@(posedge clk) disable iff (!live)
    item_valid[0] |-> item_seq[`YSL_SEQ_W-1:0] == reported_reg + 1'b1);

  item_second_in_order :
  assert property (@(posedge clk) disable iff (!live)
    item_valid[1] |-> item_valid[0] &&
        item_seq[2*`YSL_SEQ_W-1:`YSL_SEQ_W] == item_seq[`YSL_SEQ_W-1:0] + 1'b1);

  item_not_ahead_of_snc :
  assert property (@(posedge clk) disable iff (!live)
    item_valid[0] |-> (snc_tx - item_seq[`YSL_SEQ_W-1:0]) < 7'd8);

  store_writes_from_slot0 :
  assert property (@(posedge clk) disable iff (!live)
    st_wr_en inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111});

  bc_store_with_item :
  assert property (@(posedge clk) disable iff (!live)
    st_bc_wr |-> (item_valid[0] && item_kind[1:0] == `YSL_ITEM_BC) ||
        (item_valid[1] && item_kind[3:2] == `YSL_ITEM_BC));

  fct_store_with_item :
  assert property (@(posedge clk) disable iff (!live)
    st_fct_wr |-> (item_valid[0] && item_kind[1:0] == `YSL_ITEM_FCT) ||
        (item_valid[1] && item_kind[3:2] == `YSL_ITEM_FCT));

  // FRAME SOURCE
  // Every take is registered, so it answers the request of the cycle before.
  logic       grant_valid_reg;
  logic [2:0] grant_chan_reg;
  logic [3:0] fct_sent_chan_reg;

  always_ff @(posedge clk) begin
    grant_valid_reg   <= grant_valid;
    grant_chan_reg    <= grant_chan;
    fct_sent_chan_reg <= fct_sent_chan;
  end

  grant_take_answers_grant :
  assert property (@(posedge clk) disable iff (!live)
    grant_take |-> grant_valid_reg && frm_start && frm_start_chan == grant_chan_reg);

  frame_start_is_granted :
  assert property (@(posedge clk) disable iff (!live) frm_start |-> grant_take);

  // The view of the channel buffers that txfrm decided on, one cycle old.
  logic [  `YSL_NUM_CH-1:0] tx_ready_seen_reg;
  logic [`YSL_NUM_CH*7-1:0] tx_len_seen_reg;

  always_ff @(posedge clk) begin
    tx_ready_seen_reg <= tx_ready;
    tx_len_seen_reg   <= tx_len;
  end

  frame_start_length :
  assert property (@(posedge clk) disable iff (!live)
    frm_start |-> tx_ready_seen_reg[frm_start_chan] &&
        frm_start_len == tx_len_seen_reg[frm_start_chan*7+:7] && frm_start_len != 7'd0);

  read_size :
  assert property (@(posedge clk) disable iff (!live)
    frm_rd_en |-> frm_rd_num >= 3'd1 && frm_rd_num <= 3'd4);

  broadcast_pop_valid :
  assert property (@(posedge clk) disable iff (!live) bc_tx_pop |-> $past(bc_tx_valid));

  // Tokens asked for in the cycle before, less the one sent then, which still shows.
  logic [`YSL_NUM_CH:0] fct_open_reg;

  always_ff @(posedge clk) begin
    fct_open_reg <= fct_req & ~(fct_sent ? (9'd1 << fct_sent_chan) : 9'd0);
  end

  token_requested_lowest :
  assert property (@(posedge clk) disable iff (!live)
    fct_sent |-> fct_open_reg[fct_sent_chan] && !lower_token(
      fct_open_reg, fct_sent_chan
  ));

  // STALE REQUESTS
  // The request a take answered still shows in the cycle after the take, so no take of
  // the same kind may follow at once.
  grant_not_taken_twice :
  assert property (@(posedge clk) disable iff (!live) grant_take |=> !grant_take);

  broadcast_not_popped_twice :
  assert property (@(posedge clk) disable iff (!live) bc_tx_pop |=> !bc_tx_pop);

  token_not_sent_twice :
  assert property (@(posedge clk) disable iff (!live)
    fct_sent |=> !(fct_sent && fct_sent_chan == fct_sent_chan_reg));

  ack_not_from_stale_due :
  assert property (@(posedge clk) disable iff (!live) ack_sent |=> !ack_sent);

  nack_not_from_stale_due :
  assert property (@(posedge clk) disable iff (!live) nack_sent |=> !nack_sent);

  lane_control_not_twice :
  assert property (@(posedge clk) disable iff (!live) lctl_sent |=> !lctl_sent);

  replay_not_started_twice :
  assert property (@(posedge clk) disable iff (!live) rp_start |=> !rp_start);

  // FEEDBACK AND LANE CONTROLS
  // The control of a beat is chosen one cycle before it is placed, so priority is judged
  // on the requests of that cycle.
  logic ack_due_reg;
  logic nack_open_reg;
  logic nack_open_two_reg;
  logic rp_req_reg;
  logic rp_req_two_reg;

  always_ff @(posedge clk) begin
    ack_due_reg       <= ack_due;
    nack_open_reg     <= nack_due && !nack_sent;
    nack_open_two_reg <= nack_open_reg && !nack_sent;
    rp_req_reg        <= rp_req;
    rp_req_two_reg    <= rp_req_reg;
  end

  ack_only_when_due :
  assert property (@(posedge clk) disable iff (!live)
    ack_sent |-> ack_due_reg && !nack_open_two_reg);

  nack_only_when_due :
  assert property (@(posedge clk) disable iff (!live) nack_sent |-> $past(nack_due));

  lane_control_requested :
  assert property (@(posedge clk) disable iff (!live) lctl_sent |-> $past(lctl_req));

  one_control_per_beat :
  assert property (@(posedge clk) disable iff (!live) $onehot0(
      {ack_sent, nack_sent, lctl_sent, rp_start}
  ));

  // REPLAY
  replay_start_requested :
  assert property (@(posedge clk) disable iff (!live) rp_start |-> rp_req_two_reg);

  replay_taken_while_active :
  assert property (@(posedge clk) disable iff (!live) rp_ready |-> $past(rp_active));

  replay_not_taken_after_start :
  assert property (@(posedge clk) disable iff (!live) rp_start |-> !rp_ready);

  // A group taken now is pushed in the next cycle, behind this cycle's push.
  replay_group_fits :
  assert property (@(posedge clk) disable iff (!live)
    rp_valid && rp_ready |-> !stage_push &&
        {1'b0, queue_count} + {4'b0000, push_num} + 7'd4 <= 7'(QUEUE_DEPTH));

  replay_push_alone :
  assert property (@(posedge clk) disable iff (!live) !(stage_push && replay_push));

  no_new_item_in_replay :
  assert property (@(posedge clk) disable iff (!live)
    rp_active |-> !frm_start && !bc_tx_pop && !fct_sent);

  // FRAME BOUNDARY
  bound_ack_follows_request :
  assert property (@(posedge clk) disable iff (!live) bound_ack |-> $past(bound_req));

  bound_ack_holds :
  assert property (@(posedge clk) disable iff (!live)
    bound_ack && bound_req |=> bound_ack || !bound_req);

  // BEAT OUT
  // The output flop follows link_up one cycle late.
  beat_only_with_link :
  assert property (@(posedge clk) disable iff (!settled_reg || !rst_copies[0])
    tx_beat_valid |-> link_run_reg);

  beat_stable :
  assert property (@(posedge clk) disable iff (!live)
    tx_beat_valid && !tx_beat_ready && link_up |=> !link_up || link_copies[0] ||
        (tx_beat_valid && $stable(
      tx_beat_data
  ) && $stable(
      tx_beat_k
  ) && $stable(
      tx_beat_mark
  )));

  skid_select_copies_agree :
  assert property (@(posedge clk) disable iff (!live)
    {skid_select_2, skid_select_1, skid_select_0} == {3{skid_valid}});

  skid_never_overflows :
  assert property (@(posedge clk) disable iff (!live) skid_load |-> !skid_valid);

  skid_only_with_output :
  assert property (@(posedge clk) disable iff (!live) skid_valid |-> tx_beat_valid);

  accept_only_with_skid_free :
  assert property (@(posedge clk) disable iff (!live) accept |-> beat_valid && !skid_valid);

  beat_one_crc8_word :
  assert property (@(posedge clk) disable iff (!live) tx_beat_valid |-> crc8_words(
      tx_beat_data, tx_beat_k
  ) <= 1);

  beat_one_frame_end :
  assert property (@(posedge clk) disable iff (!live) tx_beat_valid |-> frame_ends(
      tx_beat_data, tx_beat_k
  ) <= 1);

  beat_not_empty :
  assert property (@(posedge clk) disable iff (!live) tx_beat_valid |-> !all_null(
      tx_beat_data, tx_beat_k
  ));

  // WORD QUEUE AND ITEMS IN FLIGHT
  queue_no_overflow :
  assert property (@(posedge clk) disable iff (!live)
    {1'b0, queue_count} + {4'b0000, push_num} <= 7'(QUEUE_DEPTH));

  queue_no_underflow :
  assert property (@(posedge clk) disable iff (!live) 6'($countones(take)) <= queue_count);

  queue_take_from_head :
  assert property (@(posedge clk) disable iff (!live)
    take inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111});

  delay_line_count :
  assert property (@(posedge clk) disable iff (!live)
    inflight_reg == 6'(stage_count[5:3]) + 6'(stage_count[8:6]) + 6'(stage_count[11:9]));

  reports_were_started :
  assert property (@(posedge clk) disable iff (!live)
    {2'b00, item_valid[0]} + {2'b00, item_valid[1]} <= unreported_reg);

  // With every started item reported, no entry is still owed
  owed_only_by_started :
  assert property (@(posedge clk) disable iff (!live)
    unreported_reg == 3'd0 |-> pend_data_reg == 11'd0);

  // Entries written to the data store were owed by a started frame
  writes_were_owed :
  assert property (@(posedge clk) disable iff (!live) 11'($countones(st_wr_en)) <= pend_data_reg);

  // A control placed in a beat is the word in slot 0 of the beat register
  control_in_slot_zero :
  assert property (@(posedge clk) disable iff (!live)
    ctrl_placed |=> beat_word_0 == $past(ctrl_word) && beat_k_0 == `YSL_K_CTRL);

  read_return_aligned :
  assert property (@(posedge clk) disable iff (!live)
    (stage_push && back_type == 3'd0) == frm_rd_valid);

  // COVERAGE
  cover_two_items :
  cover property (@(posedge clk) item_valid == 2'b11);
  cover_replay_cut :
  cover property (@(posedge clk) rp_start && rp_active);
  cover_replay_taken :
  cover property (@(posedge clk) rp_valid && rp_ready);
  cover_skid_used :
  cover property (@(posedge clk) skid_load);
  cover_control_withdrawn :
  cover property (@(posedge clk) ctrl_dropped);
  cover_token_after_token :
  cover property (@(posedge clk) fct_sent ##1 fct_sent);

endmodule
