// Item selection, frame reads from the channel buffers and the push register of the word queue.
`include "ysl_defs.vh"
module ysl_txfrm_src #(
    parameter ENTRY_W = 41,
    parameter DEPTH   = 48,
    parameter PUSH_N  = 6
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
    output reg        grant_take,

    // frame source

    input  wire [             `YSL_NUM_CH*7-1:0] tx_len,
    output reg                                   frm_start,
    output reg  [                           2:0] frm_start_chan,
    output reg  [                           6:0] frm_start_len,
    output reg                                   frm_rd_en,
    output reg  [                           2:0] frm_rd_chan,
    output reg  [                           2:0] frm_rd_num,
    // The delay line knows the return cycle, so the valid flag is only checked by the
    // bound checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                                  frm_rd_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               `YSL_BEAT_W-1:0] frm_rd_data,
    input  wire [`YSL_BEAT_WORDS*`YSL_TAG_W-1:0] frm_rd_tag,

    // broadcast and tokens
    input  wire                 bc_tx_valid,
    input  wire [         63:0] bc_tx_data,
    output reg                  bc_tx_pop,
    input  wire [`YSL_NUM_CH:0] fct_req,
    output reg                  fct_sent,
    output reg  [          3:0] fct_sent_chan,

    // retry store room and replay stream
    input  wire                         st_room_data,
    input  wire                         st_room_bc,
    input  wire                         st_room_fct,
    input  wire                         replay_open,
    input  wire                         flush,
    input  wire                         rp_valid,
    input  wire [`YSL_BEAT_ENTRY_W-1:0] rp_data,
    input  wire [                  2:0] rp_num,
    output reg                          rp_ready,

    // word queue
    input  wire [               5:0] queue_count,
    output wire [               2:0] push_num,
    output reg  [PUSH_N*ENTRY_W-1:0] push_entry,
    output wire                      busy,
    output wire                      live,
    output wire                      blocked,
    output wire                      item_start,
    output wire                      data_start,
    output reg  [               2:0] eop_spare,
    output wire                      replay_push
);

  // RESET COPIES
  wire [1:0] rst_copy;
  wire [1:0] link_copy;

  ysl_reset_copy #(
      .COPIES(2)
  ) u_rst_copy (
      .clk(clk),
      .d  (rst_n),
      .q  (rst_copy)
  );

  ysl_reset_copy #(
      .COPIES(2)
  ) u_link_copy (
      .clk(clk),
      .d  (link_reset),
      .q  (link_copy)
  );

  wire [1:0] reset_now = ~rst_copy | link_copy;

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

  localparam [2:0] CMD_DATA = 3'd0;
  localparam [2:0] CMD_BC = 3'd1;
  localparam [2:0] CMD_FCT = 3'd2;
  localparam [2:0] CMD_SIF = 3'd3;
  localparam [2:0] CMD_REPLAY = 3'd4;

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

  // STALE REQUEST MASKS
  // A take reaches its neighbour one cycle after the decision, so for that cycle the
  // request it answered still shows and is ignored.
  reg     [`YSL_NUM_CH:0] fct_sent_mask;
  integer                 chan_index;

  always @* begin
    for (chan_index = 0; chan_index <= `YSL_NUM_CH; chan_index = chan_index + 1) begin
      fct_sent_mask[chan_index] = fct_sent && (fct_sent_chan == chan_index[3:0]);
    end
  end

  wire [`YSL_NUM_CH:0] fct_wanted = fct_req & ~fct_sent_mask;
  wire                 bc_wanted = bc_tx_valid && !bc_tx_pop;
  wire                 grant_seen = grant_valid && !grant_take;

  // TOKEN PICK
  reg  [          3:0] fct_chan;

  always @* begin
    fct_chan = 4'd0;
    for (chan_index = `YSL_NUM_CH; chan_index >= 0; chan_index = chan_index - 1) begin
      if (fct_wanted[chan_index]) begin
        fct_chan = chan_index[3:0];
      end
    end
  end

  wire fct_any = |fct_wanted;

  // ISSUE
  reg reading_reg;
  reg [2:0] read_chan_reg;
  reg [6:0] read_left_reg;
  reg [5:0] inflight_reg;  // entries in delay line stages 1 to 3
  reg stage0_valid_reg;
  reg [2:0] stage0_count_reg;

  wire [6:0] grant_len = tx_len[grant_chan*7+:7];
  // qos grants only a channel that was ready in the cycle before, and only a frame start
  // of ours, which the take masks, can make it not ready. So tx_ready is not read again
  // here, which keeps grant_chan out of the start decision; the bound checker holds qos to
  // that promise.
  wire grant_ready = grant_seen;
  wire grant_short = grant_len <= 7'd4;
  wire [2:0] grant_num = grant_short ? grant_len[2:0] : 3'd4;
  wire read_short = read_left_reg <= 7'd4;
  wire [2:0] read_num = read_short ? read_left_reg[2:0] : 3'd4;

  wire [2:0] data_need = 3'd1 + grant_num + {2'b00, grant_short};
  wire [2:0] read_need = read_num + {2'b00, read_short};
  wire [6:0] grant_rest = grant_len - 7'd4;
  wire [6:0] read_rest = read_left_reg - {4'b0000, read_num};

  // Every issue reserves a whole push, which keeps the room check a compare against a
  // constant.
  wire [          6:0] reserved = {1'b0, queue_count} + {4'b0000, push_num} +
      {4'b0000, stage0_count_reg} + {1'b0, inflight_reg};
  wire room = reserved <= (DEPTH[6:0] - PUSH_N[6:0]);

  // Two FCTs in a row cannot share a beat, so the first went out with NULL behind it.
  // After an FCT, a frame that can start now goes before the next FCT, but only while at
  // most two tokens wait and none of them was passed over before. Under saturation tokens
  // are asked for about once a frame, so without these limits a backlog would never drain
  // and the highest channels would get no credit.
  reg fct_last_reg;
  reg [`YSL_NUM_CH:0] fct_passed_reg;  // tokens waiting when the last frame started
  reg [1:0] fct_group[0:2];
  reg [3:0] fct_waiting;

  // three-bit groups first, so the count is two adders deep
  always @* begin
    for (chan_index = 0; chan_index < 3; chan_index = chan_index + 1) begin
      fct_group[chan_index] = {1'b0, fct_wanted[3*chan_index]} +
          {1'b0, fct_wanted[3*chan_index+1]} + {1'b0, fct_wanted[3*chan_index+2]};
    end
    fct_waiting = {2'b00, fct_group[0]} + {2'b00, fct_group[1]} + {2'b00, fct_group[2]};
  end

  wire fct_few = fct_waiting <= 4'd2;
  wire frame_ready = bc_wanted ? st_room_bc : (grant_ready && st_room_data);
  wire fct_again = |(fct_passed_reg & fct_wanted);
  wire fct_first = fct_any && !(fct_last_reg && fct_few && !fct_again && frame_ready);
  wire chooser = run && !reading_reg;
  wire starter = chooser && item_ok;
  wire want_fct = chooser && fct_first;
  wire want_bc = chooser && !fct_first && bc_wanted;
  wire want_data = chooser && !fct_first && !bc_wanted && grant_ready;
  wire want_idle = chooser && !fct_any && !bc_wanted && !grant_seen && idle_req;

  wire issue_fct = starter && want_fct && st_room_fct && room;
  wire issue_bc = starter && want_bc && st_room_bc && room;
  wire issue_data = starter && want_data && st_room_data && room;
  wire issue_idle = want_idle && room;
  wire issue_read = reading_reg && room;
  wire issue_any = issue_fct || issue_bc || issue_data || issue_idle || issue_read;

  assign blocked = (want_fct && !st_room_fct) || (want_bc && !st_room_bc) ||
      (want_data && !st_room_data);
  assign item_start = issue_fct || issue_bc || issue_data;
  assign data_start = issue_data;
  assign idle_take = issue_idle;

  always @(posedge clk) begin
    if (reset_now[0]) begin
      fct_last_reg   <= 1'b0;
      fct_passed_reg <= {(`YSL_NUM_CH + 1) {1'b0}};
    end else if (issue_fct) begin
      fct_last_reg <= 1'b1;
    end else if (issue_bc || issue_data) begin
      fct_last_reg   <= 1'b0;
      fct_passed_reg <= fct_wanted;
    end
  end

  // READ STATE
  always @(posedge clk) begin
    if (reset_now[0]) begin
      reading_reg   <= 1'b0;
      read_chan_reg <= 3'd0;
      read_left_reg <= 7'd0;
    end else if (issue_data || issue_read) begin
      reading_reg   <= issue_data ? !grant_short : !read_short;
      read_chan_reg <= issue_data ? grant_chan : read_chan_reg;
      read_left_reg <= ({7{issue_data}} & grant_rest) | ({7{!issue_data}} & read_rest);
    end
  end

  // ISSUE COMMAND
  reg [2:0] issue_type;
  reg [2:0] issue_count;

  always @* begin
    issue_type = CMD_DATA;
    if (issue_fct) begin
      issue_type = CMD_FCT;
    end else if (issue_bc) begin
      issue_type = CMD_BC;
    end else if (issue_idle) begin
      issue_type = CMD_SIF;
    end
    issue_count = ({3{issue_fct}} & 3'd1) | ({3{issue_bc || issue_idle}} & 3'd4) |
        ({3{issue_data}} & data_need) | ({3{issue_read}} & read_need);
  end

  // OUTPUT PULSES
  always @(posedge clk) begin
    if (reset_now[0]) begin
      grant_take <= 1'b0;
      frm_start  <= 1'b0;
      frm_rd_en  <= 1'b0;
      bc_tx_pop  <= 1'b0;
      fct_sent   <= 1'b0;
    end else begin
      grant_take <= issue_data;
      frm_start  <= issue_data;
      frm_rd_en  <= issue_data || issue_read;
      bc_tx_pop  <= issue_bc;
      fct_sent   <= issue_fct;
    end
  end

  // DELAY LINE
  // Commands wait four cycles beside the buffer read, so every item reaches the push
  // register in issue order together with its words. The first stage holds the output
  // fields, so the channel and read size are not kept twice.
  localparam STAGES = 4;
  localparam INFO_W = 5;  // {type, first, last}

  reg         issue_first_reg;
  reg         issue_last_reg;
  reg  [ 2:0] issue_type_reg;
  reg  [63:0] issue_message_reg;
  wire        issue_clk;
  wire        message_clk;

  ysl_clock_gate #(
      .FLOPS(3 + 7 + 3 + 3 + 4 + INFO_W)
  ) u_issue_gate (
      .clk    (clk),
      .en     (issue_any),
      .test_en(cg_test_en),
      .gclk   (issue_clk)
  );

  always @(posedge issue_clk) begin
    frm_start_chan  <= grant_chan;
    frm_start_len   <= grant_len;
    frm_rd_chan     <= issue_data ? grant_chan : read_chan_reg;
    frm_rd_num      <= issue_data ? grant_num : read_num;
    fct_sent_chan   <= fct_chan;
    issue_type_reg  <= issue_type;
    issue_first_reg <= issue_data;
    issue_last_reg  <= issue_data ? grant_short : read_short;
  end

  ysl_clock_gate #(
      .FLOPS(64)
  ) u_message_gate (
      .clk    (clk),
      .en     (issue_bc),
      .test_en(cg_test_en),
      .gclk   (message_clk)
  );

  always @(posedge message_clk) begin
    issue_message_reg <= bc_tx_data;
  end

  // stage 0 is the issue register above
  wire [       STAGES-1:0] stage_valid;
  wire [     3*STAGES-1:0] stage_count;
  wire [INFO_W*STAGES-1:0] stage_info;  // {type, first, last}
  wire [     4*STAGES-1:0] stage_chan;
  wire [     3*STAGES-1:0] stage_num;
  wire [    64*STAGES-1:0] stage_message;

  always @(posedge clk) begin
    if (reset_now[1]) begin
      stage0_valid_reg <= 1'b0;
      stage0_count_reg <= 3'd0;
    end else begin
      stage0_valid_reg <= issue_any;
      stage0_count_reg <= issue_any ? issue_count : 3'd0;
    end
  end

  assign stage_valid[0] = stage0_valid_reg;
  assign stage_count[0+:3] = stage0_count_reg;
  assign stage_info[0+:INFO_W] = {issue_type_reg, issue_first_reg, issue_last_reg};
  assign stage_chan[0+:4] = (issue_type_reg == CMD_FCT) ? fct_sent_chan : {1'b0, frm_rd_chan};
  assign stage_num[0+:3] = frm_rd_num;
  assign stage_message[0+:64] = issue_message_reg;

  genvar stage;

  generate
    for (stage = 1; stage <= STAGES - 1; stage = stage + 1) begin : g_stage
      reg               valid_reg;
      reg  [       2:0] count_reg;
      reg  [INFO_W-1:0] info_reg;
      reg  [       3:0] chan_reg;
      reg  [       2:0] num_reg;
      reg  [      63:0] message_reg;
      wire              info_clk;
      wire              message_stage_clk;
      wire [INFO_W-1:0] info_before = stage_info[(stage-1)*INFO_W+:INFO_W];

      always @(posedge clk) begin
        if (reset_now[1]) begin
          valid_reg <= 1'b0;
          count_reg <= 3'd0;
        end else begin
          valid_reg <= stage_valid[stage-1];
          count_reg <= stage_count[(stage-1)*3+:3];
        end
      end

      ysl_clock_gate #(
          .FLOPS(INFO_W + 4 + 3)
      ) u_info_gate (
          .clk    (clk),
          .en     (stage_valid[stage-1]),
          .test_en(cg_test_en),
          .gclk   (info_clk)
      );

      always @(posedge info_clk) begin
        info_reg <= info_before;
        chan_reg <= stage_chan[(stage-1)*4+:4];
        num_reg  <= stage_num[(stage-1)*3+:3];
      end

      ysl_clock_gate #(
          .FLOPS(64)
      ) u_message_gate (
          .clk    (clk),
          .en     (stage_valid[stage-1] && (info_before[INFO_W-1-:3] == CMD_BC)),
          .test_en(cg_test_en),
          .gclk   (message_stage_clk)
      );

      always @(posedge message_stage_clk) begin
        message_reg <= stage_message[(stage-1)*64+:64];
      end

      assign stage_valid[stage] = valid_reg;
      assign stage_count[stage*3+:3] = count_reg;
      assign stage_info[stage*INFO_W+:INFO_W] = info_reg;
      assign stage_chan[stage*4+:4] = chan_reg;
      assign stage_num[stage*3+:3] = num_reg;
      assign stage_message[stage*64+:64] = message_reg;
    end
  endgenerate

  // The last stage is the cycle in which the buffer words return.
  wire              back_valid = stage_valid[STAGES-1];
  wire [       2:0] back_count = stage_count[(STAGES-1)*3+:3];
  wire [INFO_W-1:0] back_info = stage_info[(STAGES-1)*INFO_W+:INFO_W];
  wire [       2:0] back_type = back_info[INFO_W-1-:3];
  wire              back_first = back_info[1];
  wire              back_last = back_info[0];
  wire [       3:0] back_chan = stage_chan[(STAGES-1)*4+:4];
  wire [       2:0] back_num = stage_num[(STAGES-1)*3+:3];
  wire [      63:0] back_message = stage_message[(STAGES-1)*64+:64];

  // IN FLIGHT
  always @(posedge clk) begin
    if (reset_now[1]) begin
      inflight_reg <= 6'd0;
    end else begin
      inflight_reg <= inflight_reg + {3'b000, stage0_count_reg} - {3'b000, back_count};
    end
  end

  // REPLAY INTAKE
  // A group taken in the next cycle is pushed one cycle later, so the queue must keep room
  // for two groups beyond this cycle's push.
  reg        push_valid_reg;
  reg  [2:0] push_count_reg;
  wire [6:0] replay_after = {1'b0, queue_count} + {4'b0000, push_num} + 7'd8;
  wire       replay_room = replay_after <= DEPTH[6:0];

  assign replay_push = rp_valid && rp_ready;

  always @(posedge clk) begin
    if (reset_now[1]) begin
      rp_ready <= 1'b0;
    end else begin
      rp_ready <= replay_open && !reading_reg && !(|stage_valid) && replay_room;
    end
  end

  // PUSH REGISTER
  reg  [            2:0] push_type_reg;
  reg                    push_first_reg;
  reg                    push_last_reg;
  reg  [            3:0] push_chan_reg;
  reg  [            2:0] push_words_reg;
  reg  [`YSL_BEAT_W-1:0] push_word_reg;
  reg  [           15:0] push_flag_reg;  // tags of buffer words, K flags of replayed ones
  wire                   push_load = back_valid || replay_push;
  wire                   push_clk;

  always @(posedge clk) begin
    if (reset_now[1] || flush) begin
      push_valid_reg <= 1'b0;
      push_count_reg <= 3'd0;
    end else begin
      push_valid_reg <= push_load;
      push_count_reg <= back_valid ? back_count : (replay_push ? rp_num : 3'd0);
    end
  end

  assign push_num = push_count_reg;

  reg     [`YSL_BEAT_W-1:0] load_word;
  reg     [           15:0] load_flag;
  integer                   word_index;

  always @* begin
    load_word  = frm_rd_data;
    load_flag  = frm_rd_tag;
    word_index = 0;
    if (!back_valid) begin
      for (word_index = 0; word_index < `YSL_BEAT_WORDS; word_index = word_index + 1) begin
        load_word[word_index*32+:32] = rp_data[word_index*`YSL_ENTRY_W+:32];
        load_flag[word_index*4+:4]   = rp_data[word_index*`YSL_ENTRY_W+32+:4];
      end
    end else if (back_type == CMD_BC) begin
      load_word[63:0] = back_message;
    end
  end

  ysl_clock_gate #(
      .FLOPS(3 + 1 + 1 + 4 + 3 + `YSL_BEAT_W + 16)
  ) u_push_gate (
      .clk    (clk),
      .en     (push_load),
      .test_en(cg_test_en),
      .gclk   (push_clk)
  );

  always @(posedge push_clk) begin
    push_type_reg  <= back_valid ? back_type : CMD_REPLAY;
    push_first_reg <= back_first;
    push_last_reg  <= back_last;
    push_chan_reg  <= back_chan;
    push_words_reg <= back_num;
    push_word_reg  <= load_word;
    push_flag_reg  <= load_flag;
  end

  // IDLE PAYLOAD
  reg  [31:0] lfsr_reg;
  wire [95:0] idle_words;

  genvar idle_index;
  genvar bit_index;

  generate
    for (idle_index = 0; idle_index < `YSL_IDLE_WORDS; idle_index = idle_index + 1) begin : g_idle
      for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin : g_bit
        localparam [31:0] MASK = lfsr_mask(idle_index + 1, bit_index);
        assign idle_words[idle_index*32+bit_index] = ^(lfsr_reg & MASK);
      end
    end
  endgenerate

  wire idle_push = push_valid_reg && (push_type_reg == CMD_SIF);

  always @(posedge clk) begin
    if (reset_now[1]) begin
      lfsr_reg <= `YSL_LFSR_SEED;
    end else if (idle_push) begin
      lfsr_reg <= idle_words[95:64];
    end
  end

  // REPLAYED ENTRY KIND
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
      if ((spare_index[2:0] < push_words_reg) &&
          !push_flag_reg[spare_index*`YSL_TAG_W+`YSL_TAG_LAST]) begin
        eop_spare = eop_spare + 3'd1;
      end
    end
    if (!push_valid_reg || (push_type_reg != CMD_DATA)) begin
      eop_spare = 3'd0;
    end
  end

  // PUSH ENTRIES
  integer    slot;
  integer    base;
  wire [2:0] edf_position = {2'b00, push_first_reg} + push_words_reg;

  always @* begin
    push_entry = {(PUSH_N * ENTRY_W) {1'b0}};
    slot       = 0;
    base       = 0;
    case (push_type_reg)
      CMD_DATA: begin
        for (slot = 0; slot < PUSH_N; slot = slot + 1) begin
          if (push_first_reg && (slot == 0)) begin
            push_entry[slot*ENTRY_W+:ENTRY_W] = {
              1'b0,
              KIND_SDF,
              TAG_NONE,
              8'h00,
              5'b00000,
              push_chan_reg[2:0],
              `YSL_FRM_SDF,
              `YSL_KS_FRM
            };
          end else if (push_last_reg && (slot[2:0] == edf_position)) begin
            push_entry[slot*ENTRY_W+:ENTRY_W] = {1'b0, KIND_EDF, TAG_NONE, WORD_EDF};
          end else begin
            for (base = 0; base < `YSL_BEAT_WORDS; base = base + 1) begin
              if (slot[2:0] == (base[2:0] + {2'b00, push_first_reg})) begin
                push_entry[slot*ENTRY_W+:ENTRY_W] = {
                  1'b0,
                  KIND_DATA,
                  push_flag_reg[base*`YSL_TAG_W+:`YSL_TAG_W],
                  push_word_reg[base*`YSL_WORD_W+:`YSL_WORD_W]
                };
              end
            end
          end
        end
      end
      CMD_BC: begin
        push_entry[0*ENTRY_W+:ENTRY_W] = {1'b0, KIND_SBF, TAG_NONE, WORD_SBF};
        push_entry[1*ENTRY_W+:ENTRY_W] = {1'b0, KIND_BCL, TAG_NONE, push_word_reg[31:0]};
        push_entry[2*ENTRY_W+:ENTRY_W] = {1'b0, KIND_BCH, TAG_NONE, push_word_reg[63:32]};
        push_entry[3*ENTRY_W+:ENTRY_W] = {1'b0, KIND_EBF, TAG_NONE, WORD_EBF};
      end
      CMD_FCT: begin
        push_entry[0+:ENTRY_W] = {
          1'b0, KIND_FCT, TAG_NONE, 8'h00, 8'h00, `YSL_SCW_FCT, push_chan_reg, `YSL_KS_SCW
        };
      end
      CMD_SIF: begin
        push_entry[0*ENTRY_W+:ENTRY_W] = {1'b0, KIND_SIF, TAG_NONE, WORD_SIF};
        push_entry[1*ENTRY_W+:ENTRY_W] = {1'b0, KIND_RAW, TAG_NONE, idle_words[31:0]};
        push_entry[2*ENTRY_W+:ENTRY_W] = {1'b0, KIND_RAW, TAG_NONE, idle_words[63:32]};
        push_entry[3*ENTRY_W+:ENTRY_W] = {1'b0, KIND_RAW, TAG_NONE, idle_words[95:64]};
      end
      default: begin
        for (slot = 0; slot < `YSL_BEAT_WORDS; slot = slot + 1) begin
          push_entry[slot*ENTRY_W+:ENTRY_W] =
              replay_entry({push_flag_reg[slot*4+:4], push_word_reg[slot*32+:32]});
        end
      end
    endcase
  end

  // STATUS
  assign busy = reading_reg || (|stage_valid) || push_valid_reg;
  assign live = busy || grant_seen || fct_any || bc_wanted;

endmodule
