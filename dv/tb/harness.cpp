// Event loop, clocks, resets and PHY and cable model of the two-instance testbench.
#include <cinttypes>
#include <cmath>
#include <cstdarg>
#include <limits>

#include "farend.h"

static const uint8_t K_CODES[] = {0x1C, 0x3C, 0x5C, 0x7C, 0x9C, 0xBC, 0xDC, 0xFC, 0xF7, 0xFB, 0xFD, 0xFE};

std::string hex_bytes(const std::vector<uint8_t>& bytes, size_t from, size_t count) {
  std::string text;
  char buffer[4];
  for (size_t i = from; i < bytes.size() && i < from + count; i++) {
    snprintf(buffer, sizeof buffer, "%02x", bytes[i]);
    text += buffer;
  }
  return text;
}

// SETUP
Harness::Harness(const Config& config) : cfg(config), rng(config.seed * 0x9E3779B97F4A7C15ull + 17) {
  ctx = new VerilatedContext;
  ctx->randReset(2);
  ctx->randSeed((int)(cfg.seed & 0x7FFFFFFF) + 1);
  ctx->errorLimit(1000000);
  ctx->fatalOnError(false);
  const char* args[] = {"tb_link", "+verilator+rand+reset+2"};
  ctx->commandArgs(2, args);

  const double core_ps = 1.0e6 / 96.0;
  const double lane_ps = 80.0 * 1000.0 / cfg.line_gbps;
  std::uniform_real_distribution<double> phase(0.0, 1.0);

  for (int d = 0; d < NUM_DUTS; d++) {
    Dut& u = dut[d];
    u.top = new Vysl_top{ctx, d == 0 ? "A" : "B"};
    u.clk.period_ps = core_ps * (1.0 + cfg.core_ppm[d] * 1e-6);
    u.tx_clk.period_ps = lane_ps * (1.0 + cfg.lane_ppm[d] * 1e-6);
    u.clk.next_ps = u.clk.period_ps * phase(rng);
    u.tx_clk.next_ps = u.tx_clk.period_ps * phase(rng);
    u.core_reset_hold = cfg.reset_cycles;
    u.tx_reset_hold = cfg.reset_cycles;
    for (int i = 0; i < NUM_LANES; i++) u.rx_reset_hold[i] = cfg.reset_cycles;

    for (int c = 0; c < NUM_CH; c++) {
      u.masters[c].dut = d;
      u.masters[c].channel = c;
      u.masters[c].rng.seed(cfg.seed * 1000003ull + d * 101 + c * 7 + 1);
    }
    u.bc_master.dut = d;
    u.bc_master.rng.seed(cfg.seed * 1000003ull + d * 101 + 77);
    for (int c = 0; c <= NUM_CH; c++) {
      u.sinks[c].dut = d;
      u.sinks[c].channel = c;
      u.sinks[c].rng.seed(cfg.seed * 7777ull + d * 31 + c * 3 + 5);
    }
    u.apb.dut = d;

    for (int i = 0; i < NUM_LANES; i++) {
      LaneWire& w = wire[d][i];
      w.from = d;
      w.to = 1 - d;
      w.lane = i;
      w.rng.seed(cfg.seed * 31337ull + d * 13 + i);
      phy[d].ready_at[i] = -1;
    }
    line[d].from = d;
    line[d].h = this;
    line[d].tlm = &tlm;
  }
  tlm.h = this;

  // Recovered clocks run at the far end's lane TX frequency.
  for (int d = 0; d < NUM_DUTS; d++)
    for (int i = 0; i < NUM_LANES; i++) {
      Clock& c = dut[d].rx_clk[i];
      c.period_ps = dut[1 - d].tx_clk.period_ps;
      c.next_ps = c.period_ps * phase(rng);
    }

  set_corruption(cfg.corrupt_every);

  // The far end takes B's place on lane 0 with B's lane TX clock, and B is never evaluated.
  if (cfg.far_end) {
    far.reset(new FarEnd(this));
    dut[1].rst_n = true;
    dut[1].clk.next_ps = 1e18;
    for (int i = 0; i < NUM_LANES; i++) dut[1].rx_clk[i].running = false;
  }

  // initial inputs
  for (int d = 0; d < NUM_DUTS; d++) {
    Vysl_top* t = dut[d].top;
    t->clk = 0;
    t->tx_lane_clk = 0;
    t->rx_lane_clk = 0;
    t->rst_n = 0;
    t->tx_lane_rst_n = 0;
    t->rx_lane_rst_n = 0;
    t->cg_test_en = cfg.cg_test_en;
    t->s_apb_psel = 0;
    t->s_apb_penable = 0;
    t->s_apb_pwrite = 0;
    t->s_apb_paddr = 0;
    t->s_apb_pwdata = 0;
    t->s_apb_pstrb = 0;
    t->s_apb_pprot = 0;
    t->s_axis_tvalid = 0;
    t->s_axis_tlast = 0;
    t->s_axis_tuser = 0;
    t->s_axis_tkeep = 0;
    for (int w = 0; w < 16; w++) t->s_axis_tdata[w] = 0;
    t->m_axis_tready = 0;
    t->s_bc_tvalid = 0;
    t->s_bc_tdata = 0;
    t->m_bc_tready = 0;
    for (int w = 0; w < 8; w++) t->phy_rx_data[w] = (uint32_t)rng();
    t->phy_rx_k = (uint32_t)rng();
    t->phy_rx_err = 0xFFFFFFFFu;
    t->phy_ready = 0;
    t->phy_sigdet = 0;
    gate_registering_harness = this;  // the gate counters register in this first evaluation
    gate_registering_dut = d;
    t->eval();
  }

  if (!cfg.trace_file.empty()) trace = fopen(cfg.trace_file.c_str(), "w");
}

