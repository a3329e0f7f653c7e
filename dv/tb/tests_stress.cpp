// Link tests of corner cases, full queues and random stress.
#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <functional>
#include <string>
#include <vector>

#include "../../include/ysl_regs.h"
#include "tb.h"

namespace {

const char* dir_name(int d) { return d ? "B->A" : "A->B"; }

uint32_t counter(Harness& h, int d, int n) { return read_reg(h, d, YSL_REG_COUNTER(n)); }

// TRAFFIC
void shape_all(Harness& h, int d, const PacketShape& shape, bool broadcast) {
  for (int c = 0; c < NUM_CH; c++) {
    h.dut[d].masters[c].shape = shape;
    h.dut[d].masters[c].infinite = true;
  }
  h.dut[d].bc_master.infinite = broadcast;
}

uint64_t delivered_packets(Harness& h, int dir) {
  uint64_t n = 0;
  for (int c = 0; c <= NUM_CH; c++) n += h.tlm.delivered[dir][c].packets;
  return n;
}

// LANE SETS
constexpr uint32_t CFG_ONE_OF_TWO = YSL_LANE_CFG_EN(0x3) | YSL_LANE_CFG_MIN(1) | YSL_LANE_CFG_MAX(1);
constexpr uint32_t CFG_TWO = YSL_LANE_CFG_EN(0x3) | YSL_LANE_CFG_MIN(2) | YSL_LANE_CFG_MAX(2);
constexpr uint32_t CFG_TWO_OF_FOUR = YSL_LANE_CFG_EN(0xF) | YSL_LANE_CFG_MIN(2) | YSL_LANE_CFG_MAX(2);
constexpr uint32_t CFG_FOUR = YSL_LANE_CFG_EN(0xF) | YSL_LANE_CFG_MIN(4) | YSL_LANE_CFG_MAX(4);

// Mask of the lane set when both ends and both directions agree, otherwise -1.
int common_mask(Harness& h) {
  int mask = -1;
  for (int d = 0; d < NUM_DUTS; d++) {
    uint32_t status = read_reg(h, d, YSL_REG_STATUS);
    int tx = YSL_STATUS_TX_MASK(status), rx = YSL_STATUS_RX_MASK(status);
    if (tx != rx || (mask >= 0 && tx != mask)) return -1;
    mask = tx;
  }
  return mask;
}

bool lanes_settle(Harness& h, int count, uint64_t limit, const char* what) {
  int mask = -1;
  bool ok = h.run_until([&] {
    mask = common_mask(h);
    return mask > 0 && __builtin_popcount(mask) == count;
  }, limit, what);
  if (!ok)
    for (int d = 0; d < NUM_DUTS; d++)
      printf("LANES %s: STATUS %08x LANE_STATE %08x LANE_CFG %08x\n", end_name(d), read_reg(h, d, YSL_REG_STATUS),
             read_reg(h, d, YSL_REG_LANE_STATE), read_reg(h, d, YSL_REG_LANE_CFG));
  return ok;
}

// LINE WATCH
// Lane markers never reach the core words, so each lane is watched as it is sent. A marker
// whose mask differs from the last one seen in its direction is a lane-set switch.
struct LineWatch {
  Harness& h;
  int last_mask[NUM_DUTS] = {-1, -1};
  uint64_t switches[NUM_DUTS] = {};
  std::function<void(int from, int mask, ps_t time)> on_switch;
  std::function<void(int from, int type, ps_t time)> on_control;  // RETRY and lane-set controls
  explicit LineWatch(Harness& harness) : h(harness) {
    for (int d = 0; d < NUM_DUTS; d++) {
      for (int i = 0; i < NUM_LANES; i++)
        h.wire[d][i].tamper = [this, d](uint32_t& word, uint8_t& k) {
          bool is_marker = k == 0x1 && (word & 0xFF) == code::KS_MARK && ((word >> 12) & 0xF) == code::MARK_TAG;
          if (is_marker) marker(d, (word >> 8) & 0xF);
          return false;
        };
      h.line[d].on_core_word = [this, d](const LineWord& w) {
        if (w.k != 0x1 || (w.word & 0xFF) != code::KS_SCW) return;
        int type = (w.word >> 12) & 0xF;
        if (on_control) on_control(d, type, w.time);
      };
    }
  }
  ~LineWatch() {
    for (int d = 0; d < NUM_DUTS; d++) {
      for (int i = 0; i < NUM_LANES; i++) h.wire[d][i].tamper = nullptr;
      h.line[d].on_core_word = nullptr;
    }
  }
  void marker(int d, int mask) {
    if (mask == last_mask[d]) return;
    bool first = last_mask[d] < 0;
    last_mask[d] = mask;
    if (first) return;
    switches[d]++;
    if (on_switch) on_switch(d, mask, h.now);
  }
};

// QOS GRANT ACROSS A REPLAY
// One lane at 1.25 Gb/s, so a replay of the frames in flight lasts about 1,000 core cycles.
// Each slot of 1,200 cycles allows two channels (c and c+4 in slots t with t mod 4 = c mod 4), so a
// grant held from before a NACK is barred when the slot changes during the replay. Data words
// on A->B are damaged at random times about every 3,500 cycles, and the reference model judges
// every new data frame against the precedence rule in the slot of its decision, taken 0 to 300
// cycles before its SDF is on the line. On this slow line a lane word takes three core cycles,
// and frames that follow no replay reach the line up to about 215 cycles after their slot has
// ended, so 300 cycles is the allowance.
const int QOS_SLOT_LEN = 1200;
const double QOS_LATENCY_CYCLES = 300.0;

void cfg_qos_replay(Config& c) {
  c.line_gbps = 1.25;
  c.max_cycles = 900000;
}

void run_qos_grant_across_replay(Harness& h) {
  QosModel& q = h.tlm.qos[0];
  write_reg(h, 0, YSL_REG_SLOT_LEN, QOS_SLOT_LEN);
  for (int c = 0; c < NUM_CH; c++) {
    uint64_t allowed = 0;
    for (int t = 0; t < 64; t++)
      if (t % 4 == c % 4) allowed |= 1ull << t;
    write_reg(h, 0, YSL_REG_SCHED_LO(c), (uint32_t)allowed);
    write_reg(h, 0, YSL_REG_SCHED_HI(c), (uint32_t)(allowed >> 32));
    q.schedule[c] = allowed;
    q.priority[c] = 0;
    q.reservation[c] = 8;
  }
  q.limit = 4096;

  // slot boundary from STATUS.SLOT
  uint32_t slot = YSL_STATUS_SLOT(read_reg(h, 0, YSL_REG_STATUS)), next = slot;
  ps_t previous = h.now;
  for (int n = 0; n < 800 && next == slot; n++) {
    previous = h.now;
    next = YSL_STATUS_SLOT(read_reg(h, 0, YSL_REG_STATUS));
  }
  if (next == slot) {
    h.error("STATUS.SLOT did not change within 800 reads");
    return;
  }
  double period = h.dut[0].clk.period_ps;
  q.slot_origin = (previous + h.now) / 2;
  q.slot_at_origin = (int)next;
  q.slot_ps = QOS_SLOT_LEN * period;
  q.latency_min_ps = 0;
  q.latency_max_ps = QOS_LATENCY_CYCLES * period + (h.now - previous);
  q.warmup = 16;
  q.on = true;

  PacketShape shape;
  shape.min_bytes = 256;
  shape.max_bytes = 4096;
  shape.gap_prob = 0.0;
  shape_all(h, 0, shape, false);

  // damage and replay record
  std::vector<ps_t> retries;
  LineWatch watch(h);
  watch.on_control = [&](int from, int type, ps_t time) {
    if (from == 0 && type == code::SCW_RETRY) retries.push_back(time);
  };
  bool armed = false;
  h.wire[0][0].tamper = [&](uint32_t& word, uint8_t& k) {
    if (!armed || k != 0) return false;
    word ^= 0x00005A00u;
    armed = false;
    return true;
  };
  h.line[0].record_starts = true;
  h.line[0].frame_starts.clear();

  const int damages = 40;
  std::uniform_int_distribution<int> gap(2500, 4500);
  for (int n = 0; n < damages && !h.failed(); n++) {
    if (!h.run_cycles(gap(h.rng))) break;
    armed = true;
  }
  h.run_cycles(3000);
  q.on = false;
  h.line[0].record_starts = false;

  // Replays whose first new frame came in a later slot than the RETRY, well past the boundary
  // (by more than the latency allowed), are the ones that held a grant across a slot change.
  uint64_t crossed = 0, decisive = 0;
  const auto& starts = h.line[0].frame_starts;
  for (ps_t retry : retries) {
    auto first = std::find_if(starts.begin(), starts.end(), [&](const std::pair<ps_t, int>& s) { return s.first > retry; });
    if (first == starts.end()) continue;
    ps_t lag = (ps_t)(QOS_LATENCY_CYCLES * period);
    int at_retry = q.slot_at(retry), at_frame = q.slot_at(first->first - lag);
    if (at_retry == q.slot_at(first->first)) continue;
    crossed++;
    if (at_frame != at_retry) decisive++;
  }
  // Frames on the line in a slot that bars their channel: how far into that slot, for the first
  // new frame after a replay and for the others. Within the allowance the frame may have been
  // started in the slot before.
  size_t next_retry = 0;
  bool after_replay = false;
  double latest[2] = {0, 0};
  uint64_t late[2] = {0, 0};
  for (auto& start : starts) {
    while (next_retry < retries.size() && retries[next_retry] < start.first) {
      next_retry++;
      after_replay = true;
    }
    bool first_after = after_replay;
    after_replay = false;
    int slot_now = q.slot_at(start.first);
    if ((q.schedule[start.second] >> slot_now) & 1) continue;
    double into = (start.first - q.slot_origin) / q.slot_ps;
    into = (into - std::floor(into)) * QOS_SLOT_LEN;
    late[first_after]++;
    latest[first_after] = std::max(latest[first_after], into);
    if (into > QOS_LATENCY_CYCLES)
      printf("QOS BARRED SLOT: ch %d frame on the line at %.3f us, %.0f cycles into slot %d%s\n", start.second,
             start.first / 1e6, into, slot_now, first_after ? ", first new frame after a replay" : "");
  }
  printf("QOS LATENCY: %" PRIu64 " frames reached the line after their slot ended, up to %.0f cycles into the next; "
         "%" PRIu64 " of them first after a replay, up to %.0f cycles; allowance %.0f cycles\n",
         late[0] + late[1], std::max(latest[0], latest[1]), late[1], latest[1], QOS_LATENCY_CYCLES);
  printf("QOS REPLAY: %zu replays by A, %" PRIu64 " ended in a later slot, %" PRIu64
         " of them more than %.0f cycles after the boundary; %" PRIu64 " frames judged, %" PRIu64
         " near a slot boundary, %" PRIu64 " against the rule\n",
         retries.size(), crossed, decisive, QOS_LATENCY_CYCLES, q.judged, q.two_slots, q.mismatches);
  for (int c = 0; c < NUM_CH; c++) printf("QOS ch %d: %" PRIu64 " new frames\n", c, q.by_channel[c]);
  if (decisive < 5) h.error("only %" PRIu64 " replays held a grant across a slot change, 5 or more needed", decisive);

  h.wire[0][0].tamper = nullptr;
  h.stop_sources();
  h.drain(400000);
}

// LANE LOSS INSIDE A LANE-SET CHANGE
// Each change runs up and down, on two lanes and on four, and a lane is cut one way at one of
// four points of the handshake, seen on the line:
//  - request: the partner has just received LREQ;
//  - acknowledged: LACK is on its way (the cut starts at the receiver as it is sent);
//  - before the marker: the requester has just received LACK;
//  - after the marker: the first switch marker has just arrived.
// An odd seed cuts the lane that joins or leaves, an even seed cuts lane 0, which stays. The
// change is dropped, the set recomputed from the healthy lanes, and after the 20 us cut the link
// must reach what LANE_CFG asks for, with exact delivery and no link reset.
enum CutPoint { AT_REQUEST, AT_ACK_SENT, AT_ACK_RECEIVED, AT_MARKER, NUM_POINTS };
const char* const POINT_NAMES[NUM_POINTS] = {"request", "acknowledged", "before the marker", "after the marker"};

struct ChangeCase {
  bool four, up;
  CutPoint point;
};

void cfg_lane_change(Config& c) { c.max_cycles = 2000000; }

// One change with one cut. Returns false when the link is lost for the rest of the run.
bool change_with_cut(Harness& h, const ChangeCase& k, bool moving_lane) {
  const uint32_t small_cfg = k.four ? CFG_TWO_OF_FOUR : CFG_ONE_OF_TWO, large_cfg = k.four ? CFG_FOUR : CFG_TWO;
  const int small = k.four ? 2 : 1, large = k.four ? 4 : 2;
  const int from_count = k.up ? small : large, to_count = k.up ? large : small;
  char name[96];
  snprintf(name, sizeof name, "%s %d to %d, cut %s", k.four ? "four lanes" : "two lanes", from_count, to_count,
           POINT_NAMES[k.point]);

  for (int d = 0; d < NUM_DUTS; d++) write_reg(h, d, YSL_REG_LANE_CFG, k.up ? small_cfg : large_cfg);
  if (!lanes_settle(h, from_count, 80000, "the lane set before the change")) return false;
  h.run_cycles(2000);
  int old_mask = common_mask(h);
  if (old_mask < 0) return true;

  // the cut lane: the highest lane that joins or leaves, or lane 0
  int lane = 0;
  if (moving_lane) {
    int moving = k.up ? ((1 << large) - 1) & ~old_mask : old_mask & ~((1 << small) - 1);
    for (int i = 0; i < NUM_LANES; i++)
      if ((moving >> i) & 1) lane = i;
  }

  LineWatch watch(h);
  for (int d = 0; d < NUM_DUTS; d++) watch.last_mask[d] = old_mask;
  const double cut_ns = 20000.0, after_ns = 5.0;
  ps_t cut_start = -1;
  int cut_from = -1;
  bool marker_before_cut = false;
  auto cut = [&](int from, ps_t sent, bool arrived) {
    if (cut_start >= 0) return;
    double start_ns = sent / 1000.0 + (arrived ? h.cfg.delay_ns + h.cfg.skew_ns[from][lane] + after_ns : 0.0);
    h.cut_lane(from, lane, start_ns, cut_ns, false);
    cut_start = (ps_t)(start_ns * 1000.0);
    cut_from = from;
  };
  int requester = -1;
  watch.on_control = [&](int from, int type, ps_t time) {
    if (type == code::SCW_LREQ && requester < 0) {
      requester = from;
      if (k.point == AT_REQUEST) cut(from, time, true);
    }
    if (type == code::SCW_LACK) {
      if (k.point == AT_ACK_SENT) cut(from, time, false);
      if (k.point == AT_ACK_RECEIVED) cut(from, time, true);
    }
  };
  watch.on_switch = [&](int from, int mask, ps_t time) {
    (void)mask;
    if (cut_start < 0) marker_before_cut = true;
    if (k.point == AT_MARKER) cut(from, time, true);
  };

  uint32_t resets[NUM_DUTS] = {counter(h, 0, YSL_CNT_LINK_RESETS), counter(h, 1, YSL_CNT_LINK_RESETS)};
  for (int d = 0; d < NUM_DUTS; d++) write_reg(h, d, YSL_REG_LANE_CFG, k.up ? large_cfg : small_cfg);
  bool reached = h.run_until([&] { return cut_start >= 0; }, 60000, "the cut point of the handshake");
  if (!reached) {
    h.error("%s: the point was never reached (LREQ from %s, %" PRIu64 "/%" PRIu64 " switch markers A/B)", name,
            requester < 0 ? "nobody" : end_name(requester), watch.switches[0], watch.switches[1]);
    lanes_settle(h, to_count, 60000, "the lane set after a change without a cut");
    return !h.failed();
  }
  printf("CHANGE %s: lane %d of %s cut at %.3f us, LREQ from %s, switch marker %s the cut\n", name, lane,
         dir_name(cut_from), cut_start / 1e6, requester < 0 ? "nobody" : end_name(requester),
         marker_before_cut ? "before" : "after");
  h.run_until([&] { return h.now >= cut_start + (ps_t)(cut_ns * 1000.0); }, 10000, "the end of the cut");
  bool settled = lanes_settle(h, to_count, 120000, "the lane set LANE_CFG asks for after the cut");
  if (!settled) h.error("%s: the lane set did not settle at %d lanes after the cut", name, to_count);
  for (int d = 0; d < NUM_DUTS; d++) {
    uint32_t now_resets = counter(h, d, YSL_CNT_LINK_RESETS);
    if (now_resets != resets[d]) h.error("%s: %s did %u link resets", name, end_name(d), now_resets - resets[d]);
  }
  h.run_cycles(2000);
  return settled;
}

void run_lane_change_loss_points(Harness& h) {
  PacketShape shape;
  shape.min_bytes = 64;
  shape.max_bytes = 2048;
  shape.gap_prob = 0.1;
  for (int d = 0; d < NUM_DUTS; d++) shape_all(h, d, shape, true);
  if (!h.run_until([&] { return delivered_packets(h, 0) && delivered_packets(h, 1); }, 200000, "first deliveries"))
    return;
  bool moving_lane = h.cfg.seed & 1;
  std::vector<ChangeCase> cases;
  for (int four = 0; four < 2; four++)
    for (int up = 1; up >= 0; up--)
      for (int p = 0; p < NUM_POINTS; p++) cases.push_back({four != 0, up != 0, (CutPoint)p});
  for (const ChangeCase& k : cases)
    if (!change_with_cut(h, k, moving_lane) || h.failed()) break;
  h.stop_sources();
  h.drain(400000);
}

// FULL QUEUES
// Words a channel holds between its source and its sink: every accepted packet not yet
// delivered, in line words (two per beat, one for a last beat of four bytes or less).
uint64_t words_of(size_t bytes) { return 2 * (bytes / 8) + (bytes % 8 == 0 ? 0 : bytes % 8 <= 4 ? 1 : 2); }

uint64_t words_in_flight(Harness& h, int dir, int ch) {
  uint64_t words = 0;
  for (const ExpectedPacket& e : h.tlm.expected[dir][ch]) words += words_of(e.packet.bytes.size());
  if (h.tlm.source_open_valid[dir][ch]) words += words_of(h.tlm.source_open[dir][ch].bytes.size());
  if (h.tlm.sink_open_valid[dir][ch]) words -= std::min(words, (uint64_t)words_of(h.tlm.sink_open[dir][ch].bytes.size()));
  return words;
}

// B stops taking channel 3 for 40,000 cycles while every channel runs both ways. A may hold
// no more of channel 3 than its 128-word transmit buffer, one staged beat and B's 512-word
// receive buffer, and the other channels must keep delivering. Then B takes channel 3 again and
// every packet arrives exactly.
void run_channel_sink_stalled(Harness& h) {
  const int blocked = 3;
  const uint64_t bound = 128 + 2 + 512;
  PacketShape shape;
  shape.min_bytes = 1;
  shape.max_bytes = 2048;
  shape.gap_prob = 0.05;
  for (int d = 0; d < NUM_DUTS; d++) shape_all(h, d, shape, true);
  if (!h.run_until([&] { return delivered_packets(h, 0) > 20 && delivered_packets(h, 1) > 20; }, 200000,
                   "first deliveries"))
    return;
  h.dut[1].sinks[blocked].ready_prob = 0.0;
  uint64_t others_before[NUM_CH], most = 0;
  for (int c = 0; c < NUM_CH; c++) others_before[c] = h.tlm.delivered[0][c].packets;
  for (int n = 0; n < 400 && !h.failed(); n++) {
    if (!h.run_cycles(100)) return;
    most = std::max(most, words_in_flight(h, 0, blocked));
  }
  printf("STALLED ch %d A->B: at most %" PRIu64 " words held between source and sink, bound %" PRIu64 "\n", blocked,
         most, bound);
  if (most > bound) h.error("ch %d held %" PRIu64 " words with its sink stopped, more than %" PRIu64, blocked, most, bound);
  // B keeps up to 63 words of free space it may not grant yet, and A's buffer can stop one word
  // short of full when the next beat has two words.
  const uint64_t least = 127 + 449;
  if (most < least)
    h.error("ch %d held only %" PRIu64 " words with its sink stopped, the buffers did not fill (at least %" PRIu64 ")",
            blocked, most, least);
  for (int c = 0; c < NUM_CH; c++) {
    uint64_t got = h.tlm.delivered[0][c].packets - others_before[c];
    printf("STALLED A->B ch %d: %" PRIu64 " packets delivered while ch %d was stopped\n", c, got, blocked);
    if (c != blocked && got == 0) h.error("ch %d delivered nothing while ch %d was stopped", c, blocked);
  }
  h.dut[1].sinks[blocked].ready_prob = 1.0;
  h.run_cycles(5000);
  h.stop_sources();
  h.drain(400000);
}

// B stops taking broadcast messages while A offers them without a gap. A takes at most 16 in
// its transmit FIFO and 16 that B's receive FIFO has granted, and none is dropped.
void run_broadcast_sink_stalled(Harness& h) {
  const uint64_t bound = 16 + 16;
  PacketShape shape;
  shape.min_bytes = 64;
  shape.max_bytes = 1024;
  shape.gap_prob = 0.1;
  for (int d = 0; d < NUM_DUTS; d++) shape_all(h, d, shape, false);
  BcMaster& source = h.dut[0].bc_master;
  source.gap_prob = 0.0;
  if (!h.run_until([&] { return delivered_packets(h, 0) > 10; }, 200000, "first deliveries")) return;
  h.dut[1].sinks[BC_INDEX].ready_prob = 0.0;
  h.run_cycles(200);
  uint64_t taken_before = h.tlm.accepted_packets[0][BC_INDEX] - h.tlm.delivered[0][BC_INDEX].packets;
  source.infinite = true;
  uint64_t most = 0;
  for (int n = 0; n < 300 && !h.failed(); n++) {
    if (!h.run_cycles(100)) return;
    most = std::max(most, h.tlm.accepted_packets[0][BC_INDEX] - h.tlm.delivered[0][BC_INDEX].packets);
  }
  printf("STALLED broadcast A->B: at most %" PRIu64 " messages held (%" PRIu64 " before the stop), bound %" PRIu64
         "; s_bc_tready %d with a message offered\n",
         most, taken_before, bound, (int)h.dut[0].top->s_bc_tready);
  if (most > bound) h.error("%" PRIu64 " broadcast messages taken and not delivered, at most %" PRIu64 " fit", most, bound);
  if (most < bound) h.error("only %" PRIu64 " broadcast messages taken with the sink stopped, %" PRIu64 " fit", most, bound);
  if (h.dut[0].top->s_bc_tready) h.error("A s_bc_tready is high with both broadcast FIFOs full");
  h.dut[1].sinks[BC_INDEX].ready_prob = 0.5;
  h.run_cycles(20000);
  h.stop_sources();
  h.drain(400000);
}

// RANDOM STRESS
// Every channel and broadcast both ways with random packet lengths and backpressure, one
// corrupted word per 20,000 per lane, and every 3,000 to 9,000 cycles one of: a burst of
// corrupted words on one lane, a lane cut one way or both, a new lane-count limit at both ends,
// a lane RX or TX domain reset at one end, or a software link reset at one end. Only the link
// reset may cost packets (cut or lost as the specification allows), and afterwards both ends
// must carry traffic exactly again. At the end the traffic drains, and a probe with every sink
// stopped shows that each channel's far-end credit is back to its receive buffer, less the part
// of a token that the token rule does not grant again.
enum StressEvent { EV_BURST, EV_CUT, EV_LANE_CFG, EV_LANE_RESET, EV_LINK_RESET, NUM_EVENTS };
const char* const EVENT_NAMES[NUM_EVENTS] = {"word bursts", "lane cuts", "lane-count limits", "lane domain resets",
                                             "link resets"};
const uint32_t STRESS_LANE_CFG[] = {CFG_ONE_OF_TWO, CFG_TWO, CFG_TWO_OF_FOUR, CFG_FOUR,
                                    YSL_LANE_CFG_EN(0xF) | YSL_LANE_CFG_MIN(1) | YSL_LANE_CFG_MAX(4)};

void cfg_stress(Config& c) {
  c.corrupt_every = 20000;
  c.max_cycles = 3000000;
}

void random_shapes(Harness& h) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  for (int d = 0; d < NUM_DUTS; d++) {
    for (int c = 0; c < NUM_CH; c++) {
      PacketShape s;
      double pick = unit(h.rng);
      s.min_bytes = 1;
      s.max_bytes = pick < 0.25 ? 64 : pick < 0.5 ? 512 : 4096;
      s.gap_prob = 0.3 * unit(h.rng);
      s.user_prob = 0.05;
      h.dut[d].masters[c].shape = s;
      h.dut[d].masters[c].infinite = true;
    }
    h.dut[d].bc_master.infinite = true;
    h.dut[d].bc_master.gap_prob = 0.9;
    for (int c = 0; c <= NUM_CH; c++) h.dut[d].sinks[c].ready_prob = 0.3 + 0.7 * unit(h.rng);
  }
}

