// Self-checking unit testbench of the receive check.
`timescale 1ns / 1ps
module tb_rxchk;
  import rxchk_tb_pkg::*;

  // CLOCK AND RESET
  bit clk = 0;
  bit rst_n = 0;
  bit link_reset = 0;
  always #5 clk = ~clk;

  // DUT
  bit          rx_beat_valid;
  bit  [127:0] rx_beat_data;
  bit  [ 15:0] rx_beat_k;
  bit  [  3:0] rx_beat_err;
  bit          rx_break;
  bit          tx_set_change;
  bit  [ 15:0] cfg_nack_timeout = 16'd2048;
  bit  [  7:0] cfg_ack_delay = 8'd32;
  bit          ack_sent;
  bit          nack_sent;
  wire [  3:0] rxw_valid;
  wire [ 11:0] rxw_chan;
  wire [127:0] rxw_data;
  wire [ 15:0] rxw_tag;
  wire         rxb_valid;
  wire [ 63:0] rxb_data;
  wire         fct_rx_valid;
  wire [  3:0] fct_rx_chan;
  wire         fb_valid;
  wire         fb_nack;
  wire         fb_pol;
  wire [  6:0] fb_seq;
  wire         ack_due;
  wire         nack_due;
  wire         rx_pol;
  wire [  6:0] rx_seq;
  wire         nack_pol;
  wire [  6:0] nack_seq;
  wire         lctl_rx_valid;
  wire [  3:0] lctl_rx_type;
  wire [  3:0] lctl_rx_mask;
  wire [ 11:0] evt;

  ysl_rxchk u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cg_test_en      (1'b0),
      .link_reset      (link_reset),
      .cfg_nack_timeout(cfg_nack_timeout),
      .cfg_ack_delay   (cfg_ack_delay),
      .rx_beat_valid   (rx_beat_valid),
      .rx_beat_data    (rx_beat_data),
      .rx_beat_k       (rx_beat_k),
      .rx_beat_err     (rx_beat_err),
      .rx_break        (rx_break),
      .tx_set_change   (tx_set_change),
      .rxw_valid       (rxw_valid),
      .rxw_chan        (rxw_chan),
      .rxw_data        (rxw_data),
      .rxw_tag         (rxw_tag),
      .rxb_valid       (rxb_valid),
      .rxb_data        (rxb_data),
      .fct_rx_valid    (fct_rx_valid),
      .fct_rx_chan     (fct_rx_chan),
      .fb_valid        (fb_valid),
      .fb_nack         (fb_nack),
      .fb_pol          (fb_pol),
      .fb_seq          (fb_seq),
      .ack_due         (ack_due),
      .nack_due        (nack_due),
      .rx_pol          (rx_pol),
      .rx_seq          (rx_seq),
      .nack_pol        (nack_pol),
      .nack_seq        (nack_seq),
      .ack_sent        (ack_sent),
      .nack_sent       (nack_sent),
      .lctl_rx_valid   (lctl_rx_valid),
      .lctl_rx_type    (lctl_rx_type),
      .lctl_rx_mask    (lctl_rx_mask),
      .evt             (evt)
  );

  // SCOREBOARD STATE
  model_c model;
  packer_c packer;
  elem_t stream[$];
  rxword_t got_words[$];
  bit [63:0] got_bc[$];
  bit [3:0] got_fct[$];
  fb_t got_fb[$];
  bit [7:0] got_lctl[$];
  bit [7:0] got_ack[$];
  bit [7:0] got_nack[$];
  bit [7:0] got_states[$];
  int evt_count[12];
  int errors = 0;
  int hold_max = 0;
  int fifo_max = 0;
  int ack_delay_max = 3;
  int nack_delay_max = 3;
  int cycle = 0;
  int last_word_cycle = 0;
  int ack_due_rise[$];
  int fct_cycle[$];
  string test_name;

  task automatic fail(string text);
    errors++;
    if (errors < 20) $display("ERROR [%0d] %s", cycle, text);
  endtask

  // MONITORS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !link_reset) begin
      for (int i = 0; i < 4; i++) begin
        if (rxw_valid[i]) begin
          got_words.push_back('{chan: rxw_chan[i*3+:3], tag: rxw_tag[i*4+:4], data: rxw_data[i*32+:32]});
          last_word_cycle <= cycle;
        end
      end
      if (rxb_valid) got_bc.push_back(rxb_data);
      if (fct_rx_valid) begin
        got_fct.push_back(fct_rx_chan);
        fct_cycle.push_back(cycle);
      end
      if (fb_valid) got_fb.push_back('{nack: fb_nack, pol: fb_pol, seq: fb_seq});
      if (lctl_rx_valid) got_lctl.push_back({lctl_rx_type, lctl_rx_mask});
      if (got_states.size() == 0 || got_states[$] != {rx_pol, rx_seq}) got_states.push_back({rx_pol, rx_seq});
      for (int i = 0; i < 12; i++) if (evt[i]) evt_count[i]++;
      if (ack_due && !$past(ack_due)) ack_due_rise.push_back(cycle);
    end
    begin
      int level;
      level = int'(8'(u_dut.u_assemble.wr_ptr_reg - u_dut.u_hold.rd_ptr_reg));
      if (level > hold_max) hold_max = level;
      if (int'(u_dut.u_demux.count_reg) > fifo_max) fifo_max = int'(u_dut.u_demux.count_reg);
    end
  end

  // TXFRM STAND-IN
  // Places the ACK and NACK a few cycles after they become due. The word
  // carries the values of the cycle in which it is placed, the sent pulse
  // follows in the next cycle, and the request is ignored in that cycle.
  int ack_wait = 0;
  int nack_wait = 0;
  bit ack_placed = 0;
  bit nack_placed = 0;
  bit hold_nack = 0;
  int nack_sent_count = 0;
  always @(negedge clk) begin
    bit place_ack;
    bit place_nack;
    place_ack  = 0;
    place_nack = 0;
    ack_sent  <= ack_placed;
    nack_sent <= nack_placed;
    if (rst_n && !link_reset) begin
      if (ack_due && !ack_placed) begin
        if (ack_wait == 0) begin
          place_ack = 1;
          got_ack.push_back({rx_pol, rx_seq});
          ack_wait = $urandom_range(ack_delay_max);
        end else ack_wait--;
      end
      if (nack_due && !nack_placed && !hold_nack) begin
        if (nack_wait == 0) begin
          place_nack = 1;
          got_nack.push_back({nack_pol, nack_seq});
          nack_sent_count++;
          nack_wait = $urandom_range(nack_delay_max);
        end else nack_wait--;
      end
    end
    ack_placed  = place_ack;
    nack_placed = place_nack;
  end

  // An accepted item is covered by an ACK in good time. Tokens may wait for
  // the ACK delay, so the bound allows that delay and the stand-in's own.
  int owed_cycles = 0;
  bit [7:0] last_ack_value = 8'h00;
  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      owed_cycles <= 0;
      last_ack_value <= 8'h00;
    end else begin
      if (ack_placed) last_ack_value <= {rx_pol, rx_seq};
      if (rx_seq != last_ack_value[6:0] && !ack_due && !ack_placed) owed_cycles <= owed_cycles + 1;
      else owed_cycles <= 0;
      if (owed_cycles == int'(cfg_ack_delay) + ack_delay_max + 8)
        fail($sformatf("snc_rx %0d accepted and no ACK due for %0d cycles", rx_seq, owed_cycles));
    end
  end

  // DRIVER
  bit stop_drive = 0;

  task automatic drive_beats();
    while (packer.beats.size() > 0 && !stop_drive) begin
      beat_t b = packer.beats.pop_front();
      @(negedge clk);
      rx_beat_valid = b.valid;
      rx_beat_data  = b.data;
      rx_beat_k     = b.k;
      rx_beat_err   = b.err;
      rx_break      = b.brk;
    end
    @(negedge clk);
    rx_beat_valid = 0;
    rx_break = 0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic emit(elem_t e);
    stream.push_back(e);
    model.put(e);
  endtask

  task automatic emit_all(ref elem_t list[$]);
    foreach (list[i]) emit(list[i]);
  endtask

  task automatic flush_stream();
    packer.pack(stream);
    stream.delete();
    drive_beats();
  endtask

  // CHECKS
  function automatic bit is_subsequence(ref bit [7:0] path[$], ref bit [7:0] full_path[$], output int last);
    int j = 0;
    last = -1;
    foreach (path[i]) begin
      while (j < full_path.size() && full_path[j] != path[i]) j++;
      if (j == full_path.size()) return 0;
      last = j;
    end
    return 1;
  endfunction

  function automatic bit nacks_match();
    int j = 0;
    foreach (model.exp_nack[i]) begin
      if (j < got_nack.size() && got_nack[j] == model.exp_nack[i]) j++;
      else if (!model.nack_optional[i]) return 0;
    end
    return j == got_nack.size();
  endfunction

  task automatic check_all();
    int last_state;
    int last_ack;
    if (got_words.size() != model.exp_words.size())
      fail($sformatf("rxw words: got %0d expected %0d", got_words.size(), model.exp_words.size()));
    foreach (model.exp_words[i]) begin
      if (i >= got_words.size()) break;
      if (got_words[i] != model.exp_words[i]) begin
        fail($sformatf("rxw word %0d: got chan %0d tag %h data %h, expected chan %0d tag %h data %h", i,
                       got_words[i].chan, got_words[i].tag, got_words[i].data, model.exp_words[i].chan,
                       model.exp_words[i].tag, model.exp_words[i].data));
        break;
      end
    end
    if (got_bc != model.exp_bc) begin
      fail($sformatf("rxb: got %0d expected %0d", got_bc.size(), model.exp_bc.size()));
      foreach (got_bc[i]) if (i < model.exp_bc.size() && got_bc[i] != model.exp_bc[i]) begin
        $display("  rxb %0d: got %h expected %h", i, got_bc[i], model.exp_bc[i]);
        break;
      end
    end
    if (got_fct != model.exp_fct) fail($sformatf("fct_rx: got %0d expected %0d", got_fct.size(), model.exp_fct.size()));
    if (got_fb != model.exp_fb) fail($sformatf("fb: got %0d expected %0d", got_fb.size(), model.exp_fb.size()));
    if (got_lctl != model.exp_lctl) fail($sformatf("lctl: got %0d expected %0d", got_lctl.size(), model.exp_lctl.size()));
    // A NACK not yet sent when recovering ends is withdrawn, so the NACKs sent
    // are the model's in order, with only those left out that it marks as
    // possibly withdrawn.
    if (!nacks_match()) begin
      fail($sformatf("NACKs: got %0d expected %0d", got_nack.size(), model.exp_nack.size()));
      foreach (got_nack[i]) $display("  got NACK %0d: pol %0d seq %0d", i, got_nack[i][7], got_nack[i][6:0]);
      foreach (model.exp_nack[i]) $display("  exp NACK %0d: pol %0d seq %0d", i, model.exp_nack[i][7], model.exp_nack[i][6:0]);
    end
    if ({rx_pol, rx_seq} != {model.p, model.snc})
      fail($sformatf("final state p %0d snc %0d, expected p %0d snc %0d", rx_pol, rx_seq, model.p, model.snc));
    if (!is_subsequence(got_states, model.states, last_state)) fail("receive state path is not the model's");
    if (ack_due) fail("ACK still due after drain");
    if (nack_due) fail("NACK still due after drain");
    if (model.reasons > 0 && got_ack.size() == 0) fail("no ACK sent");
    if (model.reasons == 0 && got_ack.size() != 0) fail("ACK sent without a reason");
    foreach (got_ack[i]) begin
      bit found = 0;
      foreach (model.states[j]) if (model.states[j] == got_ack[i]) found = 1;
      if (!found) fail($sformatf("ACK %0d carries a state the model never had", i));
    end
    if (got_ack.size() > 0 && model.last_reason_state >= 0) begin
      last_ack = -1;
      for (int j = model.states.size() - 1; j >= 0; j--) begin
        if (model.states[j] == got_ack[$]) begin
          last_ack = j;
          break;
        end
      end
      if (last_ack < model.last_reason_state) fail("last ACK is older than the last ACK reason");
    end
    if (evt_count[`YSL_EV_FRAME_OK] != model.frames_ok)
      fail($sformatf("FRAME_OK events %0d expected %0d", evt_count[`YSL_EV_FRAME_OK], model.frames_ok));
    if (evt_count[`YSL_EV_BC_OK] != model.bc_ok) fail("BC_OK event count");
    if (evt_count[`YSL_EV_FCT_OK] != model.fct_ok) fail("FCT_OK event count");
    if (evt_count[`YSL_EV_RETRY_RX] != model.retry_rx) fail("RETRY_RX event count");
    if (evt_count[`YSL_EV_CRC_ERR] != model.crc_err)
      fail($sformatf("CRC_ERR events %0d expected %0d", evt_count[`YSL_EV_CRC_ERR], model.crc_err));
    if (hold_max > 128) fail($sformatf("hold buffer over capacity: %0d", hold_max));
  endtask

  task automatic reset_dut();
    rst_n = 0;
    rx_beat_valid = 0;
    rx_break = 0;
    repeat (8) @(negedge clk);
    rst_n = 1;
    @(negedge clk);
  endtask

  // RANDOM TRAFFIC
  // A sender that reacts to the model's receiver as the far end would,
  // with errors, stale and duplicate items, gaps and breaks thrown in.
  bit p_tx;
  bit [6:0] snc_tx;
  item_c hist[128];
  int error_pct = 4;

  function automatic item_c new_item(int kind, int max_len);
    item_c it = new();
    int len;
    it.kind = kind;
    it.seq = snc_tx + 7'd1;
    if (kind == 0) begin
      it.chan = 4'($urandom_range(7));
      len = $urandom_range(max_len, 1);
      if ($urandom_range(3) == 0) len = max_len;
      for (int i = 0; i < len; i++) begin
        it.data.push_back($urandom);
        it.tag.push_back($urandom_range(5) == 0 ? {1'b1, 1'($urandom_range(1)), 2'($urandom_range(3))} : 4'b0011);
      end
    end else if (kind == 1) begin
      it.msg = {$urandom, $urandom};
    end else begin
      it.chan = 4'($urandom_range(8));
    end
    return it;
  endfunction

  // A FULL carries the last number assigned before it on the wire
  function automatic elem_t random_unsequenced(bit pol, bit [6:0] last_seq);
    case ($urandom_range(3))
      0: return scw(T_ACK, 4'd0, 1'($urandom_range(1)), 7'($urandom));
      1: return scw(T_NACK, 4'd0, 1'($urandom_range(1)), 7'($urandom));
      2: return scw(T_FULL, 4'd0, pol, last_seq);
      default: return scw(4'(8 + $urandom_range(2)), 4'($urandom_range(15)), 1'b0, 7'd0);
    endcase
  endfunction

  task automatic send_item(item_c it, bit pol, bit allow_damage);
    elem_t words[$];
    it.build(pol, words);
    // controls between frame words, outside the CRC
    if (words.size() > 2 && $urandom_range(9) == 0) begin
      words.insert($urandom_range(words.size() - 1, 1), random_unsequenced(pol, it.seq - 7'd1));
    end
    if (allow_damage && $urandom_range(99) < error_pct) begin
      int at = $urandom_range(words.size() - 1);
      case ($urandom_range(4))
        0: words[at].w[$urandom_range(31)] ^= 1'b1;
        1: words[at].err = 1;
        2: words.delete(at);
        3: words.insert(at, break_elem());
        default: words[at].k ^= 4'b0010;
      endcase
    end
    emit_all(words);
  endtask

  // The far end reacts no sooner than ten beats after the error, which
  // stands in for the round trip of the NACK.
  task automatic replay(bit lose_retry);
    elem_t e;
    repeat (40) emit(null_word());
    p_tx = model.p;
    e = scw(T_RETRY, 4'd0, p_tx, 7'd0);
    if (lose_retry) e.w[20] ^= 1'b1;
    emit(e);
    for (bit [6:0] s = model.snc + 7'd1; s != snc_tx + 7'd1; s++) begin
      if (hist[s] != null) send_item(hist[s], p_tx, 1);
    end
  endtask

  task automatic gen_random(int items, int max_len);
    int in_flight = -1;
    elem_t words[$];
    for (int n = 0; n < items; n++) begin
      int pick = $urandom_range(99);
      if (pick < 70) begin
        item_c it = new_item(pick < 55 ? 0 : (pick < 60 ? 1 : 2), max_len);
        hist[it.seq] = it;
        snc_tx = it.seq;
        send_item(it, p_tx, 1);
      end else if (pick < 74) begin
        words.delete();
        idle_frame(p_tx, snc_tx, words);
        emit_all(words);
      end else if (pick < 82) begin
        emit(random_unsequenced(p_tx, snc_tx));
      end else if (pick < 85 && hist[snc_tx] != null) begin
        // duplicate of a recent item
        bit [6:0] s = snc_tx - 7'($urandom_range(3));
        if (hist[s] != null) send_item(hist[s], p_tx, 0);
      end else if (pick < 87 && hist[snc_tx] != null && model.p == p_tx) begin
        // stale item with the other polarity
        send_item(hist[snc_tx], !p_tx, 0);
      end else if (pick < 88) begin
        // gap: a number is skipped
        snc_tx++;
        hist[snc_tx] = null;
      end else if (pick < 89) begin
        emit(break_elem());
      end else if (pick < 90) begin
        elem_t bad = ctrl_word(32'h0000_00BC);
        emit(bad);
      end else begin
        words.delete();
        idle_frame(p_tx, snc_tx, words);
        emit_all(words);
      end

      // far end reaction to the receiver's NACK after a few items in flight
      if (model.rec && in_flight < 0) in_flight = $urandom_range(3);
      if (in_flight == 0) begin
        // the replay cannot restore items lost to a skipped number
        for (bit [6:0] s = model.snc + 7'd1; s != snc_tx + 7'd1; s++) begin
          if (hist[s] == null) begin
            item_c it = new_item(2, 1);
            it.seq = s;
            hist[s] = it;
          end
        end
        replay($urandom_range(9) == 0);
        in_flight = -1;
      end else if (in_flight > 0) begin
        in_flight--;
      end
      if (stream.size() > 400) flush_stream();
    end
    // settle: replay until the receiver is out of recovery
    for (int tries = 0; tries < 20 && model.rec; tries++) replay(0);
    flush_stream();
  endtask

  // DIRECTED CASES
  task automatic send_new(item_c it);
    hist[it.seq] = it;
    snc_tx = it.seq;
    send_item(it, p_tx, 0);
  endtask

  function automatic beat_t beat_of(elem_t w0, elem_t w1, elem_t w2, elem_t w3);
    beat_t b = '0;
    elem_t list[4] = '{w0, w1, w2, w3};
    b.valid = 1;
    foreach (list[i]) begin
      b.data[i*32+:32] = list[i].w;
      b.k[i*4+:4] = list[i].k;
      b.err[i] = list[i].err;
    end
    return b;
  endfunction

  task automatic test_dr1();
    elem_t words[$];
    item_c it;
    packer.null_pct = 0;
    packer.idle_pct = 0;
    for (int i = 0; i < 8; i++) send_new(new_item(0, 8));
    flush_stream();

    // frame 9 with two data words, and FCT 10 in the same beat
    it = new_item(0, 2);
    it.data.delete();
    it.tag.delete();
    repeat (2) begin
      it.data.push_back($urandom);
      it.tag.push_back(4'b0011);
    end
    hist[it.seq] = it;
    snc_tx = it.seq;
    words.delete();
    it.build(p_tx, words);
    it = new_item(2, 1);
    it.chan = 4'd5;
    hist[it.seq] = it;
    snc_tx = it.seq;
    it.build(p_tx, words);
    foreach (words[i]) model.put(words[i]);
    packer.beats.push_back(beat_of(words[0], null_word(), null_word(), null_word()));
    packer.beats.push_back(beat_of(words[1], words[2], words[3], words[4]));
    drive_beats();
    idle(40);
    if (got_fct.size() != 1 || got_fct[0] != 4'd5) fail("DR-1: FCT 10 not accepted");
    if (rx_seq != 7'd10) fail($sformatf("DR-1: snc_rx %0d, expected 10", rx_seq));
    if (got_nack.size() != 0) fail("DR-1: NACK on error-free traffic");
  endtask

  task automatic test_ack_nack_beat();
    elem_t a = scw(T_ACK, 4'd0, 1'b0, 7'd17);
    elem_t n = scw(T_NACK, 4'd0, 1'b1, 7'd21);
    model.put(a);
    model.put(n);
    packer.beats.push_back(beat_of(a, n, null_word(), null_word()));
    drive_beats();
    idle(20);
    if (got_fb.size() != 2 || got_fb[0] != '{nack: 0, pol: 0, seq: 17} || got_fb[1] != '{nack: 1, pol: 1, seq: 21})
      fail("ACK and NACK in one beat not reported in wire order");
  endtask

  // Frame 6 accepted, its ACK lost, the far end times out and replays it
  // after RETRY, and frame 7 of the same channel follows at once.
  task automatic test_review_case();
    item_c six;
    item_c seven;
    elem_t words[$];
    int acks_before;
    packer.null_pct = 0;
    packer.idle_pct = 0;
    for (int i = 0; i < 5; i++) send_new(new_item(0, 16));
    six = new_item(0, 16);
    six.chan = 4'd3;
    send_new(six);
    flush_stream();
    idle(30);
    acks_before = got_ack.size();
    p_tx = !p_tx;
    emit(scw(T_RETRY, 4'd0, p_tx, 7'd0));
    send_item(six, p_tx, 0);
    seven = new_item(0, 16);
    seven.chan = 4'd3;
    hist[seven.seq] = seven;
    snc_tx = seven.seq;
    send_item(seven, p_tx, 0);
    flush_stream();
    idle(60);
    if (rx_seq != 7'd7) fail($sformatf("review case: snc_rx %0d, expected 7", rx_seq));
    if (got_ack.size() == acks_before) fail("review case: no ACK after the duplicate");
    if (got_nack.size() != 0) fail("review case: NACK raised");
  endtask

  // Continuous 64-word frames at four words a beat, one empty beat in 512
  task automatic test_stream64();
    int start;
    int beats_sent = 0;
    int frames = 400;
    packer.null_pct = 0;
    packer.idle_pct = 0;
    for (int i = 0; i < frames; i++) begin
      item_c it = new_item(0, 64);
      it.data.delete();
      it.tag.delete();
      for (int j = 0; j < 64; j++) begin
        it.data.push_back($urandom);
        it.tag.push_back(4'b0011);
      end
      send_new(it);
      if (i % 7 == 0) emit(scw(T_FCT, 4'(i % 8), p_tx, ++snc_tx));
    end
    packer.pack(stream);
    stream.delete();
    for (int i = 511; i < packer.beats.size(); i += 512) packer.beats.insert(i, beat_t'(0));
    beats_sent = packer.beats.size();
    start = cycle;
    drive_beats();
    idle(30);
    if (hold_max > 100) fail($sformatf("stream: hold buffer peaked at %0d words", hold_max));
    if (fifo_max > 1) fail($sformatf("stream: input FIFO held %0d beats", fifo_max));
    // pipeline depth plus the 16 cycles in which the last frame drains
    if (last_word_cycle - start > beats_sent + 30)
      fail($sformatf("stream: release fell behind, last word %0d cycles after %0d beats",
                     last_word_cycle - start, beats_sent));
    $display("stream64: %0d beats, last word after %0d cycles, hold peak %0d words, FIFO peak %0d",
             beats_sent, last_word_cycle - start, hold_max, fifo_max);
  endtask

  // Short frames: release must finish two frames a cycle when needed
  task automatic test_short_frames();
    int start;
    int beats_sent;
    packer.null_pct = 0;
    packer.idle_pct = 0;
    for (int i = 0; i < 600; i++) begin
      send_new(new_item(0, 1 + (i % 5)));
      if (i % 9 == 4) begin
        // a stale copy to be skipped on the way
        send_item(hist[snc_tx], !p_tx, 0);
      end
    end
    packer.pack(stream);
    stream.delete();
    beats_sent = packer.beats.size();
    start = cycle;
    drive_beats();
    idle(30);
    if (last_word_cycle - start > beats_sent + 12)
      fail($sformatf("short frames: release fell behind (%0d cycles for %0d beats)", last_word_cycle - start,
                     beats_sent));
    $display("short frames: %0d beats, last word after %0d cycles", beats_sent, last_word_cycle - start);
  endtask

  task automatic test_lost_retry();
    elem_t e;
    for (int i = 0; i < 4; i++) send_new(new_item(0, 8));
    begin
      item_c it = new_item(0, 8);
      elem_t words[$];
      hist[it.seq] = it;
      snc_tx = it.seq;
      it.build(p_tx, words);
      words[2].w[3] ^= 1'b1;  // CRC error
      emit_all(words);
    end
    send_new(new_item(0, 8));  // in flight, stale after the NACK
    replay(1);
    send_new(new_item(0, 8));
    flush_stream();
    idle(60);
    if (got_nack.size() != 1) fail($sformatf("lost RETRY: %0d NACKs, expected 1", got_nack.size()));
    if (rx_seq != snc_tx) fail("lost RETRY: replay not accepted");
  endtask

  task automatic test_nack_timeout();
    elem_t e = break_elem();
    cfg_nack_timeout = 16'd100;
    send_new(new_item(0, 4));
    emit(e);
    flush_stream();
    idle(400);
    if (got_nack.size() < 3) fail($sformatf("NACK timeout: %0d NACKs in 400 cycles", got_nack.size()));
    foreach (got_nack[i]) if (got_nack[i] != got_nack[0]) fail("NACK timeout: resent NACK differs");
    replay(0);
    flush_stream();
    idle(40);
    foreach (got_nack[i]) if (got_nack[i] != got_nack[0]) fail("NACK timeout: resent NACK differs");
    // the model expects the first NACK only
    while (got_nack.size() > 1) void'(got_nack.pop_back());
  endtask

  task automatic test_full_cases();
    for (int i = 0; i < 3; i++) send_new(new_item(0, 4));
    emit(scw(T_FULL, 4'd0, p_tx, snc_tx));  // valid, ACK due
    emit(scw(T_FULL, 4'd0, !p_tx, snc_tx + 7'd5));  // other polarity, ignored
    emit(scw(T_FULL, 4'd0, p_tx, snc_tx - 7'd3));  // behind, ignored
    emit(scw(T_SIF, 4'd0, p_tx, snc_tx));
    emit(data_word(1));
    emit(data_word(2));
    emit(data_word(3));
    flush_stream();
    idle(40);
    if (got_nack.size() != 0) fail("FULL: valid FULL or SIF caused a NACK");
    emit(scw(T_FULL, 4'd0, p_tx, snc_tx + 7'd2));  // ahead, a gap
    flush_stream();
    idle(40);
    if (got_nack.size() != 1) fail("FULL: a FULL ahead was not a gap");
    replay(0);
    emit(scw(T_SIF, 4'd0, p_tx, snc_tx + 7'd1));  // SIF ahead, a gap
    flush_stream();
    idle(40);
    replay(0);
    flush_stream();
    idle(40);
  endtask

  task automatic test_ack_delay();
    item_c it = new_item(2, 1);
    int rise;
    cfg_ack_delay = 8'd20;
    ack_due_rise.delete();
    fct_cycle.delete();
    send_new(it);
    flush_stream();
    idle(60);
    if (fct_cycle.size() != 1 || ack_due_rise.size() != 1) fail("ACK delay: no FCT or no ACK");
    else begin
      rise = ack_due_rise[0] - fct_cycle[0];
      if (rise < 20 || rise > 22) fail($sformatf("ACK delay: ACK due %0d cycles after the FCT", rise));
    end
  endtask

  // Link reset in mid-traffic, then a fresh link from number 1
  task automatic test_link_reset();
    for (int i = 0; i < 30; i++) send_new(new_item(0, 32));
    packer.pack(stream);
    stream.delete();
    fork
      drive_beats();
      begin
        idle(60);
        @(negedge clk);
        link_reset = 1;
        stop_drive = 1;
        idle(16);
        link_reset = 0;
      end
    join
    idle(20);
    packer.beats.delete();
    stop_drive = 0;
    if (rx_seq != 0 || rx_pol != 0 || ack_due || nack_due) fail("link reset: receive state not cleared");
    foreach (got_words[i]) begin
      if (i >= model.exp_words.size() || got_words[i] != model.exp_words[i]) begin
        fail("link reset: words before the reset are not a prefix of the stream");
        break;
      end
    end
    // fresh start
    got_words.delete();
    got_fct.delete();
    got_bc.delete();
    got_fb.delete();
    got_lctl.delete();
    got_ack.delete();
    got_nack.delete();
    got_states.delete();
    evt_count = '{default: 0};
    model = new();
    p_tx = 0;
    snc_tx = 0;
    foreach (hist[i]) hist[i] = null;
    for (int i = 0; i < 20; i++) send_new(new_item(0, 32));
    flush_stream();
    idle(60);
  endtask

  // A new transmit lane set makes the NACK of a recovery due again, with the
  // same fields. Outside recovery, or while the NACK is still due, it adds
  // nothing.
  task automatic pulse_set_change();
    @(negedge clk);
    tx_set_change = 1;
    @(negedge clk);
    tx_set_change = 0;
  endtask

  task automatic test_set_change();
    int sent;
    for (int i = 0; i < 3; i++) send_new(new_item(0, 8));
    flush_stream();
    idle(20);
    pulse_set_change();
    idle(20);
    if (got_nack.size() != 0) fail("set change: NACK outside recovery");

    emit(break_elem());
    flush_stream();
    idle(20);
    if (got_nack.size() != 1) fail("set change: no NACK for the break");
    pulse_set_change();
    idle(20);
    if (got_nack.size() != 2 || got_nack[1] != got_nack[0]) fail("set change: NACK not sent again");
    pulse_set_change();
    idle(20);
    if (got_nack.size() != 3 || got_nack[2] != got_nack[0]) fail("set change: second NACK not sent again");

    // a pulse while the NACK is still due adds no second one
    hold_nack = 1;
    pulse_set_change();
    idle(5);
    pulse_set_change();
    idle(5);
    hold_nack = 0;
    idle(20);
    if (got_nack.size() != 4 || got_nack[3] != got_nack[0]) fail("set change: pulses while due sent extra NACKs");

    // the same value again in the cycle its sent pulse arrives
    wait (nack_due);
    hold_nack = 1;
    idle(3);
    hold_nack = 0;
    @(posedge clk);
    while (!nack_sent) @(posedge clk);
    @(negedge clk);
    tx_set_change = 1;
    @(negedge clk);
    tx_set_change = 0;
    idle(20);
    sent = got_nack.size();
    if (sent < 5) fail("set change: no NACK after a pulse");
    foreach (got_nack[i]) if (got_nack[i] != got_nack[0]) fail("set change: a resent NACK differs");

    replay(0);
    flush_stream();
    idle(40);
    pulse_set_change();
    idle(20);
    if (got_nack.size() != sent) fail("set change: NACK after recovering ended");
    // the model expects the first NACK only
    while (got_nack.size() > 1) void'(got_nack.pop_back());
  endtask

  // A NACK still due when recovering ends is withdrawn.
  task automatic test_withdraw();
    for (int i = 0; i < 3; i++) send_new(new_item(0, 8));
    flush_stream();
    hold_nack = 1;
    emit(break_elem());
    flush_stream();
    idle(10);
    if (!nack_due) fail("withdraw: NACK not due");
    replay(0);
    flush_stream();
    idle(20);
    if (nack_due) fail("withdraw: NACK still due after the replay");
    hold_nack = 0;
    idle(20);
    if (got_nack.size() != 0) fail("withdraw: a withdrawn NACK was sent");
    model.nack_optional[$] = 1;
    send_new(new_item(0, 8));
    flush_stream();
    idle(40);
  endtask

  // Beats of four CRC-8 words every cycle overflow the input FIFO
  task automatic test_overflow();
    int framing = evt_count[`YSL_EV_FRAMING_ERR];
    for (int i = 0; i < 40; i++) begin
      packer.beats.push_back(beat_of(scw(T_LREQ, 4'd1, 0, 0), scw(T_LREQ, 4'd2, 0, 0), scw(T_LREQ, 4'd3, 0, 0),
                                     scw(T_LREQ, 4'd4, 0, 0)));
    end
    drive_beats();
    idle(200);
    if (u_dut.u_demux.count_reg != 0) fail("overflow: input FIFO did not drain");
    if (evt_count[`YSL_EV_FRAMING_ERR] == framing) fail("overflow: not counted");
    if (got_nack.size() != 1) fail("overflow: loss not reported as an error");
    if (got_lctl.size() >= 160) fail("overflow: nothing was dropped");
  endtask

  // DAMAGED FRAMES
  // One data frame of four words with an EOP after the second is damaged as
  // the case names, then replayed. A damaged frame counts once in CRC_ERR,
  // whatever ends it, and an invalid word outside a frame counts nowhere.
  task automatic test_damage(string name);
    item_c it;
    elem_t words[$];
    elem_t ack;
    int crc_before;
    int framing_before;
    int gap_before;
    int crc_expected = 1;
    int nacks_expected = 1;
    for (int i = 0; i < 3; i++) send_new(new_item(0, 8));
    flush_stream();
    idle(30);
    crc_before = evt_count[`YSL_EV_CRC_ERR];
    framing_before = evt_count[`YSL_EV_FRAMING_ERR];
    gap_before = evt_count[`YSL_EV_SEQ_GAP];

    it = new_item(0, 4);
    it.data.delete();
    it.tag.delete();
    for (int i = 0; i < 4; i++) begin
      it.data.push_back($urandom);
      it.tag.push_back(4'b0011);
    end
    hist[it.seq] = it;
    snc_tx = it.seq;

    // SDF, D0, D1, EOP, D2, D3, EDF
    it.tag[1] = (name == "damage_eop5") ? 4'b1011 : 4'b1000;
    it.build(p_tx, words);
    case (name)
      "damage_edf": words[6].err = 1;
      "damage_data": words[2].err = 1;
      "damage_ack": begin
        ack = scw(T_ACK, 4'd0, 1'b0, 7'd1);
        ack.err = 1;
        words.insert(4, ack);
      end
      "damage_eop0", "damage_eop5": words[3].w[16] ^= 1'b1;
      "damage_twice": begin
        words[1].err = 1;
        words[6].err = 1;
      end
      "damage_crc": begin
        words[2].err = 1;
        words[4].w[5] ^= 1'b1;
      end
      "damage_retry": begin
        words[4].err = 1;
        void'(words.pop_back());
      end
      "damage_break": begin
        words[4].err = 1;
        words[5] = break_elem();
        words.delete(6);
      end
      "damage_idle": begin
        hist[it.seq] = null;
        snc_tx = it.seq - 7'd1;
        words.delete();
        idle_frame(p_tx, snc_tx, words);
        words[1].err = 1;
        words[3].err = 1;
      end
      "damage_outside": begin
        words.insert(0, data_word(32'h1234_5678));
        words[0].err = 1;
        words[0].k = 4'b0001;
        crc_expected = 0;
        nacks_expected = 0;
      end
      default: fail($sformatf("unknown damage case %s", name));
    endcase
    emit_all(words);
    flush_stream();
    idle(40);
    if (got_nack.size() != nacks_expected)
      fail($sformatf("%s: %0d NACKs, expected %0d", name, got_nack.size(), nacks_expected));
    if (model.rec) replay(0);
    flush_stream();
    idle(60);
    if (evt_count[`YSL_EV_CRC_ERR] - crc_before != crc_expected)
      fail($sformatf("%s: CRC_ERR +%0d, expected +%0d", name, evt_count[`YSL_EV_CRC_ERR] - crc_before,
                     crc_expected));
    if (evt_count[`YSL_EV_FRAMING_ERR] != framing_before)
      fail($sformatf("%s: FRAMING_ERR +%0d", name, evt_count[`YSL_EV_FRAMING_ERR] - framing_before));
    if (evt_count[`YSL_EV_SEQ_GAP] != gap_before)
      fail($sformatf("%s: SEQ_GAP +%0d", name, evt_count[`YSL_EV_SEQ_GAP] - gap_before));
    if (rx_seq != snc_tx) fail($sformatf("%s: snc_rx %0d after the replay, expected %0d", name, rx_seq, snc_tx));
  endtask

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new();
    model.debug = $test$plusargs("debug");
    packer = new();
    p_tx = 0;
    snc_tx = 0;
    reset_dut();

    case (test_name)
      "dr1": test_dr1();
      "ack_nack_beat": test_ack_nack_beat();
      "review": test_review_case();
      "stream64": test_stream64();
      "short_frames": test_short_frames();
      "lost_retry": test_lost_retry();
      "nack_timeout": test_nack_timeout();
      "full": test_full_cases();
      "ack_delay": test_ack_delay();
      "link_reset": test_link_reset();
      "overflow": test_overflow();
      "set_change": test_set_change();
      "withdraw": test_withdraw();
      "damage_edf", "damage_data", "damage_ack", "damage_eop0", "damage_eop5", "damage_twice", "damage_crc",
          "damage_retry", "damage_break", "damage_idle", "damage_outside":
      test_damage(test_name);
      "random": gen_random(1500, 64);
      "random_short": gen_random(3000, 6);
      "random_loose": begin
        packer.rule_break_pct = 20;
        packer.idle_pct = 20;
        gen_random(1500, 24);
      end
      "random_clean": begin
        error_pct = 0;
        gen_random(1500, 64);
      end
      default: begin
        $display("unknown test %s", test_name);
        errors++;
      end
    endcase

    idle(100);
    if (test_name != "overflow") check_all();
    if (errors == 0) $display("PASS rxchk %s seed %0d (%0d words, %0d NACKs, hold peak %0d)", test_name, seed,
                              got_words.size(), got_nack.size(), hold_max);
    else $display("FAIL rxchk %s seed %0d (%0d errors)", test_name, seed, errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    #20ms;
    $display("FAIL rxchk %s: cycle watchdog", test_name);
    $finish;
  end

endmodule
