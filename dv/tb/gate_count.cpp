// Clock gate activity of both instances, read from the counters bound to every ysl_clock_gate.
#include <algorithm>
#include <cinttypes>
#include <map>
#include <string>

#include "Vysl_top__Dpi.h"
#include "gate_flops.h"
#include "svdpi.h"
#include "tb.h"

// REGISTRY
// Each counter registers from its initial block, during the first evaluation of its model.
Harness* gate_registering_harness = nullptr;
int gate_registering_dut = 0;

// Scope names are "<model>.ysl_top.<path>.u_gate_count"; keep the path below ysl_top.
static std::string gate_path(const char* scope_name) {
  std::string name = scope_name ? scope_name : "?";
  size_t top = name.find("ysl_top.");
  if (top != std::string::npos) name = name.substr(top + 8);
  const std::string leaf = ".u_gate_count";
  if (name.size() > leaf.size() && name.compare(name.size() - leaf.size(), leaf.size(), leaf) == 0)
    name.resize(name.size() - leaf.size());
  return name;
}

extern "C" void ysl_gate_count_register(int flops) {
  if (!gate_registering_harness) return;
  svScope scope = svGetScope();
  gate_registering_harness->gate_scopes.push_back(
      {gate_registering_dut, scope, gate_path(svGetNameFromScope(scope)), flops});
}

extern "C" void ysl_gate_window_register() {
  if (!gate_registering_harness) return;
  gate_registering_harness->gate_window_scope[gate_registering_dut] = svGetScope();
}

// WINDOW AND READOUT
void Harness::gate_window(bool open) {
  for (int d = 0; d < NUM_DUTS; d++) {
    if (!gate_window_scope[d]) {
      error("%s: no gate window module was registered, the clock gate counters are not bound", d ? "B" : "A");
      continue;
    }
    svSetScope(gate_window_scope[d]);
    ysl_gate_window_set(open);
  }
}

double GateReport::disabled_share() const {
  double disabled = 0, total = 0;
  for (auto& g : gates) {
    disabled += (double)g.flops * g.disabled;
    total += (double)g.flops * g.total;
  }
  return total > 0 ? disabled / total : 0.0;
}

GateReport Harness::gate_report(int d) {
  GateReport r;
  if (!gate_window_scope[d]) return r;
  long long core = 0, tx = 0, rx[NUM_LANES] = {};
  svSetScope(gate_window_scope[d]);
  ysl_gate_window_read(&core, &tx, &rx[0], &rx[1], &rx[2], &rx[3]);
  r.core_cycles = core;
  r.tx_cycles = tx;
  for (int i = 0; i < NUM_LANES; i++) r.rx_cycles[i] = rx[i];
  for (auto& s : gate_scopes) {
    if (s.dut != d) continue;
    GateActivity g;
    g.path = s.path;
    g.flops = s.flops;
    long long disabled = 0, total = 0;
    svSetScope(s.scope);
    ysl_gate_count_read(&disabled, &total);
    g.disabled = disabled;
    g.total = total;
    // The clock is told by its cycle count in the window, and lane clocks with equal counts are
    // all named. A gate fed from another gate's output matches no port clock.
    if (g.total == r.core_cycles) g.domain = "clk";
    static const char* lane_names[NUM_LANES] = {"rx0", "rx1", "rx2", "rx3"};
    if (g.total == r.tx_cycles) g.domain += g.domain.empty() ? "tx" : "/tx";
    for (int i = 0; i < NUM_LANES; i++)
      if (g.total == r.rx_cycles[i]) g.domain += std::string(g.domain.empty() ? "" : "/") + lane_names[i];
    if (g.domain.empty()) g.domain = "gated";
    r.gates.push_back(g);
  }

  // FREE-RUNNING FLOPS
  // Storage and pipeline flops without a gate count as enabled on every cycle of their clock. The
  // counts come from the Yosys elaboration (gate_flops.h), not from the simulation.
  auto free_running = [&](const char* name, const char* domain, int flops, uint64_t cycles) {
    if (flops <= 0) return;
    GateActivity g;
    g.path = name;
    g.flops = flops;
    g.disabled = 0;
    g.total = cycles;
    g.domain = domain;
    r.gates.push_back(g);
  };
  free_running("(free-running clk)", "clk", FREE_FLOPS_CLK, r.core_cycles);
  free_running("(free-running tx_lane_clk)", "tx", FREE_FLOPS_TX_LANE_CLK, r.tx_cycles);
  static const char* rx_names[NUM_LANES] = {"(free-running rx_lane_clk[0])", "(free-running rx_lane_clk[1])",
                                            "(free-running rx_lane_clk[2])", "(free-running rx_lane_clk[3])"};
  static const char* rx_domains[NUM_LANES] = {"rx0", "rx1", "rx2", "rx3"};
  for (int i = 0; i < NUM_LANES; i++) free_running(rx_names[i], rx_domains[i], FREE_FLOPS_RX_LANE_CLK[i], r.rx_cycles[i]);
  return r;
}

// SUMMARY
static bool is_free_running(const GateActivity& g) { return g.path.compare(0, 14, "(free-running ") == 0; }

