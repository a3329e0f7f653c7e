// Transmit-side line checker: lane words, beat assembly, frame format, CRCs and sequence numbers.
#include <cinttypes>
#include <algorithm>
#include <cstdarg>

#include "tb.h"

// CRC
uint16_t crc16_ccitt(const uint8_t* bytes, size_t count, uint16_t crc) {
  for (size_t i = 0; i < count; i++) {
    crc ^= (uint16_t)bytes[i] << 8;
    for (int b = 0; b < 8; b++) crc = (crc & 0x8000) ? (uint16_t)((crc << 1) ^ 0x1021) : (uint16_t)(crc << 1);
  }
  return crc;
}

uint8_t crc8_07(const uint8_t* bytes, size_t count, uint8_t crc) {
  for (size_t i = 0; i < count; i++) {
    crc ^= bytes[i];
    for (int b = 0; b < 8; b++) crc = (crc & 0x80) ? (uint8_t)((crc << 1) ^ 0x07) : (uint8_t)(crc << 1);
  }
  return crc;
}

static inline uint8_t byte_of(uint32_t word, int n) { return (word >> (8 * n)) & 0xFF; }

static int popcount4(int v) { return __builtin_popcount(v & 0xF); }

void LineChecker::report(const char* fmt, ...) {
  char buffer[768];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  errors++;
  char line_text[900];
  snprintf(line_text, sizeof line_text, "line %c->%c at %.3f us: %s", from ? 'B' : 'A', from ? 'A' : 'B',
           h->now / 1e6, buffer);
  if (messages.size() < 40) messages.push_back(line_text);
  if (errors <= 10) {
    fprintf(stderr, "ERROR %s\n", line_text);
    if (errors <= 3) dump_recent(stderr);
  }
}

void LineChecker::dump_recent(FILE* out) {
  fprintf(out, "  last core words on %c->%c, oldest first:\n", from ? 'B' : 'A', from ? 'A' : 'B');
  for (auto& text : recent) fprintf(out, "    %s\n", text.c_str());
}

// LANE LAYER
void LineChecker::lane_lost(int lane) {
  if (lane_state[lane] == LS_ACTIVE && ((mask >> lane) & 1)) {
    // Words up to the next marker beat cannot be placed in frames, so a clean resend of a
    // damaged frame may pass unseen there, and those frames are no longer followed.
    resync = true;
    unverifiable_damaged += damaged.size();
    damaged.clear();
    flush_open(B_UNPLACED);
    fstate = F_OUT;
    beat_known = false;
  }
}

void LineChecker::lane_silent(int lane) {
  fresh_in_init[lane] = false;
  if (lane_state[lane] == LS_OFF && lane_queue[lane].empty()) return;
  lane_lost(lane);
  lane_state[lane] = LS_OFF;
  lane_queue[lane].clear();
}

void LineChecker::lane_word(int lane, const LineWord& w) {
  words_total++;
  uint8_t b0 = byte_of(w.word, 0), b1 = byte_of(w.word, 1), b2 = byte_of(w.word, 2), b3 = byte_of(w.word, 3);
  if (w.k == 0x1 && b0 == code::KS_LANE) {
    switch (b1) {
      case code::LW_FILL:
        fill_words++;
        count(B_FILL);
        // FILL after INIT3 shows the lane ACTIVE, even outside the set where no core word follows.
        if (lane_state[lane] == LS_INIT && last_init[lane] == code::LW_INIT3) fresh_in_init[lane] = false;
        return;
      case code::LW_INIT1:
      case code::LW_INIT2:
      case code::LW_INIT3:
        count(B_LANE);
        if (b3 != lane) report("lane %d sends INIT word %08x with lane number %d", lane, w.word, b3);
        // A link reset can start while the lane is already in init after a plain loss.
        if ((b2 >> code::LW_FLAG_FRESH) & 1) {
          // Every lane of a set sends the flag, and the first of them restarts the link state. A
          // second link reset before any item leaves that state as it is, but the model must
          // still see the end restart, also when the lane goes back to INIT1 from a later INIT word.
          bool again = fresh_in_init[lane] && b1 == code::LW_INIT1 && last_init[lane] != code::LW_INIT1;
          if (!fresh_in_init[lane] || again) {
            if (!fresh_before_item) {
              fresh_start();
            } else {
              restart_line();
              tlm->fresh_again(from);
            }
          }
          fresh_in_init[lane] = true;
        } else if (lane_state[lane] != LS_INIT) {
          lane_lost(lane);
        }
        lane_state[lane] = LS_INIT;
        last_init[lane] = b1;
        lane_queue[lane].clear();
        return;
      case code::LW_STANDBY:
        // The lane stays ACTIVE until it has also received STANDBY and powered down, so a lane
        // set change can still take it back with a marker and no INIT.
        count(B_LANE);
        lane_lost(lane);
        lane_queue[lane].clear();
        standby_sent[lane] = true;
        return;
      default:
        count(B_LANE);
        if (lane_state[lane] != LS_OFF) report("lane %d: unknown lane word %08x", lane, w.word);
        return;
    }
  }
  // A lane stays ACTIVE until STANDBY has gone both ways, so a marker may still bring it back.
  if (lane_state[lane] == LS_OFF && standby_sent[lane] && w.k == 0x1 && b0 == code::KS_MARK) lane_state[lane] = LS_ACTIVE;
  if (lane_state[lane] == LS_OFF) {  // nothing decodable before init
    count(B_UNPLACED);
    return;
  }
  standby_sent[lane] = false;
  if (lane_state[lane] == LS_INIT) {
    if (last_init[lane] != code::LW_INIT3)
      report("lane %d: core word %08x k%x after INIT%d without INIT3", lane, w.word, w.k, last_init[lane] & 0xF);
    lane_state[lane] = LS_ACTIVE;
    fresh_in_init[lane] = false;
    if (!resync && mask == (1 << lane)) {
      beat_known = true;
      beat_words = beat_crc8 = beat_ends = 0;
    }
  }
  lane_queue[lane].push_back(w);
  assemble();
}

