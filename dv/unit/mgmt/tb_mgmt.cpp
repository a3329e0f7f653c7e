// Unit testbench of the management block: registers, counters, interrupt, link reset and lane policy.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <algorithm>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vysl_mgmt.h"
#include "verilated.h"
#include "ysl_regs.h"

static const int NUM_CH = 8;
static const int NUM_LANES = 4;
static const int LINK_RESET_CYCLES = 16;
static const int CAUSE_LATENCY = 3;  // cycles from a cause to the start of its link reset
static const int CAP_LATENCY = 3;    // cycles for a lane limit to reach lanes_want
static const int HELD_ACCESS_READY = 2;  // cycles from the end of reset to PREADY of a held access

// EVENT INPUTS
enum Unit { VCBUF, TXFRM, RETRY, RXCHK, BOND };

struct EventBit {
  Unit unit;
  int bit;
};

// vcbuf
static const int EV_BAD_TKEEP = 0, EV_RX_OVERRUN = 1, EV_BC_OVERRUN = 2;
// txfrm
static const int EV_DATA_SENT = 0, EV_BC_SENT = 1, EV_FCT_SENT = 2, EV_IDLE_SENT = 3, EV_ACK_SENT = 4,
                 EV_NACK_SENT = 5, EV_FULL_SENT = 6, EV_RETRY_SENT = 7;
// retry
static const int EV_ACK_TAKEN = 0, EV_NACK_TAKEN = 1, EV_ACK_TIMEOUT = 2, EV_FB_IGNORED = 3, EV_NO_PROGRESS = 5;
// rxchk
static const int EV_FRAME_OK = 0, EV_BC_OK = 1, EV_FCT_OK = 2, EV_CRC_ERR = 3, EV_FRAMING_ERR = 4, EV_SEQ_GAP = 5,
                 EV_DUPLICATE = 6, EV_STALE = 7, EV_RETRY_RX = 9, EV_FULL_RX = 11;
// bond
static const int EV_BREAK = 0, EV_LINK_LOST = 3;
// lanes
static const int EV_LN_CODE_ERR = 0, EV_LN_DOWN = 2, EV_LN_FRESH_RX = 3;

// Counter n of the register map and the event that it counts; LINK_RESETS (22) and FLOW_ERR (24)
// are handled apart.
static const EventBit COUNTER_EVENT[YSL_NUM_COUNTERS] = {
    {TXFRM, EV_DATA_SENT},   {RXCHK, EV_FRAME_OK},   {TXFRM, EV_BC_SENT},    {RXCHK, EV_BC_OK},
    {TXFRM, EV_FCT_SENT},    {RXCHK, EV_FCT_OK},     {TXFRM, EV_ACK_SENT},   {TXFRM, EV_NACK_SENT},
    {RETRY, EV_ACK_TAKEN},   {RETRY, EV_NACK_TAKEN}, {TXFRM, EV_RETRY_SENT}, {RXCHK, EV_RETRY_RX},
    {RXCHK, EV_CRC_ERR},     {RXCHK, EV_FRAMING_ERR}, {RXCHK, EV_SEQ_GAP},   {RXCHK, EV_DUPLICATE},
    {RXCHK, EV_STALE},       {TXFRM, EV_FULL_SENT},  {RXCHK, EV_FULL_RX},    {RETRY, EV_ACK_TIMEOUT},
    {RETRY, EV_FB_IGNORED},  {TXFRM, EV_IDLE_SENT},  {BOND, -1},             {VCBUF, EV_BAD_TKEEP},
    {VCBUF, -1},             {BOND, EV_BREAK}};
static const int CNT_LINK_RESETS = 22;
static const int CNT_FLOW_ERR = 24;

// REGISTER MAP
enum Access { RO, RW, W1C, CNT };

struct Register {
  uint32_t addr;
  const char* name;
  Access access;
  uint32_t reset;
  uint32_t mask;  // bits that hold a written value
};

static std::vector<Register> register_map() {
  std::vector<Register> map = {
      {YSL_REG_ID, "ID", RO, YSL_ID_VALUE, 0},
      {YSL_REG_CTRL, "CTRL", RW, 0x00000002, 0x00000002},
      {YSL_REG_STATUS, "STATUS", RO, 0, 0},
      {YSL_REG_LANE_STATE, "LANE_STATE", RO, 0, 0},
      {YSL_REG_IRQ_STATUS, "IRQ_STATUS", W1C, 0, 0},
      {YSL_REG_IRQ_ENABLE, "IRQ_ENABLE", RW, 0, 0xFF},
      {YSL_REG_LANE_CFG, "LANE_CFG", RW, 0x00004011, 0x0000707F},
      {YSL_REG_ERR_THRESHOLD, "ERR_THRESHOLD", RW, 16, 0xFF},
      {YSL_REG_ACK_TIMEOUT, "ACK_TIMEOUT", RW, 2048, 0xFFFF},
      {YSL_REG_NACK_TIMEOUT, "NACK_TIMEOUT", RW, 2048, 0xFFFF},
      {YSL_REG_FULL_TIMEOUT, "FULL_TIMEOUT", RW, 1024, 0xFFFF},
      {YSL_REG_IDLE_INTERVAL, "IDLE_INTERVAL", RW, 1024, 0xFFFF},
      {YSL_REG_ACK_DELAY, "ACK_DELAY", RW, 32, 0xFF},
      {YSL_REG_TX_WAIT, "TX_WAIT", RW, 64, 0xFFFF},
      {YSL_REG_CREDIT_LIMIT, "CREDIT_LIMIT", RW, 4096, 0xFFFF},
      {YSL_REG_SLOT_LEN, "SLOT_LEN", RW, 96, 0xFFFF},
      {YSL_REG_WAKE_TIMEOUT, "WAKE_TIMEOUT", RW, 8192, 0xFFFF},
      {YSL_REG_WATERMARK, "WATERMARK", RW, 0x00400300, 0x07FF07FF},
      {YSL_REG_HOLD, "HOLD", RW, 0x10000400, 0xFFFFFFFF},
      {YSL_REG_ESC_CFG, "ESC_CFG", RW, 0x04001020, 0xFFFFFFFF},
  };
  static char names[64][24];
  int used = 0;
  for (int c = 0; c < NUM_CH; c++) {
    snprintf(names[used], sizeof names[used], "CH_CFG[%d]", c);
    map.push_back({YSL_REG_CH_CFG(c), names[used++], RW, 0x00000800, 0x00007F0F});
    snprintf(names[used], sizeof names[used], "SCHED_LO[%d]", c);
    map.push_back({YSL_REG_SCHED_LO(c), names[used++], RW, 0xFFFFFFFF, 0xFFFFFFFF});
    snprintf(names[used], sizeof names[used], "SCHED_HI[%d]", c);
    map.push_back({YSL_REG_SCHED_HI(c), names[used++], RW, 0xFFFFFFFF, 0xFFFFFFFF});
  }
  for (int n = 0; n < YSL_NUM_COUNTERS; n++) map.push_back({(uint32_t)YSL_REG_COUNTER(n), "counter", CNT, 0, 0});
  for (int i = 0; i < NUM_LANES; i++) {
    map.push_back({(uint32_t)YSL_REG_LANE_CODE_ERR(i), "LANE_CODE_ERR", CNT, 0, 0});
    map.push_back({(uint32_t)YSL_REG_LANE_DOWN(i), "LANE_DOWN", CNT, 0, 0});
  }
  return map;
}

