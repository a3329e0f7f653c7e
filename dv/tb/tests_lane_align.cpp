// Link tests of two ends that took different first lanes and must bring their transmit sets into line.
#include <cinttypes>
#include <memory>

#include "../../include/ysl_regs.h"
#include "tb.h"

namespace {

// REGISTERS
constexpr uint32_t CFG_ONE_OF_TWO = YSL_LANE_CFG_EN(0x3) | YSL_LANE_CFG_MIN(1) | YSL_LANE_CFG_MAX(1);
constexpr uint32_t CFG_ONE_OF_FOUR = YSL_LANE_CFG_EN(0xF) | YSL_LANE_CFG_MIN(1) | YSL_LANE_CFG_MAX(1);

enum Watched { NACK_TX, SEQ_GAP, BOND_BREAK, LINK_RESETS, NUM_WATCHED };
const int WATCHED_COUNTER[NUM_WATCHED] = {YSL_CNT_NACK_TX, YSL_CNT_SEQ_GAP, YSL_CNT_BOND_BREAK, YSL_CNT_LINK_RESETS};
const char* const WATCHED_NAME[NUM_WATCHED] = {"NACK_TX", "SEQ_GAP", "BOND_BREAK", "LINK_RESETS"};

struct Counts {
  uint32_t value[NUM_DUTS][NUM_WATCHED];
};

Counts read_counts(Harness& h) {
  Counts c;
  for (int d = 0; d < NUM_DUTS; d++)
    for (int n = 0; n < NUM_WATCHED; n++) c.value[d][n] = read_reg(h, d, YSL_REG_COUNTER(WATCHED_COUNTER[n]));
  return c;
}

// TRAFFIC
// Every channel starts a packet of 64 to 1,024 bytes about every 2,000 cycles at both ends.
void light_traffic(Harness& h) {
  PacketShape shape;
  shape.min_bytes = 64;
  shape.max_bytes = 1024;
  shape.gap_prob = 0.0;
  shape.start_prob = 0.0005;
  endless_traffic(h, shape);
}

uint64_t delivered_bytes(Harness& h, int dir) {
  uint64_t bytes = 0;
  for (int c = 0; c <= NUM_CH; c++) bytes += h.tlm.delivered[dir][c].bytes;
  return bytes;
}

// LANE WATCH
// STATUS and LANE_STATE are read in turn at each end without stopping the run, so entries into
// ACTIVE and LINK_UP are seen within a few cycles. Times are core cycles of A.
struct LaneWatch {
  Harness& h;
  std::shared_ptr<ApbOp> op[NUM_DUTS];
  bool status_next[NUM_DUTS] = {};
  uint32_t status[NUM_DUTS] = {}, states[NUM_DUTS] = {};
  bool fresh[NUM_DUTS] = {};  // both registers read since the last clear
  bool read_status[NUM_DUTS] = {}, read_states[NUM_DUTS] = {};
  int64_t active_at[NUM_DUTS][NUM_LANES];
  int64_t up_at[NUM_DUTS] = {-1, -1};
  bool seen_down[NUM_DUTS] = {};  // LINK_UP read low since the last clear
  uint32_t status_at_up[NUM_DUTS] = {};

  explicit LaneWatch(Harness& harness) : h(harness) { clear(true); }

  // LINK_UP is taken only after it has been read low, unless `down` says the link is down now.
  void clear(bool down) {
    for (int d = 0; d < NUM_DUTS; d++) {
      up_at[d] = -1;
      seen_down[d] = down;
      read_status[d] = read_states[d] = false;
      for (int i = 0; i < NUM_LANES; i++) active_at[d][i] = -1;
    }
  }

  void poll() {
    for (int d = 0; d < NUM_DUTS; d++) {
      if (op[d] && op[d]->done) {
        int64_t t = (int64_t)h.dut[0].cycles;
        if (op[d]->addr == YSL_REG_STATUS) {
          status[d] = op[d]->rdata;
          read_status[d] = true;
          if (!(status[d] & YSL_STATUS_LINK_UP)) seen_down[d] = true;
          if (up_at[d] < 0 && seen_down[d] && (status[d] & YSL_STATUS_LINK_UP)) {
            up_at[d] = t;
            status_at_up[d] = status[d];
          }
        } else {
          for (int i = 0; i < NUM_LANES; i++) {
            bool active = YSL_LANE_STATE(op[d]->rdata, i) == YSL_LS_ACTIVE;
            bool was = YSL_LANE_STATE(states[d], i) == YSL_LS_ACTIVE;
            if (active && !was) active_at[d][i] = t;
          }
          states[d] = op[d]->rdata;
          read_states[d] = true;
        }
        op[d].reset();
      }
      if (!op[d] && h.dut[d].apb.idle()) {
        op[d] = h.dut[d].apb.submit(status_next[d] ? YSL_REG_STATUS : YSL_REG_LANE_STATE, false);
        status_next[d] = !status_next[d];
      }
    }
  }