static bool is_marker(const LineWord& w) { return w.k == 0x1 && byte_of(w.word, 0) == code::KS_MARK; }

// Words are taken 4/N per lane of the active set per beat, and a marker beat changes the set.
void LineChecker::assemble() {
  for (;;) {
    if (mask == 0) {
      int lane = -1;
      for (int i = 0; i < NUM_LANES; i++)
        if (!lane_queue[i].empty()) {
          lane = i;
          break;
        }
      if (lane < 0) return;
      const LineWord& head = lane_queue[lane].front();
      mask = is_marker(head) ? byte_of(head.word, 1) & 0xF : 1 << lane;
      if (!mask) mask = 1 << lane;
      beat_known = true;
      beat_words = beat_crc8 = beat_ends = 0;
      continue;
    }

    // marker at the head of any lane of the set
    int marker_lane = -1;
    for (int i = 0; i < NUM_LANES; i++)
      if (((mask >> i) & 1) && !lane_queue[i].empty() && is_marker(lane_queue[i].front())) {
        marker_lane = i;
        break;
      }
    // With every lane of the set lost, the switch marker comes only on the lanes of the new set.
    bool set_live = false;
    for (int i = 0; i < NUM_LANES; i++) set_live |= ((mask >> i) & 1) && lane_state[i] == LS_ACTIVE;
    for (int i = 0; i < NUM_LANES && marker_lane < 0 && !set_live; i++) {
      if (lane_state[i] != LS_ACTIVE || lane_queue[i].empty() || !is_marker(lane_queue[i].front())) continue;
      int switch_mask = byte_of(lane_queue[i].front().word, 1) & 0xF;
      if (switch_mask != mask && ((switch_mask >> i) & 1)) marker_lane = i;
    }
    if (marker_lane >= 0) {
      uint32_t mw = lane_queue[marker_lane].front().word;
      // A lane that finished init just as the marker beat went out has its copy arrive late.
      if (mw == last_marker_word && !((last_marker_lanes >> marker_lane) & 1)) {
        lane_queue[marker_lane].pop_front();
        last_marker_lanes |= 1 << marker_lane;
        continue;
      }
      int new_mask = byte_of(mw, 1) & 0xF;
      int both = mask | new_mask;
      // A lane joining the set may still be finishing init, and its marker is then on its way.
      // A lane of the old set in init was lost, and its share of the marker is dropped.
      for (int i = 0; i < NUM_LANES; i++) {
        bool joining = ((new_mask >> i) & 1) && !((mask >> i) & 1) &&
                       (lane_state[i] == LS_INIT || (lane_state[i] == LS_OFF && standby_sent[i]));
        if (!((both >> i) & 1) || (lane_state[i] != LS_ACTIVE && !joining)) continue;
        if (lane_queue[i].empty()) return;  // wait for the other lanes
        const LineWord& head = lane_queue[i].front();
        if (!is_marker(head))
          report("marker %08x on lane %d but lane %d has %08x k%x in the same beat", mw, marker_lane, i, head.word,
                 head.k);
        else if (head.word != mw)
          report("lanes %d and %d carry different markers %08x and %08x", marker_lane, i, mw, head.word);
      }
      last_marker_word = mw;
      last_marker_lanes = 0;
      for (int i = 0; i < NUM_LANES; i++)
        if (((both >> i) & 1) && !lane_queue[i].empty() && is_marker(lane_queue[i].front())) {
          lane_queue[i].pop_front();
          count(B_MARKER);
          last_marker_lanes |= 1 << i;
        }
      marker(mw);
      if (new_mask) mask = new_mask;
      continue;
    }

    // stray words on lanes outside the set, and late copies of the last marker on lanes that
    // left the set with it
    for (int i = 0; i < NUM_LANES; i++)
      if (!((mask >> i) & 1)) {
        if (!lane_queue[i].empty() && lane_queue[i].front().word == last_marker_word &&
            is_marker(lane_queue[i].front()) && !((last_marker_lanes >> i) & 1)) {
          lane_queue[i].pop_front();
          last_marker_lanes |= 1 << i;
        }
        while (!lane_queue[i].empty() && !is_marker(lane_queue[i].front())) {
          const LineWord& head = lane_queue[i].front();
          if (!resync) report("lane %d outside the lane set %x sends core word %08x k%x", i, mask, head.word, head.k);
          lane_queue[i].pop_front();
          count(B_UNPLACED);
        }
      }

    // A lane of the set that has left ACTIVE has its share dropped until the next switch.
    int lanes = popcount4(mask);
    int share = lanes == 2 ? 2 : 1;
    int live = 0;
    for (int i = 0; i < NUM_LANES; i++) {
      if (!((mask >> i) & 1) || lane_state[i] != LS_ACTIVE) continue;
      live++;
      if ((int)lane_queue[i].size() < share) return;
    }
    if (live == 0) return;
    for (int i = 0; i < NUM_LANES; i++) {
      if (!((mask >> i) & 1) || lane_state[i] != LS_ACTIVE) continue;
      for (int n = 0; n < share; n++) {
        LineWord w = lane_queue[i].front();
        lane_queue[i].pop_front();
        if (resync) {
          resync_dropped++;
          count(B_UNPLACED);
        } else {
          core_word(w);
        }
      }
    }
  }
}