// Counter slots of the model: the 26 of the map, then LANE_CODE_ERR and LANE_DOWN per lane
static int counter_slot(uint32_t addr) {
  if (addr >= 0x100 && addr < 0x100 + 4 * YSL_NUM_COUNTERS) return (addr - 0x100) / 4;
  if (addr >= 0x180 && addr < 0x190) return YSL_NUM_COUNTERS + (addr - 0x180) / 4;
  if (addr >= 0x190 && addr < 0x1A0) return YSL_NUM_COUNTERS + NUM_LANES + (addr - 0x190) / 4;
  return -1;
}

static const int NUM_COUNTER_SLOTS = YSL_NUM_COUNTERS + 2 * NUM_LANES;

// BENCH
class Bench {
 public:
  Bench(const std::string& test, uint32_t seed) : name(test), seed(seed), rng(seed) {
    context = std::make_unique<VerilatedContext>();
    const char* args[] = {"tb_mgmt", "+verilator+rand+reset+2"};
    context->commandArgs(2, args);
    context->randSeed((int)seed);
    dut = std::make_unique<Vysl_mgmt>(context.get());
    map = register_map();
  }

  int run();

 private:
  std::string name;
  uint32_t seed;
  std::mt19937 rng;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vysl_mgmt> dut;
  std::vector<Register> map;
  long cycle = 0;
  int errors = 0;

  // event inputs of the present cycle
  uint32_t evt[5] = {0, 0, 0, 0, 0};
  uint32_t lane_evt = 0;
  // random events each cycle, by probability
  double random_events = 0.0;
  bool random_escalation = false;

  // model state
  uint16_t counter[NUM_COUNTER_SLOTS];
  uint32_t irq_status = 0;
  uint32_t irq_enable = 0;
  bool link_up_before = false;
  int write_clear_slot = -1;     // counter cleared by a write completing this cycle
  uint32_t write_irq_clear = 0;  // IRQ_STATUS bits cleared by a write completing this cycle
  uint32_t write_irq_enable = 0;
  bool write_irq_enable_valid = false;

