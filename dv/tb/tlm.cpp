// Transaction-level reference model of channel delivery and far-end credit.
#include <cinttypes>
#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <string>

#include "tb.h"

static bool keep_contiguous(uint8_t keep, int* count) {
  for (int n = 1; n <= 8; n++)
    if (keep == (uint8_t)((1u << n) - 1)) {
      *count = n;
      return true;
    }
  return false;
}

static const char* dir_name(int dir) { return dir ? "B->A" : "A->B"; }

void Tlm::report(const char* fmt, ...) {
  char buffer[1024];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  errors++;
  char text[1200];
  snprintf(text, sizeof text, "model at %.3f us: %s", h->now / 1e6, buffer);
  if (messages.size() < 40) messages.push_back(text);
  if (errors <= 10) fprintf(stderr, "ERROR %s\n", text);
}

// SOURCES
void Tlm::source_beat(int dut, int ch, uint64_t data, uint8_t keep, bool last, bool user) {
  int dir = dut;
  Packet& p = source_open[dir][ch];
  if (!source_open_valid[dir][ch]) {
    p = Packet();
    p.id = next_id++;
    source_open_valid[dir][ch] = true;
    source_open_risk[dir][ch] = false;
    source_open_cut[dir][ch] = false;
  }
  source_open_risk[dir][ch] |= at_risk[dir];
  int count = 8;
  if (last && !keep_contiguous(keep, &count)) {
    p.bad_keep = true;
    count = 8;
  }
  for (int b = 0; b < count; b++) p.bytes.push_back((uint8_t)(data >> (8 * b)));
  if (!last) return;

  // A bad TKEEP ends the packet with all eight bytes and an error end.
  p.user = user || p.bad_keep;
  source_open_valid[dir][ch] = false;
  if (source_open_cut[dir][ch]) return;  // the rest is discarded by the link reset
  ExpectedPacket e;
  e.packet = p;
  e.at_risk = source_open_risk[dir][ch];
  e.accepted_at = h->now;
  expected[dir][ch].push_back(e);
  accepted_packets[dir][ch]++;
}

void Tlm::source_bc(int dut, uint64_t data) {
  ExpectedPacket e;
  for (int b = 0; b < 8; b++) e.packet.bytes.push_back((uint8_t)(data >> (8 * b)));
  e.packet.id = next_id++;
  e.at_risk = at_risk[dut];
  e.accepted_at = h->now;
  expected[dut][BC_INDEX].push_back(e);
  accepted_packets[dut][BC_INDEX]++;
}

// SINKS
void Tlm::sink_beat(int dut, int ch, uint64_t data, uint8_t keep, bool last, bool user) {
  int dir = 1 - dut;
  Packet& p = sink_open[dir][ch];
  if (!sink_open_valid[dir][ch]) {
    p = Packet();
    sink_open_valid[dir][ch] = true;
  }
  int count = 8;
  if (!last) {
    if (keep != 0xFF) report("%s ch %d: TKEEP %02x on a beat without TLAST", dir_name(dir), ch, keep);
    if (user) report("%s ch %d: TUSER on a beat without TLAST", dir_name(dir), ch);
  } else if (!keep_contiguous(keep, &count)) {
    report("%s ch %d: TKEEP %02x on the TLAST beat is not contiguous from byte 0", dir_name(dir), ch, keep);
    count = __builtin_popcount(keep);
  }
  for (int b = 0; b < count; b++) p.bytes.push_back((uint8_t)(data >> (8 * b)));
  sink_bytes[dir] += count;
  if (!last) return;
  p.user = user;
  sink_open_valid[dir][ch] = false;
  complete(dir, ch, p);
}

void Tlm::sink_bc(int dut, uint64_t data) {
  sink_bytes[1 - dut] += 8;
  Packet p;
  for (int b = 0; b < 8; b++) p.bytes.push_back((uint8_t)(data >> (8 * b)));
  complete(1 - dut, BC_INDEX, p);
}

static bool is_prefix(const std::vector<uint8_t>& shorter, const std::vector<uint8_t>& longer) {
  if (shorter.size() > longer.size()) return false;
  for (size_t i = 0; i < shorter.size(); i++)
    if (shorter[i] != longer[i]) return false;
  return true;
}

