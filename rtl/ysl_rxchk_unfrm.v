// Receive check UNFRM stage: frame tracking, framing errors and hold-buffer writes.
`include "ysl_defs.vh"
module ysl_rxchk_unfrm (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,

    // sub-beats from DEMUX
    input wire                       dm_valid,
    input wire                       dm_break,
    input wire [    `YSL_BEAT_W-1:0] dm_words,
    input wire [`YSL_BEAT_WORDS-1:0] dm_data,
    input wire [`YSL_BEAT_WORDS-1:0] dm_sdf,
    input wire [`YSL_BEAT_WORDS-1:0] dm_sbf,
    input wire [`YSL_BEAT_WORDS-1:0] dm_eop,
    input wire [`YSL_BEAT_WORDS-1:0] dm_edf,
    input wire [`YSL_BEAT_WORDS-1:0] dm_ebf,
    input wire [`YSL_BEAT_WORDS-1:0] dm_scw,
    input wire [`YSL_BEAT_WORDS-1:0] dm_invalid,

    // hold buffer state
    input wire [7:0] hold_rd_ptr,
    input wire [1:0] desc_step,

    // items to ANLS
    output reg                    un_valid,
    output reg  [            2:0] un_err,         // before, between and after the items
    output reg                    un_has_frame,
    output reg                    un_has_ctrl,
    output reg                    un_ctrl_first,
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
    output reg un_ev_code
);

  // RESET COPIES
  // 0: walk state and the first half of the word actions, 1: the rest of
  // the actions and the write pointers, 2: the output register.
  wire [2:0] rst_n_copy;
  wire [2:0] link_reset_copy;
  wire [2:0] reset_copy = ~rst_n_copy | link_reset_copy;

  ysl_reset_copy #(
      .COPIES(3)
  ) u_reset (
      .clk(clk),
      .d  (rst_n),
      .q  (rst_n_copy)
  );

  ysl_reset_copy #(
      .COPIES(3)
  ) u_link_reset (
      .clk(clk),
      .d  (link_reset),
      .q  (link_reset_copy)
  );

  localparam WORDS = `YSL_BEAT_WORDS;
  localparam ENTRY_W = `YSL_WORD_W + `YSL_TAG_W;

  // Room checks are registered, so they run on pointers that miss the last
  // three sub-beats (twelve words) of the 128-word hold buffer and the last
  // two frame ends of its 32 descriptors.
  localparam [7:0] HOLD_LIMIT = 8'd116;
  localparam [6:0] DESC_LIMIT = 7'd31;

  // FRAME KINDS
  localparam [1:0] KIND_NONE = 2'd0;
  localparam [1:0] KIND_DATA = 2'd1;
  localparam [1:0] KIND_BC = 2'd2;
  localparam [1:0] KIND_IDLE = 2'd3;

  localparam [`YSL_TAG_W-1:0] TAG_FULL_WORD = 4'b0011;

  integer       word;
  integer       index;
  integer       later;
  integer       bank;
  reg           ended;
  reg           opened;

  // WALK STATE
  // The walk runs over the words of a sub-beat in wire order and records
  // what each word does. Each word has exactly one class, so its effects are
  // selected by a parallel case. The frame word count is the count at the
  // start of the sub-beat plus a one-hot step count, so the walk holds no
  // add or wide compare.
  reg     [1:0] kind_reg;
  reg           bad_reg;
  reg           pend_reg;  // a data word waits for its tag
  reg     [6:0] count_reg;
  reg           hold_full_reg;
  reg           desc_full_reg;
  reg     [6:0] desc_level_reg;

  localparam STEPS = 5;  // 0 to 4 counted words

  wire count_near_max = count_reg[6] || (count_reg[5:2] == 4'b1111);
  wire [STEPS-1:0] count_to_max = count_reg[6] ? 5'b00001 : (5'b10000 >> count_reg[1:0]);
  wire count_zero = (count_reg == 7'd0);
  wire count_one = (count_reg == 7'd1);
  wire count_two = (count_reg == 7'd2);

  reg [1:0] kind;
  reg bad;
  reg pend;
  reg fresh;  // the frame or idle frame opened in this sub-beat
  reg [STEPS-1:0] steps;  // one-hot
  reg in_frame;
  reg good;
  reg at_max;
  reg at_zero;
  reg at_two;
  reg odd;
  reg end_ok;
  reg break_err;
  reg break_discard;
  reg [WORDS-1:0] act_err;
  reg [WORDS-1:0] act_emit;
  reg [WORDS-1:0] act_eop;
  reg [WORDS-1:0] act_accept;
  reg [WORDS-1:0] act_bc;
  reg [WORDS-1:0] act_bc_high;
  reg [WORDS-1:0] act_mask;
  reg [WORDS-1:0] act_open;
  reg [WORDS-1:0] act_end;
  reg act_end_bc;
  reg [WORDS-1:0] act_ctrl;
  reg [WORDS-1:0] act_discard;
  reg ev_framing;
  reg ev_code;
  reg [6:0] count_next;

  // Count predicates for the current place in the walk
  task automatic count_state;
    begin
      in_frame = (kind == KIND_DATA) || (kind == KIND_BC);
      good = in_frame && !bad;
      at_max = !fresh && count_near_max && ((steps & count_to_max) != {STEPS{1'b0}});
      at_zero = steps[0] && (fresh || count_zero);
      at_two   = fresh ? steps[2] : ((count_two && steps[0]) || (count_one && steps[1]) ||
                                     (count_zero && steps[2]));
      odd = (steps[1] || steps[3]) ^ (!fresh && count_reg[0]);
    end
  endtask

  task automatic framing_error;
    input [1:0] position;
    begin
      ev_framing        = 1'b1;
      act_err[position] = 1'b1;
    end
  endtask

  // Drop the open data or broadcast frame and give back its words
  task automatic discard_frame;
    input [1:0] position;
    begin
      if (in_frame) begin
        act_discard[position] = 1'b1;
      end
      pend = 1'b0;
      kind = KIND_NONE;
    end
  endtask

  task automatic emit;
    input [1:0] position;
    input is_eop;
    begin
      if (hold_full_reg) begin
        framing_error(position);
        bad = 1'b1;
      end else begin
        act_emit[position] = 1'b1;
        act_eop[position]  = is_eop;
      end
    end
  endtask

  task automatic open_fresh;
    input [1:0] new_kind;
    begin
      kind  = new_kind;
      fresh = 1'b1;
      steps = {{(STEPS - 1) {1'b0}}, 1'b1};
    end
  endtask

  always @* begin
    kind          = kind_reg;
    bad           = bad_reg;
    pend          = pend_reg;
    fresh         = 1'b0;
    steps         = {{(STEPS - 1) {1'b0}}, 1'b1};
    break_err     = 1'b0;
    break_discard = 1'b0;
    act_err       = {WORDS{1'b0}};
    act_emit      = {WORDS{1'b0}};
    act_eop       = {WORDS{1'b0}};
    act_accept    = {WORDS{1'b0}};
    act_bc        = {WORDS{1'b0}};
    act_bc_high   = {WORDS{1'b0}};
    act_mask      = {WORDS{1'b0}};
    act_open      = {WORDS{1'b0}};
    act_end       = {WORDS{1'b0}};
    act_end_bc    = 1'b0;
    act_ctrl      = {WORDS{1'b0}};
    act_discard   = {WORDS{1'b0}};
    ev_framing    = 1'b0;
    ev_code       = 1'b0;
    end_ok        = 1'b0;
    word          = 0;
    count_state;

    if (dm_valid) begin

      // break from bond
      if (dm_break) begin
        break_err     = 1'b1;
        break_discard = in_frame;
        pend          = 1'b0;
        kind          = KIND_NONE;
      end

      for (word = 0; word < WORDS; word = word + 1) begin
        count_state;
        case ({
          dm_invalid[word],
          dm_scw[word],
          dm_ebf[word],
          dm_edf[word],
          dm_sbf[word],
          dm_sdf[word],
          dm_eop[word],
          dm_data[word]
        })

          // data word
          8'b0000_0001: begin
            case (kind)
              KIND_NONE: framing_error(word[1:0]);
              KIND_IDLE: begin
                if (at_two) kind = KIND_NONE;
                steps = steps << 1;
              end
              KIND_DATA: begin
                if (!bad && at_max) begin
                  framing_error(word[1:0]);
                  bad = 1'b1;
                end else if (!bad) begin
                  if (pend) emit(word[1:0], 1'b0);
                  act_accept[word] = 1'b1;
                  act_mask[word]   = 1'b1;
                  pend             = 1'b1;
                  steps            = steps << 1;
                end
              end
              default: begin
                if (!bad && at_two) begin
                  framing_error(word[1:0]);
                  bad = 1'b1;
                end else if (!bad) begin
                  act_bc[word]      = 1'b1;
                  act_bc_high[word] = odd;
                  act_mask[word]    = 1'b1;
                  steps             = steps << 1;
                end
              end
            endcase
          end

          // end of packet
          8'b0000_0010: begin
            if (kind == KIND_DATA && !bad && pend) begin
              emit(word[1:0], 1'b1);
              pend           = 1'b0;
              act_mask[word] = 1'b1;
            end else if (in_frame && bad) begin
              act_mask[word] = 1'b1;
            end else if (in_frame) begin
              framing_error(word[1:0]);
              bad = 1'b1;
            end else begin
              framing_error(word[1:0]);
              kind = KIND_NONE;
            end
          end

          // frame starts
          8'b0000_0100, 8'b0000_1000: begin
            if (good) framing_error(word[1:0]);
            discard_frame(word[1:0]);
            open_fresh(dm_sdf[word] ? KIND_DATA : KIND_BC);
            bad            = 1'b0;
            act_open[word] = 1'b1;
            act_mask[word] = 1'b1;
          end

          // data frame end
          8'b0001_0000: begin
            end_ok = (kind == KIND_DATA) && !bad && !at_zero;
            if (end_ok && pend) emit(word[1:0], 1'b0);
            if (end_ok && desc_full_reg) begin
              framing_error(word[1:0]);
              bad = 1'b1;
            end
            if (end_ok && !bad) begin
              act_end[word]  = 1'b1;
              act_mask[word] = 1'b1;
              pend           = 1'b0;
              kind           = KIND_NONE;
            end else begin
              if (!(kind == KIND_DATA && bad)) framing_error(word[1:0]);
              discard_frame(word[1:0]);
            end
          end

          // broadcast frame end
          8'b0010_0000: begin
            if (kind == KIND_BC && !bad && at_two) begin
              act_end[word]  = 1'b1;
              act_end_bc     = 1'b1;
              act_mask[word] = 1'b1;
              kind           = KIND_NONE;
            end else begin
              if (!(kind == KIND_BC && bad)) framing_error(word[1:0]);
              discard_frame(word[1:0]);
            end
          end

          // single-word controls
          8'b0100_0000: begin
            if (dm_words[word*32+12+:4] == `YSL_SCW_SIF) begin
              if (good) framing_error(word[1:0]);
              discard_frame(word[1:0]);
              open_fresh(KIND_IDLE);
            end else if (dm_words[word*32+12+:4] == `YSL_SCW_RETRY) begin
              discard_frame(word[1:0]);
            end
            act_ctrl[word] = 1'b1;
          end

          // invalid word
          8'b1000_0000: begin
            ev_code = 1'b1;
            if (good) begin
              act_err[word] = 1'b1;
              bad           = 1'b1;
            end else if (kind == KIND_IDLE) begin
              act_err[word] = 1'b1;
              if (at_two) kind = KIND_NONE;
              steps = steps << 1;
            end
          end

          default: ;
        endcase
      end
    end
  end

  // The count after the sub-beat, with every possible step sum formed
  // from the register in parallel with the walk
  wire [6:0] count_plus_1 = count_reg + 7'd1;
  wire [6:0] count_plus_2 = count_reg + 7'd2;
  wire [6:0] count_plus_3 = count_reg + 7'd3;
  wire [6:0] count_plus_4 = count_reg + 7'd4;

  always @* begin
    count_next = ({7{steps[0]}} & (fresh ? 7'd0 : count_reg)) |
        ({7{steps[1]}} & (fresh ? 7'd1 : count_plus_1)) |
        ({7{steps[2]}} & (fresh ? 7'd2 : count_plus_2)) |
        ({7{steps[3]}} & (fresh ? 7'd3 : count_plus_3)) |
        ({7{steps[4]}} & (fresh ? 7'd4 : count_plus_4));
  end

  // WALK REGISTERS
  reg             step_valid_reg;
  reg             step_break_err_reg;
  reg             step_rollback_reg;
  reg [WORDS-1:0] step_err_reg;
  reg [WORDS-1:0] step_emit_reg;
  reg [WORDS-1:0] step_eop_reg;
  reg [WORDS-1:0] step_accept_reg;
  reg [WORDS-1:0] step_bc_reg;
  reg [WORDS-1:0] step_bc_high_reg;
  reg [WORDS-1:0] step_mask_reg;
  reg [WORDS-1:0] step_open_reg;
  reg [WORDS-1:0] step_end_reg;
  reg             step_end_bc_reg;
  reg [WORDS-1:0] step_ctrl_reg;
  reg [WORDS-1:0] step_discard_reg;
  reg             step_framing_reg;
  reg             step_code_reg;
  reg             step_desc_reg;
  reg [      7:0] wr_ptr_reg;

  always @(posedge clk) begin
    if (reset_copy[0]) begin
      kind_reg        <= KIND_NONE;
      bad_reg         <= 1'b0;
      pend_reg        <= 1'b0;
      count_reg       <= 7'd0;
      hold_full_reg   <= 1'b0;
      desc_full_reg   <= 1'b0;
      desc_level_reg  <= 7'd0;
      step_valid_reg  <= 1'b0;
      step_err_reg    <= {WORDS{1'b0}};
      step_emit_reg   <= {WORDS{1'b0}};
      step_eop_reg    <= {WORDS{1'b0}};
      step_accept_reg <= {WORDS{1'b0}};
      step_end_reg    <= {WORDS{1'b0}};
      step_ctrl_reg   <= {WORDS{1'b0}};
      step_desc_reg   <= 1'b0;
    end else begin
      if (dm_valid) begin
        kind_reg  <= kind;
        bad_reg   <= bad;
        pend_reg  <= pend;
        count_reg <= count_next;
      end
      hold_full_reg   <= (wr_ptr_reg - hold_rd_ptr) > HOLD_LIMIT;
      desc_full_reg   <= (desc_level_reg + {6'd0, step_desc_reg}) >= DESC_LIMIT;
      desc_level_reg  <= desc_level_reg + {6'd0, step_desc_reg} - {5'd0, desc_step};
      step_valid_reg  <= dm_valid;
      step_err_reg    <= act_err;
      step_emit_reg   <= act_emit;
      step_eop_reg    <= act_eop;
      step_accept_reg <= act_accept;
      step_end_reg    <= act_end;
      step_ctrl_reg   <= act_ctrl;
      step_desc_reg   <= (act_end != {WORDS{1'b0}}) && !act_end_bc;
    end
  end

  always @(posedge clk) begin
    if (reset_copy[1]) begin
      step_break_err_reg <= 1'b0;
      step_rollback_reg  <= 1'b0;
      step_bc_reg        <= {WORDS{1'b0}};
      step_bc_high_reg   <= {WORDS{1'b0}};
      step_mask_reg      <= {WORDS{1'b0}};
      step_open_reg      <= {WORDS{1'b0}};
      step_end_bc_reg    <= 1'b0;
      step_discard_reg   <= {WORDS{1'b0}};
      step_framing_reg   <= 1'b0;
      step_code_reg      <= 1'b0;
    end else begin
      step_break_err_reg <= break_err;
      step_rollback_reg  <= break_discard;
      step_bc_reg        <= act_bc;
      step_bc_high_reg   <= act_bc_high;
      step_mask_reg      <= act_mask;
      step_open_reg      <= act_open;
      step_end_bc_reg    <= act_end_bc;
      step_discard_reg   <= act_discard;
      step_framing_reg   <= ev_framing;
      step_code_reg      <= ev_code;
    end
  end

  wire                   step_clk;
  reg  [`YSL_BEAT_W-1:0] step_words_reg;

  ysl_clock_gate #(
      .FLOPS(`YSL_BEAT_W)
  ) u_step_gate (
      .clk    (clk),
      .en     (dm_valid),
      .test_en(cg_test_en),
      .gclk   (step_clk)
  );

  always @(posedge step_clk) begin
    step_words_reg <= dm_words;
  end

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
      keep[index] = step_emit_reg[index];
      ended = 1'b0;
      for (later = index + 1; later < WORDS; later = later + 1) begin
        ended = ended | step_end_reg[later-1];
        if (step_discard_reg[later] && !ended) keep[index] = 1'b0;
      end
    end

    // the discard of a frame opened before this sub-beat rolls back to its start
    rollback = step_rollback_reg;
    opened   = 1'b0;
    for (index = 0; index < WORDS; index = index + 1) begin
      if (step_discard_reg[index] && !opened) rollback = 1'b1;
      opened = opened | step_open_reg[index] | step_end_reg[index];
    end
    base = rollback ? start_reg : wr_ptr_reg;

    // ranks and item counts
    rank[0] = 3'd0;
    items[0] = 2'd0;
    for (index = 0; index < WORDS; index = index + 1) begin
      rank[index+1]  = rank[index] + {2'd0, keep[index]};
      items[index+1] = items[index] + {1'b0, step_end_reg[index] | step_ctrl_reg[index]};
    end

    // items and errors in wire order
    err        = {2'b00, step_valid_reg && step_break_err_reg};
    has_frame  = 1'b0;
    has_ctrl   = 1'b0;
    ctrl_first = 1'b0;
    end_pos    = 2'd0;
    ctrl_pos   = 2'd0;
    for (index = 0; index < WORDS; index = index + 1) begin
      if (step_err_reg[index]) err[items[index]] = 1'b1;
      if (step_end_reg[index]) begin
        has_frame = 1'b1;
        end_pos   = index[1:0];
      end
      if (step_ctrl_reg[index]) begin
        has_ctrl   = 1'b1;
        ctrl_pos   = index[1:0];
        ctrl_first = (step_end_reg & ~({WORDS{1'b1}} << index)) == {WORDS{1'b0}};
      end
    end

    // CRC segments: seg1 ends with the frame end, seg2 follows it
    for (index = 0; index < WORDS; index = index + 1) begin
      before_end[index] = has_frame && (index <= end_pos);
      survive[index] = step_mask_reg[index];
      for (later = index + 1; later < WORDS; later = later + 1) begin
        if (step_discard_reg[later] && (!before_end[index] || later <= end_pos)) begin
          survive[index] = 1'b0;
        end
      end
    end
    seg1_mask  = has_frame ? (survive & before_end) : survive;
    seg2_mask  = has_frame ? (survive & ~before_end) : {WORDS{1'b0}};
    seg1_fresh = (seg1_mask & step_open_reg) != {WORDS{1'b0}};

    // descriptor of a data frame end
    desc_push  = step_valid_reg && has_frame && !step_end_bc_reg;
    desc_off   = rank[WORDS];
    desc_chan  = chan_reg;
    for (index = 0; index < WORDS; index = index + 1) begin
      if (step_end_reg[index]) desc_off = rank[index] + {2'd0, keep[index]};
      if (step_open_reg[index] && before_end[index]) begin
        desc_chan = step_words_reg[index*32+16+:3];
      end
    end

    // frame start pointer and channel
    start_next = start_reg;
    chan_next  = chan_reg;
    for (index = 0; index < WORDS; index = index + 1) begin
      if (step_open_reg[index]) begin
        start_next = base + {5'd0, rank[index]};
        chan_next  = step_words_reg[index*32+16+:3];
      end
    end

    // waiting data word and broadcast message
    // Each half of the message takes the last word written to it, in the
    // sub-beat or up to the frame end, through one-hot selects.
    pend_load = step_valid_reg && (step_accept_reg != {WORDS{1'b0}});
    pend_next = pend_data;
    for (index = 0; index < WORDS; index = index + 1) begin
      source[index] = pend_next;
      if (step_accept_reg[index]) pend_next = step_words_reg[index*32+:32];
    end

    bc_load = step_valid_reg && (step_bc_reg != {WORDS{1'b0}});
    bc_low  = step_bc_reg & ~step_bc_high_reg;
    bc_high = step_bc_reg & step_bc_high_reg;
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
      bc_next[31:0]  = bc_next[31:0] | (step_words_reg[index*32+:32] & {32{low_last[index]}});
      bc_next[63:32] = bc_next[63:32] | (step_words_reg[index*32+:32] & {32{high_last[index]}});
      bc_done[31:0]  = bc_done[31:0] | (step_words_reg[index*32+:32] & {32{low_done[index]}});
      bc_done[63:32] = bc_done[63:32] | (step_words_reg[index*32+:32] & {32{high_done[index]}});
    end

    // entries by bank: emit j lands in bank (base + rank) mod 4
    for (index = 0; index < WORDS; index = index + 1) begin
      emitted[index] = step_eop_reg[index] ?
          {1'b1, step_words_reg[index*32+16+`YSL_EOP_ERR_BIT],
           step_words_reg[index*32+16+:2] - 2'd1, source[index]} :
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
    if (reset_copy[1]) begin
      wr_ptr_reg <= 8'd0;
      start_reg  <= 8'd0;
      chan_reg   <= 3'd0;
    end else if (step_valid_reg) begin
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
      .en     (step_valid_reg && (has_frame || has_ctrl || seg1_mask != {WORDS{1'b0}})),
      .test_en(cg_test_en),
      .gclk   (out_clk)
  );

  ysl_clock_gate #(
      .FLOPS(WORDS * ENTRY_W)
  ) u_entry_gate (
      .clk    (clk),
      .en     (step_valid_reg && (keep != {WORDS{1'b0}})),
      .test_en(cg_test_en),
      .gclk   (entry_clk)
  );

  ysl_clock_gate #(
      .FLOPS(64)
  ) u_bc_out_gate (
      .clk    (clk),
      .en     (step_valid_reg && step_end_bc_reg),
      .test_en(cg_test_en),
      .gclk   (bc_out_clk)
  );

  always @(posedge out_clk) begin
    words_reg <= step_words_reg;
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

  always @(posedge clk) begin
    if (reset_copy[2]) begin
      un_valid      <= 1'b0;
      un_err        <= 3'b000;
      un_has_frame  <= 1'b0;
      un_has_ctrl   <= 1'b0;
      un_ctrl_first <= 1'b0;
      un_frame_bc   <= 1'b0;
      un_end_pos    <= 2'd0;
      un_ctrl_pos   <= 2'd0;
      un_seg1_pick  <= 16'd0;
      un_seg1_count <= 3'd0;
      un_seg1_fresh <= 1'b0;
      un_seg2_pick  <= 16'd0;
      un_seg2_count <= 3'd0;
      un_wr_count   <= 3'd0;
      un_wr_base    <= 8'd0;
      un_desc_push  <= 1'b0;
      un_desc_off   <= 3'd0;
      un_desc_chan  <= 3'd0;
      un_ev_framing <= 1'b0;
      un_ev_code    <= 1'b0;
    end else begin
      un_valid      <= step_valid_reg;
      un_err        <= step_valid_reg ? err : 3'b000;
      un_has_frame  <= step_valid_reg && has_frame;
      un_has_ctrl   <= step_valid_reg && has_ctrl;
      un_ctrl_first <= ctrl_first;
      un_frame_bc   <= step_end_bc_reg;
      un_end_pos    <= end_pos;
      un_ctrl_pos   <= ctrl_pos;
      un_seg1_pick  <= pick(seg1_mask);
      un_seg1_count <= step_valid_reg ? population(seg1_mask) : 3'd0;
      un_seg1_fresh <= seg1_fresh;
      un_seg2_pick  <= pick(seg2_mask);
      un_seg2_count <= step_valid_reg ? population(seg2_mask) : 3'd0;
      un_wr_count   <= step_valid_reg ? rank[WORDS] : 3'd0;
      un_wr_base    <= base;
      un_desc_push  <= desc_push;
      un_desc_off   <= desc_off;
      un_desc_chan  <= desc_chan;
      un_ev_framing <= step_valid_reg && step_framing_reg;
      un_ev_code    <= step_valid_reg && step_code_reg;
    end
  end

endmodule
