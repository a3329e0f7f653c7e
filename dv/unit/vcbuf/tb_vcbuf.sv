`include "ysl_defs.vh"
module tb_vcbuf;

  localparam int NUM_CH = 8;
  localparam int CYCLES = 40000;
  localparam int WATCHDOG = 200000;

  logic clk = 0;
  logic rst_n = 0;
  logic link_reset = 0;
  logic link_up = 0;

  always #5 clk = ~clk;

  // DUT PORTS
  logic [NUM_CH*64-1:0] s_axis_tdata;
  logic [NUM_CH*8-1:0] s_axis_tkeep;
  logic [NUM_CH-1:0] s_axis_tlast, s_axis_tuser, s_axis_tvalid, s_axis_tready;
  logic [NUM_CH*64-1:0] m_axis_tdata;
  logic [NUM_CH*8-1:0] m_axis_tkeep;
  logic [NUM_CH-1:0] m_axis_tlast, m_axis_tuser, m_axis_tvalid, m_axis_tready;
  logic [63:0] s_bc_tdata, m_bc_tdata, bc_tx_data, rxb_data;
  logic s_bc_tvalid, s_bc_tready, m_bc_tvalid, m_bc_tready;
  logic [15:0] cfg_tx_wait;
  logic [NUM_CH-1:0] tx_ready;
  logic [NUM_CH*7-1:0] tx_len;
  logic frm_start;
  logic [2:0] frm_start_chan;
  logic [6:0] frm_start_len;
  logic frm_rd_en;
  logic [2:0] frm_rd_chan, frm_rd_num;
  logic frm_rd_valid;
  logic [127:0] frm_rd_data;
  logic [15:0] frm_rd_tag;
  logic bc_tx_valid, bc_tx_pop;
  logic [NUM_CH:0] fct_req;
  logic fct_sent;
  logic [3:0] fct_sent_chan;
  logic fct_rx_valid;
  logic [3:0] fct_rx_chan;
  logic [3:0] rxw_valid;
  logic [11:0] rxw_chan;
  logic [127:0] rxw_data;
  logic [15:0] rxw_tag;
  logic rxb_valid;
  logic [10:0] tx_occupancy;
  logic [3:0] evt;

  ysl_vcbuf dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cg_test_en    (1'b0),
      .link_reset    (link_reset),
      .link_up       (link_up),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .s_bc_tdata    (s_bc_tdata),
      .s_bc_tvalid   (s_bc_tvalid),
      .s_bc_tready   (s_bc_tready),
      .m_bc_tdata    (m_bc_tdata),
      .m_bc_tvalid   (m_bc_tvalid),
      .m_bc_tready   (m_bc_tready),
      .cfg_tx_wait   (cfg_tx_wait),
      .tx_ready      (tx_ready),
      .tx_len        (tx_len),
      .frm_start     (frm_start),
      .frm_start_chan(frm_start_chan),
      .frm_start_len (frm_start_len),
      .frm_rd_en     (frm_rd_en),
      .frm_rd_chan   (frm_rd_chan),
      .frm_rd_num    (frm_rd_num),
      .frm_rd_valid  (frm_rd_valid),
      .frm_rd_data   (frm_rd_data),
      .frm_rd_tag    (frm_rd_tag),
      .bc_tx_valid   (bc_tx_valid),
      .bc_tx_data    (bc_tx_data),
      .bc_tx_pop     (bc_tx_pop),
      .fct_req       (fct_req),
      .fct_sent      (fct_sent),
      .fct_sent_chan (fct_sent_chan),
      .fct_rx_valid  (fct_rx_valid),
      .fct_rx_chan   (fct_rx_chan),
      .rxw_valid     (rxw_valid),
      .rxw_chan      (rxw_chan),
      .rxw_data      (rxw_data),
      .rxw_tag       (rxw_tag),
      .rxb_valid     (rxb_valid),
      .rxb_data      (rxb_data),
      .tx_occupancy  (tx_occupancy),
      .evt           (evt)
  );

  // SCOREBOARD STATE
  int errors = 0;
  int cycle = 0;
  int phase = 0;  // 0 random traffic, 1 drain, 2 link-reset checks

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  keep;
    logic        last;
    logic        user;
  } beat_t;

  // TX: beats to send, words expected at the frame read side
  beat_t tx_beats[NUM_CH][$];
  logic [35:0] tx_expect[NUM_CH][$];
  int tx_packets_sent[NUM_CH];
  bit tx_offer_held[NUM_CH];
  int tx_words_read = 0;
  int bad_keep_sent = 0;
  int bad_keep_events = 0;

  // RX: words to write, packets expected at the AXI side
  logic [35:0] rx_words[NUM_CH][$];
  byte rx_expect_bytes[NUM_CH][$];
  int rx_expect_len[NUM_CH][$];
  bit rx_expect_user[NUM_CH][$];
  byte rx_got_bytes[NUM_CH][$];
  int rx_packets_done = 0;
  int rx_credit[NUM_CH];
  int overrun_events = 0;
  int overrun_expected = 0;
  int two_bank_hits = 0;
  int discard_events = 0;
  int discard_expected = 0;
  bit force_token = 0;
  int force_token_chan;
  bit force_sent = 0;
  int force_sent_chan;
  bit rx_write_enable = 0;
  bit auto_tokens = 1;  // far-end tokens on random channels
  bit auto_rx = 1;  // receive writes and token grants
  bit [NUM_CH-1:0] hold_ready = '0;
  bit [NUM_CH-1:0] source_paused = '0;  // offers nothing new
  bit [NUM_CH-1:0] source_full = '0;  // offers in every cycle
  int cut_beats_left[NUM_CH];  // beats of a cut packet still at the source
  int cut_ready_from = -1;  // cycle from which those beats must see tready
  int cut_ready_low = 0;
  int cut_ready_last_low[NUM_CH];
  int link_rise_cycle = -1;
  logic link_reset_prev = 0;
  string test_name = "random";
  logic [63:0] bc_source[$];
  logic [63:0] bc_sent_expect[$];
  logic [63:0] bc_rx_source[$];
  logic [63:0] bc_rx_expect[$];
  bit bc_offer_held = 0;
  int bc_far_credit = 0;
  int bc_rx_credit = 0;
  bit bc_rx_wait = 0;
  int bc_done = 0;
  bit bc_credit_on = 0;  // far-end broadcast tokens outside the broadcast test
  bit bc_hold_ready = 0;
  int bc_tokens_sent = 0;
  int bc_overrun_events = 0;

  function automatic void fail(string message);
    errors++;
    if (errors < 20 || phase == 9) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // PACKET BUILDERS
  function automatic void add_tx_packet(int chan, int length, bit user, bit bad_keep);
    int beats = (length + 7) / 8;
    for (int index = 0; index < beats; index++) begin
      beat_t beat;
      int bytes_here;
      beat.data = {$urandom, $urandom};
      beat.last = (index == beats - 1);
      beat.user = beat.last ? user : $urandom_range(0, 1);
      bytes_here = beat.last ? length - index * 8 : 8;
      beat.keep = beat.last ? 8'((1 << bytes_here) - 1) : 8'($urandom);
      if (beat.last && bad_keep) begin
        beat.keep = 8'h05;
        bad_keep_sent++;
      end
      tx_beats[chan].push_back(beat);
      // expected words
      if (!beat.last) begin
        tx_expect[chan].push_back({4'b0011, beat.data[31:0]});
        tx_expect[chan].push_back({4'b0011, beat.data[63:32]});
      end else if (bad_keep) begin
        tx_expect[chan].push_back({4'b0011, beat.data[31:0]});
        tx_expect[chan].push_back({4'b1111, beat.data[63:32]});
      end else if (bytes_here <= 4) begin
        tx_expect[chan].push_back({1'b1, user, 2'(bytes_here - 1), beat.data[31:0]});
      end else begin
        tx_expect[chan].push_back({4'b0011, beat.data[31:0]});
        tx_expect[chan].push_back({1'b1, user, 2'(bytes_here - 5), beat.data[63:32]});
      end
    end
  endfunction

  function automatic void add_rx_packet(int chan, int length, bit user);
    int words = (length + 3) / 4;
    for (int index = 0; index < words; index++) begin
      logic [31:0] data = $urandom;
      bit last = (index == words - 1);
      int bytes_here = last ? length - index * 4 : 4;
      rx_words[chan].push_back({last, last & user, 2'(bytes_here - 1), data});
      for (int b = 0; b < bytes_here; b++) rx_expect_bytes[chan].push_back(data[b*8+:8]);
    end
    rx_expect_len[chan].push_back(length);
    rx_expect_user[chan].push_back(user);
  endfunction

  // TXFRM MODEL
  // Decisions on frame starts, broadcast pops and tokens are taken on the
  // outputs of one cycle and reach the DUT in the next, as from txfrm's flops.
  int far_credit[NUM_CH];
  int frame_chan = -1;
  int frame_left = 0;
  int start_gap = 0;
  bit start_pending = 0;
  int start_pending_chan;
  int start_pending_len;
  int read_chan_q[$];
  int read_num_q[$];
  int read_delay_q[$];
  bit bc_pop_pending = 0;
  int fct_pending = -1;

  // CORE RESET
  int reset_start_cycle = -1;
  int reset_end_cycle = -1;
  int reset_count = 0;

  // CHECKS AT THE FALLING EDGE
  // Every DUT output is registered or settled here, and inputs set here are
  // taken at the next rising edge.
  always @(negedge clk) begin : check
    int chan, num, length;
    bit user;
    logic [35:0] got, want;
    logic [7:0] keep;
    byte want_byte;
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("ERROR: cycle watchdog");
      $finish;
    end
    if (cycle == reset_start_cycle) begin
      rst_n = 0;
      link_up = 0;
      clear_state();
    end
    if (cycle == reset_end_cycle) begin
      rst_n = 1;
      reset_count++;
    end
    if (rst_n) begin
      // frame read results
      if (frm_rd_valid) begin
        if (read_chan_q.size() == 0 || read_delay_q[0] != cycle) fail("unexpected frm_rd_valid");
        else begin
          chan = read_chan_q.pop_front();
          num = read_num_q.pop_front();
          void'(read_delay_q.pop_front());
          for (int w = 0; w < num; w++) begin
            got = {frm_rd_tag[w*4+:4], frm_rd_data[w*32+:32]};
            if (tx_expect[chan].size() == 0) fail($sformatf("ch%0d extra TX word %h", chan, got));
            else begin
              want = tx_expect[chan].pop_front();
              if (got !== want) fail($sformatf("ch%0d TX word %h expected %h", chan, got, want));
              if (got[35]) tx_packets_sent[chan]++;
            end
            tx_words_read++;
          end
        end
      end else if (read_delay_q.size() != 0 && read_delay_q[0] <= cycle) begin
        fail("frm_rd_valid missing three cycles after frm_rd_en");
        void'(read_chan_q.pop_front());
        void'(read_num_q.pop_front());
        void'(read_delay_q.pop_front());
      end

      if (evt[`YSL_EV_BAD_TKEEP]) bad_keep_events++;
      if (evt[`YSL_EV_RX_OVERRUN]) overrun_events++;
      if (evt[`YSL_EV_BC_OVERRUN]) bc_overrun_events++;
      if (evt[`YSL_EV_TX_DISCARD]) discard_events++;
      for (int c = 0; c < NUM_CH; c++) begin
        if (cut_beats_left[c] > 0 && cut_ready_from >= 0 && !s_axis_tready[c]) begin
          cut_ready_last_low[c] = cycle;
          if (cycle >= cut_ready_from) begin
            cut_ready_low++;
            fail($sformatf("ch%0d s_axis_tready low with %0d beats of its cut packet left", c, cut_beats_left[c]));
          end
        end
      end
      for (int c = 0; c < NUM_CH; c++)
        if (tx_ready[c] && (tx_len[c*7+:7] == 0 || tx_len[c*7+:7] > 64 || tx_len[c*7+:7] > far_credit[c]))
          fail($sformatf("ch%0d tx_len %0d credit %0d", c, tx_len[c*7+:7], far_credit[c]));
    end

    if (rst_n) drive();
    else drive_idle();
  end

  // AXI OUTPUT BEATS
  task automatic check_rx_beats();
    int length;
    bit user;
    logic [7:0] keep;
    byte want_byte;
    if (!rst_n) return;
      for (int c = 0; c < NUM_CH; c++) begin
        if (m_axis_tvalid[c] && m_axis_tready[c]) begin
          keep = m_axis_tkeep[c*8+:8];
          if (!m_axis_tlast[c] && keep != 8'hFF) fail($sformatf("ch%0d non-last tkeep %h", c, keep));
          for (int b = 0; b < 8; b++) if (keep[b]) rx_got_bytes[c].push_back(m_axis_tdata[c*64+b*8+:8]);
          if (m_axis_tlast[c]) begin
            if (rx_expect_len[c].size() == 0) fail($sformatf("ch%0d unexpected RX packet", c));
            else begin
              length = rx_expect_len[c].pop_front();
              user = rx_expect_user[c].pop_front();
              if (rx_got_bytes[c].size() != length)
                fail($sformatf("ch%0d RX length %0d expected %0d", c, rx_got_bytes[c].size(), length));
              if (m_axis_tuser[c] != user) fail($sformatf("ch%0d RX tuser %0b", c, m_axis_tuser[c]));
              for (int b = 0; b < length && b < rx_got_bytes[c].size(); b++) begin
                want_byte = rx_expect_bytes[c].pop_front();
                if (rx_got_bytes[c][b] != want_byte) begin
                  fail($sformatf("ch%0d RX byte %0d is %h expected %h", c, b, rx_got_bytes[c][b], want_byte));
                  break;
                end
              end
              rx_got_bytes[c].delete();
              rx_packets_done++;
            end
          end
        end
      end

  endtask

  // INPUT DRIVERS
  task automatic drive();
    // AXI in
    for (int c = 0; c < NUM_CH; c++) begin
      if (!tx_offer_held[c]) begin
        if (tx_beats[c].size() != 0 && !source_paused[c] && (source_full[c] || $urandom_range(0, 9) < 8)) begin
          beat_t beat = tx_beats[c][0];
          s_axis_tvalid[c] = 1;
          s_axis_tdata[c*64+:64] = beat.data;
          s_axis_tkeep[c*8+:8] = beat.keep;
          s_axis_tlast[c] = beat.last;
          s_axis_tuser[c] = beat.user;
        end else begin
          s_axis_tvalid[c] = 0;
        end
      end
      // The beat moves at the next rising edge if tready is high now.
      tx_offer_held[c] = 0;
      if (s_axis_tvalid[c] && rst_n) begin
        if (s_axis_tready[c]) begin
          void'(tx_beats[c].pop_front());
          if (cut_beats_left[c] > 0) cut_beats_left[c]--;
        end else begin
          tx_offer_held[c] = 1;
        end
      end
    end

    // AXI out
    for (int c = 0; c < NUM_CH; c++) m_axis_tready[c] = !hold_ready[c] && ($urandom_range(0, 9) < 7);
    check_rx_beats();

    // far-end tokens
    fct_rx_valid = 0;
    if (auto_tokens && link_up && !link_reset && $urandom_range(0, 3) == 0) begin
      int c = $urandom_range(0, NUM_CH - 1);
      if (far_credit[c] <= 448) begin
        fct_rx_valid = 1;
        fct_rx_chan = 4'(c);
        far_credit[c] += 64;
      end
    end

    if (force_token) begin
      fct_rx_valid = 1;
      fct_rx_chan = 4'(force_token_chan);
      far_credit[force_token_chan] += 64;
      force_token = 0;
    end

    // frame starts and reads
    // A start decided in the previous cycle reaches the DUT now, and its
    // first words may be read in the same cycle.
    frm_start = 0;
    frm_rd_en = 0;
    if (start_pending && !link_reset) begin
      frm_start = 1;
      frm_start_chan = 3'(start_pending_chan);
      frm_start_len = 7'(start_pending_len);
      far_credit[start_pending_chan] -= start_pending_len;
      frame_chan = start_pending_chan;
      frame_left = start_pending_len;
      start_pending = 0;
      start_gap = 1;
    end else if (start_gap > 0) begin
      start_gap--;
    end
    if (link_up && !link_reset) begin
      if (frame_left > 0 && $urandom_range(0, 5) != 0) begin
        int num = $urandom_range(1, 4);
        if (num > frame_left) num = frame_left;
        frm_rd_en = 1;
        frm_rd_chan = 3'(frame_chan);
        frm_rd_num = 3'(num);
        frame_left -= num;
        read_chan_q.push_back(frame_chan);
        read_num_q.push_back(num);
        read_delay_q.push_back(cycle + 3);
      end
      // tx_ready of this cycle does not reflect a start seen now, so no
      // decision is taken in the cycle a start reaches the DUT.
      if (frame_left == 0 && !frm_start && start_gap == 0 && $urandom_range(0, 3) != 0) begin
        int first = $urandom_range(0, NUM_CH - 1);
        for (int k = 0; k < NUM_CH; k++) begin
          int c = (first + k) % NUM_CH;
          if (tx_ready[c]) begin
            start_pending = 1;
            start_pending_chan = c;
            start_pending_len = int'(tx_len[c*7+:7]);
            break;
          end
        end
      end
    end else begin
      start_pending = 0;
    end

    // Credit granted in this cycle is used from the next one.
    drive_rx_words();

    // token grants sent by txfrm
    // fct_req of a channel whose FCT reaches the DUT now is stale, so that
    // channel is not chosen in this cycle.
    fct_sent = 0;
    if (fct_pending >= 0) begin
      fct_sent = 1;
      fct_sent_chan = 4'(fct_pending);
      if (fct_pending == NUM_CH) begin
        bc_rx_credit += 8;
        bc_tokens_sent++;
      end else begin
        rx_credit[fct_pending] += 64;
      end
      fct_pending = -1;
    end
    if (force_sent) begin
      fct_pending = force_sent_chan;
      force_sent = 0;
    end else if (auto_rx && link_up && !link_reset && $urandom_range(0, 2) == 0) begin
      int first = $urandom_range(0, NUM_CH - 1);
      for (int k = 0; k < NUM_CH; k++) begin
        int c = (first + k) % NUM_CH;
        if (fct_req[c] && !(fct_sent && fct_sent_chan == 4'(c))) begin
          fct_pending = c;
          break;
        end
      end
    end
    drive_broadcast();
  endtask

  // BROADCAST
  task automatic drive_broadcast();
    if (!bc_offer_held) begin
      s_bc_tvalid = (bc_source.size() != 0) && ($urandom_range(0, 3) != 0);
      if (s_bc_tvalid) s_bc_tdata = bc_source[0];
    end
    bc_offer_held = 0;
    if (s_bc_tvalid && rst_n) begin
      if (s_bc_tready) bc_sent_expect.push_back(bc_source.pop_front());
      else bc_offer_held = 1;
    end

    // A message taken now is popped in the next cycle, and bc_tx_valid of
    // that cycle does not reflect the pop yet.
    bc_tx_pop = bc_pop_pending;
    bc_pop_pending = 0;
    if (!bc_tx_pop && bc_tx_valid && $urandom_range(0, 2) != 0) begin
      if (bc_sent_expect.size() == 0) fail("unexpected broadcast");
      else if (bc_tx_data != bc_sent_expect.pop_front()) fail("broadcast out of order");
      bc_far_credit--;
      if (bc_far_credit < 0) fail("broadcast sent without credit");
      bc_done++;
      bc_pop_pending = 1;
    end
    if (!fct_rx_valid && link_up && !link_reset && bc_far_credit <= 8 &&
        (test_name == "broadcast" || bc_credit_on) &&
        $urandom_range(0, 15) == 0) begin
      fct_rx_valid = 1;
      fct_rx_chan = `YSL_BC_CH;
      bc_far_credit += 8;
    end

    m_bc_tready = !bc_hold_ready && ($urandom_range(0, 2) != 0);
    if (m_bc_tvalid && m_bc_tready) begin
      if (bc_rx_expect.size() == 0) fail("unexpected broadcast delivery");
      else if (m_bc_tdata != bc_rx_expect.pop_front()) fail("broadcast delivery out of order");
      bc_done++;
    end
    rxb_valid = 0;
    if (link_up && !link_reset && bc_rx_credit > 0 && bc_rx_source.size() != 0 && $urandom_range(0, 1) == 0) begin
      rxb_valid = 1;
      rxb_data = bc_rx_source.pop_front();
      bc_rx_expect.push_back(rxb_data);
      bc_rx_credit--;
    end
    if (fct_pending < 0 && fct_req[NUM_CH] && !(fct_sent && fct_sent_chan == `YSL_BC_CH) && link_up &&
        !link_reset && !bc_rx_wait) begin
      fct_pending = NUM_CH;
    end
  endtask

  // ACCEPTED FRAME WORDS
  // Up to four words of at most two channels, each run contiguous and within
  // the credit granted. A quarter of the beats mix two channels.
  task automatic drive_rx_words();
    int slot = 0;
    int chans[2];
    int used = 0;
    int first;
    rxw_valid = 0;
    if (!(auto_rx || rx_write_enable) || !link_up || link_reset) return;
    if ($urandom_range(0, 3) == 0) return;
    first = $urandom_range(0, NUM_CH - 1);
    for (int k = 0; k < NUM_CH && used < 2 && slot < 4; k++) begin
      int c = (first + k) % NUM_CH;
      int take;
      if (rx_words[c].size() == 0 || rx_credit[c] == 0) continue;
      take = $urandom_range(1, 4 - slot);
      if (take > rx_words[c].size()) take = rx_words[c].size();
      if (take > rx_credit[c]) take = rx_credit[c];
      for (int w = 0; w < take; w++) begin
        logic [35:0] word = rx_words[c].pop_front();
        rxw_valid[slot] = 1;
        rxw_chan[slot*3+:3] = 3'(c);
        rxw_data[slot*32+:32] = word[31:0];
        rxw_tag[slot*4+:4] = word[35:32];
        slot++;
      end
      rx_credit[c] -= take;
      chans[used] = c;
      used++;
      if ($urandom_range(0, 3) != 0) break;
    end
  endtask

  // LINK RESET CAUSE
  // link_reset here stands for the flop in ysl_mgmt, which is high from cycle
  // c+1, so c is the cycle before the first edge that samples it high.
  always @(posedge clk) begin
    if (link_reset && !link_reset_prev) link_rise_cycle = cycle - 1;
    link_reset_prev <= link_reset;
  end

  // BANK COLLISIONS SEEN
  always @(posedge clk) begin
    if (|dut.u_rx.port_b_en) two_bank_hits++;
  end

  // DIRECTED TESTS
  task automatic give_token(int chan);
    @(negedge clk);
    force_token = 1;
    force_token_chan = chan;
    @(negedge clk);
  endtask

  task automatic grant_rx(int chan);
    wait (fct_req[chan]);
    @(negedge clk);
    force_sent = 1;
    force_sent_chan = chan;
    @(negedge clk);
  endtask

  function automatic void partial_rx_packet(int chan, int words);
    for (int index = 0; index < words; index++) begin
      logic [31:0] data = $urandom;
      rx_words[chan].push_back({4'b0011, data});
      for (int b = 0; b < 4; b++) rx_expect_bytes[chan].push_back(data[b*8+:8]);
    end
    rx_expect_len[chan].push_back(words * 4);
    rx_expect_user[chan].push_back(1'b1);
  endfunction

  // A frame takes the first 64 words of a 100-word packet on channel 2, and
  // receive packets on channels 3 and 4 are cut by the link reset, one with
  // its newest word in the ring and one with it still in the RAM.
  task automatic link_reset_test();
    add_tx_packet(2, 400, 0, 0);
    add_tx_packet(2, 40, 0, 0);
    add_tx_packet(5, 24, 1, 0);
    give_token(2);
    wait (tx_expect[2].size() == 46 && read_chan_q.size() == 0);
    hold_ready[4] = 1;
    grant_rx(3);
    grant_rx(4);
    partial_rx_packet(3, 5);
    partial_rx_packet(4, 30);
    rx_write_enable = 1;
    wait (rx_words[3].size() == 0 && rx_words[4].size() == 0);
    repeat (40) @(negedge clk);
    rx_write_enable = 0;

    link_reset = 1;
    link_up = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      rx_credit[c] = 0;
      far_credit[c] = 0;
    end
    for (int w = 0; w < 36; w++) void'(tx_expect[2].pop_front());
    discard_expected = 1;
    repeat (16) @(negedge clk);
    link_reset = 0;
    repeat (20) @(negedge clk);
    link_up = 1;
    hold_ready[4] = 0;
    give_token(2);
    give_token(5);
    add_rx_packet(3, 50, 0);
    auto_rx = 1;
  endtask

  // Channels 1 and 4 are cut by a link reset with their buffers full and most
  // of their packets still at the sources, and channel 6 with its packet end
  // already in the buffer and the next packet behind it. Channel 1's source
  // pauses from the reset on and channel 4's offers a beat in every cycle.
  // Every cut beat still at a source must see tready from cycle c+27, and
  // channels 4 and 6 must not wait for channel 1.
  task automatic cut_paused_test();
    int rest;
    add_tx_packet(1, 7000, 0, 0);
    add_tx_packet(4, 7600, 0, 0);
    add_tx_packet(6, 600, 0, 0);
    add_tx_packet(6, 100, 0, 0);
    give_token(1);
    give_token(1);
    give_token(4);
    give_token(4);
    give_token(6);
    wait (read_chan_q.size() == 0 && frame_left == 0 && tx_expect[1].size() == 1750 - 128 &&
          tx_expect[4].size() == 1900 - 128 && tx_expect[6].size() == 150 + 25 - 64);
    repeat (300) @(negedge clk);

    link_reset = 1;
    link_up = 0;
    source_paused[1] = 1;
    source_full[4] = 1;
    for (int c = 0; c < NUM_CH; c++) far_credit[c] = 0;
    discard_expected = 2;
    repeat (5) @(negedge clk);
    frame_left = 0;
    if (read_chan_q.size() != 0) fail("frame reads still in flight five cycles into the link reset");
    tx_expect[1].delete();
    tx_expect[4].delete();
    rest = tx_expect[6].size() - 25;
    for (int w = 0; w < rest; w++) void'(tx_expect[6].pop_front());
    for (int c = 0; c < NUM_CH; c++) cut_ready_last_low[c] = -1;
    cut_beats_left[1] = tx_beats[1].size();
    cut_beats_left[4] = tx_beats[4].size();
    if (cut_beats_left[1] < 300 || cut_beats_left[4] < 300)
      fail($sformatf("only %0d and %0d beats left at the sources", cut_beats_left[1], cut_beats_left[4]));
    cut_ready_from = link_rise_cycle + 27;
    add_tx_packet(1, 200, 0, 0);
    add_tx_packet(4, 200, 1, 0);
    repeat (11) @(negedge clk);
    link_reset = 0;
    repeat (20) @(negedge clk);
    link_up = 1;
    give_token(1);
    give_token(4);
    give_token(6);
    wait (cut_beats_left[4] == 0);
    $display("ch4 cut beats taken by cycle c+%0d, tready last low in c+%0d", cycle - link_rise_cycle,
             cut_ready_last_low[4] - link_rise_cycle);
    repeat (1500) @(negedge clk);
    if (tx_expect[4].size() != 0 || tx_expect[6].size() != 0)
      fail($sformatf("%0d words of ch4 and %0d of ch6 not read while ch1 pauses", tx_expect[4].size(),
                     tx_expect[6].size()));
    source_paused[1] = 0;
    wait (cut_beats_left[1] == 0);
    $display("ch1 cut beats taken by cycle c+%0d, tready last low in c+%0d", cycle - link_rise_cycle,
             cut_ready_last_low[1] - link_rise_cycle);
    if (cut_ready_low != 0) fail($sformatf("tready low in %0d cycles on cut beats", cut_ready_low));
  endtask

  // Broadcast FIFO depths from the specification. Without far-end credit the
  // transmit FIFO takes exactly 16 messages. After a link reset the empty
  // receive FIFO grants exactly two tokens of 8 and takes 16 messages while
  // delivery is held.
  task automatic bc_depth_test();
    for (int m = 0; m < 20; m++) bc_source.push_back({$urandom, $urandom});
    repeat (300) @(negedge clk);
    if (bc_sent_expect.size() != 16)
      fail($sformatf("broadcast TX FIFO took %0d messages, expected 16", bc_sent_expect.size()));
    if (s_bc_tready) fail("s_bc_tready high with 16 messages waiting");

    link_reset = 1;
    link_up = 0;
    bc_rx_credit = 0;
    repeat (16) @(negedge clk);
    link_reset = 0;
    repeat (20) @(negedge clk);
    bc_tokens_sent = 0;
    link_up = 1;
    repeat (100) @(negedge clk);
    if (bc_tokens_sent != 2)
      fail($sformatf("%0d broadcast tokens granted after link reset, expected 2", bc_tokens_sent));

    bc_hold_ready = 1;
    for (int m = 0; m < 16; m++) bc_rx_source.push_back({$urandom, $urandom});
    repeat (100) @(negedge clk);
    if (bc_rx_source.size() != 0 || bc_rx_expect.size() != 16)
      fail($sformatf("broadcast RX FIFO holds %0d messages, expected 16", bc_rx_expect.size()));
    bc_hold_ready = 0;
    bc_credit_on = 1;
    wait (bc_done == 36);
  endtask

  // Words beyond the credit granted are dropped and counted.
  task automatic overrun_test();
    grant_rx(1);
    add_rx_packet(1, 256, 0);
    rx_write_enable = 1;
    wait (rx_words[1].size() == 0);
    rx_write_enable = 0;
    overrun_expected = 3;
    for (int w = 0; w < 3; w++) begin
      rx_words[1].push_back({4'b1000, 32'hDEAD0000 + w});
      rx_credit[1] = 1;
      rx_write_enable = 1;
      wait (rx_words[1].size() == 0);
      rx_write_enable = 0;
      repeat (3) @(negedge clk);
    end
    rx_credit[1] = 0;
    repeat (100) @(negedge clk);
    auto_rx = 1;
  endtask

  // CORE RESET
  // rst_n falls in mid-traffic. Everything in flight is lost, so the
  // scoreboard starts again. New beats are offered from the cycle rst_n
  // rises, so the first cycle after the reset sees them, and every ready
  // must be up in that cycle.
  function automatic void add_random_traffic(int packets);
    int length;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int p = 0; p < packets; p++) begin
        length = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 16) : $urandom_range(1, 600);
        add_tx_packet(c, length, $urandom_range(0, 7) == 0, $urandom_range(0, 30) == 0);
        add_rx_packet(c, $urandom_range(1, 700), $urandom_range(0, 7) == 0);
      end
    end
  endfunction

  function automatic void clear_state();
    for (int c = 0; c < NUM_CH; c++) begin
      tx_beats[c].delete();
      tx_expect[c].delete();
      tx_offer_held[c] = 0;
      rx_words[c].delete();
      rx_expect_bytes[c].delete();
      rx_expect_len[c].delete();
      rx_expect_user[c].delete();
      rx_got_bytes[c].delete();
      rx_credit[c] = 0;
      far_credit[c] = 0;
    end
    frame_left = 0;
    start_pending = 0;
    start_gap = 0;
    read_chan_q.delete();
    read_num_q.delete();
    read_delay_q.delete();
    bc_source.delete();
    bc_sent_expect.delete();
    bc_rx_source.delete();
    bc_rx_expect.delete();
    bc_offer_held = 0;
    bc_far_credit = 0;
    bc_rx_credit = 0;
    bc_pop_pending = 0;
    fct_pending = -1;
    force_token = 0;
    force_sent = 0;
    bad_keep_sent = 0;
    bad_keep_events = 0;
    overrun_events = 0;
    overrun_expected = 0;
    discard_events = 0;
    discard_expected = 0;
    bc_overrun_events = 0;
  endfunction

  task automatic drive_idle();
    s_axis_tvalid = 0;
    s_bc_tvalid = 0;
    m_axis_tready = 0;
    m_bc_tready = 0;
    frm_start = 0;
    frm_rd_en = 0;
    fct_sent = 0;
    fct_rx_valid = 0;
    rxw_valid = 0;
    rxb_valid = 0;
    bc_tx_pop = 0;
  endtask

  task automatic core_reset_test();
    repeat (3000) @(negedge clk);
    reset_start_cycle = cycle + 2;
    reset_end_cycle = cycle + 12;
    wait (!rst_n);
    @(negedge clk);
    add_random_traffic(10);
    for (int m = 0; m < 20; m++) begin
      bc_source.push_back({$urandom, $urandom});
      bc_rx_source.push_back({$urandom, $urandom});
    end
    bc_credit_on = 1;
    wait (reset_count == 1);
    @(negedge clk);
    if (s_axis_tready != '1 || !s_bc_tready) fail("ready not up in the first cycle after the reset");
    repeat (4) @(negedge clk);
    link_up = 1;
  endtask

  // STIMULUS
  initial begin
    int seed = 1;
    int length;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(seed));
    s_axis_tvalid = 0;
    m_axis_tready = 0;
    s_bc_tvalid = 0;
    m_bc_tready = 0;
    bc_tx_pop = 0;
    rxw_valid = 0;
    rxb_valid = 0;
    frm_start = 0;
    frm_rd_en = 0;
    fct_sent = 0;
    fct_rx_valid = 0;
    cfg_tx_wait = 16'd64;
    for (int c = 0; c < NUM_CH; c++) begin
      far_credit[c] = 0;
      rx_credit[c] = 0;
      tx_packets_sent[c] = 0;
      cut_beats_left[c] = 0;
      cut_ready_last_low[c] = -1;
    end

    if (test_name == "random") begin
      add_random_traffic(40);
    end else if (test_name == "core_reset") begin
      add_random_traffic(20);
    end else begin
      auto_tokens = 0;
      auto_rx = 0;
    end

    begin
      int total = 0;
      for (int c = 0; c < NUM_CH; c++) total += tx_expect[c].size();
      $display("TX words queued %0d", total);
    end
    repeat (8) @(posedge clk);
    #1;
    if (s_axis_tready !== 0 || m_axis_tvalid !== 0 || s_bc_tready !== 0 || m_bc_tvalid !== 0)
      fail("handshake outputs not low in reset");
    @(negedge clk);
    rst_n = 1;
    repeat (4) @(negedge clk);
    link_up = 1;

    if (test_name == "link_reset") link_reset_test();
    else if (test_name == "cut_paused") cut_paused_test();
    else if (test_name == "overrun") overrun_test();
    else if (test_name == "bc_depth") bc_depth_test();
    else if (test_name == "core_reset") core_reset_test();
    else if (test_name == "broadcast") begin
      for (int m = 0; m < 60; m++) begin
        bc_source.push_back({$urandom, $urandom});
        bc_rx_source.push_back({$urandom, $urandom});
      end
      wait (bc_done == 120);
    end

    // RANDOM TRAFFIC
    repeat (CYCLES) begin
      @(posedge clk);
      if (tx_expect_done() && rx_words_done() && rx_delivered()) break;
    end
    phase = 1;
    repeat (200) @(posedge clk);

    report();
  end

  function automatic bit tx_expect_done();
    for (int c = 0; c < NUM_CH; c++) if (tx_expect[c].size() != 0) return 0;
    return 1;
  endfunction

  function automatic bit rx_words_done();
    for (int c = 0; c < NUM_CH; c++) if (rx_words[c].size() != 0) return 0;
    return 1;
  endfunction

  function automatic bit rx_delivered();
    for (int c = 0; c < NUM_CH; c++) if (rx_expect_len[c].size() != 0) return 0;
    return 1;
  endfunction

  task automatic report();
    int tx_left = 0;
    int rx_left = 0;
    phase = 9;
    for (int c = 0; c < NUM_CH; c++) begin
      tx_left += tx_expect[c].size();
      rx_left += rx_expect_len[c].size();
    end
    if (tx_left != 0) fail($sformatf("%0d TX words never read", tx_left));
    if (rx_left != 0) fail($sformatf("%0d RX packets never delivered", rx_left));
    if (bad_keep_events != bad_keep_sent)
      fail($sformatf("bad TKEEP events %0d expected %0d", bad_keep_events, bad_keep_sent));
    if (bc_overrun_events != 0) fail($sformatf("%0d broadcast overrun events", bc_overrun_events));
    if (overrun_events != overrun_expected)
      fail($sformatf("overrun events %0d expected %0d", overrun_events, overrun_expected));
    if (bc_source.size() + bc_sent_expect.size() + bc_rx_source.size() + bc_rx_expect.size() != 0)
      fail("broadcast messages left over");
    if (discard_events != discard_expected)
      fail($sformatf("discard events %0d expected %0d", discard_events, discard_expected));
    if (tx_occupancy != 0) fail($sformatf("tx_occupancy %0d after drain", tx_occupancy));
    $display("vcbuf %s: cycles %0d, TX words %0d, RX packets %0d, two-write banks %0d, bad TKEEP %0d",
             test_name, cycle, tx_words_read, rx_packets_done, two_bank_hits, bad_keep_events);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  endtask

endmodule
