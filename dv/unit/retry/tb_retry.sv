// Self-checking unit testbench of the retry unit.
`timescale 1ns / 1ps
`include "ysl_defs.vh"
module tb_retry;

  // CLOCK AND RESET
  bit clk = 0;
  always #5 clk = ~clk;

  bit          rst_n = 0;
  bit          link_reset = 0;
  bit          retry_hold = 0;
  bit  [ 15:0] cfg_ack_timeout = 16'd600;
  bit  [  3:0] st_wr_en;
  bit  [143:0] st_wr_entry;
  bit          st_bc_wr;
  bit  [ 63:0] st_bc_data;
  bit          st_fct_wr;
  bit  [  3:0] st_fct_chan;
  bit  [  1:0] item_valid;
  bit  [  3:0] item_kind;
  bit  [ 13:0] item_seq;
  bit  [  6:0] snc_tx;
  bit  [  2:0] st_pend_items;
  bit  [ 10:0] st_pend_data;
  wire         st_room_data;
  wire         st_room_bc;
  wire         st_room_fct;
  wire         p_tx;
  bit          fb_valid;
  bit          fb_nack;
  bit          fb_pol;
  bit  [  6:0] fb_seq;
  wire         rp_req;
  bit          rp_start;
  wire         rp_active;
  wire         rp_valid;
  wire [143:0] rp_data;
  wire [  2:0] rp_num;
  bit          rp_ready;
  wire [  6:0] outstanding;
  wire [  5:0] evt;

  ysl_retry u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cg_test_en     (1'b0),
      .link_reset     (link_reset),
      .retry_hold     (retry_hold),
      .cfg_ack_timeout(cfg_ack_timeout),
      .st_wr_en       (st_wr_en),
      .st_wr_entry    (st_wr_entry),
      .st_bc_wr       (st_bc_wr),
      .st_bc_data     (st_bc_data),
      .st_fct_wr      (st_fct_wr),
      .st_fct_chan    (st_fct_chan),
      .item_valid     (item_valid),
      .item_kind      (item_kind),
      .item_seq       (item_seq),
      .snc_tx         (snc_tx),
      .st_pend_items  (st_pend_items),
      .st_pend_data   (st_pend_data),
      .st_room_data   (st_room_data),
      .st_room_bc     (st_room_bc),
      .st_room_fct    (st_room_fct),
      .p_tx           (p_tx),
      .fb_valid       (fb_valid),
      .fb_nack        (fb_nack),
      .fb_pol         (fb_pol),
      .fb_seq         (fb_seq),
      .rp_req         (rp_req),
      .rp_start       (rp_start),
      .rp_active      (rp_active),
      .rp_valid       (rp_valid),
      .rp_data        (rp_data),
      .rp_num         (rp_num),
      .rp_ready       (rp_ready),
      .outstanding    (outstanding),
      .evt            (evt)
  );

  localparam int KIND_DATA = 0;
  localparam int KIND_BC = 1;
  localparam int KIND_FCT = 2;

  // KNOBS
  string test_name;
  int seed;
  int errors = 0;
  int cycle = 0;
  bit far_end_on = 0;  // receiver model answers, else the test drives feedback
  bit items_on = 0;
  int item_target = 0;  // stop starting items at this id, 0 for no limit
  int item_rate = 60;  // percent per cycle
  int data_share = 70;
  int bc_share = 10;
  int max_len = 64;
  int ready_rate = 80;
  int write_rate = 4;  // entries per cycle at most
  bit hold_start = 0;  // do not answer rp_req
  bit dr2_mode = 0;  // answer rp_req in the cycle the last open item is reported
  int fwd_error_rate = 0;  // per thousand items
  int back_loss_rate = 0;  // per thousand feedback words
  int ack_rate = 30;
  int nack_timeout = 900;
  int min_len = 1;
  int report_delay = 6;  // cycles from start to report at most
  int start_wait_max = 4;  // cycles the framer takes to reach its frame boundary
  bit long_start = 0;  // a frame of more than four words holds the next start, as in txfrm
  bit long_prev = 0;
  int dr2_starts = 0;

  // ITEMS BY ABSOLUTE ID
  int kind_of[int];
  int len_of[int];
  bit [35:0] entry_of[int];  // id * 256 + index
  bit [63:0] msg_of[int];
  int chan_of[int];
  int ready_at[int];
  int snc = 0;  // last assigned
  int snc_seen = 0;  // snc_tx as the DUT sampled it at the last edge
  int reported = 0;
  int inflight[$];
  int head_written = 0;
  int data_used = 0;
  int bc_used = 0;
  int fct_used = 0;
  int freed_to = 0;

  // outstanding is registered, so this is acked as of the cycle before the last edge
  function automatic int acked_abs();
    return snc_seen - int'(outstanding);
  endfunction

  function automatic int id_of_seq(int seq);
    return reported - ((reported - seq) & 127);
  endfunction

  // STATISTICS
  int replays = 0;
  int ignored = 0;
  int acks_taken = 0;
  int nacks_taken = 0;
  int timeouts = 0;
  int replayed_items = 0;
  int delivered = 0;
  int replay_log[$];  // ids replayed since the last rp_start

  // FEEDBACK INTO THE DUT
  typedef struct {
    int arrive;
    bit nack;
    bit pol;
    int seq;
  } fb_t;
  fb_t back_q[$];
  int back_last = 0;

  task automatic send_fb(bit nack, bit pol, int seq, int delay);
    fb_t word;
    word.arrive = (cycle + delay > back_last) ? cycle + delay : back_last + 1;
    back_last = word.arrive;
    word.nack = nack;
    word.pol = pol;
    word.seq = seq & 127;
    back_q.push_back(word);
  endtask

  // WIRE TO THE FAR END
  typedef struct {
    int arrive;
    bit retry;
    bit pol;
    int id;
  } wire_t;
  wire_t fwd_q[$];
  int    fwd_last = 0;

  task automatic wire_send(bit retry, bit pol, int id);
    wire_t word;
    int delay = 20 + $urandom_range(30);
    word.arrive = (cycle + delay > fwd_last) ? cycle + delay : fwd_last + 1;
    fwd_last = word.arrive;
    word.retry = retry;
    word.pol = pol;
    word.id = id;
    fwd_q.push_back(word);
  endtask

  // FAR END
  int rx_delivered = 0;
  bit p_rx = 0;
  bit recovering = 0;
  bit ack_due = 0;
  int nack_timer = 0;
  bit nack_pol_saved;
  int nack_seq_saved;

  task automatic rx_error();
    if (!recovering) begin
      send_fb(1, p_rx, rx_delivered, 20 + $urandom_range(30));
      nack_pol_saved = p_rx;
      nack_seq_saved = rx_delivered;
      p_rx = !p_rx;
      recovering = 1;
      nack_timer = 0;
    end
  endtask

  task automatic rx_item(wire_t word);
    int ahead;
    if (word.pol != p_rx) return;
    if (recovering) recovering = 0;
    ahead = (word.id - rx_delivered) & 127;
    if (ahead == 1) begin
      if (word.id != rx_delivered + 1) begin
        $display("ERROR %0d: far end accepted item %0d after %0d", cycle, word.id, rx_delivered);
        errors++;
      end
      rx_delivered = word.id;
      delivered++;
      ack_due = 1;
    end else if (ahead == 0 || ahead >= 128 - 62) begin
      ack_due = 1;
    end else begin
      rx_error();
    end
  endtask

  task automatic far_end_step();
    while (fwd_q.size() > 0 && fwd_q[0].arrive <= cycle) begin
      wire_t word = fwd_q.pop_front();
      bit bad = $urandom_range(999) < fwd_error_rate;
      if (word.retry) begin
        if (!bad) begin
          p_rx = word.pol;
          recovering = 0;
        end
      end else if (bad) begin
        rx_error();
      end else begin
        rx_item(word);
      end
    end
    if (recovering) begin
      nack_timer++;
      if (nack_timer >= nack_timeout) begin
        send_fb(1, nack_pol_saved, nack_seq_saved, 20 + $urandom_range(30));
        nack_timer = 0;
      end
    end
    if (ack_due && $urandom_range(99) < ack_rate) begin
      send_fb(0, p_rx, rx_delivered, 20 + $urandom_range(30));
      ack_due = 0;
    end
  endtask

  // ITEM SOURCE
  task automatic start_item();
    int roll = $urandom_range(99);
    int kind = (roll < data_share) ? KIND_DATA : (roll < data_share + bc_share) ? KIND_BC : KIND_FCT;
    int id;
    if (kind == KIND_DATA && !st_room_data) return;
    if (kind == KIND_BC && !st_room_bc) return;
    if (kind == KIND_FCT && !st_room_fct) return;
    snc++;
    id = snc;
    kind_of[id] = kind;
    if (kind == KIND_DATA) begin
      int words = 1 + (($urandom_range(
          3
      ) == 0) ? $urandom_range(
          max_len - 1
      ) : $urandom_range(
          (max_len < 8 ? max_len : 8) - 1
      ));
      int index = 0;
      int chan = $urandom_range(7);
      if (words < min_len) words = min_len;
      long_start = words > 4;
      entry_of[id*256+index++] = {`YSL_K_CTRL, 8'h00, 8'(chan), `YSL_FRM_SDF, `YSL_KS_FRM};
      for (int w = 0; w < words; w++) begin
        entry_of[id*256+index++] = {`YSL_K_DATA, $urandom()};
        if ($urandom_range(7) == 0) begin
          entry_of[id*256+index++] = {`YSL_K_CTRL, 8'h00, 8'h04, `YSL_FRM_EOP, `YSL_KS_FRM};
        end
      end
      entry_of[id*256+index++] = {`YSL_K_CTRL, 8'h00, 8'h00, 1'b0, 7'(id), `YSL_KS_EDF};
      len_of[id] = index;
    end else if (kind == KIND_BC) begin
      msg_of[id] = {$urandom(), $urandom()};
      len_of[id] = 4;
    end else begin
      chan_of[id] = $urandom_range(8);
      len_of[id]  = 1;
    end
    ready_at[id] = cycle + $urandom_range(report_delay);
    inflight.push_back(id);
  endtask

  // ITEM WRITES AND REPORTS
  int reported_now;

  task automatic report(int id, int kind, ref int count);
    item_valid[count] = 1'b1;
    item_kind[count*2+:2] = 2'(kind);
    item_seq[count*7+:7] = 7'(id);
    count++;
    reported = id;
    reported_now++;
    if (kind == KIND_DATA) data_used += len_of[id];
    if (kind == KIND_BC) bc_used++;
    if (kind == KIND_FCT) fct_used++;
    wire_send(0, p_tx, id);
  endtask

  task automatic emit();
    int budget = 1 + $urandom_range(write_rate - 1);
    int slot = 0;
    int count = 0;
    bit used_end = 0;
    bit used_fct = 0;
    reported_now = 0;
    while (inflight.size() > 0 && count < 2) begin
      int id = inflight[0];
      int kind = kind_of[id];
      if (ready_at[id] > cycle) break;
      if (kind == KIND_DATA) begin
        while (head_written < len_of[id] - 1 && slot < budget) begin
          st_wr_entry[slot*36+:36] = entry_of[id*256+head_written];
          st_wr_en[slot] = 1'b1;
          head_written++;
          slot++;
        end
        if (used_end || head_written < len_of[id] - 1 || slot >= budget) break;
        st_wr_entry[slot*36+:36] = entry_of[id*256+head_written];
        st_wr_en[slot] = 1'b1;
        slot++;
        head_written = 0;
        used_end = 1;
        report(id, kind, count);
        void'(inflight.pop_front());
      end else if (kind == KIND_BC) begin
        if (used_end || head_written != 0) break;
        st_bc_wr   = 1'b1;
        st_bc_data = msg_of[id];
        used_end   = 1;
        report(id, kind, count);
        void'(inflight.pop_front());
      end else begin
        if (used_fct) break;
        st_fct_wr   = 1'b1;
        st_fct_chan = 4'(chan_of[id]);
        used_fct    = 1;
        report(id, kind, count);
        void'(inflight.pop_front());
      end
    end
  endtask

  // REPLAY INTAKE AND CHECK
  bit [35:0] asm_entry         [$];
  int        next_expected = 0;

  function automatic bit item_matches(int id);
    int kind;
    if (!kind_of.exists(id)) return 0;
    kind = kind_of[id];
    if (kind == KIND_DATA) begin
      if (asm_entry.size() != len_of[id]) return 0;
      for (int index = 0; index < len_of[id]; index++) begin
        if (asm_entry[index] != entry_of[id*256+index]) return 0;
      end
      return 1;
    end
    if (kind == KIND_BC) begin
      return asm_entry.size() == 4 && asm_entry[1] == {`YSL_K_DATA, msg_of[id][31:0]} &&
          asm_entry[2] == {`YSL_K_DATA, msg_of[id][63:32]} &&
          asm_entry[3] == {`YSL_K_CTRL, 8'h00, 8'h00, 1'b0, 7'(id), `YSL_KS_EBF};
    end
    return asm_entry.size() == 1 &&
        asm_entry[0] == {`YSL_K_CTRL, 8'h00, 1'b0, 7'(id), `YSL_SCW_FCT, 4'(chan_of[id]), `YSL_KS_SCW};
  endfunction

  task automatic replay_item_done(int seq);
    int id = id_of_seq(seq);
    if (id < next_expected) begin
      $display("ERROR %0d: replayed item %0d out of order, expected %0d or later", cycle, id,
               next_expected);
      errors++;
    end
    for (int skipped = next_expected; skipped < id; skipped++) begin
      if (skipped > acked_abs()) begin
        $display("ERROR %0d: replay skipped item %0d that is not acknowledged (acked %0d)", cycle,
                 skipped, acked_abs());
        errors++;
      end
    end
    if (!item_matches(id)) begin
      $display("ERROR %0d: replayed item %0d differs from the item sent", cycle, id);
      errors++;
    end
    next_expected = id + 1;
    replayed_items++;
    replay_log.push_back(id);
    wire_send(0, p_tx, id);
    asm_entry.delete();
  endtask

  task automatic replay_entry(bit [35:0] entry);
    asm_entry.push_back(entry);
    if (asm_entry[0][35:32] == `YSL_K_CTRL && asm_entry[0][7:0] == `YSL_KS_SCW) begin
      replay_item_done(int'(entry[22:16]));
    end else if (asm_entry[0][15:0] == {`YSL_FRM_SBF, `YSL_KS_FRM}) begin
      if (asm_entry.size() == 4) replay_item_done(int'(entry[14:8]));
    end else if (asm_entry[0][15:0] == {`YSL_FRM_SDF, `YSL_KS_FRM}) begin
      if (entry[35:32] == `YSL_K_CTRL && entry[7:0] == `YSL_KS_EDF) begin
        replay_item_done(int'(entry[14:8]));
      end
      if (asm_entry.size() > 200) begin
        $display("ERROR %0d: replayed data item never ends", cycle);
        errors++;
        asm_entry.delete();
      end
    end else begin
      $display("ERROR %0d: replayed entry %h starts no item", cycle, entry);
      errors++;
      asm_entry.delete();
    end
  endtask

  // MAIN LOOP
  bit p_tx_model = 0;
  bit guard = 0;
  bit start_prev = 0;
  bit decide = 0;  // the framer starts the replay in this cycle
  bit decided_prev = 0;
  bit ready_next = 0;
  int start_wait = 0;
  bit active_prev = 0;
  int acked_prev = 0;
  int quiet = 0;  // cycles the ACK timer should have run
  bit drive_fb_direct = 0;

  task automatic check_cycle();
    int acked_now = acked_abs();
    int out_rep = reported - acked_now;

    if (p_tx !== p_tx_model) begin
      $display("ERROR %0d: p_tx %0d, expected %0d", cycle, p_tx, p_tx_model);
      errors++;
      p_tx_model = p_tx;
    end
    if (start_prev && rp_req) begin
      $display("ERROR %0d: rp_req still high in the cycle after rp_start", cycle);
      errors++;
    end
    if (start_prev && !rp_active) begin
      $display("ERROR %0d: rp_active low in the cycle after rp_start", cycle);
      errors++;
    end
    if (snc - acked_now > 63 || out_rep < 0) begin
      $display("ERROR %0d: window broken, snc %0d acked %0d reported %0d", cycle, snc, acked_now,
               reported);
      errors++;
    end
    if (acked_now < acked_prev) begin
      $display("ERROR %0d: acked went back from %0d to %0d", cycle, acked_prev, acked_now);
      errors++;
    end
    if (far_end_on && acked_now > rx_delivered) begin
      $display("ERROR %0d: acked %0d beyond delivered %0d", cycle, acked_now, rx_delivered);
      errors++;
    end

    // Store occupancy of the items still held
    while (freed_to < acked_now) begin
      freed_to++;
      if (kind_of[freed_to] == KIND_DATA) data_used -= len_of[freed_to];
      if (kind_of[freed_to] == KIND_BC) bc_used--;
      if (kind_of[freed_to] == KIND_FCT) fct_used--;
    end
    if (data_used + head_written > 1024 || bc_used > 16 || fct_used > 64) begin
      $display("ERROR %0d: store overflow, data %0d bc %0d fct %0d", cycle, data_used, bc_used,
               fct_used);
      errors++;
    end

    // Events
    if (evt[`YSL_EV_FB_IGNORED]) ignored++;
    if (evt[`YSL_EV_ACK_TAKEN]) acks_taken++;
    if (evt[`YSL_EV_NACK_TAKEN]) nacks_taken++;
    if (evt[`YSL_EV_ACK_TIMEOUT]) begin
      timeouts++;
      if (quiet + 3 < int'(cfg_ack_timeout)) begin
        $display("ERROR %0d: ACK timeout after %0d quiet cycles, timeout %0d", cycle, quiet,
                 cfg_ack_timeout);
        errors++;
      end
    end
    if (quiet > int'(cfg_ack_timeout) + 12) begin
      $display("ERROR %0d: ACK timeout missed after %0d quiet cycles", cycle, quiet);
      errors++;
      quiet = 0;
    end

    // Replay end
    if (active_prev && !rp_active) begin
      for (int id = next_expected; id <= reported; id++) begin
        if (id > acked_now) begin
          $display("ERROR %0d: replay ended before item %0d (acked %0d)", cycle, id, acked_now);
          errors++;
          break;
        end
      end
    end
    if (rp_valid && !rp_active) begin
      $display("ERROR %0d: rp_valid outside a replay", cycle);
      errors++;
    end
  endtask

  bit reset_prev = 1;

  task automatic one_cycle();
    int acked_now;
    snc_seen = snc;
    if (!link_reset && !reset_prev) check_cycle();
    reset_prev = link_reset || !rst_n;
    acked_now  = acked_abs();

    // Timer expectation
    if (acked_now != acked_prev || start_prev || evt[`YSL_EV_NACK_TAKEN] ||
        evt[`YSL_EV_ACK_TIMEOUT] || reported == acked_now) begin
      quiet = 0;
    end else if (!retry_hold && !rp_req) begin
      quiet++;
    end
    acked_prev  = acked_now;
    active_prev = rp_active;

    // Defaults
    st_wr_en    = 4'b0000;
    st_wr_entry = '0;
    st_bc_wr    = 1'b0;
    st_fct_wr   = 1'b0;
    item_valid  = 2'b00;
    item_kind   = 4'b0000;
    item_seq    = 14'd0;
    rp_start    = decided_prev;
    rp_ready    = ready_next;
    fb_valid    = 1'b0;
    decide      = 1'b0;
    ready_next  = 1'b0;

    if (!link_reset && rst_n) begin
      // Sources
      int snc_before = snc;
      int owed = 0;
      long_start = 0;
      if (items_on && !rp_req && !rp_active && !guard && !long_prev && inflight.size() < 6 &&
          (item_target == 0 || snc < item_target) && $urandom_range(
              99
          ) < item_rate) begin
        start_item();
      end
      long_prev = long_start;

      // What txfrm owes: items and entries started before this cycle and not yet handed over
      foreach (inflight[index]) begin
        if (inflight[index] <= snc_before && kind_of[inflight[index]] == KIND_DATA) begin
          owed += len_of[inflight[index]];
        end
      end
      st_pend_items = 3'(inflight.size() - (snc - snc_before));
      st_pend_data = 11'(owed - head_written);
      emit();
      snc_tx = 7'(snc);

      // Replay answer
      // The framer decides in this cycle and rp_start follows from its flop in the next. It
      // ignores rp_req in the cycle after a decision, where the request is still high.
      decide = 1'b0;
      if (rp_req && !hold_start && !decided_prev) begin
        if (start_wait > 0) begin
          start_wait--;
        end else if (rp_active || inflight.size() == 0 && (reported_now == 0 || dr2_mode || $urandom_range(
                1
            ) == 0)) begin
          decide = 1'b1;
        end
      end

      // Replay stream: rp_ready is the framer's flop, set from what it saw in the cycle before
      if (rp_ready && rp_valid) begin
        for (int slot = 0; slot < int'(rp_num); slot++) replay_entry(rp_data[slot*36+:36]);
      end
      ready_next = rp_active && !rp_req && !decide && $urandom_range(99) < ready_rate;

      if (decide) begin
        replays++;
        if (reported_now != 0) dr2_starts++;
        asm_entry.delete();
        replay_log.delete();
        next_expected = acked_now + 1;
        wire_send(1, !p_tx, 0);
        start_wait = $urandom_range(start_wait_max);
      end
      if (rp_start) p_tx_model = !p_tx_model;

      // Feedback
      if (far_end_on) far_end_step();
      if (back_q.size() > 0 && back_q[0].arrive <= cycle) begin
        fb_t word = back_q.pop_front();
        if ($urandom_range(999) >= back_loss_rate) begin
          fb_valid = 1'b1;
          fb_nack  = word.nack;
          fb_pol   = word.pol;
          fb_seq   = 7'(word.seq);
        end
      end
    end
    guard        = rp_start;
    start_prev   = rp_start;
    decided_prev = decide;
  endtask

  // RESET HELPERS
  task automatic clear_model();
    kind_of.delete();
    len_of.delete();
    entry_of.delete();
    msg_of.delete();
    chan_of.delete();
    ready_at.delete();
    snc = 0;
    snc_seen = 0;
    reported = 0;
    inflight.delete();
    head_written = 0;
    data_used = 0;
    bc_used = 0;
    fct_used = 0;
    freed_to = 0;
    back_q.delete();
    fwd_q.delete();
    back_last = 0;
    fwd_last = 0;
    rx_delivered = 0;
    p_rx = 0;
    recovering = 0;
    ack_due = 0;
    p_tx_model = 0;
    guard = 0;
    start_prev = 0;
    decide = 0;
    decided_prev = 0;
    ready_next = 0;
    active_prev = 0;
    acked_prev = 0;
    quiet = 0;
    asm_entry.delete();
    next_expected = 0;
    snc_tx = 7'd0;
  endtask

  // Test code changes inputs 2 ns after the edge, away from the gated clocks.
  task automatic tick();
    @(posedge clk);
    #2;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) tick();
  endtask

  task automatic wait_reported(int id);
    int limit = 20000;
    while (reported < id && limit > 0) begin
      tick();
      limit--;
    end
    if (limit == 0) begin
      $display("ERROR %0d: item %0d never reported", cycle, id);
      errors++;
    end
  endtask

  task automatic wait_replay_done();
    int limit = 20000;
    while ((rp_req || rp_active) && limit > 0) begin
      tick();
      limit--;
    end
    if (limit == 0) begin
      $display("ERROR %0d: replay never ended", cycle);
      errors++;
    end
    tick();
  endtask

  task automatic wait_rp_req();
    int limit = 100;
    while (!rp_req && limit > 0) begin
      tick();
      limit--;
    end
    if (limit == 0) begin
      $display("ERROR %0d: rp_req never rose", cycle);
      errors++;
    end
  endtask

  task automatic expect_int(string what, int got, int want);
    if (got != want) begin
      $display("ERROR %0d: %s is %0d, expected %0d", cycle, what, got, want);
      errors++;
    end
  endtask

  task automatic expect_log(string what, int first, int last);
    bit ok = replay_log.size() == last - first + 1;
    for (int index = 0; ok && index < replay_log.size(); index++) begin
      if (replay_log[index] != first + index) ok = 0;
    end
    if (!ok) begin
      $display("ERROR %0d: %s replayed %p, expected %0d to %0d", cycle, what, replay_log, first,
               last);
      errors++;
    end
  endtask

  task automatic make_items(int count);
    item_target = snc + count;
    items_on = 1;
    wait_reported(item_target);
    items_on = 0;
    wait_cycles(2);
  endtask

  // Two feedback words in consecutive cycles
  task automatic feedback_pair(bit nack0, bit pol0, int seq0, bit nack1, bit pol1, int seq1);
    send_fb(nack0, pol0, seq0, 1);
    send_fb(nack1, pol1, seq1, 1);
  endtask

  // DIRECTED CASES
  task automatic test_nack_free();
    bit pol;
    make_items(10);
    pol = p_tx;
    feedback_pair(0, pol, 4, 1, pol, 7);
    wait_rp_req();
    wait_replay_done();
    expect_int("acked", acked_abs(), 7);
    expect_int("ignored", ignored, 0);
    expect_int("ACKs taken", acks_taken, 1);
    expect_int("NACKs taken", nacks_taken, 1);
    expect_log("NACK while freeing", 8, 10);
  endtask

  task automatic test_beat_orders();
    bit pol;
    make_items(10);
    pol = p_tx;
    feedback_pair(0, pol, 3, 1, pol, 6);
    wait_rp_req();
    wait_replay_done();
    expect_int("acked after ACK then NACK", acked_abs(), 6);
    expect_log("ACK then NACK", 7, 10);
    expect_int("ignored after ACK then NACK", ignored, 0);

    make_items(5);
    pol = p_tx;
    feedback_pair(1, pol, 12, 0, pol, 11);
    wait_rp_req();
    wait_replay_done();
    expect_int("acked after NACK then older ACK", acked_abs(), 12);
    expect_log("NACK then older ACK", 13, 15);
    expect_int("ignored after NACK then older ACK", ignored, 1);

    make_items(5);
    pol = p_tx;
    hold_start = 1;
    feedback_pair(1, pol, 17, 0, pol, 19);
    wait_rp_req();
    wait_cycles(6);
    hold_start = 0;
    wait_replay_done();
    expect_int("acked after NACK then newer ACK", acked_abs(), 19);
    expect_log("NACK then newer ACK", 20, 20);
    expect_int("ignored after NACK then newer ACK", ignored, 1);
  endtask

  task automatic test_stale();
    bit pol;
    int acked_before;
    int ignored_before;
    make_items(12);
    pol = p_tx;
    send_fb(1, pol, 2, 1);
    wait_rp_req();
    wait_replay_done();
    acked_before   = acked_abs();
    ignored_before = ignored;
    send_fb(0, pol, 8, 1);
    send_fb(1, pol, 9, 3);
    wait_cycles(10);
    expect_int("acked after stale feedback", acked_abs(), acked_before);
    expect_int("rp_req after stale feedback", rp_req, 0);
    expect_int("p_tx after stale feedback", p_tx, !pol);
    expect_int("stale feedback ignored", ignored - ignored_before, 2);
    send_fb(0, !pol, 8, 1);
    wait_cycles(6);
    expect_int("acked after a current ACK", acked_abs(), 8);
  endtask

  task automatic test_nack_replay();
    bit pol;
    int limit = 5000;
    make_items(30);
    pol = p_tx;
    ready_rate = 15;
    // A slow replay of 30 items may outlast the ACK timeout, which would restart it
    cfg_ack_timeout = 16'd4000;
    send_fb(1, pol, 2, 1);
    wait_rp_req();
    while (replay_log.size() < 3 && limit > 0) begin
      tick();
      limit--;
    end
    send_fb(1, !pol, 4, 1);
    wait_cycles(4);
    while ((rp_req || rp_active) && limit > 0) begin
      tick();
      limit--;
    end
    expect_int("replays", replays, 2);
    expect_log("restarted replay", 5, 30);
    ready_rate = 80;
  endtask

  task automatic test_ack_replay();
    bit pol;
    int limit = 5000;
    make_items(30);
    pol = p_tx;
    ready_rate = 10;
    send_fb(1, pol, 2, 1);
    wait_rp_req();
    while (replay_log.size() < 2 && limit > 0) begin
      tick();
      limit--;
    end
    send_fb(0, !pol, 20, 1);
    wait_replay_done();
    expect_int("acked after ACK in replay", acked_abs(), 20);
    expect_int("replays", replays, 1);
    if (replay_log.size() > 2 + 6 + 10 || replay_log[replay_log.size()-1] != 30 ||
        replay_log[replay_log.size()-10] != 21) begin
      $display("ERROR %0d: ACK in replay gave %p", cycle, replay_log);
      errors++;
    end
    ready_rate = 80;
  endtask

  task automatic test_timeout_hold();
    int start;
    int fired = 0;
    cfg_ack_timeout = 16'd200;
    retry_hold = 1;
    make_items(5);
    wait_cycles(1000);
    expect_int("replays while held", replays, 0);
    expect_int("rp_req while held", rp_req, 0);
    retry_hold = 0;
    start = cycle;
    while (!rp_req && cycle - start < 400) tick();
    fired = cycle - start;
    if (fired < 195 || fired > 215) begin
      $display("ERROR %0d: ACK timeout after %0d released cycles, timeout 200", cycle, fired);
      errors++;
    end
    wait_replay_done();
    expect_log("timeout replay", 1, 5);
    expect_int("timeouts", timeouts, 1);
    expect_int("acked after timeout", acked_abs(), 0);
    send_fb(0, p_tx, 5, 1);
    wait_cycles(8);
    expect_int("acked after ACK", acked_abs(), 5);
    wait_cycles(600);
    expect_int("timeouts with nothing outstanding", timeouts, 1);
  endtask

  task automatic test_dr2();
    bit pol;
    make_items(6);
    pol = p_tx;
    dr2_mode = 1;
    data_share = 100;
    item_target = 0;
    items_on = 1;
    wait_cycles(3);
    send_fb(1, pol, 3, 1);
    wait_rp_req();
    items_on = 0;
    wait_replay_done();
    if (replay_log.size() == 0 || replay_log[replay_log.size()-1] != reported) begin
      $display("ERROR %0d: replay %p misses item %0d", cycle, replay_log, reported);
      errors++;
    end
    dr2_mode = 0;
    if (dr2_starts == 0) begin
      $display("ERROR %0d: no item was reported in the rp_start cycle", cycle);
      errors++;
    end
  endtask

  task automatic test_window();
    int peak = 0;
    retry_hold = 1;
    item_rate = 100;
    items_on = 1;
    item_target = 0;
    repeat (3000) begin
      tick();
      if (reported - acked_abs() > peak) peak = reported - acked_abs();
    end
    items_on = 0;
    wait_cycles(20);
    if (peak < 61 || peak > 63) begin
      $display("ERROR %0d: window peak %0d", cycle, peak);
      errors++;
    end
    expect_int("room with a full window", st_room_data | st_room_bc | st_room_fct, 0);
    send_fb(0, p_tx, reported, 1);
    wait_cycles(8);
    expect_int("outstanding after the ACK", reported - acked_abs(), 0);
    expect_int("room after the ACK", st_room_data & st_room_bc & st_room_fct, 1);

    // Broadcast store only
    data_share = 0;
    bc_share   = 100;
    items_on   = 1;
    wait_cycles(400);
    items_on = 0;
    wait_cycles(20);
    if (reported - acked_abs() < 14 || reported - acked_abs() > 16) begin
      $display("ERROR %0d: %0d broadcast items held", cycle, reported - acked_abs());
      errors++;
    end
    expect_int("broadcast room", st_room_bc, 0);
    send_fb(0, p_tx, reported, 1);
    wait_cycles(8);
    expect_int("broadcast room after the ACK", st_room_bc, 1);

    // Data store only, long frames
    data_share = 100;
    bc_share = 0;
    max_len = 64;
    min_len = 64;
    items_on = 1;
    wait_cycles(2000);
    items_on = 0;
    wait_cycles(40);
    if (data_used <= 884 || st_room_data) begin
      $display("ERROR %0d: data store held %0d entries, room %0d", cycle, data_used, st_room_data);
      errors++;
    end
    send_fb(0, p_tx, reported, 1);
    wait_cycles(8);
    min_len = 1;
    retry_hold = 0;
  endtask


  // ACKs while the replay waits for its start: each restarts the read-ahead from acked
  task automatic test_hold_free();
    bit pol;
    make_items(20);
    pol = p_tx;
    hold_start = 1;
    send_fb(1, pol, 3, 1);
    wait_rp_req();
    send_fb(0, pol, 6, 5);
    send_fb(0, pol, 9, 15);
    send_fb(0, pol, 12, 25);
    wait_cycles(45);
    expect_int("acked while the replay waits", acked_abs(), 12);
    expect_int("rp_valid before the start", rp_valid, 0);
    hold_start = 0;
    wait_replay_done();
    expect_log("replay after ACKs that came while it waited", 13, 20);
    expect_int("replays", replays, 1);
    expect_int("ignored", ignored, 0);
  endtask

  // With rp_ready always high, a replay read ahead streams a group in every cycle but one
  // per item, where the walk reads the next seq table row.
  task automatic test_replay_rate();
    bit pol;
    int first = 0;
    int last = 0;
    int groups = 0;
    int limit = 5000;
    data_share = 100;
    bc_share = 0;
    min_len = 64;
    max_len = 64;
    make_items(8);
    pol = p_tx;
    ready_rate = 100;
    hold_start = 1;
    send_fb(1, pol, 0, 1);
    wait_rp_req();
    wait_cycles(200);
    hold_start = 0;
    while ((rp_req || rp_active) && limit > 0) begin
      tick();
      limit--;
      if (rp_valid && rp_ready) begin
        if (groups == 0) first = cycle;
        last = cycle;
        groups++;
      end
    end
    expect_log("replay of long frames", 1, 8);
    $display("replay rate: %0d groups in %0d cycles", groups, last - first + 1);
    if (last - first + 1 > groups + 8 + 2) begin
      $display("ERROR %0d: %0d groups took %0d cycles", cycle, groups, last - first + 1);
      errors++;
    end
    min_len = 1;
    data_share = 70;
    bc_share = 10;
    ready_rate = 80;
  endtask

  // RANDOM TRAFFIC
  task automatic run_random(int length, bit with_reset);
    far_end_on = 1;
    items_on = 1;
    item_target = 0;
    repeat (length) begin
      tick();
      if (with_reset && cycle % 9000 == 4500) begin
        link_reset = 1;
        clear_model();
        wait_cycles(16);
        link_reset = 0;
        tick();
        tick();
        expect_int("p_tx after link reset", p_tx, 0);
        expect_int("acked after link reset", acked_abs(), 0);
        expect_int("rp_req after link reset", rp_req, 0);
        expect_int("rp_active after link reset", rp_active, 0);
      end
    end

    // Drain without errors
    items_on = 0;
    fwd_error_rate = 0;
    back_loss_rate = 0;
    begin
      int limit = 40000;
      while ((acked_abs() != snc || rx_delivered != snc || rp_active || rp_req ||
              inflight.size() != 0) && limit > 0) begin
        tick();
        limit--;
      end
      if (limit == 0) begin
        $display("ERROR %0d: no progress at the end: snc %0d acked %0d delivered %0d", cycle, snc,
                 acked_abs(), rx_delivered);
        errors++;
      end
    end
  endtask

  // WATCHDOG AND CLOCK DRIVE
  localparam int WATCHDOG = 400000;

  always @(posedge clk) begin
    #1;
    cycle++;
    one_cycle();
    if (cycle > WATCHDOG) begin
      $display("FAIL retry %s seed %0d: cycle watchdog", test_name, seed);
      $finish;
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    wait_cycles(10);
    rst_n = 1;
    wait_cycles(3);

    case (test_name)
      "nack_free": test_nack_free();
      "beat_orders": test_beat_orders();
      "stale": test_stale();
      "nack_replay": test_nack_replay();
      "ack_replay": test_ack_replay();
      "timeout_hold": test_timeout_hold();
      "dr2": test_dr2();
      "window": test_window();
      "hold_free": test_hold_free();
      "replay_rate": test_replay_rate();
      "random": begin
        start_wait_max = 30;
        fwd_error_rate = 20;
        back_loss_rate = 30;
        run_random(60000, 0);
      end
      "clean": run_random(30000, 0);
      "lossy": begin
        start_wait_max  = 30;
        fwd_error_rate  = 80;
        back_loss_rate  = 200;
        cfg_ack_timeout = 16'd300;
        run_random(60000, 0);
      end
      "link_reset": begin
        fwd_error_rate = 20;
        back_loss_rate = 30;
        run_random(40000, 1);
      end
      default: begin
        $display("ERROR: unknown test %s", test_name);
        errors++;
      end
    endcase

    wait_cycles(5);
    if (errors == 0) begin
      $display(
          "PASS retry %s seed %0d (%0d items, %0d replays, %0d replayed, %0d ignored, %0d timeouts)",
          test_name, seed, snc, replays, replayed_items, ignored, timeouts);
    end else begin
      $display("FAIL retry %s seed %0d (%0d errors)", test_name, seed, errors);
    end
    $finish;
  end

endmodule