  // link reset monitor
  bool link_reset_before = false;
  long reset_high_cycles = 0;
  long resets_seen = 0;
  long last_reset_start = -1000;
  bool fresh_expected_high = true;
  long link_up_rise = -1;

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }

  void error(const std::string& what) {
    if (errors < 30) printf("ERROR cycle %ld: %s\n", cycle, what.c_str());
    errors++;
  }

  void set_event(Unit unit, int bit) { evt[unit] |= 1u << bit; }

  void drive_events() {
    dut->vcbuf_evt = evt[VCBUF];
    dut->txfrm_evt = evt[TXFRM];
    dut->retry_evt = evt[RETRY];
    dut->rxchk_evt = evt[RXCHK];
    dut->bond_evt = evt[BOND];
    dut->ln_evt = lane_evt;
  }

  void randomize_events() {
    static const int widths[5] = {4, 8, 6, 12, 4};
    for (int unit = 0; unit < 5; unit++)
      for (int bit = 0; bit < widths[unit]; bit++)
        if (uniform() < random_events) evt[unit] |= 1u << bit;
    for (int bit = 0; bit < 4 * NUM_LANES; bit++)
      if (uniform() < random_events) lane_evt |= 1u << bit;
    if (!random_escalation) {
      // keep the causes of a link reset out of the counter tests
      evt[BOND] &= ~(1u << EV_LINK_LOST);
      for (int i = 0; i < NUM_LANES; i++) lane_evt &= ~(1u << (4 * i + EV_LN_FRESH_RX));
    }
  }

  // MODEL UPDATE AT THE CLOCK EDGE
  void model_edge(bool reset_start) {
    bool event_of[NUM_COUNTER_SLOTS];
    for (int n = 0; n < YSL_NUM_COUNTERS; n++) {
      const EventBit& source = COUNTER_EVENT[n];
      event_of[n] = source.bit >= 0 && (evt[source.unit] >> source.bit & 1);
    }
    event_of[CNT_LINK_RESETS] = reset_start;
    event_of[CNT_FLOW_ERR] = (evt[VCBUF] >> EV_RX_OVERRUN & 1) || (evt[VCBUF] >> EV_BC_OVERRUN & 1);
    for (int i = 0; i < NUM_LANES; i++) {
      event_of[YSL_NUM_COUNTERS + i] = lane_evt >> (4 * i + EV_LN_CODE_ERR) & 1;
      event_of[YSL_NUM_COUNTERS + NUM_LANES + i] = lane_evt >> (4 * i + EV_LN_DOWN) & 1;
    }
    for (int n = 0; n < NUM_COUNTER_SLOTS; n++) {
      if (n == write_clear_slot) counter[n] = 0;
      else if (event_of[n] && counter[n] != 0xFFFF) counter[n]++;
    }

    uint32_t irq_event = 0;
    bool link_up = dut->link_up;
    if (link_up && !link_up_before) irq_event |= YSL_IRQ_LINK_UP;
    if (!link_up && link_up_before) irq_event |= YSL_IRQ_LINK_DOWN;
    if (reset_start) irq_event |= YSL_IRQ_LINK_RESET;
    if (evt[VCBUF] >> EV_BAD_TKEEP & 1) irq_event |= YSL_IRQ_BAD_TKEEP;
    if (event_of[CNT_FLOW_ERR]) irq_event |= YSL_IRQ_FLOW_ERR;
    for (int i = 0; i < NUM_LANES; i++)
      if (lane_evt >> (4 * i + EV_LN_DOWN) & 1) irq_event |= YSL_IRQ_LANE_DOWN;
    if (evt[RETRY] >> EV_NACK_TAKEN & 1) irq_event |= YSL_IRQ_NACK_RX;
    if (evt[RETRY] >> EV_ACK_TIMEOUT & 1) irq_event |= YSL_IRQ_ACK_TIMEOUT;
    irq_status = (irq_status & ~write_irq_clear) | irq_event;
    if (write_irq_enable_valid) irq_enable = write_irq_enable;
    link_up_before = link_up;
  }

  // ONE CYCLE
  // Inputs change while the clock is high, so the falling edge, where the checkers sample,
  // sees the values of one cycle. The unit acts on registered copies of rst_n, so its logic is
  // in reset in the cycle after each cycle of rst_n low (reset_copy_n below).
  void step() {
    if (random_events > 0) randomize_events();
    drive_events();
    dut->eval();

    // interrupt, from the model of the cycle before
    if (reset_seen && dut->irq != irq_expected) {
      char text[120];
      snprintf(text, sizeof text, "irq %d, expected %d (status 0x%02x, enable 0x%02x)", dut->irq, irq_expected,
               irq_status, irq_enable);
      error(text);
    }
    if (reset_seen && !reset_copy_n) {
      if (dut->irq) error("irq high while the unit is in reset");
      if (dut->s_apb_pready) error("PREADY high while the unit is in reset");
    }

    // link reset length and count
    bool link_reset = dut->link_reset && reset_copy_n;
    bool reset_start = link_reset && !link_reset_before;
    if (link_reset) {
      reset_high_cycles++;
      if (!dut->link_fresh) error("link_fresh low during link reset");
    }
    if (reset_start) {
      resets_seen++;
      last_reset_start = cycle;
      fresh_expected_high = true;
    }
    if (fresh_expected_high && link_up_rise >= 0 && !dut->link_fresh) fresh_expected_high = false;
    if (!link_reset && link_reset_before && reset_high_cycles != LINK_RESET_CYCLES) {
      error("link reset lasted " + std::to_string(reset_high_cycles) + " cycles");
    }
    if (!link_reset) reset_high_cycles = 0;
    if (reset_copy_n) {
      if (fresh_expected_high && !dut->link_fresh && !(link_up_rise >= 0 && cycle > link_up_rise))
        error("link_fresh fell before link_up");
      if (link_up_rise >= 0 && cycle >= link_up_rise + 3 && !link_reset && dut->link_fresh)
        error("link_fresh still high after link_up");
    }
    link_reset_before = link_reset;
    bool rst_n_now = dut->rst_n;
    bool irq_pending = (irq_status & irq_enable) != 0;

    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
    irq_expected = rst_n_now && irq_pending;
    if (reset_copy_n) {
      model_edge(reset_start);
    } else {
      model_reset();
    }
    reset_copy_n = rst_n_now;
    if (!rst_n_now) reset_seen = true;
    // the bond drops link_up at a link reset
    if (reset_start) set_link_up(false);
    write_clear_slot = -1;
    write_irq_clear = 0;
    write_irq_enable_valid = false;
    memset(evt, 0, sizeof evt);
    lane_evt = 0;
    cycle++;
  }

  bool reset_copy_n = false;  // rst_n of the cycle before
  bool reset_seen = false;    // flops start random, so nothing is checked before the first reset
  bool irq_expected = false;

  void model_reset() {
    memset(counter, 0, sizeof counter);
    irq_status = 0;
    irq_enable = 0;
    link_up_before = false;
    link_reset_before = false;
    reset_high_cycles = 0;
    fresh_expected_high = true;
    link_up_rise = dut->link_up ? cycle : -1;
  }

  void idle(int cycles) {
    for (int index = 0; index < cycles; index++) step();
  }

  void set_link_up(bool up) {
    if (up && !dut->link_up) link_up_rise = cycle;
    if (!up) link_up_rise = -1;
    dut->link_up = up;
  }

  // APB
  // One transfer: setup, then access with exactly one wait state. The counter and status
  // values seen at the setup cycle and at the completing cycle bracket what a read may return.
  struct Transfer {
    uint32_t data;
    bool slverr;
  };

  uint16_t counter_at_setup = 0;
  EventBit complete_event = {VCBUF, -1};  // event placed in the cycle a transfer completes
  uint32_t irq_status_at_setup = 0;

  // With release_reset the setup cycle is the last cycle of rst_n, which the unit still takes.
  Transfer apb(uint32_t addr, bool write, uint32_t wdata, uint32_t strobe, bool release_reset = false) {
    dut->s_apb_paddr = addr;
    dut->s_apb_pwrite = write;
    dut->s_apb_pwdata = wdata;
    dut->s_apb_pstrb = strobe;
    dut->s_apb_pprot = rng() & 7;
    dut->s_apb_psel = 1;
    dut->s_apb_penable = 0;
    int slot = counter_slot(addr);
    counter_at_setup = slot >= 0 ? counter[slot] : 0;
    irq_status_at_setup = irq_status;
    dut->eval();
    if (dut->s_apb_pready) error("PREADY high in the setup phase");
    if (dut->s_apb_pslverr) error("PSLVERR high in the setup phase");
    step();
    if (release_reset) dut->rst_n = 1;

    dut->s_apb_penable = 1;
    dut->eval();
    if (dut->s_apb_pready) error("PREADY high in the first access cycle, expected one wait state");
    if (dut->s_apb_pslverr) error("PSLVERR without PREADY");
    step();

    dut->eval();
    Transfer result = {0, false};
    if (complete_event.bit >= 0) {
      set_event(complete_event.unit, complete_event.bit);
      complete_event = {VCBUF, -1};
    }
    if (!dut->s_apb_pready) {
      error("PREADY low in the second access cycle");
      // let a slow slave finish so the test can go on
      for (int wait = 0; wait < 4 && !dut->s_apb_pready; wait++) step();
    }
    result.data = dut->s_apb_prdata;
    result.slverr = dut->s_apb_pslverr;
    if (write && !result.slverr) {
      if (slot >= 0) write_clear_slot = slot;
      if (addr == YSL_REG_IRQ_STATUS && (strobe & 1)) write_irq_clear = wdata & 0xFF;
      if (addr == YSL_REG_IRQ_ENABLE && (strobe & 1)) {
        write_irq_enable = wdata & 0xFF;
        write_irq_enable_valid = true;
      }
    }
    step();
    dut->s_apb_psel = 0;
    dut->s_apb_penable = 0;
    dut->s_apb_pwrite = rng() & 1;
    dut->s_apb_paddr = rng() & 0xFFC;
    dut->s_apb_pwdata = rng();
    return result;
  }

  uint32_t read(uint32_t addr, bool expect_error = false, bool release_reset = false) {
    Transfer result = apb(addr, false, 0, 0, release_reset);
    if (result.slverr != expect_error) {
      char text[80];
      snprintf(text, sizeof text, "read of 0x%03x: PSLVERR %d", addr, result.slverr);
      error(text);
    }
    return result.data;
  }

  void write(uint32_t addr, uint32_t data, uint32_t strobe = 0xF, bool expect_error = false) {
    Transfer result = apb(addr, true, data, strobe);
    if (result.slverr != expect_error) {
      char text[80];
      snprintf(text, sizeof text, "write of 0x%03x: PSLVERR %d", addr, result.slverr);
      error(text);
    }
  }

  void expect_read(uint32_t addr, uint32_t expected, const char* what) {
    uint32_t value = read(addr);
    if (value != expected) {
      char text[160];
      snprintf(text, sizeof text, "%s: read 0x%08x at 0x%03x, expected 0x%08x", what, value, addr, expected);
      error(text);
    }
  }

  // a counter read lies between the model values at setup and at completion
  void check_counter(uint32_t addr) {
    uint32_t value = read(addr);
    int slot = counter_slot(addr);
    uint16_t low = counter_at_setup;
    uint16_t high = counter[slot];
    if (value < low || value > high) {
      char text[120];
      snprintf(text, sizeof text, "counter at 0x%03x read %u, expected %u to %u", addr, value, low, high);
      error(text);
    }
  }

  void check_irq_status() {
    uint32_t value = read(YSL_REG_IRQ_STATUS);
    if ((value & irq_status_at_setup) != irq_status_at_setup || (value & ~irq_status) != 0) {
      char text[120];
      snprintf(text, sizeof text, "IRQ_STATUS read 0x%02x, expected 0x%02x to 0x%02x", value, irq_status_at_setup,
               irq_status);
      error(text);
    }
  }

  void reset(int cycles) {
    dut->rst_n = 0;
    for (int index = 0; index < cycles; index++) step();
    dut->rst_n = 1;
  }

  void expect_resets(long expected, const char* what) {
    if (resets_seen != expected) {
      error(std::string(what) + ": " + std::to_string(resets_seen) + " link resets, expected " +
            std::to_string(expected));
      resets_seen = expected;
    }
  }

  // a cause pulse, then the reset it starts and its whole length
  void cause_and_wait(std::function<void()> cause, long expected_resets, const char* what) {
    cause();
    long start = cycle;
    step();
    idle(LINK_RESET_CYCLES + CAUSE_LATENCY + 4);
    expect_resets(expected_resets, what);
    if (expected_resets > 0 && last_reset_start > start + CAUSE_LATENCY)
      error(std::string(what) + ": link reset started late");
  }

  void set_occupancy(int value) { dut->tx_occupancy = value; }

  // TESTS
  void test_reset_values(bool first_cycle_write);
  void test_read_write();
  void test_read_only();
  void test_unmapped();
  void test_counters();
  void test_saturate();
  void test_lane_counters();
  void test_irq();
  void test_status();
  void test_escalation_soft();
  void test_escalation_nack();
  void test_escalation_retry();
  void test_escalation_flow();
  void test_escalation_other();
  void test_power_hold();
  void test_power_limits();
  void test_core_reset();
  void test_reset_access();
  void check_config_outputs();
};

