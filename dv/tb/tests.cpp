// Link tests on two instances back to back, and the command line of the testbench.
#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdlib>
#include <cstring>

#include "farend.h"

struct TestCase {
  const char* name;
  void (*configure)(Config&);
  void (*run)(Harness&);
};

static void no_change(Config&) {}

// COMMON STEPS
// Counted beat by beat, so a long packet open at either end of a window counts its share.
static uint64_t delivered_bytes(Harness& h, int dir) { return h.tlm.sink_bytes[dir]; }

static void both_ways(Harness& h, const PacketShape& shape, uint64_t packets, uint64_t messages, int mask = 0xFF) {
  h.start_traffic(0, shape, packets, messages, mask);
  h.start_traffic(1, shape, packets, messages, mask);
}

static void set_infinite(Harness& h, int d, bool on, bool broadcast = true) {
  for (int c = 0; c < NUM_CH; c++) h.dut[d].masters[c].infinite = on;
  h.dut[d].bc_master.infinite = on && broadcast;
}

// REGISTERS
namespace reg {
constexpr uint16_t ID = 0x000, CTRL = 0x004, STATUS = 0x008, LANE_STATE = 0x00C, IRQ_STATUS = 0x010,
                   IRQ_ENABLE = 0x014, ACK_TIMEOUT = 0x020;
constexpr uint16_t COUNTERS = 0x100;
constexpr uint32_t ID_VALUE = 0x59534C01;
enum Counter {
  FRAMES_TX = 0, FRAMES_RX, BC_TX, BC_RX, FCT_TX, FCT_RX, ACK_TX, NACK_TX, ACK_RX, NACK_RX, RETRY_TX, RETRY_RX,
  CRC_ERR, FRAMING_ERR, SEQ_GAP, DUPLICATE, STALE, FULL_TX, FULL_RX, ACK_TIMEOUTS, FB_IGNORED, IDLE_TX,
  LINK_RESETS, BAD_TKEEP, FLOW_ERR, BOND_BREAK
};
}  // namespace reg

static std::shared_ptr<ApbOp> apb(Harness& h, int d, uint16_t addr, bool write, uint32_t data = 0, uint8_t strb = 0xF) {
  auto op = h.dut[d].apb.submit(addr, write, data, strb);
  h.run_until([&] { return op->done; }, 200, "APB access");
  if (op->done && op->wait_states != 1)
    h.error("%s APB %s of %03x took %d wait states, expected 1", d ? "B" : "A", write ? "write" : "read", addr,
            op->wait_states);
  return op;
}

static uint32_t apb_read(Harness& h, int d, uint16_t addr, bool expect_error = false) {
  auto op = apb(h, d, addr, false);
  if (op->done && op->slverr != expect_error)
    h.error("%s APB read of %03x: PSLVERR %d, expected %d", d ? "B" : "A", addr, op->slverr, expect_error);
  return op->rdata;
}

static void apb_write(Harness& h, int d, uint16_t addr, uint32_t data, uint8_t strb = 0xF, bool expect_error = false) {
  auto op = apb(h, d, addr, true, data, strb);
  if (op->done && op->slverr != expect_error)
    h.error("%s APB write of %03x: PSLVERR %d, expected %d", d ? "B" : "A", addr, op->slverr, expect_error);
}

static void expect_value(Harness& h, int d, const char* what, uint64_t got, uint64_t want) {
  if (got != want)
    h.error("%s %s is %" PRIu64 " (0x%" PRIx64 "), expected %" PRIu64 " (0x%" PRIx64 ")", d ? "B" : "A", what, got, got,
            want, want);
}

static uint64_t saturate16(uint64_t v) { return v > 0xFFFF ? 0xFFFF : v; }

// Frame counters against what the line checkers saw, for a run without line faults.
static void check_counters(Harness& h) {
  for (int d = 0; d < NUM_DUTS; d++) {
    const LineChecker& out = h.line[d];
    const LineChecker& in = h.line[1 - d];
    auto counter = [&](int n) { return (uint64_t)apb_read(h, d, reg::COUNTERS + 4 * n); };
    expect_value(h, d, "FRAMES_TX", counter(reg::FRAMES_TX), saturate16(out.new_data_frames));
    expect_value(h, d, "FRAMES_RX", counter(reg::FRAMES_RX), saturate16(in.new_data_frames));
    expect_value(h, d, "BC_TX", counter(reg::BC_TX), saturate16(out.new_bc_frames));
    expect_value(h, d, "BC_RX", counter(reg::BC_RX), saturate16(in.new_bc_frames));
    expect_value(h, d, "FCT_TX", counter(reg::FCT_TX), saturate16(out.new_fcts));
    expect_value(h, d, "FCT_RX", counter(reg::FCT_RX), saturate16(in.new_fcts));
    expect_value(h, d, "CRC_ERR", counter(reg::CRC_ERR), 0);
    expect_value(h, d, "FRAMING_ERR", counter(reg::FRAMING_ERR), 0);
    expect_value(h, d, "SEQ_GAP", counter(reg::SEQ_GAP), 0);
    expect_value(h, d, "FLOW_ERR", counter(reg::FLOW_ERR), 0);
    uint64_t idle = counter(reg::IDLE_TX);
    if (idle + 1 < saturate16(out.idle_frames) || idle > saturate16(out.idle_frames) + 1)
      h.error("%s IDLE_TX is %" PRIu64 " but %" PRIu64 " idle frames went out", d ? "B" : "A", idle, out.idle_frames);
  }
}

// LANE_CODE_ERR[i] at 0x180 + 4i and LANE_DOWN[i] at 0x190 + 4i of the receiving end
static void check_lane_counters(Harness& h, int d, bool lane0_down, bool lane0_code_errors) {
  for (int i = 0; i < NUM_LANES; i++) {
    uint32_t code_errors = apb_read(h, d, 0x180 + 4 * i), downs = apb_read(h, d, 0x190 + 4 * i);
    bool want_down = i == 0 && lane0_down, want_errors = i == 0 && lane0_code_errors;
    if ((downs != 0) != want_down)
      h.error("%s LANE_DOWN[%d] is %u, expected %s", d ? "B" : "A", i, downs, want_down ? "at least 1" : "0");
    if ((code_errors != 0) != want_errors && !(i == 0 && !lane0_code_errors))
      h.error("%s LANE_CODE_ERR[%d] is %u, expected %s", d ? "B" : "A", i, code_errors, want_errors ? "at least 1" : "0");
  }
}

static void drain_and_count(Harness& h, uint64_t limit) {
  h.drain(limit);
  for (int d = 0; d < NUM_DUTS; d++)
    if (h.tlm.credit_suspended[d]) h.error("%s credit bound was not checked at the end of the run", d ? "B->A" : "A->B");
  if (!h.failed()) check_counters(h);
}

// BASIC DELIVERY
static void run_smoke(Harness& h) {
  PacketShape shape;
  shape.min_bytes = 1;
  shape.max_bytes = 256;
  shape.gap_prob = 0.0;
  h.start_traffic(0, shape, 10, 0, 0x01);
  h.drain(200000);
}

static void run_all_channels(Harness& h) {
  PacketShape shape;
  both_ways(h, shape, 12, 40);
  drain_and_count(h, 350000);
}

static void run_backpressure(Harness& h) {
  PacketShape shape;
  shape.max_bytes = 1024;
  shape.gap_prob = 0.3;
  h.set_backpressure(0.4);
  both_ways(h, shape, 10, 40);
  drain_and_count(h, 350000);
}

static void run_short_packets(Harness& h) {
  PacketShape shape;
  shape.min_bytes = 1;
  shape.max_bytes = 24;
  shape.gap_prob = 0.1;
  both_ways(h, shape, 60, 20);
  drain_and_count(h, 250000);
}

static void run_tkeep_tuser(Harness& h) {
  PacketShape shape;
  shape.max_bytes = 300;
  shape.user_prob = 0.3;
  shape.bad_keep_prob = 0.2;
  shape.noise = true;
  h.set_backpressure(0.7);
  both_ways(h, shape, 20, 0);
  h.drain(250000);
  if (h.failed()) return;
  for (int d = 0; d < NUM_DUTS; d++) {
    uint64_t bad = 0;
    for (int c = 0; c < NUM_CH; c++) bad += h.dut[d].masters[c].bad_keep_packets;
    expect_value(h, d, "BAD_TKEEP counter", apb_read(h, d, reg::COUNTERS + 4 * reg::BAD_TKEEP), saturate16(bad));
    expect_value(h, d, "IRQ_STATUS.BAD_TKEEP", (apb_read(h, d, reg::IRQ_STATUS) >> 3) & 1, bad ? 1 : 0);
  }
}

static void cfg_clock_offsets(Config& c) {
  c.core_ppm[0] = 100;
  c.core_ppm[1] = -100;
  c.lane_ppm[0] = -50;
  c.lane_ppm[1] = 50;
  c.skew_ns[0][0] = 3.1;
  c.skew_ns[1][0] = 7.7;
}

static void cfg_long(Config& c) { c.max_cycles = 1000000; }

static void cfg_two_lane_skew(Config& c) {
  cfg_clock_offsets(c);
  c.skew_ns[0][1] = 40.0;
  c.skew_ns[1][1] = 25.0;
}

static void cfg_slow_line(Config& c) {
  c.line_gbps = 3.125;
  c.core_ppm[0] = -100;
  c.core_ppm[1] = 100;
  c.lane_ppm[0] = 50;
  c.lane_ppm[1] = -50;
}

// RESETS
// The reset hits mid-traffic. An APB read waits through it, and every source offers a beat
// and a second APB read in the first cycle after it. The harness checks that no port takes or
// offers a transfer while the logic is in reset.
static void core_reset_test(Harness& h, int target) {
  PacketShape shape;
  shape.max_bytes = 1024;
  shape.gap_prob = 0.1;
  h.set_backpressure(0.8);
  set_infinite(h, 0, true);
  set_infinite(h, 1, true);
  for (int d = 0; d < NUM_DUTS; d++)
    for (int c = 0; c < NUM_CH; c++) h.dut[d].masters[c].shape = shape;

  if (!h.run_until([&] { return h.tlm.delivered[1 - target][0].packets >= 3 && h.tlm.delivered[target][0].packets >= 3; },
                   200000, "first deliveries before the reset"))
    return;
  h.run_cycles(500);

  std::shared_ptr<ApbOp> during, after;
  uint64_t released = 0;
  h.dut[target].on_core_reset_end = [&](int d) {
    released = h.dut[d].cycles;
    for (int c = 0; c < NUM_CH; c++)
      if (!h.dut[d].masters[c].valid) h.dut[d].masters[c].next_beat();
    after = h.dut[d].apb.submit(reg::ID, false);
  };
  h.reset_core(target, 24);
  h.run_cycles(3);
  during = h.dut[target].apb.submit(reg::ID, false);
  if (!h.run_until([&] { return released != 0; }, 200, "end of the core reset")) return;
  if (!h.run_until([&] { return during->done && after && after->done; }, 100, "APB reads after the reset")) return;
  // The logic leaves reset RESET_LAG cycles after rst_n rises, so a read held through the reset or
  // set up in the first cycle after it may wait up to RESET_LAG cycles more than its one wait state.
  if (during->done_cycle > released + 2 + RESET_LAG)
    h.error("APB read held through reset completed in cycle %" PRIu64 ", reset ended in cycle %" PRIu64,
            during->done_cycle, released);
  if (after->wait_states > 1 + RESET_LAG)
    h.error("APB read right after reset took %d wait states, expected at most %d", after->wait_states, 1 + RESET_LAG);
  expect_value(h, target, "ID read through the reset", during->rdata, reg::ID_VALUE);
  expect_value(h, target, "ID read after the reset", after->rdata, reg::ID_VALUE);
  if (during->slverr || after->slverr) h.error("PSLVERR on an ID read around the reset");

  // New traffic after the reset must arrive exactly.
  uint64_t before[NUM_DUTS][NUM_CH + 1];
  for (int d = 0; d < NUM_DUTS; d++)
    for (int c = 0; c <= NUM_CH; c++) before[d][c] = h.tlm.delivered[d][c].packets;
  h.run_cycles(30000);
  h.stop_sources();
  h.drain(200000);
  for (int d = 0; d < NUM_DUTS; d++)
    for (int c = 0; c < NUM_CH; c++)
      if (h.tlm.delivered[d][c].packets <= before[d][c])
        h.error("%s ch %d delivered nothing after the reset", d ? "B->A" : "A->B", c);
}

static void run_core_reset_a(Harness& h) { core_reset_test(h, 0); }
static void run_core_reset_b(Harness& h) { core_reset_test(h, 1); }

// A lane domain reset alone looks like a lost lane, so delivery stays exact.
static void lane_reset_test(Harness& h, int target, bool tx) {
  PacketShape shape;
  shape.max_bytes = 2048;
  both_ways(h, shape, 40, 30);
  if (!h.run_until([&] { return h.tlm.delivered[1 - target][0].packets >= 2 && h.tlm.delivered[target][0].packets >= 2; },
                   200000, "first deliveries before the lane reset"))
    return;
  if (tx) h.reset_lane_tx(target, 20);
  else h.reset_lane_rx(target, 0, 20);
  h.drain(400000);
}

