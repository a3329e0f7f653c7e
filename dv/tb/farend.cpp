// Scripted far end: speaks the line protocol on lane 0 and judges both directions by the rules.
#include <cinttypes>
#include <cstdarg>

#include "farend.h"

static inline uint8_t byte_of(uint32_t word, int n) { return (word >> (8 * n)) & 0xFF; }

// WORD BUILDERS
FarWord far_data(uint32_t value) { return FarWord{value, 0, 0}; }

FarWord far_null() { return FarWord{code::KS_FRM, 1, 0}; }

FarWord far_control(int type, int arg, int pol, int seq) {
  uint8_t b[2] = {(uint8_t)((type << 4) | (arg & 0xF)), (uint8_t)((pol << 7) | (seq & 0x7F))};
  uint8_t crc = crc8_07(b, 2);
  return FarWord{(uint32_t)code::KS_SCW | (uint32_t)b[0] << 8 | (uint32_t)b[1] << 16 | (uint32_t)crc << 24, 1, 0};
}

FarWord far_bad_crc(FarWord w) {
  w.word ^= 0x5A000000u;
  return w;
}

static FarWord frame_word(uint8_t type, uint8_t arg) { return FarWord{code::KS_FRM | (uint32_t)type << 8 | (uint32_t)arg << 16, 1, 0}; }

static FarWord lane_word(uint8_t type, bool fresh) {
  return FarWord{code::KS_LANE | (uint32_t)type << 8 | (uint32_t)(fresh ? 1 : 0) << 16, 1, 0};
}

static bool is_scw(const FarWord& w) { return w.k == 1 && byte_of(w.word, 0) == code::KS_SCW; }
static bool is_end(const FarWord& w) {
  return w.k == 1 && (byte_of(w.word, 0) == code::KS_EDF || byte_of(w.word, 0) == code::KS_EBF);
}

FarEnd::FarEnd(Harness* harness) : h(harness) {
  h->line[0].on_core_word = [this](const LineWord& w) {
    rx_core.push_back({w.time + (ps_t)(h->cfg.delay_ns * 1000.0), w});
  };
}

void FarEnd::error(const char* fmt, ...) {
  char buffer[900];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  errors++;
  h->error("far end: %s", buffer);
}

// LANE
void FarEnd::tx_tick(FarWord out[2]) {
  for (int n = 0; n < 2; n++) {
    if (lane == L_INIT3 && init3_sent >= 8 && init3_seen) {
      lane = L_ACTIVE;
      link_up = true;
      fresh = false;
      if (!first_marker_sent) {
        // The first beat after init is a marker beat, so the receiver learns the lane set.
        first_marker_sent = true;
        std::deque<FarWord> held;
        held.swap(txq);
        marker();
        for (auto& w : held) txq.push_back(w);
      }
    }
    switch (lane) {
      case L_INIT1:
        out[n] = lane_word(code::LW_INIT1, fresh);
        break;
      case L_INIT2:
        out[n] = lane_word(code::LW_INIT2, fresh);
        break;
      case L_INIT3:
        out[n] = lane_word(code::LW_INIT3, fresh);
        init3_sent++;
        break;
      case L_ACTIVE:
        if (txq.empty() && !open_beat.empty()) close_beat();
        if (txq.empty()) {
          out[n] = lane_word(code::LW_FILL, false);
        } else {
          out[n] = txq.front();
          txq.pop_front();
        }
        break;
    }
  }
}

void FarEnd::rx_lane_word(uint32_t word, uint8_t k, uint8_t err, ps_t arrival) {
  rx_lane.push_back({arrival, FarWord{word, k, err}});
}

