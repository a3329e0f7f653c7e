// Lane TX FIFO: four word-interleaved banks from the core clock to the lane TX clock.
`include "ysl_defs.vh"
module ysl_lane_txfifo (
    input wire cg_test_en,

    // core side
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     wr_flush,
    input  wire                     wr_valid,
    input  wire [              2:0] wr_num,
    input  wire [  `YSL_BEAT_W-1:0] wr_data,
    input  wire [`YSL_BEAT_K_W-1:0] wr_k,
    output wire [              3:0] wr_level,

    // lane TX side
    input  wire                                    tx_lane_clk,
    input  wire                                    tx_lane_rst_n,
    input  wire                                    rd_flush,
    input  wire                                    rd_en,
    output wire [                             1:0] rd_avail,
    output wire [2*(`YSL_WORD_W+`YSL_KFLAG_W)-1:0] rd_data,
    output wire                                    rd_any
);

  localparam ENTRY_W = `YSL_WORD_W + `YSL_KFLAG_W;
  localparam BANK_ADDR_W = 3;
  localparam BANKS = 4;

  // RESET COPIES
  // One copy per bank on each side and one for the pointers of that side.
  localparam CONTROL_RESET = BANKS;

  wire [BANKS:0] wr_reset_copy;
  wire [BANKS:0] rd_reset_copy;

  ysl_reset_copy #(
      .COPIES(BANKS + 1)
  ) u_wr_reset_copy (
      .clk(clk),
      .d  (rst_n),
      .q  (wr_reset_copy)
  );

  ysl_reset_copy #(
      .COPIES(BANKS + 1)
  ) u_rd_reset_copy (
      .clk(tx_lane_clk),
      .d  (tx_lane_rst_n),
      .q  (rd_reset_copy)
  );

  // BANKS
  wire [                BANKS-1:0] bank_wr_en;
  wire [                BANKS-1:0] bank_wr_ready;
  wire [        ENTRY_W*BANKS-1:0] bank_wr_data;
  wire [BANKS*(BANK_ADDR_W+1)-1:0] bank_wr_level;
  wire [                BANKS-1:0] bank_rd_en;
  wire [                BANKS-1:0] bank_rd_valid;
  wire [        ENTRY_W*BANKS-1:0] bank_rd_data;

  // The read side tracks the banks itself
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BANKS*(BANK_ADDR_W+1)-1:0] bank_rd_level;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      ysl_async_fifo #(
          .WIDTH (ENTRY_W),
          .ADDR_W(BANK_ADDR_W)
      ) u_fifo (
          .test_en (cg_test_en),
          .wr_clk  (clk),
          .wr_rst_n(wr_reset_copy[bank]),
          .wr_en   (bank_wr_en[bank]),
          .wr_data (bank_wr_data[bank*ENTRY_W+:ENTRY_W]),
          .wr_ready(bank_wr_ready[bank]),
          .wr_level(bank_wr_level[bank*(BANK_ADDR_W+1)+:BANK_ADDR_W+1]),
          .rd_clk  (tx_lane_clk),
          .rd_rst_n(rd_reset_copy[bank]),
          .rd_en   (bank_rd_en[bank]),
          .rd_valid(bank_rd_valid[bank]),
          .rd_data (bank_rd_data[bank*ENTRY_W+:ENTRY_W]),
          .rd_level(bank_rd_level[bank*(BANK_ADDR_W+1)+:BANK_ADDR_W+1])
      );
    end
  endgenerate

  // WRITE SIDE
  // A write goes in whole or not at all. The banks are never full while the
  // writer keeps within the level contract, so a bank that is not ready has
  // its link down and the write pointer restarts with the read pointer.
  // Bond drives the write from flops across the die, so everything that
  // does not depend on the write is formed ahead and the write only selects.
  reg     [              1:0] wr_bank_reg;
  reg     [              3:0] wr_level_reg;
  reg     [              1:0] wr_bank_next;
  reg     [              3:0] wr_level_next;
  reg     [        BANKS-1:0] wr_en_vec;
  reg     [ENTRY_W*BANKS-1:0] wr_data_vec;
  reg     [              5:0] level_base;
  reg     [              5:0] level_pairs;
  reg     [              3:0] level_after   [0:BANKS];
  reg     [              1:0] bank_after    [0:BANKS];
  reg     [              2:0] push_words;
  wire                        wr_open;
  wire                        wr_push;

  integer                     wr_index;
  integer                     sum_index;
  integer                     words;
  reg     [              1:0] wr_slot;

  assign wr_open = !wr_flush && (&bank_wr_ready);
  assign wr_push = wr_valid && wr_open && (wr_num != 3'd0);

  always @(*) begin
    case (wr_num)
      3'd1:    push_words = 3'd1;
      3'd2:    push_words = 3'd2;
      3'd3:    push_words = 3'd3;
      default: push_words = 3'd4;
    endcase
  end

  // Level and bank pointer after a write of each size. The level goes out in
  // word pairs, rounded up, so that four bits cover the whole FIFO.
  always @(*) begin
    level_base = 6'd0;
    for (sum_index = 0; sum_index < BANKS; sum_index = sum_index + 1) begin
      level_base = level_base + {2'b00, bank_wr_level[sum_index*(BANK_ADDR_W+1)+:BANK_ADDR_W+1]};
    end
    for (words = 0; words <= BANKS; words = words + 1) begin
      level_pairs = (level_base + words[5:0] + 6'd1) >> 1;
      level_after[words] = (level_pairs[5:4] != 2'b00) ? 4'd15 : level_pairs[3:0];
      bank_after[words] = wr_bank_reg + words[1:0];
    end
  end

  always @(*) begin
    wr_level_next = level_after[0];
    wr_bank_next  = wr_bank_reg;
    if (wr_push) begin
      wr_level_next = level_after[push_words];
      wr_bank_next  = bank_after[push_words];
    end
    if (!wr_open) begin
      wr_bank_next = 2'd0;
    end
  end

  // Input word of each bank, one-hot and registered with the bank pointer,
  // so each select drives one bank's word and not all four rotations.
  reg [BANKS-1:0] wr_pick_reg [0:BANKS-1];
  reg [BANKS-1:0] wr_pick_next[0:BANKS-1];
  reg [      1:0] pick_slot;

  always @(*) begin
    for (wr_index = 0; wr_index < BANKS; wr_index = wr_index + 1) begin
      pick_slot = wr_index[1:0] - wr_bank_next;
      wr_pick_next[wr_index] = 4'b0001 << pick_slot;
    end
  end

  genvar pick;
  generate
    for (pick = 0; pick < BANKS; pick = pick + 1) begin : g_pick
      (* keep *)
      always @(posedge clk) begin
        if (!wr_reset_copy[CONTROL_RESET]) begin
          wr_pick_reg[pick] <= 4'b0001 << pick;
        end else begin
          wr_pick_reg[pick] <= wr_pick_next[pick];
        end
      end
    end
  endgenerate

  always @(*) begin
    wr_en_vec   = {BANKS{1'b0}};
    wr_data_vec = {ENTRY_W * BANKS{1'b0}};
    for (wr_index = 0; wr_index < BANKS; wr_index = wr_index + 1) begin
      wr_slot = wr_index[1:0] - wr_bank_reg;
      wr_en_vec[wr_index] = wr_push && ({1'b0, wr_slot} < wr_num);
      for (sum_index = 0; sum_index < BANKS; sum_index = sum_index + 1) begin
        wr_data_vec[wr_index*ENTRY_W+:ENTRY_W] = wr_data_vec[wr_index*ENTRY_W+:ENTRY_W] |
            ({wr_k[sum_index*`YSL_KFLAG_W+:`YSL_KFLAG_W], wr_data[sum_index*`YSL_WORD_W+:`YSL_WORD_W]} &
             {ENTRY_W{wr_pick_reg[wr_index][sum_index]}});
      end
    end
  end

  always @(posedge clk) begin
    if (!wr_reset_copy[CONTROL_RESET]) begin
      wr_bank_reg  <= 2'd0;
      wr_level_reg <= 4'd15;
    end else begin
      wr_bank_reg  <= wr_bank_next;
      wr_level_reg <= wr_level_next;
    end
  end

  assign bank_wr_en   = wr_en_vec;
  assign bank_wr_data = wr_data_vec;
  assign wr_level     = wr_level_reg;

  // READ SIDE
  reg     [      1:0] rd_bank_reg;
  reg     [      1:0] rd_bank_next;
  wire    [      1:0] rd_bank_second;
  wire                head_valid;
  wire                second_valid;
  wire    [      1:0] pop_count;
  reg     [BANKS-1:0] rd_en_vec;
  reg     [      1:0] rd_slot;

  integer             rd_index;

  assign rd_bank_second = rd_bank_reg + 2'd1;
  assign head_valid     = bank_rd_valid[rd_bank_reg];
  assign second_valid   = head_valid && bank_rd_valid[rd_bank_second];
  assign rd_avail       = rd_flush ? 2'd0 : {second_valid, head_valid && !second_valid};
  assign pop_count      = (rd_en && !rd_flush) ? rd_avail : 2'd0;
  assign rd_any         = |bank_rd_valid;

  always @(*) begin
    for (rd_index = 0; rd_index < BANKS; rd_index = rd_index + 1) begin
      rd_slot = rd_index[1:0] - rd_bank_reg;
      rd_en_vec[rd_index] = rd_flush || ({1'b0, rd_slot} < {1'b0, pop_count});
    end
    if (rd_flush) begin
      rd_bank_next = 2'd0;
    end else begin
      rd_bank_next = rd_bank_reg + pop_count;
    end
  end

  // The two output words select their banks through copies of the pointer
  // of their own, so that no select drives the muxes of both words.
  (* keep *)reg [1:0] head_bank_reg;
  (* keep *)reg [1:0] second_bank_reg;

  always @(posedge tx_lane_clk) begin
    if (!rd_reset_copy[CONTROL_RESET]) begin
      rd_bank_reg     <= 2'd0;
      head_bank_reg   <= 2'd0;
      second_bank_reg <= 2'd1;
    end else begin
      rd_bank_reg     <= rd_bank_next;
      head_bank_reg   <= rd_bank_next;
      second_bank_reg <= rd_bank_next + 2'd1;
    end
  end

  assign bank_rd_en = rd_en_vec;
  assign rd_data = {
    bank_rd_data[second_bank_reg*ENTRY_W+:ENTRY_W], bank_rd_data[head_bank_reg*ENTRY_W+:ENTRY_W]
  };

endmodule
