// Two-port RAM: one write port and one read port that can also write.
module ysl_ram_2p #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 36,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input wire clk,
    input wire test_en,

    // write port
    input wire              wr_en,
    input wire [ADDR_W-1:0] wr_addr,
    input wire [ WIDTH-1:0] wr_data,

    // read port, writes rd_wdata instead when rd_we is set
    input  wire              rd_en,
    input  wire              rd_we,
    input  wire [ADDR_W-1:0] rd_addr,
    input  wire [ WIDTH-1:0] rd_wdata,
    output wire [ WIDTH-1:0] rd_data
);

  localparam FLOP_LIMIT = 4096;  // bits

  genvar row;

  generate
    if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flop

      // FLOP ROWS
      wire [WIDTH-1:0] row_data[0:DEPTH-1];

      for (row = 0; row < DEPTH; row = row + 1) begin : g_row
        localparam [ADDR_W-1:0] ROW_ADDR = row;

        wire             write_a = wr_en && (wr_addr == ROW_ADDR);
        wire             write_b = rd_en && rd_we && (rd_addr == ROW_ADDR);
        wire             row_clk;
        reg  [WIDTH-1:0] data_reg;

        ysl_clock_gate #(
            .FLOPS(WIDTH)
        ) u_gate (
            .clk    (clk),
            .en     (write_a | write_b),
            .test_en(test_en),
            .gclk   (row_clk)
        );

        // The write port wins a collision on one row.
        always @(posedge row_clk) begin
          data_reg <= write_a ? wr_data : rd_wdata;
        end

        assign row_data[row] = data_reg;
      end

      // READ REGISTER
      wire             read_clk;
      reg  [WIDTH-1:0] rd_data_reg;

      ysl_clock_gate #(
          .FLOPS(WIDTH)
      ) u_read_gate (
          .clk    (clk),
          .en     (rd_en & ~rd_we),
          .test_en(test_en),
          .gclk   (read_clk)
      );

      always @(posedge read_clk) begin
        rd_data_reg <= row_data[rd_addr];
      end

      assign rd_data = rd_data_reg;

    end else begin : g_array
