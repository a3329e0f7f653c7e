// Item selection, frame reads from the channel buffers and word queue fill.
`include "ysl_defs.vh"
module ysl_txfrm_src #(
    parameter ENTRY_W     = 41,
    parameter QUEUE_DEPTH = 32,
    parameter PUSH_N      = 6
) (
    input  wire clk,
    input  wire rst_n,
    input  wire cg_test_en,
    input  wire link_reset,
    input  wire run,
    input  wire item_ok,
    input  wire idle_req,
    output wire idle_take,

    // channel decision
    input  wire       grant_valid,
    input  wire [2:0] grant_chan,
    output wire       grant_take,

    // frame source
    input  wire [               `YSL_NUM_CH-1:0] tx_ready,
    input  wire [             `YSL_NUM_CH*7-1:0] tx_len,
    output wire                                  frm_start,
    output wire [                           2:0] frm_start_chan,
    output wire [                           6:0] frm_start_len,
    output wire                                  frm_rd_en,
    output wire [                           2:0] frm_rd_chan,
    output wire [                           2:0] frm_rd_num,
    input  wire                                  frm_rd_valid,
    input  wire [               `YSL_BEAT_W-1:0] frm_rd_data,
    input  wire [`YSL_BEAT_WORDS*`YSL_TAG_W-1:0] frm_rd_tag,

    // broadcast and tokens
    input  wire                 bc_tx_valid,
    input  wire [         63:0] bc_tx_data,
    output wire                 bc_tx_ready,
    input  wire [`YSL_NUM_CH:0] fct_req,
    output wire                 fct_sent,
    output wire [          3:0] fct_sent_chan,

    // retry store room and replay stream
    input  wire                         st_room_data,
    input  wire                         st_room_bc,
    input  wire                         st_room_fct,
    input  wire                         replay_open,
    input  wire                         rp_valid,
    input  wire [`YSL_BEAT_ENTRY_W-1:0] rp_data,
    input  wire [                  2:0] rp_num,
    output wire                         rp_ready,

    // word queue
    input  wire [               5:0] queue_count,
    output reg  [               2:0] push_num,
    output reg  [PUSH_N*ENTRY_W-1:0] push_entry,
    output wire                      busy,
    output wire                      blocked,
    output wire                      item_start,
    output reg  [               2:0] eop_spare,
    output wire                      replay_push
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

  // ENTRY KINDS
  localparam [3:0] KIND_DATA = 4'd0;
  localparam [3:0] KIND_EOP = 4'd1;
  localparam [3:0] KIND_SDF = 4'd2;
  localparam [3:0] KIND_SBF = 4'd3;
  localparam [3:0] KIND_EDF = 4'd4;
  localparam [3:0] KIND_EBF = 4'd5;
  localparam [3:0] KIND_FCT = 4'd6;
  localparam [3:0] KIND_SIF = 4'd7;
  localparam [3:0] KIND_RAW = 4'd8;
  localparam [3:0] KIND_BCL = 4'd9;
  localparam [3:0] KIND_BCH = 4'd10;

  localparam [1:0] CMD_DATA = 2'd0;
  localparam [1:0] CMD_BC = 2'd1;
  localparam [1:0] CMD_FCT = 2'd2;
  localparam [1:0] CMD_SIF = 2'd3;

  localparam [31:0] WORD_SBF = {8'h00, 8'h00, `YSL_FRM_SBF, `YSL_KS_FRM};
  localparam [31:0] WORD_EDF = {8'h00, 8'h00, 8'h00, `YSL_KS_EDF};
  localparam [31:0] WORD_EBF = {8'h00, 8'h00, 8'h00, `YSL_KS_EBF};
  localparam [31:0] WORD_SIF = {8'h00, 8'h00, `YSL_SCW_SIF, 4'h0, `YSL_KS_SCW};

  localparam [3:0] TAG_NONE = 4'h0;

  // The LFSR advance of a whole word is linear, so each payload word is a parity matrix
  // of the state, one XOR tree deep instead of 32 chained steps.
  function [31:0] lfsr_mask;
    input integer words;
    input integer out_bit;
    integer in_bit;
    integer step;
    integer bit_index;
    reg [31:0] value;
    begin
      lfsr_mask = 32'h0000_0000;
      for (in_bit = 0; in_bit < 32; in_bit = in_bit + 1) begin
        value = 32'h0000_0001 << in_bit;
        for (step = 0; step < 32 * words; step = step + 1) begin
          value = {value[30:0], value[31] ^ value[21] ^ value[1] ^ value[0]};
        end
        for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin
          if (bit_index == out_bit) begin
            lfsr_mask[in_bit] = value[bit_index];
          end
        end
      end
    end
  endfunction

  // TOKEN PICK
  reg [3:0] fct_chan;
  integer chan_index;

  always @* begin
    fct_chan = 4'd0;
    for (chan_index = `YSL_NUM_CH; chan_index >= 0; chan_index = chan_index - 1) begin
      if (fct_req[chan_index]) begin
        fct_chan = chan_index[3:0];
      end
    end
  end

  wire       fct_any = |fct_req;

  // ISSUE
  reg        reading_reg;
  reg  [2:0] read_chan_reg;
  reg  [6:0] read_left_reg;

  reg        d1_valid_reg;
  reg  [2:0] d1_count_reg;
  reg        d2_valid_reg;
  reg  [2:0] d2_count_reg;

  wire [6:0] grant_len = tx_len[grant_chan*7+:7];
  wire       grant_short = grant_len <= 7'd4;
  wire [2:0] grant_num = grant_short ? grant_len[2:0] : 3'd4;
  wire       read_short = read_left_reg <= 7'd4;
  wire [2:0] read_num = read_short ? read_left_reg[2:0] : 3'd4;

  wire [2:0] data_need = 3'd1 + grant_num + {2'b00, grant_short};
  wire [2:0] read_need = read_num + {2'b00, read_short};

  // Every issue reserves a whole push, which keeps the room check a compare against a
  // constant.
  wire [6:0] reserved = {1'b0, queue_count} + {4'b0000, d1_count_reg} + {4'b0000, d2_count_reg};
  wire       room = reserved <= (QUEUE_DEPTH[6:0] - PUSH_N[6:0]);

  // Two FCTs in a row cannot share a beat, so the first went out with NULL behind it.
  // After an FCT, a frame that can start now goes before the next FCT, but only while at
  // most two tokens wait and none of them was passed over before. Under saturation tokens
  // are asked for about once a frame, so without these limits a backlog would never drain
  // and the highest channels would get no credit.
  reg        fct_last_reg;
  reg  [`YSL_NUM_CH:0] fct_passed_reg;  // tokens waiting when the last frame started
  reg  [3:0] fct_waiting;

  always @* begin
    fct_waiting = 4'd0;
    for (chan_index = 0; chan_index <= `YSL_NUM_CH; chan_index = chan_index + 1) begin
      fct_waiting = fct_waiting + {3'd0, fct_req[chan_index]};
    end
  end

  wire       fct_few = fct_waiting <= 4'd2;
  wire       frame_ready = bc_tx_valid ? st_room_bc : (grant_valid && tx_ready[grant_chan] && st_room_data);
  wire       fct_again = |(fct_passed_reg & fct_req);
  wire       fct_first = fct_any && !(fct_last_reg && fct_few && !fct_again && frame_ready);
  wire       chooser = run && !reading_reg;
  wire       starter = chooser && item_ok;
  wire       want_fct = chooser && fct_first;
  wire       want_bc = chooser && !fct_first && bc_tx_valid;
  wire       want_data = chooser && !fct_first && !bc_tx_valid && grant_valid && tx_ready[grant_chan];
  wire       want_idle = chooser && !fct_any && !bc_tx_valid && !grant_valid && idle_req;

  wire       issue_fct = starter && want_fct && st_room_fct && room;
  wire       issue_bc = starter && want_bc && st_room_bc && room;
  wire       issue_data = starter && want_data && st_room_data && room;
  wire       issue_idle = want_idle && room;
  wire       issue_read = reading_reg && !link_reset_reg && room;
  wire       issue_any = issue_fct || issue_bc || issue_data || issue_idle || issue_read;

  assign blocked = (want_fct && !st_room_fct) || (want_bc && !st_room_bc) ||
      (want_data && !st_room_data);
  assign item_start = issue_fct || issue_bc || issue_data;
  assign busy = reading_reg || d1_valid_reg || d2_valid_reg;

  assign grant_take = issue_data;
  assign frm_start = issue_data;
  assign frm_start_chan = grant_chan;
  assign frm_start_len = grant_len;
  assign frm_rd_en = issue_data || issue_read;
  assign frm_rd_chan = issue_data ? grant_chan : read_chan_reg;
  assign frm_rd_num = issue_data ? grant_num : read_num;
  assign bc_tx_ready = issue_bc;
  assign fct_sent = issue_fct;
  assign fct_sent_chan = fct_chan;
  assign idle_take = issue_idle;

  always @(posedge clk) begin
    if (!rst_n || link_reset_reg) begin
      fct_last_reg   <= 1'b0;
      fct_passed_reg <= {(`YSL_NUM_CH + 1) {1'b0}};
    end else if (issue_fct) begin
      fct_last_reg <= 1'b1;
    end else if (issue_bc || issue_data) begin
      fct_last_reg   <= 1'b0;
      fct_passed_reg <= fct_req;
    end
  end

  // READ STATE
  always @(posedge clk) begin
    if (!rst_n || link_reset_reg) begin
      reading_reg   <= 1'b0;
      read_chan_reg <= 3'd0;
      read_left_reg <= 7'd0;
    end else if (issue_data) begin
      reading_reg   <= !grant_short;
      read_chan_reg <= grant_chan;
      read_left_reg <= grant_len - 7'd4;
    end else if (issue_read) begin
      reading_reg   <= !read_short;
      read_left_reg <= read_left_reg - {4'b0000, read_num};
    end
  end

  // DELAY LINE
  // Commands wait two cycles beside the buffer read latency, so every item reaches the
  // queue in issue order.
  reg [1:0] d1_type_next;
  reg [2:0] d1_count_next;

  always @* begin
    d1_type_next  = CMD_DATA;
    d1_count_next = read_need;
    if (issue_fct) begin
      d1_type_next  = CMD_FCT;
      d1_count_next = 3'd1;
    end else if (issue_bc) begin
      d1_type_next  = CMD_BC;
      d1_count_next = 3'd4;
    end else if (issue_idle) begin
      d1_type_next  = CMD_SIF;
      d1_count_next = 3'd4;
    end else if (issue_data) begin
      d1_count_next = data_need;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || link_reset_reg) begin
      d1_valid_reg <= 1'b0;
      d1_count_reg <= 3'd0;
      d2_valid_reg <= 1'b0;
      d2_count_reg <= 3'd0;
    end else begin
      d1_valid_reg <= issue_any;
      d1_count_reg <= issue_any ? d1_count_next : 3'd0;
      d2_valid_reg <= d1_valid_reg;
      d2_count_reg <= d1_count_reg;
    end
  end

  reg  [ 1:0] d1_type_reg;
  reg         d1_first_reg;
  reg         d1_last_reg;
  reg  [ 3:0] d1_chan_reg;
  reg  [ 2:0] d1_num_reg;
  reg  [63:0] d1_message_reg;
  reg  [ 1:0] d2_type_reg;
  reg         d2_first_reg;
  reg         d2_last_reg;
  reg  [ 3:0] d2_chan_reg;
  reg  [ 2:0] d2_num_reg;
  reg  [63:0] d2_message_reg;

  wire        d1_clk;
  wire        d2_clk;

  ysl_clock_gate #(
      .FLOPS(75)
  ) u_d1_gate (
      .clk    (clk),
      .en     (issue_any),
      .test_en(cg_test_en),
      .gclk   (d1_clk)
  );

  ysl_clock_gate #(
      .FLOPS(75 + 3)
  ) u_d2_gate (
      .clk    (clk),
      .en     (d1_valid_reg),
      .test_en(cg_test_en),
      .gclk   (d2_clk)
  );

  always @(posedge d1_clk) begin
    d1_type_reg    <= d1_type_next;
    d1_first_reg   <= issue_data;
    d1_last_reg    <= issue_data ? grant_short : read_short;
    d1_chan_reg    <= issue_fct ? fct_chan : {1'b0, frm_rd_chan};
    d1_num_reg     <= frm_rd_num;
    d1_message_reg <= bc_tx_data;
  end

  // The first-push flag places every slot of a push, so each pair of slots reads its own
  // copy of it.
  wire [2:0] d2_first_copy;

  genvar copy;

  generate
    for (copy = 0; copy < 3; copy = copy + 1) begin : g_first
      reg first_reg;

      (* keep *) always @(posedge d2_clk) begin
        first_reg <= d1_first_reg;
      end

      assign d2_first_copy[copy] = first_reg;
    end
  endgenerate

  always @(posedge d2_clk) begin
    d2_type_reg    <= d1_type_reg;
    d2_first_reg   <= d1_first_reg;
    d2_last_reg    <= d1_last_reg;
    d2_chan_reg    <= d1_chan_reg;
    d2_num_reg     <= d1_num_reg;
    d2_message_reg <= d1_message_reg;
  end

  // IDLE PAYLOAD
  reg  [31:0] lfsr_reg;
  wire [95:0] idle_words;
  wire [31:0] idle_word0 = idle_words[31:0];
  wire [31:0] idle_word1 = idle_words[63:32];
  wire [31:0] idle_word2 = idle_words[95:64];

  genvar word_index;
  genvar bit_index;

  generate
    for (word_index = 0; word_index < `YSL_IDLE_WORDS; word_index = word_index + 1) begin : g_idle
      for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin : g_bit
        localparam [31:0] MASK = lfsr_mask(word_index + 1, bit_index);
        assign idle_words[word_index*32+bit_index] = ^(lfsr_reg & MASK);
      end
    end
  endgenerate
  wire idle_push = d2_valid_reg && (d2_type_reg == CMD_SIF);

  always @(posedge clk) begin
    if (!rst_n || link_reset_reg) begin
      lfsr_reg <= `YSL_LFSR_SEED;
    end else if (idle_push) begin
      lfsr_reg <= idle_word2;
    end
  end

  // REPLAY INTAKE
  assign rp_ready = replay_open && !d1_valid_reg && !d2_valid_reg &&
      ({1'b0, queue_count} <= (QUEUE_DEPTH[6:0] - 7'd4));
  assign replay_push = rp_valid && rp_ready;

  function automatic [ENTRY_W-1:0] replay_entry;
    input [`YSL_ENTRY_W-1:0] stored;
    reg [3:0] kind;
    begin
      kind = KIND_RAW;
      if (stored[35:32] == `YSL_K_DATA) begin
        kind = KIND_DATA;
      end else begin
        case (stored[7:0])
          `YSL_KS_FRM: begin
            case (stored[15:8])
              `YSL_FRM_SDF: kind = KIND_SDF;
              `YSL_FRM_SBF: kind = KIND_SBF;
              `YSL_FRM_EOP: kind = KIND_EOP;
              default:      kind = KIND_RAW;
            endcase
          end
          `YSL_KS_EDF: kind = KIND_EDF;
          `YSL_KS_EBF: kind = KIND_EBF;
          `YSL_KS_SCW: kind = KIND_FCT;
          default:     kind = KIND_RAW;
        endcase
      end
      replay_entry = {1'b1, kind, TAG_NONE, stored[31:0]};
    end
  endfunction

  // EOP RESERVATION RETURNED
  // A data frame reserves an EOP entry for every data word when it starts. Words that end
  // no packet give theirs back as they are pushed.
  integer spare_index;

  always @* begin
    eop_spare = 3'd0;
    for (spare_index = 0; spare_index < `YSL_BEAT_WORDS; spare_index = spare_index + 1) begin
      if ((spare_index[2:0] < d2_num_reg) && !frm_rd_tag[spare_index*`YSL_TAG_W+`YSL_TAG_LAST]) begin
        eop_spare = eop_spare + 3'd1;
      end
    end
    if (!d2_valid_reg || (d2_type_reg != CMD_DATA) || !frm_rd_valid) begin
      eop_spare = 3'd0;
    end
  end

  // PUSH
  integer slot;
  integer base;
  wire [2:0] edf_position = {2'b00, d2_first_reg} + d2_num_reg;

  always @* begin
    push_num   = 3'd0;
    push_entry = {(PUSH_N * ENTRY_W) {1'b0}};
    slot       = 0;
    base       = 0;
    if (d2_valid_reg) begin
      push_num = d2_count_reg;
      case (d2_type_reg)
        CMD_DATA: begin
          for (slot = 0; slot < PUSH_N; slot = slot + 1) begin
            if (d2_first_copy[slot/2] && (slot == 0)) begin
              push_entry[slot*ENTRY_W+:ENTRY_W] = {
                1'b0,
                KIND_SDF,
                TAG_NONE,
                8'h00,
                5'b00000,
                d2_chan_reg[2:0],
                `YSL_FRM_SDF,
                `YSL_KS_FRM
              };
            end else if (d2_last_reg && (slot[2:0] == edf_position)) begin
              push_entry[slot*ENTRY_W+:ENTRY_W] = {1'b0, KIND_EDF, TAG_NONE, WORD_EDF};
            end else begin
              for (base = 0; base < `YSL_BEAT_WORDS; base = base + 1) begin
                if (slot[2:0] == (base[2:0] + {2'b00, d2_first_copy[slot/2]})) begin
                  push_entry[slot*ENTRY_W+:ENTRY_W] = {
                    1'b0,
                    KIND_DATA,
                    frm_rd_tag[base*`YSL_TAG_W+:`YSL_TAG_W],
                    frm_rd_data[base*`YSL_WORD_W+:`YSL_WORD_W]
                  };
                end
              end
            end
          end
          if (!frm_rd_valid) begin
            push_num = 3'd0;
          end
        end
        CMD_BC: begin
          push_entry[0*ENTRY_W+:ENTRY_W] = {1'b0, KIND_SBF, TAG_NONE, WORD_SBF};
          push_entry[1*ENTRY_W+:ENTRY_W] = {1'b0, KIND_BCL, TAG_NONE, d2_message_reg[31:0]};
          push_entry[2*ENTRY_W+:ENTRY_W] = {1'b0, KIND_BCH, TAG_NONE, d2_message_reg[63:32]};
          push_entry[3*ENTRY_W+:ENTRY_W] = {1'b0, KIND_EBF, TAG_NONE, WORD_EBF};
        end
        CMD_FCT: begin
          push_entry[0+:ENTRY_W] = {
            1'b0, KIND_FCT, TAG_NONE, 8'h00, 8'h00, `YSL_SCW_FCT, d2_chan_reg, `YSL_KS_SCW
          };
        end
        default: begin
          push_entry[0*ENTRY_W+:ENTRY_W] = {1'b0, KIND_SIF, TAG_NONE, WORD_SIF};
          push_entry[1*ENTRY_W+:ENTRY_W] = {1'b0, KIND_RAW, TAG_NONE, idle_word0};
          push_entry[2*ENTRY_W+:ENTRY_W] = {1'b0, KIND_RAW, TAG_NONE, idle_word1};
          push_entry[3*ENTRY_W+:ENTRY_W] = {1'b0, KIND_RAW, TAG_NONE, idle_word2};
        end
      endcase
    end else if (replay_push) begin
      push_num = rp_num;
      for (slot = 0; slot < `YSL_BEAT_WORDS; slot = slot + 1) begin
        push_entry[slot*ENTRY_W+:ENTRY_W] = replay_entry(rp_data[slot*`YSL_ENTRY_W+:`YSL_ENTRY_W]);
      end
    end
  end

endmodule
