// Replay source: walks the seq table from acked and streams the stored items in order.
`include "ysl_defs.vh"
module ysl_retry_replay #(
    parameter LOOK_COPIES = 3,
    parameter BC_COPIES   = 5,
    parameter FCT_COPIES  = 3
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
    input wire                  free_busy,
    input wire                  write_busy,
    input wire [`YSL_SEQ_W-1:0] acked_seq,
    input wire [`YSL_SEQ_W-1:0] last_rep,
    input wire [          10:0] data_free,
    input wire [           4:0] bc_free,
    input wire [           6:0] fct_free,

    // seq table
    output wire [6*LOOK_COPIES-1:0] look_index,
    input  wire [1:0] look_kind,
    input  wire [7:0] look_data_end,

    // stores
    output reg  [  `YSL_BEAT_WORDS-1:0] rd_en,
    output wire [                  7:0] rd_row0,
    output wire [                  7:0] rd_row1,
    output wire [                  7:0] rd_row2,
    output wire [                  7:0] rd_row3,
    input  wire [`YSL_BEAT_ENTRY_W-1:0] rd_data,
    output wire [4*BC_COPIES-1:0] bc_index,
    input  wire [    64+`YSL_SEQ_W-1:0] bc_read,
    output wire [6*FCT_COPIES-1:0] fct_index,
    input  wire [     4+`YSL_SEQ_W-1:0] fct_read
);

  // LINK RESET COPY
  // Every module takes its own copy one flop after mgmt, so all copies agree in every cycle.
  // The keep attribute stops synthesis from merging the identical copies into one net.
  reg link_reset_reg;

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) link_reset_reg <= 1'b0;
    else link_reset_reg <= link_reset;
  end

  localparam SEQ_W = `YSL_SEQ_W;
  localparam ENTRY_W = `YSL_ENTRY_W;
  localparam GROUP_W = `YSL_BEAT_ENTRY_W;
  localparam FIFO_DEPTH = 4;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SEEK = 3'd1;
  localparam [2:0] ST_LOOK = 3'd2;
  localparam [2:0] ST_DATA = 3'd3;
  localparam [2:0] ST_ONE = 3'd4;
  localparam [2:0] ST_DRAIN = 3'd5;

  localparam [ENTRY_W-1:0] ENTRY_SBF = {`YSL_K_CTRL, 8'h00, 8'h00, `YSL_FRM_SBF, `YSL_KS_FRM};

  wire                link_clear = !rst_n || link_reset_reg;
  wire                flush = link_clear || rp_start;

  integer             slot;

  // ISSUE STATE
  reg     [      2:0] state_reg;
  reg     [SEQ_W-1:0] issue_seq_reg;
  reg     [     10:0] issue_data_reg;
  reg     [      4:0] issue_bc_reg;
  reg     [      6:0] issue_fct_reg;
  reg     [      7:0] left_reg;  // data entries of the item not yet issued
  reg                 one_bc_reg;  // single group is a broadcast, else a token

  reg                 s1_valid_reg;
  reg                 s2_valid_reg;
  reg     [      2:0] fifo_count_reg;
  reg                 active_reg;

  wire    [SEQ_W-1:0] issue_ahead = issue_seq_reg - acked_seq - 7'd1;
  wire    [SEQ_W-1:0] rep_ahead = last_rep - acked_seq;
  wire                issue_done = issue_ahead == rep_ahead;
  wire                issue_freed = issue_ahead > rep_ahead;
  wire    [      7:0] item_entries = look_data_end - issue_data_reg[7:0];

  wire    [      2:0] in_flight = fifo_count_reg + {2'b00, s1_valid_reg} + {2'b00, s2_valid_reg};
  wire                can_issue = (in_flight < FIFO_DEPTH) && !write_busy && !rp_start;
  wire                left_short = left_reg <= 8'd4;
  wire    [      2:0] data_num = left_short ? left_reg[2:0] : 3'd4;
  wire                issue_data = (state_reg == ST_DATA) && can_issue && (left_reg != 8'd0);
  wire                issue_one = (state_reg == ST_ONE) && can_issue;
  wire                issue_any = issue_data || issue_one;


  always @(posedge clk) begin
    if (link_clear) begin
      state_reg <= ST_IDLE;
    end else if (rp_start) begin
      state_reg <= ST_SEEK;
    end else begin
      case (state_reg)
        ST_SEEK: begin
          if (!free_busy) begin
            state_reg <= ST_LOOK;
          end
        end
        ST_LOOK: begin
          if (issue_done) begin
            state_reg <= ST_DRAIN;
          end else if (issue_freed) begin
            state_reg <= ST_SEEK;
          end else if (look_kind == `YSL_ITEM_DATA) begin
            state_reg <= ST_DATA;
          end else begin
            state_reg <= ST_ONE;
          end
        end
        ST_DATA: begin
          if (left_reg == 8'd0 || (issue_data && left_short)) begin
            state_reg <= ST_LOOK;
          end
        end
        ST_ONE: begin
          if (issue_one) begin
            state_reg <= ST_LOOK;
          end
        end
        ST_DRAIN: begin
          if (!active_reg) begin
            state_reg <= ST_IDLE;
          end
        end
        default: ;
      endcase
    end
  end

  wire issue_load = link_clear || ((state_reg == ST_SEEK) && !free_busy) || (state_reg == ST_LOOK) ||
      issue_any || ((state_reg == ST_DATA) && (left_reg == 8'd0));
  wire issue_clk;

  ysl_clock_gate #(
      .FLOPS(SEQ_W + 11 + 5 + 7 + 8 + 1 + 6 * LOOK_COPIES)
  ) u_issue_gate (
      .clk    (clk),
      .en     (issue_load),
      .test_en(cg_test_en),
      .gclk   (issue_clk)
  );

  always @(posedge issue_clk) begin
    if (link_clear) begin
      issue_seq_reg  <= {SEQ_W{1'b0}};
      issue_data_reg <= 11'd0;
      issue_bc_reg   <= 5'd0;
      issue_fct_reg  <= 7'd0;
      left_reg       <= 8'd0;
      one_bc_reg     <= 1'b0;
    end else if (state_reg == ST_SEEK) begin
      issue_seq_reg  <= acked_seq + 7'd1;
      issue_data_reg <= data_free;
      issue_bc_reg   <= bc_free;
      issue_fct_reg  <= fct_free;
    end else if (state_reg == ST_LOOK) begin
      left_reg   <= item_entries;
      one_bc_reg <= look_kind == `YSL_ITEM_BC;
    end else if (state_reg == ST_DATA) begin
      left_reg       <= left_reg - {5'd0, data_num};
      issue_data_reg <= issue_data_reg + {8'd0, data_num};
      if (left_short) begin
        issue_seq_reg <= issue_seq_reg + 7'd1;
      end
    end else begin
      issue_seq_reg <= issue_seq_reg + 7'd1;
      if (one_bc_reg) begin
        issue_bc_reg <= issue_bc_reg + 5'd1;
      end else begin
        issue_fct_reg <= issue_fct_reg + 7'd1;
      end
    end
  end

  // SEQ TABLE ROW COPIES
  // The row index selects 64:1 muxes in the seq table, so each copy serves a few bits.
  genvar copy;

  generate
    for (copy = 0; copy < LOOK_COPIES; copy = copy + 1) begin : g_look
      reg [5:0] index_reg;

      (* keep *) always @(posedge issue_clk) begin
        if (link_clear) begin
          index_reg <= 6'd0;
        end else if (state_reg == ST_SEEK) begin
          index_reg <= acked_seq[5:0] + 6'd1;
        end else if (state_reg == ST_LOOK) begin
          index_reg <= index_reg;
        end else if ((state_reg != ST_DATA) || left_short) begin
          index_reg <= index_reg + 6'd1;
        end
      end

      assign look_index[copy*6+:6] = index_reg;
    end
  endgenerate

  // DATA STORE READ
  // Entry issue_data + j sits in bank (issue_data + j) mod 4, one row further on for the
  // banks below the start bank.
  wire [1:0] start_bank = issue_data_reg[1:0];
  wire [7:0] start_row = issue_data_reg[9:2];
  wire [7:0] next_row = start_row + 8'd1;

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
  reg        s1_data_reg;
  reg        s1_bc_reg;
  reg  [2:0] s1_num_reg;
  reg  [1:0] s1_rot_reg;
  wire       s1_clk;

  ysl_clock_gate #(
      .FLOPS(1 + 1 + 3 + 2 + 4 * BC_COPIES + 6 * FCT_COPIES)
  ) u_s1_gate (
      .clk    (clk),
      .en     (issue_any),
      .test_en(cg_test_en),
      .gclk   (s1_clk)
  );

  always @(posedge s1_clk) begin
    s1_data_reg <= issue_data;
    s1_bc_reg   <= one_bc_reg;
    s1_num_reg  <= issue_data ? data_num : (one_bc_reg ? 3'd4 : 3'd1);
    s1_rot_reg  <= issue_data ? start_bank : 2'd0;
  end

  // Store row selects, one copy per slice of the row mux
  generate
    for (copy = 0; copy < BC_COPIES; copy = copy + 1) begin : g_bc_index
      reg [3:0] index_reg;

      (* keep *) always @(posedge s1_clk) begin
        index_reg <= issue_bc_reg[3:0];
      end

      assign bc_index[copy*4+:4] = index_reg;
    end

    for (copy = 0; copy < FCT_COPIES; copy = copy + 1) begin : g_fct_index
      reg [5:0] index_reg;

      (* keep *) always @(posedge s1_clk) begin
        index_reg <= issue_fct_reg[5:0];
      end

      assign fct_index[copy*6+:6] = index_reg;
    end
  endgenerate

  // STAGE 2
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
  wire [GROUP_W-1:0] made_group = s1_bc_reg ? bc_group : fct_group;

  reg [GROUP_W-1:0] s2_group_reg;  // data banks in bank order
  reg [2:0] s2_num_reg;
  reg [1:0] s2_rot_reg;
  wire s2_clk;

  ysl_clock_gate #(
      .FLOPS(GROUP_W + 3 + 2)
  ) u_s2_gate (
      .clk    (clk),
      .en     (s1_valid_reg),
      .test_en(cg_test_en),
      .gclk   (s2_clk)
  );

  always @(posedge s2_clk) begin
    s2_group_reg <= s1_data_reg ? rd_data : made_group;
    s2_num_reg   <= s1_num_reg;
    s2_rot_reg   <= s1_rot_reg;
  end

  // ROTATE
  reg [GROUP_W-1:0] rotated;
  reg [        1:0] source_bank;

  always @* begin
    rotated     = {GROUP_W{1'b0}};
    source_bank = 2'd0;
    for (slot = 0; slot < `YSL_BEAT_WORDS; slot = slot + 1) begin
      source_bank = slot[1:0] + s2_rot_reg;
      rotated[slot*ENTRY_W+:ENTRY_W] = s2_group_reg[source_bank*ENTRY_W+:ENTRY_W];
    end
  end

  // OUTPUT FIFO
  reg  [        1:0] fifo_wr_reg;
  reg  [        1:0] fifo_rd_reg;
  wire               fifo_push = s2_valid_reg;
  wire               fifo_pop = rp_valid && rp_ready;

  wire [GROUP_W-1:0] fifo_group                      [0:FIFO_DEPTH-1];
  wire [        2:0] fifo_num                        [0:FIFO_DEPTH-1];

  genvar row;

  generate
    for (row = 0; row < FIFO_DEPTH; row = row + 1) begin : g_fifo
      localparam [1:0] ROW_INDEX = row;

      wire               row_clk;
      reg  [GROUP_W-1:0] group_reg;
      reg  [        2:0] num_reg;

      ysl_clock_gate #(
          .FLOPS(GROUP_W + 3)
      ) u_gate (
          .clk    (clk),
          .en     (fifo_push && (fifo_wr_reg == ROW_INDEX)),
          .test_en(cg_test_en),
          .gclk   (row_clk)
      );

      always @(posedge row_clk) begin
        group_reg <= rotated;
        num_reg   <= s2_num_reg;
      end

      assign fifo_group[row] = group_reg;
      assign fifo_num[row]   = num_reg;
    end
  endgenerate

  wire [2:0] fifo_count_next = fifo_count_reg + {2'b00, fifo_push} - {2'b00, fifo_pop};

  always @(posedge clk) begin
    if (flush) begin
      s1_valid_reg   <= 1'b0;
      s2_valid_reg   <= 1'b0;
      fifo_wr_reg    <= 2'd0;
      fifo_rd_reg    <= 2'd0;
      fifo_count_reg <= 3'd0;
    end else begin
      s1_valid_reg   <= issue_any;
      s2_valid_reg   <= s1_valid_reg;
      fifo_wr_reg    <= fifo_wr_reg + {1'b0, fifo_push};
      fifo_rd_reg    <= fifo_rd_reg + {1'b0, fifo_pop};
      fifo_count_reg <= fifo_count_next;
    end
  end

  assign rp_valid = fifo_count_reg != 3'd0;
  assign rp_data  = fifo_group[fifo_rd_reg];
  assign rp_num   = fifo_num[fifo_rd_reg];

  // ACTIVE
  wire drained = (state_reg == ST_DRAIN) && !s1_valid_reg && !s2_valid_reg &&
      (fifo_count_next == 3'd0);

  always @(posedge clk) begin
    if (link_clear) begin
      active_reg <= 1'b0;
    end else if (rp_start) begin
      active_reg <= 1'b1;
    end else if (drained) begin
      active_reg <= 1'b0;
    end
  end

  assign rp_active = active_reg;

endmodule
