// Link tests of invalid words inside and outside a frame, against the scripted far end.
#include <cinttypes>
#include <string>

#include "../../include/ysl_regs.h"
#include "farend.h"

namespace {

uint32_t rd(Harness& h, uint16_t addr) {
  auto op = h.dut[0].apb.submit(addr, false);
  h.run_until([&] { return op->done; }, 200, "APB read");
  if (!op->done || op->slverr) h.error("A APB read of %03x failed", addr);
  return op->rdata;
}

int s7(int64_t a) { return (int)(a & 0x7F); }

// COUNTER SNAPSHOT
struct Counts {
  uint32_t crc = 0, framing = 0, gap = 0, bond_break = 0, nack_tx = 0, resets = 0, code_errors = 0;
};

Counts read_counts(Harness& h) {
  Counts c;
  c.crc = rd(h, YSL_REG_COUNTER(YSL_CNT_CRC_ERR));
  c.framing = rd(h, YSL_REG_COUNTER(YSL_CNT_FRAMING_ERR));
  c.gap = rd(h, YSL_REG_COUNTER(YSL_CNT_SEQ_GAP));
  c.bond_break = rd(h, YSL_REG_COUNTER(YSL_CNT_BOND_BREAK));
  c.nack_tx = rd(h, YSL_REG_COUNTER(YSL_CNT_NACK_TX));
  c.resets = rd(h, YSL_REG_COUNTER(YSL_CNT_LINK_RESETS));
  c.code_errors = rd(h, YSL_REG_LANE_CODE_ERR(0));
  return c;
}

void expect_delta(Harness& h, const std::string& what, const char* name, uint32_t before, uint32_t after,
                  uint32_t want) {
  if (after - before != want)
    h.error("%s: A %s +%u, expected +%u", what.c_str(), name, after - before, want);
}

bool link_up(Harness& h) {
  FarEnd& f = *h.far;
  if (!h.run_until([&] { return f.snc_rx >= 66 && f.acked == f.snc_tx && f.queued() == 0; }, 30000,
                   "link up and the 66 FCTs of link init"))
    return false;
  h.run_cycles(200);
  return !h.failed();
}

// DAMAGE CASES
// Word positions in the frame of frame_words(): 0 SDF, 1 to 16 the first packet (61 bytes, so its
// EOP at 17 has a count of 1), 18 to 42 the second packet (100 bytes, EOP at 43), 44 EDF.
constexpr int CHANNEL = 2;
constexpr int FIRST_BYTES = 61, SECOND_BYTES = 100;
constexpr int DATA_AT = 5, ACK_BEFORE = 9, EOP_AT = 17;

FarWord with_error(FarWord w, uint8_t bytes) {
  w.err = bytes;
  return w;
}

FarWord eop_count(FarWord w, uint32_t flip) {
  w.word ^= flip << 16;
  return w;
}

struct Damage {
  std::string name;
  std::function<std::vector<FarWord>(FarEnd&, int, const FarWord&)> apply;  // by word position
  uint32_t code_error_cycles;  // recovered-clock cycles with a flagged byte
};

void queue_packets(FarEnd& f) {
  f.packet(CHANNEL, FIRST_BYTES);
  f.packet(CHANNEL, SECOND_BYTES);
}

// One data frame with one damage case, then the far end's replay. The expected answer is the
// receive check rule of the specification: an invalid word inside a frame damages the frame,
// which counts once in CRC_ERR, and an error while not recovering sends one NACK(p_rx, snc_rx).
// The NACK count comes from the far end's model of A's receive check.
void damaged_frame(Harness& h, const Damage& damage) {
  FarEnd& f = *h.far;
  Counts before = read_counts(h);
  uint64_t model_nacks = f.model_nacks;
  uint64_t delivered = h.tlm.delivered[1][CHANNEL].packets;
  size_t mark = f.mark();
  int pol = f.p_tx;

  queue_packets(f);
  int position = 0;
  f.rewrite = [&](const FarWord& w) { return damage.apply(f, position++, w); };
  int64_t item = f.frame(CHANNEL);
  f.rewrite = nullptr;
  if (item < 0) return;
  if (position != 45) h.error("%s: the frame had %d words, the case expects 45", damage.name.c_str(), position);
  if (f.model_nacks - model_nacks != 1)
    h.error("%s: the far end model expects %" PRIu64 " NACKs, the case needs 1", damage.name.c_str(),
            f.model_nacks - model_nacks);

  size_t at = 0;
  std::string what = damage.name + ", NACK(" + std::to_string(pol) + ", " + std::to_string(s7(item - 1)) + ") from A";
  if (!f.expect(mark, FarEvent::NACK, pol, s7(item - 1), 2000, what.c_str(), &at)) return;
  if (h.tlm.delivered[1][CHANNEL].packets != delivered)
    h.error("%s: A delivered %" PRIu64 " packets of the damaged frame before the replay, expected none",
            damage.name.c_str(), h.tlm.delivered[1][CHANNEL].packets - delivered);

  what = damage.name + ", ACK of the replayed frame";
  if (!f.reach(at, FarEvent::ACK, pol ^ 1, s7(item), 3000, what.c_str())) return;
  if (!h.run_until([&] { return h.tlm.delivered[1][CHANNEL].packets >= delivered + 2 && f.queued() == 0; }, 3000,
                   "delivery of the replayed frame"))
    return;
  h.run_cycles(500);

  Counts after = read_counts(h);
  printf("%s: item %d, CRC_ERR +%u, NACK_TX +%u (model %" PRIu64 "), FRAMING_ERR +%u, SEQ_GAP +%u, BOND_BREAK +%u, "
         "LANE_CODE_ERR[0] +%u, packets delivered %" PRIu64 "\n",
         damage.name.c_str(), s7(item), after.crc - before.crc, after.nack_tx - before.nack_tx,
         f.model_nacks - model_nacks, after.framing - before.framing, after.gap - before.gap,
         after.bond_break - before.bond_break, after.code_errors - before.code_errors,
         h.tlm.delivered[1][CHANNEL].packets - delivered);
  expect_delta(h, damage.name, "CRC_ERR", before.crc, after.crc, 1);
  expect_delta(h, damage.name, "NACK_TX", before.nack_tx, after.nack_tx, (uint32_t)(f.model_nacks - model_nacks));
  expect_delta(h, damage.name, "FRAMING_ERR", before.framing, after.framing, 0);
  expect_delta(h, damage.name, "SEQ_GAP", before.gap, after.gap, 0);
  expect_delta(h, damage.name, "BOND_BREAK", before.bond_break, after.bond_break, 0);
  expect_delta(h, damage.name, "LINK_RESETS", before.resets, after.resets, 0);
  expect_delta(h, damage.name, "LANE_CODE_ERR[0]", before.code_errors, after.code_errors, damage.code_error_cycles);
  size_t nacks = f.count(mark, EV(FarEvent::NACK));
  if (nacks != 1) h.error("%s: A sent %zu NACKs, expected 1", damage.name.c_str(), nacks);
  if (h.tlm.delivered[1][CHANNEL].packets != delivered + 2)
    h.error("%s: A delivered %" PRIu64 " packets, expected the 2 of the frame once", damage.name.c_str(),
            h.tlm.delivered[1][CHANNEL].packets - delivered);
}

void finish(Harness& h) {
  h.run_cycles(1000);
  h.tlm.finish_check();
  if (h.far->fresh_seen) h.error("A sent INIT with the fresh flag after link up (a link reset)");
}

void run_damage(Harness& h, const Damage& damage) {
  if (!link_up(h)) return;
  damaged_frame(h, damage);
  finish(h);
}

std::vector<FarWord> keep(const FarWord& w) { return {w}; }

}  // namespace