`ifdef YSL_SYNTH_MACROS

      // MACRO GEOMETRY
      localparam MACRO_DEPTH = (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 : 1024;
      localparam MACRO_AW = (MACRO_DEPTH == 256) ? 8 : (MACRO_DEPTH == 512) ? 9 : 10;
      localparam FULL_SLICES = WIDTH / 32;
      localparam REST = WIDTH % 32;
      localparam REST_W = (REST == 0) ? 0 :
          (REST <= 8 && MACRO_DEPTH != 1024) ? 8 : (REST <= 16) ? 16 : 32;
      localparam SLICES = FULL_SLICES + ((REST != 0) ? 1 : 0);
      localparam PAD_W = FULL_SLICES * 32 + REST_W;

      genvar slice;

      wire [MACRO_AW-1:0] macro_wr_addr;
      wire [MACRO_AW-1:0] macro_rd_addr;
      wire [   PAD_W-1:0] macro_wr_data;
      wire [   PAD_W-1:0] macro_rd_wdata;
      wire [   PAD_W-1:0] macro_mask;
      wire [   PAD_W-1:0] macro_rd_data;
      wire                unused_test_en = test_en;

      // A missing module stops elaboration of a size no macro covers.
      if (DEPTH > 1024) begin : g_unsupported
        ysl_ram_2p_depth_not_supported u_unsupported ();
      end

      // PADDING
      if (MACRO_AW > ADDR_W) begin : g_addr_pad
        assign macro_wr_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, wr_addr};
        assign macro_rd_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, rd_addr};
      end else begin : g_addr
        assign macro_wr_addr = wr_addr;
        assign macro_rd_addr = rd_addr;
      end

      if (PAD_W > WIDTH) begin : g_data_pad
        wire [PAD_W-WIDTH-1:0] unused_rd_data = macro_rd_data[PAD_W-1:WIDTH];

        assign macro_wr_data  = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
        assign macro_rd_wdata = {{(PAD_W - WIDTH) {1'b0}}, rd_wdata};
        assign macro_mask     = {{(PAD_W - WIDTH) {1'b0}}, {WIDTH{1'b1}}};
      end else begin : g_data
        assign macro_wr_data  = wr_data;
        assign macro_rd_wdata = rd_wdata;
        assign macro_mask     = {WIDTH{1'b1}};
      end

      assign rd_data = macro_rd_data[WIDTH-1:0];

      // MACROS
      // Port A only writes and port B reads or writes. A_DLY and B_DLY must be
      // tied high, and the BIST inputs are held inactive.
      `define YSL_RAM_2P_PINS \
          .A_CLK      (clk), \
          .A_MEN      (wr_en), \
          .A_WEN      (wr_en), \
          .A_REN      (1'b0), \
          .A_ADDR     (macro_wr_addr), \
          .A_DIN      (macro_wr_data[LSB+:SLICE_W]), \
          .A_DLY      (1'b1), \
          .A_DOUT     (unused_a_dout), \
          .A_BM       (macro_mask[LSB+:SLICE_W]), \
          .A_BIST_CLK (1'b0), \
          .A_BIST_EN  (1'b0), \
          .A_BIST_MEN (1'b0), \
          .A_BIST_WEN (1'b0), \
          .A_BIST_REN (1'b0), \
          .A_BIST_ADDR({MACRO_AW{1'b0}}), \
          .A_BIST_DIN ({SLICE_W{1'b0}}), \
          .A_BIST_BM  ({SLICE_W{1'b0}}), \
          .B_CLK      (clk), \
          .B_MEN      (rd_en), \
          .B_WEN      (rd_we), \
          .B_REN      (~rd_we), \
          .B_ADDR     (macro_rd_addr), \
          .B_DIN      (macro_rd_wdata[LSB+:SLICE_W]), \
          .B_DLY      (1'b1), \
          .B_DOUT     (macro_rd_data[LSB+:SLICE_W]), \
          .B_BM       (macro_mask[LSB+:SLICE_W]), \
          .B_BIST_CLK (1'b0), \
          .B_BIST_EN  (1'b0), \
          .B_BIST_MEN (1'b0), \
          .B_BIST_WEN (1'b0), \
          .B_BIST_REN (1'b0), \
          .B_BIST_ADDR({MACRO_AW{1'b0}}), \
          .B_BIST_DIN ({SLICE_W{1'b0}}), \
          .B_BIST_BM  ({SLICE_W{1'b0}})

      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
        localparam LSB = slice * 32;
        localparam SLICE_W = (slice < FULL_SLICES) ? 32 : REST_W;

        wire [SLICE_W-1:0] unused_a_dout;

        if (MACRO_DEPTH == 256 && SLICE_W == 8) begin : g_256x8
          RM_IHPSG13_2P_256x8_c2_bm_bist u_macro (`YSL_RAM_2P_PINS);
        end else if (MACRO_DEPTH == 256 && SLICE_W == 16) begin : g_256x16
          RM_IHPSG13_2P_256x16_c2_bm_bist u_macro (`YSL_RAM_2P_PINS);
        end else if (MACRO_DEPTH == 256) begin : g_256x32
          RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (`YSL_RAM_2P_PINS);
        end else if (MACRO_DEPTH == 512 && SLICE_W == 8) begin : g_512x8
          RM_IHPSG13_2P_512x8_c2_bm_bist u_macro (`YSL_RAM_2P_PINS);
        end else if (MACRO_DEPTH == 512 && SLICE_W == 16) begin : g_512x16
          RM_IHPSG13_2P_512x16_c2_bm_bist u_macro (`YSL_RAM_2P_PINS);
        end else if (MACRO_DEPTH == 512) begin : g_512x32
          RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (`YSL_RAM_2P_PINS);
        end else if (SLICE_W == 16) begin : g_1024x16
          RM_IHPSG13_2P_1024x16_c2_bm_bist u_macro (`YSL_RAM_2P_PINS);
        end else begin : g_1024x32
          RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (`YSL_RAM_2P_PINS);
        end
      end
      `undef YSL_RAM_2P_PINS

`else

      // MACRO MODEL
      // A read of the row written in the same cycle returns the old data here.
      // The macro does not promise that, so the units never do it.
      reg  [WIDTH-1:0] mem                      [0:DEPTH-1];
      reg  [WIDTH-1:0] rd_data_reg;
      wire             unused_test_en = test_en;

      always @(posedge clk) begin
        if (rd_en && rd_we) begin
          mem[rd_addr] <= rd_wdata;
        end
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
        if (rd_en && !rd_we) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
`endif
    end
  endgenerate

endmodule
