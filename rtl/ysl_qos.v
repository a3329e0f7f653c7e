// Data-frame channel choice by priority, reservation credit and schedule.
`include "ysl_defs.vh"
module ysl_qos (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          cg_test_en,
    input  wire                          link_reset,

    // config
    input  wire [`YSL_NUM_CH*4-1:0]      cfg_prio,
    input  wire [`YSL_NUM_CH*7-1:0]      cfg_resv,
    input  wire [`YSL_NUM_CH*64-1:0]     cfg_sched,
    input  wire [15:0]                   cfg_credit_limit,
    input  wire [15:0]                   cfg_slot_len,

    // channel state
    input  wire [`YSL_NUM_CH-1:0]        tx_ready,

    // decision
    output wire                          grant_valid,
    output wire [2:0]                    grant_chan,
    input  wire                          grant_take,
    output wire [5:0]                    slot_now
);

endmodule