void Bench::test_reset_values(bool first_cycle_write) {
  // the first transfer starts in the first cycle after rst_n rises
  if (first_cycle_write) {
    write(YSL_REG_CREDIT_LIMIT, 0x1234);
    expect_read(YSL_REG_CREDIT_LIMIT, 0x1234, "write in the first cycle after reset");
    return;
  }
  for (const Register& reg : map) {
    if (reg.access == CNT) continue;
    expect_read(reg.addr, reg.reset, reg.name);
  }
  for (const Register& reg : map)
    if (reg.access == CNT) expect_read(reg.addr, 0, "counter after reset");
  if (dut->lanes_want != 1) error("lanes_want after reset is not 1");
  if (dut->link_reset) error("link_reset high after reset");
  check_config_outputs();
}

// the configuration outputs follow the register fields
void Bench::check_config_outputs() {
  std::vector<uint32_t> value(0x200 / 4);
  for (const Register& reg : map)
    if (reg.access == RW) value[reg.addr / 4] = read(reg.addr);
  auto field = [&](uint32_t addr, int low, int width) {
    return (value[addr / 4] >> low) & ((width == 32) ? 0xFFFFFFFFu : ((1u << width) - 1));
  };
  struct Output {
    const char* name;
    uint32_t seen;
    uint32_t expected;
  } outputs[] = {
      {"cfg_credit_limit", dut->cfg_credit_limit, field(YSL_REG_CREDIT_LIMIT, 0, 16)},
      {"cfg_slot_len", dut->cfg_slot_len, field(YSL_REG_SLOT_LEN, 0, 16)},
      {"cfg_tx_wait", dut->cfg_tx_wait, field(YSL_REG_TX_WAIT, 0, 16)},
      {"cfg_idle_interval", dut->cfg_idle_interval, field(YSL_REG_IDLE_INTERVAL, 0, 16)},
      {"cfg_full_timeout", dut->cfg_full_timeout, field(YSL_REG_FULL_TIMEOUT, 0, 16)},
      {"cfg_ack_timeout", dut->cfg_ack_timeout, field(YSL_REG_ACK_TIMEOUT, 0, 16)},
      {"cfg_nack_timeout", dut->cfg_nack_timeout, field(YSL_REG_NACK_TIMEOUT, 0, 16)},
      {"cfg_ack_delay", dut->cfg_ack_delay, field(YSL_REG_ACK_DELAY, 0, 8)},
      {"cfg_lane_en", dut->cfg_lane_en, field(YSL_REG_LANE_CFG, 0, 4)},
      {"cfg_err_threshold", dut->cfg_err_threshold, field(YSL_REG_ERR_THRESHOLD, 0, 8)},
      {"cfg_wake_timeout", dut->cfg_wake_timeout, field(YSL_REG_WAKE_TIMEOUT, 0, 16)},
  };
  for (const Output& output : outputs) {
    if (output.seen != output.expected) {
      char text[120];
      snprintf(text, sizeof text, "%s is 0x%x, register holds 0x%x", output.name, output.seen, output.expected);
      error(text);
    }
  }
  for (int c = 0; c < NUM_CH; c++) {
    uint32_t prio = (dut->cfg_prio >> (4 * c)) & 0xF;
    uint32_t resv = (uint32_t)(dut->cfg_resv >> (7 * c)) & 0x7F;
    uint64_t sched = ((uint64_t)dut->cfg_sched[2 * c + 1] << 32) | dut->cfg_sched[2 * c];
    uint64_t sched_reg = ((uint64_t)field(YSL_REG_SCHED_HI(c), 0, 32) << 32) | field(YSL_REG_SCHED_LO(c), 0, 32);
    if (prio != field(YSL_REG_CH_CFG(c), 0, 4) || resv != field(YSL_REG_CH_CFG(c), 8, 7) || sched != sched_reg)
      error("cfg_prio, cfg_resv or cfg_sched of channel " + std::to_string(c) + " differs from its registers");
  }
}

void Bench::test_read_write() {
  // every writable register, all strobes and then single bytes, against a model of its bits
  std::vector<uint32_t> model(0x200 / 4);
  for (const Register& reg : map)
    if (reg.access == RW) model[reg.addr / 4] = reg.reset;
  for (int round = 0; round < 6; round++) {
    for (const Register& reg : map) {
      if (reg.access != RW) continue;
      uint32_t data = rng();
      uint32_t strobe = round < 2 ? 0xF : (rng() & 0xF);
      // CTRL.LINK_RST starts a link reset; keep it clear here
      if (reg.addr == YSL_REG_CTRL) data &= ~YSL_CTRL_LINK_RST;
      write(reg.addr, data, strobe);
      uint32_t byte_mask = 0;
      for (int byte = 0; byte < 4; byte++)
        if (strobe >> byte & 1) byte_mask |= 0xFFu << (8 * byte);
      uint32_t& value = model[reg.addr / 4];
      value = (value & ~(byte_mask & reg.mask)) | (data & byte_mask & reg.mask);
    }
    for (const Register& reg : map)
      if (reg.access == RW) expect_read(reg.addr, model[reg.addr / 4], reg.name);
    check_config_outputs();
  }
  write(YSL_REG_CTRL, YSL_CTRL_ESC_EN);
  idle(4);
  expect_resets(0, "register writes without LINK_RST");
}

