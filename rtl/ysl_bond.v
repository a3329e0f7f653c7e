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
    input wire [                 2:0] lanes_want,

    // beats from txfrm
    input  wire                        tx_beat_valid,
    input  wire [     `YSL_BEAT_W-1:0] tx_beat_data,
    input  wire [   `YSL_BEAT_K_W-1:0] tx_beat_k,
    input  wire                        tx_beat_mark,
    output wire                        tx_beat_ready,
    output wire                        bound_req,
    input  wire                        bound_ack,
    output wire                        lctl_req,
    output wire [                 3:0] lctl_type,
    output wire [`YSL_LANE_MASK_W-1:0] lctl_mask,
    input  wire                        lctl_sent,

    // beats to rxchk
    output wire                        rx_beat_valid,
    output wire [     `YSL_BEAT_W-1:0] rx_beat_data,
    output wire [   `YSL_BEAT_K_W-1:0] rx_beat_k,
    output wire [ `YSL_BEAT_WORDS-1:0] rx_beat_err,
    output wire                        rx_break,
    input  wire                        lctl_rx_valid,
    input  wire [                 3:0] lctl_rx_type,
    input  wire [`YSL_LANE_MASK_W-1:0] lctl_rx_mask,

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
    input  wire [        `YSL_NUM_LANES*3-1:0] ln_line_mode,
    output wire [          `YSL_NUM_LANES-1:0] ln_standby_allow,
    input  wire [          `YSL_NUM_LANES-1:0] ln_standby_seen,

    // link state
    output wire                        link_up,
    output wire                        retry_hold,
    output wire [`YSL_LANE_MASK_W-1:0] tx_mask,
    output wire [`YSL_LANE_MASK_W-1:0] rx_mask,
    output wire                        tx_set_change,
    output wire [ `YSL_EVT_BOND_W-1:0] evt
);

  // ENTRY REGISTERS
  // Configuration, policy and lane states are registered on entry, so they
  // reach the lane-set logic from flops of this unit.
  reg  [`YSL_LANE_MASK_W-1:0] lane_en_reg;
  reg  [                15:0] wake_timeout_reg;
  reg  [                 2:0] lanes_want_reg;
  reg  [  `YSL_NUM_LANES-1:0] lane_active_reg;
  reg  [  `YSL_NUM_LANES-1:0] lane_asleep_reg;
  reg  [  `YSL_NUM_LANES-1:0] lane_off_reg;
  reg  [  `YSL_NUM_LANES-1:0] lane_send_reg;  // ACTIVE and not committed to standby
  wire [                 0:0] reset_n;

  ysl_reset_copy #(
      .COPIES(1)
  ) u_reset_copy (
      .clk(clk),
      .d  (rst_n),
      .q  (reset_n)
  );

  always @(posedge clk) begin
    lane_en_reg      <= cfg_lane_en;
    wake_timeout_reg <= cfg_wake_timeout;
    lanes_want_reg   <= lanes_want;
  end

  genvar state_lane;
  generate
    for (state_lane = 0; state_lane < `YSL_NUM_LANES; state_lane = state_lane + 1) begin : g_state
      wire [`YSL_LS_W-1:0] state = ln_state[state_lane*`YSL_LS_W+:`YSL_LS_W];
      wire [2:0] mode = ln_line_mode[state_lane*3+:3];

      always @(posedge clk) begin
        if (!reset_n[0]) begin
          lane_active_reg[state_lane] <= 1'b0;
          lane_asleep_reg[state_lane] <= 1'b0;
          lane_off_reg[state_lane]    <= 1'b1;
          lane_send_reg[state_lane]   <= 1'b0;
        end else begin
          lane_active_reg[state_lane] <= (state == `YSL_LS_ACTIVE);
          lane_asleep_reg[state_lane] <= (state == `YSL_LS_STANDBY) || (state == `YSL_LS_WAKE);
          lane_off_reg[state_lane]    <= (state == `YSL_LS_OFF);
          lane_send_reg[state_lane]   <= (state == `YSL_LS_ACTIVE) && (mode != `YSL_TXM_STANDBY);
        end
      end
    end
  endgenerate

  // LANE-SET CONTROL
  wire [`YSL_LANE_MASK_W-1:0] tx_set;
  wire [`YSL_LANE_MASK_W-1:0] rx_set;
  wire [`YSL_LANE_MASK_W-1:0] first_set;
  wire [`YSL_LANE_MASK_W-1:0] mark_set;
  wire [`YSL_LANE_MASK_W-1:0] mark_mask;
  wire                        mark_req;
  wire                        mark_hold;
  wire                        mark_done;
  wire                        link_lost;
  wire                        switched;

  ysl_bond_ctrl u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .link_reset      (link_reset),
      .cfg_lane_en     (lane_en_reg),
      .cfg_wake_timeout(wake_timeout_reg),
      .lanes_want      (lanes_want_reg),
      .lane_active     (lane_active_reg),
      .lane_asleep     (lane_asleep_reg),
      .lane_off        (lane_off_reg),
      .lane_mode       (ln_line_mode),
      .lane_standby    (ln_standby_seen),
      .bound_req       (bound_req),
      .bound_ack       (bound_ack),
      .lctl_req        (lctl_req),
      .lctl_type       (lctl_type),
      .lctl_mask       (lctl_mask),
      .lctl_sent       (lctl_sent),
      .lctl_rx_valid   (lctl_rx_valid),
      .lctl_rx_type    (lctl_rx_type),
      .lctl_rx_mask    (lctl_rx_mask),
      .tx_set          (tx_set),
      .first_set       (first_set),
      .mark_set        (mark_set),
      .mark_mask       (mark_mask),
      .mark_req        (mark_req),
      .mark_hold       (mark_hold),
      .mark_done       (mark_done),
      .rx_set          (rx_set),
      .ln_enable       (ln_enable),
      .ln_standby_req  (ln_standby_req),
      .ln_wake_req     (ln_wake_req),
      .ln_standby_allow(ln_standby_allow),
      .link_up         (link_up),
      .retry_hold      (retry_hold),
      .link_lost       (link_lost),
      .switched        (switched),
      .tx_set_change   (tx_set_change)
  );

  assign tx_mask = tx_set;
  assign rx_mask = rx_set;

  // TX
  // A lane committed to standby takes no more beats or markers. Its STANDBY
  // words go out only once its FIFO is empty, and a set whose only lane the
  // far end has committed would otherwise keep it full for as long as
  // traffic lasts.
  ysl_bond_tx u_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .cg_test_en   (cg_test_en),
      .link_reset   (link_reset),
      .tx_set       (tx_set),
      .mark_set     (mark_set),
      .mark_mask    (mark_mask),
      .mark_req     (mark_req),
      .mark_hold    (mark_hold),
      .mark_done    (mark_done),
      .lane_active  (lane_send_reg),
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
      .lane_active  (lane_active_reg),
      .first_set    (first_set),
      .rx_set       (rx_set),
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

  // EVENTS
  assign evt[`YSL_EV_BREAK]     = rx_break;
  assign evt[`YSL_EV_SWITCH]    = switched;
  assign evt[`YSL_EV_MARK_ERR]  = mark_error;
  assign evt[`YSL_EV_LINK_LOST] = link_lost;

endmodule
