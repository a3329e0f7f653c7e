// Two bonded links of four lanes back to back through the PHY model: sets, switches, failover, standby and skew.
`timescale 1ns / 1ps
`include "ysl_defs.vh"
module tb_bond;

  localparam int WATCHDOG = 60000;  // core cycles allowed for any phase to finish
  localparam int LANES = `YSL_NUM_LANES;
  localparam int unsigned NULL_WORD = `YSL_WORD_NULL;

  // CLOCKS
  realtime core_half[2] = '{5.208, 5.2085};
  realtime lane_half[2] = '{6.4, 6.4006};
  logic    clk[2] = '{1'b0, 1'b0};
  logic    tx_clk[2] = '{1'b0, 1'b0};
  logic    rx_clk[2];

  always #(core_half[0]) clk[0] = ~clk[0];
  always #(core_half[1]) clk[1] = ~clk[1];
  always #(lane_half[0]) tx_clk[0] = ~tx_clk[0];
  always #(lane_half[1]) tx_clk[1] = ~tx_clk[1];
  assign #1.1 rx_clk[0] = tx_clk[1];
  assign #1.1 rx_clk[1] = tx_clk[0];

  // CONTROLS
  logic                        rst_n         [2] = '{1'b0, 1'b0};
  logic                        tx_rst_n      [2] = '{1'b0, 1'b0};
  logic        [    LANES-1:0] rx_rst_n      [2] = '{'0, '0};
  logic                        link_reset    [2] = '{1'b0, 1'b0};
  logic        [    LANES-1:0] sigdet_hold   [2] = '{'1, '1};
  logic        [    LANES-1:0] lane_en       [2] = '{4'b1111, 4'b1111};
  logic        [          2:0] want          [2] = '{3'd1, 3'd1};
  logic        [         15:0] wake_timeout = 16'd8192;
  bit                          traffic = 1'b0;
  bit                          quiet         [2] = '{1'b0, 1'b0};  // one side sends nothing
  bit                          bound_hold = 1'b0;  // framer never reaches a frame boundary
  int                          offset        [2]       [LANES] = '{'{2, 1, 3, 0}, '{1, 0, 2, 3}};
  int                          skew          [2]       [LANES] = '{'{0, 0, 0, 0}, '{0, 0, 0, 0}};
  int                          mark_damage   [2]       [LANES] = '{'{0, 0, 0, 0}, '{0, 0, 0, 0}};
  int                          marks_damaged [2]       [LANES];
  int                          mark_every = 0;  // beats between marker requests, 0 for random
  bit                          marker_damage_on = 1'b0;

  // SCOREBOARD, per direction named by its sender
  int unsigned                 next_seq      [2] = '{1, 1};
  int unsigned                 epoch = 0;
  int unsigned                 word_epoch    [2]       [int unsigned];
  int unsigned                 last_seq      [2] = '{0, 0};
  int unsigned                 last_epoch    [2] = '{0, 0};
  int unsigned                 delivered     [2] = '{0, 0};
  int unsigned                 longest_gap   [2] = '{0, 0};  // words lost at once
  int unsigned                 breaks        [2] = '{0, 0};
  int unsigned                 mark_errors   [2] = '{0, 0};
  int unsigned                 links_lost    [2] = '{0, 0};
  int unsigned                 set_changes   [2] = '{0, 0};
  int unsigned                 sleeps        [2]       [LANES];
  int unsigned                 controls_rx   [2][16];
  int                          failures = 0;

  logic                        link_up       [2];
  logic                        retry_hold    [2];
  logic        [    LANES-1:0] lane_active   [2];
  logic        [    LANES-1:0] lane_asleep   [2];
  logic        [          3:0] tx_mask       [2];
  logic        [          3:0] rx_mask       [2];

  function automatic logic [35:0] make_word(int unsigned seq);
    logic [7:0] mix;
    mix = 8'(seq * 8'd53 + 8'd7);
    if (mix[2:0] == 3'd0) return {`YSL_K_CTRL, seq[23:0], 8'h5C};
    return {`YSL_K_DATA, seq[23:0], mix};
  endfunction

  // A lane-set control travels in the beat stream as a word no data word
  // can match, in place of the CRC-8 control of the real framer.
  function automatic logic [31:0] control_word(logic [3:0] kind, logic [3:0] mask);
    return {8'hFF, 8'hEE, kind, mask, `YSL_KS_SCW};
  endfunction

  task automatic fail(string message);
    $display("%t FAIL %s", $realtime, message);
    failures++;
  endtask

  genvar side;
  generate
    for (side = 0; side < 2; side++) begin : g_side
      localparam int FAR = 1 - side;

      logic                                      tx_beat_valid = 1'b0;
      logic [                   `YSL_BEAT_W-1:0] tx_beat_data = '0;
      logic [                 `YSL_BEAT_K_W-1:0] tx_beat_k = '0;
      logic                                      tx_beat_mark = 1'b0;
      logic                                      tx_beat_ready;
      logic                                      rx_beat_valid;
      logic [                   `YSL_BEAT_W-1:0] rx_beat_data;
      logic [                 `YSL_BEAT_K_W-1:0] rx_beat_k;
      logic [               `YSL_BEAT_WORDS-1:0] rx_beat_err;
      logic                                      rx_break;
      logic [                `YSL_NUM_LANES-1:0] ln_tx_valid;
      logic [              `YSL_NUM_LANES*3-1:0] ln_tx_num;
      logic [    `YSL_NUM_LANES*`YSL_BEAT_W-1:0] ln_tx_data;
      logic [  `YSL_NUM_LANES*`YSL_BEAT_K_W-1:0] ln_tx_k;
      logic [              `YSL_NUM_LANES*4-1:0] ln_tx_level;
      logic [              `YSL_NUM_LANES*3-1:0] ln_rx_avail;
      logic [    `YSL_NUM_LANES*`YSL_BEAT_W-1:0] ln_rx_data;
      logic [  `YSL_NUM_LANES*`YSL_BEAT_K_W-1:0] ln_rx_k;
      logic [`YSL_NUM_LANES*`YSL_BEAT_WORDS-1:0] ln_rx_err;
      logic [              `YSL_NUM_LANES*3-1:0] ln_rx_pop;
      logic [      `YSL_NUM_LANES*`YSL_LS_W-1:0] ln_state;
      logic [                `YSL_NUM_LANES-1:0] ln_enable;
      logic [                `YSL_NUM_LANES-1:0] ln_standby_req;
      logic [                `YSL_NUM_LANES-1:0] ln_wake_req;
      logic [              `YSL_NUM_LANES*3-1:0] ln_line_mode;
      logic [                `YSL_NUM_LANES-1:0] ln_standby_allow;
      logic [                `YSL_NUM_LANES-1:0] ln_standby_seen;
      logic [               `YSL_EVT_BOND_W-1:0] evt;
      logic                                      bound_req;
      logic                                      bound_ack = 1'b0;
      logic                                      lctl_req;
      logic [                               3:0] lctl_type;
      logic [              `YSL_LANE_MASK_W-1:0] lctl_mask;
      logic                                      lctl_sent = 1'b0;
      logic                                      lctl_rx_valid = 1'b0;
      logic [                               3:0] lctl_rx_type = '0;
      logic [              `YSL_LANE_MASK_W-1:0] lctl_rx_mask = '0;
      logic [       `YSL_NUM_LANES*`YSL_PHY_W-1:0] phy_tx_data;
      logic [     `YSL_NUM_LANES*`YSL_PHY_K_W-1:0] phy_tx_k;
      logic [       `YSL_NUM_LANES*`YSL_PHY_W-1:0] phy_rx_data;
      logic [     `YSL_NUM_LANES*`YSL_PHY_K_W-1:0] phy_rx_k;
      logic [     `YSL_NUM_LANES*`YSL_PHY_K_W-1:0] phy_rx_err;
      logic [                `YSL_NUM_LANES-1:0] phy_powerdown;
      logic [                `YSL_NUM_LANES-1:0] sigdet_line;
      logic [                `YSL_NUM_LANES-1:0] active_prev = '0;
      logic [                `YSL_NUM_LANES-1:0] asleep_prev = '0;
      logic [                               3:0] tx_mask_prev = '0;
      logic [                               3:0] rx_mask_prev = '0;
      logic                                      tx_set_change;
      logic                                      link_up_prev = 1'b0;

      ysl_bond u_bond (
          .clk             (clk[side]),
          .rst_n           (rst_n[side]),
          .cg_test_en      (1'b0),
          .link_reset      (link_reset[side]),
          .cfg_lane_en     (lane_en[side]),
          .cfg_wake_timeout(wake_timeout),
          .lanes_want      (want[side]),
          .tx_beat_valid   (tx_beat_valid),
          .tx_beat_data    (tx_beat_data),
          .tx_beat_k       (tx_beat_k),
          .tx_beat_mark    (tx_beat_mark),
          .tx_beat_ready   (tx_beat_ready),
          .bound_req       (bound_req),
          .bound_ack       (bound_ack),
          .lctl_req        (lctl_req),
          .lctl_type       (lctl_type),
          .lctl_mask       (lctl_mask),
          .lctl_sent       (lctl_sent),
          .rx_beat_valid   (rx_beat_valid),
          .rx_beat_data    (rx_beat_data),
          .rx_beat_k       (rx_beat_k),
          .rx_beat_err     (rx_beat_err),
          .rx_break        (rx_break),
          .lctl_rx_valid   (lctl_rx_valid),
          .lctl_rx_type    (lctl_rx_type),
          .lctl_rx_mask    (lctl_rx_mask),
          .ln_tx_valid     (ln_tx_valid),
          .ln_tx_num       (ln_tx_num),
          .ln_tx_data      (ln_tx_data),
          .ln_tx_k         (ln_tx_k),
          .ln_tx_level     (ln_tx_level),
          .ln_rx_avail     (ln_rx_avail),
          .ln_rx_data      (ln_rx_data),
          .ln_rx_k         (ln_rx_k),
          .ln_rx_err       (ln_rx_err),
          .ln_rx_pop       (ln_rx_pop),
          .ln_state        (ln_state),
          .ln_enable       (ln_enable),
          .ln_standby_req  (ln_standby_req),
          .ln_wake_req     (ln_wake_req),
          .ln_line_mode    (ln_line_mode),
          .ln_standby_allow(ln_standby_allow),
          .ln_standby_seen (ln_standby_seen),
          .link_up         (link_up[side]),
          .retry_hold      (retry_hold[side]),
          .tx_mask         (tx_mask[side]),
          .rx_mask         (rx_mask[side]),
          .tx_set_change   (tx_set_change),
          .evt             (evt)
      );

      for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
        localparam int W = `YSL_PHY_W;
        localparam int KW = `YSL_PHY_K_W;

        assign lane_active[side][lane] = (ln_state[lane*`YSL_LS_W+:`YSL_LS_W] == `YSL_LS_ACTIVE);
        assign lane_asleep[side][lane] = (ln_state[lane*`YSL_LS_W+:`YSL_LS_W] == `YSL_LS_STANDBY);

        tb_lane_phy u_phy (
            .tx_clk         (tx_clk[FAR]),
            .tx_on          (tx_rst_n[FAR] && !g_side[FAR].phy_powerdown[lane]),
            .tx_data        (g_side[FAR].phy_tx_data[lane*W+:W]),
            .tx_k           (g_side[FAR].phy_tx_k[lane*KW+:KW]),
            .offset         (offset[side][lane]),
            .delay          (skew[FAR][lane]),
            .err_per_million(0),
            .mark_damage    (mark_damage[side][lane]),
            .rx_data        (phy_rx_data[lane*W+:W]),
            .rx_k           (phy_rx_k[lane*KW+:KW]),
            .rx_err         (phy_rx_err[lane*KW+:KW]),
            .sigdet         (sigdet_line[lane]),
            .injected       (),
            .marks_damaged  (marks_damaged[side][lane])
        );

        ysl_lane #(
            .LANE_ID(2'(lane))
        ) u_lane (
            .clk              (clk[side]),
            .rst_n            (rst_n[side]),
            .tx_lane_clk      (tx_clk[side]),
            .tx_lane_rst_n    (tx_rst_n[side]),
            .rx_lane_clk      (rx_clk[side]),
            .rx_lane_rst_n    (rx_rst_n[side][lane]),
            .cg_test_en       (1'b0),
            .link_reset       (link_reset[side]),
            .link_fresh       (1'b0),
            .cfg_err_threshold(8'd16),
            .enable           (ln_enable[lane]),
            .standby_req      (ln_standby_req[lane]),
            .standby_allow    (ln_standby_allow[lane]),
            .wake_req         (ln_wake_req[lane]),
            .state            (ln_state[lane*`YSL_LS_W+:`YSL_LS_W]),
            .line_mode        (ln_line_mode[lane*3+:3]),
            .standby_seen     (ln_standby_seen[lane]),
            .tx_valid         (ln_tx_valid[lane]),
            .tx_num           (ln_tx_num[lane*3+:3]),
            .tx_data          (ln_tx_data[lane*`YSL_BEAT_W+:`YSL_BEAT_W]),
            .tx_k             (ln_tx_k[lane*`YSL_BEAT_K_W+:`YSL_BEAT_K_W]),
            .tx_level         (ln_tx_level[lane*4+:4]),
            .rx_avail         (ln_rx_avail[lane*3+:3]),
            .rx_data          (ln_rx_data[lane*`YSL_BEAT_W+:`YSL_BEAT_W]),
            .rx_k             (ln_rx_k[lane*`YSL_BEAT_K_W+:`YSL_BEAT_K_W]),
            .rx_err           (ln_rx_err[lane*`YSL_BEAT_WORDS+:`YSL_BEAT_WORDS]),
            .rx_pop           (ln_rx_pop[lane*3+:3]),
            .phy_tx_data      (phy_tx_data[lane*W+:W]),
            .phy_tx_k         (phy_tx_k[lane*KW+:KW]),
            .phy_rx_data      (phy_rx_data[lane*W+:W]),
            .phy_rx_k         (phy_rx_k[lane*KW+:KW]),
            .phy_rx_err       (phy_rx_err[lane*KW+:KW]),
            .phy_powerdown    (phy_powerdown[lane]),
            .phy_ready        (!phy_powerdown[lane]),
            .phy_sigdet       (sigdet_line[lane] && sigdet_hold[side][lane]),
            .evt              ()
        );
      end

      // EPOCHS AND EVENTS
      // Words may be lost only across a lane leaving ACTIVE while it is
      // in a lane set, which starts a new epoch in both directions.
      always @(posedge clk[side]) begin
        active_prev <= lane_active[side];
        for (int lane = 0; lane < LANES; lane++)
          if (rst_n[side] && lane_asleep[side][lane] && !asleep_prev[lane]) sleeps[side][lane]++;
        asleep_prev <= lane_asleep[side];
        if (rst_n[side] && ((active_prev & ~lane_active[side] & (tx_mask[side] | rx_mask[side])) != 0))
          epoch++;
        // With the boundary held, beats striped over the broken set before
        // the switch are lost as well.
        if (rst_n[side] && bound_hold && tx_mask[side] != tx_mask_prev) epoch++;
        if (rst_n[side] && rx_break) breaks[side]++;
        // Every switch of the transmit set while the link stays up is a
        // marker beat, and only such a switch raises tx_set_change.
        if (rst_n[side] && link_up[side] && link_up_prev &&
            ((tx_mask[side] != tx_mask_prev) != tx_set_change))
          fail($sformatf("side %0d TX set %b after %b with tx_set_change %b", side, tx_mask[side],
                         tx_mask_prev, tx_set_change));
        if (rst_n[side] && tx_set_change) set_changes[side]++;
        tx_mask_prev <= tx_mask[side];
        rx_mask_prev <= rx_mask[side];
        link_up_prev <= link_up[side];
        if (rst_n[side] && tx_mask[side] != tx_mask_prev)
          $display("%t side %0d TX set %b", $realtime, side, tx_mask[side]);
        if (rst_n[side] && rx_mask[side] != rx_mask_prev)
          $display("%t side %0d RX set %b", $realtime, side, rx_mask[side]);
        if (rst_n[side] && rx_break) $display("%t side %0d break", $realtime, side);
        if (lctl_rx_valid)
          $display("%t side %0d control %h mask %b", $realtime, side, lctl_rx_type, lctl_rx_mask);
        if (rst_n[side] && evt[`YSL_EV_MARK_ERR]) mark_errors[side]++;
        if (rst_n[side] && evt[`YSL_EV_LINK_LOST]) links_lost[side]++;
      end

      // FRAMER MODEL
      // Beats stay put until taken and are sent only while the link is up.
      // A boundary request stops new beats and is acknowledged from a flop
      // once none is pending. A lane-set control takes the next beat on its
      // own, lctl_sent follows in the next cycle, and lctl_req is ignored in
      // that cycle as the contract allows.
      logic beat_taken = 1'b0;
      logic control_beat = 1'b0;
      logic control_placed = 1'b0;
      int unsigned beats_sent = 0;

      always @(posedge clk[side]) begin
        beat_taken <= tx_beat_valid && tx_beat_ready;
        if (!rst_n[side] || !bound_req || bound_hold) bound_ack <= 1'b0;
        else if (!tx_beat_valid) bound_ack <= 1'b1;
      end

      always @(negedge clk[side]) begin
        logic [35:0] word;
        lctl_sent      = control_placed;
        control_placed = 1'b0;
        if (beat_taken) tx_beat_valid = 1'b0;
        if (!tx_beat_valid && link_up[side] && lctl_req && !lctl_sent && !control_beat) begin
          tx_beat_data   = {{3{NULL_WORD}}, control_word(lctl_type, lctl_mask)};
          tx_beat_k      = {{3{`YSL_K_CTRL}}, `YSL_K_CTRL};
          tx_beat_mark   = 1'b0;
          tx_beat_valid  = 1'b1;
          control_placed = 1'b1;
          control_beat   = 1'b1;
        end else if (!tx_beat_valid && traffic && !quiet[side] && link_up[side] && (!bound_req || bound_hold) &&
                     $urandom_range(99, 0) < 80) begin
          control_beat = 1'b0;
          for (int i = 0; i < 4; i++) begin
            word = make_word(next_seq[side]);
            tx_beat_data[i*32+:32] = word[31:0];
            tx_beat_k[i*4+:4] = word[35:32];
            word_epoch[side][next_seq[side]] = epoch;
            next_seq[side]++;
          end
          tx_beat_mark  = (mark_every == 0) ? ($urandom_range(49, 0) == 0) : (beats_sent % mark_every == 0);
          beats_sent++;
          tx_beat_valid = 1'b1;
        end else if (!tx_beat_valid) begin
          control_beat = 1'b0;
        end
      end

      // BEAT SINK
      always @(negedge clk[side]) begin
        int unsigned        seq;
        logic        [31:0] word;
        logic        [ 3:0] k;
        lctl_rx_valid = 1'b0;
        if (rst_n[side] && rx_beat_valid) begin
          for (int i = 0; i < 4; i++) begin
            word = rx_beat_data[i*32+:32];
            k    = rx_beat_k[i*4+:4];
            if (rx_beat_err[i]) begin
              fail($sformatf("side %0d error word without injected errors", side));
            end else if (k == `YSL_K_CTRL && word == NULL_WORD) begin
              // pad
            end else if (k == `YSL_K_CTRL && word[31:16] == 16'hFFEE && word[7:0] == `YSL_KS_SCW) begin
              lctl_rx_valid = 1'b1;
              lctl_rx_type  = word[15:12];
              lctl_rx_mask  = word[11:8];
              controls_rx[side][word[15:12]]++;
            end else begin
              seq = {8'd0, word[31:8]};
              if (!word_epoch[FAR].exists(seq) || {k, word} != make_word(seq)) begin
                fail($sformatf("side %0d received %h k %b", side, word, k));
              end else if (seq <= last_seq[FAR]) begin
                fail($sformatf("side %0d word %0d after %0d", side, seq, last_seq[FAR]));
              end else begin
                if (seq - last_seq[FAR] - 1 > longest_gap[FAR]) longest_gap[FAR] = seq - last_seq[FAR] - 1;
                if (seq != last_seq[FAR] + 1 && word_epoch[FAR][seq] == last_epoch[FAR]) begin
                  fail($sformatf(
                       "side %0d lost words %0d to %0d in one epoch",
                       side,
                       last_seq[FAR] + 1,
                       seq - 1
                       ));
                end
                last_seq[FAR]   = seq;
                last_epoch[FAR] = word_epoch[FAR][seq];
                delivered[FAR]++;
              end
            end
          end
        end
      end
    end
  endgenerate

  // PHASES
  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk[0]);
  endtask

  task automatic finish_run();
    $display("words delivered %0d and %0d, breaks %0d and %0d, marker errors %0d and %0d",
             delivered[0], delivered[1], breaks[0], breaks[1], mark_errors[0], mark_errors[1]);
    $display("transmit set changes %0d and %0d", set_changes[0], set_changes[1]);
    $display("controls received by side 0: LREQ %0d LACK %0d LFAIL %0d, by side 1: LREQ %0d LACK %0d LFAIL %0d",
             controls_rx[0][8], controls_rx[0][9], controls_rx[0][10], controls_rx[1][8],
             controls_rx[1][9], controls_rx[1][10]);
    if (failures == 0) $display("PASS tb_bond");
    else $display("FAIL tb_bond: %0d failures", failures);
    $finish;
  endtask

  // Both ends up, both masks at the set, and the lanes outside it asleep
  // when asked for.
  task automatic wait_set(string phase, logic [3:0] set, bit sleep_others, int limit = WATCHDOG);
    int waited = 0;
    while (!(link_up[0] && link_up[1] && tx_mask[0] == set && tx_mask[1] == set &&
             rx_mask[0] == set && rx_mask[1] == set &&
             (lane_active[0] & set) == set && (lane_active[1] & set) == set &&
             (!sleep_others || ((lane_asleep[0] & lane_en[0] & ~set) == (lane_en[0] & ~set) &&
                                (lane_asleep[1] & lane_en[1] & ~set) == (lane_en[1] & ~set))))) begin
      @(posedge clk[0]);
      waited++;
      if (waited == limit) begin
        fail($sformatf("%s: set %b not reached after %0d cycles (masks %b %b %b %b, active %b %b)",
                       phase, set, limit, tx_mask[0], rx_mask[0], tx_mask[1], rx_mask[1],
                       lane_active[0], lane_active[1]));
        finish_run();
      end
    end
    $display("%t %s: set %b after %0d cycles", $realtime, phase, set, waited);
  endtask

  // A loss during a change leaves a pair that depends on whether the lane
  // went before or after the switch, so any pair with lane 0 will do.
  task automatic wait_pair(string phase);
    int waited = 0;
    while (!(tx_mask[0] inside {4'b0011, 4'b0101, 4'b1001})) begin
      @(posedge clk[0]);
      waited++;
      if (waited == WATCHDOG) begin
        fail($sformatf("%s: no pair with lane 0 after %0d cycles (mask %b)", phase, WATCHDOG,
                       tx_mask[0]));
        finish_run();
      end
    end
    wait_set(phase, tx_mask[0], 1'b1);
  endtask

  task automatic check_flowing(string phase);
    int unsigned start_count[2];
    start_count = delivered;
    wait_cycles(3000);
    for (int s = 0; s < 2; s++) begin
      if (delivered[s] < start_count[s] + 2000) begin
        fail($sformatf("%s: only %0d words from side %0d", phase, delivered[s] - start_count[s], s));
      end
    end
  endtask

  task automatic drain(string phase);
    bit saved = traffic;
    traffic = 1'b0;
    wait_cycles(1000);
    for (int s = 0; s < 2; s++) begin
      if (last_seq[s] != next_seq[s] - 1) begin
        fail($sformatf("%s: side %0d last word received %0d of %0d sent", phase, s, last_seq[s],
                       next_seq[s] - 1));
      end
    end
    traffic = saved;
  endtask

  // One damaged marker on each of three lanes of side 1 to side 0, with a
  // marker requested every 64 beats: a raised count, a lowered count and a
  // broken check byte. Each must cost one break, and side 0 must realign on
  // the next marker beat, so no more than the words up to it are lost. The
  // lanes that hold their markers meanwhile must not lose that marker.
  task automatic run_marker_damage(string phase, logic [3:0] set);
    localparam int SPACING = 64;
    int lanes[$];
    int lane;
    int unsigned breaks_before;
    int damaged_before;
    int waited;
    for (int i = 0; i < LANES; i++) if (set[i]) lanes.push_back(i);
    mark_every = SPACING;
    marker_damage_on = 1'b1;
    wait_cycles(300);
    for (int mode = 1; mode <= 3; mode++) begin
      lane = lanes[mode%lanes.size()];
      breaks_before = breaks[0];
      longest_gap[1] = 0;
      damaged_before = marks_damaged[0][lane];
      mark_damage[0][lane] = mode;
      waited = 0;
      while (marks_damaged[0][lane] == damaged_before) begin
        @(posedge clk[0]);
        waited++;
        if (waited == WATCHDOG) begin
          fail($sformatf("%s: no marker went out on lane %0d to damage", phase, lane));
          finish_run();
        end
      end
      // Words around the damaged marker may be lost from here on.
      mark_damage[0][lane] = 0;
      epoch++;
      wait_cycles(1500);
      if (breaks[0] != breaks_before + 1) begin
        fail($sformatf("%s: damage %0d on lane %0d gave %0d breaks, one expected", phase, mode, lane,
                       breaks[0] - breaks_before));
      end
      if (longest_gap[1] > 4 * SPACING + 32) begin
        fail($sformatf("%s: damage %0d on lane %0d lost %0d words at once, more than up to the next marker",
                       phase, mode, lane, longest_gap[1]));
      end
      $display("%t %s: damage %0d on lane %0d, %0d words lost", $realtime, phase, mode, lane,
               longest_gap[1]);
    end
    mark_every = 0;
    marker_damage_on = 1'b0;
    wait_set(phase, set, 1'b0);
    check_flowing(phase);
    drain(phase);
  endtask

  // One lane, as the reset values give: lane resets, then link failure.
  task automatic run_one_lane();
    int unsigned breaks_before;
    lane_en = '{4'b0001, 4'b0001};
    wait_set("bring-up", 4'b0001, 1'b0);
    traffic = 1'b1;
    check_flowing("traffic");

    breaks_before = breaks[0];
    wait_cycles($urandom_range(100, 1));
    rx_rst_n[0][0] = 1'b0;
    wait_cycles(10);
    rx_rst_n[0][0] = 1'b1;
    wait_cycles(5);
    if (!link_up[0] || !retry_hold[0]) fail("RX reset: link should hold during re-init");
    wait_set("RX reset", 4'b0001, 1'b0);
    if (breaks[0] == breaks_before) fail("RX reset: no break");
    check_flowing("after RX reset");

    wait_cycles($urandom_range(100, 1));
    tx_rst_n[1] = 1'b0;
    wait_cycles(10);
    tx_rst_n[1] = 1'b1;
    wait_set("TX reset", 4'b0001, 1'b0);
    check_flowing("after TX reset");

    // no lane within the wake timeout, then a link reset
    wake_timeout      = 16'd200;
    sigdet_hold[1][0] = 1'b0;
    wait_cycles(400);
    if (link_up[1] || links_lost[1] == 0) fail("link failure not declared");
    sigdet_hold[1][0] = 1'b1;
    wait_cycles(50);
    if (link_up[1]) fail("link came up without a link reset");
    @(negedge clk[0]);
    link_reset = '{1'b1, 1'b1};
    wait_cycles(16);
    @(negedge clk[0]);
    link_reset   = '{1'b0, 1'b0};
    wake_timeout = 16'd8192;
    wait_set("link reset", 4'b0001, 1'b0);
    check_flowing("after link reset");
    drain("end");
  endtask

  // Four lanes: up and down between one, two and four, failover, loss during
  // a change, the last lane lost while the others sleep, and damaged markers.
  task automatic run_four_lanes();
    int unsigned fails_before;
    int unsigned wait_count;
    int unsigned breaks_before;
    wait_set("bring-up", 4'b0001, 1'b1);
    traffic = 1'b1;
    check_flowing("one lane");

    // STANDBY from the far end on a lane that a request of this end wants.
    // Side 1 commits lane 1 alone, forced, and side 0 asks for lanes 0 and 1:
    // first with lane 1 asleep, so that side 1 sends STANDBY as soon as the
    // request has woken it, then with lane 1 awake and unused at both ends and
    // the commitment crossing the request. Both ends must end up on the pair
    // without a break.
    for (int crossing = 0; crossing < 2; crossing++) begin
      breaks_before = breaks[0] + breaks[1];
      if (crossing) begin
        force g_side[0].g_lane[1].u_lane.standby_req = 1'b0;
        force g_side[1].g_lane[1].u_lane.standby_req = 1'b0;
        force g_side[0].g_lane[1].u_lane.wake_req = 1'b1;
        wait_cycles(4);
        release g_side[0].g_lane[1].u_lane.wake_req;
        wait_cycles(1500);
        if (!lane_active[0][1] || !lane_active[1][1]) fail("far standby: lane 1 not awake");
        want[0] = 3'd2;
        wait_cycles(1);
        release g_side[0].g_lane[1].u_lane.standby_req;
      end else begin
        want[0] = 3'd2;
      end
      force g_side[1].g_lane[1].u_lane.standby_req = 1'b1;
      begin
        int waited = 0;
        while (g_side[1].ln_line_mode[5:3] != `YSL_TXM_STANDBY) begin
          wait_cycles(1);
          waited++;
          if (waited == WATCHDOG) begin
            fail("far standby: side 1 never committed lane 1");
            finish_run();
          end
        end
      end
      release g_side[1].g_lane[1].u_lane.standby_req;
      wait_set(crossing ? "far standby crossing a request" : "far standby on a woken lane", 4'b0011, 1'b1);
      if (breaks[0] + breaks[1] != breaks_before) fail("far standby: a receiver broke");
      check_flowing("far standby");
      want[0] = 3'd1;
      wait_set("far standby, back to one", 4'b0001, 1'b1);
    end

    // one end asks for two lanes, the other follows
    want[0] = 3'd2;
    wait_set("up to two", 4'b0011, 1'b1);
    check_flowing("two lanes");

    want = '{3'd4, 3'd4};
    wait_set("up to four", 4'b1111, 1'b0);
    check_flowing("four lanes");

    // down needs both ends, so one asking alone changes nothing
    want[0] = 3'd2;
    wait_cycles(6000);
    if (tx_mask[0] != 4'b1111) fail("down to two without the partner's agreement");
    want[1] = 3'd2;
    wait_set("down to two", 4'b0011, 1'b1);
    check_flowing("two lanes again");
    drain("two lanes");

    // failover from four: lane 2 of side 1 loses its signal
    want = '{3'd4, 3'd4};
    wait_set("up to four again", 4'b1111, 1'b0);
    fails_before = controls_rx[0][10] + controls_rx[1][10];
    sigdet_hold[1][2] = 1'b0;
    wait_set("failover from four", 4'b0011, 1'b0);
    if (controls_rx[0][10] + controls_rx[1][10] == fails_before) fail("failover sent no LFAIL");
    check_flowing("after failover");
    sigdet_hold[1][2] = 1'b1;
    wait_set("four after repair", 4'b1111, 1'b0);
    check_flowing("four after repair");
    drain("after failover");

    // failover with no frame boundary in sight: the next marker that falls
    // due carries the switch, and the far end realigns on it
    bound_hold = 1'b1;
    fails_before = controls_rx[0][10] + controls_rx[1][10];
    sigdet_hold[0][3] = 1'b0;
    wait_set("failover on a due marker", 4'b0011, 1'b0, 4000);

    // LFAIL follows the switching marker, so it may still be on its way
    wait_count = 0;
    while ((controls_rx[0][10] + controls_rx[1][10] == fails_before) && (wait_count < 200)) begin
      wait_cycles(1);
      wait_count++;
    end
    if (controls_rx[0][10] + controls_rx[1][10] == fails_before) fail("held failover sent no LFAIL");
    check_flowing("after the held failover");
    bound_hold = 1'b0;
    sigdet_hold[0][3] = 1'b1;
    wait_set("four after the held failover", 4'b1111, 1'b0);
    check_flowing("four after the held failover");
    drain("after the held failover");

    // A lane of the set disabled at one end: both transmitters move off it
    // at frame boundaries, no receiver breaks, no word is lost, and the
    // lane turns off. Enabled again, it rejoins the set.
    breaks_before = breaks[0] + breaks[1];
    lane_en[0] = 4'b1011;
    wait_set("lane 2 disabled", 4'b0011, 1'b0);
    wait_cycles(200);
    if (breaks[0] + breaks[1] != breaks_before) fail("disabling a lane of the set caused a break");
    if (g_side[0].ln_enable[2] || lane_active[0][2]) fail("disabled lane 2 still on");
    check_flowing("lane 2 disabled");
    drain("lane 2 disabled");
    lane_en[0] = 4'b1111;
    wait_set("lane 2 enabled again", 4'b1111, 1'b0);
    check_flowing("lane 2 enabled again");
    drain("lane 2 enabled again");

    // a lane lost while the set grows from one to two
    want = '{3'd1, 3'd1};
    wait_set("down to one", 4'b0001, 1'b1);
    want[0] = 3'd2;
    wait_cycles($urandom_range(300, 20));
    sigdet_hold[0][1] = 1'b0;
    wait_cycles(3000);
    if (!link_up[0] || !link_up[1]) fail("link lost during a change");
    check_flowing("lane lost during a change");
    sigdet_hold[0][1] = 1'b1;
    wait_pair("two after the lost change");
    check_flowing("two after the lost change");
    drain("lost change");

    // the last lane lost while the others sleep: wake one and keep going
    want = '{3'd1, 3'd1};
    wait_set("one lane to lose", 4'b0001, 1'b1);
    sigdet_hold[1][0] = 1'b0;
    wait_cycles(20);
    if (!link_up[1]) fail("last lane lost: link should hold");
    wait_set("wake after the last lane", 4'b0010, 1'b0);
    if (links_lost[0] + links_lost[1] != 0) fail("last lane lost: link failure declared");
    check_flowing("after the wake");
    sigdet_hold[1][0] = 1'b1;
    drain("after the wake");

    // The only lane of the set disabled at one end: the lowest lane asleep
    // is woken and both ends move to it in order.
    wait_set("one lane to disable", 4'b0010, 1'b1);
    breaks_before = breaks[0] + breaks[1];
    lane_en[0] = 4'b1101;
    wait_set("only lane disabled", 4'b0001, 1'b0);
    wait_cycles(200);
    if (breaks[0] + breaks[1] != breaks_before) fail("disabling the only lane caused a break");
    if (g_side[0].ln_enable[1] || lane_active[0][1]) fail("disabled lane 1 still on");
    if (links_lost[0] + links_lost[1] != 0) fail("disabling the only lane lost the link");
    check_flowing("only lane disabled");
    lane_en[0] = 4'b1111;
    drain("only lane disabled");

    want = '{3'd4, 3'd4};
    wait_set("four for damaged markers", 4'b1111, 1'b0);
    run_marker_damage("damaged markers on four lanes", 4'b1111);
    want = '{3'd2, 3'd2};
    wait_set("two for damaged markers", 4'b0011, 1'b1);
    run_marker_damage("damaged markers on two lanes", 4'b0011);
  endtask

  // The first set after a link reset or rst_n is the lowest enabled lane
  // that is ACTIVE, in both directions. Lane 0 cut at both ends, then a link
  // reset; then rst_n with LANE_EN 1110 written after one end's reset and
  // before the other end's.
  task automatic run_first_set();
    want = '{3'd1, 3'd1};
    wait_set("one lane before the cut", 4'b0001, 1'b1);
    sigdet_hold[0][0] = 1'b0;
    sigdet_hold[1][0] = 1'b0;
    wait_set("failover off the cut lane", 4'b0010, 1'b0);
    drain("failover off the cut lane");

    traffic = 1'b0;
    wait_cycles(100);
    @(negedge clk[0]);
    link_reset = '{1'b1, 1'b1};
    wait_cycles(16);
    @(negedge clk[0]);
    link_reset = '{1'b0, 1'b0};
    wait_set("link reset with lane 0 cut", 4'b0010, 1'b0);
    traffic = 1'b1;
    check_flowing("after the link reset with lane 0 cut");
    drain("after the link reset with lane 0 cut");

    traffic = 1'b0;
    wait_cycles(100);
    sigdet_hold[0][0] = 1'b1;
    sigdet_hold[1][0] = 1'b1;
    rst_n = '{1'b0, 1'b0};
    wait_cycles(20);
    rst_n[0] = 1'b1;
    wait_cycles(30);
    lane_en = '{4'b1110, 4'b1110};
    wait_cycles(500);
    rst_n[1] = 1'b1;
    wait_set("LANE_EN written after rst_n", 4'b0010, 1'b0);
    if (lane_active[0][0] || lane_active[1][0]) fail("disabled lane 0 active");
    traffic = 1'b1;
    check_flowing("after LANE_EN written after rst_n");
    drain("end of the first sets");
  endtask


  task automatic wait_until_up(string phase);
    int waited = 0;
    while (!(link_up[0] && link_up[1])) begin
      @(posedge clk[0]);
      waited++;
      if (waited == WATCHDOG) begin
        fail($sformatf("%s: link not up after %0d cycles", phase, WATCHDOG));
        finish_run();
      end
    end
  endtask

  task automatic link_reset_both();
    @(negedge clk[0]);
    link_reset = '{1'b1, 1'b1};
    wait_cycles(16);
    @(negedge clk[0]);
    link_reset = '{1'b0, 1'b0};
  endtask

  // Cycles until side 1 commits the lane to standby, by its own vote or by
  // answering the vote of side 0, counted on side 1's clock.
  task automatic time_commit(string phase, int lane, int low, int high);
    int waited = 0;
    while (g_side[1].ln_line_mode[lane*3+:3] != `YSL_TXM_STANDBY) begin
      @(posedge clk[1]);
      waited++;
      if (waited == 4 * high) begin
        fail($sformatf("%s: lane %0d not committed to standby after %0d cycles", phase, lane, waited));
        return;
      end
    end
    if (waited < low || waited > high) begin
      fail($sformatf("%s: lane %0d committed to standby after %0d cycles, expected %0d to %0d",
                     phase, lane, waited, low, high));
    end
    $display("%t %s: lane %0d committed to standby after %0d cycles", $realtime, phase, lane, waited);
  endtask

  // The standby vote waits 64 cycles on a lane that its end has used and
  // 512 on one that the far end woke. Lane 3 is woken at side 0 by a forced
  // request that its bond does not see, so neither end has used it. Then
  // lane 1 leaves a pair that both ends used.
  task automatic run_vote_wait();
    lane_en = '{4'b1111, 4'b1111};
    want = '{3'd1, 3'd1};
    wait_set("one lane before the far wake", 4'b0010, 1'b1);
    force g_side[0].g_lane[3].u_lane.wake_req = 1'b1;
    wait_cycles(4);
    release g_side[0].g_lane[3].u_lane.wake_req;
    while (!lane_active[1][3]) @(posedge clk[1]);
    time_commit("lane woken by the far end", 3, 64 + 512 - 16, 64 + 512 + 32);
    wait_set("woken lane asleep again", 4'b0010, 1'b1);

    want = '{3'd2, 3'd2};
    wait_set("pair for the vote", 4'b0011, 1'b1);
    want = '{3'd1, 3'd1};
    while ((tx_mask[1] | rx_mask[1]) != 4'b0001) @(posedge clk[1]);
    time_commit("lane left by both sets", 1, 0, 64 + 32);
    wait_set("one lane after the vote", 4'b0001, 1'b1);
    check_flowing("after the votes");
    drain("after the votes");
  endtask

  // Lane 0 becomes ACTIVE late at side 0 only, so that side 0 takes lane 1
  // as its first set and side 1 takes lane 0. Each receiver follows the
  // other, and the end with the larger mask must move onto lane 0 so that
  // lane 1 can sleep.
  task automatic run_first_sets_apart();
    int waited = 0;
    traffic = 1'b0;
    wait_cycles(100);
    force g_side[0].u_bond.lane_active_reg[0] = 1'b0;
    link_reset_both();
    wait_until_up("first sets apart");
    if (tx_mask[0] != 4'b0010 || tx_mask[1] != 4'b0001)
      fail($sformatf("first sets apart: case not reached, TX sets %b and %b", tx_mask[0], tx_mask[1]));
    // words from side 0 before the first marker on lane 1 reaches side 1 are lost
    epoch++;
    mark_every = 16;
    quiet[1]   = 1'b1;
    traffic    = 1'b1;
    wait_cycles(100);
    release g_side[0].u_bond.lane_active_reg[0];
    wait_cycles(10);
    quiet[1] = 1'b0;
    wait_set("first sets apart brought in line", 4'b0001, 1'b1, 6000);
    mark_every = 0;
    if (links_lost[0] + links_lost[1] != 0) fail("first sets apart: link failure declared");
    check_flowing("after the sets were brought in line");
    drain("after the sets were brought in line");
  endtask

  // Side 0 has lane 0 alone and side 1 lanes 0 and 1, link up on lane 0.
  // Side 0 then enables lane 1 in place of lane 0. Side 1 commits lane 1 to
  // standby when its lane 1 becomes ACTIVE (variant 0), while side 0 waits
  // for its frame boundary to switch onto it (1), or just after side 0 has
  // switched onto it (2). Lane 1 sleeps and side 0 must wake it again and
  // move both ends to it without a link failure.
  task automatic run_lost_target(int variant);
    string phase = $sformatf("far commitment of the new lane, variant %0d", variant);
    int waited = 0;
    int unsigned lost_before = links_lost[0] + links_lost[1];
    int unsigned sleeps_before;
    int unsigned breaks_before;
    traffic = 1'b0;
    wait_cycles(100);
    lane_en = '{4'b0001, 4'b0011};
    want = '{3'd1, 3'd1};
    wait_cycles(20);
    link_reset_both();
    wait_set({phase, ", start"}, 4'b0001, 1'b0);
    traffic = 1'b1;
    wait_cycles(500);

    sleeps_before = sleeps[0][1];
    breaks_before = breaks[0] + breaks[1];
    lane_en[0] = 4'b0010;
    if (variant == 1) bound_hold = 1'b1;
    while (!((variant == 0) ? lane_active[1][1] :
             (variant == 1) ? g_side[0].bound_req : (tx_mask[0] == 4'b0010))) begin
      @(posedge clk[1]);
      waited++;
      if (waited == WATCHDOG) begin
        fail({phase, ": case not reached"});
        finish_run();
      end
    end
    force g_side[1].g_lane[1].u_lane.standby_req = 1'b1;
    while (g_side[1].ln_line_mode[5:3] != `YSL_TXM_STANDBY) @(posedge clk[1]);
    release g_side[1].g_lane[1].u_lane.standby_req;
    wait_cycles(20);
    bound_hold = 1'b0;
    // well within WAKE_TIMEOUT, after which lane 0 would be turned off anyway
    wait_set(phase, 4'b0010, 1'b0, 4000);
    if (links_lost[0] + links_lost[1] != lost_before) fail({phase, ": link failure declared"});
    if (sleeps[0][1] == sleeps_before) fail({phase, ": case not reached, lane 1 never slept"});
    // Before the switch lane 1 carries nothing, so only variant 2 may break.
    if (variant != 2 && breaks[0] + breaks[1] != breaks_before) fail({phase, ": a receiver broke"});
    check_flowing(phase);
    drain(phase);
  endtask

  // Lanes 0 and 1 in use and lane 3 woken and committed to standby at both
  // ends, then both ends ask for four lanes. The change waits for lane 3 to
  // sleep, must wake it at once and must keep lane 2, which it has woken,
  // out of standby until the four-lane set is reached.
  task automatic run_committed_target();
    string phase = "committed lane in a change";
    int waited = 0;
    int unsigned sleeps_before;
    traffic = 1'b0;
    wait_cycles(100);
    lane_en = '{4'b1111, 4'b1111};
    want = '{3'd2, 3'd2};
    wait_cycles(20);
    link_reset_both();
    wait_set({phase, ", start"}, 4'b0011, 1'b1);
    traffic = 1'b1;
    wait_cycles(500);

    force g_side[0].g_lane[3].u_lane.wake_req = 1'b1;
    wait_cycles(4);
    release g_side[0].g_lane[3].u_lane.wake_req;
    while (!(lane_active[0][3] && lane_active[1][3])) begin
      @(posedge clk[0]);
      waited++;
      if (waited == WATCHDOG) begin
        fail({phase, ": lane 3 not woken"});
        finish_run();
      end
    end
    wait_cycles(100);
    force g_side[0].g_lane[3].u_lane.standby_req = 1'b1;
    force g_side[1].g_lane[3].u_lane.standby_req = 1'b1;
    while (g_side[0].ln_line_mode[11:9] != `YSL_TXM_STANDBY ||
           g_side[1].ln_line_mode[11:9] != `YSL_TXM_STANDBY)
      @(posedge clk[0]);
    release g_side[0].g_lane[3].u_lane.standby_req;
    release g_side[1].g_lane[3].u_lane.standby_req;
    sleeps_before = sleeps[0][2] + sleeps[1][2];
    want = '{3'd4, 3'd4};

    waited = 0;
    while (!lane_asleep[0][3]) begin
      @(posedge clk[0]);
      waited++;
      if (waited == WATCHDOG) begin
        fail({phase, ": lane 3 never slept"});
        finish_run();
      end
    end
    if (g_side[0].u_bond.u_ctrl.op_reg != 3'd1)
      fail({phase, ": case not reached, no change waiting when lane 3 slept"});
    waited = 0;
    while (!g_side[0].ln_wake_req[3] && waited < 1000) begin
      @(posedge clk[0]);
      waited++;
    end
    if (waited > 16) fail($sformatf("%s: lane 3 woken %0d cycles after it slept", phase, waited));
    wait_set(phase, 4'b1111, 1'b0, 6000);
    if (sleeps[0][2] + sleeps[1][2] != sleeps_before) fail({phase, ": lane 2 slept during the change"});
    check_flowing(phase);
    drain(phase);
  endtask

  initial begin
    int unsigned seed;
    int          lanes;
    int          lane_skew;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("lanes=%d", lanes)) lanes = 1;
    if (!$value$plusargs("skew=%d", lane_skew)) lane_skew = 0;

    // Skew is given in lane clock cycles of two words each, on lane 1 and
    // on lane 3 at half of it.
    for (int s = 0; s < 2; s++) begin
      skew[s][1] = lane_skew;
      skew[s][3] = lane_skew / 2;
    end

    wait_cycles(10);
    rst_n    = '{1'b1, 1'b1};
    tx_rst_n = '{1'b1, 1'b1};
    rx_rst_n = '{'1, '1};
    if (lanes == 1) begin
      run_one_lane();
    end else begin
      run_four_lanes();
      run_first_set();
      run_vote_wait();
      run_first_sets_apart();
      for (int variant = 0; variant < 3; variant++) run_lost_target(variant);
      run_committed_target();
    end
    if (lanes == 1 && mark_errors[0] + mark_errors[1] != 0) fail("marker errors on one lane");
    finish_run();
  end

endmodule
