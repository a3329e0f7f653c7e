// Unit testbench of the QoS arbiter against a model of the precedence rule.
#include <array>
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
static const int HISTORY = 16;
static const int EXPLAIN_BACK = 4;    // eligibility of cycles u-4 to u-1 may explain a grant in u
static const int GRANT_LATENCY = 6;   // cycles from a take or a change of eligibility to the next grant
static const int SCHED_LAG = 3;       // a grant in u obeys the schedule driven in u-3

typedef std::array<uint64_t, NUM_CH> Sched;

// TEST SETTINGS
struct Settings {
  std::string name;
  uint32_t seed = 1;
  long cycles = 40000;
  int slot_len = 96;
  int credit_limit = 4096;
  int prio[NUM_CH] = {0, 0, 0, 0, 0, 0, 0, 0};
  int resv[NUM_CH] = {8, 8, 8, 8, 8, 8, 8, 8};
  Sched sched;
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
  Settings() { sched.fill(~0ull); }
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

// What the bench drove and saw in one cycle
struct Step {
  unsigned ready = 0;
  Sched sched;
  int slot = -1;     // -1 while the unit is in reset
  bool take = false;
  bool clear = true;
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
  long slot_cycle = 0;  // cycles since the unit left reset
  int errors = 0;
  std::deque<Step> history;  // newest last
  long last_change = 0;      // cycle in which eligibility, a schedule or a take last moved
  long grants = 0;
  long takes_in_barred_slots = 0;
  long top_in_open_slots = 0;
  long reset_cycles_left = 0;
  bool clear_prev = true;    // reset as the unit's copy sees it, one cycle late
  bool take_next = false;    // take decided in this cycle, driven in the next
  int take_chan_next = 0;

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }

  void error(const char* what) {
    if (errors < 20) printf("ERROR cycle %ld: %s\n", cycle, what);
    errors++;
  }

  static unsigned allowed_by(const Sched& sched, int slot) {
    unsigned allowed = 0;
    if (slot < 0) return 0;
    for (int c = 0; c < NUM_CH; c++)
      if (sched[c] >> slot & 1) allowed |= 1u << c;
    return allowed;
  }

  const Step& back(int steps) const { return history[history.size() - 1 - steps]; }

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

  void cycle_checks(bool grant_valid, int grant_chan);
};

