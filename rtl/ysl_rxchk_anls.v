// Receive check ANLS stage: CRC-16 over frame segments and the shared CRC-8 check.
`include "ysl_defs.vh"
module ysl_rxchk_anls (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,

    // items from UNFRM
    input wire                   un_valid,
    input wire [            2:0] un_err,
    input wire                   un_has_frame,
    input wire                   un_has_ctrl,
    input wire                   un_ctrl_first,
    input wire                   un_frame_bc,
    input wire [            1:0] un_end_pos,
    input wire [            1:0] un_ctrl_pos,
    input wire [           15:0] un_seg1_pick,
    input wire [            2:0] un_seg1_count,
    input wire                   un_seg1_fresh,
    input wire [           15:0] un_seg2_pick,
    input wire [            2:0] un_seg2_count,
    input wire [`YSL_BEAT_W-1:0] un_words,
    input wire [           63:0] un_bc_msg,

    // verdicts to JUDGE
    output reg         an_valid,
    output reg  [ 2:0] an_err,
    output reg         an_has_frame,
    output reg         an_has_ctrl,
    output reg         an_ctrl_first,    // the control is the first item of the two
    output reg         an_frame_bc,
    output reg         an_frame_crc_ok,
    output reg  [ 7:0] an_frame_pseq,    // {polarity, sequence}
    output reg         an_ctrl_crc_ok,
    output reg  [15:0] an_ctrl_fields,   // {polarity, sequence, type, argument}
    output reg  [ 6:0] an_first_seq,
    output reg  [ 6:0] an_second_seq,
    output wire [63:0] an_bc_msg
);

  // RESET COPY
  wire rst_n_copy;
  wire link_reset_copy;
  wire reset_copy = ~rst_n_copy | link_reset_copy;

  ysl_reset_copy #(
      .COPIES(1)
  ) u_reset (
      .clk(clk),
      .d  (rst_n),
      .q  (rst_n_copy)
  );

  ysl_reset_copy #(
      .COPIES(1)
  ) u_link_reset (
      .clk(clk),
      .d  (link_reset),
      .q  (link_reset_copy)
  );

  `include "ysl_crc.vh"

  localparam WORDS = `YSL_BEAT_WORDS;
  localparam VEC_W = 16 + `YSL_BEAT_W;  // {words, start value}
  localparam MAT_W = 16 * VEC_W;

  // CRC-16 MATRICES
  // Row b of the matrix for n words holds the input bits that feed output
  // bit b, so every output bit is one balanced XOR tree.
  function [MAT_W-1:0] crc16_matrix;
    input integer words;
    integer column;
    integer position;
    integer step;
    integer row;
    reg [VEC_W-1:0] vector;
    reg [15:0] crc;
    reg feedback;
    begin
      crc16_matrix = {MAT_W{1'b0}};
      for (column = 0; column < 16 + 32 * words; column = column + 1) begin
        vector         = {VEC_W{1'b0}};
        vector[column] = 1'b1;
        crc            = vector[15:0];
        for (position = 0; position < 4 * words; position = position + 1) begin
          for (step = 7; step >= 0; step = step - 1) begin
            feedback = crc[15] ^ vector[16+position*8+step];
            crc      = {crc[14:0], 1'b0} ^ (feedback ? `YSL_CRC16_POLY : 16'h0000);
          end
        end
        for (row = 0; row < 16; row = row + 1) begin
          crc16_matrix[row*VEC_W+column] = crc[row];
        end
      end
    end
  endfunction

  localparam [MAT_W-1:0] MATRIX_1 = crc16_matrix(1);
  localparam [MAT_W-1:0] MATRIX_2 = crc16_matrix(2);
  localparam [MAT_W-1:0] MATRIX_3 = crc16_matrix(3);
  localparam [MAT_W-1:0] MATRIX_4 = crc16_matrix(4);

  function [15:0] crc16_apply;
    input [MAT_W-1:0] matrix;
    input [VEC_W-1:0] vector;
    integer row;
    begin
      for (row = 0; row < 16; row = row + 1) begin
        crc16_apply[row] = ^(matrix[row*VEC_W+:VEC_W] & vector);
      end
    end
  endfunction

  // Words of one segment moved to the low slots, in wire order
  function [`YSL_BEAT_W-1:0] compact;
    input [`YSL_BEAT_W-1:0] words;
    input [15:0] pick;
    integer slot;
    integer word;
    begin
      compact = {`YSL_BEAT_W{1'b0}};
      for (slot = 0; slot < WORDS; slot = slot + 1) begin
        for (word = slot; word < WORDS; word = word + 1) begin
          compact[slot*32+:32] = compact[slot*32+:32] |
              (words[word*32+:32] & {32{pick[slot*WORDS+word]}});
        end
      end
    end
  endfunction

  function [15:0] crc16_segment;
    input [15:0] start;
    input [`YSL_BEAT_W-1:0] segment;
    input [2:0] count;
    reg [VEC_W-1:0] vector;
    begin
      vector = {segment, start};
      case (count)
        3'd1: crc16_segment = crc16_apply(MATRIX_1, vector);
        3'd2: crc16_segment = crc16_apply(MATRIX_2, vector);
        3'd3: crc16_segment = crc16_apply(MATRIX_3, vector);
        3'd4: crc16_segment = crc16_apply(MATRIX_4, vector);
        default: crc16_segment = start;
      endcase
    end
  endfunction

  // CRC-16
  reg [15:0] crc_reg;

  wire [15:0] seg1_start = un_seg1_fresh ? `YSL_CRC16_INIT : crc_reg;
  wire [15:0] seg1_crc = crc16_segment(seg1_start, compact(un_words, un_seg1_pick), un_seg1_count);
  wire [15:0] seg2_crc = crc16_segment(
      `YSL_CRC16_INIT, compact(un_words, un_seg2_pick), un_seg2_count
  );
  wire crc_load = un_valid && (un_has_frame ? (un_seg2_count != 3'd0) : (un_seg1_count != 3'd0));

  always @(posedge clk) begin
    if (reset_copy) begin
      crc_reg <= `YSL_CRC16_INIT;
    end else if (crc_load) begin
      crc_reg <= un_has_frame ? seg2_crc : seg1_crc;
    end
  end

  // CRC-8
  // The one CRC-8 checker. DEMUX has split the beat so that at most one
  // control word reaches it per cycle.
  wire [31:0] ctrl_word = un_words[un_ctrl_pos*32+:32];
  wire [ 7:0] end_pseq = un_words[un_end_pos*32+8+:8];
  wire        ctrl_crc_ok = (ysl_crc8_scw(ctrl_word) == ctrl_word[31:24]);

  // Sequence numbers in wire order, so JUDGE forms its differences from flops
  wire        ctrl_is_first = un_has_ctrl && (un_ctrl_first || !un_has_frame);

  // OUTPUT REGISTER
  wire        bc_clk;
  reg  [63:0] bc_reg;

  ysl_clock_gate #(
      .FLOPS(64)
  ) u_bc_gate (
      .clk    (clk),
      .en     (un_valid && un_has_frame && un_frame_bc),
      .test_en(cg_test_en),
      .gclk   (bc_clk)
  );

  always @(posedge bc_clk) begin
    bc_reg <= un_bc_msg;
  end

  assign an_bc_msg = bc_reg;

  always @(posedge clk) begin
    if (reset_copy) begin
      an_valid        <= 1'b0;
      an_err          <= 3'b000;
      an_has_frame    <= 1'b0;
      an_has_ctrl     <= 1'b0;
      an_ctrl_first   <= 1'b0;
      an_frame_bc     <= 1'b0;
      an_frame_crc_ok <= 1'b0;
      an_frame_pseq   <= 8'd0;
      an_ctrl_crc_ok  <= 1'b0;
      an_ctrl_fields  <= 16'd0;
      an_first_seq    <= 7'd0;
      an_second_seq   <= 7'd0;
    end else begin
      an_valid     <= un_valid;
      an_err       <= un_valid ? un_err : 3'b000;
      an_has_frame <= un_valid && un_has_frame;
      an_has_ctrl  <= un_valid && un_has_ctrl;
      if (un_valid && un_has_frame) begin
        an_frame_bc     <= un_frame_bc;
        an_frame_crc_ok <= (seg1_crc == 16'h0000);
        an_frame_pseq   <= end_pseq;
      end
      if (un_valid && un_has_ctrl) begin
        an_ctrl_crc_ok <= ctrl_crc_ok;
        an_ctrl_fields <= {ctrl_word[23:16], ctrl_word[15:8]};
      end
      an_ctrl_first <= un_valid && un_has_ctrl && (un_ctrl_first || !un_has_frame);
      an_first_seq  <= ctrl_is_first ? ctrl_word[22:16] : end_pseq[6:0];
      an_second_seq <= ctrl_is_first ? end_pseq[6:0] : ctrl_word[22:16];
    end
  end

endmodule
