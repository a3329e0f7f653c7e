// Two one-lane links back to back through the PHY model: beats in, markers, beats out, link state.
`timescale 1ns / 1ps
`include "ysl_defs.vh"
module tb_bond;

  localparam int WATCHDOG = 40000;  // core cycles allowed for any phase to finish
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
  logic                        rst_n                   [2] = '{1'b0, 1'b0};
  logic                        tx_rst_n                [2] = '{1'b0, 1'b0};
  logic                        rx_rst_n                [2] = '{1'b0, 1'b0};
  logic                        link_reset              [2] = '{1'b0, 1'b0};
  logic                        sigdet_hold             [2] = '{1'b1, 1'b1};
  logic        [         15:0] wake_timeout = 16'd8192;
  bit                          traffic = 1'b0;
  int                          offset                  [2] = '{2, 1};

  // SCOREBOARD, per direction named by its sender
  int unsigned                 next_seq                [2] = '{1, 1};
  int unsigned                 epoch                   [2] = '{0, 0};
  int unsigned                 word_epoch              [2]                 [int unsigned];
  int unsigned                 last_seq                [2] = '{0, 0};
  int unsigned                 last_epoch              [2] = '{0, 0};
  int unsigned                 delivered               [2] = '{0, 0};
  int unsigned                 short_beats             [2] = '{0, 0};
  int unsigned                 breaks                  [2] = '{0, 0};
  int unsigned                 mark_errors             [2] = '{0, 0};
  int unsigned                 links_lost              [2] = '{0, 0};
  int                          failures = 0;

  logic                        link_up                 [2];
  logic                        retry_hold              [2];
  logic        [`YSL_LS_W-1:0] lane_state              [2];

  function automatic logic [35:0] make_word(int unsigned seq);
    logic [7:0] mix;
    mix = 8'(seq * 8'd53 + 8'd7);
    if (mix[2:0] == 3'd0) return {`YSL_K_CTRL, seq[23:0], 8'h5C};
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
      logic [              `YSL_LANE_MASK_W-1:0] tx_mask;
      logic [              `YSL_LANE_MASK_W-1:0] rx_mask;
      logic [               `YSL_EVT_BOND_W-1:0] evt;
      logic                                      bound_req;
      logic                                      lctl_req;
      logic [                               3:0] lctl_type;
      logic [              `YSL_LANE_MASK_W-1:0] lctl_mask;
      logic [                    `YSL_PHY_W-1:0] phy_tx_data;
      logic [                  `YSL_PHY_K_W-1:0] phy_tx_k;
      logic [                    `YSL_PHY_W-1:0] phy_rx_data;
      logic [                  `YSL_PHY_K_W-1:0] phy_rx_k;
      logic [                  `YSL_PHY_K_W-1:0] phy_rx_err;
      logic                                      phy_powerdown;
      logic                                      sigdet_line;
      int                                        injected;
      logic [                     `YSL_LS_W-1:0] state_prev = '0;

      ysl_bond u_bond (
          .clk             (clk[side]),
          .rst_n           (rst_n[side]),
          .cg_test_en      (1'b0),
          .link_reset      (link_reset[side]),
          .cfg_lane_en     (4'b0001),
          .cfg_wake_timeout(wake_timeout),
          .lanes_want      (3'd1),
          .tx_beat_valid   (tx_beat_valid),
          .tx_beat_data    (tx_beat_data),
          .tx_beat_k       (tx_beat_k),
          .tx_beat_mark    (tx_beat_mark),
          .tx_beat_ready   (tx_beat_ready),
          .bound_req       (bound_req),
          .bound_ack       (1'b0),
          .lctl_req        (lctl_req),
          .lctl_type       (lctl_type),
          .lctl_mask       (lctl_mask),
          .lctl_sent       (1'b0),
          .rx_beat_valid   (rx_beat_valid),
          .rx_beat_data    (rx_beat_data),
          .rx_beat_k       (rx_beat_k),
          .rx_beat_err     (rx_beat_err),
          .rx_break        (rx_break),
          .lctl_rx_valid   (1'b0),
          .lctl_rx_type    (4'd0),
          .lctl_rx_mask    (4'd0),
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
          .link_up         (link_up[side]),
          .retry_hold      (retry_hold[side]),
          .tx_mask         (tx_mask),
          .rx_mask         (rx_mask),
          .evt             (evt)
      );

      // Lanes 1 to 3 are absent: OFF, empty, and full so nothing is written
      assign ln_tx_level[15:4] = '1;
      assign ln_rx_avail[11:3] = '0;
      assign ln_rx_data[`YSL_NUM_LANES*`YSL_BEAT_W-1:`YSL_BEAT_W] = '0;
      assign ln_rx_k[`YSL_NUM_LANES*`YSL_BEAT_K_W-1:`YSL_BEAT_K_W] = '0;
      assign ln_rx_err[`YSL_NUM_LANES*`YSL_BEAT_WORDS-1:`YSL_BEAT_WORDS] = '0;
      assign ln_state[`YSL_NUM_LANES*`YSL_LS_W-1:`YSL_LS_W] = '0;
      assign lane_state[side] = ln_state[`YSL_LS_W-1:0];

      tb_lane_phy u_phy (
          .tx_clk         (tx_clk[FAR]),
          .tx_on          (tx_rst_n[FAR] && !g_side[FAR].phy_powerdown),
          .tx_data        (g_side[FAR].phy_tx_data),
          .tx_k           (g_side[FAR].phy_tx_k),
          .offset         (offset[side]),
          .err_per_million(0),
          .rx_data        (phy_rx_data),
          .rx_k           (phy_rx_k),
          .rx_err         (phy_rx_err),
          .sigdet         (sigdet_line),
          .injected       (injected)
      );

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
          .link_fresh       (1'b0),
          .cfg_err_threshold(8'd16),
          .enable           (ln_enable[0]),
          .standby_req      (ln_standby_req[0]),
          .wake_req         (ln_wake_req[0]),
          .state            (ln_state[`YSL_LS_W-1:0]),
          .tx_valid         (ln_tx_valid[0]),
          .tx_num           (ln_tx_num[2:0]),
          .tx_data          (ln_tx_data[`YSL_BEAT_W-1:0]),
          .tx_k             (ln_tx_k[`YSL_BEAT_K_W-1:0]),
          .tx_level         (ln_tx_level[3:0]),
          .rx_avail         (ln_rx_avail[2:0]),
          .rx_data          (ln_rx_data[`YSL_BEAT_W-1:0]),
          .rx_k             (ln_rx_k[`YSL_BEAT_K_W-1:0]),
          .rx_err           (ln_rx_err[`YSL_BEAT_WORDS-1:0]),
          .rx_pop           (ln_rx_pop[2:0]),
          .phy_tx_data      (phy_tx_data),
          .phy_tx_k         (phy_tx_k),
          .phy_rx_data      (phy_rx_data),
          .phy_rx_k         (phy_rx_k),
          .phy_rx_err       (phy_rx_err),
          .phy_powerdown    (phy_powerdown),
          .phy_ready        (!phy_powerdown),
          .phy_sigdet       (sigdet_line && sigdet_hold[side]),
          .evt              ()
      );

      // EPOCHS AND EVENTS
      always @(posedge clk[side]) begin
        state_prev <= lane_state[side];
        if (state_prev == `YSL_LS_ACTIVE && lane_state[side] != `YSL_LS_ACTIVE) begin
          epoch[0]++;
          epoch[1]++;
        end
        if (rst_n[side] && rx_break) breaks[side]++;
        if (rst_n[side] && evt[`YSL_EV_MARK_ERR]) begin
          mark_errors[side]++;
          $display("%t side %0d marker error, lane state %0d", $realtime, side, lane_state[side]);
        end
        if (rst_n[side] && evt[`YSL_EV_LINK_LOST]) links_lost[side]++;
        if (bound_req || lctl_req) fail($sformatf("side %0d asks for a lane-set change", side));
      end

      // BEAT SOURCE
      // A beat stays put until taken. The source sends only while the link
      // is up, as txfrm does.
      logic beat_taken = 1'b0;

      always @(posedge clk[side]) beat_taken <= tx_beat_valid && tx_beat_ready;

      always @(negedge clk[side]) begin
        logic [35:0] word;
        if (beat_taken) tx_beat_valid = 1'b0;
        if (!tx_beat_valid && traffic && link_up[side] && $urandom_range(99, 0) < 80) begin
          for (int i = 0; i < 4; i++) begin
            word = make_word(next_seq[side]);
            tx_beat_data[i*32+:32] = word[31:0];
            tx_beat_k[i*4+:4] = word[35:32];
            word_epoch[side][next_seq[side]] = epoch[side];
            next_seq[side]++;
          end
          tx_beat_mark  = ($urandom_range(49, 0) == 0);
          tx_beat_valid = 1'b1;
        end
      end

      // BEAT SINK
      always @(negedge clk[side]) begin
        int unsigned        seq;
        logic        [31:0] word;
        logic        [ 3:0] k;
        int                 nulls;
        if (rx_beat_valid) begin
          nulls = 0;
          for (int i = 0; i < 4; i++) begin
            word = rx_beat_data[i*32+:32];
            k    = rx_beat_k[i*4+:4];
            if (rx_beat_err[i]) begin
              fail($sformatf("side %0d error word without injected errors", side));
            end else if (k == `YSL_K_CTRL && word == NULL_WORD) begin
              nulls++;
            end else begin
              if (nulls != 0) fail($sformatf("side %0d word after a pad", side));
              seq = {8'd0, word[31:8]};
              if (!word_epoch[FAR].exists(seq) || {k, word} != make_word(seq)) begin
                fail($sformatf("side %0d received %h k %b", side, word, k));
              end else if (seq <= last_seq[FAR]) begin
                fail($sformatf("side %0d word %0d after %0d", side, seq, last_seq[FAR]));
              end else begin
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
          if (nulls != 0) short_beats[side]++;
        end
      end
    end
  endgenerate

  // PHASES
  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk[0]);
  endtask

  task automatic wait_up(string phase);
    int waited = 0;
    while (!(link_up[0] && link_up[1] && lane_state[0] == `YSL_LS_ACTIVE &&
             lane_state[1] == `YSL_LS_ACTIVE)) begin
      @(posedge clk[0]);
      waited++;
      if (waited == WATCHDOG) begin
        fail($sformatf("%s: link not up after %0d cycles", phase, WATCHDOG));
        finish_run();
      end
    end
    $display("%t %s: link up after %0d cycles", $realtime, phase, waited);
  endtask

  task automatic check_flowing(string phase);
    int unsigned start_count[2];
    start_count = delivered;
    wait_cycles(3000);
    for (int s = 0; s < 2; s++) begin
      if (delivered[s] < start_count[s] + 2000) begin
        fail($sformatf("%s: only %0d words from side %0d", phase, delivered[s] - start_count[s], s
             ));
      end
    end
  endtask

  task automatic finish_run();
    $display("words delivered %0d and %0d, short beats %0d and %0d, breaks %0d and %0d",
             delivered[0], delivered[1], short_beats[0], short_beats[1], breaks[0], breaks[1]);
    if (failures == 0) $display("PASS tb_bond");
    else $display("FAIL tb_bond: %0d failures", failures);
    $finish;
  endtask

  initial begin
    int unsigned seed;
    int unsigned breaks_before;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    wait_cycles(10);
    rst_n    = '{1'b1, 1'b1};
    tx_rst_n = '{1'b1, 1'b1};
    rx_rst_n = '{1'b1, 1'b1};
    wait_up("bring-up");
    traffic = 1'b1;
    check_flowing("traffic");

    // Lane RX reset: a break, and the link stays up through re-init
    breaks_before = breaks[0];
    wait_cycles($urandom_range(100, 1));
    rx_rst_n[0] = 1'b0;
    wait_cycles(10);
    rx_rst_n[0] = 1'b1;
    wait_cycles(5);
    if (!link_up[0] || !retry_hold[0]) fail("RX reset: link should hold during re-init");
    wait_up("RX reset");
    if (breaks[0] == breaks_before) fail("RX reset: no break");
    check_flowing("after RX reset");

    // Lane TX reset at the other side
    wait_cycles($urandom_range(100, 1));
    tx_rst_n[1] = 1'b0;
    wait_cycles(10);
    tx_rst_n[1] = 1'b1;
    wait_up("TX reset");
    check_flowing("after TX reset");

    // Link failure: no lane within the wake timeout, then a link reset
    wake_timeout   = 16'd200;
    sigdet_hold[1] = 1'b0;
    wait_cycles(400);
    if (link_up[1] || links_lost[1] == 0) fail("link failure not declared");
    sigdet_hold[1] = 1'b1;
    wait_cycles(50);
    if (link_up[1]) fail("link came up without a link reset");
    link_reset = '{1'b1, 1'b1};
    wait_cycles(16);
    link_reset   = '{1'b0, 1'b0};
    wake_timeout = 16'd8192;
    wait_up("link reset");
    check_flowing("after link reset");

    // Drain
    traffic = 1'b0;
    wait_cycles(500);
    for (int s = 0; s < 2; s++) begin
      if (last_seq[s] != next_seq[s] - 1) begin
        fail($sformatf(
             "side %0d: last word received %0d of %0d sent", s, last_seq[s], next_seq[s] - 1));
      end
    end
    if (mark_errors[0] + mark_errors[1] != 0) fail("marker errors without injected errors");
    finish_run();
  end

endmodule