void Bench::test_read_only() {
  set_link_up(true);
  dut->retry_hold = 1;
  dut->tx_mask = 0x3;
  dut->rx_mask = 0x5;
  dut->outstanding = 0x2A;
  dut->slot_now = 0x2D;
  dut->ln_state = 0x5 | (0x6 << 3) | (0x2 << 6) | (0x7 << 9);
  idle(3);
  uint32_t status = 0x1 | 0x2 | (0x3 << 4) | (0x5 << 8) | (0x2Au << 16) | (0x2Du << 24);
  uint32_t lane_state = 0x5 | (0x6 << 4) | (0x2 << 8) | (0x7 << 12);
  for (int round = 0; round < 3; round++) {
    write(YSL_REG_ID, rng());
    write(YSL_REG_STATUS, rng());
    write(YSL_REG_LANE_STATE, rng());
    expect_read(YSL_REG_ID, YSL_ID_VALUE, "ID after a write");
    expect_read(YSL_REG_STATUS, status, "STATUS");
    expect_read(YSL_REG_LANE_STATE, lane_state, "LANE_STATE");
  }
  expect_read(YSL_REG_CTRL, 0x2, "CTRL after writes elsewhere");
}

void Bench::test_unmapped() {
  std::vector<uint32_t> holes;
  for (uint32_t addr = 0x050; addr < 0x080; addr += 4) holes.push_back(addr);
  for (uint32_t addr = 0x100 + 4 * YSL_NUM_COUNTERS; addr < 0x180; addr += 4) holes.push_back(addr);
  for (uint32_t addr = 0x1A0; addr < 0x1000; addr += 4) holes.push_back(addr);
  // byte offsets inside a register are not listed offsets either
  for (const Register& reg : map)
    for (uint32_t offset = 1; offset < 4; offset++) holes.push_back(reg.addr + offset);
  std::shuffle(holes.begin(), holes.end(), rng);
  for (size_t index = 0; index < holes.size(); index++) {
    uint32_t addr = holes[index];
    if (index % 2 == 0) {
      write(addr, rng(), 0xF, true);
    } else {
      uint32_t value = read(addr, true);
      if (value != 0) error("unmapped read returned nonzero data");
    }
  }
  // nothing written, and no link reset from a stray CTRL bit
  for (const Register& reg : map) {
    if (reg.access == CNT || reg.addr == YSL_REG_STATUS || reg.addr == YSL_REG_LANE_STATE) continue;
    expect_read(reg.addr, reg.reset, reg.name);
  }
  expect_resets(0, "unmapped writes");
}

void Bench::test_counters() {
  // random events on every counted input, random reads and clears
  write(YSL_REG_CTRL, 0);
  random_events = 0.05;
  for (int round = 0; round < 400; round++) {
    const Register& reg = map[rng() % map.size()];
    if (reg.access != CNT) continue;
    if (rng() % 3 == 0) write(reg.addr, rng(), rng() & 0xF);
    else check_counter(reg.addr);
  }
  random_events = 0.0;
  idle(2);
  for (const Register& reg : map)
    if (reg.access == CNT) check_counter(reg.addr);

  // a clear in the same cycle as an event wins
  for (int n = 0; n < YSL_NUM_COUNTERS; n++) {
    const EventBit& source = COUNTER_EVENT[n];
    if (source.bit < 0) continue;
    set_event(source.unit, source.bit);
    step();
    complete_event = source;
    write(YSL_REG_COUNTER(n), 0);
    uint32_t value = read(YSL_REG_COUNTER(n));
    if (value != 0) error("counter " + std::to_string(n) + " counted an event in the cycle of its clear");
  }
  expect_resets(0, "counter test");
}

void Bench::test_saturate() {
  write(YSL_REG_CTRL, 0);  // escalation off, so the counted causes start no link reset
  random_events = 1.0;
  idle(65540);
  random_events = 0.0;
  idle(2);
  for (const Register& reg : map) {
    if (reg.access != CNT) continue;
    uint32_t expected = reg.addr == (uint32_t)YSL_REG_COUNTER(CNT_LINK_RESETS) ? 0 : 0xFFFF;
    expect_read(reg.addr, expected, "saturated counter");
  }
  // a cleared counter counts again from zero
  write(YSL_REG_COUNTER(0), 0);
  set_event(TXFRM, EV_DATA_SENT);
  step();
  set_event(TXFRM, EV_DATA_SENT);
  step();
  expect_read(YSL_REG_COUNTER(0), 2, "counter after a clear");
  expect_resets(0, "saturation");
}

void Bench::test_lane_counters() {
  idle(1);  // out of reset, so every event counts
  int code_errors[NUM_LANES];
  int downs[NUM_LANES];
  for (int i = 0; i < NUM_LANES; i++) {
    code_errors[i] = 3 + (int)(rng() % 20);
    downs[i] = 1 + (int)(rng() % 9);
  }
  for (int pass = 0; pass < 30; pass++) {
    for (int i = 0; i < NUM_LANES; i++) {
      if (pass < code_errors[i]) lane_evt |= 1u << (4 * i + EV_LN_CODE_ERR);
      if (pass < downs[i]) lane_evt |= 1u << (4 * i + EV_LN_DOWN);
    }
    step();
  }
  for (int i = 0; i < NUM_LANES; i++) {
    expect_read(YSL_REG_LANE_CODE_ERR(i), code_errors[i], "LANE_CODE_ERR");
    expect_read(YSL_REG_LANE_DOWN(i), downs[i], "LANE_DOWN");
  }
  // each clear hits its own counter alone
  for (int i = 0; i < NUM_LANES; i++) {
    write(YSL_REG_LANE_CODE_ERR(i), rng());
    code_errors[i] = 0;
    for (int j = 0; j < NUM_LANES; j++) {
      expect_read(YSL_REG_LANE_CODE_ERR(j), code_errors[j], "LANE_CODE_ERR after a clear");
      expect_read(YSL_REG_LANE_DOWN(j), downs[j], "LANE_DOWN after a clear");
    }
    write(YSL_REG_LANE_DOWN(i), rng(), 0x0);
    downs[i] = 0;
    for (int j = 0; j < NUM_LANES; j++) expect_read(YSL_REG_LANE_DOWN(j), downs[j], "LANE_DOWN after a clear");
  }
  for (int n = 0; n < YSL_NUM_COUNTERS; n++) expect_read(YSL_REG_COUNTER(n), 0, "counter untouched by lane events");
  // lane errors take a lane out through the lane itself, never a link reset here
  expect_resets(0, "lane errors");
  if ((irq_status & YSL_IRQ_LANE_DOWN) == 0) error("IRQ_STATUS.LANE_DOWN not set by a lane going down");
}

