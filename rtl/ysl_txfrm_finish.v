// CRC insertion, retry store writes and the outgoing beat register.
`include "ysl_defs.vh"
module ysl_txfrm_finish (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,

    // packed beat
    input  wire                        beat_valid,
    input  wire [     `YSL_BEAT_W-1:0] beat_word,
    input  wire [   `YSL_BEAT_K_W-1:0] beat_k,
    input  wire [                 3:0] beat_first,
    input  wire [                 3:1] beat_second,
    input  wire                        beat_start,
    input  wire                        beat_end_any,
    input  wire [                 1:0] beat_end_index,
    input  wire                        beat_first_any,
    input  wire                        beat_second_any,
    input  wire [                 1:0] beat_first_lead,
    input  wire [                 1:0] beat_second_lead,
    input  wire [                 2:0] beat_first_tail,
    input  wire [                 1:0] beat_second_tail,
    input  wire [                 3:0] beat_end,
    input  wire [                 3:0] beat_crc8,
    input  wire [                 3:0] beat_store,
    input  wire [                 3:0] beat_bcl,
    input  wire [                 3:0] beat_bch,
    input  wire                        beat_mark,
    input  wire [                 1:0] beat_item_valid,
    input  wire [                 3:0] beat_item_kind,
    input  wire [    2*`YSL_SEQ_W-1:0] beat_item_seq,
    input  wire [                 3:0] beat_fct_chan,
    input  wire [`YSL_EVT_TXFRM_W-1:0] beat_evt,
    output wire                        next_ready,
    output wire                        busy,

    // retry stores
    output reg [  `YSL_BEAT_WORDS-1:0] st_wr_en,
    output reg [`YSL_BEAT_ENTRY_W-1:0] st_wr_entry,
    output reg                         st_bc_wr,
    output reg [                 63:0] st_bc_data,
    output reg                         st_fct_wr,
    output reg [                  3:0] st_fct_chan,
    output reg [                  1:0] item_valid,
    output reg [                  3:0] item_kind,
    output reg [     2*`YSL_SEQ_W-1:0] item_seq,

    // beat out
    input  wire                        link_up,
    output reg                         tx_beat_valid,
    output reg  [     `YSL_BEAT_W-1:0] tx_beat_data,
    output reg  [   `YSL_BEAT_K_W-1:0] tx_beat_k,
    output reg                         tx_beat_mark,
    input  wire                        tx_beat_ready,
    output reg  [`YSL_EVT_TXFRM_W-1:0] evt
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

  wire reset_now = !rst_copy || link_copy;

  // CRC-8 CONSTANTS
  function [7:0] crc8_step;
    input [7:0] value;
    begin
      crc8_step = value[7] ? ({value[6:0], 1'b0} ^ `YSL_CRC8_POLY) : {value[6:0], 1'b0};
    end
  endfunction

  function [15:0] crc8_mask;
    input integer out_bit;
    integer line_bit;
    integer bit_index;
    reg [7:0] value;
    begin
      crc8_mask = 16'h0000;
      value = `YSL_CRC8_POLY;
      for (line_bit = 15; line_bit >= 0; line_bit = line_bit - 1) begin
        for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
          if (bit_index == out_bit) begin
            crc8_mask[(line_bit/8)*8+7-(line_bit%8)] = value[bit_index];
          end
        end
        value = crc8_step(value);
      end
    end
  endfunction

  function [7:0] crc8_seed;
    input integer bits;
    integer step;
    reg [7:0] value;
    begin
      value = `YSL_CRC8_INIT;
      for (step = 0; step < bits; step = step + 1) begin
        value = crc8_step(value);
      end
      crc8_seed = value;
    end
  endfunction

  localparam [7:0] CRC8_SEED = crc8_seed(16);

  // OUTPUT HANDSHAKE
  // A skid register sits behind the output register, so the packer is released by the
  // skid flag alone and bond's ready only loads the two registers.
  reg  skid_valid_reg;
  wire accept = beat_valid && !skid_valid_reg;
  wire out_free = !tx_beat_valid || tx_beat_ready;
  wire out_load = out_free && (skid_valid_reg || accept);
  wire skid_load = accept && !out_free;

  assign next_ready = !skid_valid_reg;
  assign busy       = tx_beat_valid || skid_valid_reg;

  // SEGMENTS
  reg     [`YSL_BEAT_W-1:0] first_data;
  reg     [`YSL_BEAT_W-1:0] second_data;
  integer                   slot;

  always @* begin
    first_data  = {`YSL_BEAT_W{1'b0}};
    second_data = {`YSL_BEAT_W{1'b0}};
    for (slot = 0; slot < 4; slot = slot + 1) begin
      if (beat_first[slot]) begin
        first_data[slot*32+:32] = beat_word[slot*32+:32];
      end
      if (beat_end[slot]) begin
        first_data[slot*32+:16] = beat_word[slot*32+:16];
      end
      if ((slot != 0) && beat_second[slot]) begin
        second_data[slot*32+:32] = beat_word[slot*32+:32];
      end
    end
  end

  reg  [15:0] crc_reg;
  reg         crc_open_reg;

  wire [15:0] first_state = crc_open_reg ? crc_reg : `YSL_CRC16_INIT;
  wire [15:0] first_crc;
  wire [15:0] second_crc;

  ysl_txfrm_crc u_first_crc (
      .data      (first_data),
      .state     (first_state),
      .lead_words(beat_first_lead),
      .tail_pairs(beat_first_tail),
      .crc       (first_crc)
  );

  ysl_txfrm_crc u_second_crc (
      .data      (second_data),
      .state     (`YSL_CRC16_INIT),
      .lead_words(beat_second_lead),
      .tail_pairs({beat_second_tail, 1'b0}),
      .crc       (second_crc)
  );

  always @(posedge clk) begin
    if (reset_now) begin
      crc_reg      <= `YSL_CRC16_INIT;
      crc_open_reg <= 1'b0;
    end else if (accept) begin
      if (beat_evt[`YSL_EV_RETRY_SENT]) begin
        crc_open_reg <= 1'b0;
      end else if (beat_end_any) begin
        crc_open_reg <= beat_second_any;
        crc_reg      <= second_crc;
      end else begin
        crc_open_reg <= crc_open_reg || beat_start;
        if (beat_first_any) begin
          crc_reg <= first_crc;
        end
      end
    end
  end

  // WORD COMPLETION
  wire [31:0] control_crc;

  genvar crc_slot;
  genvar crc_bit;

  generate
    for (crc_slot = 0; crc_slot < 4; crc_slot = crc_slot + 1) begin : g_control
      for (crc_bit = 0; crc_bit < 8; crc_bit = crc_bit + 1) begin : g_bit
        localparam [15:0] MASK = crc8_mask(crc_bit);
        assign control_crc[crc_slot*8+crc_bit] =
            CRC8_SEED[crc_bit] ^ (^(beat_word[crc_slot*32+8+:16] & MASK));
      end
    end
  endgenerate

  reg [`YSL_BEAT_W-1:0] out_word;

  always @* begin
    out_word = beat_word;
    for (slot = 0; slot < 4; slot = slot + 1) begin
      if (beat_crc8[slot]) begin
        out_word[slot*32+24+:8] = control_crc[slot*8+:8];
      end
      if (beat_end[slot]) begin
        out_word[slot*32+16+:16] = {first_crc[7:0], first_crc[15:8]};
      end
    end
  end

  // STORE ENTRIES
  reg [`YSL_BEAT_ENTRY_W-1:0] store_entry;
  reg [                  2:0] store_count;
  reg [                 31:0] store_word;

  always @* begin
    store_entry = {`YSL_BEAT_ENTRY_W{1'b0}};
    store_count = 3'd0;
    for (slot = 0; slot < 4; slot = slot + 1) begin
      store_word = beat_word[slot*32+:32];
      if (beat_end[slot]) begin
        store_word = {8'h00, 8'h00, 1'b0, beat_word[slot*32+8+:7], `YSL_KS_EDF};
      end
      if (beat_store[slot]) begin
        store_entry[store_count[1:0]*`YSL_ENTRY_W+:`YSL_ENTRY_W] = {beat_k[slot*4+:4], store_word};
        store_count = store_count + 3'd1;
      end
    end
  end

  // BROADCAST MESSAGE
  reg [31:0] message_low_reg;
  reg [31:0] message_high_reg;
  reg [31:0] message_low;
  reg [31:0] message_high;
  reg [31:0] low_after;
  reg [31:0] high_after;

  always @* begin
    message_low  = message_low_reg;
    message_high = message_high_reg;
    low_after    = message_low_reg;
    high_after   = message_high_reg;
    for (slot = 0; slot < 4; slot = slot + 1) begin
      if (beat_bcl[slot]) begin
        low_after = beat_word[slot*32+:32];
        if (!beat_end_any || (slot[1:0] < beat_end_index)) begin
          message_low = beat_word[slot*32+:32];
        end
      end
      if (beat_bch[slot]) begin
        high_after = beat_word[slot*32+:32];
        if (!beat_end_any || (slot[1:0] < beat_end_index)) begin
          message_high = beat_word[slot*32+:32];
        end
      end
    end
  end

  wire bc_item = (beat_item_valid[0] && (beat_item_kind[1:0] == `YSL_ITEM_BC)) ||
      (beat_item_valid[1] && (beat_item_kind[3:2] == `YSL_ITEM_BC));
  wire fct_item = (beat_item_valid[0] && (beat_item_kind[1:0] == `YSL_ITEM_FCT)) ||
      (beat_item_valid[1] && (beat_item_kind[3:2] == `YSL_ITEM_FCT));

  wire message_clk;

  ysl_clock_gate #(
      .FLOPS(64)
  ) u_message_gate (
      .clk    (clk),
      .en     (accept && (|(beat_bcl | beat_bch))),
      .test_en(cg_test_en),
      .gclk   (message_clk)
  );

  always @(posedge message_clk) begin
    message_low_reg  <= low_after;
    message_high_reg <= high_after;
  end

  // PULSES
  always @(posedge clk) begin
    if (reset_now) begin
      tx_beat_valid  <= 1'b0;
      skid_valid_reg <= 1'b0;
      st_wr_en       <= {`YSL_BEAT_WORDS{1'b0}};
      st_bc_wr       <= 1'b0;
      st_fct_wr      <= 1'b0;
      item_valid     <= 2'b00;
      evt            <= {`YSL_EVT_TXFRM_W{1'b0}};
    end else begin
      tx_beat_valid  <= link_up && (out_load || !out_free);
      skid_valid_reg <= link_up && (skid_load || (skid_valid_reg && !out_free));
      st_wr_en       <= accept ? ~(4'b1111 << store_count) : 4'b0000;
      st_bc_wr       <= accept && bc_item;
      st_fct_wr      <= accept && fct_item;
      item_valid     <= accept ? beat_item_valid : 2'b00;
      evt            <= accept ? beat_evt : {`YSL_EVT_TXFRM_W{1'b0}};
    end
  end

  // REPORT REGISTERS
  wire report_clk;

  ysl_clock_gate #(
      .FLOPS(`YSL_BEAT_ENTRY_W + 64 + 4 + 4 + 2 * `YSL_SEQ_W)
  ) u_report_gate (
      .clk    (clk),
      .en     (accept),
      .test_en(cg_test_en),
      .gclk   (report_clk)
  );

  always @(posedge report_clk) begin
    st_wr_entry <= store_entry;
    st_bc_data  <= {message_high, message_low};
    st_fct_chan <= beat_fct_chan;
    item_kind   <= beat_item_kind;
    item_seq    <= beat_item_seq;
  end

  // OUTPUT AND SKID REGISTERS
  localparam OUT_W = `YSL_BEAT_W + `YSL_BEAT_K_W + 1;

  wire [OUT_W-1:0] finished = {beat_mark, beat_k, out_word};
  reg  [OUT_W-1:0] skid_reg;
  wire             out_clk;
  wire             skid_clk;

  ysl_clock_gate #(
      .FLOPS(OUT_W)
  ) u_out_gate (
      .clk    (clk),
      .en     (out_load),
      .test_en(cg_test_en),
      .gclk   (out_clk)
  );

  // The output register reads the skid register through three copies of the skid flag,
  // each selecting a part of the beat, so no copy drives more than about 50 mux inputs.
  // The keep attribute stops synthesis from merging the copies.
  localparam SELECT_COPIES = 3;
  localparam PART_W = (OUT_W + SELECT_COPIES - 1) / SELECT_COPIES;

  wire [OUT_W-1:0] out_next;


  genvar part;

  generate
    for (part = 0; part < SELECT_COPIES; part = part + 1) begin : g_skid_select
      localparam LOW = part * PART_W;
      localparam HIGH = (LOW + PART_W > OUT_W) ? OUT_W - 1 : LOW + PART_W - 1;

      reg select_reg;

      (* keep *)
      always @(posedge clk) begin
        if (reset_now) begin
          select_reg <= 1'b0;
        end else begin
          select_reg <= link_up && (skid_load || (skid_valid_reg && !out_free));
        end
      end


      assign out_next[HIGH:LOW] = select_reg ? skid_reg[HIGH:LOW] : finished[HIGH:LOW];
    end
  endgenerate

  always @(posedge out_clk) begin
    {tx_beat_mark, tx_beat_k, tx_beat_data} <= out_next;
  end

  ysl_clock_gate #(
      .FLOPS(OUT_W)
  ) u_skid_gate (
      .clk    (clk),
      .en     (skid_load),
      .test_en(cg_test_en),
      .gclk   (skid_clk)
  );

  always @(posedge skid_clk) begin
    skid_reg <= finished;
  end

endmodule
