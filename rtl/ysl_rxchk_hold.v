// Receive check hold buffer: data words wait here until JUDGE has judged their frame.
`include "ysl_defs.vh"
module ysl_rxchk_hold (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,

    // writes from UNFRM, entries in bank order
    input wire [                                         2:0] un_wr_count,
    input wire [                                         7:0] un_wr_base,
    input wire [`YSL_BEAT_WORDS*(`YSL_WORD_W+`YSL_TAG_W)-1:0] un_wr_entries,
    input wire                                                un_desc_push,
    input wire [                                         2:0] un_desc_off,
    input wire [                                         2:0] un_desc_chan,

    // data frame verdicts from JUDGE
    input wire jd_push,
    input wire jd_accept,

    // release state back to UNFRM
    output wire [7:0] hold_rd_ptr,
    output wire [1:0] desc_step,

    // accepted words to vcbuf
    output reg  [           `YSL_BEAT_WORDS-1:0] rxw_valid,
    output reg  [         `YSL_BEAT_WORDS*3-1:0] rxw_chan,
    output wire [               `YSL_BEAT_W-1:0] rxw_data,
    output wire [`YSL_BEAT_WORDS*`YSL_TAG_W-1:0] rxw_tag
);

  // RESET COPIES
  // 0: descriptor write and verdicts, 1: verdict flags and read index,
  // 2: window copies, 3: read issue, read stage and output.
  wire [3:0] rst_n_copy;
  wire [3:0] link_reset_copy;
  wire [3:0] reset_copy = ~rst_n_copy | link_reset_copy;

  ysl_reset_copy #(
      .COPIES(4)
  ) u_reset (
      .clk(clk),
      .d  (rst_n),
      .q  (rst_n_copy)
  );

  ysl_reset_copy #(
      .COPIES(4)
  ) u_link_reset (
      .clk(clk),
      .d  (link_reset),
      .q  (link_reset_copy)
  );

  // SIZES
  // 128 words: one 64-word frame waiting for its verdict, the next frame's
  // words arriving meanwhile (four a cycle over the six cycles from UNFRM
  // to the first read) and the pending word stay far below it. Release
  // keeps up with the line because every release cycle either moves four
  // words or finishes two frames. A frame has two framing words beyond its
  // data and a beat carries one frame end, so the line needs at least as
  // many beats for the same words and frames.
  localparam WORDS = `YSL_BEAT_WORDS;
  localparam ENTRY_W = `YSL_WORD_W + `YSL_TAG_W;
  localparam BANK_DEPTH = 32;
  localparam BANK_AW = 5;
  localparam DESC_DEPTH = 32;
  localparam DESC_AW = 5;
  localparam DESC_W = 8 + 3;  // {end pointer, channel}

  genvar bank;
  genvar row;
  integer               issue_bank;
  integer               row_bank;
  integer               stage_slot;
  integer               select_row;
  integer               out_slot;

  // BANKS
  // Word position p sits in bank p mod 4, row p / 4, so any four
  // consecutive positions use every bank once. UNFRM already places each
  // entry in its bank, so a row takes its data without a mux. The read
  // address is registered and decoded into a one-hot row select, so no
  // address bit drives a wide mux tree.
  reg     [BANK_AW-1:0] rd_row_reg [0:WORDS-1];
  reg     [  WORDS-1:0] rd_en_reg;
  wire    [ENTRY_W-1:0] bank_data  [0:WORDS-1];

  generate
    for (bank = 0; bank < WORDS; bank = bank + 1) begin : g_bank
      localparam [1:0] BANK_NUM = bank;

      wire [1:0] write_slot = BANK_NUM - un_wr_base[1:0];
      wire write_en = ({1'b0, write_slot} < un_wr_count);
      wire write_wrap = (write_slot > ~un_wr_base[1:0]);
      wire [BANK_AW-1:0] write_row = un_wr_base[2+:BANK_AW] + {{(BANK_AW - 1) {1'b0}}, write_wrap};
      wire [ENTRY_W-1:0] write_data = un_wr_entries[bank*ENTRY_W+:ENTRY_W];
      wire [ENTRY_W-1:0] row_data[0:BANK_DEPTH-1];
      reg [ENTRY_W-1:0] read_or;
      integer read_row;

      for (row = 0; row < BANK_DEPTH; row = row + 1) begin : g_row
        localparam [BANK_AW-1:0] ROW_NUM = row;

        wire               row_clk;
        reg  [ENTRY_W-1:0] row_reg;

        ysl_clock_gate #(
            .FLOPS(ENTRY_W)
        ) u_gate (
            .clk    (clk),
            .en     (write_en && (write_row == ROW_NUM)),
            .test_en(cg_test_en),
            .gclk   (row_clk)
        );

        always @(posedge row_clk) begin
          row_reg <= write_data;
        end

        assign row_data[row] = row_reg;
      end

      always @* begin
        read_or = {ENTRY_W{1'b0}};
        for (read_row = 0; read_row < BANK_DEPTH; read_row = read_row + 1) begin
          read_or = read_or | (row_data[read_row] &
                               {ENTRY_W{rd_row_reg[bank] == read_row[BANK_AW-1:0]}});
        end
      end

      // READ REGISTER
      wire               read_clk;
      reg  [ENTRY_W-1:0] read_reg;

      ysl_clock_gate #(
          .FLOPS(ENTRY_W)
      ) u_read_gate (
          .clk    (clk),
          .en     (rd_en_reg[bank]),
          .test_en(cg_test_en),
          .gclk   (read_clk)
      );

      always @(posedge read_clk) begin
        read_reg <= read_or;
      end

      assign bank_data[bank] = read_reg;
    end
  endgenerate

  // FRAME DESCRIPTORS
  reg  [     DESC_AW:0] desc_wr_reg;
  reg  [     DESC_AW:0] judged_reg;
  reg  [DESC_DEPTH-1:0] judged_hot_reg;  // one-hot copy of judged_reg
  reg  [     DESC_AW:0] rd_idx_reg;
  reg  [           7:0] rd_ptr_reg;
  reg  [           1:0] step_reg;
  reg  [DESC_DEPTH-1:0] accept_reg;
  wire [    DESC_W-1:0] desc_data                                     [0:DESC_DEPTH-1];
  wire [           7:0] desc_end = un_wr_base + {5'd0, un_desc_off};

  generate
    for (row = 0; row < DESC_DEPTH; row = row + 1) begin : g_desc
      localparam [DESC_AW-1:0] ROW_NUM = row;

      wire              row_clk;
      reg  [DESC_W-1:0] row_reg;

      ysl_clock_gate #(
          .FLOPS(DESC_W)
      ) u_gate (
          .clk    (clk),
          .en     (un_desc_push && (desc_wr_reg[DESC_AW-1:0] == ROW_NUM)),
          .test_en(cg_test_en),
          .gclk   (row_clk)
      );

      always @(posedge row_clk) begin
        row_reg <= {desc_end, un_desc_chan};
      end

      assign desc_data[row] = row_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (reset_copy[0]) begin
      desc_wr_reg    <= {(DESC_AW + 1) {1'b0}};
      judged_reg     <= {(DESC_AW + 1) {1'b0}};
      judged_hot_reg <= {{(DESC_DEPTH - 1) {1'b0}}, 1'b1};
    end else begin
      if (un_desc_push) begin
        desc_wr_reg <= desc_wr_reg + 1'b1;
      end
      if (jd_push) begin
        judged_reg     <= judged_reg + 1'b1;
        judged_hot_reg <= {judged_hot_reg[DESC_DEPTH-2:0], judged_hot_reg[DESC_DEPTH-1]};
      end
    end
  end

  // RELEASE STEP COPY
  // The release step also rotates the one-hot row select two rows ahead of
  // the window, 32 flops on top of the window copies and pointers. That
  // rotation takes its own copy of the step, formed from copies of
  // judged_reg and of the two verdicts, so neither copy drives more than
  // about 64 mux inputs. The keep attribute stops synthesis from merging
  // the copies.
  (* keep *)
  reg [DESC_AW:0] judged_copy_reg;
  (* keep *)
  reg x_accept_copy_reg;
  (* keep *)
  reg y_accept_copy_reg;

  (* keep *)
  always @(posedge clk) begin
    if (reset_copy[0]) begin
      judged_copy_reg <= {(DESC_AW + 1) {1'b0}};
    end else if (jd_push) begin
      judged_copy_reg <= judged_copy_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (reset_copy[1]) begin
      accept_reg <= {DESC_DEPTH{1'b0}};
    end else if (jd_push) begin
      accept_reg <= (accept_reg & ~judged_hot_reg) | (judged_hot_reg & {DESC_DEPTH{jd_accept}});
    end
  end

  // RELEASE WINDOW
  // Each cycle looks at the oldest judged frame (X) and the one after it
  // (Y). Discarded frames are skipped without using output slots.
  wire [DESC_AW:0] next_idx = rd_idx_reg + 1'b1;
  wire             x_ready = (rd_idx_reg != judged_reg);
  wire             y_ready = x_ready && (next_idx != judged_reg);

  // X and Y descriptor copies
  reg  [      7:0] x_end_reg;
  reg  [      2:0] x_chan_reg;
  reg              x_accept_reg;
  reg  [      7:0] y_end_reg;
  reg  [      2:0] y_chan_reg;
  reg              y_accept_reg;

  wire [      7:0] x_rest = x_end_reg - rd_ptr_reg;
  wire [      7:0] y_len = y_end_reg - x_end_reg;

  // Number of judged frames the window moves past: 0, 1 (X) or 2 (X and Y)
  function [1:0] release_step;
    input x_ready_now;
    input x_accept_now;
    input y_ready_now;
    input y_accept_now;
    reg [2:0] free_slots;
    begin
      release_step = 2'd0;
      free_slots   = x_accept_now ? 3'd4 - x_rest[2:0] : 3'd4;
      if (x_ready_now && !(x_accept_now && x_rest > 8'd4)) begin
        release_step = 2'd1;
        if (y_ready_now && (!y_accept_now || y_len <= {5'd0, free_slots})) begin
          release_step = 2'd2;
        end
      end
    end
  endfunction

  wire x_ready_copy = (rd_idx_reg != judged_copy_reg);
  wire y_ready_copy = x_ready_copy && (next_idx != judged_copy_reg);
  wire [1:0] rotate_step = release_step(
      x_ready_copy, x_accept_copy_reg, y_ready_copy, y_accept_copy_reg
  );

  reg [2:0] take_x;
  reg [2:0] take_y;
  reg [2:0] slots;
  reg [6:0] read_base;
  reg [7:0] rd_ptr_next;
  reg [1:0] idx_step;

  always @* begin
    take_x      = 3'd0;
    take_y      = 3'd0;
    slots       = 3'd0;
    read_base   = rd_ptr_reg[6:0];
    rd_ptr_next = rd_ptr_reg;
    idx_step    = 2'd0;
    if (x_ready) begin
      if (x_accept_reg && x_rest > 8'd4) begin
        take_x      = 3'd4;
        rd_ptr_next = rd_ptr_reg + 8'd4;
      end else begin
        if (x_accept_reg) begin
          take_x = x_rest[2:0];
          slots  = 3'd4 - x_rest[2:0];
        end else begin
          read_base = x_end_reg[6:0];
          slots     = 3'd4;
        end
        rd_ptr_next = x_end_reg;
        idx_step    = 2'd1;
        if (y_ready) begin
          if (!y_accept_reg) begin
            rd_ptr_next = y_end_reg;
            idx_step    = 2'd2;
          end else if (y_len <= {5'd0, slots}) begin
            take_y      = y_len[2:0];
            rd_ptr_next = y_end_reg;
            idx_step    = 2'd2;
          end else begin
            take_y      = slots;
            rd_ptr_next = x_end_reg + {5'd0, slots};
          end
        end
      end
    end
  end

  wire [2:0] take = take_x + take_y;

  // DESCRIPTOR COPIES
  // The copies follow the window when it moves. A copy taken before its
  // frame was judged can be stale, so the frame being judged is written
  // into whichever copy it lands in, together with its verdict. The rows
  // two and three ahead of the window are read through a one-hot select,
  // and the third is the second shifted by one row.
  reg [DESC_DEPTH-1:0] ahead2_hot_reg;
  wire [DESC_DEPTH-1:0] ahead3_hot = {ahead2_hot_reg[DESC_DEPTH-2:0], ahead2_hot_reg[DESC_DEPTH-1]};
  reg [DESC_W-1:0] ahead2_data;
  reg [DESC_W-1:0] ahead3_data;
  reg [DESC_W-1:0] judged_data;

  always @* begin
    ahead2_data = {DESC_W{1'b0}};
    ahead3_data = {DESC_W{1'b0}};
    judged_data = {DESC_W{1'b0}};
    for (select_row = 0; select_row < DESC_DEPTH; select_row = select_row + 1) begin
      ahead2_data = ahead2_data | (desc_data[select_row] & {DESC_W{ahead2_hot_reg[select_row]}});
      ahead3_data = ahead3_data | (desc_data[select_row] & {DESC_W{ahead3_hot[select_row]}});
      judged_data = judged_data | (desc_data[select_row] & {DESC_W{judged_hot_reg[select_row]}});
    end
  end

  wire [DESC_W:0] ahead2_desc = {ahead2_data, |(accept_reg & ahead2_hot_reg)};
  wire [DESC_W:0] ahead3_desc = {ahead3_data, |(accept_reg & ahead3_hot)};
  wire [DESC_W:0] judged_desc = {judged_data, jd_accept};
  wire [DESC_W:0] x_copy = {x_end_reg, x_chan_reg, x_accept_reg};
  wire [DESC_W:0] y_copy = {y_end_reg, y_chan_reg, y_accept_reg};
  wire [     3:0] judged_at;

  genvar ahead;
  generate
    for (ahead = 0; ahead < 4; ahead = ahead + 1) begin : g_judged_at
      localparam [DESC_AW:0] OFFSET = ahead;

      assign judged_at[ahead] = (judged_reg == rd_idx_reg + OFFSET);
    end
  endgenerate

  reg [DESC_W:0] x_copy_next;
  reg [DESC_W:0] y_copy_next;
  reg            x_judged;
  reg            y_judged;

  always @* begin
    case (idx_step)
      2'd0: begin
        x_copy_next = x_copy;
        y_copy_next = y_copy;
        x_judged    = judged_at[0];
        y_judged    = judged_at[1];
      end
      2'd1: begin
        x_copy_next = y_copy;
        y_copy_next = ahead2_desc;
        x_judged    = judged_at[1];
        y_judged    = judged_at[2];
      end
      default: begin
        x_copy_next = ahead2_desc;
        y_copy_next = ahead3_desc;
        x_judged    = judged_at[2];
        y_judged    = judged_at[3];
      end
    endcase
    if (jd_push && x_judged) begin
      x_copy_next = judged_desc;
    end
    if (jd_push && y_judged) begin
      y_copy_next = judged_desc;
    end
  end

  always @(posedge clk) begin
    if (reset_copy[1]) begin
      rd_idx_reg <= {(DESC_AW + 1) {1'b0}};
      rd_ptr_reg <= 8'd0;
      step_reg   <= 2'd0;
    end else begin
      rd_idx_reg <= rd_idx_reg + {{(DESC_AW - 1) {1'b0}}, idx_step};
      rd_ptr_reg <= rd_ptr_next;
      step_reg   <= idx_step;
    end
  end

  always @(posedge clk) begin
    if (reset_copy[2]) begin
      ahead2_hot_reg <= {{(DESC_DEPTH - 3) {1'b0}}, 3'b100};
      {x_end_reg, x_chan_reg, x_accept_reg} <= {(DESC_W + 1) {1'b0}};
      {y_end_reg, y_chan_reg, y_accept_reg} <= {(DESC_W + 1) {1'b0}};
    end else begin
      case (rotate_step)
        2'd0: ahead2_hot_reg <= ahead2_hot_reg;
        2'd1: ahead2_hot_reg <= ahead3_hot;
        default: ahead2_hot_reg <= {ahead3_hot[DESC_DEPTH-2:0], ahead3_hot[DESC_DEPTH-1]};
      endcase
      if (jd_push || idx_step != 2'd0) begin
        {x_end_reg, x_chan_reg, x_accept_reg} <= x_copy_next;
        {y_end_reg, y_chan_reg, y_accept_reg} <= y_copy_next;
      end
    end
  end

  (* keep *)
  always @(posedge clk) begin
    if (reset_copy[2]) begin
      x_accept_copy_reg <= 1'b0;
      y_accept_copy_reg <= 1'b0;
    end else if (jd_push || idx_step != 2'd0) begin
      x_accept_copy_reg <= x_copy_next[0];
      y_accept_copy_reg <= y_copy_next[0];
    end
  end

  assign hold_rd_ptr = rd_ptr_reg;
  assign desc_step   = step_reg;

  // READ ISSUE
  reg [        1:0] read_slot;
  reg [  WORDS-1:0] read_en;
  reg [BANK_AW-1:0] read_row  [0:WORDS-1];

  always @* begin
    for (issue_bank = 0; issue_bank < WORDS; issue_bank = issue_bank + 1) begin
      read_slot = issue_bank[1:0] - read_base[1:0];
      read_en[issue_bank] = ({1'b0, read_slot} < take);
      read_row[issue_bank] = read_base[2+:BANK_AW] +
          {{(BANK_AW - 1) {1'b0}}, (issue_bank[1:0] < read_base[1:0])};
    end
  end

  reg [1:0] issue_lo_reg;
  reg [2:0] issue_take_reg;
  reg [2:0] issue_take_x_reg;
  reg [2:0] issue_x_chan_reg;
  reg [2:0] issue_y_chan_reg;

  always @(posedge clk) begin
    for (row_bank = 0; row_bank < WORDS; row_bank = row_bank + 1) begin
      if (read_en[row_bank]) begin
        rd_row_reg[row_bank] <= read_row[row_bank];
      end
    end
  end

  always @(posedge clk) begin
    if (reset_copy[3]) begin
      rd_en_reg        <= {WORDS{1'b0}};
      issue_take_reg   <= 3'd0;
      issue_lo_reg     <= 2'd0;
      issue_take_x_reg <= 3'd0;
      issue_x_chan_reg <= 3'd0;
      issue_y_chan_reg <= 3'd0;
    end else begin
      rd_en_reg        <= read_en;
      issue_take_reg   <= take;
      issue_lo_reg     <= read_base[1:0];
      issue_take_x_reg <= take_x;
      issue_x_chan_reg <= x_chan_reg;
      issue_y_chan_reg <= y_chan_reg;
    end
  end

  // READ STAGE
  // Slot j of the output takes bank (start + j) mod 4. The rotation is kept
  // as one one-hot bank select per slot, so each select bit drives one
  // entry width of gates.
  reg [      2:0] take_reg;
  reg [      2:0] take_x_reg;
  reg [      2:0] out_x_chan_reg;
  reg [      2:0] out_y_chan_reg;
  reg [WORDS-1:0] slot_bank_reg  [0:WORDS-1];

  always @(posedge clk) begin
    if (reset_copy[3]) begin
      take_reg       <= 3'd0;
      take_x_reg     <= 3'd0;
      out_x_chan_reg <= 3'd0;
      out_y_chan_reg <= 3'd0;
      for (stage_slot = 0; stage_slot < WORDS; stage_slot = stage_slot + 1) begin
        slot_bank_reg[stage_slot] <= {WORDS{1'b0}};
      end
    end else begin
      take_reg <= issue_take_reg;
      if (issue_take_reg != 3'd0) begin
        take_x_reg     <= issue_take_x_reg;
        out_x_chan_reg <= issue_x_chan_reg;
        out_y_chan_reg <= issue_y_chan_reg;
        for (stage_slot = 0; stage_slot < WORDS; stage_slot = stage_slot + 1) begin
          slot_bank_reg[stage_slot] <= {{(WORDS - 1) {1'b0}}, 1'b1} << (issue_lo_reg + stage_slot[1:0]);
        end
      end
    end
  end

  // OUTPUT REGISTER
  wire                        out_clk;
  reg  [     `YSL_BEAT_W-1:0] data_reg;
  reg  [WORDS*`YSL_TAG_W-1:0] tag_reg;
  reg  [     `YSL_BEAT_W-1:0] data_next;
  reg  [WORDS*`YSL_TAG_W-1:0] tag_next;
  reg  [           WORDS-1:0] valid_next;
  reg  [         WORDS*3-1:0] chan_next;
  reg  [         ENTRY_W-1:0] slot_entry;

  always @* begin
    for (out_slot = 0; out_slot < WORDS; out_slot = out_slot + 1) begin
      slot_entry = (bank_data[0] & {ENTRY_W{slot_bank_reg[out_slot][0]}}) |
          (bank_data[1] & {ENTRY_W{slot_bank_reg[out_slot][1]}}) |
          (bank_data[2] & {ENTRY_W{slot_bank_reg[out_slot][2]}}) |
          (bank_data[3] & {ENTRY_W{slot_bank_reg[out_slot][3]}});
      data_next[out_slot*32+:32] = slot_entry[31:0];
      tag_next[out_slot*`YSL_TAG_W+:`YSL_TAG_W] = slot_entry[32+:`YSL_TAG_W];
      valid_next[out_slot] = (out_slot < take_reg);
      chan_next[out_slot*3+:3] = (out_slot < take_x_reg) ? out_x_chan_reg : out_y_chan_reg;
    end
  end

  ysl_clock_gate #(
      .FLOPS(`YSL_BEAT_W + WORDS * `YSL_TAG_W)
  ) u_out_gate (
      .clk    (clk),
      .en     (take_reg != 3'd0),
      .test_en(cg_test_en),
      .gclk   (out_clk)
  );

  always @(posedge out_clk) begin
    data_reg <= data_next;
    tag_reg  <= tag_next;
  end

  assign rxw_data = data_reg;
  assign rxw_tag  = tag_reg;

  always @(posedge clk) begin
    if (reset_copy[3]) begin
      rxw_valid <= {WORDS{1'b0}};
      rxw_chan  <= {(WORDS * 3) {1'b0}};
    end else begin
      rxw_valid <= valid_next;
      if (take_reg != 3'd0) begin
        rxw_chan <= chan_next;
      end
    end
  end

endmodule