void LineChecker::marker(uint32_t word) {
  uint8_t b1 = byte_of(word, 1), b2 = byte_of(word, 2), b3 = byte_of(word, 3);
  int new_mask = b1 & 0xF;
  int members = popcount4(new_mask);
  if ((b1 >> 4) != code::MARK_TAG || b3 != (uint8_t)~b1 || !(members == 1 || members == 2 || members == 4))
    report("malformed lane marker %08x", word);
  if (marker_count >= 0 && !resync && b2 != (uint8_t)(marker_count + 1))
    report("marker count %d follows %d", b2, marker_count);
  if (beat_known && beat_words != 0) report("marker inside a beat, after %d words of it", beat_words);
  marker_count = b2;
  markers++;
  marker_seen = true;
  beats_since_marker = 0;
  words_since_marker = 0;
  // A marker that keeps the set can fall inside a frame. Once every lane of the set is back,
  // decoding resumes at the next frame start.
  if (resync && new_mask == mask) {
    bool whole = true;
    for (int i = 0; i < NUM_LANES; i++) whole &= !((mask >> i) & 1) || lane_state[i] == LS_ACTIVE;
    if (!whole) return;
    hunting = true;
  }
  if (resync) {
    jump_allowed = true;
    pol_unknown = true;
    // A failover switch may come with a marker beat inside a frame, so the rest of that frame
    // follows on the new set without its start and is dropped up to the next frame start.
    if (new_mask != mask) hunting = true;
  }
  resync = false;
  beat_known = true;
  beat_words = beat_crc8 = beat_ends = 0;
}

// LINK STATE
// A link reset of the sender restarts its lane set, marker count and framing. A second one
// before any item leaves the sequence state as the first left it.
void LineChecker::restart_line() {
  hunting = false;
  resync = false;
  // The lanes enter init up to a lane clock apart, so words still queued on the others are dropped.
  for (int i = 0; i < NUM_LANES; i++) {
    lane_queue[i].clear();
    if (lane_state[i] != LS_INIT) lane_state[i] = LS_OFF;
  }
  flush_open(B_UNPLACED);
  fstate = F_OUT;
  mask = 0;
  marker_count = -1;
  last_marker_word = 0;
  marker_seen = false;
}

