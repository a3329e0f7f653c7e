// CRC-16 of one frame segment that sits anywhere inside a beat.
`include "ysl_defs.vh"
module ysl_txfrm_crc (
    input  wire [`YSL_BEAT_W-1:0] data,        // segment bytes in place, zero elsewhere
    input  wire [           15:0] state,       // CRC before the segment
    input  wire [            1:0] lead_words,  // words of the beat ahead of the segment
    input  wire [            2:0] tail_pairs,  // byte pairs of the beat after the segment
    output wire [           15:0] crc
);

  // The CRC is linear, so the segment result is A^-t (A^(16-z) state ^ crc0(beat)), where
  // z and t are the zero bytes before and after the segment. Every term is a constant
  // parity matrix, which keeps the stage one XOR tree deep under -noabc.

  // MATRIX CONSTANTS
  function [15:0] step_forward;
    input [15:0] value;
    begin
      step_forward = value[15] ? ({value[14:0], 1'b0} ^ `YSL_CRC16_POLY) : {value[14:0], 1'b0};
    end
  endfunction

  function [15:0] step_back;
    input [15:0] value;
    begin
      step_back = value[0] ? ({1'b1, value[15:1]} ^ (`YSL_CRC16_POLY >> 1)) : {1'b0, value[15:1]};
    end
  endfunction

  function pick;
    input [15:0] value;
    input integer position;
    integer bit_index;
    begin
      pick = 1'b0;
      for (bit_index = 0; bit_index < 16; bit_index = bit_index + 1) begin
        if (bit_index == position) begin
          pick = value[bit_index];
        end
      end
    end
  endfunction

  function [`YSL_BEAT_W-1:0] data_mask;
    input integer out_bit;
    integer line_bit;
    reg [15:0] value;
    begin
      data_mask = {`YSL_BEAT_W{1'b0}};
      value = `YSL_CRC16_POLY;
      for (line_bit = `YSL_BEAT_W - 1; line_bit >= 0; line_bit = line_bit - 1) begin
        data_mask[(line_bit/8)*8+7-(line_bit%8)] = pick(value, out_bit);
        value = step_forward(value);
      end
    end
  endfunction

  function [15:0] forward_mask;
    input integer bits;
    input integer out_bit;
    integer in_bit;
    integer step;
    reg [15:0] value;
    begin
      forward_mask = 16'h0000;
      for (in_bit = 0; in_bit < 16; in_bit = in_bit + 1) begin
        value = 16'h0001 << in_bit;
        for (step = 0; step < bits; step = step + 1) begin
          value = step_forward(value);
        end
        forward_mask[in_bit] = pick(value, out_bit);
      end
    end
  endfunction

  function [15:0] back_mask;
    input integer bits;
    input integer out_bit;
    integer in_bit;
    integer step;
    reg [15:0] value;
    begin
      back_mask = 16'h0000;
      for (in_bit = 0; in_bit < 16; in_bit = in_bit + 1) begin
        value = 16'h0001 << in_bit;
        for (step = 0; step < bits; step = step + 1) begin
          value = step_back(value);
        end
        back_mask[in_bit] = pick(value, out_bit);
      end
    end
  endfunction

  // PARITY TREES
  wire [15:0] beat_crc;
  wire [15:0] advanced [0:3];
  wire [15:0] backed   [0:7];
  wire [15:0] joined;

  genvar out_bit;
  genvar option;

  generate
    for (out_bit = 0; out_bit < 16; out_bit = out_bit + 1) begin : g_bit
      localparam [`YSL_BEAT_W-1:0] DATA_MASK = data_mask(out_bit);
      assign beat_crc[out_bit] = ^(data & DATA_MASK);

      for (option = 0; option < 4; option = option + 1) begin : g_lead
        localparam [15:0] LEAD_MASK = forward_mask(8 * (16 - 4 * option), out_bit);
        assign advanced[option][out_bit] = ^(state & LEAD_MASK);
      end

      for (option = 0; option < 8; option = option + 1) begin : g_tail
        localparam [15:0] TAIL_MASK = back_mask(16 * option, out_bit);
        assign backed[option][out_bit] = ^(joined & TAIL_MASK);
      end
    end
  endgenerate

  assign joined = advanced[lead_words] ^ beat_crc;
  assign crc    = backed[tail_pairs];

endmodule
