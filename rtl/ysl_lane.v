// One PHY lane: alignment, fill, clock crossing, init, standby and wake.
`include "ysl_defs.vh"
module ysl_lane #(
    parameter [1:0] LANE_ID = 2'd0
) (
    input wire clk,
    input wire rst_n,
    input wire tx_lane_clk,
    input wire tx_lane_rst_n,
    input wire rx_lane_clk,
    input wire rx_lane_rst_n,
    input wire cg_test_en,
    input wire link_reset,
    input wire link_fresh,

    // config and control
    input  wire [          7:0] cfg_err_threshold,
    input  wire                 enable,
    input  wire                 standby_req,
    input  wire                 standby_allow,
    input  wire                 wake_req,
    output wire [`YSL_LS_W-1:0] state,
    output wire [          2:0] line_mode,
    output wire                 standby_seen,

    // core side, TX
    input  wire                     tx_valid,
    input  wire [              2:0] tx_num,
    input  wire [  `YSL_BEAT_W-1:0] tx_data,
    input  wire [`YSL_BEAT_K_W-1:0] tx_k,
    output wire [              3:0] tx_level,

    // core side, RX
    output wire [                2:0] rx_avail,
    output wire [    `YSL_BEAT_W-1:0] rx_data,
    output wire [  `YSL_BEAT_K_W-1:0] rx_k,
    output wire [`YSL_BEAT_WORDS-1:0] rx_err,
    input  wire [                2:0] rx_pop,

    // PHY
    output wire [  `YSL_PHY_W-1:0] phy_tx_data,
    output wire [`YSL_PHY_K_W-1:0] phy_tx_k,
    input  wire [  `YSL_PHY_W-1:0] phy_rx_data,
    input  wire [`YSL_PHY_K_W-1:0] phy_rx_k,
    input  wire [`YSL_PHY_K_W-1:0] phy_rx_err,
    output wire                    phy_powerdown,
    input  wire                    phy_ready,
    input  wire                    phy_sigdet,

    output wire [`YSL_EVT_LANE_W-1:0] evt
);

  localparam TX_ENTRY_W = `YSL_WORD_W + `YSL_KFLAG_W;
  localparam RX_ENTRY_W = `YSL_WORD_W + `YSL_KFLAG_W + 1;

  // CORE DOMAIN
  wire                    lane_run;
  wire                    lane_active;
  wire                    active_next;
  wire [             2:0] tx_mode;
  wire                    tx_fresh;
  wire                    tx_gen;
  wire                    tx_echo;
  wire                    state_active;

  // RX DOMAIN STATUS
  wire                    rx_aligned;
  wire                    rx_align_lost_toggle;
  wire                    rx_init_pair;
  wire                    rx_init_late;
  wire                    rx_init3_seen;
  wire                    rx_init1_last;
  wire                    rx_standby_last;
  wire                    rx_fresh_new;
  wire                    rx_far_gen;
  wire                    rx_writing;
  wire                    rx_run_echo;
  wire                    rx_heartbeat;
  wire [             3:0] rx_err_gray;
  wire                    cc_flush;
  wire [             1:0] cc_num;
  wire [2*RX_ENTRY_W-1:0] cc_data;
  wire                    cc_any;

  // TX DOMAIN STATUS
  wire                    tx_alive;
  wire                    tx_sent_enough;
  wire                    txq_flush;
  wire                    txq_rd_en;
  wire [             1:0] txq_avail;
  wire [2*TX_ENTRY_W-1:0] txq_data;
  wire                    txq_any;

  assign state_active = (state == `YSL_LS_ACTIVE);
  assign line_mode    = tx_mode;

  ysl_lane_ctrl u_ctrl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cg_test_en          (cg_test_en),
      .link_reset          (link_reset),
      .link_fresh          (link_fresh),
      .cfg_err_threshold   (cfg_err_threshold),
      .enable              (enable),
      .standby_req         (standby_req),
      .standby_allow       (standby_allow),
      .wake_req            (wake_req),
      .state               (state),
      .standby_seen        (standby_seen),
      .phy_ready           (phy_ready),
      .phy_sigdet          (phy_sigdet),
      .phy_powerdown       (phy_powerdown),
      .rx_aligned          (rx_aligned),
      .rx_align_lost_toggle(rx_align_lost_toggle),
      .rx_init_pair        (rx_init_pair),
      .rx_init_late        (rx_init_late),
      .rx_init3_seen       (rx_init3_seen),
      .rx_init1_last       (rx_init1_last),
      .rx_standby_last     (rx_standby_last),
      .rx_fresh_new        (rx_fresh_new),
      .rx_far_gen          (rx_far_gen),
      .rx_writing          (rx_writing),
      .rx_run_echo         (rx_run_echo),
      .rx_heartbeat        (rx_heartbeat),
      .rx_err_gray         (rx_err_gray),
      .rx_fifo_any         (cc_any),
      .tx_alive            (tx_alive),
      .tx_sent_enough      (tx_sent_enough),
      .lane_run            (lane_run),
      .lane_active         (lane_active),
      .active_next         (active_next),
      .tx_mode             (tx_mode),
      .tx_fresh            (tx_fresh),
      .tx_gen              (tx_gen),
      .tx_echo             (tx_echo),
      .evt                 (evt)
  );

  // TX PATH
  ysl_lane_txfifo u_txfifo (
      .cg_test_en   (cg_test_en),
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_flush     (!state_active),
      .wr_valid     (tx_valid),
      .wr_num       (tx_num),
      .wr_data      (tx_data),
      .wr_k         (tx_k),
      .wr_level     (tx_level),
      .tx_lane_clk  (tx_lane_clk),
      .tx_lane_rst_n(tx_lane_rst_n),
      .rd_flush     (txq_flush),
      .rd_en        (txq_rd_en),
      .rd_avail     (txq_avail),
      .rd_data      (txq_data),
      .rd_any       (txq_any)
  );

  ysl_lane_tx #(
      .LANE_ID(LANE_ID)
  ) u_tx (
      .tx_lane_clk  (tx_lane_clk),
      .tx_lane_rst_n(tx_lane_rst_n),
      .cg_test_en   (cg_test_en),
      .tx_mode      (tx_mode),
      .tx_fresh     (tx_fresh),
      .tx_gen       (tx_gen),
      .tx_echo      (tx_echo),
      .fifo_flush   (txq_flush),
      .fifo_rd_en   (txq_rd_en),
      .fifo_avail   (txq_avail),
      .fifo_data    (txq_data),
      .fifo_any     (txq_any),
      .alive        (tx_alive),
      .sent_enough  (tx_sent_enough),
      .phy_tx_data  (phy_tx_data),
      .phy_tx_k     (phy_tx_k)
  );

  // RX PATH
  ysl_lane_rx u_rx (
      .rx_lane_clk      (rx_lane_clk),
      .rx_lane_rst_n    (rx_lane_rst_n),
      .cg_test_en       (cg_test_en),
      .lane_run         (lane_run),
      .lane_active      (lane_active),
      .own_fresh        (tx_fresh),
      .own_gen          (tx_gen),
      .phy_rx_data      (phy_rx_data),
      .phy_rx_k         (phy_rx_k),
      .phy_rx_err       (phy_rx_err),
      .cc_flush         (cc_flush),
      .cc_num           (cc_num),
      .cc_data          (cc_data),
      .aligned          (rx_aligned),
      .align_lost_toggle(rx_align_lost_toggle),
      .init_pair        (rx_init_pair),
      .init_late        (rx_init_late),
      .init3_seen       (rx_init3_seen),
      .init1_last       (rx_init1_last),
      .standby_last     (rx_standby_last),
      .fresh_new        (rx_fresh_new),
      .far_gen          (rx_far_gen),
      .writing          (rx_writing),
      .run_echo         (rx_run_echo),
      .heartbeat        (rx_heartbeat),
      .err_gray         (rx_err_gray)
  );

  ysl_lane_ccfifo u_ccfifo (
      .cg_test_en   (cg_test_en),
      .rx_lane_clk  (rx_lane_clk),
      .rx_lane_rst_n(rx_lane_rst_n),
      .wr_flush     (cc_flush),
      .wr_num       (cc_num),
      .wr_data      (cc_data),
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_flush     (!state_active),
      .rd_open_next (active_next),
      .rd_avail     (rx_avail),
      .rd_data      (rx_data),
      .rd_k         (rx_k),
      .rd_err       (rx_err),
      .rd_pop       (rx_pop),
      .rd_any       (cc_any)
  );

endmodule