void LineChecker::fresh_start() {
  fresh_starts++;
  fresh_before_item = true;
  restart_line();
  seq_started = true;
  pol = 0;
  last_abs = 0;
  max_abs = 0;
  after_retry = false;
  jump_allowed = false;
  pol_unknown = false;
  sent_items.clear();
  item_kind.clear();
  damaged.clear();
  last_sif_time = -1;
  item_since_sif = true;
  feedback_queue.clear();
  acked_bound = 0;
  tlm->link_fresh(from);
}

void LineChecker::feedback(int p, int s, ps_t arrival) {
  (void)p;
  feedback_queue.push_back({arrival, s});

  // Any ACK or NACK carries the receiver's snc_rx, so it proves every item up to it accepted.
  if (awaiting_ack.empty()) return;
  int64_t covered = -1;
  for (int64_t a = max_abs; a > max_abs - 128 && a >= 0; a--)
    if ((a & 0x7F) == s) {
      covered = a;
      break;
    }
  ps_t sent = arrival - (ps_t)(h->cfg.delay_ns * 1000.0);
  double period = h->dut[1 - from].clk.period_ps;
  for (size_t i = 0; i < awaiting_ack.size();) {
    if (awaiting_ack[i].first <= covered) {
      accept_delays.push_back({awaiting_ack[i].first, (sent - awaiting_ack[i].second) / period});
      awaiting_ack.erase(awaiting_ack.begin() + i);
    } else {
      i++;
    }
  }
}

// CORE WORDS
// A control inside a frame is outside its CRC. Damaged so that it still arrives as a known
// control with a bad CRC-8, it is counted and ignored, unless it is a RETRY, which discards the
// open frame, or an FCT, which is an error. A lane word is deleted in the lane. Any other
// damage makes the word invalid or a frame word, and the frame is lost.
static bool damages_frame(const LineWord& w) {
  if (!(w.k == 0x1 && byte_of(w.word, 0) == code::KS_SCW)) return true;
  if (w.received_err || w.received_k != 0x1) return true;
  uint8_t b0 = byte_of(w.received, 0);
  if (b0 == code::KS_LANE) return false;
  if (b0 != code::KS_SCW) return true;
  switch (byte_of(w.received, 1) >> 4) {
    case code::SCW_SIF:
    case code::SCW_ACK:
    case code::SCW_NACK:
    case code::SCW_FULL:
    case code::SCW_LREQ:
    case code::SCW_LACK:
    case code::SCW_LFAIL:
      return false;
    default:
      return true;
  }
}

