// Link tests of lanes, bonding, lane-set changes and long round trips.
#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <map>

#include "../../include/ysl_regs.h"
#include "tb.h"

namespace {

// REGISTERS
constexpr uint16_t STATUS = 0x008, LANE_STATE = 0x00C, LANE_CFG = 0x018;
constexpr uint16_t COUNTERS = 0x100, LANE_CODE_ERR = 0x180, LANE_DOWN = 0x190;
enum Counter {
  FRAMES_TX = 0, FRAMES_RX, BC_TX, BC_RX, FCT_TX, FCT_RX, ACK_TX, NACK_TX, ACK_RX, NACK_RX, RETRY_TX, RETRY_RX,
  CRC_ERR, FRAMING_ERR, SEQ_GAP, DUPLICATE, STALE, FULL_TX, FULL_RX, ACK_TIMEOUTS, FB_IGNORED, IDLE_TX,
  LINK_RESETS, BAD_TKEEP, FLOW_ERR, BOND_BREAK, NUM_COUNTERS
};
const char* const COUNTER_NAMES[NUM_COUNTERS] = {
    "FRAMES_TX", "FRAMES_RX", "BC_TX", "BC_RX", "FCT_TX", "FCT_RX", "ACK_TX", "NACK_TX", "ACK_RX",
    "NACK_RX", "RETRY_TX", "RETRY_RX", "CRC_ERR", "FRAMING_ERR", "SEQ_GAP", "DUPLICATE", "STALE", "FULL_TX",
    "FULL_RX", "ACK_TIMEOUTS", "FB_IGNORED", "IDLE_TX", "LINK_RESETS", "BAD_TKEEP", "FLOW_ERR", "BOND_BREAK"};

// LANE_CFG values: LANE_EN [3:0], LANES_MIN [6:4], LANES_MAX [14:12]
constexpr uint32_t CFG_ONE_OF_TWO = 0x00001013;
constexpr uint32_t CFG_TWO = 0x00002023;
constexpr uint32_t CFG_FOUR = 0x0000404F;

constexpr double WORD_BITS = 40.0;  // one 32-bit word after 8b/10b

const char* dir_name(int from) { return from ? "B->A" : "A->B"; }

int tx_mask(uint32_t status) { return (status >> 4) & 0xF; }
int rx_mask(uint32_t status) { return (status >> 8) & 0xF; }

struct Snapshot {
  uint32_t counter[NUM_COUNTERS];
  uint32_t lane_down[NUM_LANES], code_errors[NUM_LANES];
};

Snapshot snapshot(Harness& h, int d) {
  Snapshot s;
  for (int n = 0; n < NUM_COUNTERS; n++) s.counter[n] = read_reg(h, d, COUNTERS + 4 * n);
  for (int i = 0; i < NUM_LANES; i++) {
    s.lane_down[i] = read_reg(h, d, LANE_DOWN + 4 * i);
    s.code_errors[i] = read_reg(h, d, LANE_CODE_ERR + 4 * i);
  }
  return s;
}

void print_counters(const char* label, int d, const Snapshot& before, const Snapshot& after) {
  printf("COUNTERS %s %s:", label, end_name(d));
  for (int n = 0; n < NUM_COUNTERS; n++)
    if (after.counter[n] != before.counter[n]) printf(" %s +%u", COUNTER_NAMES[n], after.counter[n] - before.counter[n]);
  for (int i = 0; i < NUM_LANES; i++)
    if (after.lane_down[i] != before.lane_down[i] || after.code_errors[i] != before.code_errors[i])
      printf(" LANE_DOWN[%d] +%u LANE_CODE_ERR[%d] +%u", i, after.lane_down[i] - before.lane_down[i], i,
             after.code_errors[i] - before.code_errors[i]);
  printf("\n");
}

// Counters that count a line fault must not move on a clean line.
void expect_clean(Harness& h, const char* label, int d, const Snapshot& before, const Snapshot& after) {
  static const int faults[] = {NACK_TX, CRC_ERR, FRAMING_ERR, SEQ_GAP, ACK_TIMEOUTS, LINK_RESETS, FLOW_ERR, BOND_BREAK};
  for (int n : faults)
    if (after.counter[n] != before.counter[n])
      h.error("%s: %s %s moved by %u on a clean line", label, end_name(d), COUNTER_NAMES[n],
              after.counter[n] - before.counter[n]);
  for (int i = 0; i < NUM_LANES; i++)
    if (after.lane_down[i] != before.lane_down[i] || after.code_errors[i] != before.code_errors[i])
      h.error("%s: %s lane %d left ACTIVE %u times with %u code errors on a clean line", label, end_name(d), i,
              after.lane_down[i] - before.lane_down[i], after.code_errors[i] - before.code_errors[i]);
}

// TRAFFIC
uint64_t delivered_bytes(Harness& h, int dir) {
  uint64_t bytes = 0;
  for (int c = 0; c <= NUM_CH; c++) bytes += h.tlm.delivered[dir][c].bytes;
  return bytes;
}

void saturate(Harness& h, int min_bytes = 64, int max_bytes = 4096) {
  PacketShape shape;
  shape.min_bytes = min_bytes;
  shape.max_bytes = max_bytes;
  shape.gap_prob = 0.0;
  endless_traffic(h, shape);
}

// Every channel starts a packet of 64 to 1,024 bytes about every 2,000 cycles, about 17% of
// two lanes, so the lane FIFOs run empty between frames.
void light_traffic(Harness& h) {
  PacketShape shape;
  shape.min_bytes = 64;
  shape.max_bytes = 1024;
  shape.gap_prob = 0.0;
  shape.start_prob = 0.0005;
  endless_traffic(h, shape);
}

bool first_deliveries(Harness& h) {
  return h.run_until([&] { return delivered_bytes(h, 0) > 0 && delivered_bytes(h, 1) > 0; }, 200000,
                     "first deliveries");
}

// LANE SETS
bool masks_are(Harness& h, int mask) {
  for (int d = 0; d < NUM_DUTS; d++) {
    uint32_t status = read_reg(h, d, STATUS);
    if (tx_mask(status) != mask || rx_mask(status) != mask) return false;
  }
  return true;
}

void report_lanes(Harness& h, const char* what) {
  for (int d = 0; d < NUM_DUTS; d++)
    printf("LANES %s %s: STATUS %08x LANE_STATE %08x LANE_CFG %08x\n", what, end_name(d), read_reg(h, d, STATUS),
           read_reg(h, d, LANE_STATE), read_reg(h, d, LANE_CFG));
}

bool set_lanes(Harness& h, uint32_t lane_cfg, int mask, uint64_t limit = 60000) {
  for (int d = 0; d < NUM_DUTS; d++) write_reg(h, d, LANE_CFG, lane_cfg);
  char what[80];
  snprintf(what, sizeof what, "lane set %x in STATUS.TX_MASK and RX_MASK at both ends", mask);
  if (h.run_until([&] { return masks_are(h, mask); }, limit, what)) return true;
  report_lanes(h, "stuck");
  return false;
}

double payload_gbps(Harness& h, int dir, uint64_t bytes_before, ps_t start) {
  return (delivered_bytes(h, dir) - bytes_before) * 8.0 / ((h.now - start) / 1000.0);
}

// Saturated payload over a window, both ways. STATUS.OUTSTANDING is sampled every 500 cycles.
struct Throughput {
  double gbps[NUM_DUTS] = {};
  uint32_t most_outstanding[NUM_DUTS] = {};
  double window_us = 0;
};

Throughput measure(Harness& h, uint64_t cycles) {
  Throughput t;
  uint64_t before[NUM_DUTS] = {delivered_bytes(h, 0), delivered_bytes(h, 1)};
  ps_t start = h.now;
  uint64_t end = h.dut[0].cycles + cycles;
  while (h.dut[0].cycles < end && !h.failed()) {
    if (!h.run_cycles(500)) break;
    for (int d = 0; d < NUM_DUTS; d++)
      t.most_outstanding[d] = std::max(t.most_outstanding[d], (read_reg(h, d, STATUS) >> 16) & 0x7F);
  }
  for (int d = 0; d < NUM_DUTS; d++) t.gbps[d] = payload_gbps(h, d, before[d], start);
  t.window_us = (h.now - start) / 1e6;
  return t;
}

void print_throughput(Harness& h, const Throughput& t) {
  for (int d = 0; d < NUM_DUTS; d++)
    printf("THROUGHPUT %s at %.3f Gb/s per lane, %.0f ns round trip: %.3f Gb/s payload over %.1f us, "
           "STATUS.OUTSTANDING up to %u\n",
           dir_name(d), h.cfg.line_gbps, 2.0 * h.cfg.delay_ns, t.gbps[d], t.window_us, t.most_outstanding[d]);
}

// Longest time without a delivery in each direction over a run of `cycles`, in core cycles
// of A, sampled every 20 cycles. The specification sets no bound on it, so it is reported.
struct Gaps {
  uint64_t longest[NUM_DUTS] = {};
};

Gaps run_watching_gaps(Harness& h, uint64_t cycles) {
  Gaps g;
  uint64_t last_bytes[NUM_DUTS] = {delivered_bytes(h, 0), delivered_bytes(h, 1)};
  uint64_t last_cycle[NUM_DUTS] = {h.dut[0].cycles, h.dut[0].cycles};
  uint64_t end = h.dut[0].cycles + cycles;
  while (h.dut[0].cycles < end) {
    if (!h.run_cycles(20)) break;
    for (int d = 0; d < NUM_DUTS; d++) {
      uint64_t bytes = delivered_bytes(h, d);
      if (bytes != last_bytes[d]) {
        last_bytes[d] = bytes;
        last_cycle[d] = h.dut[0].cycles;
      }
      g.longest[d] = std::max(g.longest[d], h.dut[0].cycles - last_cycle[d]);
    }
  }
  return g;
}

void print_gaps(const char* what, const Gaps& g) {
  for (int d = 0; d < NUM_DUTS; d++)
    printf("GAP %s %s: longest time without a delivery %" PRIu64 " core cycles\n", what, dir_name(d), g.longest[d]);
}

// LINE PROBE
// Items and feedback as the two line checkers decode them on the sending side. Items are
// numbered from the first seen, and a replayed item keeps its number.
struct FeedbackRecord {
  ps_t time;  // sending time at the receiver
  bool nack;
  int pol, seq;
  int64_t newest;  // newest item of the other direction when the feedback went out
};

struct ReplayRecord {
  ps_t time;  // RETRY
  int64_t last = -1;  // last replayed item before the first new one
};

struct ReplayedItem {
  ps_t end;  // EDF, EBF or FCT on the line
  int64_t number;
  bool frame;
};

struct Direction {
  bool started = false;
  int64_t newest = 0;
  bool frame_open = false;
  ps_t open_time = 0;
  std::map<int64_t, ps_t> start;
  std::vector<FeedbackRecord> feedback;  // sent by this direction's sender
  std::vector<ReplayRecord> replays;
  std::vector<ReplayedItem> replayed;  // items inside a replay, and the first frame after each RETRY
  bool in_replay = false, first_after_retry = false;
  uint64_t lane_set_controls = 0, lreq = 0, lack = 0, lfail = 0;
  ps_t first_lane_set = -1;
};

class Probe {
 public:
  Direction dir[NUM_DUTS];
  Harness& h;
  explicit Probe(Harness& harness) : h(harness) {
    for (int d = 0; d < NUM_DUTS; d++) h.line[d].on_core_word = [this, d](const LineWord& w) { word(d, w); };
  }
  ~Probe() {
    for (int d = 0; d < NUM_DUTS; d++) h.line[d].on_core_word = nullptr;
  }

  // absolute number of the item with this sequence, at or after the newest when beyond the window
  static int64_t number(int64_t newest, int seq) {
    int diff = (int)((newest - seq) & 0x7F);
    return diff < 64 ? newest - diff : newest + (128 - diff);
  }
  static bool covers(int seq, int64_t item) { return ((seq - item) & 0x7F) < 64; }

 private:
  void item(int d, int seq, ps_t start, ps_t end, bool frame) {
    Direction& x = dir[d];
    if (!x.started) {
      x.started = true;
      x.newest = seq - 1;
    }
    // Items the sender numbered while its lanes were down never reach the line, so a replay of
    // them looks like new items here. The first frame after a RETRY is therefore always kept.
    bool first = frame && x.first_after_retry;
    if (frame) x.first_after_retry = false;
    if (seq == (int)((x.newest + 1) & 0x7F)) {
      x.newest++;
      x.start[x.newest] = start;
      if (x.in_replay) x.in_replay = false;
      if (first) x.replayed.push_back({end, x.newest, true});
    } else if (x.in_replay && !x.replays.empty()) {
      x.replays.back().last = number(x.newest, seq);
      x.replayed.push_back({end, number(x.newest, seq), frame});
    }
  }

