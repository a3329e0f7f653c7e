// Formal wrapper of ysl_retry with framer and receive-check models.
`include "ysl_defs.vh"
module ysl_retry_formal #(
    parameter STORE_WORDS = 16,
    parameter SEQ_ROWS    = 4,
    parameter BC_ROWS     = 4,
    parameter FCT_ROWS    = 4
) (
    input wire clk
);

  localparam SEQ_W = `YSL_SEQ_W;
  localparam ENTRY_W = `YSL_ENTRY_W;
  localparam BODY_MAX = 5;  // SDF and up to four data words per frame
  localparam FRAME_MAX = BODY_MAX + 1;
  localparam STARTED_MAX = 3;  // items started and not yet reported
  localparam WINDOW = SEQ_ROWS - 1;  // items outstanding at most
  localparam ROW_BITS = $clog2(SEQ_ROWS);
  localparam DPTR_W = $clog2(STORE_WORDS) + 1;
  localparam BPTR_W = $clog2(BC_ROWS) + 1;
  localparam FPTR_W = $clog2(FCT_ROWS) + 1;
  localparam FREE_W = DPTR_W + BPTR_W + FPTR_W;
  localparam ROW_W = 2 + FREE_W;
  localparam NACK_WAIT = 5;  // cycles a pending NACK may wait for layer 1
  localparam FIRST_WAIT = 8;  // cycles from rp_start to the first group
  localparam PICK_W = 40;

  // CLOCK AND RESET
  // rst_n is low in the first cycle, and the unit's reset copies hold it in reset in the
  // second as well.
  reg first_cycle = 1'b1;
  reg second_cycle = 1'b0;

  always @(posedge clk) begin
    first_cycle  <= 1'b0;
    second_cycle <= first_cycle;
  end

  wire rst_n = !first_cycle;

  // Free choices are sampled once per cycle, so every input holds for a whole cycle.
  (* anyseq *) wire [PICK_W-1:0] free_bits;
  reg [PICK_W-1:0] pick;

  always @(posedge clk) pick <= free_bits;

  // Constants chosen by the solver: registers that never load
  reg [SEQ_W-1:0] watch_seq;  // the item followed by the ghost checks
  reg [3:0] ack_timeout;

  always @(posedge clk) begin
    watch_seq   <= watch_seq;
    ack_timeout <= ack_timeout;
  end

  always @* assume (ack_timeout >= 4'd2 && ack_timeout <= 4'd8);

  // DUT
  wire                         link_reset;
  wire                         retry_hold;
  wire [  `YSL_BEAT_WORDS-1:0] st_wr_en;
  reg  [`YSL_BEAT_ENTRY_W-1:0] st_wr_entry;
  wire                         st_bc_wr;
  wire [                 63:0] st_bc_data;
  wire                         st_fct_wr;
  wire [                  3:0] st_fct_chan;
  wire [                  1:0] item_valid;
  wire [                  3:0] item_kind;
  wire [          2*SEQ_W-1:0] item_seq;
  wire [            SEQ_W-1:0] snc_tx;
  wire [                  2:0] st_pend_items;
  wire [                 10:0] st_pend_data;
  wire                         st_room_data;
  wire                         st_room_bc;
  wire                         st_room_fct;
  wire                         p_tx;
  wire                         fb_valid;
  wire                         fb_nack;
  wire                         fb_pol;
  wire [            SEQ_W-1:0] fb_seq;
  wire                         rp_req;
  wire                         rp_start;
  wire                         rp_active;
  wire                         rp_valid;
  wire [`YSL_BEAT_ENTRY_W-1:0] rp_data;
  wire [                  2:0] rp_num;
  wire                         rp_ready;
  wire [            SEQ_W-1:0] outstanding;
  wire [ `YSL_EVT_RETRY_W-1:0] evt;

  ysl_retry #(
      .STORE_WORDS  (STORE_WORDS),
      .SEQ_ROWS     (SEQ_ROWS),
      .BC_ROWS      (BC_ROWS),
      .FCT_ROWS     (FCT_ROWS),
      .FRAME_RESERVE(2 * FRAME_MAX)
  ) u_retry (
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
  reg link_reset_seen;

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
  reg [1:0] started_kind[STARTED_MAX];
  reg [1:0] started_count;
  reg [SEQ_W-1:0] last_rep;  // newest reported item
  reg [2:0] head_body;  // body entries written of the oldest started item

  // The framer decides on the replay in one cycle and reports it on rp_start from a flop in
  // the next, ignoring rp_req there. From its decision it starts and reports nothing.
  reg replay_decided;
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

  function automatic [ENTRY_W-1:0] body_entry(input [SEQ_W-1:0] seq, input [2:0] index);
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
        st_wr_entry[slot*ENTRY_W+:ENTRY_W] = body_entry(next_seq, 3'(slot) - head_final - 3'd1);
      end
    end
  end

  assign st_wr_en = ~(4'b1111 << write_total);

  assign item_valid = report_final == 2'd2 ? 2'b11 : report_final == 2'd1 ? 2'b01 : 2'b00;
  assign item_kind = {started_kind[1], started_kind[0]};
  assign item_seq = {last_rep + 7'd2, last_rep + 7'd1};

  wire [1:0] bc_reported = {
    item_valid[1] && started_kind[1] == `YSL_ITEM_BC, item_valid[0] && started_kind[0] == `YSL_ITEM_BC
  };
  wire [1:0] fct_reported = {
    item_valid[1] && started_kind[1] == `YSL_ITEM_FCT,
    item_valid[0] && started_kind[0] == `YSL_ITEM_FCT
  };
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
  assign st_pend_data  = 11'(data_started) * 11'(FRAME_MAX) - 11'(head_open ? head_body : 3'd0);

  always @(posedge clk) begin
    if (link_clear) begin
      started_count <= 2'd0;
      last_rep <= 7'd0;
      head_body <= 3'd0;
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
  assign fb_nack  = pick_fb_nack;
  assign fb_pol   = pick_fb_pol;
  assign fb_seq   = pick_fb_seq;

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
  // GHOST STATE
  wire [SEQ_W-1:0] acked = u_retry.acked_seq_reg;
  wire [SEQ_W-1:0] rep_out = last_rep - acked;
  wire free_busy = u_retry.free_cmd_reg;

  reg [SEQ_W-1:0] acked_prev;
  reg [SEQ_W-1:0] rep_out_prev;
  reg p_tx_prev;
  reg clear_prev = 1'b1;
  wire checking = !link_clear && !clear_prev;
  reg rp_req_prev;
  reg rp_start_prev;

  always @(posedge clk) begin
    acked_prev <= acked;
    rep_out_prev <= rep_out;
    p_tx_prev <= p_tx;
    clear_prev <= link_clear;
    rp_req_prev <= rp_req;
    rp_start_prev <= rp_start;
  end

  // Store pointers counted from what the framer wrote, and the same one cycle late as the
  // unit sees them after its intake stage
  reg [DPTR_W-1:0] ghost_data_wr;
  reg [BPTR_W-1:0] ghost_bc_wr;
  reg [FPTR_W-1:0] ghost_fct_wr;
  reg [DPTR_W-1:0] ghost_data_rep;  // after the newest end entry
  reg [DPTR_W-1:0] data_wr_prev;
  reg [BPTR_W-1:0] bc_wr_prev;
  reg [FPTR_W-1:0] fct_wr_prev;
  reg [DPTR_W-1:0] data_rep_prev;
  reg [SEQ_W-1:0] last_rep_prev;

  wire [DPTR_W-1:0] data_rep_next = closes_final ?
      ghost_data_wr + DPTR_W'(head_final) + 1'b1 : ghost_data_rep;

  always @(posedge clk) begin
    if (link_clear) begin
      ghost_data_wr <= '0;
      ghost_bc_wr <= '0;
      ghost_fct_wr <= '0;
      ghost_data_rep <= '0;
      data_wr_prev <= '0;
      bc_wr_prev <= '0;
      fct_wr_prev <= '0;
      data_rep_prev <= '0;
      last_rep_prev <= '0;
    end else begin
      ghost_data_wr <= ghost_data_wr + DPTR_W'(write_total);
      ghost_bc_wr <= ghost_bc_wr + BPTR_W'(st_bc_wr);
      ghost_fct_wr <= ghost_fct_wr + FPTR_W'(st_fct_wr);
      ghost_data_rep <= data_rep_next;
      data_wr_prev <= ghost_data_wr;
      bc_wr_prev <= ghost_bc_wr;
      fct_wr_prev <= ghost_fct_wr;
      data_rep_prev <= ghost_data_rep;
      last_rep_prev <= last_rep;
    end
  end

  // The watched item: its store pointers and the feedback words that named it
  reg watch_reported;
  reg watch_written;  // reported since link reset, not only the item 0 that stands for it
  reg [1:0] watch_kind;
  reg [DPTR_W-1:0] watch_data_after;
  reg [BPTR_W-1:0] watch_bc_after;
  reg [FPTR_W-1:0] watch_fct_after;
  reg [1:0] watch_seen;  // a feedback word of this polarity named the item

  wire watch_is0 = item_valid[0] && (last_rep + 7'd1 == watch_seq);
  wire watch_is1 = item_valid[1] && (last_rep + 7'd2 == watch_seq);
  wire watch_named = fb_valid && fb_seq == watch_seq;

  always @(posedge clk) begin
    if (link_clear) begin
      // Item 0 after link init stands for empty stores
      watch_reported <= watch_seq == 7'd0;
      watch_written <= 1'b0;
      watch_kind <= 2'd0;
      watch_data_after <= '0;
      watch_bc_after <= '0;
      watch_fct_after <= '0;
      watch_seen <= 2'b00;
    end else begin
      if (watch_is0 || watch_is1) begin
        watch_reported <= 1'b1;
        watch_written <= 1'b1;
        watch_kind <= watch_is1 ? started_kind[1] : started_kind[0];
        watch_data_after <= (watch_is1 || head_data) ? data_rep_next : ghost_data_rep;
        watch_bc_after <= ghost_bc_wr + BPTR_W'(bc_reported[0]) +
            (watch_is1 ? BPTR_W'(bc_reported[1]) : '0);
        watch_fct_after <= ghost_fct_wr + FPTR_W'(fct_reported[0]) +
            (watch_is1 ? FPTR_W'(fct_reported[1]) : '0);
      end
      if (watch_named) begin
        watch_seen[fb_pol] <= 1'b1;
      end
    end
  end

  // Seq table row of the watched item
  wire [ROW_W-1:0] watch_row = u_retry.seq_row[watch_seq[ROW_BITS-1:0]];
  wire watch_in_unit = watch_written &&
      (7'(watch_seq - acked) <= 7'(u_retry.last_rep_reg - acked));

  // Store use counted from the framer's writes, including those in the intake stage
  wire [DPTR_W-1:0] data_used = ghost_data_wr - u_retry.data_free_reg;
  wire [BPTR_W-1:0] bc_used = ghost_bc_wr - u_retry.bc_free_reg;
  wire [FPTR_W-1:0] fct_used = ghost_fct_wr - u_retry.fct_free_reg;

  wire acked_moved = checking && (acked != acked_prev);

  // ---------------------------------------------------------------------------------------
  // (1) FREES ONLY ITEMS COVERED BY A VALID ACKNOWLEDGEMENT
  always @* begin
    if (acked_moved) begin
      free_in_range : assert (7'(acked - acked_prev) <= rep_out_prev);
    end
    if (acked_moved && acked == watch_seq) begin
      free_covered : assert (watch_seen[p_tx_prev]);
    end
    if (checking && !free_busy && acked == watch_seq && watch_reported) begin
      free_exact_data : assert (u_retry.data_free_reg == watch_data_after);
      free_exact_bc : assert (u_retry.bc_free_reg == watch_bc_after);
      free_exact_fct : assert (u_retry.fct_free_reg == watch_fct_after);
    end
  end

  // (2) WINDOW
  always @* begin
    if (checking) begin
      window_started : assert (7'(snc_tx - acked) <= 7'(WINDOW));
      window_reported : assert (rep_out <= 7'(WINDOW));
      window_outstanding : assert (outstanding <= 7'(WINDOW));
    end
  end

  // (3) FEEDBACK TAKEN WITH THE WRONG POLARITY CHANGES NOTHING
  reg wrong_taken_prev;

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

  // (5) A NACK IS TAKEN WITHIN A BOUND AND A VALID ONE REQUESTS A REPLAY
  // A NACK is taken from the feedback entry at once or moves to the pending register, where
  // it waits until layer 1 takes it or a newer NACK replaces it.
  wire nack_held = u_retry.hold_port && u_retry.fb_in_nack_reg;
  reg [3:0] nack_age;
  reg nack_valid_prev;

  always @(posedge clk) begin
    if (link_clear || nack_held || !u_retry.pend_nack_reg || u_retry.take_pend_nack) begin
      nack_age <= 4'd0;
    end else if (nack_age != 4'd15) begin
      nack_age <= nack_age + 4'd1;
    end
    nack_valid_prev <= !link_clear && u_retry.take_valid && u_retry.take_nack;
  end

  always @* begin
    if (checking) begin
      nack_wait : assert (nack_age < 4'(NACK_WAIT));
    end
    if (!link_clear && nack_valid_prev) begin
      nack_requests : assert (rp_req);
    end
  end

  // ---------------------------------------------------------------------------------------
  // HELPER INVARIANTS
  // Reset copies agree with the wrapper's view of the resets.
  always @* begin
    if (!first_cycle) begin
      copy_rst : assert (u_retry.rst_copy_n == {5{!second_cycle}});
      copy_link : assert (u_retry.link_copy == {5{link_reset_seen}});
      copy_rst_replay : assert (u_retry.u_replay.rst_copy_n == {3{!second_cycle}});
      copy_link_replay : assert (u_retry.u_replay.link_copy == {3{link_reset_seen}});
    end
    if (!first_cycle && !second_cycle) begin
      framer_count : assert (started_count <= 2'(STARTED_MAX));
      framer_body : assert (head_body <= 3'(BODY_MAX) && (head_open || head_body == 3'd0));
    end
    if (checking) begin
      // Pointers after the intake stage and at the port
      intake_data : assert (u_retry.data_wr_reg == data_wr_prev);
      intake_bc : assert (u_retry.bc_wr_reg == bc_wr_prev);
      intake_fct : assert (u_retry.fct_wr_reg == fct_wr_prev);
      intake_rep : assert (u_retry.data_rep_reg == data_rep_prev);
      intake_end : assert (u_retry.data_end_reg == data_rep_prev);
      intake_last : assert (u_retry.last_rep_reg == last_rep_prev);
      port_data : assert (u_retry.port_data_reg == ghost_data_wr);
      port_bc : assert (u_retry.port_bc_reg == ghost_bc_wr);
      port_fct : assert (u_retry.port_fct_reg == ghost_fct_wr);
      port_rep : assert (u_retry.port_rep_reg == last_rep);
      acked_copy : assert (u_retry.acked_copy_reg == acked);
      // The watched item's row and the feedback words waiting for layer 1
      if (watch_reported && !watch_written) begin
        // No item has wrapped round to sequence 0 since link reset
        watch_standin : assert (watch_seq == 7'd0 && watch_data_after == '0 &&
                                watch_bc_after == '0 && watch_fct_after == '0 && acked <= last_rep);
      end
      if (watch_written) begin
        watch_reported_too : assert (watch_reported);
      end
      if (watch_in_unit) begin
        watch_row_free : assert (watch_row[FREE_W-1:0] ==
                                 {watch_data_after, watch_bc_after, watch_fct_after});
        watch_row_kind : assert (watch_row[ROW_W-1-:2] == watch_kind);
      end
      if (u_retry.fb_in_valid_reg && u_retry.fb_in_seq_reg == watch_seq) begin
        watch_fb_in : assert (watch_seen[u_retry.fb_in_pol_reg]);
      end
      if (u_retry.pend_ack_reg && u_retry.pend_ack_seq_reg == watch_seq) begin
        watch_pend_ack : assert (watch_seen[u_retry.pend_ack_pol_reg]);
      end
      if (u_retry.pend_nack_reg && u_retry.pend_nack_seq_reg == watch_seq) begin
        watch_pend_nack : assert (watch_seen[u_retry.pend_nack_pol_reg]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // (4) REPLAY ORDER AND CONTENT
`ifdef RETRY_FORMAL_REPLAY
  reg [SEQ_W-1:0] replay_base;  // acked at rp_start
  reg [1:0] parse_state;  // 0 between items, 1 data frame, 2 broadcast
  reg [SEQ_W-1:0] parse_seq;
  reg [2:0] parse_index;
  reg parse_any;

  reg [1:0] walk_state;
  reg [SEQ_W-1:0] walk_seq;
  reg [2:0] walk_index;
  reg walk_any;
  reg order_bad;
  reg content_bad;

  always @* begin
    reg [ENTRY_W-1:0] entry;
    reg [SEQ_W-1:0] seq;
    reg opens;
    walk_state = parse_state;
    walk_seq = parse_seq;
    walk_index = parse_index;
    walk_any = parse_any;
    order_bad = 1'b0;
    content_bad = 1'b0;
    for (int slot = 0; slot < 4; slot++) begin
      entry = rp_data[slot*ENTRY_W+:ENTRY_W];
      opens = 1'b0;
      seq   = 7'd0;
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
              seq   = entry[22:16];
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

  reg rp_active_prev;
  reg replay_pol;  // p_tx of the replay in progress

  always @(posedge clk) begin
    rp_active_prev <= rp_active;
    if (rp_start_prev) replay_pol <= p_tx;
  end

  always @* begin
    if (checking && replay_take) begin
      replay_in_replay : assert (rp_active);
      replay_content : assert (!content_bad);
      replay_order : assert (!order_bad);
    end
    if (checking && rp_active_prev && !rp_active) begin
      replay_whole_items : assert (parse_state == 2'd0);
      replay_complete : assert (acked == last_rep || (parse_any && parse_seq == last_rep));
    end
    // The replay runs with p_tx toggled at its start and held to its end
    if (checking && rp_start_prev) begin
      replay_toggles : assert (p_tx != p_tx_prev);
    end
    if (checking && rp_active && !rp_start_prev) begin
      replay_holds_pol : assert (p_tx == replay_pol);
    end
  end

  // (5) The first group of a replay is offered within a bound after rp_start, unless the
  // replay ends first because nothing is outstanding.
  reg [3:0] first_wait;
  reg first_due;

  always @(posedge clk) begin
    if (link_clear) begin
      first_due <= 1'b0;
      first_wait <= 4'd0;
    end else if (rp_start) begin
      first_due <= 1'b1;
      first_wait <= 4'd0;
    end else if (!rp_active || rp_valid) begin
      first_due <= 1'b0;
    end else if (first_due && first_wait != 4'd15) begin
      first_wait <= first_wait + 4'd1;
    end
  end

  always @* begin
    if (checking && first_due) begin
      replay_first : assert (first_wait < 4'(FIRST_WAIT));
    end
  end
`endif

  // REACHABILITY
  always @* begin
    if (!link_clear) begin
      cover_ack_free : cover (acked_moved && rep_out == 7'd0);
      cover_window_full : cover (rep_out == 7'(WINDOW));
      cover_restart : cover (rp_active && rp_start);
      cover_wrong_pol : cover (wrong_taken_prev);
      cover_timeout : cover (evt[`YSL_EV_ACK_TIMEOUT]);
    end
  end

endmodule
