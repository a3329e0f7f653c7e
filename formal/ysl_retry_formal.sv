// Formal wrapper of ysl_retry with framer and receive-check models.
`include "ysl_defs.vh"
module ysl_retry_formal (
    input wire clk
);

  localparam SEQ_W = `YSL_SEQ_W;
  localparam ENTRY_W = `YSL_ENTRY_W;
  localparam BODY_MAX = 5;  // SDF and up to four data words per frame
  localparam STARTED_MAX = 3;  // items started and not yet reported
  localparam PICK_W = 40;

  // CLOCK AND RESET
  // rst_n is low in the first cycle, and the unit's reset copies hold it in reset in the
  // second as well.
  logic first_cycle = 1'b1;
  logic second_cycle = 1'b0;

  always @(posedge clk) begin
    first_cycle  <= 1'b0;
    second_cycle <= first_cycle;
  end

  wire rst_n = !first_cycle;

  // Free choices are sampled once per cycle, so every input holds for a whole cycle.
  (* anyseq *) logic [PICK_W-1:0] free_bits;
  logic [PICK_W-1:0] pick;

  always @(posedge clk) pick <= free_bits;

  // Constants chosen by the solver: uninitialized registers that never load
  logic [SEQ_W-1:0] watch_seq;  // the item followed by the ghost checks
  logic [3:0] ack_timeout;

  always @(posedge clk) begin
    watch_seq   <= watch_seq;
    ack_timeout <= ack_timeout;
  end

  always @* assume (ack_timeout >= 4'd2 && ack_timeout <= 4'd8);

  // DUT
  logic                         link_reset;
  logic                         retry_hold;
  logic [  `YSL_BEAT_WORDS-1:0] st_wr_en;
  logic [`YSL_BEAT_ENTRY_W-1:0] st_wr_entry;
  logic                         st_bc_wr;
  logic [                 63:0] st_bc_data;
  logic                         st_fct_wr;
  logic [                  3:0] st_fct_chan;
  logic [                  1:0] item_valid;
  logic [                  3:0] item_kind;
  logic [          2*SEQ_W-1:0] item_seq;
  logic [            SEQ_W-1:0] snc_tx;
  logic [                  2:0] st_pend_items;
  logic [                 10:0] st_pend_data;
  logic                         st_room_data;
  logic                         st_room_bc;
  logic                         st_room_fct;
  logic                         p_tx;
  logic                         fb_valid;
  logic                         fb_nack;
  logic                         fb_pol;
  logic [            SEQ_W-1:0] fb_seq;
  logic                         rp_req;
  logic                         rp_start;
  logic                         rp_active;
  logic                         rp_valid;
  logic [`YSL_BEAT_ENTRY_W-1:0] rp_data;
  logic [                  2:0] rp_num;
  logic                         rp_ready;
  logic [            SEQ_W-1:0] outstanding;
  logic [ `YSL_EVT_RETRY_W-1:0] evt;

  ysl_retry u_retry (
      .clk            (clk),
      .rst_n          (rst_n),
      .cg_test_en     (1'b0),
      .link_reset     (link_reset),
      .retry_hold     (retry_hold),
      .cfg_ack_timeout({12'd0, ack_timeout}),
      .st_wr_en       (st_wr_en),
      .st_wr_entry    (st_wr_entry),
      .st_bc_wr       (st_bc_wr),
      .st_bc_data     (st_bc_data),
      .st_fct_wr      (st_fct_wr),
      .st_fct_chan    (st_fct_chan),
      .item_valid     (item_valid),
      .item_kind      (item_kind),
      .item_seq       (item_seq),
      .snc_tx         (snc_tx),
      .st_pend_items  (st_pend_items),
      .st_pend_data   (st_pend_data),
      .st_room_data   (st_room_data),
      .st_room_bc     (st_room_bc),
      .st_room_fct    (st_room_fct),
      .p_tx           (p_tx),
      .fb_valid       (fb_valid),
      .fb_nack        (fb_nack),
      .fb_pol         (fb_pol),
      .fb_seq         (fb_seq),
      .rp_req         (rp_req),
      .rp_start       (rp_start),
      .rp_active      (rp_active),
      .rp_valid       (rp_valid),
      .rp_data        (rp_data),
      .rp_num         (rp_num),
      .rp_ready       (rp_ready),
      .outstanding    (outstanding),
      .evt            (evt)
  );

  // The unit acts on registered copies of its resets one cycle later, and so does the
  // framer, so the models and checks use the same copies.
  logic link_reset_seen;

  always @(posedge clk) link_reset_seen <= rst_n && link_reset;

  wire link_clear = first_cycle || second_cycle || link_reset_seen;

  // CHOICES
  wire       pick_link_reset = pick[7:0] == 8'hA5;
  wire       pick_hold = pick[8];
  wire [1:0] pick_start_kind = pick[10:9];  // 3 starts nothing
  wire [1:0] pick_report = pick[12:11];
  wire [2:0] pick_body = pick[15:13];  // body entries written this cycle
  wire       pick_fb = pick[16];
  wire       pick_fb_nack = pick[17];
  wire       pick_fb_pol = pick[18];
  wire [6:0] pick_fb_seq = pick[25:19];
  wire       pick_rp_start = pick[26];
  wire       pick_rp_ready = pick[27];
  wire [2:0] pick_after = pick[30:28];  // entries of the next frame behind an end entry

  assign link_reset = pick_link_reset && rst_n;
  assign retry_hold = pick_hold;

  // FRAMER MODEL
  // Items are started in order, each after its room test, and reported in order. At most
  // three are started and not reported. A data frame writes SDF and data entries after it
  // is started and its end entry in the cycle it is reported.
  logic [1:0] started_kind[STARTED_MAX];
  logic [1:0] started_count;
  logic [SEQ_W-1:0] last_rep;  // newest reported item
  logic [2:0] head_body;  // body entries written of the oldest started item
  logic [2:0] next_body;  // body entries written of the item behind it

  // The framer decides on the replay in one cycle and reports it on rp_start from a flop in
  // the next, ignoring rp_req there. From its decision it starts and reports nothing.
  logic replay_decided;
  wire replay_busy = rp_req || rp_active || replay_decided;

  // Reports: the first one or two started items, with one frame end at most
  wire head_data = started_kind[0] == `YSL_ITEM_DATA;
  wire second_data = started_kind[1] == `YSL_ITEM_DATA;
  wire head_end = started_kind[0] != `YSL_ITEM_FCT;
  wire second_end = started_kind[1] != `YSL_ITEM_FCT;
  wire [1:0] report_want = (rp_active || replay_decided) ? 2'd0 : pick_report;
  wire report_two = (report_want >= 2'd2) && (started_count >= 2'd2) && (head_end != second_end) &&
      !second_data;
  wire report_one = (report_want != 2'd0) && (started_count != 2'd0) && !report_two;
  wire [1:0] report_count = report_two ? 2'd2 : report_one ? 2'd1 : 2'd0;

  // Body entries of the head frame go first, then its end entry, then entries of the next
  // data frame if it is started and everything before it is reported in this cycle.
  wire head_open = (started_count != 2'd0) && head_data;
  wire [2:0] head_room = 3'(BODY_MAX) - head_body;
  wire [2:0] body_want = (pick_body > 3'd4) ? 3'd4 : pick_body;
  wire [2:0] head_more = (rp_active || replay_decided || !head_open) ? 3'd0 :
      (body_want > head_room) ? head_room : body_want;
  wire head_closes = report_count != 2'd0 && head_data;
  // A frame needs its SDF and at least one data word before it ends
  wire head_short = head_closes && (head_body + head_more < 3'd2);
  wire [2:0] head_write = head_short ? (3'd2 - head_body) : head_more;

  wire next_is_data = report_one ? (started_count >= 2'd2) && second_data :
      report_two ? (started_count == 2'd3) && (started_kind[2] == `YSL_ITEM_DATA) : 1'b0;
  wire [2:0] end_count = head_closes ? 3'd1 : 3'd0;
  wire [2:0] slots_left = 3'd4 - head_write - end_count;
  wire [2:0] next_write = (!next_is_data || !head_closes || head_write + end_count > 3'd4) ? 3'd0 :
      (pick_after > slots_left) ? slots_left : pick_after;

  // A short frame that cannot close within four entries waits
  wire fits = head_write + end_count <= 3'd4;
  wire [1:0] report_final = fits ? report_count : 2'd0;
  wire [2:0] head_final = fits ? head_write : head_more;
  wire closes_final = fits && head_closes;
  wire [2:0] next_final = fits ? next_write : 3'd0;
  wire [2:0] write_total = head_final + (closes_final ? 3'd1 : 3'd0) + next_final;

  wire [SEQ_W-1:0] head_seq = last_rep + 7'd1;
  wire [SEQ_W-1:0] next_seq = last_rep + 7'd1 + 7'(report_final);

  function automatic logic [ENTRY_W-1:0] body_entry(input logic [SEQ_W-1:0] seq,
                                                    input logic [2:0] index);
    if (index == 3'd0) begin
      body_entry = {`YSL_K_CTRL, 8'h00, 1'b0, seq, `YSL_FRM_SDF, `YSL_KS_FRM};
    end else begin
      body_entry = {`YSL_K_DATA, 16'h0000, 5'd0, index, 1'b0, seq};
    end
  endfunction

  always @* begin
    st_wr_entry = {(`YSL_BEAT_ENTRY_W) {1'b0}};
    for (int slot = 0; slot < 4; slot++) begin
      if (3'(slot) < head_final) begin
        st_wr_entry[slot*ENTRY_W+:ENTRY_W] = body_entry(head_seq, head_body + 3'(slot));
      end else if (closes_final && 3'(slot) == head_final) begin
        st_wr_entry[slot*ENTRY_W+:ENTRY_W] = {`YSL_K_CTRL, 16'h0000, 1'b0, head_seq, `YSL_KS_EDF};
      end else if (3'(slot) < write_total) begin
        st_wr_entry[slot*ENTRY_W+:ENTRY_W] =
            body_entry(next_seq, 3'(slot) - head_final - 3'd1);
      end
    end
  end

  assign st_wr_en = ~(4'b1111 << write_total);

  assign item_valid = report_final == 2'd2 ? 2'b11 : report_final == 2'd1 ? 2'b01 : 2'b00;
  assign item_kind = {started_kind[1], started_kind[0]};
  assign item_seq = {last_rep + 7'd2, last_rep + 7'd1};

  wire [1:0] bc_reported = {item_valid[1] && started_kind[1] == `YSL_ITEM_BC,
                            item_valid[0] && started_kind[0] == `YSL_ITEM_BC};
  wire [1:0] fct_reported = {item_valid[1] && started_kind[1] == `YSL_ITEM_FCT,
                             item_valid[0] && started_kind[0] == `YSL_ITEM_FCT};
  wire [SEQ_W-1:0] bc_seq = bc_reported[0] ? last_rep + 7'd1 : last_rep + 7'd2;
  wire [SEQ_W-1:0] fct_seq = fct_reported[0] ? last_rep + 7'd1 : last_rep + 7'd2;

  assign st_bc_wr = |bc_reported;
  assign st_bc_data = {25'd0, bc_seq, 25'd0, bc_seq};
  assign st_fct_wr = |fct_reported;
  assign st_fct_chan = fct_seq[3:0];

  // Starts: room is tested in the cycle the item is started
  wire [1:0] count_after = started_count - report_final;
  wire start_room = pick_start_kind == `YSL_ITEM_DATA ? st_room_data :
      pick_start_kind == `YSL_ITEM_BC ? st_room_bc : st_room_fct;
  wire start_item = !replay_busy && (pick_start_kind != 2'd3) && start_room &&
      (count_after < 2'(STARTED_MAX));

  assign snc_tx = last_rep + 7'(started_count);

  // Owed to the stores: every started item, and for each started data frame its largest
  // size less the entries it has written.
  wire [1:0] data_started = 2'(started_count > 2'd0 && started_kind[0] == `YSL_ITEM_DATA) +
      2'(started_count > 2'd1 && started_kind[1] == `YSL_ITEM_DATA) +
      2'(started_count > 2'd2 && started_kind[2] == `YSL_ITEM_DATA);

  assign st_pend_items = {1'b0, started_count};
  assign st_pend_data  = 11'(data_started) * 11'(BODY_MAX + 1) - 11'(head_open ? head_body : 3'd0);

  always @(posedge clk) begin
    if (link_clear) begin
      started_count <= 2'd0;
      last_rep <= 7'd0;
      head_body <= 3'd0;
      next_body <= 3'd0;
    end else begin
      started_count <= count_after + (start_item ? 2'd1 : 2'd0);
      last_rep <= last_rep + 7'(report_final);
      if (report_final == 2'd2) begin
        started_kind[0] <= started_kind[2];
      end else if (report_final == 2'd1) begin
        started_kind[0] <= started_kind[1];
        started_kind[1] <= started_kind[2];
      end
      if (start_item) begin
        started_kind[count_after] <= pick_start_kind;
      end
      if (closes_final) begin
        head_body <= next_final;
      end else if (report_final != 2'd0) begin
        head_body <= 3'd0;
      end else begin
        head_body <= head_body + head_final;
      end
    end
  end

  // RECEIVE CHECK MODEL
  // Any feedback word may arrive in any cycle, one at most, with any polarity and sequence.
  assign fb_valid = pick_fb && rst_n;
  assign fb_nack = pick_fb_nack;
  assign fb_pol = pick_fb_pol;
  assign fb_seq = pick_fb_seq;

  // REPLAY MODEL
  // The framer starts a replay at a frame boundary, with nothing started, or at once
  // inside a replay. rp_ready is a flop of the framer, so any value in any cycle.
  wire at_boundary = (started_count == 2'd0) && (head_body == 3'd0);
  wire decide = rp_req && !replay_decided && pick_rp_start && (rp_active || at_boundary) &&
      !link_clear;

  always @(posedge clk) begin
    if (link_clear) replay_decided <= 1'b0;
    else replay_decided <= decide;
  end

  assign rp_start = replay_decided;
  assign rp_ready = pick_rp_ready;

  // ---------------------------------------------------------------------------------------
  // CHECKS
  wire [SEQ_W-1:0] acked = u_retry.acked_seq_reg;
  wire [SEQ_W-1:0] rep_out = last_rep - acked;
  wire free_busy = u_retry.free_cmd_reg;

  logic [SEQ_W-1:0] acked_prev;
  logic [SEQ_W-1:0] rep_out_prev;
  logic p_tx_prev;
  logic clear_prev = 1'b1;
  logic rp_req_prev;

  always @(posedge clk) begin
    acked_prev <= acked;
    rep_out_prev <= rep_out;
    p_tx_prev <= p_tx;
    clear_prev <= link_clear;
    rp_req_prev <= rp_req;
  end

  // Ghost store pointers, counted from what the framer wrote
  logic [10:0] ghost_data_wr;
  logic [4:0] ghost_bc_wr;
  logic [6:0] ghost_fct_wr;

  always @(posedge clk) begin
    if (link_clear) begin
      ghost_data_wr <= 11'd0;
      ghost_bc_wr <= 5'd0;
      ghost_fct_wr <= 7'd0;
    end else begin
      ghost_data_wr <= ghost_data_wr + 11'(write_total);
      ghost_bc_wr <= ghost_bc_wr + 5'(st_bc_wr);
      ghost_fct_wr <= ghost_fct_wr + 7'(st_fct_wr);
    end
  end

  // Ghost of the watched item: feedback naming it and its store pointers
  logic [10:0] ghost_data_rep;  // after the newest end entry
  logic watch_reported;
  logic [10:0] watch_data_start;
  logic [10:0] watch_data_after;
  logic [4:0] watch_bc_after;
  logic [6:0] watch_fct_after;
  logic [1:0] watch_seen;  // a feedback word of this polarity named the item

  wire watch_is0 = item_valid[0] && (last_rep + 7'd1 == watch_seq);
  wire watch_is1 = item_valid[1] && (last_rep + 7'd2 == watch_seq);
  wire [10:0] data_rep_next = closes_final ? ghost_data_wr + 11'(head_final) + 11'd1 : ghost_data_rep;
  wire watch_named = fb_valid && fb_seq == watch_seq;

  always @(posedge clk) begin
    if (link_clear) begin
      // The entry of item 0 after link init holds zero pointers
      ghost_data_rep <= 11'd0;
      watch_reported <= watch_seq == 7'd0;
      watch_data_start <= 11'd0;
      watch_data_after <= 11'd0;
      watch_bc_after <= 5'd0;
      watch_fct_after <= 7'd0;
      watch_seen <= 2'b00;
    end else begin
      ghost_data_rep <= data_rep_next;
      if (watch_is0 || watch_is1) begin
        watch_reported <= 1'b1;
        watch_data_start <= watch_is1 ? data_rep_next : ghost_data_rep;
        watch_data_after <= data_rep_next;
        watch_bc_after <= ghost_bc_wr + 5'(bc_reported[0]) + (watch_is1 ? 5'(bc_reported[1]) : 5'd0);
        watch_fct_after <= ghost_fct_wr + 7'(fct_reported[0]) +
            (watch_is1 ? 7'(fct_reported[1]) : 7'd0);
      end
      if (watch_named) begin
        watch_seen[fb_pol] <= 1'b1;
      end
    end
  end

  // Store use counted from the framer's writes, including those in the intake stage
  wire [10:0] data_used = ghost_data_wr - u_retry.data_free_reg;
  wire [4:0] bc_used = ghost_bc_wr - u_retry.bc_free_reg;
  wire [6:0] fct_used = ghost_fct_wr - u_retry.fct_free_reg;

  // The store pointers count the framer's writes one cycle late
  logic [10:0] ghost_data_wr_prev;
  logic [4:0] ghost_bc_wr_prev;
  logic [6:0] ghost_fct_wr_prev;

  always @(posedge clk) begin
    ghost_data_wr_prev <= link_clear ? 11'd0 : ghost_data_wr;
    ghost_bc_wr_prev <= link_clear ? 5'd0 : ghost_bc_wr;
    ghost_fct_wr_prev <= link_clear ? 7'd0 : ghost_fct_wr;
  end
  // Room flags are registered, so each limit is checked against the flag of the next cycle
  logic room_window_due;
  logic room_data_due;

  always @(posedge clk) begin
    room_window_due <= !link_clear && (7'(rep_out + 7'(st_pend_items)) > 7'd61);
    room_data_due <= !link_clear && (11'(data_used + st_pend_data) > 11'd884);
  end

  wire acked_moved = !clear_prev && !link_clear && (acked != acked_prev);
  wire watch_out = watch_reported && (7'(watch_seq - acked) != 7'd0) &&
      (7'(watch_seq - acked) <= rep_out);

  // (1) Frees only items covered by a valid acknowledgement
  always @* begin
    if (acked_moved) begin
      free_in_range : assert (7'(acked - acked_prev) <= rep_out_prev);
    end
    if (acked_moved && acked == watch_seq) begin
      free_covered : assert (watch_seen[p_tx_prev]);
    end
    if (!link_clear && !clear_prev && !free_busy && acked == watch_seq && watch_reported) begin
      free_exact_data : assert (u_retry.data_free_reg == watch_data_after);
      free_exact_bc : assert (u_retry.bc_free_reg == watch_bc_after);
      free_exact_fct : assert (u_retry.fct_free_reg == watch_fct_after);
    end
    if (!link_clear && !clear_prev && watch_out) begin
      kept_data : assert (11'(watch_data_start - u_retry.data_free_reg) <= data_used);
    end
  end

  // (3) Window bound and room
  always @* begin
    if (!link_clear && !clear_prev) begin
      window_started : assert (7'(snc_tx - acked) <= 7'd63);
      window_reported : assert (rep_out <= 7'd63);
      window_outstanding : assert (outstanding <= 7'd63);
      store_pointer : assert (u_retry.data_wr_reg == ghost_data_wr_prev);
      bc_pointer : assert (u_retry.bc_wr_reg == ghost_bc_wr_prev);
      fct_pointer : assert (u_retry.fct_wr_reg == ghost_fct_wr_prev);
      data_in_store : assert (data_used <= 11'd1024);
      bc_in_store : assert (bc_used <= 5'd16);
      fct_in_store : assert (fct_used <= 7'd64);
      if (room_window_due) begin
        room_window : assert (!st_room_data && !st_room_bc && !st_room_fct);
      end
      if (room_data_due) begin
        room_data : assert (!st_room_data);
      end
    end
  end

  // (4) Feedback taken with the wrong polarity changes nothing
  logic wrong_taken_prev;

  always @(posedge clk) begin
    wrong_taken_prev <= !link_clear && u_retry.take_fb && (u_retry.take_pol != p_tx);
  end

  always @* begin
    if (wrong_taken_prev && !link_clear) begin
      wrong_pol_acked : assert (acked == acked_prev);
      wrong_pol_free : assert (!free_busy);
      wrong_pol_req : assert (rp_req == rp_req_prev);
      wrong_pol_p_tx : assert (p_tx == p_tx_prev);
    end
  end

  // (2) Replay order and content
  logic [SEQ_W-1:0] replay_base;  // acked at rp_start
  logic [1:0] parse_state;  // 0 between items, 1 data frame, 2 broadcast
  logic [SEQ_W-1:0] parse_seq;
  logic [2:0] parse_index;
  logic parse_any;

  logic [1:0] walk_state;
  logic [SEQ_W-1:0] walk_seq;
  logic [2:0] walk_index;
  logic walk_any;
  logic order_bad;
  logic content_bad;

  always @* begin
    logic [ENTRY_W-1:0] entry;
    logic [SEQ_W-1:0] seq;
    logic opens;
    walk_state = parse_state;
    walk_seq = parse_seq;
    walk_index = parse_index;
    walk_any = parse_any;
    order_bad = 1'b0;
    content_bad = 1'b0;
    for (int slot = 0; slot < 4; slot++) begin
      entry = rp_data[slot*ENTRY_W+:ENTRY_W];
      opens = 1'b0;
      seq = 7'd0;
      if (3'(slot) < rp_num) begin
        case (walk_state)
          2'd0: begin
            if (entry == {`YSL_K_CTRL, 8'h00, 1'b0, entry[22:16], `YSL_FRM_SDF, `YSL_KS_FRM}) begin
              opens = 1'b1;
              seq = entry[22:16];
              walk_state = 2'd1;
              walk_index = 3'd1;
            end else if (entry == {`YSL_K_CTRL, 16'h0000, `YSL_FRM_SBF, `YSL_KS_FRM}) begin
              walk_state = 2'd2;
              walk_index = 3'd0;
            end else if (entry[35:8] == {`YSL_K_CTRL, 8'h00, 1'b0, entry[22:16], `YSL_SCW_FCT,
                                         entry[19:16]} && entry[7:0] == `YSL_KS_SCW) begin
              opens = 1'b1;
              seq = entry[22:16];
            end else begin
              content_bad = 1'b1;
            end
          end
          2'd1: begin
            if (entry == {`YSL_K_DATA, 16'h0000, 5'd0, walk_index, 1'b0, walk_seq}) begin
              walk_index = walk_index + 3'd1;
            end else if (entry == {`YSL_K_CTRL, 16'h0000, 1'b0, walk_seq, `YSL_KS_EDF} &&
                         walk_index >= 3'd2) begin
              walk_state = 2'd0;
            end else begin
              content_bad = 1'b1;
            end
          end
          default: begin
            if (walk_index == 3'd0 && entry[35:7] == {`YSL_K_DATA, 25'd0}) begin
              opens = 1'b1;
              seq = entry[6:0];
              walk_index = 3'd1;
            end else if (walk_index == 3'd1 && entry == {`YSL_K_DATA, 25'd0, walk_seq}) begin
              walk_index = 3'd2;
            end else if (walk_index == 3'd2 &&
                         entry == {`YSL_K_CTRL, 16'h0000, 1'b0, walk_seq, `YSL_KS_EBF}) begin
              walk_state = 2'd0;
            end else begin
              content_bad = 1'b1;
            end
          end
        endcase
        if (opens) begin
          // Next in sequence, or past items an ACK has freed; never beyond the newest item
          if (walk_any ? (seq != walk_seq + 7'd1 &&
                          7'(seq - 7'd1 - replay_base) > 7'(acked - replay_base)) :
                         7'(seq - 7'd1 - replay_base) > 7'(acked - replay_base)) begin
            order_bad = 1'b1;
          end
          if (walk_any && 7'(seq - replay_base) <= 7'(walk_seq - replay_base)) begin
            order_bad = 1'b1;
          end
          if (7'(seq - replay_base) > 7'(last_rep - replay_base) || seq == replay_base) begin
            order_bad = 1'b1;
          end
          walk_seq = seq;
          walk_any = 1'b1;
        end
      end
    end
  end

  wire replay_take = rp_valid && rp_ready;

  always @(posedge clk) begin
    if (link_clear || rp_start) begin
      replay_base <= acked;
      parse_state <= 2'd0;
      parse_seq <= 7'd0;
      parse_index <= 3'd0;
      parse_any <= 1'b0;
    end else if (replay_take) begin
      parse_state <= walk_state;
      parse_seq <= walk_seq;
      parse_index <= walk_index;
      parse_any <= walk_any;
    end
  end

  logic rp_active_prev;

  always @(posedge clk) rp_active_prev <= rp_active;

  always @* begin
    if (!link_clear && !clear_prev && replay_take) begin
      replay_in_replay : assert (rp_active);
      replay_content : assert (!content_bad);
      replay_order : assert (!order_bad);
    end
    if (!link_clear && !clear_prev && rp_active_prev && !rp_active) begin
      replay_whole_items : assert (parse_state == 2'd0);
      replay_complete : assert (acked == last_rep || (parse_any && parse_seq == last_rep));
    end
  end

  // (5) Progress: with rp_ready high the replay ends within a bound
  logic [7:0] replay_cycles;
  logic replay_ready_all;
  logic [7:0] replay_bound;

  always @(posedge clk) begin
    if (link_clear) begin
      replay_cycles <= 8'd0;
      replay_ready_all <= 1'b0;
    end else if (rp_start) begin
      replay_cycles <= 8'd0;
      replay_ready_all <= 1'b1;
      replay_bound <= 8'd10 + 8'(rep_out) * 8'd2 + 8'(data_used[9:2]) + 8'(|data_used[1:0]);
    end else if (rp_active) begin
      replay_cycles <= replay_cycles + 8'd1;
      replay_ready_all <= replay_ready_all && rp_ready;
    end
  end

  always @* begin
    if (!link_clear && rp_active && replay_ready_all) begin
      replay_bounded : assert (replay_cycles <= replay_bound);
    end
  end

  // REACHABILITY
  always @* begin
    if (!link_clear) begin
      cover_replay_two : cover (replay_take && parse_any && parse_seq == 7'd2);
      cover_ack_in_replay : cover (rp_active && acked_moved);
      cover_restart : cover (rp_active && rp_start);
      cover_wrong_pol : cover (wrong_taken_prev);
      cover_timeout : cover (evt[`YSL_EV_ACK_TIMEOUT]);
    end
  end

endmodule
