// Lane state machine in the core domain, with error counts and events.
`include "ysl_defs.vh"
module ysl_lane_ctrl (
    input wire clk,
    input wire rst_n,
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
    output wire                 standby_seen,

    // PHY status, asynchronous
    input  wire phy_ready,
    input  wire phy_sigdet,
    output wire phy_powerdown,

    // RX side status, recovered clock domain
    input wire       rx_aligned,
    input wire       rx_align_lost_toggle,
    input wire       rx_init_pair,
    input wire       rx_init_late,
    input wire       rx_init3_seen,
    input wire       rx_init1_last,
    input wire       rx_standby_last,
    input wire       rx_fresh_new,
    input wire       rx_far_gen,
    input wire       rx_writing,
    input wire       rx_run_echo,
    input wire       rx_heartbeat,
    input wire [3:0] rx_err_gray,
    input wire       rx_fifo_any,

    // TX side status, lane TX clock domain
    input wire tx_alive,
    input wire tx_sent_enough,

    // controls to the clock domains
    output wire       lane_run,
    output wire       lane_active,
    output wire       active_next,
    output wire [2:0] tx_mode,
    output wire       tx_fresh,
    output wire       tx_gen,
    output wire       tx_echo,

    output wire [`YSL_EVT_LANE_W-1:0] evt
);

  // RESET COPIES
  // Copy 0 resets the synchronizers, copy 1 the state machine and copy 2 the
  // error window. The PHY power-down flop takes rst_n itself.
  localparam SYNC_RESET = 0;
  localparam STATE_RESET = 1;
  localparam WINDOW_RESET = 2;

  wire [2:0] reset_copy;
  wire       link_reset_reg;

  ysl_reset_copy #(
      .COPIES(3)
  ) u_reset_copy (
      .clk(clk),
      .d  (rst_n),
      .q  (reset_copy)
  );

  ysl_reset_copy #(
      .COPIES(1)
  ) u_link_reset_copy (
      .clk(clk),
      .d  (link_reset),
      .q  (link_reset_reg)
  );

  // CONTROL INPUTS
  // The threshold and the lane enable are registered on entry. The standby
  // and wake requests come straight from bond flops and pass one level of
  // the state machine only.
  reg [7:0] err_threshold_reg;
  reg       enable_reg;

  always @(posedge clk) begin
    err_threshold_reg <= cfg_err_threshold;
    enable_reg        <= enable;
  end

  localparam [11:0] INIT_TIMEOUT = 12'd4095;
  localparam [5:0] BEAT_TIMEOUT = 6'd63;

  // SYNCHRONIZERS
  wire       ready_sync;
  wire       sigdet_sync;
  wire       aligned_sync;
  wire       lost_toggle_sync;
  wire       pair_sync;
  wire       late_sync;
  wire       init3_sync;
  wire       init1_sync;
  wire       standby_sync;
  wire       fresh_sync;
  wire       far_gen_sync;
  wire       writing_sync;
  wire       echo_sync;
  wire       beat_sync;
  wire [3:0] err_gray_sync;
  wire       tx_alive_sync;
  wire       sent_sync;

  ysl_sync #(
      .WIDTH(2)
  ) u_phy_sync (
      .clk  (clk),
      .rst_n(reset_copy[SYNC_RESET]),
      .d    ({phy_sigdet, phy_ready}),
      .q    ({sigdet_sync, ready_sync})
  );

  ysl_sync #(
      .WIDTH(14)
  ) u_rx_sync (
      .clk(clk),
      .rst_n(reset_copy[SYNC_RESET]),
      .d({
        rx_aligned,
        rx_align_lost_toggle,
        rx_init_pair,
        rx_init_late,
        rx_init3_seen,
        rx_init1_last,
        rx_standby_last,
        rx_fresh_new,
        rx_far_gen,
        rx_writing,
        rx_run_echo,
        rx_heartbeat,
        tx_alive,
        tx_sent_enough
      }),
      .q({
        aligned_sync,
        lost_toggle_sync,
        pair_sync,
        late_sync,
        init3_sync,
        init1_sync,
        standby_sync,
        fresh_sync,
        far_gen_sync,
        writing_sync,
        echo_sync,
        beat_sync,
        tx_alive_sync,
        sent_sync
      })
  );

  ysl_sync #(
      .WIDTH(4)
  ) u_err_sync (
      .clk  (clk),
      .rst_n(reset_copy[SYNC_RESET]),
      .d    (rx_err_gray),
      .q    (err_gray_sync)
  );

  // RX CLOCK WATCHDOG
  // The heartbeat toggles every two recovered clock cycles. Without it for
  // 63 core cycles the RX status is stale and the lane counts as not aligned.
  reg        beat_prev_reg;
  reg        lost_prev_reg;
  reg  [5:0] beat_timer_reg;
  wire       rx_alive;

  assign rx_alive = (beat_timer_reg != BEAT_TIMEOUT);

  always @(posedge clk) begin
    if (!reset_copy[STATE_RESET]) begin
      beat_prev_reg  <= 1'b0;
      lost_prev_reg  <= 1'b0;
      beat_timer_reg <= BEAT_TIMEOUT;
    end else begin
      beat_prev_reg <= beat_sync;
      lost_prev_reg <= lost_toggle_sync;
      if (beat_sync != beat_prev_reg) begin
        beat_timer_reg <= 6'd0;
      end else if (rx_alive) begin
        beat_timer_reg <= beat_timer_reg + 6'd1;
      end
    end
  end

  // CODE ERRORS
  // The follower steps one count per cycle towards the RX count, which
  // moves no faster than once per recovered clock cycle.
  reg     [3:0] err_seen_reg;
  reg     [3:0] err_bin;
  wire          err_step;

  integer       bit_index;

  always @(*) begin
    err_bin[3] = err_gray_sync[3];
    for (bit_index = 2; bit_index >= 0; bit_index = bit_index - 1) begin
      err_bin[bit_index] = err_bin[bit_index+1] ^ err_gray_sync[bit_index];
    end
  end

  assign err_step = (err_bin != err_seen_reg);

  always @(posedge clk) begin
    if (!reset_copy[STATE_RESET]) begin
      err_seen_reg <= 4'd0;
    end else if (err_step) begin
      err_seen_reg <= err_seen_reg + 4'd1;
    end
  end

  // ERROR WINDOW
  reg  [`YSL_LS_W-1:0] state_reg;
  reg  [         15:0] window_reg;
  reg  [          8:0] window_errors_reg;
  wire                 window_en;
  wire                 window_clk;
  wire                 err_over;

  assign window_en = (state_reg == `YSL_LS_ACTIVE) || (window_reg != 16'd0) ||
      !reset_copy[WINDOW_RESET];
  assign err_over = (window_errors_reg > {1'b0, err_threshold_reg});

  ysl_clock_gate #(
      .FLOPS(25)
  ) u_window_gate (
      .clk    (clk),
      .en     (window_en),
      .test_en(cg_test_en),
      .gclk   (window_clk)
  );

  always @(posedge window_clk) begin
    if (!reset_copy[WINDOW_RESET] || (state_reg != `YSL_LS_ACTIVE)) begin
      window_reg        <= 16'd0;
      window_errors_reg <= 9'd0;
    end else begin
      window_reg <= window_reg + 16'd1;
      if (window_reg == 16'hFFFF) begin
        window_errors_reg <= {8'd0, err_step};
      end else if (err_step && !window_errors_reg[8]) begin
        window_errors_reg <= window_errors_reg + 9'd1;
      end
    end
  end

  // STATE MACHINE
  reg  [      `YSL_LS_W-1:0] state_next;
  reg  [               11:0] init_timer_reg;
  reg                        sent_armed_reg;
  reg                        sigdet_prev_reg;
  reg                        fresh_prev_reg;
  reg                        aligned_prev_reg;
  reg                        powerdown_reg;
  reg  [                2:0] mode_reg;
  reg                        fresh_in_reg;
  reg                        tx_fresh_reg;
  reg                        tx_gen_reg;
  reg                        tx_echo_reg;
  reg                        link_reset_prev_reg;
  reg                        run_reg;
  reg                        active_reg;
  reg  [`YSL_EVT_LANE_W-1:0] evt_reg;
  wire                       healthy;
  wire                       sent_done;
  wire                       init_state;
  wire                       leave_active;
  wire                       align_lost;
  wire                       wake_edge;
  wire                       committed;
  wire                       far_gone;
  wire                       exchanged;
  wire                       flush_done;
  reg  [                6:0] flush_reg;

  assign align_lost = (lost_toggle_sync != lost_prev_reg);
  assign healthy = ready_sync && sigdet_sync && rx_alive && tx_alive_sync && aligned_sync &&
      echo_sync && !align_lost;
  assign sent_done = sent_armed_reg && sent_sync;
  assign init_state = (state_reg == `YSL_LS_INIT1) || (state_reg == `YSL_LS_INIT2) ||
      (state_reg == `YSL_LS_INIT3);
  assign leave_active = !healthy || err_over || init1_sync;
  assign wake_edge = sigdet_sync && !sigdet_prev_reg;

  // STANDBY COMMITMENT
  // Once STANDBY may be on the line the far end can power down as soon as it
  // has sent its own, so the lane keeps sending STANDBY until it sleeps, even
  // if bond withdraws the request. A set that needs the lane wakes it after
  // the standby. A received STANDBY is answered only while bond allows it,
  // that is while neither set uses the lane and no change targets it, so a
  // word corrupted into STANDBY cannot take a lane in use through standby.
  assign committed = (mode_reg == `YSL_TXM_STANDBY);

  // STANDBY FLUSH
  // After STANDBY has gone both ways the lane sends it for 64 more cycles,
  // because the far receive path keeps its last words when the recovered
  // clock stops. For the same reason a committed lane whose far end goes
  // quiet is taken to standby even if no STANDBY has come through.
  localparam [6:0] FLUSH_CYCLES = 7'd64;

  assign far_gone   = !ready_sync || !sigdet_sync || !rx_alive;
  assign exchanged  = (sent_done && standby_sync) || (flush_reg != 7'd0);
  assign flush_done = (flush_reg == FLUSH_CYCLES);

  always @(posedge clk) begin
    if (!reset_copy[STATE_RESET] || (state_reg != `YSL_LS_ACTIVE) || !committed) begin
      flush_reg <= 7'd0;
    end else if (exchanged && !flush_done) begin
      flush_reg <= flush_reg + 7'd1;
    end
  end

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      `YSL_LS_OFF: begin
        if (ready_sync && !echo_sync) begin
          state_next = `YSL_LS_ALIGN;
        end
      end
      `YSL_LS_ALIGN: begin
        if (healthy) begin
          state_next = `YSL_LS_INIT1;
        end
      end
      `YSL_LS_INIT1: begin
        if (!healthy || (init_timer_reg == INIT_TIMEOUT)) begin
          state_next = `YSL_LS_ALIGN;
        end else if (pair_sync) begin
          state_next = `YSL_LS_INIT2;
        end
      end
      `YSL_LS_INIT2: begin
        if (!healthy || (init_timer_reg == INIT_TIMEOUT)) begin
          state_next = `YSL_LS_ALIGN;
        end else if (late_sync) begin
          state_next = `YSL_LS_INIT3;
        end
      end
      `YSL_LS_INIT3: begin
        if (!healthy || (init_timer_reg == INIT_TIMEOUT)) begin
          state_next = `YSL_LS_ALIGN;
        end else if (sent_done && init3_sync && !writing_sync && !rx_fifo_any) begin
          state_next = `YSL_LS_ACTIVE;
        end
      end
      `YSL_LS_ACTIVE: begin
        if (committed && !init1_sync && !err_over &&
            (far_gone || flush_done || (exchanged && !healthy))) begin
          state_next = `YSL_LS_STANDBY;
        end else if (leave_active) begin
          state_next = `YSL_LS_ALIGN;
        end
      end
      `YSL_LS_STANDBY: begin
        if (wake_req || wake_edge) begin
          state_next = `YSL_LS_WAKE;
        end
      end
      default: begin
        if (ready_sync && !echo_sync) begin
          state_next = `YSL_LS_ALIGN;
        end
      end
    endcase
    if (link_reset_reg && (state_reg == `YSL_LS_STANDBY)) begin
      state_next = `YSL_LS_WAKE;
    end else if (link_reset_reg && (state_reg != `YSL_LS_OFF) && (state_reg != `YSL_LS_WAKE)) begin
      state_next = `YSL_LS_ALIGN;
    end
    if (!enable_reg) begin
      state_next = `YSL_LS_OFF;
    end
  end

  // Each mode change rearms the sent count, which must be seen low before
  // its rise counts for the new mode.
  reg  [2:0] mode_next;
  wire       standby_wanted;

  assign standby_wanted = standby_req || (standby_sync && standby_allow) || committed;

  always @(*) begin
    case (state_next)
      `YSL_LS_OFF:     mode_next = `YSL_TXM_OFF;
      `YSL_LS_STANDBY: mode_next = `YSL_TXM_OFF;
      `YSL_LS_INIT2:   mode_next = `YSL_TXM_INIT2;
      `YSL_LS_INIT3:   mode_next = `YSL_TXM_INIT3;
      `YSL_LS_ACTIVE:  mode_next = standby_wanted ? `YSL_TXM_STANDBY : `YSL_TXM_ACTIVE;
      default:         mode_next = `YSL_TXM_INIT1;
    endcase
  end

  always @(posedge clk) begin
    if (!reset_copy[STATE_RESET]) begin
      state_reg           <= `YSL_LS_OFF;
      init_timer_reg      <= 12'd0;
      sent_armed_reg      <= 1'b0;
      sigdet_prev_reg     <= 1'b0;
      fresh_prev_reg      <= 1'b0;
      aligned_prev_reg    <= 1'b0;
      mode_reg            <= `YSL_TXM_OFF;
      fresh_in_reg        <= 1'b0;
      tx_fresh_reg        <= 1'b0;
      tx_gen_reg          <= 1'b0;
      tx_echo_reg         <= 1'b0;
      link_reset_prev_reg <= 1'b0;
      run_reg             <= 1'b0;
      active_reg          <= 1'b0;
      evt_reg             <= {`YSL_EVT_LANE_W{1'b0}};
    end else begin
      state_reg <= state_next;
      sigdet_prev_reg <= sigdet_sync;
      fresh_prev_reg <= fresh_sync;
      aligned_prev_reg <= aligned_sync;
      mode_reg <= mode_next;
      link_reset_prev_reg <= link_reset_reg;
      fresh_in_reg <= link_fresh;

      // The generation toggles at the start of every link reset, in the same
      // cycle as the fresh flag rises, so the TX side never takes one
      // without the other.
      tx_fresh_reg <= fresh_in_reg;
      tx_echo_reg <= far_gen_sync;
      if (link_reset_reg && !link_reset_prev_reg) begin
        tx_gen_reg <= !tx_gen_reg;
      end

      run_reg          <= (state_next != `YSL_LS_OFF) && (state_next != `YSL_LS_STANDBY) &&
          (state_next != `YSL_LS_WAKE);
      active_reg <= (state_next == `YSL_LS_ACTIVE);

      if (init_state && (state_next == state_reg)) begin
        init_timer_reg <= init_timer_reg + 12'd1;
      end else begin
        init_timer_reg <= 12'd0;
      end

      if (mode_next != mode_reg) begin
        sent_armed_reg <= 1'b0;
      end else if (!sent_sync) begin
        sent_armed_reg <= 1'b1;
      end

      evt_reg[`YSL_EV_LN_CODE_ERR] <= err_step;
      evt_reg[`YSL_EV_LN_ALIGN_LOST] <= align_lost || (aligned_prev_reg && !aligned_sync && echo_sync);
      evt_reg[`YSL_EV_LN_DOWN]       <= (state_reg == `YSL_LS_ACTIVE) &&
          (state_next != `YSL_LS_ACTIVE) && (state_next != `YSL_LS_STANDBY);
      evt_reg[`YSL_EV_LN_FRESH_RX] <= fresh_sync && !fresh_prev_reg;
    end
  end

  // PHY POWER-DOWN
  always @(posedge clk) begin
    if (!rst_n) begin
      powerdown_reg <= 1'b1;
    end else begin
      powerdown_reg <= !enable_reg || (state_next == `YSL_LS_STANDBY);
    end
  end

  assign state         = state_reg;
  assign standby_seen  = standby_sync;
  assign active_next   = (state_next == `YSL_LS_ACTIVE);
  assign phy_powerdown = powerdown_reg;
  assign lane_run      = run_reg;
  assign lane_active   = active_reg;
  assign tx_mode       = mode_reg;
  assign tx_fresh      = tx_fresh_reg;
  assign tx_gen        = tx_gen_reg;
  assign tx_echo       = tx_echo_reg;
  assign evt           = evt_reg;

endmodule
