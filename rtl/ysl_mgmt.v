// APB registers, counters, interrupt, escalation and lane power policy.
`include "ysl_defs.vh"
module ysl_mgmt (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          cg_test_en,

    // APB4 slave
    input  wire [`YSL_APB_ADDR_W-1:0]    s_apb_paddr,
    input  wire                          s_apb_psel,
    input  wire                          s_apb_penable,
    input  wire                          s_apb_pwrite,
    input  wire [31:0]                   s_apb_pwdata,
    input  wire [3:0]                    s_apb_pstrb,
    input  wire [2:0]                    s_apb_pprot,
    output wire [31:0]                   s_apb_prdata,
    output wire                          s_apb_pready,
    output wire                          s_apb_pslverr,
    output wire                          irq,

    // link control
    output wire                          link_reset,
    output wire                          link_fresh,
    input  wire                          link_up,
    input  wire                          retry_hold,
    output wire [2:0]                    lanes_want,

    // config
    output wire [`YSL_NUM_CH*4-1:0]      cfg_prio,
    output wire [`YSL_NUM_CH*7-1:0]      cfg_resv,
    output wire [`YSL_NUM_CH*64-1:0]     cfg_sched,
    output wire [15:0]                   cfg_credit_limit,
    output wire [15:0]                   cfg_slot_len,
    output wire [15:0]                   cfg_tx_wait,
    output wire [15:0]                   cfg_idle_interval,
    output wire [15:0]                   cfg_full_timeout,
    output wire [15:0]                   cfg_ack_timeout,
    output wire [15:0]                   cfg_nack_timeout,
    output wire [7:0]                    cfg_ack_delay,
    output wire [`YSL_LANE_MASK_W-1:0]   cfg_lane_en,
    output wire [7:0]                    cfg_err_threshold,
    output wire [15:0]                   cfg_wake_timeout,

    // status and events
    input  wire [`YSL_NUM_LANES*`YSL_LS_W-1:0] ln_state,
    input  wire [`YSL_NUM_LANES*`YSL_EVT_LANE_W-1:0] ln_evt,
    input  wire [`YSL_LANE_MASK_W-1:0]   tx_mask,
    input  wire [`YSL_LANE_MASK_W-1:0]   rx_mask,
    input  wire [10:0]                   tx_occupancy,
    input  wire [`YSL_SEQ_W-1:0]         outstanding,
    input  wire [5:0]                    slot_now,
    input  wire [`YSL_EVT_VCBUF_W-1:0]   vcbuf_evt,
    input  wire [`YSL_EVT_TXFRM_W-1:0]   txfrm_evt,
    input  wire [`YSL_EVT_RETRY_W-1:0]   retry_evt,
    input  wire [`YSL_EVT_RXCHK_W-1:0]   rxchk_evt,
    input  wire [`YSL_EVT_BOND_W-1:0]    bond_evt
);

endmodule