void frame_damage_config(Config& c) {
  c.far_end = true;
  c.delay_ns = 20.0;
}

// A code error on byte 1 of the EDF
void frame_damage_edf(Harness& h) {
  run_damage(h, {"code error on the EDF",
                 [](FarEnd&, int n, const FarWord& w) { return n == 44 ? std::vector<FarWord>{with_error(w, 0x2)} : keep(w); },
                 1});
}

// A code error on byte 2 of the fifth data word
void frame_damage_data(Harness& h) {
  run_damage(h, {"code error on a data word",
                 [](FarEnd&, int n, const FarWord& w) {
                   return n == DATA_AT ? std::vector<FarWord>{with_error(w, 0x4)} : keep(w);
                 },
                 1});
}

// An ACK with a code error on byte 1, between the eighth and ninth data words
void frame_damage_ack(Harness& h) {
  run_damage(h, {"code error on an ACK inside the frame",
                 [](FarEnd& f, int n, const FarWord& w) {
                   if (n != ACK_BEFORE) return keep(w);
                   FarWord ack = with_error(far_control(code::SCW_ACK, 0, f.p_rx, s7(f.snc_rx)), 0x2);
                   return std::vector<FarWord>{ack, w};
                 },
                 1});
}

// The count-1 EOP of the first packet with bit 0 of byte 2 flipped (count 0), then in a second
// frame with bit 2 flipped (count 5). Both are invalid words and break the CRC-16 as well.
void frame_damage_eop_count(Harness& h) {
  if (!link_up(h)) return;
  damaged_frame(h, {"EOP count 0",
                    [](FarEnd&, int n, const FarWord& w) {
                      return n == EOP_AT ? std::vector<FarWord>{eop_count(w, 0x1)} : keep(w);
                    },
                    0});
  damaged_frame(h, {"EOP count 5",
                    [](FarEnd&, int n, const FarWord& w) {
                      return n == EOP_AT ? std::vector<FarWord>{eop_count(w, 0x4)} : keep(w);
                    },
                    0});
  finish(h);
}

