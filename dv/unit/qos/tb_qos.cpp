// Unit testbench of the QoS arbiter against a model of the precedence rule.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vysl_qos.h"
#include "verilated.h"

static const int NUM_CH = 8;
static const int NUM_SLOTS = 64;
static const int FRAME_UNITS = 64;
static const int HISTORY = 4;       // eligibility of cycles t-3 to t may explain a grant in t
static const int GRANT_LATENCY = 5;  // cycles from a take or a change of eligibility to the next grant

// TEST SETTINGS
struct Settings {
  std::string name;
  uint32_t seed = 1;
  long cycles = 40000;
  int slot_len = 96;
  int credit_limit = 4096;
  int prio[NUM_CH] = {0, 0, 0, 0, 0, 0, 0, 0};
  int resv[NUM_CH] = {8, 8, 8, 8, 8, 8, 8, 8};
  uint64_t sched[NUM_CH];
  bool random_prio = false;
  bool random_resv = false;
  bool random_sched = false;
  double sched_density = 0.5;
  double take_prob = 1.0;
  double stay_ready = 1.0;   // ready again after a take
  double ready_rise = 1.0;   // per cycle, a channel that is not ready becomes ready
  double ready_drop = 0.0;   // per cycle, a ready channel drops without a take
  double sched_write = 0.0;  // per cycle, one channel's schedule is rewritten
  double link_reset = 0.0;   // per cycle, a link reset starts
  bool check_shares = false;
  long share_frames = 10000;
  bool barred_top = false;   // channel 0 has the top priority and is barred in slots 0 to 47
  bool trace = false;
  Settings() {
    for (int c = 0; c < NUM_CH; c++) sched[c] = ~0ull;
  }
};

// REFERENCE MODEL
struct Model {
  int credit[NUM_CH];
  int last = NUM_CH - 1;
  long frames[NUM_CH];

  void clear() {
    for (int c = 0; c < NUM_CH; c++) credit[c] = 0;
    last = NUM_CH - 1;
  }

  void take(int chan, const int* resv, int limit) {
    for (int c = 0; c < NUM_CH; c++) {
      int value = credit[c] + resv[c] - (c == chan ? FRAME_UNITS : 0);
      if (value > limit) value = limit;
      if (value < -limit) value = -limit;
      credit[c] = value;
    }
    last = chan;
    frames[chan]++;
  }

  // true when channel a precedes channel b
  bool precedes(int a, int b, const int* prio) const {
    bool a_nonneg = credit[a] >= 0;
    bool b_nonneg = credit[b] >= 0;
    if (a_nonneg != b_nonneg) return a_nonneg;
    if (prio[a] != prio[b]) return prio[a] > prio[b];
    if (credit[a] != credit[b]) return credit[a] > credit[b];
    int rank_a = (a - last - 1 + 2 * NUM_CH) % NUM_CH;
    int rank_b = (b - last - 1 + 2 * NUM_CH) % NUM_CH;
    return rank_a < rank_b;
  }

  int winner(unsigned eligible, const int* prio) const {
    int best = -1;
    for (int c = 0; c < NUM_CH; c++) {
      if (!(eligible >> c & 1)) continue;
      if (best < 0 || precedes(c, best, prio)) best = c;
    }
    return best;
  }
};

// BENCH
class Bench {
 public:
  explicit Bench(const Settings& settings) : cfg(settings), rng(settings.seed) {
    context = std::make_unique<VerilatedContext>();
    const char* args[] = {"tb_qos", "+verilator+rand+reset+2"};
    context->commandArgs(2, args);
    context->randSeed((int)settings.seed);
    dut = std::make_unique<Vysl_qos>(context.get());
    memset(&model, 0, sizeof(model));
    model.clear();
  }

  int run();

