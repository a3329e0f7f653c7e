// Link tests on two instances back to back, and the command line of the testbench.
#include <cinttypes>
#include <cstdlib>
#include <cstring>

#include "tb.h"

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

static void set_infinite(Harness& h, int d, bool on) {
  for (int c = 0; c < NUM_CH; c++) h.dut[d].masters[c].infinite = on;
  h.dut[d].bc_master.infinite = on;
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
  drain_and_check(h, 350000);
}

static void run_backpressure(Harness& h) {
  PacketShape shape;
  shape.max_bytes = 1024;
  shape.gap_prob = 0.3;
  h.set_backpressure(0.4);
  both_ways(h, shape, 10, 40);
  drain_and_check(h, 350000);
}

static void run_short_packets(Harness& h) {
  PacketShape shape;
  shape.min_bytes = 1;
  shape.max_bytes = 24;
  shape.gap_prob = 0.1;
  both_ways(h, shape, 60, 20);
  drain_and_check(h, 250000);
}

static void run_tkeep_tuser(Harness& h) {
  PacketShape shape;
  shape.max_bytes = 300;
  shape.user_prob = 0.3;
  shape.bad_keep_prob = 0.2;
  h.set_backpressure(0.7);
  both_ways(h, shape, 20, 0);
  drain_and_check(h, 250000);
}

static void cfg_clock_offsets(Config& c) {
  c.core_ppm[0] = 100;
  c.core_ppm[1] = -100;
  c.lane_ppm[0] = -50;
  c.lane_ppm[1] = 50;
  c.skew_ns[0][0] = 3.1;
  c.skew_ns[1][0] = 7.7;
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
    after = h.dut[d].apb.submit(0x000, false);
  };
  h.reset_core(target, 24);
  h.run_cycles(2);
  during = h.dut[target].apb.submit(0x000, false);
  if (!h.run_until([&] { return released != 0; }, 200, "end of the core reset")) return;
  if (!h.run_until([&] { return during->done && after && after->done; }, 100, "APB reads after the reset")) return;
  if (during->done && during->wait_states < 20)
    h.error("APB read issued in reset completed after %d wait states, before the reset ended", during->wait_states);
  if (after->done && after->wait_states > 1)
    h.error("APB read in the first cycle after reset took %d wait states", after->wait_states);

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
static void run_lane_rx_reset_b(Harness& h) { lane_reset_test(h, 1, false); }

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

// THROUGHPUT
// Every channel saturated both ways; the figure is reported and not judged on one lane.
static void run_throughput(Harness& h) {
  PacketShape shape;
  shape.min_bytes = 64;
  shape.max_bytes = 4096;
  shape.gap_prob = 0.0;
  for (int d = 0; d < NUM_DUTS; d++)
    for (int c = 0; c < NUM_CH; c++) h.dut[d].masters[c].shape = shape;
  set_infinite(h, 0, true);
  set_infinite(h, 1, true);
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
    printf("THROUGHPUT %s one lane at %.3f Gb/s: %.3f Gb/s payload over %.1f us\n", d ? "B->A" : "A->B",
           h.cfg.line_gbps, gbps, ns / 1000.0);
  }
  stop_sources(h);
  drain_and_check(h, 300000);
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
    {"word_errors", cfg_word_errors, run_word_errors},
    {"dense_word_errors", cfg_dense_errors, run_word_errors},
    {"lane_cut_one_way", no_change, run_lane_cut},
    {"lane_loss_both_ways", no_change, run_lane_loss_both},
    {"throughput_one_lane", no_change, run_throughput},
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

  test->configure(cfg);
  Harness h(cfg);
  // all resets held for their first cycles, then the test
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
