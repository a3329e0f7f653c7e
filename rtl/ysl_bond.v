// Lane striping, markers, deskew, lane-set handshake and failover.
`include "ysl_defs.vh"
module ysl_bond (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          cg_test_en,
    input  wire                          link_reset,

    // config and policy
    input  wire [`YSL_LANE_MASK_W-1:0]   cfg_lane_en,
    input  wire [15:0]                   cfg_wake_timeout,
    input  wire [2:0]                    lanes_want,

    // beats from txfrm
    input  wire                          tx_beat_valid,
    input  wire [`YSL_BEAT_W-1:0]        tx_beat_data,
    input  wire [`YSL_BEAT_K_W-1:0]      tx_beat_k,
    input  wire                          tx_beat_mark,
    output wire                          tx_beat_ready,
    output wire                          bound_req,
    input  wire                          bound_ack,
    output wire                          lctl_req,
    output wire [3:0]                    lctl_type,
    output wire [`YSL_LANE_MASK_W-1:0]   lctl_mask,
    input  wire                          lctl_sent,

    // beats to rxchk
    output wire                          rx_beat_valid,
    output wire [`YSL_BEAT_W-1:0]        rx_beat_data,
    output wire [`YSL_BEAT_K_W-1:0]      rx_beat_k,
    output wire [`YSL_BEAT_WORDS-1:0]    rx_beat_err,
    output wire                          rx_break,
    input  wire                          lctl_rx_valid,
    input  wire [3:0]                    lctl_rx_type,
    input  wire [`YSL_LANE_MASK_W-1:0]   lctl_rx_mask,

    // lanes, TX side
    output wire [`YSL_NUM_LANES-1:0]     ln_tx_valid,
    output wire [`YSL_NUM_LANES*3-1:0]   ln_tx_num,
    output wire [`YSL_NUM_LANES*`YSL_BEAT_W-1:0] ln_tx_data,
    output wire [`YSL_NUM_LANES*`YSL_BEAT_K_W-1:0] ln_tx_k,
    input  wire [`YSL_NUM_LANES*4-1:0]   ln_tx_level,

    // lanes, RX side
    input  wire [`YSL_NUM_LANES*3-1:0]   ln_rx_avail,
    input  wire [`YSL_NUM_LANES*`YSL_BEAT_W-1:0] ln_rx_data,
    input  wire [`YSL_NUM_LANES*`YSL_BEAT_K_W-1:0] ln_rx_k,
    input  wire [`YSL_NUM_LANES*`YSL_BEAT_WORDS-1:0] ln_rx_err,
    output wire [`YSL_NUM_LANES*3-1:0]   ln_rx_pop,

    // lane control and state
    input  wire [`YSL_NUM_LANES*`YSL_LS_W-1:0] ln_state,
    output wire [`YSL_NUM_LANES-1:0]     ln_enable,
    output wire [`YSL_NUM_LANES-1:0]     ln_standby_req,
    output wire [`YSL_NUM_LANES-1:0]     ln_wake_req,

    // link state
    output wire                          link_up,
    output wire                          retry_hold,
    output wire [`YSL_LANE_MASK_W-1:0]   tx_mask,
    output wire [`YSL_LANE_MASK_W-1:0]   rx_mask,
    output wire [`YSL_EVT_BOND_W-1:0]    evt
);

endmodule