 private:
  Settings cfg;
  std::mt19937 rng;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vysl_qos> dut;
  Model model;
  unsigned ready = 0;
  long cycle = 0;
  long slot_cycle = 0;  // cycles since the slot timer restarted
  int errors = 0;
  std::deque<unsigned> eligible_history;
  // A schedule write may reach the decision a cycle late, so the eligibility under the
  // schedule of the cycle before also explains a grant.
  std::deque<unsigned> eligible_before_write;
  uint64_t sched_before[NUM_CH];
  std::deque<bool> take_history;
  long grants = 0;
  long takes_in_barred_slots = 0;
  long top_in_open_slots = 0;
  long reset_cycles_left = 0;
  long reset_cycle = 0;   // cycles into the present link reset
  bool slot_synced = true;
  long unsynced_cycles = 0;

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }

  void error(const char* what) {
    if (errors < 20) printf("ERROR cycle %ld: %s\n", cycle, what);
    errors++;
  }

  int slot() const { return slot_synced ? (int)((slot_cycle / cfg.slot_len) % NUM_SLOTS) : 0; }

  // The slot timer restarts with a link reset, which the unit may see a cycle late, so the
  // model joins it again where slot 1 begins.
  void follow_slot() {
    if (slot_synced || reset_cycles_left > 0) return;
    unsynced_cycles++;
    if (dut->slot_now == 1) {
      slot_synced = true;
      slot_cycle = cfg.slot_len;
    } else if (dut->slot_now != 0 || unsynced_cycles > cfg.slot_len + 2) {
      error("slot timer did not restart after link reset");
      slot_synced = true;
    }
  }

  unsigned allowed_by(const uint64_t* sched) const {
    unsigned allowed = 0;
    for (int c = 0; c < NUM_CH; c++)
      if (sched[c] >> slot() & 1) allowed |= 1u << c;
    return allowed;
  }

  unsigned allowed_now() const { return allowed_by(cfg.sched); }

  void drive_config() {
    uint32_t prio = 0;
    uint64_t resv = 0;
    for (int c = 0; c < NUM_CH; c++) {
      prio |= (uint32_t)(cfg.prio[c] & 0xF) << (4 * c);
      resv |= (uint64_t)(cfg.resv[c] & 0x7F) << (7 * c);
    }
    dut->cfg_prio = prio;
    dut->cfg_resv = resv;
    for (int c = 0; c < NUM_CH; c++) {
      dut->cfg_sched[2 * c] = (uint32_t)cfg.sched[c];
      dut->cfg_sched[2 * c + 1] = (uint32_t)(cfg.sched[c] >> 32);
    }
    dut->cfg_credit_limit = cfg.credit_limit;
    dut->cfg_slot_len = cfg.slot_len;
  }

  // Inputs change while the clock is high, so the falling edge, where the checkers sample,
  // sees the values of one cycle.
  void tick() {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
  }

  void randomize_config() {
    for (int c = 0; c < NUM_CH; c++) {
      if (cfg.random_prio) cfg.prio[c] = (int)(rng() % 4);
      if (cfg.random_sched) {
        uint64_t mask = 0;
        for (int s = 0; s < NUM_SLOTS; s++)
          if (uniform() < cfg.sched_density) mask |= 1ull << s;
        cfg.sched[c] = mask;
      }
    }
    if (cfg.random_resv) {
      // reservations sum to 64 frame units
      int left = FRAME_UNITS;
      for (int c = 0; c < NUM_CH; c++) {
        int value = c == NUM_CH - 1 ? left : (int)(rng() % (left + 1));
        cfg.resv[c] = value;
        left -= value;
      }
    }
  }

  void cycle_checks(unsigned eligible, bool grant_valid, int grant_chan);
};

