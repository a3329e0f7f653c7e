// Formal wrapper of ysl_retry with framer and receive-check models.
`include "ysl_defs.vh"

// Each proof task assumes what the tasks before it prove on the same model: the walk task
// the acknowledgement properties, the pipeline task those and the walk properties. The
// bounded task checks everything.
`ifdef RETRY_FORMAL_ALL
`define RETRY_FORMAL_TRACK
`define ACK_CHECK assert
`define WALK_CHECK assert
`define PIPE_CHECK assert
`elsif RETRY_FORMAL_PIPE
`define RETRY_FORMAL_TRACK
`define ACK_CHECK assume
`define WALK_CHECK assume
`define PIPE_CHECK assert
`elsif RETRY_FORMAL_REPLAY
`define ACK_CHECK assume
`define WALK_CHECK assert
`define PIPE_CHECK cover
`else
`define ACK_CHECK assert
`endif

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
  localparam ACK_COST = 4;  // added to that bound by an ACK during the wait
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
      free_in_range : `ACK_CHECK (7'(acked - acked_prev) <= rep_out_prev);
    end
    if (acked_moved && acked == watch_seq) begin
      free_covered : `ACK_CHECK (watch_seen[p_tx_prev]);
    end
    if (checking && !free_busy && acked == watch_seq && watch_reported) begin
      free_exact_data : `ACK_CHECK (u_retry.data_free_reg == watch_data_after);
      free_exact_bc : `ACK_CHECK (u_retry.bc_free_reg == watch_bc_after);
      free_exact_fct : `ACK_CHECK (u_retry.fct_free_reg == watch_fct_after);
    end
  end

  // (2) WINDOW
  always @* begin
    if (checking) begin
      window_started : `ACK_CHECK (7'(snc_tx - acked) <= 7'(WINDOW));
      window_reported : `ACK_CHECK (rep_out <= 7'(WINDOW));
      window_outstanding : `ACK_CHECK (outstanding <= 7'(WINDOW));
    end
  end

  // (3) FEEDBACK TAKEN WITH THE WRONG POLARITY CHANGES NOTHING
  reg wrong_taken_prev;

  always @(posedge clk) begin
    wrong_taken_prev <= !link_clear && u_retry.take_fb && (u_retry.take_pol != p_tx);
  end

  always @* begin
    if (wrong_taken_prev && !link_clear) begin
      wrong_pol_acked : `ACK_CHECK (acked == acked_prev);
      wrong_pol_free : `ACK_CHECK (!free_busy);
      wrong_pol_req : `ACK_CHECK (rp_req == rp_req_prev);
      wrong_pol_p_tx : `ACK_CHECK (p_tx == p_tx_prev);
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
      nack_wait : `ACK_CHECK (nack_age < 4'(NACK_WAIT));
    end
    if (!link_clear && nack_valid_prev) begin
      nack_requests : `ACK_CHECK (rp_req);
    end
  end

  // Polarity: p_tx toggles in the cycle after rp_start and holds to the end of the replay
  reg replay_pol;

  always @(posedge clk) begin
    if (rp_start_prev) replay_pol <= p_tx;
  end

  always @* begin
    if (checking && rp_start_prev) begin
      replay_toggles : `ACK_CHECK (p_tx != p_tx_prev);
    end
    if (checking && rp_active && !rp_start_prev) begin
      replay_holds_pol : `ACK_CHECK (p_tx == replay_pol);
    end
  end

  // (5) The first group of a replay is offered within a bound after rp_start, unless the
  // replay ends first because nothing is outstanding or a NACK restarts it. An ACK that
  // frees the item the walk is looking at sends the walk back to acked, so the bound grows
  // by ACK_COST for every move of acked during the wait.
  reg [5:0] first_wait;
  reg [5:0] first_limit;
  reg first_due;

  always @(posedge clk) begin
    if (link_clear) begin
      first_due <= 1'b0;
    end else if (rp_start) begin
      first_due   <= 1'b1;
      first_wait  <= 6'd0;
      first_limit <= 6'(FIRST_WAIT);
    end else if (!rp_active || rp_valid || rp_req) begin
      first_due <= 1'b0;
    end else if (first_due) begin
      if (first_wait != 6'd63) first_wait <= first_wait + 6'd1;
      if (acked_moved && first_limit < 6'd60) first_limit <= first_limit + 6'(ACK_COST);
    end
  end

`ifdef RETRY_FORMAL_FIRST
  always @* begin
    if (checking && first_due) begin
      replay_first : assert (first_wait < first_limit);
    end
  end
`endif

  // ---------------------------------------------------------------------------------------
  // HELPER INVARIANTS
  // Reset copies agree with the wrapper's view of the resets.
  always @* begin
    if (!first_cycle) begin
      copy_rst : `ACK_CHECK (u_retry.rst_copy_n == {5{!second_cycle}});
      copy_link : `ACK_CHECK (u_retry.link_copy == {5{link_reset_seen}});
      copy_rst_replay : `ACK_CHECK (u_retry.u_replay.rst_copy_n == {3{!second_cycle}});
      copy_link_replay : `ACK_CHECK (u_retry.u_replay.link_copy == {3{link_reset_seen}});
    end
    if (!first_cycle && !second_cycle) begin
      framer_count : `ACK_CHECK (started_count <= 2'(STARTED_MAX));
      framer_body : `ACK_CHECK (head_body <= 3'(BODY_MAX) && (head_open || head_body == 3'd0));
      framer_kind : `ACK_CHECK ((started_count <= 2'd0 || started_kind[0] != 2'd3) &&
                            (started_count <= 2'd1 || started_kind[1] != 2'd3) &&
                            (started_count <= 2'd2 || started_kind[2] != 2'd3));
    end
    if (checking) begin
      // Pointers after the intake stage and at the port
      intake_data : `ACK_CHECK (u_retry.data_wr_reg == data_wr_prev);
      intake_bc : `ACK_CHECK (u_retry.bc_wr_reg == bc_wr_prev);
      intake_fct : `ACK_CHECK (u_retry.fct_wr_reg == fct_wr_prev);
      intake_rep : `ACK_CHECK (u_retry.data_rep_reg == data_rep_prev);
      intake_end : `ACK_CHECK (u_retry.data_end_reg == data_rep_prev);
      intake_last : `ACK_CHECK (u_retry.last_rep_reg == last_rep_prev);
      port_data : `ACK_CHECK (u_retry.port_data_reg == ghost_data_wr);
      port_bc : `ACK_CHECK (u_retry.port_bc_reg == ghost_bc_wr);
      port_fct : `ACK_CHECK (u_retry.port_fct_reg == ghost_fct_wr);
      port_rep : `ACK_CHECK (u_retry.port_rep_reg == last_rep);
      acked_copy : `ACK_CHECK (u_retry.acked_copy_reg == acked);
      walk_state : `ACK_CHECK (u_retry.u_replay.state_reg <= 3'd5 &&
                               (u_retry.u_replay.state_reg == 3'd0 ? !rp_active && !rp_req : rp_req || rp_active));
      // The watched item's row and the feedback words waiting for layer 1
      if (watch_reported && !watch_written) begin
        // No item has wrapped round to sequence 0 since link reset
        watch_standin : `ACK_CHECK (watch_seq == 7'd0 && watch_data_after == '0 &&
                                watch_bc_after == '0 && watch_fct_after == '0 && acked <= last_rep);
      end
      if (watch_written) begin
        watch_reported_too : `ACK_CHECK (watch_reported);
      end
      if (watch_in_unit) begin
        watch_row_free : `ACK_CHECK (watch_row[FREE_W-1:0] ==
                                 {watch_data_after, watch_bc_after, watch_fct_after});
        watch_row_kind : `ACK_CHECK (watch_row[ROW_W-1-:2] == watch_kind);
      end
      if (u_retry.fb_in_valid_reg && u_retry.fb_in_seq_reg == watch_seq) begin
        watch_fb_in : `ACK_CHECK (watch_seen[u_retry.fb_in_pol_reg]);
      end
      if (u_retry.pend_ack_reg && u_retry.pend_ack_seq_reg == watch_seq) begin
        watch_pend_ack : `ACK_CHECK (watch_seen[u_retry.pend_ack_pol_reg]);
      end
      if (u_retry.pend_nack_reg && u_retry.pend_nack_seq_reg == watch_seq) begin
        watch_pend_nack : `ACK_CHECK (watch_seen[u_retry.pend_nack_pol_reg]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // (4) REPLAY ORDER AND CONTENT
  // The replay is checked in two halves. The walk must issue the items after acked in
  // sequence order, whole, up to the newest item, with the pointers the framer wrote. Each
  // issued group must then leave the pipeline unchanged and in issue order, which is shown
  // for one group the solver picks at its issue.
`ifdef RETRY_FORMAL_REPLAY
  localparam ADDR_W = DPTR_W - 1;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SEEK = 3'd1;
  localparam [2:0] ST_LOOK = 3'd2;
  localparam [2:0] ST_DATA = 3'd3;
  localparam [2:0] ST_ONE = 3'd4;
  localparam [2:0] ST_WAIT = 3'd5;
  localparam [2:0] AT_NONE = 3'd0;
  localparam [2:0] AT_S1 = 3'd1;
  localparam [2:0] AT_S2 = 3'd2;
  localparam [2:0] AT_FIFO = 3'd3;
  localparam [2:0] AT_SKID = 3'd4;
  localparam [2:0] AT_OUT = 3'd5;

  wire pick_track = pick[31];

  // MIRRORS
  // The seq table, the broadcast and token rows and the data store as the framer wrote
  // them, each written in the cycle the unit writes its own. Rows and entries written
  // since link reset are marked valid.
  reg [1:0] rep_valid_d;
  reg [ROW_W-1:0] rep_row_d[2];
  reg [SEQ_W-1:0] rep_seq_d[2];
  reg bc_write_d;
  reg [BPTR_W-1:0] bc_ptr_d;
  reg [SEQ_W-1:0] bc_seq_d;
  reg fct_write_d;
  reg [FPTR_W-1:0] fct_ptr_d;
  reg [SEQ_W-1:0] fct_seq_d;
  reg [2:0] mem_count_d[2];
  reg [DPTR_W-1:0] mem_base_d[2];
  reg [`YSL_BEAT_ENTRY_W-1:0] mem_entry_d[2];

  wire [DPTR_W-1:0] data_after0 = head_data ? data_rep_next : ghost_data_rep;
  wire [BPTR_W-1:0] bc_after0 = ghost_bc_wr + BPTR_W'(bc_reported[0]);
  wire [FPTR_W-1:0] fct_after0 = ghost_fct_wr + FPTR_W'(fct_reported[0]);
  wire [BPTR_W-1:0] bc_after1 = bc_after0 + BPTR_W'(bc_reported[1]);
  wire [FPTR_W-1:0] fct_after1 = fct_after0 + FPTR_W'(fct_reported[1]);

  always @(posedge clk) begin
    rep_valid_d <= link_clear ? 2'b00 : item_valid;
    rep_row_d[0] <= {started_kind[0], data_after0, bc_after0, fct_after0};
    rep_row_d[1] <= {started_kind[1], data_rep_next, bc_after1, fct_after1};
    rep_seq_d[0] <= last_rep + 7'd1;
    rep_seq_d[1] <= last_rep + 7'd2;
    bc_write_d <= !link_clear && st_bc_wr;
    bc_ptr_d <= link_clear ? '0 : ghost_bc_wr;
    bc_seq_d <= bc_seq;
    fct_write_d <= !link_clear && st_fct_wr;
    fct_ptr_d <= link_clear ? '0 : ghost_fct_wr;
    fct_seq_d <= fct_seq;
    mem_count_d[0] <= link_clear ? 3'd0 : write_total;
    mem_base_d[0] <= link_clear ? '0 : ghost_data_wr;
    mem_entry_d[0] <= st_wr_entry;
    mem_count_d[1] <= link_clear ? 3'd0 : mem_count_d[0];
    mem_base_d[1] <= link_clear ? '0 : mem_base_d[0];
    mem_entry_d[1] <= mem_entry_d[0];
  end

  reg [ROW_W-1:0] m_row[SEQ_ROWS];
  reg [SEQ_W-1:0] m_row_seq[SEQ_ROWS];
  reg [SEQ_ROWS-1:0] m_row_valid;
  reg [SEQ_W+63:0] m_bc[BC_ROWS];
  reg [BC_ROWS-1:0] m_bc_valid;
  reg [SEQ_W+3:0] m_fct[FCT_ROWS];
  reg [FCT_ROWS-1:0] m_fct_valid;
  reg [ENTRY_W-1:0] m_mem[STORE_WORDS];
  reg [STORE_WORDS-1:0] m_mem_valid;

  always @(posedge clk) begin
    for (int row = 0; row < SEQ_ROWS; row++) begin
      if (rep_valid_d[1] && rep_seq_d[1][ROW_BITS-1:0] == ROW_BITS'(row)) begin
        m_row[row] <= rep_row_d[1];
        m_row_seq[row] <= rep_seq_d[1];
        m_row_valid[row] <= 1'b1;
      end else if (rep_valid_d[0] && rep_seq_d[0][ROW_BITS-1:0] == ROW_BITS'(row)) begin
        m_row[row] <= rep_row_d[0];
        m_row_seq[row] <= rep_seq_d[0];
        m_row_valid[row] <= 1'b1;
      end
    end
    if (bc_write_d) begin
      m_bc[bc_ptr_d[BPTR_W-2:0]] <= {bc_seq_d, 25'd0, bc_seq_d, 25'd0, bc_seq_d};
      m_bc_valid[bc_ptr_d[BPTR_W-2:0]] <= 1'b1;
    end
    if (fct_write_d) begin
      m_fct[fct_ptr_d[FPTR_W-2:0]] <= {fct_seq_d, fct_seq_d[3:0]};
      m_fct_valid[fct_ptr_d[FPTR_W-2:0]] <= 1'b1;
    end
    for (int slot = 0; slot < 4; slot++) begin
      if (3'(slot) < mem_count_d[1]) begin
        m_mem[ADDR_W'(mem_base_d[1] + DPTR_W'(slot))] <= mem_entry_d[1][slot*ENTRY_W+:ENTRY_W];
        m_mem_valid[ADDR_W'(mem_base_d[1] + DPTR_W'(slot))] <= 1'b1;
      end
    end
    if (link_clear) begin
      m_row_valid <= '0;
      m_bc_valid <= '0;
      m_fct_valid <= '0;
      m_mem_valid <= '0;
    end
  end

  // Data store entries as the unit holds them
  wire [ENTRY_W-1:0] ram_word[STORE_WORDS];

  for (genvar address = 0; address < STORE_WORDS; address++) begin : g_ram_word
    assign ram_word[address] =
        u_retry.g_bank[address % 4].u_ram.g_flop.g_row[address / 4].data_reg;
  end

  // Bank registers in front of the macros
  wire [3:0] bank_write;
  wire [ADDR_W-3:0] bank_row[4];
  wire [ENTRY_W-1:0] bank_wdata[4];

  for (genvar bank = 0; bank < 4; bank++) begin : g_bank_write
    assign bank_write[bank] = u_retry.g_bank[bank].ram_en_reg && u_retry.g_bank[bank].ram_we_reg;
    assign bank_row[bank] = u_retry.g_bank[bank].ram_addr_reg;
    assign bank_wdata[bank] = u_retry.g_bank[bank].ram_wdata_reg;
  end

  // The writes waiting in the bank registers are the framer's writes of two cycles before
  reg [3:0] bank_expect;

  always @* begin
    bank_expect = 4'b0000;
    for (int slot = 0; slot < 4; slot++) begin
      if (3'(slot) < mem_count_d[1]) bank_expect[2'(mem_base_d[1] + DPTR_W'(slot))] = 1'b1;
    end
  end

  for (genvar slot = 0; slot < 4; slot++) begin : g_bank_check
    wire [DPTR_W-1:0] address = mem_base_d[1] + DPTR_W'(slot);

    always @* begin
      if (!link_clear && 3'(slot) < mem_count_d[1]) begin
        bank_pending : `WALK_CHECK (bank_row[address[1:0]] == address[ADDR_W-1:2] &&
                                    bank_wdata[address[1:0]] == mem_entry_d[1][slot*ENTRY_W+:ENTRY_W]);
      end
    end
  end

  always @* begin
    if (!link_clear) begin
      bank_writes : `WALK_CHECK (bank_write == bank_expect);
    end
  end

  // Item pointers from the mirror, with the empty stores of link init for an item not held
  function automatic intact(input [SEQ_W-1:0] seq);
    intact = m_row_valid[seq[ROW_BITS-1:0]] && m_row_seq[seq[ROW_BITS-1:0]] == seq;
  endfunction

  function automatic [1:0] kind_of(input [SEQ_W-1:0] seq);
    kind_of = m_row[seq[ROW_BITS-1:0]][ROW_W-1-:2];
  endfunction

  function automatic [DPTR_W-1:0] data_of(input [SEQ_W-1:0] seq);
    data_of = intact(seq) ? m_row[seq[ROW_BITS-1:0]][FREE_W-1-:DPTR_W] : '0;
  endfunction

  function automatic [BPTR_W-1:0] bc_of(input [SEQ_W-1:0] seq);
    bc_of = intact(seq) ? m_row[seq[ROW_BITS-1:0]][FPTR_W+:BPTR_W] : '0;
  endfunction

  function automatic [FPTR_W-1:0] fct_of(input [SEQ_W-1:0] seq);
    fct_of = intact(seq) ? m_row[seq[ROW_BITS-1:0]][FPTR_W-1:0] : '0;
  endfunction

  // Item 0 stands for the empty stores of link init until an item 0 is reported
  reg wrapped;

  always @(posedge clk) begin
    if (link_clear) wrapped <= 1'b0;
    else if ((item_valid[0] && item_seq[6:0] == 7'd0) || (item_valid[1] && item_seq[13:7] == 7'd0))
      wrapped <= 1'b1;
  end

  function automatic held(input [SEQ_W-1:0] seq);
    held = intact(seq) || (seq == 7'd0 && !wrapped);
  endfunction

  // The row of an item follows from the row before it and its kind
  function automatic consistent(input [SEQ_W-1:0] seq);
    reg [SEQ_W-1:0] prev;
    prev = seq - 7'd1;
    case (kind_of(seq))
      `YSL_ITEM_DATA:
      consistent = bc_of(seq) == bc_of(prev) && fct_of(seq) == fct_of(prev) &&
          DPTR_W'(data_of(seq) - data_of(prev)) >= DPTR_W'(3);
      `YSL_ITEM_BC:
      consistent = data_of(seq) == data_of(prev) && fct_of(seq) == fct_of(prev) &&
          bc_of(seq) == bc_of(prev) + 1'b1 && m_bc_valid[bc_of(prev)[BPTR_W-2:0]] &&
          m_bc[bc_of(prev)[BPTR_W-2:0]][64+:SEQ_W] == seq;
      `YSL_ITEM_FCT:
      consistent = data_of(seq) == data_of(prev) && bc_of(seq) == bc_of(prev) &&
          fct_of(seq) == fct_of(prev) + 1'b1 && m_fct_valid[fct_of(prev)[FPTR_W-2:0]] &&
          m_fct[fct_of(prev)[FPTR_W-2:0]][4+:SEQ_W] == seq;
      default: consistent = 1'b0;
    endcase
  endfunction

  reg [DPTR_W-1:0] data_wr_prev2;  // entries the mirror holds

  always @(posedge clk) data_wr_prev2 <= link_clear ? '0 : data_wr_prev;

  wire [DPTR_W-1:0] data_free = u_retry.data_free_reg;
  wire [BPTR_W-1:0] bc_free = u_retry.bc_free_reg;
  wire [FPTR_W-1:0] fct_free = u_retry.fct_free_reg;
  wire [1:0] bc_started = 2'(started_count > 2'd0 && started_kind[0] == `YSL_ITEM_BC) +
      2'(started_count > 2'd1 && started_kind[1] == `YSL_ITEM_BC) +
      2'(started_count > 2'd2 && started_kind[2] == `YSL_ITEM_BC);
  wire [1:0] fct_started = 2'(started_count > 2'd0 && started_kind[0] == `YSL_ITEM_FCT) +
      2'(started_count > 2'd1 && started_kind[1] == `YSL_ITEM_FCT) +
      2'(started_count > 2'd2 && started_kind[2] == `YSL_ITEM_FCT);
  wire [11:0] data_owed = 12'(data_used) + 12'(st_pend_data);
  wire [7:0] bc_owed = 8'(bc_used) + 8'(bc_started);
  wire [7:0] fct_owed = 8'(fct_used) + 8'(fct_started);

  // WALK
  wire [2:0] walk = u_retry.u_replay.state_reg;
  wire [SEQ_W-1:0] walk_seq = u_retry.u_replay.issue_seq_reg;
  wire [DPTR_W-1:0] walk_data = u_retry.u_replay.issue_data_reg;
  wire [BPTR_W-1:0] walk_bc = u_retry.u_replay.issue_bc_reg;
  wire [FPTR_W-1:0] walk_fct = u_retry.u_replay.issue_fct_reg;
  wire issue_data = u_retry.u_replay.issue_data;
  wire issue_one = u_retry.u_replay.issue_one;
  wire issue_any = issue_data || issue_one;
  wire flush = u_retry.u_replay.flush[2];
  wire walk_placed = walk == ST_LOOK || walk == ST_DATA || walk == ST_ONE || walk == ST_WAIT;
  wire [SEQ_W-1:0] walk_prev = walk_seq - 7'd1;
  wire [DPTR_W-1:0] walk_done = walk_data - data_of(walk_prev);  // entries of the item issued
  wire [DPTR_W-1:0] item_len = data_of(walk_seq) - data_of(walk_prev);
  wire [2:0] group_num = issue_data ? u_retry.u_replay.data_num : 3'd1;

  // Issue checker: what has been issued since the pipeline was last flushed
  reg issued_any;
  reg [SEQ_W-1:0] issued_seq;  // item of the newest group
  reg [DPTR_W-1:0] issued_entries;  // its entries issued so far
  reg issued_whole;
  reg [SEQ_W-1:0] issued_base;  // acked when the walk first looked

  // All items between the newest issued one and seq are acknowledged
  wire walk_next_ok = issued_any ?
      (issued_whole && (walk_seq == issued_seq + 7'd1 ||
                        7'(walk_prev - issued_base) <= 7'(acked - issued_base))) :
      (7'(walk_prev - issued_base) <= 7'(acked - issued_base));
  wire starts_item = issue_one || walk_done == '0;

  always @(posedge clk) begin
    if (link_clear || flush) begin
      issued_any <= 1'b0;
      issued_whole <= 1'b1;
    end else if (issue_any) begin
      issued_any <= 1'b1;
      issued_seq <= walk_seq;
      issued_entries <= issue_data ? walk_done + DPTR_W'(group_num) : '0;
      issued_whole <= issue_one || (walk_done + DPTR_W'(group_num) == item_len);
    end
    if (u_retry.u_replay.seek && !issued_any) issued_base <= u_retry.acked_copy_reg;
  end

  always @* begin
    if (checking && !flush && issue_any) begin
      issue_held : `WALK_CHECK (intact(walk_seq) && held(walk_prev));
      issue_reported : `WALK_CHECK (7'(walk_seq - issued_base) <= 7'(u_retry.last_rep_reg - issued_base) &&
                                    walk_seq != issued_base);
      if (starts_item) begin
        issue_in_order : `WALK_CHECK (walk_next_ok);
      end else begin
        issue_continues : `WALK_CHECK (issued_any && !issued_whole && issued_seq == walk_seq &&
                                  issued_entries == walk_done);
      end
      if (issue_data) begin
        issue_kind_data : `WALK_CHECK (kind_of(walk_seq) == `YSL_ITEM_DATA);
        issue_in_item : `WALK_CHECK (walk_done + DPTR_W'(group_num) <= item_len);
      end else begin
        issue_kind_one : `WALK_CHECK (kind_of(walk_seq) != `YSL_ITEM_DATA &&
                                 u_retry.u_replay.one_bc_reg == (kind_of(walk_seq) == `YSL_ITEM_BC));
        issue_bc_row : `WALK_CHECK (!u_retry.u_replay.one_bc_reg ||
                               (m_bc_valid[walk_bc[BPTR_W-2:0]] && walk_bc == bc_of(walk_prev) &&
                                m_bc[walk_bc[BPTR_W-2:0]][64+:SEQ_W] == walk_seq));
        issue_fct_row : `WALK_CHECK (u_retry.u_replay.one_bc_reg ||
                                (m_fct_valid[walk_fct[FPTR_W-2:0]] && walk_fct == fct_of(walk_prev) &&
                                 m_fct[walk_fct[FPTR_W-2:0]][4+:SEQ_W] == walk_seq));
      end
    end
  end

`ifdef RETRY_FORMAL_TRACK
  // TRACKED GROUP
  reg [2:0] track_at;
  reg [1:0] track_row;  // FIFO row
  reg [7:0] track_order;  // groups issued before it since the flush
  reg [2:0] track_num;
  reg [ENTRY_W-1:0] track_entry[4];
  reg [7:0] issue_count;
  reg [7:0] take_count;

  wire replay_take = rp_valid && rp_ready;
  reg rp_active_prev;

  always @(posedge clk) rp_active_prev <= rp_active;

  wire [1:0] fifo_rd = u_retry.u_replay.fifo_rd_reg[1:0];
  wire [1:0] fifo_wr = u_retry.u_replay.fifo_wr_reg;
  wire [2:0] fifo_count = u_retry.u_replay.fifo_count_reg;
  wire fifo_pop = u_retry.u_replay.fifo_pop;
  wire out_free = u_retry.u_replay.out_free;
  wire out_full = u_retry.u_replay.out_full_reg;
  wire skid_full = u_retry.u_replay.skid_full_reg;
  wire s1_valid = u_retry.u_replay.s1_valid_reg;
  wire s2_valid = u_retry.u_replay.s2_valid_reg;

  wire [SEQ_W+63:0] bc_message = m_bc[walk_bc[BPTR_W-2:0]];
  wire [SEQ_W+3:0] fct_token = m_fct[walk_fct[FPTR_W-2:0]];
  reg [ENTRY_W-1:0] group_entry[4];

  always @* begin
    for (int slot = 0; slot < 4; slot++) begin
      group_entry[slot] = m_mem[ADDR_W'(walk_data + DPTR_W'(slot))];
    end
    if (issue_one && u_retry.u_replay.one_bc_reg) begin
      group_entry[0] = {`YSL_K_CTRL, 16'h0000, `YSL_FRM_SBF, `YSL_KS_FRM};
      group_entry[1] = {`YSL_K_DATA, bc_message[31:0]};
      group_entry[2] = {`YSL_K_DATA, bc_message[63:32]};
      group_entry[3] = {`YSL_K_CTRL, 16'h0000, 1'b0, bc_message[64+:SEQ_W], `YSL_KS_EBF};
    end else if (issue_one) begin
      group_entry[0] = {`YSL_K_CTRL, 8'h00, 1'b0, fct_token[4+:SEQ_W], `YSL_SCW_FCT, fct_token[3:0],
                        `YSL_KS_SCW};
    end
  end

  wire [2:0] track_num_next = issue_data ? u_retry.u_replay.data_num :
      u_retry.u_replay.one_bc_reg ? 3'd4 : 3'd1;

  always @(posedge clk) begin
    if (link_clear || flush) begin
      track_at <= AT_NONE;
      issue_count <= 8'd0;
      take_count <= 8'd0;
    end else begin
      issue_count <= issue_count + 8'(issue_any);
      take_count <= take_count + 8'(replay_take);
      case (track_at)
        AT_NONE: begin
          if (issue_any && pick_track) begin
            track_at <= AT_S1;
            track_order <= issue_count;
            track_num <= track_num_next;
            for (int slot = 0; slot < 4; slot++) track_entry[slot] <= group_entry[slot];
          end
        end
        AT_S1: track_at <= AT_S2;
        AT_S2: begin
          track_at  <= AT_FIFO;
          track_row <= fifo_wr;
        end
        AT_FIFO: begin
          if (fifo_pop && fifo_rd == track_row) track_at <= out_free ? AT_OUT : AT_SKID;
        end
        AT_SKID: begin
          if (out_free) track_at <= AT_OUT;
        end
        AT_OUT: begin
          if (replay_take) track_at <= AT_NONE;
        end
        default: ;
      endcase
    end
  end

  wire [`YSL_BEAT_ENTRY_W+3+12-1:0] track_fifo_row = u_retry.u_replay.fifo_row[track_row];
  wire [1:0] track_rot = track_fifo_row[`YSL_BEAT_ENTRY_W+3+:2];
  wire [7:0] in_flight = 8'(s1_valid) + 8'(s2_valid) + 8'(fifo_count) + 8'(skid_full) + 8'(out_full);
  reg [7:0] track_ahead;

  always @* begin
    case (track_at)
      AT_S1: track_ahead = 8'(s2_valid) + 8'(fifo_count) + 8'(skid_full) + 8'(out_full);
      AT_S2: track_ahead = 8'(fifo_count) + 8'(skid_full) + 8'(out_full);
      AT_FIFO: track_ahead = 8'(2'(track_row - fifo_rd)) + 8'(skid_full) + 8'(out_full);
      AT_SKID: track_ahead = 8'(out_full);
      default: track_ahead = 8'd0;
    endcase
  end

  always @* begin
    if (checking && track_at == AT_OUT && replay_take) begin
      track_in_order : `PIPE_CHECK (take_count == track_order);
      track_size : `PIPE_CHECK (rp_num == track_num);
    end
  end

  for (genvar slot = 0; slot < 4; slot++) begin : g_track_slot
    always @* begin
      if (checking && 3'(slot) < track_num) begin
        if (track_at == AT_OUT && replay_take) begin
          track_content : `PIPE_CHECK (rp_data[slot*ENTRY_W+:ENTRY_W] == track_entry[slot]);
        end
        if (track_at == AT_FIFO) begin
          track_fifo_entry : `PIPE_CHECK (
              track_fifo_row[2'(track_rot+2'(slot))*ENTRY_W+:ENTRY_W] == track_entry[slot]);
        end
        if (track_at == AT_SKID) begin
          track_skid_entry : `PIPE_CHECK (
              u_retry.u_replay.skid_data_reg[slot*ENTRY_W+:ENTRY_W] == track_entry[slot]);
        end
        if (track_at == AT_OUT) begin
          track_out_entry : `PIPE_CHECK (rp_data[slot*ENTRY_W+:ENTRY_W] == track_entry[slot]);
        end
      end
    end
  end

`endif

`ifdef RETRY_FORMAL_TRACK
  // Completion: the replay ends with every issued group taken and the newest item sent.
  // This is checked in the cycle the walk drains, before a NACK taken in that cycle can
  // flush it.
  always @* begin
    if (!link_clear && rp_active && u_retry.u_replay.drained) begin
      replay_drained : `PIPE_CHECK (issue_count == take_count + 8'(replay_take));
      replay_complete : `PIPE_CHECK (acked == last_rep ||
                                (issued_any && issued_seq == last_rep && issued_whole));
    end
    if (checking && replay_take) begin
      replay_in_replay : `PIPE_CHECK (rp_active);
    end
  end

`endif

  // Helper invariants of the replay
  always @* begin
    if (!link_clear) begin
      // Stores are never overfilled
      store_data : `WALK_CHECK (data_owed <= 12'(STORE_WORDS));
      store_bc : `WALK_CHECK (bc_owed <= 8'(BC_ROWS));
      store_fct : `WALK_CHECK (fct_owed <= 8'(FCT_ROWS));
      if (st_room_data) store_data_room : `WALK_CHECK (data_owed <= 12'(STORE_WORDS - FRAME_MAX));
      if (st_room_bc) store_bc_room : `WALK_CHECK (bc_owed < 8'(BC_ROWS));
      if (st_room_fct) store_fct_room : `WALK_CHECK (fct_owed < 8'(FCT_ROWS));
      store_order : `WALK_CHECK (DPTR_W'(u_retry.data_rep_reg - data_free) <=
                            DPTR_W'(u_retry.data_wr_reg - data_free) &&
                            DPTR_W'(ghost_data_rep - data_free) <= DPTR_W'(ghost_data_wr - data_free) &&
                            DPTR_W'(u_retry.data_wr_reg - data_free) <=
                            DPTR_W'(ghost_data_wr - data_free) &&
                            DPTR_W'(data_wr_prev2 - data_free) <= DPTR_W'(u_retry.data_wr_reg - data_free));
      if (!wrapped) begin
        held_no_wrap : `WALK_CHECK (acked <= u_retry.last_rep_reg && u_retry.last_rep_reg <= last_rep);
      end
      if (held(u_retry.last_rep_reg)) begin
        held_newest : `WALK_CHECK (data_of(u_retry.last_rep_reg) == u_retry.data_rep_reg &&
                              bc_of(u_retry.last_rep_reg) == u_retry.bc_wr_reg &&
                              fct_of(u_retry.last_rep_reg) == u_retry.fct_wr_reg);
      end
      // Free pointers and the items held
      if (!free_busy) begin
        free_rows : `WALK_CHECK (held(acked) && data_free == data_of(acked) && bc_free == bc_of(acked) &&
                            fct_free == fct_of(acked));
      end
      wr_low : `WALK_CHECK (u_retry.g_bank[0].wr_low_reg == u_retry.data_wr_reg[1:0] &&
                       u_retry.g_bank[1].wr_low_reg == u_retry.data_wr_reg[1:0] &&
                       u_retry.g_bank[2].wr_low_reg == u_retry.data_wr_reg[1:0] &&
                       u_retry.g_bank[3].wr_low_reg == u_retry.data_wr_reg[1:0]);
      // Walk
      framer_entries : `WALK_CHECK (DPTR_W'(ghost_data_wr - ghost_data_rep) ==
                                    (head_open ? DPTR_W'(head_body) : '0));
      // Delayed framer writes against the unit's intake stage
      mirror_intake : `WALK_CHECK (rep_valid_d == u_retry.in_item_valid_reg &&
                                   (!rep_valid_d[0] || rep_seq_d[0] == u_retry.last_rep_reg + 7'd1) &&
                                   (!rep_valid_d[1] || rep_seq_d[1] == u_retry.last_rep_reg + 7'd2) &&
                                   (!rep_valid_d[0] || rep_row_d[0] == u_retry.row_in0) &&
                                   (!rep_valid_d[1] || rep_row_d[1] == u_retry.row_in1) &&
                                   bc_write_d == u_retry.in_bc_wr_reg &&
                                   bc_ptr_d == u_retry.bc_wr_reg &&
                                   fct_write_d == u_retry.in_fct_wr_reg &&
                                   fct_ptr_d == u_retry.fct_wr_reg &&
                                   mem_base_d[0] == u_retry.data_wr_reg &&
                                   mem_count_d[0] == u_retry.write_count &&
                                   mem_base_d[1] == data_wr_prev2);
      // The framer starts, writes and reports nothing from its replay decision on
      if (rp_active || replay_decided) begin
        framer_quiet : `WALK_CHECK (started_count == 2'd0 && head_body == 3'd0 &&
                                    u_retry.in_item_valid_reg == 2'b00 &&
                                    u_retry.in_wr_en_reg == 4'b0000 && !u_retry.in_bc_wr_reg &&
                                    !u_retry.in_fct_wr_reg);
      end
      if (rp_active) begin
        store_quiet : `WALK_CHECK (mem_count_d[0] == 3'd0 && mem_count_d[1] == 3'd0 &&
                                   !(u_retry.g_bank[0].ram_en_reg && u_retry.g_bank[0].ram_we_reg) &&
                                   !(u_retry.g_bank[1].ram_en_reg && u_retry.g_bank[1].ram_we_reg) &&
                                   !(u_retry.g_bank[2].ram_en_reg && u_retry.g_bank[2].ram_we_reg) &&
                                   !(u_retry.g_bank[3].ram_en_reg && u_retry.g_bank[3].ram_we_reg) &&
                                   !bc_write_d && !fct_write_d && rep_valid_d == 2'b00);
      end
      if (walk_placed && rp_req && !free_busy) begin
        walk_hold_base : `WALK_CHECK (issued_base == acked);
      end
      if (walk_placed) begin
        walk_range : `WALK_CHECK (7'(u_retry.last_rep_reg - issued_base) <= 7'(WINDOW) &&
                             7'(walk_prev - issued_base) <= 7'(u_retry.last_rep_reg - issued_base) &&
                             7'(acked - issued_base) <= 7'(u_retry.last_rep_reg - issued_base) &&
                             (!issued_any || (issued_seq != issued_base &&
                              7'(issued_seq - issued_base) <= 7'(walk_seq - issued_base) &&
                              7'(issued_seq - issued_base) <= 7'(u_retry.last_rep_reg - issued_base))) &&
                             (walk == ST_LOOK || walk == ST_WAIT ||
                              (walk_seq != issued_base &&
                               7'(walk_seq - issued_base) <= 7'(u_retry.last_rep_reg - issued_base))));
        walk_row : `WALK_CHECK (u_retry.u_replay.look_onehot_reg ==
                           SEQ_ROWS'(1) << walk_seq[ROW_BITS-1:0]);
        walk_prev_held : `WALK_CHECK (held(walk_prev));
        walk_pointers : `WALK_CHECK (walk_bc == bc_of(walk_prev) && walk_fct == fct_of(walk_prev));
        if (walk != ST_DATA) begin
          walk_data_at : `WALK_CHECK (walk_data == data_of(walk_prev));
        end
        if (walk == ST_DATA || walk == ST_ONE) begin
          walk_item_held : `WALK_CHECK (intact(walk_seq) && consistent(walk_seq));
        end
        if (walk == ST_DATA) begin
          walk_data_kind : `WALK_CHECK (kind_of(walk_seq) == `YSL_ITEM_DATA);
          walk_left : `WALK_CHECK (DPTR_W'(u_retry.u_replay.left_reg) ==
                              DPTR_W'(data_of(walk_seq) - walk_data) &&
                              walk_done <= item_len && item_len >= DPTR_W'(3));
        end
        if (walk == ST_ONE) begin
          walk_one_kind : `WALK_CHECK (kind_of(walk_seq) != `YSL_ITEM_DATA &&
                                  u_retry.u_replay.one_bc_reg ==
                                  (kind_of(walk_seq) == `YSL_ITEM_BC));
          walk_one_bc : `WALK_CHECK (!u_retry.u_replay.one_bc_reg ||
                                (m_bc_valid[walk_bc[BPTR_W-2:0]] &&
                                 m_bc[walk_bc[BPTR_W-2:0]][64+:SEQ_W] == walk_seq));
          walk_one_fct : `WALK_CHECK (u_retry.u_replay.one_bc_reg ||
                                 (m_fct_valid[walk_fct[FPTR_W-2:0]] &&
                                  m_fct[walk_fct[FPTR_W-2:0]][4+:SEQ_W] == walk_seq));
        end
        if (walk != ST_DATA || walk_done == '0) begin
          walk_at_item : `WALK_CHECK (walk_next_ok);
        end else begin
          walk_in_item : `WALK_CHECK (issued_any && !issued_whole && issued_seq == walk_seq &&
                                 issued_entries == walk_done);
        end
      end
`ifdef RETRY_FORMAL_TRACK
      // Pipeline and the tracked group
      pipe_count : `PIPE_CHECK (fifo_count <= 3'd4 && 2'(fifo_wr - fifo_rd) == fifo_count[1:0] &&
                           u_retry.u_replay.fifo_rd_reg == {6{fifo_rd}} &&
                           8'(s1_valid) + 8'(s2_valid) + 8'(fifo_count) <= 8'd4);
      pipe_flags : `PIPE_CHECK ((!skid_full || out_full) && (!rp_valid || out_full) &&
                           u_retry.u_replay.skid_pick_reg == {3{skid_full}});
      pipe_groups : `PIPE_CHECK (8'(issue_count - take_count) == in_flight);
      if (track_at != AT_NONE) begin
        track_place : `PIPE_CHECK (track_at <= AT_OUT && 8'(track_order - take_count) == track_ahead &&
                              (track_at != AT_S1 || s1_valid) && (track_at != AT_S2 || s2_valid) &&
                              (track_at != AT_SKID || skid_full) && (track_at != AT_OUT || out_full));
      end
      if (track_at == AT_FIFO) begin
        track_in_fifo : `PIPE_CHECK (fifo_count == 3'd4 || 3'(2'(track_row - fifo_rd)) < fifo_count);
        track_fifo_num : `PIPE_CHECK (track_fifo_row[`YSL_BEAT_ENTRY_W+:3] == track_num &&
                                 track_fifo_row[`YSL_BEAT_ENTRY_W+3+:12] == {6{track_rot}});
      end
      if (track_at == AT_SKID) begin
        track_skid_num : `PIPE_CHECK (u_retry.u_replay.skid_num_reg == track_num);
      end
      if (track_at == AT_OUT) begin
        track_out_num : `PIPE_CHECK (rp_num == track_num);
      end
`endif
    end
  end

  for (genvar row = 0; row < SEQ_ROWS; row++) begin : g_mirror_seq
    always @* begin
      if (!link_clear && m_row_valid[row]) begin
        mirror_seq_row : `WALK_CHECK (u_retry.seq_row[row] == m_row[row] &&
                                 m_row_seq[row][ROW_BITS-1:0] == ROW_BITS'(row));
      end
    end
  end

  for (genvar row = 0; row < BC_ROWS; row++) begin : g_mirror_bc
    always @* begin
      if (!link_clear && m_bc_valid[row]) begin
        mirror_bc_row : `WALK_CHECK (u_retry.bc_row[row] == m_bc[row]);
      end
    end
  end

  for (genvar row = 0; row < FCT_ROWS; row++) begin : g_mirror_fct
    always @* begin
      if (!link_clear && m_fct_valid[row]) begin
        mirror_fct_row : `WALK_CHECK (u_retry.fct_row[row] == m_fct[row]);
      end
    end
  end

  for (genvar address = 0; address < STORE_WORDS; address++) begin : g_mirror_entry
    wire [ADDR_W-1:0] offset = ADDR_W'(address) - ADDR_W'(data_free);
    wire [DPTR_W-1:0] live = data_wr_prev2 - data_free;

    always @* begin
      if (!link_clear && m_mem_valid[address]) begin
        mirror_entry : `WALK_CHECK (ram_word[address] == m_mem[address]);
      end
      // The walk reads only entries the framer wrote
      if (!link_clear && walk == ST_DATA &&
          DPTR_W'(ADDR_W'(ADDR_W'(address) - ADDR_W'(walk_data))) <
          DPTR_W'(data_of(walk_seq) - walk_data)) begin
        mirror_walk : `WALK_CHECK (m_mem_valid[address]);
      end
      if (!link_clear && (DPTR_W'(offset) < live || live == DPTR_W'(STORE_WORDS))) begin
        mirror_live : `WALK_CHECK (m_mem_valid[address]);
      end
    end
  end

  // Items in the window are held in their rows in store order, and so is the acked item
  // while layer 2 frees up to it
  always @* begin
    if (!link_clear && free_busy) begin
      held_freeing : `WALK_CHECK (held(acked) &&
                             DPTR_W'(data_of(acked) - data_free) <=
                             DPTR_W'(u_retry.data_rep_reg - data_free) &&
                             BPTR_W'(bc_of(acked) - bc_free) <= BPTR_W'(u_retry.bc_wr_reg - bc_free) &&
                             FPTR_W'(fct_of(acked) - fct_free) <=
                             FPTR_W'(u_retry.fct_wr_reg - fct_free));
    end
  end

  for (genvar ahead = 1; ahead <= WINDOW; ahead++) begin : g_held
    wire [SEQ_W-1:0] seq = acked + 7'(ahead);

    always @* begin
      if (!link_clear && 7'(ahead) <= 7'(u_retry.last_rep_reg - acked)) begin
        held_item : `WALK_CHECK (intact(seq));
        held_data : `WALK_CHECK (DPTR_W'(data_of(seq) - data_free) >=
                            DPTR_W'(data_of(seq - 7'd1) - data_free) &&
                            DPTR_W'(data_of(seq) - data_free) <=
                            DPTR_W'(u_retry.data_rep_reg - data_free));
        held_bc : `WALK_CHECK (BPTR_W'(bc_of(seq) - bc_free) >= BPTR_W'(bc_of(seq - 7'd1) - bc_free) &&
                          BPTR_W'(bc_of(seq) - bc_free) <= BPTR_W'(u_retry.bc_wr_reg - bc_free));
        held_fct : `WALK_CHECK (FPTR_W'(fct_of(seq) - fct_free) >= FPTR_W'(fct_of(seq - 7'd1) - fct_free) &&
                           FPTR_W'(fct_of(seq) - fct_free) <= FPTR_W'(u_retry.fct_wr_reg - fct_free));
        held_kind : `WALK_CHECK (kind_of(seq) != 2'd3);
        if (kind_of(seq) == `YSL_ITEM_DATA) begin
          held_data_item : `WALK_CHECK (bc_of(seq) == bc_of(seq - 7'd1) && fct_of(seq) == fct_of(seq - 7'd1) &&
                                   DPTR_W'(data_of(seq) - data_of(seq - 7'd1)) >= DPTR_W'(3));
        end
        if (kind_of(seq) == `YSL_ITEM_BC) begin
          held_bc_item : `WALK_CHECK (data_of(seq) == data_of(seq - 7'd1) &&
                                 fct_of(seq) == fct_of(seq - 7'd1) &&
                                 bc_of(seq) == bc_of(seq - 7'd1) + 1'b1 &&
                                 m_bc_valid[bc_of(seq - 7'd1)[BPTR_W-2:0]] &&
                                 m_bc[bc_of(seq - 7'd1)[BPTR_W-2:0]][64+:SEQ_W] == seq);
        end
        if (kind_of(seq) == `YSL_ITEM_FCT) begin
          held_fct_item : `WALK_CHECK (data_of(seq) == data_of(seq - 7'd1) &&
                                  bc_of(seq) == bc_of(seq - 7'd1) &&
                                  fct_of(seq) == fct_of(seq - 7'd1) + 1'b1 &&
                                  m_fct_valid[fct_of(seq - 7'd1)[FPTR_W-2:0]] &&
                                  m_fct[fct_of(seq - 7'd1)[FPTR_W-2:0]][4+:SEQ_W] == seq);
        end
      end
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
      cover_group_taken : cover (rp_valid && rp_ready && rp_num == 3'd4);
      cover_second_group : cover (rp_valid && rp_ready && u_retry.u_replay.fifo_count_reg != 3'd0);
    end
  end

endmodule
