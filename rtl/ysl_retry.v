// Go-back-N retry stores, acknowledgement control and replay.
`include "ysl_defs.vh"
module ysl_retry (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          cg_test_en,
    input  wire                          link_reset,
    input  wire                          retry_hold,

    // config
    input  wire [15:0]                   cfg_ack_timeout,

    // items as sent
    input  wire [`YSL_BEAT_WORDS-1:0]    st_wr_en,
    input  wire [`YSL_BEAT_ENTRY_W-1:0]  st_wr_entry,
    input  wire                          st_bc_wr,
    input  wire [63:0]                   st_bc_data,
    input  wire                          st_fct_wr,
    input  wire [3:0]                    st_fct_chan,
    input  wire [1:0]                    item_valid,
    input  wire [3:0]                    item_kind,
    input  wire [2*`YSL_SEQ_W-1:0]       item_seq,
    input  wire [`YSL_SEQ_W-1:0]         snc_tx,
    output wire                          st_room_data,
    output wire                          st_room_bc,
    output wire                          st_room_fct,
    output wire                          p_tx,

    // feedback received
    input  wire                          fb_valid,
    input  wire                          fb_nack,
    input  wire                          fb_pol,
    input  wire [`YSL_SEQ_W-1:0]         fb_seq,

    // replay
    output wire                          rp_req,
    input  wire                          rp_start,
    output wire                          rp_active,
    output wire                          rp_valid,
    output wire [`YSL_BEAT_ENTRY_W-1:0]  rp_data,
    output wire [2:0]                    rp_num,
    input  wire                          rp_ready,

    // status
    output wire [`YSL_SEQ_W-1:0]         outstanding,
    output wire [`YSL_EVT_RETRY_W-1:0]   evt
);

endmodule
