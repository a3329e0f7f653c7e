// Single-port RAM with a per-bit write mask.
module ysl_ram_1p #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 36,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              test_en,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire [ WIDTH-1:0] wmask,    // set bits are written
    output wire [ WIDTH-1:0] rdata
);

  localparam FLOP_LIMIT = 4096;  // bits

  genvar row;

  generate
    if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flop

      // FLOP ROWS
      wire [WIDTH-1:0] row_data[0:DEPTH-1];

      for (row = 0; row < DEPTH; row = row + 1) begin : g_row
        localparam [ADDR_W-1:0] ROW_ADDR = row;

        wire             row_clk;
        reg  [WIDTH-1:0] data_reg;

        ysl_clock_gate #(
            .FLOPS(WIDTH)
        ) u_gate (
            .clk    (clk),
            .en     (en && we && (addr == ROW_ADDR)),
            .test_en(test_en),
            .gclk   (row_clk)
        );

        always @(posedge row_clk) begin
          data_reg <= (data_reg & ~wmask) | (wdata & wmask);
        end

        assign row_data[row] = data_reg;
      end

      // READ REGISTER
      wire             read_clk;
      reg  [WIDTH-1:0] rdata_reg;

      ysl_clock_gate #(
          .FLOPS(WIDTH)
      ) u_read_gate (
          .clk    (clk),
          .en     (en & ~we),
          .test_en(test_en),
          .gclk   (read_clk)
      );

      always @(posedge read_clk) begin
        rdata_reg <= row_data[addr];
      end

      assign rdata = rdata_reg;

    end else begin : g_array
`ifdef YSL_SYNTH_MACROS

      // MACRO GEOMETRY
      localparam MACRO_DEPTH = (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 : 1024;
      localparam MACRO_AW = (MACRO_DEPTH == 256) ? 8 : (MACRO_DEPTH == 512) ? 9 : 10;
      localparam FULL_SLICES = WIDTH / 32;
      localparam REST = WIDTH % 32;
      localparam REST_W = (REST == 0) ? 0 : (REST <= 8) ? 8 : (REST <= 16) ? 16 : 32;
      localparam SLICES = FULL_SLICES + ((REST != 0) ? 1 : 0);
      localparam PAD_W = FULL_SLICES * 32 + REST_W;

      genvar slice;

      wire [MACRO_AW-1:0] macro_addr;
      wire [   PAD_W-1:0] macro_wdata;
      wire [   PAD_W-1:0] macro_mask;
      wire [   PAD_W-1:0] macro_rdata;
      wire                unused_test_en = test_en;

      // A missing module stops elaboration of a size no macro covers.
      if (DEPTH > 1024) begin : g_unsupported
        ysl_ram_1p_depth_not_supported u_unsupported ();
      end

      // PADDING
      if (MACRO_AW > ADDR_W) begin : g_addr_pad
        assign macro_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, addr};
      end else begin : g_addr
        assign macro_addr = addr;
      end

      if (PAD_W > WIDTH) begin : g_data_pad
        wire [PAD_W-WIDTH-1:0] unused_rdata = macro_rdata[PAD_W-1:WIDTH];

        assign macro_wdata = {{(PAD_W - WIDTH) {1'b0}}, wdata};
        assign macro_mask  = {{(PAD_W - WIDTH) {1'b0}}, wmask};
      end else begin : g_data
        assign macro_wdata = wdata;
        assign macro_mask  = wmask;
      end

      assign rdata = macro_rdata[WIDTH-1:0];

      // MACROS
      // A_DLY must be tied high, and the BIST inputs are held inactive.
      `define YSL_RAM_1P_PINS \
          .A_CLK      (clk), \
          .A_MEN      (en), \
          .A_WEN      (we), \
          .A_REN      (~we), \
          .A_ADDR     (macro_addr), \
          .A_DIN      (macro_wdata[LSB+:SLICE_W]), \
          .A_DLY      (1'b1), \
          .A_DOUT     (macro_rdata[LSB+:SLICE_W]), \
          .A_BM       (macro_mask[LSB+:SLICE_W]), \
          .A_BIST_CLK (1'b0), \
          .A_BIST_EN  (1'b0), \
          .A_BIST_MEN (1'b0), \
          .A_BIST_WEN (1'b0), \
          .A_BIST_REN (1'b0), \
          .A_BIST_ADDR({MACRO_AW{1'b0}}), \
          .A_BIST_DIN ({SLICE_W{1'b0}}), \
          .A_BIST_BM  ({SLICE_W{1'b0}})

      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
        localparam LSB = slice * 32;
        localparam SLICE_W = (slice < FULL_SLICES) ? 32 : REST_W;

        if (MACRO_DEPTH == 256 && SLICE_W == 8) begin : g_256x8
          RM_IHPSG13_1P_256x8_c3_bm_bist u_macro (`YSL_RAM_1P_PINS);
        end else if (MACRO_DEPTH == 256 && SLICE_W == 16) begin : g_256x16
          RM_IHPSG13_1P_256x16_c2_bm_bist u_macro (`YSL_RAM_1P_PINS);
        end else if (MACRO_DEPTH == 256) begin : g_256x32
          RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (`YSL_RAM_1P_PINS);
        end else if (MACRO_DEPTH == 512 && SLICE_W == 8) begin : g_512x8
          RM_IHPSG13_1P_512x8_c3_bm_bist u_macro (`YSL_RAM_1P_PINS);
        end else if (MACRO_DEPTH == 512 && SLICE_W == 16) begin : g_512x16
          RM_IHPSG13_1P_512x16_c2_bm_bist u_macro (`YSL_RAM_1P_PINS);
        end else if (MACRO_DEPTH == 512) begin : g_512x32
          RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (`YSL_RAM_1P_PINS);
        end else if (SLICE_W == 8) begin : g_1024x8
          RM_IHPSG13_1P_1024x8_c2_bm_bist u_macro (`YSL_RAM_1P_PINS);
        end else if (SLICE_W == 16) begin : g_1024x16
          RM_IHPSG13_1P_1024x16_c2_bm_bist u_macro (`YSL_RAM_1P_PINS);
        end else begin : g_1024x32
          RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (`YSL_RAM_1P_PINS);
        end
      end
      `undef YSL_RAM_1P_PINS

`else

      // MACRO MODEL
      reg  [WIDTH-1:0] mem                      [0:DEPTH-1];
      reg  [WIDTH-1:0] rdata_reg;
      wire             unused_test_en = test_en;

      always @(posedge clk) begin
        if (en && we) begin
          mem[addr] <= (mem[addr] & ~wmask) | (wdata & wmask);
        end
        if (en && !we) begin
          rdata_reg <= mem[addr];
        end
      end

      assign rdata = rdata_reg;
`endif
    end
  endgenerate

endmodule
