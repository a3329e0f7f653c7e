// Broadcast FIFOs, broadcast credit and broadcast token requests.
`include "ysl_defs.vh"
module ysl_vcbuf_bc (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,
    input wire link_up,

    // chip side
    input  wire [63:0] s_bc_tdata,
    input  wire        s_bc_tvalid,
    output wire        s_bc_tready,
    output wire [63:0] m_bc_tdata,
    output wire        m_bc_tvalid,
    input  wire        m_bc_tready,

    // link side
    output wire        bc_tx_valid,
    output wire [63:0] bc_tx_data,
    input  wire        bc_tx_pop,
    output wire        fct_req,
    input  wire        fct_sent,
    input  wire        fct_rx_valid,
    input  wire        rxb_valid,
    input  wire [63:0] rxb_data,
    output wire        rx_overrun
);

  localparam [4:0] DEPTH = `YSL_BC_TX_DEPTH;
  localparam [4:0] RX_DEPTH = `YSL_BC_RX_DEPTH;
  localparam [4:0] TOKEN_MSGS = `YSL_BC_TOKEN_MSGS;

  // RESET COPIES
  // One copy per FIFO and one for the credit counts.
  localparam RST_TX_FIFO = 0;
  localparam RST_RX_FIFO = 1;
  localparam RST_CREDIT = 2;

  wire [2:0] rst_copy_n;
  wire       link_copy;

  ysl_reset_copy #(
      .COPIES(3)
  ) u_rst_copy (
      .clk(clk),
      .d  (rst_n),
      .q  (rst_copy_n)
  );

  ysl_reset_copy #(
      .COPIES(1)
  ) u_link_copy (
      .clk(clk),
      .d  (link_reset),
      .q  (link_copy)
  );

  wire credit_rst_n = rst_copy_n[RST_CREDIT];

  // TRANSMIT
  // txfrm takes the head in the cycle before bc_tx_pop reaches us, and the
  // registered valid reflects the pop from the next cycle.
  reg tx_ready_reg;
  reg [4:0] tx_credit_reg;
  reg tx_valid_reg;
  wire tx_head_valid;
  wire tx_head_valid_next;
  wire [4:0] tx_count;
  wire tx_push = s_bc_tvalid && tx_ready_reg;
  wire tx_pop = bc_tx_pop && tx_head_valid;
  wire [4:0] tx_count_next = tx_count + {4'd0, tx_push} - {4'd0, tx_pop};
  wire tx_grant = fct_rx_valid && !link_copy;
  wire [4:0] tx_credit_next = link_copy ? 5'd0 :
      tx_credit_reg + (tx_grant ? TOKEN_MSGS : 5'd0) - {4'd0, tx_pop};

  ysl_vcbuf_msgfifo #(
      .WIDTH(64)
  ) u_tx_fifo (
      .clk           (clk),
      .rst_n         (rst_copy_n[RST_TX_FIFO]),
      .port_rst_n    (rst_copy_n[RST_TX_FIFO]),
      .cg_test_en    (cg_test_en),
      .push          (tx_push),
      .push_data     (s_bc_tdata),
      .pop           (tx_pop),
      .out_valid     (tx_head_valid),
      .out_valid_next(tx_head_valid_next),
      .out_data      (bc_tx_data),
      .count         (tx_count)
  );

  always @(posedge clk) begin
    if (!credit_rst_n) begin
      tx_credit_reg <= 5'd0;
      tx_valid_reg  <= 1'b0;
    end else begin
      tx_credit_reg <= tx_credit_next;
      tx_valid_reg  <= tx_head_valid_next && (tx_credit_next != 5'd0) && link_up && !link_copy;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) tx_ready_reg <= 1'b0;
    else tx_ready_reg <= tx_count_next < DEPTH;
  end

  assign s_bc_tready = tx_ready_reg;
  assign bc_tx_valid = tx_valid_reg;

  // RECEIVE
  reg [4:0] rx_outstanding_reg;  // messages granted and not received
  reg [4:0] rx_avail_reg;  // free entries not yet granted
  reg fct_req_reg;
  wire rx_head_valid;
  wire rx_head_valid_next;
  wire [4:0] rx_count;
  wire rx_room = (rx_outstanding_reg != 5'd0) && (rx_count < RX_DEPTH);
  wire rx_push = rxb_valid && !link_copy && rx_room;
  wire rx_pop = rx_head_valid && m_bc_tready;
  wire [4:0] rx_count_next = rx_count + {4'd0, rx_push} - {4'd0, rx_pop};
  wire [4:0] rx_avail_next = link_copy ? RX_DEPTH - rx_count_next :
      rx_avail_reg + {4'd0, rx_pop} - (fct_sent ? TOKEN_MSGS : 5'd0);
  wire unused_rx_valid_next = rx_head_valid_next;

  ysl_vcbuf_msgfifo #(
      .WIDTH(64)
  ) u_rx_fifo (
      .clk           (clk),
      .rst_n         (rst_copy_n[RST_RX_FIFO]),
      .port_rst_n    (rst_n),
      .cg_test_en    (cg_test_en),
      .push          (rx_push),
      .push_data     (rxb_data),
      .pop           (rx_pop),
      .out_valid     (rx_head_valid),
      .out_valid_next(rx_head_valid_next),
      .out_data      (m_bc_tdata),
      .count         (rx_count)
  );

  always @(posedge clk) begin
    if (!credit_rst_n) begin
      rx_outstanding_reg <= 5'd0;
      rx_avail_reg       <= RX_DEPTH;
      fct_req_reg        <= 1'b0;
    end else begin
      rx_outstanding_reg <= link_copy ? 5'd0 :
          rx_outstanding_reg - {4'd0, rx_push} + (fct_sent ? TOKEN_MSGS : 5'd0);
      rx_avail_reg <= rx_avail_next;
      fct_req_reg <= link_up && !link_copy && (rx_avail_next >= TOKEN_MSGS);
    end
  end

  assign m_bc_tvalid = rx_head_valid;
  assign fct_req     = fct_req_reg;
  assign rx_overrun  = rxb_valid && !link_copy && !rx_room;

endmodule
