// AXI4-Stream, broadcast and APB4 bus models, driven on the falling core clock edge.
#include "tb.h"

// CHANNEL MASTER
void AxisMaster::next_beat() {
  if (!have_packet) {
    if (!infinite && packets_started >= packets_to_send) return;
    std::uniform_int_distribution<int> length(shape.min_bytes, shape.max_bytes);
    std::uniform_real_distribution<double> chance(0.0, 1.0);
    if (shape.start_prob < 1.0 && chance(rng) >= shape.start_prob) return;
    current = Packet();
    current.bytes.resize(length(rng));
    for (auto& b : current.bytes) b = (uint8_t)rng();
    current.user = chance(rng) < shape.user_prob;
    current.bad_keep = chance(rng) < shape.bad_keep_prob;
    offset = 0;
    have_packet = true;
    packets_started++;
  }
  size_t remaining = current.bytes.size() - offset;
  size_t count = remaining < 8 ? remaining : 8;
  data = rng();  // bytes past TKEEP are junk on purpose
  for (size_t b = 0; b < count; b++) {
    data &= ~(0xFFull << (8 * b));
    data |= (uint64_t)current.bytes[offset + b] << (8 * b);
  }
  last = remaining <= 8;
  keep = last ? (uint8_t)((1u << count) - 1) : 0xFF;
  user = last && current.user;
  if (last && current.bad_keep) {
    // a hole, a start past byte 0 or nothing at all
    int kind = rng() % 3;
    keep = kind == 0 && count >= 3 ? (uint8_t)(keep & ~0x2) : kind == 1 ? (uint8_t)(keep << 1) : 0;
    if (keep == 0 && kind != 2) keep = 0x80;
    bad_keep_packets++;
  }
  if (!last && shape.noise) {
    keep = (uint8_t)rng();
    user = rng() & 1;
  }
  offset += count;
  if (last) have_packet = false;
  valid = true;
}

void AxisMaster::drive(Harness& h) {
  Vysl_top* t = h.dut[dut].top;
  if (!valid) {
    std::uniform_real_distribution<double> chance(0.0, 1.0);
    if (chance(rng) >= shape.gap_prob) next_beat();
  }
  if (valid) t->s_axis_tvalid |= (1u << channel);
  else t->s_axis_tvalid &= ~(1u << channel);
  set_wide64(t->s_axis_tdata, channel, data);
  t->s_axis_tkeep = (t->s_axis_tkeep & ~(0xFFull << (8 * channel))) | ((uint64_t)keep << (8 * channel));
  if (last) t->s_axis_tlast |= (1u << channel);
  else t->s_axis_tlast &= ~(1u << channel);
  if (user) t->s_axis_tuser |= (1u << channel);
  else t->s_axis_tuser &= ~(1u << channel);
}

// BROADCAST MASTER
void BcMaster::drive(Harness& h) {
  Vysl_top* t = h.dut[dut].top;
  if (!valid && (infinite || messages_started < messages_to_send)) {
    std::uniform_real_distribution<double> chance(0.0, 1.0);
    if (chance(rng) >= gap_prob) {
      data = rng();
      valid = true;
      messages_started++;
    }
  }
  t->s_bc_tvalid = valid;
  t->s_bc_tdata = data;
}

// SINK
void AxisSink::drive(Harness& h) {
  Vysl_top* t = h.dut[dut].top;
  std::uniform_real_distribution<double> chance(0.0, 1.0);
  ready = ready_prob >= 1.0 || chance(rng) < ready_prob;
  if (channel == BC_INDEX) {
    t->m_bc_tready = ready;
  } else if (ready) {
    t->m_axis_tready |= (1u << channel);
  } else {
    t->m_axis_tready &= ~(1u << channel);
  }
}

// APB4 MASTER
std::shared_ptr<ApbOp> ApbMaster::submit(uint16_t addr, bool write, uint32_t wdata, uint8_t strb, uint8_t prot) {
  auto op = std::make_shared<ApbOp>();
  op->addr = addr;
  op->write = write;
  op->wdata = wdata;
  op->strb = write ? strb : 0;
  op->prot = prot;
  queue.push_back(op);
  return op;
}

void ApbMaster::drive(Harness& h) {
  Vysl_top* t = h.dut[dut].top;
  if (state == ACCESS && active && active->done) {
    active.reset();
    state = IDLE;
  }
  if (state == SETUP) {
    state = ACCESS;
  } else if (state == IDLE && !queue.empty()) {
    active = queue.front();
    queue.pop_front();
    active->start_cycle = h.dut[dut].cycles;
    state = SETUP;
  }
  t->s_apb_psel = state != IDLE;
  t->s_apb_penable = state == ACCESS;
  if (active) {
    t->s_apb_paddr = active->addr;
    t->s_apb_pwrite = active->write;
    t->s_apb_pwdata = active->wdata;
    t->s_apb_pstrb = active->strb;
    t->s_apb_pprot = active->prot;
  }
}

void ApbMaster::sample(Harness& h) {
  Vysl_top* t = h.dut[dut].top;
  if (state != ACCESS || !active || active->done) return;
  if (t->s_apb_pready) {
    active->done = true;
    active->done_cycle = h.dut[dut].cycles;
    active->rdata = t->s_apb_prdata;
    active->slverr = t->s_apb_pslverr;
  } else {
    active->wait_states++;
  }
}