// Units are the gate paths without the gate instance, with generate indices folded together.
static std::string unit_of(const std::string& path) {
  if (!path.empty() && path[0] == '(') return path;
  size_t dot = path.rfind('.');
  std::string unit = dot == std::string::npos ? std::string("(top)") : path.substr(0, dot);
  std::string folded;
  for (size_t i = 0; i < unit.size(); i++) {
    if (unit[i] == '[') {
      size_t close = unit.find(']', i);
      if (close != std::string::npos) {
        folded += "[*]";
        i = close;
        continue;
      }
    }
    folded += unit[i];
  }
  return folded;
}

void print_gate_report(FILE* out, const char* label, const GateReport& r, int worst_gates) {
  double disabled = 0, total = 0;
  uint64_t flops = 0, free_flops = 0;
  size_t gate_count = 0;
  int gated_clock = 0;
  for (auto& g : r.gates) {
    disabled += (double)g.flops * g.disabled;
    total += (double)g.flops * g.total;
    if (is_free_running(g)) {
      free_flops += g.flops;
      continue;
    }
    flops += g.flops;
    gate_count++;
    if (g.domain == "gated") gated_clock++;
  }
  double enabled = total - disabled;
  fprintf(out,
          "GATES %s: clock-disabled %.1f%% of %.4g storage and pipeline flop-cycles, %" PRIu64
          " flops behind %zu gates and %" PRIu64 " on free-running clocks; window clk %" PRIu64
          " tx_lane_clk %" PRIu64 " rx_lane_clk %" PRIu64 " %" PRIu64 " %" PRIu64 " %" PRIu64 " cycles\n",
          label, total > 0 ? 100.0 * disabled / total : 0.0, total, flops, gate_count, free_flops, r.core_cycles,
          r.tx_cycles, r.rx_cycles[0], r.rx_cycles[1], r.rx_cycles[2], r.rx_cycles[3]);
  if (flops != (uint64_t)GATED_FLOPS)
    fprintf(out, "GATES %s: the gates hold %" PRIu64 " flops but gate_flops.h was made for %d; run make gate-table\n",
            label, flops, GATED_FLOPS);

  // Control state is not in the figure. This line counts it as never disabled, for information.
  double control = (double)CONTROL_FLOPS_CLK * r.core_cycles + (double)CONTROL_FLOPS_TX_LANE_CLK * r.tx_cycles;
  for (int i = 0; i < NUM_LANES; i++) control += (double)CONTROL_FLOPS_RX_LANE_CLK[i] * r.rx_cycles[i];
  fprintf(out, "GATES %s: %.1f%% of all flop-cycles, control state on free-running clocks included\n", label,
          total + control > 0 ? 100.0 * disabled / (total + control) : 0.0);
  if (gated_clock)
    fprintf(out, "GATES %s: %d gates run on a clock below every port clock and count with that clock\n", label,
            gated_clock);

  struct Unit {
    int gates = 0;
    uint64_t flops = 0;
    double disabled = 0, total = 0;
  };
  std::map<std::string, Unit> units;
  for (auto& g : r.gates) {
    Unit& u = units[unit_of(g.path)];
    u.gates++;
    u.flops += g.flops;
    u.disabled += (double)g.flops * g.disabled;
    u.total += (double)g.flops * g.total;
  }
  std::vector<std::pair<std::string, Unit>> sorted(units.begin(), units.end());
  std::sort(sorted.begin(), sorted.end(), [](const std::pair<std::string, Unit>& a, const std::pair<std::string, Unit>& b) {
    return a.second.total - a.second.disabled > b.second.total - b.second.disabled;
  });
  fprintf(out, "  %-44s %6s %7s %9s %10s\n", "unit (by enabled flop-cycles)", "gates", "flops", "disabled",
          "of enabled");
  for (auto& entry : sorted) {
    const Unit& u = entry.second;
    double on = u.total - u.disabled;
    fprintf(out, "  %-44s %6d %7" PRIu64 " %8.1f%% %9.1f%%\n", entry.first.c_str(), u.gates, u.flops,
            u.total > 0 ? 100.0 * u.disabled / u.total : 0.0, enabled > 0 ? 100.0 * on / enabled : 0.0);
  }

  std::vector<const GateActivity*> gates;
  for (auto& g : r.gates) gates.push_back(&g);
  std::sort(gates.begin(), gates.end(), [](const GateActivity* a, const GateActivity* b) {
    return (double)a->flops * (a->total - a->disabled) > (double)b->flops * (b->total - b->disabled);
  });
  fprintf(out, "  %-60s %6s %-15s %9s %10s\n", "gate (most enabled flop-cycles first)", "flops", "clock", "disabled",
          "of enabled");
  for (int n = 0; n < worst_gates && n < (int)gates.size(); n++) {
    const GateActivity& g = *gates[n];
    double on = (double)g.flops * (g.total - g.disabled);
    fprintf(out, "  %-60s %6d %-15s %8.1f%% %9.1f%%\n", g.path.c_str(), g.flops, g.domain.c_str(),
            g.total ? 100.0 * g.disabled / g.total : 0.0, enabled > 0 ? 100.0 * on / enabled : 0.0);
  }
}
