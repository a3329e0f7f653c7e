// Replay source: walks the seq table from acked and streams the stored items in order.
`include "ysl_defs.vh"
module ysl_retry_replay #(
    parameter STORE_WORDS = `YSL_RETRY_WORDS,
    parameter SEQ_ROWS    = `YSL_SEQTAB_DEPTH,
    parameter BC_ROWS     = `YSL_RETRY_BC_DEPTH,
    parameter FCT_ROWS    = `YSL_RETRY_FCT_DEPTH,
    parameter DPTR_W      = $clog2(STORE_WORDS) + 1,
    parameter BPTR_W      = $clog2(BC_ROWS) + 1,
    parameter FPTR_W      = $clog2(FCT_ROWS) + 1,
    parameter BANK_W      = $clog2(STORE_WORDS / `YSL_BEAT_WORDS),
    parameter LOOK_W      = (DPTR_W > 8) ? 8 : DPTR_W
) (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,

    // txfrm
    input  wire                         rp_start,
    output wire                         rp_active,
    output wire                         rp_valid,
    output wire [`YSL_BEAT_ENTRY_W-1:0] rp_data,
    output wire [                  2:0] rp_num,
    input  wire                         rp_ready,

    // acknowledgement state
    input wire                  hold,         // replay requested and not started
    input wire                  restart,      // replay taken in this cycle
    input wire                  free_busy,
    input wire                  write_busy,
    input wire                  intake_busy,  // item reports in the intake stage
    input wire [`YSL_SEQ_W-1:0] acked_seq,
    input wire [`YSL_SEQ_W-1:0] last_rep,
    input wire [    DPTR_W-1:0] data_free,
    input wire [    BPTR_W-1:0] bc_free,
    input wire [    FPTR_W-1:0] fct_free,

    // seq table
    output wire [SEQ_ROWS-1:0] look_onehot,
    input  wire [         1:0] look_kind,
    input  wire [  LOOK_W-1:0] look_data_end,

    // stores
    output reg  [  `YSL_BEAT_WORDS-1:0] rd_en,
    output wire [           BANK_W-1:0] rd_row0,
    output wire [           BANK_W-1:0] rd_row1,
    output wire [           BANK_W-1:0] rd_row2,
    output wire [           BANK_W-1:0] rd_row3,
    input  wire [`YSL_BEAT_ENTRY_W-1:0] rd_data,
    output wire [        2*BC_ROWS-1:0] bc_onehot,   // two copies
    input  wire [    64+`YSL_SEQ_W-1:0] bc_read,
    output wire [         FCT_ROWS-1:0] fct_onehot,
    input  wire [     4+`YSL_SEQ_W-1:0] fct_read
);

  localparam SEQ_W = `YSL_SEQ_W;
  localparam ENTRY_W = `YSL_ENTRY_W;
  localparam GROUP_W = `YSL_BEAT_ENTRY_W;
  localparam ROWS = SEQ_ROWS;
  localparam ROW_BITS = $clog2(ROWS);
  localparam FIFO_DEPTH = 4;

  // Select copies, each driving about 50 mux inputs or fewer
  localparam RD_COPIES = 6;  // FIFO read pointer
  localparam ROT_COPIES = 6;  // rotation of a read group
  localparam PICK_COPIES = 3;  // store data or a made group, skid or FIFO head
  localparam HEAD_W = GROUP_W + 3 + 2 * ROT_COPIES;

  // Reset copy groups: issue state, look one-hot, pipeline and output
  localparam RESET_GROUPS = 3;
  localparam G_ISSUE = 0;
  localparam G_LOOK = 1;
  localparam G_OUT = 2;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SEEK = 3'd1;
  localparam [2:0] ST_LOOK = 3'd2;
  localparam [2:0] ST_DATA = 3'd3;
  localparam [2:0] ST_ONE = 3'd4;
  localparam [2:0] ST_WAIT = 3'd5;

  localparam [ENTRY_W-1:0] ENTRY_SBF = {`YSL_K_CTRL, 8'h00, 8'h00, `YSL_FRM_SBF, `YSL_KS_FRM};

  integer slot;
  integer index;
  genvar column;
  genvar row;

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

  // The walk reads ahead while the replay waits for its start. A taken replay request, or a
  // free in that wait, drops what was read and walks again from acked, so a replay never
  // opens with an item that is already acknowledged.
  wire restart_walk = restart || (free_busy && hold);
  wire [RESET_GROUPS-1:0] flush = clear | {RESET_GROUPS{restart_walk}};

  // ISSUE STATE
  reg [2:0] state_reg;
  reg [SEQ_W-1:0] issue_seq_reg;
  reg [DPTR_W-1:0] issue_data_reg;
  reg [BPTR_W-1:0] issue_bc_reg;
  reg [FPTR_W-1:0] issue_fct_reg;
  reg [LOOK_W-1:0] left_reg;  // data entries of the item not yet issued
  reg one_bc_reg;  // single group is a broadcast, else a token
  reg [ROWS-1:0] look_onehot_reg;

  reg s1_valid_reg;
  reg s2_valid_reg;
  reg [2:0] fifo_count_reg;
  reg active_reg;
  reg out_full_reg;
  reg skid_full_reg;
  wire [2:0] fifo_count_next;
  wire out_full_next;
  wire skid_full_next;

  wire [SEQ_W-1:0] issue_ahead = issue_seq_reg - acked_seq - 7'd1;
  wire [SEQ_W-1:0] rep_ahead = last_rep - acked_seq;
  wire issue_done = issue_ahead == rep_ahead;
  wire issue_freed = issue_ahead > rep_ahead;
  wire [LOOK_W-1:0] item_entries = look_data_end - issue_data_reg[LOOK_W-1:0];

  wire [2:0] in_flight = fifo_count_reg + {2'b00, s1_valid_reg} + {2'b00, s2_valid_reg};
  wire can_issue = (in_flight < FIFO_DEPTH) && !write_busy;
  wire left_short = left_reg <= 4;
  wire [2:0] data_num = left_short ? left_reg[2:0] : 3'd4;
  wire issue_data = (state_reg == ST_DATA) && can_issue && (left_reg != {LOOK_W{1'b0}});
  wire issue_one = (state_reg == ST_ONE) && can_issue;
  wire issue_any = issue_data || issue_one;
  wire item_issued = ((state_reg == ST_DATA) && left_short && (issue_data || left_reg == {LOOK_W{1'b0}})) ||
      issue_one;

  // The replay ends once the walk has caught up, nothing is in flight and the last group
  // leaves in this cycle. Reports still in the intake stage are waited for.
  wire drained = (state_reg == ST_WAIT) && issue_done && !hold && !intake_busy && !s1_valid_reg &&
      !s2_valid_reg && (fifo_count_next == 3'd0) && !out_full_next && !skid_full_next;

  always @(posedge clk) begin
    if (clear[G_ISSUE]) begin
      state_reg <= ST_IDLE;
    end else if (restart_walk || (rp_start && state_reg == ST_IDLE)) begin
      state_reg <= ST_SEEK;
    end else begin
      case (state_reg)
        ST_SEEK: begin
          if (!free_busy) state_reg <= ST_LOOK;
        end
        ST_LOOK: begin
          if (issue_done) state_reg <= ST_WAIT;
          else if (issue_freed) state_reg <= ST_SEEK;
          else if (look_kind == `YSL_ITEM_DATA) state_reg <= ST_DATA;
          else state_reg <= ST_ONE;
        end
        ST_DATA: begin
          if (item_issued) state_reg <= ST_LOOK;
        end
        ST_ONE: begin
          if (issue_one) state_reg <= ST_LOOK;
        end
        ST_WAIT: begin
          if (drained && active_reg) state_reg <= ST_IDLE;
          else if (!issue_done) state_reg <= ST_LOOK;
        end
        default: ;
      endcase
    end
  end

  wire seek = (state_reg == ST_SEEK) && !free_busy;
  wire issue_load = clear[G_ISSUE] || seek || (state_reg == ST_LOOK) || issue_any || item_issued;
  wire issue_clk;

  ysl_clock_gate #(
      .FLOPS(SEQ_W + DPTR_W + BPTR_W + FPTR_W + LOOK_W + 1)
  ) u_issue_gate (
      .clk    (clk),
      .en     (issue_load),
      .test_en(cg_test_en),
      .gclk   (issue_clk)
  );

  always @(posedge issue_clk) begin
    if (clear[G_ISSUE]) begin
      issue_seq_reg  <= {SEQ_W{1'b0}};
      issue_data_reg <= {DPTR_W{1'b0}};
      issue_bc_reg   <= {BPTR_W{1'b0}};
      issue_fct_reg  <= {FPTR_W{1'b0}};
      left_reg       <= {LOOK_W{1'b0}};
      one_bc_reg     <= 1'b0;
    end else if (seek) begin
      issue_seq_reg  <= acked_seq + 7'd1;
      issue_data_reg <= data_free;
      issue_bc_reg   <= bc_free;
      issue_fct_reg  <= fct_free;
    end else if (state_reg == ST_LOOK) begin
      left_reg   <= item_entries;
      one_bc_reg <= look_kind == `YSL_ITEM_BC;
    end else if (state_reg == ST_DATA) begin
      left_reg       <= left_reg - {{(LOOK_W - 3) {1'b0}}, data_num};
      issue_data_reg <= issue_data_reg + {{(DPTR_W - 3) {1'b0}}, data_num};
      if (item_issued) issue_seq_reg <= issue_seq_reg + 7'd1;
    end else begin
      issue_seq_reg <= issue_seq_reg + 7'd1;
      if (one_bc_reg) issue_bc_reg <= issue_bc_reg + 1'b1;
      else issue_fct_reg <= issue_fct_reg + 1'b1;
    end
  end

  // SEQ TABLE ROW SELECT
  // One-hot, so each bit selects its own row of the table.
  wire [ROW_BITS-1:0] seek_row = acked_seq[ROW_BITS-1:0] + 1'b1;

  always @(posedge clk) begin
    if (clear[G_LOOK]) begin
      look_onehot_reg <= {ROWS{1'b0}};
    end else if (seek) begin
      look_onehot_reg <= {{(ROWS - 1) {1'b0}}, 1'b1} << seek_row;
    end else if (item_issued) begin
      look_onehot_reg <= {look_onehot_reg[ROWS-2:0], look_onehot_reg[ROWS-1]};
    end
  end

  assign look_onehot = look_onehot_reg;

  // DATA STORE READ
  // Entry issue_data + j sits in bank (issue_data + j) mod 4, one row further on for the
  // banks below the start bank. The rows go to the bank registers in front of the macros.
  wire [1:0] start_bank = issue_data_reg[1:0];
  wire [BANK_W-1:0] start_row = issue_data_reg[DPTR_W-2:2];
  wire [BANK_W-1:0] next_row = start_row + 1'b1;

  always @* begin
    for (slot = 0; slot < `YSL_BEAT_WORDS; slot = slot + 1) begin
      rd_en[slot] = issue_data && ({1'b0, slot[1:0] - start_bank} < data_num);
    end
  end

  assign rd_row0 = (2'd0 < start_bank) ? next_row : start_row;
  assign rd_row1 = (2'd1 < start_bank) ? next_row : start_row;
  assign rd_row2 = (2'd2 < start_bank) ? next_row : start_row;
  assign rd_row3 = start_row;

  // STAGE 1
  // The bank registers drive the macros in this cycle. Broadcast and token rows are read
  // through one-hot selects loaded at the issue.
  reg                  s1_data_reg;
  (* keep *)
  reg  [          1:0] s1_bc_reg;  // two copies
  reg  [          2:0] s1_num_reg;
  reg  [          1:0] s1_rot_reg;
  (* keep *)
  reg  [2*BC_ROWS-1:0] bc_onehot_reg;  // two copies
  reg  [ FCT_ROWS-1:0] fct_onehot_reg;
  wire                 s1_clk;
  wire [  BC_ROWS-1:0] bc_select = {{(BC_ROWS - 1) {1'b0}}, 1'b1} << issue_bc_reg[BPTR_W-2:0];

  ysl_clock_gate #(
      .FLOPS(1 + 2 + 3 + 2 + 2 * BC_ROWS + FCT_ROWS)
  ) u_s1_gate (
      .clk    (clk),
      .en     (issue_any),
      .test_en(cg_test_en),
      .gclk   (s1_clk)
  );

  always @(posedge s1_clk) begin
    s1_data_reg <= issue_data;
    s1_bc_reg <= {2{one_bc_reg}};
    s1_num_reg <= issue_data ? data_num : (one_bc_reg ? 3'd4 : 3'd1);
    s1_rot_reg <= issue_data ? start_bank : 2'd0;
    bc_onehot_reg <= (issue_one && one_bc_reg) ? {2{bc_select}} : {(2 * BC_ROWS) {1'b0}};
    fct_onehot_reg    <= (issue_one && !one_bc_reg) ?
        ({{(FCT_ROWS - 1) {1'b0}}, 1'b1} << issue_fct_reg[FPTR_W-2:0]) : {FCT_ROWS{1'b0}};
  end

  assign bc_onehot  = bc_onehot_reg;
  assign fct_onehot = fct_onehot_reg;

  wire [63:0] bc_message = bc_read[63:0];
  wire [SEQ_W-1:0] bc_seq = bc_read[64+:SEQ_W];
  wire [3:0] fct_chan = fct_read[3:0];
  wire [SEQ_W-1:0] fct_seq = fct_read[4+:SEQ_W];

  wire [GROUP_W-1:0] bc_group = {
    `YSL_K_CTRL,
    8'h00,
    8'h00,
    1'b0,
    bc_seq,
    `YSL_KS_EBF,
    `YSL_K_DATA,
    bc_message[63:32],
    `YSL_K_DATA,
    bc_message[31:0],
    ENTRY_SBF
  };
  wire [GROUP_W-1:0] fct_group = {
    {(3 * ENTRY_W) {1'b0}}, `YSL_K_CTRL, 8'h00, 1'b0, fct_seq, `YSL_SCW_FCT, fct_chan, `YSL_KS_SCW
  };

  // STAGE 2
  // The macro output goes through one 2:1 choice into the FIFO rows.
  reg [GROUP_W-1:0] made_group_reg;
  (* keep *)
  reg [PICK_COPIES-1:0] s2_data_reg;
  reg [2:0] s2_num_reg;
  reg [1:0] s2_rot_reg;
  wire made_clk;
  wire s2_clk;

  ysl_clock_gate #(
      .FLOPS(GROUP_W)
  ) u_made_gate (
      .clk    (clk),
      .en     (s1_valid_reg && !s1_data_reg),
      .test_en(cg_test_en),
      .gclk   (made_clk)
  );

  generate
    for (column = 0; column < GROUP_W; column = column + 1) begin : g_made
      always @(posedge made_clk) begin
        made_group_reg[column] <= s1_bc_reg[column*2/GROUP_W] ? bc_group[column] : fct_group[column];
      end
    end
  endgenerate

  ysl_clock_gate #(
      .FLOPS(PICK_COPIES + 3 + 2)
  ) u_s2_gate (
      .clk    (clk),
      .en     (s1_valid_reg),
      .test_en(cg_test_en),
      .gclk   (s2_clk)
  );

  always @(posedge s2_clk) begin
    s2_data_reg <= {PICK_COPIES{s1_data_reg}};
    s2_num_reg  <= s1_num_reg;
    s2_rot_reg  <= s1_rot_reg;
  end

  wire [GROUP_W-1:0] push_group;

  generate
    for (column = 0; column < GROUP_W; column = column + 1) begin : g_push
      assign push_group[column] = s2_data_reg[column*PICK_COPIES/GROUP_W] ? rd_data[column] :
          made_group_reg[column];
    end
  endgenerate

  // FIFO
  // Rows hold groups in bank order with their rotation, which is applied on the way out.
  reg  [            1:0] fifo_wr_reg;
  (* keep *)
  reg  [2*RD_COPIES-1:0] fifo_rd_reg;  // copies of the read pointer
  wire                   fifo_push = s2_valid_reg;
  wire                   fifo_pop = (fifo_count_reg != 3'd0) && !skid_full_reg;
  wire [     HEAD_W-1:0] fifo_row                                              [0:FIFO_DEPTH-1];

  generate
    for (row = 0; row < FIFO_DEPTH; row = row + 1) begin : g_fifo
      localparam [1:0] ROW_INDEX = row;

      wire              row_clk;
      (* keep *)
      reg  [HEAD_W-1:0] row_reg;  // rotation copies kept apart

      ysl_clock_gate #(
          .FLOPS(HEAD_W)
      ) u_gate (
          .clk    (clk),
          .en     (fifo_push && (fifo_wr_reg == ROW_INDEX)),
          .test_en(cg_test_en),
          .gclk   (row_clk)
      );

      always @(posedge row_clk) begin
        row_reg <= {{ROT_COPIES{s2_rot_reg}}, s2_num_reg, push_group};
      end

      assign fifo_row[row] = row_reg;
    end
  endgenerate

  assign fifo_count_next = fifo_count_reg + {2'b00, fifo_push} - {2'b00, fifo_pop};

  // HEAD
  // Each copy of the read pointer selects a slice of the head row.
  wire [HEAD_W-1:0] head;

  generate
    for (column = 0; column < HEAD_W; column = column + 1) begin : g_head
      localparam COPY = column * RD_COPIES / HEAD_W;
      assign head[column] = fifo_row[fifo_rd_reg[COPY*2+:2]][column];
    end
  endgenerate

  wire [GROUP_W-1:0] head_group = head[GROUP_W-1:0];
  wire [2:0] head_num = head[GROUP_W+:3];
  wire [2*ROT_COPIES-1:0] head_rot = head[GROUP_W+3+:2*ROT_COPIES];
  wire [GROUP_W-1:0] head_rotated;

  generate
    for (column = 0; column < GROUP_W; column = column + 1) begin : g_rotate
      localparam COPY = column * ROT_COPIES / GROUP_W;
      localparam integer SLOT = column / ENTRY_W;
      localparam integer BIT = column % ENTRY_W;
      localparam [1:0] SLOT_INDEX = SLOT[1:0];
      wire [1:0] source = SLOT_INDEX + head_rot[COPY*2+:2];
      assign head_rotated[column] = head_group[source*ENTRY_W+BIT];
    end
  endgenerate

  // OUTPUT AND SKID
  // The FIFO pops only while the skid register is empty, so rp_ready only decides whether
  // the output register takes the skid or the head and never reaches the FIFO pointers.
  reg [GROUP_W-1:0] out_data_reg;
  reg [2:0] out_num_reg;
  reg [GROUP_W-1:0] skid_data_reg;
  reg [2:0] skid_num_reg;
  (* keep *)
  reg [PICK_COPIES-1:0] skid_pick_reg;  // copies of skid_full_reg for the output choice
  reg rp_valid_reg;

  wire out_take = rp_valid_reg && rp_ready;
  wire out_free = !out_full_reg || out_take;
  wire out_load = out_free && (skid_full_reg || fifo_pop);
  wire skid_load = fifo_pop && !out_free;

  assign out_full_next  = out_free ? (skid_full_reg || fifo_pop) : 1'b1;
  assign skid_full_next = skid_full_reg ? !out_free : skid_load;

  wire out_clk;
  wire skid_clk;

  ysl_clock_gate #(
      .FLOPS(GROUP_W + 3)
  ) u_out_gate (
      .clk    (clk),
      .en     (out_load),
      .test_en(cg_test_en),
      .gclk   (out_clk)
  );

  generate
    for (column = 0; column < GROUP_W; column = column + 1) begin : g_out
      always @(posedge out_clk) begin
        out_data_reg[column] <= skid_pick_reg[column*PICK_COPIES/GROUP_W] ? skid_data_reg[column] :
            head_rotated[column];
      end
    end
  endgenerate

  always @(posedge out_clk) begin
    out_num_reg <= skid_full_reg ? skid_num_reg : head_num;
  end

  ysl_clock_gate #(
      .FLOPS(GROUP_W + 3)
  ) u_skid_gate (
      .clk    (clk),
      .en     (skid_load),
      .test_en(cg_test_en),
      .gclk   (skid_clk)
  );

  always @(posedge skid_clk) begin
    skid_data_reg <= head_rotated;
    skid_num_reg  <= head_num;
  end

  // Groups read ahead are offered only once the replay has started
  wire release_next = rp_start || (active_reg && !hold);

  always @(posedge clk) begin
    if (flush[G_OUT]) begin
      s1_valid_reg   <= 1'b0;
      s2_valid_reg   <= 1'b0;
      fifo_wr_reg    <= 2'd0;
      fifo_rd_reg    <= {(2 * RD_COPIES) {1'b0}};
      fifo_count_reg <= 3'd0;
      out_full_reg   <= 1'b0;
      skid_full_reg  <= 1'b0;
      skid_pick_reg  <= {PICK_COPIES{1'b0}};
      rp_valid_reg   <= 1'b0;
    end else begin
      s1_valid_reg <= issue_any;
      s2_valid_reg <= s1_valid_reg;
      fifo_wr_reg  <= fifo_wr_reg + {1'b0, fifo_push};
      for (index = 0; index < RD_COPIES; index = index + 1) begin
        fifo_rd_reg[index*2+:2] <= fifo_rd_reg[index*2+:2] + {1'b0, fifo_pop};
      end
      fifo_count_reg <= fifo_count_next;
      out_full_reg   <= out_full_next;
      skid_full_reg  <= skid_full_next;
      skid_pick_reg  <= {PICK_COPIES{skid_full_next}};
      rp_valid_reg   <= out_full_next && release_next;
    end
  end

  assign rp_valid = rp_valid_reg;
  assign rp_data  = out_data_reg;
  assign rp_num   = out_num_reg;

  // ACTIVE
  always @(posedge clk) begin
    if (clear[G_ISSUE]) begin
      active_reg <= 1'b0;
    end else if (rp_start) begin
      active_reg <= 1'b1;
    end else if (drained) begin
      active_reg <= 1'b0;
    end
  end

  assign rp_active = active_reg;

endmodule