void Bench::cycle_checks(bool grant_valid, int grant_chan) {
  char text[240];
  const Step& now = back(0);

  // Outputs are flops, so the first cycle of the reset copy still shows the cycle before
  if (now.clear) {
    if (grant_valid && history.size() > 1 && back(1).clear) error("grant while the unit is in reset");
    return;
  }
  if ((int)dut->slot_now != now.slot) {
    snprintf(text, sizeof text, "slot_now %d, expected %d", dut->slot_now, now.slot);
    error(text);
  }
  if (history.size() < (size_t)(SCHED_LAG + EXPLAIN_BACK + 2)) return;

  if (!grant_valid) {
    unsigned eligible = now.ready & allowed_by(now.sched, now.slot);
    if (eligible != 0 && cycle - last_change >= GRANT_LATENCY) {
      snprintf(text, sizeof text, "no grant %ld cycles after the last change, channels 0x%02x eligible",
               cycle - last_change, eligible);
      error(text);
    }
    return;
  }

  // tx_ready of the cycle before, and the schedule as driven three cycles before
  if (!(back(1).ready >> grant_chan & 1)) {
    snprintf(text, sizeof text, "grant to channel %d, which was not ready in the cycle before", grant_chan);
    error(text);
  }
  if (!(allowed_by(back(SCHED_LAG).sched, now.slot) >> grant_chan & 1)) {
    snprintf(text, sizeof text, "grant to channel %d in slot %d, which bars it", grant_chan, now.slot);
    error(text);
  }
  if (back(1).take) error("grant in the cycle after a take");
  if (back(1).clear) error("grant in the first cycle after reset");

  // Precedence on the present credits. Some recent eligible set must make this channel the
  // winner, and no channel eligible throughout those cycles may precede it.
  bool explained = false;
  int expected = -1;
  unsigned always = 0xFF;
  for (int steps = 1; steps <= EXPLAIN_BACK; steps++) {
    const Step& then = back(steps);
    if (then.clear) break;
    for (int lag = 0; lag <= 2; lag++) {
      const Sched& sched = back(steps + lag).sched;
      for (int ahead = 0; ahead <= 1; ahead++) {
        int slot = ahead ? back(steps - 1).slot : then.slot;
        unsigned set = then.ready & allowed_by(sched, slot);
        int candidate = model.winner(set, cfg.prio);
        if (expected < 0) expected = candidate;
        if (candidate == grant_chan) explained = true;
        always &= set;
      }
    }
  }
  for (int c = 0; c < NUM_CH; c++) {
    if (c != grant_chan && (always >> c & 1) && model.precedes(c, grant_chan, cfg.prio)) {
      snprintf(text, sizeof text, "grant to channel %d while channel %d, eligible throughout, precedes it",
               grant_chan, c);
      error(text);
      break;
    }
  }
  if (!explained) {
    snprintf(text, sizeof text,
             "grant to channel %d, precedence gives %d (credits %d %d %d %d %d %d %d %d, last %d)", grant_chan,
             expected, model.credit[0], model.credit[1], model.credit[2], model.credit[3], model.credit[4],
             model.credit[5], model.credit[6], model.credit[7], model.last);
    error(text);
    if (cfg.trace) {
      for (int c = 0; c < NUM_CH; c++) printf("  channel %d priority %d reservation %d\n", c, cfg.prio[c], cfg.resv[c]);
      for (int steps = 0; steps < (int)history.size() && steps < 8; steps++)
        printf("  %d back: ready 0x%02x slot %d take %d\n", steps, back(steps).ready, back(steps).slot,
               (int)back(steps).take);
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
    bool take = take_next;
    int take_chan = take_chan_next;
    dut->link_reset = in_reset ? 1 : 0;
    dut->tx_ready = ready;
    dut->grant_take = take ? 1 : 0;
    dut->eval();

    Step step;
    step.ready = ready;
    step.sched = cfg.sched;
    step.take = take;
    step.clear = clear_prev;
    step.slot = clear_prev ? -1 : (int)((slot_cycle / cfg.slot_len) % NUM_SLOTS);
    if (!history.empty()) {
      const Step& before = back(0);
      unsigned set_now = step.ready & allowed_by(step.sched, step.slot);
      unsigned set_before = before.ready & allowed_by(before.sched, before.slot);
      if (set_now != set_before || step.sched != before.sched || take || step.clear) last_change = cycle;
    }
    history.push_back(step);
    if (history.size() > HISTORY) history.pop_front();

    bool grant_valid = dut->grant_valid;
    int grant_chan = dut->grant_chan;
    cycle_checks(grant_valid, grant_chan);

    // A take reaches the unit one cycle after the framer's decision, and the framer does not
    // decide again in the cycle it reports one.
    if (take) {
      grants++;
      if (cfg.barred_top) {
        int slot = back(1).slot;
        if (slot >= 0 && !(cfg.sched[0] >> slot & 1)) takes_in_barred_slots++;
        else if (take_chan == 0) top_in_open_slots++;
      }
      model.take(take_chan, cfg.resv, cfg.credit_limit);
      if (cfg.trace) printf("cycle %ld slot %d take %d\n", cycle, back(1).slot, take_chan);
    }
    take_next = !in_reset && !step.clear && !take && grant_valid && uniform() < cfg.take_prob;
    take_chan_next = grant_chan;

    tick();
    cycle++;

    // state after the edge
    bool clear_now = in_reset || !dut->rst_n;
    if (clear_prev) slot_cycle = 0;
    else slot_cycle++;
    if (clear_prev) model.clear();
    clear_prev = clear_now;
    if (in_reset) {
      reset_cycles_left--;
      take_next = false;
    }
    // vcbuf sees the start with the take, and tx_ready reflects it from the next cycle
    if (take) {
      ready &= ~(1u << take_chan);
      if (uniform() < cfg.stay_ready) ready |= 1u << take_chan;
    }
    for (int c = 0; c < NUM_CH; c++) {
      if (take && c == take_chan) continue;
      if (!(ready >> c & 1) && uniform() < cfg.ready_rise) ready |= 1u << c;
      else if ((ready >> c & 1) && uniform() < cfg.ready_drop) ready &= ~(1u << c);
    }
    if (uniform() < cfg.sched_write) {
      int chan = (int)(rng() % NUM_CH);
      cfg.sched[chan] = ((uint64_t)rng() << 32) | rng();
      drive_config();
    }
    if (reset_cycles_left == 0 && uniform() < cfg.link_reset) reset_cycles_left = 16;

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
  } else if (name == "large_limit") {
    // credits far from zero, so the upper halves of the credit arithmetic carry
    cfg.credit_limit = 65535;
    int resv[NUM_CH] = {64, 0, 0, 0, 0, 0, 0, 0};
    memcpy(cfg.resv, resv, sizeof resv);
    cfg.random_prio = true;
    cfg.ready_rise = 0.3;
    cfg.stay_ready = 0.7;
    cfg.cycles = 200000;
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
