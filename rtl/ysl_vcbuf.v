// Channel buffers, AXI packing, credit counters and token requests.
`include "ysl_defs.vh"
module ysl_vcbuf (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          cg_test_en,
    input  wire                          link_reset,
    input  wire                          link_up,

    // AXI4-Stream in, one port per channel
    input  wire [`YSL_NUM_CH*64-1:0]     s_axis_tdata,
    input  wire [`YSL_NUM_CH*8-1:0]      s_axis_tkeep,
    input  wire [`YSL_NUM_CH-1:0]        s_axis_tlast,
    input  wire [`YSL_NUM_CH-1:0]        s_axis_tuser,
    input  wire [`YSL_NUM_CH-1:0]        s_axis_tvalid,
    output wire [`YSL_NUM_CH-1:0]        s_axis_tready,

    // AXI4-Stream out
    output wire [`YSL_NUM_CH*64-1:0]     m_axis_tdata,
    output wire [`YSL_NUM_CH*8-1:0]      m_axis_tkeep,
    output wire [`YSL_NUM_CH-1:0]        m_axis_tlast,
    output wire [`YSL_NUM_CH-1:0]        m_axis_tuser,
    output wire [`YSL_NUM_CH-1:0]        m_axis_tvalid,
    input  wire [`YSL_NUM_CH-1:0]        m_axis_tready,

    // broadcast ports
    input  wire [63:0]                   s_bc_tdata,
    input  wire                          s_bc_tvalid,
    output wire                          s_bc_tready,
    output wire [63:0]                   m_bc_tdata,
    output wire                          m_bc_tvalid,
    input  wire                          m_bc_tready,

    // config
    input  wire [15:0]                   cfg_tx_wait,

    // TX frame source
    output wire [`YSL_NUM_CH-1:0]        tx_ready,
    output wire [`YSL_NUM_CH*7-1:0]      tx_len,
    input  wire                          frm_start,
    input  wire [2:0]                    frm_start_chan,
    input  wire [6:0]                    frm_start_len,
    input  wire                          frm_rd_en,
    input  wire [2:0]                    frm_rd_chan,
    input  wire [2:0]                    frm_rd_num,
    output wire                          frm_rd_valid,
    output wire [`YSL_BEAT_W-1:0]        frm_rd_data,
    output wire [`YSL_BEAT_WORDS*`YSL_TAG_W-1:0] frm_rd_tag,

    // TX broadcast source
    output wire                          bc_tx_valid,
    output wire [63:0]                   bc_tx_data,
    input  wire                          bc_tx_ready,

    // token requests and grants
    output wire [`YSL_NUM_CH:0]          fct_req,
    input  wire                          fct_sent,
    input  wire [3:0]                    fct_sent_chan,
    input  wire                          fct_rx_valid,
    input  wire [3:0]                    fct_rx_chan,

    // RX writes of accepted frames
    input  wire [`YSL_BEAT_WORDS-1:0]    rxw_valid,
    input  wire [`YSL_BEAT_WORDS*3-1:0]  rxw_chan,
    input  wire [`YSL_BEAT_W-1:0]        rxw_data,
    input  wire [`YSL_BEAT_WORDS*`YSL_TAG_W-1:0] rxw_tag,
    input  wire                          rxb_valid,
    input  wire [63:0]                   rxb_data,

    // status
    output wire [10:0]                   tx_occupancy,
    output wire [`YSL_EVT_VCBUF_W-1:0]   evt
);

endmodule
