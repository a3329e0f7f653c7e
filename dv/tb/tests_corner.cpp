// Link tests of reset edges, retry feedback met in one cycle, schedule writes, irq, lane init timeout and cg_test_en.
#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <map>
#include <string>
#include <vector>

#include "../../include/ysl_regs.h"
#include "farend.h"

namespace {

const char* dir_name(int d) { return d ? "B->A" : "A->B"; }
int s7(int64_t a) { return (int)(a & 0x7F); }

typedef std::shared_ptr<ApbOp> Op;

Op access(Harness& h, int d, uint16_t addr, bool write, uint32_t data = 0) {
  Op op = h.dut[d].apb.submit(addr, write, data);
  h.run_until([&] { return op->done; }, 200, "APB access");
  if (!op->done || op->wait_states != 1 || op->slverr)
    h.error("%s APB %s of %03x: done %d, %d wait states, PSLVERR %d, expected one wait state", end_name(d),
            write ? "write" : "read", addr, op->done, op->wait_states, op->slverr);
  return op;
}

uint32_t rd(Harness& h, int d, uint16_t addr) { return access(h, d, addr, false)->rdata; }
void wr(Harness& h, int d, uint16_t addr, uint32_t data) { access(h, d, addr, true, data); }

bool link_up_both(Harness& h) {
  return (rd(h, 0, YSL_REG_STATUS) & YSL_STATUS_LINK_UP) && (rd(h, 1, YSL_REG_STATUS) & YSL_STATUS_LINK_UP);
}

// CORE RESET WITH ACCESSES AT ITS EDGES
// Both ends saturated with packets of up to 1,024 bytes and sinks ready 80% of the time. The
// target end takes a core reset of 24 cycles in mid-traffic for each APB access below, with
// every source of the target offering a beat in cycle r, the first cycle with rst_n high. The
// port first shows rst_n low in cycle a, and the logic is in reset from a+2 to r+1.
//   - A write of FULL_TIMEOUT set up in cycle a-1 completes normally in a+1, and the reset then
//     returns the register to its reset value (1,024).
//   - A write set up in cycle a, a+1, a+4 or r-1 is held and completes in cycle r+3, and the
//     value written is applied.
//   - A read set up in cycle r completes after one wait state with the reset value, although
//     another value was written before the reset. A write set up in cycle r completes after one
//     wait state and is applied.
// After each reset the link must come up again at both ends, and packets taken after the last
// reset must arrive exactly on every channel.
constexpr uint32_t FULL_TIMEOUT_RESET = 1024;

enum Setup { BEFORE_A, AT_A, AFTER_A, INSIDE, BEFORE_R, AT_R };

struct EdgeAccess {
  const char* what;
  Setup setup;
  bool write;
  uint32_t before, value;  // FULL_TIMEOUT before the reset, and the value written
};

void core_reset_edges(Harness& h, int target) {
  PacketShape shape;
  shape.max_bytes = 1024;
  shape.gap_prob = 0.1;
  h.set_backpressure(0.8);
  for (int d = 0; d < NUM_DUTS; d++) {
    for (int c = 0; c < NUM_CH; c++) {
      h.dut[d].masters[c].shape = shape;
      h.dut[d].masters[c].infinite = true;
    }
    h.dut[d].bc_master.infinite = true;
  }
  Dut& u = h.dut[target];

  static const EdgeAccess STEPS[] = {
      {"write set up in cycle a-1", BEFORE_A, true, 0x0500, 0x0600},
      {"write set up in cycle a", AT_A, true, 0x0500, 0x0610},
      {"write set up in cycle a+1", AFTER_A, true, 0x0500, 0x0620},
      {"write set up in cycle a+4", INSIDE, true, 0x0500, 0x0630},
      {"write set up in cycle r-1", BEFORE_R, true, 0x0500, 0x0640},
      {"read set up in cycle r", AT_R, false, 0x0700, 0},
      {"write set up in cycle r", AT_R, true, 0x0300, 0x0900},
  };
  // Runs until the target's next rising edge has been sampled, so its next drive is still to
  // come and an access submitted now is set up in the cycle that drive starts.
  auto next_edge = [&] {
    uint64_t c = u.cycles;
    return h.run_until([&] { return u.cycles > c; }, 10, "the next core cycle of the reset end");
  };
  for (const EdgeAccess& step : STEPS) {
    uint64_t base[NUM_DUTS] = {h.tlm.delivered[0][0].packets, h.tlm.delivered[1][0].packets};
    if (!h.run_until([&] {
          return h.tlm.delivered[0][0].packets >= base[0] + 3 && h.tlm.delivered[1][0].packets >= base[1] + 3;
        }, 200000, "deliveries before the reset"))
      return;
    h.run_cycles(500);
    wr(h, target, YSL_REG_FULL_TIMEOUT, step.before);

    Op op;
    uint64_t released = 0;
    u.on_core_reset_end = [&](int d) {
      released = h.dut[d].cycles;
      for (int c = 0; c < NUM_CH; c++)
        if (!h.dut[d].masters[c].valid) h.dut[d].masters[c].next_beat();
      if (step.setup == AT_R) op = h.dut[d].apb.submit(YSL_REG_FULL_TIMEOUT, step.write, step.value);
    };
    auto submit = [&] { op = u.apb.submit(YSL_REG_FULL_TIMEOUT, step.write, step.value); };
    next_edge();
    switch (step.setup) {
      case BEFORE_A:
        submit();
        next_edge();
        h.reset_core(target, 24);
        break;
      case AT_A:
        h.reset_core(target, 24);
        submit();
        break;
      case AFTER_A:
      case INSIDE:
        h.reset_core(target, 24);
        for (int n = 0; n < (step.setup == AFTER_A ? 1 : 4); n++) next_edge();
        submit();
        break;
      case BEFORE_R:
        // rst_n rises at the drive after the sample that brings the hold count to zero
        h.reset_core(target, 24);
        h.run_until([&] { return u.core_reset_hold == 1; }, 100, "the last cycles of the reset");
        submit();
        break;
      case AT_R:
        h.reset_core(target, 24);
        break;
    }
    if (!h.run_until([&] { return released != 0 && op && op->done; }, 400, "the access around the core reset")) {
      u.on_core_reset_end = nullptr;
      return;
    }
    u.on_core_reset_end = nullptr;

    // released is the harness cycle in which rst_n is first driven high, so cycle r ends at the
    // sample of cycle released + 1, and PREADY high in cycle r + k is seen at released + 1 + k.
    int64_t at = (int64_t)op->done_cycle - (int64_t)released - 1;
    printf("CORE RESET %s, %s: PREADY in cycle r%+" PRId64 ", %d wait states, data %08x\n", end_name(target),
           step.what, at, op->wait_states, op->rdata);
    bool held = step.setup != BEFORE_A && step.setup != AT_R;
    if (held && at != 3)
      h.error("%s %s: PREADY in cycle r%+" PRId64 ", expected r+3", end_name(target), step.what, at);
    if (step.setup == AT_R && at != 2)
      h.error("%s %s: PREADY in cycle r%+" PRId64 ", expected r+2", end_name(target), step.what, at);
    if (!held && op->wait_states != 1)
      h.error("%s %s took %d wait states, expected 1", end_name(target), step.what, op->wait_states);
    if (op->slverr) h.error("%s %s: PSLVERR", end_name(target), step.what);
    if (!step.write && op->rdata != FULL_TIMEOUT_RESET)
      h.error("%s %s returned %u, expected the reset value %u", end_name(target), step.what, op->rdata,
              FULL_TIMEOUT_RESET);
    uint32_t now = rd(h, target, YSL_REG_FULL_TIMEOUT);
    uint32_t want = step.write && step.setup != BEFORE_A ? step.value : FULL_TIMEOUT_RESET;
    if (now != want)
      h.error("%s FULL_TIMEOUT after the %s is %u, expected %u", end_name(target), step.what, now, want);

    h.run_cycles(200);
    if (!h.run_until([&] { return link_up_both(h); }, 60000, "STATUS.LINK_UP at both ends after the core reset"))
      return;
  }

  uint64_t before[NUM_DUTS][NUM_CH + 1];
  for (int d = 0; d < NUM_DUTS; d++)
    for (int c = 0; c <= NUM_CH; c++) before[d][c] = h.tlm.delivered[d][c].packets;
  h.run_cycles(20000);
  h.stop_sources();
  h.drain(200000);
  for (int d = 0; d < NUM_DUTS; d++)
    for (int c = 0; c < NUM_CH; c++)
      if (h.tlm.delivered[d][c].packets <= before[d][c])
        h.error("%s ch %d delivered nothing after the last reset", dir_name(d), c);
}

// SCRIPTED FAR END
bool far_up(Harness& h) {
  FarEnd& f = *h.far;
  if (!h.run_until([&] { return f.snc_rx >= 66 && f.acked == f.snc_tx && f.queued() == 0; }, 30000,
                   "link up and the 66 FCTs of link init"))
    return false;
  h.run_cycles(200);
  return !h.failed();
}

void far_finish(Harness& h, uint64_t limit = 60000) {
  FarEnd& f = *h.far;
  if (h.run_until([&] { return h.traffic_done() && h.tlm.all_delivered() && f.queued() == 0; }, limit,
                  "delivery of all packets"))
    h.run_cycles(2000);
  h.tlm.finish_check();
  if (f.fresh_seen) h.error("A sent INIT with the fresh flag after link up (a link reset)");
  uint32_t resets = rd(h, 0, YSL_REG_COUNTER(YSL_CNT_LINK_RESETS));
  if (resets) h.error("A counted %u link resets", resets);
}

// Runs until the far end's send queue is empty, so the next word it queues leaves at once.
bool far_idle(Harness& h) { return h.run_until([&] { return h.far->queued() == 0; }, 5000, "far end queue empty"); }

// ACK AFTER THE LAST FRAME
// An ACK is due when a frame is accepted, and it carries snc_rx of the cycle it is built. When A
// places the ACK of one frame in the cycle it accepts the next, the ACK due for the second frame
// must stay due, or the second frame waits for the ACK timeout on a quiet link. The far end sends
// pairs of short frames, the second d cycles after the first has left, for d from 0 to 79 and
// two frame lengths, each pair followed by a quiet link. ACK(p, second) must reach the far end
// within 300 cycles of the second frame leaving, and no pair may bring a RETRY. The sweep must
// include pairs whose two frames A acknowledged with one ACK and pairs in which it acknowledged
// the first frame alone, so the spacing crossed the cycle in which the first ACK is placed as
// the second frame is accepted.
void far_ack_after_last_frame(Harness& h) {
  FarEnd& f = *h.far;
  if (!far_up(h)) return;
  f.auto_ack = true;
  const uint64_t bound = 300;
  uint64_t worst = 0, split = 0, pairs = 0;
  for (int length : {1, 3}) {
    for (int spacing = 0; spacing < 80 && !h.failed(); spacing++) {
      if (f.credit[2] < 2 * length) {
        h.error("no credit for the pair on ch 2 (%" PRId64 " words)", f.credit[2]);
        return;
      }
      if (!far_idle(h)) return;
      size_t mark = f.mark();
      f.packet(2, 4 * length);
      int64_t first = f.frame(2);
      if (!far_idle(h)) return;
      h.run_cycles(spacing);
      f.packet(2, 4 * length);
      int64_t second = f.frame(2);
      if (!far_idle(h)) return;
      uint64_t sent = h.dut[0].cycles;
      size_t at = 0;
      if (!f.reach(mark, FarEvent::ACK, f.p_tx, s7(second), bound, "ACK of the second frame", &at)) {
        printf("ACK AFTER LAST FRAME: no ACK(%d, %d) within %" PRIu64 " cycles, spacing %d, length %d\n", f.p_tx,
               s7(second), bound, spacing, length);
        return;
      }
      worst = std::max(worst, f.events[at].cycle - sent);
      pairs++;
      for (size_t i = mark; i < at; i++)
        if (f.events[i].kind == FarEvent::ACK && f.events[i].seq == s7(first)) {
          split++;
          break;
        }
      h.run_cycles(200);
      for (size_t i = mark; i < f.events.size(); i++)
        if (f.events[i].kind == FarEvent::RETRY) {
          h.error("RETRY from A after the pair with spacing %d", spacing);
          return;
        }
    }
  }
  printf("ACK AFTER LAST FRAME: %" PRIu64 " pairs, %" PRIu64 " with a separate ACK of the first frame, worst %" PRIu64
         " cycles from the second frame leaving to its ACK\n",
         pairs, split, worst);
  if (!split || split == pairs) h.error("the spacing did not cross the placement of the first ACK");
  far_finish(h);
}

// A SECOND NACK REASON NEXT TO A REPEATED NACK
// A is recovering after a lost RETRY and repeats NACK(p, k) every NACK_TIMEOUT (400) cycles. The
// far end then sends a good item with the new polarity and a sequence number two ahead, which
// ends recovering and is a gap, so A must send a fresh NACK(!p, k) within 250 cycles. Each round
// sends that item at another distance from the repeated NACK, so that it is judged in the
// cycle the repeat is placed, in the cycle after and around them. The first round measures when
// the repeat reaches the far end and sends the item just after it. The rounds must include some
// in which the repeat reached the far end before the fresh NACK and some in which it was
// withdrawn. The far end then sends RETRY and replays, and A must ACK the second item.
void far_second_nack_reason(Harness& h) {
  FarEnd& f = *h.far;
  const uint64_t timeout = 400, bound = 250;
  wr(h, 0, YSL_REG_NACK_TIMEOUT, (uint32_t)timeout);
  if (!far_up(h)) return;
  f.auto_retry = false;
  int64_t repeat_delay = -1;  // first NACK to its repeat, at the far end
  uint64_t repeat_first = 0, withdrawn = 0, worst = 0;
  for (int lead = -1; lead <= 120 && !h.failed(); lead++) {
    if (!far_idle(h)) return;
    const int p = f.p_tx;
    size_t mark = f.mark();
    f.packet(1, 16);
    f.packet(1, 16);
    int64_t bad = f.frame(1, 4, true);
    int64_t second = f.frame(1, 4);
    size_t at = 0;
    if (!f.expect(mark, FarEvent::NACK, p, s7(bad - 1), 500, "NACK for the bad frame", &at)) return;
    uint64_t first_nack = f.events[at].cycle;

    if (lead < 0) {
      size_t repeat = 0;
      if (!f.expect(at + 1, FarEvent::NACK, p, s7(bad - 1), timeout + 200, "NACK repeated after NACK_TIMEOUT", &repeat))
        return;
      repeat_delay = (int64_t)(f.events[repeat].cycle - first_nack);
      printf("SECOND NACK: the repeat reaches the far end %" PRId64 " cycles after the first NACK\n", repeat_delay);
    } else {
      uint64_t send_at = first_nack + repeat_delay - lead;
      if (h.dut[0].cycles > send_at) {
        h.error("lead %d: the far end is past the send cycle", lead);
        return;
      }
      h.run_until([&] { return h.dut[0].cycles >= send_at; }, timeout + 200, "the send cycle");
    }

    f.p_tx = p ^ 1;
    uint64_t sent = h.dut[0].cycles;
    f.item(f.store[second], p ^ 1, s7(second));
    size_t fresh = 0;
    if (!f.reach(at + 1, FarEvent::NACK, p ^ 1, s7(bad - 1), bound, "fresh NACK for the gap", &fresh)) {
      // how late it comes, for the failure report
      auto fresh_nack = [&] {
        for (size_t i = at + 1; i < f.events.size(); i++)
          if (f.events[i].kind == FarEvent::NACK && f.events[i].pol == (p ^ 1)) return true;
        return false;
      };
      uint64_t until = h.dut[0].cycles + 2 * timeout;
      while (!fresh_nack() && h.dut[0].cycles < until) h.step();
      printf("SECOND NACK: lead %d, gap item sent in cycle %" PRIu64 ", repeated NACK(%d, %d) predicted at the far end "
             "in cycle %" PRIu64 ", no NACK(%d, %d) within %" PRIu64 " cycles (%s)\n",
             lead, sent, p, s7(bad - 1), first_nack + repeat_delay, p ^ 1, s7(bad - 1), bound,
             fresh_nack() ? "it came later" : "none in 800 more cycles");
      for (size_t i = at; i < f.events.size(); i++)
        if (f.events[i].kind == FarEvent::NACK)
          printf("SECOND NACK:   NACK(%d, %d) reached the far end in cycle %" PRIu64 "\n", f.events[i].pol,
                 f.events[i].seq, f.events[i].cycle);
      return;
    }
    worst = std::max(worst, f.events[fresh].cycle - sent);
    bool repeated = false;
    for (size_t i = at + 1; i < fresh; i++)
      repeated |= f.events[i].kind == FarEvent::NACK && f.events[i].pol == p;
    if (lead >= 0) (repeated ? repeat_first : withdrawn)++;

    f.retry();
    f.replay(bad);
    size_t acked = 0;
    if (!f.reach(fresh, FarEvent::ACK, p, s7(second), 800, "ACK after the replay", &acked)) return;
    h.run_cycles(100);
    for (size_t i = fresh + 1; i < f.events.size(); i++)
      if (f.events[i].kind == FarEvent::NACK) {
        h.error("lead %d: NACK(%d, %d) after the replay", lead, f.events[i].pol, f.events[i].seq);
        return;
      }
  }
  printf("SECOND NACK: %" PRIu64 " rounds with the repeat sent first, %" PRIu64
         " with it withdrawn, fresh NACK at most %" PRIu64 " cycles after the gap item left\n",
         repeat_first, withdrawn, worst);
  if (!repeat_first || !withdrawn) h.error("the sweep did not cross the repeated NACK");
  far_finish(h);
}

// REPLAY RESTARTS
// A has 10 frames of 64 words outstanding on one lane, so the replay is paced by the lane and
// bond holds the framer back throughout. The far end NACKs the same item again and again, each
// time a few cycles later into the replay that the previous NACK started, from the RETRY to
// past the end of the replay. Escalation is off, because every replay starts at the same acked.
// Between two RETRYs the items must be the replay from the first outstanding item in order,
// with the new polarity and unchanged contents (the line checker compares them), and no word
// may arrive outside a frame, as the rest of a cut frame or a group read before the restart
// would. Before the last NACK A's source gets four more packets, which the store has room for,
// so they wait only for the replay and new items start as it ends. The last replay must run to
// the newest item, and only then may new items follow, numbered on from it.
void far_replay_restarts(Harness& h) {
  FarEnd& f = *h.far;
  const int frames = 10;
  const uint64_t step = 5, last_offset = 600;
  wr(h, 0, YSL_REG_ACK_TIMEOUT, 0xFFFF);
  if (!far_up(h)) return;
  wr(h, 0, YSL_REG_CTRL, 0);
  f.auto_ack = false;
  f.auto_credit = true;
  f.grant(0, 8);
  AxisMaster& m = h.dut[0].masters[0];
  m.shape.min_bytes = m.shape.max_bytes = 256;
  m.shape.gap_prob = 0.0;
  int64_t first = f.snc_rx + 1;
  m.packets_to_send += frames;
  if (!h.run_until([&] { return m.done() && f.snc_rx >= first + frames - 1; }, 20000, "the frames from A")) return;
  h.run_cycles(300);
  const int64_t newest = f.snc_rx, base = first - 1;
  size_t bad_from = f.mark();

  // Items after RETRY(pol) from events[from] on: the replay from `first`, and with `more` new
  // items after the newest, numbered on from it.
  auto prefix = [&](size_t from, size_t to, int pol, int round, bool more, int64_t* count) {
    int64_t next = first;
    for (size_t i = from; i < to; i++) {
      const FarEvent& e = f.events[i];
      if (e.kind == FarEvent::BAD) {
        h.error("round %d: a word outside a frame or a broken control word after RETRY(%d)", round, pol);
        return false;
      }
      if (!((EV_ITEMS >> e.kind) & 1)) continue;
      bool fresh = next > newest;
      if (e.pol != pol || e.seq != s7(next) || (fresh && !more) || (fresh && e.verdict != FarEvent::NEW)) {
        h.error("round %d: item %d after RETRY(%d) is (%d, %d)%s", round, (int)(next - first), pol, e.pol, e.seq,
                fresh ? ", where a new item numbered on from the replay is expected" : "");
        return false;
      }
      next++;
    }
    *count = next - first;
    return true;
  };

  int pol = f.p_rx;
  size_t mark = f.mark();
  f.nack(pol, s7(base));
  pol ^= 1;
  size_t previous = 0;
  int previous_pol = 0, rounds = 0;
  uint64_t partial = 0;
  for (int round = 0;; round++) {
    size_t retry = 0;
    if (!f.expect(mark, FarEvent::RETRY, pol, 0, 3000, "RETRY after the NACK", &retry)) return;
    if (round > 0) {
      int64_t count = 0;
      if (!prefix(previous + 1, retry, previous_pol, round - 1, false, &count)) return;
      partial += count < newest - base;
    }
    previous = retry;
    previous_pol = pol;
    rounds = round + 1;
    uint64_t offset = step * (uint64_t)round;
    if (offset > last_offset) break;
    h.run_cycles(offset);
    if (offset + step > last_offset) m.packets_to_send += 4;
    mark = f.mark();
    f.nack(pol, s7(base));
    pol ^= 1;
  }

  // the last replay runs to the end, and a new item follows it
  if (!h.run_until([&] { return f.snc_rx > newest; }, 5000, "a new item after the last replay")) return;
  h.run_cycles(400);
  int64_t count = 0;
  if (!prefix(previous + 1, f.events.size(), previous_pol, rounds, true, &count)) return;
  if (count <= newest - base) h.error("the last replay sent %" PRId64 " of %" PRId64 " items", count, newest - base);
  if (f.find(bad_from, EV(FarEvent::BAD))) h.error("A sent a word outside a frame during the restarts");
  printf("REPLAY RESTARTS: %d replays of %" PRId64 " items, %" PRIu64 " cut short by the next NACK, %" PRIu64
         " frames cut off, %" PRId64 " new items after the last replay\n",
         rounds, newest - base, partial, f.cut_frames, count - (newest - base));
  f.auto_ack = true;
  f.ack(previous_pol, s7(f.snc_rx));
  wr(h, 0, YSL_REG_CTRL, YSL_CTRL_ESC_EN);
  far_finish(h);
}

// SCHEDULE WRITTEN UNDER TRAFFIC
// Every channel of A saturated on one lane. Each round bars one channel in every slot with
// SCHED_LO and then SCHED_HI, keeps it barred for 800 cycles and opens it again. A write governs
// every data frame that starts four or more cycles after it completes, and a frame reaches the
// line at most 100 cycles after it starts (the bound qos_schedule uses), so no frame of the
// barred channel may appear on the line from 104 cycles after the SCHED_HI write to the write
// that opens it. The channel barred in a round is the one whose frame reached the line last
// before the first write, so the bar usually meets a channel that qos is about to grant again.
// The run must include rounds in which that channel had a frame on the line within 100 cycles
// before the bar took effect, and every channel must send again once opened.
void qos_schedule_write(Harness& h) {
  const double latency_max = 100.0, rule_lag = 4.0;
  PacketShape shape;
  shape.min_bytes = 64;
  shape.max_bytes = 2048;
  shape.gap_prob = 0.0;
  for (int c = 0; c < NUM_CH; c++) {
    h.dut[0].masters[c].shape = shape;
    h.dut[0].masters[c].infinite = true;
  }
  if (!h.run_until([&] { return h.line[0].new_data_frames >= 50; }, 200000, "50 frames before the writes")) return;
  h.line[0].record_starts = true;
  h.line[0].frame_starts.clear();

  const double period = h.dut[0].clk.period_ps;
  uint64_t violations = 0, close = 0, rounds = 0, resumed = 0;
  for (int round = 0; round < 24 && !h.failed(); round++) {
    int c = h.line[0].frame_starts.empty() ? round % NUM_CH : h.line[0].frame_starts.back().second;
    size_t before = h.line[0].frame_starts.size();
    wr(h, 0, YSL_REG_SCHED_LO(c), 0);
    wr(h, 0, YSL_REG_SCHED_HI(c), 0);
    ps_t barred_from = h.now + (ps_t)((rule_lag + latency_max) * period);
    ps_t effective = h.now + (ps_t)(rule_lag * period);
    h.run_cycles(800);
    ps_t opened = h.now;
    wr(h, 0, YSL_REG_SCHED_LO(c), 0xFFFFFFFFu);
    wr(h, 0, YSL_REG_SCHED_HI(c), 0xFFFFFFFFu);
    h.run_cycles(1200);

    bool near = false, again = false;
    for (size_t i = before; i < h.line[0].frame_starts.size(); i++) {
      const auto& start = h.line[0].frame_starts[i];
      if (start.second != c) continue;
      if (start.first >= barred_from && start.first < opened) {
        if (++violations <= 5)
          h.error("ch %d frame on the line %.0f cycles after its SCHED_HI write barred every slot", c,
                  (start.first - effective) / period + rule_lag);
      }
      near |= start.first < effective && start.first >= effective - (ps_t)(latency_max * period);
      again |= start.first >= opened;
    }
    // frames that reached the line just before the first write count as near the bar as well
    for (size_t i = before; i > 0 && !near; i--) {
      const auto& start = h.line[0].frame_starts[i - 1];
      if (start.first < effective - (ps_t)(latency_max * period)) break;
      near |= start.second == c;
    }
    rounds++;
    close += near;
    resumed += again;
    if (!again) h.error("ch %d sent no frame in the 1,200 cycles after its schedule was opened again", c);
  }
  h.line[0].record_starts = false;
  printf("SCHEDULE WRITES: %" PRIu64 " rounds, %" PRIu64 " with a frame of the barred channel within %.0f cycles "
         "before the bar, %" PRIu64 " frames in a barred window\n",
         rounds, close, latency_max, violations);
  if (!close) h.error("no round barred a channel that had just sent, so the case was not reached");
  for (int c = 0; c < NUM_CH; c++) h.dut[0].masters[c].infinite = false;
  h.stop_sources();
  h.drain(300000);
}

// IRQ AFTER REGISTER WRITES
// irq is high in a cycle when, in the cycle before, a bit of IRQ_STATUS was set with its
// IRQ_ENABLE bit. IRQ_ENABLE holds a new value from cycle w + 1 and a W1C clears its bit at the
// end of cycle w, where w is the cycle with PREADY high, so irq changes in cycle w + 2 exactly.
// After link up IRQ_STATUS.LINK_UP is set and nothing else happens on a quiet link. Each end
// enables LINK_UP, disables it, enables it again and clears it with a W1C, and irq is checked
// in every cycle from w - 1 to w + 6.
void irq_after_writes(Harness& h) {
  if (!h.run_until([&] { return link_up_both(h); }, 100000, "STATUS.LINK_UP at both ends")) return;
  h.run_cycles(2000);
  struct Step {
    const char* what;
    uint16_t addr;
    uint32_t data;
    bool before, after;
  };
  static const Step STEPS[] = {
      {"IRQ_ENABLE.LINK_UP set", YSL_REG_IRQ_ENABLE, YSL_IRQ_LINK_UP, false, true},
      {"IRQ_ENABLE cleared", YSL_REG_IRQ_ENABLE, 0, true, false},
      {"IRQ_ENABLE.LINK_UP set again", YSL_REG_IRQ_ENABLE, YSL_IRQ_LINK_UP, false, true},
      {"IRQ_STATUS.LINK_UP cleared", YSL_REG_IRQ_STATUS, YSL_IRQ_LINK_UP, true, false},
  };
  for (int d = 0; d < NUM_DUTS; d++) {
    uint32_t status = rd(h, d, YSL_REG_IRQ_STATUS);
    if (status != YSL_IRQ_LINK_UP) {
      h.error("%s IRQ_STATUS is 0x%02x on a quiet link after link up, expected LINK_UP alone", end_name(d), status);
      continue;
    }
    for (const Step& step : STEPS) {
      // irq of cycle n + 1 is read once the edge that ends cycle n has been evaluated
      std::map<uint64_t, bool> irq;
      Op op = h.dut[d].apb.submit(step.addr, true, step.data);
      uint64_t last = 0;
      h.run_until([&] {
        uint64_t n = h.dut[d].cycles;
        if (n != last) {
          irq[n + 1] = h.dut[d].top->irq;
          last = n;
        }
        return op->done && n >= op->done_cycle + 6;
      }, 400, "the write and six cycles after it");
      if (!op->done) return;
      uint64_t w = op->done_cycle;
      std::string seen;
      bool ok = true;
      for (uint64_t c = w - 1; c <= w + 6; c++) {
        bool want = c >= w + 2 ? step.after : step.before;
        bool got = irq.count(c) ? irq[c] : !want;
        seen += got ? '1' : '0';
        ok &= got == want;
      }
      printf("IRQ %s: %s, irq from cycle w-1 to w+6: %s\n", end_name(d), step.what, seen.c_str());
      if (!ok)
        h.error("%s %s: irq from cycle w-1 to w+6 is %s, expected it to change in cycle w+2", end_name(d), step.what,
                seen.c_str());
    }
  }
}

// CLOCK GATES FORCED OPEN
// cg_test_en is high at both ends from power-up, and light traffic runs both ways, which at
// cg_test_en low leaves most gates disabled most of the time. Every gate must then pass every
// edge of its clock in a 20,000-cycle window, and delivery stays exact.
void clock_gates_forced_open(Harness& h) {
  PacketShape shape;
  shape.max_bytes = 1024;
  shape.start_prob = 0.002;
  for (int d = 0; d < NUM_DUTS; d++) {
    for (int c = 0; c < NUM_CH; c++) {
      h.dut[d].masters[c].shape = shape;
      h.dut[d].masters[c].infinite = true;
    }
    h.dut[d].bc_master.infinite = true;
    h.dut[d].bc_master.gap_prob = 0.998;
  }
  if (!h.run_until([&] { return h.tlm.delivered[0][0].packets && h.tlm.delivered[1][0].packets; }, 200000,
                   "first deliveries"))
    return;
  h.run_cycles(2000);
  h.gate_window(true);
  h.run_cycles(20000);
  h.gate_window(false);
  for (int d = 0; d < NUM_DUTS; d++) {
    GateReport r = h.gate_report(d);
    if (r.gates.empty() || r.core_cycles == 0) {
      h.error("%s: no clock gate counts were collected", end_name(d));
      continue;
    }
    uint64_t flops = 0, closed = 0, disabled = 0;
    for (const GateActivity& g : r.gates) {
      flops += g.flops;
      if (!g.disabled) continue;
      closed++;
      disabled += g.disabled;
      if (closed <= 5)
        h.error("%s gate %s (%s, %d flops) was closed for %" PRIu64 " of %" PRIu64 " cycles with cg_test_en high",
                end_name(d), g.path.c_str(), g.domain.c_str(), g.flops, g.disabled, g.total);
    }
    printf("CLOCK GATES FORCED OPEN %s: %zu gates, %" PRIu64 " flops, %" PRIu64 " core cycles, %" PRIu64
           " gates closed for %" PRIu64 " cycles\n",
           end_name(d), r.gates.size(), flops, r.core_cycles, closed, disabled);
  }
  h.stop_sources();
  h.drain(200000);
}

// LANE INIT TIMEOUT
// The far end answers every INIT word with INIT1 and never moves on, so A's lane 0 reaches
// INIT2 and waits there for an INIT2 or INIT3 that never comes. A lane that stays in INIT1 to
// INIT3 for longer than 4,096 core cycles goes back to ALIGN and sends INIT1 again. Each run of
// INIT2 words that A sends must therefore last at most 4,096 cycles plus the line delay and end
// in INIT1, and two such runs must be seen. LANE_STATE must show INIT2 in between. The far end
// then takes part, and the link must come up and carry packets both ways.
void far_lane_init_timeout(Harness& h) {
  FarEnd& f = *h.far;
  f.hold_init1 = true;
  const double period = h.dut[0].clk.period_ps;
  std::vector<double> runs;  // cycles from the first INIT2 of a run to the INIT1 after it
  ps_t run_start = -1;
  h.wire[0][0].tamper = [&](uint32_t& word, uint8_t& k) {
    bool lane_word = k == 0x1 && (word & 0xFF) == code::KS_LANE;
    uint8_t type = (word >> 8) & 0xFF;
    if (!lane_word) return false;
    if (type == code::LW_INIT2 && run_start < 0) run_start = h.now;
    if (type == code::LW_INIT1 && run_start >= 0) {
      runs.push_back((h.now - run_start) / period);
      run_start = -1;
    }
    return false;
  };
  bool seen_init2 = false;
  bool done = h.run_until([&] {
    if (run_start >= 0 && !seen_init2 && (h.now - run_start) / period > 1000) {
      seen_init2 = true;
      uint32_t state = YSL_LANE_STATE(rd(h, 0, YSL_REG_LANE_STATE), 0);
      if (state != YSL_LS_INIT2) h.error("A LANE_STATE of lane 0 is %u in a run of INIT2 words, expected INIT2", state);
    }
    return runs.size() >= 2;
  }, 20000, "two runs of INIT2 ending in INIT1");
  h.wire[0][0].tamper = nullptr;
  for (size_t n = 0; n < runs.size(); n++) printf("INIT TIMEOUT: run %zu of INIT2 words lasted %.0f core cycles\n", n, runs[n]);
  if (!done) return;
  for (double cycles : runs)
    if (cycles > 4096 + 20 || cycles < 4096 - 300)
      h.error("A sent INIT2 for %.0f cycles before INIT1, the lane init timeout is 4,096 cycles", cycles);
  if (rd(h, 0, YSL_REG_STATUS) & YSL_STATUS_LINK_UP) h.error("A shows LINK_UP with lane 0 never ACTIVE");

  f.hold_init1 = false;
  if (!far_up(h)) return;
  f.grant(0, 8);
  AxisMaster& m = h.dut[0].masters[0];
  m.shape.min_bytes = 1;
  m.shape.max_bytes = 300;
  m.packets_to_send += 6;
  for (int n = 0; n < 4; n++) f.packet(3, 40 + 60 * n);
  f.send_all(3, 30);
  far_finish(h);
}

}  // namespace

void corner_cg_test_en_config(Config& c) { c.cg_test_en = true; }

void corner_core_reset_edges_a(Harness& h) { core_reset_edges(h, 0); }
void corner_core_reset_edges_b(Harness& h) { core_reset_edges(h, 1); }
void corner_far_ack_after_last_frame(Harness& h) { far_ack_after_last_frame(h); }
void corner_far_second_nack_reason(Harness& h) { far_second_nack_reason(h); }
void corner_far_replay_restarts(Harness& h) { far_replay_restarts(h); }
void corner_qos_schedule_write(Harness& h) { qos_schedule_write(h); }
void corner_irq_after_writes(Harness& h) { irq_after_writes(h); }
void corner_clock_gates_forced_open(Harness& h) { clock_gates_forced_open(h); }
void corner_far_lane_init_timeout(Harness& h) { far_lane_init_timeout(h); }