static void run_lane_tx_reset_a(Harness& h) { lane_reset_test(h, 0, true); }
static void run_lane_tx_reset_b(Harness& h) { lane_reset_test(h, 1, true); }
static void run_lane_rx_reset_a(Harness& h) { lane_reset_test(h, 0, false); }
static void run_lane_rx_reset_b(Harness& h) { lane_reset_test(h, 1, false); }

// A 2.5 us round trip fills the 63-item window, so the sender has to hold items and send FULL.
static void cfg_long_round_trip(Config& c) { c.delay_ns = 1250.0; }

static void run_long_round_trip(Harness& h) {
  PacketShape shape;
  shape.min_bytes = 8;
  shape.max_bytes = 512;
  shape.gap_prob = 0.0;
  both_ways(h, shape, 40, 60);
  drain_and_count(h, 400000);
}

// LINE FAULTS
static void cfg_word_errors(Config& c) { c.corrupt_every = 20000; }

static void run_word_errors(Harness& h) {
  PacketShape shape;
  shape.min_bytes = 64;
  both_ways(h, shape, 25, 60);
  h.drain(400000);
  uint64_t hit = 0;
  for (int d = 0; d < NUM_DUTS; d++)
    for (int i = 0; i < NUM_LANES; i++) hit += h.wire[d][i].corrupted_words;
  if (hit == 0) h.error("no word was corrupted, the test did not exercise retry");
  if (!h.failed() && h.cfg.corrupt_every >= 20000)
    for (int d = 0; d < NUM_DUTS; d++) {
      uint64_t flagged = h.wire[1 - d][0].flagged_words;
      uint32_t counted = apb_read(h, d, 0x180);
      printf("CODE ERRORS at %c: %u counted, %" PRIu64 " flagged words sent to it\n", d ? 'B' : 'A', counted, flagged);
      if (flagged && !counted) h.error("%s LANE_CODE_ERR[0] is 0 after %" PRIu64 " flagged words", d ? "B" : "A", flagged);
      if (counted > flagged + 64) h.error("%s LANE_CODE_ERR[0] is %u for %" PRIu64 " flagged words", d ? "B" : "A", counted, flagged);
      for (int i = 1; i < NUM_LANES; i++)
        if (apb_read(h, d, 0x180 + 4 * i) || apb_read(h, d, 0x190 + 4 * i))
          h.error("%s lane %d counters are not zero, the lane is not used", d ? "B" : "A", i);
      if (apb_read(h, d, 0x190)) h.error("%s LANE_DOWN[0] counts a loss at 1 error in 20,000 words", d ? "B" : "A");
    }

  // The clean resend leaves the sender before delivery, so a resend later than 400 cycles
  // already misses the delivery bound. The bound belongs to the two-lane target, so on one
  // lane the figure is reported only.
  bool judge = false;
  for (int d = 0; d < NUM_DUTS; d++) {
    const LineChecker& l = h.line[d];
    printf("DAMAGED %s: %" PRIu64 " frames hit, %" PRIu64 " resent clean, %" PRIu64
           " not followed past a lane loss, worst corruption to resend %.0f core cycles\n",
           d ? "B->A" : "A->B", l.damaged_frames, l.resent_damaged, l.unverifiable_damaged, l.worst_resend_cycles);
    if (judge && l.worst_resend_cycles > 400)
      h.error("%s: a damaged frame was resent %.0f core cycles after its error, beyond the 400-cycle bound",
              d ? "B->A" : "A->B", l.worst_resend_cycles);
    if (l.resent_damaged + l.unverifiable_damaged < l.damaged_frames)
      h.error("%s: %" PRIu64 " damaged frames were never resent clean", d ? "B->A" : "A->B",
              l.damaged_frames - l.resent_damaged - l.unverifiable_damaged);
  }
}

static void cfg_dense_errors(Config& c) { c.corrupt_every = 2000; }

// One ACK that A places inside one of its data frames reaches B with a bad CRC-8. B counts and
// ignores it, and the frame around it is accepted, so B sends no NACK and A replays nothing.
static void run_control_damaged_in_frame(Harness& h) {
  PacketShape shape;
  shape.min_bytes = 256;
  shape.max_bytes = 2048;
  both_ways(h, shape, 30, 0);
  if (!h.run_until([&] { return delivered_bytes(h, 0) > 0 && delivered_bytes(h, 1) > 0; }, 200000,
                   "first deliveries"))
    return;
  uint32_t nacks = apb_read(h, 1, reg::COUNTERS + 4 * reg::NACK_TX);
  uint32_t retries = apb_read(h, 0, reg::COUNTERS + 4 * reg::RETRY_TX);
  LaneWire& lane = h.wire[0][0];
  lane.tamper = [open = false, done = false](uint32_t& word, uint8_t& k) mutable {
    if (done || k != 0x1) return false;
    uint8_t b0 = word & 0xFF, b1 = (word >> 8) & 0xFF;
    if (b0 == code::KS_FRM && (b1 == code::FRM_SDF || b1 == code::FRM_SBF)) open = true;
    if (b0 == code::KS_EDF || b0 == code::KS_EBF) open = false;
    if (!open || b0 != code::KS_SCW || (b1 >> 4) != code::SCW_ACK) return false;
    word ^= 0x00010000;  // sequence bit 0, so the CRC-8 no longer matches
    done = true;
    return true;
  };
  h.drain(300000);
  if (lane.tampered_words != 1) {
    h.error("no ACK went out inside a data frame of A, the case was not reached");
    return;
  }
  const LineChecker& l = h.line[0];
  printf("DAMAGED ACK inside a frame of A at %.3f us: %" PRIu64 " frames hit by the checker's rule\n",
         lane.last_tamper / 1e6, l.damaged_frames);
  if (l.resent_damaged + l.unverifiable_damaged < l.damaged_frames)
    h.error("A->B: %" PRIu64 " damaged frames were never resent clean", l.damaged_frames - l.resent_damaged);
  expect_value(h, 1, "NACK_TX after an ACK with a bad CRC-8", apb_read(h, 1, reg::COUNTERS + 4 * reg::NACK_TX), nacks);
  expect_value(h, 0, "RETRY_TX after an ACK with a bad CRC-8", apb_read(h, 0, reg::COUNTERS + 4 * reg::RETRY_TX),
               retries);
}

static void run_lane_cut(Harness& h) {
  PacketShape shape;
  both_ways(h, shape, 20, 30);
  if (!h.run_until([&] { return h.tlm.delivered[0][0].packets >= 2; }, 200000, "first deliveries before the cut"))
    return;
  double start = h.now / 1000.0 + 100.0;
  h.cut_lane(0, 0, start, 20000.0, false);
  h.drain(500000);
  if (h.failed()) return;
  check_lane_counters(h, 0, true, false);
  check_lane_counters(h, 1, true, false);
}

static void run_lane_loss_both(Harness& h) {
  PacketShape shape;
  both_ways(h, shape, 20, 30);
  if (!h.run_until([&] { return h.tlm.delivered[0][0].packets >= 2; }, 200000, "first deliveries before the loss"))
    return;
  double start = h.now / 1000.0 + 100.0;
  h.cut_lane(0, 0, start, 20000.0, true);
  h.cut_lane(1, 0, start, 20000.0, true);
  h.drain(500000);
}

// Lane 0 is cut A->B and comes back. The eighth INIT2 word that A sends after the cut reaches B
// with the fresh flag set, after INIT words without it have shown B that A is up. INIT words carry
// no CRC, so B must not take that one word for a new link reset of A: neither end resets and every
// packet arrives exactly.
static void run_init_fresh_flag_corrupted(Harness& h) {
  PacketShape shape;
  both_ways(h, shape, 20, 30);
  if (!h.run_until([&] { return h.tlm.delivered[0][0].packets >= 2; }, 200000, "first deliveries before the cut"))
    return;
  uint32_t resets[NUM_DUTS];
  uint64_t fresh[NUM_DUTS];
  for (int d = 0; d < NUM_DUTS; d++) {
    resets[d] = apb_read(h, d, reg::COUNTERS + 4 * reg::LINK_RESETS);
    fresh[d] = h.line[d].fresh_starts;
  }
  LaneWire& lane = h.wire[0][0];
  double start = h.now / 1000.0 + 100.0;
  h.cut_lane(0, 0, start, 20000.0, false);
  lane.tamper = [&h, &lane, seen = 0](uint32_t& word, uint8_t& k) mutable {
    if (h.now < lane.cut_until || k != 0x1 || seen >= 8) return false;
    if ((word & 0xFF) != code::KS_LANE || ((word >> 8) & 0xFF) != code::LW_INIT2) return false;
    if (++seen < 8) return false;
    word |= 1u << (16 + code::LW_FLAG_FRESH);
    return true;
  };
  h.drain(500000);
  if (lane.tampered_words != 1) {
    h.error("A sent fewer than eight INIT2 words on lane 0 after the cut, the case was not reached");
    return;
  }
  printf("INIT2 with a false fresh flag on lane 0 A->B at %.3f us\n", lane.last_tamper / 1e6);
  for (int d = 0; d < NUM_DUTS; d++) {
    expect_value(h, d, "LINK_RESETS after one INIT word with a false fresh flag",
                 apb_read(h, d, reg::COUNTERS + 4 * reg::LINK_RESETS), resets[d]);
    if (h.line[d].fresh_starts != fresh[d]) h.error("%s sent fresh INIT words, a link reset", d ? "B" : "A");
  }
}

// A software link reset at A mid-traffic: packets may be cut or lost until both ends are up again.
static void run_link_reset_register(Harness& h) {
  PacketShape shape;
  shape.max_bytes = 1024;
  set_infinite(h, 0, true);
  set_infinite(h, 1, true);
  for (int d = 0; d < NUM_DUTS; d++)
    for (int c = 0; c < NUM_CH; c++) h.dut[d].masters[c].shape = shape;
  if (!h.run_until([&] { return h.tlm.delivered[0][0].packets >= 3 && h.tlm.delivered[1][0].packets >= 3; }, 200000,
                   "first deliveries"))
    return;
  h.tlm.expect_link_reset();
  apb_write(h, 0, reg::CTRL, 0x3);
  h.run_cycles(30000);
  h.stop_sources();
  h.drain(200000);
  for (int d = 0; d < NUM_DUTS; d++) {
    expect_value(h, d, "IRQ_STATUS.LINK_RESET", (apb_read(h, d, reg::IRQ_STATUS) >> 2) & 1, 1);
    if (!apb_read(h, d, reg::COUNTERS + 4 * reg::LINK_RESETS)) h.error("%s LINK_RESETS is zero", d ? "B" : "A");
    expect_value(h, d, "CTRL after the reset request", apb_read(h, d, reg::CTRL), 0x2);
  }
}

// QOS
// Every channel saturated with equal priority and reservations summing to 64: over 10,000 new
// data frames on the line each channel's share must be within 2 points of its reservation.
static const int RESERVATION[NUM_CH] = {24, 16, 8, 8, 4, 2, 2, 0};

static void run_qos_shares(Harness& h) {
  for (int d = 0; d < NUM_DUTS; d++)
    for (int c = 0; c < NUM_CH; c++) apb_write(h, d, 0x080 + 4 * c, (uint32_t)RESERVATION[c] << 8);
  PacketShape shape;
  shape.min_bytes = 256;
  shape.max_bytes = 4096;
  shape.gap_prob = 0.0;
  for (int d = 0; d < NUM_DUTS; d++)
    for (int c = 0; c < NUM_CH; c++) h.dut[d].masters[c].shape = shape;
  set_infinite(h, 0, true, false);
  if (!h.run_until([&] { return h.line[0].new_data_frames >= 200; }, 200000, "200 frames before counting")) return;
  uint64_t start[NUM_CH], start_total = h.line[0].new_data_frames;
  for (int c = 0; c < NUM_CH; c++) start[c] = h.line[0].new_frames_by_channel[c];
  const uint64_t window = 10000;
  if (!h.run_until([&] { return h.line[0].new_data_frames >= start_total + window; }, 900000, "the counted frames"))
    return;
  uint64_t total = h.line[0].new_data_frames - start_total;
  for (int c = 0; c < NUM_CH; c++) {
    double share = 100.0 * (h.line[0].new_frames_by_channel[c] - start[c]) / total;
    double want = 100.0 * RESERVATION[c] / 64.0;
    printf("SHARE ch %d: %.2f%% of %" PRIu64 " frames, reservation %.2f%%\n", c, share, total, want);
    if (share < want - 2.0 || share > want + 2.0)
      h.error("ch %d took %.2f%% of the data frames, reservation is %.2f%%", c, share, want);
  }
  h.stop_sources();
  h.drain(600000);
}