void LineChecker::core_word(const LineWord& w) {
  if (on_core_word) on_core_word(w);
  uint8_t b[4];
  for (int n = 0; n < 4; n++) b[n] = byte_of(w.word, n);
  char text[96];
  snprintf(text, sizeof text, "%.4f us %08x k%x%s", w.time / 1e6, w.word, w.k, w.corrupted ? " corrupted" : "");
  recent.push_back(text);
  if (recent.size() > 24) recent.pop_front();

  bool is_null = w.k == 0x1 && b[0] == code::KS_FRM && b[1] == code::FRM_NULL;
  budget_core_word(w);
  if (w.corrupted && (fstate == F_DATA || fstate == F_BC) && open_damaged < 0 && damages_frame(w))
    open_damaged = w.time;
  if (!is_null) words_since_marker++;

  // beat rules
  if (beat_known) {
    if (w.k == 0x1 && b[0] == code::KS_SCW) beat_crc8++;
    if (w.k == 0x1 && (b[0] == code::KS_EDF || b[0] == code::KS_EBF)) beat_ends++;
    if (++beat_words == 4) {
      if (beat_crc8 > 1) report("beat holds %d CRC-8 words", beat_crc8);
      if (beat_ends > 1) report("beat holds %d frame ends", beat_ends);
      beat_words = beat_crc8 = beat_ends = 0;
      if (marker_seen && ++beats_since_marker > 256) {
        report("%" PRIu64 " beats without a marker beat", beats_since_marker);
        beats_since_marker = 0;
      }
    }
  }

  // After a resync on a marker that keeps the set, words up to the next frame start or RETRY
  // belong to a frame whose start was lost. Single-word controls are valid anywhere.
  if (hunting) {
    bool control = w.k == 0x1 && b[0] == code::KS_SCW;
    bool start = w.k == 0x1 && ((b[0] == code::KS_FRM && (b[1] == code::FRM_SDF || b[1] == code::FRM_SBF)) ||
                                (control && ((b[1] >> 4) == code::SCW_SIF || (b[1] >> 4) == code::SCW_RETRY)));
    if (start) hunting = false;
    if (!start && !control) {
      if (!is_null) resync_dropped++;
      return;
    }
  }

  if (w.k == 0x0) {
    switch (fstate) {
      case F_DATA:
        if (++frame_data_words > code::FRAME_MAX) report("data frame longer than %d data words", code::FRAME_MAX);
        crc_bytes.insert(crc_bytes.end(), b, b + 4);
        open.words.push_back(w.word);
        open.kflags.push_back(w.k);
        last_was_data = true;
        payload_words++;
        break;
      case F_BC:
        if (++frame_data_words > 2) report("broadcast frame with more than two data words");
        crc_bytes.insert(crc_bytes.end(), b, b + 4);
        open.words.push_back(w.word);
        open.kflags.push_back(w.k);
        break;
      case F_IDLE:
        if (++idle_words == 3) fstate = F_OUT;
        break;
      default:
        report("data word %08x outside a frame", w.word);
    }
    return;
  }
  if (w.k != 0x1) {
    report("illegal K flags %x on word %08x", w.k, w.word);
    return;
  }
  if (fstate == F_IDLE && b[0] != code::KS_SCW) {
    report("idle frame cut after %d LFSR words by %08x", idle_words, w.word);
    fstate = F_OUT;
  }

  switch (b[0]) {
    case code::KS_FRM:
      if (b[1] == code::FRM_NULL) {
        null_words++;
        if (b[2] || b[3]) report("malformed NULL %08x", w.word);
      } else if (b[1] == code::FRM_SDF || b[1] == code::FRM_SBF) {
        if (fstate == F_DATA || fstate == F_BC) report("frame start %08x inside an open frame", w.word);
        if (b[1] == code::FRM_SDF && (b[2] >= NUM_CH || b[3])) report("malformed SDF %08x", w.word);
        if (b[1] == code::FRM_SBF && (b[2] || b[3])) report("malformed SBF %08x", w.word);
        fstate = b[1] == code::FRM_SDF ? F_DATA : F_BC;
        open = FrameRecord();
        open.channel = b[2] & 7;
        open.broadcast = b[1] == code::FRM_SBF;
        open.words.push_back(w.word);
        open.kflags.push_back(w.k);
        open_time = w.time;
        open_damaged = w.corrupted ? w.time : -1;
        crc_bytes.assign(b, b + 4);
        frame_data_words = 0;
        last_was_data = false;
      } else if (b[1] == code::FRM_EOP) {
        int valid = b[2] & 7;
        if (fstate != F_DATA) report("EOP %08x outside a data frame", w.word);
        else if (!last_was_data) report("EOP %08x does not follow a data word", w.word);
        if (valid < 1 || valid > 4 || (b[2] & 0x78) || b[3]) report("malformed EOP %08x", w.word);
        crc_bytes.insert(crc_bytes.end(), b, b + 4);
        open.words.push_back(w.word);
        open.kflags.push_back(w.k);
        last_was_data = false;
      } else {
        report("unknown K28.0 word %08x", w.word);
      }
      break;

    case code::KS_EDF:
    case code::KS_EBF: {
      bool data = b[0] == code::KS_EDF;
      if (fstate != (data ? F_DATA : F_BC)) {
        report("%s %08x without its frame start", data ? "EDF" : "EBF", w.word);
        flush_open(B_UNPLACED);
        fstate = F_OUT;
        break;
      }
      if (data && frame_data_words == 0) report("data frame without data words");
      if (!data && frame_data_words != 2) report("broadcast frame with %d data words", frame_data_words);
      crc_bytes.push_back(b[0]);
      crc_bytes.push_back(b[1]);
      uint16_t crc = crc16_ccitt(crc_bytes.data(), crc_bytes.size());
      uint16_t got = (uint16_t)((b[2] << 8) | b[3]);
      if (crc != got) report("%s %08x carries CRC-16 %04x, expected %04x", data ? "EDF" : "EBF", w.word, got, crc);
      if (data) data_frames++;
      else bc_frames++;
      fstate = F_OUT;
      sequenced_item(b[1] >> 7, b[1] & 0x7F, w, data ? 0 : 1, &open);
      break;
    }

    case code::KS_SCW:
      scw(w);
      break;

    default:
      report("illegal K symbol %02x in byte 0 of %08x", b[0], w.word);
  }
}

