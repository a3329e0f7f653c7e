// One PHY lane: alignment, fill, clock crossing, init, standby and wake.
`include "ysl_defs.vh"
module ysl_lane #(
    parameter [1:0] LANE_ID = 2'd0
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          tx_lane_clk,
    input  wire                          tx_lane_rst_n,
    input  wire                          rx_lane_clk,
    input  wire                          rx_lane_rst_n,
    input  wire                          cg_test_en,
    input  wire                          link_reset,
    input  wire                          link_fresh,

    // config and control
    input  wire [7:0]                    cfg_err_threshold,
    input  wire                          enable,
    input  wire                          standby_req,
    input  wire                          wake_req,
    output wire [`YSL_LS_W-1:0]          state,

    // core side, TX
    input  wire                          tx_valid,
    input  wire [2:0]                    tx_num,
    input  wire [`YSL_BEAT_W-1:0]        tx_data,
    input  wire [`YSL_BEAT_K_W-1:0]      tx_k,
    output wire [3:0]                    tx_level,

    // core side, RX
    output wire [2:0]                    rx_avail,
    output wire [`YSL_BEAT_W-1:0]        rx_data,
    output wire [`YSL_BEAT_K_W-1:0]      rx_k,
    output wire [`YSL_BEAT_WORDS-1:0]    rx_err,
    input  wire [2:0]                    rx_pop,

    // PHY
    output wire [`YSL_PHY_W-1:0]         phy_tx_data,
    output wire [`YSL_PHY_K_W-1:0]       phy_tx_k,
    input  wire [`YSL_PHY_W-1:0]         phy_rx_data,
    input  wire [`YSL_PHY_K_W-1:0]       phy_rx_k,
    input  wire [`YSL_PHY_K_W-1:0]       phy_rx_err,
    output wire                          phy_powerdown,
    input  wire                          phy_ready,
    input  wire                          phy_sigdet,

    output wire [`YSL_EVT_LANE_W-1:0]    evt
);

endmodule