// Channels 0 to 3 may start frames only in slots 0 to 31 and channels 4 to 7 only in slots 32
// to 63. Slot boundaries are found by polling STATUS.SLOT, and no new frame may appear on the
// line inside the barred half once the frame start latency (LATENCY_MAX cycles) has passed.
static void run_qos_schedule(Harness& h) {
  const int slot_len = 96;
  const double latency_max = 100.0;
  for (int c = 0; c < NUM_CH; c++) {
    apb_write(h, 0, 0x0C0 + 8 * c, c < 4 ? 0xFFFFFFFFu : 0);
    apb_write(h, 0, 0x0C4 + 8 * c, c < 4 ? 0 : 0xFFFFFFFFu);
  }
  PacketShape shape;
  shape.min_bytes = 64;
  shape.max_bytes = 2048;
  shape.gap_prob = 0.0;
  for (int c = 0; c < NUM_CH; c++) h.dut[0].masters[c].shape = shape;
  set_infinite(h, 0, true, false);
  if (!h.run_until([&] { return h.line[0].new_data_frames >= 50; }, 200000, "50 frames before the check")) return;

  // find a slot boundary
  uint32_t slot = (apb_read(h, 0, reg::STATUS) >> 24) & 0x3F, next = slot;
  ps_t boundary_time = 0;
  for (int n = 0; n < 200 && next == slot; n++) {
    auto op = apb(h, 0, reg::STATUS, false);
    next = (op->rdata >> 24) & 0x3F;
    boundary_time = h.now;
  }
  if (next == slot) {
    h.error("STATUS.SLOT did not change within 200 reads");
    return;
  }
  h.line[0].record_starts = true;
  h.line[0].frame_starts.clear();
  h.run_cycles(40000);
  h.line[0].record_starts = false;

  double period = h.dut[0].clk.period_ps;
  uint64_t checked = 0, barred = 0, in_half[2] = {0, 0};
  for (auto& start : h.line[0].frame_starts) {
    double cycles = (start.first - boundary_time) / period;  // since slot `next` opened
    double position = std::fmod((double)next * slot_len + cycles, 64.0 * slot_len);
    if (position < 0) position += 64.0 * slot_len;
    int half = position < 32.0 * slot_len ? 0 : 1;
    double into_half = position - half * 32.0 * slot_len;
    int allowed = start.second < 4 ? 0 : 1;
    checked++;
    in_half[half]++;
    if (half != allowed && into_half > latency_max) {
      barred++;
      if (barred <= 5)
        h.error("ch %d frame on the line %.0f cycles into slots %s, which bar it", start.second, into_half,
                half ? "32 to 63" : "0 to 31");
    }
  }
  printf("SCHEDULE %" PRIu64 " new frames checked (%" PRIu64 " in slots 0-31, %" PRIu64 " in 32-63), %" PRIu64
         " in barred slots\n",
         checked, in_half[0], in_half[1], barred);
  if (!in_half[0] || !in_half[1]) h.error("frames did not start in both halves of the schedule");
  h.stop_sources();
  h.drain(300000);
}

// CLOCK GATES
// Share of gated flop-cycles with the clock disabled over the window, per instance, from the
// counters bound to every ysl_clock_gate (dv/sva/ysl_gate_count.sv). Each gate counts cycles of
// its own clock with en | test_en low, weighted by its FLOPS. Flops on a clock without a gate are
// not in the figure, nor are the RAM macros, which are selected only on access and are not
// flops. A lane clock that has stopped adds no cycles. A target of zero reports only.
static void check_gates(Harness& h, const char* run, double target_percent) {
  for (int d = 0; d < NUM_DUTS; d++) {
    const char* name = d ? "B" : "A";
    GateReport r = h.gate_report(d);
    if (r.gates.empty() || r.core_cycles == 0) {
      h.error("%s: no clock gate counts were collected, the clock-disabled share was not measured", name);
      continue;
    }
    print_gate_report(stdout, name, r, h.cfg.gate_rows);
    double share = 100.0 * r.disabled_share();
    printf("CLOCK-DISABLED %s %s: %.1f%% of gated flop-cycles over %" PRIu64 " core cycles%s\n", name, run, share,
           r.core_cycles, target_percent > 0 ? "" : " (for information)");
    if (target_percent > 0 && share < target_percent)
      h.error("%s: %.1f%% of gated flop-cycles clock-disabled, the target is %.0f%%", name, share, target_percent);
  }
}

// THROUGHPUT
// Every channel saturated both ways with 64- to 4,096-byte packets, payload measured at the
// sinks over a window. One lane is reported only; the 9.2 Gb/s target is for two lanes.
static void throughput_test(Harness& h, double target_gbps, bool gates = false) {
  PacketShape shape;
  shape.min_bytes = 64;
  shape.max_bytes = 4096;
  shape.gap_prob = 0.0;
  for (int d = 0; d < NUM_DUTS; d++)
    for (int c = 0; c < NUM_CH; c++) h.dut[d].masters[c].shape = shape;
  set_infinite(h, 0, true, false);
  set_infinite(h, 1, true, false);
  if (!h.run_until([&] { return delivered_bytes(h, 0) > 0 && delivered_bytes(h, 1) > 0; }, 200000,
                   "first deliveries"))
    return;
  h.run_cycles(10000);
  uint64_t start_bytes[NUM_DUTS] = {delivered_bytes(h, 0), delivered_bytes(h, 1)};
  ps_t start = h.now;
  if (gates) h.gate_window(true);
  for (int d = 0; d < NUM_DUTS; d++) h.line[d].budget_on = true;
  h.run_cycles(30000);
  for (int d = 0; d < NUM_DUTS; d++) h.line[d].budget_on = false;
  if (gates) h.gate_window(false);
  double ns = (h.now - start) / 1000.0;
  for (int d = 0; d < NUM_DUTS; d++) h.line[d].print_budget(stdout, ns);
  for (int d = 0; d < NUM_DUTS; d++) {
    double gbps = (delivered_bytes(h, d) - start_bytes[d]) * 8.0 / ns;
    printf("THROUGHPUT %s at %.3f Gb/s per lane: %.3f Gb/s payload over %.1f us\n", d ? "B->A" : "A->B",
           h.cfg.line_gbps, gbps, ns / 1000.0);
    if (target_gbps > 0 && gbps < target_gbps)
      h.error("%s payload %.3f Gb/s is below the %.2f Gb/s target", d ? "B->A" : "A->B", gbps, target_gbps);
  }
  if (gates) check_gates(h, "saturated, two lanes", 0.0);
  h.stop_sources();
  h.drain(300000);
}

static void run_throughput(Harness& h) { throughput_test(h, 0.0); }

// LANE SETS
static bool two_lanes(Harness& h) {
  // LANE_EN 0011, LANES_MIN 2, LANES_MAX 2
  for (int d = 0; d < NUM_DUTS; d++) apb_write(h, d, 0x018, 0x00002023);
  auto both = [&] {
    for (int d = 0; d < NUM_DUTS; d++) {
      uint32_t status = apb_read(h, d, reg::STATUS);
      if (((status >> 4) & 0xF) != 0x3 || ((status >> 8) & 0xF) != 0x3) return false;
    }
    return true;
  };
  if (h.run_until(both, 60000, "lane set 0011 in STATUS.TX_MASK and RX_MASK at both ends")) return true;
  for (int d = 0; d < NUM_DUTS; d++)
    h.error("%s STATUS %08x LANE_STATE %08x with LANE_CFG %08x", d ? "B" : "A", apb_read(h, d, reg::STATUS),
            apb_read(h, d, reg::LANE_STATE), apb_read(h, d, 0x018));
  return false;
}

static void run_throughput_two_lanes(Harness& h) {
  if (!two_lanes(h)) return;
  throughput_test(h, 9.2, true);
}

// One corrupted word per 20,000 per lane on two lanes: 80% of 9.2 Gb/s and the delivery bound.
static void run_word_errors_two_lanes(Harness& h) {
  if (!two_lanes(h)) return;
  throughput_test(h, 0.8 * 9.2);
  for (int d = 0; d < NUM_DUTS; d++) {
    const LineChecker& l = h.line[d];
    printf("DAMAGED %s: %" PRIu64 " frames hit, %" PRIu64 " resent clean, worst corruption to resend %.0f core cycles\n",
           d ? "B->A" : "A->B", l.damaged_frames, l.resent_damaged, l.worst_resend_cycles);
    if (l.worst_resend_cycles > 400)
      h.error("%s: a damaged frame was resent %.0f core cycles after its error, beyond the 400-cycle bound",
              d ? "B->A" : "A->B", l.worst_resend_cycles);
  }
}

static void run_two_lane_traffic(Harness& h) {
  if (!two_lanes(h)) return;
  PacketShape shape;
  h.set_backpressure(0.6);
  both_ways(h, shape, 12, 40);
  drain_and_count(h, 400000);
}

static void run_two_lane_loss(Harness& h) {
  if (!two_lanes(h)) return;
  PacketShape shape;
  both_ways(h, shape, 25, 30);
  if (!h.run_until([&] { return h.tlm.delivered[0][0].packets >= 2; }, 200000, "first deliveries before the cut"))
    return;
  h.cut_lane(0, 1, h.now / 1000.0 + 100.0, 15000.0, false);
  h.drain(500000);
}

// POWER
// 5% of the 10 Gb/s link each way, lanes 0 to 3 enabled from one to four. Over 500,000 cycles
// exactly one lane must be out of power-down for at least 90% of the cycles at each end, and at
// least 70% of the gated flop-cycles must be clock-disabled.
static void cfg_power(Config& c) { c.max_cycles = 700000; }

static void lanes_one_to_four(Harness& h) {
  // LANE_EN 1111, LANES_MIN 1, LANES_MAX 4
  for (int d = 0; d < NUM_DUTS; d++) apb_write(h, d, 0x018, 0x0000401F);
}

static void run_low_load_power(Harness& h) {
  lanes_one_to_four(h);
  PacketShape shape;
  shape.min_bytes = 64;
  shape.max_bytes = 4096;
  shape.gap_prob = 0.0;
  // 0.5 Gb/s over 8 channels of 2,080-byte mean packets at 96 MHz
  shape.start_prob = 0.5e9 / 8.0 / (2080.0 * 8.0) / 96e6 / 8.0 * 8.0;
  for (int d = 0; d < NUM_DUTS; d++)
    for (int c = 0; c < NUM_CH; c++) h.dut[d].masters[c].shape = shape;
  set_infinite(h, 0, true, false);
  set_infinite(h, 1, true, false);
  uint64_t before[NUM_DUTS][NUM_LANES + 1];
  for (int d = 0; d < NUM_DUTS; d++)
    for (int n = 0; n <= NUM_LANES; n++) before[d][n] = h.dut[d].lanes_awake_cycles[n];
  uint64_t start = h.dut[0].cycles;
  uint64_t bytes_before[NUM_DUTS] = {delivered_bytes(h, 0), delivered_bytes(h, 1)};
  ps_t t0 = h.now;
  h.gate_window(true);
  h.run_cycles(500000);
  h.gate_window(false);
  for (int d = 0; d < NUM_DUTS; d++) {
    uint64_t total = 0;
    for (int n = 0; n <= NUM_LANES; n++) total += h.dut[d].lanes_awake_cycles[n] - before[d][n];
    double one = 100.0 * (h.dut[d].lanes_awake_cycles[1] - before[d][1]) / (total ? total : 1);
    double gbps = (delivered_bytes(h, d) - bytes_before[d]) * 8.0 / ((h.now - t0) / 1000.0);
    printf("POWER %c: one lane awake %.1f%% of %" PRIu64 " cycles, two %.1f%%, four %.1f%%, offered payload %.3f Gb/s\n",
           d ? 'B' : 'A', one, total, 100.0 * (h.dut[d].lanes_awake_cycles[2] - before[d][2]) / (total ? total : 1),
           100.0 * (h.dut[d].lanes_awake_cycles[4] - before[d][4]) / (total ? total : 1), gbps);
    if (one < 90.0) h.error("%c: one lane awake for %.1f%% of the run, the target is 90%%", d ? 'B' : 'A', one);
  }
  (void)start;
  check_gates(h, "5% load", 70.0);
  h.stop_sources();
  h.drain(150000);
}

// Link up with no traffic, lanes as in low_load_power. The first 20,000 cycles after link up
// let the unused lanes reach standby, and the next 100,000 are measured for information.
static void run_link_idle_power(Harness& h) {
  lanes_one_to_four(h);
  auto up = [&] {
    for (int d = 0; d < NUM_DUTS; d++)
      if (!(apb_read(h, d, reg::STATUS) & 1)) return false;
    return true;
  };
  if (!h.run_until(up, 60000, "STATUS.LINK_UP at both ends")) return;
  h.run_cycles(20000);
  uint64_t before[NUM_DUTS] = {h.dut[0].lanes_awake_cycles[1], h.dut[1].lanes_awake_cycles[1]};
  uint64_t start[NUM_DUTS] = {h.dut[0].cycles, h.dut[1].cycles};
  h.gate_window(true);
  h.run_cycles(100000);
  h.gate_window(false);
  for (int d = 0; d < NUM_DUTS; d++)
    printf("POWER %c idle: one lane awake %.1f%% of %" PRIu64 " cycles\n", d ? 'B' : 'A',
           100.0 * (h.dut[d].lanes_awake_cycles[1] - before[d]) / (double)(h.dut[d].cycles - start[d]),
           h.dut[d].cycles - start[d]);
  check_gates(h, "idle link", 0.0);
  h.drain(1000);
}

// SCRIPTED FAR END
// One instance (A) against the far end on lane 0. Each test states the rule of the interface
// specification that gives its expected answer.
static void cfg_far(Config& c) {
  c.far_end = true;
  c.delay_ns = 20.0;
}

