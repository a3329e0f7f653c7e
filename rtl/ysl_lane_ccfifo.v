// Lane clock-compensation FIFO: four word-interleaved banks from the recovered clock to the core clock.
`include "ysl_defs.vh"
module ysl_lane_ccfifo (
    input wire cg_test_en,

    // recovered clock side
    input wire                                      rx_lane_clk,
    input wire                                      rx_lane_rst_n,
    input wire                                      wr_flush,
    input wire [                               1:0] wr_num,
    input wire [2*(`YSL_WORD_W+`YSL_KFLAG_W+1)-1:0] wr_data,

    // core side
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       rd_flush,
    input  wire                       rd_open_next,
    output wire [                2:0] rd_avail,
    output wire [    `YSL_BEAT_W-1:0] rd_data,
    output wire [  `YSL_BEAT_K_W-1:0] rd_k,
    output wire [`YSL_BEAT_WORDS-1:0] rd_err,
    input  wire [                2:0] rd_pop,
    output wire                       rd_any
);

  localparam ENTRY_W = `YSL_WORD_W + `YSL_KFLAG_W + 1;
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
      .clk(rx_lane_clk),
      .d  (rx_lane_rst_n),
      .q  (wr_reset_copy)
  );

  ysl_reset_copy #(
      .COPIES(BANKS + 1)
  ) u_rd_reset_copy (
      .clk(clk),
      .d  (rst_n),
      .q  (rd_reset_copy)
  );

  // BANKS
  wire [                BANKS-1:0] bank_wr_en;
  wire [                BANKS-1:0] bank_wr_ready;
  wire [        ENTRY_W*BANKS-1:0] bank_wr_data;
  wire [                BANKS-1:0] bank_rd_en;
  wire [                BANKS-1:0] bank_rd_valid;
  wire [        ENTRY_W*BANKS-1:0] bank_rd_data;

  // Levels are not needed here because both sides track the banks themselves
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BANKS*(BANK_ADDR_W+1)-1:0] bank_wr_level;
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
          .wr_clk  (rx_lane_clk),
          .wr_rst_n(wr_reset_copy[bank]),
          .wr_en   (bank_wr_en[bank]),
          .wr_data (bank_wr_data[bank*ENTRY_W+:ENTRY_W]),
          .wr_ready(bank_wr_ready[bank]),
          .wr_level(bank_wr_level[bank*(BANK_ADDR_W+1)+:BANK_ADDR_W+1]),
          .rd_clk  (clk),
          .rd_rst_n(rd_reset_copy[bank]),
          .rd_en   (bank_rd_en[bank]),
          .rd_valid(bank_rd_valid[bank]),
          .rd_data (bank_rd_data[bank*ENTRY_W+:ENTRY_W]),
          .rd_level(bank_rd_level[bank*(BANK_ADDR_W+1)+:BANK_ADDR_W+1])
      );
    end
  endgenerate

  // WRITE SIDE
  // Words that find their bank full are dropped, and the next word written
  // carries the error flag so that the loss is seen downstream.
  reg     [              1:0] wr_bank_reg;
  reg                         overflow_reg;
  reg     [              1:0] wr_bank_next;
  reg     [        BANKS-1:0] wr_en_vec;
  reg     [ENTRY_W*BANKS-1:0] wr_data_vec;
  reg     [        BANKS-1:0] target;
  wire                        wr_fits;
  wire                        wr_push;
  wire    [    2*ENTRY_W-1:0] wr_marked;
  reg     [              1:0] wr_slot;

  integer                     wr_index;

  assign wr_marked = {
    wr_data[2*ENTRY_W-1:ENTRY_W], wr_data[ENTRY_W-1] | overflow_reg, wr_data[ENTRY_W-2:0]
  };

  always @(*) begin
    target      = {BANKS{1'b0}};
    wr_data_vec = {ENTRY_W * BANKS{1'b0}};
    for (wr_index = 0; wr_index < BANKS; wr_index = wr_index + 1) begin
      wr_slot = wr_index[1:0] - wr_bank_reg;
      target[wr_index] = ({1'b0, wr_slot} < {1'b0, wr_num});
      wr_data_vec[wr_index*ENTRY_W+:ENTRY_W] = wr_slot[0] ? wr_marked[2*ENTRY_W-1:ENTRY_W] :
          wr_marked[ENTRY_W-1:0];
    end
  end

  assign wr_fits = ((target & bank_wr_ready) == target);
  assign wr_push = !wr_flush && (wr_num != 2'd0) && wr_fits;

  always @(*) begin
    wr_en_vec = wr_push ? target : {BANKS{1'b0}};
    if (wr_flush) begin
      wr_bank_next = 2'd0;
    end else begin
      wr_bank_next = wr_bank_reg + (wr_push ? wr_num : 2'd0);
    end
  end

  always @(posedge rx_lane_clk) begin
    if (!wr_reset_copy[CONTROL_RESET]) begin
      wr_bank_reg  <= 2'd0;
      overflow_reg <= 1'b0;
    end else begin
      wr_bank_reg <= wr_bank_next;
      if (wr_flush || wr_push) begin
        overflow_reg <= 1'b0;
      end else if (wr_num != 2'd0) begin
        overflow_reg <= 1'b1;
      end
    end
  end

  assign bank_wr_en   = wr_en_vec;
  assign bank_wr_data = wr_data_vec;

  // READ SIDE
  // The head words sit in a prefetch register so that rd_avail and the words
  // reach bond from flops. The bank heads and the register form one window
  // of up to eight words, and the register reloads from the window shifted by
  // the pop. Every candidate is formed ahead of the pop and only the final
  // selection waits for it, because the pop comes from a bond flop across
  // the die.
  localparam WINDOW = 2 * BANKS;
  localparam SHIFTS = BANKS + 1;

  reg     [              2:0] count_reg;
  reg     [              2:0] avail_reg;
  reg     [              1:0] rd_bank_reg;
  reg     [ENTRY_W*BANKS-1:0] entry_reg;
  reg     [              2:0] count_next;
  reg     [              1:0] rd_bank_next;
  reg     [ENTRY_W*BANKS-1:0] entry_next;
  reg     [        BANKS-1:0] rd_en_vec;
  reg     [        BANKS-1:0] head_valid;
  reg     [              2:0] bank_avail;
  reg     [      ENTRY_W-1:0] window       [0:WINDOW-1];
  reg     [              3:0] window_count;
  reg     [              3:0] room;
  reg     [              3:0] left;
  reg     [              2:0] fetch        [   0:BANKS];
  reg     [              2:0] count_after  [   0:BANKS];
  reg     [              1:0] bank_after   [   0:BANKS];
  reg     [        BANKS-1:0] take         [   0:BANKS];
  reg     [              1:0] rd_slot;
  reg     [              1:0] rd_bank;
  reg     [              1:0] position;
  reg                         entry_en;
  wire                        entry_clk;

  integer                     rd_index;
  integer                     shift;

  // bank heads in word order
  always @(*) begin
    for (rd_index = 0; rd_index < BANKS; rd_index = rd_index + 1) begin
      rd_bank = rd_bank_reg + rd_index[1:0];
      head_valid[rd_index] = bank_rd_valid[rd_bank];
    end
    if (head_valid == 4'b1111) begin
      bank_avail = 3'd4;
    end else if (head_valid[2:0] == 3'b111) begin
      bank_avail = 3'd3;
    end else if (head_valid[1:0] == 2'b11) begin
      bank_avail = 3'd2;
    end else begin
      bank_avail = {2'b00, head_valid[0]};
    end
  end

  // window of register and bank heads
  // Each window place takes the register or one bank through its own
  // registered one-hot select, loaded for the next cycle with the pointers,
  // so count_reg and rd_bank_reg do not fan out to every word mux.
  reg     [        3:0] from_entry_reg;
  reg     [  BANKS-1:0] from_bank_reg   [0:WINDOW-1];
  reg     [        3:0] from_entry_next;
  reg     [  BANKS-1:0] from_bank_next  [0:WINDOW-1];
  reg     [        3:0] from_entry_after[   0:BANKS];
  reg     [  BANKS-1:0] from_bank_after [   0:BANKS] [0:WINDOW-1];
  reg     [ENTRY_W-1:0] bank_word;
  reg     [        1:0] source_bank;

  integer               bank_index;

  always @(*) begin
    for (rd_index = 0; rd_index < WINDOW; rd_index = rd_index + 1) begin
      bank_word = {ENTRY_W{1'b0}};
      for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
        bank_word = bank_word |
            (bank_rd_data[bank_index*ENTRY_W+:ENTRY_W] & {ENTRY_W{from_bank_reg[rd_index][bank_index]}});
      end
      if ((rd_index < 4) && from_entry_reg[rd_index%4]) begin
        window[rd_index] = entry_reg[(rd_index%4)*ENTRY_W+:ENTRY_W];
      end else begin
        window[rd_index] = bank_word;
      end
    end
    window_count = {1'b0, count_reg} + {1'b0, bank_avail};
  end

  // outcome of every pop
  always @(*) begin
    for (shift = 0; shift <= BANKS; shift = shift + 1) begin
      room = 4'd4 - {1'b0, count_reg} + shift[3:0];
      fetch[shift] = (room < {1'b0, bank_avail}) ? room[2:0] : bank_avail;
      left = window_count - shift[3:0];
      count_after[shift] = (left > 4'd4) ? 3'd4 : left[2:0];
      bank_after[shift] = rd_bank_reg + fetch[shift][1:0];
      for (rd_index = 0; rd_index < BANKS; rd_index = rd_index + 1) begin
        rd_slot = rd_index[1:0] - rd_bank_reg;
        take[shift][rd_index] = ({1'b0, rd_slot} < fetch[shift]);
      end
      for (rd_index = 0; rd_index < WINDOW; rd_index = rd_index + 1) begin
        position = rd_index[1:0] - count_after[shift][1:0];
        source_bank = bank_after[shift] + position;
        from_bank_after[shift][rd_index] = 4'b0001 << source_bank;
        if (rd_index < 4) begin
          from_entry_after[shift][rd_index%4] = (rd_index < count_after[shift]);
        end
      end
    end
  end

  // POP DECODE
  // Each head word has its own decode of the pop, so that a decoded select
  // drives the muxes of one word. The keep attribute stops synthesis from
  // merging the copies.
  (* keep *) wire [SHIFTS-1:0] word_shift[0:BANKS-1];
  (* keep *) wire [SHIFTS-1:0] control_shift;

  genvar word_slot;
  generate
    for (word_slot = 0; word_slot < BANKS; word_slot = word_slot + 1) begin : g_shift
      assign word_shift[word_slot] = {
        rd_pop[2],
        !rd_pop[2] && (rd_pop[1:0] == 2'd3),
        !rd_pop[2] && (rd_pop[1:0] == 2'd2),
        !rd_pop[2] && (rd_pop[1:0] == 2'd1),
        !rd_pop[2] && (rd_pop[1:0] == 2'd0)
      };
    end
  endgenerate

  assign control_shift = {
    rd_pop[2],
    !rd_pop[2] && (rd_pop[1:0] == 2'd3),
    !rd_pop[2] && (rd_pop[1:0] == 2'd2),
    !rd_pop[2] && (rd_pop[1:0] == 2'd1),
    !rd_pop[2] && (rd_pop[1:0] == 2'd0)
  };

  // selection by the pop
  always @(*) begin
    for (rd_index = 0; rd_index < BANKS; rd_index = rd_index + 1) begin
      entry_next[rd_index*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
      for (shift = 0; shift <= BANKS; shift = shift + 1) begin
        entry_next[rd_index*ENTRY_W+:ENTRY_W] = entry_next[rd_index*ENTRY_W+:ENTRY_W] |
            (window[rd_index+shift] & {ENTRY_W{word_shift[rd_index][shift]}});
      end
    end
    count_next      = 3'd0;
    rd_bank_next    = 2'd0;
    rd_en_vec       = {BANKS{1'b0}};
    entry_en        = 1'b0;
    from_entry_next = 4'd0;
    for (rd_index = 0; rd_index < WINDOW; rd_index = rd_index + 1) begin
      from_bank_next[rd_index] = 4'd0;
    end
    for (shift = 0; shift <= BANKS; shift = shift + 1) begin
      if (control_shift[shift]) begin
        count_next      = count_after[shift];
        rd_bank_next    = bank_after[shift];
        rd_en_vec       = take[shift];
        entry_en        = (fetch[shift] != 3'd0) || (shift != 0);
        from_entry_next = from_entry_after[shift];
        for (rd_index = 0; rd_index < WINDOW; rd_index = rd_index + 1) begin
          from_bank_next[rd_index] = from_bank_after[shift][rd_index];
        end
      end
    end
    if (rd_flush) begin
      count_next      = 3'd0;
      rd_bank_next    = 2'd0;
      rd_en_vec       = {BANKS{1'b1}};
      entry_en        = 1'b0;
      from_entry_next = 4'd0;
      for (rd_index = 0; rd_index < WINDOW; rd_index = rd_index + 1) begin
        from_bank_next[rd_index] = 4'b0001 << rd_index[1:0];
      end
    end
  end

  // The count goes out through its own flop, cleared a cycle ahead when the
  // lane is about to leave ACTIVE, so bond never sees words outside ACTIVE.
  always @(posedge clk) begin
    if (!rd_reset_copy[CONTROL_RESET]) begin
      count_reg   <= 3'd0;
      avail_reg   <= 3'd0;
      rd_bank_reg <= 2'd0;
    end else begin
      count_reg   <= count_next;
      avail_reg   <= rd_open_next ? count_next : 3'd0;
      rd_bank_reg <= rd_bank_next;
    end
  end

  (* keep *)
  always @(posedge clk) begin
    if (!rd_reset_copy[CONTROL_RESET]) begin
      from_entry_reg <= 4'd0;
    end else begin
      from_entry_reg <= from_entry_next;
    end
  end

  genvar place;
  generate
    for (place = 0; place < WINDOW; place = place + 1) begin : g_place
      (* keep *)
      always @(posedge clk) begin
        if (!rd_reset_copy[CONTROL_RESET]) begin
          from_bank_reg[place] <= 4'b0001 << (place % BANKS);
        end else begin
          from_bank_reg[place] <= from_bank_next[place];
        end
      end
    end
  endgenerate

  ysl_clock_gate #(
      .FLOPS(ENTRY_W * BANKS)
  ) u_entry_gate (
      .clk    (clk),
      .en     (entry_en),
      .test_en(cg_test_en),
      .gclk   (entry_clk)
  );

  always @(posedge entry_clk) begin
    entry_reg <= entry_next;
  end

  assign bank_rd_en = rd_en_vec;
  assign rd_avail   = avail_reg;
  assign rd_any     = (|bank_rd_valid) || (count_reg != 3'd0);

  genvar word;
  generate
    for (word = 0; word < BANKS; word = word + 1) begin : g_word
      assign rd_data[word*`YSL_WORD_W+:`YSL_WORD_W] = entry_reg[word*ENTRY_W+:`YSL_WORD_W];
      assign rd_k[word*`YSL_KFLAG_W+:`YSL_KFLAG_W] =
          entry_reg[word*ENTRY_W+`YSL_WORD_W+:`YSL_KFLAG_W];
      assign rd_err[word] = entry_reg[word*ENTRY_W+ENTRY_W-1];
    end
  endgenerate

endmodule