Harness::~Harness() {
  for (int d = 0; d < NUM_DUTS; d++) dut[d].top->final();
#if VM_COVERAGE
  // The counters live in the models, so they are written before the models go.
  if (const char* file = getenv("YSL_COVERAGE_FILE")) ctx->coveragep()->write(file);
#endif
  for (int d = 0; d < NUM_DUTS; d++) delete dut[d].top;
  delete ctx;
  if (trace) fclose(trace);
}

void Harness::error(const char* fmt, ...) {
  char buffer[1024];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  errors++;
  if (messages.size() < 40) messages.push_back(buffer);
  if (cfg.verbose || errors <= 10)
    fprintf(stderr, "ERROR %.3f us A.cycle %" PRIu64 ": %s\n", now / 1e6, dut[0].cycles, buffer);
}

bool Harness::failed() const { return errors || tlm.errors || line[0].errors || line[1].errors; }

// HOOKS
void Harness::reset_core(int d, int cycles) { dut[d].core_reset_hold = cycles; }
void Harness::reset_lane_tx(int d, int cycles) { dut[d].tx_reset_hold = cycles; }
void Harness::reset_lane_rx(int d, int lane, int cycles) { dut[d].rx_reset_hold[lane] = cycles; }

void Harness::cut_lane(int from, int lane, double start_ns, double length_ns, bool drop_ready) {
  LaneWire& w = wire[from][lane];
  w.cut_from = (ps_t)(start_ns * 1000.0);
  w.cut_until = (ps_t)((start_ns + length_ns) * 1000.0);
  w.drop_ready = drop_ready;
}

void Harness::set_corruption(uint32_t every) {
  cfg.corrupt_every = every;
  for (int d = 0; d < NUM_DUTS; d++)
    for (int i = 0; i < NUM_LANES; i++) {
      LaneWire& w = wire[d][i];
      w.next_corrupt = every ? w.words_sent + 1 + w.rng() % (2ull * every - 1) : UINT64_MAX;
    }
}

// One-shot damage: the first word of the chosen kind on the lane once `when` holds.
void Harness::damage_word(int from, int lane, WordDamage kind, const std::function<bool()>& when) {
  LaneWire& w = wire[from][lane];
  w.tamper = [&w, kind, when, done = false](uint32_t& word, uint8_t& k) mutable {
    if (done) return false;
    bool fill = k == 0x1 && (word & 0xFFFF) == code::KS_LANE;
    bool data = k == 0x0;
    bool marker = k == 0x1 && (word & 0xFF) == code::KS_MARK;
    bool wanted = false;
    switch (kind) {
      case WordDamage::FILL_TO_INVALID: wanted = fill; break;
      case WordDamage::DATA_TO_FILL: wanted = data; break;
      case WordDamage::MARKER_COUNT:
      case WordDamage::MARKER_CODE_ERR: wanted = marker; break;
    }
    if (!wanted) return false;
    if (when && !when()) return false;
    switch (kind) {
      case WordDamage::FILL_TO_INVALID:
        word = (word & 0xFFFFFF00u) | 0xFC;  // K28.7, not a code of this link
        break;
      case WordDamage::DATA_TO_FILL:
        word = (uint32_t)code::KS_LANE | ((uint32_t)code::LW_FILL << 8) | ((uint32_t)w.lane << 24);
        k = 0x1;
        break;
      case WordDamage::MARKER_COUNT:
        word ^= 1u << 16;
        break;
      case WordDamage::MARKER_CODE_ERR:
        w.tamper_err = 0x4;
        break;
    }
    done = true;
    return true;
  };
}