void Bench::test_irq() {
  write(YSL_REG_CTRL, 0);
  random_events = 0.01;
  for (int round = 0; round < 300; round++) {
    switch (rng() % 6) {
      case 0:
        write(YSL_REG_IRQ_ENABLE, rng(), rng() & 0xF);
        break;
      case 1:
      case 2:
        write(YSL_REG_IRQ_STATUS, rng(), rng() & 0xF);
        break;
      case 3:
        set_link_up(!dut->link_up);
        idle(1 + rng() % 5);
        break;
      default:
        check_irq_status();
        break;
    }
  }
  random_events = 0.0;

  // a clear and a new event of the same bit in one cycle leave it set
  write(YSL_REG_IRQ_ENABLE, 0xFF);
  write(YSL_REG_IRQ_STATUS, 0xFF);
  complete_event = {VCBUF, EV_BAD_TKEEP};
  write(YSL_REG_IRQ_STATUS, YSL_IRQ_BAD_TKEEP);
  expect_read(YSL_REG_IRQ_STATUS, YSL_IRQ_BAD_TKEEP, "W1C in the cycle of a new event");
  if (!dut->irq) error("irq low with an enabled status bit set");
  write(YSL_REG_IRQ_ENABLE, 0xFF & ~YSL_IRQ_BAD_TKEEP);
  step();
  if (dut->irq) error("irq high with its status bit disabled");
  write(YSL_REG_IRQ_STATUS, YSL_IRQ_BAD_TKEEP);
  expect_read(YSL_REG_IRQ_STATUS, 0, "IRQ_STATUS after W1C");
  expect_resets(0, "interrupt test");
}

void Bench::test_escalation_soft() {
  set_link_up(true);
  idle(4);
  write(YSL_REG_CTRL, YSL_CTRL_LINK_RST | YSL_CTRL_ESC_EN);
  long start = cycle;
  idle(4);
  expect_resets(1, "CTRL.LINK_RST");
  if (last_reset_start > start + CAUSE_LATENCY) error("link reset started late after CTRL.LINK_RST");
  expect_read(YSL_REG_CTRL, YSL_CTRL_ESC_EN, "CTRL.LINK_RST reads 0");
  idle(LINK_RESET_CYCLES + 2);

  // link_fresh stays high until the link is up again
  idle(40);
  if (!dut->link_fresh) error("link_fresh low before link_up");
  set_link_up(true);
  idle(5);
  if (dut->link_fresh) error("link_fresh high after link_up");

  // software reset works with escalation off
  write(YSL_REG_CTRL, YSL_CTRL_LINK_RST);
  idle(LINK_RESET_CYCLES + 4);
  expect_resets(2, "CTRL.LINK_RST with ESC_EN clear");
  expect_read(YSL_REG_CTRL, 0, "CTRL after LINK_RST with ESC_EN clear");

  // registers keep their values through a link reset, and APB works during and right after it
  write(YSL_REG_CREDIT_LIMIT, 0x0777);
  write(YSL_REG_CTRL, YSL_CTRL_LINK_RST | YSL_CTRL_ESC_EN);
  if (!dut->link_reset) error("no link reset after CTRL.LINK_RST");
  expect_read(YSL_REG_CREDIT_LIMIT, 0x0777, "CREDIT_LIMIT during a link reset");
  write(YSL_REG_SLOT_LEN, 0x0033);
  while (dut->link_reset) step();
  expect_read(YSL_REG_SLOT_LEN, 0x0033, "first access after a link reset");
  if (dut->cfg_credit_limit != 0x0777 || dut->cfg_slot_len != 0x0033)
    error("configuration outputs changed by a link reset");
  expect_resets(3, "CTRL.LINK_RST with APB traffic");
  set_link_up(true);
  idle(5);
  write(YSL_REG_CTRL, 0);

  // LINK_RST written with its strobe off does nothing
  write(YSL_REG_CTRL, YSL_CTRL_LINK_RST | YSL_CTRL_ESC_EN, 0xE);
  idle(LINK_RESET_CYCLES + 4);
  expect_resets(3, "CTRL.LINK_RST without its byte strobe");
  expect_read(YSL_REG_COUNTER(CNT_LINK_RESETS), 3, "LINK_RESETS");
  if ((irq_status & YSL_IRQ_LINK_RESET) == 0) error("IRQ_STATUS.LINK_RESET not set");
  check_irq_status();
}

void Bench::test_escalation_nack() {
  write(YSL_REG_ESC_CFG, YSL_ESC_CFG(4, 3, 8));  // 4 NACKs in 128 cycles, 3 replays
  long expected = 0;
  auto nacks = [&](int count, int spacing) {
    for (int index = 0; index < count; index++) {
      set_event(TXFRM, EV_NACK_SENT);
      step();
      idle(spacing - 1);
    }
  };

  // the limit reached inside the window
  nacks(3, 20);
  long before = resets_seen;
  set_event(TXFRM, EV_NACK_SENT);
  long start = cycle;
  step();
  idle(LINK_RESET_CYCLES + 8);
  expected++;
  expect_resets(expected, "NACK_LIMIT NACKs within NACK_WINDOW");
  if (resets_seen > before && last_reset_start > start + CAUSE_LATENCY) error("NACK escalation started late");
  idle(200);

  // one short of the limit, and the limit spread wider than the window
  nacks(3, 20);
  idle(200);
  expect_resets(expected, "NACK_LIMIT - 1 NACKs");
  nacks(9, 50);
  idle(200);
  expect_resets(expected, "NACKs spread wider than NACK_WINDOW");

  // held during a wake
  dut->retry_hold = 1;
  nacks(8, 4);
  dut->retry_hold = 0;
  idle(200);
  expect_resets(expected, "NACKs while retry_hold");

  // escalation off
  write(YSL_REG_CTRL, 0);
  nacks(8, 4);
  idle(200);
  expect_resets(expected, "NACKs with ESC_EN clear");
  write(YSL_REG_CTRL, YSL_CTRL_ESC_EN);

  // NACKs that go on into the reset start exactly one
  nacks(10, 3);
  idle(LINK_RESET_CYCLES + 8);
  expected++;
  expect_resets(expected, "NACKs running into the link reset");
  idle(200);
}

void Bench::test_escalation_retry() {
  write(YSL_REG_ESC_CFG, YSL_ESC_CFG(200, 3, 8));
  long expected = 0;
  auto stuck = [&](int count) {
    for (int index = 0; index < count; index++) {
      set_event(RETRY, EV_NO_PROGRESS);
      step();
      idle(30);
    }
  };
  stuck(2);
  cause_and_wait([&] { set_event(RETRY, EV_NO_PROGRESS); }, ++expected, "RETRY_LIMIT replays without progress");

  stuck(2);
  set_event(RETRY, EV_ACK_TAKEN);
  step();
  stuck(2);
  idle(100);
  expect_resets(expected, "replays with progress between");
  set_event(RETRY, EV_ACK_TAKEN);
  step();

  dut->retry_hold = 1;
  stuck(5);
  dut->retry_hold = 0;
  idle(20);
  expect_resets(expected, "replays while retry_hold");
  set_event(RETRY, EV_ACK_TAKEN);
  step();

  write(YSL_REG_CTRL, 0);
  stuck(5);
  expect_resets(expected, "replays with ESC_EN clear");
  write(YSL_REG_CTRL, YSL_CTRL_ESC_EN);
  set_event(RETRY, EV_ACK_TAKEN);
  step();
  stuck(2);
  cause_and_wait([&] { set_event(RETRY, EV_NO_PROGRESS); }, ++expected, "RETRY_LIMIT again");
}

