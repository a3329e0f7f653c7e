// Receive check DEMUX stage: input FIFO, word classes and beat splitting.
`include "ysl_defs.vh"
module ysl_rxchk_demux (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,

    // beats from bond
    input wire                       rx_beat_valid,
    input wire [    `YSL_BEAT_W-1:0] rx_beat_data,
    input wire [  `YSL_BEAT_K_W-1:0] rx_beat_k,
    input wire [`YSL_BEAT_WORDS-1:0] rx_beat_err,
    input wire                       rx_break,

    // sub-beats to UNFRM
    output reg                        dm_valid,
    output reg                        dm_break,
    output wire [    `YSL_BEAT_W-1:0] dm_words,
    output reg  [`YSL_BEAT_WORDS-1:0] dm_data,
    output reg  [`YSL_BEAT_WORDS-1:0] dm_sdf,
    output reg  [`YSL_BEAT_WORDS-1:0] dm_sbf,
    output reg  [`YSL_BEAT_WORDS-1:0] dm_eop,
    output reg  [`YSL_BEAT_WORDS-1:0] dm_edf,
    output reg  [`YSL_BEAT_WORDS-1:0] dm_ebf,
    output reg  [`YSL_BEAT_WORDS-1:0] dm_scw,
    output reg  [`YSL_BEAT_WORDS-1:0] dm_invalid,
    output reg                        dm_overflow
);

  // RESET COPIES
  // 0: FIFO pointers and flags, 1: the sub-beat register.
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
  localparam DEPTH = 4;  // beats
  localparam PTR_W = 2;
  localparam CLASSES = 8;
  localparam CLASS_W = CLASSES * WORDS;
  localparam ENTRY_W = `YSL_BEAT_W + CLASS_W;

  // class positions inside an entry's class field, one WORDS-wide group each
  localparam CL_DATA = 0;
  localparam CL_SDF = 1;
  localparam CL_SBF = 2;
  localparam CL_EOP = 3;
  localparam CL_EDF = 4;
  localparam CL_EBF = 5;
  localparam CL_SCW = 6;
  localparam CL_INVALID = 7;

  // WORD CLASSES
  // NULL words get no class bit and are dropped here.
  reg     [CLASS_W-1:0] in_class;
  reg     [  WORDS-1:0] in_present;

  integer               word;
  integer               cut_word;
  reg     [       23:0] w;
  reg     [        3:0] k;
  reg                   scw_known;

  always @* begin
    in_class   = {CLASS_W{1'b0}};
    in_present = {WORDS{1'b0}};
    for (word = 0; word < WORDS; word = word + 1) begin
      w         = rx_beat_data[word*32+:24];
      k         = rx_beat_k[word*4+:4];
      scw_known = 1'b0;
      case (w[15:12])
        `YSL_SCW_SIF, `YSL_SCW_ACK, `YSL_SCW_NACK, `YSL_SCW_FULL, `YSL_SCW_RETRY, `YSL_SCW_FCT,
        `YSL_SCW_LREQ, `YSL_SCW_LACK, `YSL_SCW_LFAIL:
        scw_known = 1'b1;
        default: scw_known = 1'b0;
      endcase

      if (rx_beat_err[word]) begin
        in_class[CL_INVALID*WORDS+word] = 1'b1;
      end else if (k == `YSL_K_DATA) begin
        in_class[CL_DATA*WORDS+word] = 1'b1;
      end else if (k != `YSL_K_CTRL) begin
        in_class[CL_INVALID*WORDS+word] = 1'b1;
      end else begin
        case (w[7:0])
          `YSL_KS_FRM: begin
            case (w[15:8])
              `YSL_FRM_NULL: ;
              `YSL_FRM_SDF: begin
                if (w[23:19] == 5'd0) begin
                  in_class[CL_SDF*WORDS+word] = 1'b1;
                end else begin
                  in_class[CL_INVALID*WORDS+word] = 1'b1;
                end
              end
              `YSL_FRM_SBF: in_class[CL_SBF*WORDS+word] = 1'b1;
              `YSL_FRM_EOP: begin
                if (w[16+`YSL_EOP_VB_HI:16+`YSL_EOP_VB_LO] >= 3'd1 &&
                    w[16+`YSL_EOP_VB_HI:16+`YSL_EOP_VB_LO] <= 3'd4) begin
                  in_class[CL_EOP*WORDS+word] = 1'b1;
                end else begin
                  in_class[CL_INVALID*WORDS+word] = 1'b1;
                end
              end
              default: in_class[CL_INVALID*WORDS+word] = 1'b1;
            endcase
          end
          `YSL_KS_EDF: in_class[CL_EDF*WORDS+word] = 1'b1;
          `YSL_KS_EBF: in_class[CL_EBF*WORDS+word] = 1'b1;
          `YSL_KS_SCW: in_class[(scw_known?CL_SCW : CL_INVALID)*WORDS+word] = 1'b1;
          default: in_class[CL_INVALID*WORDS+word] = 1'b1;
        endcase
      end
    end
    for (word = 0; word < WORDS; word = word + 1) begin
      in_present[word] = in_class[CL_DATA*WORDS+word] | in_class[CL_SDF*WORDS+word] |
          in_class[CL_SBF*WORDS+word] | in_class[CL_EOP*WORDS+word] |
          in_class[CL_EDF*WORDS+word] | in_class[CL_EBF*WORDS+word] |
          in_class[CL_SCW*WORDS+word] | in_class[CL_INVALID*WORDS+word];
    end
  end

  // INPUT FIFO
  // Four beats. A conforming beat leaves in one cycle, so the FIFO holds at
  // most one beat unless a beat breaks the beat rules. On overflow the beat
  // is dropped, counted, and the next beat carries a break, so the loss is
  // judged as an error and recovered by retry.
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W:0] count_reg;
  reg lost_reg;
  reg [DEPTH-1:0] break_reg;
  reg [WORDS-1:0] done_reg;

  wire push_want = !reset_copy[0] && ((rx_beat_valid && (in_present != {WORDS{1'b0}})) || rx_break);
  wire pop;
  wire room = (count_reg != DEPTH[PTR_W:0]) || pop;
  wire push = push_want && room;
  wire overflow = push_want && !push;

  // The entry at the write pointer holds no beat yet, so it is written for
  // every arriving beat that finds room, also one of NULL words alone that
  // is not pushed. This keeps the word decode out of the clock-gate enable,
  // which starts at the input ports.
  wire write = !reset_copy[0] && (rx_beat_valid || rx_break) && room;

  wire [ENTRY_W-1:0] entry_data[0:DEPTH-1];

  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_entry
      localparam [PTR_W-1:0] SLOT_PTR = slot;

      wire               entry_clk;
      reg  [ENTRY_W-1:0] entry_reg;

      ysl_clock_gate #(
          .FLOPS(ENTRY_W)
      ) u_gate (
          .clk    (clk),
          .en     (write && (wr_ptr_reg == SLOT_PTR)),
          .test_en(cg_test_en),
          .gclk   (entry_clk)
      );

      always @(posedge entry_clk) begin
        entry_reg <= {
          in_class & {CLASSES{rx_beat_valid ? {WORDS{1'b1}} : {WORDS{1'b0}}}}, rx_beat_data
        };
      end

      assign entry_data[slot] = entry_reg;
    end
  endgenerate

  // HEAD SPLIT
  // A sub-beat takes the remaining words up to the second CRC-8 word or the
  // second frame end, so ANLS checks one control and JUDGE sees one frame end.
  // The head is read through one-hot copies of the read pointer, one for
  // each half of the words and one for the classes, so that no select bit
  // drives more than 64 gates.
  localparam HOT_COPIES = 3;

  reg     [  DEPTH-1:0] rd_hot_reg[0:HOT_COPIES-1];
  integer               entry;
  reg     [ENTRY_W-1:0] head;

  always @* begin
    head = {ENTRY_W{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      head[0+:64] = head[0+:64] | (entry_data[entry][0+:64] & {64{rd_hot_reg[0][entry]}});
      head[64+:64] = head[64+:64] | (entry_data[entry][64+:64] & {64{rd_hot_reg[1][entry]}});
      head[`YSL_BEAT_W+:CLASS_W] = head[`YSL_BEAT_W+:CLASS_W] |
          (entry_data[entry][`YSL_BEAT_W+:CLASS_W] & {CLASS_W{rd_hot_reg[2][entry]}});
    end
  end

  wire [CLASS_W-1:0] head_class = head[`YSL_BEAT_W+:CLASS_W];
  wire head_valid = (count_reg != {(PTR_W + 1) {1'b0}});
  wire head_break = ((break_reg & rd_hot_reg[2]) != {DEPTH{1'b0}}) && (done_reg == {WORDS{1'b0}});
  reg [WORDS-1:0] head_present;
  reg [WORDS-1:0] cut;
  reg [1:0] scw_seen;
  reg [1:0] end_seen;
  reg stop;

  always @* begin
    cut      = {WORDS{1'b0}};
    scw_seen = 2'd0;
    end_seen = 2'd0;
    stop     = 1'b0;
    for (cut_word = 0; cut_word < WORDS; cut_word = cut_word + 1) begin
      head_present[cut_word] = head_class[CL_DATA*WORDS+cut_word] | head_class[CL_SDF*WORDS+cut_word] |
          head_class[CL_SBF*WORDS+cut_word] | head_class[CL_EOP*WORDS+cut_word] |
          head_class[CL_EDF*WORDS+cut_word] | head_class[CL_EBF*WORDS+cut_word] |
          head_class[CL_SCW*WORDS+cut_word] | head_class[CL_INVALID*WORDS+cut_word];
    end
    for (cut_word = 0; cut_word < WORDS; cut_word = cut_word + 1) begin
      if (head_present[cut_word] && !done_reg[cut_word]) begin
        if (head_class[CL_SCW*WORDS+cut_word]) begin
          scw_seen = scw_seen + 2'd1;
        end
        if (head_class[CL_EDF*WORDS+cut_word] || head_class[CL_EBF*WORDS+cut_word]) begin
          end_seen = end_seen + 2'd1;
        end
        if (scw_seen == 2'd2 || end_seen == 2'd2) begin
          stop = 1'b1;
        end
        cut[cut_word] = !stop;
      end
    end
  end

  wire [WORDS-1:0] done_next = done_reg | cut;
  assign pop = head_valid && ((done_next & head_present) == head_present);

  integer copy;

  always @(posedge clk) begin
    if (reset_copy[0]) begin
      for (copy = 0; copy < HOT_COPIES; copy = copy + 1) begin
        rd_hot_reg[copy] <= {{(DEPTH - 1) {1'b0}}, 1'b1};
      end
    end else if (pop) begin
      for (copy = 0; copy < HOT_COPIES; copy = copy + 1) begin
        rd_hot_reg[copy] <= {rd_hot_reg[copy][DEPTH-2:0], rd_hot_reg[copy][DEPTH-1]};
      end
    end
  end

  always @(posedge clk) begin
    if (reset_copy[0]) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {(PTR_W + 1) {1'b0}};
      lost_reg   <= 1'b0;
      break_reg  <= {DEPTH{1'b0}};
      done_reg   <= {WORDS{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (write) begin
        break_reg[wr_ptr_reg] <= rx_break || lost_reg;
      end
      count_reg <= count_reg + {{PTR_W{1'b0}}, push} - {{PTR_W{1'b0}}, pop};
      if (overflow) begin
        lost_reg <= 1'b1;
      end else if (push) begin
        lost_reg <= 1'b0;
      end
      if (pop) begin
        done_reg <= {WORDS{1'b0}};
      end else if (head_valid) begin
        done_reg <= done_next;
      end
    end
  end

  // SUB-BEAT REGISTER
  wire                   words_clk;
  reg  [`YSL_BEAT_W-1:0] words_reg;

  ysl_clock_gate #(
      .FLOPS(`YSL_BEAT_W)
  ) u_words_gate (
      .clk    (clk),
      .en     (head_valid && (cut != {WORDS{1'b0}})),
      .test_en(cg_test_en),
      .gclk   (words_clk)
  );

  always @(posedge words_clk) begin
    words_reg <= head[`YSL_BEAT_W-1:0];
  end

  assign dm_words = words_reg;

  always @(posedge clk) begin
    if (reset_copy[1]) begin
      dm_valid    <= 1'b0;
      dm_break    <= 1'b0;
      dm_data     <= {WORDS{1'b0}};
      dm_sdf      <= {WORDS{1'b0}};
      dm_sbf      <= {WORDS{1'b0}};
      dm_eop      <= {WORDS{1'b0}};
      dm_edf      <= {WORDS{1'b0}};
      dm_ebf      <= {WORDS{1'b0}};
      dm_scw      <= {WORDS{1'b0}};
      dm_invalid  <= {WORDS{1'b0}};
      dm_overflow <= 1'b0;
    end else begin
      dm_valid    <= head_valid;
      dm_break    <= head_valid && head_break;
      dm_data     <= head_valid ? head_class[CL_DATA*WORDS+:WORDS] & cut : {WORDS{1'b0}};
      dm_sdf      <= head_valid ? head_class[CL_SDF*WORDS+:WORDS] & cut : {WORDS{1'b0}};
      dm_sbf      <= head_valid ? head_class[CL_SBF*WORDS+:WORDS] & cut : {WORDS{1'b0}};
      dm_eop      <= head_valid ? head_class[CL_EOP*WORDS+:WORDS] & cut : {WORDS{1'b0}};
      dm_edf      <= head_valid ? head_class[CL_EDF*WORDS+:WORDS] & cut : {WORDS{1'b0}};
      dm_ebf      <= head_valid ? head_class[CL_EBF*WORDS+:WORDS] & cut : {WORDS{1'b0}};
      dm_scw      <= head_valid ? head_class[CL_SCW*WORDS+:WORDS] & cut : {WORDS{1'b0}};
      dm_invalid  <= head_valid ? head_class[CL_INVALID*WORDS+:WORDS] & cut : {WORDS{1'b0}};
      dm_overflow <= overflow;
    end
  end

endmodule
