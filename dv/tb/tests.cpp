// Link tests on two instances back to back, and the command line of the testbench.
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
static uint64_t delivered_bytes(Harness& h, int dir) {
  uint64_t bytes = 0;
  for (int c = 0; c <= NUM_CH; c++) bytes += h.tlm.delivered[dir][c].bytes;
  return bytes;
}

static void drain_and_check(Harness& h, uint64_t limit) {
  if (h.run_until([&] { return h.traffic_done() && h.tlm.all_delivered(); }, limit, "delivery of all packets"))
    h.run_cycles(3000);  // anything extra shows up here
  h.tlm.finish_check();
}

static void both_ways(Harness& h, const PacketShape& shape, uint64_t packets, uint64_t messages, int mask = 0xFF) {
  h.start_traffic(0, shape, packets, messages, mask);
  h.start_traffic(1, shape, packets, messages, mask);
}

static void set_infinite(Harness& h, int d, bool on, bool broadcast = true) {
  for (int c = 0; c < NUM_CH; c++) h.dut[d].masters[c].infinite = on;
  h.dut[d].bc_master.infinite = on && broadcast;
}

static void stop_sources(Harness& h) {
  for (int d = 0; d < NUM_DUTS; d++) {
    set_infinite(h, d, false);
    for (int c = 0; c < NUM_CH; c++) {
      AxisMaster& m = h.dut[d].masters[c];
      m.packets_to_send = m.packets_started;
    }
    h.dut[d].bc_master.messages_to_send = h.dut[d].bc_master.messages_started;
  }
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
  if (op->done && op->wait_states)
    h.error("%s APB %s of %03x took %d wait states", d ? "B" : "A", write ? "write" : "read", addr, op->wait_states);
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
  drain_and_check(h, limit);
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
  drain_and_check(h, 200000);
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
  drain_and_check(h, 250000);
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
// and a second APB read in the first cycle after it.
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
  // The read held through reset completes in the first cycle after it, then the next one.
  if (during->done_cycle != released + 1)
    h.error("APB read held through reset completed in cycle %" PRIu64 ", reset ended in cycle %" PRIu64,
            during->done_cycle, released);
  if (after->wait_states)
    h.error("APB read right after reset took %d wait states", after->wait_states);
  expect_value(h, target, "ID read through the reset", during->rdata, reg::ID_VALUE);
  expect_value(h, target, "ID read after the reset", after->rdata, reg::ID_VALUE);
  if (during->slverr || after->slverr) h.error("PSLVERR on an ID read around the reset");

  // New traffic after the reset must arrive exactly.
  uint64_t before[NUM_DUTS][NUM_CH + 1];
  for (int d = 0; d < NUM_DUTS; d++)
    for (int c = 0; c <= NUM_CH; c++) before[d][c] = h.tlm.delivered[d][c].packets;
  h.run_cycles(30000);
  stop_sources(h);
  drain_and_check(h, 200000);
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
  drain_and_check(h, 400000);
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
  drain_and_check(h, 400000);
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

static void run_lane_cut(Harness& h) {
  PacketShape shape;
  both_ways(h, shape, 20, 30);
  if (!h.run_until([&] { return h.tlm.delivered[0][0].packets >= 2; }, 200000, "first deliveries before the cut"))
    return;
  double start = h.now / 1000.0 + 100.0;
  h.cut_lane(0, 0, start, 20000.0, false);
  drain_and_check(h, 500000);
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
  drain_and_check(h, 500000);
}

// REGISTER MAP
struct ResetValue {
  uint16_t addr;
  uint32_t value;
};

static const ResetValue RESET_VALUES[] = {
    {0x000, 0x59534C01}, {0x004, 0x00000002}, {0x014, 0}, {0x018, 0x00004011}, {0x01C, 16},
    {0x020, 2048}, {0x024, 2048}, {0x028, 1024}, {0x02C, 1024}, {0x030, 32},
    {0x034, 64}, {0x038, 4096}, {0x03C, 96}, {0x040, 8192}, {0x044, 0x00400300},
    {0x048, 0x10000400}, {0x04C, 0x04001020},
};

static void run_registers(Harness& h) {
  for (int d = 0; d < NUM_DUTS; d++) {
    for (auto& r : RESET_VALUES) {
      char what[32];
      snprintf(what, sizeof what, "register %03x", r.addr);
      expect_value(h, d, what, apb_read(h, d, r.addr), r.value);
    }
    for (int c = 0; c < NUM_CH; c++) {
      expect_value(h, d, "CH_CFG", apb_read(h, d, 0x080 + 4 * c), 0x800);
      expect_value(h, d, "SCHED_LO", apb_read(h, d, 0x0C0 + 8 * c), 0xFFFFFFFF);
      expect_value(h, d, "SCHED_HI", apb_read(h, d, 0x0C4 + 8 * c), 0xFFFFFFFF);
    }

    // unmapped offsets
    for (uint16_t addr : {0x050, 0x07C, 0x0A0, 0x0BC, 0x168, 0x1A0, 0x200, 0xFFC}) {
      uint32_t v = apb_read(h, d, addr, true);
      if (v) h.error("%s read of unmapped %03x returns %08x", d ? "B" : "A", addr, v);
      apb_write(h, d, addr, 0xFFFFFFFF, 0xF, true);
    }

    // byte strobes and read-only registers
    apb_write(h, d, reg::ACK_TIMEOUT, 0x0000ABCD, 0x1);
    expect_value(h, d, "ACK_TIMEOUT after a byte-0 write", apb_read(h, d, reg::ACK_TIMEOUT), 0x08CD);
    apb_write(h, d, reg::ACK_TIMEOUT, 2048);
    apb_write(h, d, reg::ID, 0);
    expect_value(h, d, "ID after a write", apb_read(h, d, reg::ID), reg::ID_VALUE);
    apb_write(h, d, reg::IRQ_ENABLE, 0x1);
  }

  // link up, its interrupt and a clearing write
  if (!h.run_until([&] { return (apb_read(h, 0, reg::STATUS) & 1) && (apb_read(h, 1, reg::STATUS) & 1); }, 100000,
                   "STATUS.LINK_UP at both ends"))
    return;
  for (int d = 0; d < NUM_DUTS; d++) {
    uint32_t status = apb_read(h, d, reg::STATUS);
    expect_value(h, d, "STATUS.TX_MASK", (status >> 4) & 0xF, 1);
    expect_value(h, d, "STATUS.RX_MASK", (status >> 8) & 0xF, 1);
    expect_value(h, d, "LANE_STATE lane 0", apb_read(h, d, reg::LANE_STATE) & 7, 5);
    expect_value(h, d, "IRQ_STATUS.LINK_UP", apb_read(h, d, reg::IRQ_STATUS) & 1, 1);
    expect_value(h, d, "irq with LINK_UP enabled", h.dut[d].top->irq, 1);
    apb_write(h, d, reg::IRQ_STATUS, 0x1);
    h.run_cycles(2);
    expect_value(h, d, "IRQ_STATUS.LINK_UP after clearing", apb_read(h, d, reg::IRQ_STATUS) & 1, 0);
    expect_value(h, d, "irq after clearing", h.dut[d].top->irq, 0);
  }

  // counters clear on write
  PacketShape shape;
  shape.max_bytes = 512;
  h.start_traffic(0, shape, 4, 0, 0x01);
  drain_and_check(h, 100000);
  if (h.failed()) return;
  uint32_t frames = apb_read(h, 0, reg::COUNTERS + 4 * reg::FRAMES_TX);
  if (!frames) h.error("A FRAMES_TX is zero after traffic");
  apb_write(h, 0, reg::COUNTERS + 4 * reg::FRAMES_TX, 0x1234);
  expect_value(h, 0, "FRAMES_TX after a write", apb_read(h, 0, reg::COUNTERS + 4 * reg::FRAMES_TX), 0);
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
  stop_sources(h);
  drain_and_check(h, 200000);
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
  stop_sources(h);
  drain_and_check(h, 600000);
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
  stop_sources(h);
  drain_and_check(h, 300000);
}

// THROUGHPUT
// Every channel saturated both ways with 64- to 4,096-byte packets, payload measured at the
// sinks over a window. One lane is reported only; the 9.2 Gb/s target is for two lanes.
static void throughput_test(Harness& h, double target_gbps) {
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
  h.run_cycles(30000);
  double ns = (h.now - start) / 1000.0;
  for (int d = 0; d < NUM_DUTS; d++) {
    double gbps = (delivered_bytes(h, d) - start_bytes[d]) * 8.0 / ns;
    printf("THROUGHPUT %s at %.3f Gb/s per lane: %.3f Gb/s payload over %.1f us\n", d ? "B->A" : "A->B",
           h.cfg.line_gbps, gbps, ns / 1000.0);
    if (target_gbps > 0 && gbps < target_gbps)
      h.error("%s payload %.3f Gb/s is below the %.2f Gb/s target", d ? "B->A" : "A->B", gbps, target_gbps);
  }
  stop_sources(h);
  drain_and_check(h, 300000);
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
  throughput_test(h, 9.2);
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
  drain_and_check(h, 500000);
}

// POWER
// 5% of the 10 Gb/s link each way, lanes 0 to 3 enabled from one to four. Over 500,000 cycles
// exactly one lane must be out of power-down for at least 90% of the cycles at each end.
static void cfg_power(Config& c) { c.max_cycles = 700000; }

static void run_low_load_power(Harness& h) {
  // LANE_EN 1111, LANES_MIN 1, LANES_MAX 4
  for (int d = 0; d < NUM_DUTS; d++) apb_write(h, d, 0x018, 0x0000401F);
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
  h.run_cycles(500000);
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
  stop_sources(h);
  drain_and_check(h, 150000);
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
    {"lane_cut_one_way", no_change, run_lane_cut},
    {"lane_loss_both_ways", no_change, run_lane_loss_both},
    {"throughput_one_lane", no_change, run_throughput},
    {"registers", no_change, run_registers},
    {"throughput_two_lanes", no_change, run_throughput_two_lanes},
    {"word_errors_two_lanes", cfg_word_errors, run_word_errors_two_lanes},
    {"two_lane_traffic", cfg_two_lane_skew, run_two_lane_traffic},
    {"two_lane_loss", no_change, run_two_lane_loss},
    {"low_load_power", cfg_power, run_low_load_power},
    {"qos_shares", cfg_long, run_qos_shares},
    {"qos_schedule", no_change, run_qos_schedule},
    {"link_reset_register", no_change, run_link_reset_register},
    {"far_smoke", cfg_far, run_far_smoke},
};

// COMMAND LINE
static void usage() {
  fprintf(stderr,
          "usage: tb_link --test NAME [--seed N] [--cycles N] [--trace FILE] [--verbose]\n"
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