void Bench::cycle_checks(unsigned eligible, bool grant_valid, int grant_chan) {
  char text[200];

  // slot counter, which may still run for two cycles into a link reset
  bool reset_starting = reset_cycles_left > 0 && reset_cycle < 2;
  if (!reset_starting && dut->slot_now != slot()) {
    snprintf(text, sizeof text, "slot_now %d, expected %d", dut->slot_now, slot());
    error(text);
  }

  if (reset_cycles_left > 0) {
    if (grant_valid && reset_cycle >= 2) error("grant during link reset");
    return;
  }

  if (!grant_valid) {
    // a decision at every frame boundary: eligibility held and no take for the latency
    bool settled = eligible != 0 && (long)eligible_history.size() > GRANT_LATENCY;
    for (int back = 0; settled && back <= GRANT_LATENCY; back++)
      if (eligible_history[eligible_history.size() - 1 - back] != eligible) settled = false;
    for (int back = 0; settled && back < GRANT_LATENCY && back < (int)take_history.size(); back++)
      if (take_history[take_history.size() - 1 - back]) settled = false;
    if (settled) {
      snprintf(text, sizeof text, "no grant with channels 0x%02x eligible for %d cycles", eligible,
               GRANT_LATENCY + 1);
      error(text);
    }
    return;
  }

  // gating on ready and schedule
  if (!(ready >> grant_chan & 1)) {
    snprintf(text, sizeof text, "grant to channel %d, which is not ready", grant_chan);
    error(text);
  }
  if (!(allowed_now() >> grant_chan & 1)) {
    snprintf(text, sizeof text, "grant to channel %d in slot %d, which bars it", grant_chan, slot());
    error(text);
  }
  if (!take_history.empty() && take_history.back()) error("grant in the cycle after a take");

  // precedence on the present credits, against recent eligibility
  bool explained = false;
  int expected = -1;
  for (int back = 0; back < HISTORY && back < (int)eligible_history.size(); back++) {
    int candidate = model.winner(eligible_history[eligible_history.size() - 1 - back], cfg.prio);
    if (back == 0) expected = candidate;
    if (candidate == grant_chan) explained = true;
    candidate = model.winner(eligible_before_write[eligible_before_write.size() - 1 - back], cfg.prio);
    if (candidate == grant_chan) explained = true;
  }
  if (!explained) {
    snprintf(text, sizeof text, "grant to channel %d, precedence gives %d (credits %d %d %d %d %d %d %d %d, last %d)",
             grant_chan, expected, model.credit[0], model.credit[1], model.credit[2], model.credit[3],
             model.credit[4], model.credit[5], model.credit[6], model.credit[7], model.last);
    error(text);
    if (cfg.trace) {
      for (int c = 0; c < NUM_CH; c++) printf("  channel %d priority %d reservation %d\n", c, cfg.prio[c], cfg.resv[c]);
      for (size_t index = 0; index < eligible_history.size(); index++)
        printf("  eligible %zu back: 0x%02x take %d\n", eligible_history.size() - 1 - index,
               eligible_history[index], index < take_history.size() ? (int)take_history[index] : -1);
    }
  }
}

