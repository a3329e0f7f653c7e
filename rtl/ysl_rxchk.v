// Receive check pipeline: DEMUX, UNFRM, ANLS and JUDGE.
`include "ysl_defs.vh"
module ysl_rxchk (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          cg_test_en,
    input  wire                          link_reset,

    // config
    input  wire [15:0]                   cfg_nack_timeout,
    input  wire [7:0]                    cfg_ack_delay,

    // beats from bond
    input  wire                          rx_beat_valid,
    input  wire [`YSL_BEAT_W-1:0]        rx_beat_data,
    input  wire [`YSL_BEAT_K_W-1:0]      rx_beat_k,
    input  wire [`YSL_BEAT_WORDS-1:0]    rx_beat_err,
    input  wire                          rx_break,

    // accepted frames and tokens
    output wire [`YSL_BEAT_WORDS-1:0]    rxw_valid,
    output wire [`YSL_BEAT_WORDS*3-1:0]  rxw_chan,
    output wire [`YSL_BEAT_W-1:0]        rxw_data,
    output wire [`YSL_BEAT_WORDS*`YSL_TAG_W-1:0] rxw_tag,
    output wire                          rxb_valid,
    output wire [63:0]                   rxb_data,
    output wire                          fct_rx_valid,
    output wire [3:0]                    fct_rx_chan,

    // feedback received
    output wire                          fb_valid,
    output wire                          fb_nack,
    output wire                          fb_pol,
    output wire [`YSL_SEQ_W-1:0]         fb_seq,

    // feedback to send
    output wire                          ack_due,
    output wire                          nack_due,
    output wire                          rx_pol,
    output wire [`YSL_SEQ_W-1:0]         rx_seq,
    output wire                          nack_pol,
    output wire [`YSL_SEQ_W-1:0]         nack_seq,
    input  wire                          ack_sent,
    input  wire                          nack_sent,

    // lane-set controls received
    output wire                          lctl_rx_valid,
    output wire [3:0]                    lctl_rx_type,
    output wire [`YSL_LANE_MASK_W-1:0]   lctl_rx_mask,

    output wire [`YSL_EVT_RXCHK_W-1:0]   evt
);

endmodule