void Bench::test_escalation_flow() {
  idle(1);
  long expected = 0;
  cause_and_wait([&] { set_event(VCBUF, EV_RX_OVERRUN); }, ++expected, "receive overrun");
  cause_and_wait([&] { set_event(VCBUF, EV_BC_OVERRUN); }, ++expected, "broadcast overrun");

  // a flow error in every cycle of a reset adds nothing
  set_event(VCBUF, EV_RX_OVERRUN);
  step();
  for (int index = 0; index < LINK_RESET_CYCLES + 2; index++) {
    if (dut->link_reset) set_event(VCBUF, EV_RX_OVERRUN);
    step();
  }
  idle(8);
  expect_resets(++expected, "flow errors during the link reset");

  // CTRL.LINK_RST and a flow error in one cycle
  complete_event = {VCBUF, EV_RX_OVERRUN};
  write(YSL_REG_CTRL, YSL_CTRL_LINK_RST | YSL_CTRL_ESC_EN);
  idle(LINK_RESET_CYCLES + 6);
  expect_resets(++expected, "CTRL.LINK_RST with a flow error");

  write(YSL_REG_CTRL, 0);
  cause_and_wait([&] { set_event(VCBUF, EV_RX_OVERRUN); }, expected, "flow error with ESC_EN clear");
  write(YSL_REG_CTRL, YSL_CTRL_ESC_EN);
  expect_read(YSL_REG_COUNTER(CNT_FLOW_ERR), counter[CNT_FLOW_ERR], "FLOW_ERR");
  expect_read(YSL_REG_COUNTER(CNT_LINK_RESETS), expected, "LINK_RESETS");
  if ((irq_status & YSL_IRQ_FLOW_ERR) == 0) error("IRQ_STATUS.FLOW_ERR not set");
}

void Bench::test_escalation_other() {
  idle(1);
  long expected = 0;
  // wake timeout
  cause_and_wait([&] { set_event(BOND, EV_LINK_LOST); }, ++expected, "wake timeout");

  // an INIT word with the fresh flag before the link is up again does nothing
  cause_and_wait([&] { lane_evt |= 1u << (4 * 2 + EV_LN_FRESH_RX); }, expected, "fresh flag while fresh");
  set_link_up(true);
  idle(6);
  cause_and_wait([&] { lane_evt |= 1u << (4 * 1 + EV_LN_FRESH_RX); }, ++expected, "fresh flag with the link up");

  // lane down alone is a failover in the lanes
  set_link_up(true);
  idle(6);
  cause_and_wait([&] { lane_evt |= 1u << (4 * 3 + EV_LN_DOWN); }, expected, "lane down");
  cause_and_wait([&] { lane_evt |= 1u << (4 * 0 + EV_LN_CODE_ERR); }, expected, "code error");
  expect_read(YSL_REG_LANE_DOWN(3), 1, "LANE_DOWN[3]");
  expect_read(YSL_REG_LANE_CODE_ERR(0), 1, "LANE_CODE_ERR[0]");
  write(YSL_REG_ERR_THRESHOLD, 0x5A);
  if (dut->cfg_err_threshold != 0x5A) error("cfg_err_threshold does not follow ERR_THRESHOLD");
}

void Bench::test_power_hold() {
  const int up_hold = 100;
  const int down_hold = 150;
  const int high = 0x300;
  const int low = 0x040;
  write(YSL_REG_LANE_CFG, YSL_LANE_CFG_EN(0xF) | YSL_LANE_CFG_MIN(1) | YSL_LANE_CFG_MAX(4));
  write(YSL_REG_HOLD, YSL_HOLD(up_hold, down_hold));
  write(YSL_REG_WATERMARK, YSL_WATERMARK(high, low));
  auto expect_want = [&](int want, const char* what) {
    if (dut->lanes_want != want) {
      char text[120];
      snprintf(text, sizeof text, "%s: lanes_want %d, expected %d", what, dut->lanes_want, want);
      error(text);
    }
  };
  set_occupancy(0x100);
  idle(300);
  expect_want(1, "between the watermarks");

  // at the high watermark is not above it
  set_occupancy(high);
  idle(3 * up_hold);
  expect_want(1, "at the high watermark");

  // above for less than the up-hold time, twice
  for (int round = 0; round < 2; round++) {
    set_occupancy(high + 1 + (int)(rng() % 100));
    idle(up_hold - 2);
    set_occupancy(0x100);
    step();
  }
  expect_want(1, "above for less than UP_HOLD");

  // above for the up-hold time, then again up to four
  set_occupancy(0x7FF);
  idle(up_hold - 1);
  expect_want(1, "one cycle short of UP_HOLD");
  idle(4);
  expect_want(2, "above for UP_HOLD");
  idle(up_hold - 3);
  expect_want(2, "second step before UP_HOLD");
  idle(6);
  expect_want(4, "above for twice UP_HOLD");
  idle(3 * up_hold);
  expect_want(4, "above with four lanes");

  // at the low watermark is not below it
  set_occupancy(low);
  idle(3 * down_hold);
  expect_want(4, "at the low watermark");

  set_occupancy(low - 1);
  idle(down_hold - 1);
  expect_want(4, "one cycle short of DOWN_HOLD");
  idle(4);
  expect_want(2, "below for DOWN_HOLD");
  set_occupancy(0x200);
  step();
  set_occupancy(0);
  idle(down_hold - 1);
  expect_want(2, "below again for less than DOWN_HOLD");
  idle(4);
  expect_want(1, "below for DOWN_HOLD again");
  idle(3 * down_hold);
  expect_want(1, "below with one lane");
}

void Bench::test_power_limits() {
  auto want_after = [&](int cycles, int want, const char* what) {
    idle(cycles);
    if (dut->lanes_want != want) {
      char text[120];
      snprintf(text, sizeof text, "%s: lanes_want %d, expected %d", what, dut->lanes_want, want);
      error(text);
    }
  };
  write(YSL_REG_HOLD, YSL_HOLD(50, 50));
  write(YSL_REG_WATERMARK, YSL_WATERMARK(0x300, 0x040));

  // LANES_MAX of 2
  write(YSL_REG_LANE_CFG, YSL_LANE_CFG_EN(0xF) | YSL_LANE_CFG_MIN(1) | YSL_LANE_CFG_MAX(2));
  set_occupancy(0x400);
  want_after(400, 2, "LANES_MAX 2");

  // three lanes enabled allow two
  write(YSL_REG_LANE_CFG, YSL_LANE_CFG_EN(0xB) | YSL_LANE_CFG_MIN(1) | YSL_LANE_CFG_MAX(4));
  want_after(400, 2, "three lanes enabled");

  // four enabled lanes let it go on to four
  write(YSL_REG_LANE_CFG, YSL_LANE_CFG_EN(0xF) | YSL_LANE_CFG_MIN(1) | YSL_LANE_CFG_MAX(4));
  want_after(200, 4, "four lanes enabled");

  // lanes disabled under it bring it down at once
  write(YSL_REG_LANE_CFG, YSL_LANE_CFG_EN(0x5) | YSL_LANE_CFG_MIN(1) | YSL_LANE_CFG_MAX(4));
  want_after(CAP_LATENCY, 2, "two lanes enabled");
  write(YSL_REG_LANE_CFG, YSL_LANE_CFG_EN(0x4) | YSL_LANE_CFG_MIN(1) | YSL_LANE_CFG_MAX(4));
  want_after(CAP_LATENCY, 1, "one lane enabled");
  want_after(300, 1, "one lane enabled, occupancy high");

  // LANES_MIN of 2 raises it at once and holds it against low occupancy
  set_occupancy(0);
  write(YSL_REG_LANE_CFG, YSL_LANE_CFG_EN(0xF) | YSL_LANE_CFG_MIN(2) | YSL_LANE_CFG_MAX(4));
  want_after(CAP_LATENCY, 2, "LANES_MIN 2");
  want_after(400, 2, "LANES_MIN 2, occupancy low");
  write(YSL_REG_LANE_CFG, YSL_LANE_CFG_EN(0xF) | YSL_LANE_CFG_MIN(4) | YSL_LANE_CFG_MAX(4));
  want_after(CAP_LATENCY, 4, "LANES_MIN 4");
  write(YSL_REG_LANE_CFG, YSL_LANE_CFG_EN(0xF) | YSL_LANE_CFG_MIN(1) | YSL_LANE_CFG_MAX(4));
  want_after(120, 1, "LANES_MIN 1, occupancy low");

  // the reset values keep one lane whatever the occupancy
  write(YSL_REG_LANE_CFG, 0x00004011);
  write(YSL_REG_HOLD, 0x10000400);
  set_occupancy(0x7FF);
  want_after(3000, 1, "reset lane configuration");
}