static bool far_up(Harness& h) {
  FarEnd& f = *h.far;
  // A grants all its receive space after link init: 8 tokens per channel and 2 broadcast tokens.
  if (!h.run_until([&] { return f.snc_rx >= 66 && f.acked == f.snc_tx && h.far->queued() == 0; }, 30000,
                   "link up and the 66 FCTs of link init"))
    return false;
  for (int c = 0; c < NUM_CH; c++)
    if (f.credit[c] != 8 * code::TOKEN_WORDS)
      h.error("A granted %" PRId64 " words on ch %d after link init, expected 512", f.credit[c], c);
  if (f.credit[BC_INDEX] != 2 * code::BC_TOKEN_MSGS)
    h.error("A granted %" PRId64 " broadcast messages after link init, expected 16", f.credit[BC_INDEX]);
  h.run_cycles(200);
  return !h.failed();
}

static uint32_t counter(Harness& h, int n) { return apb_read(h, 0, reg::COUNTERS + 4 * n); }

static void far_finish(Harness& h, uint64_t limit = 60000) {
  FarEnd& f = *h.far;
  if (h.run_until([&] { return h.traffic_done() && h.tlm.all_delivered() && f.queued() == 0; }, limit,
                  "delivery of all packets"))
    h.run_cycles(2000);
  h.tlm.finish_check();
  if (f.fresh_seen) h.error("A sent INIT with the fresh flag after link up (a link reset)");
  expect_value(h, 0, "LINK_RESETS", counter(h, reg::LINK_RESETS), 0);
}

// A single packet source on A, so the test decides when its frames start.
static void a_packets(Harness& h, int ch, int count, int bytes) {
  AxisMaster& m = h.dut[0].masters[ch];
  m.shape.min_bytes = m.shape.max_bytes = bytes;
  m.shape.gap_prob = 0.0;
  m.packets_to_send += count;
}

// Both directions carry packets and broadcasts, checked exactly by the reference model.
static void run_far_smoke(Harness& h) {
  FarEnd& f = *h.far;
  if (!far_up(h)) return;
  f.grant(0, 4);
  f.grant(NUM_CH, 1);
  a_packets(h, 0, 5, 100);
  h.dut[0].bc_master.messages_to_send = 3;
  for (int n = 0; n < 5; n++) f.packet(3, 20 + 37 * n, n == 2);
  f.send_all(3, 30);
  f.broadcast(0x0123456789ABCDEFull);
  f.broadcast(0xFEDCBA9876543210ull);
  far_finish(h);
  size_t naks = f.count(0, EV(FarEvent::NACK));
  if (naks) h.error("A sent %zu NACKs on a clean line", naks);
  if (f.model_nacks) h.error("the far end model expects %" PRIu64 " NACKs on a clean line", f.model_nacks);
}

static int s7(int64_t a) { return (int)(a & 0x7F); }

static void set_reg(Harness& h, uint16_t addr, uint32_t value) { apb_write(h, 0, addr, value); }

// A streams packets of one size on a channel until stopped.
static void a_stream(Harness& h, int ch, int bytes) {
  AxisMaster& m = h.dut[0].masters[ch];
  m.shape.min_bytes = m.shape.max_bytes = bytes;
  m.shape.gap_prob = 0.0;
  m.infinite = true;
}

// Waits until the far end has taken `frames` more new data frames from A.
static bool new_frames(Harness& h, uint64_t frames, int64_t* first = nullptr) {
  FarEnd& f = *h.far;
  int64_t start = f.snc_rx;
  size_t mark = f.mark();
  if (first) *first = start + 1;
  return h.run_until([&] {
    uint64_t n = 0;
    for (size_t i = mark; i < f.events.size(); i++)
      n += f.events[i].kind == FarEvent::DATA && f.events[i].verdict == FarEvent::NEW;
    return n >= frames;
  }, 20000, "new data frames from A");
}

// After mark: RETRY(pol), then exactly items first..last in order with polarity pol, and no
// other old item within `quiet` cycles after them.
static bool expect_replay(Harness& h, size_t mark, int pol, int64_t first, int64_t last, const char* what,
                          size_t* end = nullptr, uint64_t quiet = 400) {
  FarEnd& f = *h.far;
  size_t at = 0;
  if (!f.expect(mark, FarEvent::RETRY, pol, 0, 5000, what, &at)) return false;
  size_t index = at + 1;
  for (int64_t a = first; a <= last; a++) {
    size_t found = 0;
    const FarEvent* e = f.wait(index, EV_ITEMS | EV(FarEvent::RETRY), 5000, what, &found);
    if (!e) return false;
    if (e->kind == FarEvent::RETRY || e->pol != pol || e->seq != s7(a)) {
      h.error("%s: replay item %d of %d..%d is %s(%d, %d)", what, s7(a), s7(first), s7(last),
              e->kind == FarEvent::RETRY ? "RETRY" : "item", e->pol, e->seq);
      return false;
    }
    index = found + 1;
  }
  if (end) *end = index;
  h.run_cycles(quiet);
  for (size_t i = index; i < f.events.size(); i++) {
    const FarEvent& e = f.events[i];
    if (e.kind == FarEvent::RETRY) {
      h.error("%s: another RETRY(%d) after the replay", what, e.pol);
      return false;
    }
    if (((EV_ITEMS >> e.kind) & 1) && e.verdict != FarEvent::NEW) {
      h.error("%s: item (%d, %d) after the replay is not new", what, e.pol, e.seq);
      return false;
    }
  }
  return true;
}

static void no_events(Harness& h, size_t mark, uint32_t kinds, const char* what) {
  FarEnd& f = *h.far;
  size_t at = 0;
  if (const FarEvent* e = f.find(mark, kinds, &at))
    h.error("%s: A sent kind %d (%d, %d) at cycle %" PRIu64, what, (int)e->kind, e->pol, e->seq, e->cycle);
}

// ACKs go out again and everything A sent must reach the far end.
static void release(Harness& h) {
  FarEnd& f = *h.far;
  f.auto_ack = true;
  f.ack(f.p_rx, s7(f.snc_rx));
}

// A NACK that arrives one to four beats after an ACK, so it meets the free of the ACKed frames.
// Rule: NACK(p, s) first acts as ACK(p, s) and then replays s+1 to snc_tx with the toggled
// polarity, and feedback taken while the control is busy is held, not lost.
static void run_far_nack_while_freeing(Harness& h) {
  FarEnd& f = *h.far;
  if (!far_up(h)) return;
  f.grant(0, 8);
  f.auto_credit = true;
  uint32_t ignored = counter(h, reg::FB_IGNORED);
  for (int gap = 0; gap < 4 && !h.failed(); gap++) {
    f.auto_ack = false;
    size_t sent = f.mark();
    a_packets(h, 0, 5, 256);
    int64_t first;
    if (!new_frames(h, 5, &first)) return;
    int pol = f.p_rx;
    size_t mark = f.mark();
    f.beat({far_control(code::SCW_ACK, 0, pol, s7(first + 2))});
    for (int n = 0; n < gap; n++) f.beat({far_null()});
    f.beat({far_control(code::SCW_NACK, 0, pol, s7(first + 3))});

    // The replay runs to the newest item sent before it. A packet may be cut into more frames
    // than five when its words reach the buffer slower than the line takes them.
    size_t at = 0;
    if (!f.expect(mark, FarEvent::RETRY, pol ^ 1, 0, 5000, "NACK after an ACK", &at)) return;
    int64_t newest = first + 4;
    for (size_t i = sent; i < at; i++)
      if (((EV_ITEMS >> f.events[i].kind) & 1) && f.events[i].verdict == FarEvent::NEW)
        newest = std::max(newest, first + ((f.events[i].seq - s7(first)) & 0x7F));
    if (!expect_replay(h, mark, pol ^ 1, first + 4, newest, "NACK after an ACK")) return;
    release(h);
    h.run_cycles(300);
  }
  expect_value(h, 0, "FB_IGNORED", counter(h, reg::FB_IGNORED), ignored);
  h.stop_sources();
  far_finish(h);
}

// Two CRC-8 words in one beat are taken in wire order.
// ACK(a) then NACK(b), a < b: replay from b+1, nothing ignored.
// ACK(a) then NACK(b), a > b: the NACK lies behind acked, so it is ignored and counted, no replay.
static void run_far_ack_nack_one_beat(Harness& h) {
  FarEnd& f = *h.far;
  if (!far_up(h)) return;
  f.grant(0, 8);
  f.auto_credit = true;
  uint32_t ignored = counter(h, reg::FB_IGNORED);
  f.auto_ack = false;
  a_packets(h, 0, 4, 256);
  int64_t first;
  if (!new_frames(h, 4, &first)) return;
  size_t mark = f.mark();
  f.beat({far_control(code::SCW_ACK, 0, 0, s7(first)), far_control(code::SCW_NACK, 0, 0, s7(first + 1))});
  if (!expect_replay(h, mark, 1, first + 2, first + 3, "ACK then NACK, ACK lower")) return;
  expect_value(h, 0, "FB_IGNORED after ACK then NACK", counter(h, reg::FB_IGNORED), ignored);

  a_packets(h, 0, 4, 256);
  if (!new_frames(h, 4, &first)) return;
  mark = f.mark();
  f.beat({far_control(code::SCW_ACK, 0, 1, s7(first + 2)), far_control(code::SCW_NACK, 0, 1, s7(first + 1))});
  h.run_cycles(1500);
  no_events(h, mark, EV(FarEvent::RETRY), "ACK then an older NACK must not replay");
  expect_value(h, 0, "FB_IGNORED after ACK then an older NACK", counter(h, reg::FB_IGNORED), ignored + 1);
  release(h);
  h.stop_sources();
  far_finish(h);
}

// NACK(b) then ACK(a) in one beat.
// a < b: the NACK frees to b and replays b+1.., the ACK then lies behind acked and is ignored.
// a > b, sent while A is in a long new frame: the ACK is taken before the frame boundary, so
// it frees to a and the replay moves past it to a+1. Which cycle layer 1 takes the ACK in is
// not fixed by the specification, so an ACK taken after RETRY (ignored, replay from b+1) is
// accepted too, but then FB_IGNORED must count it.
static void run_far_nack_ack_one_beat(Harness& h) {
  FarEnd& f = *h.far;
  if (!far_up(h)) return;
  f.grant(0, 8);
  f.auto_credit = true;
  uint32_t ignored = counter(h, reg::FB_IGNORED);
  f.auto_ack = false;
  a_packets(h, 0, 4, 256);
  int64_t first;
  if (!new_frames(h, 4, &first)) return;
  size_t mark = f.mark();
  f.beat({far_control(code::SCW_NACK, 0, 0, s7(first + 1)), far_control(code::SCW_ACK, 0, 0, s7(first))});
  if (!expect_replay(h, mark, 1, first + 2, first + 3, "NACK then an older ACK")) return;
  expect_value(h, 0, "FB_IGNORED after NACK then an older ACK", counter(h, reg::FB_IGNORED), ignored + 1);
  release(h);
  h.run_cycles(300);

  f.auto_ack = false;
  a_stream(h, 0, 256);
  if (!new_frames(h, 4, &first)) return;
  mark = f.mark();
  f.beat({far_control(code::SCW_NACK, 0, 1, s7(first)), far_control(code::SCW_ACK, 0, 1, s7(first + 2))});
  size_t at = 0;
  if (!f.expect(mark, FarEvent::RETRY, 0, 0, 3000, "NACK then a newer ACK", &at)) return;
  const FarEvent* next = f.wait(at + 1, EV_ITEMS, 3000, "first replayed item");
  if (!next) return;
  int seq = next->seq;
  uint32_t now_ignored = counter(h, reg::FB_IGNORED);
  printf("NACK(%d) ACK(%d) in one beat: replay starts at %d, FB_IGNORED +%u\n", s7(first), s7(first + 2), seq,
         now_ignored - ignored - 1);
  if (seq == s7(first + 3)) expect_value(h, 0, "FB_IGNORED, ACK taken", now_ignored, ignored + 1);
  else if (seq == s7(first + 1)) expect_value(h, 0, "FB_IGNORED, ACK after RETRY", now_ignored, ignored + 2);
  else h.error("replay after NACK(%d) and ACK(%d) starts at %d", s7(first), s7(first + 2), seq);
  h.stop_sources();
  release(h);
  far_finish(h);
}

// The far end grants no credit and holds every ACK from link init. A's own 66 FCTs fill its
// window at 63, so A sends FULL(0, 63) once and again every FULL_TIMEOUT (1,024) cycles, and no
// data frame. After ACK(0, 63) it sends FCTs 64 to 66 and still no data frame and no FULL,
// because credit alone never causes FULL. One token then lets exactly 64 data words out.
// The framer may have up to three items started and not yet counted by the retry unit, so it
// stops starting items once 60 counted items are outstanding: FULL comes with 61 to 63 out.
static bool expect_window_full(Harness& h, size_t from, int pol, uint64_t cycles, const char* what,
                               size_t* at) {
  FarEnd& f = *h.far;
  h.run_until([&] { return f.find(from, EV(FarEvent::FULL)) != nullptr; }, cycles, what);
  if (!f.find(from, EV(FarEvent::FULL), at)) {
    h.error("%s: no FULL", what);
    return false;
  }
  const FarEvent& e = f.events[*at];
  if (e.pol != pol || e.seq < 61 || e.seq > 63) {
    h.error("%s: FULL(%d, %d), expected polarity %d and 61 to 63 items out", what, e.pol, e.seq, pol);
    return false;
  }
  return true;
}

