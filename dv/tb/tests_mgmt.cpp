// Link tests of the registers, escalation to link reset and QoS arbitration.
#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <string>

#include "../../include/ysl_regs.h"
#include "farend.h"

namespace {

const char* dir_name(int d) { return d ? "B->A" : "A->B"; }

// APB ACCESS
// Every access takes exactly one wait state, so a different count is an error wherever it shows.
void judge(Harness& h, int d, const ApbOp& op, bool error_expected) {
  const char* kind = op.write ? "write" : "read";
  if (!op.done) {
    h.error("%s APB %s of %03x never completed", end_name(d), kind, op.addr);
    return;
  }
  if (op.wait_states != 1)
    h.error("%s APB %s of %03x took %d wait states, expected 1", end_name(d), kind, op.addr, op.wait_states);
  if (op.slverr != error_expected)
    h.error("%s APB %s of %03x: PSLVERR %d, expected %d", end_name(d), kind, op.addr, op.slverr, error_expected);
}

// An access set up while the logic is still in reset waits until it is out, which may add up to
// RESET_LAG wait states.
void judge_after_reset(Harness& h, int d, const ApbOp& op) {
  if (!op.done) {
    h.error("%s APB access of %03x right after reset never completed", end_name(d), op.addr);
    return;
  }
  if (op.wait_states < 1 || op.wait_states > 1 + RESET_LAG)
    h.error("%s APB access of %03x right after reset took %d wait states, expected 1 to %d", end_name(d), op.addr,
            op.wait_states, 1 + RESET_LAG);
  if (op.slverr) h.error("%s APB access of %03x right after reset: PSLVERR", end_name(d), op.addr);
}

typedef std::shared_ptr<ApbOp> Op;

bool finish(Harness& h, const std::vector<Op>& ops, uint64_t limit = 20000) {
  return h.run_until([&] {
    for (auto& op : ops)
      if (!op->done) return false;
    return true;
  }, limit, "queued APB accesses");
}

uint32_t rd(Harness& h, int d, uint16_t addr, bool error_expected = false) {
  Op op = h.dut[d].apb.submit(addr, false);
  h.run_until([&] { return op->done; }, 200, "APB read");
  judge(h, d, *op, error_expected);
  return op->rdata;
}

void wr(Harness& h, int d, uint16_t addr, uint32_t data, uint8_t strb = 0xF, bool error_expected = false) {
  Op op = h.dut[d].apb.submit(addr, true, data, strb);
  h.run_until([&] { return op->done; }, 200, "APB write");
  judge(h, d, *op, error_expected);
}

uint32_t counter(Harness& h, int d, int n) { return rd(h, d, YSL_REG_COUNTER(n)); }

void expect(Harness& h, int d, const char* what, uint64_t got, uint64_t want) {
  if (got != want)
    h.error("%s %s is 0x%" PRIx64 ", expected 0x%" PRIx64, end_name(d), what, got, want);
}

// REGISTER MAP
// Addresses and fields come from the C header. Reset values are the specification's, written
// with the header's field macros where it has them.
enum Kind { RO, RW, W1C, COUNT };

struct Register {
  uint16_t addr;
  std::string name;
  Kind kind;
  uint32_t reset;
  uint32_t fields;  // writable bits of RW and W1C registers
};

const uint32_t IRQ_BITS = YSL_IRQ_LINK_UP | YSL_IRQ_LINK_DOWN | YSL_IRQ_LINK_RESET | YSL_IRQ_BAD_TKEEP |
                          YSL_IRQ_FLOW_ERR | YSL_IRQ_LANE_DOWN | YSL_IRQ_NACK_RX | YSL_IRQ_ACK_TIMEOUT;

std::vector<Register> register_map() {
  std::vector<Register> map;
  auto add = [&](uint16_t addr, std::string name, Kind kind, uint32_t reset, uint32_t fields) {
    map.push_back({addr, name, kind, reset, fields});
  };
  add(YSL_REG_ID, "ID", RO, YSL_ID_VALUE, 0);
  add(YSL_REG_CTRL, "CTRL", RW, YSL_CTRL_ESC_EN, YSL_CTRL_ESC_EN);
  add(YSL_REG_STATUS, "STATUS", RO, 0, 0);
  add(YSL_REG_LANE_STATE, "LANE_STATE", RO, 0, 0);
  add(YSL_REG_IRQ_STATUS, "IRQ_STATUS", W1C, 0, IRQ_BITS);
  add(YSL_REG_IRQ_ENABLE, "IRQ_ENABLE", RW, 0, IRQ_BITS);
  add(YSL_REG_LANE_CFG, "LANE_CFG", RW, YSL_LANE_CFG_EN(1) | YSL_LANE_CFG_MIN(1) | YSL_LANE_CFG_MAX(4),
      YSL_LANE_CFG_EN(~0u) | YSL_LANE_CFG_MIN(~0u) | YSL_LANE_CFG_MAX(~0u));
  // The header has no field macros for these, so the widths are the specification's.
  add(YSL_REG_ERR_THRESHOLD, "ERR_THRESHOLD", RW, 16, 0xFF);
  add(YSL_REG_ACK_TIMEOUT, "ACK_TIMEOUT", RW, 2048, 0xFFFF);
  add(YSL_REG_NACK_TIMEOUT, "NACK_TIMEOUT", RW, 2048, 0xFFFF);
  add(YSL_REG_FULL_TIMEOUT, "FULL_TIMEOUT", RW, 1024, 0xFFFF);
  add(YSL_REG_IDLE_INTERVAL, "IDLE_INTERVAL", RW, 1024, 0xFFFF);
  add(YSL_REG_ACK_DELAY, "ACK_DELAY", RW, 32, 0xFF);
  add(YSL_REG_TX_WAIT, "TX_WAIT", RW, 64, 0xFFFF);
  add(YSL_REG_CREDIT_LIMIT, "CREDIT_LIMIT", RW, 4096, 0xFFFF);
  add(YSL_REG_SLOT_LEN, "SLOT_LEN", RW, 96, 0xFFFF);
  add(YSL_REG_WAKE_TIMEOUT, "WAKE_TIMEOUT", RW, 8192, 0xFFFF);
  add(YSL_REG_WATERMARK, "WATERMARK", RW, YSL_WATERMARK(0x300, 0x40), YSL_WATERMARK(~0u, ~0u));
  add(YSL_REG_HOLD, "HOLD", RW, YSL_HOLD(0x400, 0x1000), YSL_HOLD(~0u, ~0u));
  add(YSL_REG_ESC_CFG, "ESC_CFG", RW, YSL_ESC_CFG(0x20, 0x10, 0x400), YSL_ESC_CFG(~0u, ~0u, ~0u));
  for (int c = 0; c < NUM_CH; c++) {
    add(YSL_REG_CH_CFG(c), "CH_CFG[" + std::to_string(c) + "]", RW, YSL_CH_CFG(0, 8), YSL_CH_CFG(~0u, ~0u));
    add(YSL_REG_SCHED_LO(c), "SCHED_LO[" + std::to_string(c) + "]", RW, ~0u, ~0u);
    add(YSL_REG_SCHED_HI(c), "SCHED_HI[" + std::to_string(c) + "]", RW, ~0u, ~0u);
  }
  for (int n = 0; n < YSL_NUM_COUNTERS; n++) add(YSL_REG_COUNTER(n), "COUNTER " + std::to_string(n), COUNT, 0, 0);
  for (int i = 0; i < NUM_LANES; i++) {
    add(YSL_REG_LANE_CODE_ERR(i), "LANE_CODE_ERR[" + std::to_string(i) + "]", COUNT, 0, 0);
    add(YSL_REG_LANE_DOWN(i), "LANE_DOWN[" + std::to_string(i) + "]", COUNT, 0, 0);
  }
  return map;
}

// Values that differ between registers, so a write that lands on another register shows.
uint32_t pattern(const Register& r, int pass) {
  uint32_t mixed = 0x9E3779B9u * (r.addr + 1u);
  switch (pass) {
    case 0: return r.fields;
    case 1: return 0;
    case 2: return mixed & r.fields;
    default: return ~mixed & r.fields;
  }
}

// Every RW register of both ends written with one pass of patterns and read back.
void write_read_pass(Harness& h, const std::vector<Register>& map, int pass) {
  std::vector<Op> reads[NUM_DUTS];
  std::vector<Op> all;
  for (int d = 0; d < NUM_DUTS; d++) {
    for (auto& r : map)
      if (r.kind == RW) all.push_back(h.dut[d].apb.submit(r.addr, true, pattern(r, pass)));
    for (auto& r : map)
      if (r.kind == RW) {
        reads[d].push_back(h.dut[d].apb.submit(r.addr, false));
        all.push_back(reads[d].back());
      }
  }
  if (!finish(h, all)) return;
  for (int d = 0; d < NUM_DUTS; d++) {
    size_t n = 0;
    for (auto& r : map) {
      if (r.kind != RW) continue;
      const ApbOp& op = *reads[d][n++];
      judge(h, d, op, false);
      if ((op.rdata & r.fields) != pattern(r, pass))
        h.error("%s %s reads 0x%08x after writing 0x%08x (fields 0x%08x, pass %d)", end_name(d), r.name.c_str(),
                op.rdata, pattern(r, pass), r.fields, pass);
    }
  }
}

// One packet on A ch 0 whose TLAST beat has a TKEEP that is not contiguous.
bool bad_tkeep_packet(Harness& h) {
  PacketShape shape;
  shape.min_bytes = 40;
  shape.max_bytes = 200;
  shape.bad_keep_prob = 1.0;
  h.start_traffic(0, shape, 1, 0, 0x01);
  return h.run_until([&] { return h.traffic_done() && h.tlm.all_delivered(); }, 20000, "the bad TKEEP packet");
}

bool link_up(Harness& h, uint64_t limit, const char* what) {
  return h.run_until([&] {
    for (int d = 0; d < NUM_DUTS; d++)
      if (!(rd(h, d, YSL_REG_STATUS) & YSL_STATUS_LINK_UP)) return false;
    return true;
  }, limit, what);
}

uint32_t irq_status(Harness& h, int d) { return rd(h, d, YSL_REG_IRQ_STATUS); }

bool irq_pin(Harness& h, int d) {
  h.run_cycles(3);
  return h.dut[d].top->irq;
}

// Every counter of the map, read right after reset
void expect_counters_zero(Harness& h, int d, const std::vector<Register>& map, const std::vector<Op>& ops,
                          size_t first) {
  size_t n = first;
  for (auto& r : map) {
    if (r.kind != COUNT) continue;
    const ApbOp& op = *ops[n++];
    judge(h, d, op, false);
    if (op.rdata) h.error("%s %s reads %u right after reset", end_name(d), r.name.c_str(), op.rdata);
  }
}

// Offsets outside the map read zero with PSLVERR and write nothing, so every RW register still
// holds its last pattern afterwards and no link reset was requested.
bool unmapped_accesses(Harness& h, const std::vector<Register>& map, const std::vector<uint16_t>& offsets) {
  write_read_pass(h, map, 3);
  for (int d = 0; d < NUM_DUTS; d++) {
    uint32_t resets = counter(h, d, YSL_CNT_LINK_RESETS);
    std::vector<Op> ops;
    for (uint16_t addr : offsets) {
      ops.push_back(h.dut[d].apb.submit(addr, false));
      ops.push_back(h.dut[d].apb.submit(addr, true, 0xFFFFFFFF));
    }
    if (!finish(h, ops, 40000)) return false;
    int wrong = 0;
    for (auto& op : ops) {
      bool bad = !op->slverr || op->wait_states != 1 || (!op->write && op->rdata);
      if (bad && wrong++ < 6)
        h.error("%s unmapped %03x: %s gave PSLVERR %d, %d wait states, data %08x", end_name(d), op->addr,
                op->write ? "write" : "read", op->slverr, op->wait_states, op->rdata);
    }
    printf("UNMAPPED %s: %zu offsets read and written, %d accesses wrong\n", end_name(d), offsets.size(), wrong);
    for (auto& r : map)
      if (r.kind == RW) {
        uint32_t v = rd(h, d, r.addr) & r.fields;
        if (v != pattern(r, 3))
          h.error("%s %s reads 0x%08x after the unmapped writes, expected 0x%08x", end_name(d), r.name.c_str(), v,
                  pattern(r, 3));
      }
    expect(h, d, "LINK_RESETS after the unmapped writes", counter(h, d, YSL_CNT_LINK_RESETS), resets);
  }
  return true;
}

void run_registers(Harness& h) {
  const std::vector<Register> map = register_map();

  // READ-WRITE FIELDS
  for (int pass = 0; pass < 4; pass++) write_read_pass(h, map, pass);

  // BYTE STROBES
  for (int d = 0; d < NUM_DUTS; d++) {
    for (int strb = 0; strb < 16; strb++) {
      wr(h, d, YSL_REG_SCHED_LO(5), 0);
      wr(h, d, YSL_REG_SCHED_LO(5), 0xFFFFFFFF, (uint8_t)strb);
      uint32_t want = 0;
      for (int b = 0; b < 4; b++)
        if ((strb >> b) & 1) want |= 0xFFu << (8 * b);
      char what[48];
      snprintf(what, sizeof what, "SCHED_LO[5] after a write with PSTRB %x", strb);
      expect(h, d, what, rd(h, d, YSL_REG_SCHED_LO(5)), want);
    }
    wr(h, d, YSL_REG_HOLD, YSL_HOLD(0x1234, 0x5678));
    wr(h, d, YSL_REG_HOLD, 0xFFFFFFFF, 0x6);
    expect(h, d, "HOLD after a write of bytes 1 and 2", rd(h, d, YSL_REG_HOLD) & YSL_HOLD(~0u, ~0u),
           YSL_HOLD(0xFF34, 0x56FF));
  }

  // PPROT is ignored
  for (int d = 0; d < NUM_DUTS; d++) {
    Op write = h.dut[d].apb.submit(YSL_REG_SCHED_HI(2), true, 0x12345678, 0xF, 0x7);
    Op read = h.dut[d].apb.submit(YSL_REG_SCHED_HI(2), false, 0, 0, 0x5);
    if (!finish(h, {write, read})) return;
    judge(h, d, *write, false);
    judge(h, d, *read, false);
    expect(h, d, "SCHED_HI[2] written and read with PPROT set", read->rdata, 0x12345678);
  }

  // READ-ONLY REGISTERS
  for (int d = 0; d < NUM_DUTS; d++) {
    for (uint16_t addr : {YSL_REG_ID, YSL_REG_STATUS, YSL_REG_LANE_STATE}) wr(h, d, addr, 0xFFFFFFFF);
    wr(h, d, YSL_REG_ID, 0);
    expect(h, d, "ID after writes", rd(h, d, YSL_REG_ID), YSL_ID_VALUE);
  }

  // UNMAPPED OFFSETS
  std::vector<bool> mapped(4096, false);
  for (auto& r : map) mapped[r.addr] = true;
  std::vector<uint16_t> unmapped;
  for (uint16_t addr = 0; addr < 4096; addr += 4)
    if (!mapped[addr]) unmapped.push_back(addr);
  if (!unmapped_accesses(h, map, unmapped)) return;

  // CORE RESET
  // Both ends are reset with every RW register away from its reset value. A read waits through
  // the reset and is taken once the logic is out of it, then a write and a read of TX_WAIT, the
  // volatile registers while the link is still down, and every register of the map.
  uint64_t released[NUM_DUTS] = {};
  Op held[NUM_DUTS], write_after[NUM_DUTS], read_after[NUM_DUTS];
  std::vector<Op> volatile_reads[NUM_DUTS], map_reads[NUM_DUTS];
  for (int d = 0; d < NUM_DUTS; d++) {
    h.dut[d].on_core_reset_end = [&](int e) {
      released[e] = h.dut[e].cycles;
      write_after[e] = h.dut[e].apb.submit(YSL_REG_TX_WAIT, true, 0x77);
      read_after[e] = h.dut[e].apb.submit(YSL_REG_TX_WAIT, false);
      volatile_reads[e].push_back(h.dut[e].apb.submit(YSL_REG_STATUS, false));
      volatile_reads[e].push_back(h.dut[e].apb.submit(YSL_REG_IRQ_STATUS, false));
      for (auto& r : map)
        if (r.kind == COUNT) volatile_reads[e].push_back(h.dut[e].apb.submit(r.addr, false));
      volatile_reads[e].push_back(h.dut[e].apb.submit(YSL_REG_LANE_STATE, false));
      for (auto& r : map) map_reads[e].push_back(h.dut[e].apb.submit(r.addr, false));
    };
    h.reset_core(d, 24);
  }
  h.run_cycles(3);
  for (int d = 0; d < NUM_DUTS; d++) held[d] = h.dut[d].apb.submit(YSL_REG_ACK_TIMEOUT, false);
  if (!h.run_until([&] { return released[0] && released[1]; }, 200, "end of the core resets")) return;
  std::vector<Op> all;
  for (int d = 0; d < NUM_DUTS; d++) {
    all.push_back(held[d]);
    all.push_back(read_after[d]);
    all.insert(all.end(), volatile_reads[d].begin(), volatile_reads[d].end());
    all.insert(all.end(), map_reads[d].begin(), map_reads[d].end());
  }
  if (!finish(h, all)) return;
  for (int d = 0; d < NUM_DUTS; d++) {
    h.dut[d].on_core_reset_end = nullptr;
    if (held[d]->slverr) h.error("%s PSLVERR on the read held through the reset", end_name(d));
    if (held[d]->done_cycle > released[d] + 2 + RESET_LAG)
      h.error("%s read held through the reset completed in cycle %" PRIu64 ", reset ended in cycle %" PRIu64,
              end_name(d), held[d]->done_cycle, released[d]);
    expect(h, d, "ACK_TIMEOUT in the first access after reset", held[d]->rdata, 2048);
    judge_after_reset(h, d, *write_after[d]);
    judge(h, d, *read_after[d], false);
    expect(h, d, "TX_WAIT written right after reset", read_after[d]->rdata, 0x77);
    // The lane masks of STATUS right after reset are judged in registers_status_reset.
    uint32_t status = volatile_reads[d][0]->rdata;
    expect(h, d, "STATUS.LINK_UP right after reset", status & YSL_STATUS_LINK_UP, 0);
    expect(h, d, "STATUS.RETRY_HOLD right after reset", status & YSL_STATUS_RETRY_HOLD, 0);
    expect(h, d, "STATUS.OUTSTANDING right after reset", YSL_STATUS_OUTSTANDING(status), 0);
    expect(h, d, "STATUS.SLOT right after reset", YSL_STATUS_SLOT(status), 0);
    expect(h, d, "IRQ_STATUS right after reset", volatile_reads[d][1]->rdata, 0);
    expect_counters_zero(h, d, map, volatile_reads[d], 2);
    // A lane may leave OFF as soon as its PHY is ready, so ALIGN is allowed here.
    uint32_t lanes = volatile_reads[d].back()->rdata;
    for (int i = 0; i < NUM_LANES; i++) {
      uint32_t s = YSL_LANE_STATE(lanes, i);
      if (s != YSL_LS_OFF && s != YSL_LS_ALIGN)
        h.error("%s lane %d is in state %u right after reset", end_name(d), i, s);
    }
    size_t n = 0;
    for (auto& r : map) {
      const ApbOp& op = *map_reads[d][n++];
      judge(h, d, op, false);
      if (r.kind == RO && r.addr != YSL_REG_ID) continue;  // live state, checked above
      if (r.kind == COUNT || r.kind == W1C) continue;
      uint32_t want = r.addr == YSL_REG_TX_WAIT ? 0x77 : r.reset;
      if (op.rdata != want)
        h.error("%s %s reads 0x%08x after reset, expected 0x%08x", end_name(d), r.name.c_str(), op.rdata, want);
    }
    wr(h, d, YSL_REG_TX_WAIT, 64);
  }

  // INTERRUPT STATUS
  if (!link_up(h, 100000, "STATUS.LINK_UP at both ends after the reset")) return;
  for (int d = 0; d < NUM_DUTS; d++) {
    uint32_t status = rd(h, d, YSL_REG_STATUS);
    expect(h, d, "STATUS.TX_MASK", YSL_STATUS_TX_MASK(status), 1);
    expect(h, d, "STATUS.RX_MASK", YSL_STATUS_RX_MASK(status), 1);
    uint32_t lanes = rd(h, d, YSL_REG_LANE_STATE);
    expect(h, d, "lane 0 state", YSL_LANE_STATE(lanes, 0), YSL_LS_ACTIVE);
    for (int i = 1; i < NUM_LANES; i++) {
      char what[40];
      snprintf(what, sizeof what, "state of disabled lane %d", i);
      expect(h, d, what, YSL_LANE_STATE(lanes, i), YSL_LS_OFF);
    }
    expect(h, d, "IRQ_STATUS after link up", irq_status(h, d), YSL_IRQ_LINK_UP);
    expect(h, d, "irq with nothing enabled", irq_pin(h, d), 0);
    wr(h, d, YSL_REG_IRQ_STATUS, 0);
    wr(h, d, YSL_REG_IRQ_STATUS, IRQ_BITS & ~YSL_IRQ_LINK_UP);
    wr(h, d, YSL_REG_IRQ_STATUS, 0xFFFFFFFF, 0x0);
    wr(h, d, YSL_REG_IRQ_STATUS, YSL_IRQ_LINK_UP, 0xE);
    expect(h, d, "IRQ_STATUS after writes that clear nothing", irq_status(h, d), YSL_IRQ_LINK_UP);
    wr(h, d, YSL_REG_IRQ_ENABLE, YSL_IRQ_LINK_UP);
    expect(h, d, "irq with LINK_UP enabled", irq_pin(h, d), 1);
    wr(h, d, YSL_REG_IRQ_ENABLE, IRQ_BITS & ~YSL_IRQ_LINK_UP);
    expect(h, d, "irq with LINK_UP disabled", irq_pin(h, d), 0);
    wr(h, d, YSL_REG_IRQ_ENABLE, IRQ_BITS);
    expect(h, d, "irq with all enabled", irq_pin(h, d), 1);
    wr(h, d, YSL_REG_IRQ_STATUS, YSL_IRQ_LINK_UP, 0x1);
    expect(h, d, "IRQ_STATUS after clearing LINK_UP", irq_status(h, d), 0);
    expect(h, d, "irq after clearing LINK_UP", irq_pin(h, d), 0);
  }

  // A link reset requested at A, then a bad TKEEP at A, so four status bits are set at once.
  h.tlm.expect_link_reset();
  Op request = h.dut[0].apb.submit(YSL_REG_CTRL, true, YSL_CTRL_LINK_RST | YSL_CTRL_ESC_EN);
  Op during = h.dut[0].apb.submit(YSL_REG_CTRL, false);
  if (!finish(h, {request, during})) return;
  judge(h, 0, *request, false);
  judge(h, 0, *during, false);
  expect(h, 0, "CTRL read right after LINK_RST", during->rdata, YSL_CTRL_ESC_EN);
  h.run_cycles(2000);
  if (!link_up(h, 100000, "STATUS.LINK_UP at both ends after the link reset")) return;
  uint32_t before = irq_status(h, 0);
  if (!bad_tkeep_packet(h)) return;
  expect(h, 0, "IRQ_STATUS after a bad TKEEP", irq_status(h, 0), before | YSL_IRQ_BAD_TKEEP);
  expect(h, 0, "BAD_TKEEP", counter(h, 0, YSL_CNT_BAD_TKEEP), 1);
  expect(h, 0, "irq after a bad TKEEP", irq_pin(h, 0), 1);
  const uint32_t reset_bits = YSL_IRQ_LINK_UP | YSL_IRQ_LINK_DOWN | YSL_IRQ_LINK_RESET;
  for (int d = 0; d < NUM_DUTS; d++) {
    uint32_t want = reset_bits | (d == 0 ? YSL_IRQ_BAD_TKEEP : 0);
    uint32_t got = irq_status(h, d);
    if ((got & want) != want)
      h.error("%s IRQ_STATUS is 0x%02x after a link reset, expected at least 0x%02x", end_name(d), got, want);
    expect(h, d, "LINK_RESETS", counter(h, d, YSL_CNT_LINK_RESETS), 1);
    expect(h, d, "CTRL after the link reset", rd(h, d, YSL_REG_CTRL), YSL_CTRL_ESC_EN);
    for (int b = 0; b < 8; b++) {
      uint32_t bitmask = 1u << b, before = irq_status(h, d);
      if (!(before & bitmask)) continue;
      wr(h, d, YSL_REG_IRQ_STATUS, bitmask);
      char what[48];
      snprintf(what, sizeof what, "IRQ_STATUS after clearing bit %d", b);
      expect(h, d, what, irq_status(h, d), before & ~bitmask);
    }
    expect(h, d, "irq with every status bit clear", irq_pin(h, d), 0);
  }

  // COUNTERS
  for (int d = 0; d < NUM_DUTS; d++) {
    if (!counter(h, d, YSL_CNT_FCT_TX)) h.error("%s FCT_TX is zero after link init", end_name(d));
    wr(h, d, YSL_REG_COUNTER(YSL_CNT_FCT_TX), 0x1234, 0x2);
    expect(h, d, "FCT_TX after a write of byte 1", counter(h, d, YSL_CNT_FCT_TX), 0);
    wr(h, d, YSL_REG_COUNTER(YSL_CNT_LINK_RESETS), 0xFFFFFFFF);
    expect(h, d, "LINK_RESETS after a write", counter(h, d, YSL_CNT_LINK_RESETS), 0);
  }

  // LANE RESETS
  // Registers keep their values through a lane reset, and APB answers in the first core cycle
  // after the reset ends. The link survives without a link reset.
  for (int d = 0; d < NUM_DUTS; d++) wr(h, d, YSL_REG_ACK_TIMEOUT, 0x1357);
  for (int step = 0; step < 2; step++) {
    int d = step;  // lane TX reset at A, lane RX reset of lane 0 at B
    uint32_t resets = counter(h, d, YSL_CNT_LINK_RESETS);
    auto in_reset = [&] { return step == 0 ? !h.dut[d].tx_rst_n : !h.dut[d].rx_rst_n[0]; };
    if (step == 0) h.reset_lane_tx(d, 20);
    else h.reset_lane_rx(d, 0, 20);
    if (!h.run_until(in_reset, 200, "start of the lane reset")) return;
    Op inside = h.dut[d].apb.submit(YSL_REG_ACK_TIMEOUT, false);
    if (!h.run_until([&] { return !in_reset(); }, 400, "end of the lane reset")) return;
    Op first = h.dut[d].apb.submit(YSL_REG_ACK_TIMEOUT, false);
    if (!finish(h, {inside, first})) return;
    judge(h, d, *inside, false);
    judge(h, d, *first, false);
    expect(h, d, "ACK_TIMEOUT read during a lane reset", inside->rdata, 0x1357);
    expect(h, d, "ACK_TIMEOUT read after a lane reset", first->rdata, 0x1357);
    h.run_cycles(500);
    if (!link_up(h, 100000, "STATUS.LINK_UP after the lane reset")) return;
    expect(h, d, "LINK_RESETS after a lane reset", counter(h, d, YSL_CNT_LINK_RESETS), resets);
    if (!rd(h, d, YSL_REG_LANE_DOWN(0))) h.error("%s LANE_DOWN[0] is zero after a lane reset", end_name(d));
  }
  for (int d = 0; d < NUM_DUTS; d++) expect(h, d, "ACK_TIMEOUT after the lane resets", rd(h, d, YSL_REG_ACK_TIMEOUT), 0x1357);

  PacketShape traffic;
  traffic.max_bytes = 600;
  h.start_traffic(0, traffic, 3, 4);
  h.start_traffic(1, traffic, 3, 4);
  if (h.run_until([&] { return h.traffic_done() && h.tlm.all_delivered(); }, 100000, "delivery after the resets"))
    h.run_cycles(2000);
  h.tlm.finish_check();
}

// TRAFFIC
void saturate(Harness& h, int min_bytes, int max_bytes, bool broadcast) {
  PacketShape shape;
  shape.min_bytes = min_bytes;
  shape.max_bytes = max_bytes;
  shape.gap_prob = 0.0;
  for (int d = 0; d < NUM_DUTS; d++) {
    for (int c = 0; c < NUM_CH; c++) {
      h.dut[d].masters[c].shape = shape;
      h.dut[d].masters[c].infinite = true;
    }
    h.dut[d].bc_master.infinite = broadcast;
  }
}

bool every_channel_delivers(Harness& h, uint64_t count, uint64_t limit, const char* what) {
  return h.run_until([&] {
    for (int d = 0; d < NUM_DUTS; d++)
      for (int c = 0; c < NUM_CH; c++)
        if (h.tlm.delivered[d][c].packets < count) return false;
    return true;
  }, limit, what);
}

// Only one direction of one lane is damaged: the other wires stop counting down to a corruption.
void corrupt_only(Harness& h, int from, int lane, uint32_t every) {
  h.set_corruption(every);
  for (int d = 0; d < NUM_DUTS; d++)
    for (int i = 0; i < NUM_LANES; i++)
      if (d != from || i != lane) h.wire[d][i].next_corrupt = UINT64_MAX;
}

void corrupt_next_word(Harness& h, int from, int lane) {
  h.cfg.corrupt_every = 1000000000u;
  for (int d = 0; d < NUM_DUTS; d++)
    for (int i = 0; i < NUM_LANES; i++) h.wire[d][i].next_corrupt = UINT64_MAX;
  LaneWire& w = h.wire[from][lane];
  w.next_corrupt = w.words_sent + 1;
}

// LINK RESET
// What a link reset leaves behind, from the moment its cause is forced: both ends reset once,
// every data channel and broadcast gets credit again, traffic resumes and is then delivered
// exactly. Packets in flight may be lost or cut (TLAST with TUSER on a prefix), never reordered
// or duplicated. The reference model takes the cut and lost ones from this point on.
struct ResetWatch {
  uint64_t fresh[NUM_DUTS] = {};
  uint64_t fcts_at_fresh[NUM_DUTS][NUM_CH + 1] = {};
  uint32_t resets[NUM_DUTS] = {};
  uint64_t delivered[NUM_DUTS][NUM_CH + 1] = {};
  bool seen[NUM_DUTS] = {};
};

void watch_start(Harness& h, ResetWatch& w) {
  for (int d = 0; d < NUM_DUTS; d++) {
    w.fresh[d] = h.line[d].fresh_starts;
    w.resets[d] = counter(h, d, YSL_CNT_LINK_RESETS);
    w.seen[d] = false;
  }
}

// Polled every step: the fresh INIT words of each end mark its link reset on the line.
bool watch_fresh(Harness& h, ResetWatch& w) {
  for (int d = 0; d < NUM_DUTS; d++)
    if (!w.seen[d] && h.line[d].fresh_starts > w.fresh[d]) {
      w.seen[d] = true;
      for (int c = 0; c <= NUM_CH; c++) w.fcts_at_fresh[d][c] = h.line[d].new_fcts_by_channel[c];
    }
  return w.seen[0] && w.seen[1];
}

void after_link_reset(Harness& h, ResetWatch& w, const char* cause) {
  if (!link_up(h, 100000, "STATUS.LINK_UP at both ends after the link reset")) return;
  for (int d = 0; d < NUM_DUTS; d++)
    for (int c = 0; c <= NUM_CH; c++) w.delivered[d][c] = h.tlm.delivered[d][c].packets;
  h.run_cycles(30000);
  for (int d = 0; d < NUM_DUTS; d++) {
    expect(h, d, "LINK_RESETS added by one cause", counter(h, d, YSL_CNT_LINK_RESETS) - w.resets[d], 1);
    if (!(irq_status(h, d) & YSL_IRQ_LINK_RESET)) h.error("%s IRQ_STATUS.LINK_RESET is clear", end_name(d));
    for (int c = 0; c <= NUM_CH; c++)
      if (h.line[d].new_fcts_by_channel[c] == w.fcts_at_fresh[d][c])
        h.error("%s sent no FCT for %s %d after its link reset", end_name(d), c == NUM_CH ? "broadcast" : "ch", c);
  }
  h.stop_sources();
  h.drain(300000);
  for (int d = 0; d < NUM_DUTS; d++) {
    for (int c = 0; c <= NUM_CH; c++)
      if (h.tlm.delivered[d][c].packets <= w.delivered[d][c] && h.tlm.accepted_packets[d][c])
        h.error("%s %s %d delivered nothing after the link came up again", dir_name(d), c == NUM_CH ? "broadcast" : "ch",
                c);
    uint64_t delivered = 0;
    for (int c = 0; c <= NUM_CH; c++) delivered += h.tlm.delivered[d][c].packets;
    printf("LINK RESET (%s) %s: %" PRIu64 " packets cut, %" PRIu64 " lost (lost by channel", cause, dir_name(d),
           h.tlm.cut_packets[d], h.tlm.lost_packets[d]);
    for (int c = 0; c <= NUM_CH; c++) printf(" %" PRIu64, h.tlm.lost_by_channel[d][c]);
    printf(", broadcast last), %" PRIu64 " delivered in all\n", delivered);
  }
}

// Software request under traffic, then a second request on a quiet link, after which each end
// grants exactly its whole receive space: 8 tokens per data channel and 2 broadcast tokens.
void run_link_reset_software(Harness& h) {
  saturate(h, 64, 4096, true);
  h.set_backpressure(0.9);
  if (!every_channel_delivers(h, 2, 300000, "two packets on every channel")) return;
  ResetWatch w;
  watch_start(h, w);
  h.tlm.expect_link_reset();
  wr(h, 0, YSL_REG_CTRL, YSL_CTRL_LINK_RST | YSL_CTRL_ESC_EN);
  if (!h.run_until([&] { return watch_fresh(h, w); }, 20000, "fresh INIT from both ends")) return;
  after_link_reset(h, w, "CTRL.LINK_RST");
  if (h.failed()) return;

  watch_start(h, w);
  h.tlm.expect_link_reset();
  wr(h, 1, YSL_REG_CTRL, YSL_CTRL_LINK_RST | YSL_CTRL_ESC_EN);
  if (!h.run_until([&] { return watch_fresh(h, w); }, 20000, "fresh INIT from both ends")) return;
  if (!link_up(h, 100000, "STATUS.LINK_UP after the quiet link reset")) return;
  h.run_cycles(5000);
  for (int d = 0; d < NUM_DUTS; d++) {
    expect(h, d, "LINK_RESETS added by the quiet request", counter(h, d, YSL_CNT_LINK_RESETS) - w.resets[d], 1);
    for (int c = 0; c <= NUM_CH; c++) {
      uint64_t fcts = h.line[d].new_fcts_by_channel[c] - w.fcts_at_fresh[d][c];
      uint64_t want = c == NUM_CH ? 2 : 8;
      if (fcts != want)
        h.error("%s granted %" PRIu64 " tokens for %s %d after a link reset with empty buffers, expected %" PRIu64,
                end_name(d), fcts, c == NUM_CH ? "broadcast" : "ch", c, want);
    }
  }
}

// NACK_LIMIT 4 with the longest window: the fourth NACK sent takes the link down, not the third.
// Corruption on A->B lane 0 makes B send the NACKs. After recovery, with a 512-cycle window,
// NACKs sent 3,000 cycles apart never escalate.
void run_link_reset_nack_limit(Harness& h) {
  const int limit = 4;
  for (int d = 0; d < NUM_DUTS; d++) {
    wr(h, d, YSL_REG_ESC_CFG, YSL_ESC_CFG(limit, 255, 0xFFFF));
    wr(h, d, YSL_REG_ERR_THRESHOLD, 255);
  }
  saturate(h, 64, 4096, true);
  if (!every_channel_delivers(h, 2, 300000, "two packets on every channel")) return;
  uint64_t nacks_before = h.line[1].nacks;
  uint32_t nack_tx_before = counter(h, 1, YSL_CNT_NACK_TX);
  expect(h, 1, "NACKs sent before any corruption", nacks_before, 0);
  ResetWatch w;
  watch_start(h, w);
  h.tlm.expect_link_reset();
  corrupt_only(h, 0, 0, 400);
  uint64_t nacks_at_reset = 0;
  if (!h.run_until([&] {
        bool was = w.seen[1];
        watch_fresh(h, w);
        if (!was && w.seen[1]) {
          nacks_at_reset = h.line[1].nacks;
          h.set_corruption(0);
        }
        return w.seen[0] && w.seen[1];
      }, 100000, "a link reset from the NACK limit"))
    return;
  // The link reset flushes the lane TX FIFO, so the NACK that reached the limit may never be
  // seen on the line, but NACK_TX counts it.
  uint64_t on_line = nacks_at_reset - nacks_before, counted = counter(h, 1, YSL_CNT_NACK_TX) - nack_tx_before;
  printf("NACK LIMIT: B counted %" PRIu64 " NACKs sent and %" PRIu64 " reached the line before its link reset, "
         "NACK_LIMIT is %d\n", counted, on_line, limit);
  if (counted != (uint64_t)limit) h.error("B counted %" PRIu64 " NACKs before its link reset, NACK_LIMIT is %d", counted, limit);
  if (on_line != counted && on_line + 1 != counted)
    h.error("%" PRIu64 " NACKs from B on the line, NACK_TX counts %" PRIu64, on_line, counted);
  after_link_reset(h, w, "NACK_LIMIT");
  if (h.failed()) return;

  for (int d = 0; d < NUM_DUTS; d++) wr(h, d, YSL_REG_ESC_CFG, YSL_ESC_CFG(limit, 255, 32));
  saturate(h, 64, 4096, true);
  if (!every_channel_delivers(h, h.tlm.delivered[0][0].packets + 2, 300000, "traffic again")) return;
  watch_start(h, w);
  int spaced = 0;
  for (int tries = 0; tries < 40 && spaced < 2 * limit; tries++) {
    uint64_t before = h.line[1].nacks;
    corrupt_next_word(h, 0, 0);
    h.run_cycles(3000);
    if (h.line[1].nacks > before) spaced++;
    if (h.line[1].nacks > before + 1) h.error("one corrupted word gave %" PRIu64 " NACKs", h.line[1].nacks - before);
  }
  h.set_corruption(0);
  printf("NACK WINDOW: %d NACKs 3,000 cycles apart with a 512-cycle window\n", spaced);
  if (spaced < 2 * limit) h.error("only %d single corruptions gave a NACK", spaced);
  for (int d = 0; d < NUM_DUTS; d++) {
    if (h.line[d].fresh_starts != w.fresh[d]) h.error("%s did a link reset from NACKs spread beyond the window", end_name(d));
    expect(h, d, "LINK_RESETS after spread NACKs", counter(h, d, YSL_CNT_LINK_RESETS), w.resets[d]);
  }
  h.stop_sources();
  h.drain(300000);
}

// Lane 0, the only lane, is cut both ways for longer than WAKE_TIMEOUT, so no lane reaches
// ACTIVE in time and each end does a link reset.
void run_link_reset_wake_timeout(Harness& h) {
  saturate(h, 64, 4096, true);
  if (!every_channel_delivers(h, 2, 300000, "two packets on every channel")) return;
  ResetWatch w;
  watch_start(h, w);
  h.tlm.expect_link_reset();
  const uint64_t wake_timeout = 8192;
  double start = h.now / 1000.0 + 50.0, length = 150000.0;
  uint64_t cut_cycle = h.dut[0].cycles + (uint64_t)(50.0 / h.core_period_ns(0));
  h.cut_lane(0, 0, start, length, true);
  h.cut_lane(1, 0, start, length, true);

  // The loss cannot be seen before the cut starts, so a link reset earlier than WAKE_TIMEOUT
  // after it is too early. Detecting the loss takes well under 2,000 cycles.
  uint64_t reset_cycle = 0;
  if (!h.run_until([&] {
        if (h.dut[0].cycles % 128 == 0 && counter(h, 0, YSL_CNT_LINK_RESETS) != w.resets[0]) reset_cycle = h.dut[0].cycles;
        return reset_cycle != 0;
      }, 30000, "LINK_RESETS at A during the cut"))
    return;
  uint64_t after = reset_cycle - cut_cycle;
  printf("WAKE TIMEOUT: A counted its link reset %" PRIu64 " cycles after the cut began, WAKE_TIMEOUT is %" PRIu64 "\n",
         after, wake_timeout);
  if (after < wake_timeout || after > wake_timeout + 2000)
    h.error("A's link reset came %" PRIu64 " cycles after the lane was cut, WAKE_TIMEOUT is %" PRIu64, after, wake_timeout);
  if (!h.run_until([&] { return watch_fresh(h, w); }, 40000, "fresh INIT from both ends")) return;
  for (int d = 0; d < NUM_DUTS; d++)
    if (!(irq_status(h, d) & YSL_IRQ_LINK_DOWN)) h.error("%s IRQ_STATUS.LINK_DOWN is clear", end_name(d));
  after_link_reset(h, w, "WAKE_TIMEOUT");
}

// ERR_THRESHOLD 4 on two lanes: code errors on A->B lane 1 take that lane out at B, the link
// fails over to lane 0 without a link reset, and delivery stays exact throughout.
void run_lane_errors_failover(Harness& h) {
  for (int d = 0; d < NUM_DUTS; d++) {
    wr(h, d, YSL_REG_LANE_CFG, YSL_LANE_CFG_EN(3) | YSL_LANE_CFG_MIN(2) | YSL_LANE_CFG_MAX(2));
    wr(h, d, YSL_REG_ERR_THRESHOLD, 4);
  }
  auto two = [&] {
    for (int d = 0; d < NUM_DUTS; d++) {
      uint32_t status = rd(h, d, YSL_REG_STATUS);
      if (YSL_STATUS_TX_MASK(status) != 3 || YSL_STATUS_RX_MASK(status) != 3) return false;
    }
    return true;
  };
  if (!h.run_until(two, 60000, "lane set 0011 at both ends")) return;
  saturate(h, 64, 4096, true);
  if (!every_channel_delivers(h, 2, 300000, "two packets on every channel")) return;
  uint32_t resets[NUM_DUTS] = {counter(h, 0, YSL_CNT_LINK_RESETS), counter(h, 1, YSL_CNT_LINK_RESETS)};
  corrupt_only(h, 0, 1, 400);
  if (!h.run_until([&] { return h.dut[0].cycles % 256 == 0 && rd(h, 1, YSL_REG_LANE_DOWN(1)) > 0; }, 100000,
                   "LANE_DOWN[1] at B"))
    return;
  h.set_corruption(0);
  uint32_t code_errors = rd(h, 1, YSL_REG_LANE_CODE_ERR(1));
  printf("LANE ERRORS: B counted %u code errors on lane 1, %" PRIu64 " flagged words sent, ERR_THRESHOLD 4\n",
         code_errors, h.wire[0][1].flagged_words);
  if (code_errors <= 4) h.error("B took lane 1 out after %u code errors, ERR_THRESHOLD is 4", code_errors);
  if (!(irq_status(h, 1) & YSL_IRQ_LANE_DOWN)) h.error("B IRQ_STATUS.LANE_DOWN is clear");
  if (!h.run_until(two, 100000, "lane set 0011 again at both ends")) return;
  h.run_cycles(20000);
  h.stop_sources();
  h.drain(300000);
  for (int d = 0; d < NUM_DUTS; d++) expect(h, d, "LINK_RESETS after lane errors", counter(h, d, YSL_CNT_LINK_RESETS), resets[d]);
}

// SCRIPTED FAR END
void cfg_far(Config& c) {
  c.far_end = true;
  c.delay_ns = 20.0;
}

bool far_link(Harness& h) {
  FarEnd& f = *h.far;
  return h.run_until([&] { return f.snc_rx >= 66 && f.acked == f.snc_tx && f.queued() == 0; }, 30000,
                     "link up and the 66 FCTs of link init");
}

int s7(int64_t a) { return (int)(a & 0x7F); }

// The far end takes A's frames but never ACKs them, so A replays from acked, after
// ACK_TIMEOUT or, in the second form, after a NACK the far end sends for every RETRY. While
// each round also acknowledges one more item, every replay makes progress and nothing
// escalates. Once acked stays put, RETRY_LIMIT replays in a row start at the same acked and A
// does a link reset. Whether the first replay of such a run counts is not stated, so
// RETRY_LIMIT or one more RETRY is taken.
void run_far_no_progress(Harness& h, bool by_nack) {
  FarEnd& f = *h.far;
  const int retry_limit = 3;
  wr(h, 0, YSL_REG_ACK_TIMEOUT, by_nack ? 0xFFFF : 400);
  wr(h, 0, YSL_REG_ESC_CFG, YSL_ESC_CFG(255, retry_limit, 0xFFFF));
  if (!far_link(h)) return;
  f.grant(0, 8);
  f.auto_ack = false;
  int64_t first = f.snc_rx + 1;
  AxisMaster& m = h.dut[0].masters[0];
  m.shape.min_bytes = m.shape.max_bytes = 256;
  m.shape.gap_prob = 0.0;
  m.packets_to_send += 8;
  if (!h.run_until([&] { return f.snc_rx >= first + 7; }, 20000, "eight frames from A")) return;
  uint32_t nacks_taken = counter(h, 0, YSL_CNT_NACK_RX);

  int64_t acked = first - 1;
  size_t mark = f.mark();
  if (by_nack) f.nack(0, s7(acked));
  auto next_retry = [&](int* pol) {
    size_t at = 0;
    const FarEvent* e = f.wait(mark, EV(FarEvent::RETRY), 3000, "the next RETRY", &at);
    if (!e) return false;
    *pol = e->pol;
    mark = at + 1;
    return true;
  };
  int pol = 0, sent_nacks = by_nack ? 1 : 0;
  for (int round = 0; round < retry_limit + 3; round++) {
    if (!next_retry(&pol)) return;
    if (by_nack) {
      f.nack(pol, s7(++acked));
      sent_nacks++;
    } else {
      f.ack(pol, s7(++acked));
    }
  }
  if (!next_retry(&pol)) return;
  if (f.fresh_seen) {
    h.error("A did a link reset while every replay made progress");
    return;
  }
  size_t stalled = mark - 1;
  h.tlm.expect_link_reset();
  if (by_nack) {
    for (int round = 0; round < retry_limit + 3 && !f.fresh_seen; round++) {
      f.nack(pol, s7(acked));
      sent_nacks++;
      h.run_until([&] { return f.fresh_seen || f.find(mark, EV(FarEvent::RETRY)); }, 3000, "a RETRY or a link reset");
      if (!f.fresh_seen && !next_retry(&pol)) return;
    }
  }
  if (!h.run_until([&] { return f.fresh_seen > 0; }, 20000, "a link reset after replays without progress")) return;
  size_t retries = f.count(stalled, EV(FarEvent::RETRY));
  printf("NO PROGRESS (%s): %zu RETRYs from one acked before the link reset, RETRY_LIMIT is %d\n",
         by_nack ? "NACK" : "ACK_TIMEOUT", retries, retry_limit);
  if (retries != (size_t)retry_limit && retries != (size_t)retry_limit + 1)
    h.error("%zu replays without progress before the link reset, RETRY_LIMIT is %d", retries, retry_limit);
  expect(h, 0, "LINK_RESETS", counter(h, 0, YSL_CNT_LINK_RESETS), 1);
  if (!(irq_status(h, 0) & YSL_IRQ_LINK_RESET)) h.error("A IRQ_STATUS.LINK_RESET is clear");
  // The link reset flushes the lane TX FIFO, so the last RETRY counted may never reach the line.
  uint32_t retry_tx = counter(h, 0, YSL_CNT_RETRY_TX);
  size_t on_line = f.count(0, EV(FarEvent::RETRY));
  if (retry_tx != on_line && retry_tx != on_line + 1)
    h.error("A RETRY_TX is %u but %zu RETRYs reached the far end", retry_tx, on_line);
  if (by_nack) {
    // A NACK that arrives after the link reset has begun may be dropped with the rest.
    uint32_t taken = counter(h, 0, YSL_CNT_NACK_RX) - nacks_taken;
    if (taken > (uint32_t)sent_nacks || taken + 1 < (uint32_t)sent_nacks)
      h.error("A NACK_RX counted %u of the %d NACKs sent", taken, sent_nacks);
    if (!(irq_status(h, 0) & YSL_IRQ_NACK_RX)) h.error("A IRQ_STATUS.NACK_RX is clear");
  } else {
    expect(h, 0, "ACK_TIMEOUTS counts every replay", counter(h, 0, YSL_CNT_ACK_TIMEOUTS), retry_tx);
    if (!(irq_status(h, 0) & YSL_IRQ_ACK_TIMEOUT)) h.error("A IRQ_STATUS.ACK_TIMEOUT is clear");
  }
  h.tlm.finish_check();
}

// A stalls its ch 0 sink, so its 512 words of credit stay used. The far end fills them with
// eight 64-word frames, then sends a ninth frame that is good in every way but its credit. That
// is a flow-control error: its words are never written and A does a link reset. The eight
// complete packets already in the receive buffer are still delivered.
void run_far_flow_error(Harness& h) {
  FarEnd& f = *h.far;
  if (!far_link(h)) return;
  h.dut[0].sinks[0].ready_prob = 0.0;
  for (int n = 0; n < 8; n++) f.packet(0, 256);
  f.send_all(0);
  if (f.credit[0] != 0) h.error("far end holds %" PRId64 " words of ch 0 credit after 512 words", f.credit[0]);
  if (!f.reach(0, FarEvent::ACK, 0, s7(f.snc_tx), 3000, "ACK of the eight frames")) return;
  h.run_cycles(500);
  expect(h, 0, "FLOW_ERR before the overrun", counter(h, 0, YSL_CNT_FLOW_ERR), 0);
  f.check_credit = false;
  f.packet(0, 256);
  f.frame(0);
  // The overrunning packet must never be delivered.
  h.tlm.expected[1][0].pop_back();
  h.tlm.accepted_packets[1][0]--;
  if (!h.run_until([&] { return f.fresh_seen > 0; }, 5000, "a link reset after the flow-control error")) return;
  expect(h, 0, "FLOW_ERR", counter(h, 0, YSL_CNT_FLOW_ERR), 1);
  expect(h, 0, "LINK_RESETS", counter(h, 0, YSL_CNT_LINK_RESETS), 1);
  uint32_t irq = irq_status(h, 0);
  if ((irq & (YSL_IRQ_FLOW_ERR | YSL_IRQ_LINK_RESET)) != (YSL_IRQ_FLOW_ERR | YSL_IRQ_LINK_RESET))
    h.error("A IRQ_STATUS is 0x%02x after a flow-control error, FLOW_ERR and LINK_RESET expected", irq);
  h.dut[0].sinks[0].ready_prob = 1.0;
  if (h.run_until([&] { return h.tlm.all_delivered(); }, 20000, "the eight packets in the receive buffer"))
    h.run_cycles(3000);
  h.tlm.finish_check();
  expect(h, 0, "packets delivered on ch 0", h.tlm.delivered[1][0].packets, 8);
}

// QOS
// One lane, channel 0 at the top priority but barred in slots 0 to 31 with CREDIT_LIMIT 256, so
// its reservation credit saturates while it waits and it comes back with exactly that much.
// Every source is saturated, so every channel is ready, and the reference model judges every
// data frame after the first 16 against the precedence rule in the slot of its decision. That
// slot is known to one cycle from STATUS.SLOT, and the decision lies 0 to 150 cycles before the
// frame's SDF reaches the line, so a frame near a slot boundary is judged against both slots.
const int QOS_PRIORITY[NUM_CH] = {15, 3, 3, 1, 1, 0, 0, 0};
const int QOS_RESERVATION[NUM_CH] = {16, 8, 8, 8, 8, 8, 4, 4};

void cfg_qos(Config& c) { c.max_cycles = 600000; }

// Finds a slot boundary from STATUS.SLOT, arms the QoS check of A's model on it, and saturates
// every channel of A with packets of 1,024 to 4,096 bytes. Returns the core clock period, or 0
// when STATUS.SLOT did not change.
double arm_qos_check(Harness& h, int slot_len) {
  QosModel& q = h.tlm.qos[0];
  uint32_t slot = YSL_STATUS_SLOT(rd(h, 0, YSL_REG_STATUS)), next = slot;
  ps_t previous = h.now;
  for (int n = 0; n < 400 && next == slot; n++) {
    previous = h.now;
    Op op = h.dut[0].apb.submit(YSL_REG_STATUS, false);
    h.run_until([&] { return op->done; }, 200, "APB read");
    next = YSL_STATUS_SLOT(op->rdata);
  }
  if (next == slot) {
    h.error("STATUS.SLOT did not change within 400 reads");
    return 0;
  }
  double period = h.dut[0].clk.period_ps;
  q.slot_origin = (previous + h.now) / 2;
  q.slot_at_origin = (int)next;
  q.slot_ps = slot_len * period;
  q.latency_min_ps = 0;
  q.latency_max_ps = 150 * period + (h.now - previous);
  q.warmup = 16;
  q.on = true;

  PacketShape shape;
  shape.min_bytes = 1024;
  shape.max_bytes = 4096;
  shape.gap_prob = 0.0;
  for (int c = 0; c < NUM_CH; c++) {
    h.dut[0].masters[c].shape = shape;
    h.dut[0].masters[c].infinite = true;
  }
  return period;
}

void run_qos_saturated_credit_barred(Harness& h) {
  const int slot_len = 600, credit_limit = 256;
  QosModel& q = h.tlm.qos[0];
  wr(h, 0, YSL_REG_CREDIT_LIMIT, credit_limit);
  wr(h, 0, YSL_REG_SLOT_LEN, slot_len);
  q.limit = credit_limit;
  for (int c = 0; c < NUM_CH; c++) {
    uint32_t lo = c == 0 ? 0 : 0xFFFFFFFFu, hi = c == 7 ? 0x0000FFFFu : 0xFFFFFFFFu;
    wr(h, 0, YSL_REG_CH_CFG(c), YSL_CH_CFG(QOS_PRIORITY[c], QOS_RESERVATION[c]));
    wr(h, 0, YSL_REG_SCHED_LO(c), lo);
    wr(h, 0, YSL_REG_SCHED_HI(c), hi);
    q.priority[c] = QOS_PRIORITY[c];
    q.reservation[c] = QOS_RESERVATION[c];
    q.schedule[c] = (uint64_t)hi << 32 | lo;
  }

  const double period = arm_qos_check(h, slot_len);
  if (period == 0) return;

  // A run of channel 0 that starts from a saturated credit lasts while the credit, which loses
  // 64 - 16 per frame, is not below zero: 256, 208, 160, 112, 64 and 16, so at least six frames.
  const int least_run = credit_limit / (64 - QOS_RESERVATION[0]) + 1;
  std::vector<int> saturated_runs;
  uint64_t seen = 0;
  int64_t top_credit = 0, credit_before = 0, run_credit = 0;
  int run = 0;
  if (!h.run_until([&] {
        if (q.frames != seen) {
          seen = q.frames;
          if (q.last == 0) {
            if (run++ == 0) run_credit = credit_before;
          } else if (run) {
            if (run_credit == credit_limit) saturated_runs.push_back(run);
            run = 0;
          }
          credit_before = q.credit[0];
          top_credit = std::max(top_credit, q.credit[0]);
        }
        return q.frames >= 3000;
      }, 500000, "3,000 data frames"))
    return;
  q.on = false;

  printf("QOS %" PRIu64 " frames judged, %" PRIu64 " near a slot boundary, %" PRIu64
         " against the rule; ch 0 credit reached %" PRId64 " of %d\n",
         q.judged, q.two_slots, q.mismatches, top_credit, credit_limit);
  printf("QOS ch 0 runs from a saturated credit:");
  for (int r : saturated_runs) printf(" %d", r);
  printf(" (at least %d each)\n", least_run);
  if (saturated_runs.empty()) h.error("ch 0 never started a run of frames from a saturated credit");
  for (int r : saturated_runs)
    if (r < least_run) h.error("ch 0 sent %d frames in a row from a saturated credit, expected at least %d", r, least_run);
  for (int c = 0; c < NUM_CH; c++)
    printf("QOS ch %d: priority %d, reservation %d, %" PRIu64 " frames (%.2f%%)\n", c, QOS_PRIORITY[c],
           QOS_RESERVATION[c], q.by_channel[c], 100.0 * q.by_channel[c] / q.frames);
  if (top_credit != credit_limit) h.error("ch 0 credit never saturated at %d while barred", credit_limit);
  h.stop_sources();
  h.drain(300000);
}

// A link reset is requested at A 0 to 20 cycles after A took the TLAST beat of a packet on
// ch 0, once with a bad TKEEP on that beat and once without. That packet may be lost or cut,
// but the next packet on ch 0, sent once the link is up again, must arrive.
void run_link_reset_after_tlast(Harness& h) {
  AxisMaster& m = h.dut[0].masters[0];
  int lost = 0;
  for (int bad = 1; bad >= 0; bad--)
    for (int delay = 0; delay <= 20; delay++) {
      if (!link_up(h, 100000, "STATUS.LINK_UP at both ends")) return;
      h.run_cycles(500);
      m.shape.min_bytes = 40;
      m.shape.max_bytes = 200;
      m.shape.gap_prob = 0.0;
      m.shape.bad_keep_prob = bad;
      m.packets_to_send += 1;
      if (!h.run_until([&] { return m.done(); }, 2000, "the TLAST beat taken at A")) return;
      h.run_cycles(delay);
      ResetWatch w;
      watch_start(h, w);
      h.tlm.expect_link_reset();
      wr(h, 0, YSL_REG_CTRL, YSL_CTRL_LINK_RST | YSL_CTRL_ESC_EN);
      if (!h.run_until([&] { return watch_fresh(h, w); }, 20000, "fresh INIT from both ends")) return;
      if (!link_up(h, 20000, "STATUS.LINK_UP at both ends after the link reset")) return;
      h.run_cycles(1000);
      uint64_t before = h.tlm.delivered[0][0].packets, errors = h.tlm.errors;
      m.shape.bad_keep_prob = 0.0;
      m.packets_to_send += 1;
      h.run_until([&] { return m.done() && h.tlm.all_delivered(); }, 20000, "the packet after the link reset");
      if (h.tlm.delivered[0][0].packets == before || h.tlm.errors != errors) {
        lost++;
        printf("LOST after a link reset %d cycles after a %s TLAST\n", delay, bad ? "bad TKEEP" : "good");
      }
      if (lost > 3) return;
    }
  h.tlm.finish_check();
}

// CREDIT_LIMIT lowered while frames start. The schedule repeats in blocks of eight slots: slot 0
// bars every channel, slots 1 to 5 bar ch 0 only, and slots 6 and 7 allow all. Every channel
// has RESERVATION 64, so with CREDIT_LIMIT 640 ch 0 climbs to 640 while barred and the others
// stay there. Late in the barred slots CH_CFG[0] lowers its reservation to 16 and, after zero to
// five more APB accesses, CREDIT_LIMIT drops to a value from 64 to 600. The block's take times
// repeat, so stepping the write one cycle per block lets a take fall in the cycle in which the
// unit loads the new limit. Every credit is saturated then, so the frames around the write get
// the same credits whichever value counts them, and the model judges every frame. In the open
// slots ch 0 (priority 15) runs from the clamped credit. Slot 0 restores both registers, with no
// frame in flight.
void cfg_qos_limit_lowered(Config& c) { c.max_cycles = 400000; }

void run_qos_limit_lowered_at_take(Harness& h) {
  const int slot_len = 176, block = 8, barred_slots = 5, rounds = 48, limit_high = 640;
  const int reservation_low = 16, top_priority = 15, other_priority = 4;
  const uint32_t open_mask = 0xFEFEFEFEu, top_mask = 0xC0C0C0C0u;
  const uint64_t quiet_write = 150, lower_write = 700;  // cycles into the quiet and the barred slots
  QosModel& q = h.tlm.qos[0];
  if (!link_up(h, 100000, "STATUS.LINK_UP at both ends")) return;
  wr(h, 0, YSL_REG_CREDIT_LIMIT, limit_high);
  wr(h, 0, YSL_REG_SLOT_LEN, slot_len);
  q.limit = limit_high;
  for (int c = 0; c < NUM_CH; c++) {
    uint32_t mask = c == 0 ? top_mask : open_mask;
    wr(h, 0, YSL_REG_CH_CFG(c), YSL_CH_CFG(c == 0 ? top_priority : other_priority, 64));
    wr(h, 0, YSL_REG_SCHED_LO(c), mask);
    wr(h, 0, YSL_REG_SCHED_HI(c), mask);
    q.priority[c] = c == 0 ? top_priority : other_priority;
    q.reservation[c] = 64;
    q.schedule[c] = (uint64_t)mask << 32 | mask;
  }

  const double period = arm_qos_check(h, slot_len);
  if (period == 0) return;

  // The start of the next block, in slots counted from the origin
  auto slot_time = [&](int64_t index) { return q.slot_origin + (ps_t)((index - q.slot_at_origin) * q.slot_ps); };
  auto run_to = [&](ps_t t) { return h.run_until([&] { return h.now >= t; }, 20000, "a point in the schedule"); };
  int64_t index = (int64_t)std::floor((double)(h.now - q.slot_origin) / q.slot_ps) + q.slot_at_origin;
  int64_t start = (index / block + 1) * block;
  uint64_t asserts_hit = 0, unsaturated = 0, quiet_frames = 0;
  for (int round = 0; round < rounds && !h.failed(); round++, start += block) {
    // slot 0: restore with nothing in flight
    if (!run_to(slot_time(start) + (ps_t)(quiet_write * period))) return;
    uint64_t frames_quiet = h.line[0].new_data_frames;
    wr(h, 0, YSL_REG_CREDIT_LIMIT, limit_high);
    wr(h, 0, YSL_REG_CH_CFG(0), YSL_CH_CFG(top_priority, 64));
    q.limit = limit_high;
    q.reservation[0] = 64;
    if (!run_to(slot_time(start + 1))) return;
    quiet_frames += h.line[0].new_data_frames - frames_quiet;

    // late in the barred slots: the reservation, 0 to 5 accesses, then the lower limit
    const int accesses = round % 6, step = round;
    const int limit_low = 64 + (round * 97) % 537;
    if (!run_to(slot_time(start + 1) + (ps_t)((lower_write + step) * period))) return;
    bool saturated = true;
    for (int c = 0; c < NUM_CH; c++) saturated &= q.credit[c] == limit_high;
    if (!saturated) unsaturated++;
    uint64_t errors = h.errors;
    std::vector<Op> ops;
    ops.push_back(h.dut[0].apb.submit(YSL_REG_CH_CFG(0), true, YSL_CH_CFG(top_priority, reservation_low)));
    for (int n = 0; n < accesses; n++) ops.push_back(h.dut[0].apb.submit(YSL_REG_STATUS, false));
    ops.push_back(h.dut[0].apb.submit(YSL_REG_CREDIT_LIMIT, true, limit_low));
    if (!finish(h, ops, 200)) return;
    q.reservation[0] = reservation_low;
    q.limit = limit_low;
    for (auto& op : ops) judge(h, 0, *op, false);

    // the open slots: ch 0 runs from the clamped credit
    uint64_t seen = q.frames;
    int run = 0;
    bool counting = true;
    if (!h.run_until([&] {
          if (q.frames != seen) {
            seen = q.frames;
            if (counting && q.last == 0) run++;
            else if (run) counting = false;
          }
          return h.now >= slot_time(start + block);
        }, 20000, "the end of the block"))
      return;
    if (h.errors != errors) asserts_hit++;
    printf("QOS LIMIT round %d: CREDIT_LIMIT %d written %d accesses after CH_CFG[0], %d cycles into the barred "
           "slots; ch 0 ran %d frames from its clamped credit, which allows %d in a row%s\n",
           round, limit_low, accesses, (int)(lower_write + step), run, limit_low / (64 - reservation_low) + 1,
           h.errors != errors ? "; the design reported an assertion" : "");
  }
  q.on = false;
  printf("QOS LIMIT %" PRIu64 " frames judged, %" PRIu64 " near a slot boundary, %" PRIu64 " against the rule; %" PRIu64
         " rounds with an assertion, %" PRIu64 " rounds with a credit not saturated at the write\n",
         q.judged, q.two_slots, q.mismatches, asserts_hit, unsaturated);
  if (unsaturated) h.error("%" PRIu64 " rounds lowered CREDIT_LIMIT with a credit not saturated at %d", unsaturated,
                           limit_high);
  if (quiet_frames) h.error("%" PRIu64 " data frames reached the line after the writes in slot 0", quiet_frames);
  h.stop_sources();
  h.drain(300000);
}

// A link reset with a half-sent packet on A ch 0. B's ch 0 sink is stalled, so A's credit runs
// out inside the packet: its first 64 words sit in B's receive buffer and the rest waits at A.
// With a 300-byte packet its TLAST beat is already in A's transmit buffer. With a 2,000-byte
// packet A still has beats to take, and takes them with TREADY high. Either way the rest is
// discarded, B delivers its seven complete packets and the 256-byte prefix ended with TUSER,
// and the next two packets on the channel are delivered exactly.
void tx_discard_case(Harness& h, int test_bytes) {
  const int before = 7, after = 2, bytes = 256;
  AxisMaster& m = h.dut[0].masters[0];
  AxisSink& sink = h.dut[1].sinks[0];
  LineChecker& line = h.line[0];
  uint64_t frames0 = line.new_frames_by_channel[0], packets0 = h.tlm.delivered[0][0].packets;
  uint64_t bytes0 = h.tlm.delivered[0][0].bytes, cut0 = h.tlm.cut_packets[0], lost0 = h.tlm.lost_packets[0];
  sink.ready_prob = 0.0;
  m.shape.min_bytes = m.shape.max_bytes = bytes;
  m.shape.gap_prob = 0.0;
  m.packets_to_send += before;
  if (!h.run_until([&] { return line.new_frames_by_channel[0] >= frames0 + before && m.done(); }, 20000,
                   "seven packets on the line"))
    return;
  m.shape.min_bytes = m.shape.max_bytes = test_bytes;
  m.packets_to_send += 1;
  if (!h.run_until([&] { return line.new_frames_by_channel[0] >= frames0 + before + 1; }, 20000,
                   "the first frame of the long packet"))
    return;
  h.run_cycles(600);
  if (line.new_frames_by_channel[0] != frames0 + before + 1)
    h.error("A sent %" PRIu64 " frames on ch 0 with 512 words of credit, expected %d",
            line.new_frames_by_channel[0] - frames0, before + 1);
  bool open = h.tlm.source_open_valid[0][0];
  if (open != (test_bytes > 4 * 128))
    h.error("the %d-byte packet is %s at A's port, expected otherwise", test_bytes, open ? "still open" : "all taken");
  if (open) h.tlm.source_open_risk[0][0] = true;
  else h.tlm.expected[0][0].back().at_risk = true;

  wr(h, 0, YSL_REG_CTRL, YSL_CTRL_LINK_RST | YSL_CTRL_ESC_EN);
  uint64_t reset_cycle = h.dut[0].cycles, stalled = 0, last_cycle = 0;
  if (open) {
    // Beats left at the port are taken with TREADY high, allowing 40 cycles for the reset to act.
    bool done = h.run_until([&] {
      uint64_t c = h.dut[0].cycles;
      if (c != last_cycle) {
        last_cycle = c;
        if (c > reset_cycle + 40 && m.valid && !(h.dut[0].top->s_axis_tready & 1)) stalled++;
      }
      return !h.tlm.source_open_valid[0][0];
    }, 4000, "the rest of the packet taken at A");
    if (!done) return;
    printf("TX DISCARD %d bytes: TLAST taken %" PRIu64 " cycles after the request, TREADY low %" PRIu64
           " cycles past the first 40\n", test_bytes, h.dut[0].cycles - reset_cycle, stalled);
    if (stalled) h.error("s_axis_tready was low %" PRIu64 " cycles while the discarded beats were offered", stalled);
  }
  if (!link_up(h, 100000, "STATUS.LINK_UP at both ends after the link reset")) return;
  sink.ready_prob = 1.0;
  m.shape.min_bytes = m.shape.max_bytes = bytes;
  m.packets_to_send += after;
  if (h.run_until([&] { return m.done() && h.tlm.all_delivered(); }, 40000, "the packets after the link reset"))
    h.run_cycles(2000);
  expect(h, 1, "ch 0 packets delivered, cut one included", h.tlm.delivered[0][0].packets - packets0,
         before + 1 + after);
  expect(h, 1, "ch 0 bytes delivered", h.tlm.delivered[0][0].bytes - bytes0, (before + 1 + after) * bytes);
  expect(h, 1, "ch 0 packets cut", h.tlm.cut_packets[0] - cut0, 1);
  expect(h, 1, "ch 0 packets lost", h.tlm.lost_packets[0] - lost0, 0);
}

void run_link_reset_tx_discard(Harness& h) {
  if (!link_up(h, 100000, "STATUS.LINK_UP at both ends")) return;
  tx_discard_case(h, 300);
  if (h.failed()) return;
  tx_discard_case(h, 2000);
  h.tlm.finish_check();
}

// A link reset cuts two long packets at once, on channels a < b of A, each with frames on the line
// and hundreds of beats still at its source. From the request on, the source of a offers nothing
// for thousands of cycles in the middle of its packet, while the source of b offers a beat in every
// cycle. The rest of each cut packet must be taken at its own source's pace, so b's rest is taken
// with TREADY high whatever a does, and a's rest once its source resumes. The pair and the packet
// lengths come from the seed. Packets sent once the link is up again must arrive exactly.
const uint64_t DISCARD_SETTLE = 40;  // cycles after the request before TREADY must follow the source
const uint64_t PAUSE_CYCLES = 4000;  // the source of a offers nothing for this long
const uint64_t REST_WAIT = 3100;     // longest wait for b's TLAST while a is paused

uint64_t beats_left(const AxisMaster& m) {
  if (!m.have_packet) return m.valid ? 1 : 0;
  return (m.current.bytes.size() - m.offset + 7) / 8 + (m.valid ? 1 : 0);
}

// Cycles in which the channel's beat waits with TREADY low, counted after the edges of A from `from` on.
struct StallCount {
  uint64_t from = 0, last = 0, stalls = 0, first = 0;
  void sample(Harness& h, int c) {
    uint64_t n = h.dut[0].cycles;
    if (n == last) return;
    last = n;
    if (n >= from && h.dut[0].masters[c].valid && !bit(h.dut[0].top->s_axis_tready, c)) {
      if (!stalls) first = n;
      stalls++;
    }
  }
};

void run_link_reset_discard_paused_source(Harness& h) {
  static const int PAIRS[][2] = {{0, 1}, {2, 6}, {3, 4}, {1, 7}, {5, 6}};
  const int a = PAIRS[h.cfg.seed % 5][0], b = PAIRS[h.cfg.seed % 5][1];
  AxisMaster& ma = h.dut[0].masters[a];
  AxisMaster& mb = h.dut[0].masters[b];
  LineChecker& line = h.line[0];
  if (!link_up(h, 100000, "STATUS.LINK_UP at both ends")) return;
  uint64_t frames_a = line.new_frames_by_channel[a], frames_b = line.new_frames_by_channel[b];
  for (AxisMaster* m : {&ma, &mb}) {
    m->shape.min_bytes = 6000;
    m->shape.max_bytes = 8000;
    m->shape.gap_prob = 0.0;
    m->packets_to_send += 1;
  }
  if (!h.run_until([&] {
        return line.new_frames_by_channel[a] >= frames_a + 2 && line.new_frames_by_channel[b] >= frames_b + 2;
      }, 20000, "two frames of each long packet on the line"))
    return;

  // The pause starts between beats, so a's source drops TVALID only after its last beat is taken.
  ma.shape.gap_prob = 1.0;
  if (!h.run_until([&] { return !ma.valid; }, 4000, "the beat a's source offers before its pause")) return;
  h.tlm.expect_link_reset();
  Op request = h.dut[0].apb.submit(YSL_REG_CTRL, true, YSL_CTRL_LINK_RST | YSL_CTRL_ESC_EN);
  if (!h.run_until([&] { return request->done; }, 200, "the CTRL.LINK_RST write")) return;
  judge(h, 0, *request, false);
  const uint64_t w = request->done_cycle;
  const uint64_t size_a = ma.current.bytes.size(), size_b = mb.current.bytes.size();
  const uint64_t left_a = beats_left(ma), left_b = beats_left(mb);
  printf("DISCARD ch %d and ch %d: packets of %" PRIu64 " and %" PRIu64 " bytes, %" PRIu64 " and %" PRIu64
         " beats still at the sources in cycle w = %" PRIu64 "\n",
         a, b, size_a, size_b, left_a, left_b, w);
  if (left_a < 200 || left_b < 200) h.error("fewer than 200 beats left at a source when the link reset was requested");

  // b's rest while a is paused
  StallCount stall_b;
  stall_b.from = w + DISCARD_SETTLE;
  uint64_t b_done = 0;
  h.run_until([&] {
    stall_b.sample(h, b);
    if (!b_done && !mb.have_packet && !mb.valid) b_done = h.dut[0].cycles;
    return h.dut[0].cycles >= w + (b_done ? PAUSE_CYCLES : REST_WAIT);
  }, PAUSE_CYCLES + 100, "the pause of a's source");
  if (b_done) {
    printf("DISCARD ch %d: TLAST taken %" PRIu64 " cycles after w for %" PRIu64 " beats, TREADY low in %" PRIu64
           " cycles with a beat offered from w + %" PRIu64 "\n",
           b, b_done - w, left_b, stall_b.stalls, DISCARD_SETTLE);
  } else {
    printf("DISCARD ch %d: %" PRIu64 " of %" PRIu64 " beats still at the source %" PRIu64
           " cycles after w, TREADY low in %" PRIu64 " cycles with a beat offered from w + %" PRIu64 "\n",
           b, beats_left(mb), left_b, REST_WAIT, stall_b.stalls, DISCARD_SETTLE);
    h.error("ch %d: %" PRIu64 " beats of the cut packet still not taken %" PRIu64 " cycles after the link reset "
            "request while ch %d's source is paused", b, beats_left(mb), REST_WAIT, a);
  }
  if (stall_b.stalls)
    h.error("ch %d: s_axis_tready low in %" PRIu64 " cycles with a discarded beat offered, first in w + %" PRIu64, b,
            stall_b.stalls, stall_b.first - w);

  // a's rest once its source resumes
  if (!b_done) h.run_until([&] { return h.dut[0].cycles >= w + PAUSE_CYCLES; }, PAUSE_CYCLES, "the end of the pause");
  uint64_t resumed = h.dut[0].cycles, a_left = beats_left(ma);
  ma.shape.gap_prob = 0.0;
  StallCount stall_a;
  stall_a.from = resumed + 1;
  uint64_t a_done = 0;
  if (!h.run_until([&] {
        stall_a.sample(h, a);
        if (!ma.have_packet && !ma.valid) a_done = h.dut[0].cycles;
        return a_done != 0;
      }, 4000, "the rest of a's packet after its source resumed"))
    return;
  printf("DISCARD ch %d: source resumed %" PRIu64 " cycles after w, %" PRIu64 " beats taken in %" PRIu64
         " cycles, TREADY low in %" PRIu64 " cycles with a beat offered\n",
         a, resumed - w, a_left, a_done - resumed, stall_a.stalls);
  if (stall_a.stalls)
    h.error("ch %d: s_axis_tready low in %" PRIu64 " cycles with a discarded beat offered after the source resumed",
            a, stall_a.stalls);
  if (!b_done && !h.run_until([&] { return !mb.have_packet && !mb.valid; }, 4000, "the rest of b's packet")) return;

  // later packets on both channels, and on every other channel as a check of the rest
  if (!link_up(h, 100000, "STATUS.LINK_UP at both ends after the link reset")) return;
  uint64_t packets[NUM_CH];
  for (int c = 0; c < NUM_CH; c++) packets[c] = h.tlm.delivered[0][c].packets;
  PacketShape traffic;
  traffic.min_bytes = 64;
  traffic.max_bytes = 3000;
  traffic.gap_prob = 0.1;
  h.start_traffic(0, traffic, 3, 0);
  h.drain(100000);
  for (int c = 0; c < NUM_CH; c++)
    expect(h, 1, ("ch " + std::to_string(c) + " packets delivered after the link reset").c_str(),
           h.tlm.delivered[0][c].packets - packets[c], 3);
}

// Both ends leave a core reset in the same cycle, with their PHYs already ready. Each end
// then brings the link up once and keeps it: traffic both ways is delivered exactly and neither
// end counts a link reset after the first link up.
void run_core_reset_both(Harness& h) {
  for (int d = 0; d < NUM_DUTS; d++) h.reset_core(d, 24);
  h.run_cycles(60);
  if (!link_up(h, 100000, "STATUS.LINK_UP at both ends")) return;
  h.run_cycles(5000);
  uint32_t resets[NUM_DUTS] = {counter(h, 0, YSL_CNT_LINK_RESETS), counter(h, 1, YSL_CNT_LINK_RESETS)};
  PacketShape traffic;
  traffic.max_bytes = 1000;
  h.start_traffic(0, traffic, 4, 8);
  h.start_traffic(1, traffic, 4, 8);
  h.drain(200000);
  for (int d = 0; d < NUM_DUTS; d++) {
    printf("CORE RESET BOTH %s: LINK_RESETS %u after link up, %" PRIu64 " fresh starts on the line\n", end_name(d),
           resets[d], h.line[d].fresh_starts);
    expect(h, d, "LINK_RESETS while traffic ran", counter(h, d, YSL_CNT_LINK_RESETS), resets[d]);
  }
}

// A link reset requested at A soon after the link comes up, while the last INIT words of the
// far end may still be on the cable. Each end does one link reset, the link comes up again
// and stays up, and traffic is then delivered exactly. Repeated for several delays after
// STATUS.LINK_UP.
void run_link_reset_after_up(Harness& h) {
  for (int delay : {0, 30, 60, 100, 200}) {
    if (!link_up(h, 100000, "STATUS.LINK_UP at both ends")) return;
    h.run_cycles(delay);
    ResetWatch w;
    watch_start(h, w);
    h.tlm.expect_link_reset();
    wr(h, 0, YSL_REG_CTRL, YSL_CTRL_LINK_RST | YSL_CTRL_ESC_EN);
    if (!h.run_until([&] { return watch_fresh(h, w); }, 20000, "fresh INIT from both ends")) return;
    h.run_cycles(3000);
    if (!link_up(h, 20000, "STATUS.LINK_UP at both ends after the link reset")) return;
    h.run_cycles(3000);
    PacketShape traffic;
    traffic.max_bytes = 600;
    h.start_traffic(0, traffic, 2, 2);
    h.start_traffic(1, traffic, 2, 2);
    h.drain(60000);
    for (int d = 0; d < NUM_DUTS; d++) {
      uint32_t added = counter(h, d, YSL_CNT_LINK_RESETS) - w.resets[d];
      printf("LINK RESET %d cycles after link up: %s counted %u link resets\n", delay, end_name(d), added);
      if (added != 1) h.error("%s counted %u link resets for one request %d cycles after link up", end_name(d), added, delay);
    }
    if (h.failed()) return;
  }
}

// Counters saturate at 0xFFFF. With IDLE_INTERVAL 1 on a quiet link A sends an idle frame
// every few cycles, so IDLE_TX passes 65,535 within the run, holds there, and clears on a write.
void cfg_counter_saturation(Config& c) {
  c.max_cycles = 600000;
  c.idle_interval_cycles = 1;
}

void run_counter_saturation(Harness& h) {
  if (!link_up(h, 100000, "STATUS.LINK_UP at both ends")) return;
  wr(h, 0, YSL_REG_IDLE_INTERVAL, 1);
  uint64_t start = h.line[0].idle_frames;
  if (!h.run_until([&] { return h.line[0].idle_frames >= start + 0x10000 + 1000; }, 500000,
                   "65,536 idle frames and 1,000 more"))
    return;
  uint32_t value = counter(h, 0, YSL_CNT_IDLE_TX);
  printf("COUNTER IDLE_TX reads 0x%04x after %" PRIu64 " idle frames\n", value, h.line[0].idle_frames - start);
  expect(h, 0, "IDLE_TX past 65,535 idle frames", value, 0xFFFF);
  h.run_cycles(3000);
  expect(h, 0, "IDLE_TX still saturated", counter(h, 0, YSL_CNT_IDLE_TX), 0xFFFF);
  wr(h, 0, YSL_REG_IDLE_INTERVAL, 1024);
  h.run_cycles(3000);
  h.cfg.idle_interval_cycles = 1024;
  wr(h, 0, YSL_REG_COUNTER(YSL_CNT_IDLE_TX), 0);
  uint32_t cleared = counter(h, 0, YSL_CNT_IDLE_TX);
  if (cleared > 1) h.error("A IDLE_TX reads %u right after a write, expected 0 or one new idle frame", cleared);
  PacketShape traffic;
  traffic.max_bytes = 600;
  h.start_traffic(0, traffic, 2, 2);
  h.start_traffic(1, traffic, 2, 2);
  h.drain(60000);
}

// A W1C of IRQ_STATUS.NACK_RX that meets a new NACK_RX event must leave the bit set. The
// event cycle inside A is not visible, so the clearing write is swept over 16 cycles around
// the rise of irq, one valid NACK from the far end per step, with only NACK_RX enabled. A step
// where irq never rose and the bit ends clear is one where the write took the event away.
// Steps where the write came first and steps where it cleared a bit already set must both occur.
struct IrqRound {
  int64_t rise = -1;  // cycles from the NACK to irq high, -1 if it stayed low
  bool set = false;   // NACK_RX still set at the end
};

IrqRound irq_round(Harness& h, int* pol, int64_t offset) {
  FarEnd& f = *h.far;
  IrqRound r;
  size_t mark = f.mark();
  uint64_t c0 = h.dut[0].cycles;
  f.nack(*pol, s7(f.snc_rx));
  Op clear;
  bool ok = h.run_until([&] {
    uint64_t c = h.dut[0].cycles;
    if (r.rise < 0 && h.dut[0].top->irq) r.rise = (int64_t)(c - c0);
    if (offset >= 0 && !clear && c >= c0 + (uint64_t)offset)
      clear = h.dut[0].apb.submit(YSL_REG_IRQ_STATUS, true, YSL_IRQ_NACK_RX);
    return f.find(mark, EV(FarEvent::RETRY)) && (!clear || clear->done) && c > c0 + 300;
  }, 3000, "RETRY after the NACK");
  if (!ok) return r;
  *pol = f.find(mark, EV(FarEvent::RETRY))->pol;
  r.set = irq_status(h, 0) & YSL_IRQ_NACK_RX;
  wr(h, 0, YSL_REG_IRQ_STATUS, YSL_IRQ_NACK_RX);
  h.run_cycles(20);
  if (h.dut[0].top->irq) h.error("irq stays high after NACK_RX was cleared");
  return r;
}

void run_far_irq_w1c_meets_event(Harness& h) {
  if (!far_link(h)) return;
  // Every round replays from the same acked, so 17 rounds would reach the RETRY_LIMIT of 16.
  wr(h, 0, YSL_REG_ESC_CFG, YSL_ESC_CFG(0x20, 255, 0x400));
  wr(h, 0, YSL_REG_IRQ_STATUS, IRQ_BITS);
  wr(h, 0, YSL_REG_IRQ_ENABLE, YSL_IRQ_NACK_RX);
  int pol = 0;
  IrqRound calibration = irq_round(h, &pol, -1);
  if (calibration.rise < 0 || !calibration.set) {
    h.error("a valid NACK did not set IRQ_STATUS.NACK_RX and irq");
    return;
  }
  int first_write = 0, cleared_after = 0, lost = 0;
  printf("IRQ W1C: irq rises %" PRId64 " cycles after the NACK is queued at the far end\n", calibration.rise);
  for (int64_t offset = calibration.rise - 12; offset <= calibration.rise + 3 && !h.failed(); offset++) {
    IrqRound r = irq_round(h, &pol, std::max<int64_t>(offset, 0));
    printf("IRQ W1C: write queued at %+" PRId64 " cycles: irq %s, NACK_RX %s\n", offset - calibration.rise,
           r.rise >= 0 ? "rose" : "stayed low", r.set ? "set" : "clear");
    if (r.set) first_write++;
    else if (r.rise >= 0) cleared_after++;
    else lost++;
  }
  if (lost) h.error("%d W1C writes took a NACK_RX event of the same cycle away", lost);
  if (!first_write || !cleared_after)
    h.error("the sweep did not reach both sides of the event: %d writes first, %d after", first_write, cleared_after);
}

// Nothing in flight is lost when nothing is in flight. A stalls its ch 1 and broadcast sinks,
// so B's credit for them runs out: A's receive buffers hold complete packets and 16 messages,
// and B's transmit buffer and FIFO hold packets and messages not yet started. After a link
// reset requested at A, complete packets in the receive buffers are delivered and packets not
// yet started stay in the transmit buffers, so every packet and message arrives exactly.
void run_link_reset_keeps_unsent(Harness& h) {
  if (!link_up(h, 100000, "STATUS.LINK_UP at both ends")) return;
  AxisMaster& m = h.dut[1].masters[1];
  BcMaster& b = h.dut[1].bc_master;
  h.dut[0].sinks[1].ready_prob = 0.0;
  h.dut[0].sinks[BC_INDEX].ready_prob = 0.0;
  m.shape.min_bytes = m.shape.max_bytes = 64;
  m.shape.gap_prob = 0.0;
  m.packets_to_send += 48;
  b.gap_prob = 0.0;
  b.messages_to_send += 40;
  LineChecker& line = h.line[1];
  uint64_t frames = ~0ull, messages = ~0ull, quiet = 0;
  if (!h.run_until([&] {
        if (line.new_frames_by_channel[1] != frames || line.new_bc_frames != messages) {
          frames = line.new_frames_by_channel[1];
          messages = line.new_bc_frames;
          quiet = h.dut[0].cycles;
        }
        return h.dut[0].cycles > quiet + 3000;
      }, 60000, "B's ch 1 and broadcast frames to stop"))
    return;
  uint64_t queued = m.packets_started - h.tlm.delivered[1][1].packets, bc_queued = b.messages_started;
  printf("KEEP UNSENT: B sent %" PRIu64 " ch 1 frames and %" PRIu64 " broadcast frames, %" PRIu64
         " packets and %" PRIu64 " messages started at B's ports\n", frames, messages, queued, bc_queued);
  ResetWatch w;
  watch_start(h, w);
  wr(h, 0, YSL_REG_CTRL, YSL_CTRL_LINK_RST | YSL_CTRL_ESC_EN);
  if (!h.run_until([&] { return watch_fresh(h, w); }, 20000, "fresh INIT from both ends")) return;
  if (!link_up(h, 20000, "STATUS.LINK_UP at both ends after the link reset")) return;
  h.dut[0].sinks[1].ready_prob = 1.0;
  h.dut[0].sinks[BC_INDEX].ready_prob = 1.0;
  h.drain(100000);
  expect(h, 0, "ch 1 packets delivered", h.tlm.delivered[1][1].packets, m.packets_started);
  expect(h, 0, "broadcast messages delivered", h.tlm.delivered[1][BC_INDEX].packets, b.messages_started);
}

// Reservations summing to 64 with unequal priorities and every slot open, so there is no spare
// bandwidth: over 10,000 data frames each channel's share tracks its reservation within 2
// points whatever its priority, and the model judges every grant on the way.
void cfg_qos_shares(Config& c) { c.max_cycles = 1000000; }

void run_qos_priority_shares(Harness& h) {
  const uint64_t window = 10000;
  QosModel& q = h.tlm.qos[0];
  for (int c = 0; c < NUM_CH; c++) {
    wr(h, 0, YSL_REG_CH_CFG(c), YSL_CH_CFG(QOS_PRIORITY[c], QOS_RESERVATION[c]));
    q.priority[c] = QOS_PRIORITY[c];
    q.reservation[c] = QOS_RESERVATION[c];
    q.schedule[c] = ~0ull;
  }
  q.slot_ps = 1e15;  // every slot allows every channel
  q.warmup = 16;
  q.on = true;
  PacketShape shape;
  shape.min_bytes = 1024;
  shape.max_bytes = 4096;
  shape.gap_prob = 0.0;
  for (int c = 0; c < NUM_CH; c++) {
    h.dut[0].masters[c].shape = shape;
    h.dut[0].masters[c].infinite = true;
  }
  uint64_t start[NUM_CH] = {};
  if (!h.run_until([&] {
        if (q.frames == q.warmup)
          for (int c = 0; c < NUM_CH; c++) start[c] = q.by_channel[c];
        return q.frames >= q.warmup + window;
      }, 900000, "10,000 data frames"))
    return;
  q.on = false;
  printf("QOS %" PRIu64 " frames judged, %" PRIu64 " against the rule\n", q.judged, q.mismatches);
  for (int c = 0; c < NUM_CH; c++) {
    double share = 100.0 * (q.by_channel[c] - start[c]) / window, want = 100.0 * QOS_RESERVATION[c] / 64.0;
    printf("QOS SHARE ch %d: priority %d, %.2f%% of %" PRIu64 " frames, reservation %.2f%%\n", c, QOS_PRIORITY[c],
           share, window, want);
    if (std::fabs(share - want) > 2.0)
      h.error("ch %d took %.2f%% of the data frames, its reservation is %.2f%%", c, share, want);
  }
  h.stop_sources();
  h.drain(300000);
}

// With CTRL.ESC_EN clear, NACKs past NACK_LIMIT within the window do not escalate: B sends at
// least twice NACK_LIMIT NACKs, neither end does a link reset, and delivery stays exact.
void run_escalation_disabled(Harness& h) {
  const int limit = 4;
  for (int d = 0; d < NUM_DUTS; d++) {
    wr(h, d, YSL_REG_CTRL, 0);
    wr(h, d, YSL_REG_ESC_CFG, YSL_ESC_CFG(limit, 255, 0xFFFF));
    wr(h, d, YSL_REG_ERR_THRESHOLD, 255);
  }
  saturate(h, 64, 4096, true);
  if (!every_channel_delivers(h, 2, 300000, "two packets on every channel")) return;
  ResetWatch w;
  watch_start(h, w);
  uint64_t nacks_before = h.line[1].nacks;
  corrupt_only(h, 0, 0, 400);
  h.run_until([&] { return h.line[1].nacks >= nacks_before + 2 * limit; }, 100000, "NACKs from B");
  h.set_corruption(0);
  printf("ESC_EN CLEAR: B sent %" PRIu64 " NACKs, NACK_LIMIT is %d\n", h.line[1].nacks - nacks_before, limit);
  h.run_cycles(5000);
  for (int d = 0; d < NUM_DUTS; d++) {
    if (h.line[d].fresh_starts != w.fresh[d]) h.error("%s did a link reset with CTRL.ESC_EN clear", end_name(d));
    expect(h, d, "LINK_RESETS with CTRL.ESC_EN clear", counter(h, d, YSL_CNT_LINK_RESETS), w.resets[d]);
  }
  h.stop_sources();
  h.drain(300000);
}

// ACKs go out again and everything A sent reaches the far end.
void release_far(Harness& h) {
  FarEnd& f = *h.far;
  f.auto_ack = true;
  f.ack(f.p_rx, s7(f.snc_rx));
  if (h.run_until([&] { return h.traffic_done() && h.tlm.all_delivered() && f.queued() == 0; }, 30000,
                  "delivery of all packets"))
    h.run_cycles(2000);
  h.tlm.finish_check();
}

// With CTRL.ESC_EN clear, replays without progress do not escalate either: the far end never
// ACKs, A replays from the same acked after every ACK_TIMEOUT, and no link reset follows.
void run_far_escalation_disabled(Harness& h) {
  FarEnd& f = *h.far;
  const int retry_limit = 3;
  wr(h, 0, YSL_REG_CTRL, 0);
  wr(h, 0, YSL_REG_ACK_TIMEOUT, 400);
  wr(h, 0, YSL_REG_ESC_CFG, YSL_ESC_CFG(255, retry_limit, 0xFFFF));
  if (!far_link(h)) return;
  f.grant(0, 8);
  f.auto_ack = false;
  AxisMaster& m = h.dut[0].masters[0];
  m.shape.min_bytes = m.shape.max_bytes = 256;
  m.shape.gap_prob = 0.0;
  m.packets_to_send += 4;
  size_t mark = f.mark();
  h.run_until([&] { return f.count(mark, EV(FarEvent::RETRY)) >= (size_t)(3 * retry_limit) || f.fresh_seen; }, 30000,
              "replays without progress");
  printf("ESC_EN CLEAR: %zu replays without progress, RETRY_LIMIT is %d, %s\n", f.count(mark, EV(FarEvent::RETRY)),
         retry_limit, f.fresh_seen ? "link reset" : "no link reset");
  if (f.fresh_seen) h.error("A did a link reset from replays without progress with CTRL.ESC_EN clear");
  expect(h, 0, "LINK_RESETS with CTRL.ESC_EN clear", counter(h, 0, YSL_CNT_LINK_RESETS), 0);
  f.auto_ack = true;
  release_far(h);
}

// The register table gives STATUS a reset value of 0, lane masks included, so a read in the
// first cycle after reset returns 0.
void run_registers_status_reset(Harness& h) {
  uint64_t released[NUM_DUTS] = {};
  Op first[NUM_DUTS];
  for (int d = 0; d < NUM_DUTS; d++) {
    h.dut[d].on_core_reset_end = [&](int e) {
      released[e] = h.dut[e].cycles;
      first[e] = h.dut[e].apb.submit(YSL_REG_STATUS, false);
    };
    h.reset_core(d, 24);
  }
  if (!h.run_until([&] { return released[0] && released[1]; }, 200, "end of the core resets")) return;
  if (!finish(h, {first[0], first[1]})) return;
  for (int d = 0; d < NUM_DUTS; d++) {
    h.dut[d].on_core_reset_end = nullptr;
    judge_after_reset(h, d, *first[d]);
    expect(h, d, "STATUS in the first access after reset", first[d]->rdata, 0x00000110);  // lane 0 alone both ways
  }
}

// Byte offsets that are not word aligned are not in the map either.
void run_registers_unaligned(Harness& h) {
  const std::vector<Register> map = register_map();
  std::vector<uint16_t> offsets;
  for (auto& r : map)
    if (r.addr == YSL_REG_ID || r.addr == YSL_REG_CTRL || r.addr == YSL_REG_CH_CFG(1) || r.addr == YSL_REG_LANE_DOWN(3))
      for (uint16_t low = 1; low < 4; low++) offsets.push_back(r.addr + low);
  unmapped_accesses(h, map, offsets);
}

}  // namespace

