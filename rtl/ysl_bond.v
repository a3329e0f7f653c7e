// Lane striping, markers, deskew, lane-set handshake and failover.
`include "ysl_defs.vh"
module ysl_bond (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,

    // config and policy
    input wire [`YSL_LANE_MASK_W-1:0] cfg_lane_en,
    input wire [                15:0] cfg_wake_timeout,
    // lane-count changes are not taken yet, so the wanted count is unused
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                 2:0] lanes_want,
    /* verilator lint_on UNUSEDSIGNAL */

    // beats from txfrm
    input  wire                        tx_beat_valid,
    input  wire [     `YSL_BEAT_W-1:0] tx_beat_data,
    input  wire [   `YSL_BEAT_K_W-1:0] tx_beat_k,
    input  wire                        tx_beat_mark,
    output wire                        tx_beat_ready,
    output wire                        bound_req,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                        bound_ack,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                        lctl_req,
    output wire [                 3:0] lctl_type,
    output wire [`YSL_LANE_MASK_W-1:0] lctl_mask,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                        lctl_sent,
    /* verilator lint_on UNUSEDSIGNAL */

    // beats to rxchk
    output wire                        rx_beat_valid,
    output wire [     `YSL_BEAT_W-1:0] rx_beat_data,
    output wire [   `YSL_BEAT_K_W-1:0] rx_beat_k,
    output wire [ `YSL_BEAT_WORDS-1:0] rx_beat_err,
    output wire                        rx_break,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                        lctl_rx_valid,
    input  wire [                 3:0] lctl_rx_type,
    input  wire [`YSL_LANE_MASK_W-1:0] lctl_rx_mask,
    /* verilator lint_on UNUSEDSIGNAL */

    // lanes, TX side
    output wire [              `YSL_NUM_LANES-1:0] ln_tx_valid,
    output wire [            `YSL_NUM_LANES*3-1:0] ln_tx_num,
    output wire [  `YSL_NUM_LANES*`YSL_BEAT_W-1:0] ln_tx_data,
    output wire [`YSL_NUM_LANES*`YSL_BEAT_K_W-1:0] ln_tx_k,
    input  wire [            `YSL_NUM_LANES*4-1:0] ln_tx_level,

    // lanes, RX side
    input wire [`YSL_NUM_LANES*3-1:0] ln_rx_avail,
    input wire [`YSL_NUM_LANES*`YSL_BEAT_W-1:0] ln_rx_data,
    input wire [`YSL_NUM_LANES*`YSL_BEAT_K_W-1:0] ln_rx_k,
    input wire [`YSL_NUM_LANES*`YSL_BEAT_WORDS-1:0] ln_rx_err,
    output wire [`YSL_NUM_LANES*3-1:0] ln_rx_pop,

    // lane control and state
    input  wire [`YSL_NUM_LANES*`YSL_LS_W-1:0] ln_state,
    output wire [          `YSL_NUM_LANES-1:0] ln_enable,
    output wire [          `YSL_NUM_LANES-1:0] ln_standby_req,
    output wire [          `YSL_NUM_LANES-1:0] ln_wake_req,

    // link state
    output wire                        link_up,
    output wire                        retry_hold,
    output wire [`YSL_LANE_MASK_W-1:0] tx_mask,
    output wire [`YSL_LANE_MASK_W-1:0] rx_mask,
    output wire [ `YSL_EVT_BOND_W-1:0] evt
);

  localparam [`YSL_LANE_MASK_W-1:0] FIRST_SET = 4'b0001;

  // LANE SETS
  // The sets stay on lane 0 until lane-set changes are added. Standby and
  // wake requests stay low, so every enabled lane initializes and stays up.
  reg [`YSL_LANE_MASK_W-1:0] tx_set_reg;
  reg [`YSL_LANE_MASK_W-1:0] rx_set_reg;
  reg [`YSL_NUM_LANES-1:0] lane_active;

  integer lane;

  always @(*) begin
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      lane_active[lane] = (ln_state[lane*`YSL_LS_W+:`YSL_LS_W] == `YSL_LS_ACTIVE);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_set_reg <= FIRST_SET;
      rx_set_reg <= FIRST_SET;
    end else begin
      tx_set_reg <= FIRST_SET;
      rx_set_reg <= FIRST_SET;
    end
  end

  assign ln_enable      = cfg_lane_en;
  assign ln_standby_req = {`YSL_NUM_LANES{1'b0}};
  assign ln_wake_req    = {`YSL_NUM_LANES{1'b0}};
  assign tx_mask        = tx_set_reg;
  assign rx_mask        = rx_set_reg;
  assign bound_req      = 1'b0;
  assign lctl_req       = 1'b0;
  assign lctl_type      = 4'd0;
  assign lctl_mask      = {`YSL_LANE_MASK_W{1'b0}};

  // TX
  // taken by the lane-set switch once it is built
  /* verilator lint_off UNUSEDSIGNAL */
  wire mark_done;
  /* verilator lint_on UNUSEDSIGNAL */

  ysl_bond_tx u_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_reset   (link_reset),
      .tx_set       (tx_set_reg),
      .mark_set     (tx_set_reg),
      .mark_mask    (tx_set_reg),
      .mark_req     (1'b0),
      .mark_done    (mark_done),
      .lane_active  (lane_active),
      .tx_beat_valid(tx_beat_valid),
      .tx_beat_data (tx_beat_data),
      .tx_beat_k    (tx_beat_k),
      .tx_beat_mark (tx_beat_mark),
      .tx_beat_ready(tx_beat_ready),
      .ln_tx_valid  (ln_tx_valid),
      .ln_tx_num    (ln_tx_num),
      .ln_tx_data   (ln_tx_data),
      .ln_tx_k      (ln_tx_k),
      .ln_tx_level  (ln_tx_level)
  );

  // RX
  wire mark_error;

  ysl_bond_rx u_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .cg_test_en   (cg_test_en),
      .link_reset   (link_reset),
      .rx_set       (rx_set_reg),
      .lane_active  (lane_active),
      .ln_rx_avail  (ln_rx_avail),
      .ln_rx_data   (ln_rx_data),
      .ln_rx_k      (ln_rx_k),
      .ln_rx_err    (ln_rx_err),
      .ln_rx_pop    (ln_rx_pop),
      .rx_beat_valid(rx_beat_valid),
      .rx_beat_data (rx_beat_data),
      .rx_beat_k    (rx_beat_k),
      .rx_beat_err  (rx_beat_err),
      .rx_break     (rx_break),
      .mark_error   (mark_error)
  );

  // LINK STATE
  // The link comes up only after a link reset, and a link that failed
  // stays down until mgmt resets it.
  reg         link_up_reg;
  reg         up_armed_reg;
  reg         retry_hold_reg;
  reg  [15:0] wake_timer_reg;
  reg         link_lost_reg;
  wire        set_active;
  wire        wake_expired;

  assign set_active   = |(tx_set_reg & lane_active);
  assign wake_expired = (wake_timer_reg >= cfg_wake_timeout);

  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      link_up_reg    <= 1'b0;
      up_armed_reg   <= 1'b1;
      retry_hold_reg <= 1'b0;
      wake_timer_reg <= 16'd0;
      link_lost_reg  <= 1'b0;
    end else begin
      link_lost_reg <= 1'b0;
      if (!link_up_reg) begin
        wake_timer_reg <= 16'd0;
        if (up_armed_reg && set_active) begin
          link_up_reg  <= 1'b1;
          up_armed_reg <= 1'b0;
        end
      end else if (set_active) begin
        wake_timer_reg <= 16'd0;
      end else if (wake_expired) begin
        link_up_reg   <= 1'b0;
        link_lost_reg <= 1'b1;
      end else begin
        wake_timer_reg <= wake_timer_reg + 16'd1;
      end
      retry_hold_reg <= link_up_reg && !set_active && !wake_expired;
    end
  end

  assign link_up                = link_up_reg;
  assign retry_hold             = retry_hold_reg;

  // EVENTS
  assign evt[`YSL_EV_BREAK]     = rx_break;
  assign evt[`YSL_EV_SWITCH]    = 1'b0;
  assign evt[`YSL_EV_MARK_ERR]  = mark_error;
  assign evt[`YSL_EV_LINK_LOST] = link_lost_reg;

endmodule
