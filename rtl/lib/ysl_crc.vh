// CRC functions, included inside the modules that use them.
`include "ysl_defs.vh"

// CRC-16/CCITT, one byte MSB first
function automatic [15:0] ysl_crc16_byte;
  input [15:0] crc;
  input [7:0] data;
  integer bit_index;
  reg [15:0] value;
  begin
    value = crc;
    for (bit_index = 7; bit_index >= 0; bit_index = bit_index - 1) begin
      if (value[15] ^ data[bit_index]) begin
        value = {value[14:0], 1'b0} ^ `YSL_CRC16_POLY;
      end else begin
        value = {value[14:0], 1'b0};
      end
    end
    ysl_crc16_byte = value;
  end
endfunction

// CRC-16/CCITT over a word, byte 0 first
function automatic [15:0] ysl_crc16_word;
  input [15:0] crc;
  input [31:0] word;
  begin
    ysl_crc16_word = ysl_crc16_byte(
        ysl_crc16_byte(ysl_crc16_byte(ysl_crc16_byte(crc, word[7:0]), word[15:8]), word[23:16]),
        word[31:24]
    );
  end
endfunction

// CRC-8, one byte MSB first
function automatic [7:0] ysl_crc8_byte;
  input [7:0] crc;
  input [7:0] data;
  integer bit_index;
  reg [7:0] value;
  begin
    value = crc;
    for (bit_index = 7; bit_index >= 0; bit_index = bit_index - 1) begin
      if (value[7] ^ data[bit_index]) begin
        value = {value[6:0], 1'b0} ^ `YSL_CRC8_POLY;
      end else begin
        value = {value[6:0], 1'b0};
      end
    end
    ysl_crc8_byte = value;
  end
endfunction

// CRC-8 of a single-word control, over byte 1 then byte 2
function automatic [7:0] ysl_crc8_scw;
  input [31:0] word;
  begin
    ysl_crc8_scw = ysl_crc8_byte(ysl_crc8_byte(`YSL_CRC8_INIT, word[15:8]), word[23:16]);
  end
endfunction