void mgmt_registers(Harness& h) { run_registers(h); }
void mgmt_registers_unaligned(Harness& h) { run_registers_unaligned(h); }
void mgmt_registers_status_reset(Harness& h) { run_registers_status_reset(h); }
void mgmt_link_reset_after_tlast(Harness& h) { run_link_reset_after_tlast(h); }
void mgmt_link_reset_tx_discard(Harness& h) { run_link_reset_tx_discard(h); }
void mgmt_link_reset_discard_paused_source(Harness& h) { run_link_reset_discard_paused_source(h); }
void mgmt_core_reset_both(Harness& h) { run_core_reset_both(h); }
void mgmt_link_reset_after_up(Harness& h) { run_link_reset_after_up(h); }
void mgmt_link_reset_keeps_unsent(Harness& h) { run_link_reset_keeps_unsent(h); }
void mgmt_escalation_disabled(Harness& h) { run_escalation_disabled(h); }
void mgmt_far_escalation_disabled(Harness& h) { run_far_escalation_disabled(h); }
void mgmt_counter_saturation_config(Config& c) { cfg_counter_saturation(c); }
void mgmt_counter_saturation(Harness& h) { run_counter_saturation(h); }
void mgmt_link_reset_software(Harness& h) { run_link_reset_software(h); }
void mgmt_link_reset_nack_limit(Harness& h) { run_link_reset_nack_limit(h); }
void mgmt_link_reset_wake_timeout(Harness& h) { run_link_reset_wake_timeout(h); }
void mgmt_lane_errors_failover(Harness& h) { run_lane_errors_failover(h); }
void mgmt_far_config(Config& c) { cfg_far(c); }
void mgmt_far_no_progress(Harness& h) { run_far_no_progress(h, false); }
void mgmt_far_no_progress_nack(Harness& h) { run_far_no_progress(h, true); }
void mgmt_far_flow_error(Harness& h) { run_far_flow_error(h); }
void mgmt_far_irq_w1c_meets_event(Harness& h) { run_far_irq_w1c_meets_event(h); }
void mgmt_qos_config(Config& c) { cfg_qos(c); }
void mgmt_qos_saturated_credit_barred(Harness& h) { run_qos_saturated_credit_barred(h); }
void mgmt_qos_shares_config(Config& c) { cfg_qos_shares(c); }
void mgmt_qos_priority_shares(Harness& h) { run_qos_priority_shares(h); }
void mgmt_qos_limit_lowered_config(Config& c) { cfg_qos_limit_lowered(c); }
void mgmt_qos_limit_lowered_at_take(Harness& h) { run_qos_limit_lowered_at_take(h); }
