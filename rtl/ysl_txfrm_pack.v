// Beat packer: places one control and the queue head into the four slots of a beat.
`include "ysl_defs.vh"
module ysl_txfrm_pack #(
    parameter ENTRY_W = 41
) (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,
    input wire link_up,

    // queue head and control to merge
    input  wire [           5:0] queue_count,
    input  wire [ 4*ENTRY_W-1:0] head_entry,
    input  wire                  ctrl_valid,
    input  wire                  ctrl_live,
    input  wire                  ctrl_retry,
    input  wire [          31:0] ctrl_word,
    input  wire [           3:0] ctrl_evt,       // {RETRY, FULL, NACK, ACK}
    input  wire                  hold_frames,
    input  wire                  hold_all,
    input  wire                  fill_wait,
    input  wire                  ctrl_may_wait,
    input  wire                  p_tx,
    input  wire                  next_ready,
    output wire                  ctrl_taken,
    output reg  [           3:0] take,
    output wire                  placed,
    output wire                  seq_placed,
    output wire [`YSL_SEQ_W-1:0] snc_tx,
    output wire                  frame_open,

    // packed beat
    output reg                        beat_valid_reg,
    output reg [     `YSL_BEAT_W-1:0] beat_word_reg,
    output reg [   `YSL_BEAT_K_W-1:0] beat_k_reg,
    output reg [                 3:0] beat_first_reg,
    output reg [                 3:1] beat_second_reg,       // slot 0 never follows a frame end
    output reg                        beat_start_reg,
    output reg                        beat_end_any_reg,
    output reg [                 1:0] beat_end_index_reg,
    output reg                        beat_first_any_reg,
    output reg                        beat_second_any_reg,
    output reg [                 1:0] beat_first_lead_reg,
    output reg [                 1:0] beat_second_lead_reg,
    output reg [                 2:0] beat_first_tail_reg,
    output reg [                 1:0] beat_second_tail_reg,  // word count after the segment
    output reg [                 3:0] beat_end_reg,
    output reg [                 3:0] beat_crc8_reg,
    output reg [                 3:0] beat_store_reg,
    output reg [                 3:0] beat_bcl_reg,
    output reg [                 3:0] beat_bch_reg,
    output reg                        beat_mark_reg,
    output reg [                 1:0] beat_item_valid_reg,
    output reg [                 3:0] beat_item_kind_reg,
    output reg [    2*`YSL_SEQ_W-1:0] beat_item_seq_reg,
    output reg [                 3:0] beat_fct_chan_reg,
    output reg [`YSL_EVT_TXFRM_W-1:0] beat_evt_reg
);

  // RESET COPIES
  wire rst_copy;
  wire link_copy;

  ysl_reset_copy u_rst_copy (
      .clk(clk),
      .d  (rst_n),
      .q  (rst_copy)
  );

  ysl_reset_copy u_link_copy (
      .clk(clk),
      .d  (link_reset),
      .q  (link_copy)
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
  // Every input of the take chain is a flop, link_up included.
  reg [`YSL_SEQ_W-1:0] snc_tx_reg;
  reg open_reg;
  reg link_up_reg;

  wire advance = link_up_reg && !link_copy && (!beat_valid_reg || next_ready);
  wire [3:0] head_kind = head_entry[ENTRY_W-2-:4];

  // A control never goes between a data word and its EOP, nor between a SIF and its
  // payload, so it waits a beat when the queue head continues one of those.
  wire defer_ctrl = (queue_count != 6'd0) && ((head_kind == KIND_EOP) || (head_kind == KIND_RAW));

  wire retry_place = advance && ctrl_valid && ctrl_retry;

  // WAIT FOR FILL
  // A beat whose FCT or control would be followed only by NULL waits up to WAIT_MAX
  // cycles while the source has its next item under way, so that the item's first words
  // share the beat. The test uses registered terms only and leaves the take chain as is.
  localparam [1:0] WAIT_MAX = 2'd3;

  reg [1:0] wait_count_reg;
  wire [3:0] head_kind_1 = head_entry[2*ENTRY_W-2-:4];
  wire [3:0] head_kind_2 = head_entry[3*ENTRY_W-2-:4];
  wire head_crc8_0 = (head_kind == KIND_FCT) || (head_kind == KIND_SIF);
  wire head_crc8_1 = (head_kind_1 == KIND_FCT) || (head_kind_1 == KIND_SIF);
  wire lone_fct = ((queue_count == 6'd1) && (head_kind == KIND_FCT)) ||
      ((queue_count == 6'd2) && (head_kind_1 == KIND_FCT) && !head_crc8_0) ||
      ((queue_count == 6'd3) && (head_kind_2 == KIND_FCT) && !head_crc8_0 && !head_crc8_1);
  wire head_crc8_2 = (head_kind_2 == KIND_FCT) || (head_kind_2 == KIND_SIF);

  // A control that may wait gives the beat once to an FCT or SIF near the queue head that
  // has words behind it, because a beat holds one CRC-8 word and the control would
  // otherwise push the FCT out and leave NULLs.
  reg soft_deferred_reg;
  wire crc8_ahead = ((queue_count > 6'd0) && head_crc8_0) ||
      ((queue_count > 6'd1) && head_crc8_1) || ((queue_count > 6'd2) && head_crc8_2);
  wire defer_soft = ctrl_may_wait && crc8_ahead && !lone_fct && !soft_deferred_reg;
  wire ctrl_lead = ctrl_valid && (ctrl_retry || !(defer_ctrl || defer_soft));
  wire lone_ctrl = (queue_count == 6'd0) && ctrl_valid && ctrl_may_wait;
  wire wait_fill = fill_wait && (wait_count_reg != WAIT_MAX) &&
      ((lone_fct && !ctrl_valid) || lone_ctrl);
  wire go = advance && !retry_place && !wait_fill && !hold_all;

  assign ctrl_taken = advance && ctrl_lead && !wait_fill && !hold_all;

  wire [`YSL_SEQ_W-1:0] snc_plus_one = snc_tx_reg + 1'b1;
  wire [`YSL_SEQ_W-1:0] snc_plus_two = snc_tx_reg + 7'd2;

  // ENTRY DECODE
  wire [3:0] entry_valid;
  wire [3:0] entry_two;
  wire [3:0] entry_crc8;
  wire [3:0] entry_end;
  wire [3:0] entry_start;
  wire [3:0] entry_frame_start;
  wire [3:0] entry_sif;
  wire [3:0] entry_sequenced;
  wire [3:0] entry_new;
  wire [3:0] entry_data_edf;
  wire [3:0] entry_data_ebf;
  wire [3:0] entry_fct;
  wire [3:0] entry_data;
  wire [3:0] entry_cover;
  wire [3:0] entry_store;
  wire [3:0] entry_bcl;
  wire [3:0] entry_bch;
  wire [127:0] entry_plain;
  wire [127:0] entry_eop;

  genvar head;

  generate
    for (head = 0; head < 4; head = head + 1) begin : g_entry
      wire [ENTRY_W-1:0] entry = head_entry[head*ENTRY_W+:ENTRY_W];
      wire               replay = entry[ENTRY_W-1];
      wire [        3:0] kind = entry[ENTRY_W-2-:4];
      wire               last = entry[32+`YSL_TAG_LAST];
      wire [        2:0] tag = entry[34:32];  // error end and valid bytes
      wire [        2:0] eop_bytes = {1'b0, tag[`YSL_TAG_VB_HI:`YSL_TAG_VB_LO]} + 3'd1;

      assign entry_valid[head] = queue_count > head;
      assign entry_two[head] = (kind == KIND_DATA) && !replay && last;
      assign entry_crc8[head] = (kind == KIND_FCT) || (kind == KIND_SIF);
      assign entry_end[head] = (kind == KIND_EDF) || (kind == KIND_EBF);
      assign entry_frame_start[head] = (kind == KIND_SDF) || (kind == KIND_SBF);
      assign entry_start[head] = entry_frame_start[head] || entry_crc8[head];
      assign entry_sif[head] = kind == KIND_SIF;
      assign entry_sequenced[head] = entry_end[head] || (kind == KIND_FCT);
      assign entry_new[head] = entry_sequenced[head] && !replay;
      assign entry_data_edf[head] = (kind == KIND_EDF) && !replay;
      assign entry_data_ebf[head] = (kind == KIND_EBF) && !replay;
      assign entry_fct[head] = (kind == KIND_FCT) && !replay;
      assign entry_data[head] = (kind == KIND_DATA) || (kind == KIND_RAW) ||
          (kind == KIND_BCL) || (kind == KIND_BCH);
      assign entry_cover[head] = (kind == KIND_DATA) || (kind == KIND_EOP) ||
          (kind == KIND_SDF) || (kind == KIND_SBF) || (kind == KIND_BCL) || (kind == KIND_BCH);
      assign entry_store[head] = !replay && ((kind == KIND_DATA) || (kind == KIND_SDF) ||
          (kind == KIND_EDF));
      assign entry_bcl[head] = kind == KIND_BCL;
      assign entry_bch[head] = kind == KIND_BCH;
      assign entry_plain[head*32+:32] = entry[31:0];
      assign entry_eop[head*32+:32] = {
        8'h00, tag[`YSL_TAG_ERR], 4'b0000, eop_bytes, `YSL_FRM_EOP, `YSL_KS_FRM
      };
    end
  endgenerate

  // TAKE DECISIONS
  // Positions, CRC-8 and frame-end use are prefix terms of the head entries, worked out
  // side by side. Each take is the AND of go with its own prefix of the entry tests, so
  // no take waits on the heavily loaded take before it.
  reg     [ 11:0] entry_position;  // 3 bits per entry
  reg     [  3:0] crc8_before;
  reg     [  3:0] end_before;
  reg     [  3:0] new_before;
  reg     [  3:0] entry_ok;
  reg     [  2:0] position;
  reg     [  2:0] two_count;
  reg     [127:0] entry_word;
  reg     [  6:0] entry_seq;
  integer         index;

  // Both outcomes of the control lead are worked out, and the lead only selects.
  reg     [ 11:0] position_plain;
  reg     [  3:0] ok_plain;
  reg     [  3:0] ok_led;
  reg     [  3:0] prefix_plain;
  reg     [  3:0] prefix_led;

  always @* begin
    two_count = 3'd0;
    for (index = 0; index < 4; index = index + 1) begin
      position = index[2:0] + two_count;
      position_plain[index*3+:3] = position;
      end_before[index] = (entry_end & ~(4'b1111 << index)) != 4'b0000;
      new_before[index] = (entry_new & ~(4'b1111 << index)) != 4'b0000;
      crc8_before[index] = (entry_crc8 & ~(4'b1111 << index)) != 4'b0000;
      ok_plain[index] = entry_valid[index] &&
          ((position + {2'b00, entry_two[index]}) <= 3'd3) &&
          !(entry_crc8[index] && crc8_before[index]) && !(entry_end[index] && end_before[index]) &&
          !(entry_start[index] && hold_frames) && !(entry_sif[index] && (position != 3'd0));
      ok_led[index] = entry_valid[index] && ((position + {2'b00, entry_two[index]}) <= 3'd2) &&
          !entry_crc8[index] && !(entry_end[index] && end_before[index]) &&
          !(entry_start[index] && hold_frames);
      two_count = two_count + {2'b00, entry_two[index]};
    end

    for (index = 0; index < 4; index = index + 1) begin
      entry_position[index*3+:3] = position_plain[index*3+:3] + {2'b00, ctrl_lead};
      prefix_plain[index] = &(ok_plain | (4'b1111 << (index + 1)));
      prefix_led[index] = &(ok_led | (4'b1111 << (index + 1)));
    end
    entry_ok = ctrl_lead ? prefix_led : prefix_plain;
    take = {4{go}} & entry_ok;

    // number and polarity insertion
    entry_word = entry_plain;
    for (index = 0; index < 4; index = index + 1) begin
      entry_seq = new_before[index] ? snc_plus_two : snc_plus_one;
      if (entry_end[index]) begin
        entry_word[index*32+15] = p_tx;
        if (entry_new[index]) begin
          entry_word[index*32+8+:7] = entry_seq;
        end
      end
      if (entry_crc8[index]) begin
        entry_word[index*32+23] = p_tx;
        if (entry_new[index]) begin
          entry_word[index*32+16+:7] = entry_seq;
        end
        if (entry_sif[index]) begin
          entry_word[index*32+16+:7] = snc_tx_reg;
        end
      end
    end
  end

  // SLOT PLACEMENT
  reg     [  `YSL_BEAT_W-1:0] slot_word;
  reg     [`YSL_BEAT_K_W-1:0] slot_k;
  reg     [              3:0] slot_cover;
  reg     [              3:0] slot_start;
  reg     [              3:0] slot_end;
  reg     [              3:0] slot_crc8;
  reg     [              3:0] slot_store;
  reg     [              3:0] slot_bcl;
  reg     [              3:0] slot_bch;
  reg                         slot_mark;
  reg     [              1:0] item_valid;
  reg     [              3:0] item_kind;
  reg     [ 2*`YSL_SEQ_W-1:0] item_seq;
  reg     [              3:0] fct_chan;
  reg     [              2:0] new_evt;  // {FCT, BC, DATA}
  reg                         idle_evt;
  reg                         any_sequenced;
  reg     [   `YSL_SEQ_W-1:0] seq_next;
  reg                         open_next;
  reg     [              1:0] kind_code;
  reg     [              1:0] new_seen;
  integer                     slot;
  integer                     source;

  // The word of each slot is chosen from the positions alone, and the take only decides
  // whether the slot is filled, which keeps the takes off the wide word selects.
  reg     [            127:0] place_word;
  reg     [             15:0] place_k;
  reg     [              3:0] place_cover;
  reg     [              3:0] place_start;
  reg     [              3:0] place_end;
  reg     [              3:0] place_crc8;
  reg     [              3:0] place_store;
  reg     [              3:0] place_bcl;
  reg     [              3:0] place_bch;
  reg     [             15:0] owned;  // [source*4+slot]: entry or its EOP sits in that slot
  reg     [              3:0] slot_filled;

  always @* begin
    place_word  = {`YSL_BEAT_WORDS{`YSL_WORD_NULL}};
    place_k     = {`YSL_BEAT_WORDS{`YSL_K_CTRL}};
    place_cover = 4'b0000;
    place_start = 4'b0000;
    place_end   = 4'b0000;
    place_crc8  = 4'b0000;
    place_store = 4'b0000;
    place_bcl   = 4'b0000;
    place_bch   = 4'b0000;
    owned       = 16'h0000;

    if (ctrl_lead) begin
      place_word[0+:32] = ctrl_word;
      place_crc8[0] = 1'b1;
    end

    for (slot = 0; slot < 4; slot = slot + 1) begin
      for (source = 0; source < 4; source = source + 1) begin
        if (entry_position[source*3+:3] == slot[2:0]) begin
          owned[source*4+slot]    = 1'b1;
          place_word[slot*32+:32] = entry_word[source*32+:32];
          place_k[slot*4+:4]      = entry_data[source] ? `YSL_K_DATA : `YSL_K_CTRL;
          place_cover[slot]       = entry_cover[source];
          place_start[slot]       = entry_frame_start[source];
          place_end[slot]         = entry_end[source];
          place_crc8[slot]        = entry_crc8[source];
          place_store[slot]       = entry_store[source];
          place_bcl[slot]         = entry_bcl[source];
          place_bch[slot]         = entry_bch[source];
        end
        // A control ahead of four packet ends puts the last one at position 7, so the EOP
        // slot is summed in four bits to keep it from wrapping onto the control in slot 0.
        if (entry_two[source] && (({1'b0, entry_position[source*3+:3]} + 4'd1) == slot[3:0])) begin
          owned[source*4+slot]    = 1'b1;
          place_word[slot*32+:32] = entry_eop[source*32+:32];
          place_k[slot*4+:4]      = `YSL_K_CTRL;
          place_cover[slot]       = 1'b1;
          place_start[slot]       = 1'b0;
          place_end[slot]         = 1'b0;
          place_crc8[slot]        = 1'b0;
          place_store[slot]       = 1'b1;
          place_bcl[slot]         = 1'b0;
          place_bch[slot]         = 1'b0;
        end
      end
    end

    for (slot = 0; slot < 4; slot = slot + 1) begin
      slot_filled[slot] = (take[0] && owned[0*4+slot]) || (take[1] && owned[1*4+slot]) ||
          (take[2] && owned[2*4+slot]) || (take[3] && owned[3*4+slot]);
    end
    slot_filled[0] = slot_filled[0] || (ctrl_taken && ctrl_live);

    for (slot = 0; slot < 4; slot = slot + 1) begin
      slot_word[slot*32+:32] = slot_filled[slot] ? place_word[slot*32+:32] : `YSL_WORD_NULL;
      slot_k[slot*4+:4]      = slot_filled[slot] ? place_k[slot*4+:4] : `YSL_K_CTRL;
    end
    slot_cover = place_cover & slot_filled;
    slot_start = place_start & slot_filled;
    slot_end   = place_end & slot_filled;
    slot_crc8  = place_crc8 & slot_filled;
    slot_store = place_store & slot_filled;
    slot_bcl   = place_bcl & slot_filled;
    slot_bch   = place_bch & slot_filled;
  end

  always @* begin
    item_valid    = 2'b00;
    item_kind     = 4'b0000;
    fct_chan      = 4'd0;
    new_evt       = 3'b000;
    idle_evt      = 1'b0;
    any_sequenced = 1'b0;
    open_next     = open_reg && !retry_place;
    slot_mark     = retry_place;
    kind_code     = `YSL_ITEM_DATA;
    new_seen      = 2'd0;

    // At most two new items leave in a beat and the take is a prefix of the head, so the
    // kinds of the first two new entries and the channel of the first FCT are known before
    // the take, and only the valid bits wait for it.
    item_seq      = {snc_plus_two, snc_plus_one};
    for (source = 3; source >= 0; source = source - 1) begin
      if (entry_fct[source]) begin
        fct_chan = entry_plain[source*32+8+:4];
      end
    end
    for (source = 0; source < 4; source = source + 1) begin
      kind_code = entry_fct[source] ? `YSL_ITEM_FCT :
          (entry_data_ebf[source] ? `YSL_ITEM_BC : `YSL_ITEM_DATA);
      if (entry_new[source] && (new_seen == 2'd0)) begin
        item_kind[1:0] = kind_code;
      end
      if (entry_new[source] && (new_seen == 2'd1)) begin
        item_kind[3:2] = kind_code;
      end
      if (entry_new[source] && (new_seen != 2'd2)) begin
        new_seen = new_seen + 2'd1;
      end
    end
    item_valid[0] = |(take & entry_new);
    item_valid[1] = |(take & entry_new & new_before);
    seq_next = ({`YSL_SEQ_W{item_valid[1]}} & snc_plus_two) |
        ({`YSL_SEQ_W{item_valid[0] && !item_valid[1]}} & snc_plus_one) |
        ({`YSL_SEQ_W{!item_valid[0]}} & snc_tx_reg);

    for (source = 0; source < 4; source = source + 1) begin
      if (take[source]) begin
        if (entry_sequenced[source]) begin
          any_sequenced = 1'b1;
        end
        if (entry_sif[source]) begin
          idle_evt  = 1'b1;
          slot_mark = 1'b1;
        end
        if (entry_frame_start[source]) begin
          open_next = 1'b1;
        end
        if (entry_end[source]) begin
          open_next = 1'b0;
        end
      end
    end
    new_evt = {|(take & entry_fct), |(take & entry_data_ebf), |(take & entry_data_edf)};
  end

  // A control whose request was withdrawn after it was chosen leaves a NULL in slot 0.
  assign placed = (ctrl_taken && ctrl_live) || take[0];
  assign seq_placed = advance && any_sequenced;
  assign snc_tx = snc_tx_reg;
  assign frame_open = open_reg;

  // LINK STATE
  always @(posedge clk) begin
    if (!rst_copy || link_copy) begin
      snc_tx_reg        <= {`YSL_SEQ_W{1'b0}};
      open_reg          <= 1'b0;
      link_up_reg       <= 1'b0;
      soft_deferred_reg <= 1'b0;
      beat_valid_reg    <= 1'b0;
      wait_count_reg    <= 2'd0;
    end else begin
      link_up_reg <= link_up;
      if (advance && ctrl_taken) begin
        soft_deferred_reg <= 1'b0;
      end else if (advance && placed && ctrl_valid && defer_soft) begin
        soft_deferred_reg <= 1'b1;
      end
      if (advance && placed) begin
        wait_count_reg <= 2'd0;
      end else if (advance && wait_fill) begin
        wait_count_reg <= wait_count_reg + 2'd1;
      end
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

  // CRC SEGMENTS
  // A beat holds the end of one frame and the start of the next at most. The words of
  // each part and where they sit are worked out here, so the CRC stage starts from flops.
  // Slot 0 can never follow a frame end in its beat.
  reg     [1:0] end_index;
  reg     [3:0] segment_first;  // frame words up to the frame end
  reg     [3:1] segment_second;  // frame words after it
  reg           first_any;
  reg           second_any;
  reg     [1:0] first_lead;
  reg     [1:0] second_lead;
  reg     [2:0] first_tail;  // byte pairs after the first part
  reg     [1:0] second_tail;  // words after the second part
  reg           in_first;
  integer       segment_slot;

  always @* begin
    end_index = 2'd0;
    for (segment_slot = 3; segment_slot >= 0; segment_slot = segment_slot - 1) begin
      if (slot_end[segment_slot]) begin
        end_index = segment_slot[1:0];
      end
    end

    segment_first  = 4'b0000;
    segment_second = 3'b000;
    first_any      = 1'b0;
    second_any     = 1'b0;
    first_lead     = 2'd0;
    second_lead    = 2'd0;
    first_tail     = 3'd0;
    second_tail    = 2'd0;
    for (segment_slot = 3; segment_slot >= 0; segment_slot = segment_slot - 1) begin
      in_first = !(|slot_end) || (segment_slot[1:0] <= end_index);
      if (in_first && (slot_cover[segment_slot] || slot_end[segment_slot])) begin
        first_any  = 1'b1;
        first_lead = segment_slot[1:0];
      end
      if (in_first && slot_cover[segment_slot]) begin
        segment_first[segment_slot] = 1'b1;
      end
    end
    for (segment_slot = 3; segment_slot >= 1; segment_slot = segment_slot - 1) begin
      if ((|slot_end) && (segment_slot[1:0] > end_index) && slot_cover[segment_slot]) begin
        second_any                   = 1'b1;
        second_lead                  = segment_slot[1:0];
        segment_second[segment_slot] = 1'b1;
      end
    end

    for (segment_slot = 0; segment_slot < 4; segment_slot = segment_slot + 1) begin
      in_first = !(|slot_end) || (segment_slot[1:0] <= end_index);
      if (!in_first && slot_cover[segment_slot]) begin
        second_tail = 2'd3 - segment_slot[1:0];
      end
      if (in_first && slot_cover[segment_slot]) begin
        first_tail = 3'd6 - {segment_slot[1:0], 1'b0};
      end
    end
    if (|slot_end) begin
      first_tail = 3'd7 - {end_index, 1'b0};
    end
  end

  // BEAT REGISTER
  wire beat_load = advance && placed;
  wire beat_clk;

  ysl_clock_gate #(
      .FLOPS(`YSL_BEAT_W + `YSL_BEAT_K_W + 75)
  ) u_beat_gate (
      .clk    (clk),
      .en     (beat_load),
      .test_en(cg_test_en),
      .gclk   (beat_clk)
  );

  always @(posedge beat_clk) begin
    beat_word_reg <= slot_word;
    beat_k_reg <= slot_k;
    beat_first_reg <= segment_first;
    beat_second_reg <= segment_second;
    beat_start_reg <= |slot_start;
    beat_end_any_reg <= |slot_end;
    beat_end_index_reg <= end_index;
    beat_first_any_reg <= first_any;
    beat_second_any_reg <= second_any;
    beat_first_lead_reg <= first_lead;
    beat_second_lead_reg <= second_lead;
    beat_first_tail_reg <= first_tail;
    beat_second_tail_reg <= second_tail;
    beat_end_reg <= slot_end;
    beat_crc8_reg <= slot_crc8;
    beat_store_reg <= slot_store;
    beat_bcl_reg <= slot_bcl;
    beat_bch_reg <= slot_bch;
    beat_mark_reg <= slot_mark;
    beat_item_valid_reg <= item_valid;
    beat_item_kind_reg <= item_kind;
    beat_item_seq_reg <= item_seq;
    beat_fct_chan_reg <= fct_chan;
    beat_evt_reg <= {
      ctrl_taken && ctrl_live && ctrl_evt[3],
      ctrl_taken && ctrl_live && ctrl_evt[2],
      ctrl_taken && ctrl_live && ctrl_evt[1],
      ctrl_taken && ctrl_live && ctrl_evt[0],
      idle_evt,
      new_evt
    };
  end

endmodule