void Harness::start_traffic(int d, const PacketShape& shape, uint64_t packets_per_channel, uint64_t bc_messages,
                            int channel_mask) {
  for (int c = 0; c < NUM_CH; c++) {
    if (!((channel_mask >> c) & 1)) continue;
    AxisMaster& m = dut[d].masters[c];
    m.shape = shape;
    m.packets_to_send += packets_per_channel;
  }
  dut[d].bc_master.messages_to_send += bc_messages;
}

void Harness::set_backpressure(double ready_prob) {
  for (int d = 0; d < NUM_DUTS; d++)
    for (int c = 0; c <= NUM_CH; c++) dut[d].sinks[c].ready_prob = ready_prob;
}

bool Harness::traffic_done() const {
  for (int d = 0; d < NUM_DUTS; d++) {
    for (int c = 0; c < NUM_CH; c++)
      if (!dut[d].masters[c].done()) return false;
    if (!dut[d].bc_master.done()) return false;
  }
  return true;
}

void Harness::stop_sources() {
  for (int d = 0; d < NUM_DUTS; d++) {
    for (int c = 0; c < NUM_CH; c++) {
      AxisMaster& m = dut[d].masters[c];
      m.infinite = false;
      m.packets_to_send = m.packets_started;
    }
    BcMaster& b = dut[d].bc_master;
    b.infinite = false;
    b.messages_to_send = b.messages_started;
  }
}

bool Harness::drain(uint64_t limit) {
  bool done = run_until([&] { return traffic_done() && tlm.all_delivered(); }, limit, "delivery of all packets");
  if (done) run_cycles(3000);  // anything extra shows up here
  tlm.finish_check();
  return done;
}

// EVENT LOOP
void Harness::step() {
  ps_t t = std::numeric_limits<ps_t>::max();
  for (int d = 0; d < NUM_DUTS; d++) {
    Dut& u = dut[d];
    t = std::min(t, u.clk.edge());
    t = std::min(t, u.tx_clk.edge());
    for (int i = 0; i < NUM_LANES; i++)
      if (u.rx_clk[i].running) t = std::min(t, u.rx_clk[i].edge());
  }
  now = t;
  ctx->time((uint64_t)now);
  if (far) far->poll();

  // At power-up the reset reaches the flops behind the reset copies only on the third edge of
  // their clock, so a checker that fires on the first RESET_LAG edges judges random state.
  bool judged_edge = false;
  for (int d = 0; d < NUM_DUTS; d++) {
    if (far && d == 1) continue;
    const Dut& u = dut[d];
    judged_edge |= u.clk.rising_at(t) && u.clk.rises >= RESET_LAG;
    judged_edge |= u.tx_clk.rising_at(t) && u.tx_clk.rises >= RESET_LAG;
    for (int i = 0; i < NUM_LANES; i++) judged_edge |= u.rx_clk[i].rising_at(t) && u.rx_clk[i].rises >= RESET_LAG;
  }

  for (int d = 0; d < NUM_DUTS; d++) {
    Dut& u = dut[d];
    if (far && d == 1) {
      if (u.tx_clk.rising_at(t)) {
        far_tx();
        u.tx_clk.rises++;
        u.tx_clk.next_ps += u.tx_clk.period_ps;
      }
      continue;
    }
    Vysl_top* top = u.top;
    phy_status(d);
    bool rx_rising[NUM_LANES];
    bool any = u.clk.rising_at(t) || u.tx_clk.rising_at(t);
    for (int i = 0; i < NUM_LANES; i++) any |= rx_rising[i] = u.rx_clk[i].rising_at(t);
    if (!any) continue;

    // falling edges due by now, with the drives for the next rising edge
    bool separate = false;
    if (u.clk.fall_due(t)) {
      separate |= u.clk.rising_at(t);
      drive_core(d);
      u.clk.level = false;
      top->clk = 0;
    }
    if (u.tx_clk.fall_due(t)) {
      separate |= u.tx_clk.rising_at(t);
      u.tx_rst_n = u.tx_reset_hold == 0;
      top->tx_lane_rst_n = u.tx_rst_n;
      u.tx_clk.level = false;
      top->tx_lane_clk = 0;
    }
    for (int i = 0; i < NUM_LANES; i++) {
      Clock& c = u.rx_clk[i];
      if (!c.fall_due(t)) continue;
      separate |= rx_rising[i];
      phy_drive_rx(d, i, (ps_t)(c.fall_ps + 0.5));
      u.rx_rst_n[i] = u.rx_reset_hold[i] == 0;
      if (u.rx_rst_n[i]) top->rx_lane_rst_n |= (1u << i);
      else top->rx_lane_rst_n &= ~(1u << i);
      c.level = false;
      top->rx_lane_clk &= ~(1u << i);
    }
    if (separate) {
      top->eval();
      evals++;
    }

    // rising edges, sampled before the evaluation
    auto rise = [&](Clock& c) {
      c.level = true;
      c.rises++;
      c.fall_ps = c.next_ps + c.period_ps / 2.0;
      c.next_ps += c.period_ps;
    };
    if (u.clk.rising_at(t)) {
      sample_core(d);
      rise(u.clk);
      top->clk = 1;
    }
    if (u.tx_clk.rising_at(t)) {
      if (u.tx_window.edge(u.tx_rst_n)) check_tx_reset(d);
      phy_sample_tx(d);
      if (u.tx_reset_hold > 0) u.tx_reset_hold--;
      rise(u.tx_clk);
      top->tx_lane_clk = 1;
    }
    for (int i = 0; i < NUM_LANES; i++) {
      if (!rx_rising[i]) continue;
      if (u.rx_reset_hold[i] > 0) u.rx_reset_hold[i]--;
      rise(u.rx_clk[i]);
      top->rx_lane_clk |= (1u << i);
    }
    top->eval();
    evals++;
  }

  if (ctx->errorCount() > 0) {
    if (judged_edge)
      error("assertion or $error in the design (%d so far), see the simulator messages above", ctx->errorCount());
    else
      power_up_asserts += ctx->errorCount();
    ctx->errorCount(0);
  }
}

