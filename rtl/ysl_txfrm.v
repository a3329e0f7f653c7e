// Transmit word stream: frames, sequence and CRC insertion, control merge.
`include "ysl_defs.vh"
module ysl_txfrm (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,
    input wire link_up,

    // config
    input wire [15:0] cfg_idle_interval,
    input wire [15:0] cfg_full_timeout,

    // channel decision
    input  wire       grant_valid,
    input  wire [2:0] grant_chan,
    output wire       grant_take,

    // frame source
    // A registered grant already names a ready channel, so tx_ready is only checked by the
    // bound checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [               `YSL_NUM_CH-1:0] tx_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [             `YSL_NUM_CH*7-1:0] tx_len,
    output wire                                  frm_start,
    output wire [                           2:0] frm_start_chan,
    output wire [                           6:0] frm_start_len,
    output wire                                  frm_rd_en,
    output wire [                           2:0] frm_rd_chan,
    output wire [                           2:0] frm_rd_num,
    input  wire                                  frm_rd_valid,
    input  wire [               `YSL_BEAT_W-1:0] frm_rd_data,
    input  wire [`YSL_BEAT_WORDS*`YSL_TAG_W-1:0] frm_rd_tag,

    // broadcast source
    input  wire        bc_tx_valid,
    input  wire [63:0] bc_tx_data,
    output wire        bc_tx_pop,

    // tokens
    input  wire [`YSL_NUM_CH:0] fct_req,
    output wire                 fct_sent,
    output wire [          3:0] fct_sent_chan,

    // feedback to send
    input  wire                  ack_due,
    input  wire                  nack_due,
    input  wire                  rx_pol,
    input  wire [`YSL_SEQ_W-1:0] rx_seq,
    input  wire                  nack_pol,
    input  wire [`YSL_SEQ_W-1:0] nack_seq,
    output wire                  ack_sent,
    output wire                  nack_sent,

    // retry stores
    output wire [  `YSL_BEAT_WORDS-1:0] st_wr_en,
    output wire [`YSL_BEAT_ENTRY_W-1:0] st_wr_entry,
    output wire                         st_bc_wr,
    output wire [                 63:0] st_bc_data,
    output wire                         st_fct_wr,
    output wire [                  3:0] st_fct_chan,
    output wire [                  1:0] item_valid,
    output wire [                  3:0] item_kind,
    output wire [     2*`YSL_SEQ_W-1:0] item_seq,
    output wire [       `YSL_SEQ_W-1:0] snc_tx,
    output wire [                  2:0] st_pend_items,
    output wire [                 10:0] st_pend_data,
    input  wire                         st_room_data,
    input  wire                         st_room_bc,
    input  wire                         st_room_fct,
    input  wire                         p_tx,

    // replay
    input  wire                         rp_req,
    output wire                         rp_start,
    input  wire                         rp_active,
    input  wire                         rp_valid,
    input  wire [`YSL_BEAT_ENTRY_W-1:0] rp_data,
    input  wire [                  2:0] rp_num,
    output wire                         rp_ready,

    // lane-set controls and frame boundary
    input  wire                        lctl_req,
    input  wire [                 3:0] lctl_type,
    input  wire [`YSL_LANE_MASK_W-1:0] lctl_mask,
    output wire                        lctl_sent,
    input  wire                        bound_req,
    output wire                        bound_ack,

    // beat out
    output wire                     tx_beat_valid,
    output wire [  `YSL_BEAT_W-1:0] tx_beat_data,
    output wire [`YSL_BEAT_K_W-1:0] tx_beat_k,
    output wire                     tx_beat_mark,
    input  wire                     tx_beat_ready,

    output wire [`YSL_EVT_TXFRM_W-1:0] evt
);

  localparam ENTRY_W = 41;
  localparam BANK_DEPTH = 6;
  localparam QUEUE_DEPTH = 8 * BANK_DEPTH;
  localparam PUSH_N = 6;

  // RESET COPIES
  wire [1:0] rst_copy;
  wire [1:0] link_copy;

  ysl_reset_copy #(
      .COPIES(2)
  ) u_rst_copy (
      .clk(clk),
      .d  (rst_n),
      .q  (rst_copy)
  );

  ysl_reset_copy #(
      .COPIES(2)
  ) u_link_copy (
      .clk(clk),
      .d  (link_reset),
      .q  (link_copy)
  );

  wire [ 1:0] reset_now = ~rst_copy | link_copy;
  wire        link_run = link_up && !link_copy[0];

  // CONFIGURATION
  // The timers compare their count before the increment, so the limits are kept one lower.
  // A limit of zero behaves as one, as it did against the incremented count.
  reg  [15:0] idle_limit_reg;
  reg  [15:0] full_limit_reg;

  always @(posedge clk) begin
    idle_limit_reg <= (cfg_idle_interval == 16'd0) ? 16'd0 : cfg_idle_interval - 16'd1;
    full_limit_reg <= (cfg_full_timeout == 16'd0) ? 16'd0 : cfg_full_timeout - 16'd1;
  end

  // INTERNAL NETS
  wire [5:0] queue_count;
  wire [4*ENTRY_W-1:0] head_entry;
  wire [2:0] push_num;
  wire [PUSH_N*ENTRY_W-1:0] push_entry;
  wire [3:0] take;
  wire src_busy;
  wire src_live;
  wire src_blocked;
  wire src_item_start;
  wire src_data_start;
  wire replay_push;
  wire idle_take;
  wire ctrl_taken;
  wire placed;
  wire seq_placed;
  wire frame_open;
  wire next_ready;
  wire [2:0] eop_spare;

  wire beat_valid;
  wire [`YSL_BEAT_W-1:0] beat_word;
  wire [`YSL_BEAT_K_W-1:0] beat_k;
  wire [3:0] beat_first;
  wire [3:1] beat_second;
  wire beat_start;
  wire beat_end_any;
  wire [1:0] beat_end_index;
  wire beat_first_any;
  wire beat_second_any;
  wire [1:0] beat_first_lead;
  wire [1:0] beat_second_lead;
  wire [2:0] beat_first_tail;
  wire [1:0] beat_second_tail;
  wire [3:0] beat_end;
  wire [3:0] beat_crc8;
  wire [3:0] beat_store;
  wire [3:0] beat_bcl;
  wire [3:0] beat_bch;
  wire beat_mark;
  wire [1:0] beat_item_valid;
  wire [3:0] beat_item_kind;
  wire [2*`YSL_SEQ_W-1:0] beat_item_seq;
  wire [3:0] beat_fct_chan;
  wire [`YSL_EVT_TXFRM_W-1:0] beat_evt;
  wire finish_busy;

  reg bound_ack_reg;
  reg fill_wait_reg;
  reg bound_hold_reg;
  reg ack_sent_reg;
  reg nack_sent_reg;
  reg lctl_sent_reg;
  reg rp_start_reg;
  reg cut_reg;

  // STALE REQUEST MASKS
  // Each of these requests still shows in the cycle after txfrm answered it.
  wire ack_seen = ack_due && !ack_sent_reg;
  wire nack_seen = nack_due && !nack_sent_reg;
  wire lctl_seen = lctl_req && !lctl_sent_reg;
  wire rp_req_seen = rp_req && !rp_start_reg;

  // CONTROL CANDIDATE
  // The control of the next beat is chosen from the requests of this cycle, so that the
  // packer decides from flops alone. When it is placed, its request and fields are read
  // again, and a request withdrawn in between leaves a NULL.
  reg ctrl_retry_reg;
  reg ctrl_nack_reg;
  reg ctrl_ack_reg;
  reg ctrl_full_reg;
  reg ctrl_lctl_reg;
  wire ctrl_valid = ctrl_retry_reg || ctrl_nack_reg || ctrl_ack_reg || ctrl_full_reg ||
      ctrl_lctl_reg;
  wire ctrl_live = ctrl_retry_reg || ctrl_full_reg || (ctrl_nack_reg && nack_due) ||
      (ctrl_ack_reg && ack_due) || (ctrl_lctl_reg && lctl_req);
  wire place_retry = ctrl_taken && ctrl_retry_reg;
  wire place_nack = ctrl_taken && ctrl_nack_reg;
  wire place_ack = ctrl_taken && ctrl_ack_reg;
  wire place_full = ctrl_taken && ctrl_full_reg;
  wire place_lctl = ctrl_taken && ctrl_lctl_reg;

  // REPLAY STATE
  reg replay_queued_reg;  // replayed entries still queued
  wire replay_busy = rp_req || rp_active || rp_start_reg || replay_queued_reg;

  always @(posedge clk) begin
    if (reset_now[0]) begin
      replay_queued_reg <= 1'b0;
    end else if (replay_push) begin
      replay_queued_reg <= 1'b1;
    end else if ((queue_count == 6'd0) && (push_num == 3'd0) && !rp_active) begin
      replay_queued_reg <= 1'b0;
    end
  end

  // A new frame already in the queue goes out with the old polarity before RETRY, and
  // retry has stored it by then. A replayed frame is cut at once, so its queue is dropped.
  // RETRY waits for a frame boundary given to bond to be released, except that a cut
  // goes ahead while the boundary is still pending, because the replayed frame it cuts
  // could only be finished by the stream that rp_req holds back. The boundary of new
  // items is taken from the cycle before, and nothing can start in between because the
  // source stops while rp_req is high.
  reg retry_quiet_reg;
  reg [2:0] unreported_reg;

  always @(posedge clk) begin
    if (reset_now[0]) begin
      retry_quiet_reg <= 1'b0;
    end else begin
      retry_quiet_reg <= rp_req_seen && !frame_open && !src_busy && (queue_count == 6'd0) &&
          (unreported_reg == 3'd0) && !bound_req && !place_retry;
    end
  end

  wire retry_boundary = rp_active ? !bound_ack_reg : (retry_quiet_reg && !bound_req);
  wire retry_ready = rp_req_seen && retry_boundary && !place_retry;
  wire replay_open = link_run && rp_active && !rp_req && !rp_start_reg && !cut_reg;
  wire src_run = link_run && !replay_busy;

  // ITEMS IN FLIGHT
  // retry adds the items started and not yet reported, and the data-store entries they
  // still owe, to its own counts before it offers room, so these counts must never be low.
  // A data frame is first counted at its largest size and corrected in the next cycle from
  // the registered length. Both outcomes of the start are formed from flops and the start
  // selects through AND-OR terms, which synthesis does not fold into one adder behind it.
  localparam [2:0] IN_FLIGHT_MAX = 3'd6;
  localparam [8:0] FRAME_OWED_MAX = 9'd130;

  reg [10:0] pend_data_reg;
  wire [1:0] reported_now = {1'b0, item_valid[0]} + {1'b0, item_valid[1]};
  wire [ 2:0] written_now = {2'b00, st_wr_en[0]} + {2'b00, st_wr_en[1]} +
      {2'b00, st_wr_en[2]} + {2'b00, st_wr_en[3]};
  wire item_ok = unreported_reg < IN_FLIGHT_MAX;
  wire [7:0] frame_excess = frm_start ? (8'd128 - {frm_start_len, 1'b0}) : 8'd0;
  wire [8:0] entries_given = {6'd0, written_now} + {6'd0, eop_spare} + {1'b0, frame_excess};
  wire [10:0] pend_kept = pend_data_reg - {2'b00, entries_given};
  wire [10:0] started_delta = {2'b00, FRAME_OWED_MAX} - {2'b00, entries_given};
  wire [10:0] pend_started = pend_data_reg + started_delta;
  wire [2:0] unreported_kept = unreported_reg - {1'b0, reported_now};
  wire [2:0] unreported_started = unreported_kept + 3'd1;

  always @(posedge clk) begin
    if (reset_now[1]) begin
      unreported_reg <= 3'd0;
      pend_data_reg  <= 11'd0;
    end else begin
      unreported_reg <= ({3{src_item_start}} & unreported_started) |
          ({3{!src_item_start}} & unreported_kept);
      pend_data_reg <= ({11{src_data_start}} & pend_started) | ({11{!src_data_start}} & pend_kept);
    end
  end

  assign st_pend_items = unreported_reg;
  assign st_pend_data  = pend_data_reg;

  // FULL
  // FULL waits until every started item has been reported, so it carries the newest number.
  wire        full_blocked = src_blocked && (unreported_reg == 3'd0);
  reg         full_pending_reg;
  reg         full_episode_reg;
  reg  [15:0] full_timer_reg;
  wire [15:0] full_timer_next = full_timer_reg + 16'd1;
  wire        full_expired = full_timer_reg >= full_limit_reg;
  wire        full_sent;

  always @(posedge clk) begin
    if (reset_now[0]) begin
      full_pending_reg <= 1'b0;
      full_episode_reg <= 1'b0;
      full_timer_reg   <= 16'd0;
    end else if (replay_busy) begin
      full_pending_reg <= 1'b0;
      full_episode_reg <= full_episode_reg || full_blocked;
      full_timer_reg   <= 16'd0;
    end else if (!full_blocked) begin
      full_pending_reg <= full_pending_reg && !full_sent;
      full_episode_reg <= 1'b0;
      full_timer_reg   <= 16'd0;
    end else if (!full_episode_reg) begin
      full_pending_reg <= 1'b1;
      full_episode_reg <= 1'b1;
      full_timer_reg   <= 16'd0;
    end else if (full_expired) begin
      full_pending_reg <= 1'b1;
      full_timer_reg   <= 16'd0;
    end else begin
      full_pending_reg <= full_pending_reg && !full_sent;
      full_timer_reg   <= full_timer_next;
    end
  end

  // IDLE FRAMES
  // The interval runs from the issue of the idle frame, but stops in every cycle in which
  // the frame is still on its way and the output is held, because on a slow line the frame
  // can wait behind several beats and the next one would then follow it too closely. Its
  // beat is the only marked beat while it is on its way.
  reg         idle_due_reg;
  reg         idle_on_way_reg;
  reg         link_up_seen_reg;
  reg  [15:0] idle_timer_reg;
  wire [15:0] idle_timer_next = idle_timer_reg + 16'd1;
  wire        idle_held = idle_on_way_reg && ((tx_beat_valid && !tx_beat_ready) || bound_hold_reg);

  always @(posedge clk) begin
    if (reset_now[0]) begin
      idle_due_reg     <= 1'b0;
      idle_on_way_reg  <= 1'b0;
      link_up_seen_reg <= 1'b0;
      idle_timer_reg   <= 16'd0;
    end else begin
      link_up_seen_reg <= link_up;
      if (idle_take) begin
        idle_on_way_reg <= 1'b1;
      end else if (tx_beat_valid && tx_beat_ready && tx_beat_mark) begin
        idle_on_way_reg <= 1'b0;
      end
      if (seq_placed || (link_up && !link_up_seen_reg)) begin
        idle_due_reg   <= 1'b1;
        idle_timer_reg <= 16'd0;
      end else if (idle_take) begin
        idle_due_reg   <= 1'b0;
        idle_timer_reg <= 16'd0;
      end else if (!idle_due_reg && !idle_held && link_up) begin
        if (idle_timer_reg >= idle_limit_reg) begin
          idle_due_reg   <= 1'b1;
          idle_timer_reg <= 16'd0;
        end else begin
          idle_timer_reg <= idle_timer_next;
        end
      end
    end
  end

  wire idle_req = idle_due_reg && !frame_open && (queue_count == 6'd0) && !src_busy &&
      !replay_busy && !bound_req;

  // CONTROL MERGE
  // RETRY goes only into an empty beat register, and the packer holds until it is empty,
  // so the replay decision does not wait on bond.
  wire full_ready = full_pending_reg && !place_full && !replay_busy;

  always @(posedge clk) begin
    if (reset_now[1]) begin
      ctrl_retry_reg <= 1'b0;
      ctrl_nack_reg  <= 1'b0;
      ctrl_ack_reg   <= 1'b0;
      ctrl_full_reg  <= 1'b0;
      ctrl_lctl_reg  <= 1'b0;
    end else begin
      ctrl_retry_reg <= retry_ready;
      ctrl_nack_reg <= !retry_ready && nack_seen && !place_nack;
      ctrl_ack_reg <= !retry_ready && !(nack_seen && !place_nack) && ack_seen && !place_ack;
      ctrl_full_reg  <= !retry_ready && !(nack_seen && !place_nack) &&
          !(ack_seen && !place_ack) && full_ready;
      ctrl_lctl_reg  <= !retry_ready && !(nack_seen && !place_nack) &&
          !(ack_seen && !place_ack) && !full_ready && lctl_seen && !place_lctl;
    end
  end

  reg [31:0] ctrl_word;

  always @* begin
    ctrl_word = {8'h00, 8'h00, lctl_type, lctl_mask, `YSL_KS_SCW};
    if (ctrl_retry_reg) begin
      ctrl_word = {8'h00, !p_tx, 7'd0, `YSL_SCW_RETRY, 4'h0, `YSL_KS_SCW};
    end else if (ctrl_nack_reg) begin
      ctrl_word = {8'h00, nack_pol, nack_seq, `YSL_SCW_NACK, 4'h0, `YSL_KS_SCW};
    end else if (ctrl_ack_reg) begin
      ctrl_word = {8'h00, rx_pol, rx_seq, `YSL_SCW_ACK, 4'h0, `YSL_KS_SCW};
    end else if (ctrl_full_reg) begin
      ctrl_word = {8'h00, p_tx, snc_tx, `YSL_SCW_FULL, 4'h0, `YSL_KS_SCW};
    end
  end

  assign full_sent = place_full;

  always @(posedge clk) begin
    if (reset_now[1]) begin
      ack_sent_reg  <= 1'b0;
      nack_sent_reg <= 1'b0;
      lctl_sent_reg <= 1'b0;
      rp_start_reg  <= 1'b0;
      cut_reg       <= 1'b0;
    end else begin
      ack_sent_reg  <= place_ack && ack_due;
      nack_sent_reg <= place_nack && nack_due;
      lctl_sent_reg <= place_lctl && lctl_req;
      rp_start_reg  <= place_retry;
      cut_reg       <= place_retry && rp_active;
    end
  end

  assign ack_sent  = ack_sent_reg;
  assign nack_sent = nack_sent_reg;
  assign lctl_sent = lctl_sent_reg;
  assign rp_start  = rp_start_reg;

  // FILL WAIT
  // Only new traffic waits, and only while the source can start its next item. RETRY and
  // NACK never wait. The hint and the frame hold for bond reach the packer one cycle late.

  always @(posedge clk) begin
    if (reset_now[0]) begin
      fill_wait_reg  <= 1'b0;
      bound_hold_reg <= 1'b0;
    end else begin
      fill_wait_reg  <= src_run && !bound_req && item_ok && src_live;
      bound_hold_reg <= bound_req;
    end
  end

  wire ctrl_may_wait = !ctrl_retry_reg && !ctrl_nack_reg;

  // FRAME BOUNDARY FOR BOND
  always @(posedge clk) begin
    if (reset_now[0]) begin
      bound_ack_reg <= 1'b0;
    end else begin
      bound_ack_reg <= bound_req && bound_hold_reg &&
          (bound_ack_reg || (!frame_open && !beat_valid && !finish_busy && !placed));
    end
  end

  assign bound_ack = bound_ack_reg;

  // SOURCE
  ysl_txfrm_src #(
      .ENTRY_W(ENTRY_W),
      .DEPTH  (QUEUE_DEPTH),
      .PUSH_N (PUSH_N)
  ) u_src (
      .clk        (clk),
      .rst_n      (rst_n),
      .cg_test_en (cg_test_en),
      .link_reset (link_reset),
      .run        (src_run),
      .item_ok    (item_ok),
      .idle_req   (idle_req),
      .idle_take  (idle_take),
      .grant_valid(grant_valid),
      .grant_chan (grant_chan),
      .grant_take (grant_take),

      .tx_len        (tx_len),
      .frm_start     (frm_start),
      .frm_start_chan(frm_start_chan),
      .frm_start_len (frm_start_len),
      .frm_rd_en     (frm_rd_en),
      .frm_rd_chan   (frm_rd_chan),
      .frm_rd_num    (frm_rd_num),
      .frm_rd_valid  (frm_rd_valid),
      .frm_rd_data   (frm_rd_data),
      .frm_rd_tag    (frm_rd_tag),
      .bc_tx_valid   (bc_tx_valid),
      .bc_tx_data    (bc_tx_data),
      .bc_tx_pop     (bc_tx_pop),
      .fct_req       (fct_req),
      .fct_sent      (fct_sent),
      .fct_sent_chan (fct_sent_chan),
      .st_room_data  (st_room_data),
      .st_room_bc    (st_room_bc),
      .st_room_fct   (st_room_fct),
      .replay_open   (replay_open),
      .flush         (cut_reg),
      .rp_valid      (rp_valid),
      .rp_data       (rp_data),
      .rp_num        (rp_num),
      .rp_ready      (rp_ready),
      .queue_count   (queue_count),
      .push_num      (push_num),
      .push_entry    (push_entry),
      .busy          (src_busy),
      .live          (src_live),
      .blocked       (src_blocked),
      .item_start    (src_item_start),
      .data_start    (src_data_start),
      .eop_spare     (eop_spare),
      .replay_push   (replay_push)
  );

  // WORD QUEUE
  ysl_txfrm_queue #(
      .ENTRY_W   (ENTRY_W),
      .PUSH_N    (PUSH_N),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .cg_test_en(cg_test_en),
      .link_reset(link_reset),
      .clear     (cut_reg),
      .push_num  (push_num),
      .push_entry(push_entry),
      .take      (take),
      .count     (queue_count),
      .head_entry(head_entry)
  );

  // PACKER
  // In the cycle after a cut the queue still holds the replayed frame it cut, so the
  // packer waits for the clear.
  ysl_txfrm_pack #(
      .ENTRY_W(ENTRY_W)
  ) u_pack (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cg_test_en          (cg_test_en),
      .link_reset          (link_reset),
      .link_up             (link_up),
      .queue_count         (queue_count),
      .head_entry          (head_entry),
      .ctrl_valid          (ctrl_valid),
      .ctrl_live           (ctrl_live),
      .ctrl_retry          (ctrl_retry_reg),
      .ctrl_word           (ctrl_word),
      .ctrl_evt            ({ctrl_retry_reg, ctrl_full_reg, ctrl_nack_reg, ctrl_ack_reg}),
      .hold_frames         (bound_hold_reg),
      .hold_all            ((ctrl_retry_reg && beat_valid) || cut_reg),
      .fill_wait           (fill_wait_reg),
      .ctrl_may_wait       (ctrl_may_wait),
      .p_tx                (p_tx),
      .next_ready          (next_ready),
      .ctrl_taken          (ctrl_taken),
      .take                (take),
      .placed              (placed),
      .seq_placed          (seq_placed),
      .snc_tx              (snc_tx),
      .frame_open          (frame_open),
      .beat_valid_reg      (beat_valid),
      .beat_word_reg       (beat_word),
      .beat_k_reg          (beat_k),
      .beat_first_reg      (beat_first),
      .beat_second_reg     (beat_second),
      .beat_start_reg      (beat_start),
      .beat_end_any_reg    (beat_end_any),
      .beat_end_index_reg  (beat_end_index),
      .beat_first_any_reg  (beat_first_any),
      .beat_second_any_reg (beat_second_any),
      .beat_first_lead_reg (beat_first_lead),
      .beat_second_lead_reg(beat_second_lead),
      .beat_first_tail_reg (beat_first_tail),
      .beat_second_tail_reg(beat_second_tail),
      .beat_end_reg        (beat_end),
      .beat_crc8_reg       (beat_crc8),
      .beat_store_reg      (beat_store),
      .beat_bcl_reg        (beat_bcl),
      .beat_bch_reg        (beat_bch),
      .beat_mark_reg       (beat_mark),
      .beat_item_valid_reg (beat_item_valid),
      .beat_item_kind_reg  (beat_item_kind),
      .beat_item_seq_reg   (beat_item_seq),
      .beat_fct_chan_reg   (beat_fct_chan),
      .beat_evt_reg        (beat_evt)
  );

  // CRC AND OUTPUT
  ysl_txfrm_finish u_finish (
      .clk             (clk),
      .rst_n           (rst_n),
      .cg_test_en      (cg_test_en),
      .link_reset      (link_reset),
      .beat_valid      (beat_valid),
      .beat_word       (beat_word),
      .beat_k          (beat_k),
      .beat_first      (beat_first),
      .beat_second     (beat_second),
      .beat_start      (beat_start),
      .beat_end_any    (beat_end_any),
      .beat_end_index  (beat_end_index),
      .beat_first_any  (beat_first_any),
      .beat_second_any (beat_second_any),
      .beat_first_lead (beat_first_lead),
      .beat_second_lead(beat_second_lead),
      .beat_first_tail (beat_first_tail),
      .beat_second_tail(beat_second_tail),
      .beat_end        (beat_end),
      .beat_crc8       (beat_crc8),
      .beat_store      (beat_store),
      .beat_bcl        (beat_bcl),
      .beat_bch        (beat_bch),
      .beat_mark       (beat_mark),
      .beat_item_valid (beat_item_valid),
      .beat_item_kind  (beat_item_kind),
      .beat_item_seq   (beat_item_seq),
      .beat_fct_chan   (beat_fct_chan),
      .beat_evt        (beat_evt),
      .next_ready      (next_ready),
      .busy            (finish_busy),
      .st_wr_en        (st_wr_en),
      .st_wr_entry     (st_wr_entry),
      .st_bc_wr        (st_bc_wr),
      .st_bc_data      (st_bc_data),
      .st_fct_wr       (st_fct_wr),
      .st_fct_chan     (st_fct_chan),
      .item_valid      (item_valid),
      .item_kind       (item_kind),
      .item_seq        (item_seq),
      .link_up         (link_up),
      .tx_beat_valid   (tx_beat_valid),
      .tx_beat_data    (tx_beat_data),
      .tx_beat_k       (tx_beat_k),
      .tx_beat_mark    (tx_beat_mark),
      .tx_beat_ready   (tx_beat_ready),
      .evt             (evt)
  );

endmodule