void Bench::test_core_reset() {
  // rst_n in the middle of traffic and of an access phase
  write(YSL_REG_CTRL, 0);
  random_events = 0.05;
  set_link_up(true);
  write(YSL_REG_IRQ_ENABLE, 0xFF);
  write(YSL_REG_SLOT_LEN, 7);
  idle(200);
  dut->s_apb_paddr = YSL_REG_ID;
  dut->s_apb_pwrite = 0;
  dut->s_apb_psel = 1;
  dut->s_apb_penable = 0;
  step();
  dut->s_apb_penable = 1;
  dut->link_up = 0;
  reset(8);
  dut->s_apb_psel = 0;
  dut->s_apb_penable = 0;
  random_events = 0.0;
  test_reset_values(false);
  expect_resets(0, "core reset");
}

void Bench::test_reset_access() {
  // a setup in the last cycle of rst_n completes with one wait state and reads the reset value
  write(YSL_REG_SLOT_LEN, 0x0123);
  write(YSL_REG_IRQ_ENABLE, 0xFF);
  dut->rst_n = 0;
  idle(7);
  uint32_t value = read(YSL_REG_SLOT_LEN, false, true);
  if (value != 96) error("read set up in the last cycle of rst_n returned " + std::to_string(value));
  expect_read(YSL_REG_IRQ_ENABLE, 0, "IRQ_ENABLE after rst_n");

  // a write left open by rst_n is held and applied after reset
  dut->s_apb_paddr = YSL_REG_CREDIT_LIMIT;
  dut->s_apb_pwrite = 1;
  dut->s_apb_pwdata = 0x0456;
  dut->s_apb_pstrb = 0xF;
  dut->s_apb_psel = 1;
  dut->s_apb_penable = 0;
  step();
  dut->s_apb_penable = 1;
  dut->rst_n = 0;
  for (int index = 0; index < 8; index++) {
    step();
    if (dut->s_apb_pready) error("PREADY during rst_n");
  }
  dut->rst_n = 1;
  int wait = 0;
  for (; wait < 10; wait++) {
    dut->eval();
    if (dut->s_apb_pready) break;
    step();
  }
  if (wait != HELD_ACCESS_READY)
    error("held write completed " + std::to_string(wait) + " cycles after rst_n rose, expected " +
          std::to_string(HELD_ACCESS_READY));
  if (dut->s_apb_pslverr) error("held write completed with PSLVERR");
  step();
  dut->s_apb_psel = 0;
  dut->s_apb_penable = 0;
  expect_read(YSL_REG_CREDIT_LIMIT, 0x0456, "write held across rst_n");
  expect_read(YSL_REG_SLOT_LEN, 96, "SLOT_LEN after the held write");

  // an access abandoned during reset leaves nothing behind
  dut->s_apb_paddr = YSL_REG_TX_WAIT;
  dut->s_apb_pwrite = 1;
  dut->s_apb_pwdata = 0x0777;
  dut->s_apb_psel = 1;
  dut->s_apb_penable = 0;
  step();
  dut->s_apb_penable = 1;
  reset(8);
  dut->s_apb_psel = 0;
  dut->s_apb_penable = 0;
  idle(3);
  expect_read(YSL_REG_TX_WAIT, 64, "write abandoned in reset");
  expect_resets(0, "resets around accesses");
}

int Bench::run() {
  dut->clk = 1;
  dut->cg_test_en = 0;
  dut->s_apb_psel = 0;
  dut->s_apb_penable = 0;
  dut->s_apb_pwrite = 0;
  dut->s_apb_paddr = 0;
  dut->s_apb_pwdata = 0;
  dut->s_apb_pstrb = 0;
  dut->s_apb_pprot = 0;
  dut->link_up = 0;
  dut->retry_hold = 0;
  dut->ln_state = 0;
  dut->tx_mask = 0;
  dut->rx_mask = 0;
  dut->tx_occupancy = 0;
  dut->outstanding = 0;
  dut->slot_now = 0;
  dut->eval();
  reset(8);

  if (name == "reset_values") test_reset_values(false);
  else if (name == "first_write") test_reset_values(true);
  else if (name == "read_write") test_read_write();
  else if (name == "read_only") test_read_only();
  else if (name == "unmapped") test_unmapped();
  else if (name == "counters") test_counters();
  else if (name == "saturate") test_saturate();
  else if (name == "lane_counters") test_lane_counters();
  else if (name == "irq") test_irq();
  else if (name == "esc_soft") test_escalation_soft();
  else if (name == "esc_nack") test_escalation_nack();
  else if (name == "esc_retry") test_escalation_retry();
  else if (name == "esc_flow") test_escalation_flow();
  else if (name == "esc_other") test_escalation_other();
  else if (name == "power_hold") test_power_hold();
  else if (name == "power_limits") test_power_limits();
  else if (name == "core_reset") test_core_reset();
  else if (name == "reset_access") test_reset_access();
  else {
    printf("FAIL unknown test %s\n", name.c_str());
    return 2;
  }
  idle(4);

  printf("%ld cycles, %ld link resets\n", cycle, resets_seen);
  if (errors) {
    printf("FAIL mgmt %s seed %u: %d errors\n", name.c_str(), seed, errors);
    return 1;
  }
  printf("PASS mgmt %s seed %u\n", name.c_str(), seed);
  return 0;
}

int main(int argc, char** argv) {
  std::string test = "reset_values";
  uint32_t seed = 1;
  for (int index = 1; index < argc; index++) {
    std::string arg = argv[index];
    if (arg.rfind("+test=", 0) == 0) test = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) seed = (uint32_t)strtoul(arg.c_str() + 6, nullptr, 0);
  }
  Bench bench(test, seed);
  return bench.run();
}