void FarEnd::poll() {
  ps_t now = h->now;
  while (!rx_lane.empty() && rx_lane.front().first <= now) {
    FarWord w = rx_lane.front().second;
    rx_lane.pop_front();
    bool lane_w = w.k == 1 && !w.err && byte_of(w.word, 0) == code::KS_LANE;
    uint8_t type = byte_of(w.word, 1);
    bool init = lane_w && (type == code::LW_INIT1 || type == code::LW_INIT2 || type == code::LW_INIT3);
    if (!init) {
      init_run = 0;
      continue;
    }
    bool fresh_flag = (byte_of(w.word, 2) >> code::LW_FLAG_FRESH) & 1;
    if (lane == L_ACTIVE) {
      if (type != code::LW_INIT1) continue;
      if (fresh_flag && link_up) fresh_seen++;
      lane = L_INIT1;
      init3_sent = 0;
      init3_seen = false;
      txq.clear();
      open_beat.clear();
      open_crc8 = open_ends = 0;
    }
    init_run++;
    if (lane == L_INIT1 && init_run >= 2) lane = L_INIT2;
    if (lane == L_INIT2 && (type == code::LW_INIT2 || type == code::LW_INIT3)) lane = L_INIT3;
    if (type == code::LW_INIT3) init3_seen = true;
    if (hold_init1 && lane != L_ACTIVE) lane = L_INIT1;
  }
  while (!rx_core.empty() && rx_core.front().first <= now) {
    LineWord w = rx_core.front().second;
    ps_t arrival = rx_core.front().first;
    rx_core.pop_front();
    core_word(w, arrival);
  }
  if (ack_pending && h->dut[0].cycles >= ack_at) {
    ack_pending = false;
    ack(p_rx, (int)(snc_rx & 0x7F));
  }
}

// TRANSMIT BEATS
void FarEnd::close_beat() {
  if (open_beat.empty()) return;
  while (open_beat.size() < 4) open_beat.push_back(far_null());
  for (auto& w : open_beat) txq.push_back(w);
  open_beat.clear();
  open_crc8 = open_ends = 0;
  if (++beats_since_marker >= 200) marker();
}

void FarEnd::flush() { close_beat(); }

void FarEnd::marker() {
  close_beat();
  uint8_t b1 = (uint8_t)(code::MARK_TAG << 4 | 0x1);
  txq.push_back(FarWord{code::KS_MARK | (uint32_t)b1 << 8 | (uint32_t)(uint8_t)marker_count << 16 |
                            (uint32_t)(uint8_t)~b1 << 24,
                        1, 0});
  marker_count++;
  beats_since_marker = 0;
}

// Every word is judged by the model of the instance's receive check as it is queued, in wire order.
static FarItem* current_item = nullptr;
static int64_t current_abs = 0;

struct ModelFrame {
  bool open = false, bc = false;
  std::vector<uint8_t> bytes;
  int idle_left = 0;
};
static ModelFrame model_frame;

void FarEnd::put(FarWord w) {
  if (!rewrite) return put_word(w);
  for (const FarWord& out : rewrite(w)) put_word(out);
}

void FarEnd::put_word(FarWord w) {
  if ((is_scw(w) && open_crc8) || (is_end(w) && open_ends)) close_beat();
  open_beat.push_back(w);
  open_crc8 += is_scw(w);
  open_ends += is_end(w);
  model_word(w);
  if (open_beat.size() == 4) close_beat();
}