static void run_far_full_credit_tx(Harness& h) {
  FarEnd& f = *h.far;
  f.auto_ack = false;
  set_reg(h, reg::ACK_TIMEOUT, 0xFFFF);
  a_packets(h, 0, 4, 256);
  size_t at = 0;
  if (!expect_window_full(h, 0, 0, 20000, "FULL with the window full", &at)) return;
  uint64_t first_full = f.events[at].cycle;
  const int window = f.events[at].seq;
  if (f.snc_rx != window)
    h.error("far end holds %" PRId64 " items from A when FULL(0, %d) arrives", f.snc_rx, window);
  h.run_cycles(2150);
  std::vector<uint64_t> fulls;
  for (size_t i = at; i < f.events.size(); i++)
    if (f.events[i].kind == FarEvent::FULL) fulls.push_back(f.events[i].cycle);
  printf("FULL at cycles");
  for (auto c : fulls) printf(" %" PRIu64, c - first_full);
  printf(" after the first\n");
  if (fulls.size() != 3) h.error("%zu FULLs in 2,150 cycles after the first, expected 3", fulls.size());
  // Seen at the far end, each FULL has waited behind up to 26 queued words per lane.
  for (size_t i = 1; i < fulls.size(); i++)
    if (fulls[i] - fulls[i - 1] < 1024 - 24 || fulls[i] - fulls[i - 1] > 1024 + 64)
      h.error("FULL %zu comes %" PRIu64 " cycles after the one before, FULL_TIMEOUT is 1024", i,
              fulls[i] - fulls[i - 1]);
  no_events(h, 0, EV(FarEvent::DATA), "no credit");
  for (size_t i = 0; i < f.events.size(); i++)
    if (f.events[i].kind == FarEvent::FCT && f.events[i].seq > 63) h.error("FCT %d beyond the window", f.events[i].seq);

  size_t mark = f.mark();
  f.ack(0, window);
  h.run_until([&] { return f.snc_rx >= 66; }, 2000, "the rest of the 66 FCTs");
  f.ack(0, 66);
  h.run_cycles(2500);
  no_events(h, mark, EV(FarEvent::FULL) | EV(FarEvent::DATA) | EV(FarEvent::RETRY), "window open, no credit");

  mark = f.mark();
  f.grant(0, 1);
  h.run_cycles(2500);
  int words = 0;
  for (size_t i = mark; i < f.events.size(); i++)
    if (f.events[i].kind == FarEvent::DATA) words += f.events[i].data_words;
  if (words != 64) h.error("one token let %d data words out, expected 64", words);
  f.auto_ack = true;
  f.auto_credit = true;
  f.grant(0, 4);
  far_finish(h);
}

// The far end uses all 512 words of ch 0 credit while A's sink is stalled, then sends a valid
// FULL(0, snc). A valid FULL makes an ACK due at once, so A answers ACK(0, snc) and no NACK.
static void run_far_full_credit_rx(Harness& h) {
  FarEnd& f = *h.far;
  if (!far_up(h)) return;
  h.dut[0].sinks[0].ready_prob = 0.0;
  for (int n = 0; n < 8; n++) f.packet(0, 256);
  f.send_all(0);
  if (f.credit[0] != 0) h.error("far end credit on ch 0 is %" PRId64 " after 512 words", f.credit[0]);
  int64_t last = f.snc_tx;
  if (!f.reach(0, FarEvent::ACK, 0, s7(last), 3000, "ACK of the eight frames")) return;
  h.run_cycles(400);
  size_t mark = f.mark();
  uint64_t sent = h.dut[0].cycles;
  f.full();
  size_t at = 0;
  if (!f.expect(mark, FarEvent::ACK, 0, s7(last), 200, "ACK for a valid FULL", &at)) return;
  printf("ACK for FULL %" PRIu64 " cycles after the FULL left the far end\n", f.events[at].cycle - sent);
  no_events(h, 0, EV(FarEvent::NACK), "valid FULL");
  expect_value(h, 0, "FULL_RX", counter(h, reg::FULL_RX), 1);
  h.dut[0].sinks[0].ready_prob = 1.0;
  far_finish(h);
}

// A stale ACK from before a retry changes nothing: after A's replay (p_tx 1) ACK(0, last) is
// ignored and counted, and NACK(1, acked) still replays every item, so none was freed.
static void run_far_stale_ack(Harness& h) {
  FarEnd& f = *h.far;
  if (!far_up(h)) return;
  f.grant(0, 8);
  f.auto_credit = true;
  f.auto_ack = false;
  a_packets(h, 0, 3, 256);
  int64_t first;
  if (!new_frames(h, 3, &first)) return;
  uint32_t ignored = counter(h, reg::FB_IGNORED);
  size_t mark = f.mark();
  f.nack(0, s7(first - 1));
  if (!expect_replay(h, mark, 1, first, first + 2, "first replay")) return;
  f.ack(0, s7(first + 2));
  h.run_cycles(300);
  expect_value(h, 0, "FB_IGNORED after a stale ACK", counter(h, reg::FB_IGNORED), ignored + 1);
  mark = f.mark();
  f.nack(1, s7(first - 1));
  if (!expect_replay(h, mark, 0, first, first + 2, "replay after the stale ACK")) return;
  release(h);
  far_finish(h);
}

// A stale frame from before a retry changes nothing: after a NACK and RETRY(1), a pol-0 copy
// of the replayed frame and a pol-0 frame with the next number are both dropped without NACK,
// delivery or ACK, and STALE counts them. The pol-1 frame is then delivered once.
static void run_far_stale_frame(Harness& h) {
  FarEnd& f = *h.far;
  if (!far_up(h)) return;
  f.auto_retry = false;
  uint32_t stale = counter(h, reg::STALE);
  f.packet(2, 200);
  f.packet(2, 120);
  int64_t bad = f.frame(2, 50, true);
  if (!f.expect(0, FarEvent::NACK, 0, s7(bad - 1), 500, "NACK for a bad CRC-16")) return;
  f.retry();
  f.replay(bad);
  if (!f.reach(0, FarEvent::ACK, 1, s7(bad), 500, "ACK of the replayed frame")) return;
  h.run_cycles(100);
  size_t mark = f.mark();
  f.item(f.store[bad], 0, s7(bad));
  f.p_tx = 0;
  int64_t next = f.frame(2);
  f.p_tx = 1;
  h.run_cycles(600);
  no_events(h, mark, EV(FarEvent::NACK) | EV(FarEvent::ACK), "stale frames");
  expect_value(h, 0, "STALE", counter(h, reg::STALE), stale + 2);
  mark = f.mark();
  f.item(f.store[next], 1, s7(next));
  f.reach(mark, FarEvent::ACK, 1, s7(next), 500, "ACK of the frame sent again with polarity 1");
  far_finish(h);
}

// A lost NACK: while recovering longer than NACK_TIMEOUT (600 here) A sends the same NACK with
// the old polarity again, each timeout, until RETRY arrives.
static void run_far_lost_nack(Harness& h) {
  FarEnd& f = *h.far;
  set_reg(h, 0x024, 600);
  if (!far_up(h)) return;
  f.auto_retry = false;
  f.packet(1, 100);
  int64_t bad = f.frame(1, 64, true);
  std::vector<uint64_t> at;
  size_t index = 0, mark = 0;
  for (int n = 0; n < 3; n++) {
    if (!f.expect(mark, FarEvent::NACK, 0, s7(bad - 1), 1200, "NACK, first and repeated", &index)) return;
    at.push_back(f.events[index].cycle);
    mark = index + 1;
  }
  for (int n = 1; n < 3; n++)
    if (at[n] - at[n - 1] < 600 || at[n] - at[n - 1] > 600 + 40)
      h.error("NACK %d repeated %" PRIu64 " cycles after the one before, NACK_TIMEOUT is 600", n, at[n] - at[n - 1]);
  f.retry();
  f.replay(bad);
  mark = f.mark();
  h.run_cycles(1500);
  no_events(h, mark, EV(FarEvent::NACK), "after RETRY");
  far_finish(h);
}

// A lost RETRY: the first good item with polarity p_rx ends recovering and is judged, so the
// replayed frame without RETRY is delivered and ACKed, and no NACK follows at NACK_TIMEOUT.
static void run_far_lost_retry(Harness& h) {
  FarEnd& f = *h.far;
  set_reg(h, 0x024, 600);
  if (!far_up(h)) return;
  f.auto_retry = false;
  f.packet(1, 100);
  int64_t bad = f.frame(1, 64, true);
  if (!f.expect(0, FarEvent::NACK, 0, s7(bad - 1), 500, "NACK for a bad CRC-16")) return;
  size_t mark = f.mark();
  f.p_tx = 1;
  f.marker();
  f.replay(bad);
  f.reach(mark, FarEvent::ACK, 1, s7(bad), 500, "ACK of the frame after the lost RETRY");
  h.run_cycles(1500);
  no_events(h, mark, EV(FarEvent::NACK), "after the lost RETRY");
  far_finish(h);
}

// A lost RETRY followed by a gap: recovering ends on the polarity, then the gap is an error,
// so A sends a fresh NACK(1, snc_rx) and waits for a proper replay.
static void run_far_lost_retry_gap(Harness& h) {
  FarEnd& f = *h.far;
  if (!far_up(h)) return;
  f.auto_retry = false;
  f.packet(1, 100);
  f.packet(1, 100);
  int64_t bad = f.frame(1, 25, true);
  int64_t second = f.frame(1, 64);
  if (!f.expect(0, FarEvent::NACK, 0, s7(bad - 1), 500, "NACK for a bad CRC-16")) return;
  size_t mark = f.mark();
  f.p_tx = 1;
  f.marker();
  f.item(f.store[second], 1, s7(second));
  if (!f.expect(mark, FarEvent::NACK, 1, s7(bad - 1), 500, "fresh NACK for the gap")) return;
  f.retry();
  f.replay(bad);
  f.reach(mark, FarEvent::ACK, 0, s7(second), 800, "ACK after the proper replay");
  far_finish(h);
}

// Lost ACKs: with items outstanding and acked still for ACK_TIMEOUT (500 here) cycles, A acts as
// on NACK(p_tx, acked) and replays every outstanding item. A valid ACK then ends it.
static void run_far_ack_timeout(Harness& h) {
  FarEnd& f = *h.far;
  set_reg(h, reg::ACK_TIMEOUT, 500);
  if (!far_up(h)) return;
  f.grant(0, 8);
  f.auto_ack = false;
  uint64_t held = h.dut[0].cycles;
  a_packets(h, 0, 3, 256);
  int64_t first;
  if (!new_frames(h, 3, &first)) return;
  size_t at = 0;
  if (!f.expect(0, FarEvent::RETRY, 1, 0, 2000, "RETRY after the ACK timeout", &at)) return;
  if (f.events[at].cycle < held + 500)
    h.error("RETRY %" PRIu64 " cycles after the last ACK, before ACK_TIMEOUT", f.events[at].cycle - held);
  if (!expect_replay(h, 0, 1, first, first + 2, "ACK timeout replay", nullptr, 0)) return;
  size_t mark = f.mark();
  f.ack(1, s7(first + 2));
  f.auto_ack = true;
  h.run_cycles(1500);
  no_events(h, mark, EV(FarEvent::RETRY), "after a valid ACK");
  expect_value(h, 0, "ACK_TIMEOUTS", counter(h, reg::ACK_TIMEOUTS), 1);
  far_finish(h);
}

// A duplicate FCT is dropped by its number and makes an ACK due at once (ACK_DELAY is 255 here,
// so an ACK within 100 cycles comes from the duplicate). Its credit counts once: with one token
// A sends exactly 64 data words.
static void run_far_duplicate_fct(Harness& h) {
  FarEnd& f = *h.far;
  set_reg(h, 0x030, 255);
  if (!far_up(h)) return;
  uint32_t duplicates = counter(h, reg::DUPLICATE);
  int64_t token = f.fct(0);
  h.run_cycles(20);
  size_t mark = f.mark();
  f.item(f.store[token], 0, s7(token));
  if (!f.expect(mark, FarEvent::ACK, 0, s7(token), 100, "ACK for a duplicate FCT")) return;
  a_packets(h, 0, 4, 256);
  h.run_cycles(3000);
  int words = 0;
  for (auto& e : f.events)
    if (e.kind == FarEvent::DATA) words += e.data_words;
  if (words != 64) h.error("one token sent twice let %d data words out, expected 64", words);
  expect_value(h, 0, "DUPLICATE", counter(h, reg::DUPLICATE), duplicates + 1);
  f.grant(0, 4);
  far_finish(h);
}

// A NACK during a replay restarts it: the replayed frame in progress is cut off, p_tx toggles
// and RETRY(0) is followed by the items after the second NACK.
static void run_far_nack_in_replay(Harness& h) {
  FarEnd& f = *h.far;
  if (!far_up(h)) return;
  f.grant(0, 8);
  f.auto_ack = false;
  a_packets(h, 0, 6, 256);
  int64_t first;
  if (!new_frames(h, 6, &first)) return;
  size_t mark = f.mark();
  f.nack(0, s7(first - 1));
  size_t at = 0;
  if (!f.expect(mark, FarEvent::RETRY, 1, 0, 2000, "first replay", &at)) return;
  if (!f.reach(at, FarEvent::DATA, 1, s7(first + 1), 2000, "second replayed frame", &at)) return;
  size_t second = f.mark();
  f.nack(1, s7(first + 1));
  if (!expect_replay(h, second, 0, first + 2, first + 5, "replay restarted")) return;
  printf("replayed frames cut off: %" PRIu64 "\n", f.cut_frames);
  release(h);
  far_finish(h);
}