bool Harness::run_cycles(uint64_t cycles) {
  uint64_t end = dut[0].cycles + cycles;
  while (dut[0].cycles < end) {
    step();
    if (dut[0].cycles >= cfg.max_cycles) {
      error("WATCHDOG: %" PRIu64 " core cycles reached", cfg.max_cycles);
      return false;
    }
    if (errors + tlm.errors + line[0].errors + line[1].errors > 50) return false;
  }
  return true;
}

bool Harness::run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  uint64_t end = dut[0].cycles + limit;
  uint64_t check = 0;
  while (!done()) {
    step();
    if (dut[0].cycles >= end) {
      error("WATCHDOG: %s not reached within %" PRIu64 " core cycles, %" PRIu64 " packets owed", what, limit,
            tlm.owed());
      return false;
    }
    if (dut[0].cycles >= cfg.max_cycles) {
      error("WATCHDOG: %" PRIu64 " core cycles reached while waiting for %s", cfg.max_cycles, what);
      return false;
    }
    if (++check % 4096 == 0 && tlm.owed() && dut[0].cycles > tlm.last_delivery_cycle + cfg.stall_cycles) {
      error("WATCHDOG: no delivery for %" PRIu64 " core cycles while %" PRIu64 " packets are owed (%s)",
            cfg.stall_cycles, tlm.owed(), what);
      return false;
    }
    if (errors + tlm.errors + line[0].errors + line[1].errors > 50) return false;
  }
  return true;
}

// CORE DOMAIN
void Harness::check_tx_reset(int d) {
  Vysl_top* t = dut[d].top;
  bool zero = t->phy_tx_k == 0;
  for (int w = 0; w < 8; w++) zero = zero && t->phy_tx_data[w] == 0;
  if (!zero)
    error("%s lane TX domain in reset but phy_tx_data/phy_tx_k are not zero (lane 0 %08x %08x k %08x)", d ? "B" : "A",
          t->phy_tx_data[0], t->phy_tx_data[1], t->phy_tx_k);
}

void Harness::check_reset_ports(int d) {
  Vysl_top* t = dut[d].top;
  const char* name = d ? "B" : "A";
  if (t->s_axis_tready || t->s_bc_tready || t->s_apb_pready || t->s_apb_pslverr || t->m_axis_tvalid ||
      t->m_bc_tvalid || t->irq || (t->phy_powerdown & 0xF) != 0xF) {
    dut[d].port_violations++;
    error("%s core logic in reset but a port is active: s_axis_tready=%02x s_bc_tready=%d pready=%d pslverr=%d "
          "m_axis_tvalid=%02x m_bc_tvalid=%d irq=%d phy_powerdown=%x",
          name, t->s_axis_tready, t->s_bc_tready, t->s_apb_pready, t->s_apb_pslverr, t->m_axis_tvalid,
          t->m_bc_tvalid, t->irq, t->phy_powerdown & 0xF);
  }
}

