// Wrapper instances at the sizes the units use, for lint and elaboration.
module ysl_lib_sizes (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        test_en,
    input  wire        other_clk,
    input  wire        other_rst_n,
    input  wire [ 3:0] en,
    input  wire [ 3:0] we,
    input  wire [ 9:0] addr_a,
    input  wire [ 9:0] addr_b,
    input  wire [35:0] data_a,
    input  wire [35:0] data_b,
    output wire [35:0] tx_buffer_data,
    output wire [35:0] rx_buffer_data,
    output wire [35:0] small_2p_data,
    output wire [35:0] retry_data,
    output wire [35:0] small_1p_data,
    output wire        fifo_ready,
    output wire [ 4:0] fifo_wr_level,
    output wire        fifo_valid,
    output wire [35:0] fifo_data,
    output wire [ 4:0] fifo_rd_level,
    output wire [ 3:0] sync_q,
    output wire [ 2:0] reset_copy_q,
    output wire        gated_clk,
    output wire [15:0] crc16,
    output wire [ 7:0] crc8
);

  `include "ysl_crc.vh"

  // MACRO-SIZED
  ysl_ram_2p #(
      .DEPTH(256),
      .WIDTH(36)
  ) u_tx_buffer_bank (
      .clk     (clk),
      .test_en (test_en),
      .wr_en   (en[0]),
      .wr_addr (addr_a[7:0]),
      .wr_data (data_a),
      .rd_en   (en[1]),
      .rd_we   (we[1]),
      .rd_addr (addr_b[7:0]),
      .rd_wdata(data_b),
      .rd_data (tx_buffer_data)
  );

  ysl_ram_2p #(
      .DEPTH(1024),
      .WIDTH(36)
  ) u_rx_buffer_bank (
      .clk     (clk),
      .test_en (test_en),
      .wr_en   (en[0]),
      .wr_addr (addr_a),
      .wr_data (data_a),
      .rd_en   (en[1]),
      .rd_we   (we[1]),
      .rd_addr (addr_b),
      .rd_wdata(data_b),
      .rd_data (rx_buffer_data)
  );

  ysl_ram_1p #(
      .DEPTH(256),
      .WIDTH(36)
  ) u_retry_bank (
      .clk    (clk),
      .test_en(test_en),
      .en     (en[2]),
      .we     (we[2]),
      .addr   (addr_a[7:0]),
      .wdata  (data_a),
      .wmask  (data_b),
      .rdata  (retry_data)
  );

  // FLOP-SIZED
  ysl_ram_2p #(
      .DEPTH(64),
      .WIDTH(36)
  ) u_small_2p (
      .clk     (clk),
      .test_en (test_en),
      .wr_en   (en[3]),
      .wr_addr (addr_a[5:0]),
      .wr_data (data_a),
      .rd_en   (en[1]),
      .rd_we   (we[3]),
      .rd_addr (addr_b[5:0]),
      .rd_wdata(data_b),
      .rd_data (small_2p_data)
  );

  ysl_ram_1p #(
      .DEPTH(16),
      .WIDTH(36)
  ) u_small_1p (
      .clk    (clk),
      .test_en(test_en),
      .en     (en[3]),
      .we     (we[0]),
      .addr   (addr_b[3:0]),
      .wdata  (data_b),
      .wmask  (data_a),
      .rdata  (small_1p_data)
  );

  // CROSSINGS
  ysl_async_fifo #(
      .WIDTH (36),
      .ADDR_W(4)
  ) u_fifo (
      .test_en (test_en),
      .wr_clk  (clk),
      .wr_rst_n(rst_n),
      .wr_en   (we[0]),
      .wr_data (data_a),
      .wr_ready(fifo_ready),
      .wr_level(fifo_wr_level),
      .rd_clk  (other_clk),
      .rd_rst_n(other_rst_n),
      .rd_en   (we[1]),
      .rd_valid(fifo_valid),
      .rd_data (fifo_data),
      .rd_level(fifo_rd_level)
  );

  ysl_sync #(
      .WIDTH      (4),
      .RESET_VALUE(4'b0101)
  ) u_sync (
      .clk  (other_clk),
      .rst_n(other_rst_n),
      .d    (en),
      .q    (sync_q)
  );

  ysl_reset_copy #(
      .COPIES(3)
  ) u_reset_copy (
      .clk(clk),
      .d  (rst_n),
      .q  (reset_copy_q)
  );

  ysl_clock_gate u_gate (
      .clk    (clk),
      .en     (en[0]),
      .test_en(test_en),
      .gclk   (gated_clk)
  );

  // CRC
  assign crc16 = ysl_crc16_word(data_a[15:0], data_b[31:0]);
  assign crc8  = ysl_crc8_scw(data_a[31:0]) ^ ysl_crc8_byte(data_b[7:0], data_b[15:8]);

endmodule
