// Checker for ysl_retry, bound from bind_retry.sv.
`include "ysl_defs.vh"
module ysl_retry_sva (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         link_reset,
    input logic [  `YSL_BEAT_WORDS-1:0] st_wr_en,
    input logic                         st_bc_wr,
    input logic                         st_fct_wr,
    input logic [                  1:0] item_valid,
    input logic [                  3:0] item_kind,
    input logic [     2*`YSL_SEQ_W-1:0] item_seq,
    input logic [       `YSL_SEQ_W-1:0] snc_tx,
    input logic [                  2:0] st_pend_items,
    input logic [                 10:0] st_pend_data,
    input logic                         st_room_data,
    input logic                         st_room_bc,
    input logic                         st_room_fct,
    input logic                         p_tx,
    input logic                         fb_valid,
    input logic                         fb_nack,
    input logic                         fb_pol,
    input logic [       `YSL_SEQ_W-1:0] fb_seq,
    input logic                         rp_req,
    input logic                         rp_start,
    input logic                         rp_active,
    input logic                         rp_valid,
    input logic [`YSL_BEAT_ENTRY_W-1:0] rp_data,
    input logic [                  2:0] rp_num,
    input logic                         rp_ready,
    input logic [       `YSL_SEQ_W-1:0] outstanding,
    input logic [ `YSL_EVT_RETRY_W-1:0] evt,
    input logic [       `YSL_SEQ_W-1:0] acked,
    input logic [                 10:0] data_free,
    input logic [                  4:0] bc_free,
    input logic [                  6:0] fct_free,
    input logic [                  7:0] rst_copy_n,
    input logic [                  7:0] link_copy,
    input logic [                  2:0] fifo_count,
    input logic                         fifo_pop,
    input logic                         out_full,
    input logic                         out_take,
    input logic                         out_load,
    input logic                         skid_full,
    input logic                         skid_load
);

  localparam int HISTORY = 4;

  wire link_clear = !rst_n || link_reset;

  // SHADOW STATE
  logic [6:0] last_rep;
  logic [6:0] rep_out;
  logic [10:0] data_written;
  logic [4:0] bc_written;
  logic [6:0] fct_written;

  assign rep_out = last_rep - acked;

  always_ff @(posedge clk) begin
    if (link_clear) begin
      last_rep     <= 7'd0;
      data_written <= 11'd0;
      bc_written   <= 5'd0;
      fct_written  <= 7'd0;
    end else begin
      if (item_valid[1]) begin
        last_rep <= item_seq[13:7];
      end else if (item_valid[0]) begin
        last_rep <= item_seq[6:0];
      end
      data_written <= data_written + 11'($countones(st_wr_en));
      bc_written   <= bc_written + 5'(st_bc_wr);
      fct_written  <= fct_written + 7'(st_fct_wr);
    end
  end

  // Feedback words received lately, newest first
  logic [        6:0] ack_seq_hist [HISTORY];
  logic               ack_pol_hist [HISTORY];
  logic [HISTORY-1:0] ack_ok_hist;
  logic [        6:0] nack_seq_hist[HISTORY];
  logic               nack_pol_hist[HISTORY];
  logic [HISTORY-1:0] nack_ok_hist;

  always_ff @(posedge clk) begin
    if (link_clear) begin
      ack_ok_hist  <= '0;
      nack_ok_hist <= '0;
    end else if (fb_valid) begin
      if (fb_nack) begin
        nack_ok_hist <= {nack_ok_hist[HISTORY-2:0], 1'b1};
        nack_seq_hist[0] <= fb_seq;
        nack_pol_hist[0] <= fb_pol;
        for (int index = 1; index < HISTORY; index++) begin
          nack_seq_hist[index] <= nack_seq_hist[index-1];
          nack_pol_hist[index] <= nack_pol_hist[index-1];
        end
      end else begin
        ack_ok_hist <= {ack_ok_hist[HISTORY-2:0], 1'b1};
        ack_seq_hist[0] <= fb_seq;
        ack_pol_hist[0] <= fb_pol;
        for (int index = 1; index < HISTORY; index++) begin
          ack_seq_hist[index] <= ack_seq_hist[index-1];
          ack_pol_hist[index] <= ack_pol_hist[index-1];
        end
      end
    end
  end

  // Acked moved to s in this cycle, so the feedback was taken in the last one with p_tx
  // of that cycle.
  logic [6:0] acked_prev;
  logic [6:0] snc_prev;
  logic [6:0] rep_out_prev;
  logic       p_tx_prev;
  logic       clear_prev;
  logic       ack_hist_prev [HISTORY];
  logic       nack_hist_prev[HISTORY];

  always_ff @(posedge clk) begin
    acked_prev   <= acked;
    snc_prev     <= snc_tx;
    rep_out_prev <= rep_out;
    p_tx_prev    <= p_tx;
    clear_prev   <= link_clear;
  end

  function automatic logic covered(input logic [6:0] seq, input logic pol, input logic want_ack,
                                   input logic want_nack);
    logic found;
    found = 1'b0;
    for (int index = 0; index < HISTORY; index++) begin
      if (want_ack && ack_ok_hist[index] && ack_seq_hist[index] == seq && ack_pol_hist[index] == pol)
        found = 1'b1;
      if (want_nack && nack_ok_hist[index] && nack_seq_hist[index] == seq &&
          nack_pol_hist[index] == pol)
        found = 1'b1;
    end
    return found;
  endfunction

  function automatic logic pol_seen(input logic pol, input logic want_ack, input logic want_nack);
    logic found;
    found = 1'b0;
    for (int index = 0; index < HISTORY; index++) begin
      if (want_ack && ack_ok_hist[index] && ack_pol_hist[index] == pol) found = 1'b1;
      if (want_nack && nack_ok_hist[index] && nack_pol_hist[index] == pol) found = 1'b1;
    end
    return found;
  endfunction

  wire acked_moved = !clear_prev && !link_clear && (acked != acked_prev);

  // Only valid acknowledgements free items
  a_free_covered :
  assert property (@(posedge clk) acked_moved |-> covered(acked, p_tx_prev, 1'b1, 1'b1));

  a_free_in_range :
  assert property (@(posedge clk) acked_moved |-> (7'(acked - acked_prev) <= rep_out_prev));

  // Feedback with the wrong polarity changes nothing
  a_ack_taken_pol :
  assert property (@(posedge clk) disable iff (link_clear) evt[`YSL_EV_ACK_TAKEN] |-> pol_seen(
      p_tx_prev, 1'b1, 1'b0
  ));

  a_nack_taken_pol :
  assert property (@(posedge clk) disable iff (link_clear) evt[`YSL_EV_NACK_TAKEN] |-> pol_seen(
      p_tx_prev, 1'b0, 1'b1
  ));

  a_replay_cause :
  assert property (@(posedge clk) disable iff (link_clear) $rose(
      rp_req
  ) |-> evt[`YSL_EV_NACK_TAKEN] || evt[`YSL_EV_ACK_TIMEOUT]);

  // WINDOW AND STORES
  a_window :
  assert property (@(posedge clk) disable iff (link_clear)
                   7'(snc_tx - acked) <= 7'd63 && outstanding <= 7'd63 && rep_out <= 7'd63);

  a_outstanding :
  assert property (@(posedge clk) disable iff (link_clear)
                   !clear_prev |-> outstanding == 7'(snc_prev - acked_prev));

  // Room in the next cycle only with space for the item txfrm may start in this one
  a_room :
  assert property (@(posedge clk) disable iff (link_clear)
                   7'(rep_out + 7'(st_pend_items)) > 7'd61 |=>
                   !st_room_data && !st_room_bc && !st_room_fct);

  a_room_data :
  assert property (@(posedge clk) disable iff (link_clear)
                   11'(data_written - data_free) + st_pend_data > 11'd884 |=> !st_room_data);

  // Room is offered whenever the limits hold, with frees counted one cycle late
  logic [10:0] data_free_prev;

  always_ff @(posedge clk) data_free_prev <= data_free;

  a_room_given :
  assert property (@(posedge clk) disable iff (link_clear)
                   !$past(link_clear) && 7'(rep_out + 7'(st_pend_items)) <= 7'd61 &&
                   11'(data_written - data_free_prev) + st_pend_data <= 11'd884 |=> st_room_data);

  // Every entry written and not yet freed fits, counting writes still in the intake stage
  a_store_bound :
  assert property (@(posedge clk) disable iff (link_clear)
                   11'(data_written - data_free) <= 11'd1024 && 5'(bc_written - bc_free) <= 5'd16 &&
                   7'(fct_written - fct_free) <= 7'd64);

  // RESET COPIES
  // The copies start from random values, so nothing is checked before the first edge
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  a_reset_copies_agree :
  assert property (@(posedge clk) started |->
                   (&rst_copy_n || !(|rst_copy_n)) && (&link_copy || !(|link_copy)));

  // REPLAY HANDSHAKE
  a_start_needs_req :
  assert property (@(posedge clk) disable iff (link_clear) rp_start |-> rp_req);

  // rp_req is still high in the cycle the start arrives, and txfrm masks it there
  a_start_once :
  assert property (@(posedge clk) disable iff (link_clear) rp_start |=> !rp_start);

  a_nothing_offered_while_requested :
  assert property (@(posedge clk) disable iff (link_clear) rp_valid |-> !rp_req);

  a_req_falls :
  assert property (@(posedge clk) disable iff (link_clear) rp_start |=> !rp_req);

  a_active_after_start :
  assert property (@(posedge clk) disable iff (link_clear) rp_start |=> rp_active);

  a_p_tx_toggles :
  assert property (@(posedge clk) disable iff (link_clear) rp_start |=> p_tx != $past(p_tx));

  a_p_tx_steady :
  assert property (@(posedge clk) disable iff (link_clear)
                   !rp_start |=> link_clear || p_tx == $past(
      p_tx
  ));

  a_valid_in_replay :
  assert property (@(posedge clk) disable iff (link_clear) rp_valid |-> rp_active);

  a_num_range :
  assert property (@(posedge clk) disable iff (link_clear)
                   rp_valid |-> rp_num >= 3'd1 && rp_num <= 3'd4);

  // A group offered stays until it is taken, unless a new replay is requested
  a_replay_stable :
  assert property (@(posedge clk) disable iff (link_clear)
                   rp_valid && !rp_ready |=> link_clear || rp_req ||
                   rp_valid && $stable(
      rp_data
  ) && $stable(
      rp_num
  ));

  // SKID REGISTER
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (link_clear) fifo_count <= 3'd4);

  a_pop_only_into_room :
  assert property (@(posedge clk) disable iff (link_clear) fifo_pop |-> !skid_full);

  a_skid_never_overwritten :
  assert property (@(posedge clk) disable iff (link_clear) skid_load |-> !skid_full && out_full && !out_take);

  a_out_never_overwritten :
  assert property (@(posedge clk) disable iff (link_clear) out_load |-> !out_full || out_take);

  a_valid_is_full :
  assert property (@(posedge clk) disable iff (link_clear) rp_valid |-> out_full);

  // REPLAY ORDER
  // Every replayed item closes with an end entry or is an FCT, and its sequence lies
  // further from acked than the one before it in the same replay.
  logic [6:0] order_last;  // distance from acked of the last replayed item
  logic [6:0] order_acked;
  logic       order_bad;
  logic [6:0] order_next;

  always_comb begin
    logic [ 6:0] last;
    logic [35:0] entry;
    logic [ 6:0] seq;
    logic        closes;
    logic [ 6:0] distance;
    last      = order_last;
    order_bad = 1'b0;
    for (int slot = 0; slot < `YSL_BEAT_WORDS; slot++) begin
      entry  = rp_data[slot*36+:36];
      closes = 1'b0;
      seq    = 7'd0;
      if (entry[35:32] == `YSL_K_CTRL && (entry[7:0] == `YSL_KS_EDF || entry[7:0] == `YSL_KS_EBF)) begin
        closes = 1'b1;
        seq    = entry[14:8];
      end else if (entry[35:32] == `YSL_K_CTRL && entry[7:0] == `YSL_KS_SCW) begin
        closes = 1'b1;
        seq    = entry[22:16];
      end
      distance = seq - order_acked;
      if (slot < int'(rp_num) && closes) begin
        if (distance <= last || distance == 7'd0 || distance > 7'd63) order_bad = 1'b1;
        last = distance;
      end
    end
    order_next = last;
  end

  always_ff @(posedge clk) begin
    if (link_clear || rp_start) begin
      order_last  <= 7'd0;
      order_acked <= acked;
    end else if (rp_valid && rp_ready) begin
      order_last <= order_next;
    end
  end

  a_replay_order :
  assert property (@(posedge clk) disable iff (link_clear)
                   rp_valid && rp_ready && !rp_start |-> !order_bad);

  // ITEMS FROM TXFRM
  a_items_in_order :
  assert property (@(posedge clk) disable iff (link_clear)
                   item_valid[1] |-> item_valid[0] && item_seq[13:7] == item_seq[6:0] + 7'd1);

  a_item_next_seq :
  assert property (@(posedge clk) disable iff (link_clear)
                   item_valid[0] |-> item_seq[6:0] == last_rep + 7'd1);

  a_writes_contiguous :
  assert property (@(posedge clk) disable iff (link_clear)
                   st_wr_en == 4'b0000 || st_wr_en == 4'b0001 || st_wr_en == 4'b0011 ||
                   st_wr_en == 4'b0111 || st_wr_en == 4'b1111);

  a_no_write_in_replay :
  assert property (@(posedge clk) disable iff (link_clear)
                   rp_active |-> st_wr_en == 4'b0000 && !st_bc_wr && !st_fct_wr && item_valid == 2'b00);

  a_bc_write_with_item :
  assert property (@(posedge clk) disable iff (link_clear)
                   st_bc_wr == ((item_valid[0] && item_kind[1:0] == `YSL_ITEM_BC) ||
                                (item_valid[1] && item_kind[3:2] == `YSL_ITEM_BC)));

  a_fct_write_with_item :
  assert property (@(posedge clk) disable iff (link_clear)
                   st_fct_wr == ((item_valid[0] && item_kind[1:0] == `YSL_ITEM_FCT) ||
                                 (item_valid[1] && item_kind[3:2] == `YSL_ITEM_FCT)));

endmodule
