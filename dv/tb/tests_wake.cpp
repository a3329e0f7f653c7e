// Link tests of lanes that the far end commits to standby while this end wants them.
#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <vector>

#include "../../include/ysl_regs.h"
#include "tb.h"

namespace {

uint32_t counter(Harness& h, int d, int n) { return read_reg(h, d, YSL_REG_COUNTER(n)); }
uint32_t lane_state(Harness& h, int d, int lane) { return YSL_LANE_STATE(read_reg(h, d, YSL_REG_LANE_STATE), lane); }

bool masks_are(Harness& h, int mask) {
  for (int d = 0; d < NUM_DUTS; d++) {
    uint32_t status = read_reg(h, d, YSL_REG_STATUS);
    if ((int)YSL_STATUS_TX_MASK(status) != mask || (int)YSL_STATUS_RX_MASK(status) != mask) return false;
  }
  return true;
}

void report_lanes(Harness& h, const char* what) {
  for (int d = 0; d < NUM_DUTS; d++)
    printf("LANES %s %s: STATUS %08x LANE_STATE %08x LANE_CFG %08x\n", what, end_name(d),
           read_reg(h, d, YSL_REG_STATUS), read_reg(h, d, YSL_REG_LANE_STATE), read_reg(h, d, YSL_REG_LANE_CFG));
}

// Every channel starts a packet of 64 to 1,024 bytes about every 2,000 cycles both ways.
void light_traffic(Harness& h) {
  PacketShape shape;
  shape.min_bytes = 64;
  shape.max_bytes = 1024;
  shape.gap_prob = 0.0;
  shape.start_prob = 0.0005;
  endless_traffic(h, shape);
}

// LANE WORDS
bool is_lane_word(uint32_t word, uint8_t k) { return k == 0x1 && (word & 0xFF) == code::KS_LANE; }
uint8_t lane_type(uint32_t word) { return (word >> 8) & 0xFF; }
bool is_init(uint32_t word, uint8_t k) {
  uint8_t type = lane_type(word);
  return is_lane_word(word, k) && (type == code::LW_INIT1 || type == code::LW_INIT2 || type == code::LW_INIT3);
}
bool is_standby(uint32_t word, uint8_t k) { return is_lane_word(word, k) && lane_type(word) == code::LW_STANDBY; }
uint32_t standby_word(int lane) {
  return code::KS_LANE | (uint32_t)code::LW_STANDBY << 8 | (uint32_t)lane << 24;
}
bool marker_names(uint32_t word, uint8_t k, int lane) {
  return k == 0x1 && (word & 0xFF) == code::KS_MARK && ((word >> 8) & 0xF) >> lane & 1;
}
bool lfail_names(uint32_t word, uint8_t k, int lane) {
  return k == 0x1 && (word & 0xFF) == code::KS_SCW && ((word >> 12) & 0xF) == code::SCW_LFAIL &&
         ((word >> 8) & 0xF) >> lane & 1;
}
constexpr uint32_t NULL_WORD = code::KS_FRM;

// FAR-END COMMITMENT
// B's words on one lane are replaced so that B looks as if it had committed the lane to standby.
// From the trigger on, every word B sends there other than an INIT word becomes STANDBY. A far end
// that really committed keeps sending STANDBY until it has both sent and received STANDBY, 64
// cycles more, and then powers down. So the replacement ends when B's own lane sends STANDBY (it
// answered A), when B's lane sends an INIT word (it left ACTIVE), when B's transmitter names the lane
// in a marker (B cannot have committed it), or 64 cycles after A's first
// STANDBY has reached B. The real B lane never powers down for the replacement, so after it ends B's
// own words reach A again. A committed far end also takes no new set that names the lane, so while
// the replacement lasts an LFAIL of A that names it becomes a NULL pad, which B drops. A watch on
// A's side of the lane records A's answer, its sleep (the PHY silent for some lane clocks) and its
// wake.
struct Commitment {
  int lane = 0;
  bool armed = false;       // the trigger has fired at B
  bool b_active = false;    // B's lane has sent INIT3 and then another word
  bool b_after_init3 = false;
  bool arm_at_active = true;  // trigger on B's lane becoming ACTIVE, else set armed by the test
  bool stopped = false;
  const char* stop_reason = "not stopped";
  ps_t first_standby = -1;  // sending time at B of the first replaced word
  ps_t stop_time = -1;
  uint64_t replaced = 0;
  // A's side of the lane
  ps_t a_answer = -1;       // A's first STANDBY after the replacement began
  ps_t a_last_word = -1;
  ps_t a_sleep = -1, a_wake = -1;  // silent gap after the answer, and the first word after it
  uint32_t a_wake_word = 0;
  ps_t a_marker = -1;       // A's first marker naming the lane
  ps_t b_marker = -1;       // B's first marker naming the lane, as B sent it
  uint64_t lfails_hidden = 0;
};

void install_commitment(Harness& h, Commitment& c) {
  const ps_t one_way = (ps_t)(h.cfg.delay_ns * 1000.0);
  const ps_t flush = (ps_t)(64 * h.dut[1].clk.period_ps);
  const ps_t silent = (ps_t)(4 * h.dut[0].tx_clk.period_ps);
  h.wire[1][c.lane].tamper = [&h, &c, one_way, flush](uint32_t& word, uint8_t& k) {
    if (marker_names(word, k, c.lane) && c.b_marker < 0) c.b_marker = h.now;
    if (!c.b_active) {
      if (is_init(word, k)) {
        c.b_after_init3 = lane_type(word) == code::LW_INIT3;
      } else if (c.b_after_init3) {
        c.b_active = true;
        if (c.arm_at_active) c.armed = true;
      }
    }
    if (!c.armed || c.stopped) return false;
    auto stop = [&](const char* reason) {
      c.stopped = true;
      c.stop_reason = reason;
      c.stop_time = h.now;
      return false;
    };
    if (is_standby(word, k)) return stop("B's lane sent STANDBY of its own");
    if (marker_names(word, k, c.lane)) return stop("B's transmitter named the lane in a marker");
    if (is_init(word, k)) return stop("B's lane sent an INIT word");
    if (c.a_answer >= 0 && h.now >= c.a_answer + one_way + flush) return stop("A's STANDBY reached B 64 cycles ago");
    if (c.first_standby < 0) c.first_standby = h.now;
    c.replaced++;
    word = standby_word(c.lane);
    k = 0x1;
    return true;
  };
  h.wire[0][c.lane].tamper = [&h, &c, silent](uint32_t& word, uint8_t& k) {
    if (marker_names(word, k, c.lane) && c.a_marker < 0) c.a_marker = h.now;
    if (c.first_standby >= 0 && c.a_answer < 0 && is_standby(word, k)) c.a_answer = h.now;
    bool hide = c.armed && !c.stopped && lfail_names(word, k, c.lane);
    if (c.a_answer >= 0 && c.a_sleep < 0 && c.a_last_word >= 0 && h.now - c.a_last_word > silent) {
      c.a_sleep = c.a_last_word;
      c.a_wake = h.now;
      c.a_wake_word = word;
    }
    c.a_last_word = h.now;
    if (!hide) return false;
    c.lfails_hidden++;
    word = NULL_WORD;
    k = 0x1;
    return true;
  };
}

void remove_commitment(Harness& h, const Commitment& c) {
  h.wire[0][c.lane].tamper = nullptr;
  h.wire[1][c.lane].tamper = nullptr;
}

double cycles_between(Harness& h, ps_t from, ps_t to) { return (to - from) / h.dut[0].clk.period_ps; }

void print_commitment(Harness& h, const Commitment& c) {
  auto at = [&](ps_t t) { return t < 0 ? -1.0 : t / h.dut[0].clk.period_ps; };
  printf("COMMIT lane %d: STANDBY for B from cycle %.0f, %" PRIu64 " words replaced, ended in cycle %.0f (%s); "
         "A answered in cycle %.0f, A silent from cycle %.0f to %.0f (first word %08x), A marker naming the lane "
         "in cycle %.0f, B marker naming the lane in cycle %.0f, %" PRIu64 " LFAIL of A naming the lane hidden from B\n",
         c.lane, at(c.first_standby), c.replaced, at(c.stop_time), c.stop_reason, at(c.a_answer), at(c.a_sleep),
         at(c.a_wake), c.a_wake_word, at(c.a_marker), at(c.b_marker), c.lfails_hidden);
}

// Sleep, wake and settle from the first STANDBY that reaches A, in core cycles. A takes the
// lane as committed after three cycles and answers at once. It has then both sent and received
// STANDBY, so it sleeps 64 cycles later and, with no other enabled lane in standby, wakes the
// lane at once. Its PHY comes up, the signal reaches B a one-way delay later, B's PHY comes up
// and locks, and the INIT exchange takes at most four one-way trips, each with 8 cycles of lane
// pipeline. The set moves once the lane
// has been ACTIVE for 64 cycles, at the next frame boundary (one frame of 64 data words and 64
// EOP words on one lane at two words a lane clock), with up to 8 words queued per lane. A
// further 32 cycles cover the lane pipelines and the register polling.
double wake_bound(Harness& h) {
  const double core_ns = h.core_period_ns(0), lane_ns = h.dut[0].tx_clk.period_ps / 1000.0;
  const double one_way = h.cfg.delay_ns / core_ns, ready = h.cfg.ready_ns / core_ns, lock = h.cfg.lock_ns / core_ns;
  const double answer = 3 + 16 + 64, init = ready + one_way + ready + lock + 4 * (one_way + 8);
  const double boundary = (2 + 2 * code::FRAME_MAX + 8) / 2.0 * lane_ns / core_ns;
  return answer + init + 64 + boundary + 32;
}

struct Before {
  uint32_t link_resets[NUM_DUTS], lane_down[NUM_DUTS][NUM_LANES];
  uint64_t fresh[NUM_DUTS];
};

Before take_before(Harness& h) {
  Before b;
  for (int d = 0; d < NUM_DUTS; d++) {
    b.link_resets[d] = counter(h, d, YSL_CNT_LINK_RESETS);
    for (int i = 0; i < NUM_LANES; i++) b.lane_down[d][i] = read_reg(h, d, YSL_REG_LANE_DOWN(i));
    b.fresh[d] = h.line[d].fresh_starts;
  }
  return b;
}

bool link_reset_seen(Harness& h, const Before& b) {
  return h.line[0].fresh_starts != b.fresh[0] || h.line[1].fresh_starts != b.fresh[1];
}

// After the wait: no link reset at either end, and LANE_DOWN of the committed lanes unmoved at A,
// because going to standby does not count.
void check_after(Harness& h, const char* what, const Before& b, int committed_lanes) {
  for (int d = 0; d < NUM_DUTS; d++) {
    uint32_t resets = counter(h, d, YSL_CNT_LINK_RESETS) - b.link_resets[d];
    printf("%s: %s LINK_RESETS +%u, LANE_DOWN", what, end_name(d), resets);
    for (int i = 0; i < NUM_LANES; i++) printf(" +%u", read_reg(h, d, YSL_REG_LANE_DOWN(i)) - b.lane_down[d][i]);
    printf("\n");
    if (resets || h.line[d].fresh_starts != b.fresh[d])
      h.error("%s: %s did a link reset (LINK_RESETS +%u), expected none", what, end_name(d), resets);
  }
  for (int i = 0; i < NUM_LANES; i++) {
    if (!((committed_lanes >> i) & 1)) continue;
    uint32_t downs = read_reg(h, 0, YSL_REG_LANE_DOWN(i)) - b.lane_down[0][i];
    if (downs) h.error("%s: A LANE_DOWN[%d] +%u for a lane that went to standby, expected +0", what, i, downs);
  }
}

// A's side of each committed lane: answered, slept and woken.
void check_slept(Harness& h, const char* what, const Commitment& c) {
  if (c.first_standby < 0) {
    h.error("%s: case not reached, B's lane %d never became ACTIVE, so no STANDBY was sent for it", what, c.lane);
    return;
  }
  if (c.a_answer < 0)
    h.error("%s: B sent STANDBY on lane %d (%" PRIu64 " words), expected A to answer with STANDBY, but A sent none",
            what, c.lane, c.replaced);
  else if (c.a_sleep < 0)
    h.error("%s: A answered STANDBY on lane %d, expected the lane to sleep (PHY powered down) and be woken, but A's "
            "transmitter never went silent",
            what, c.lane);
  else if (!is_init(c.a_wake_word, 0x1))
    h.error("%s: A's lane %d slept, expected INIT words when it was woken, seen %08x", what, c.lane, c.a_wake_word);
}

// Waits until every end shows `mask` in both masks, A shows the lanes in `off` OFF, or a link
// reset starts. The time from which A's STATUS.TX_MASK has stayed inside `mask` is kept.
bool wait_for_set(Harness& h, const Before& b, int mask, int off, uint64_t limit, ps_t* moved, const char* what) {
  uint64_t next_poll = h.dut[0].cycles;
  bool reset = false;
  bool done = h.run_until([&] {
    if (link_reset_seen(h, b)) return reset = true;
    if (h.dut[0].cycles < next_poll) return false;
    next_poll = h.dut[0].cycles + 8;
    int tx = YSL_STATUS_TX_MASK(read_reg(h, 0, YSL_REG_STATUS));
    if (!tx || (tx & ~mask)) *moved = -1;
    else if (*moved < 0) *moved = h.now;
    if (!masks_are(h, mask)) return false;
    uint32_t states = read_reg(h, 0, YSL_REG_LANE_STATE);
    for (int i = 0; i < NUM_LANES; i++)
      if ((off >> i) & 1 && YSL_LANE_STATE(states, i) != YSL_LS_OFF) return false;
    return true;
  }, limit, what);
  if (reset) {
    h.error("%s: a link reset started (A cycle %" PRIu64 "), expected none", what, h.dut[0].cycles);
    report_lanes(h, "at the link reset");
    return false;
  }
  if (!done) report_lanes(h, "stuck");
  return done;
}

void check_bound(Harness& h, const char* what, const Commitment& c, ps_t moved) {
  const double bound = wake_bound(h);
  if (c.first_standby < 0 || moved < 0) return;
  ps_t reached = c.first_standby + (ps_t)(h.cfg.delay_ns * 1000.0);
  double took = cycles_between(h, reached, moved);
  printf("%s: A's transmit set moved %.0f core cycles after the first STANDBY reached A (bound %.0f)\n", what, took,
         bound);
  if (took > bound)
    h.error("%s: A's transmit set moved %.0f core cycles after the first STANDBY reached A, expected within %.0f", what,
            took, bound);
}

// LANE ENABLED INTO A FAR COMMITMENT
// A carries the link on lane 0 (LANE_EN 0x1), B has LANE_EN 0x3 with one lane (lane 1 waits in ALIGN
// for a partner), light traffic both ways. A writes LANE_CFG 0x4012 (LANE_EN 0x2, lanes 1 to 4), so
// no lane of its set keeps its bit. Lane 1 initializes, and B looks committed to standby on it from
// the word after its INIT3. The specification (Lanes, Lane-set changes) then wants A to take the lane
// as committed, answer STANDBY, let it sleep, wake it as soon as it is in standby, and move the set to
// it once ACTIVE for 64 cycles. Pass: A's lane 1 answers, goes silent and comes back with INIT words;
// A's STATUS.TX_MASK reaches 0x2 within wake_bound of the first STANDBY at A; both masks are 0x2 at
// both ends with A's lane 0 OFF; no link reset and A's LANE_DOWN[1] +0; every packet delivered.
void run_far_commit_one_lane(Harness& h) {
  const char* what = "lane 1 enabled at A and committed by B";
  write_reg(h, 1, YSL_REG_LANE_CFG, YSL_LANE_CFG_EN(0x3) | YSL_LANE_CFG_MIN(1) | YSL_LANE_CFG_MAX(1));
  light_traffic(h);
  if (!h.run_until([&] { return h.tlm.delivered[0][0].packets + h.tlm.delivered[1][0].packets > 0 && masks_are(h, 0x1); },
                   100000, "first deliveries on lane 0"))
    return;
  h.run_cycles(2000);
  Before before = take_before(h);
  Commitment c;
  c.lane = 1;
  install_commitment(h, c);
  write_reg(h, 0, YSL_REG_LANE_CFG, 0x4012);
  ps_t written = h.now, moved = -1;
  printf("SETUP A LANE_CFG 0x4012 written in cycle %" PRIu64 ", WAKE_TIMEOUT %u\n", h.dut[0].cycles,
         read_reg(h, 0, YSL_REG_WAKE_TIMEOUT));
  bool done = wait_for_set(h, before, 0x2, 0x1, 20000, &moved, "lane set 2 at both ends with A's lane 0 OFF");
  if (done) printf("%s: lane set 2 at both ends %.0f cycles after the write\n", what, cycles_between(h, written, h.now));
  print_commitment(h, c);
  check_slept(h, what, c);
  check_bound(h, what, c, moved);
  remove_commitment(h, c);
  h.stop_sources();
  h.drain(100000);
  check_after(h, what, before, 0x2);
}

// TWO LANES ENABLED INTO A FAR COMMITMENT
// Both ends carry set 0xA (LANE_EN 0xA, two lanes), then B enables every lane (lanes 0 and 2 wait in
// ALIGN) and A writes LANE_CFG 0x2015 (LANE_EN 0x5, lanes 1 to 2) under light traffic. B looks
// committed to standby on lanes 0 and 2 from the word after each one's INIT3. Pass: each lane
// answers at A, sleeps and is woken; A's transmit set leaves lanes 1 and 3 within wake_bound of the
// first STANDBY at A; both masks reach 0x5 at both ends (the largest set of A's enabled lanes) with
// A's lanes 1 and 3 OFF; no link reset and A's LANE_DOWN[0] and [2] +0; every packet delivered.
void run_far_commit_two_lanes(Harness& h) {
  const char* what = "lanes 0 and 2 enabled at A and committed by B";
  const uint32_t set_a = YSL_LANE_CFG_EN(0xA) | YSL_LANE_CFG_MIN(2) | YSL_LANE_CFG_MAX(2);
  for (int d = 0; d < NUM_DUTS; d++) write_reg(h, d, YSL_REG_LANE_CFG, set_a);
  if (!h.run_until([&] { return masks_are(h, 0xA); }, 60000, "lane set 0xA at both ends")) {
    report_lanes(h, "before the test");
    return;
  }
  write_reg(h, 1, YSL_REG_LANE_CFG, YSL_LANE_CFG_EN(0xF) | YSL_LANE_CFG_MIN(2) | YSL_LANE_CFG_MAX(2));
  light_traffic(h);
  if (!h.run_until([&] { return h.tlm.delivered[0][0].packets + h.tlm.delivered[1][0].packets > 0; }, 100000,
                   "first deliveries on set 0xA"))
    return;
  h.run_cycles(2000);
  if (!masks_are(h, 0xA)) {
    report_lanes(h, "before the write");
    h.error("%s: set 0xA not in use at both ends before the write", what);
    return;
  }
  Before before = take_before(h);
  Commitment c[2];
  c[0].lane = 0;
  c[1].lane = 2;
  for (Commitment& x : c) install_commitment(h, x);
  write_reg(h, 0, YSL_REG_LANE_CFG, 0x2015);
  ps_t written = h.now, moved = -1;
  printf("SETUP A LANE_CFG 0x2015 written in cycle %" PRIu64 "\n", h.dut[0].cycles);
  bool done = wait_for_set(h, before, 0x5, 0xA, 30000, &moved, "lane set 5 at both ends with A's lanes 1 and 3 OFF");
  if (done) printf("%s: lane set 5 at both ends %.0f cycles after the write\n", what, cycles_between(h, written, h.now));
  for (Commitment& x : c) {
    print_commitment(h, x);
    check_slept(h, what, x);
  }
  ps_t first = -1;
  for (Commitment& x : c)
    if (x.first_standby >= 0 && (first < 0 || x.first_standby < first)) first = x.first_standby;
  Commitment earliest = c[0].first_standby == first ? c[0] : c[1];
  check_bound(h, what, earliest, moved);
  for (Commitment& x : c) remove_commitment(h, x);
  h.stop_sources();
  h.drain(100000);
  check_after(h, what, before, 0x5);
}

// ONLY LANE OF THE TRANSMIT SET COMMITTED BY THE FAR END
// The set-up of run_far_commit_one_lane without a commitment at start: A moves its transmit set to
// lane 1, its only enabled lane, and tells B with LFAIL. From the cycle A sends that marker beat on
// lane 1, before it can reach B, B looks committed to standby on lane 1, as a far end does whose
// commitment crosses the marker beat. B's transmit set is still lane 0 then. The specification
// (Lanes, committed lanes) wants A's lane 1, with no other healthy lane left, to answer STANDBY at
// once, sleep, be woken, and the set to move to the woken lane. Pass: A answers, goes silent and
// comes back with INIT words; both masks are 0x2 at both ends at the end with A's lane 0 OFF; no link
// reset and A's LANE_DOWN[1] +0; every packet delivered. B's real lane 1 was never committed, so
// it follows A's LFAIL and loses the lane when A sleeps; B's LANE_DOWN and breaks are reported only.
void run_far_commit_only_lane(Harness& h) {
  const char* what = "only lane of A's transmit set committed by B";
  write_reg(h, 1, YSL_REG_LANE_CFG, YSL_LANE_CFG_EN(0x3) | YSL_LANE_CFG_MIN(1) | YSL_LANE_CFG_MAX(1));
  light_traffic(h);
  if (!h.run_until([&] { return h.tlm.delivered[0][0].packets + h.tlm.delivered[1][0].packets > 0 && masks_are(h, 0x1); },
                   100000, "first deliveries on lane 0"))
    return;
  h.run_cycles(2000);
  Before before = take_before(h);
  Commitment c;
  c.lane = 1;
  c.arm_at_active = false;
  install_commitment(h, c);
  // The B side of the watch arms the commitment once A's marker beat naming lane 1 has gone out.
  auto watch_a = h.wire[0][1].tamper;
  h.wire[0][1].tamper = [&c, watch_a](uint32_t& word, uint8_t& k) {
    bool changed = watch_a(word, k);
    if (c.a_marker >= 0 && c.b_active && c.b_marker < 0) c.armed = true;
    return changed;
  };
  write_reg(h, 0, YSL_REG_LANE_CFG, 0x4012);
  ps_t written = h.now, moved = -1;
  printf("SETUP A LANE_CFG 0x4012 written in cycle %" PRIu64 "\n", h.dut[0].cycles);
  bool done = wait_for_set(h, before, 0x2, 0x1, 20000, &moved, "lane set 2 at both ends with A's lane 0 OFF");
  if (done) printf("%s: lane set 2 at both ends %.0f cycles after the write\n", what, cycles_between(h, written, h.now));
  print_commitment(h, c);
  if (c.first_standby < 0)
    h.error("%s: case not reached, A never sent a marker beat naming lane 1 while B's transmit set used lane 0", what);
  else if (c.b_marker >= 0 && c.b_marker < c.first_standby)
    h.error("%s: case not reached, B named lane 1 in a marker before the commitment began", what);
  check_slept(h, what, c);
  remove_commitment(h, c);
  h.stop_sources();
  h.drain(100000);
  check_after(h, what, before, 0x2);
}

}  // namespace

// A short cable, so B's STANDBY reaches A well before A may name the new lane in a marker beat.
void wake_short_cable(Config& c) { c.delay_ns = 50.0; }

void wake_far_commit_one_lane(Harness& h) { run_far_commit_one_lane(h); }
void wake_far_commit_two_lanes(Harness& h) { run_far_commit_two_lanes(h); }
void wake_far_commit_only_lane(Harness& h) { run_far_commit_only_lane(h); }