void Tlm::complete(int dir, int ch, const Packet& got) {
  auto& queue = expected[dir][ch];
  const char* name = ch == BC_INDEX ? "broadcast" : "ch";
  int shown = ch == BC_INDEX ? 0 : ch;
  while (!queue.empty()) {
    ExpectedPacket& head = queue.front();
    const Packet& want = head.packet;
    bool exact;
    exact = got.user == want.user && got.bytes == want.bytes;
    if (exact) {
      delivered[dir][ch].packets++;
      delivered[dir][ch].bytes += got.bytes.size();
      last_delivery_cycle = h->dut[0].cycles;
      queue.pop_front();
      return;
    }
    if (head.at_risk) {
      if (got.user && !got.bytes.empty() && is_prefix(got.bytes, want.bytes)) {
        if (got.bytes.size() < want.bytes.size() || !want.user) cut_packets[dir]++;
        delivered[dir][ch].packets++;
        delivered[dir][ch].bytes += got.bytes.size();
        last_delivery_cycle = h->dut[0].cycles;
        queue.pop_front();
        return;
      }
      queue.pop_front();  // taken as lost in the reset
      lost_packets[dir]++;
      lost_by_channel[dir][ch]++;
      continue;
    }
    size_t first = 0;
    while (first < got.bytes.size() && first < want.bytes.size() && got.bytes[first] == want.bytes[first]) first++;
    report("%s %s %d packet %" PRIu64 ": expected %zu bytes user %d, got %zu bytes user %d, first difference at byte "
           "%zu (expected %s, got %s)",
           dir_name(dir), name, shown, want.id, want.bytes.size(), want.user, got.bytes.size(), got.user, first,
           hex_bytes(want.bytes, first, 8).c_str(), hex_bytes(got.bytes, first, 8).c_str());
    queue.pop_front();
    last_delivery_cycle = h->dut[0].cycles;
    return;
  }
  // A link reset can cut a packet whose source has not reached TLAST yet.
  if (ch < NUM_CH && source_open_valid[dir][ch] && source_open_risk[dir][ch] && got.user && !got.bytes.empty() &&
      is_prefix(got.bytes, source_open[dir][ch].bytes) && !source_open_cut[dir][ch]) {
    source_open_cut[dir][ch] = true;
    cut_packets[dir]++;
    delivered[dir][ch].packets++;
    delivered[dir][ch].bytes += got.bytes.size();
    last_delivery_cycle = h->dut[0].cycles;
    return;
  }
  report("%s %s %d: unexpected packet of %zu bytes user %d (%s...), nothing is owed", dir_name(dir), name, shown,
         got.bytes.size(), got.user, hex_bytes(got.bytes, 0, 8).c_str());
}

// RESETS
// A core reset takes the link down, so every packet in flight either way may be cut or lost
// until each end has restarted its link state.
void Tlm::expect_link_reset() {
  for (int dir = 0; dir < NUM_DUTS; dir++) {
    at_risk[dir] = true;
    up_after_fresh[dir] = false;  // both ends must restart before anything is safe again
    restarted[dir] = false;
    for (int ch = 0; ch <= NUM_CH; ch++)
      for (auto& e : expected[dir][ch]) e.at_risk = true;
    for (int ch = 0; ch < NUM_CH; ch++) source_open_risk[dir][ch] = true;
  }
}

// Packets accepted once both ends have sent a sequenced item after their link reset are safe again.
void Tlm::item_after_fresh(int from) {
  if (!restarted[from]) return;
  up_after_fresh[from] = true;
  if (up_after_fresh[0] && up_after_fresh[1]) at_risk[0] = at_risk[1] = false;
}

// A link reset with no item since the last one leaves the link state fresh, and the end counts as
// restarted again.
void Tlm::fresh_again(int from) {
  restarted[from] = true;
  up_after_fresh[from] = false;
}

void Tlm::core_reset(int dut) {
  for (int dir = 0; dir < NUM_DUTS; dir++) {
    at_risk[dir] = true;
    up_after_fresh[dir] = false;
    restarted[dir] = false;
    for (int ch = 0; ch <= NUM_CH; ch++)
      for (auto& e : expected[dir][ch]) e.at_risk = true;
    for (int ch = 0; ch < NUM_CH; ch++) source_open_risk[dir][ch] = true;
  }
  for (int ch = 0; ch < NUM_CH; ch++) {
    // The open packet at the reset source is discarded there, and a delivered prefix ends in an error.
    if (source_open_valid[dut][ch]) {
      ExpectedPacket e;
      e.packet = source_open[dut][ch];
      e.packet.user = true;
      e.at_risk = true;
      e.accepted_at = h->now;
      if (!e.packet.bytes.empty()) expected[dut][ch].push_back(e);
      source_open_valid[dut][ch] = false;
    }
    sink_open_valid[1 - dut][ch] = false;
  }
}

// CREDIT
void Tlm::link_fresh(int from) {
  for (int ch = 0; ch <= NUM_CH; ch++) {
    consumed[from][ch] = 0;
    granted[from][ch] = 0;
    granted[1 - from][ch] = 0;
    consumed[1 - from][ch] = 0;
  }
  pending_grants[from].clear();
  pending_grants[1 - from].clear();
  counted_fct[from].clear();
  if (credit_suspended[from]) {
    credit_suspended[from] = false;
  } else {
    credit_suspended[1 - from] = true;
  }
  up_after_fresh[from] = false;
  restarted[from] = true;
}

void Tlm::apply_grants(int dir, ps_t t) {
  auto& q = pending_grants[dir];
  while (!q.empty() && q.front().first <= t) {
    int ch = q.front().second;
    granted[dir][ch] += ch == BC_INDEX ? code::BC_TOKEN_MSGS : code::TOKEN_WORDS;
    q.pop_front();
  }
}

