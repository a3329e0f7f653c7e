// Beat packer: places one control and the queue head into the four slots of a beat.
`include "ysl_defs.vh"
module ysl_txfrm_pack #(
    parameter ENTRY_W = 41
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        cg_test_en,
    input  wire                        link_reset,
    input  wire                        link_up,

    // queue head and control to merge
    input  wire [                 5:0] queue_count,
    input  wire [       4*ENTRY_W-1:0] head_entry,
    input  wire                        ctrl_valid,
    input  wire                        ctrl_retry,
    input  wire [                31:0] ctrl_word,
    input  wire [                 3:0] ctrl_evt,     // {RETRY, FULL, NACK, ACK}
    input  wire                        hold_frames,
    input  wire                        p_tx,
    input  wire                        next_ready,
    output wire                        ctrl_taken,
    output reg  [                 2:0] pop_num,
    output wire                        placed,
    output wire                        seq_placed,
    output wire [      `YSL_SEQ_W-1:0] snc_tx,
    output wire                        frame_open,

    // packed beat
    output reg                         beat_valid_reg,
    output reg  [     `YSL_BEAT_W-1:0] beat_word_reg,
    output reg  [   `YSL_BEAT_K_W-1:0] beat_k_reg,
    output reg  [                 3:0] beat_cover_reg,
    output reg  [                 3:0] beat_start_reg,
    output reg  [                 3:0] beat_end_reg,
    output reg  [                 3:0] beat_crc8_reg,
    output reg  [                 3:0] beat_store_reg,
    output reg  [                 3:0] beat_bcl_reg,
    output reg  [                 3:0] beat_bch_reg,
    output reg                         beat_mark_reg,
    output reg  [                 1:0] beat_item_valid_reg,
    output reg  [                 3:0] beat_item_kind_reg,
    output reg  [    2*`YSL_SEQ_W-1:0] beat_item_seq_reg,
    output reg  [                 3:0] beat_fct_chan_reg,
    output reg  [`YSL_EVT_TXFRM_W-1:0] beat_evt_reg
);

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

  // ADVANCE
  reg  [`YSL_SEQ_W-1:0] snc_tx_reg;
  reg                   open_reg;

  wire                  advance = link_up && !link_reset && (!beat_valid_reg || next_ready);
  wire [           3:0] head_kind = head_entry[ENTRY_W-2-:4];

  // A control never goes between a data word and its EOP, nor between a SIF and its
  // payload, so it waits a beat when the queue head continues one of those.
  wire defer_ctrl = (queue_count != 6'd0) && ((head_kind == KIND_EOP) || (head_kind == KIND_RAW));
  wire retry_place = advance && ctrl_valid && ctrl_retry;

  assign ctrl_taken = advance && ctrl_valid && (ctrl_retry || !defer_ctrl);

  // SLOT PLACEMENT
  reg  [  `YSL_BEAT_W-1:0] slot_word;
  reg  [`YSL_BEAT_K_W-1:0] slot_k;
  reg  [              3:0] slot_cover;
  reg  [              3:0] slot_start;
  reg  [              3:0] slot_end;
  reg  [              3:0] slot_crc8;
  reg  [              3:0] slot_store;
  reg  [              3:0] slot_bcl;
  reg  [              3:0] slot_bch;
  reg                      slot_mark;
  reg  [              1:0] item_valid;
  reg                      item_count;
  reg  [              3:0] item_kind;
  reg  [ 2*`YSL_SEQ_W-1:0] item_seq;
  reg  [              3:0] fct_chan;
  reg  [              2:0] new_evt;         // {FCT, BC, DATA}
  reg                      idle_evt;
  reg                      any_sequenced;
  reg  [   `YSL_SEQ_W-1:0] seq_next;
  reg                      open_next;

  reg  [              2:0] position;
  reg                      stop;
  reg                      crc8_used;
  reg                      end_used;
  reg  [      ENTRY_W-1:0] entry;
  reg                      entry_replay;
  reg  [              3:0] entry_kind;
  reg  [              3:0] entry_tag;
  reg  [             31:0] entry_word;
  reg                      entry_two;
  reg                      entry_crc8;
  reg                      entry_end;
  reg                      entry_start;
  reg                      entry_take;
  reg  [              2:0] eop_bytes;
  integer                  index;

  always @* begin
    slot_word     = {`YSL_BEAT_WORDS{`YSL_WORD_NULL}};
    slot_k        = {`YSL_BEAT_WORDS{`YSL_K_CTRL}};
    slot_cover    = 4'b0000;
    slot_start    = 4'b0000;
    slot_end      = 4'b0000;
    slot_crc8     = 4'b0000;
    slot_store    = 4'b0000;
    slot_bcl      = 4'b0000;
    slot_bch      = 4'b0000;
    slot_mark     = retry_place;
    item_valid    = 2'b00;
    item_count    = 1'b0;
    item_kind     = 4'b0000;
    item_seq      = {(2 * `YSL_SEQ_W) {1'b0}};
    fct_chan      = 4'd0;
    new_evt       = 3'b000;
    idle_evt      = 1'b0;
    any_sequenced = 1'b0;
    seq_next      = snc_tx_reg;
    open_next     = open_reg && !retry_place;
    pop_num       = 3'd0;
    position      = 3'd0;
    crc8_used     = 1'b0;
    end_used      = 1'b0;
    stop          = !advance || retry_place;
    eop_bytes     = 3'd0;

    if (ctrl_taken) begin
      slot_word[0+:32] = ctrl_word;
      slot_crc8[0]     = 1'b1;
      position         = 3'd1;
      crc8_used        = 1'b1;
    end

    for (index = 0; index < 4; index = index + 1) begin
      entry        = head_entry[index*ENTRY_W+:ENTRY_W];
      entry_replay = entry[ENTRY_W-1];
      entry_kind   = entry[ENTRY_W-2-:4];
      entry_tag    = entry[35:32];
      entry_word   = entry[31:0];
      entry_two    = (entry_kind == KIND_DATA) && !entry_replay && entry_tag[`YSL_TAG_LAST];
      entry_crc8   = (entry_kind == KIND_FCT) || (entry_kind == KIND_SIF);
      entry_end    = (entry_kind == KIND_EDF) || (entry_kind == KIND_EBF);
      entry_start  = (entry_kind == KIND_SDF) || (entry_kind == KIND_SBF) || entry_crc8;
      entry_take   = !stop && (index < queue_count) &&
          ((position + {2'b00, entry_two}) <= 3'd3) &&
          !(entry_crc8 && crc8_used) && !(entry_end && end_used) &&
          !(entry_start && hold_frames) && !((entry_kind == KIND_SIF) && (position != 3'd0));

      if (!entry_take) begin
        stop = 1'b1;
      end else begin
        pop_num = pop_num + 3'd1;
        slot_k[position[1:0]*4+:4] = `YSL_K_CTRL;
        case (entry_kind)
          KIND_DATA, KIND_RAW, KIND_BCL, KIND_BCH: slot_k[position[1:0]*4+:4] = `YSL_K_DATA;
          default: ;
        endcase
        case (entry_kind)
          KIND_DATA: begin
            slot_cover[position[1:0]] = 1'b1;
            slot_store[position[1:0]] = !entry_replay;
          end
          KIND_EOP, KIND_SBF: begin
            slot_cover[position[1:0]] = 1'b1;
            slot_start[position[1:0]] = (entry_kind == KIND_SBF);
            open_next            = open_next || (entry_kind == KIND_SBF);
          end
          KIND_SDF: begin
            slot_cover[position[1:0]] = 1'b1;
            slot_start[position[1:0]] = 1'b1;
            slot_store[position[1:0]] = !entry_replay;
            open_next            = 1'b1;
          end
          KIND_BCL: begin
            slot_cover[position[1:0]] = 1'b1;
            slot_bcl[position[1:0]]   = 1'b1;
          end
          KIND_BCH: begin
            slot_cover[position[1:0]] = 1'b1;
            slot_bch[position[1:0]]   = 1'b1;
          end
          KIND_EDF, KIND_EBF: begin
            slot_end[position[1:0]] = 1'b1;
            end_used           = 1'b1;
            open_next          = 1'b0;
            any_sequenced      = 1'b1;
            if (!entry_replay) begin
              seq_next = seq_next + 1'b1;
              entry_word[15:8] = {p_tx, seq_next};
              slot_store[position[1:0]] = (entry_kind == KIND_EDF);
              item_valid[item_count] = 1'b1;
              item_kind[item_count*2+:2] = (entry_kind == KIND_EDF) ? `YSL_ITEM_DATA : `YSL_ITEM_BC;
              item_seq[item_count*`YSL_SEQ_W+:`YSL_SEQ_W] = seq_next;
              item_count = 1'b1;
              new_evt[0] = new_evt[0] || (entry_kind == KIND_EDF);
              new_evt[1] = new_evt[1] || (entry_kind == KIND_EBF);
            end else begin
              entry_word[15] = p_tx;
            end
          end
          KIND_FCT: begin
            slot_crc8[position[1:0]] = 1'b1;
            crc8_used           = 1'b1;
            any_sequenced       = 1'b1;
            if (!entry_replay) begin
              seq_next = seq_next + 1'b1;
              entry_word[23:16] = {p_tx, seq_next};
              item_valid[item_count] = 1'b1;
              item_kind[item_count*2+:2] = `YSL_ITEM_FCT;
              item_seq[item_count*`YSL_SEQ_W+:`YSL_SEQ_W] = seq_next;
              item_count = 1'b1;
              fct_chan   = entry_word[11:8];
              new_evt[2] = 1'b1;
            end else begin
              entry_word[23] = p_tx;
            end
          end
          KIND_SIF: begin
            slot_crc8[position[1:0]] = 1'b1;
            crc8_used           = 1'b1;
            slot_mark           = 1'b1;
            idle_evt            = 1'b1;
            entry_word[23:16]   = {p_tx, seq_next};
          end
          default: ;
        endcase
        slot_word[position[1:0]*32+:32] = entry_word;
        position = position + 3'd1;

        if (entry_two) begin
          eop_bytes = {1'b0, entry_tag[`YSL_TAG_VB_HI:`YSL_TAG_VB_LO]} + 3'd1;
          slot_word[position[1:0]*32+:32] = {
            8'h00, entry_tag[`YSL_TAG_ERR], 4'b0000, eop_bytes, `YSL_FRM_EOP, `YSL_KS_FRM
          };
          slot_k[position[1:0]*4+:4] = `YSL_K_CTRL;
          slot_cover[position[1:0]] = 1'b1;
          slot_store[position[1:0]] = 1'b1;
          position = position + 3'd1;
        end
      end
    end
  end

  assign placed = ctrl_taken || (pop_num != 3'd0);
  assign seq_placed = advance && any_sequenced;
  assign snc_tx = snc_tx_reg;
  assign frame_open = open_reg;

  // LINK STATE
  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      snc_tx_reg     <= {`YSL_SEQ_W{1'b0}};
      open_reg       <= 1'b0;
      beat_valid_reg <= 1'b0;
    end else begin
      if (advance) begin
        snc_tx_reg <= seq_next;
        open_reg   <= open_next;
      end
      if (advance && placed) begin
        beat_valid_reg <= 1'b1;
      end else if (next_ready) begin
        beat_valid_reg <= 1'b0;
      end
    end
  end

  // BEAT REGISTER
  wire beat_load = advance && placed;
  wire beat_clk;

  ysl_clock_gate #(
      .FLOPS(`YSL_BEAT_W + `YSL_BEAT_K_W + 63)
  ) u_beat_gate (
      .clk    (clk),
      .en     (beat_load),
      .test_en(cg_test_en),
      .gclk   (beat_clk)
  );

  always @(posedge beat_clk) begin
    beat_word_reg       <= slot_word;
    beat_k_reg          <= slot_k;
    beat_cover_reg      <= slot_cover;
    beat_start_reg      <= slot_start;
    beat_end_reg        <= slot_end;
    beat_crc8_reg       <= slot_crc8;
    beat_store_reg      <= slot_store;
    beat_bcl_reg        <= slot_bcl;
    beat_bch_reg        <= slot_bch;
    beat_mark_reg       <= slot_mark;
    beat_item_valid_reg <= item_valid;
    beat_item_kind_reg  <= item_kind;
    beat_item_seq_reg   <= item_seq;
    beat_fct_chan_reg   <= fct_chan;
    beat_evt_reg        <= {
      ctrl_taken && ctrl_evt[3],
      ctrl_taken && ctrl_evt[2],
      ctrl_taken && ctrl_evt[1],
      ctrl_taken && ctrl_evt[0],
      idle_evt,
      new_evt
    };
  end

endmodule
