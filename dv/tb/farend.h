// Scripted far end on lane 0: lane init, beats, frames, controls and a receive check of its own.
#pragma once

#include <initializer_list>

#include "tb.h"

struct FarWord {
  uint32_t word = code::KS_FRM;
  uint8_t k = 1;
  uint8_t err = 0;  // per-byte code-error flags
};

// WORD BUILDERS
FarWord far_data(uint32_t value);
FarWord far_null();
FarWord far_control(int type, int arg, int pol, int seq);  // K28.2 word with its CRC-8
FarWord far_bad_crc(FarWord w);                            // CRC-8 or CRC-16 byte flipped

// What the instance sent, decoded at the far end in wire order.
struct FarEvent {
  enum Kind { ACK, NACK, FULL, RETRY, SIF, FCT, DATA, BC, LANE_SET, BAD };
  Kind kind = BAD;
  int pol = 0, seq = 0;
  int channel = 0;  // FCT and DATA
  int data_words = 0;
  bool crc_ok = true;
  enum Verdict { NONE, NEW, DUPLICATE, STALE, GAP } verdict = NONE;
  ps_t sent = 0, arrival = 0;
  uint64_t cycle = 0;        // core cycle of the instance at arrival
  uint64_t start_cycle = 0;  // same, for the frame start
};

constexpr uint32_t EV(FarEvent::Kind k) { return 1u << k; }
constexpr uint32_t EV_FEEDBACK = (1u << FarEvent::ACK) | (1u << FarEvent::NACK);
constexpr uint32_t EV_ITEMS = (1u << FarEvent::FCT) | (1u << FarEvent::DATA) | (1u << FarEvent::BC);

// One sequenced item of the far end, kept for replays.
struct FarItem {
  int kind = 0;  // 0 data, 1 broadcast, 2 FCT
  int channel = 0;
  std::vector<FarWord> body;      // data and EOP words
  std::vector<Packet> completes;  // packets whose last word is in this frame
  bool delivered = false;         // accepted once by the instance
};

class FarEnd {
 public:
  explicit FarEnd(Harness* harness);
  Harness* h;
  uint64_t errors = 0;

  // options
  bool auto_ack = true;    // ACK the instance's items after ack_delay cycles
  bool auto_nack = true;   // NACK errors in the instance's stream
  bool auto_retry = true;  // replay on a valid NACK
  bool auto_credit = false;  // grant a token per 64 words taken from the instance
  bool check_credit = true;  // refuse to send data beyond the instance's grants
  int ack_delay = 8;
  bool fresh = true;  // fresh flag in INIT words until the lane is first ACTIVE
  bool hold_init1 = false;  // lane init never passes INIT1

  // LANE
  enum LaneState { L_INIT1, L_INIT2, L_INIT3, L_ACTIVE } lane = L_INIT1;
  bool link_up = false;
  uint64_t fresh_seen = 0;  // INIT words with the fresh flag after link up
  void tx_tick(FarWord out[2]);
  void rx_lane_word(uint32_t word, uint8_t k, uint8_t err, ps_t arrival);
  void poll();

  // SENDING
  void put(FarWord w);              // into the open beat, keeping the beat rules
  // While set, every word given to put() is queued as the words it returns instead. A frame's
  // CRC-16 is formed before its words reach put(), so a damaged word breaks it as on the line.
  std::function<std::vector<FarWord>(const FarWord&)> rewrite;
  void beat(std::initializer_list<FarWord> words);  // one beat exactly as given, NULL padded
  void flush();                     // close the open beat with NULL pads
  void marker();                    // a marker beat
  size_t queued() const { return txq.size() + open_beat.size(); }