int Bench::run() {
  randomize_config();
  if (cfg.barred_top) {
    cfg.prio[0] = 15;
    cfg.sched[0] = 0xFFFF000000000000ull;  // slots 48 to 63 only
  }
  drive_config();
  memcpy(sched_before, cfg.sched, sizeof sched_before);

  // reset from random state
  dut->cg_test_en = 0;
  dut->link_reset = 0;
  dut->tx_ready = 0;
  dut->grant_take = 0;
  dut->rst_n = 0;
  dut->clk = 1;
  dut->eval();
  for (int index = 0; index < 8; index++) tick();
  dut->rst_n = 1;
  dut->eval();

  ready = 0;
  long watchdog = cfg.cycles * 4 + 100000;
  while (true) {
    // inputs of this cycle
    bool in_reset = reset_cycles_left > 0;
    dut->link_reset = in_reset ? 1 : 0;
    dut->tx_ready = ready;
    dut->eval();
    follow_slot();

    unsigned eligible = ready & allowed_now();
    bool grant_valid = dut->grant_valid;
    int grant_chan = dut->grant_chan;
    eligible_history.push_back(eligible);
    if (eligible_history.size() > 16) eligible_history.pop_front();
    eligible_before_write.push_back(ready & allowed_by(sched_before));
    if (eligible_before_write.size() > 16) eligible_before_write.pop_front();
    cycle_checks(eligible, grant_valid, grant_chan);

    bool take = !in_reset && grant_valid && uniform() < cfg.take_prob;
    dut->grant_take = take ? 1 : 0;
    dut->eval();
    if (take) {
      grants++;
      if (cfg.barred_top) {
        if (!(cfg.sched[0] >> slot() & 1)) takes_in_barred_slots++;
        else if (grant_chan == 0) top_in_open_slots++;
      }
      model.take(grant_chan, cfg.resv, cfg.credit_limit);
      if (cfg.trace) printf("cycle %ld slot %d take %d\n", cycle, slot(), grant_chan);
    }
    take_history.push_back(take);
    if (take_history.size() > 16) take_history.pop_front();

    tick();
    cycle++;

    // state after the edge
    if (in_reset) {
      reset_cycles_left--;
      reset_cycle++;
      slot_cycle = 0;
      slot_synced = false;
      unsynced_cycles = 0;
      model.clear();
      eligible_history.clear();
      eligible_before_write.clear();
      take_history.clear();
    } else {
      slot_cycle++;
    }
    if (take) {
      ready &= ~(1u << grant_chan);
      if (uniform() < cfg.stay_ready) ready |= 1u << grant_chan;
    }
    for (int c = 0; c < NUM_CH; c++) {
      if (take && c == grant_chan) continue;
      if (!(ready >> c & 1) && uniform() < cfg.ready_rise) ready |= 1u << c;
      else if ((ready >> c & 1) && uniform() < cfg.ready_drop) ready &= ~(1u << c);
    }
    memcpy(sched_before, cfg.sched, sizeof sched_before);
    if (uniform() < cfg.sched_write) {
      int chan = (int)(rng() % NUM_CH);
      cfg.sched[chan] = ((uint64_t)rng() << 32) | rng();
      drive_config();
    }
    if (reset_cycles_left == 0 && uniform() < cfg.link_reset) {
      reset_cycles_left = 16;
      reset_cycle = 0;
    }

    long total = 0;
    for (int c = 0; c < NUM_CH; c++) total += model.frames[c];
    if (cfg.check_shares ? total >= cfg.share_frames : cycle >= cfg.cycles) break;
    if (cycle > watchdog) {
      error("watchdog: too few frames granted");
      break;
    }
  }

  // shares of data frames against reservations
  if (cfg.check_shares) {
    long total = 0;
    for (int c = 0; c < NUM_CH; c++) total += model.frames[c];
    for (int c = 0; c < NUM_CH; c++) {
      double share = 100.0 * model.frames[c] / total;
      double target = 100.0 * cfg.resv[c] / FRAME_UNITS;
      printf("channel %d: %ld frames, %.2f%% against a reservation of %.2f%%\n", c, model.frames[c], share,
             target);
      if (share - target > 2.0 || target - share > 2.0) error("share more than 2 points from its reservation");
    }
  }
  if (cfg.barred_top) {
    printf("top channel: %ld frames in its open slots, %ld takes in its barred slots\n", top_in_open_slots,
           takes_in_barred_slots);
    if (top_in_open_slots == 0 || takes_in_barred_slots == 0) error("corner not reached");
  }
  if (grants == 0) error("no data frame granted");

  printf("%ld cycles, %ld frames granted\n", cycle, grants);
  if (errors) {
    printf("FAIL qos %s seed %u: %d errors\n", cfg.name.c_str(), cfg.seed, errors);
    return 1;
  }
  printf("PASS qos %s seed %u\n", cfg.name.c_str(), cfg.seed);
  return 0;
}