// A code error on the fifth data word and an EOP of count 0 later in the same frame, which
// damage it once
void frame_damage_two_words(Harness& h) {
  run_damage(h, {"two invalid words in one frame",
                 [](FarEnd&, int n, const FarWord& w) {
                   if (n == DATA_AT) return std::vector<FarWord>{with_error(w, 0x4)};
                   if (n == EOP_AT) return std::vector<FarWord>{eop_count(w, 0x1)};
                   return keep(w);
                 },
                 1});
}

// Control case: a NULL with a code error between two frames is ignored and shows only in
// LANE_CODE_ERR, so A sends no NACK, counts no error and delivers both frames once.
void frame_damage_outside(Harness& h) {
  FarEnd& f = *h.far;
  if (!link_up(h)) return;
  Counts before = read_counts(h);
  uint64_t model_nacks = f.model_nacks;
  uint64_t delivered = h.tlm.delivered[1][CHANNEL].packets;
  size_t mark = f.mark();
  const char* what = "code error on a NULL between two frames";

  f.packet(CHANNEL, FIRST_BYTES);
  int64_t first = f.frame(CHANNEL);
  f.put(with_error(far_null(), 0x2));
  f.packet(CHANNEL, SECOND_BYTES);
  int64_t second = f.frame(CHANNEL);
  if (first < 0 || second < 0) return;
  if (f.model_nacks != model_nacks)
    h.error("%s: the far end model expects %" PRIu64 " NACKs, the case needs none", what, f.model_nacks - model_nacks);
  if (!f.reach(mark, FarEvent::ACK, f.p_tx, s7(second), 3000, "ACK of both frames")) return;
  h.run_until([&] { return h.tlm.delivered[1][CHANNEL].packets >= delivered + 2; }, 3000, "delivery of both frames");
  h.run_cycles(500);

  Counts after = read_counts(h);
  printf("%s: CRC_ERR +%u, NACK_TX +%u, FRAMING_ERR +%u, SEQ_GAP +%u, BOND_BREAK +%u, LANE_CODE_ERR[0] +%u, "
         "packets delivered %" PRIu64 "\n",
         what, after.crc - before.crc, after.nack_tx - before.nack_tx, after.framing - before.framing,
         after.gap - before.gap, after.bond_break - before.bond_break, after.code_errors - before.code_errors,
         h.tlm.delivered[1][CHANNEL].packets - delivered);
  expect_delta(h, what, "CRC_ERR", before.crc, after.crc, 0);
  expect_delta(h, what, "NACK_TX", before.nack_tx, after.nack_tx, 0);
  expect_delta(h, what, "FRAMING_ERR", before.framing, after.framing, 0);
  expect_delta(h, what, "SEQ_GAP", before.gap, after.gap, 0);
  expect_delta(h, what, "BOND_BREAK", before.bond_break, after.bond_break, 0);
  expect_delta(h, what, "LINK_RESETS", before.resets, after.resets, 0);
  expect_delta(h, what, "LANE_CODE_ERR[0]", before.code_errors, after.code_errors, 1);
  size_t nacks = f.count(mark, EV(FarEvent::NACK)), retries = f.count(mark, EV(FarEvent::RETRY));
  if (nacks || retries) h.error("%s: A sent %zu NACKs and %zu RETRYs, expected none", what, nacks, retries);
  if (h.tlm.delivered[1][CHANNEL].packets != delivered + 2)
    h.error("%s: A delivered %" PRIu64 " packets, expected 2", what, h.tlm.delivered[1][CHANNEL].packets - delivered);
  finish(h);
}