void Harness::sample_core(int d) {
  Dut& u = dut[d];
  Vysl_top* t = u.top;
  u.cycles++;
  u.lanes_awake_cycles[NUM_LANES - __builtin_popcount(t->phy_powerdown & 0xF)]++;
  if (u.core_reset_hold > 0) u.core_reset_hold--;

  // The model loses the open packets when the logic enters reset, not when the port falls.
  bool held = u.core_window.edge(u.rst_n);
  if (held && !u.rst_n && u.reset_pending_model) {
    u.reset_pending_model = false;
    tlm.core_reset(d);
  }
  // At power-up the ports come from flops that the reset has not reached yet, so the first
  // edges carry no transfer at all.
  if (held || u.cycles <= RESET_LAG) {
    if (held) check_reset_ports(d);
    for (int c = 0; c <= NUM_CH; c++) u.sinks[c].waiting = false;
    u.apb.sample(*this);
    return;
  }

  // channel masters
  for (int c = 0; c < NUM_CH; c++) {
    AxisMaster& m = u.masters[c];
    if (m.valid && bit(t->s_axis_tready, c)) {
      tlm.source_beat(d, c, m.data, m.keep, m.last, m.user);
      m.valid = false;
      m.accepted_beats++;
    }
  }
  if (u.bc_master.valid && t->s_bc_tready) {
    tlm.source_bc(d, u.bc_master.data);
    u.bc_master.valid = false;
  }

  // sinks
  for (int c = 0; c <= NUM_CH; c++) {
    AxisSink& s = u.sinks[c];
    bool valid, last = false, user = false;
    uint64_t data;
    uint8_t keep = 0xFF;
    if (c < NUM_CH) {
      valid = bit(t->m_axis_tvalid, c);
      data = wide64(t->m_axis_tdata, c);
      keep = (uint8_t)(t->m_axis_tkeep >> (8 * c));
      last = bit(t->m_axis_tlast, c);
      user = bit(t->m_axis_tuser, c);
    } else {
      valid = t->m_bc_tvalid;
      data = t->m_bc_tdata;
    }
    if (s.waiting) {
      if (!valid) error("%s m_axis ch %d: TVALID dropped before TREADY", d ? "B" : "A", c);
      else if (data != s.held_data || keep != s.held_keep || last != s.held_last || user != s.held_user)
        error("%s m_axis ch %d: payload changed while waiting for TREADY", d ? "B" : "A", c);
    }
    if (valid && s.ready) {
      if (c < NUM_CH) tlm.sink_beat(d, c, data, keep, last, user);
      else tlm.sink_bc(d, data);
      s.waiting = false;
    } else if (valid) {
      s.waiting = true;
      s.held_data = data;
      s.held_keep = keep;
      s.held_last = last;
      s.held_user = user;
    } else {
      s.waiting = false;
    }
  }
  u.apb.sample(*this);
}

void Harness::drive_core(int d) {
  Dut& u = dut[d];
  Vysl_top* t = u.top;
  bool was = u.rst_n;
  u.rst_n = u.core_reset_hold == 0;
  t->rst_n = u.rst_n;
  if (was && !u.rst_n) u.reset_pending_model = true;
  if (!was && u.rst_n) {
    u.reset_end_cycle = u.cycles;
    if (u.on_core_reset_end) u.on_core_reset_end(d);
  }

  for (int c = 0; c < NUM_CH; c++) u.masters[c].drive(*this);
  u.bc_master.drive(*this);
  for (int c = 0; c <= NUM_CH; c++) u.sinks[c].drive(*this);
  u.apb.drive(*this);
}

// PHY STATUS
void Harness::phy_status(int d) {
  Vysl_top* t = dut[d].top;
  PhyEnd& p = phy[d];
  uint8_t ready_bits = 0, sigdet_bits = 0;
  for (int i = 0; i < NUM_LANES; i++) {
    LaneWire& in = wire[1 - d][i];
    bool pd = (t->phy_powerdown >> i) & 1;
    bool ready_cut = in.drop_ready && in.cut_at(now);
    if (pd || ready_cut) {
      p.ready[i] = false;
      p.ready_at[i] = -1;
    } else if (!p.ready[i]) {
      if (p.ready_at[i] < 0) p.ready_at[i] = now + (ps_t)(cfg.ready_ns * 1000.0);
      if (now >= p.ready_at[i]) p.ready[i] = true;
    }
    p.powerdown[i] = pd;

    while (!in.signal_changes.empty() && in.signal_changes.front().first <= now) {
      in.signal_at_sink = in.signal_changes.front().second;
      in.signal_changes.pop_front();
    }
    bool sigdet = in.signal_at_sink && !in.cut_at(now);
    if (!sigdet) {
      in.locked = false;
      in.lock_start = -1;
    }
    if (p.ready[i]) ready_bits |= 1u << i;
    if (sigdet) sigdet_bits |= 1u << i;

    // The recovered clock stops without signal, except while its domain is held in reset.
    Clock& c = dut[d].rx_clk[i];
    bool want = !cfg.rx_clock_stops || dut[d].rx_reset_hold[i] > 0 || (sigdet && !pd);
    if (want && !c.running) {
      std::uniform_real_distribution<double> phase(0.1, 0.9);
      c.running = true;
      c.level = false;
      c.next_ps = (double)now + c.period_ps * phase(rng);
    } else if (!want && c.running && !c.level && !c.fall_due(now)) {
      c.running = false;
    }
  }
  t->phy_ready = ready_bits;
  t->phy_sigdet = sigdet_bits;
}

