// Link tests of link-reset requests swept over the cycles around the first link up.
#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <memory>
#include <string>

#include "../../include/ysl_regs.h"
#include "tb.h"

namespace {

const char* dir_name(int d) { return d ? "B->A" : "A->B"; }

bool link_up_both(Harness& h) {
  return (read_reg(h, 0, YSL_REG_STATUS) & YSL_STATUS_LINK_UP) && (read_reg(h, 1, YSL_REG_STATUS) & YSL_STATUS_LINK_UP);
}

std::string first_message(Harness& s) {
  std::vector<std::string> all = s.messages;
  for (int d = 0; d < NUM_DUTS; d++) all.insert(all.end(), s.line[d].messages.begin(), s.line[d].messages.end());
  all.insert(all.end(), s.tlm.messages.begin(), s.tlm.messages.end());
  return all.empty() ? std::string("failed") : all.front();
}

std::unique_ptr<Harness> start_harness(const Config& cfg) {
  std::unique_ptr<Harness> s(new Harness(cfg));
  s->run_until([&] { return s->dut[0].rst_n && s->dut[1].rst_n; }, 100, "release of the first core reset");
  s->run_cycles(2);
  return s;
}

// Packets of up to 1,024 bytes on every channel both ways, a few per 10,000 cycles each, from
// the start, so frames are in flight when the larger offsets hit.
void light_traffic(Harness& s) {
  PacketShape shape;
  shape.min_bytes = 1;
  shape.max_bytes = 1024;
  shape.gap_prob = 0.2;
  shape.start_prob = 0.002;
  for (int d = 0; d < NUM_DUTS; d++) {
    for (int c = 0; c < NUM_CH; c++) {
      s.dut[d].masters[c].shape = shape;
      s.dut[d].masters[c].infinite = true;
    }
    s.dut[d].bc_master.infinite = true;
    s.dut[d].bc_master.gap_prob = 0.998;
  }
}

// Line activity every 64 cycles of A, which shows that two runs of one seed stay in step.
void checkpoint(Harness& s, std::vector<uint64_t>& trace) {
  while (s.dut[0].cycles >= 64 * (trace.size() + 1))
    trace.push_back(s.line[0].words_total * 1000003ull + s.line[1].words_total);
}

// CALIBRATION
// The first cycle in which each end shows STATUS.LINK_UP. STATUS is read back to back, one read
// every three cycles, in three runs that start their reads one cycle apart, and the earliest
// read to show LINK_UP in any run gives the cycle. Reads change nothing on the link, so every
// run of the seed brings the link up in the same cycle.
struct FirstUp {
  uint64_t cycle[NUM_DUTS] = {UINT64_MAX, UINT64_MAX};
  ps_t time[NUM_DUTS] = {};
  uint64_t reference[NUM_DUTS] = {};  // each end's cycle in which both ends first show it
  std::vector<uint64_t> trace;
};

bool calibrate(Harness& h, FirstUp& up) {
  for (int phase = 0; phase < 3; phase++) {
    std::unique_ptr<Harness> run = start_harness(h.cfg);
    Harness& s = *run;
    light_traffic(s);
    std::vector<uint64_t> trace;
    uint64_t first_read = s.dut[0].cycles + phase;
    while (s.dut[0].cycles < first_read) {
      s.step();
      checkpoint(s, trace);
    }
    std::shared_ptr<ApbOp> op[NUM_DUTS];
    bool found[NUM_DUTS] = {};
    bool done = s.run_until([&] {
      checkpoint(s, trace);
      for (int d = 0; d < NUM_DUTS; d++) {
        if (found[d]) continue;
        if (op[d] && op[d]->done) {
          if (op[d]->rdata & YSL_STATUS_LINK_UP) {
            found[d] = true;
            if (op[d]->done_cycle < up.cycle[d]) {
              up.cycle[d] = op[d]->done_cycle;
              up.time[d] = s.now;
            }
          }
          op[d] = nullptr;
        }
        if (!found[d] && !op[d]) op[d] = s.dut[d].apb.submit(YSL_REG_STATUS, false);
      }
      return found[0] && found[1];
    }, 100000, "STATUS.LINK_UP at both ends");
    if (!done) {
      h.error("calibration run %d: %s", phase, first_message(s).c_str());
      return false;
    }
    size_t common = std::min(trace.size(), up.trace.size());
    if (phase > 0 && !std::equal(trace.begin(), trace.begin() + common, up.trace.begin())) {
      h.error("calibration run %d left the path of run 0, so the link-up cycle is not exact", phase);
      return false;
    }
    if (trace.size() > up.trace.size()) up.trace = trace;
  }

  // Each end's cycle at or after the time the later end first shows LINK_UP.
  ps_t both = std::max(up.time[0], up.time[1]);
  for (int d = 0; d < NUM_DUTS; d++) {
    double period = h.dut[d].clk.period_ps;
    up.reference[d] = up.cycle[d] + (uint64_t)std::ceil((double)(both - up.time[d]) / period - 1e-6);
  }
  printf("LINK UP first shown by A in cycle %" PRIu64 " and by B in cycle %" PRIu64
         "; both show it from A cycle %" PRIu64 " and B cycle %" PRIu64 "\n",
         up.cycle[0], up.cycle[1], up.reference[0], up.reference[1]);
  return true;
}

// ONE REQUEST
// A fresh run of the seed, with CTRL.LINK_RST written at the chosen ends so that each write
// completes, with s_apb_pready high, `offset` cycles after that end's reference cycle.
struct PointResult {
  bool ok = false;
  uint32_t resets[NUM_DUTS] = {};
  uint64_t up_again = 0;  // A cycles from the request to LINK_UP at both ends
  uint64_t delivered = 0;  // packets delivered once the link was up again
};

PointResult sweep_point(Harness& h, const FirstUp& up, const bool at[NUM_DUTS], int offset, std::string* why) {
  PointResult r;
  std::unique_ptr<Harness> run = start_harness(h.cfg);
  Harness& s = *run;
  light_traffic(s);
  std::vector<uint64_t> trace;
  const uint64_t apb_latency = 3;  // submit to the cycle with PREADY high, one wait state
  uint64_t target[NUM_DUTS], count_at[NUM_DUTS];
  for (int d = 0; d < NUM_DUTS; d++) {
    target[d] = up.reference[d] + offset;
    count_at[d] = up.reference[d] - 5 - 40;
  }

  // LINK_RESETS before the request, read well clear of it
  uint32_t before[NUM_DUTS] = {};
  std::shared_ptr<ApbOp> count[NUM_DUTS], request[NUM_DUTS];
  bool ready = s.run_until([&] {
    checkpoint(s, trace);
    bool all = true;
    for (int d = 0; d < NUM_DUTS; d++) {
      if (!count[d] && s.dut[d].cycles >= count_at[d]) count[d] = s.dut[d].apb.submit(YSL_REG_COUNTER(YSL_CNT_LINK_RESETS), false);
      if (!count[d] || !count[d]->done) all = false;
    }
    return all;
  }, 100000, "LINK_RESETS before the request");
  if (!ready) {
    *why = first_message(s);
    return r;
  }
  for (int d = 0; d < NUM_DUTS; d++) before[d] = count[d]->rdata;

  bool sent = s.run_until([&] {
    checkpoint(s, trace);
    bool all = true;
    for (int d = 0; d < NUM_DUTS; d++) {
      if (!at[d]) continue;
      if (!request[d] && s.dut[d].cycles + apb_latency >= target[d]) {
        if (!request[0] && !request[1]) s.tlm.expect_link_reset();
        request[d] = s.dut[d].apb.submit(YSL_REG_CTRL, true, YSL_CTRL_LINK_RST | YSL_CTRL_ESC_EN);
      }
      if (!request[d] || !request[d]->done) all = false;
    }
    return all;
  }, 200000, "the link reset request");
  if (!sent) {
    *why = first_message(s);
    return r;
  }
  uint64_t request_cycle = s.dut[0].cycles;
  for (int d = 0; d < NUM_DUTS; d++)
    if (at[d] && request[d]->done_cycle != target[d]) {
      *why = std::string(end_name(d)) + " request completed in cycle " + std::to_string(request[d]->done_cycle) +
             ", not in cycle " + std::to_string(target[d]);
      return r;
    }
  size_t common = std::min(trace.size(), up.trace.size());
  if (!std::equal(trace.begin(), trace.begin() + common, up.trace.begin())) {
    *why = "the run left the path of the calibration runs, so the offset is not exact";
    return r;
  }

  // The link must come up again and stay up with one link reset counted at each end.
  s.run_cycles(200);
  if (!s.run_until([&] { return link_up_both(s); }, 20000, "STATUS.LINK_UP at both ends after the request")) {
    *why = first_message(s);
    for (int d = 0; d < NUM_DUTS; d++) r.resets[d] = read_reg(s, d, YSL_REG_COUNTER(YSL_CNT_LINK_RESETS)) - before[d];
    return r;
  }
  r.up_again = s.dut[0].cycles - request_cycle;
  s.run_cycles(3000);
  for (int d = 0; d < NUM_DUTS; d++) r.resets[d] = read_reg(s, d, YSL_REG_COUNTER(YSL_CNT_LINK_RESETS)) - before[d];
  std::string counts = "LINK_RESETS rose by " + std::to_string(r.resets[0]) + " at A and " +
                       std::to_string(r.resets[1]) + " at B 3,000 cycles after the link came up again";
  // Ends that keep resetting each other carry no traffic, so the delivery check is left out then.
  if (r.resets[0] > 1 || r.resets[1] > 1 || !link_up_both(s)) {
    *why = counts;
    return r;
  }
  if (r.resets[0] != 1 || r.resets[1] != 1) s.error("%s", counts.c_str());
  for (int dir = 0; dir < NUM_DUTS; dir++)
    if (s.tlm.at_risk[dir]) {
      *why = std::string(r.resets[0] != 1 || r.resets[1] != 1 ? counts + ", and " : "") +
             "the reference model never saw both ends restart their link state (" + dir_name(dir) + ")";
      return r;
    }

  // Packets taken from here on must arrive exactly, on every channel both ways.
  uint64_t delivered[NUM_DUTS][NUM_CH] = {};
  for (int d = 0; d < NUM_DUTS; d++)
    for (int c = 0; c < NUM_CH; c++) delivered[d][c] = s.tlm.delivered[d][c].packets;
  s.run_cycles(5000);
  s.stop_sources();
  s.drain(60000);
  for (int d = 0; d < NUM_DUTS; d++)
    for (int c = 0; c < NUM_CH; c++) {
      uint64_t got = s.tlm.delivered[d][c].packets - delivered[d][c];
      r.delivered += got;
      if (!got) s.error("%s ch %d delivered nothing once the link was up again", dir_name(d), c);
    }
  for (int d = 0; d < NUM_DUTS; d++) {
    uint32_t resets = read_reg(s, d, YSL_REG_COUNTER(YSL_CNT_LINK_RESETS)) - before[d];
    if (resets != r.resets[d]) s.error("%s LINK_RESETS rose again while the traffic ran", end_name(d));
  }
  if (s.failed()) {
    std::vector<std::string> all = s.messages;
    all.insert(all.end(), s.tlm.messages.begin(), s.tlm.messages.end());
    *why = all.size() > 1 ? all[0] + "; " + all[1] : first_message(s);
    return r;
  }
  r.ok = true;
  return r;
}

// SWEEP
// A link reset is requested with CTRL.LINK_RST at A, at B or at both ends at once, the write
// completing k cycles after the cycle in which both ends first show STATUS.LINK_UP, for k from
// -5 to 40. Every request must give exactly one link reset at each end (LINK_RESETS), the link
// must come up again and stay up, and packets taken once both ends are up again must arrive
// exactly. The seed picks the part of the offsets that a run covers: -5 to 9, 10 to 24 or 25 to
// 40, so each run stays short. A failing offset does not stop the sweep.
void run_sweep(Harness& h, bool at_a, bool at_b) {
  const bool at[NUM_DUTS] = {at_a, at_b};
  const char* who = at_a && at_b ? "both ends" : at_a ? "A" : "B";
  static const int FIRST[] = {-5, 10, 25}, LAST[] = {9, 24, 40};
  int part = (int)((h.cfg.seed + 2) % 3);
  FirstUp up;
  if (!calibrate(h, up)) return;
  int failed = 0;
  for (int offset = FIRST[part]; offset <= LAST[part]; offset++) {
    std::string why;
    PointResult r = sweep_point(h, up, at, offset, &why);
    if (r.ok) {
      printf("SWEEP request at %s, offset %+d: one link reset at each end, link up again %" PRIu64
             " cycles after the request, %" PRIu64 " packets delivered after it\n",
             who, offset, r.up_again, r.delivered);
    } else {
      failed++;
      printf("SWEEP request at %s, offset %+d: FAIL, LINK_RESETS +%u at A and +%u at B: %s\n", who, offset,
             r.resets[0], r.resets[1], why.c_str());
      h.error("request at %s, offset %+d: %s", who, offset, why.c_str());
    }
  }
  printf("SWEEP request at %s, offsets %d to %d: %d of %d failed\n", who, FIRST[part], LAST[part], failed,
         LAST[part] - FIRST[part] + 1);
}

}  // namespace

void reset_sweep_a(Harness& h) { run_sweep(h, true, false); }
void reset_sweep_b(Harness& h) { run_sweep(h, false, true); }
void reset_sweep_both(Harness& h) { run_sweep(h, true, true); }