void LineChecker::scw(const LineWord& w) {
  uint8_t b[4];
  for (int n = 0; n < 4; n++) b[n] = byte_of(w.word, n);
  uint8_t crc = crc8_07(b + 1, 2);
  if (crc != b[3]) {
    report("control word %08x carries CRC-8 %02x, expected %02x", w.word, b[3], crc);
    return;
  }
  int type = b[1] >> 4, arg = b[1] & 0xF, p = b[2] >> 7, s = b[2] & 0x7F;
  if ((type == code::SCW_SIF || type == code::SCW_ACK || type == code::SCW_NACK || type == code::SCW_FULL ||
       type == code::SCW_RETRY) &&
      arg != 0)
    report("control word %08x has a non-zero argument", w.word);
  ps_t arrival = w.time + (ps_t)(h->cfg.delay_ns * 1000.0);
  switch (type) {
    case code::SCW_SIF: {
      if (fstate != F_OUT) report("SIF inside an open frame");
      if (words_since_marker > 3) report("idle frame without a marker beat before it");
      fstate = F_IDLE;
      idle_words = 0;
      idle_frames++;
      if (seq_started && !jump_allowed && (p != pol || s != (int)(max_abs & 0x7F)))
        report("SIF(%d,%d) but the sender is at polarity %d, sequence %d", p, s, pol, (int)(max_abs & 0x7F));
      uint32_t interval = h->cfg.idle_interval_cycles;
      if (interval && !item_since_sif && last_sif_time >= 0) {
        double gap_cycles = (w.time - last_sif_time) / h->dut[from].clk.period_ps;
        // The line adds varying latency (packing, bond and lane FIFOs), so the spacing is
        // judged with 16 cycles of slack plus the time of a full lane TX FIFO (32 words), which
        // matters on slow lines where queued frame words delay the first SIF.
        double slack = 16.0 + 32.0 * 40.0 / h->cfg.line_gbps * 1000.0 / h->dut[from].clk.period_ps;
        if (gap_cycles + slack < interval)
          report("idle frames %.0f core cycles apart with nothing sequenced between, interval is %u", gap_cycles,
                 interval);
      }
      last_sif_time = w.time;
      item_since_sif = false;
      break;
    }
    case code::SCW_ACK:
      acks++;
      h->line[1 - from].feedback(p, s, arrival);
      break;
    case code::SCW_NACK:
      nacks++;
      h->line[1 - from].feedback(p, s, arrival);
      break;
    case code::SCW_FULL:
      fulls++;
      if (seq_started && !jump_allowed && (p != pol || s != (int)(max_abs & 0x7F)))
        report("FULL(%d,%d) but the sender is at polarity %d, sequence %d", p, s, pol, (int)(max_abs & 0x7F));
      break;
    case code::SCW_RETRY:
      retries++;
      if (s != 0) report("RETRY %08x with a non-zero sequence field", w.word);
      if (seq_started && !pol_unknown && p == pol) report("RETRY(%d) does not change the polarity", p);
      pol_unknown = false;
      if (words_since_marker > 1) report("RETRY without a marker beat right before it");
      pol = p;
      after_retry = true;
      flush_open(B_REPLAY);
      fstate = F_OUT;  // the open frame is cut off
      break;
    case code::SCW_FCT:
      if (arg > NUM_CH) report("FCT for channel %d", arg);
      fcts++;
      sequenced_item(p, s, w, 2, nullptr);
      break;
    case code::SCW_LREQ:
    case code::SCW_LACK:
    case code::SCW_LFAIL:
      if (arg == 0 || b[2]) report("malformed lane-set control %08x", w.word);
      break;
    default:
      report("unknown control type %x in %08x", type, w.word);
  }
}