// DR-2: a NACK taken while A sends a new frame. The frame finishes with the old polarity and
// its number, RETRY goes first, and the replay includes it. A new frame is never cut.
static void run_far_dr2(Harness& h) {
  FarEnd& f = *h.far;
  if (!far_up(h)) return;
  f.grant(0, 8);
  f.auto_credit = true;
  f.auto_ack = false;
  a_stream(h, 0, 256);
  int64_t first;
  if (!new_frames(h, 3, &first)) return;
  size_t mark = f.mark();
  uint64_t sent = h.dut[0].cycles;
  f.nack(0, s7(first));
  size_t at = 0;
  if (!f.expect(mark, FarEvent::RETRY, 1, 0, 2000, "RETRY", &at)) return;
  std::vector<FarEvent> closed;
  for (size_t i = mark; i < at; i++)
    if (f.events[i].kind == FarEvent::DATA) closed.push_back(f.events[i]);
  if (closed.empty()) {
    h.error("no new frame was open when the NACK arrived, the case was not reached");
    return;
  }
  for (auto& e : closed)
    if (e.pol != 0) h.error("frame %d before RETRY closed with polarity %d", e.seq, e.pol);
  if (closed.front().start_cycle > sent + 4)
    h.error("frame %d started after the NACK arrived", closed.front().seq);
  printf("NACK arrived %" PRIu64 " cycles into frame %d, %zu new frames closed before RETRY\n",
         sent + 2 - closed.front().start_cycle, closed.front().seq, closed.size());
  if (f.cut_frames) h.error("%" PRIu64 " frames cut by RETRY", f.cut_frames);
  int64_t last = first + 3 + (int64_t)closed.size() - 1;
  if (closed.back().seq != s7(last)) h.error("last frame before RETRY is %d, expected %d", closed.back().seq, s7(last));
  h.stop_sources();
  if (!expect_replay(h, mark, 1, first + 1, last, "DR-2 replay", nullptr, 0)) return;
  release(h);
  far_finish(h);
}

// DR-12: no FULL during a replay, and the FULL timer restarts when the replay ends. The window
// is filled by A's own 63 FCTs with FULL_TIMEOUT at 40, then NACK(0, 0) replays all 63 (one
// CRC-8 word per beat, well over 40 cycles).
static void run_far_dr12(Harness& h) {
  FarEnd& f = *h.far;
  f.auto_ack = false;
  set_reg(h, reg::ACK_TIMEOUT, 0xFFFF);
  set_reg(h, 0x028, 40);
  size_t at = 0;
  if (!expect_window_full(h, 0, 0, 20000, "FULL with the window full", &at)) return;
  const int window = f.events[at].seq;
  h.run_cycles(200);
  size_t mark = f.mark();
  f.nack(0, 0);
  size_t end = 0;
  if (!expect_replay(h, mark, 1, 1, window, "replay of the FCTs", &end, 0)) return;
  size_t retry = 0;
  f.find(mark, EV(FarEvent::RETRY), &retry);
  for (size_t i = retry; i < end; i++)
    if (f.events[i].kind == FarEvent::FULL) h.error("FULL(%d, %d) inside the replay", f.events[i].pol, f.events[i].seq);
  uint64_t replay_end = f.events[end - 1].cycle;
  if (!expect_window_full(h, end, 1, 500, "FULL after the replay", &at)) return;
  printf("replay of the FCTs took %" PRIu64 " cycles, first FULL %" PRIu64 " cycles after its end\n",
         replay_end - f.events[retry].cycle, f.events[at].cycle - replay_end);
  if (f.events[at].cycle < replay_end + 40 - 8)
    h.error("FULL %" PRIu64 " cycles after the replay ended, FULL_TIMEOUT is 40", f.events[at].cycle - replay_end);
  release(h);
  far_finish(h);
}

// SR-2: a duplicate data frame directly followed by a new frame of the same channel. The
// duplicate writes nothing, so the new frame and both packets are delivered whole. A stale
// copy followed by the next frame is checked the same way.
static void run_far_sr2(Harness& h) {
  FarEnd& f = *h.far;
  if (!far_up(h)) return;
  uint32_t duplicates = counter(h, reg::DUPLICATE), stale = counter(h, reg::STALE);
  f.packet(2, 300);
  f.packet(2, 180);
  f.packet(2, 64);
  int64_t one = f.frame(2, 40);
  h.run_cycles(100);
  f.item(f.store[one], 0, s7(one));
  f.frame(2, 64);
  h.run_cycles(300);
  int64_t three = f.frame(2, 10);
  h.run_cycles(100);
  f.item(f.store[three], 1, s7(three));
  f.send_all(2);
  far_finish(h);
  no_events(h, 0, EV(FarEvent::NACK), "duplicate and stale frames");
  expect_value(h, 0, "DUPLICATE", counter(h, reg::DUPLICATE), duplicates + 1);
  expect_value(h, 0, "STALE", counter(h, reg::STALE), stale + 1);
}

// Two CRC-8 words in one beat break a beat rule, which costs the receiver time and loses
// nothing: an FCT and an ACK in one beat, and two FCTs in one beat, are all taken.
static void run_far_two_crc8_beat(Harness& h) {
  FarEnd& f = *h.far;
  if (!far_up(h)) return;
  a_packets(h, 3, 6, 256);
  f.auto_ack = false;
  FarWord one = f.new_fct(3), two = f.new_fct(3);
  f.beat({one, two});
  h.run_cycles(2000);
  int words = 0;
  for (auto& e : f.events)
    if (e.kind == FarEvent::DATA) words += e.data_words;
  if (words != 128) h.error("two FCTs in one beat let %d data words out, expected 128", words);
  size_t mark = f.mark();
  FarWord three = f.new_fct(3);
  f.beat({three, far_control(code::SCW_ACK, 0, f.p_rx, s7(f.snc_rx))});
  h.run_cycles(1500);
  no_events(h, mark, EV(FarEvent::RETRY), "ACK in a beat with an FCT");
  f.auto_ack = true;
  f.grant(3, 4);
  far_finish(h);
}

// An idle frame from the far end (SIF and three words whose values the receiver ignores) is
// valid with polarity p_rx and sequence snc_rx and must cause no NACK, in either case of
// whether items came before it.
static void run_far_idle_frames(Harness& h) {
  FarEnd& f = *h.far;
  if (!far_up(h)) return;
  f.sif();
  h.run_cycles(300);
  no_events(h, 0, EV(FarEvent::NACK), "SIF(0, 0) before any item");
  f.grant(0, 2);
  h.run_cycles(300);
  size_t mark = f.mark();
  f.sif();
  h.run_cycles(300);
  no_events(h, mark, EV(FarEvent::NACK), "SIF(0, 2) after two FCTs");
  far_finish(h);
}

// MODEL COUNTEREXAMPLES
// Case 1, device as receiver, idle after item 20 with polarity 0: an FCT with a bad CRC-8 gives
// NACK(0, 20); RETRY(1) with a bad CRC-8 gives nothing; SIF(1, 20) ends recovering, so no NACK
// follows at NACK_TIMEOUT (600 here); FCT(1, 21) is accepted and ACKed after ACK_DELAY (32).
static void run_far_case1_receiver(Harness& h) {
  FarEnd& f = *h.far;
  set_reg(h, 0x024, 600);
  if (!far_up(h)) return;
  f.auto_retry = false;
  for (int n = 0; n < 20; n++) f.fct(n % NUM_CH);
  if (!f.reach(0, FarEvent::ACK, 0, 20, 2000, "ACK of items 1 to 20")) return;
  h.run_cycles(200);
  size_t mark = f.mark();
  int64_t bad = f.fct(1, true);
  if (!f.expect(mark, FarEvent::NACK, 0, 20, 300, "NACK(0, 20) for a bad CRC-8 on an FCT")) return;
  mark = f.mark();
  f.put(far_bad_crc(far_control(code::SCW_RETRY, 0, 1, 0)));
  h.run_cycles(200);
  no_events(h, mark, EV_FEEDBACK, "RETRY with a bad CRC-8");
  f.p_tx = 1;
  f.sif(1, 20);
  h.run_cycles(1400);
  no_events(h, mark, EV_FEEDBACK, "SIF(1, 20) while recovering");
  mark = f.mark();
  uint64_t sent = h.dut[0].cycles;
  f.item(f.store[bad], 1, s7(bad));
  size_t at = 0;
  if (!f.expect(mark, FarEvent::ACK, 1, 21, 300, "ACK(1, 21)", &at)) return;
  uint64_t wait = f.events[at].cycle - sent;
  printf("ACK(1, 21) %" PRIu64 " cycles after FCT(1, 21) left the far end\n", wait);
  if (wait < 32) h.error("ACK(1, 21) only %" PRIu64 " cycles after the FCT, ACK_DELAY is 32", wait);
  far_finish(h);
}

// Case 1, device as sender, idle with acked = snc_tx = 66 and p_tx = 0: NACK(0, 66) gives
// RETRY(1) and no replayed item, a later SIF carries (1, 66), and a second NACK(0, 66) is
// ignored and counted in FB_IGNORED.
static void run_far_case1_sender(Harness& h) {
  FarEnd& f = *h.far;
  if (!far_up(h)) return;
  uint32_t ignored = counter(h, reg::FB_IGNORED);
  size_t mark = f.mark();
  f.nack(0, 66);
  if (!expect_replay(h, mark, 1, 67, 66, "NACK with nothing outstanding")) return;
  if (!f.expect(mark, FarEvent::SIF, 1, 66, 3000, "SIF after the RETRY")) return;
  mark = f.mark();
  f.nack(0, 66);
  h.run_cycles(1500);
  no_events(h, mark, EV(FarEvent::RETRY), "second NACK(0, 66)");
  expect_value(h, 0, "FB_IGNORED", counter(h, reg::FB_IGNORED), ignored + 1);
  far_finish(h);
}

static std::unique_ptr<Harness> start_harness(const Config& cfg) {
  std::unique_ptr<Harness> s(new Harness(cfg));
  s->run_until([&] { return s->dut[0].rst_n && s->dut[1].rst_n; }, 100, "release of the first core reset");
  s->run_cycles(2);
  return s;
}

static std::string first_message(Harness& s) {
  std::vector<std::string> all = s.messages;
  all.insert(all.end(), s.line[0].messages.begin(), s.line[0].messages.end());
  all.insert(all.end(), s.tlm.messages.begin(), s.tlm.messages.end());
  return all.empty() ? std::string("failed") : all.front();
}

// Case 2: frame k1 (64 words) and FCT k2 are held unacknowledged until the ACK timeout (1,000
// here). ACK(1, k2) is sent at swept times around RETRY(1). A replayed frame that the ACK
// frees is finished, never cut, and FCT k2 is not replayed once freed; the next packet is a
// new frame k3 with polarity 1. Every step must be clean, and at least one must free the
// frame while it is being replayed.
static void run_far_case2(Harness& h) {
  int hits = 0, steps = 0;
  uint64_t retry_cycle = 0;
  // The first run sends no ACK and finds when RETRY(1) reaches the far end. Every later run
  // is the same up to its ACK, which is sent from 48 cycles before that time to 12 after.
  for (int back = 49; back >= -12; back -= 2) {
    bool calibration = back == 49;
    std::unique_ptr<Harness> run = start_harness(h.cfg);
    Harness& s = *run;
    FarEnd& f = *s.far;
    apb_write(s, 0, reg::ACK_TIMEOUT, 1000);
    if (!far_up(s)) {
      h.error("case 2 step %d: %s", back, first_message(s).c_str());
      continue;
    }
    f.grant(0, 8);
    f.auto_ack = false;
    a_packets(s, 0, 1, 256);
    int64_t k1;
    new_frames(s, 1, &k1);
    f.packet(1, 256);
    f.frame(1);
    s.run_until([&] {
      for (auto& e : f.events)
        if (e.kind == FarEvent::FCT && e.verdict == FarEvent::NEW && e.seq == s7(k1 + 1)) return true;
      return false;
    }, 3000, "FCT k2 from A");
    uint64_t ack_sent = 0;
    if (!calibration) {
      s.run_until([&] { return s.dut[0].cycles + back >= retry_cycle; }, 3000, "ACK time");
      ack_sent = s.dut[0].cycles;
      f.ack(1, s7(k1 + 1));
    }
    size_t retry = 0;
    if (!f.expect(0, FarEvent::RETRY, 1, 0, 3000, "RETRY after the ACK timeout", &retry)) {
      h.error("case 2 step %d: %s", back, first_message(s).c_str());
      continue;
    }
    if (calibration) {
      retry_cycle = f.events[retry].cycle;
      continue;
    }
    steps++;
    // An ACK taken as the timeout expires holds the timeout while the control takes it, so
    // RETRY may come a few cycles late. An ignored ACK that restarted the timer would move it
    // by about ACK_TIMEOUT.
    int64_t moved = (int64_t)f.events[retry].cycle - (int64_t)retry_cycle;
    if (moved < 0 || moved > 16) h.error("case 2 step %d: RETRY moved by %" PRId64 " cycles", back, moved);
    else if (moved) printf("case 2 step %d: RETRY %" PRId64 " cycles later than without the ACK\n", back, moved);
    a_packets(s, 0, 1, 256);
    const FarEvent* next = f.wait(retry + 1, EV_ITEMS, 3000, "item after RETRY");
    if (!next) {
      h.error("case 2 step %d: %s", back, first_message(s).c_str());
      continue;
    }
    FarEvent e1 = *next;
    const char* outcome = "";
    if (e1.kind == FarEvent::DATA && e1.seq == s7(k1) && e1.pol == 1) {
      size_t at = 0;
      f.find(retry + 1, EV_ITEMS, &at);
      const FarEvent* e2 = f.wait(at + 1, EV_ITEMS, 3000, "item after the replayed frame");
      if (!e2) continue;
      if (e2->kind == FarEvent::FCT && e2->seq == s7(k1 + 1)) {
        outcome = "frame and FCT replayed (ACK ignored or after the replay)";
      } else if (e2->kind == FarEvent::DATA && e2->seq == s7(k1 + 2) && e2->pol == 1) {
        outcome = "frame finished, FCT not replayed";
        hits++;
      } else {
        h.error("case 2 step %d: after the replayed frame came kind %d (%d, %d)", back, (int)e2->kind, e2->pol, e2->seq);
      }
    } else if (e1.kind == FarEvent::DATA && e1.seq == s7(k1 + 2) && e1.pol == 1) {
      outcome = "nothing replayed";
    } else {
      h.error("case 2 step %d: first item after RETRY is kind %d (%d, %d)", back, (int)e1.kind, e1.pol, e1.seq);
    }
    f.auto_ack = true;
    f.ack(1, s7(k1 + 1));
    far_finish(s, 20000);
    if (f.cut_frames) h.error("case 2 step %d: a replayed frame was cut", back);
    if (s.failed()) h.error("case 2 step %d: %s", back, first_message(s).c_str());
    printf("case 2 ACK(1, %d) sent %3d cycles before RETRY reaches the far end: %s\n", s7(k1 + 1),
           (int)(retry_cycle - ack_sent), outcome);
  }
  if (!hits) h.error("case 2: no step freed the replayed frame while it was being replayed (%d steps)", steps);
}

