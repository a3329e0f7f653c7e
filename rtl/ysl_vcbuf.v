// Channel buffers, AXI packing, credit counters and token requests.
`include "ysl_defs.vh"
module ysl_vcbuf (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,
    input wire link_up,

    // AXI4-Stream in, one port per channel
    input  wire [`YSL_NUM_CH*64-1:0] s_axis_tdata,
    input  wire [ `YSL_NUM_CH*8-1:0] s_axis_tkeep,
    input  wire [   `YSL_NUM_CH-1:0] s_axis_tlast,
    input  wire [   `YSL_NUM_CH-1:0] s_axis_tuser,
    input  wire [   `YSL_NUM_CH-1:0] s_axis_tvalid,
    output wire [   `YSL_NUM_CH-1:0] s_axis_tready,

    // AXI4-Stream out
    output wire [`YSL_NUM_CH*64-1:0] m_axis_tdata,
    output wire [ `YSL_NUM_CH*8-1:0] m_axis_tkeep,
    output wire [   `YSL_NUM_CH-1:0] m_axis_tlast,
    output wire [   `YSL_NUM_CH-1:0] m_axis_tuser,
    output wire [   `YSL_NUM_CH-1:0] m_axis_tvalid,
    input  wire [   `YSL_NUM_CH-1:0] m_axis_tready,

    // broadcast ports
    input  wire [63:0] s_bc_tdata,
    input  wire        s_bc_tvalid,
    output wire        s_bc_tready,
    output wire [63:0] m_bc_tdata,
    output wire        m_bc_tvalid,
    input  wire        m_bc_tready,

    // config
    input wire [15:0] cfg_tx_wait,

    // TX frame source
    output wire [               `YSL_NUM_CH-1:0] tx_ready,
    output wire [             `YSL_NUM_CH*7-1:0] tx_len,
    input  wire                                  frm_start,
    input  wire [                           2:0] frm_start_chan,
    input  wire [                           6:0] frm_start_len,
    input  wire                                  frm_rd_en,
    input  wire [                           2:0] frm_rd_chan,
    input  wire [                           2:0] frm_rd_num,
    output wire                                  frm_rd_valid,
    output wire [               `YSL_BEAT_W-1:0] frm_rd_data,
    output wire [`YSL_BEAT_WORDS*`YSL_TAG_W-1:0] frm_rd_tag,

    // TX broadcast source
    output wire        bc_tx_valid,
    output wire [63:0] bc_tx_data,
    input  wire        bc_tx_pop,

    // token requests and grants
    output wire [`YSL_NUM_CH:0] fct_req,
    input  wire                 fct_sent,
    input  wire [          3:0] fct_sent_chan,
    input  wire                 fct_rx_valid,
    input  wire [          3:0] fct_rx_chan,

    // RX writes of accepted frames
    input wire [           `YSL_BEAT_WORDS-1:0] rxw_valid,
    input wire [         `YSL_BEAT_WORDS*3-1:0] rxw_chan,
    input wire [               `YSL_BEAT_W-1:0] rxw_data,
    input wire [`YSL_BEAT_WORDS*`YSL_TAG_W-1:0] rxw_tag,
    input wire                                  rxb_valid,
    input wire [                          63:0] rxb_data,

    // status
    output wire [                10:0] tx_occupancy,
    output wire [`YSL_EVT_VCBUF_W-1:0] evt
);

  // TRANSMIT
  wire bad_tkeep;
  wire tx_discard;

  ysl_vcbuf_tx u_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .cg_test_en    (cg_test_en),
      .link_reset    (link_reset),
      .link_up       (link_up),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .cfg_tx_wait   (cfg_tx_wait),
      .tx_ready      (tx_ready),
      .tx_len        (tx_len),
      .frm_start     (frm_start),
      .frm_start_chan(frm_start_chan),
      .frm_start_len (frm_start_len),
      .frm_rd_en     (frm_rd_en),
      .frm_rd_chan   (frm_rd_chan),
      .frm_rd_num    (frm_rd_num),
      .frm_rd_valid  (frm_rd_valid),
      .frm_rd_data   (frm_rd_data),
      .frm_rd_tag    (frm_rd_tag),
      .fct_rx_valid  (fct_rx_valid),
      .fct_rx_chan   (fct_rx_chan),
      .tx_occupancy  (tx_occupancy),
      .bad_tkeep     (bad_tkeep),
      .tx_discard    (tx_discard)
  );

  // RECEIVE
  wire rx_overrun;

  ysl_vcbuf_rx u_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .cg_test_en   (cg_test_en),
      .link_reset   (link_reset),
      .link_up      (link_up),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .fct_req      (fct_req[`YSL_NUM_CH-1:0]),
      .fct_sent     (fct_sent),
      .fct_sent_chan(fct_sent_chan),
      .rxw_valid    (rxw_valid),
      .rxw_chan     (rxw_chan),
      .rxw_data     (rxw_data),
      .rxw_tag      (rxw_tag),
      .rx_overrun   (rx_overrun)
  );

  // BROADCAST
  wire bc_overrun;

  ysl_vcbuf_bc u_bc (
      .clk         (clk),
      .rst_n       (rst_n),
      .cg_test_en  (cg_test_en),
      .link_reset  (link_reset),
      .link_up     (link_up),
      .s_bc_tdata  (s_bc_tdata),
      .s_bc_tvalid (s_bc_tvalid),
      .s_bc_tready (s_bc_tready),
      .m_bc_tdata  (m_bc_tdata),
      .m_bc_tvalid (m_bc_tvalid),
      .m_bc_tready (m_bc_tready),
      .bc_tx_valid (bc_tx_valid),
      .bc_tx_data  (bc_tx_data),
      .bc_tx_pop   (bc_tx_pop),
      .fct_req     (fct_req[`YSL_NUM_CH]),
      .fct_sent    (fct_sent && (fct_sent_chan == `YSL_BC_CH)),
      .fct_rx_valid(fct_rx_valid && (fct_rx_chan == `YSL_BC_CH)),
      .rxb_valid   (rxb_valid),
      .rxb_data    (rxb_data),
      .rx_overrun  (bc_overrun)
  );

  // EVENTS
  reg  [`YSL_EVT_VCBUF_W-1:0] evt_reg;
  wire                        evt_rst_n;

  ysl_reset_copy #(
      .COPIES(1)
  ) u_rst_copy (
      .clk(clk),
      .d  (rst_n),
      .q  (evt_rst_n)
  );

  always @(posedge clk) begin
    if (!evt_rst_n) begin
      evt_reg <= {`YSL_EVT_VCBUF_W{1'b0}};
    end else begin
      evt_reg[`YSL_EV_BAD_TKEEP]  <= bad_tkeep;
      evt_reg[`YSL_EV_RX_OVERRUN] <= rx_overrun;
      evt_reg[`YSL_EV_BC_OVERRUN] <= bc_overrun;
      evt_reg[`YSL_EV_TX_DISCARD] <= tx_discard;
    end
  end

  assign evt = evt_reg;

endmodule