  bool both_read() const { return read_status[0] && read_status[1] && read_states[0] && read_states[1]; }

  // Lets the outstanding reads complete without starting new ones, so that other APB accesses
  // can follow.
  void finish() {
    h.run_until(
        [&] {
          for (int d = 0; d < NUM_DUTS; d++)
            if (op[d] && op[d]->done) op[d].reset();
          return !op[0] && !op[1];
        },
        200, "the last reads of the lane watch");
  }
};

// One lane carries both directions at both ends, and every other enabled lane is in STANDBY
// with phy_powerdown set at both ends.
struct Aligned {
  bool in_line = false;  // each transmit set is the other end's receive set and its own
  bool one_lane = false;
  bool others_asleep = false;
  bool ok() const { return in_line && one_lane && others_asleep; }
};

Aligned judge(Harness& h, const LaneWatch& w, int enabled) {
  Aligned a;
  int tx[NUM_DUTS], rx[NUM_DUTS];
  for (int d = 0; d < NUM_DUTS; d++) {
    tx[d] = (int)YSL_STATUS_TX_MASK(w.status[d]);
    rx[d] = (int)YSL_STATUS_RX_MASK(w.status[d]);
  }
  a.in_line = tx[0] == rx[0] && tx[1] == rx[1] && tx[0] == tx[1] && (w.status[0] & w.status[1] & YSL_STATUS_LINK_UP);
  a.one_lane = a.in_line && __builtin_popcount(tx[0]) == 1;
  a.others_asleep = a.one_lane;
  for (int d = 0; d < NUM_DUTS && a.others_asleep; d++)
    for (int i = 0; i < NUM_LANES; i++) {
      if (!((enabled >> i) & 1) || ((tx[0] >> i) & 1)) continue;
      bool powered_down = (h.dut[d].top->phy_powerdown >> i) & 1;
      if (YSL_LANE_STATE(w.states[d], i) != YSL_LS_STANDBY || !powered_down) a.others_asleep = false;
    }
  return a;
}

std::string lane_picture(Harness& h, const LaneWatch& w, int d) {
  char text[160];
  snprintf(text, sizeof text, "%s STATUS %08x (TX_MASK %x RX_MASK %x) LANE_STATE %04x phy_powerdown %x", end_name(d),
           w.status[d], YSL_STATUS_TX_MASK(w.status[d]), YSL_STATUS_RX_MASK(w.status[d]), w.states[d] & 0xFFFF,
           h.dut[d].top->phy_powerdown & 0xF);
  return text;
}

// BOUND
// From the later LINK_UP the two sets settle once the first marker has crossed (one-way delay),
// then stay out of line for 256 cycles. The moving end switches at its next frame boundary, at
// most one frame of FRAME_MAX words and its EOP words on one lane, and its marker beat crosses
// the cable. The far end sees the freed lane unused from then, and after 64 cycles of that it
// commits the lane, which the moving end has done already. Its STANDBY crosses, is taken after
// three cycles, and both ends send 64 more cycles of STANDBY before power-down.
// A lane that neither end has used since link-up waits 512 cycles instead of 64, counted from
// 64 cycles after it became ACTIVE, which may be after LINK_UP. Its STANDBY crosses, is answered
// after three cycles, and the answer crosses back before the 64-cycle flush. A margin of 128
// cycles covers the register polling and the marker beat placement.
uint64_t align_bound(const Config& c, int64_t last_active_after_up) {
  double core_ns = 1000.0 / 96.0;
  double one_way = c.delay_ns / core_ns;
  double frame = (code::FRAME_MAX + 4) * 40.0 / c.line_gbps / core_ns;
  double chain = one_way + 256 + frame + one_way + 64 + one_way + 3 + 64;
  double unused = (double)std::max<int64_t>(last_active_after_up, 0) + 64 + 512 + one_way + 3 + one_way + 64;
  return (uint64_t)(std::max(chain, unused) + 128.5);
}

constexpr uint64_t FIRST_SET_BOUND = 8192 + 4096;  // WAKE_TIMEOUT and the lane init limit
constexpr uint64_t HOLD_CYCLES = 20000;
constexpr uint64_t STUCK_WATCH = 40000;

int lowest_lane(int mask) { return mask ? __builtin_ctz(mask) : -1; }

// CASES
// Each cut stops one direction of one lane from the stimulus on, for the time given. A lane cut
// until time T at the receiving end becomes ACTIVE there about two one-way delays after T and at
// the sending end about one delay after T. Lane 1 cut B->A and lane 0 cut A->B for 64 cycles
// longer therefore come up 64 cycles minus one delay apart at A and 64 plus one delay apart at
// B, so A takes lane 0 and B lane 1 after rst_n. After a far link reset B's lanes leave standby
// or ALIGN at different times, and the same cuts make A take lane 1 and B lane 0. In both cases
// the first marker of each end reaches the other end within 64 + 64 cycles of its lane becoming
// ACTIVE there, so the lane is in use at both ends before a standby vote could take it.
struct Cut {
  int from;  // sending end
  int lanes;
  double length_ns;
};

constexpr int MAX_CUTS = 4;

struct AlignCase {
  int enabled;     // LANE_EN at both ends, LANES_MIN and LANES_MAX 1
  bool far_reset;  // CTRL.LINK_RST at B with the link up, instead of the LANE_CFG write after rst_n
  Cut cuts[MAX_CUTS];
};

bool wait_watched(Harness& h, LaneWatch& w, const std::function<bool()>& done, uint64_t limit, const char* what) {
  return h.run_until(
      [&] {
        w.poll();
        return done();
      },
      limit, what);
}

std::string cut_text(const AlignCase& k) {
  std::string text;
  for (const Cut& c : k.cuts) {
    if (!c.lanes) continue;
    text += text.empty() ? "lane" : ", lane";
    for (int i = 0; i < NUM_LANES; i++)
      if ((c.lanes >> i) & 1) text += " " + std::to_string(i);
    char part[48];
    snprintf(part, sizeof part, " %s cut for %.0f ns", c.from ? "B->A" : "A->B", c.length_ns);
    text += part;
  }
  return text;
}

void align_test(Harness& h, const AlignCase& k) {
  uint32_t lane_cfg = k.enabled == 0x3 ? CFG_ONE_OF_TWO : CFG_ONE_OF_FOUR;
  LaneWatch w(h);
  char what[256];

  // STIMULUS
  // LANE_CFG is written at both ends right after rst_n. For a far link reset the link first comes
  // up and settles on one lane, and then B writes CTRL.LINK_RST. The cuts start with the write.
  for (int d = 0; d < NUM_DUTS; d++) write_reg(h, d, YSL_REG_LANE_CFG, lane_cfg);
  light_traffic(h);
  uint32_t resets_before[NUM_DUTS] = {0, 0};
  if (k.far_reset) {
    if (!wait_watched(h, w, [&] { return w.both_read() && judge(h, w, k.enabled).ok(); }, FIRST_SET_BOUND + 4000,
                      "one lane in use and the others in standby before the far link reset"))
      return;
    w.finish();
    for (int d = 0; d < NUM_DUTS; d++) resets_before[d] = read_reg(h, d, YSL_REG_COUNTER(YSL_CNT_LINK_RESETS));
    h.tlm.expect_link_reset();
    write_reg(h, 1, YSL_REG_CTRL, YSL_CTRL_LINK_RST | YSL_CTRL_ESC_EN);
    snprintf(what, sizeof what, "CTRL.LINK_RST at B with the link up on one lane, then %s", cut_text(k).c_str());
  } else {
    snprintf(what, sizeof what, "LANE_CFG %04x after rst_n, then %s", lane_cfg, cut_text(k).c_str());
  }
  uint64_t cause = h.dut[0].cycles;
  for (const Cut& c : k.cuts)
    for (int i = 0; i < NUM_LANES; i++)
      if ((c.lanes >> i) & 1) h.cut_lane(c.from, i, h.now / 1000.0, c.length_ns, false);
  w.clear(!k.far_reset);

  // FIRST SETS
  // LINK_UP must come within WAKE_TIMEOUT and the lane init limit of the cause. TX_MASK then
  // shows the first set of each end.
  if (!wait_watched(h, w, [&] { return w.up_at[0] >= 0 && w.up_at[1] >= 0; }, FIRST_SET_BOUND,
                    "LINK_UP at both ends"))
    return;
  auto all_active = [&] {
    for (int d = 0; d < NUM_DUTS; d++)
      for (int i = 0; i < NUM_LANES; i++)
        if (((k.enabled >> i) & 1) && w.active_at[d][i] < 0) return false;
    return true;
  };
  uint64_t settle_end = h.dut[0].cycles + 200;
  while (!all_active() && h.dut[0].cycles < settle_end && !h.failed()) {
    h.step();
    w.poll();
  }
  int first[NUM_DUTS];
  for (int d = 0; d < NUM_DUTS; d++) {
    first[d] = (int)YSL_STATUS_TX_MASK(w.status_at_up[d]);
    printf("FIRST SET %s: LINK_UP %" PRId64 " cycles after %s, STATUS %08x (TX_MASK %x RX_MASK %x); lanes ACTIVE at",
           end_name(d), w.up_at[d] - (int64_t)cause, what, w.status_at_up[d], first[d],
           YSL_STATUS_RX_MASK(w.status_at_up[d]));
    for (int i = 0; i < NUM_LANES; i++)
      if ((k.enabled >> i) & 1) printf(" %d:%" PRId64, i, w.active_at[d][i] < 0 ? -1 : w.active_at[d][i] - (int64_t)cause);
    printf("\n");
  }
  if (first[0] == first[1] || __builtin_popcount(first[0]) != 1 || __builtin_popcount(first[1]) != 1) {
    h.error("set-up: %s did not give two different one-lane first sets (TX_MASK at LINK_UP: A %x, B %x), so the "
            "case of the test was not reached",
            what, first[0], first[1]);
    return;
  }
  w.finish();
  uint64_t fresh[NUM_DUTS] = {h.line[0].fresh_starts, h.line[1].fresh_starts};
  Counts at_up = read_counts(h);

  // ALIGNMENT
  // Sets of one size that differ are out of line, and the end whose mask is the larger number
  // moves to the far end's lane, so both ends must end on the lower of the two first lanes.
  int expected_lane = lowest_lane(first[0] | first[1]);
  int64_t later_up = std::max(w.up_at[0], w.up_at[1]);
  int64_t last_active = later_up;
  for (int d = 0; d < NUM_DUTS; d++)
    for (int i = 0; i < NUM_LANES; i++)
      if ((k.enabled >> i) & 1)
        last_active = std::max(last_active, w.active_at[d][i] < 0 ? (int64_t)h.dut[0].cycles : w.active_at[d][i]);
  uint64_t bound = align_bound(h.cfg, last_active - later_up);
  w.clear(true);
  w.up_at[0] = w.up_at[1] = 0;
  bool aligned = false;
  while (!h.failed() && h.dut[0].cycles < (uint64_t)later_up + bound) {
    h.step();
    w.poll();
    if (w.both_read() && judge(h, w, k.enabled).ok()) {
      aligned = true;
      break;
    }
  }
  if (!aligned) {
    // The state at the bound is reported after a further watch, which shows whether the two
    // ends ever come into line by themselves.
    std::string at_bound = lane_picture(h, w, 0) + "; " + lane_picture(h, w, 1);
    uint64_t until = h.dut[0].cycles + STUCK_WATCH;
    while (!h.failed() && h.dut[0].cycles < until && !(w.both_read() && judge(h, w, k.enabled).ok())) {
      h.step();
      w.poll();
    }
    bool late = judge(h, w, k.enabled).ok();
    std::string stuck;
    for (int d = 0; d < NUM_DUTS; d++) {
      int tx = (int)YSL_STATUS_TX_MASK(w.status[d]), rx = (int)YSL_STATUS_RX_MASK(w.status[d]);
      if (tx != rx && !(h.dut[d].top->phy_powerdown & (tx | rx))) {
        char text[96];
        snprintf(text, sizeof text, " %s sends on lanes %x and receives on lanes %x, all of them powered up.",
                 end_name(d), tx, rx);
        stuck += text;
      }
    }
    h.error("%s: both ends took different first lanes (A TX_MASK %x, B TX_MASK %x), expected both directions on lane "
            "%d with every other enabled lane in STANDBY and powered down at both ends within %" PRIu64
            " cycles of the later LINK_UP, seen at the bound %s; %s %" PRIu64 " cycles after the later LINK_UP: "
            "%s; %s.%s",
            what, first[0], first[1], expected_lane, bound, at_bound.c_str(),
            late ? "reached only" : "still not reached", h.dut[0].cycles - later_up, lane_picture(h, w, 0).c_str(),
            lane_picture(h, w, 1).c_str(), stuck.c_str());
  } else {
    printf("ALIGNMENT reached %" PRIu64 " cycles after the later LINK_UP (bound %" PRIu64 "): %s; %s\n",
           h.dut[0].cycles - later_up, bound, lane_picture(h, w, 0).c_str(), lane_picture(h, w, 1).c_str());
    int lane = lowest_lane((int)YSL_STATUS_TX_MASK(w.status[0]));
    if (lane != expected_lane)
      h.error("%s: first sets A %x and B %x, expected the end with the larger mask to move to lane %d, seen both "
              "ends on lane %d",
              what, first[0], first[1], expected_lane, lane);

    // The aligned state must then hold under light traffic with LANES_MAX 1.
    uint32_t held[NUM_DUTS] = {w.status[0] & 0xFF1, w.status[1] & 0xFF1};
    uint64_t until = h.dut[0].cycles + HOLD_CYCLES;
    bool left = false;
    while (!h.failed() && h.dut[0].cycles < until) {
      h.step();
      w.poll();
      if (left) continue;
      Aligned a = judge(h, w, k.enabled);
      if (!a.ok() || (w.status[0] & 0xFF1) != held[0] || (w.status[1] & 0xFF1) != held[1]) {
        left = true;
        h.error("%s: the aligned lane %d was left %" PRIu64 " cycles after it was reached, with light traffic and "
                "LANES_MAX 1: %s; %s",
                what, lane, HOLD_CYCLES - (until - h.dut[0].cycles), lane_picture(h, w, 0).c_str(),
                lane_picture(h, w, 1).c_str());
      }
    }
  }

  // DELIVERY AND COUNTS
  // Every packet is delivered exactly. The switch onto the far end's lane is a planned one with a
  // marker beat, so from LINK_UP on no NACK, gap, break or link reset is counted.
  w.finish();
  h.stop_sources();
  h.drain(300000);
  Counts at_end = read_counts(h);
  for (int d = 0; d < NUM_DUTS; d++) {
    for (int n = 0; n < NUM_WATCHED; n++)
      if (at_end.value[d][n] != at_up.value[d][n])
        h.error("%s: %s %s moved by %u between LINK_UP and the end of the run, expected 0", what, end_name(d),
                WATCHED_NAME[n], at_end.value[d][n] - at_up.value[d][n]);
    uint32_t resets = at_end.value[d][LINK_RESETS] - resets_before[d];
    if (resets != (k.far_reset ? 1u : 0u))
      h.error("%s: %s LINK_RESETS moved by %u from the stimulus, expected %u", what, end_name(d), resets,
              k.far_reset ? 1u : 0u);
    if (h.line[d].fresh_starts != fresh[d])
      h.error("%s: %s sent fresh INIT words again %" PRIu64 " times after LINK_UP", what, end_name(d),
              h.line[d].fresh_starts - fresh[d]);
    printf("LANE_DOWN %s:", end_name(d));
    for (int i = 0; i < NUM_LANES; i++) printf(" %u", read_reg(h, d, YSL_REG_LANE_DOWN(i)));
    printf("\n");
  }
}

// TABLE
struct AlignTest {
  const char* name;
  void (*configure)(Config&);
  AlignCase k;
};

void cfg_align(Config& c) { c.max_cycles = 600000; }

// 2.5 Gb/s lanes and a 753 ns round trip
void cfg_align_slow(Config& c) {
  c.max_cycles = 600000;
  c.line_gbps = 2.5;
  c.delay_ns = 376.5;
}

// Lane 1 B->A is cut until well after the lanes would have come up, lane 0 A->B for 667 ns
// (64 core cycles) longer. Lanes 2 and 3 of a four-lane case are cut both ways 1,000 ns longer
// than lane 0, so that they come up last and are no first set.
const AlignTest ALIGN_TESTS[] = {
    {"first_lanes_differ_6g25", cfg_align, {0x3, false, {{1, 0x2, 2500.0}, {0, 0x1, 3167.0}}}},
    {"first_lanes_differ_power_up", cfg_align_slow, {0x3, false, {{1, 0x2, 2500.0}, {0, 0x1, 3167.0}}}},
    {"first_lanes_differ_four_lanes", cfg_align,
     {0xF, false, {{1, 0x2, 2500.0}, {0, 0x1, 3167.0}, {0, 0xC, 4167.0}, {1, 0xC, 4167.0}}}},
    {"first_lanes_differ_far_reset", cfg_align, {0x3, true, {{1, 0x2, 2500.0}, {0, 0x1, 3167.0}}}},
};

const AlignTest* find_align_test(const std::string& name) {
  for (const AlignTest& t : ALIGN_TESTS)
    if (name == t.name) return &t;
  return nullptr;
}

}  // namespace

void align_test_configure(Config& c) {
  if (const AlignTest* t = find_align_test(c.test)) t->configure(c);
}

void align_test_run(Harness& h) {
  const AlignTest* t = find_align_test(h.cfg.test);
  if (!t) {
    h.error("no lane alignment test named %s", h.cfg.test.c_str());
    return;
  }
  align_test(h, t->k);
}
