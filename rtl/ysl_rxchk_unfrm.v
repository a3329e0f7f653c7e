// Receive check UNFRM walk: frame tracking and framing errors, one sub-beat a cycle.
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
    input wire [7:0] wr_ptr,

    // word actions of the walked sub-beat
    output reg                    step_valid,
    output reg                    step_break_err,
    output reg                    step_rollback,
    output reg  [            3:0] step_err,
    output reg  [            3:0] step_emit,
    output reg  [            3:0] step_eop,
    output reg  [            3:0] step_accept,
    output reg  [            3:0] step_bc,
    output reg  [            3:0] step_bc_high,
    output reg  [            3:0] step_mask,
    output reg  [            3:0] step_open,
    output reg  [            3:0] step_end,
    output reg                    step_end_bc,
    output reg  [            3:0] step_ctrl,
    output reg  [            3:0] step_discard,
    output reg                    step_framing,
    output reg                    step_code,
    output reg                    step_damage,
    output wire [`YSL_BEAT_W-1:0] step_words
);

  // RESET COPIES
  // 0: walk state and the first half of the word actions, 1: the rest of
  // the actions.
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

  integer       word;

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
  reg ev_damage;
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
    ev_damage     = 1'b0;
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
              bad = 1'b0;
            end else if (dm_words[word*32+12+:4] == `YSL_SCW_RETRY) begin
              discard_frame(word[1:0]);
            end
            act_ctrl[word] = 1'b1;
          end

          // invalid word
          // The first one in a frame counts the frame as damaged. An idle
          // frame keeps its bad flag for this alone.
          8'b1000_0000: begin
            ev_code = 1'b1;
            if (good) begin
              act_err[word] = 1'b1;
              ev_damage     = 1'b1;
              bad           = 1'b1;
            end else if (kind == KIND_IDLE) begin
              act_err[word] = 1'b1;
              ev_damage     = ev_damage || !bad;
              bad           = 1'b1;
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
  reg step_desc_reg;

  always @(posedge clk) begin
    if (reset_copy[0]) begin
      kind_reg       <= KIND_NONE;
      bad_reg        <= 1'b0;
      pend_reg       <= 1'b0;
      count_reg      <= 7'd0;
      hold_full_reg  <= 1'b0;
      desc_full_reg  <= 1'b0;
      desc_level_reg <= 7'd0;
      step_valid     <= 1'b0;
      step_err       <= {WORDS{1'b0}};
      step_emit      <= {WORDS{1'b0}};
      step_eop       <= {WORDS{1'b0}};
      step_accept    <= {WORDS{1'b0}};
      step_end       <= {WORDS{1'b0}};
      step_ctrl      <= {WORDS{1'b0}};
      step_desc_reg  <= 1'b0;
    end else begin
      if (dm_valid) begin
        kind_reg  <= kind;
        bad_reg   <= bad;
        pend_reg  <= pend;
        count_reg <= count_next;
      end
      hold_full_reg  <= (wr_ptr - hold_rd_ptr) > HOLD_LIMIT;
      desc_full_reg  <= (desc_level_reg + {6'd0, step_desc_reg}) >= DESC_LIMIT;
      desc_level_reg <= desc_level_reg + {6'd0, step_desc_reg} - {5'd0, desc_step};
      step_valid     <= dm_valid;
      step_err       <= act_err;
      step_emit      <= act_emit;
      step_eop       <= act_eop;
      step_accept    <= act_accept;
      step_end       <= act_end;
      step_ctrl      <= act_ctrl;
      step_desc_reg  <= (act_end != {WORDS{1'b0}}) && !act_end_bc;
    end
  end

  always @(posedge clk) begin
    if (reset_copy[1]) begin
      step_break_err <= 1'b0;
      step_rollback  <= 1'b0;
      step_bc        <= {WORDS{1'b0}};
      step_bc_high   <= {WORDS{1'b0}};
      step_mask      <= {WORDS{1'b0}};
      step_open      <= {WORDS{1'b0}};
      step_end_bc    <= 1'b0;
      step_discard   <= {WORDS{1'b0}};
      step_framing   <= 1'b0;
      step_code      <= 1'b0;
      step_damage    <= 1'b0;
    end else begin
      step_break_err <= break_err;
      step_rollback  <= break_discard;
      step_bc        <= act_bc;
      step_bc_high   <= act_bc_high;
      step_mask      <= act_mask;
      step_open      <= act_open;
      step_end_bc    <= act_end_bc;
      step_discard   <= act_discard;
      step_framing   <= ev_framing;
      step_code      <= ev_code;
      step_damage    <= ev_damage;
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

  assign step_words = step_words_reg;

endmodule