void FarEnd::model_word(const FarWord& w) {
  uint8_t b[4];
  for (int n = 0; n < 4; n++) b[n] = byte_of(w.word, n);
  ModelFrame& m = model_frame;
  auto model_error = [&](const char* why) {
    (void)why;
    if (!model_recovering) {
      model_nacks++;
      model_p ^= 1;
      model_recovering = true;
    }
  };
  if (w.err || (w.k != 0 && w.k != 1)) {
    if (m.open) {
      m.open = false;
      model_error("invalid word in a frame");
    }
  } else if (w.k == 0) {
    if (m.open) m.bytes.insert(m.bytes.end(), b, b + 4);
    else if (m.idle_left > 0) m.idle_left--;
    else model_error("data word outside a frame");
  } else if (b[0] == code::KS_FRM) {
    if (b[1] == code::FRM_SDF || b[1] == code::FRM_SBF) {
      if (m.open) model_error("frame start in a frame");
      m.open = true;
      m.bc = b[1] == code::FRM_SBF;
      m.bytes.assign(b, b + 4);
    } else if (b[1] == code::FRM_EOP && m.open) {
      int valid = b[2] & 7;
      if (valid < 1 || valid > 4) {
        m.open = false;
        model_error("EOP count outside 1 to 4");
      } else {
        m.bytes.insert(m.bytes.end(), b, b + 4);
      }
    }
  } else if (b[0] == code::KS_EDF || b[0] == code::KS_EBF) {
    if (!m.open || m.bc != (b[0] == code::KS_EBF)) {
      m.open = false;
      model_error("frame end without its start");
    } else {
      m.open = false;
      m.bytes.push_back(b[0]);
      m.bytes.push_back(b[1]);
      uint16_t crc = crc16_ccitt(m.bytes.data(), m.bytes.size());
      model_item(current_abs, b[1] >> 7, b[1] & 0x7F, crc == (uint16_t)(b[2] << 8 | b[3]), current_item);
    }
  } else if (b[0] == code::KS_SCW) {
    bool crc_ok = crc8_07(b + 1, 2) == b[3];
    int type = b[1] >> 4;
    if (type == code::SCW_RETRY) m.open = false;
    if (type == code::SCW_FCT) {
      int64_t abs = current_abs;
      FarItem* it = current_item;
      for (int64_t a = snc_tx; !it && a > snc_tx - 128 && a >= 1; a--)
        if ((a & 0x7F) == (b[2] & 0x7F) && store.count(a)) {
          abs = a;
          it = &store[a];
        }
      model_item(abs, b[2] >> 7, b[2] & 0x7F, crc_ok, it);
    }
    else model_control(type, b[2] >> 7, b[2] & 0x7F, crc_ok);
    if (type == code::SCW_SIF && crc_ok) m.idle_left = 3;
  }
}

// Queued as one beat exactly as given, so the beat rules are not applied.
void FarEnd::beat(std::initializer_list<FarWord> words) {
  close_beat();
  for (auto& w : words) {
    open_beat.push_back(w);
    model_word(w);
  }
  close_beat();
}

void FarEnd::model_control(int type, int pol, int seq, bool crc_ok) {
  if (!crc_ok) return;
  if (type == code::SCW_RETRY) {
    model_p = pol;
    model_recovering = false;
    return;
  }
  if (type != code::SCW_FULL && type != code::SCW_SIF) return;
  if (model_recovering && pol == model_p) model_recovering = false;
  if (pol != model_p) return;
  int d = (seq - (int)(model_snc & 0x7F)) & 0x7F;
  if (d >= 1 && d <= 65 && !model_recovering) {
    model_gaps++;
    model_nacks++;
    model_p ^= 1;
    model_recovering = true;
  }
}

void FarEnd::model_item(int64_t abs, int pol, int seq, bool crc_ok, FarItem* it) {
  if (model_recovering && crc_ok && pol == model_p) model_recovering = false;
  auto fail = [&] {
    if (!model_recovering) {
      model_nacks++;
      model_p ^= 1;
      model_recovering = true;
    }
  };
  if (!crc_ok) return fail();
  if (pol != model_p) {
    model_stale++;
    return;
  }
  int d = (seq - (int)(model_snc & 0x7F)) & 0x7F;
  if (d == 1) {
    model_snc++;
    model_accepted++;
    if (!it || abs <= 0) return;
    if (it->delivered) error("item %" PRId64 " accepted twice by the model", abs);
    it->delivered = true;
    if (it->kind == 2) {
      h->tlm.fct_on_line(1, it->channel, h->now, false, item_id_base + abs);
    } else {
      int index = it->kind == 1 ? BC_INDEX : it->channel;
      for (auto& p : it->completes) {
        ExpectedPacket e;
        e.packet = p;
        e.accepted_at = h->now;
        h->tlm.expected[1][index].push_back(e);
        h->tlm.accepted_packets[1][index]++;
      }
    }
  } else if (d >= 2 && d <= 65) {
    model_gaps++;
    fail();
  } else {
    model_duplicates++;
  }
}

