// Two lanes back to back through the PHY model, with resets, stopped clocks and code errors.
`timescale 1ns / 1ps
`include "ysl_defs.vh"
module tb_lane;

  localparam int WATCHDOG = 40000;  // core cycles allowed for any phase to finish
  localparam int ACTIVE_STATE = `YSL_LS_ACTIVE;
  localparam int unsigned DROPPED = 32'hFFFF_FFFF;  // epoch of a word written to a lane not ACTIVE
  localparam int ERR_THRESHOLD = 16;

  // CLOCKS
  // Side 1 runs its core clock about 96 ppm slow and its lane TX clock about
  // 94 ppm slow. Each recovered clock is the far end's TX clock, delayed.
  realtime core_half[2] = '{5.208, 5.2085};
  realtime lane_half[2] = '{6.4, 6.4006};
  logic    clk[2] = '{1'b0, 1'b0};
  logic    tx_clk[2] = '{1'b0, 1'b0};
  logic    rec_raw[2];
  logic    rec_run[2] = '{1'b1, 1'b1};
  logic    rx_clk[2];

  always #(core_half[0]) clk[0] = ~clk[0];
  always #(core_half[1]) clk[1] = ~clk[1];
  always #(lane_half[0]) tx_clk[0] = ~tx_clk[0];
  always #(lane_half[1]) tx_clk[1] = ~tx_clk[1];
  assign #1.3 rec_raw[0] = tx_clk[1];
  assign #1.3 rec_raw[1] = tx_clk[0];

  // CONTROLS
  logic rst_n[2] = '{1'b0, 1'b0};
  logic tx_rst_n[2] = '{1'b0, 1'b0};
  logic rx_rst_n[2] = '{1'b0, 1'b0};
  logic link_reset[2] = '{1'b0, 1'b0};
  logic link_fresh[2] = '{1'b0, 1'b0};
  logic link_up[2] = '{1'b0, 1'b0};
  bit reset_request[2] = '{1'b0, 1'b0};  // a link reset asked for by the sequence
  int link_resets[2] = '{0, 0};
  logic standby_req[2] = '{1'b0, 1'b0};
  logic standby_allow[2] = '{1'b1, 1'b1};
  logic wake_req[2] = '{1'b0, 1'b0};
  logic sigdet_hold[2] = '{1'b1, 1'b1};  // forced low by a test
  int offset[2] = '{1, 3};
  int cable_delay = 0;  // lane clock cycles each way
  int err_rate[2] = '{0, 0};
  int err_run[2] = '{0, 0};  // recovered-clock cycles left with one byte flagged
  bit cut_request[2] = '{1'b0, 1'b0};  // darken the line into this side at once
  int cut_after[2] = '{-1, -1};  // or at the far end's STANDBY word after this many
  bit cut_release[2] = '{1'b0, 1'b0};
  bit clock_needs_signal = 1'b0;  // recovered clocks stop without signal detect
  bit traffic = 1'b0;
  int load = 70;

  // LANE PORTS
  logic [`YSL_LS_W-1:0] state[2];
  logic standby_seen[2];
  logic tx_valid[2];
  logic [2:0] tx_num[2];
  logic [`YSL_BEAT_W-1:0] tx_data[2];
  logic [`YSL_BEAT_K_W-1:0] tx_k[2];
  logic [3:0] tx_level[2];
  logic [2:0] rx_avail[2];
  logic [`YSL_BEAT_W-1:0] rx_data[2];
  logic [`YSL_BEAT_K_W-1:0] rx_k[2];
  logic [`YSL_BEAT_WORDS-1:0] rx_err[2];
  logic [2:0] rx_pop[2];
  logic [`YSL_PHY_W-1:0] phy_tx_data[2];
  logic [`YSL_PHY_K_W-1:0] phy_tx_k[2];
  logic [`YSL_PHY_W-1:0] phy_rx_data[2];
  logic [`YSL_PHY_K_W-1:0] phy_rx_k[2];
  logic [`YSL_PHY_K_W-1:0] phy_rx_err[2];
  logic [`YSL_PHY_K_W-1:0] forced_err[2] = '{'0, '0};
  logic phy_powerdown[2];
  logic phy_ready[2];
  logic sigdet_line[2];
  logic phy_sigdet[2];
  logic [`YSL_EVT_LANE_W-1:0] evt[2];
  int injected[2];

  // SCOREBOARD STATE, per direction named by its sender
  int unsigned next_seq[2] = '{1, 1};
  int unsigned epoch[2] = '{0, 0};
  int unsigned word_epoch[2][int unsigned];
  int unsigned last_seq[2] = '{0, 0};
  int unsigned last_epoch[2] = '{0, 0};
  bit err_since_good[2] = '{1'b0, 1'b0};
  int unsigned delivered[2] = '{0, 0};
  int unsigned error_words[2] = '{0, 0};
  int unsigned gaps[2] = '{0, 0};
  int unsigned event_count[2][`YSL_EVT_LANE_W];
  int failures = 0;
  int min_words = 1000;

  function automatic logic [35:0] make_word(int unsigned seq);
    logic [7:0] symbols[5] = '{8'h1C, 8'hFB, 8'hFD, 8'h5C, 8'h3C};
    logic [7:0] mix;
    mix = 8'(seq * 8'd37 + 8'd11);
    if (mix[2:0] == 3'd0) begin
      return {`YSL_K_CTRL, seq[23:0], symbols[mix[7:3]%5]};
    end
    return {`YSL_K_DATA, seq[23:0], mix};
  endfunction

  task automatic fail(string message);
    $display("%t FAIL %s", $realtime, message);
    failures++;
  endtask

  genvar side;
  generate
    for (side = 0; side < 2; side++) begin : g_side
      localparam int FAR = 1 - side;

      // A stopped recovered clock stops while low
      logic rec_enable = 1'b1;
      int   power_count = 0;

      always @(negedge rec_raw[side])
        rec_enable <= rec_run[side] && !(clock_needs_signal && !phy_sigdet[side]);
      assign rx_clk[side] = rec_raw[side] & rec_enable;

      tb_lane_phy u_phy (
          .tx_clk         (tx_clk[FAR]),
          .tx_on          (tx_rst_n[FAR] && !phy_powerdown[FAR]),
          .tx_data        (phy_tx_data[FAR]),
          .tx_k           (phy_tx_k[FAR]),
          .offset         (offset[side]),
          .delay          (cable_delay),
          .err_per_million(err_rate[side]),
          .mark_damage    (0),
          .rx_data        (phy_rx_data[side]),
          .rx_k           (phy_rx_k[side]),
          .rx_err         (phy_rx_err[side]),
          .sigdet         (sigdet_line[side]),
          .injected       (injected[side]),
          .marks_damaged  ()
      );

      // LINE CUT
      // The line into this side goes dark from one byte of the far end's
      // word stream on, as when the far end powers down mid-word. Dark bytes
      // are code errors, and signal detect drops with the first dark cycle.
      longint          far_cycle = 0;
      longint          cut_from = -1;  // first dark byte of the far stream
      int              standby_passed = 0;
      logic     [ 7:0] dark_bytes = '0;
      logic     [63:0] dark_data;

      always @(posedge tx_clk[FAR]) begin
        if (cut_release[side]) begin
          cut_from = -1;
          standby_passed = 0;
        end else if (cut_from < 0 && cut_request[side]) begin
          cut_from = 8 * (far_cycle - cable_delay);
        end else if (cut_from < 0 && cut_after[side] >= 0 && tx_rst_n[FAR] &&
                     !phy_powerdown[FAR]) begin
          for (int n = 0; n < 2; n++) begin
            if (cut_from < 0 && phy_tx_k[FAR][n*4+:4] == `YSL_K_CTRL &&
                phy_tx_data[FAR][n*32+:8] == `YSL_KS_LANE &&
                phy_tx_data[FAR][n*32+8+:8] == `YSL_LW_STANDBY) begin
              if (standby_passed == cut_after[side]) cut_from = 8 * far_cycle + 4 * n;
              standby_passed++;
            end
          end
        end
        for (int i = 0; i < 8; i++) begin
          dark_bytes[i] <= (cut_from >= 0) &&
              (8 * (far_cycle - cable_delay) + i - offset[side] >= cut_from);
        end
        far_cycle++;
      end

      always_comb begin
        for (int i = 0; i < 8; i++) dark_data[i*8+:8] = {8{dark_bytes[i]}};
      end

      assign phy_sigdet[side] = sigdet_line[side] && sigdet_hold[side] && !(&dark_bytes);

      // A run of code errors flags one random byte in each of err_run
      // consecutive recovered-clock cycles
      always @(negedge rx_clk[side]) begin
        if (err_run[side] != 0) begin
          forced_err[side] <= 8'd1 << $urandom_range(7, 0);
          err_run[side]    <= err_run[side] - 1;
        end else begin
          forced_err[side] <= '0;
        end
      end

      ysl_lane #(
          .LANE_ID(2'd0)
      ) u_lane (
          .clk              (clk[side]),
          .rst_n            (rst_n[side]),
          .tx_lane_clk      (tx_clk[side]),
          .tx_lane_rst_n    (tx_rst_n[side]),
          .rx_lane_clk      (rx_clk[side]),
          .rx_lane_rst_n    (rx_rst_n[side]),
          .cg_test_en       (1'b0),
          .link_reset       (link_reset[side]),
          .link_fresh       (link_fresh[side]),
          .cfg_err_threshold(8'(ERR_THRESHOLD)),
          .enable           (1'b1),
          .standby_req      (standby_req[side]),
          .standby_allow    (standby_allow[side]),
          .wake_req         (wake_req[side]),
          .state            (state[side]),
          .line_mode        (),
          .standby_seen     (standby_seen[side]),
          .tx_valid         (tx_valid[side]),
          .tx_num           (tx_num[side]),
          .tx_data          (tx_data[side]),
          .tx_k             (tx_k[side]),
          .tx_level         (tx_level[side]),
          .rx_avail         (rx_avail[side]),
          .rx_data          (rx_data[side]),
          .rx_k             (rx_k[side]),
          .rx_err           (rx_err[side]),
          .rx_pop           (rx_pop[side]),
          .phy_tx_data      (phy_tx_data[side]),
          .phy_tx_k         (phy_tx_k[side]),
          .phy_rx_data      (phy_rx_data[side] & ~dark_data),
          .phy_rx_k         (phy_rx_k[side] & ~dark_bytes),
          .phy_rx_err       (phy_rx_err[side] | forced_err[side] | dark_bytes),
          .phy_powerdown    (phy_powerdown[side]),
          .phy_ready        (phy_ready[side]),
          .phy_sigdet       (phy_sigdet[side]),
          .evt              (evt[side])
      );

      // PHY READY
      // Ready 20 lane clocks after power-up, low while powered down.
      always @(posedge tx_clk[side]) begin
        if (phy_powerdown[side]) begin
          power_count     <= 0;
          phy_ready[side] <= 1'b0;
        end else begin
          if (power_count < 20) power_count <= power_count + 1;
          phy_ready[side] <= (power_count >= 20);
        end
      end

      // LINK CONTROL
      // What ysl_mgmt and ysl_bond do with a single lane: the link is up from
      // the cycle after the lane reaches ACTIVE until a link reset, the fresh
      // flag is up from rst_n or a link reset until the link is up, and a
      // FRESH_RX event while the link is up and not fresh starts a link
      // reset of 16 cycles, as does a request of the sequence.
      int reset_left = 0;

      always @(posedge clk[side]) begin
        if (!rst_n[side]) begin
          reset_left       <= 0;
          link_reset[side] <= 1'b0;
          link_fresh[side] <= 1'b1;
          link_up[side]    <= 1'b0;
        end else if (reset_left != 0) begin
          reset_left       <= reset_left - 1;
          link_reset[side] <= (reset_left != 1);
        end else if (reset_request[side] ||
                     (link_up[side] && !link_fresh[side] && evt[side][`YSL_EV_LN_FRESH_RX])) begin
          reset_left       <= 16;
          link_reset[side] <= 1'b1;
          link_fresh[side] <= 1'b1;
          link_up[side]    <= 1'b0;
          link_resets[side]++;
          $display("%t side %0d link reset %0d", $realtime, side, link_resets[side]);
        end else if (!link_up[side]) begin
          link_up[side] <= (state[side] == ACTIVE_STATE);
        end else begin
          link_fresh[side] <= 1'b0;
        end
      end

      // EPOCHS
      // Leaving ACTIVE at either end starts a new epoch in both directions.
      // Words may be lost only across an epoch change or a code error.
      logic [`YSL_LS_W-1:0] state_prev = '0;

      always @(posedge clk[side]) begin
        state_prev <= state[side];
        if (state_prev == ACTIVE_STATE && state[side] != ACTIVE_STATE) begin
          epoch[0]++;
          epoch[1]++;
        end
        for (int bit_index = 0; bit_index < `YSL_EVT_LANE_W; bit_index++) begin
          if (evt[side][bit_index]) event_count[side][bit_index]++;
        end
      end

      // SENDER
      // Decided on the falling edge from the levels of this cycle.
      always @(negedge clk[side]) begin
        int          num;
        logic [35:0] word;
        tx_valid[side] = 1'b0;
        tx_num[side]   = 3'd0;
        tx_data[side]  = '0;
        tx_k[side]     = '0;
        if (traffic && $urandom_range(99, 0) < load) begin
          case ($urandom_range(
              2, 0
          ))
            0: num = 1;
            1: num = 2;
            default: num = 4;
          endcase
          if (2 * int'(tx_level[side]) + num <= 26) begin
            for (int i = 0; i < num; i++) begin
              word = make_word(next_seq[side]);
              tx_data[side][i*32+:32] = word[31:0];
              tx_k[side][i*4+:4] = word[35:32];
              word_epoch[side][next_seq[side]] = (state[side] == ACTIVE_STATE) ? epoch[side] :
                  DROPPED;
              next_seq[side]++;
            end
            tx_valid[side] = 1'b1;
            tx_num[side]   = 3'(num);
          end
        end
      end

      // RECEIVER
      // Words travel from the far end to this side, so the direction is the
      // far end's. The lane takes rst_n through its copies a cycle later, so
      // the head empties in the second cycle of rst_n.
      int reset_cycles = 0;

      always @(posedge clk[side]) reset_cycles <= rst_n[side] ? 0 : reset_cycles + 1;

      always @(negedge clk[side]) begin
        int                 num;
        int unsigned        seq;
        logic        [35:0] expect_word;
        logic        [31:0] word;
        logic        [ 3:0] k;
        num = (rx_avail[side] == 0) ? 0 : $urandom_range(int'(rx_avail[side]), 0);
        if (!rst_n[side] && reset_cycles >= 2 && rx_avail[side] != 0)
          fail($sformatf("side %0d offers words in reset", side));
        for (int i = 0; i < num; i++) begin
          word = rx_data[side][i*32+:32];
          k    = rx_k[side][i*4+:4];
          if (k == `YSL_K_CTRL && word[7:0] == `YSL_KS_LANE) begin
            fail($sformatf("side %0d received lane word %h", side, word));
          end else if (rx_err[side][i]) begin
            error_words[FAR]++;
            err_since_good[FAR] = 1'b1;
          end else begin
            seq = {8'd0, word[31:8]};
            expect_word = make_word(seq);
            if (!word_epoch[FAR].exists(seq)) begin
              fail($sformatf("side %0d received unsent word %h k %b", side, word, k));
            end else if (word_epoch[FAR][seq] == DROPPED) begin
              fail($sformatf("side %0d received word %0d written while not ACTIVE", side, seq));
            end else if ({k, word} != expect_word) begin
              fail($sformatf("side %0d word %0d is %h k %b", side, seq, word, k));
            end else if (seq <= last_seq[FAR]) begin
              fail($sformatf("side %0d word %0d after %0d", side, seq, last_seq[FAR]));
            end else begin
              if (seq != last_seq[FAR] + 1) begin
                gaps[FAR]++;
                if (!err_since_good[FAR] && word_epoch[FAR][seq] == last_epoch[FAR]) begin
                  fail($sformatf(
                       "side %0d lost words %0d to %0d in one epoch",
                       side,
                       last_seq[FAR] + 1,
                       seq - 1
                       ));
                end
              end
              last_seq[FAR]       = seq;
              last_epoch[FAR]     = word_epoch[FAR][seq];
              err_since_good[FAR] = 1'b0;
              delivered[FAR]++;
            end
          end
        end
        rx_pop[side] = 3'(num);
      end

      // TX RESET OUTPUT
      logic tx_reset_seen = 1'b0;

      always @(posedge tx_clk[side]) begin
        tx_reset_seen <= !tx_rst_n[side];
        if (!tx_rst_n[side] && tx_reset_seen &&
            (phy_tx_data[side] != '0 || phy_tx_k[side] != '0)) begin
          fail($sformatf("side %0d drives the PHY in TX reset", side));
        end
      end
    end
  endgenerate

  // PHASE HELPERS
  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk[0]);
  endtask

  task automatic wait_active(string phase);
    int waited = 0;
    while (!(state[0] == ACTIVE_STATE && state[1] == ACTIVE_STATE)) begin
      @(posedge clk[0]);
      waited++;
      if (waited == WATCHDOG) begin
        fail($sformatf(
             "%s: lanes not ACTIVE after %0d cycles (states %0d %0d)",
             phase,
             WATCHDOG,
             state[0],
             state[1]
             ));
        finish_run();
      end
    end
    $display("%t %s: both lanes ACTIVE after %0d cycles", $realtime, phase, waited);
  endtask

  task automatic wait_standby(string phase);
    int waited = 0;
    while (!(state[0] == `YSL_LS_STANDBY && state[1] == `YSL_LS_STANDBY)) begin
      @(posedge clk[0]);
      waited++;
      if (waited == WATCHDOG) begin
        fail($sformatf("%s: standby not reached (states %0d %0d)", phase, state[0], state[1]));
        finish_run();
      end
    end
    if (!phy_powerdown[0] || !phy_powerdown[1]) fail($sformatf("%s: PHY powered in standby", phase));
  endtask

  task automatic check_flowing(string phase);
    int unsigned start_count[2];
    start_count = delivered;
    wait_cycles(3000);
    for (int s = 0; s < 2; s++) begin
      if (delivered[s] < start_count[s] + min_words) begin
        fail($sformatf("%s: only %0d words from side %0d", phase, delivered[s] - start_count[s], s
             ));
      end
    end
  endtask

  // Asks side 0 for a link reset, waits until both links are up again and
  // stable, and checks the number of link resets at each side. With at_up
  // set, a first link reset of side 0 goes ahead, and the one that is
  // counted comes the given number of cycles after both links are up again,
  // while the last INIT words of the first are still on the line.
  task automatic expect_resets(string phase, int expected[2], bit at_up, int delay = 0);
    int resets_before[2];
    int waited = 0;
    if (at_up) begin
      @(posedge clk[0]) reset_request[0] <= 1'b1;
      @(posedge clk[0]) reset_request[0] <= 1'b0;
      wait_cycles(2);
      wait_links_up(phase);
      wait_cycles(delay);
    end
    resets_before = link_resets;
    @(posedge clk[0]) reset_request[0] <= 1'b1;
    @(posedge clk[0]) reset_request[0] <= 1'b0;
    waited = 0;
    while (!(link_up[0] && link_up[1] && !link_fresh[0] && !link_fresh[1])) begin
      @(posedge clk[0]);
      if (++waited == WATCHDOG) begin
        fail($sformatf(
             "%s: links not up after %0d cycles (%0d and %0d link resets)",
             phase,
             WATCHDOG,
             link_resets[0] - resets_before[0],
             link_resets[1] - resets_before[1]
             ));
        finish_run();
      end
    end
    wait_cycles(3000);
    for (int s = 0; s < 2; s++) begin
      if (link_resets[s] - resets_before[s] != expected[s]) begin
        fail($sformatf(
             "%s: side %0d did %0d link resets, expected %0d",
             phase,
             s,
             link_resets[s] - resets_before[s],
             expected[s]
             ));
      end
    end
    $display("%t %s: %0d and %0d link resets", $realtime, phase, link_resets[0] - resets_before[0],
             link_resets[1] - resets_before[1]);
  endtask

  task automatic wait_links_up(string phase);
    int waited = 0;
    while (!(link_up[0] && link_up[1] && !link_fresh[0] && !link_fresh[1])) begin
      @(posedge clk[0]);
      if (++waited == WATCHDOG) begin
        fail($sformatf("%s: links not up after %0d cycles", phase, WATCHDOG));
        finish_run();
      end
    end
  endtask

  task automatic expect_no_resets(string phase, int resets_before[2]);
    if (link_resets != resets_before) begin
      fail($sformatf(
           "%s: %0d and %0d link resets, expected none",
           phase,
           link_resets[0] - resets_before[0],
           link_resets[1] - resets_before[1]
           ));
    end
  endtask

  function automatic int unsigned downs(int side_index);
    return event_count[side_index][`YSL_EV_LN_DOWN];
  endfunction

  // A cut is lifted only once the line behind it is dark too where the far
  // end has powered down, because a cut lifted while its last words are still
  // on the cable is a new rising edge of signal detect.
  task automatic release_lines();
    for (int s = 0; s < 2; s++) begin
      for (int waited = 0; phy_powerdown[1-s] && sigdet_line[s]; waited++) begin
        wait_cycles(1);
        if (waited == WATCHDOG) begin
          fail($sformatf("side %0d: line still lit after the far end powered down", s));
          finish_run();
        end
      end
    end
    cut_after   = '{-1, -1};
    cut_request = '{1'b0, 1'b0};
    cut_release = '{1'b1, 1'b1};
    repeat (3) @(posedge tx_clk[0]);
    repeat (3) @(posedge tx_clk[1]);
    cut_release = '{1'b0, 1'b0};
  endtask

  // Waits for side 0 to leave ACTIVE and reports whether it had received
  // STANDBY in its last ACTIVE cycle
  task automatic wait_exit(string phase, output bit seen_before);
    int waited = 0;
    seen_before = 1'b0;
    while (state[0] == ACTIVE_STATE) begin
      seen_before = standby_seen[0];
      @(posedge clk[0]);
      if (++waited == WATCHDOG) begin
        fail($sformatf("%s: side 0 stayed ACTIVE", phase));
        finish_run();
      end
    end
    wait_cycles(2);
  endtask

  // Both ends ask for standby in the cycle the traffic stops. Side 0 must
  // keep the PHY powered for 64 cycles after STANDBY has gone both ways.
  // With cut_at set, the line into side 0 goes dark that many cycles after
  // side 0 has received STANDBY, and side 0 must power down at once.
  task automatic flush_phase(string phase, int cut_at);
    int unsigned down_before[2];
    int seen_at = -1;
    int cycle = 0;
    int line_cycles = int'(2 * lane_half[0] / core_half[0]) + 1;
    down_before = '{downs(0), downs(1)};
    @(posedge clk[0]);
    traffic = 1'b0;
    standby_req <= '{1'b1, 1'b1};
    while (!phy_powerdown[0]) begin
      @(posedge clk[0]);
      cycle++;
      if (seen_at < 0 && standby_seen[0] && g_side[0].u_lane.line_mode == `YSL_TXM_STANDBY) begin
        seen_at = cycle;
      end
      if (cut_at >= 0 && seen_at >= 0 && cycle == seen_at + cut_at) begin
        if (state[0] != ACTIVE_STATE) begin
          fail($sformatf("%s: side 0 left ACTIVE before the cut", phase));
        end
        cut_request[0] = 1'b1;
      end
      if (cycle == WATCHDOG) begin
        fail($sformatf("%s: side 0 never powered down (state %0d)", phase, state[0]));
        finish_run();
      end
    end
    cut_request[0] = 1'b0;
    if (seen_at < 0) begin
      fail($sformatf("%s: side 0 powered down without STANDBY received", phase));
    end else if (cut_at < 0 && (cycle - seen_at < 64 || cycle - seen_at > 64 + 48)) begin
      fail($sformatf("%s: side 0 powered down %0d cycles after STANDBY arrived, expected 64 to %0d",
                     phase, cycle - seen_at, 64 + 48));
    end else if (cut_at >= 0 && cycle - seen_at >= 64) begin
      fail($sformatf("%s: case not reached, the flush ended before the cut", phase));
    end else if (cut_at >= 0 && cycle - seen_at - cut_at > 12 + line_cycles) begin
      fail($sformatf("%s: side 0 powered down %0d cycles after the cut", phase,
                     cycle - seen_at - cut_at));
    end
    $display("%t %s: side 0 powered down %0d cycles after STANDBY arrived", $realtime, phase,
             cycle - seen_at);
    wait_standby(phase);
    standby_req <= '{1'b0, 1'b0};
    for (int s = 0; s < 2; s++) begin
      if (downs(s) != down_before[s]) fail($sformatf("%s: side %0d counted a lane loss", phase, s));
      if (last_seq[s] != next_seq[s] - 1) begin
        fail($sformatf("%s: side %0d: last word received %0d of %0d sent", phase, s, last_seq[s],
                       next_seq[s] - 1));
      end
    end
    release_lines();
    wait_cycles(100);
    wake_req[0] <= 1'b1;
    wait_cycles(4);
    wake_req[0] <= 1'b0;
    wait_active($sformatf("wake after %s", phase));
    traffic = 1'b1;
    check_flowing($sformatf("after %s", phase));
  endtask

  task automatic finish_run();
    $display("link resets %0d and %0d", link_resets[0], link_resets[1]);
    $display("words delivered %0d and %0d, error words %0d and %0d, gaps %0d and %0d",
             delivered[0], delivered[1], error_words[0], error_words[1], gaps[0], gaps[1]);
    $display("errors injected %0d and %0d, lane down events %0d and %0d", injected[1], injected[0],
             event_count[0][`YSL_EV_LN_DOWN], event_count[1][`YSL_EV_LN_DOWN]);
    if (failures == 0) $display("PASS tb_lane");
    else $display("FAIL tb_lane: %0d failures", failures);
    $finish;
  endtask

  // SEQUENCE
  initial begin
    int unsigned seed;
    int unsigned down_before;
    int up_delays[5] = '{0, 1, 3, 10, 40};
    int resets_before[2];
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("offset0=%d", offset[0]));
    void'($value$plusargs("offset1=%d", offset[1]));
    void'($value$plusargs("delay=%d", cable_delay));
    if ($value$plusargs("lane_half_ns=%f", lane_half[0])) lane_half[1] = lane_half[0] * 1.0001;
    min_words = int'(3000.0 * 2.0 * core_half[0] / (2.0 * lane_half[0]) * 2.0 * 0.3);

    // Bring-up from reset. Each reset is released after an edge of its own
    // clock, as the flop in ysl_top does.
    wait_cycles(10);
    fork
      begin
        @(posedge clk[0]) rst_n[0] <= 1'b1;
      end
      begin
        @(posedge clk[1]) rst_n[1] <= 1'b1;
      end
      begin
        @(posedge tx_clk[0]) tx_rst_n[0] <= 1'b1;
      end
      begin
        @(posedge tx_clk[1]) tx_rst_n[1] <= 1'b1;
      end
      begin
        @(posedge rx_clk[0]) rx_rst_n[0] <= 1'b1;
      end
      begin
        @(posedge rx_clk[1]) rx_rst_n[1] <= 1'b1;
      end
    join
    wait_active("bring-up");
    wait_links_up("bring-up");
    expect_no_resets("bring-up", '{0, 0});
    traffic = 1'b1;
    check_flowing("traffic");
    resets_before = link_resets;

    // Sparse code errors stay under the threshold
    down_before   = event_count[0][`YSL_EV_LN_DOWN] + event_count[1][`YSL_EV_LN_DOWN];
    err_rate[0]   = int'(15.0 * lane_half[0] / 6.4);
    err_rate[1]   = err_rate[0];
    repeat (12) check_flowing("sparse errors");
    err_rate = '{0, 0};
    if (event_count[0][`YSL_EV_LN_DOWN] + event_count[1][`YSL_EV_LN_DOWN] != down_before) begin
      fail("sparse code errors took a lane down");
    end
    if (error_words[0] + error_words[1] == 0) fail("no error words seen");
    expect_no_resets("sparse errors", resets_before);

    // Lane RX reset in mid-traffic
    wait_cycles($urandom_range(200, 1));
    @(posedge rx_clk[1]) rx_rst_n[1] <= 1'b0;
    repeat (10) @(posedge rx_clk[1]);
    rx_rst_n[1] <= 1'b1;
    wait_cycles(5);
    wait_active("RX reset");
    check_flowing("after RX reset");
    expect_no_resets("RX reset", resets_before);

    // Lane TX reset in mid-traffic
    wait_cycles($urandom_range(200, 1));
    @(posedge tx_clk[0]) tx_rst_n[0] <= 1'b0;
    repeat (10) @(posedge tx_clk[0]);
    tx_rst_n[0] <= 1'b1;
    wait_cycles(5);
    wait_active("TX reset");
    check_flowing("after TX reset");
    expect_no_resets("TX reset", resets_before);

    // Core reset of one side in mid-traffic: the far end has seen data since
    // its link came up, so it answers the fresh words of any generation
    wait_cycles($urandom_range(200, 1));
    @(posedge clk[1]) rst_n[1] <= 1'b0;
    repeat (10) @(posedge clk[1]);
    rst_n[1] <= 1'b1;
    wait_cycles(5);
    wait_active("core reset");
    wait_links_up("core reset");
    check_flowing("after core reset");
    if (link_resets[0] - resets_before[0] != 1 || link_resets[1] != resets_before[1]) begin
      fail($sformatf(
           "core reset: %0d and %0d link resets, expected 1 and 0",
           link_resets[0] - resets_before[0],
           link_resets[1] - resets_before[1]
           ));
    end
    resets_before  = link_resets;

    // Signal loss with a stopped recovered clock
    sigdet_hold[0] = 1'b0;
    rec_run[0]     = 1'b0;
    wait_cycles(300);
    sigdet_hold[0] = 1'b1;
    rec_run[0]     = 1'b1;
    wait_cycles(5);
    wait_active("signal loss");
    check_flowing("after signal loss");
    expect_no_resets("signal loss", resets_before);

    // Recovered clock stopped with signal detect still high
    rec_run[1] = 1'b0;
    wait_cycles(300);
    if (state[1] == ACTIVE_STATE) fail("lane stayed ACTIVE on a stopped recovered clock");
    rec_run[1] = 1'b1;
    wait_cycles(5);
    wait_active("stopped clock");
    check_flowing("after stopped clock");
    expect_no_resets("stopped clock", resets_before);

    // A burst of code errors over the threshold
    down_before = event_count[1][`YSL_EV_LN_DOWN];
    err_rate[1] = 20000;
    for (
        int waited = 0; waited < 5000 && event_count[1][`YSL_EV_LN_DOWN] == down_before; waited++
    ) begin
      wait_cycles(1);
    end
    wait_cycles(100);
    err_rate[1] = 0;
    if (event_count[1][`YSL_EV_LN_DOWN] == down_before) fail("error burst left the lane ACTIVE");
    wait_active("error burst");
    check_flowing("after error burst");
    expect_no_resets("error burst", resets_before);

    // Link reset of one side in mid-traffic: the far end answers once
    expect_resets("link reset", '{1, 1}, 1'b0);
    check_flowing("after link reset");

    // A link reset as soon as both links are up, before any data word has
    // crossed. Each end must finish its INIT with words sent after the far
    // end saw the new reset, and must tell the reset from the late fresh
    // words of the one it has just answered by the generation.
    traffic = 1'b0;
    foreach (up_delays[index]) begin
      expect_resets($sformatf("link reset %0d cycles after link up", up_delays[index]), '{1, 1},
                    1'b1, up_delays[index]);
    end
    traffic = 1'b1;
    check_flowing("after the link resets at link up");
    resets_before = link_resets;

    // Code errors in consecutive recovered-clock cycles, one byte in each,
    // count once per cycle, and ERR_THRESHOLD + 1 of them take the lane out
    begin
      int unsigned code_before;
      code_before = event_count[1][`YSL_EV_LN_CODE_ERR];
      down_before = event_count[1][`YSL_EV_LN_DOWN];
      @(posedge rx_clk[1]) err_run[1] = ERR_THRESHOLD + 1;
      wait_cycles(300);
      if (event_count[1][`YSL_EV_LN_CODE_ERR] - code_before != ERR_THRESHOLD + 1) begin
        fail($sformatf("code error run: %0d counted, expected %0d",
                       event_count[1][`YSL_EV_LN_CODE_ERR] - code_before, ERR_THRESHOLD + 1));
      end
      if (event_count[1][`YSL_EV_LN_DOWN] == down_before) begin
        fail("code error run of ERR_THRESHOLD + 1 cycles left the lane ACTIVE");
      end
    end
    wait_active("code error run");
    check_flowing("after code error run");
    expect_no_resets("code error run", resets_before);

    // Standby withdrawn at one end after its STANDBY has gone out, while the
    // far end asks for it too: the far end has both and powers down, so this
    // end goes to standby as well, with no lane loss, and wakes on request
    traffic = 1'b0;
    wait_cycles(200);
    down_before = event_count[0][`YSL_EV_LN_DOWN] + event_count[1][`YSL_EV_LN_DOWN];
    standby_req[0] <= 1'b1;
    wait_cycles(2);
    standby_req[1] <= 1'b1;
    wait_cycles(10);
    standby_req[0] <= 1'b0;
    wait_standby("standby withdrawn");
    standby_req[1] <= 1'b0;
    if (event_count[0][`YSL_EV_LN_DOWN] + event_count[1][`YSL_EV_LN_DOWN] != down_before) begin
      fail("standby withdrawn: a lane loss was counted");
    end
    wait_cycles(100);
    wake_req[0] <= 1'b1;
    wait_cycles(4);
    wake_req[0] <= 1'b0;
    wait_active("wake after withdrawn standby");
    traffic = 1'b1;
    check_flowing("after withdrawn standby");
    expect_no_resets("withdrawn standby", resets_before);

    // STANDBY from one end only: the other end answers, and both sleep
    traffic = 1'b0;
    wait_cycles(200);
    down_before = event_count[0][`YSL_EV_LN_DOWN] + event_count[1][`YSL_EV_LN_DOWN];
    standby_req[1] <= 1'b1;
    wait_cycles(12);
    standby_req[1] <= 1'b0;
    wait_standby("one-sided standby");
    if (event_count[0][`YSL_EV_LN_DOWN] + event_count[1][`YSL_EV_LN_DOWN] != down_before) begin
      fail("one-sided standby: a lane loss was counted");
    end
    wait_cycles(100);
    wake_req[1] <= 1'b1;
    wait_cycles(4);
    wake_req[1] <= 1'b0;
    wait_active("wake after one-sided standby");
    traffic = 1'b1;
    check_flowing("after one-sided standby");
    expect_no_resets("one-sided standby", resets_before);

    // STANDBY received on a lane that its own end still uses is not answered,
    // and the far end keeps sending it until the answer is allowed
    traffic = 1'b0;
    wait_cycles(200);
    down_before = event_count[0][`YSL_EV_LN_DOWN] + event_count[1][`YSL_EV_LN_DOWN];
    standby_allow[0] <= 1'b0;
    standby_req[1] <= 1'b1;
    wait_cycles(12);
    standby_req[1] <= 1'b0;
    wait_cycles(1500);
    if (state[0] != ACTIVE_STATE || state[1] != ACTIVE_STATE) begin
      fail($sformatf("answer held: lanes left ACTIVE (states %0d %0d)", state[0], state[1]));
    end
    if (g_side[0].u_lane.line_mode == `YSL_TXM_STANDBY) begin
      fail("answer held: side 0 sends STANDBY on a lane it still uses");
    end
    standby_allow[0] <= 1'b1;
    wait_standby("answer allowed");
    if (event_count[0][`YSL_EV_LN_DOWN] + event_count[1][`YSL_EV_LN_DOWN] != down_before) begin
      fail("answer allowed: a lane loss was counted");
    end
    wait_cycles(100);
    wake_req[0] <= 1'b1;
    wait_cycles(4);
    wake_req[0] <= 1'b0;
    wait_active("wake after the allowed answer");
    traffic = 1'b1;
    check_flowing("after the allowed answer");
    expect_no_resets("answer allowed", resets_before);

    // Standby at both ends, then a local wake at one
    traffic = 1'b0;
    wait_cycles(200);
    standby_req <= '{1'b1, 1'b1};
    begin
      int waited = 0;
      while (!(state[0] == `YSL_LS_STANDBY && state[1] == `YSL_LS_STANDBY)) begin
        @(posedge clk[0]);
        waited++;
        if (waited == WATCHDOG) begin
          fail($sformatf("standby not reached (states %0d %0d)", state[0], state[1]));
          finish_run();
        end
      end
    end
    if (!phy_powerdown[0] || !phy_powerdown[1]) fail("PHY powered in standby");
    rec_run = '{1'b0, 1'b0};
    standby_req <= '{1'b0, 1'b0};
    wait_cycles(200);
    rec_run = '{1'b1, 1'b1};
    wake_req[0] <= 1'b1;
    wait_cycles(4);
    wake_req[0] <= 1'b0;
    wait_active("wake");
    traffic = 1'b1;
    check_flowing("after wake");
    expect_no_resets("standby and wake", resets_before);

    // The recovered clocks stop without signal from here on, and each phase
    // darkens the line into side 0 at a chosen word
    clock_needs_signal = 1'b1;

    // Signal lost on a lane that has not sent STANDBY: a lane loss
    begin
      int unsigned down_before;
      bit seen;
      down_before = downs(0);
      cut_request[0] = 1'b1;
      wait_exit("loss without STANDBY", seen);
      if (state[0] != `YSL_LS_ALIGN) begin
        fail($sformatf("loss without STANDBY: side 0 went to state %0d", state[0]));
      end
      if (downs(0) != down_before + 1) fail("loss without STANDBY: side 0 counted no lane loss");
      release_lines();
      wait_active("loss without STANDBY");
      check_flowing("after loss without STANDBY");
      expect_no_resets("loss without STANDBY", resets_before);
    end

    // Signal lost on a committed lane before any STANDBY has come back, the
    // far end being held from answering: standby at side 0, and a lane loss
    // at the far end, which has not sent STANDBY
    begin
      int unsigned down_before[2];
      bit seen;
      traffic = 1'b0;
      wait_cycles(200);
      down_before = '{downs(0), downs(1)};
      standby_allow[1] <= 1'b0;
      standby_req[0] <= 1'b1;
      while (g_side[0].u_lane.line_mode != `YSL_TXM_STANDBY) wait_cycles(1);
      wait_cycles(30);
      cut_request[0] = 1'b1;
      wait_exit("committed, no answer", seen);
      if (seen) fail("committed, no answer: case not reached, side 0 had received STANDBY");
      if (state[0] != `YSL_LS_STANDBY) begin
        fail($sformatf("committed, no answer: side 0 went to state %0d", state[0]));
      end
      if (downs(0) != down_before[0]) fail("committed, no answer: side 0 counted a lane loss");
      standby_req[0] <= 1'b0;
      for (int waited = 0; waited < 2000 && state[1] == ACTIVE_STATE; waited++) wait_cycles(1);
      wait_cycles(2);
      if (downs(1) != down_before[1] + 1) begin
        fail("committed, no answer: side 1 lost its signal uncommitted and counted no lane loss");
      end
      release_lines();
      standby_allow[1] <= 1'b1;
      wait_active("committed, no answer");
      traffic = 1'b1;
      check_flowing("after committed, no answer");
      expect_no_resets("committed, no answer", resets_before);
    end

    // The far end answers and powers down after 0, 1 or 2 STANDBY words.
    // They stay in the receive path of side 0 when its clock stops, except
    // that with some byte offsets the last of 2 words still comes through.
    for (int words = 0; words < 3; words++) begin
      string phase;
      int unsigned down_before[2];
      bit seen;
      phase = $sformatf("far power-down after %0d STANDBY words", words);
      traffic = 1'b0;
      wait_cycles(200);
      down_before = '{downs(0), downs(1)};
      cut_after[0] = words;
      standby_req[0] <= 1'b1;
      wait_exit(phase, seen);
      if (seen && words == 0) fail($sformatf("%s: side 0 received STANDBY never sent", phase));
      $display("%t %s: STANDBY %0s before the loss", $realtime, phase,
               seen ? "received" : "not received");
      if (state[0] != `YSL_LS_STANDBY) begin
        fail($sformatf("%s: side 0 went to state %0d", phase, state[0]));
      end
      wait_standby(phase);
      standby_req[0] <= 1'b0;
      for (int s = 0; s < 2; s++) begin
        if (downs(s) != down_before[s]) begin
          fail($sformatf("%s: side %0d counted a lane loss", phase, s));
        end
      end
      release_lines();
      wait_cycles(100);
      wake_req[0] <= 1'b1;
      wait_cycles(4);
      wake_req[0] <= 1'b0;
      wait_active($sformatf("wake after %s", phase));
      traffic = 1'b1;
      check_flowing($sformatf("after %s", phase));
      expect_no_resets(phase, resets_before);
    end

    // STANDBY flush of 64 cycles, whole and cut short by a loss of signal
    flush_phase("standby flush", -1);
    flush_phase("loss during the standby flush", 20);
    expect_no_resets("standby flush", resets_before);
    clock_needs_signal = 1'b0;

    // Drain: every word sent after the last epoch change arrives
    traffic = 1'b0;
    wait_cycles(500);
    for (int s = 0; s < 2; s++) begin
      if (last_seq[s] != next_seq[s] - 1) begin
        fail($sformatf(
             "side %0d: last word received %0d of %0d sent", s, last_seq[s], next_seq[s] - 1));
      end
    end
    finish_run();
  end

endmodule
