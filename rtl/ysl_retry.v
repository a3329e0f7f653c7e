// Go-back-N retry stores, acknowledgement control and replay.
`include "ysl_defs.vh"
module ysl_retry #(
    parameter STORE_WORDS   = `YSL_RETRY_WORDS,
    parameter SEQ_ROWS      = `YSL_SEQTAB_DEPTH,
    parameter BC_ROWS       = `YSL_RETRY_BC_DEPTH,
    parameter FCT_ROWS      = `YSL_RETRY_FCT_DEPTH,
    parameter FRAME_RESERVE = 140                    // data entries of a maximal and a short frame
) (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,
    input wire retry_hold,

    // config
    input wire [15:0] cfg_ack_timeout,

    // items as sent
    input  wire [  `YSL_BEAT_WORDS-1:0] st_wr_en,
    input  wire [`YSL_BEAT_ENTRY_W-1:0] st_wr_entry,
    input  wire                         st_bc_wr,
    input  wire [                 63:0] st_bc_data,
    input  wire                         st_fct_wr,
    input  wire [                  3:0] st_fct_chan,
    input  wire [                  1:0] item_valid,
    input  wire [                  3:0] item_kind,
    input  wire [     2*`YSL_SEQ_W-1:0] item_seq,
    input  wire [       `YSL_SEQ_W-1:0] snc_tx,
    input  wire [                  2:0] st_pend_items,
    input  wire [                 10:0] st_pend_data,
    output wire                         st_room_data,
    output wire                         st_room_bc,
    output wire                         st_room_fct,
    output wire                         p_tx,

    // feedback received
    input wire                  fb_valid,
    input wire                  fb_nack,
    input wire                  fb_pol,
    input wire [`YSL_SEQ_W-1:0] fb_seq,

    // replay
    output wire                         rp_req,
    input  wire                         rp_start,
    output wire                         rp_active,
    output wire                         rp_valid,
    output wire [`YSL_BEAT_ENTRY_W-1:0] rp_data,
    output wire [                  2:0] rp_num,
    input  wire                         rp_ready,

    // status
    output wire [      `YSL_SEQ_W-1:0] outstanding,
    output wire [`YSL_EVT_RETRY_W-1:0] evt
);

  localparam SEQ_W = `YSL_SEQ_W;
  localparam ENTRY_W = `YSL_ENTRY_W;
  localparam ROWS = SEQ_ROWS;
  localparam ROW_BITS = $clog2(ROWS);
  localparam DPTR_W = $clog2(STORE_WORDS) + 1;  // entries and a wrap bit
  localparam BPTR_W = $clog2(BC_ROWS) + 1;
  localparam FPTR_W = $clog2(FCT_ROWS) + 1;
  localparam BANK_ROWS = STORE_WORDS / `YSL_BEAT_WORDS;
  localparam BANK_W = $clog2(BANK_ROWS);
  localparam LOOK_W = (DPTR_W > 8) ? 8 : DPTR_W;  // entries of one item
  localparam ROW_W = 2 + DPTR_W + BPTR_W + FPTR_W;
  localparam BC_ROW_W = 64 + SEQ_W;
  localparam FCT_ROW_W = 4 + SEQ_W;
  localparam FREE_W = DPTR_W + BPTR_W + FPTR_W;

  // A room flag seen in cycle t+1 was formed in cycle t, which misses an item txfrm starts
  // in cycle t. So the item limit leaves two items, and the data limit a maximal frame of
  // 130 entries plus a short frame of at most 10. A frame of more than four words holds
  // the source for a cycle, so only a short one can be started just before another.
  localparam [7:0] ROOM_ITEMS = ROWS - 3;
  localparam [11:0] ROOM_DATA_USED = STORE_WORDS - FRAME_RESERVE;  // 1,024 - 130 - 10
  localparam [5:0] ROOM_BC_USED = BC_ROWS - 2;
  localparam [7:0] ROOM_FCT_USED = FCT_ROWS - 2;

  // Reset copy groups: intake, store pointers, layer 1, free row select, free pointers and room
  localparam RESET_GROUPS = 5;
  localparam G_INTAKE = 0;
  localparam G_POINTER = 1;
  localparam G_LAYER1 = 2;
  localparam G_SELECT = 3;
  localparam G_FREE = 4;

  genvar row;
  genvar bank;
  integer slot;
  integer index;

  // RESET COPIES
  wire [RESET_GROUPS-1:0] rst_copy_n;
  wire [RESET_GROUPS-1:0] link_copy;

  ysl_reset_copy #(
      .COPIES(RESET_GROUPS)
  ) u_rst_copy (
      .clk(clk),
      .d  (rst_n),
      .q  (rst_copy_n)
  );

  ysl_reset_copy #(
      .COPIES(RESET_GROUPS)
  ) u_link_copy (
      .clk(clk),
      .d  (link_reset),
      .q  (link_copy)
  );

  wire [RESET_GROUPS-1:0] clear = ~rst_copy_n | link_copy;

  // CONFIG COPY
  // Loads when the register differs, and in every reset cycle so that it leaves reset known.
  reg  [            15:0] ack_timeout_reg;
  wire                    cfg_clk;

  ysl_clock_gate #(
      .FLOPS(16)
  ) u_cfg_gate (
      .clk    (clk),
      .en     ((cfg_ack_timeout != ack_timeout_reg) || clear[G_LAYER1]),
      .test_en(cg_test_en),
      .gclk   (cfg_clk)
  );

  always @(posedge cfg_clk) begin
    ack_timeout_reg <= cfg_ack_timeout;
  end

  // INTAKE STAGE
  // Reports and store writes from txfrm are registered together, so they keep their order
  // and no arithmetic starts from the framer's output mux.
  reg [`YSL_BEAT_WORDS-1:0] in_wr_en_reg;
  reg [`YSL_BEAT_ENTRY_W-1:0] in_wr_entry_reg;
  reg in_bc_wr_reg;
  reg [63:0] in_bc_data_reg;
  reg in_fct_wr_reg;
  reg [3:0] in_fct_chan_reg;
  reg [1:0] in_item_valid_reg;
  reg [3:0] in_item_kind_reg;
  reg [2*SEQ_W-1:0] in_item_seq_reg;

  always @(posedge clk) begin
    if (clear[G_INTAKE]) begin
      in_wr_en_reg      <= {`YSL_BEAT_WORDS{1'b0}};
      in_bc_wr_reg      <= 1'b0;
      in_fct_wr_reg     <= 1'b0;
      in_item_valid_reg <= 2'b00;
    end else begin
      in_wr_en_reg      <= st_wr_en;
      in_bc_wr_reg      <= st_bc_wr;
      in_fct_wr_reg     <= st_fct_wr;
      in_item_valid_reg <= item_valid;
    end
  end

  wire in_entry_clk;
  wire in_item_clk;

  ysl_clock_gate #(
      .FLOPS(`YSL_BEAT_ENTRY_W)
  ) u_in_entry_gate (
      .clk    (clk),
      .en     (|st_wr_en),
      .test_en(cg_test_en),
      .gclk   (in_entry_clk)
  );

  always @(posedge in_entry_clk) begin
    in_wr_entry_reg <= st_wr_entry;
  end

  ysl_clock_gate #(
      .FLOPS(64 + 4 + 4 + 2 * SEQ_W)
  ) u_in_item_gate (
      .clk    (clk),
      .en     ((|item_valid) || st_bc_wr || st_fct_wr),
      .test_en(cg_test_en),
      .gclk   (in_item_clk)
  );

  always @(posedge in_item_clk) begin
    in_bc_data_reg   <= st_bc_data;
    in_fct_chan_reg  <= st_fct_chan;
    in_item_kind_reg <= item_kind;
    in_item_seq_reg  <= item_seq;
  end

  // ITEM INTAKE
  reg [DPTR_W-1:0] data_wr_reg;  // next data store entry
  reg [DPTR_W-1:0] data_end_reg;  // after the newest end entry
  reg [DPTR_W-1:0] data_rep_reg;  // after the newest reported data item
  reg [BPTR_W-1:0] bc_wr_reg;
  reg [FPTR_W-1:0] fct_wr_reg;
  reg [SEQ_W-1:0] last_rep_reg;  // newest reported item

  wire [2:0] write_count = {2'b00, in_wr_en_reg[0]} + {2'b00, in_wr_en_reg[1]} +
      {2'b00, in_wr_en_reg[2]} + {2'b00, in_wr_en_reg[3]};

  reg end_written;
  reg [1:0] end_slot;

  always @* begin
    end_written = 1'b0;
    end_slot    = 2'd0;
    for (slot = `YSL_BEAT_WORDS - 1; slot >= 0; slot = slot - 1) begin
      if (in_wr_en_reg[slot] && (in_wr_entry_reg[slot*ENTRY_W+32+:4] == `YSL_K_CTRL) &&
          (in_wr_entry_reg[slot*ENTRY_W+:8] == `YSL_KS_EDF)) begin
        end_written = 1'b1;
        end_slot    = slot[1:0];
      end
    end
  end

  // The sums after each slot are formed beside the end search and picked by it
  wire [DPTR_W-1:0] data_wr_after[0:3];

  assign data_wr_after[0] = data_wr_reg + 1;
  assign data_wr_after[1] = data_wr_reg + 2;
  assign data_wr_after[2] = data_wr_reg + 3;
  assign data_wr_after[3] = data_wr_reg + 4;

  wire [DPTR_W-1:0] end_after = end_written ? data_wr_after[end_slot] : data_end_reg;

  wire [1:0] kind0 = in_item_kind_reg[1:0];
  wire [1:0] kind1 = in_item_kind_reg[3:2];
  wire [SEQ_W-1:0] seq0 = in_item_seq_reg[0+:SEQ_W];
  wire [SEQ_W-1:0] seq1 = in_item_seq_reg[SEQ_W+:SEQ_W];

  wire item0_data = in_item_valid_reg[0] && (kind0 == `YSL_ITEM_DATA);
  wire item0_bc = in_item_valid_reg[0] && (kind0 == `YSL_ITEM_BC);
  wire item0_fct = in_item_valid_reg[0] && (kind0 == `YSL_ITEM_FCT);
  wire item1_data = in_item_valid_reg[1] && (kind1 == `YSL_ITEM_DATA);
  wire item1_bc = in_item_valid_reg[1] && (kind1 == `YSL_ITEM_BC);
  wire item1_fct = in_item_valid_reg[1] && (kind1 == `YSL_ITEM_FCT);

  // Store pointers after each reported item
  wire [DPTR_W-1:0] data_after0 = item0_data ? end_after : data_rep_reg;
  wire [BPTR_W-1:0] bc_after0 = bc_wr_reg + {{(BPTR_W - 1) {1'b0}}, item0_bc};
  wire [FPTR_W-1:0] fct_after0 = fct_wr_reg + {{(FPTR_W - 1) {1'b0}}, item0_fct};
  wire [DPTR_W-1:0] data_after1 = item1_data ? end_after : data_after0;
  wire [BPTR_W-1:0] bc_after1 = bc_after0 + {{(BPTR_W - 1) {1'b0}}, item1_bc};
  wire [FPTR_W-1:0] fct_after1 = fct_after0 + {{(FPTR_W - 1) {1'b0}}, item1_fct};

  wire [ROW_W-1:0] row_in0 = {kind0, data_after0, bc_after0, fct_after0};
  wire [ROW_W-1:0] row_in1 = {kind1, data_after1, bc_after1, fct_after1};
  wire [SEQ_W-1:0] bc_seq_in = item0_bc ? seq0 : seq1;
  wire [SEQ_W-1:0] fct_seq_in = item0_fct ? seq0 : seq1;
  wire [SEQ_W-1:0] last_rep_next = in_item_valid_reg[1] ? seq1 :
      in_item_valid_reg[0] ? seq0 : last_rep_reg;

  wire intake_load = (|in_wr_en_reg) || in_bc_wr_reg || in_fct_wr_reg || (|in_item_valid_reg) ||
      clear[G_POINTER];
  wire intake_clk;

  ysl_clock_gate #(
      .FLOPS(3 * DPTR_W + BPTR_W + FPTR_W + SEQ_W + 2 * `YSL_BEAT_WORDS)
  ) u_intake_gate (
      .clk    (clk),
      .en     (intake_load),
      .test_en(cg_test_en),
      .gclk   (intake_clk)
  );

  always @(posedge intake_clk) begin
    if (clear[G_POINTER]) begin
      data_wr_reg  <= {DPTR_W{1'b0}};
      data_end_reg <= {DPTR_W{1'b0}};
      data_rep_reg <= {DPTR_W{1'b0}};
      bc_wr_reg    <= {BPTR_W{1'b0}};
      fct_wr_reg   <= {FPTR_W{1'b0}};
      last_rep_reg <= {SEQ_W{1'b0}};
    end else begin
      data_wr_reg  <= data_wr_reg + {{(DPTR_W - 3) {1'b0}}, write_count};
      data_end_reg <= end_after;
      data_rep_reg <= data_after1;
      bc_wr_reg    <= bc_wr_reg + {{(BPTR_W - 1) {1'b0}}, in_bc_wr_reg};
      fct_wr_reg   <= fct_wr_reg + {{(FPTR_W - 1) {1'b0}}, in_fct_wr_reg};
      last_rep_reg <= last_rep_next;
    end
  end

  // SEQ TABLE
  wire [ROW_W-1:0] seq_row[0:ROWS-1];

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_seq_row
      localparam [ROW_BITS-1:0] ROW_INDEX = row;

      wire             hit0 = in_item_valid_reg[0] && (seq0[ROW_BITS-1:0] == ROW_INDEX);
      wire             hit1 = in_item_valid_reg[1] && (seq1[ROW_BITS-1:0] == ROW_INDEX);
      wire             row_clk;
      reg  [ROW_W-1:0] row_reg;

      ysl_clock_gate #(
          .FLOPS(ROW_W)
      ) u_gate (
          .clk    (clk),
          .en     (hit0 || hit1),
          .test_en(cg_test_en),
          .gclk   (row_clk)
      );

      always @(posedge row_clk) begin
        row_reg <= hit1 ? row_in1 : row_in0;
      end

      assign seq_row[row] = row_reg;
    end
  endgenerate

  // BROADCAST STORE
  wire [BC_ROW_W-1:0] bc_row[0:BC_ROWS-1];

  generate
    for (row = 0; row < BC_ROWS; row = row + 1) begin : g_bc_row
      localparam [BPTR_W-2:0] ROW_INDEX = row;

      wire                row_clk;
      reg  [BC_ROW_W-1:0] row_reg;

      ysl_clock_gate #(
          .FLOPS(BC_ROW_W)
      ) u_gate (
          .clk    (clk),
          .en     (in_bc_wr_reg && (bc_wr_reg[BPTR_W-2:0] == ROW_INDEX)),
          .test_en(cg_test_en),
          .gclk   (row_clk)
      );

      always @(posedge row_clk) begin
        row_reg <= {bc_seq_in, in_bc_data_reg};
      end

      assign bc_row[row] = row_reg;
    end
  endgenerate

  // TOKEN STORE
  wire [FCT_ROW_W-1:0] fct_row[0:FCT_ROWS-1];

  generate
    for (row = 0; row < FCT_ROWS; row = row + 1) begin : g_fct_row
      localparam [FPTR_W-2:0] ROW_INDEX = row;

      wire                 row_clk;
      reg  [FCT_ROW_W-1:0] row_reg;

      ysl_clock_gate #(
          .FLOPS(FCT_ROW_W)
      ) u_gate (
          .clk    (clk),
          .en     (in_fct_wr_reg && (fct_wr_reg[FPTR_W-2:0] == ROW_INDEX)),
          .test_en(cg_test_en),
          .gclk   (row_clk)
      );

      always @(posedge row_clk) begin
        row_reg <= {fct_seq_in, in_fct_chan_reg};
      end

      assign fct_row[row] = row_reg;
    end
  endgenerate

  // FEEDBACK ENTRY
  reg fb_in_valid_reg;
  reg fb_in_nack_reg;
  reg fb_in_pol_reg;
  reg [SEQ_W-1:0] fb_in_seq_reg;
  wire fb_in_clk;

  always @(posedge clk) begin
    if (clear[G_INTAKE]) fb_in_valid_reg <= 1'b0;
    else fb_in_valid_reg <= fb_valid;
  end

  ysl_clock_gate #(
      .FLOPS(2 + SEQ_W)
  ) u_fb_in_gate (
      .clk    (clk),
      .en     (fb_valid),
      .test_en(cg_test_en),
      .gclk   (fb_in_clk)
  );

  always @(posedge fb_in_clk) begin
    fb_in_nack_reg <= fb_nack;
    fb_in_pol_reg  <= fb_pol;
    fb_in_seq_reg  <= fb_seq;
  end

  // LAYER 1
  reg [SEQ_W-1:0] acked_seq_reg;
  reg [SEQ_W-1:0] acked_copy_reg;  // for room, timer and replay
  reg p_tx_reg;
  reg rp_req_reg;
  reg free_cmd_reg;  // layer 2 frees in this cycle
  reg timeout_due_reg;
  reg progress_reg;  // acked moved since the last replay

  // Pending feedback: the newest ACK, the newest NACK and which of them came first
  reg pend_ack_reg;
  reg pend_ack_pol_reg;
  reg [SEQ_W-1:0] pend_ack_seq_reg;
  reg pend_nack_reg;
  reg pend_nack_pol_reg;
  reg [SEQ_W-1:0] pend_nack_seq_reg;
  reg pend_nack_first_reg;

  // Layer 2 works on acked one cycle behind layer 1, and a replay starts in the cycle
  // after rp_start with p_tx toggled, so layer 1 takes nothing in either cycle.
  wire busy = free_cmd_reg || rp_start;
  wire pend_any = pend_ack_reg || pend_nack_reg;

  // The candidate is chosen from flops alone, and busy (rp_start arrives from the framer)
  // only gates the result after the sequence test.
  wire pick_pend_nack = pend_nack_reg && (!pend_ack_reg || pend_nack_first_reg);
  wire pick_pend_ack = pend_ack_reg && !pick_pend_nack;
  wire take_nack = pick_pend_nack || (!pend_any && fb_in_nack_reg);
  wire take_pol = pick_pend_nack ? pend_nack_pol_reg : pick_pend_ack ? pend_ack_pol_reg :
      fb_in_pol_reg;
  wire [SEQ_W-1:0] take_seq = pick_pend_nack ? pend_nack_seq_reg :
      pick_pend_ack ? pend_ack_seq_reg : fb_in_seq_reg;

  wire take_pend_nack = !busy && pick_pend_nack;
  wire take_pend_ack = !busy && pick_pend_ack;
  wire take_port = !busy && !pend_any && fb_in_valid_reg;
  wire take_timeout = !busy && !pend_any && !fb_in_valid_reg && timeout_due_reg;
  wire hold_port = fb_in_valid_reg && !take_port;

  wire take_fb = take_pend_nack || take_pend_ack || take_port;

  // Sequence test: acked .. newest reported item, modulo 128
  wire [SEQ_W-1:0] take_ahead = take_seq - acked_seq_reg;
  wire [SEQ_W-1:0] rep_ahead = last_rep_reg - acked_seq_reg;
  wire take_valid = take_fb && (take_pol == p_tx_reg) && (take_ahead <= rep_ahead);
  wire take_free = take_valid && (take_ahead != {SEQ_W{1'b0}});
  wire take_replay = (take_valid && take_nack) || take_timeout;

  wire [`YSL_EVT_RETRY_W-1:0] evt_next;

  assign evt_next[`YSL_EV_ACK_TAKEN]   = take_valid && !take_nack;
  assign evt_next[`YSL_EV_NACK_TAKEN]  = take_valid && take_nack;
  assign evt_next[`YSL_EV_ACK_TIMEOUT] = take_timeout;
  assign evt_next[`YSL_EV_FB_IGNORED]  = take_fb && !take_valid;
  assign evt_next[`YSL_EV_REPLAY]      = rp_start;
  assign evt_next[`YSL_EV_NO_PROGRESS] = rp_start && !progress_reg;

  always @(posedge clk) begin
    if (clear[G_LAYER1]) begin
      p_tx_reg     <= 1'b0;
      rp_req_reg   <= 1'b0;
      free_cmd_reg <= 1'b0;
      progress_reg <= 1'b0;
    end else begin
      free_cmd_reg <= take_free;
      if (rp_start) begin
        p_tx_reg   <= !p_tx_reg;
        rp_req_reg <= 1'b0;
      end else if (take_replay) begin
        rp_req_reg <= 1'b1;
      end
      if (rp_start) begin
        progress_reg <= 1'b0;
      end else if (take_free) begin
        progress_reg <= 1'b1;
      end
    end
  end

  // ACK TIMEOUT
  // The timer runs while an item is outstanding and no replay is requested. It restarts
  // whenever acked moves, a NACK or timeout is taken, or a replay starts. It counts down
  // from the timeout held at its restart, so only an equality test sits in the loop.
  reg [15:0] timer_reg;
  wire [SEQ_W-1:0] counted_out = last_rep_reg - acked_copy_reg;
  wire timer_restart = take_free || take_replay || rp_start || (counted_out == {SEQ_W{1'b0}});
  wire timer_run = !retry_hold && !rp_req_reg && !timeout_due_reg;
  wire timer_expires = timer_reg[15:1] == 15'd0;
  wire timer_load = clear[G_LAYER1] || (timer_restart && (timer_reg != ack_timeout_reg)) ||
      (!timer_restart && timer_run);
  wire timer_clk;

  ysl_clock_gate #(
      .FLOPS(16)
  ) u_timer_gate (
      .clk    (clk),
      .en     (timer_load),
      .test_en(cg_test_en),
      .gclk   (timer_clk)
  );

  always @(posedge timer_clk) begin
    if (clear[G_LAYER1] || timer_restart || timer_expires) begin
      timer_reg <= ack_timeout_reg;
    end else begin
      timer_reg <= timer_reg - 16'd1;
    end
  end

  always @(posedge clk) begin
    if (clear[G_LAYER1] || timer_restart) begin
      timeout_due_reg <= 1'b0;
    end else if (timer_run && timer_expires) begin
      timeout_due_reg <= 1'b1;
    end
  end

  // ACKED COPIES
  // acked drives the layer 1 test, and a copy drives the room and timer arithmetic and the
  // replay walk. acked_copy_reg also loads on a valid take that frees nothing, which
  // reloads acked, so synthesis cannot merge the two.
  wire acked_clk;
  wire copy_clk;

  ysl_clock_gate #(
      .FLOPS(SEQ_W)
  ) u_acked_gate (
      .clk    (clk),
      .en     (take_free || clear[G_LAYER1]),
      .test_en(cg_test_en),
      .gclk   (acked_clk)
  );

  always @(posedge acked_clk) begin
    if (clear[G_LAYER1]) begin
      acked_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      acked_seq_reg <= take_seq;
    end
  end

  ysl_clock_gate #(
      .FLOPS(SEQ_W)
  ) u_copy_gate (
      .clk    (clk),
      .en     (take_valid || clear[G_LAYER1]),
      .test_en(cg_test_en),
      .gclk   (copy_clk)
  );

  always @(posedge copy_clk) begin
    if (clear[G_LAYER1]) begin
      acked_copy_reg <= {SEQ_W{1'b0}};
    end else begin
      acked_copy_reg <= take_seq;
    end
  end

  // PENDING FEEDBACK
  always @(posedge clk) begin
    if (clear[G_LAYER1]) begin
      pend_ack_reg        <= 1'b0;
      pend_nack_reg       <= 1'b0;
      pend_nack_first_reg <= 1'b0;
    end else begin
      if (hold_port && !fb_in_nack_reg) begin
        pend_ack_reg <= 1'b1;
      end else if (take_pend_ack) begin
        pend_ack_reg <= 1'b0;
      end
      if (hold_port && fb_in_nack_reg) begin
        pend_nack_reg <= 1'b1;
      end else if (take_pend_nack) begin
        pend_nack_reg <= 1'b0;
      end
      if (hold_port) begin
        pend_nack_first_reg <= !fb_in_nack_reg;
      end
    end
  end

  wire pend_clk;

  ysl_clock_gate #(
      .FLOPS(2 * (SEQ_W + 1))
  ) u_pend_gate (
      .clk    (clk),
      .en     (hold_port),
      .test_en(cg_test_en),
      .gclk   (pend_clk)
  );

  always @(posedge pend_clk) begin
    if (!fb_in_nack_reg) begin
      pend_ack_pol_reg <= fb_in_pol_reg;
      pend_ack_seq_reg <= fb_in_seq_reg;
    end else begin
      pend_nack_pol_reg <= fb_in_pol_reg;
      pend_nack_seq_reg <= fb_in_seq_reg;
    end
  end

  // LAYER 2 FREE
  // The row of the taken sequence is selected one-hot, loaded on every take and read by
  // layer 2 only after a free.
  reg [ROWS-1:0] free_onehot_reg;
  wire select_clk;

  ysl_clock_gate #(
      .FLOPS(ROWS)
  ) u_select_gate (
      .clk    (clk),
      .en     (take_fb || clear[G_SELECT]),
      .test_en(cg_test_en),
      .gclk   (select_clk)
  );

  always @(posedge select_clk) begin
    if (clear[G_SELECT]) begin
      free_onehot_reg <= {ROWS{1'b0}};
    end else begin
      free_onehot_reg <= {{(ROWS - 1) {1'b0}}, 1'b1} << take_seq[ROW_BITS-1:0];
    end
  end

  reg [FREE_W-1:0] free_row;

  always @* begin
    free_row = {FREE_W{1'b0}};
    for (index = 0; index < ROWS; index = index + 1) begin
      free_row = free_row | ({FREE_W{free_onehot_reg[index]}} & seq_row[index][FREE_W-1:0]);
    end
  end

  reg  [DPTR_W-1:0] data_free_reg;
  reg  [BPTR_W-1:0] bc_free_reg;
  reg  [FPTR_W-1:0] fct_free_reg;
  wire              free_clk;

  ysl_clock_gate #(
      .FLOPS(DPTR_W + BPTR_W + FPTR_W)
  ) u_free_gate (
      .clk    (clk),
      .en     (free_cmd_reg || clear[G_FREE]),
      .test_en(cg_test_en),
      .gclk   (free_clk)
  );

  always @(posedge free_clk) begin
    if (clear[G_FREE]) begin
      data_free_reg <= {DPTR_W{1'b0}};
      bc_free_reg   <= {BPTR_W{1'b0}};
      fct_free_reg  <= {FPTR_W{1'b0}};
    end else begin
      {data_free_reg, bc_free_reg, fct_free_reg} <= free_row;
    end
  end

  // ROOM
  // txfrm counts what it has started and not yet handed over, up to and including the
  // reports and writes at the port in this cycle, so the counts here are taken from the
  // port as well and every item and entry is counted exactly once. The broadcast and token
  // stores take every started item as one of theirs. Each limit is formed from flops, so
  // the pending counts meet one short compare. The data limit is a cycle behind frees,
  // which only holds room back.
  reg [SEQ_W-1:0] port_rep_reg;  // newest item reported at the port
  reg [DPTR_W-1:0] port_data_reg;  // entries written at the port
  reg [BPTR_W-1:0] port_bc_reg;
  reg [FPTR_W-1:0] port_fct_reg;
  reg [11:0] data_limit_reg;  // entries txfrm may still owe, negative when none

  wire [2:0] port_count = {2'b00, st_wr_en[0]} + {2'b00, st_wr_en[1]} + {2'b00, st_wr_en[2]} +
      {2'b00, st_wr_en[3]};

  always @(posedge clk) begin
    if (clear[G_INTAKE]) begin
      port_rep_reg  <= {SEQ_W{1'b0}};
      port_data_reg <= {DPTR_W{1'b0}};
      port_bc_reg   <= {BPTR_W{1'b0}};
      port_fct_reg  <= {FPTR_W{1'b0}};
    end else begin
      if (item_valid[1]) port_rep_reg <= item_seq[SEQ_W+:SEQ_W];
      else if (item_valid[0]) port_rep_reg <= item_seq[0+:SEQ_W];
      port_data_reg <= port_data_reg + {{(DPTR_W - 3) {1'b0}}, port_count};
      port_bc_reg   <= port_bc_reg + {{(BPTR_W - 1) {1'b0}}, st_bc_wr};
      port_fct_reg  <= port_fct_reg + {{(FPTR_W - 1) {1'b0}}, st_fct_wr};
    end
  end

  // One candidate per number of entries written at the port in this cycle
  wire [DPTR_W-1:0] port_data_used = port_data_reg - data_free_reg;
  wire [11:0] data_room_base = 12'd0 - {1'b0, port_data_used};
  reg [11:0] data_limit_next;

  always @* begin
    case (port_count)
      3'd0: data_limit_next = data_room_base + ROOM_DATA_USED;
      3'd1: data_limit_next = data_room_base + (ROOM_DATA_USED - 12'd1);
      3'd2: data_limit_next = data_room_base + (ROOM_DATA_USED - 12'd2);
      3'd3: data_limit_next = data_room_base + (ROOM_DATA_USED - 12'd3);
      default: data_limit_next = data_room_base + (ROOM_DATA_USED - 12'd4);
    endcase
  end

  wire [7:0] items_limit = ROOM_ITEMS - {1'b0, port_rep_reg - acked_copy_reg};
  wire [5:0] bc_limit = ROOM_BC_USED - {1'b0, port_bc_reg - bc_free_reg};
  wire [7:0] fct_limit = ROOM_FCT_USED - {1'b0, port_fct_reg - fct_free_reg};

  // pending <= limit for a limit that may be negative, the data compare split in two halves
  wire window_room = !items_limit[7] && ({4'd0, st_pend_items} <= items_limit[6:0]);
  wire bc_room = !bc_limit[5] && ({2'd0, st_pend_items} <= bc_limit[4:0]);
  wire fct_room = !fct_limit[7] && ({4'd0, st_pend_items} <= fct_limit[6:0]);
  wire data_high_less = st_pend_data[10:6] < data_limit_reg[10:6];
  wire data_high_equal = st_pend_data[10:6] == data_limit_reg[10:6];
  wire data_low_fits = st_pend_data[5:0] <= data_limit_reg[5:0];
  wire data_room = !data_limit_reg[11] && (data_high_less || (data_high_equal && data_low_fits));

  reg room_data_reg;
  reg room_bc_reg;
  reg room_fct_reg;

  always @(posedge clk) begin
    if (clear[G_FREE]) begin
      data_limit_reg <= 12'd0;
      room_data_reg  <= 1'b0;
      room_bc_reg    <= 1'b0;
      room_fct_reg   <= 1'b0;
    end else begin
      data_limit_reg <= data_limit_next;
      room_data_reg  <= window_room && data_room;
      room_bc_reg    <= window_room && bc_room;
      room_fct_reg   <= window_room && fct_room;
    end
  end

  assign st_room_data = room_data_reg;
  assign st_room_bc   = room_bc_reg;
  assign st_room_fct  = room_fct_reg;

  // LAYER 2 REPLAY
  wire [`YSL_BEAT_WORDS-1:0] rd_en;
  wire [BANK_W-1:0] rd_row[0:`YSL_BEAT_WORDS-1];
  wire [ENTRY_W*4-1:0] rd_data;
  wire [ROWS-1:0] look_onehot;
  wire [2*BC_ROWS-1:0] bc_onehot;
  wire [FCT_ROWS-1:0] fct_onehot;
  reg [LOOK_W+1:0] look_read;  // {kind, low bits of the data end pointer}
  reg [BC_ROW_W-1:0] bc_read;
  reg [FCT_ROW_W-1:0] fct_read;

  // One-hot row reads, each select bit driving its own row
  always @* begin
    look_read = {(LOOK_W + 2) {1'b0}};
    for (index = 0; index < ROWS; index = index + 1) begin
      look_read = look_read | ({(LOOK_W + 2) {look_onehot[index]}} &
          {seq_row[index][ROW_W-1-:2], seq_row[index][FREE_W-DPTR_W+:LOOK_W]});
    end
  end

  // The broadcast select has two copies, each for half of the row
  always @* begin
    bc_read = {BC_ROW_W{1'b0}};
    for (index = 0; index < BC_ROWS; index = index + 1) begin
      bc_read = bc_read | {
        {(BC_ROW_W - BC_ROW_W / 2) {bc_onehot[BC_ROWS+index]}},
        {(BC_ROW_W / 2) {bc_onehot[index]}}
      } & bc_row[index];
    end
  end

  always @* begin
    fct_read = {FCT_ROW_W{1'b0}};
    for (index = 0; index < FCT_ROWS; index = index + 1) begin
      fct_read = fct_read | ({FCT_ROW_W{fct_onehot[index]}} & fct_row[index]);
    end
  end

  ysl_retry_replay #(
      .STORE_WORDS(STORE_WORDS),
      .SEQ_ROWS   (ROWS),
      .BC_ROWS    (BC_ROWS),
      .FCT_ROWS   (FCT_ROWS)
  ) u_replay (
      .clk          (clk),
      .rst_n        (rst_n),
      .cg_test_en   (cg_test_en),
      .link_reset   (link_reset),
      .rp_start     (rp_start),
      .rp_active    (rp_active),
      .rp_valid     (rp_valid),
      .rp_data      (rp_data),
      .rp_num       (rp_num),
      .rp_ready     (rp_ready),
      .hold         (rp_req_reg),
      .restart      (take_replay),
      .free_busy    (free_cmd_reg),
      .write_busy   (|in_wr_en_reg),
      .intake_busy  (|in_item_valid_reg),
      .acked_seq    (acked_copy_reg),
      .last_rep     (last_rep_reg),
      .data_free    (data_free_reg),
      .bc_free      (bc_free_reg),
      .fct_free     (fct_free_reg),
      .look_onehot  (look_onehot),
      .look_kind    (look_read[LOOK_W+:2]),
      .look_data_end(look_read[LOOK_W-1:0]),
      .rd_en        (rd_en),
      .rd_row0      (rd_row[0]),
      .rd_row1      (rd_row[1]),
      .rd_row2      (rd_row[2]),
      .rd_row3      (rd_row[3]),
      .rd_data      (rd_data),
      .bc_onehot    (bc_onehot),
      .bc_read      (bc_read),
      .fct_onehot   (fct_onehot),
      .fct_read     (fct_read)
  );

  // DATA STORE
  // Every macro pin is driven by a bank register of its own. Writes and reads meet only in
  // the address register, and a read is issued only in a cycle without writes.
  generate
    for (bank = 0; bank < `YSL_BEAT_WORDS; bank = bank + 1) begin : g_bank
      localparam [1:0] BANK_INDEX = bank;

      // Slot of this cycle's writes that lands in this bank, from the bank's own copy of
      // the low write pointer bits
      (* keep *)
      reg [1:0] wr_low_reg;

      always @(posedge intake_clk) begin
        if (clear[G_POINTER]) begin
          wr_low_reg <= 2'd0;
        end else begin
          wr_low_reg <= wr_low_reg + write_count[1:0];
        end
      end

      wire [1:0] wr_slot = BANK_INDEX - wr_low_reg;
      wire [1:0] wr_to_end = 2'd3 - wr_low_reg;
      wire [ BANK_W-1:0] wr_row = data_wr_reg[DPTR_W-2:2] + {{(BANK_W - 1) {1'b0}}, (wr_slot > wr_to_end)};
      wire wr_en = in_wr_en_reg[wr_slot];

      reg ram_en_reg;
      reg ram_we_reg;
      reg [BANK_W-1:0] ram_addr_reg;
      reg [ENTRY_W-1:0] ram_wdata_reg;
      wire addr_clk;
      wire wdata_clk;

      always @(posedge clk) begin
        if (clear[G_INTAKE]) begin
          ram_en_reg <= 1'b0;
          ram_we_reg <= 1'b0;
        end else begin
          ram_en_reg <= wr_en || rd_en[bank];
          ram_we_reg <= wr_en;
        end
      end

      ysl_clock_gate #(
          .FLOPS(BANK_W)
      ) u_addr_gate (
          .clk    (clk),
          .en     (wr_en || rd_en[bank]),
          .test_en(cg_test_en),
          .gclk   (addr_clk)
      );

      always @(posedge addr_clk) begin
        ram_addr_reg <= wr_en ? wr_row : rd_row[bank];
      end

      ysl_clock_gate #(
          .FLOPS(ENTRY_W)
      ) u_wdata_gate (
          .clk    (clk),
          .en     (wr_en),
          .test_en(cg_test_en),
          .gclk   (wdata_clk)
      );

      always @(posedge wdata_clk) begin
        ram_wdata_reg <= in_wr_entry_reg[wr_slot*ENTRY_W+:ENTRY_W];
      end

      ysl_ram_1p #(
          .DEPTH(BANK_ROWS),
          .WIDTH(ENTRY_W)
      ) u_ram (
          .clk    (clk),
          .test_en(cg_test_en),
          .en     (ram_en_reg),
          .we     (ram_we_reg),
          .addr   (ram_addr_reg),
          .wdata  (ram_wdata_reg),
          .wmask  ({ENTRY_W{1'b1}}),
          .rdata  (rd_data[bank*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  // STATUS
  reg [`YSL_EVT_RETRY_W-1:0] evt_reg;
  reg [SEQ_W-1:0] outstanding_reg;

  always @(posedge clk) begin
    if (clear[G_LAYER1]) begin
      evt_reg         <= {`YSL_EVT_RETRY_W{1'b0}};
      outstanding_reg <= {SEQ_W{1'b0}};
    end else begin
      evt_reg         <= evt_next;
      outstanding_reg <= snc_tx - acked_seq_reg;
    end
  end

  assign p_tx        = p_tx_reg;
  assign rp_req      = rp_req_reg;
  assign outstanding = outstanding_reg;
  assign evt         = evt_reg;

endmodule
