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
    input logic                       bc_tx_ready,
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
    input logic [5:0] queue_count,
    input logic [2:0] push_num,
    input logic [2:0] pop_num,
    input logic [2:0] unreported_reg,
    input logic [10:0] pend_data_reg,
    input logic       frm_rd_valid,
    input logic       data_return_due
);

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

  logic live;
  assign live = rst_n && !link_reset;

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
  grant_take_needs_grant :
  assert property (@(posedge clk) disable iff (!live)
    grant_take |-> grant_valid && frm_start && frm_start_chan == grant_chan);

  frame_start_is_granted :
  assert property (@(posedge clk) disable iff (!live) frm_start |-> grant_take);

  frame_start_length :
  assert property (@(posedge clk) disable iff (!live)
    frm_start |-> tx_ready[frm_start_chan] && frm_start_len == tx_len[frm_start_chan*7+:7] &&
        frm_start_len != 7'd0);

  read_size :
  assert property (@(posedge clk) disable iff (!live)
    frm_rd_en |-> frm_rd_num >= 3'd1 && frm_rd_num <= 3'd4);

  broadcast_pop_valid :
  assert property (@(posedge clk) disable iff (!live) bc_tx_ready |-> bc_tx_valid);

  token_requested_lowest :
  assert property (@(posedge clk) disable iff (!live)
    fct_sent |-> fct_req[fct_sent_chan] && !lower_token(
      fct_req, fct_sent_chan
  ));

  // FEEDBACK AND LANE CONTROLS
  ack_only_when_due :
  assert property (@(posedge clk) disable iff (!live) ack_sent |-> ack_due && !nack_due);

  nack_only_when_due :
  assert property (@(posedge clk) disable iff (!live) nack_sent |-> nack_due);

  lane_control_requested :
  assert property (@(posedge clk) disable iff (!live) lctl_sent |-> lctl_req);

  one_control_per_beat :
  assert property (@(posedge clk) disable iff (!live) $onehot0(
      {ack_sent, nack_sent, lctl_sent, rp_start}
  ));

  // REPLAY
  replay_start_requested :
  assert property (@(posedge clk) disable iff (!live) rp_start |-> rp_req);

  replay_taken_while_active :
  assert property (@(posedge clk) disable iff (!live) rp_ready |-> rp_active);

  no_new_item_in_replay :
  assert property (@(posedge clk) disable iff (!live)
    rp_active |-> !frm_start && !bc_tx_ready && !fct_sent);

  // FRAME BOUNDARY
  bound_ack_follows_request :
  assert property (@(posedge clk) disable iff (!live) bound_ack |-> $past(bound_req));

  bound_ack_holds :
  assert property (@(posedge clk) disable iff (!live)
    bound_ack && bound_req |=> bound_ack || !bound_req);

  // BEAT OUT
  beat_only_with_link :
  assert property (@(posedge clk) disable iff (!rst_n) tx_beat_valid |-> link_up && !link_reset);

  beat_stable :
  assert property (@(posedge clk) disable iff (!live)
    tx_beat_valid && !tx_beat_ready && link_up |=> !link_up || link_reset ||
        (tx_beat_valid && $stable(
      tx_beat_data
  ) && $stable(
      tx_beat_k
  ) && $stable(
      tx_beat_mark
  )));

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
    {1'b0, queue_count} + {4'b0000, push_num} - {4'b0000, pop_num} <= 7'd32);

  queue_no_underflow :
  assert property (@(posedge clk) disable iff (!live) {3'b000, pop_num} <= queue_count);

  reports_were_started :
  assert property (@(posedge clk) disable iff (!live)
    {2'b00, item_valid[0]} + {2'b00, item_valid[1]} <= unreported_reg);

  // With every started item reported, no entry is still owed
  owed_only_by_started :
  assert property (@(posedge clk) disable iff (!live) unreported_reg == 3'd0 |-> pend_data_reg == 11'd0);

  // Entries written to the data store were owed by a started frame
  writes_were_owed :
  assert property (@(posedge clk) disable iff (!live)
    11'($countones(st_wr_en)) <= pend_data_reg);

  read_return_aligned :
  assert property (@(posedge clk) disable iff (!live) data_return_due == frm_rd_valid);

  // COVERAGE
  cover_two_items :
  cover property (@(posedge clk) item_valid == 2'b11);
  cover_replay_cut :
  cover property (@(posedge clk) rp_start && rp_active);
  cover_full_block :
  cover property (@(posedge clk) rp_valid && rp_ready);

endmodule