// PHY TRANSMIT
void Harness::phy_sample_tx(int d) {
  Vysl_top* t = dut[d].top;
  for (int i = 0; i < NUM_LANES; i++) {
    LaneWire& w = wire[d][i];
    bool on = phy[d].ready[i] && !phy[d].powerdown[i];
    ps_t arrival = now + (ps_t)((cfg.delay_ns + cfg.skew_ns[d][i]) * 1000.0);
    if (on != w.signal_at_source) {
      w.signal_changes.push_back({arrival, on});
      w.signal_at_source = on;
    }
    if (!on) {
      line[d].lane_silent(i);
      continue;
    }
    // Zeros in lane TX reset are a silent lane to the checker but still reach the far end. The
    // words of the two lane cycles after the reset port falls are real and go to the checker.
    bool in_reset = dut[d].tx_window.held;
    uint32_t kbits = (t->phy_tx_k >> (8 * i)) & 0xFF;
    for (int n = 0; n < 2; n++) {
      uint32_t word = t->phy_tx_data[2 * i + n];
      uint8_t k = (kbits >> (4 * n)) & 0xF;
      uint32_t line_word = word;
      uint8_t line_k = k;
      bool corrupted = false;
      uint8_t tamper_err = 0;
      if (w.tamper && !in_reset && w.tamper(line_word, line_k)) {
        corrupted = true;
        w.tampered_words++;
        w.last_tamper = now;
        tamper_err = w.tamper_err;
        w.tamper_err = 0;
        if (tamper_err) w.flagged_words++;
      }
      uint8_t bytes[4], kf[4], ef[4];
      for (int b = 0; b < 4; b++) {
        bytes[b] = (line_word >> (8 * b)) & 0xFF;
        kf[b] = (line_k >> b) & 1;
        ef[b] = (tamper_err >> b) & 1;
      }
      w.words_sent++;
      if (w.words_sent >= w.next_corrupt) {
        corrupted = true;
        w.corrupted_words++;
        w.next_corrupt = w.words_sent + 1 + w.rng() % (2ull * cfg.corrupt_every - 1);
        int b = w.rng() % 4;
        if (w.rng() & 1) {
          ef[b] = 1;
          bytes[b] = (uint8_t)w.rng();
          w.flagged_words++;
        } else if (w.rng() % 4 == 0) {
          // K flag flips, and the byte stays a legal code
          if (kf[b]) {
            kf[b] = 0;
            bytes[b] = (uint8_t)w.rng();
          } else {
            kf[b] = 1;
            bytes[b] = K_CODES[w.rng() % sizeof K_CODES];
          }
        } else if (kf[b]) {
          uint8_t other;
          do other = K_CODES[w.rng() % sizeof K_CODES];
          while (other == bytes[b]);
          bytes[b] = other;
        } else {
          bytes[b] ^= (uint8_t)(1 + w.rng() % 255);
        }
      }
      if (far) {
        uint32_t sent = 0;
        uint8_t sent_k = 0, sent_err = 0;
        for (int b = 0; b < 4; b++) {
          sent |= (uint32_t)bytes[b] << (8 * b);
          sent_k |= kf[b] << b;
          sent_err |= ef[b] << b;
        }
        if (i == 0) far->rx_lane_word(sent, sent_k, sent_err, arrival);
      } else {
        for (int b = 0; b < 4; b++) w.symbols.push_back({arrival, bytes[b], kf[b] != 0, ef[b] != 0});
      }
      LineWord lw{word, k, corrupted, now};
      for (int b = 0; b < 4; b++) {
        lw.received |= (uint32_t)bytes[b] << (8 * b);
        lw.received_k |= kf[b] << b;
        lw.received_err |= ef[b] << b;
      }
      if (in_reset) line[d].lane_silent(i);
      else line[d].lane_word(i, lw);
      if (trace)
        fprintf(trace, "%.4f %c lane%d %08x k%x%s\n", now / 1e6, d ? 'B' : 'A', i, word, k, corrupted ? " corrupted" : "");
    }
  }
}

