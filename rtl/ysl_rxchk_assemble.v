// Receive check UNFRM assembly: items for ANLS and hold-buffer writes.
`include "ysl_defs.vh"
module ysl_rxchk_assemble (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,

    // word actions of the walked sub-beat
    input wire                   step_valid,
    input wire                   step_break_err,
    input wire                   step_rollback,
    input wire [            3:0] step_err,
    input wire [            3:0] step_emit,
    input wire [            3:0] step_eop,
    input wire [            3:0] step_accept,
    input wire [            3:0] step_bc,
    input wire [            3:0] step_bc_high,
    input wire [            3:0] step_mask,
    input wire [            3:0] step_open,
    input wire [            3:0] step_end,
    input wire                   step_end_bc,
    input wire [            3:0] step_ctrl,
    input wire [            3:0] step_discard,
    input wire                   step_framing,
    input wire                   step_code,
    input wire                   step_damage,
    input wire [`YSL_BEAT_W-1:0] step_words,

    // hold buffer write pointer, for the walk's room check
    output wire [7:0] wr_ptr,

    // items to ANLS
    output reg                    un_valid,
    output reg  [            2:0] un_err,         // before, between and after the items
    output reg                    un_has_frame,
    output reg                    un_has_ctrl,
    output wire [            1:0] un_ctrl_first,  // copies, one per ANLS item register
    output reg                    un_frame_bc,
    output reg  [            1:0] un_end_pos,
    output reg  [            1:0] un_ctrl_pos,
    output reg  [           15:0] un_seg1_pick,   // word per CRC slot, one-hot
    output reg  [            2:0] un_seg1_count,
    output reg                    un_seg1_fresh,
    output reg  [           15:0] un_seg2_pick,
    output reg  [            2:0] un_seg2_count,
    output wire [`YSL_BEAT_W-1:0] un_words,
    output wire [           63:0] un_bc_msg,

    // hold buffer writes, entries in bank order
    output reg  [                                         2:0] un_wr_count,
    output reg  [                                         7:0] un_wr_base,
    output wire [`YSL_BEAT_WORDS*(`YSL_WORD_W+`YSL_TAG_W)-1:0] un_wr_entries,
    output reg                                                 un_desc_push,
    output reg  [                                         2:0] un_desc_off,
    output reg  [                                         2:0] un_desc_chan,

    output reg un_ev_framing,
    output reg un_ev_code,
    output reg un_ev_damage
);

  // RESET COPIES
  // 0: the write pointers and the wide output fields, 1: the other outputs.
  wire [1:0] rst_n_copy;
  wire [1:0] link_reset_copy;
  wire [1:0] reset_copy = ~rst_n_copy | link_reset_copy;

  ysl_reset_copy #(
      .COPIES(2)
  ) u_reset (
      .clk(clk),
      .d  (rst_n),
      .q  (rst_n_copy)
  );

  ysl_reset_copy #(
      .COPIES(2)
  ) u_link_reset (
      .clk(clk),
      .d  (link_reset),
      .q  (link_reset_copy)
  );

  localparam WORDS = `YSL_BEAT_WORDS;
  localparam ENTRY_W = `YSL_WORD_W + `YSL_TAG_W;

  localparam [`YSL_TAG_W-1:0] TAG_FULL_WORD = 4'b0011;

  integer index;
  integer later;
  integer bank;
  reg     ended;
  reg     opened;

  // CRC SLOT SELECTS
  // Slot s of a segment takes the word that is the s-th set bit of its mask.
  // ANLS gets the selects decoded, so no mask bit fans out to a word mux.
  function [2:0] population;
    input [WORDS-1:0] mask;
    begin
      population = {2'd0, mask[0]} + {2'd0, mask[1]} + {2'd0, mask[2]} + {2'd0, mask[3]};
    end
  endfunction

  function [15:0] pick;
    input [WORDS-1:0] mask;
    integer bit_index;
    reg [2:0] below;
    begin
      pick  = 16'd0;
      below = 3'd0;
      for (bit_index = 0; bit_index < WORDS; bit_index = bit_index + 1) begin
        if (mask[bit_index]) pick[below[1:0]*WORDS+bit_index] = 1'b1;
        below = below + {2'd0, mask[bit_index]};
      end
    end
  endfunction

  // ASSEMBLY
  // The recorded actions of one sub-beat become the items for ANLS and the
  // hold-buffer writes. Every select below is decoded from the action
  // flags, so each select bit drives at most one entry width of gates.
  reg [7:0] wr_ptr_reg;
  reg [7:0] start_reg;
  reg [2:0] chan_reg;
  wire [31:0] pend_data;
  wire [63:0] bc_state;

  reg [WORDS-1:0] keep;  // emits that no later discard takes back
  reg [WORDS-1:0] survive;  // mask bits that reach a CRC segment
  reg [WORDS-1:0] before_end;
  reg rollback;
  reg [7:0] base;
  reg [2:0] rank[0:WORDS];  // kept emits before each word
  reg [1:0] items[0:WORDS];  // items before each word
  reg [2:0] err;
  reg has_frame;
  reg has_ctrl;
  reg ctrl_first;
  reg [1:0] end_pos;
  reg [1:0] ctrl_pos;
  reg [WORDS-1:0] seg1_mask;
  reg seg1_fresh;
  reg [WORDS-1:0] seg2_mask;
  reg desc_push;
  reg [2:0] desc_off;
  reg [2:0] desc_chan;
  reg [7:0] start_next;
  reg [2:0] chan_next;
  reg pend_load;
  reg [31:0] pend_next;
  reg bc_load;
  reg [63:0] bc_next;
  reg [63:0] bc_done;
  reg [WORDS-1:0] bc_low;
  reg [WORDS-1:0] bc_high;
  reg [WORDS-1:0] low_last;  // one-hot selects of the message halves
  reg [WORDS-1:0] high_last;
  reg [WORDS-1:0] low_done;
  reg [WORDS-1:0] high_done;
  reg [31:0] source[0:WORDS-1];  // the waiting data word at each emit
  reg [ENTRY_W-1:0] emitted[0:WORDS-1];
  reg [WORDS-1:0] lands[0:WORDS-1];  // by bank, the emit written there
  reg [WORDS*ENTRY_W-1:0] entries_next;

  always @* begin
    // emits kept: no discard later in the sub-beat with no frame end between
    for (index = 0; index < WORDS; index = index + 1) begin
      keep[index] = step_emit[index];
      ended = 1'b0;
      for (later = index + 1; later < WORDS; later = later + 1) begin
        ended = ended | step_end[later-1];
        if (step_discard[later] && !ended) keep[index] = 1'b0;
      end
    end

    // the discard of a frame opened before this sub-beat rolls back to its start
    rollback = step_rollback;
    opened   = 1'b0;
    for (index = 0; index < WORDS; index = index + 1) begin
      if (step_discard[index] && !opened) rollback = 1'b1;
      opened = opened | step_open[index] | step_end[index];
    end
    base = rollback ? start_reg : wr_ptr_reg;

    // ranks and item counts
    rank[0] = 3'd0;
    items[0] = 2'd0;
    for (index = 0; index < WORDS; index = index + 1) begin
      rank[index+1]  = rank[index] + {2'd0, keep[index]};
      items[index+1] = items[index] + {1'b0, step_end[index] | step_ctrl[index]};
    end

    // items and errors in wire order
    err        = {2'b00, step_valid && step_break_err};
    has_frame  = 1'b0;
    has_ctrl   = 1'b0;
    ctrl_first = 1'b0;
    end_pos    = 2'd0;
    ctrl_pos   = 2'd0;
    for (index = 0; index < WORDS; index = index + 1) begin
      if (step_err[index]) err[items[index]] = 1'b1;
      if (step_end[index]) begin
        has_frame = 1'b1;
        end_pos   = index[1:0];
      end
      if (step_ctrl[index]) begin
        has_ctrl   = 1'b1;
        ctrl_pos   = index[1:0];
        ctrl_first = (step_end & ~({WORDS{1'b1}} << index)) == {WORDS{1'b0}};
      end
    end

    // CRC segments: seg1 ends with the frame end, seg2 follows it
    for (index = 0; index < WORDS; index = index + 1) begin
      before_end[index] = has_frame && (index <= end_pos);
      survive[index] = step_mask[index];
      for (later = index + 1; later < WORDS; later = later + 1) begin
        if (step_discard[later] && (!before_end[index] || later <= end_pos)) begin
          survive[index] = 1'b0;
        end
      end
    end
    seg1_mask  = has_frame ? (survive & before_end) : survive;
    seg2_mask  = has_frame ? (survive & ~before_end) : {WORDS{1'b0}};
    seg1_fresh = (seg1_mask & step_open) != {WORDS{1'b0}};

    // descriptor of a data frame end
    desc_push  = step_valid && has_frame && !step_end_bc;
    desc_off   = rank[WORDS];
    desc_chan  = chan_reg;
    for (index = 0; index < WORDS; index = index + 1) begin
      if (step_end[index]) desc_off = rank[index] + {2'd0, keep[index]};
      if (step_open[index] && before_end[index]) begin
        desc_chan = step_words[index*32+16+:3];
      end
    end

    // frame start pointer and channel
    start_next = start_reg;
    chan_next  = chan_reg;
    for (index = 0; index < WORDS; index = index + 1) begin
      if (step_open[index]) begin
        start_next = base + {5'd0, rank[index]};
        chan_next  = step_words[index*32+16+:3];
      end
    end

    // waiting data word and broadcast message
    // Each half of the message takes the last word written to it, in the
    // sub-beat or up to the frame end, through one-hot selects.
    pend_load = step_valid && (step_accept != {WORDS{1'b0}});
    pend_next = pend_data;
    for (index = 0; index < WORDS; index = index + 1) begin
      source[index] = pend_next;
      if (step_accept[index]) pend_next = step_words[index*32+:32];
    end

    bc_load = step_valid && (step_bc != {WORDS{1'b0}});
    bc_low  = step_bc & ~step_bc_high;
    bc_high = step_bc & step_bc_high;
    for (index = 0; index < WORDS; index = index + 1) begin
      low_last[index]  = bc_low[index];
      high_last[index] = bc_high[index];
      low_done[index]  = bc_low[index] && before_end[index];
      high_done[index] = bc_high[index] && before_end[index];
      for (later = index + 1; later < WORDS; later = later + 1) begin
        if (bc_low[later]) low_last[index] = 1'b0;
        if (bc_high[later]) high_last[index] = 1'b0;
        if (bc_low[later] && before_end[later]) low_done[index] = 1'b0;
        if (bc_high[later] && before_end[later]) high_done[index] = 1'b0;
      end
    end
    bc_next = {
      (high_last == 4'd0) ? bc_state[63:32] : 32'd0, (low_last == 4'd0) ? bc_state[31:0] : 32'd0
    };
    bc_done = {
      (high_done == 4'd0) ? bc_state[63:32] : 32'd0, (low_done == 4'd0) ? bc_state[31:0] : 32'd0
    };
    for (index = 0; index < WORDS; index = index + 1) begin
      bc_next[31:0]  = bc_next[31:0] | (step_words[index*32+:32] & {32{low_last[index]}});
      bc_next[63:32] = bc_next[63:32] | (step_words[index*32+:32] & {32{high_last[index]}});
      bc_done[31:0]  = bc_done[31:0] | (step_words[index*32+:32] & {32{low_done[index]}});
      bc_done[63:32] = bc_done[63:32] | (step_words[index*32+:32] & {32{high_done[index]}});
    end

    // entries by bank: emit j lands in bank (base + rank) mod 4
    for (index = 0; index < WORDS; index = index + 1) begin
      emitted[index] = step_eop[index] ?
          {1'b1, step_words[index*32+16+`YSL_EOP_ERR_BIT],
           step_words[index*32+16+:2] - 2'd1, source[index]} :
          {TAG_FULL_WORD, source[index]};
    end
    for (bank = 0; bank < WORDS; bank = bank + 1) begin
      for (index = 0; index < WORDS; index = index + 1) begin
        lands[bank][index] = keep[index] && (base[1:0] + rank[index][1:0] == bank[1:0]);
      end
      entries_next[bank*ENTRY_W+:ENTRY_W] =
          (emitted[0] & {ENTRY_W{lands[bank][0]}}) | (emitted[1] & {ENTRY_W{lands[bank][1]}}) |
          (emitted[2] & {ENTRY_W{lands[bank][2]}}) | (emitted[3] & {ENTRY_W{lands[bank][3]}});
    end
  end

  always @(posedge clk) begin
    if (reset_copy[0]) begin
      wr_ptr_reg <= 8'd0;
      start_reg  <= 8'd0;
      chan_reg   <= 3'd0;
    end else if (step_valid) begin
      wr_ptr_reg <= base + {5'd0, rank[WORDS]};
      start_reg  <= start_next;
      chan_reg   <= chan_next;
    end
  end

  // WAITING WORD AND BROADCAST MESSAGE
  // The last data word waits here until the next frame word shows whether
  // an EOP follows it, so every word is written with its final tag.
  wire        pend_clk;
  wire        bc_clk;
  reg  [31:0] pend_data_reg;
  reg  [63:0] bc_state_reg;

  ysl_clock_gate #(
      .FLOPS(32)
  ) u_pend_gate (
      .clk    (clk),
      .en     (pend_load),
      .test_en(cg_test_en),
      .gclk   (pend_clk)
  );

  ysl_clock_gate #(
      .FLOPS(64)
  ) u_bc_gate (
      .clk    (clk),
      .en     (bc_load),
      .test_en(cg_test_en),
      .gclk   (bc_clk)
  );

  always @(posedge pend_clk) begin
    pend_data_reg <= pend_next;
  end

  always @(posedge bc_clk) begin
    bc_state_reg <= bc_next;
  end

  assign pend_data = pend_data_reg;
  assign bc_state  = bc_state_reg;

  // OUTPUT REGISTER
  wire                     out_clk;
  wire                     entry_clk;
  wire                     bc_out_clk;
  reg  [  `YSL_BEAT_W-1:0] words_reg;
  reg  [WORDS*ENTRY_W-1:0] entries_reg;
  reg  [             63:0] bc_out_reg;

  ysl_clock_gate #(
      .FLOPS(`YSL_BEAT_W)
  ) u_words_gate (
      .clk    (clk),
      .en     (step_valid && (has_frame || has_ctrl || seg1_mask != {WORDS{1'b0}})),
      .test_en(cg_test_en),
      .gclk   (out_clk)
  );

  ysl_clock_gate #(
      .FLOPS(WORDS * ENTRY_W)
  ) u_entry_gate (
      .clk    (clk),
      .en     (step_valid && (keep != {WORDS{1'b0}})),
      .test_en(cg_test_en),
      .gclk   (entry_clk)
  );

  ysl_clock_gate #(
      .FLOPS(64)
  ) u_bc_out_gate (
      .clk    (clk),
      .en     (step_valid && step_end_bc),
      .test_en(cg_test_en),
      .gclk   (bc_out_clk)
  );

  always @(posedge out_clk) begin
    words_reg <= step_words;
  end

  always @(posedge entry_clk) begin
    entries_reg <= entries_next;
  end

  always @(posedge bc_out_clk) begin
    bc_out_reg <= bc_done;
  end

  assign un_words      = words_reg;
  assign un_wr_entries = entries_reg;
  assign un_bc_msg     = bc_out_reg;
  assign wr_ptr        = wr_ptr_reg;

  always @(posedge clk) begin
    if (reset_copy[0]) begin
      un_seg1_pick <= 16'd0;
      un_seg2_pick <= 16'd0;
      un_wr_base   <= 8'd0;
    end else begin
      un_seg1_pick <= pick(seg1_mask);
      un_seg2_pick <= pick(seg2_mask);
      un_wr_base   <= base;
    end
  end

  always @(posedge clk) begin
    if (reset_copy[1]) begin
      un_valid      <= 1'b0;
      un_err        <= 3'b000;
      un_has_frame  <= 1'b0;
      un_has_ctrl   <= 1'b0;
      un_frame_bc   <= 1'b0;
      un_end_pos    <= 2'd0;
      un_ctrl_pos   <= 2'd0;
      un_seg1_count <= 3'd0;
      un_seg1_fresh <= 1'b0;
      un_seg2_count <= 3'd0;
      un_wr_count   <= 3'd0;
      un_desc_push  <= 1'b0;
      un_desc_off   <= 3'd0;
      un_desc_chan  <= 3'd0;
      un_ev_framing <= 1'b0;
      un_ev_code    <= 1'b0;
      un_ev_damage  <= 1'b0;
    end else begin
      un_valid      <= step_valid;
      un_err        <= step_valid ? err : 3'b000;
      un_has_frame  <= step_valid && has_frame;
      un_has_ctrl   <= step_valid && has_ctrl;
      un_frame_bc   <= step_end_bc;
      un_end_pos    <= end_pos;
      un_ctrl_pos   <= ctrl_pos;
      un_seg1_count <= step_valid ? population(seg1_mask) : 3'd0;
      un_seg1_fresh <= seg1_fresh;
      un_seg2_count <= step_valid ? population(seg2_mask) : 3'd0;
      un_wr_count   <= step_valid ? rank[WORDS] : 3'd0;
      un_desc_push  <= desc_push;
      un_desc_off   <= desc_off;
      un_desc_chan  <= desc_chan;
      un_ev_framing <= step_valid && step_framing;
      un_ev_code    <= step_valid && step_code;
      un_ev_damage  <= step_valid && step_damage;
    end
  end

  // ITEM ORDER
  // High when the control is the first item of the sub-beat. The order picks
  // every field of both ANLS item registers, so each register gets its own
  // copy. The keep attribute stops synthesis from merging the copies.
  wire order_next = step_valid && has_ctrl && (ctrl_first || !has_frame);

  (* keep *)reg  order_item1_reg;
  (* keep *)reg  order_item2_reg;

  (* keep *)
  always @(posedge clk) begin
    if (reset_copy[1]) begin
      order_item1_reg <= 1'b0;
    end else begin
      order_item1_reg <= order_next;
    end
  end

  (* keep *)
  always @(posedge clk) begin
    if (reset_copy[1]) begin
      order_item2_reg <= 1'b0;
    end else begin
      order_item2_reg <= order_next;
    end
  end

  assign un_ctrl_first = {order_item2_reg, order_item1_reg};

endmodule