void Tlm::new_data_frame(int from, int ch, int data_words, ps_t t) {
  if (qos[from].on) qos_frame(from, ch, t);
  apply_grants(from, t);
  consumed[from][ch] += data_words;
  credit_checks++;
  if (!credit_suspended[from] && consumed[from][ch] > granted[from][ch])
    report("%s ch %d: new data frame brings the words sent to %" PRId64 " but FCTs received grant %" PRId64,
           dir_name(from), ch, consumed[from][ch], granted[from][ch]);
}

void Tlm::new_bc_frame(int from, ps_t t) {
  apply_grants(from, t);
  consumed[from][BC_INDEX] += 1;
  credit_checks++;
  if (!credit_suspended[from] && consumed[from][BC_INDEX] > granted[from][BC_INDEX])
    report("%s broadcast: new frame brings the messages sent to %" PRId64 " but FCTs received grant %" PRId64,
           dir_name(from), consumed[from][BC_INDEX], granted[from][BC_INDEX]);
}

// An FCT sent by one end grants credit to the other, once per item, when it arrives undamaged.
void Tlm::fct_on_line(int from, int ch, ps_t t, bool corrupted, int64_t item) {
  if (corrupted || counted_fct[from].count(item)) return;
  counted_fct[from][item] = true;
  if (ch > NUM_CH) return;
  int dir = 1 - from;
  pending_grants[dir].push_back({t + (ps_t)(h->cfg.delay_ns * 1000.0), ch == NUM_CH ? BC_INDEX : ch});
}

// QOS
int QosModel::slot_at(ps_t t) const {
  double slots = std::floor((double)(t - slot_origin) / slot_ps);
  int64_t s = (int64_t)slots + slot_at_origin;
  return (int)(((s % 64) + 64) % 64);
}

// Keys in order: credit not below zero, priority, credit, then round robin after the last sender.
int QosModel::winner(int slot) const {
  int best = -1;
  for (int n = 1; n <= NUM_CH; n++) {
    int c = (last + n + NUM_CH) % NUM_CH;  // round-robin order, so a full tie keeps the first
    if (!((schedule[c] >> slot) & 1)) continue;
    if (best < 0) {
      best = c;
      continue;
    }
    bool c_ok = credit[c] >= 0, b_ok = credit[best] >= 0;
    if (c_ok != b_ok) {
      if (c_ok) best = c;
      continue;
    }
    if (priority[c] != priority[best]) {
      if (priority[c] > priority[best]) best = c;
      continue;
    }
    if (credit[c] > credit[best]) best = c;
  }
  return best;
}

void Tlm::qos_frame(int from, int ch, ps_t t) {
  QosModel& q = qos[from];
  if (q.frames >= q.warmup) {
    int first = q.slot_at(t - (ps_t)q.latency_max_ps), second = q.slot_at(t - (ps_t)q.latency_min_ps);
    int want_first = q.winner(first), want_second = q.winner(second);
    q.judged++;
    if (first != second) q.two_slots++;
    if (ch != want_first && ch != want_second) {
      q.mismatches++;
      char credits[160];
      int at = 0;
      for (int c = 0; c < NUM_CH; c++)
        at += snprintf(credits + at, sizeof credits - at, " %" PRId64, q.credit[c]);
      report("%s QoS frame %" PRIu64 " went to ch %d, the rule gives ch %d in slot %d%s%s (last ch %d, credits%s)",
             dir_name(from), q.frames, ch, want_first, first, first != second ? " or the next slot's ch " : "",
             first != second ? std::to_string(want_second).c_str() : "", q.last, credits);
    }
  }
  for (int c = 0; c < NUM_CH; c++) {
    int64_t next = q.credit[c] + q.reservation[c] - (c == ch ? 64 : 0);
    q.credit[c] = std::max(-q.limit, std::min(q.limit, next));
  }
  q.last = ch;
  q.frames++;
  q.by_channel[ch]++;
}

// END OF TEST
uint64_t Tlm::owed() const {
  uint64_t count = 0;
  for (int dir = 0; dir < NUM_DUTS; dir++)
    for (int ch = 0; ch <= NUM_CH; ch++)
      for (auto& e : expected[dir][ch])
        if (!e.at_risk) count++;
  return count;
}

bool Tlm::all_delivered() const {
  if (owed()) return false;
  for (int dir = 0; dir < NUM_DUTS; dir++)
    for (int ch = 0; ch < NUM_CH; ch++)
      if (sink_open_valid[dir][ch]) return false;
  return true;
}

void Tlm::finish_check() {
  for (int dir = 0; dir < NUM_DUTS; dir++)
    for (int ch = 0; ch <= NUM_CH; ch++) {
      uint64_t missing = 0;
      for (auto& e : expected[dir][ch])
        if (!e.at_risk) missing++;
      if (missing)
        report("%s %s %d: %" PRIu64 " of %" PRIu64 " accepted packets never delivered", dir_name(dir),
               ch == BC_INDEX ? "broadcast" : "ch", ch == BC_INDEX ? 0 : ch, missing, accepted_packets[dir][ch]);
      if (ch < NUM_CH && sink_open_valid[dir][ch])
        report("%s ch %d: packet without TLAST at the end (%zu bytes)", dir_name(dir), ch,
               sink_open[dir][ch].bytes.size());
    }
}