// ITEMS
int64_t FarEnd::item(FarItem it, int pol, int seq, bool bad_crc) {
  int64_t abs = -1;
  // An item is filed under its absolute number when the sequence matches a stored or next one.
  for (int64_t a = snc_tx + 1; a >= snc_tx - 127 && a >= 1; a--)
    if ((a & 0x7F) == seq) {
      abs = a;
      break;
    }
  if (abs == snc_tx + 1) {
    snc_tx = abs;
    store[abs] = it;
  }
  FarItem* kept = nullptr;
  if (abs > 0 && store.count(abs)) kept = &store[abs];
  current_item = kept;
  current_abs = abs;
  if (it.kind == 2) {
    FarWord w = far_control(code::SCW_FCT, it.channel, pol, seq);
    put(bad_crc ? far_bad_crc(w) : w);
  } else {
    std::vector<uint8_t> bytes;
    FarWord start = it.kind == 0 ? frame_word(code::FRM_SDF, (uint8_t)it.channel) : frame_word(code::FRM_SBF, 0);
    auto add = [&](const FarWord& w) {
      for (int n = 0; n < 4; n++) bytes.push_back(byte_of(w.word, n));
      put(w);
    };
    add(start);
    for (auto& w : it.body) add(w);
    uint8_t b0 = it.kind == 0 ? code::KS_EDF : code::KS_EBF, b1 = (uint8_t)(pol << 7 | (seq & 0x7F));
    bytes.push_back(b0);
    bytes.push_back(b1);
    uint16_t crc = crc16_ccitt(bytes.data(), bytes.size());
    if (bad_crc) crc ^= 0x0101;
    put(FarWord{(uint32_t)b0 | (uint32_t)b1 << 8 | (uint32_t)(crc >> 8) << 16 | (uint32_t)(crc & 0xFF) << 24, 1, 0});
  }
  current_item = nullptr;
  current_abs = 0;
  return abs;
}

int64_t FarEnd::fct(int channel, bool bad_crc) {
  FarItem it;
  it.kind = 2;
  it.channel = channel;
  return item(it, p_tx, (int)((snc_tx + 1) & 0x7F), bad_crc);
}

FarWord FarEnd::new_fct(int channel) {
  FarItem it;
  it.kind = 2;
  it.channel = channel;
  store[++snc_tx] = it;
  return far_control(code::SCW_FCT, channel, p_tx, (int)(snc_tx & 0x7F));
}

void FarEnd::grant(int channel, int tokens) {
  for (int n = 0; n < tokens; n++) fct(channel);
}

int FarEnd::packet(int channel, int bytes, bool user) {
  Packet p;
  p.id = h->tlm.next_id++;
  p.user = user;
  for (int n = 0; n < bytes; n++) p.bytes.push_back((uint8_t)h->rng());
  auto& packets = pending_packets[channel];
  int index = (int)packets.size();
  packets.push_back(p);
  auto& words = pending_words[channel];
  for (int n = 0; n < bytes; n += 4) {
    uint32_t value = 0;
    for (int b = 0; b < 4 && n + b < bytes; b++) value |= (uint32_t)p.bytes[n + b] << (8 * b);
    words.push_back({far_data(value), -1});
  }
  int valid = bytes - 4 * ((bytes - 1) / 4);
  words.push_back({frame_word(code::FRM_EOP, (uint8_t)((user ? 0x80 : 0) | valid)), index});
  return index;
}