bool link_up_both(Harness& h) {
  return (read_reg(h, 0, YSL_REG_STATUS) & YSL_STATUS_LINK_UP) && (read_reg(h, 1, YSL_REG_STATUS) & YSL_STATUS_LINK_UP);
}

void run_stress_random(Harness& h) {
  std::mt19937_64& rng = h.rng;
  const uint64_t events = 36;
  uint64_t count[NUM_EVENTS] = {};
  uint32_t resets_before[NUM_DUTS] = {counter(h, 0, YSL_CNT_LINK_RESETS), counter(h, 1, YSL_CNT_LINK_RESETS)};
  random_shapes(h);
  if (!h.run_until([&] { return delivered_packets(h, 0) && delivered_packets(h, 1); }, 200000, "first deliveries"))
    return;

  int burst_left[NUM_DUTS][NUM_LANES] = {};
  for (int d = 0; d < NUM_DUTS; d++)
    for (int i = 0; i < NUM_LANES; i++)
      h.wire[d][i].tamper = [&burst_left, d, i](uint32_t& word, uint8_t& k) {
        (void)k;
        if (burst_left[d][i] <= 0) return false;
        burst_left[d][i]--;
        word ^= 0x00A50000u | ((uint32_t)(burst_left[d][i] + 1) << 8);
        return true;
      };

  ps_t cut_until = 0;
  for (uint64_t n = 0; n < events && !h.failed(); n++) {
    if (!h.run_cycles(3000 + rng() % 6000)) break;
    int d = rng() % 2;
    StressEvent e = (StressEvent)(rng() % 8 == 0 ? EV_LINK_RESET : rng() % 4);
    if (e == EV_CUT && h.now < cut_until) e = EV_BURST;
    count[e]++;
    switch (e) {
      case EV_BURST: {
        int lane = rng() % NUM_LANES, words = 2 + rng() % 11;
        burst_left[d][lane] = words;
        printf("EVENT %" PRIu64 " at A cycle %" PRIu64 ": %d corrupted words on lane %d of %s\n", n, h.dut[0].cycles,
               words, lane, dir_name(d));
        break;
      }
      case EV_CUT: {
        int lane = rng() % NUM_LANES;
        bool both = rng() % 2, ready = rng() % 2;
        double length_ns = 5000.0 + (double)(rng() % 25000);
        double start_ns = h.now / 1000.0 + 50.0;
        h.cut_lane(d, lane, start_ns, length_ns, ready);
        if (both) h.cut_lane(1 - d, lane, start_ns, length_ns, ready);
        cut_until = (ps_t)((start_ns + length_ns) * 1000.0) + 20000000;
        printf("EVENT %" PRIu64 " at A cycle %" PRIu64 ": lane %d cut %s for %.1f us%s\n", n, h.dut[0].cycles, lane,
               both ? "both ways" : dir_name(d), length_ns / 1000.0, ready ? " with PHY ready dropped" : "");
        break;
      }
      case EV_LANE_CFG: {
        uint32_t cfg = STRESS_LANE_CFG[rng() % (sizeof STRESS_LANE_CFG / sizeof STRESS_LANE_CFG[0])];
        for (int e2 = 0; e2 < NUM_DUTS; e2++) write_reg(h, e2, YSL_REG_LANE_CFG, cfg);
        printf("EVENT %" PRIu64 " at A cycle %" PRIu64 ": LANE_CFG %08x at both ends\n", n, h.dut[0].cycles, cfg);
        break;
      }
      case EV_LANE_RESET: {
        int lane = rng() % (NUM_LANES + 1);
        if (lane == NUM_LANES) h.reset_lane_tx(d, 20);
        else h.reset_lane_rx(d, lane, 20);
        printf("EVENT %" PRIu64 " at A cycle %" PRIu64 ": %s lane %s reset at %s\n", n, h.dut[0].cycles,
               lane == NUM_LANES ? "all" : std::to_string(lane).c_str(), lane == NUM_LANES ? "TX" : "RX", end_name(d));
        break;
      }
      default: {
        printf("EVENT %" PRIu64 " at A cycle %" PRIu64 ": CTRL.LINK_RST at %s\n", n, h.dut[0].cycles, end_name(d));
        h.tlm.expect_link_reset();
        write_reg(h, d, YSL_REG_CTRL, YSL_CTRL_LINK_RST | YSL_CTRL_ESC_EN);
        h.run_cycles(200);
        h.run_until([&] { return link_up_both(h); }, 100000, "the link up at both ends after the link reset");
        h.run_cycles(2000);
        break;
      }
    }
    if (n % 4 == 3) random_shapes(h);
  }

  // drain with a clean line
  h.run_until([&] { return h.now >= cut_until; }, 20000, "the end of the last lane cut");
  h.set_corruption(0);
  for (int d = 0; d < NUM_DUTS; d++)
    for (int i = 0; i < NUM_LANES; i++) h.wire[d][i].tamper = nullptr;
  for (int d = 0; d < NUM_DUTS; d++)
    for (int c = 0; c <= NUM_CH; c++) h.dut[d].sinks[c].ready_prob = 1.0;
  h.stop_sources();
  bool drained = h.drain(600000);
  h.run_cycles(3000);

  printf("STRESS seed %" PRIu64 ":", h.cfg.seed);
  for (int e = 0; e < NUM_EVENTS; e++) printf(" %s %" PRIu64 ",", EVENT_NAMES[e], count[e]);
  printf(" %" PRIu64 " A core cycles\n", h.dut[0].cycles);
  for (int d = 0; d < NUM_DUTS; d++) {
    uint32_t resets = counter(h, d, YSL_CNT_LINK_RESETS) - resets_before[d];
    printf("STRESS %s: %" PRIu64 " packets delivered, %" PRIu64 " cut and %" PRIu64
           " lost across link resets, %" PRIu64 " NACKs, %" PRIu64 " replays, %u link resets at %s\n",
           dir_name(d), delivered_packets(h, d), h.tlm.cut_packets[d], h.tlm.lost_packets[d], h.line[1 - d].nacks,
           h.line[d].retries, resets, end_name(d));
    if (resets != count[EV_LINK_RESET])
      h.error("%s did %u link resets, %" PRIu64 " were requested at either end", end_name(d), resets, count[EV_LINK_RESET]);
  }
  for (int d = 0; d < NUM_DUTS; d++)
    printf("STRESS %s: FCT_TX %u, FCT_RX at %s %u, new FCTs on the line %" PRIu64 " (%" PRIu64
           " by channel 0)\n",
           end_name(d), counter(h, d, YSL_CNT_FCT_TX), end_name(1 - d), counter(h, 1 - d, YSL_CNT_FCT_RX),
           h.line[d].new_fcts, h.line[d].new_fcts_by_channel[0]);
  if (!drained || h.failed()) return;

  // Credit probe: every sink stops and every source offers without a gap, on a clean line. The
  // data words each channel then sends in new frames are the credit its far end granted, which
  // the token rule puts above 448 and at most 512 words with the receive buffer empty. The
  // broadcast channel sends 9 to 16 messages and holds 16 more in its transmit FIFO.
  PacketShape probe;
  probe.min_bytes = 64;
  probe.max_bytes = 1024;
  probe.gap_prob = 0.0;
  for (int d = 0; d < NUM_DUTS; d++) {
    shape_all(h, d, probe, true);
    h.dut[d].bc_master.gap_prob = 0.0;
    for (int c = 0; c <= NUM_CH; c++) h.dut[d].sinks[c].ready_prob = 0.0;
  }
  // Packets lost in a link reset stay in the model's queues until a later delivery, so the
  // probe counts what was taken after it began.
  int64_t sent_before[NUM_DUTS][NUM_CH + 1];
  uint64_t words_before[NUM_DUTS][NUM_CH], messages_before[NUM_DUTS];
  for (int dir = 0; dir < NUM_DUTS; dir++) {
    for (int ch = 0; ch <= NUM_CH; ch++) sent_before[dir][ch] = h.tlm.consumed[dir][ch];
    for (int ch = 0; ch < NUM_CH; ch++) words_before[dir][ch] = words_in_flight(h, dir, ch);
    messages_before[dir] = h.tlm.accepted_packets[dir][BC_INDEX] - h.tlm.delivered[dir][BC_INDEX].packets;
  }
  h.run_cycles(15000);
  for (int dir = 0; dir < NUM_DUTS; dir++) {
    uint64_t least = UINT64_MAX, most = 0, most_source = 0;
    for (int ch = 0; ch < NUM_CH; ch++) {
      int64_t sent = h.tlm.consumed[dir][ch] - sent_before[dir][ch];
      uint64_t held = words_in_flight(h, dir, ch) - words_before[dir][ch];
      least = std::min(least, (uint64_t)sent);
      most = std::max(most, (uint64_t)sent);
      most_source = std::max(most_source, held - (uint64_t)sent);
      if (sent < 449 || sent > 512)
        h.error("%s ch %d: %" PRId64 " data words sent with the sink stopped after the drain, expected 449 to 512",
                dir_name(dir), ch, sent);
    }
    int64_t messages_sent = h.tlm.consumed[dir][BC_INDEX] - sent_before[dir][BC_INDEX];
    uint64_t messages =
        h.tlm.accepted_packets[dir][BC_INDEX] - h.tlm.delivered[dir][BC_INDEX].packets - messages_before[dir];
    printf("CREDIT PROBE %s: %" PRIu64 " to %" PRIu64 " data words sent per channel, up to %" PRIu64
           " words held at the source; broadcast %" PRId64 " messages sent, %" PRIu64 " taken\n",
           dir_name(dir), least, most, most_source, messages_sent, messages);
    if (messages_sent < 9 || messages_sent > 16)
      h.error("%s broadcast: %" PRId64 " messages sent with the sink stopped after the drain, expected 9 to 16",
              dir_name(dir), messages_sent);
    if (messages != (uint64_t)messages_sent + 16)
      h.error("%s broadcast: %" PRIu64 " messages taken, %" PRId64 " sent and 16 in the transmit FIFO expected",
              dir_name(dir), messages, messages_sent);
  }
  for (int d = 0; d < NUM_DUTS; d++)
    for (int c = 0; c <= NUM_CH; c++) h.dut[d].sinks[c].ready_prob = 1.0;
  h.stop_sources();
  h.drain(300000);
}

}  // namespace

void stress_qos_grant_across_replay_config(Config& c) { cfg_qos_replay(c); }
void stress_qos_grant_across_replay(Harness& h) { run_qos_grant_across_replay(h); }
void stress_lane_change_config(Config& c) { cfg_lane_change(c); }
void stress_lane_change_loss_points(Harness& h) { run_lane_change_loss_points(h); }
void stress_channel_sink_stalled(Harness& h) { run_channel_sink_stalled(h); }
void stress_broadcast_sink_stalled(Harness& h) { run_broadcast_sink_stalled(h); }
void stress_random_config(Config& c) { cfg_stress(c); }
void stress_random(Harness& h) { run_stress_random(h); }
