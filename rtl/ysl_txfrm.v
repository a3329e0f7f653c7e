// Transmit word stream: frames, sequence and CRC insertion, control merge.
`include "ysl_defs.vh"
module ysl_txfrm (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          cg_test_en,
    input  wire                          link_reset,
    input  wire                          link_up,

    // config
    input  wire [15:0]                   cfg_idle_interval,
    input  wire [15:0]                   cfg_full_timeout,

    // channel decision
    input  wire                          grant_valid,
    input  wire [2:0]                    grant_chan,
    output wire                          grant_take,

    // frame source
    input  wire [`YSL_NUM_CH-1:0]        tx_ready,
    input  wire [`YSL_NUM_CH*7-1:0]      tx_len,
    output wire                          frm_start,
    output wire [2:0]                    frm_start_chan,
    output wire [6:0]                    frm_start_len,
    output wire                          frm_rd_en,
    output wire [2:0]                    frm_rd_chan,
    output wire [2:0]                    frm_rd_num,
    input  wire                          frm_rd_valid,
    input  wire [`YSL_BEAT_W-1:0]        frm_rd_data,
    input  wire [`YSL_BEAT_WORDS*`YSL_TAG_W-1:0] frm_rd_tag,

    // broadcast source
    input  wire                          bc_tx_valid,
    input  wire [63:0]                   bc_tx_data,
    output wire                          bc_tx_ready,

    // tokens
    input  wire [`YSL_NUM_CH:0]          fct_req,
    output wire                          fct_sent,
    output wire [3:0]                    fct_sent_chan,

    // feedback to send
    input  wire                          ack_due,
    input  wire                          nack_due,
    input  wire                          rx_pol,
    input  wire [`YSL_SEQ_W-1:0]         rx_seq,
    input  wire                          nack_pol,
    input  wire [`YSL_SEQ_W-1:0]         nack_seq,
    output wire                          ack_sent,
    output wire                          nack_sent,

    // retry stores
    output wire [`YSL_BEAT_WORDS-1:0]    st_wr_en,
    output wire [`YSL_BEAT_ENTRY_W-1:0]  st_wr_entry,
    output wire                          st_bc_wr,
    output wire [63:0]                   st_bc_data,
    output wire                          st_fct_wr,
    output wire [3:0]                    st_fct_chan,
    output wire [1:0]                    item_valid,
    output wire [3:0]                    item_kind,
    output wire [2*`YSL_SEQ_W-1:0]       item_seq,
    output wire [`YSL_SEQ_W-1:0]         snc_tx,
    input  wire                          st_room_data,
    input  wire                          st_room_bc,
    input  wire                          st_room_fct,
    input  wire                          p_tx,

    // replay
    input  wire                          rp_req,
    output wire                          rp_start,
    input  wire                          rp_active,
    input  wire                          rp_valid,
    input  wire [`YSL_BEAT_ENTRY_W-1:0]  rp_data,
    input  wire [2:0]                    rp_num,
    output wire                          rp_ready,

    // lane-set controls and frame boundary
    input  wire                          lctl_req,
    input  wire [3:0]                    lctl_type,
    input  wire [`YSL_LANE_MASK_W-1:0]   lctl_mask,
    output wire                          lctl_sent,
    input  wire                          bound_req,
    output wire                          bound_ack,

    // beat out
    output wire                          tx_beat_valid,
    output wire [`YSL_BEAT_W-1:0]        tx_beat_data,
    output wire [`YSL_BEAT_K_W-1:0]      tx_beat_k,
    output wire                          tx_beat_mark,
    input  wire                          tx_beat_ready,

    output wire [`YSL_EVT_TXFRM_W-1:0]   evt
);

endmodule