// FAR END TRANSMIT
void Harness::far_tx() {
  LaneWire& w = wire[1][0];
  bool on = now >= (ps_t)(cfg.ready_ns * 1000.0);
  ps_t arrival = now + (ps_t)(cfg.delay_ns * 1000.0);
  if (on != w.signal_at_source) {
    w.signal_changes.push_back({arrival, on});
    w.signal_at_source = on;
  }
  if (!on) return;
  FarWord out[2];
  far->tx_tick(out);
  for (int n = 0; n < 2; n++) {
    // ACK and NACK feed the window bound of the line checker on A's items.
    uint32_t v = out[n].word;
    uint8_t b[2] = {(uint8_t)(v >> 8), (uint8_t)(v >> 16)};
    int type = b[0] >> 4;
    if (out[n].k == 1 && !out[n].err && (v & 0xFF) == code::KS_SCW && crc8_07(b, 2) == (uint8_t)(v >> 24) &&
        (type == code::SCW_ACK || type == code::SCW_NACK))
      line[0].feedback(b[1] >> 7, b[1] & 0x7F, arrival);
  }
  for (int n = 0; n < 2; n++)
    for (int b = 0; b < 4; b++)
      w.symbols.push_back({arrival, (uint8_t)(out[n].word >> (8 * b)), ((out[n].k >> b) & 1) != 0,
                           ((out[n].err >> b) & 1) != 0});
}

// PHY RECEIVE
// Arrivals are judged at the nominal falling edge, so the late evaluation adds no jitter.
void Harness::phy_drive_rx(int d, int lane, ps_t at) {
  Vysl_top* t = dut[d].top;
  LaneWire& w = wire[1 - d][lane];
  bool sigdet = (t->phy_sigdet >> lane) & 1;
  bool usable = phy[d].ready[lane] && !phy[d].powerdown[lane] && sigdet;
  uint8_t bytes[8], kf[8], ef[8];
  bool present = false;

  auto drop_arrived = [&](size_t keep) {
    size_t arrived = 0;
    for (auto& s : w.symbols) {
      if (s.arrival > at) break;
      arrived++;
    }
    while (arrived > keep) {
      w.symbols.pop_front();
      arrived--;
    }
  };

  if (!usable) {
    w.locked = false;
    w.lock_start = -1;
    drop_arrived(0);
  } else if (!w.locked) {
    if (w.lock_start < 0) w.lock_start = now;
    if (now - w.lock_start >= (ps_t)(cfg.lock_ns * 1000.0)) {
      // Lock on a byte boundary, at an offset the lane must find itself.
      w.locked = true;
      w.offset = (int)(w.rng() % 8);
      drop_arrived(8);
      for (int n = 0; n < w.offset && !w.symbols.empty() && w.symbols.front().arrival <= at; n++)
        w.symbols.pop_front();
    } else {
      drop_arrived(0);
    }
  } else {
    size_t arrived = 0;
    for (auto& s : w.symbols) {
      if (s.arrival > at || arrived >= 8) break;
      arrived++;
    }
    if (arrived >= 8) {
      for (int b = 0; b < 8; b++) {
        Symbol s = w.symbols.front();
        w.symbols.pop_front();
        bytes[b] = s.byte;
        kf[b] = s.k;
        ef[b] = s.err;
      }
      present = true;
      if (w.error_burst > 0) {
        ef[w.rng() % 8] = 1;
        w.error_burst--;
        w.burst_cycles++;
      }
    } else {
      w.underruns++;
    }
  }

  if (!present)
    for (int b = 0; b < 8; b++) {
      bytes[b] = (uint8_t)rng();
      kf[b] = rng() & 1;
      ef[b] = 1;
    }

  uint32_t lo = 0, hi = 0, k = 0, e = 0;
  for (int b = 0; b < 4; b++) {
    lo |= (uint32_t)bytes[b] << (8 * b);
    hi |= (uint32_t)bytes[b + 4] << (8 * b);
  }
  for (int b = 0; b < 8; b++) {
    k |= (uint32_t)kf[b] << b;
    e |= (uint32_t)ef[b] << b;
  }
  t->phy_rx_data[2 * lane] = lo;
  t->phy_rx_data[2 * lane + 1] = hi;
  t->phy_rx_k = (t->phy_rx_k & ~(0xFFu << (8 * lane))) | (k << (8 * lane));
  t->phy_rx_err = (t->phy_rx_err & ~(0xFFu << (8 * lane))) | (e << (8 * lane));
}

