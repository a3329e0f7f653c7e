// Link tests of a lane whose far end powers down soon after answering STANDBY, and of lane losses before standby.
#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <limits>

#include "../../include/ysl_regs.h"
#include "tb.h"

namespace {

constexpr ps_t NEVER = std::numeric_limits<ps_t>::max() / 4;
constexpr uint32_t CFG_ONE_OF_TWO = YSL_LANE_CFG_EN(3) | YSL_LANE_CFG_MIN(1) | YSL_LANE_CFG_MAX(1);
constexpr uint32_t CFG_TWO_OF_TWO = YSL_LANE_CFG_EN(3) | YSL_LANE_CFG_MIN(2) | YSL_LANE_CFG_MAX(2);
constexpr uint32_t CFG_FOUR_OF_FOUR = YSL_LANE_CFG_EN(0xF) | YSL_LANE_CFG_MIN(4) | YSL_LANE_CFG_MAX(4);
constexpr uint32_t CFG_ONE_OF_THREE = YSL_LANE_CFG_EN(0xE) | YSL_LANE_CFG_MIN(1) | YSL_LANE_CFG_MAX(1);
const double RATES[] = {3.125, 5.0, 6.25};

// REGISTERS
uint32_t lane_state(Harness& h, int d, int lane) { return YSL_LANE_STATE(read_reg(h, d, YSL_REG_LANE_STATE), lane); }

struct Counts {
  uint32_t counter[YSL_NUM_COUNTERS];
  uint32_t lane_down[NUM_LANES];
};

Counts counts(Harness& h, int d) {
  Counts c;
  for (int n = 0; n < YSL_NUM_COUNTERS; n++) c.counter[n] = read_reg(h, d, YSL_REG_COUNTER(n));
  for (int i = 0; i < NUM_LANES; i++) c.lane_down[i] = read_reg(h, d, YSL_REG_LANE_DOWN(i));
  return c;
}

const char* const LINE_FAULTS[] = {"NACK_TX", "CRC_ERR", "FRAMING_ERR", "SEQ_GAP", "LINK_RESETS", "BOND_BREAK"};
const int LINE_FAULT_COUNTERS[] = {YSL_CNT_NACK_TX, YSL_CNT_CRC_ERR, YSL_CNT_FRAMING_ERR, YSL_CNT_SEQ_GAP,
                                   YSL_CNT_LINK_RESETS, YSL_CNT_BOND_BREAK};

void print_counts(const char* label, int d, const Counts& c) {
  printf("COUNTS %s %s:", label, end_name(d));
  for (int n = 0; n < 6; n++) printf(" %s %u", LINE_FAULTS[n], c.counter[LINE_FAULT_COUNTERS[n]]);
  for (int i = 0; i < NUM_LANES; i++) printf(" LANE_DOWN[%d] %u", i, c.lane_down[i]);
  printf("\n");
}

// Lane 1 is used by neither lane set in these cases, so nothing on it may reach the frame layer.
void expect_no_line_fault(Harness& h, const char* label, int d, const Counts& before, const Counts& after) {
  for (int n = 0; n < 6; n++) {
    int counter = LINE_FAULT_COUNTERS[n];
    if (after.counter[counter] != before.counter[counter])
      h.error("%s: %s %s moved by %u, expected no change on a clean line", label, end_name(d), LINE_FAULTS[n],
              after.counter[counter] - before.counter[counter]);
  }
}

// LINE
bool lane_word(uint32_t word, uint8_t k, uint8_t type) {
  return k == 0x1 && (word & 0xFF) == code::KS_LANE && ((word >> 8) & 0xFF) == type;
}

uint32_t fill_word(int lane) {
  return (uint32_t)code::KS_LANE | ((uint32_t)code::LW_FILL << 8) | ((uint32_t)lane << 24);
}

ps_t one_way_ps(Harness& h, int from, int lane) { return (ps_t)((h.cfg.delay_ns + h.cfg.skew_ns[from][lane]) * 1000.0); }

ps_t core_cycles_ps(Harness& h, double cycles) { return (ps_t)(cycles * h.dut[0].clk.period_ps); }

double cycles_since(Harness& h, ps_t t) { return (h.now - t) / h.dut[0].clk.period_ps; }

bool masks_are(Harness& h, int mask) {
  for (int d = 0; d < NUM_DUTS; d++) {
    uint32_t status = read_reg(h, d, YSL_REG_STATUS);
    if (!(status & YSL_STATUS_LINK_UP) || (int)YSL_STATUS_TX_MASK(status) != mask ||
        (int)YSL_STATUS_RX_MASK(status) != mask)
      return false;
  }
  return true;
}

void report_lanes(Harness& h, const char* what) {
  for (int d = 0; d < NUM_DUTS; d++)
    printf("LANES %s %s: STATUS %08x LANE_STATE %04x phy_powerdown %x\n", what, end_name(d),
           read_reg(h, d, YSL_REG_STATUS), read_reg(h, d, YSL_REG_LANE_STATE), h.dut[d].top->phy_powerdown & 0xF);
}

// Every channel starts a packet of 64 to 1,024 bytes about every 2,000 cycles, so one lane
// carries the link and the others are left to sleep.
void light_traffic(Harness& h) {
  PacketShape shape;
  shape.min_bytes = 64;
  shape.max_bytes = 1024;
  shape.gap_prob = 0.0;
  shape.start_prob = 0.0005;
  endless_traffic(h, shape);
}

// Every channel saturated both ways with 64- to 2,048-byte packets
void saturate(Harness& h) {
  PacketShape shape;
  shape.min_bytes = 64;
  shape.max_bytes = 2048;
  shape.gap_prob = 0.0;
  endless_traffic(h, shape);
}

void finish(Harness& h, const uint64_t fresh[NUM_DUTS]) {
  h.stop_sources();
  h.drain(300000);
  for (int d = 0; d < NUM_DUTS; d++)
    if (h.line[d].fresh_starts != fresh[d])
      h.error("%s started a link reset (fresh INIT words on the line, %" PRIu64 " times)", end_name(d),
              h.line[d].fresh_starts - fresh[d]);
}

struct Unhook {
  Harness& h;
  ~Unhook() {
    for (int d = 0; d < NUM_DUTS; d++)
      for (int i = 0; i < NUM_LANES; i++) h.wire[d][i].tamper = nullptr;
  }
};

// SHORT STANDBY ANSWER
// LANE_EN 0x3 with LANES_MIN and LANES_MAX 1 at both ends from power-up, so the link runs on
// lane 0 and lane 1 goes to standby. The two ends start STANDBY on lane 1 on their own timers,
// within a one-way delay of each other, so the line from B is made to look like a far end that
// answers and then powers down early. B's words on lane 1 are replaced by FILL (which A deletes)
// until B has seen A's first STANDBY for RECEIPT_CYCLES of its core cycles at its PHY, as a far
// end that answers after three cycles would. Of the STANDBY words B sends from then on,
// the first `passed` reach A and the B->A signal of lane 1 goes right after them, with A's
// recovered clock stopped. The rest of a lane clock cycle after the last word let through is
// replaced by FILL too, so exactly `passed` STANDBY words reach A. The cut lasts until B has
// powered lane 1 down itself, so A never sees the signal come back. When B powers lane 1 down
// on its own before that, its own power-down ends the answer and fewer words reach A.
// A far end may power down once it has both sent and received STANDBY, so whatever `passed`
// is, A's lane 1 must go to STANDBY without leaving for ALIGN, LANE_DOWN[1] and
// IRQ_STATUS.LANE_DOWN must stay clear at both ends, A must not wake lane 1 afterwards, and
// the link must carry on on lane 0 with no fault counted and exact delivery.
constexpr double RECEIPT_CYCLES = 3.0;
constexpr double STANDBY_BOUND = 200.0;  // signal gone at A to lane 1 in STANDBY
constexpr uint64_t WATCH_CYCLES = 20000;  // after the cut, for a wake of lane 1

void cfg_short_answer(Config& c) {
  c.line_gbps = RATES[(c.seed / 3) % 3];
  c.delay_ns = 264.0 + (double)((c.seed * 7919) % 390);
  c.max_cycles = 250000;
}

void run_short_answer(Harness& h, int passed) {
  for (int d = 0; d < NUM_DUTS; d++) write_reg(h, d, YSL_REG_LANE_CFG, CFG_ONE_OF_TWO);
  light_traffic(h);
  printf("SETUP %.3f Gb/s, round trip %.0f ns, B lets %d of its STANDBY words on lane 1 through to A\n",
         h.cfg.line_gbps, 2 * h.cfg.delay_ns, passed);

  ps_t a_first = -1, b_first = -1, received_at_b = -1, cut_from = -1;
  uint64_t a_standby = 0, b_standby = 0, b_hidden = 0, b_through = 0, a_init_after_cut = 0;
  ps_t last_b_call = -1;
  int b_index = 0;
  bool fill_rest = false;
  LaneWire& back = h.wire[1][1];
  h.wire[0][1].tamper = [&](uint32_t& word, uint8_t& k) {
    if (lane_word(word, k, code::LW_STANDBY)) {
      if (a_first < 0) {
        a_first = h.now;
        received_at_b = h.now + one_way_ps(h, 0, 1) + (ps_t)(RECEIPT_CYCLES * h.dut[1].clk.period_ps);
      }
      a_standby++;
    }
    if (cut_from >= 0 && h.now >= cut_from && lane_word(word, k, code::LW_INIT1)) a_init_after_cut++;
    return false;
  };
  back.tamper = [&](uint32_t& word, uint8_t& k) {
    b_index = h.now == last_b_call ? b_index + 1 : 0;
    last_b_call = h.now;
    if (fill_rest) {
      fill_rest = false;
      word = fill_word(1);
      k = 0x1;
      return true;
    }
    if (cut_from >= 0 || !lane_word(word, k, code::LW_STANDBY)) return false;
    if (b_first < 0) b_first = h.now;
    b_standby++;
    if (received_at_b < 0 || h.now < received_at_b) {
      b_hidden++;
      word = fill_word(1);
      return true;
    }
    ps_t arrival = h.now + one_way_ps(h, 1, 1);
    if ((int)b_through == passed) {
      cut_from = arrival;  // this lane clock cycle is lost whole
    } else if ((int)++b_through == passed) {
      cut_from = arrival + (ps_t)(h.dut[1].tx_clk.period_ps + 0.5);
      fill_rest = b_index == 0;
    }
    if (cut_from >= 0) {
      back.cut_from = cut_from;
      back.cut_until = NEVER;
      back.drop_ready = false;
    }
    return false;
  };
  Unhook unhook{h};

  // Counters start at zero after rst_n, and the hooks are in place from the first word.
  Counts before[NUM_DUTS] = {};
  bool own_power_down = false;
  auto reached = [&] {
    if (cut_from < 0 && b_first >= 0 && h.phy[1].powerdown[1]) {
      own_power_down = true;
      cut_from = h.now + one_way_ps(h, 1, 1);
    }
    return cut_from >= 0 && h.now >= cut_from;
  };
  if (!h.run_until(reached, 60000, "B's STANDBY on lane 1 and the cut")) {
    printf("STANDBY words on lane 1: A %" PRIu64 ", B %" PRIu64 "\n", a_standby, b_standby);
    report_lanes(h, "without the case");
    return;
  }
  ps_t cut = h.now;
  uint64_t fresh[NUM_DUTS] = {h.line[0].fresh_starts, h.line[1].fresh_starts};
  printf("CASE A's first STANDBY on lane 1 sent %.0f cycles before the cut reached A; B began STANDBY %.0f cycles "
         "%s it had received A's; %" PRIu64 " early STANDBY words of B replaced by FILL, %" PRIu64 " reach A; the "
         "signal went %s\n",
         cycles_since(h, a_first), std::fabs((double)(b_first - received_at_b)) / h.dut[0].clk.period_ps,
         b_first >= received_at_b ? "after" : "before", b_hidden, b_through,
         own_power_down ? "with B's own power-down, before the cut" : "with the cut");
  if (a_first < 0 || a_first >= cut) h.error("case not reached: A had sent no STANDBY on lane 1 when its signal went");
  if ((int)b_through > passed)
    h.error("case not reached: %" PRIu64 " STANDBY words of B reached A, the case lets %d through", b_through, passed);
  if (!masks_are(h, 0x1)) {
    h.error("case not reached: the link is not up on lane 0 at both ends when lane 1 goes to standby");
    report_lanes(h, "at the cut");
  }

  // A's lane 1 after the cut, until B has powered down and the cut ends
  bool seen_align = false, seen_standby = false, b_down = false;
  ps_t standby_at = -1;
  uint32_t last_state = YSL_LS_ACTIVE;
  auto follow = [&] {
    if (!b_down && h.phy[1].powerdown[1]) {
      b_down = true;
      back.cut_until = h.now + one_way_ps(h, 1, 1) + 200000;
      if (!own_power_down) printf("B powered lane 1 down %.0f cycles after the cut reached A\n", cycles_since(h, cut));
    }
    uint32_t state = lane_state(h, 0, 1);
    if (state != last_state)
      printf("LANE 1 at A: state %u %.0f cycles after the cut\n", state, cycles_since(h, cut));
    last_state = state;
    if (!seen_standby && state == YSL_LS_ALIGN) seen_align = true;
    if (!seen_standby && state == YSL_LS_STANDBY) {
      seen_standby = true;
      standby_at = h.now;
    }
    return seen_standby && b_down;
  };
  if (!h.run_until(follow, 4000, "lane 1 in STANDBY at A and powered down at B")) {
    if (!b_down) back.cut_until = h.now;
    report_lanes(h, "after the cut");
  }
  if (seen_align)
    h.error("stimulus: A sent STANDBY on lane 1, B answered with %d STANDBY words and its signal went; expected "
            "lane 1 at A to go to STANDBY; seen: it went to ALIGN",
            (int)b_through);
  else if (!seen_standby)
    h.error("stimulus: A sent STANDBY on lane 1, B answered with %d STANDBY words and its signal went; expected "
            "lane 1 at A in STANDBY; seen: state %u 4,000 cycles later",
            (int)b_through, last_state);
  else if ((standby_at - cut) / h.dut[0].clk.period_ps > STANDBY_BOUND)
    h.error("lane 1 at A reached STANDBY %.0f cycles after its signal went, expected within %.0f",
            (standby_at - cut) / h.dut[0].clk.period_ps, STANDBY_BOUND);
  if (!b_down) h.error("B never powered lane 1 down after sending and receiving STANDBY on it");

  // no wake of lane 1 afterwards
  bool a_lane_on = !h.phy[0].powerdown[1];
  uint64_t a_power_ups = 0;
  uint64_t watch_end = h.dut[0].cycles + WATCH_CYCLES;
  h.run_until([&] {
    bool on = !h.phy[0].powerdown[1];
    if (seen_standby && on && !a_lane_on) a_power_ups++;
    a_lane_on = on;
    return h.dut[0].cycles >= watch_end;
  }, WATCH_CYCLES + 100, "the watch after the cut");
  for (int d = 0; d < NUM_DUTS; d++) {
    Counts after = counts(h, d);
    uint32_t irq = read_reg(h, d, YSL_REG_IRQ_STATUS);
    uint32_t state = lane_state(h, d, 1);
    print_counts("after the watch", d, after);
    printf("%s after the watch: lane 1 state %u, IRQ_STATUS %02x\n", end_name(d), state, irq);
    if (after.lane_down[1] != before[d].lane_down[1])
      h.error("stimulus: B answered A's STANDBY on lane 1 with %d words and powered down; expected LANE_DOWN[1] +0 "
              "at %s; seen +%u",
              (int)b_through, end_name(d), after.lane_down[1] - before[d].lane_down[1]);
    if (irq & YSL_IRQ_LANE_DOWN)
      h.error("stimulus: B answered A's STANDBY on lane 1 with %d words and powered down; expected "
              "IRQ_STATUS.LANE_DOWN clear at %s; seen set",
              (int)b_through, end_name(d));
    if (state != YSL_LS_STANDBY)
      h.error("%s lane 1 is in state %u %" PRIu64 " cycles after the case, expected STANDBY", end_name(d), state,
              WATCH_CYCLES);
    expect_no_line_fault(h, "lane 1 to standby", d, before[d], after);
  }
  if (a_power_ups || a_init_after_cut)
    h.error("stimulus: lane 1 to standby at both ends; expected no wake of lane 1 by A; seen %" PRIu64
            " power-ups of A's lane 1 PHY and %" PRIu64 " INIT1 words from A after the cut",
            a_power_ups, a_init_after_cut);
  if (!masks_are(h, 0x1)) {
    h.error("the lane sets are not lane 0 at both ends after the case");
    report_lanes(h, "after the watch");
  }
  finish(h, fresh);
}

// LOSS BEFORE STANDBY
// A lane that has not sent STANDBY and loses its signal has been lost: it leaves ACTIVE for
// ALIGN, LANE_DOWN counts it once and IRQ_STATUS.LANE_DOWN is set. Two cases, each a cut of
// B->A lane 1 for CUT_NS with the registers read at A during the cut, LOSS_READ cycles after
// the signal went (the lane has no signal then, so it stays in ALIGN):
// - LANES 1..1, lane 1 just ACTIVE at A and idle, before any STANDBY could be committed (a lane
//   must be ACTIVE for 64 cycles and unused for 64 more before it sends STANDBY);
// - LANES 2..2, lane 1 in the lane set with every channel saturated. Failover and retry must
//   then bring the link back to both lanes with exact delivery and no link reset.
constexpr double CUT_NS = 8000.0;
constexpr uint64_t LOSS_READ = 200;
constexpr double IDLE_CUT_DELAY = 20.0;  // cycles after ACTIVE is seen at A

void cfg_loss_before_standby(Config& c) {
  c.line_gbps = RATES[c.seed % 3];
  c.delay_ns = 264.0 + (double)((c.seed * 7919) % 390);
  c.max_cycles = 300000;
}

bool lost_as_loss(Harness& h, const char* label, ps_t cut, uint64_t a_standby_sent, const Counts& before) {
  bool seen_standby = false;
  uint64_t read_at = h.dut[0].cycles + LOSS_READ;
  h.run_until([&] {
    uint32_t state = lane_state(h, 0, 1);
    seen_standby |= state == YSL_LS_STANDBY;
    return h.dut[0].cycles >= read_at;
  }, LOSS_READ + 100, "the read during the cut");
  uint32_t state = lane_state(h, 0, 1);
  uint32_t downs = read_reg(h, 0, YSL_REG_LANE_DOWN(1));
  uint32_t irq = read_reg(h, 0, YSL_REG_IRQ_STATUS);
  printf("LOSS %s: A lane 1 state %u, LANE_DOWN[1] +%u, IRQ_STATUS %02x, %.0f cycles after the signal went; "
         "STANDBY words sent by A on lane 1 before the cut %" PRIu64 "\n",
         label, state, downs - before.lane_down[1], irq, cycles_since(h, cut), a_standby_sent);
  if (a_standby_sent) {
    h.error("case not reached (%s): A had sent STANDBY on lane 1 before the cut", label);
    return false;
  }
  if (seen_standby || state != YSL_LS_ALIGN)
    h.error("stimulus: B->A lane 1 cut (%s, no STANDBY sent); expected lane 1 at A in ALIGN; seen state %u%s", label,
            state, seen_standby ? ", STANDBY on the way" : "");
  if (downs - before.lane_down[1] != 1)
    h.error("stimulus: B->A lane 1 cut (%s, no STANDBY sent); expected LANE_DOWN[1] +1 at A; seen +%u", label,
            downs - before.lane_down[1]);
  if (!(irq & YSL_IRQ_LANE_DOWN))
    h.error("stimulus: B->A lane 1 cut (%s, no STANDBY sent); expected IRQ_STATUS.LANE_DOWN set at A; seen clear",
            label);
  return true;
}

void run_loss_before_standby(Harness& h) {
  for (int d = 0; d < NUM_DUTS; d++) write_reg(h, d, YSL_REG_LANE_CFG, CFG_ONE_OF_TWO);
  light_traffic(h);
  printf("SETUP %.3f Gb/s, round trip %.0f ns\n", h.cfg.line_gbps, 2 * h.cfg.delay_ns);
  uint64_t a_standby = 0;
  h.wire[0][1].tamper = [&](uint32_t& word, uint8_t& k) {
    if (lane_word(word, k, code::LW_STANDBY)) a_standby++;
    return false;
  };
  Unhook unhook{h};
  LaneWire& back = h.wire[1][1];
  uint32_t resets[NUM_DUTS] = {};

  // idle lane, just ACTIVE
  auto ready = [&] {
    return lane_state(h, 0, 1) == YSL_LS_ACTIVE &&
           (read_reg(h, 0, YSL_REG_STATUS) & read_reg(h, 1, YSL_REG_STATUS) & YSL_STATUS_LINK_UP);
  };
  if (!h.run_until(ready, 30000, "lane 1 ACTIVE at A with the link up at both ends")) return;
  uint64_t fresh[NUM_DUTS] = {h.line[0].fresh_starts, h.line[1].fresh_starts};
  Counts before = counts(h, 0);  // a few hundred cycles, still before any STANDBY can be committed
  for (int d = 0; d < NUM_DUTS; d++) resets[d] = read_reg(h, d, YSL_REG_COUNTER(YSL_CNT_LINK_RESETS));
  ps_t cut = h.now + core_cycles_ps(h, IDLE_CUT_DELAY);
  back.cut_from = cut;
  back.cut_until = cut + (ps_t)(CUT_NS * 1000.0);
  back.drop_ready = false;
  uint64_t standby_before_cut = 0;
  h.run_until([&] { return h.now >= cut; }, 1000, "the cut");
  standby_before_cut = a_standby;
  printf("CASE idle lane: cut reaches A in A cycle %" PRIu64 "\n", h.dut[0].cycles);
  lost_as_loss(h, "idle lane 1 not committed", cut, standby_before_cut, before);

  // lane in the set
  h.run_until([&] { return h.now >= back.cut_until; }, 4000, "the end of the cut");
  for (int d = 0; d < NUM_DUTS; d++) write_reg(h, d, YSL_REG_LANE_CFG, CFG_TWO_OF_TWO);
  saturate(h);
  if (!h.run_until([&] { return masks_are(h, 0x3); }, 40000, "lane set 3 at both ends")) {
    report_lanes(h, "before the cut in the set");
    return;
  }
  h.run_cycles(2000);
  write_reg(h, 0, YSL_REG_IRQ_STATUS, YSL_IRQ_LANE_DOWN);
  before = counts(h, 0);
  a_standby = 0;
  cut = h.now + core_cycles_ps(h, 10);
  back.cut_from = cut;
  back.cut_until = cut + (ps_t)(CUT_NS * 1000.0);
  h.run_until([&] { return h.now >= cut; }, 1000, "the cut");
  standby_before_cut = a_standby;
  printf("CASE lane in the set: cut reaches A in A cycle %" PRIu64 "\n", h.dut[0].cycles);
  lost_as_loss(h, "lane 1 in the set", cut, standby_before_cut, before);
  h.run_until([&] { return h.now >= back.cut_until; }, 4000, "the end of the cut");
  if (!h.run_until([&] { return masks_are(h, 0x3); }, 40000, "lane set 3 at both ends after the loss"))
    report_lanes(h, "after the loss");
  for (int d = 0; d < NUM_DUTS; d++) {
    uint32_t now_resets = read_reg(h, d, YSL_REG_COUNTER(YSL_CNT_LINK_RESETS));
    if (now_resets != resets[d]) h.error("%s LINK_RESETS moved by %u over the two losses", end_name(d), now_resets - resets[d]);
  }
  finish(h, fresh);
}

// START-UP WITHOUT LANE LOSSES
// Two instances from power-up with no hook on the line, at both ends either LANE_CFG 0x404F
// (four lanes, LANES_MIN and LANES_MAX 4) at 3.125 Gb/s and a 1,463 ns round trip, or LANE_EN
// 0xE with one lane (0x101E) at the rates and round trips of the standby cases. Light traffic
// runs throughout. On a clean line no lane may leave ACTIVE for ALIGN, so LANE_DOWN stays 0 on
// every lane at both ends and IRQ_STATUS.LANE_DOWN stays clear, no receiver may see an error, so
// NACK_TX, CRC_ERR, FRAMING_ERR, SEQ_GAP and BOND_BREAK stay 0, and no link reset follows.
//
// The four-lane set must be reached at both ends within FOUR_LANE_BOUND cycles of the later of
// link-up at both ends and all four lanes ACTIVE at both ends. That is the sum of the 64 cycles a
// lane is ACTIVE before a marker may name it, the LREQ and the marker beat crossing the line once
// each, a frame boundary at each end (at most one 64-word frame with its SDF, EOP and EDF words on
// one lane), and 128 cycles for the control-word slot and the pipelines at the two ends.
constexpr double FRAME_WORDS = 70.0;

// Lane skew by seed, within the deskew range of 16 words per lane at the rate
void skew_by_seed(Config& c) {
  std::mt19937_64 rng(c.seed * 0x51ED27ull + 3);
  const double limit = 12.0 * 40.0 / c.line_gbps;
  for (int d = 0; d < NUM_DUTS; d++)
    for (int i = 0; i < NUM_LANES; i++) c.skew_ns[d][i] = c.seed > 1 ? limit * (double)(rng() % 1000) / 1000.0 : 0.0;
}

void cfg_four_lanes_start(Config& c) {
  c.line_gbps = 3.125;
  c.delay_ns = 731.5;
  c.max_cycles = 200000;
  skew_by_seed(c);
}

void cfg_three_lanes_start(Config& c) {
  c.line_gbps = RATES[c.seed % 3];
  c.delay_ns = 264.0 + (double)((c.seed * 7919) % 390);
  c.max_cycles = 200000;
  skew_by_seed(c);
}

void start_without_loss(Harness& h, bool four) {
  const uint32_t cfg = four ? CFG_FOUR_OF_FOUR : CFG_ONE_OF_THREE;
  for (int d = 0; d < NUM_DUTS; d++) write_reg(h, d, YSL_REG_LANE_CFG, cfg);
  light_traffic(h);
  const double words_per_cycle = h.cfg.line_gbps * 1e9 / 40.0 / 96e6;
  const double one_way = h.cfg.delay_ns / h.core_period_ns(0);
  const double bound = 64.0 + 2.0 * one_way + 2.0 * FRAME_WORDS / words_per_cycle + 128.0;
  printf("SETUP LANE_CFG %04x at both ends, %.3f Gb/s, round trip %.0f ns\n", cfg, h.cfg.line_gbps,
         2 * h.cfg.delay_ns);
  if (four) printf("BOUND four-lane set within %.0f cycles of link-up with every lane ACTIVE\n", bound);

  uint64_t up_at = 0, active_at = 0, set_at = 0;
  const int enabled = four ? 0xF : 0xE;
  auto poll = [&] {
    uint32_t status[NUM_DUTS], states[NUM_DUTS];
    for (int d = 0; d < NUM_DUTS; d++) {
      status[d] = read_reg(h, d, YSL_REG_STATUS);
      states[d] = read_reg(h, d, YSL_REG_LANE_STATE);
    }
    if (!up_at && (status[0] & status[1] & YSL_STATUS_LINK_UP)) up_at = h.dut[0].cycles;
    bool all_active = true;
    for (int d = 0; d < NUM_DUTS; d++)
      for (int i = 0; i < NUM_LANES; i++)
        if (((enabled >> i) & 1) && YSL_LANE_STATE(states[d], i) != YSL_LS_ACTIVE) all_active = false;
    if (!active_at && all_active) active_at = h.dut[0].cycles;
    if (!four) return up_at != 0;
    bool full = true;
    for (int d = 0; d < NUM_DUTS; d++)
      full &= (status[d] & YSL_STATUS_LINK_UP) && YSL_STATUS_TX_MASK(status[d]) == 0xF &&
              YSL_STATUS_RX_MASK(status[d]) == 0xF;
    if (full && !set_at) set_at = h.dut[0].cycles;
    return set_at != 0;
  };
  bool reached = h.run_until(poll, 60000, four ? "the four-lane set at both ends" : "link-up at both ends");
  printf("START link up at both ends in A cycle %" PRIu64 ", every enabled lane ACTIVE at both ends in %" PRIu64
         "%s\n", up_at, active_at, four ? "" : " (0 if never at once)");
  if (four && reached) {
    uint64_t from = std::max(up_at, active_at);
    printf("START four-lane set at both ends in A cycle %" PRIu64 ", %" PRIu64 " cycles after link-up with every "
           "lane ACTIVE\n", set_at, set_at - from);
    if (active_at && (double)(set_at - from) > bound)
      h.error("stimulus: LANE_CFG 0x404F at both ends from power-up, clean line; expected the four-lane set within "
              "%.0f cycles of link-up with every lane ACTIVE; seen %" PRIu64,
              bound, set_at - from);
  }
  if (!reached) report_lanes(h, "at the limit");
  uint64_t fresh[NUM_DUTS] = {h.line[0].fresh_starts, h.line[1].fresh_starts};
  h.run_cycles(30000);
  report_lanes(h, "30,000 cycles after the start");
  for (int d = 0; d < NUM_DUTS; d++) {
    Counts now = counts(h, d);
    uint32_t irq = read_reg(h, d, YSL_REG_IRQ_STATUS);
    print_counts("after the start", d, now);
    for (int i = 0; i < NUM_LANES; i++)
      if (now.lane_down[i])
        h.error("stimulus: LANE_CFG %04x at both ends from power-up, clean line; expected LANE_DOWN[%d] 0 at %s; "
                "seen %u", cfg, i, end_name(d), now.lane_down[i]);
    if (irq & YSL_IRQ_LANE_DOWN)
      h.error("stimulus: LANE_CFG %04x at both ends from power-up, clean line; expected IRQ_STATUS.LANE_DOWN clear "
              "at %s; seen set", cfg, end_name(d));
    for (int n = 0; n < 6; n++)
      if (now.counter[LINE_FAULT_COUNTERS[n]])
        h.error("stimulus: LANE_CFG %04x at both ends from power-up, clean line; expected %s 0 at %s; seen %u", cfg,
                LINE_FAULTS[n], end_name(d), now.counter[LINE_FAULT_COUNTERS[n]]);
  }
  if (four && !masks_are(h, 0xF)) h.error("the lane sets are not all four lanes at both ends at the end of the run");
  if (!four) {
    uint32_t status[NUM_DUTS] = {read_reg(h, 0, YSL_REG_STATUS), read_reg(h, 1, YSL_REG_STATUS)};
    for (int d = 0; d < NUM_DUTS; d++) {
      int tx = (int)YSL_STATUS_TX_MASK(status[d]);
      if (__builtin_popcount(tx) != 1 || (tx & ~0xE) || tx != (int)YSL_STATUS_RX_MASK(status[1 - d]))
        h.error("%s transmits on lanes %x and %s receives on %x, expected one enabled lane at both", end_name(d), tx,
                end_name(1 - d), YSL_STATUS_RX_MASK(status[1 - d]));
    }
  }
  finish(h, fresh);
}

// TABLE
struct StandbyTest {
  const char* name;
  void (*configure)(Config&);
  void (*run)(Harness&);
};

const StandbyTest STANDBY_TESTS[] = {
    {"standby_short_answer", cfg_short_answer, [](Harness& h) { run_short_answer(h, 1 + (int)(h.cfg.seed % 3)); }},
    {"standby_answer_lost", cfg_short_answer, [](Harness& h) { run_short_answer(h, 0); }},
    {"lane_loss_before_standby", cfg_loss_before_standby, run_loss_before_standby},
    {"four_lanes_start_no_loss", cfg_four_lanes_start, [](Harness& h) { start_without_loss(h, true); }},
    {"three_lanes_start_no_loss", cfg_three_lanes_start, [](Harness& h) { start_without_loss(h, false); }},
};

const StandbyTest* find_standby_test(const std::string& name) {
  for (const StandbyTest& t : STANDBY_TESTS)
    if (name == t.name) return &t;
  return nullptr;
}

}  // namespace

void standby_test_configure(Config& c) {
  if (const StandbyTest* t = find_standby_test(c.test)) t->configure(c);
}

void standby_test_run(Harness& h) {
  if (const StandbyTest* t = find_standby_test(h.cfg.test)) t->run(h);
  else h.error("no standby test named %s", h.cfg.test.c_str());
}