  void word(int d, const LineWord& w) {
    Direction& x = dir[d];
    uint8_t b0 = w.word & 0xFF, b1 = (w.word >> 8) & 0xFF, b2 = (w.word >> 16) & 0xFF;
    if (w.k != 0x1) return;
    if (b0 == code::KS_FRM && (b1 == code::FRM_SDF || b1 == code::FRM_SBF)) {
      x.frame_open = true;
      x.open_time = w.time;
    } else if (b0 == code::KS_EDF || b0 == code::KS_EBF) {
      x.frame_open = false;
      item(d, b1 & 0x7F, x.open_time, w.time, true);
    } else if (b0 == code::KS_SCW) {
      int type = b1 >> 4, pol = b2 >> 7, seq = b2 & 0x7F;
      switch (type) {
        case code::SCW_FCT:
          item(d, seq, w.time, w.time, false);
          break;
        case code::SCW_ACK:
        case code::SCW_NACK:
          x.feedback.push_back({w.time, type == code::SCW_NACK, pol, seq, dir[1 - d].newest});
          break;
        case code::SCW_RETRY:
          x.frame_open = false;
          x.in_replay = true;
          x.first_after_retry = true;
          x.replays.push_back({w.time, -1});
          break;
        case code::SCW_LREQ:
        case code::SCW_LACK:
        case code::SCW_LFAIL:
          x.lane_set_controls++;
          x.lreq += type == code::SCW_LREQ;
          x.lack += type == code::SCW_LACK;
          x.lfail += type == code::SCW_LFAIL;
          if (x.first_lane_set < 0) x.first_lane_set = w.time;
          break;
        default:
          break;
      }
    }
  }
};

// RECOVERY AFTER A LANE LOSS
// The specification bounds the time from a lane loss to the first replayed frame delivered at
// 1,000 core cycles with a 1 us round trip. The replayed frames are the first frame after each
// RETRY and every frame resent inside a replay. One counts as delivered when the receiver sends
// the first ACK or NACK that covers it after the copy has arrived, because feedback leaves only
// after the frame is committed. Frames the receiver had already acknowledged are skipped. The
// time runs from the loss (or from the end of a wake) to that feedback leaving the receiver's
// PHY, in core cycles of the receiver.
constexpr double RECOVERY_BOUND = 1000.0;

struct Recovery {
  bool measured = false;
  double cycles = 0;
  int64_t item = -1;
  size_t retries = 0, frames = 0, known = 0;  // after the loss
};

Recovery recovery(Harness& h, const Probe& probe, int from, ps_t since) {
  Recovery r;
  int to = 1 - from;
  double skew = 0;
  for (int i = 0; i < NUM_LANES; i++) skew = std::max(skew, h.cfg.skew_ns[from][i]);
  ps_t one_way = (ps_t)((h.cfg.delay_ns + skew) * 1000.0);
  const Direction& sender = probe.dir[from];
  const std::vector<FeedbackRecord>& fb = probe.dir[to].feedback;
  ps_t best = -1;
  for (const ReplayRecord& replay : sender.replays) r.retries += replay.time >= since;
  for (const ReplayedItem& item : sender.replayed) {
    if (!item.frame || item.end < since) continue;
    r.frames++;
    auto first = sender.start.find(item.number);
    ps_t sent = first == sender.start.end() ? since : first->second;
    ps_t arrived = item.end + one_way;
    bool known = false;
    for (const FeedbackRecord& f : fb)
      if (f.time >= sent && f.time < arrived && Probe::covers(f.seq, item.number)) known = true;
    if (known) {
      r.known++;
      continue;
    }
    for (const FeedbackRecord& f : fb)
      if (f.time >= arrived && Probe::covers(f.seq, item.number)) {
        if (best < 0 || f.time < best) {
          best = f.time;
          r.item = item.number;
        }
        break;
      }
  }
  if (best >= 0) {
    r.measured = true;
    r.cycles = (best - since) / h.dut[to].clk.period_ps;
  }
  return r;
}

// With `required` the loss is made to hit frames in flight, so a run that measures nothing in
// either direction fails.
void check_recovery(Harness& h, const Probe& probe, ps_t since, const char* what, bool required,
                    const char* origin = "the loss") {
  bool judged = h.cfg.delay_ns == 500.0;
  int measured = 0;
  for (int from = 0; from < NUM_DUTS; from++) {
    Recovery r = recovery(h, probe, from, since);
    if (!r.measured) {
      printf("RECOVERY %s %s: no frame needed a replay after %s (%zu RETRY, %zu replayed frames, %zu of them "
             "acknowledged before they arrived again)\n",
             what, dir_name(from), origin, r.retries, r.frames, r.known);
      continue;
    }
    measured++;
    printf("RECOVERY %s %s: first replayed frame (item %" PRId64 ") delivered %.0f core cycles after %s%s\n", what,
           dir_name(from), r.item, r.cycles, origin, judged ? "" : " (bound stated for a 1 us round trip, reported only)");
    if (judged && r.cycles > RECOVERY_BOUND)
      h.error("%s %s: first replayed frame delivered %.0f core cycles after %s, beyond %.0f", what, dir_name(from),
              r.cycles, origin, RECOVERY_BOUND);
  }
  if (!measured && required)
    h.error("%s: no replayed frame was delivered in either direction, so the recovery time was not measured", what);
}

// DAMAGED WORDS
// The error reaches the receiver's PHY at `arrival`. The receiver's first NACK after it names
// the last item accepted, so the next item is the first one the error cost. Its delay runs to
// the first ACK or NACK of the receiver that covers it, in receiver core cycles, from the
// error or from the arrival of the item's first word if that came later. As in error_delay,
// feedback that covers an item leaves only after the receiver has committed it. The last item
// of the replay is measured from the error and reported only.
struct DamageDelay {
  bool measured = false;
  int64_t first_item = -1, last_item = -1;
  double first_cycles = 0, last_cycles = 0;
};

DamageDelay damage_delay(Harness& h, Probe& probe, int from, ps_t arrival) {
  DamageDelay r;
  int to = 1 - from;
  const Direction& sender = probe.dir[from];
  const std::vector<FeedbackRecord>& fb = probe.dir[to].feedback;
  double period = h.dut[to].clk.period_ps;
  ps_t one_way = (ps_t)(h.cfg.delay_ns * 1000.0);
  size_t n = 0;
  while (n < fb.size() && (fb[n].time < arrival || !fb[n].nack)) n++;
  if (n == fb.size()) {
    h.error("%s: the receiver sent no NACK after the damaged word", dir_name(from));
    return r;
  }
  const FeedbackRecord& nack = fb[n];
  r.first_item = Probe::number(nack.newest, (nack.seq + 1) & 0x7F);

  // the first replay after the NACK, for the last item it resent
  for (const ReplayRecord& replay : sender.replays)
    if (replay.time >= nack.time) {
      r.last_item = replay.last;
      break;
    }

  auto delay_of = [&](int64_t item, bool from_error, double* cycles) {
    auto found = sender.start.find(item);
    if (found == sender.start.end()) return false;
    ps_t from_time = from_error ? arrival : std::max(arrival, found->second + one_way);
    for (size_t i = n; i < fb.size(); i++)
      if (Probe::covers(fb[i].seq, item) && fb[i].time >= found->second + one_way) {
        *cycles = (fb[i].time - from_time) / period;
        return true;
      }
    return false;
  };
  r.measured = delay_of(r.first_item, false, &r.first_cycles);
  if (r.last_item >= r.first_item) delay_of(r.last_item, true, &r.last_cycles);
  if (!r.measured) h.error("%s: item %" PRId64 " after the damaged word was never acknowledged", dir_name(from), r.first_item);
  return r;
}

// One FILL or data word on lane 1 of A->B is damaged on two lanes at a 1 us round trip. The
// receiver must realign at a marker without a link reset or a lane loss, report one bond
// break, answer with at most one replay and accept the lost item within 400 core cycles.
void damage_test(Harness& h, WordDamage kind, bool saturated) {
  if (!set_lanes(h, CFG_TWO, 0x3)) return;
  if (saturated) saturate(h);
  else light_traffic(h);
  if (!first_deliveries(h)) return;
  h.run_cycles(5000);

  Probe probe(h);
  h.run_cycles(2000);
  Snapshot before[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  uint64_t retries = h.line[0].retries, fresh[NUM_DUTS] = {h.line[0].fresh_starts, h.line[1].fresh_starts};
  uint64_t damaged = h.line[0].damaged_frames;
  size_t checker_delays = h.line[0].accept_delays.size();

  // A data word is damaged inside a data frame, not in the LFSR words of an idle frame.
  const Direction& a = probe.dir[0];
  LaneWire& lane = h.wire[0][1];
  if (kind == WordDamage::DATA_TO_FILL) h.damage_word(0, 1, kind, [&a] { return a.frame_open; });
  else h.damage_word(0, 1, kind);
  // Saturated lanes never run empty, so no FILL goes out. A's sources then pause until the
  // first FILL on lane 1 and resume as soon as it is damaged.
  auto wait_damage = [&](uint64_t cycles) {
    uint64_t end = h.dut[0].cycles + cycles;
    while (!lane.tampered_words && h.dut[0].cycles < end)
      if (!h.run_cycles(1)) return false;
    return lane.tampered_words > 0;
  };
  bool paused = false;
  if (!wait_damage(20000)) {
    if (saturated && kind == WordDamage::FILL_TO_INVALID) {
      paused = true;
      for (int c = 0; c < NUM_CH; c++) h.dut[0].masters[c].shape.gap_prob = 1.0;
      wait_damage(20000);
      for (int c = 0; c < NUM_CH; c++) h.dut[0].masters[c].shape.gap_prob = 0.0;
    }
    if (!lane.tampered_words) {
      h.error("no word of the chosen kind went out on lane 1 of A->B, the case was not reached");
      return;
    }
  }
  ps_t arrival = lane.last_tamper + (ps_t)((h.cfg.delay_ns + h.cfg.skew_ns[0][1]) * 1000.0);
  printf("DAMAGE %s on lane 1 A->B sent at %.3f us, frame open at the sender %d%s\n",
         kind == WordDamage::FILL_TO_INVALID ? "FILL into K28.7 (extra word)" : "data into FILL (missing word)",
         lane.last_tamper / 1e6, (int)a.frame_open, paused ? ", after a pause of A's sources" : "");

  h.run_cycles(20000);
  if (!masks_are(h, 0x3)) {
    h.error("the lane set is not 0011 at both ends 20,000 cycles after the damaged word");
    report_lanes(h, "after the damage");
  }
  h.stop_sources();
  h.drain(300000);
  DamageDelay delay = damage_delay(h, probe, 0, arrival);
  Snapshot after[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  for (int d = 0; d < NUM_DUTS; d++) print_counters("around the damaged word", d, before[d], after[d]);

  uint64_t replays = h.line[0].retries - retries;
  printf("REALIGN A->B: BOND_BREAK +%u at B, NACK_TX +%u at B, %" PRIu64 " replays by A, link resets %u at A and %u at B\n",
         after[1].counter[BOND_BREAK] - before[1].counter[BOND_BREAK],
         after[1].counter[NACK_TX] - before[1].counter[NACK_TX], replays,
         after[0].counter[LINK_RESETS] - before[0].counter[LINK_RESETS],
         after[1].counter[LINK_RESETS] - before[1].counter[LINK_RESETS]);
  if (delay.measured)
    printf("DELAY A->B: item %" PRId64 " accepted %.0f core cycles after the error; last item of the replay %" PRId64
           " accepted %.0f core cycles after the error (reported only)\n",
           delay.first_item, delay.first_cycles, delay.last_item, delay.last_cycles);
  for (size_t i = checker_delays; i < h.line[0].accept_delays.size(); i++)
    printf("DELAY A->B line checker: damaged frame %" PRId64 " accepted %.0f core cycles after the error\n",
           h.line[0].accept_delays[i].first, h.line[0].accept_delays[i].second);
  if (kind == WordDamage::DATA_TO_FILL && h.line[0].damaged_frames == damaged)
    h.error("the missing word was not inside a data frame, the case was not reached");

  for (int d = 0; d < NUM_DUTS; d++) {
    if (after[d].counter[LINK_RESETS] != before[d].counter[LINK_RESETS] || h.line[d].fresh_starts != fresh[d])
      h.error("%s went through a link reset after one damaged word", end_name(d));
    for (int i = 0; i < NUM_LANES; i++)
      if (after[d].lane_down[i] != before[d].lane_down[i])
        h.error("%s lane %d left ACTIVE after one damaged word on lane 1", end_name(d), i);
  }
  if (after[1].counter[BOND_BREAK] == before[1].counter[BOND_BREAK])
    h.error("B reported no bond break for a lane word stream that is one word out of line");
  if (replays > 1) h.error("one damaged word cost %" PRIu64 " replays, at most one expected", replays);
  if (delay.measured && delay.first_cycles > 400)
    h.error("item %" PRId64 " was accepted %.0f core cycles after the damaged word, beyond 400", delay.first_item,
            delay.first_cycles);
  for (size_t i = checker_delays; i < h.line[0].accept_delays.size(); i++)
    if (h.line[0].accept_delays[i].second > 400)
      h.error("damaged frame %" PRId64 " was accepted %.0f core cycles after its error, beyond 400",
              h.line[0].accept_delays[i].first, h.line[0].accept_delays[i].second);
}

// DAMAGED LANE MARKER
// Every channel of A saturated towards B on two or four lanes at 3.125 Gb/s, or on two lanes at
// 6.25 Gb/s, with a 1 us round trip. One lane marker on lane 1 of A->B is damaged, with bit 0 of
// its count flipped or with a code error on its count byte. That lane is then out of line with
// the others, so B reports one bond break and sends one NACK, and realigns on the marker beat in
// front of A's RETRY. So A replays exactly once, with no link reset and no lane loss. The damaged
// marker is one corrupted word, and the item that the break cost is held to the 400-cycle target
// of one corrupted word per 20,000, as error_delay holds it on one lane.
void cfg_marker_damage(Config& c) {
  c.line_gbps = 3.125;
  c.max_cycles = 600000;
}

void marker_damage_test(Harness& h, WordDamage kind, bool four) {
  const int full = four ? 0xF : 0x3;
  if (!set_lanes(h, four ? CFG_FOUR : CFG_TWO, full)) return;
  saturate(h);
  for (int c = 0; c < NUM_CH; c++) h.dut[1].masters[c].infinite = false;
  if (!h.run_until([&] { return delivered_bytes(h, 0) > 0; }, 200000, "first deliveries A->B")) return;
  h.run_cycles(5000);

  Probe probe(h);
  h.run_cycles(2000);
  Snapshot before[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  uint64_t retries = h.line[0].retries, nacks = h.line[1].nacks;
  uint64_t fresh[NUM_DUTS] = {h.line[0].fresh_starts, h.line[1].fresh_starts};
  LaneWire& lane = h.wire[0][1];
  h.damage_word(0, 1, kind);
  if (!h.run_until([&] { return lane.tampered_words > 0; }, 5000, "a lane marker on lane 1 of A->B")) return;
  ps_t arrival = lane.last_tamper + (ps_t)((h.cfg.delay_ns + h.cfg.skew_ns[0][1]) * 1000.0);
  uint64_t damage_cycle = h.dut[0].cycles;
  printf("DAMAGE lane marker on lane 1 of %d, A->B, %s, sent at %.3f us (A cycle %" PRIu64 ")\n", four ? 4 : 2,
         kind == WordDamage::MARKER_COUNT ? "count bit 0 flipped" : "code error on the count byte",
         lane.last_tamper / 1e6, damage_cycle);

  h.run_cycles(20000);
  if (!masks_are(h, full)) {
    h.error("the lane set is not %x at both ends 20,000 cycles after the damaged marker", full);
    report_lanes(h, "after the damage");
  }
  h.stop_sources();
  h.drain(300000);
  DamageDelay delay = damage_delay(h, probe, 0, arrival);
  Snapshot after[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  for (int d = 0; d < NUM_DUTS; d++) print_counters("around the damaged marker", d, before[d], after[d]);

  uint32_t breaks = after[1].counter[BOND_BREAK] - before[1].counter[BOND_BREAK];
  uint32_t nack_tx = after[1].counter[NACK_TX] - before[1].counter[NACK_TX];
  uint64_t replays = h.line[0].retries - retries, nacks_on_line = h.line[1].nacks - nacks;
  printf("REALIGN A->B: BOND_BREAK +%u at B, NACK_TX +%u at B, %" PRIu64 " NACKs from B and %" PRIu64
         " replays by A on the line\n",
         breaks, nack_tx, nacks_on_line, replays);
  for (const FeedbackRecord& f : probe.dir[1].feedback) {
    if (!f.nack || f.time < arrival) continue;
    printf("NACK(%d, %d) from B %.0f core cycles after the damaged marker reached B\n", f.pol, f.seq,
           (f.time - arrival) / h.dut[1].clk.period_ps);
  }
  if (delay.measured)
    printf("DELAY A->B: item %" PRId64 " accepted %.0f core cycles after the error; last item of the replay %" PRId64
           " accepted %.0f core cycles after the error (reported only)\n",
           delay.first_item, delay.first_cycles, delay.last_item, delay.last_cycles);

  for (int d = 0; d < NUM_DUTS; d++) {
    if (after[d].counter[LINK_RESETS] != before[d].counter[LINK_RESETS] || h.line[d].fresh_starts != fresh[d])
      h.error("%s went through a link reset after one damaged lane marker", end_name(d));
    for (int i = 0; i < NUM_LANES; i++)
      if (after[d].lane_down[i] != before[d].lane_down[i])
        h.error("%s lane %d left ACTIVE after one damaged lane marker", end_name(d), i);
  }
  if (breaks != 1) h.error("B counted %u bond breaks for one damaged lane marker, expected 1", breaks);
  if (nack_tx != 1 || nacks_on_line != 1)
    h.error("B sent %u NACKs (%" PRIu64 " on the line) for one damaged lane marker, expected 1", nack_tx, nacks_on_line);
  if (after[0].counter[NACK_TX] != before[0].counter[NACK_TX])
    h.error("A sent %u NACKs on a clean B->A line", after[0].counter[NACK_TX] - before[0].counter[NACK_TX]);
  if (replays != 1) h.error("one damaged lane marker cost %" PRIu64 " replays, expected 1", replays);
  if (delay.measured && delay.first_cycles > 400)
    h.error("item %" PRId64 " was accepted %.0f core cycles after the damaged marker, beyond 400", delay.first_item,
            delay.first_cycles);
}

// LONG ROUND TRIP
// Two lanes at 6.25 Gb/s and a 2.5 us round trip, which the retry store covers at 10 Gb/s.
void cfg_long_round_trip_two_lanes(Config& c) {
  c.delay_ns = 1250.0;
  c.max_cycles = 600000;
}

void run_long_round_trip_two_lanes(Harness& h) {
  if (!set_lanes(h, CFG_TWO, 0x3)) return;
  saturate(h);
  if (!first_deliveries(h)) return;
  h.run_cycles(10000);
  Snapshot before[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  Throughput t = measure(h, 40000);
  print_throughput(h, t);
  Snapshot after[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  for (int d = 0; d < NUM_DUTS; d++) {
    print_counters("saturated window", d, before[d], after[d]);
    expect_clean(h, "long round trip", d, before[d], after[d]);
    if (t.gbps[d] < 9.2)
      h.error("%s payload %.3f Gb/s at a 2.5 us round trip is below 9.2 Gb/s", dir_name(d), t.gbps[d]);
  }
  h.stop_sources();
  h.drain(300000);
}

// FOUR LANES
void cfg_four_lanes_3g125(Config& c) {
  c.line_gbps = 3.125;
  c.max_cycles = 600000;
}

// Four lanes at 3.125 Gb/s carry the words of two at 6.25 Gb/s. No target is stated for
// them, so the payload is reported only.
void run_four_lanes_3g125(Harness& h) {
  if (!set_lanes(h, CFG_FOUR, 0xF)) return;
  saturate(h);
  if (!first_deliveries(h)) return;
  h.run_cycles(10000);
  Snapshot before[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  Throughput t = measure(h, 30000);
  print_throughput(h, t);
  Snapshot after[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  for (int d = 0; d < NUM_DUTS; d++) {
    print_counters("saturated window", d, before[d], after[d]);
    expect_clean(h, "four lanes at 3.125 Gb/s", d, before[d], after[d]);
  }
  h.stop_sources();
  h.drain(300000);
}

// Four lanes at 6.25 Gb/s make the beat the bottleneck, so only the empty beat in every 512
// keeps the clock-compensation FIFOs from filling. A's core clock runs 200 ppm slower than B's
// and the lane clocks are 100 ppm apart, so on B->A A's FIFOs would gain one word per 5,000
// core cycles (200 ppm of one word per beat per lane) without it. The fill level is not visible
// at the ports, so an overflow is looked for as its effects: a lost or repeated word breaks the
// lane alignment or a CRC, which shows in BOND_BREAK, CRC_ERR, FRAMING_ERR, SEQ_GAP, NACK_TX or
// LANE_DOWN, and in exact delivery. The FIFO depth is not in the specification. Without the
// empty beats a FIFO would gain 120 words over the saturated window of PPM_WINDOW cycles, so
// the run would show an overflow of any FIFO with less headroom than that.
constexpr uint64_t PPM_WINDOW = 600000;

void cfg_four_lanes_ppm(Config& c) {
  c.core_ppm[0] = 100;
  c.core_ppm[1] = -100;
  c.lane_ppm[0] = 50;
  c.lane_ppm[1] = -50;
  c.max_cycles = PPM_WINDOW + 200000;
}

void run_four_lanes_ppm(Harness& h) {
  if (!set_lanes(h, CFG_FOUR, 0xF)) return;
  saturate(h);
  if (!first_deliveries(h)) return;
  h.run_cycles(5000);
  Snapshot before[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  uint64_t nacks[NUM_DUTS] = {h.line[0].nacks, h.line[1].nacks};
  Throughput t = measure(h, PPM_WINDOW);
  print_throughput(h, t);
  Snapshot after[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  for (int d = 0; d < NUM_DUTS; d++) {
    print_counters("saturated window", d, before[d], after[d]);
    expect_clean(h, "200 ppm between core clocks", d, before[d], after[d]);
    if (h.line[d].nacks != nacks[d])
      h.error("%s sent %" PRIu64 " NACKs on a clean line", end_name(d), h.line[d].nacks - nacks[d]);
  }
  printf("PPM window %" PRIu64 " core cycles of A: %.0f words per lane of drift without compensation\n", PPM_WINDOW,
         PPM_WINDOW * 200e-6);
  h.stop_sources();
  h.drain(300000);
}

// SKEW
// Skew of exactly 16 words, the edge the receiver must cover, with clock offsets on top. On two
// lanes lane 1 is late on A->B and lane 0 on B->A. On four lanes A->B has lanes 1 to 3 late by
// 16, 8 and 16 words and B->A lanes 0 to 2 by 16, 4 and 16 words. Planned switches to the
// smaller set and back keep every lane enabled and change only LANES_MIN and LANES_MAX.
constexpr uint32_t CFG_TWO_OF_FOUR = 0x0000202F;

void cfg_skew(Config& c) {
  c.core_ppm[0] = -100;
  c.core_ppm[1] = 100;
  c.lane_ppm[0] = 50;
  c.lane_ppm[1] = -50;
  c.max_cycles = 600000;
}

void cfg_skew_edge(Config& c) {
  cfg_skew(c);
  double word_ns = WORD_BITS / c.line_gbps;
  c.skew_ns[0][1] = 16.0 * word_ns;
  c.skew_ns[1][0] = 16.0 * word_ns;
}

void cfg_skew_edge_four_lanes(Config& c) {
  cfg_skew(c);
  double word_ns = WORD_BITS / c.line_gbps;
  c.skew_ns[0][1] = 16.0 * word_ns;
  c.skew_ns[0][2] = 8.0 * word_ns;
  c.skew_ns[0][3] = 16.0 * word_ns;
  c.skew_ns[1][0] = 16.0 * word_ns;
  c.skew_ns[1][1] = 4.0 * word_ns;
  c.skew_ns[1][2] = 16.0 * word_ns;
}

void skew_test(Harness& h, bool four) {
  const uint32_t full_cfg = four ? CFG_FOUR : CFG_TWO, small_cfg = four ? CFG_TWO_OF_FOUR : CFG_ONE_OF_TWO;
  const int full = four ? 0xF : 0x3, small = four ? 0x3 : 0x1;
  if (!set_lanes(h, full_cfg, full)) return;
  saturate(h);
  if (!first_deliveries(h)) return;
  h.run_cycles(5000);
  Snapshot before[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  Throughput t = measure(h, 30000);
  print_throughput(h, t);
  Snapshot after[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  for (int d = 0; d < NUM_DUTS; d++) {
    print_counters("skewed window", d, before[d], after[d]);
    expect_clean(h, "16 words of skew", d, before[d], after[d]);
  }

  // Planned switches down and up again must realign on the skewed lanes without an error.
  Probe probe(h);
  if (!set_lanes(h, small_cfg, small)) return;
  h.run_cycles(3000);
  Snapshot down[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  if (!set_lanes(h, full_cfg, full)) return;
  h.run_cycles(3000);
  Snapshot up[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  for (int d = 0; d < NUM_DUTS; d++) {
    print_counters("planned switch down", d, after[d], down[d]);
    print_counters("planned switch up", d, down[d], up[d]);
    expect_clean(h, "planned switch down with 16 words of skew", d, after[d], down[d]);
    expect_clean(h, "planned switch up with 16 words of skew", d, down[d], up[d]);
  }
  printf("LANE-SET controls: A sent LREQ %" PRIu64 " LACK %" PRIu64 ", B sent LREQ %" PRIu64 " LACK %" PRIu64 "\n",
         probe.dir[0].lreq, probe.dir[0].lack, probe.dir[1].lreq, probe.dir[1].lack);
  h.stop_sources();
  h.drain(300000);
}

// LANE LOSS
// Lane 0 is lost from B to A only. The INIT1 rule makes it lost both ways, so both ends count
// it, send LFAIL and fail over to the largest healthy set: lane 1 alone out of two, or two of
// lanes 1 to 3 out of four (which two is not fixed by the specification, so any pair is taken
// if both ends and both directions agree). After the cut the full set comes back. The first
// replayed frame must be delivered within the recovery bound.
int common_mask(Harness& h) {
  int mask = -1;
  for (int d = 0; d < NUM_DUTS; d++) {
    uint32_t status = read_reg(h, d, STATUS);
    if (tx_mask(status) != rx_mask(status) || (mask >= 0 && tx_mask(status) != mask)) return -1;
    mask = tx_mask(status);
  }
  return mask;
}

void lane_lost_one_way(Harness& h, bool four) {
  const int full = four ? 0xF : 0x3, survivors = four ? 2 : 1;
  if (!set_lanes(h, four ? CFG_FOUR : CFG_TWO, full)) return;
  saturate(h, 64, 2048);
  if (!first_deliveries(h)) return;
  h.run_cycles(3000);
  Probe probe(h);
  Snapshot before[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  double cut_ns = 20000.0;
  ps_t cut_start = h.now + 100000;
  h.cut_lane(1, 0, cut_start / 1000.0, cut_ns, false);
  int mask = -1;
  h.run_until([&] { return h.now >= cut_start; }, 1000, "start of the cut");
  uint64_t cut_cycle = h.dut[0].cycles;
  auto failed_over = [&] {
    mask = common_mask(h);
    return mask > 0 && !(mask & 1) && __builtin_popcount(mask) == survivors;
  };
  bool done = false;
  h.run_until([&] {
    done = failed_over();
    return done || h.now >= cut_start + (ps_t)(cut_ns * 1000.0);
  }, 10000, "failover without lane 0");
  if (!done) {
    h.error("the ends did not both fail over to %d lane(s) without lane 0 during the %.0f us cut", survivors,
            cut_ns / 1000.0);
    report_lanes(h, "during the cut");
  } else {
    printf("FAILOVER to lane set %x at both ends %" PRIu64 " core cycles after the cut began\n", mask,
           h.dut[0].cycles - cut_cycle);
  }
  h.run_until([&] { return h.now >= cut_start + (ps_t)(cut_ns * 1000.0); }, 10000, "end of the cut");
  if (!h.run_until([&] { return masks_are(h, full); }, 60000, "the full lane set again after the cut"))
    report_lanes(h, "after the cut");
  printf("LANE 0 back in the set at both ends %" PRIu64 " core cycles after the cut began\n", h.dut[0].cycles - cut_cycle);
  h.stop_sources();
  h.drain(400000);
  Snapshot after[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  for (int d = 0; d < NUM_DUTS; d++) {
    print_counters("around the cut", d, before[d], after[d]);
    if (after[d].lane_down[0] == before[d].lane_down[0]) h.error("%s LANE_DOWN[0] did not count the loss", end_name(d));
    for (int i = 1; i < NUM_LANES; i++)
      if (after[d].lane_down[i] != before[d].lane_down[i])
        h.error("%s LANE_DOWN[%d] moved, only lane 0 was cut", end_name(d), i);
    if (after[d].counter[LINK_RESETS] != before[d].counter[LINK_RESETS]) h.error("%s did a link reset", end_name(d));
  }
  printf("LANE-SET controls: A sent %" PRIu64 " LFAIL, B sent %" PRIu64 " LFAIL\n", probe.dir[0].lfail,
         probe.dir[1].lfail);
  if (!probe.dir[0].lfail && !probe.dir[1].lfail) h.error("no LFAIL went out after the loss of lane 0");
  check_recovery(h, probe, cut_start, four ? "lane 0 cut B->A, four lanes" : "lane 0 cut B->A, two lanes", true);
}

// Up from one lane to two, and down again, each time losing a lane one way once the first
// lane-set control of the change is on the line: the joining lane 1 on the way up, lane 0 (the
// one that stays) on the way down. The change is dropped and the set recomputed from the
// healthy lanes, so halfway through the cut no mask holds the cut lane. After the cut the link
// reaches what LANE_CFG asks for (two lanes, or any one lane) without a link reset. Where the
// cut costs frames, the first replayed frame must be delivered within the recovery bound.
bool one_lane_set(Harness& h) {
  int mask = -1;
  for (int d = 0; d < NUM_DUTS; d++) {
    uint32_t status = read_reg(h, d, STATUS);
    if (tx_mask(status) != rx_mask(status) || __builtin_popcount(tx_mask(status)) != 1) return false;
    if (mask >= 0 && tx_mask(status) != mask) return false;
    mask = tx_mask(status);
  }
  return true;
}

void run_lane_lost_in_lane_change(Harness& h) {
  for (int d = 0; d < NUM_DUTS; d++) write_reg(h, d, LANE_CFG, CFG_ONE_OF_TWO);
  if (!h.run_until([&] { return masks_are(h, 0x1); }, 60000, "lane set 0001")) return;
  PacketShape shape;
  shape.min_bytes = 64;
  shape.max_bytes = 2048;
  shape.gap_prob = 0.1;
  for (int d = 0; d < NUM_DUTS; d++)
    for (int c = 0; c < NUM_CH; c++) {
      h.dut[d].masters[c].shape = shape;
      h.dut[d].masters[c].infinite = true;
    }
  if (!first_deliveries(h)) return;
  h.run_cycles(2000);
  Snapshot before[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};

  struct Step {
    const char* name;
    uint32_t lane_cfg;
    int from, lane;  // the lane cut one way
  };
  const Step steps[] = {{"up", CFG_TWO, 0, 1}, {"down", CFG_ONE_OF_TWO, 1, 0}};
  const double cut_ns = 20000.0;
  for (const Step& s : steps) {
    Probe probe(h);
    for (int d = 0; d < NUM_DUTS; d++) write_reg(h, d, LANE_CFG, s.lane_cfg);
    if (!h.run_until([&] { return probe.dir[0].lane_set_controls + probe.dir[1].lane_set_controls > 0; }, 60000,
                     "the first lane-set control of the change"))
      return;
    ps_t seen = std::max(probe.dir[0].first_lane_set, probe.dir[1].first_lane_set);
    ps_t cut_start = h.now;
    h.cut_lane(s.from, s.lane, cut_start / 1000.0, cut_ns, false);
    printf("CHANGE %s: LREQ %" PRIu64 "/%" PRIu64 " LACK %" PRIu64 "/%" PRIu64
           " (A/B), lane %d of %s cut %.3f us after the first of them\n",
           s.name, probe.dir[0].lreq, probe.dir[1].lreq, probe.dir[0].lack, probe.dir[1].lack, s.lane,
           dir_name(s.from), (cut_start - seen) / 1e6);
    h.run_until([&] { return h.now >= cut_start + (ps_t)(cut_ns * 500.0); }, 10000, "the middle of the cut");
    uint32_t status[NUM_DUTS] = {read_reg(h, 0, STATUS), read_reg(h, 1, STATUS)};
    printf("CHANGE %s halfway through the cut: masks A tx %x rx %x, B tx %x rx %x\n", s.name, tx_mask(status[0]),
           rx_mask(status[0]), tx_mask(status[1]), rx_mask(status[1]));
    for (int d = 0; d < NUM_DUTS; d++)
      if (((tx_mask(status[d]) | rx_mask(status[d])) >> s.lane) & 1)
        h.error("%s still uses lane %d halfway through its cut (STATUS %08x)", end_name(d), s.lane, status[d]);
    h.run_until([&] { return h.now >= cut_start + (ps_t)(cut_ns * 1000.0); }, 10000, "the end of the cut");
    bool up = s.lane_cfg == CFG_TWO;
    char what[64];
    snprintf(what, sizeof what, "the lane set LANE_CFG asks for after the %s change", s.name);
    if (!h.run_until([&] { return up ? masks_are(h, 0x3) : one_lane_set(h); }, 120000, what)) {
      report_lanes(h, s.name);
      break;
    }
    report_lanes(h, s.name);
    h.run_cycles(3000);
    char label[48];
    snprintf(label, sizeof label, "lane %d cut in the change %s", s.lane, s.name);
    check_recovery(h, probe, cut_start, label, false);
  }
  h.stop_sources();
  h.drain(400000);
  Snapshot after[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  for (int d = 0; d < NUM_DUTS; d++) {
    print_counters("around the changes", d, before[d], after[d]);
    if (after[d].counter[LINK_RESETS] != before[d].counter[LINK_RESETS]) h.error("%s did a link reset", end_name(d));
  }
}

// LANE DOMAIN RESETS
// Saturated both ways, and a lane clock domain of one end is reset alone: the TX domain on two
// lanes, or on four lanes the RX domain of each lane in turn. In the first core cycle after each
// reset ends, every source of that end offers a beat and its APB reads LANE_CFG, which must complete after its
// one wait state with the value written, because the core domain is not in reset. A TX reset must
// hold phy_tx_data and phy_tx_k at zero (the harness checks every lane clock), and after it each
// lane sends only zeros or FILL before INIT1, never a word left from before the reset. An RX
// domain has no handshake port, so there the rule is that nothing received during the reset
// reaches the core, which exact delivery and the line checkers show. Recovery is timed from the
// cycle the reset port falls.
void lane_domain_reset(Harness& h, bool tx, int target) {
  const uint32_t lane_cfg = tx ? CFG_TWO : CFG_FOUR;
  const int full = tx ? 0x3 : 0xF;
  if (!set_lanes(h, lane_cfg, full)) return;
  saturate(h, 64, 2048);
  if (!first_deliveries(h)) return;
  h.run_cycles(3000);
  Snapshot before[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  Dut& u = h.dut[target];
  const char* name = end_name(target);
  std::vector<int> lanes = tx ? std::vector<int>{-1} : std::vector<int>{3, 2, 1, 0};

  for (int lane : lanes) {
    char what[48];
    if (tx) snprintf(what, sizeof what, "lane TX reset");
    else snprintf(what, sizeof what, "lane %d RX reset", lane);
    Probe probe(h);
    if (tx) h.reset_lane_tx(target, 20);
    else h.reset_lane_rx(target, lane, 20);
    auto in_reset = [&] { return tx ? !u.tx_rst_n : !u.rx_rst_n[lane]; };
    if (!h.run_until(in_reset, 100, "the lane reset")) return;
    ps_t reset_start = h.now;
    if (!h.run_until([&] { return !in_reset(); }, 2000, "the end of the lane reset")) return;

    // first core cycle after the reset
    uint64_t released = u.cycles;
    h.run_until([&] { return u.cycles > released; }, 10, "the next core cycle");
    uint64_t accepted_before = 0;
    for (int c = 0; c < NUM_CH; c++) {
      if (!u.masters[c].valid) u.masters[c].next_beat();
      accepted_before += u.masters[c].accepted_beats;
    }
    auto read = u.apb.submit(LANE_CFG, false);

    // words on the reset end's lanes after a TX reset, up to INIT1
    uint64_t bad_words = 0, early_words[NUM_LANES] = {};
    bool init_seen[NUM_LANES] = {};
    if (tx)
      for (int i = 0; i < 2; i++) {
        h.wire[target][i].tamper = [&, i](uint32_t& word, uint8_t& k) {
          if (init_seen[i]) return false;
          bool zero = word == 0 && k == 0;
          bool lane_word = k == 0x1 && (word & 0xFF) == code::KS_LANE;
          uint8_t type = (word >> 8) & 0xFF;
          if (lane_word && type == code::LW_INIT1) init_seen[i] = true;
          else if (!zero && !(lane_word && type == code::LW_FILL)) {
            if (++bad_words <= 5) h.error("%s lane %d sent %08x k%x after its TX reset and before INIT1", name, i, word, k);
          } else {
            early_words[i]++;
          }
          return false;
        };
      }
    Gaps gaps = run_watching_gaps(h, 20000);
    if (!read->done || read->wait_states != 1 || read->slverr || read->rdata != lane_cfg)
      h.error("%s APB read of LANE_CFG in the first core cycle after the %s: done %d, %d wait states, PSLVERR %d, "
              "data %08x, expected %08x after one wait state",
              name, what, read->done, read->wait_states, read->slverr, read->rdata, lane_cfg);
    uint64_t accepted = 0;
    for (int c = 0; c < NUM_CH; c++) accepted += u.masters[c].accepted_beats;
    printf("RESET %s of %s: %" PRIu64 " beats taken in the 20,000 cycles after it\n", what, name,
           accepted - accepted_before);
    print_gaps(what, gaps);
    if (tx) {
      for (int i = 0; i < 2; i++) {
        printf("RESET TX lane %d: %" PRIu64 " zero or FILL words before INIT1\n", i, early_words[i]);
        if (!init_seen[i]) h.error("%s lane %d sent no INIT1 within 20,000 cycles after its TX reset", name, i);
        h.wire[target][i].tamper = nullptr;
      }
    }
    char set_what[64];
    snprintf(set_what, sizeof set_what, "lane set %x again after the reset", full);
    if (!h.run_until([&] { return masks_are(h, full); }, 60000, set_what)) {
      report_lanes(h, what);
      return;
    }
    h.run_cycles(3000);
    check_recovery(h, probe, reset_start, what, true, "the reset");
  }
  h.stop_sources();
  h.drain(400000);
  Snapshot after[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  for (int d = 0; d < NUM_DUTS; d++) {
    print_counters("around the resets", d, before[d], after[d]);
    if (after[d].counter[LINK_RESETS] != before[d].counter[LINK_RESETS]) h.error("%s did a link reset", end_name(d));
  }
  for (int lane : lanes)
    if (!tx && after[target].lane_down[lane] == before[target].lane_down[lane])
      h.error("%s LANE_DOWN[%d] did not count the RX reset of lane %d", name, lane, lane);
  if (tx && after[1].lane_down[0] == before[1].lane_down[0] && after[0].lane_down[0] == before[0].lane_down[0])
    h.error("no end counted lane 0 down after %s's lane TX reset", name);
}

// LANE LOST INSIDE A FRAME
// Two lanes saturated both ways. Lane 1 is cut both ways for 20 us from the moment B has
// received the start of a data frame from A and not its end, so the frame breaks at the
// receiver. The link fails over to lane 0, lane 1 comes back after the cut, delivery is exact
// with no link reset, and the first replayed frame is delivered within the recovery bound.
bool cut_inside_frame(Harness& h, Probe& probe, int lane, double length_ns, ps_t* cut_start) {
  const Direction& a = probe.dir[0];
  const ps_t into = 20000;  // 20 ns, a few words into the frame at either lane count
  if (!h.run_until([&] { return a.frame_open && h.now >= a.open_time + into; }, 20000,
                   "a data frame open at A for 20 ns"))
    return false;
  *cut_start = a.open_time + (ps_t)(h.cfg.delay_ns * 1000.0) + into;
  for (int from = 0; from < NUM_DUTS; from++) h.cut_lane(from, lane, *cut_start / 1000.0, length_ns, false);
  printf("CUT lane %d both ways at %.3f us, %.0f ns after the SDF sent at %.3f us reached B\n", lane, *cut_start / 1e6,
         into / 1000.0, a.open_time / 1e6);
  return h.run_until([&] { return h.now >= *cut_start; }, 1000, "the start of the cut");
}

void run_lane_lost_mid_frame(Harness& h) {
  if (!set_lanes(h, CFG_TWO, 0x3)) return;
  saturate(h, 64, 2048);
  if (!first_deliveries(h)) return;
  h.run_cycles(3000);
  Probe probe(h);
  Snapshot before[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  const double cut_ns = 20000.0;
  ps_t cut_start = 0;
  if (!cut_inside_frame(h, probe, 1, cut_ns, &cut_start)) return;
  uint64_t cut_cycle = h.dut[0].cycles;
  if (!h.run_until([&] { return masks_are(h, 0x1); }, 10000, "failover to lane 0 at both ends"))
    report_lanes(h, "during the cut");
  else
    printf("FAILOVER to lane set 1 at both ends %" PRIu64 " core cycles after the cut began\n", h.dut[0].cycles - cut_cycle);
  h.run_until([&] { return h.now >= cut_start + (ps_t)(cut_ns * 1000.0); }, 10000, "the end of the cut");
  if (!h.run_until([&] { return masks_are(h, 0x3); }, 60000, "lane set 3 again after the cut"))
    report_lanes(h, "after the cut");
  h.stop_sources();
  h.drain(400000);
  Snapshot after[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  for (int d = 0; d < NUM_DUTS; d++) {
    print_counters("around the cut", d, before[d], after[d]);
    if (after[d].counter[LINK_RESETS] != before[d].counter[LINK_RESETS]) h.error("%s did a link reset", end_name(d));
  }
  check_recovery(h, probe, cut_start, "lane 1 cut inside a frame", true);
}

// LAST LANE LOST WHILE THE OTHERS SLEEP
// Lanes 0 to 3 enabled from one to four and about 0.8 Gb/s each way, so lane 0 carries the link
// and the others sleep. Once lanes 1 to 3 are in STANDBY at both ends, lane 0 is cut both ways for
// 100 us, starting inside a data frame at B. The link must not fail: both ends wake the lowest
// standby lane (lane 1), switch to it and replay, with no link reset and exact delivery. The
// recovery bound is timed from the wake, the first time both ends show lane 1 ACTIVE in
// LANE_STATE, and the time from the cut is reported as well.
void run_last_lane_lost_others_standby(Harness& h) {
  for (int d = 0; d < NUM_DUTS; d++) write_reg(h, d, LANE_CFG, 0x0000401F);
  PacketShape shape;
  shape.min_bytes = 64;
  shape.max_bytes = 1024;
  shape.gap_prob = 0.0;
  shape.start_prob = 0.00024;
  for (int d = 0; d < NUM_DUTS; d++)
    for (int c = 0; c < NUM_CH; c++) {
      h.dut[d].masters[c].shape = shape;
      h.dut[d].masters[c].infinite = true;
    }
  auto sleeping = [&] {
    for (int d = 0; d < NUM_DUTS; d++) {
      uint32_t states = read_reg(h, d, LANE_STATE);
      for (int i = 1; i < NUM_LANES; i++)
        if (((states >> (4 * i)) & 0x7) != 6) return false;
    }
    return masks_are(h, 0x1);
  };
  if (!h.run_until(sleeping, 150000, "lane set 1 with lanes 1 to 3 in STANDBY at both ends")) {
    report_lanes(h, "before the cut");
    return;
  }
  if (!first_deliveries(h)) return;
  Probe probe(h);
  Snapshot before[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  uint64_t fresh[NUM_DUTS] = {h.line[0].fresh_starts, h.line[1].fresh_starts};
  const double cut_ns = 100000.0;
  ps_t cut_start = 0;
  if (!cut_inside_frame(h, probe, 0, cut_ns, &cut_start)) return;

  ps_t awake[NUM_DUTS] = {-1, -1};
  bool woke = h.run_until([&] {
    for (int d = 0; d < NUM_DUTS; d++)
      if (awake[d] < 0 && ((read_reg(h, d, LANE_STATE) >> 4) & 0x7) == 5) awake[d] = h.now;
    return awake[0] >= 0 && awake[1] >= 0;
  }, 12000, "lane 1 ACTIVE at both ends after the loss of lane 0");
  if (!woke) {
    report_lanes(h, "after the loss of lane 0");
    return;
  }
  ps_t wake = std::max(awake[0], awake[1]);
  printf("WAKE lane 1 ACTIVE at A %.0f and at B %.0f core cycles after the cut began\n",
         (awake[0] - cut_start) / h.dut[0].clk.period_ps, (awake[1] - cut_start) / h.dut[1].clk.period_ps);
  if (!h.run_until([&] { return masks_are(h, 0x2); }, 20000, "lane set 2 at both ends"))
    report_lanes(h, "after the wake");
  h.run_cycles(5000);
  for (int from = 0; from < NUM_DUTS; from++) {
    Recovery r = recovery(h, probe, from, cut_start);
    if (r.measured)
      printf("RECOVERY last lane lost %s: first replayed frame delivered %.0f core cycles after the cut (reported only)\n",
             dir_name(from), r.cycles);
  }
  check_recovery(h, probe, wake, "last lane lost, lane 1 woken", true, "the wake");
  h.run_until([&] { return h.now >= cut_start + (ps_t)(cut_ns * 1000.0); }, 20000, "the end of the cut");
  h.stop_sources();
  h.drain(400000);
  Snapshot after[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  for (int d = 0; d < NUM_DUTS; d++) {
    print_counters("around the loss", d, before[d], after[d]);
    if (after[d].counter[LINK_RESETS] != before[d].counter[LINK_RESETS] || h.line[d].fresh_starts != fresh[d])
      h.error("%s did a link reset after losing the last active lane", end_name(d));
  }
}

// LANE_EN UNDER TRAFFIC
// Every channel saturated both ways on a full set of two or four lanes, with LANES_MIN and
// LANES_MAX at the full count. For each lane in turn its LANE_EN bit is cleared at one end,
// A and B by turns, and later set again. The clearing end switches its transmitter to the
// largest set of its enabled lanes (1, 2 or 4) and tells the far end with LFAIL, and the far end
// follows. Every lane keeps its words through both switches, so nothing is replayed or broken:
// RETRY_TX, RETRY_RX, NACK_TX, CRC_ERR, FRAMING_ERR, SEQ_GAP, BOND_BREAK and LINK_RESETS stay put
// at both ends. Both masks of STATUS at both ends reach a set without the lane. While the bit
// is clear, over 10,000 cycles, no mask holds the lane and no core word goes out on it either
// way, and the lane ends that window in OFF at the clearing end. LANE_DOWN of the lane moves by
// one at the clearing end. At the far end it moves by one, and the lane waits in ALIGN, when the
// far lane had not started sending STANDBY before the clearing end's signal stopped reaching it.
// When it had, the lane goes to standby with no count and stays there, or waits in WAKE after a
// wake of its own end, because no far signal clocks its receive side. Once the bit is set again the lane is ACTIVE at both ends and the full
// set comes back. No other lane leaves ACTIVE.
int lanes_allowed(int enabled) {
  int n = __builtin_popcount(enabled);
  return n >= 4 ? 4 : n >= 2 ? 2 : n;
}

// The far lane sees the loss a few cycles after the signal arrives, and its first STANDBY word
// reaches the PHY a few cycles after the lane commits, so a STANDBY sent within this many core
// cycles after the loss arrived may have been committed either side of it.
constexpr double LOSS_RACE_CYCLES = 16.0;

void lane_enable_test(Harness& h, bool four) {
  const int full = four ? 0xF : 0x3, count = four ? 4 : 2;
  auto cfg_for = [&](int enabled) { return (uint32_t)enabled | (uint32_t)count << 4 | (uint32_t)count << 12; };
  if (!set_lanes(h, cfg_for(full), full)) return;
  saturate(h, 64, 2048);
  if (!first_deliveries(h)) return;
  h.run_cycles(3000);
  static const int quiet[] = {RETRY_TX, RETRY_RX, NACK_TX, CRC_ERR, FRAMING_ERR, SEQ_GAP, BOND_BREAK, LINK_RESETS};

  int turn = 0;
  for (int lane = NUM_LANES - 1; lane >= 0; lane--) {
    if (!((full >> lane) & 1)) continue;
    const int end = turn++ % 2, far = 1 - end;
    const int enabled = full & ~(1 << lane), want = lanes_allowed(enabled);
    char label[64];
    snprintf(label, sizeof label, "LANE_EN bit %d cleared at %s on %d lanes", lane, end_name(end), count);
    Probe probe(h);
    Snapshot before[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
    uint64_t retries[NUM_DUTS] = {h.line[0].retries, h.line[1].retries};

    // lane words on the line: core words while watching, the far end's first STANDBY and the
    // clearing end's last word before its signal goes
    bool watching = false;
    uint64_t used[NUM_DUTS] = {};
    ps_t far_standby = -1, last_word = -1;
    for (int d = 0; d < NUM_DUTS; d++)
      h.wire[d][lane].tamper = [&, d](uint32_t& word, uint8_t& k) {
        bool lane_word = k == 0x1 && (word & 0xFF) == code::KS_LANE;
        if (watching && !lane_word) used[d]++;
        if (d == far && far_standby < 0 && lane_word && ((word >> 8) & 0xFF) == code::LW_STANDBY) far_standby = h.now;
        if (d == end) last_word = h.now;
        return false;
      };

    // far lane state and power-down over the whole time the bit is clear
    uint32_t far_state = 0xFF;
    bool far_woken = false, far_down = false;
    auto track_power = [&] {
      if (h.phy[far].powerdown[lane]) far_down = true;
      else if (far_down && !far_woken) {
        far_woken = true;
        printf("%s: lane %d woken at %s in %s cycle %" PRIu64 "\n", label, lane, end_name(far), end_name(far),
               h.dut[far].cycles);
      }
    };
    auto track_far = [&](uint32_t state) {
      if (state != far_state)
        printf("%s: lane %d state %u at %s in %s cycle %" PRIu64 "\n", label, lane, state, end_name(far),
               end_name(far), h.dut[far].cycles);
      far_state = state;
    };
    auto run_tracking = [&](uint64_t cycles) {
      uint64_t until = h.dut[0].cycles + cycles;
      h.run_until([&] {
        track_power();
        return h.dut[0].cycles >= until;
      }, cycles + 10, "the end of a poll interval");
    };

    write_reg(h, end, LANE_CFG, cfg_for(enabled));
    uint64_t start = h.dut[0].cycles;
    int mask = -1;
    bool moved = h.run_until([&] {
      track_power();
      mask = common_mask(h);
      return mask > 0 && __builtin_popcount(mask) == want && !(mask & ~enabled);
    }, 60000, "the largest set of the enabled lanes in both masks at both ends");
    if (!moved) {
      report_lanes(h, label);
    } else {
      printf("%s: lane set %x at both ends %" PRIu64 " core cycles after the write; LREQ %" PRIu64 "/%" PRIu64
             " LACK %" PRIu64 "/%" PRIu64 " LFAIL %" PRIu64 "/%" PRIu64 " (A/B)\n",
             label, mask, h.dut[0].cycles - start, probe.dir[0].lreq, probe.dir[1].lreq, probe.dir[0].lack,
             probe.dir[1].lack, probe.dir[0].lfail, probe.dir[1].lfail);

      // the lane stays out while its bit is clear
      run_tracking(100);
      watching = true;
      int seen = 0;
      for (int n = 0; n < 50 && !h.failed(); n++) {
        run_tracking(200);
        for (int d = 0; d < NUM_DUTS; d++) {
          uint32_t status = read_reg(h, d, STATUS);
          if ((((tx_mask(status) | rx_mask(status)) >> lane) & 1) && seen++ < 3)
            h.error("%s: %s STATUS %08x uses the lane again", label, end_name(d), status);
        }
        track_far(YSL_LANE_STATE(read_reg(h, far, LANE_STATE), lane));
      }
      watching = false;
      uint32_t state = YSL_LANE_STATE(read_reg(h, end, LANE_STATE), lane);
      track_far(YSL_LANE_STATE(read_reg(h, far, LANE_STATE), lane));
      printf("%s: lane %d in state %u at %s and %u at %s after 10,000 cycles\n", label, lane, state, end_name(end),
             far_state, end_name(far));
      if (state != YSL_LS_OFF) h.error("%s: %s lane %d is in state %u, not OFF", label, end_name(end), lane, state);
      for (int d = 0; d < NUM_DUTS; d++)
        if (used[d]) h.error("%s: %s sent %" PRIu64 " core words on the lane", label, end_name(d), used[d]);
    }
    for (int d = 0; d < NUM_DUTS; d++) h.wire[d][lane].tamper = nullptr;

    // did the far lane commit to standby before the loss reached it
    enum { FAR_LOST, FAR_COMMITTED, FAR_EITHER } far_case = FAR_LOST;
    const double core_ps = h.dut[far].clk.period_ps;
    double standby_lead = 0.0;
    if (moved && last_word < 0) h.error("%s: %s sent no word on lane %d after the write", label, end_name(end), lane);
    if (moved && last_word >= 0) {
      ps_t loss = last_word + (ps_t)((h.cfg.delay_ns + h.cfg.skew_ns[end][lane]) * 1000.0);
      if (far_standby >= 0) {
        standby_lead = (double)(loss - far_standby) / core_ps;
        far_case = standby_lead > 0.0 ? FAR_COMMITTED : standby_lead > -LOSS_RACE_CYCLES ? FAR_EITHER : FAR_LOST;
      }
      if (far_standby >= 0)
        printf("%s: %s sent STANDBY on lane %d %.0f core cycles before the signal of %s stopped reaching it\n", label,
               end_name(far), lane, standby_lead, end_name(end));
      else
        printf("%s: %s sent no STANDBY on lane %d before the signal of %s stopped reaching it\n", label,
               end_name(far), lane, end_name(end));
      if (far_case == FAR_LOST && far_state != YSL_LS_ALIGN)
        h.error("%s: %s lane %d lost its signal before it sent STANDBY and is in state %u after 10,000 cycles, "
                "expected ALIGN", label, end_name(far), lane, far_state);
      if (far_case == FAR_COMMITTED && !far_down)
        h.error("%s: %s lane %d sent STANDBY %.0f cycles before its signal went and never powered down", label,
                end_name(far), lane, standby_lead);
      if (far_case == FAR_COMMITTED && far_state != (far_woken ? YSL_LS_WAKE : YSL_LS_STANDBY))
        h.error("%s: %s lane %d sent STANDBY %.0f cycles before its signal went and is in state %u after 10,000 "
                "cycles, expected %s", label, end_name(far), lane, standby_lead, far_state,
                far_woken ? "WAKE after its wake" : "STANDBY");
    }

    // the bit set again, and the clearing end's INIT1 words bring the far lane back
    write_reg(h, end, LANE_CFG, cfg_for(full));
    start = h.dut[0].cycles;
    char what[64];
    snprintf(what, sizeof what, "lane set %x again after LANE_EN bit %d was set", full, lane);
    if (!h.run_until([&] { return masks_are(h, full); }, 60000, what)) {
      report_lanes(h, what);
      return;
    }
    printf("LANE_EN bit %d set again at %s: lane set %x at both ends %" PRIu64 " core cycles after the write\n", lane,
           end_name(end), full, h.dut[0].cycles - start);
    for (int d = 0; d < NUM_DUTS; d++) {
      uint32_t state = YSL_LANE_STATE(read_reg(h, d, LANE_STATE), lane);
      if (state != YSL_LS_ACTIVE)
        h.error("%s and set again: %s lane %d is in state %u with lane set %x, expected ACTIVE", label, end_name(d),
                lane, state, full);
    }
    h.run_cycles(2000);
    Snapshot after[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
    for (int d = 0; d < NUM_DUTS; d++) {
      print_counters(label, d, before[d], after[d]);
      for (int n : quiet)
        if (after[d].counter[n] != before[d].counter[n])
          h.error("%s and set again: %s %s moved by %u", label, end_name(d), COUNTER_NAMES[n],
                  after[d].counter[n] - before[d].counter[n]);
      if (h.line[d].retries != retries[d])
        h.error("%s and set again: %s sent %" PRIu64 " RETRY", label, end_name(d), h.line[d].retries - retries[d]);
      for (int i = 0; i < NUM_LANES; i++) {
        uint32_t downs = after[d].lane_down[i] - before[d].lane_down[i];
        uint32_t want_downs = i != lane ? 0 : d == end || far_case == FAR_LOST ? 1 : 0;
        bool either = i == lane && d == far && far_case == FAR_EITHER;
        if (either ? downs > 1 : downs != want_downs)
          h.error("%s and set again: %s LANE_DOWN[%d] moved by %u, expected %s%s", label, end_name(d), i, downs,
                  either ? "0 or 1" : want_downs ? "1" : "0",
                  i != lane || d == end ? ""
                  : far_case == FAR_COMMITTED ? " (the lane sent STANDBY before its signal went)"
                  : far_case == FAR_LOST ? " (the lane lost its signal before it sent STANDBY)"
                                         : " (STANDBY and the loss of signal crossed)");
      }
    }
  }
  h.stop_sources();
  h.drain(400000);
}

// CODE ERROR BURSTS
// One lane at 5 Gb/s, saturated both ways. B's PHY flags one random byte of lane 0 in each of a
// run of consecutive recovered-clock cycles, so each cycle of the run is one code error at B.
// LANE_CODE_ERR[0] at B is cleared before each run and must then equal its length, and the lane
// must leave ACTIVE exactly when a run takes the count past ERR_THRESHOLD. Runs start 70,000 core
// cycles apart, so no two fall in one 65,536-cycle window. A lane taken out is lost at both ends
// (B sends INIT1) and comes back without a link reset, and retry recovers every damaged frame.
struct ErrorRun {
  int cycles;
  bool leaves;  // the run takes the count past ERR_THRESHOLD
};

void cfg_code_error_burst(Config& c) {
  c.line_gbps = 5.0;
  c.max_cycles = 400000;
}

bool lane0_up(Harness& h) {
  for (int d = 0; d < NUM_DUTS; d++)
    if (YSL_LANE_STATE(read_reg(h, d, YSL_REG_LANE_STATE), 0) != YSL_LS_ACTIVE) return false;
  return masks_are(h, 0x1);
}

void code_error_burst_test(Harness& h, uint32_t threshold, const std::vector<ErrorRun>& runs) {
  for (int d = 0; d < NUM_DUTS; d++) write_reg(h, d, YSL_REG_ERR_THRESHOLD, threshold);
  saturate(h, 64, 2048);
  if (!first_deliveries(h)) return;
  h.run_cycles(3000);
  Snapshot start[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  uint64_t fresh[NUM_DUTS] = {h.line[0].fresh_starts, h.line[1].fresh_starts};
  LaneWire& wire = h.wire[0][0];

  for (const ErrorRun& run : runs) {
    if (!h.run_until([&] { return lane0_up(h); }, 60000, "lane 0 ACTIVE at both ends in lane set 1")) {
      report_lanes(h, "before an error run");
      return;
    }
    write_reg(h, 1, YSL_REG_IRQ_STATUS, YSL_IRQ_LANE_DOWN);
    write_reg(h, 1, YSL_REG_LANE_CODE_ERR(0), 0);
    uint32_t cleared = read_reg(h, 1, YSL_REG_LANE_CODE_ERR(0));
    Snapshot before[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
    uint64_t underruns = wire.underruns, burst_start = wire.burst_cycles, run_cycle = h.dut[1].cycles;

    wire.error_burst = run.cycles;
    if (!h.run_until([&] { return wire.error_burst == 0; }, 2000, "the end of the error run")) return;
    uint64_t run_end = h.dut[1].cycles;
    h.run_cycles(400);
    uint32_t counted = read_reg(h, 1, YSL_REG_LANE_CODE_ERR(0));
    uint32_t state = YSL_LANE_STATE(read_reg(h, 1, YSL_REG_LANE_STATE), 0);
    uint32_t irq = read_reg(h, 1, YSL_REG_IRQ_STATUS);
    Snapshot after[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
    uint32_t downs[NUM_DUTS] = {after[0].lane_down[0] - before[0].lane_down[0],
                                after[1].lane_down[0] - before[1].lane_down[0]};
    printf("ERROR RUN of %d recovered-clock cycles at B lane 0 (B cycles %" PRIu64 " to %" PRIu64
           "), ERR_THRESHOLD %u: LANE_CODE_ERR[0] %u (after clearing %u), LANE_STATE[0] %u, LANE_DOWN[0] +%u at A "
           "+%u at B, IRQ_STATUS %02x at B, PHY underruns %" PRIu64 "\n",
           run.cycles, run_cycle, run_end, threshold, counted, cleared, state, downs[0], downs[1], irq,
           wire.underruns - underruns);
    if (wire.underruns != underruns || wire.burst_cycles - burst_start != (uint64_t)run.cycles)
      h.error("the error run was not %d consecutive recovered-clock cycles (%" PRIu64 " PHY underruns)", run.cycles,
              wire.underruns - underruns);
    if (cleared != 0) h.error("B LANE_CODE_ERR[0] reads %u after it was cleared", cleared);
    if (counted != (uint32_t)run.cycles)
      h.error("B LANE_CODE_ERR[0] is %u after %d consecutive recovered-clock cycles with a flagged byte", counted,
              run.cycles);
    if (run.leaves) {
      for (int d = 0; d < NUM_DUTS; d++)
        if (downs[d] != 1)
          h.error("%s LANE_DOWN[0] moved by %u after %d code errors with ERR_THRESHOLD %u, expected 1", end_name(d),
                  downs[d], run.cycles, threshold);
      if (!(irq & YSL_IRQ_LANE_DOWN))
        h.error("B IRQ_STATUS.LANE_DOWN is clear after %d code errors with ERR_THRESHOLD %u", run.cycles, threshold);
    } else {
      for (int d = 0; d < NUM_DUTS; d++)
        if (downs[d] != 0)
          h.error("%s LANE_DOWN[0] moved by %u after %d code errors with ERR_THRESHOLD %u", end_name(d), downs[d],
                  run.cycles, threshold);
      if (state != YSL_LS_ACTIVE)
        h.error("B lane 0 is in state %u after %d code errors with ERR_THRESHOLD %u", state, run.cycles, threshold);
      if (irq & YSL_IRQ_LANE_DOWN) h.error("B IRQ_STATUS.LANE_DOWN is set after %d code errors", run.cycles);
    }
    if (&run != &runs.back())
      h.run_until([&] { return h.dut[1].cycles >= run_cycle + 70000; }, 80000, "the next 65,536-cycle window");
  }
  if (!h.run_until([&] { return lane0_up(h); }, 60000, "lane 0 ACTIVE at both ends after the last run"))
    report_lanes(h, "after the last error run");
  h.run_cycles(3000);
  h.stop_sources();
  h.drain(400000);
  Snapshot end[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  for (int d = 0; d < NUM_DUTS; d++) {
    print_counters("around the error runs", d, start[d], end[d]);
    if (end[d].counter[LINK_RESETS] != start[d].counter[LINK_RESETS] || h.line[d].fresh_starts != fresh[d])
      h.error("%s did a link reset", end_name(d));
  }
}

// STANDBY ANSWERED AND WITHDRAWN
// Both ends are given LANE_CFG 0x1013 (lanes 0 and 1, one lane) after rst_n, the link comes up on
// lane 0, and both ends send STANDBY on lane 1, which neither set uses. As soon as both ends have
// sent STANDBY on it, A is given LANE_CFG 0x2023 (two lanes), so its policy asks for lane 1 while
// A is still sending STANDBY. The round trip is 110 to 190 ns by seed. B powers lane 1 down once
// it has both sent and received STANDBY. A has received STANDBY by then, so its lane 1 must go to
// STANDBY without counting a loss (LANE_DOWN[1] and IRQ_STATUS.LANE_DOWN stay clear at both
// ends), and be woken for the two-lane set. No marker from either end may name lane 1 while the
// other end has the lane powered down. Light traffic then checks delivery on the two lanes.
void cfg_standby_withdrawn(Config& c) {
  c.delay_ns = 55.0 + (double)(c.seed % 41);
  c.max_cycles = 400000;
}

void run_standby_withdrawn(Harness& h) {
  // A lane that an end has not used, wanted or woken since the link came up is voted to standby
  // only after 512 cycles, so a LANES_MIN of 2 written at power-up asks for lane 1 long before
  // either end sends STANDBY. The two-lane write therefore follows the STANDBY words on the line.
  const uint32_t one_lane = YSL_LANE_CFG_EN(3) | YSL_LANE_CFG_MIN(1) | YSL_LANE_CFG_MAX(1);
  const uint32_t two_lanes = YSL_LANE_CFG_EN(3) | YSL_LANE_CFG_MIN(2) | YSL_LANE_CFG_MAX(2);
  for (int d = 0; d < NUM_DUTS; d++) write_reg(h, d, YSL_REG_LANE_CFG, one_lane);
  printf("SETUP one-way delay %.0f ns; LANE_CFG %04x written at both ends after rst_n\n", h.cfg.delay_ns, one_lane);
  std::shared_ptr<ApbOp> wider;
  uint64_t wider_cycle = 0;

  // lane 1 on the line, and the markers of both ends
  struct Unhook {
    Harness& h;
    ~Unhook() {
      for (int d = 0; d < NUM_DUTS; d++)
        for (int i = 0; i < 2; i++) h.wire[d][i].tamper = nullptr;
    }
  };
  uint64_t standby[NUM_DUTS] = {};
  uint64_t first_standby[NUM_DUTS] = {}, last_standby[NUM_DUTS] = {};
  uint64_t bad_markers = 0;
  for (int d = 0; d < NUM_DUTS; d++)
    for (int i = 0; i < 2; i++)
      h.wire[d][i].tamper = [&, d, i](uint32_t& word, uint8_t& k) {
        uint8_t b0 = word & 0xFF, b1 = (word >> 8) & 0xFF;
        if (k != 0x1) return false;
        if (i == 1 && b0 == code::KS_LANE && b1 == code::LW_STANDBY) {
          if (!standby[d]) first_standby[d] = h.dut[d].cycles;
          last_standby[d] = h.dut[d].cycles;
          standby[d]++;
        }
        if (b0 == code::KS_MARK && ((b1 >> 1) & 1) && h.phy[1 - d].powerdown[1] && bad_markers++ < 3)
          h.error("%s sent marker %08x naming lane 1 on lane %d while %s has lane 1 powered down", end_name(d), word, i,
                  end_name(1 - d));
        return false;
      };
  Unhook unhook{h};

  // A lane powered down is seen as its signal at the sending PHY, which stays off for the PHY
  // ready time after power-up, longer than the register polls below.
  bool quiet[NUM_DUTS] = {};
  uint64_t quiet_count[NUM_DUTS] = {};
  uint32_t state[NUM_DUTS] = {YSL_LS_OFF, YSL_LS_OFF};
  uint64_t next_poll = 0;
  bool seen_standby = false, seen_align_after_standby = false;
  auto watch = [&] {
    for (int d = 0; d < NUM_DUTS; d++) {
      bool off = standby[1 - d] && !h.wire[d][1].signal_at_source;
      if (off != quiet[d])
        printf("LANE 1 %s at %s in %s cycle %" PRIu64 "\n", off ? "powered down" : "powered up", end_name(d),
               end_name(d), h.dut[d].cycles);
      quiet_count[d] += off && !quiet[d];
      quiet[d] = off;
    }
    if (!wider && standby[0] && standby[1]) {
      wider = h.dut[0].apb.submit(YSL_REG_LANE_CFG, true, two_lanes);
      wider_cycle = h.dut[0].cycles;
    }
    if (h.dut[0].cycles < next_poll) return false;
    next_poll = h.dut[0].cycles + 16;
    for (int d = 0; d < NUM_DUTS; d++) {
      uint32_t now_state = YSL_LANE_STATE(read_reg(h, d, YSL_REG_LANE_STATE), 1);
      if (now_state != state[d])
        printf("LANE 1 state %u at %s in %s cycle %" PRIu64 "\n", now_state, end_name(d), end_name(d), h.dut[d].cycles);
      if (d == 0 && now_state == YSL_LS_STANDBY) seen_standby = true;
      if (d == 0 && now_state == YSL_LS_ALIGN && standby[0]) seen_align_after_standby = true;
      state[d] = now_state;
    }
    return masks_are(h, 0x3);
  };
  bool two = h.run_until(watch, 60000, "lane set 3 at both ends");
  for (int d = 0; d < NUM_DUTS; d++)
    printf("STANDBY %s lane 1: %" PRIu64 " words, %s cycles %" PRIu64 " to %" PRIu64 "\n", end_name(d), standby[d],
           end_name(d), first_standby[d], last_standby[d]);
  if (wider)
    printf("A LANE_CFG %04x written from A cycle %" PRIu64 ", once both ends had sent STANDBY on lane 1\n", two_lanes,
           wider_cycle);
  report_lanes(h, "after the crossing");
  if (two) printf("LANE SET 3 at both ends by A cycle %" PRIu64 "\n", h.dut[0].cycles);

  // the case itself
  if (!standby[1] || !quiet_count[1])
    h.error("B did not send STANDBY on lane 1 and power it down, so the case is not reached (%" PRIu64
            " words, %" PRIu64 " power-downs)", standby[1], quiet_count[1]);
  if (!wider || last_standby[0] < wider_cycle)
    h.error("A's two-lane LANE_CFG was not written while A sent STANDBY on lane 1, so the case is not reached (A "
            "STANDBY cycles %" PRIu64 " to %" PRIu64 ")", first_standby[0], last_standby[0]);
  for (int d = 0; d < NUM_DUTS; d++) {
    uint32_t downs = read_reg(h, d, YSL_REG_LANE_DOWN(1)), irq = read_reg(h, d, YSL_REG_IRQ_STATUS);
    printf("%s after the crossing: LANE_DOWN[1] %u, IRQ_STATUS %02x\n", end_name(d), downs, irq);
    if (downs) h.error("%s LANE_DOWN[1] is %u, lane 1 received STANDBY before its signal went", end_name(d), downs);
    if (irq & YSL_IRQ_LANE_DOWN) h.error("%s IRQ_STATUS.LANE_DOWN is set", end_name(d));
  }
  if (!quiet_count[0])
    h.error("A never powered lane 1 down after both ends sent STANDBY on it (LANE_STATE seen STANDBY %d, ALIGN after "
            "STANDBY %d)", seen_standby, seen_align_after_standby);
  if (!two) return;

  // delivery on the two lanes
  Snapshot before[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  light_traffic(h);
  h.run_cycles(30000);
  h.stop_sources();
  h.drain(400000);
  Snapshot after[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  for (int d = 0; d < NUM_DUTS; d++) {
    print_counters("with traffic on two lanes", d, before[d], after[d]);
    if (after[d].counter[LINK_RESETS] != before[d].counter[LINK_RESETS]) h.error("%s did a link reset", end_name(d));
  }
}

// FIRST LANE SET
// After rst_n and after every link reset the link must come up in both directions on enabled
// lanes that reach ACTIVE, whatever LANE_CFG held at rst_n and whichever enabled lane is dead.
// The link fails only when no lane reaches ACTIVE within WAKE_TIMEOUT, and a lane spends at most
// 4,096 cycles in INIT1 to INIT3, so the bound is their sum from the cause (the link reset, or
// the LANE_CFG write). By then the link is up at both ends, each end's transmit set is the other
// end's receive set, and every lane of both sets is enabled and ACTIVE. Packets then flow both
// ways and are delivered exactly, with no further link reset and no line fault counted.
constexpr uint64_t WAKE_TIMEOUT_CYCLES = 8192;  // reset value
constexpr uint64_t LANE_INIT_LIMIT = 4096;
constexpr uint64_t FIRST_SET_BOUND = WAKE_TIMEOUT_CYCLES + LANE_INIT_LIMIT;
constexpr uint64_t FIRST_SET_WATCH = 60000;  // how long a link that misses the bound is watched
constexpr uint32_t CFG_ONE_OF_FOUR = YSL_LANE_CFG_EN(0xF) | YSL_LANE_CFG_MIN(1) | YSL_LANE_CFG_MAX(1);
constexpr uint32_t CFG_ONE_OF_THREE = YSL_LANE_CFG_EN(0xE) | YSL_LANE_CFG_MIN(1) | YSL_LANE_CFG_MAX(1);
constexpr uint32_t CFG_UP_TO_TWO_OF_THREE = YSL_LANE_CFG_EN(0xE) | YSL_LANE_CFG_MIN(1) | YSL_LANE_CFG_MAX(2);

bool sets_usable(Harness& h, int enabled, uint32_t status[NUM_DUTS], uint32_t states[NUM_DUTS]) {
  for (int d = 0; d < NUM_DUTS; d++) {
    status[d] = read_reg(h, d, YSL_REG_STATUS);
    states[d] = read_reg(h, d, YSL_REG_LANE_STATE);
  }
  for (int d = 0; d < NUM_DUTS; d++) {
    int tx = (int)YSL_STATUS_TX_MASK(status[d]), rx = (int)YSL_STATUS_RX_MASK(status[d]);
    if (!(status[d] & YSL_STATUS_LINK_UP) || !tx || !rx || ((tx | rx) & ~enabled)) return false;
    if (tx != (int)YSL_STATUS_RX_MASK(status[1 - d])) return false;
    for (int i = 0; i < NUM_LANES; i++)
      if ((((tx | rx) >> i) & 1) && YSL_LANE_STATE(states[d], i) != YSL_LS_ACTIVE) return false;
  }
  return true;
}

uint32_t link_resets(Harness& h, int d) { return read_reg(h, d, YSL_REG_COUNTER(YSL_CNT_LINK_RESETS)); }

// While the link is up no mask may name a lane whose LANE_EN bit is clear, from the first poll
// on, because such a lane is not used again until its bit is set.
bool first_set_up(Harness& h, int enabled, uint64_t cause, const char* what) {
  uint32_t status[NUM_DUTS] = {}, states[NUM_DUTS] = {};
  bool up = false, both_up = false, disabled_used[NUM_DUTS] = {};
  auto poll = [&] {
    up = sets_usable(h, enabled, status, states);
    if (!both_up && (status[0] & status[1] & YSL_STATUS_LINK_UP)) {
      both_up = true;
      printf("LINK_UP at both ends %" PRIu64 " core cycles after %s: A STATUS %08x LANE_STATE %04x, B STATUS %08x "
             "LANE_STATE %04x\n",
             h.dut[0].cycles - cause, what, status[0], states[0], status[1], states[1]);
    }
    for (int d = 0; d < NUM_DUTS; d++) {
      int masks = (int)(YSL_STATUS_TX_MASK(status[d]) | YSL_STATUS_RX_MASK(status[d]));
      if (!(status[d] & YSL_STATUS_LINK_UP) || !(masks & ~enabled) || disabled_used[d]) continue;
      disabled_used[d] = true;
      h.error("%s: %s has the link up on lane masks TX %x RX %x with LANE_EN %x, %" PRIu64
              " core cycles later: STATUS %08x LANE_STATE %04x",
              what, end_name(d), YSL_STATUS_TX_MASK(status[d]), YSL_STATUS_RX_MASK(status[d]), enabled,
              h.dut[0].cycles - cause, status[d], states[d]);
    }
  };
  while (!up && h.dut[0].cycles < cause + FIRST_SET_BOUND) poll();
  if (up) {
    printf("FIRST SET after %s: link up on enabled ACTIVE lanes %" PRIu64 " core cycles later; A STATUS %08x "
           "LANE_STATE %04x, B STATUS %08x LANE_STATE %04x\n",
           what, h.dut[0].cycles - cause, status[0], states[0], status[1], states[1]);
    return true;
  }
  h.error("%s: the link is not up on enabled ACTIVE lanes at both ends within %" PRIu64
          " cycles: A STATUS %08x LANE_STATE %04x, B STATUS %08x LANE_STATE %04x",
          what, FIRST_SET_BOUND, status[0], states[0], status[1], states[1]);
  uint32_t resets[NUM_DUTS] = {link_resets(h, 0), link_resets(h, 1)};
  while (!up && h.dut[0].cycles < cause + FIRST_SET_WATCH) poll();
  printf("FIRST SET after %s: %s %" PRIu64 " core cycles later; A STATUS %08x LANE_STATE %04x, B STATUS %08x "
         "LANE_STATE %04x; LINK_RESETS since the bound +%u at A, +%u at B\n",
         what, up ? "link up on enabled ACTIVE lanes" : "still not up", h.dut[0].cycles - cause, status[0], states[0],
         status[1], states[1], link_resets(h, 0) - resets[0], link_resets(h, 1) - resets[1]);
  return false;
}

// Packets of 1 to 2,048 bytes and broadcasts both ways on the link that came up.
void traffic_on_first_set(Harness& h, const char* what) {
  Snapshot before[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  uint64_t fresh[NUM_DUTS] = {h.line[0].fresh_starts, h.line[1].fresh_starts};
  uint64_t packets[NUM_DUTS] = {};
  for (int d = 0; d < NUM_DUTS; d++)
    for (int c = 0; c <= NUM_CH; c++) packets[d] += h.tlm.delivered[d][c].packets;
  PacketShape shape;
  shape.min_bytes = 1;
  shape.max_bytes = 2048;
  shape.gap_prob = 0.1;
  for (int d = 0; d < NUM_DUTS; d++) h.start_traffic(d, shape, 24, 16);
  h.drain(300000);
  Snapshot after[NUM_DUTS] = {snapshot(h, 0), snapshot(h, 1)};
  for (int d = 0; d < NUM_DUTS; d++) {
    uint64_t now_delivered = 0;
    for (int c = 0; c <= NUM_CH; c++) now_delivered += h.tlm.delivered[d][c].packets;
    printf("TRAFFIC after %s %s: %" PRIu64 " packets and broadcasts delivered\n", what, dir_name(d),
           now_delivered - packets[d]);
    print_counters("traffic on the first set", d, before[d], after[d]);
    expect_clean(h, what, d, before[d], after[d]);
    if (h.line[d].fresh_starts != fresh[d]) h.error("%s: %s did a link reset under traffic", what, end_name(d));
  }
  report_lanes(h, "at the end");
}

// Lane 0 carries the link with lanes 1 to 3 in STANDBY at both ends, and is then cut both ways
// for good under light traffic. Both ends wake lane 1 and move the link there, and every packet
// is delivered.
bool lane0_cut_for_good(Harness& h) {
  for (int d = 0; d < NUM_DUTS; d++) write_reg(h, d, YSL_REG_LANE_CFG, CFG_ONE_OF_FOUR);
  auto sleeping = [&] {
    for (int d = 0; d < NUM_DUTS; d++) {
      uint32_t states = read_reg(h, d, YSL_REG_LANE_STATE);
      for (int i = 1; i < NUM_LANES; i++)
        if (YSL_LANE_STATE(states, i) != YSL_LS_STANDBY) return false;
    }
    return masks_are(h, 0x1);
  };
  if (!h.run_until(sleeping, 150000, "lane set 1 with lanes 1 to 3 in STANDBY at both ends")) {
    report_lanes(h, "before the cut");
    return false;
  }
  light_traffic(h);
  if (!first_deliveries(h)) return false;
  for (int from = 0; from < NUM_DUTS; from++) h.cut_lane(from, 0, h.now / 1000.0, 1e9, false);
  uint64_t cut_cycle = h.dut[0].cycles;
  if (!h.run_until([&] { return masks_are(h, 0x2); }, 30000, "lane set 2 at both ends after lane 0 was cut")) {
    report_lanes(h, "after the cut");
    return false;
  }
  printf("FAILOVER to lane 1 at both ends %" PRIu64 " core cycles after lane 0 was cut for good\n",
         h.dut[0].cycles - cut_cycle);
  h.stop_sources();
  return h.drain(300000) && !h.failed();
}

// CTRL.LINK_RST at `end` once the link runs on lane 1. The far end answers with its own link
// reset, so LINK_RESETS moves by one at each end.
void link_reset_lane0_cut(Harness& h, int end) {
  if (!lane0_cut_for_good(h)) return;
  uint32_t resets[NUM_DUTS] = {link_resets(h, 0), link_resets(h, 1)};
  uint64_t fresh[NUM_DUTS] = {h.line[0].fresh_starts, h.line[1].fresh_starts};
  h.tlm.expect_link_reset();
  write_reg(h, end, YSL_REG_CTRL, YSL_CTRL_LINK_RST | YSL_CTRL_ESC_EN);
  uint64_t cause = h.dut[0].cycles;
  char what[64];
  snprintf(what, sizeof what, "CTRL.LINK_RST at %s with lane 0 dead", end_name(end));
  if (!h.run_until([&] { return h.line[0].fresh_starts > fresh[0] && h.line[1].fresh_starts > fresh[1]; }, 20000,
                   "fresh INIT words from both ends"))
    return;
  if (!first_set_up(h, 0xF, cause, what)) return;
  for (int d = 0; d < NUM_DUTS; d++)
    if (link_resets(h, d) - resets[d] != 1)
      h.error("%s: %s LINK_RESETS moved by %u, expected 1", what, end_name(d), link_resets(h, d) - resets[d]);
  traffic_on_first_set(h, what);
}

// Lane 0 is dead from power-up at both ends, and LANE_CFG enables lanes 0 to 3 after rst_n.
void run_power_up_lane0_cut(Harness& h) {
  for (int from = 0; from < NUM_DUTS; from++) h.cut_lane(from, 0, 0.0, 1e9, false);
  for (int d = 0; d < NUM_DUTS; d++) write_reg(h, d, YSL_REG_LANE_CFG, CFG_ONE_OF_FOUR);
  const char* what = "LANE_CFG 0x101F after rst_n with lane 0 dead";
  if (!first_set_up(h, 0xF, h.dut[0].cycles, what)) return;
  for (int d = 0; d < NUM_DUTS; d++)
    if (link_resets(h, d)) h.error("%s: %s LINK_RESETS is %u, expected 0", what, end_name(d), link_resets(h, d));
  traffic_on_first_set(h, what);
}

// LANE_CFG 0x201E (lanes 1 to 3, one or two of them) at both ends after rst_n, before the link
// first comes up. With `far_late` B's core reset is held for another 3,000 cycles, A writes
// meanwhile, and B writes once it is out of reset.
void lane_cfg_after_reset(Harness& h, bool far_late) {
  if (far_late) {
    h.reset_core(1, 3000);
    if (!h.run_until([&] { return !h.dut[1].rst_n; }, 100, "B's second core reset")) return;
    write_reg(h, 0, YSL_REG_LANE_CFG, CFG_UP_TO_TWO_OF_THREE);
    if (!h.run_until([&] { return h.dut[1].rst_n; }, 5000, "the end of B's core reset")) return;
    write_reg(h, 1, YSL_REG_LANE_CFG, CFG_UP_TO_TWO_OF_THREE);
  } else {
    for (int d = 0; d < NUM_DUTS; d++) write_reg(h, d, YSL_REG_LANE_CFG, CFG_UP_TO_TWO_OF_THREE);
  }
  const char* what = far_late ? "LANE_CFG 0x201E at A before B left its core reset, and at B after"
                              : "LANE_CFG 0x201E at both ends after rst_n";
  if (!first_set_up(h, 0xE, h.dut[0].cycles, what)) return;
  for (int d = 0; d < NUM_DUTS; d++)
    if (link_resets(h, d)) h.error("%s: %s LINK_RESETS is %u, expected 0", what, end_name(d), link_resets(h, d));
  traffic_on_first_set(h, what);
}

// CTRL.LINK_RST at A once the link runs on lane 1, and 3,000 cycles later LANE_EN of lane 0 is
// cleared at both ends.
void run_lane0_disabled_after_link_reset(Harness& h) {
  if (!lane0_cut_for_good(h)) return;
  uint32_t resets[NUM_DUTS] = {link_resets(h, 0), link_resets(h, 1)};
  h.tlm.expect_link_reset();
  write_reg(h, 0, YSL_REG_CTRL, YSL_CTRL_LINK_RST | YSL_CTRL_ESC_EN);
  h.run_cycles(3000);
  report_lanes(h, "3,000 cycles after CTRL.LINK_RST at A");
  for (int d = 0; d < NUM_DUTS; d++) write_reg(h, d, YSL_REG_LANE_CFG, CFG_ONE_OF_THREE);
  const char* what = "LANE_EN of the dead lane 0 cleared at both ends after a link reset";
  if (!first_set_up(h, 0xE, h.dut[0].cycles, what)) return;
  for (int d = 0; d < NUM_DUTS; d++)
    if (link_resets(h, d) - resets[d] != 1)
      h.error("%s: %s LINK_RESETS moved by %u, expected 1", what, end_name(d), link_resets(h, d) - resets[d]);
  traffic_on_first_set(h, what);
}

// TABLE
struct LaneTest {
  const char* name;
  void (*configure)(Config&);
  void (*run)(Harness&);
};

void cfg_long(Config& c) { c.max_cycles = 600000; }

const LaneTest LANE_TESTS[] = {
    {"long_round_trip_two_lanes", cfg_long_round_trip_two_lanes, run_long_round_trip_two_lanes},
    {"fill_corrupt_light", cfg_long, [](Harness& h) { damage_test(h, WordDamage::FILL_TO_INVALID, false); }},
    {"fill_corrupt_saturated", cfg_long, [](Harness& h) { damage_test(h, WordDamage::FILL_TO_INVALID, true); }},
    {"data_into_fill_light", cfg_long, [](Harness& h) { damage_test(h, WordDamage::DATA_TO_FILL, false); }},
    {"data_into_fill_saturated", cfg_long, [](Harness& h) { damage_test(h, WordDamage::DATA_TO_FILL, true); }},
    {"four_lanes_3g125", cfg_four_lanes_3g125, run_four_lanes_3g125},
    {"four_lanes_ppm", cfg_four_lanes_ppm, run_four_lanes_ppm},
    {"skew_edge", cfg_skew_edge, [](Harness& h) { skew_test(h, false); }},
    {"skew_edge_four_lanes", cfg_skew_edge_four_lanes, [](Harness& h) { skew_test(h, true); }},
    {"lane_lost_one_way_two_lanes", cfg_long, [](Harness& h) { lane_lost_one_way(h, false); }},
    {"lane_lost_one_way_four_lanes", cfg_long, [](Harness& h) { lane_lost_one_way(h, true); }},
    {"lane_lost_in_lane_change", cfg_long, run_lane_lost_in_lane_change},
    {"lane_rx_reset_mid_traffic", cfg_long, [](Harness& h) { lane_domain_reset(h, false, 1); }},
    {"lane_tx_reset_mid_traffic", cfg_long, [](Harness& h) { lane_domain_reset(h, true, 1); }},
    {"lane_rx_reset_mid_traffic_a", cfg_long, [](Harness& h) { lane_domain_reset(h, false, 0); }},
    {"lane_tx_reset_mid_traffic_a", cfg_long, [](Harness& h) { lane_domain_reset(h, true, 0); }},
    {"lane_lost_mid_frame", cfg_long, run_lane_lost_mid_frame},
    {"last_lane_lost_others_standby", cfg_long, run_last_lane_lost_others_standby},
    {"lane_enable_two_lanes", cfg_long, [](Harness& h) { lane_enable_test(h, false); }},
    {"lane_enable_four_lanes", cfg_long, [](Harness& h) { lane_enable_test(h, true); }},
    {"code_error_burst", cfg_code_error_burst,
     [](Harness& h) { code_error_burst_test(h, 255, {{19, false}, {256, true}}); }},
    {"standby_answered_then_withdrawn", cfg_standby_withdrawn, run_standby_withdrawn},
    {"code_error_burst_threshold", cfg_code_error_burst,
     [](Harness& h) { code_error_burst_test(h, 15, {{15, false}, {16, true}}); }},
    {"link_reset_lane0_cut", cfg_long, [](Harness& h) { link_reset_lane0_cut(h, 0); }},
    {"link_reset_at_b_lane0_cut", cfg_long, [](Harness& h) { link_reset_lane0_cut(h, 1); }},
    {"power_up_lane0_cut", cfg_long, run_power_up_lane0_cut},
    {"lane_cfg_before_link_up", cfg_long, [](Harness& h) { lane_cfg_after_reset(h, false); }},
    {"lane_cfg_before_far_power_up", cfg_long, [](Harness& h) { lane_cfg_after_reset(h, true); }},
    {"lane0_disabled_after_link_reset", cfg_long, run_lane0_disabled_after_link_reset},
    {"marker_count_flip_two_lanes", cfg_marker_damage,
     [](Harness& h) { marker_damage_test(h, WordDamage::MARKER_COUNT, false); }},
    {"marker_count_flip_four_lanes", cfg_marker_damage,
     [](Harness& h) { marker_damage_test(h, WordDamage::MARKER_COUNT, true); }},
    {"marker_count_flip_two_lanes_6g25", cfg_long,
     [](Harness& h) { marker_damage_test(h, WordDamage::MARKER_COUNT, false); }},
    {"marker_code_error_two_lanes", cfg_marker_damage,
     [](Harness& h) { marker_damage_test(h, WordDamage::MARKER_CODE_ERR, false); }},
    {"marker_code_error_four_lanes", cfg_marker_damage,
     [](Harness& h) { marker_damage_test(h, WordDamage::MARKER_CODE_ERR, true); }},
};

const LaneTest* find_lane_test(const std::string& name) {
  for (const LaneTest& t : LANE_TESTS)
    if (name == t.name) return &t;
  return nullptr;
}

}  // namespace

void lane_test_configure(Config& c) {
  if (const LaneTest* t = find_lane_test(c.test)) t->configure(c);
}

void lane_test_run(Harness& h) {
  if (const LaneTest* t = find_lane_test(h.cfg.test)) t->run(h);
  else h.error("no lane test named %s", h.cfg.test.c_str());
}