int64_t FarEnd::frame(int channel, int max_words, bool bad_crc) {
  auto& words = pending_words[channel];
  int limit = max_words;
  if (check_credit && credit[channel] < limit) limit = (int)credit[channel];
  if (limit <= 0 || words.empty()) {
    error("no data frame on ch %d: %d words queued, credit %" PRId64, channel, (int)words.size(), credit[channel]);
    return -1;
  }
  FarItem it;
  it.kind = 0;
  it.channel = channel;
  int data = 0;
  while (!words.empty() && (data < limit || words.front().first.k == 1)) {
    auto entry = words.front();
    words.pop_front();
    it.body.push_back(entry.first);
    if (entry.first.k == 0) data++;
    if (entry.second >= 0) it.completes.push_back(pending_packets[channel][entry.second]);
  }
  credit[channel] -= data;
  return item(it, p_tx, (int)((snc_tx + 1) & 0x7F), bad_crc);
}

void FarEnd::send_all(int channel, int max_words) {
  while (!pending_words[channel].empty())
    if (frame(channel, max_words) < 0) return;
}

int64_t FarEnd::broadcast(uint64_t message) {
  if (check_credit && credit[BC_INDEX] < 1) {
    error("no broadcast credit");
    return -1;
  }
  credit[BC_INDEX]--;
  FarItem it;
  it.kind = 1;
  it.body.push_back(far_data((uint32_t)message));
  it.body.push_back(far_data((uint32_t)(message >> 32)));
  Packet p;
  for (int b = 0; b < 8; b++) p.bytes.push_back((uint8_t)(message >> (8 * b)));
  it.completes.push_back(p);
  return item(it, p_tx, (int)((snc_tx + 1) & 0x7F));
}

void FarEnd::retry(bool with_marker) {
  p_tx ^= 1;
  if (with_marker) marker();
  put(far_control(code::SCW_RETRY, 0, p_tx, 0));
}

void FarEnd::replay(int64_t from) {
  for (int64_t a = from; a <= snc_tx; a++) {
    auto it = store.find(a);
    if (it == store.end()) continue;
    FarItem copy = it->second;
    item(copy, p_tx, (int)(a & 0x7F));
  }
}

void FarEnd::sif(int pol, int seq) {
  marker();
  put(far_control(code::SCW_SIF, 0, pol < 0 ? p_tx : pol, seq < 0 ? (int)(snc_tx & 0x7F) : seq));
  for (int n = 0; n < 3; n++) put(far_data(0x1234567u * (n + 1)));
}