// SUMMARY
void Harness::print_summary(FILE* out) {
  for (int d = 0; d < NUM_DUTS; d++) {
    const LineChecker& l = line[d];
    fprintf(out,
            "  line %c->%c: words %" PRIu64 " fill %" PRIu64 " data frames %" PRIu64 " bc %" PRIu64 " idle %" PRIu64
            " fct %" PRIu64 " ack %" PRIu64 " nack %" PRIu64 " full %" PRIu64 " retry %" PRIu64 " replayed %" PRIu64
            "\n",
            d ? 'B' : 'A', d ? 'A' : 'B', l.words_total, l.fill_words, l.data_frames, l.bc_frames, l.idle_frames,
            l.fcts, l.acks, l.nacks, l.fulls, l.retries, l.replayed_items);
    uint64_t packets = 0, bytes = 0;
    for (int c = 0; c <= NUM_CH; c++) {
      packets += tlm.delivered[d][c].packets;
      bytes += tlm.delivered[d][c].bytes;
    }
    uint64_t corrupted = 0, underruns = 0;
    for (int i = 0; i < NUM_LANES; i++) {
      corrupted += wire[d][i].corrupted_words;
      underruns += wire[d][i].underruns;
    }
    fprintf(out, "  delivered %c->%c: %" PRIu64 " packets, %" PRIu64 " bytes; corrupted words %" PRIu64
                 "; PHY underruns %" PRIu64 "\n",
            d ? 'B' : 'A', d ? 'A' : 'B', packets, bytes, corrupted, underruns);
  }
  for (int d = 0; d < NUM_DUTS; d++)
    fprintf(out, "  line %c->%c: link resets seen %" PRIu64 ", words dropped after lane losses %" PRIu64 ", markers %" PRIu64 "\n",
            d ? 'B' : 'A', d ? 'A' : 'B', line[d].fresh_starts, line[d].resync_dropped, line[d].markers);
  for (int d = 0; d < NUM_DUTS; d++) {
    uint64_t total = 0;
    for (int n = 0; n <= NUM_LANES; n++) total += dut[d].lanes_awake_cycles[n];
    fprintf(out, "  %c lanes out of power-down, share of core cycles: none %.1f%%, one %.1f%%, two %.1f%%, three %.1f%%, four %.1f%%\n",
            d ? 'B' : 'A', 100.0 * dut[d].lanes_awake_cycles[0] / (total ? total : 1),
            100.0 * dut[d].lanes_awake_cycles[1] / (total ? total : 1),
            100.0 * dut[d].lanes_awake_cycles[2] / (total ? total : 1),
            100.0 * dut[d].lanes_awake_cycles[3] / (total ? total : 1),
            100.0 * dut[d].lanes_awake_cycles[4] / (total ? total : 1));
  }
  fprintf(out, "  credit checks %" PRIu64 ", suspended A->B %d B->A %d\n", tlm.credit_checks, tlm.credit_suspended[0],
          tlm.credit_suspended[1]);
  fprintf(out, "  A core cycles %" PRIu64 ", simulated %.2f us, evals %" PRIu64 "\n", dut[0].cycles, now / 1e6, evals);
  if (power_up_asserts)
    fprintf(out, "  %" PRIu64 " assertion messages on the first %d edges of a clock after power-up, not counted\n",
            power_up_asserts, RESET_LAG);
}

// REGISTER ACCESS
const char* end_name(int d) { return d ? "B" : "A"; }

uint32_t read_reg(Harness& h, int d, uint16_t addr) {
  auto op = h.dut[d].apb.submit(addr, false);
  h.run_until([&] { return op->done; }, 200, "APB read");
  if (!op->done) h.error("%s APB read of %03x never completed, its value is not known", end_name(d), addr);
  else if (op->slverr) h.error("%s APB read of %03x: PSLVERR", end_name(d), addr);
  return op->rdata;
}

void write_reg(Harness& h, int d, uint16_t addr, uint32_t value) {
  auto op = h.dut[d].apb.submit(addr, true, value);
  h.run_until([&] { return op->done; }, 200, "APB write");
  if (!op->done) h.error("%s APB write of %03x never completed", end_name(d), addr);
  else if (op->slverr) h.error("%s APB write of %03x: PSLVERR", end_name(d), addr);
}

void endless_traffic(Harness& h, const PacketShape& shape) {
  for (int d = 0; d < NUM_DUTS; d++)
    for (int c = 0; c < NUM_CH; c++) {
      h.dut[d].masters[c].shape = shape;
      h.dut[d].masters[c].infinite = true;
    }
}