// Case 3: A streams 64-word frames with ACKs held until the ACK timeout (300 here) expires in
// frame k. ACK(0, k-1) is swept cycle by cycle across the end of frame k. When it is taken
// after the timeout and before RETRY, the answer must be EDF(0, k), RETRY(1), frame k alone
// with EDF(1, k), and no word of frame k-1. Layer 1's cycle is not visible at the ports, so
// each step is classified by its outcome and at least four steps must give that answer.
struct Case3Result {
  bool ok = false;
  int64_t k = 0;
  uint64_t end_cycle = 0;  // EDF(0, k) at the far end
  std::string outcome;
};

static Case3Result case3_step(const Config& cfg, int64_t ack_cycle, int64_t k) {
  Case3Result r;
  std::unique_ptr<Harness> run = start_harness(cfg);
  Harness& s = *run;
  FarEnd& f = *s.far;
  apb_write(s, 0, reg::ACK_TIMEOUT, 300);
  if (!far_up(s)) {
    r.outcome = first_message(s);
    return r;
  }
  f.grant(0, 8);
  f.auto_credit = true;
  a_stream(s, 0, 256);
  new_frames(s, 3);
  f.auto_ack = false;
  s.run_cycles(30);
  int held_at = f.last_ack;
  if (ack_cycle > 0) {
    s.run_until([&] { return (int64_t)s.dut[0].cycles >= ack_cycle; }, 5000, "ACK time");
    f.ack(0, s7(k - 1));
  }
  size_t retry = 0;
  if (!f.wait(0, EV(FarEvent::RETRY), 2000, "RETRY", &retry)) {
    r.outcome = "no RETRY";
    r.ok = ack_cycle > 0;
    s.errors = 0;
    s.stop_sources();
    return r;
  }
  // frame k is the last new item before RETRY
  for (size_t i = 0; i < retry; i++)
    if (((EV_ITEMS >> f.events[i].kind) & 1) && f.events[i].verdict == FarEvent::NEW) {
      r.k++;
      r.end_cycle = f.events[i].cycle;
    }
  s.stop_sources();
  const FarEvent* e = f.wait(retry + 1, EV_ITEMS, 3000, "first replayed item");
  if (!e) {
    r.outcome = first_message(s);
    return r;
  }
  int first_seq = e->seq, first_pol = e->pol;
  s.run_cycles(600);
  if (s.failed()) {
    r.outcome = first_message(s);
    return r;
  }
  if (ack_cycle <= 0) {
    r.ok = true;
    r.outcome = "calibration";
    return r;
  }
  if (r.k != k) {
    r.outcome = "frame k moved, not comparable";
    return r;
  }
  size_t second = 0;
  f.find(retry + 1, EV_ITEMS, &second);
  const FarEvent* after = f.find(second + 1, EV_ITEMS);
  if (first_pol == 1 && first_seq == s7(k)) {
    if (after && after->verdict != FarEvent::NEW) {
      r.outcome = "frame k replayed, then an old item";
      return r;
    }
    r.ok = true;
    r.outcome = "case 3 answer: frame k alone";
  } else if (first_pol == 1 && first_seq == ((held_at + 1) & 0x7F)) {
    r.ok = true;
    r.outcome = "ACK taken after RETRY and ignored, replay from the last ACK";
  } else {
    r.outcome = "replay starts at an unexpected item";
  }
  return r;
}

static void run_far_case3(Harness& h) {
  Case3Result cal = case3_step(h.cfg, 0, 0);
  if (!cal.ok) {
    h.error("case 3 calibration: %s", cal.outcome.c_str());
    return;
  }
  int64_t k = cal.k;
  uint64_t end = cal.end_cycle;
  printf("case 3: timeout expires in frame %d, its EDF reaches the far end at cycle %" PRIu64 "\n", s7(k), end);
  int answers = 0;
  for (int back = 60; back >= -4; back--) {
    Case3Result r = case3_step(h.cfg, (int64_t)end - back, k);
    printf("case 3 ACK(0, %d) sent %3d cycles before EDF(0, %d) arrives: %s\n", s7(k - 1), back, s7(k),
           r.outcome.c_str());
    if (!r.ok) h.error("case 3 step %d: %s", back, r.outcome.c_str());
    answers += r.outcome.rfind("case 3 answer", 0) == 0;
  }
  if (answers < 4) h.error("case 3: only %d steps gave the case 3 answer, at least 4 expected", answers);
}


// ERROR TO DELIVERY
// Two instances on one lane at a 1 us round trip, every channel saturated both ways. Each
// frame hit by a corrupted word is followed to the first ACK or NACK of the receiver that
// covers its clean resend, which leaves only after the receiver committed the frame. The delay
// runs from the arrival of the corrupted word at the receiver's PHY to that feedback leaving
// the receiver's PHY, in receiver core cycles, against the 400-cycle bound.
static void cfg_error_delay(Config& c) {
  c.corrupt_every = 20000;
  c.max_cycles = 600000;
}
static void cfg_error_delay_heavy(Config& c) {
  c.corrupt_every = 2000;
  c.max_cycles = 600000;
}

static void run_error_delay(Harness& h) {
  PacketShape shape;
  shape.min_bytes = 64;
  shape.max_bytes = 4096;
  shape.gap_prob = 0.0;
  for (int d = 0; d < NUM_DUTS; d++)
    for (int c = 0; c < NUM_CH; c++) h.dut[d].masters[c].shape = shape;
  set_infinite(h, 0, true, false);
  set_infinite(h, 1, true, false);
  if (!h.run_until([&] { return delivered_bytes(h, 0) > 0 && delivered_bytes(h, 1) > 0; }, 200000,
                   "first deliveries"))
    return;
  uint64_t start_bytes[NUM_DUTS] = {delivered_bytes(h, 0), delivered_bytes(h, 1)};
  ps_t start = h.now;
  h.run_cycles(150000);
  double ns = (h.now - start) / 1000.0;
  h.stop_sources();
  h.drain(300000);
  for (int d = 0; d < NUM_DUTS; d++) {
    const LineChecker& l = h.line[d];
    double gbps = (delivered_bytes(h, d) - start_bytes[d]) * 8.0 / ns;
    double worst = 0;
    for (auto& item : l.accept_delays) {
      printf("DELAY %s item %" PRId64 ": %.0f core cycles from error to acceptance\n", d ? "B->A" : "A->B", item.first,
             item.second);
      worst = std::max(worst, item.second);
    }
    printf("ERROR DELAY %s: 1 word in %u corrupted per lane, payload %.3f Gb/s over %.1f us, %" PRIu64
           " frames hit, %zu followed to acceptance, worst %.0f cycles\n",
           d ? "B->A" : "A->B", h.cfg.corrupt_every, gbps, ns / 1000.0, l.damaged_frames, l.accept_delays.size(), worst);
    for (auto& item : l.accept_delays)
      if (item.second > 400)
        h.error("%s item %" PRId64 " accepted %.0f core cycles after its error, beyond 400", d ? "B->A" : "A->B",
                item.first, item.second);
    if (!l.awaiting_ack.empty())
      h.error("%s: %zu damaged frames resent but never covered by an ACK", d ? "B->A" : "A->B", l.awaiting_ack.size());
    if (l.damaged_frames == 0) h.error("%s: no frame was hit, the delay was not measured", d ? "B->A" : "A->B");
  }
}

// tests_mgmt.cpp
void mgmt_registers(Harness&), mgmt_registers_unaligned(Harness&), mgmt_registers_status_reset(Harness&);
void mgmt_link_reset_software(Harness&), mgmt_link_reset_after_tlast(Harness&), mgmt_link_reset_tx_discard(Harness&);
void mgmt_link_reset_nack_limit(Harness&), mgmt_link_reset_wake_timeout(Harness&), mgmt_lane_errors_failover(Harness&);
void mgmt_far_config(Config&), mgmt_far_no_progress(Harness&), mgmt_far_no_progress_nack(Harness&);
void mgmt_far_flow_error(Harness&), mgmt_far_irq_w1c_meets_event(Harness&);
void mgmt_qos_config(Config&), mgmt_qos_saturated_credit_barred(Harness&), mgmt_core_reset_both(Harness&);
void mgmt_link_reset_after_up(Harness&), mgmt_counter_saturation_config(Config&), mgmt_counter_saturation(Harness&);
void mgmt_link_reset_keeps_unsent(Harness&), mgmt_qos_shares_config(Config&), mgmt_qos_priority_shares(Harness&);
void mgmt_escalation_disabled(Harness&), mgmt_far_escalation_disabled(Harness&);
void mgmt_link_reset_discard_paused_source(Harness&), mgmt_qos_limit_lowered_config(Config&);
void mgmt_qos_limit_lowered_at_take(Harness&);

// tests_stress.cpp
void stress_qos_grant_across_replay_config(Config&), stress_qos_grant_across_replay(Harness&);
void stress_lane_change_config(Config&), stress_lane_change_loss_points(Harness&), stress_random_config(Config&);
void stress_random(Harness&), stress_channel_sink_stalled(Harness&), stress_broadcast_sink_stalled(Harness&);
void reset_sweep_a(Harness&), reset_sweep_b(Harness&), reset_sweep_both(Harness&);
void corner_core_reset_edges_a(Harness&), corner_core_reset_edges_b(Harness&);
void corner_far_ack_after_last_frame(Harness&), corner_far_second_nack_reason(Harness&);
void corner_far_replay_restarts(Harness&), corner_qos_schedule_write(Harness&), corner_irq_after_writes(Harness&);
void corner_cg_test_en_config(Config&), corner_clock_gates_forced_open(Harness&), corner_far_lane_init_timeout(Harness&);

// tests_wake.cpp
void wake_short_cable(Config&), wake_far_commit_one_lane(Harness&), wake_far_commit_two_lanes(Harness&);
void wake_far_commit_only_lane(Harness&);
// tests_frame_damage.cpp
void frame_damage_config(Config&), frame_damage_edf(Harness&), frame_damage_data(Harness&);
void frame_damage_ack(Harness&), frame_damage_eop_count(Harness&), frame_damage_two_words(Harness&);
void frame_damage_outside(Harness&);

