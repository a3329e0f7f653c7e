// Transmit packing and staging of one channel.
`include "ysl_defs.vh"
module ysl_vcbuf_txin (
    input wire clk,
    input wire rst_n,
    input wire port_rst_n,
    input wire cg_test_en,

    // AXI4-Stream in
    input  wire [63:0] s_tdata,
    input  wire [ 7:0] s_tkeep,
    input  wire        s_tlast,
    input  wire        s_tuser,
    input  wire        s_tvalid,
    output wire        s_tready,

    // buffer write side
    input  wire            grant,
    input  wire [     3:0] free_num,
    output wire            eligible,
    output wire [     2:0] drain_num,
    output wire [     6:0] wr_ptr,
    output wire [4*36-1:0] bank_entry,
    output wire            bad_tkeep,

    // link-reset discard
    input  wire       drop_start,
    output wire       end_staged,
    output wire [7:0] cut_left
);

  localparam ENTRY_W = `YSL_TAG_W + `YSL_WORD_W;
  localparam STAGE_DEPTH = 8;
  localparam [3:0] STAGE_LIMIT = 4'd6;  // room for one more beat of two words
  localparam [3:0] STAGE_LIMIT_OPEN = 4'd4;  // and for the beat not yet counted
  localparam [7:0] HELD_LIMIT = 8'd126;
  localparam [7:0] HELD_LIMIT_OPEN = 8'd124;
  localparam [3:0] TAG_FULL = 4'b0011;

  // INGRESS REGISTER
  // The port goes straight into flops with no reset and no enable, because the
  // clock tree delays the capturing flops by several nanoseconds and hold repair
  // pads every input path to match. The beat counts only when the ready of the
  // same cycle was high, which in_ready_reg carries along.
  reg [63:0] in_data_reg;
  reg [ 7:0] in_keep_reg;
  reg        in_last_reg;
  reg        in_user_reg;
  reg        in_valid_reg;  // raw TVALID
  reg        in_ready_reg;  // TREADY of the same cycle

  always @(posedge clk) begin
    in_data_reg  <= s_tdata;
    in_keep_reg  <= s_tkeep;
    in_last_reg  <= s_tlast;
    in_user_reg  <= s_tuser;
    in_valid_reg <= s_tvalid;
  end

  // STATE
  reg [2:0] in_ptr_reg;  // staging slot of the next word
  reg [6:0] wr_ptr_reg;
  reg [2:0] view_ptr_reg;  // staging slot of the drain granted last
  reg [7:0] held_reg;  // staged plus buffered words
  reg       tready_reg;
  reg [3:0] stage_count_reg;  // words staged and not drained
  reg       eligible_reg;
  reg       drop_reg;  // beats of a cut packet are dropped up to its tlast
  reg [7:0] cut_left_reg;  // held words of the cut packet still to skip

  // BEAT DECODE
  reg [3:0] byte_count;
  reg       keep_ok;

  always @(*) begin
    keep_ok    = 1'b1;
    byte_count = 4'd8;
    case (in_keep_reg)
      8'h01:   byte_count = 4'd1;
      8'h03:   byte_count = 4'd2;
      8'h07:   byte_count = 4'd3;
      8'h0F:   byte_count = 4'd4;
      8'h1F:   byte_count = 4'd5;
      8'h3F:   byte_count = 4'd6;
      8'h7F:   byte_count = 4'd7;
      8'hFF:   byte_count = 4'd8;
      default: keep_ok = 1'b0;
    endcase
  end

  wire accept = in_valid_reg && in_ready_reg;
  wire stage_accept = accept && !drop_reg;
  wire last_bad = in_last_reg && !keep_ok;
  wire one_word = in_last_reg && keep_ok && (byte_count <= 4'd4);
  wire [1:0] low_bytes = byte_count[1:0] - 2'd1;
  wire [3:0] tag_first = one_word ? {1'b1, in_user_reg, low_bytes} : TAG_FULL;
  wire [3:0] tag_second = !in_last_reg ? TAG_FULL : last_bad ? {2'b11, 2'b11} : {1'b1, in_user_reg, low_bytes};
  wire [1:0] accept_words = !stage_accept ? 2'd0 : one_word ? 2'd1 : 2'd2;

  assign bad_tkeep  = accept && last_bad;
  assign end_staged = stage_accept && in_last_reg;

  // DRAIN TO BUFFER
  // The count and the drain request are registers, so the write arbiter starts
  // from flops.
  assign drain_num = (stage_count_reg >= 4'd4) ? 3'd4 : stage_count_reg[2:0];
  assign eligible  = eligible_reg;

  wire [2:0] drained = grant ? drain_num : 3'd0;
  wire [3:0] stage_next = stage_count_reg + {2'b00, accept_words} - {1'b0, drained};
  wire [7:0] held_sum = held_reg + {6'd0, accept_words};
  wire [7:0] held_next = held_sum - {4'd0, free_num};

  always @(posedge clk) begin
    if (!rst_n) begin
      in_ptr_reg <= 3'd0;
      wr_ptr_reg <= 7'd0;
      view_ptr_reg <= 3'd0;
      held_reg <= 8'd0;
      stage_count_reg <= 4'd0;
      eligible_reg <= 1'b0;
    end else begin
      in_ptr_reg <= in_ptr_reg + {1'b0, accept_words};
      wr_ptr_reg <= wr_ptr_reg + {4'd0, drained};
      if (grant) begin
        view_ptr_reg <= wr_ptr_reg[2:0];
      end
      held_reg <= held_next;
      stage_count_reg <= stage_next;
      eligible_reg <= (stage_next >= 4'd4) || ((stage_next != 4'd0) && !stage_accept);
    end
  end

  // CUT PACKET
  // A cut packet whose tlast beat has not been taken yet owns every word held
  // here. Its later beats are dropped at the ingress register, and the held
  // words are skipped by count, so the port never waits for the read side.
  always @(posedge clk) begin
    if (!rst_n) begin
      drop_reg     <= 1'b0;
      cut_left_reg <= 8'd0;
    end else begin
      drop_reg <= drop_start || (drop_reg && !(accept && in_last_reg));
      if (drop_start) begin
        cut_left_reg <= held_next;
      end else if (cut_left_reg != 8'd0) begin
        cut_left_reg <= cut_left_reg - {4'd0, free_num};
      end
    end
  end

  assign cut_left = cut_left_reg;

  // READY
  // A beat taken at the port reaches the staging ring one cycle later, so the
  // ready of the next cycle is decided before the port beat of this cycle is
  // known. While the ready is high that beat is counted as two words, by the
  // lower limits. The ready and its copy are reset by the unit's reset input,
  // one cycle ahead of the staging state, so no beat enters the ring while the
  // staging is in reset.
  wire [3:0] stage_limit = tready_reg ? STAGE_LIMIT_OPEN : STAGE_LIMIT;
  wire [7:0] held_limit = tready_reg ? HELD_LIMIT_OPEN : HELD_LIMIT;

  always @(posedge clk) begin
    if (!port_rst_n) tready_reg <= 1'b0;
    else tready_reg <= (stage_next <= stage_limit) && (held_sum <= held_limit);
  end

  always @(posedge clk) begin
    if (!port_rst_n) in_ready_reg <= 1'b0;
    else in_ready_reg <= tready_reg;
  end

  assign s_tready = tready_reg;
  assign wr_ptr   = wr_ptr_reg;

  // STAGING RING
  // Entry e holds the word whose buffer index is e modulo 8, so each RAM bank
  // picks its word from one of two entries. A drained entry is read in the
  // cycle after its grant, and the earliest beat that can overwrite it is
  // taken at the end of that cycle.
  wire [ENTRY_W-1:0] entry_first = {tag_first, in_data_reg[31:0]};
  wire [ENTRY_W-1:0] entry_second = {tag_second, in_data_reg[63:32]};
  wire [ENTRY_W-1:0] stage_entry[0:STAGE_DEPTH-1];
  wire [2:0] in_slot = in_ptr_reg;
  wire [2:0] in_slot_next = in_ptr_reg + 3'd1;

  genvar entry;
  generate
    for (entry = 0; entry < STAGE_DEPTH; entry = entry + 1) begin : g_stage
      localparam [2:0] SLOT = entry;

      wire               take_first = stage_accept && (in_slot == SLOT);
      wire               take_second = stage_accept && !one_word && (in_slot_next == SLOT);
      wire               entry_clk;
      reg  [ENTRY_W-1:0] entry_reg;

      ysl_clock_gate #(
          .FLOPS(ENTRY_W)
      ) u_gate (
          .clk    (clk),
          .en     (take_first || take_second),
          .test_en(cg_test_en),
          .gclk   (entry_clk)
      );

      always @(posedge entry_clk) begin
        entry_reg <= take_first ? entry_first : entry_second;
      end

      assign stage_entry[entry] = entry_reg;
    end
  endgenerate

  // BANK VIEW
  genvar bank;
  generate
    for (bank = 0; bank < `YSL_BEAT_WORDS; bank = bank + 1) begin : g_bank
      localparam [1:0] BANK = bank;

      wire       wrap = {1'b0, BANK} < {1'b0, view_ptr_reg[1:0]};
      wire [2:0] slot = {view_ptr_reg[2] ^ wrap, BANK};

      assign bank_entry[bank*ENTRY_W+:ENTRY_W] = stage_entry[slot];
    end
  endgenerate

endmodule