// RECEIVE
void FarEnd::core_word(const LineWord& w, ps_t arrival) {
  uint8_t b[4];
  for (int n = 0; n < 4; n++) b[n] = byte_of(w.word, n);
  FarEvent e;
  e.sent = w.time;
  e.arrival = arrival;
  e.cycle = h->dut[0].cycles;
  auto bad = [&] {
    e.kind = FarEvent::BAD;
    events.push_back(e);
    rstate = R_OUT;
  };
  if (w.k == 0) {
    if (rstate == R_DATA || rstate == R_BC) {
      crc_bytes.insert(crc_bytes.end(), b, b + 4);
      frame_words.push_back(w.word);
      frame_k.push_back(0);
    } else if (rstate == R_IDLE) {
      if (--idle_left == 0) rstate = R_OUT;
    } else {
      bad();
    }
    return;
  }
  if (w.k != 1) return bad();
  switch (b[0]) {
    case code::KS_FRM:
      if (b[1] == code::FRM_SDF || b[1] == code::FRM_SBF) {
        rstate = b[1] == code::FRM_SDF ? R_DATA : R_BC;
        frame_channel = b[2] & 7;
        frame_start_cycle = h->dut[0].cycles;
        crc_bytes.assign(b, b + 4);
        frame_words.clear();
        frame_k.clear();
      } else if (b[1] == code::FRM_EOP) {
        crc_bytes.insert(crc_bytes.end(), b, b + 4);
        frame_words.push_back(w.word);
        frame_k.push_back(1);
      }
      return;
    case code::KS_EDF:
    case code::KS_EBF: {
      bool data = b[0] == code::KS_EDF;
      if (rstate != (data ? R_DATA : R_BC)) return bad();
      crc_bytes.push_back(b[0]);
      crc_bytes.push_back(b[1]);
      e.crc_ok = crc16_ccitt(crc_bytes.data(), crc_bytes.size()) == (uint16_t)(b[2] << 8 | b[3]);
      e.kind = data ? FarEvent::DATA : FarEvent::BC;
      e.pol = b[1] >> 7;
      e.seq = b[1] & 0x7F;
      e.channel = data ? frame_channel : BC_INDEX;
      e.start_cycle = frame_start_cycle;
      for (uint8_t k : frame_k) e.data_words += k == 0;
      rstate = R_OUT;
      rx_item(e);
      events.push_back(e);
      return;
    }
    case code::KS_SCW:
      break;
    default:
      return bad();
  }
  if (crc8_07(b + 1, 2) != b[3]) return bad();
  int type = b[1] >> 4;
  e.pol = b[2] >> 7;
  e.seq = b[2] & 0x7F;
  e.channel = b[1] & 0xF;
  switch (type) {
    case code::SCW_SIF:
      e.kind = FarEvent::SIF;
      rstate = R_IDLE;
      idle_left = 3;
      break;
    case code::SCW_ACK:
    case code::SCW_NACK: {
      e.kind = type == code::SCW_ACK ? FarEvent::ACK : FarEvent::NACK;
      int64_t abs = -1;
      if (e.pol == p_tx)
        for (int64_t a = acked; a <= snc_tx; a++)
          if ((a & 0x7F) == e.seq) abs = a;
      if (abs >= 0) {
        acked = abs;
        if (e.kind == FarEvent::NACK && auto_retry) {
          retry();
          replay(acked + 1);
        }
      }
      break;
    }
    case code::SCW_FULL:
      e.kind = FarEvent::FULL;
      if (recovering && e.pol == p_rx) recovering = false;
      if (e.pol == p_rx && e.seq == (int)(snc_rx & 0x7F)) schedule_ack();
      break;
    case code::SCW_RETRY:
      e.kind = FarEvent::RETRY;
      if (rx_open()) cut_frames++;
      p_rx = e.pol;
      recovering = false;
      rstate = R_OUT;
      break;
    case code::SCW_FCT:
      e.kind = FarEvent::FCT;
      rx_item(e);
      break;
    default:
      e.kind = FarEvent::LANE_SET;
  }
  events.push_back(e);
}

void FarEnd::schedule_ack() {
  if (!auto_ack || ack_pending) return;
  ack_pending = true;
  ack_at = h->dut[0].cycles + ack_delay;
}

// The far end's own receive check, by the same rules as the instance's.
void FarEnd::rx_item(FarEvent& e) {
  if (recovering && e.crc_ok && e.pol == p_rx) recovering = false;
  auto fail = [&] {
    if (!recovering && auto_nack) {
      nack(p_rx, (int)(snc_rx & 0x7F));
      p_rx ^= 1;
      recovering = true;
    }
  };
  if (!e.crc_ok) return fail();
  if (e.pol != p_rx) {
    e.verdict = FarEvent::STALE;
    return;
  }
  int d = (e.seq - (int)(snc_rx & 0x7F)) & 0x7F;
  if (d >= 2 && d <= 65) {
    e.verdict = FarEvent::GAP;
    return fail();
  }
  schedule_ack();
  if (d != 1) {
    e.verdict = FarEvent::DUPLICATE;
    return;
  }
  e.verdict = FarEvent::NEW;
  snc_rx++;
  if (e.kind == FarEvent::FCT) {
    if (e.channel <= NUM_CH) credit[e.channel == NUM_CH ? BC_INDEX : e.channel] +=
        e.channel == NUM_CH ? code::BC_TOKEN_MSGS : code::TOKEN_WORDS;
    return;
  }
  if (e.kind == FarEvent::BC) {
    Packet p;
    for (int n = 0; n < 2 && n < (int)frame_words.size(); n++)
      for (int b = 0; b < 4; b++) p.bytes.push_back(byte_of(frame_words[n], b));
    h->tlm.receive(0, BC_INDEX, p);
    return;
  }
  int ch = e.channel;
  std::vector<uint8_t>& bytes = assembling[ch];
  for (size_t n = 0; n < frame_words.size(); n++) {
    uint32_t word = frame_words[n];
    if (frame_k[n] == 0) {
      for (int b = 0; b < 4; b++) bytes.push_back(byte_of(word, b));
      continue;
    }
    int valid = byte_of(word, 2) & 7;
    if (valid >= 1 && valid <= 4 && bytes.size() >= 4) bytes.resize(bytes.size() - 4 + valid);
    Packet p;
    p.bytes = bytes;
    p.user = (byte_of(word, 2) >> 7) & 1;
    bytes.clear();
    h->tlm.receive(0, ch, p);
  }
  taken_words[ch] += e.data_words;
  taken_since_grant[ch] += e.data_words;
  while (auto_credit && taken_since_grant[ch] >= (uint64_t)code::TOKEN_WORDS) {
    taken_since_grant[ch] -= code::TOKEN_WORDS;
    fct(ch);
  }
}

