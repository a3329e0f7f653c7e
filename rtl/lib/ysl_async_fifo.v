// Dual-clock first-word-fall-through FIFO with Gray-coded pointers.
module ysl_async_fifo #(
    parameter WIDTH  = 36,
    parameter ADDR_W = 4
) (
    input wire test_en,

    // write side
    input  wire             wr_clk,
    input  wire             wr_rst_n,
    input  wire             wr_en,
    input  wire [WIDTH-1:0] wr_data,
    output wire             wr_ready,
    output wire [ ADDR_W:0] wr_level,

    // read side
    input  wire             rd_clk,
    input  wire             rd_rst_n,
    input  wire             rd_en,
    output wire             rd_valid,
    output wire [WIDTH-1:0] rd_data,
    output wire [ ADDR_W:0] rd_level
);

  localparam DEPTH = 1 << ADDR_W;
  localparam [ADDR_W:0] DEPTH_COUNT = DEPTH;

  // FLUSH HANDSHAKE
  // Each side holds a link register {request, acknowledge}. A reset sets the
  // request, which stays up until the other side is seen acknowledging, so a
  // one-cycle reset is never missed. The acknowledge follows the other
  // side's request. A side flushes while any of the four flags is up, in its
  // own register or as seen through the synchronizer, so both sides pass
  // through a flush and the last flag to fall ends it. Every flag crosses
  // alone, so there is no multi-bit code to read torn.
  localparam REQUEST = 1;
  localparam ACKNOWLEDGE = 0;

  function automatic [ADDR_W:0] gray_to_binary;
    input [ADDR_W:0] gray;
    integer index;
    begin
      gray_to_binary[ADDR_W] = gray[ADDR_W];
      for (index = ADDR_W - 1; index >= 0; index = index - 1) begin
        gray_to_binary[index] = gray_to_binary[index+1] ^ gray[index];
      end
    end
  endfunction

  // WRITE SIDE
  reg  [     1:0] wr_link_reg;
  reg  [ADDR_W:0] wr_bin_reg;
  reg  [ADDR_W:0] wr_gray_reg;
  wire [     1:0] wr_link_next;
  wire [ADDR_W:0] wr_bin_next;
  wire [     1:0] wr_peer_link;
  wire [ADDR_W:0] wr_peer_gray;
  wire [ADDR_W:0] wr_used;
  wire            wr_flush;
  wire            wr_open;
  wire            wr_push;

  // READ SIDE
  reg  [     1:0] rd_link_reg;
  reg  [ADDR_W:0] rd_bin_reg;
  reg  [ADDR_W:0] rd_gray_reg;
  wire [     1:0] rd_link_next;
  wire [ADDR_W:0] rd_bin_next;
  wire [     1:0] rd_peer_link;
  wire [ADDR_W:0] rd_peer_gray;
  wire [ADDR_W:0] rd_used;
  wire            rd_flush;
  wire            rd_open;
  wire            rd_pop;

  // CROSSINGS
  // Pointers take one stage more than the flags. A side zeroes its pointer
  // in the same cycle as it raises a flag, so the other side closes no
  // later than the first bit of the jump to zero arrives.
  ysl_sync #(
      .WIDTH (2),
      .STAGES(2)
  ) u_wr_link_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rd_link_reg),
      .q    (wr_peer_link)
  );

  ysl_sync #(
      .WIDTH (ADDR_W + 1),
      .STAGES(3)
  ) u_wr_ptr_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rd_gray_reg),
      .q    (wr_peer_gray)
  );

  ysl_sync #(
      .WIDTH (2),
      .STAGES(2)
  ) u_rd_link_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_link_reg),
      .q    (rd_peer_link)
  );

  ysl_sync #(
      .WIDTH (ADDR_W + 1),
      .STAGES(3)
  ) u_rd_ptr_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_gray_reg),
      .q    (rd_peer_gray)
  );

  // WRITE CONTROL
  assign wr_flush = !wr_rst_n || (wr_link_reg != 2'b00) || (wr_peer_link != 2'b00);
  assign wr_open = !wr_flush;
  assign wr_used = wr_bin_reg - gray_to_binary(wr_peer_gray);
  assign wr_ready = wr_open && !wr_used[ADDR_W];
  assign wr_level = wr_open ? wr_used : DEPTH_COUNT;
  assign wr_push = wr_en && wr_ready;

  assign wr_link_next[REQUEST] = wr_link_reg[REQUEST] && !wr_peer_link[ACKNOWLEDGE];
  assign wr_link_next[ACKNOWLEDGE] = wr_peer_link[REQUEST];
  assign wr_bin_next = wr_flush ? {(ADDR_W + 1) {1'b0}} : wr_bin_reg + {{ADDR_W{1'b0}}, wr_push};

  always @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_link_reg <= 2'b10;
      wr_bin_reg  <= {(ADDR_W + 1) {1'b0}};
      wr_gray_reg <= {(ADDR_W + 1) {1'b0}};
    end else begin
      wr_link_reg <= wr_link_next;
      wr_bin_reg  <= wr_bin_next;
      wr_gray_reg <= wr_bin_next ^ (wr_bin_next >> 1);
    end
  end

  // STORAGE
  wire [WIDTH-1:0] row_data[0:DEPTH-1];

  genvar row;
  generate
    for (row = 0; row < DEPTH; row = row + 1) begin : g_row
      localparam [ADDR_W-1:0] ROW_ADDR = row;

      wire             row_clk;
      reg  [WIDTH-1:0] data_reg;

      ysl_clock_gate #(
          .FLOPS(WIDTH)
      ) u_gate (
          .clk    (wr_clk),
          .en     (wr_push && (wr_bin_reg[ADDR_W-1:0] == ROW_ADDR)),
          .test_en(test_en),
          .gclk   (row_clk)
      );

      always @(posedge row_clk) begin
        data_reg <= wr_data;
      end

      assign row_data[row] = data_reg;
    end
  endgenerate

  // READ CONTROL
  assign rd_flush = !rd_rst_n || (rd_link_reg != 2'b00) || (rd_peer_link != 2'b00);
  assign rd_open = !rd_flush;
  assign rd_used = gray_to_binary(rd_peer_gray) - rd_bin_reg;
  assign rd_valid = rd_open && (rd_used != {(ADDR_W + 1) {1'b0}});
  assign rd_level = rd_open ? rd_used : {(ADDR_W + 1) {1'b0}};
  assign rd_data = row_data[rd_bin_reg[ADDR_W-1:0]];
  assign rd_pop = rd_en && rd_valid;

  assign rd_link_next[REQUEST] = rd_link_reg[REQUEST] && !rd_peer_link[ACKNOWLEDGE];
  assign rd_link_next[ACKNOWLEDGE] = rd_peer_link[REQUEST];
  assign rd_bin_next = rd_flush ? {(ADDR_W + 1) {1'b0}} : rd_bin_reg + {{ADDR_W{1'b0}}, rd_pop};

  always @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_link_reg <= 2'b10;
      rd_bin_reg  <= {(ADDR_W + 1) {1'b0}};
      rd_gray_reg <= {(ADDR_W + 1) {1'b0}};
    end else begin
      rd_link_reg <= rd_link_next;
      rd_bin_reg  <= rd_bin_next;
      rd_gray_reg <= rd_bin_next ^ (rd_bin_next >> 1);
    end
  end

endmodule