// Sequenced items take consecutive numbers, and a replay after RETRY resends the stored items.
void LineChecker::sequenced_item(int p, int s, const LineWord& w, int kind, const FrameRecord* frame) {
  item_since_sif = true;
  if (!seq_started) {
    seq_started = true;
    pol = p;
    last_abs = s - 1;
    max_abs = s - 1;
  }
  if (pol_unknown) {
    pol = p;
    pol_unknown = false;
  }
  if (after_retry || jump_allowed) {
    // After a lost lane the stream resumes with new items or with a replay whose RETRY never
    // reached the line, so the number is placed in the window either way.
    after_retry = false;
    jump_allowed = false;
    if (p != pol) report("first item after RETRY(%d) has polarity %d", pol, p);
    int64_t found = -1;
    for (int64_t a = max_abs - code::WINDOW + 1; a <= max_abs + 64; a++)
      if (a > 0 && (a & 0x7F) == s) {
        found = a;
        break;
      }
    if (found < 0) {
      report("replay starts at sequence %d, outside the window ending at %d", s, (int)(max_abs & 0x7F));
      found = max_abs + 1;
    }
    last_abs = found - 1;
  } else {
    if (p != pol) report("item with polarity %d, sender polarity is %d", p, pol);
    // An ACK taken during a replay moves it past the items it freed.
    if (s != (int)((last_abs + 1) & 0x7F) && last_abs < max_abs) {
      int64_t covered = -1;
      for (auto& f : feedback_queue)
        if (f.first <= w.time)
          for (int64_t a = max_abs; a > max_abs - 128 && a >= 0; a--)
            if ((a & 0x7F) == f.second) {
              covered = std::max(covered, a);
              break;
            }
      for (int64_t a = last_abs + 2; a <= max_abs + 1; a++)
        if ((a & 0x7F) == s && a - 1 <= covered) {
          last_abs = a - 1;
          break;
        }
    }
    if (s != (int)((last_abs + 1) & 0x7F))
      report("sequence %d follows %d, expected %d", s, (int)(last_abs & 0x7F), (int)((last_abs + 1) & 0x7F));
  }
  int64_t abs_index = ++last_abs;
  ps_t start = frame ? open_time : w.time;
  bool fresh_item = abs_index > max_abs;
  if (kind == 0 && fresh_item) {
    budget[B_PAYLOAD] += open_budget_data;
    budget[B_FRAME] += open_budget_other;
  } else if (kind == 1 && fresh_item) {
    budget[B_BROADCAST] += open_budget_data + open_budget_other;
  } else if (kind == 2) {
    count(fresh_item ? B_FCT : B_REPLAY);
  } else {
    budget[B_REPLAY] += open_budget_data + open_budget_other;
  }
  open_budget_data = open_budget_other = 0;
  fresh_before_item = false;
  tlm->item_after_fresh(from);

  // damaged frames and the clean resend that repairs them
  if (frame) {
    auto hit = damaged.find(abs_index);
    if (open_damaged >= 0) {
      if (hit == damaged.end()) {
        damaged[abs_index] = open_damaged;
        damaged_frames++;
      }
    } else if (hit != damaged.end()) {
      double cycles = (w.time - hit->second) / h->dut[from].clk.period_ps;
      if (cycles > worst_resend_cycles) worst_resend_cycles = cycles;
      resent_damaged++;
      awaiting_ack.push_back({abs_index, hit->second + (ps_t)(h->cfg.delay_ns * 1000.0)});
      damaged.erase(hit);
    }
    open_damaged = -1;
  }

  FrameRecord record;
  if (frame) {
    record = *frame;
  } else {
    record.words.push_back(w.word & 0x0000FFFF);  // type and channel
    record.channel = (w.word >> 8) & 0xF;
  }

  if (abs_index > max_abs) {
    // window bound against the acknowledgements that had reached the sender
    while (!feedback_queue.empty() && feedback_queue.front().first <= start) {
      int fs = feedback_queue.front().second;
      feedback_queue.pop_front();
      for (int64_t a = max_abs; a > max_abs - 128 && a >= 0; a--)
        if ((a & 0x7F) == fs) {
          if (a > acked_bound) acked_bound = a;
          break;
        }
    }
    if (abs_index - acked_bound > code::WINDOW)
      report("new item %d leaves %" PRId64 " items unacknowledged, more than %d", s, abs_index - acked_bound,
             code::WINDOW);
    max_abs = abs_index;
    sent_items[abs_index] = record;
    item_kind[abs_index] = kind;
    if (kind == 0) {
      int words = 0;
      for (uint8_t k : record.kflags) words += k == 0;
      new_data_frames++;
      new_frames_by_channel[record.channel]++;
      if (record_starts) frame_starts.push_back({start, record.channel});
      tlm->new_data_frame(from, record.channel, words, start);
    } else if (kind == 1) {
      new_bc_frames++;
      tlm->new_bc_frame(from, start);
    } else {
      new_fcts++;
      if (record.channel <= NUM_CH) new_fcts_by_channel[record.channel]++;
      tlm->fct_on_line(from, record.channel, w.time, w.corrupted, abs_index);
    }
    while (!sent_items.empty() && sent_items.begin()->first < max_abs - 200) {
      item_kind.erase(sent_items.begin()->first);
      sent_items.erase(sent_items.begin());
    }
    return;
  }

  replayed_items++;
  auto it = sent_items.find(abs_index);
  if (it == sent_items.end()) {
    // first sighting of an item sent while its lane was lost
    sent_items[abs_index] = record;
    item_kind[abs_index] = kind;
    if (kind == 2) tlm->fct_on_line(from, record.channel, w.time, w.corrupted, abs_index);
    return;
  }
  if (item_kind[abs_index] != kind) {
    report("replayed item %d is of another kind than the original", s);
    return;
  }
  if (kind == 2) {
    if (it->second.channel != record.channel) report("replayed FCT %d names another channel", s);
    tlm->fct_on_line(from, it->second.channel, w.time, w.corrupted, abs_index);
  } else if (record.words != it->second.words || record.kflags != it->second.kflags) {
    report("replayed frame %d differs from the original (%zu words now, %zu then)", s, record.words.size(),
           it->second.words.size());
  }
}