static const TestCase TESTS[] = {
    {"smoke_one_channel", no_change, run_smoke},
    {"all_channels_both_ways", no_change, run_all_channels},
    {"random_backpressure", no_change, run_backpressure},
    {"short_packets", no_change, run_short_packets},
    {"tkeep_tuser", no_change, run_tkeep_tuser},
    {"clock_offsets", cfg_clock_offsets, run_all_channels},
    {"slow_line", cfg_slow_line, run_backpressure},
    {"core_reset_a", no_change, run_core_reset_a},
    {"core_reset_b", no_change, run_core_reset_b},
    {"lane_tx_reset_a", no_change, run_lane_tx_reset_a},
    {"lane_rx_reset_b", no_change, run_lane_rx_reset_b},
    {"lane_tx_reset_b", no_change, run_lane_tx_reset_b},
    {"lane_rx_reset_a", no_change, run_lane_rx_reset_a},
    {"long_round_trip", cfg_long_round_trip, run_long_round_trip},
    {"word_errors", cfg_word_errors, run_word_errors},
    {"dense_word_errors", cfg_dense_errors, run_word_errors},
    {"control_damaged_in_frame", no_change, run_control_damaged_in_frame},
    {"lane_cut_one_way", no_change, run_lane_cut},
    {"lane_loss_both_ways", no_change, run_lane_loss_both},
    {"init_fresh_flag_corrupted", no_change, run_init_fresh_flag_corrupted},
    {"throughput_one_lane", no_change, run_throughput},
    {"registers", no_change, mgmt_registers},
    {"throughput_two_lanes", no_change, run_throughput_two_lanes},
    {"word_errors_two_lanes", cfg_word_errors, run_word_errors_two_lanes},
    {"two_lane_traffic", cfg_two_lane_skew, run_two_lane_traffic},
    {"two_lane_loss", no_change, run_two_lane_loss},
    {"low_load_power", cfg_power, run_low_load_power},
    {"link_idle_power", no_change, run_link_idle_power},
    {"qos_shares", cfg_long, run_qos_shares},
    {"qos_schedule", no_change, run_qos_schedule},
    {"link_reset_register", no_change, run_link_reset_register},
    {"error_delay", cfg_error_delay, run_error_delay},
    {"error_delay_heavy", cfg_error_delay_heavy, run_error_delay},
    {"far_smoke", cfg_far, run_far_smoke},
    {"far_nack_while_freeing", cfg_far, run_far_nack_while_freeing},
    {"far_ack_nack_one_beat", cfg_far, run_far_ack_nack_one_beat},
    {"far_nack_ack_one_beat", cfg_far, run_far_nack_ack_one_beat},
    {"far_full_credit_tx", cfg_far, run_far_full_credit_tx},
    {"far_full_credit_rx", cfg_far, run_far_full_credit_rx},
    {"far_stale_ack", cfg_far, run_far_stale_ack},
    {"far_stale_frame", cfg_far, run_far_stale_frame},
    {"far_lost_nack", cfg_far, run_far_lost_nack},
    {"far_lost_retry", cfg_far, run_far_lost_retry},
    {"far_lost_retry_gap", cfg_far, run_far_lost_retry_gap},
    {"far_ack_timeout", cfg_far, run_far_ack_timeout},
    {"far_duplicate_fct", cfg_far, run_far_duplicate_fct},
    {"far_nack_in_replay", cfg_far, run_far_nack_in_replay},
    {"far_dr2_nack_mid_frame", cfg_far, run_far_dr2},
    {"far_dr12_no_full_in_replay", cfg_far, run_far_dr12},
    {"far_sr2_duplicate_then_new", cfg_far, run_far_sr2},
    {"far_two_crc8_one_beat", cfg_far, run_far_two_crc8_beat},
    {"far_idle_frames", cfg_far, run_far_idle_frames},
    {"far_case1_receiver", cfg_far, run_far_case1_receiver},
    {"far_case1_sender", cfg_far, run_far_case1_sender},
    {"far_case2_ack_in_replayed_frame", cfg_far, run_far_case2},
    {"far_case3_ack_at_frame_end", cfg_far, run_far_case3},
    {"registers_unaligned", no_change, mgmt_registers_unaligned},
    {"registers_status_reset", no_change, mgmt_registers_status_reset},
    {"link_reset_software", no_change, mgmt_link_reset_software},
    {"link_reset_after_tlast", no_change, mgmt_link_reset_after_tlast},
    {"link_reset_tx_discard", no_change, mgmt_link_reset_tx_discard},
    {"link_reset_discard_paused_source", no_change, mgmt_link_reset_discard_paused_source},
    {"core_reset_both", no_change, mgmt_core_reset_both},
    {"link_reset_after_up", no_change, mgmt_link_reset_after_up},
    {"link_reset_keeps_unsent", no_change, mgmt_link_reset_keeps_unsent},
    {"escalation_disabled", no_change, mgmt_escalation_disabled},
    {"far_escalation_disabled", mgmt_far_config, mgmt_far_escalation_disabled},
    {"counter_saturation", mgmt_counter_saturation_config, mgmt_counter_saturation},
    {"link_reset_nack_limit", no_change, mgmt_link_reset_nack_limit},
    {"link_reset_wake_timeout", no_change, mgmt_link_reset_wake_timeout},
    {"lane_errors_failover", no_change, mgmt_lane_errors_failover},
    {"far_link_reset_no_progress", mgmt_far_config, mgmt_far_no_progress},
    {"far_link_reset_no_progress_nack", mgmt_far_config, mgmt_far_no_progress_nack},
    {"far_link_reset_flow_error", mgmt_far_config, mgmt_far_flow_error},
    {"far_irq_w1c_meets_event", mgmt_far_config, mgmt_far_irq_w1c_meets_event},
    {"qos_saturated_credit_barred", mgmt_qos_config, mgmt_qos_saturated_credit_barred},
    {"qos_priority_shares", mgmt_qos_shares_config, mgmt_qos_priority_shares},
    {"qos_limit_lowered_at_take", mgmt_qos_limit_lowered_config, mgmt_qos_limit_lowered_at_take},
    {"long_round_trip_two_lanes", lane_test_configure, lane_test_run},
    {"fill_corrupt_light", lane_test_configure, lane_test_run},
    {"fill_corrupt_saturated", lane_test_configure, lane_test_run},
    {"data_into_fill_light", lane_test_configure, lane_test_run},
    {"data_into_fill_saturated", lane_test_configure, lane_test_run},
    {"four_lanes_3g125", lane_test_configure, lane_test_run},
    {"four_lanes_ppm", lane_test_configure, lane_test_run},
    {"skew_edge", lane_test_configure, lane_test_run},
    {"skew_edge_four_lanes", lane_test_configure, lane_test_run},
    {"lane_lost_one_way_two_lanes", lane_test_configure, lane_test_run},
    {"lane_lost_one_way_four_lanes", lane_test_configure, lane_test_run},
    {"lane_lost_in_lane_change", lane_test_configure, lane_test_run},
    {"lane_rx_reset_mid_traffic", lane_test_configure, lane_test_run},
    {"lane_tx_reset_mid_traffic", lane_test_configure, lane_test_run},
    {"lane_lost_mid_frame", lane_test_configure, lane_test_run},
    {"last_lane_lost_others_standby", lane_test_configure, lane_test_run},
    {"lane_enable_two_lanes", lane_test_configure, lane_test_run},
    {"lane_enable_four_lanes", lane_test_configure, lane_test_run},
    {"code_error_burst", lane_test_configure, lane_test_run},
    {"code_error_burst_threshold", lane_test_configure, lane_test_run},
    {"standby_answered_then_withdrawn", lane_test_configure, lane_test_run},
    {"link_reset_lane0_cut", lane_test_configure, lane_test_run},
    {"link_reset_at_b_lane0_cut", lane_test_configure, lane_test_run},
    {"power_up_lane0_cut", lane_test_configure, lane_test_run},
    {"lane_cfg_before_link_up", lane_test_configure, lane_test_run},
    {"lane_cfg_before_far_power_up", lane_test_configure, lane_test_run},
    {"lane0_disabled_after_link_reset", lane_test_configure, lane_test_run},
    {"marker_count_flip_two_lanes", lane_test_configure, lane_test_run},
    {"marker_count_flip_four_lanes", lane_test_configure, lane_test_run},
    {"marker_count_flip_two_lanes_6g25", lane_test_configure, lane_test_run},
    {"marker_code_error_two_lanes", lane_test_configure, lane_test_run},
    {"marker_code_error_four_lanes", lane_test_configure, lane_test_run},
    {"qos_grant_across_replay", stress_qos_grant_across_replay_config, stress_qos_grant_across_replay},
    {"lane_change_loss_points", stress_lane_change_config, stress_lane_change_loss_points},
    {"stress_random", stress_random_config, stress_random},
    {"channel_sink_stalled", no_change, stress_channel_sink_stalled},
    {"broadcast_sink_stalled", no_change, stress_broadcast_sink_stalled},
    {"link_reset_sweep_a", no_change, reset_sweep_a},
    {"link_reset_sweep_b", no_change, reset_sweep_b},
    {"link_reset_sweep_both", no_change, reset_sweep_both},
    {"core_reset_edges_a", no_change, corner_core_reset_edges_a},
    {"core_reset_edges_b", no_change, corner_core_reset_edges_b},
    {"lane_tx_reset_mid_traffic_a", lane_test_configure, lane_test_run},
    {"lane_rx_reset_mid_traffic_a", lane_test_configure, lane_test_run},
    {"far_ack_after_last_frame", cfg_far, corner_far_ack_after_last_frame},
    {"far_second_nack_reason", cfg_far, corner_far_second_nack_reason},
    {"far_replay_restarts", cfg_far, corner_far_replay_restarts},
    {"qos_schedule_write", no_change, corner_qos_schedule_write},
    {"irq_after_writes", no_change, corner_irq_after_writes},
    {"clock_gates_forced_open", corner_cg_test_en_config, corner_clock_gates_forced_open},
    {"far_lane_init_timeout", cfg_far, corner_far_lane_init_timeout},
    {"far_commit_one_lane", wake_short_cable, wake_far_commit_one_lane},
    {"far_commit_two_lanes", wake_short_cable, wake_far_commit_two_lanes},
    {"far_commit_only_lane", no_change, wake_far_commit_only_lane},
    {"far_code_error_edf", frame_damage_config, frame_damage_edf},
    {"far_code_error_data", frame_damage_config, frame_damage_data},
    {"far_code_error_ack_in_frame", frame_damage_config, frame_damage_ack},
    {"far_eop_count_invalid", frame_damage_config, frame_damage_eop_count},
    {"far_two_invalid_words_in_frame", frame_damage_config, frame_damage_two_words},
    {"far_code_error_outside_frame", frame_damage_config, frame_damage_outside},
    {"first_lanes_differ_6g25", align_test_configure, align_test_run},
    {"first_lanes_differ_power_up", align_test_configure, align_test_run},
    {"first_lanes_differ_four_lanes", align_test_configure, align_test_run},
    {"first_lanes_differ_far_reset", align_test_configure, align_test_run},
    {"standby_short_answer", standby_test_configure, standby_test_run},
    {"standby_answer_lost", standby_test_configure, standby_test_run},
    {"lane_loss_before_standby", standby_test_configure, standby_test_run},
    {"four_lanes_start_no_loss", standby_test_configure, standby_test_run},
    {"three_lanes_start_no_loss", standby_test_configure, standby_test_run},
};

// COMMAND LINE
static void usage() {
  fprintf(stderr,
          "usage: tb_link --test NAME [--seed N] [--cycles N] [--trace FILE] [--verbose] [--gate-rows N]\n"
          "       tb_link --list\n");
}

int main(int argc, char** argv) {
  Config cfg;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    auto value = [&]() -> const char* {
      if (i + 1 >= argc) {
        usage();
        exit(2);
      }
      return argv[++i];
    };
    if (a == "--test") cfg.test = value();
    else if (a == "--seed") cfg.seed = strtoull(value(), nullptr, 0);
    else if (a == "--cycles") cfg.max_cycles = strtoull(value(), nullptr, 0);
    else if (a == "--trace") cfg.trace_file = value();
    else if (a == "--verbose") cfg.verbose = true;
    else if (a == "--gate-rows") cfg.gate_rows = atoi(value());
    else if (a == "--list") {
      for (auto& t : TESTS) printf("%s\n", t.name);
      return 0;
    } else if (a.rfind("+verilator", 0) == 0) {
      continue;
    } else {
      usage();
      return 2;
    }
  }
  const TestCase* test = nullptr;
  for (auto& t : TESTS)
    if (cfg.test == t.name) test = &t;
  if (!test) {
    fprintf(stderr, "unknown test '%s'\n", cfg.test.c_str());
    usage();
    return 2;
  }

  // CRC check values from the specification
  const uint8_t check[] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  if (crc16_ccitt(check, 9) != 0x29B1 || crc8_07(check, 9) != 0xFB) {
    fprintf(stderr, "FAIL %s: the testbench CRC does not give the check values\n", cfg.test.c_str());
    return 1;
  }

  test->configure(cfg);
  Harness h(cfg);
  h.run_until([&] { return h.dut[0].rst_n && h.dut[1].rst_n; }, 100, "release of the first core reset");
  h.run_cycles(2);
  test->run(h);

  bool failed = h.failed();
  if (h.far && (failed || cfg.verbose)) {
    // decoded words from A as the far end saw them, newest last
    static const char* kinds[] = {"ACK", "NACK", "FULL", "RETRY", "SIF", "FCT", "DATA", "BC", "LANE_SET", "BAD"};
    size_t from = h.far->events.size() > 40 ? h.far->events.size() - 40 : 0;
    for (size_t i = from; i < h.far->events.size(); i++) {
      const FarEvent& e = h.far->events[i];
      printf("  far end event %zu cycle %" PRIu64 ": %s(%d, %d) ch %d words %d verdict %d\n", i, e.cycle,
             kinds[e.kind], e.pol, e.seq, e.channel, e.data_words, (int)e.verdict);
    }
  }
  printf("%s %s seed %" PRIu64 "\n", failed ? "FAIL" : "PASS", cfg.test.c_str(), cfg.seed);
  h.print_summary(stdout);
  if (failed) {
    std::vector<std::string> all = h.messages;
    for (int d = 0; d < NUM_DUTS; d++) all.insert(all.end(), h.line[d].messages.begin(), h.line[d].messages.end());
    all.insert(all.end(), h.tlm.messages.begin(), h.tlm.messages.end());
    for (size_t i = 0; i < all.size() && i < 12; i++) printf("  %s\n", all[i].c_str());
  }
  return failed ? 1 : 0;
}
