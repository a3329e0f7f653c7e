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
    input wire [            1:0] un_ctrl_first,  // copies for item 1 and item 2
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

    // items to JUDGE in wire order, each with a one-hot kind
    output reg         an_valid,
    output reg  [ 2:0] an_err,
    output reg  [13:0] an_item1_kind,
    output reg         an_item1_pol,
    output reg  [ 6:0] an_item1_seq,
    output reg  [ 3:0] an_item1_arg,
    output reg  [13:0] an_item2_kind,
    output reg         an_item2_pol,
    output reg  [ 6:0] an_item2_seq,
    output reg  [ 3:0] an_item2_arg,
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

  // ITEM KINDS
  // JUDGE takes the two items of a sub-beat in wire order, each as a one-hot
  // kind, so no ordering or CRC flag selects JUDGE's whole chain.
  localparam ITEM_W = 14;
  localparam ITEM_FRAME = 0;  // data frame with good CRC-16
  localparam ITEM_BC = 1;
  localparam ITEM_FCT = 2;
  localparam ITEM_FULL = 3;
  localparam ITEM_SIF = 4;
  localparam ITEM_RETRY = 5;
  localparam ITEM_ACK = 6;
  localparam ITEM_NACK = 7;
  localparam ITEM_LREQ = 8;
  localparam ITEM_LACK = 9;
  localparam ITEM_LFAIL = 10;
  localparam ITEM_BAD_FRAME = 11;  // data frame with bad CRC-16
  localparam ITEM_BAD_SEQ = 12;  // broadcast frame or FCT with a bad CRC
  localparam ITEM_BAD_CTRL = 13;  // other control with a bad CRC-8

  wire              frame_crc_ok = (seg1_crc == 16'h0000);
  reg  [ITEM_W-1:0] frame_kind;
  reg  [ITEM_W-1:0] ctrl_kind;

  always @* begin
    frame_kind = {ITEM_W{1'b0}};
    if (un_valid && un_has_frame) begin
      if (un_frame_bc) begin
        frame_kind[frame_crc_ok?ITEM_BC : ITEM_BAD_SEQ] = 1'b1;
      end else begin
        frame_kind[frame_crc_ok?ITEM_FRAME : ITEM_BAD_FRAME] = 1'b1;
      end
    end
    ctrl_kind = {ITEM_W{1'b0}};
    if (un_valid && un_has_ctrl) begin
      if (!ctrl_crc_ok) begin
        ctrl_kind[(ctrl_word[15:12]==`YSL_SCW_FCT)?ITEM_BAD_SEQ : ITEM_BAD_CTRL] = 1'b1;
      end else begin
        case (ctrl_word[15:12])
          `YSL_SCW_FCT: ctrl_kind[ITEM_FCT] = 1'b1;
          `YSL_SCW_FULL: ctrl_kind[ITEM_FULL] = 1'b1;
          `YSL_SCW_SIF: ctrl_kind[ITEM_SIF] = 1'b1;
          `YSL_SCW_RETRY: ctrl_kind[ITEM_RETRY] = 1'b1;
          `YSL_SCW_ACK: ctrl_kind[ITEM_ACK] = 1'b1;
          `YSL_SCW_NACK: ctrl_kind[ITEM_NACK] = 1'b1;
          `YSL_SCW_LREQ: ctrl_kind[ITEM_LREQ] = 1'b1;
          `YSL_SCW_LACK: ctrl_kind[ITEM_LACK] = 1'b1;
          `YSL_SCW_LFAIL: ctrl_kind[ITEM_LFAIL] = 1'b1;
          default: ;
        endcase
      end
    end
  end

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
      an_valid      <= 1'b0;
      an_err        <= 3'b000;
      an_item1_kind <= {ITEM_W{1'b0}};
      an_item1_pol  <= 1'b0;
      an_item1_seq  <= 7'd0;
      an_item1_arg  <= 4'd0;
      an_item2_kind <= {ITEM_W{1'b0}};
      an_item2_pol  <= 1'b0;
      an_item2_seq  <= 7'd0;
      an_item2_arg  <= 4'd0;
    end else begin
      an_valid <= un_valid;
      an_err   <= un_valid ? un_err : 3'b000;
      if (un_ctrl_first[0]) begin
        an_item1_kind <= ctrl_kind;
        an_item1_pol  <= ctrl_word[23];
        an_item1_seq  <= ctrl_word[22:16];
        an_item1_arg  <= ctrl_word[11:8];
      end else begin
        an_item1_kind <= frame_kind;
        an_item1_pol  <= end_pseq[7];
        an_item1_seq  <= end_pseq[6:0];
        an_item1_arg  <= 4'd0;
      end
      if (un_ctrl_first[1]) begin
        an_item2_kind <= frame_kind;
        an_item2_pol  <= end_pseq[7];
        an_item2_seq  <= end_pseq[6:0];
        an_item2_arg  <= 4'd0;
      end else begin
        an_item2_kind <= ctrl_kind;
        an_item2_pol  <= ctrl_word[23];
        an_item2_seq  <= ctrl_word[22:16];
        an_item2_arg  <= ctrl_word[11:8];
      end
    end
  end

endmodule