  // sender state
  int64_t snc_tx = 0, acked = 0;  // absolute item numbers
  int p_tx = 0;
  std::map<int64_t, FarItem> store;
  int64_t item(FarItem it, int pol, int seq, bool bad_crc = false);  // one item as given
  int64_t fct(int channel, bool bad_crc = false);                    // next FCT
  FarWord new_fct(int channel);  // next FCT as a word for beat(), filed as an item
  void grant(int channel, int tokens);
  int packet(int channel, int bytes, bool user = false);  // queue a packet on a channel
  int64_t frame(int channel, int max_words = code::FRAME_MAX, bool bad_crc = false);
  int64_t broadcast(uint64_t message);
  void send_all(int channel, int max_words = code::FRAME_MAX);  // frames until the channel is empty
  size_t waiting(int channel) { return pending_words[channel].size(); }
  void retry(bool with_marker = true);  // toggle p_tx and send RETRY
  void replay(int64_t from);            // resend items from..snc_tx with p_tx
  void ack(int pol, int seq) {
    put(far_control(code::SCW_ACK, 0, pol, seq));
    last_ack = seq;
  }
  int last_ack = -1;  // sequence of the last ACK sent
  void nack(int pol, int seq) { put(far_control(code::SCW_NACK, 0, pol, seq)); }
  void full() { put(far_control(code::SCW_FULL, 0, p_tx, (int)(snc_tx & 0x7F))); }
  void sif(int pol = -1, int seq = -1);  // p_tx and snc_tx unless given

  // credit granted by the instance, words (messages for broadcast)
  int64_t credit[NUM_CH + 1] = {};

  // model of the instance's receive check, advanced in wire order as words are queued
  int model_p = 0;
  int64_t model_snc = 0;
  bool model_recovering = false;
  uint64_t model_nacks = 0, model_stale = 0, model_duplicates = 0, model_gaps = 0, model_accepted = 0;

  // RECEIVING
  std::vector<FarEvent> events;
  int64_t snc_rx = 0;  // absolute
  int p_rx = 0;
  bool recovering = false;
  uint64_t taken_words[NUM_CH] = {};
  uint64_t cut_frames = 0;  // frames of the instance cut by its RETRY
  bool rx_open() const { return rstate == R_DATA || rstate == R_BC; }
  size_t mark() const { return events.size(); }
  const FarEvent* find(size_t from, uint32_t kinds, size_t* index = nullptr) const;
  const FarEvent* wait(size_t from, uint32_t kinds, uint64_t cycles, const char* what, size_t* index = nullptr);
  size_t count(size_t from, uint32_t kinds) const;
  bool expect(size_t from, FarEvent::Kind kind, int pol, int seq, uint64_t cycles, const char* what,
              size_t* index = nullptr);
  bool reach(size_t from, FarEvent::Kind kind, int pol, int seq, uint64_t cycles, const char* what,
             size_t* index = nullptr);  // skips events of the kind with other fields
  void error(const char* fmt, ...);

 private:
  // lane
  int init_run = 0, init3_sent = 0;
  bool init3_seen = false;
  std::deque<std::pair<ps_t, FarWord>> rx_lane;
  std::deque<std::pair<ps_t, LineWord>> rx_core;
  bool first_marker_sent = false;
  int marker_count = 0;
  uint64_t beats_since_marker = 0;
  // transmit
  std::deque<FarWord> txq;
  std::vector<FarWord> open_beat;
  int open_crc8 = 0, open_ends = 0;
  void close_beat();
  void put_word(FarWord w);
  void model_word(const FarWord& w);
  void model_item(int64_t abs, int pol, int seq, bool crc_ok, FarItem* it);
  void model_control(int type, int pol, int seq, bool crc_ok);
  std::map<int, std::deque<std::pair<FarWord, int>>> pending_words;  // by channel, word and packet index
  std::map<int, std::vector<Packet>> pending_packets;
  int64_t item_id_base = 1000000;
  // receive
  void core_word(const LineWord& w, ps_t arrival);
  void rx_item(FarEvent& e);
  void schedule_ack();
  bool ack_pending = false;
  uint64_t ack_at = 0;
  enum { R_OUT, R_DATA, R_BC, R_IDLE } rstate = R_OUT;
  std::vector<uint8_t> crc_bytes;
  std::vector<uint32_t> frame_words;
  std::vector<uint8_t> frame_k;
  int frame_channel = 0, idle_left = 0;
  uint64_t frame_start_cycle = 0;
  std::vector<uint8_t> assembling[NUM_CH];
  uint64_t taken_since_grant[NUM_CH] = {};
};