// SCRIPT QUERIES
const FarEvent* FarEnd::find(size_t from, uint32_t kinds, size_t* index) const {
  for (size_t n = from; n < events.size(); n++)
    if ((kinds >> events[n].kind) & 1) {
      if (index) *index = n;
      return &events[n];
    }
  return nullptr;
}

size_t FarEnd::count(size_t from, uint32_t kinds) const {
  size_t total = 0;
  for (size_t n = from; n < events.size(); n++) total += (kinds >> events[n].kind) & 1;
  return total;
}

const FarEvent* FarEnd::wait(size_t from, uint32_t kinds, uint64_t cycles, const char* what, size_t* index) {
  const FarEvent* e = nullptr;
  size_t at = 0;
  uint64_t end = h->dut[0].cycles + cycles;
  while (!(e = find(from, kinds, &at))) {
    if (h->dut[0].cycles >= end) {
      error("%s: nothing within %" PRIu64 " core cycles", what, cycles);
      return nullptr;
    }
    if (!h->run_cycles(1)) return nullptr;
  }
  if (index) *index = at;
  return e;
}

static const char* kind_name(int kind) {
  static const char* names[] = {"ACK", "NACK", "FULL", "RETRY", "SIF", "FCT", "DATA", "BC", "LANE_SET", "BAD"};
  return names[kind];
}

bool FarEnd::expect(size_t from, FarEvent::Kind kind, int pol, int seq, uint64_t cycles, const char* what,
                    size_t* index) {
  const FarEvent* e = wait(from, EV(kind), cycles, what, index);
  if (!e) return false;
  if ((pol >= 0 && e->pol != pol) || (seq >= 0 && e->seq != seq)) {
    error("%s: %s(%d, %d) where %s(%d, %d) is expected", what, kind_name(kind), e->pol, e->seq, kind_name(kind), pol,
          seq);
    return false;
  }
  return true;
}

bool FarEnd::reach(size_t from, FarEvent::Kind kind, int pol, int seq, uint64_t cycles, const char* what,
                   size_t* index) {
  auto match = [&](size_t* at) {
    for (size_t n = from; n < events.size(); n++)
      if (events[n].kind == kind && events[n].pol == pol && events[n].seq == seq) {
        *at = n;
        return true;
      }
    return false;
  };
  size_t at = 0;
  uint64_t end = h->dut[0].cycles + cycles;
  while (!match(&at)) {
    if (h->dut[0].cycles >= end) {
      error("%s: no %s(%d, %d) within %" PRIu64 " core cycles", what, kind_name(kind), pol, seq, cycles);
      return false;
    }
    if (!h->run_cycles(1)) return false;
  }
  if (index) *index = at;
  return true;
}