// TESTS
static bool pick_test(const std::string& name, Settings& cfg) {
  cfg.name = name;
  if (name == "priority") {
    // no reservations, so priority and round robin alone decide
    cfg.random_prio = true;
    for (int c = 0; c < NUM_CH; c++) cfg.resv[c] = 0;
    cfg.ready_rise = 0.3;
    cfg.stay_ready = 0.6;
    cfg.take_prob = 0.5;
  } else if (name == "round_robin") {
    for (int c = 0; c < NUM_CH; c++) cfg.resv[c] = 0;
    cfg.ready_rise = 0.5;
    cfg.stay_ready = 0.5;
  } else if (name == "shares") {
    // saturated channels with reservations that sum to 64
    cfg.random_resv = true;
    cfg.check_shares = true;
  } else if (name == "shares_prio") {
    cfg.random_resv = true;
    cfg.random_prio = true;
    cfg.check_shares = true;
  } else if (name == "saturate") {
    // small limit and lopsided reservations keep credits at both bounds
    cfg.credit_limit = 100;
    int resv[NUM_CH] = {64, 0, 0, 0, 0, 0, 0, 0};
    memcpy(cfg.resv, resv, sizeof resv);
    cfg.random_prio = true;
    cfg.ready_rise = 0.2;
    cfg.stay_ready = 0.5;
  } else if (name == "schedule") {
    cfg.slot_len = 7;
    cfg.random_sched = true;
    cfg.random_resv = true;
    cfg.ready_rise = 0.3;
    cfg.take_prob = 0.7;
  } else if (name == "slot_len_one") {
    cfg.slot_len = 1;
    cfg.random_sched = true;
    cfg.sched_density = 0.3;
  } else if (name == "barred_top") {
    // the top-priority channel saturates its credit while the schedule bars it
    cfg.credit_limit = 256;
    cfg.slot_len = 40;
    int resv[NUM_CH] = {32, 8, 8, 4, 4, 4, 2, 2};
    memcpy(cfg.resv, resv, sizeof resv);
    cfg.barred_top = true;
    cfg.cycles = 60000;
  } else if (name == "flow_gating") {
    cfg.random_prio = true;
    cfg.random_resv = true;
    cfg.ready_rise = 0.05;
    cfg.ready_drop = 0.05;
    cfg.stay_ready = 0.3;
    cfg.take_prob = 0.6;
  } else if (name == "sched_write") {
    cfg.slot_len = 13;
    cfg.random_sched = true;
    cfg.sched_write = 0.05;
    cfg.ready_rise = 0.4;
    cfg.take_prob = 0.4;
  } else if (name == "link_reset") {
    cfg.random_resv = true;
    cfg.random_prio = true;
    cfg.slot_len = 11;
    cfg.random_sched = true;
    cfg.link_reset = 0.002;
    cfg.ready_rise = 0.5;
  } else if (name == "random") {
    cfg.random_prio = true;
    cfg.random_resv = true;
    cfg.random_sched = true;
    cfg.sched_density = 0.7;
    cfg.slot_len = 1 + (int)(cfg.seed * 7 % 20);
    cfg.credit_limit = 64 + (int)(cfg.seed * 131 % 500);
    cfg.ready_rise = 0.2;
    cfg.ready_drop = 0.02;
    cfg.stay_ready = 0.7;
    cfg.take_prob = 0.6;
    cfg.sched_write = 0.001;
    cfg.link_reset = 0.0005;
  } else {
    return false;
  }
  return true;
}

int main(int argc, char** argv) {
  Settings cfg;
  std::string test = "random";
  for (int index = 1; index < argc; index++) {
    std::string arg = argv[index];
    if (arg.rfind("+test=", 0) == 0) test = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) cfg.seed = (uint32_t)strtoul(arg.c_str() + 6, nullptr, 0);
    if (arg.rfind("+cycles=", 0) == 0) cfg.cycles = strtol(arg.c_str() + 8, nullptr, 0);
    if (arg == "+trace") cfg.trace = true;
  }
  if (!pick_test(test, cfg)) {
    printf("FAIL unknown test %s\n", test.c_str());
    return 2;
  }
  Bench bench(cfg);
  return bench.run();
}