// LINE-WORD BUDGET
// Words of a frame are held until its end decides whether they were new, replayed or cut.
void LineChecker::flush_open(BudgetClass c) {
  budget[c] += open_budget_data + open_budget_other;
  open_budget_data = open_budget_other = 0;
}

void LineChecker::budget_core_word(const LineWord& w) {
  uint8_t b0 = byte_of(w.word, 0), b1 = byte_of(w.word, 1);
  bool in_frame = fstate == F_DATA || fstate == F_BC;
  if (w.k == 0x0) {
    if (fstate == F_DATA) open_budget_data += budget_on;
    else if (fstate == F_BC) open_budget_other += budget_on;
    else count(fstate == F_IDLE ? B_IDLE : B_UNPLACED);
    return;
  }
  if (w.k != 0x1) return count(B_UNPLACED);
  switch (b0) {
    case code::KS_FRM:
      if (b1 == code::FRM_NULL) return count(B_NULL);
      if (b1 == code::FRM_SDF || b1 == code::FRM_SBF) {
        if (in_frame) flush_open(B_UNPLACED);
        open_budget_other += budget_on;
        return;
      }
      if (in_frame) open_budget_other += budget_on;
      else count(B_UNPLACED);
      return;
    case code::KS_EDF:
    case code::KS_EBF:
      if (in_frame) open_budget_other += budget_on;
      else count(B_UNPLACED);
      return;
    case code::KS_SCW: {
      uint8_t bytes[2] = {b1, byte_of(w.word, 2)};
      if (crc8_07(bytes, 2) != byte_of(w.word, 3)) return count(B_UNPLACED);
      switch (b1 >> 4) {
        case code::SCW_SIF: return count(B_IDLE);
        case code::SCW_ACK: return count(B_ACK);
        case code::SCW_NACK: return count(B_NACK);
        case code::SCW_FULL: return count(B_FULL);
        case code::SCW_RETRY: return count(B_RETRY);
        case code::SCW_FCT: return;  // counted as new or replayed with its sequence number
        case code::SCW_LREQ:
        case code::SCW_LACK:
        case code::SCW_LFAIL: return count(B_LANE_SET);
        default: return count(B_UNPLACED);
      }
    }
    default:
      return count(B_UNPLACED);
  }
}

void LineChecker::print_budget(FILE* out, double window_ns) const {
  static const char* names[B_CLASSES] = {
      "payload (data words of new data frames)", "SDF, EOP and EDF of new data frames", "broadcast frames",
      "replayed or cut frames and FCTs", "ACK", "NACK", "FCT", "FULL", "RETRY", "idle frames (SIF and LFSR words)",
      "LREQ, LACK, LFAIL", "lane markers", "NULL pads", "FILL (includes empty beats)", "INIT and STANDBY",
      "not placed (lane loss, resync, invalid)"};
  uint64_t total = 0;
  for (int c = 0; c < B_CLASSES; c++) total += budget[c];
  fprintf(out, "LINE BUDGET %c->%c over %.1f us: %" PRIu64 " lane word slots\n", from ? 'B' : 'A', from ? 'A' : 'B',
          window_ns / 1000.0, total);
  for (int c = 0; c < B_CLASSES; c++)
    fprintf(out, "  %-42s %9" PRIu64 "  %6.2f%%\n", names[c], budget[c], total ? 100.0 * budget[c] / total : 0.0);
  if (window_ns > 0)
    fprintf(out, "  payload words on the line: %.3f Gb/s\n", budget[B_PAYLOAD] * 32.0 / window_ns);
}
