// Unit testbench of the transmit framer with behavioural neighbours and its own line decoder.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vysl_txfrm.h"
#include "verilated.h"

// LINE CODES
static const uint8_t KS_FRM = 0x1C;
static const uint8_t KS_EDF = 0xFB;
static const uint8_t KS_EBF = 0xFD;
static const uint8_t KS_SCW = 0x5C;
static const uint8_t FRM_NULL = 0x00;
static const uint8_t FRM_SDF = 0x01;
static const uint8_t FRM_SBF = 0x02;
static const uint8_t FRM_EOP = 0x03;
static const int SCW_SIF = 0x1;
static const int SCW_ACK = 0x2;
static const int SCW_NACK = 0x3;
static const int SCW_FULL = 0x4;
static const int SCW_RETRY = 0x5;
static const int SCW_FCT = 0x6;
static const uint32_t LFSR_SEED = 0xACE12468u;
static const int NUM_CH = 8;
static const int ITEM_DATA = 0;
static const int ITEM_BC = 1;
static const int ITEM_FCT = 2;

enum Event { EV_DATA, EV_BC, EV_FCT, EV_IDLE, EV_ACK, EV_NACK, EV_FULL, EV_RETRY, EV_COUNT };

// REFERENCE CODECS
static uint16_t crc16_byte(uint16_t crc, uint8_t byte) {
  for (int bit = 7; bit >= 0; bit--) {
    int feed = ((crc >> 15) ^ (byte >> bit)) & 1;
    crc = (uint16_t)(crc << 1);
    if (feed) crc ^= 0x1021;
  }
  return crc;
}

static uint8_t crc8_byte(uint8_t crc, uint8_t byte) {
  for (int bit = 7; bit >= 0; bit--) {
    int feed = ((crc >> 7) ^ (byte >> bit)) & 1;
    crc = (uint8_t)(crc << 1);
    if (feed) crc ^= 0x07;
  }
  return crc;
}

static uint8_t crc8_control(uint32_t word) {
  return crc8_byte(crc8_byte(0xFF, (word >> 8) & 0xFF), (word >> 16) & 0xFF);
}

static uint32_t lfsr_next_word(uint32_t value) {
  for (int step = 0; step < 32; step++) {
    uint32_t feedback = ((value >> 31) ^ (value >> 21) ^ (value >> 1) ^ value) & 1;
    value = (value << 1) | feedback;
  }
  return value;
}

static uint8_t byte_of(uint32_t word, int index) { return (word >> (8 * index)) & 0xFF; }

// TEST SETTINGS
struct Settings {
  std::string name = "random";
  uint32_t seed = 1;
  long cycles = 20000;
  long drain = 3000;
  double ready_prob = 0.8;
  double grant_prob = 0.7;
  double bc_prob = 0.01;
  double fct_prob = 0.005;
  double ack_prob = 0.02;
  double nack_prob = 0.002;
  double replay_prob = 0.0005;
  double cut_prob = 0.0;
  double dr2_prob = 0.0;
  double bound_prob = 0.0005;
  double lctl_prob = 0.0005;
  double ack_free_prob = 0.05;
  double withdraw_prob = 0.0;
  int window = 60;
  int max_packet_words = 40;
  bool credit_limited = true;
  bool saturate = false;
  bool trace = false;
  long link_reset_at = -1;
  long core_reset_at = -1;
  bool up_at_once = false;
  int idle_interval = 200;
  int full_timeout = 150;
  double min_words_per_cycle = 0.0;
  // coverage that the test must reach
  int need_end_start = 0;
  int need_ctrl_in_frame = 0;
  int need_full = 0;
  int need_full_repeat = 0;
  int need_dr2 = 0;
  int need_cut = 0;
  int need_idle = 0;
  int need_bound = 0;
  int need_retry = 0;
  int need_stale = 0;
  int need_withdrawn = 0;
};

static int errors = 0;
static long now_cycle = 0;

#define CHECK(cond, ...)                                        \
  do {                                                          \
    if (!(cond)) {                                              \
      errors++;                                                 \
      if (errors <= 20) {                                       \
        printf("ERROR cycle %ld: ", now_cycle);                 \
        printf(__VA_ARGS__);                                    \
        printf("\n");                                           \
      }                                                         \
    }                                                           \
  } while (0)

struct DataWord {
  uint32_t data;
  uint8_t tag;  // {last, error end, valid bytes - 1}
};

// Content of an item as first sent, to compare its replays against.
struct ItemContent {
  int kind = -1;
  int chan = 0;
  std::vector<uint64_t> words;  // {K, word} without polarity and CRC
  uint64_t message = 0;
};

// Queued expectation of a new item in issue order.
struct Expected {
  int kind;
  int chan;
  std::vector<DataWord> words;
  uint64_t message;
};

// Inputs driven in one cycle. Every output of txfrm is registered, so what it shows in a
// cycle answers the inputs of the cycle before.
struct Shown {
  bool link_run = false;
  bool grant_valid = false;
  int grant_chan = 0;
  bool tx_ready[NUM_CH] = {};
  int tx_len[NUM_CH] = {};
  bool bc_valid = false;
  uint32_t fct_bits = 0;
  bool ack_due = false;
  bool nack_due = false;
  int rx_pol = 0;
  int rx_seq = 0;
  int nack_pol = 0;
  int nack_seq = 0;
  bool rp_req = false;
  bool lctl_req = false;
  int lctl_type = 0;
  int lctl_mask = 0;
};

struct Coverage {
  int end_start = 0;
  int ctrl_in_frame = 0;
  int full = 0;
  int full_repeat = 0;
  int dr2 = 0;
  int cut = 0;
  int idle = 0;
  int bound = 0;
  int retry = 0;
  int two_items = 0;
  int stale_grant = 0;
  int stale_fct = 0;
  int stale_ack = 0;
  int stale_bc = 0;
  int skid = 0;
  int withdrawn = 0;
};

class Bench {
 public:
  Settings cfg;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vysl_txfrm> dut;
  std::mt19937_64 rng;
  Coverage cover;

  // vcbuf model
  std::deque<DataWord> waiting[NUM_CH];
  long credit[NUM_CH];
  int tx_len[NUM_CH];
  bool tx_ready[NUM_CH];
  bool reading = false;
  int read_chan = 0;
  std::vector<DataWord> read_frame;
  size_t read_offset = 0;
  struct Return {
    long cycle;
    std::vector<DataWord> words;
  };
  std::deque<Return> returns;
  bool feed_packets = true;

  // qos model
  bool grant_valid = false;
  int grant_chan = 0;
  int grant_pointer = 0;

  // broadcast and token models
  std::deque<uint64_t> bc_fifo;
  bool bc_credit = true;
  int fct_pending[NUM_CH + 1];

  // rxchk model
  bool ack_due = false;
  int rx_pol = 0;
  int rx_seq = 0;
  bool nack_due = false;
  int nack_pol = 0;
  int nack_seq = 0;
  std::deque<uint32_t> expected_acks;
  std::deque<uint32_t> expected_nacks;

  // retry model
  int p_tx = 0;
  int acked = 0;
  int last_reported = 0;
  std::map<int, ItemContent> store;
  std::vector<uint64_t> store_pending;
  bool rp_req = false;
  bool rp_active = false;
  long rp_req_since = 0;
  std::vector<uint64_t> rp_stream;
  std::vector<int> rp_item_start;  // stream index where each replayed item starts
  size_t rp_offset = 0;
  int rp_chunk = 0;
  bool rp_valid = false;
  int rp_tail = 0;
  std::deque<std::vector<int>> replay_lists;
  bool data_room = true;

  // bond model
  bool bound_req = false;
  long bound_hold = 0;
  long bound_since = 0;
  bool bound_seen_ack = false;
  bool lctl_req = false;
  int lctl_type = 0x8;
  int lctl_mask = 0x3;
  std::deque<uint32_t> expected_lctl;

  // inputs of this cycle and of the one before, and the token sent in the last cycle
  Shown shown;
  Shown before;
  Shown before_two;
  bool last_fct_sent = false;
  int last_fct_chan = 0;
  bool last_ack_sent = false;
  bool last_nack_sent = false;
  bool nack_sent_two = false;

  // link
  bool link_up = false;
  int link_reset_left = 0;  // cycles txfrm still acts on a link reset
  int port_reset_left = 0;  // cycles link_reset is still high at the port, one ahead
  long link_up_at = 8;

  // decoder
  std::deque<Expected> expected_items;
  std::map<int, ItemContent> history;
  int wire_pol = 0;
  int wire_seq = 0;
  bool in_replay = false;
  std::vector<int> replay_list;
  size_t replay_next = 0;
  enum { NONE, DATA_FRAME, BC_FRAME } frame = NONE;
  bool frame_replayed = false;
  uint16_t frame_crc = 0;
  ItemContent frame_content;
  std::vector<DataWord> frame_expect;
  size_t frame_index = 0;
  int frame_data_words = 0;
  bool eop_due = false;
  DataWord last_data{0, 0};
  int bc_words = 0;
  uint32_t bc_word[2];
  int idle_left = 0;
  uint32_t lfsr = LFSR_SEED;
  long last_idle_cycle = -1;
  bool item_since_idle = true;
  bool last_thing_idle = false;
  long blocked_full_cycle = -1;
  long events[EV_COUNT];
  long decoded[EV_COUNT];
  long words_sent = 0;
  long payload_words = 0;
  long measure_start = 0;
  long measure_words = 0;
  long measure_payload = 0;
  long measure_cycles = 0;

  explicit Bench(const Settings& settings) : cfg(settings), rng(settings.seed) {
    context.reset(new VerilatedContext);
    context->randReset(2);
    dut.reset(new Vysl_txfrm(context.get()));
    for (int chan = 0; chan < NUM_CH; chan++) {
      credit[chan] = cfg.credit_limited ? 512 : (1L << 40);
      tx_len[chan] = 0;
      tx_ready[chan] = false;
    }
    for (int chan = 0; chan <= NUM_CH; chan++) fct_pending[chan] = 0;
    for (int index = 0; index < EV_COUNT; index++) events[index] = decoded[index] = 0;
  }

  double random() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }
  int random_int(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); }

  // PACKET SUPPLY
  void refill() {
    for (int chan = 0; chan < NUM_CH; chan++) {
      while (feed_packets && waiting[chan].size() < 128) {
        int length = cfg.saturate ? cfg.max_packet_words : random_int(1, cfg.max_packet_words);
        for (int index = 0; index < length; index++) {
          DataWord word;
          word.data = (uint32_t)rng();
          word.tag = 0;
          if (index == length - 1) {
            word.tag = 0x8 | (random() < 0.15 ? 0x4 : 0) | random_int(0, 3);
          }
          waiting[chan].push_back(word);
        }
      }
    }
  }

  void update_vcbuf_view() {
    for (int chan = 0; chan < NUM_CH; chan++) {
      long length = std::min<long>(64, std::min<long>((long)waiting[chan].size(), credit[chan]));
      tx_len[chan] = (int)length;
      tx_ready[chan] = length > 0;
    }
  }

  void reset_link_state() {
    reading = false;
    read_frame.clear();
    returns.clear();
    grant_valid = false;
    expected_acks.clear();
    expected_nacks.clear();
    ack_due = false;
    nack_due = false;
    p_tx = 0;
    acked = 0;
    last_reported = 0;
    store.clear();
    store_pending.clear();
    rp_req = false;
    rp_active = false;
    rp_stream.clear();
    rp_valid = false;
    replay_lists.clear();
    bound_req = false;
    lctl_req = false;
    expected_lctl.clear();
    expected_items.clear();
    history.clear();
    wire_pol = 0;
    wire_seq = 0;
    in_replay = false;
    frame = NONE;
    eop_due = false;
    idle_left = 0;
    lfsr = LFSR_SEED;
    last_idle_cycle = -1;
    item_since_idle = true;
    rx_seq = 0;
    rx_pol = 0;
  }

  // INPUT DRIVE
  void drive() {
    Vysl_txfrm* top = dut.get();
    before_two = before;
    before = shown;
    top->link_up = link_up;
    top->link_reset = port_reset_left > 0;
    top->cfg_idle_interval = cfg.idle_interval;
    top->cfg_full_timeout = cfg.full_timeout;
    top->grant_valid = grant_valid;
    top->grant_chan = grant_chan;
    uint8_t ready_bits = 0;
    uint64_t length_bits = 0;
    for (int chan = 0; chan < NUM_CH; chan++) {
      if (tx_ready[chan]) ready_bits |= 1 << chan;
      length_bits |= (uint64_t)(tx_len[chan] & 0x7F) << (7 * chan);
    }
    top->tx_ready = ready_bits;
    top->tx_len = length_bits;

    top->frm_rd_valid = 0;
    for (int index = 0; index < 4; index++) top->frm_rd_data[index] = (uint32_t)rng();
    top->frm_rd_tag = 0;
    if (!returns.empty() && returns.front().cycle == now_cycle) {
      top->frm_rd_valid = 1;
      uint32_t tags = 0;
      for (size_t index = 0; index < returns.front().words.size(); index++) {
        top->frm_rd_data[index] = returns.front().words[index].data;
        tags |= (uint32_t)returns.front().words[index].tag << (4 * index);
      }
      top->frm_rd_tag = tags;
    }

    top->bc_tx_valid = !bc_fifo.empty() && bc_credit && link_up;
    top->bc_tx_data = bc_fifo.empty() ? 0 : bc_fifo.front();
    uint32_t fct_bits = 0;
    for (int chan = 0; chan <= NUM_CH; chan++) {
      if (fct_pending[chan] > 0) fct_bits |= 1u << chan;
    }
    top->fct_req = fct_bits;

    top->ack_due = ack_due;
    top->rx_pol = rx_pol;
    top->rx_seq = rx_seq;
    top->nack_due = nack_due;
    top->nack_pol = nack_pol;
    top->nack_seq = nack_seq;

    int outstanding = (dut->snc_tx - acked) & 127;
    top->st_room_data = outstanding < cfg.window && data_room;
    top->st_room_bc = outstanding < cfg.window;
    top->st_room_fct = outstanding < cfg.window;
    top->p_tx = p_tx;

    top->rp_req = rp_req;
    top->rp_active = rp_active;
    top->rp_valid = rp_valid;
    top->rp_num = rp_chunk == 0 ? 1 : rp_chunk;
    for (int index = 0; index < 5; index++) top->rp_data[index] = 0;
    for (int index = 0; index < 4; index++) {
      uint64_t entry = 0;
      if (index < rp_chunk) entry = rp_stream[rp_offset + index];
      int bit = 36 * index;
      for (int part = 0; part < 36; part++) {
        if ((entry >> part) & 1) top->rp_data[(bit + part) / 32] |= 1u << ((bit + part) % 32);
      }
    }

    top->lctl_req = lctl_req;
    top->lctl_type = lctl_type;
    top->lctl_mask = lctl_mask;
    top->bound_req = bound_req;
    top->tx_beat_ready = random() < cfg.ready_prob;
    top->cg_test_en = 0;

    shown.link_run = link_up && link_reset_left == 0 && port_reset_left == 0;
    shown.grant_valid = grant_valid;
    shown.grant_chan = grant_chan;
    for (int chan = 0; chan < NUM_CH; chan++) {
      shown.tx_ready[chan] = tx_ready[chan];
      shown.tx_len[chan] = tx_len[chan];
    }
    shown.bc_valid = top->bc_tx_valid;
    shown.fct_bits = fct_bits;
    shown.ack_due = ack_due;
    shown.nack_due = nack_due;
    shown.rx_pol = rx_pol;
    shown.rx_seq = rx_seq;
    shown.nack_pol = nack_pol;
    shown.nack_seq = nack_seq;
    shown.rp_req = rp_req;
    shown.lctl_req = lctl_req;
    shown.lctl_type = lctl_type;
    shown.lctl_mask = lctl_mask;
  }

  // BEAT DECODER
  void protocol_word(uint32_t word, uint8_t k) {
    bool control = k == 0x1;
    CHECK(k == 0x0 || k == 0x1, "bad K flags %x", k);
    if (control && byte_of(word, 0) == KS_FRM && byte_of(word, 1) == FRM_NULL) return;
    words_sent++;

    if (!control) {
      if (idle_left > 0) {
        lfsr = lfsr_next_word(lfsr);
        CHECK(word == lfsr, "idle payload %08x expected %08x", word, lfsr);
        idle_left--;
        return;
      }
      CHECK(frame != NONE, "data word %08x outside a frame", word);
      CHECK(!eop_due, "data word where an EOP was due");
      if (frame == NONE) return;
      frame_crc = crc16_byte(frame_crc, byte_of(word, 0));
      frame_crc = crc16_byte(frame_crc, byte_of(word, 1));
      frame_crc = crc16_byte(frame_crc, byte_of(word, 2));
      frame_crc = crc16_byte(frame_crc, byte_of(word, 3));
      frame_content.words.push_back(word);
      if (frame == DATA_FRAME) {
        frame_data_words++;
        payload_words++;
        CHECK(frame_data_words <= 64, "data frame over 64 words");
        if (!frame_replayed) {
          CHECK(frame_index < frame_expect.size(), "more data words than the frame start gave");
          if (frame_index < frame_expect.size()) {
            CHECK(frame_expect[frame_index].data == word, "data word %08x expected %08x", word,
                  frame_expect[frame_index].data);
            last_data = frame_expect[frame_index];
            eop_due = (last_data.tag & 0x8) != 0;
            frame_index++;
          }
        } else {
          last_data = DataWord{word, 0};
        }
      } else {
        CHECK(bc_words < 2, "broadcast frame over two words");
        if (bc_words < 2) bc_word[bc_words] = word;
        bc_words++;
      }
      return;
    }

    CHECK(idle_left == 0, "control word inside the idle payload");
    uint8_t symbol = byte_of(word, 0);
    if (symbol == KS_FRM) {
      uint8_t type = byte_of(word, 1);
      if (type == FRM_SDF || type == FRM_SBF) {
        CHECK(frame == NONE, "frame start inside an open frame");
        frame = type == FRM_SDF ? DATA_FRAME : BC_FRAME;
        frame_replayed = in_replay && !replay_done();
        frame_crc = 0xFFFF;
        for (int index = 0; index < 4; index++) frame_crc = crc16_byte(frame_crc, byte_of(word, index));
        frame_content = ItemContent();
        frame_content.kind = type == FRM_SDF ? ITEM_DATA : ITEM_BC;
        frame_content.chan = byte_of(word, 2);
        frame_content.words.push_back(((uint64_t)1 << 32) | word);
        frame_data_words = 0;
        frame_index = 0;
        bc_words = 0;
        eop_due = false;
        CHECK(byte_of(word, 3) == 0, "frame start byte 3");
        if (type == FRM_SDF) {
          CHECK(byte_of(word, 2) < NUM_CH, "SDF channel %d", byte_of(word, 2));
        }
        if (!frame_replayed) {
          CHECK(!expected_items.empty(), "new frame with nothing issued");
          if (!expected_items.empty()) {
            Expected& next = expected_items.front();
            CHECK(next.kind == frame_content.kind, "frame kind %d expected %d", frame_content.kind,
                  next.kind);
            if (next.kind == ITEM_DATA) {
              CHECK(next.chan == frame_content.chan, "SDF channel %d expected %d",
                    frame_content.chan, next.chan);
              frame_expect = next.words;
            }
          }
        }
        return;
      }
      if (type == FRM_EOP) {
        CHECK(frame == DATA_FRAME, "EOP outside a data frame");
        uint8_t info = byte_of(word, 2);
        if (!frame_replayed) {
          CHECK(eop_due, "EOP not after a last data word");
          int bytes = (last_data.tag & 0x3) + 1;
          int error = (last_data.tag >> 2) & 1;
          CHECK(info == ((error << 7) | bytes), "EOP byte 2 %02x expected %02x", info,
                (error << 7) | bytes);
        }
        CHECK(byte_of(word, 3) == 0, "EOP byte 3");
        eop_due = false;
        if (frame != NONE) {
          for (int index = 0; index < 4; index++) frame_crc = crc16_byte(frame_crc, byte_of(word, index));
          frame_content.words.push_back(((uint64_t)1 << 32) | word);
        }
        return;
      }
      CHECK(false, "unknown K28.0 word %08x", word);
      return;
    }

    if (symbol == KS_EDF || symbol == KS_EBF) {
      bool data = symbol == KS_EDF;
      CHECK(frame == (data ? DATA_FRAME : BC_FRAME), "frame end of the wrong kind or outside");
      CHECK(!eop_due, "frame end where an EOP was due");
      if (frame == NONE) return;
      uint16_t crc = crc16_byte(crc16_byte(frame_crc, byte_of(word, 0)), byte_of(word, 1));
      uint16_t sent = (uint16_t)((byte_of(word, 2) << 8) | byte_of(word, 3));
      CHECK(crc == sent, "frame CRC %04x expected %04x", sent, crc);
      int pol = byte_of(word, 1) >> 7;
      int seq = byte_of(word, 1) & 0x7F;
      CHECK(pol == wire_pol, "frame polarity %d expected %d", pol, wire_pol);
      if (!data) {
        CHECK(bc_words == 2, "broadcast frame of %d words", bc_words);
        frame_content.message = ((uint64_t)bc_word[1] << 32) | bc_word[0];
      } else {
        CHECK(frame_data_words >= 1, "empty data frame");
      }
      frame_content.words.push_back((uint64_t)1 << 32 | (word & 0x7FFF) );
      sequenced(frame_content, seq, frame_replayed);
      frame = NONE;
      return;
    }

    CHECK(symbol == KS_SCW, "unknown K symbol %02x", symbol);
    CHECK(byte_of(word, 3) == crc8_control(word), "CRC-8 of %08x", word);
    int type = byte_of(word, 1) >> 4;
    int argument = byte_of(word, 1) & 0xF;
    int pol = byte_of(word, 2) >> 7;
    int seq = byte_of(word, 2) & 0x7F;
    if (frame != NONE && type != SCW_RETRY) cover.ctrl_in_frame++;
    switch (type) {
      case SCW_SIF:
        CHECK(frame == NONE, "SIF inside a frame");
        CHECK(pol == wire_pol && seq == wire_seq, "SIF %d/%d expected %d/%d", pol, seq, wire_pol,
              wire_seq);
        CHECK(!in_replay || replay_done(), "SIF inside a replay");
        if (last_idle_cycle >= 0 && !item_since_idle) {
          CHECK(now_cycle - last_idle_cycle >= cfg.idle_interval,
                "idle frames %ld cycles apart", now_cycle - last_idle_cycle);
        }
        last_idle_cycle = now_cycle;
        item_since_idle = false;
        idle_left = 3;
        last_thing_idle = true;
        decoded[EV_IDLE]++;
        cover.idle++;
        break;
      case SCW_ACK:
        CHECK(!expected_acks.empty() && expected_acks.front() == (word & 0xFFFF00u),
              "ACK %08x not as requested", word);
        if (!expected_acks.empty()) expected_acks.pop_front();
        decoded[EV_ACK]++;
        break;
      case SCW_NACK:
        CHECK(!expected_nacks.empty() && expected_nacks.front() == (word & 0xFFFF00u),
              "NACK %08x not as requested", word);
        if (!expected_nacks.empty()) expected_nacks.pop_front();
        decoded[EV_NACK]++;
        break;
      case SCW_FULL:
        CHECK(!in_replay || replay_done(), "FULL during a replay");
        CHECK(pol == wire_pol && seq == wire_seq, "FULL %d/%d expected %d/%d", pol, seq, wire_pol,
              wire_seq);
        if (blocked_full_cycle >= 0 && now_cycle - blocked_full_cycle >= cfg.full_timeout / 2) cover.full_repeat++;
        blocked_full_cycle = now_cycle;
        decoded[EV_FULL]++;
        cover.full++;
        break;
      case SCW_RETRY:
        CHECK(seq == 0 && argument == 0, "RETRY fields");
        CHECK(pol == (wire_pol ^ 1), "RETRY polarity %d with old %d", pol, wire_pol);
        CHECK(!replay_lists.empty(), "RETRY with no replay started");
        if (frame != NONE) {
          CHECK(frame_replayed, "RETRY cuts a new frame");
          if (frame_replayed) cover.cut++;
        }
        frame = NONE;
        eop_due = false;
        wire_pol = pol;
        replay_list.clear();
        if (!replay_lists.empty()) {
          replay_list = replay_lists.front();
          replay_lists.pop_front();
        }
        in_replay = !replay_list.empty();
        replay_next = 0;
        decoded[EV_RETRY]++;
        cover.retry++;
        break;
      case SCW_FCT: {
        CHECK(frame == NONE, "FCT inside a frame");
        CHECK(pol == wire_pol, "FCT polarity %d expected %d", pol, wire_pol);
        ItemContent content;
        content.kind = ITEM_FCT;
        content.chan = argument;
        content.words.push_back((uint64_t)1 << 32 | (word & 0x7FFFFF));
        sequenced(content, seq, in_replay && !replay_done());
        break;
      }
      default:
        if (type == 0x8 || type == 0x9 || type == 0xA) {
          CHECK(!expected_lctl.empty() && expected_lctl.front() == (word & 0xFFFF00u),
                "lane-set control %08x not as requested", word);
          if (!expected_lctl.empty()) expected_lctl.pop_front();
        } else {
          CHECK(false, "unknown control type %x", type);
        }
    }
  }

  bool replay_done() { return replay_next >= replay_list.size(); }

  void sequenced(const ItemContent& content, int seq, bool replayed) {
    item_since_idle = true;
    last_thing_idle = false;
    if (replayed) {
      CHECK(!replay_done(), "replayed item past the list");
      if (replay_done()) return;
      int want = replay_list[replay_next++];
      if (replay_done()) in_replay = false;
      CHECK(seq == want, "replayed item %d expected %d", seq, want);
      auto found = history.find(seq);
      CHECK(found != history.end(), "replayed item %d never sent", seq);
      if (found != history.end()) {
        CHECK(found->second.kind == content.kind && found->second.chan == content.chan &&
                  found->second.words == content.words && found->second.message == content.message,
              "replayed item %d differs from the original", seq);
      }
      return;
    }
    CHECK(!in_replay || replay_done(), "new item %d during a replay", seq);
    int want = (wire_seq + 1) & 127;
    CHECK(seq == want, "new item number %d expected %d", seq, want);
    wire_seq = seq;
    history[seq] = content;
    CHECK(!expected_items.empty(), "new item with nothing issued");
    if (!expected_items.empty()) {
      Expected next = expected_items.front();
      expected_items.pop_front();
      CHECK(next.kind == content.kind, "item kind %d expected %d", content.kind, next.kind);
      if (content.kind == ITEM_DATA) {
        CHECK(frame_index == next.words.size(), "frame of %zu words expected %zu", frame_index,
              next.words.size());
        decoded[EV_DATA]++;
      } else if (content.kind == ITEM_BC) {
        CHECK(content.message == next.message, "broadcast message differs");
        decoded[EV_BC]++;
      } else {
        CHECK(content.chan == next.chan, "FCT channel %d expected %d", content.chan, next.chan);
        decoded[EV_FCT]++;
      }
    }
  }

  // BEAT TRACE
  void print_beat(const uint32_t data[4], uint16_t k) {
    static const char* scw_names[8] = {"SCW", "SIF", "ACK", "NACK", "FULL", "RETRY", "FCT", "LCTL"};
    printf("%8ld |", now_cycle);
    for (int index = 0; index < 4; index++) {
      uint8_t symbol = byte_of(data[index], 0);
      uint8_t code = byte_of(data[index], 1);
      const char* name = "?";
      if (((k >> (4 * index)) & 0xF) == 0) {
        name = "d";
      } else if (symbol == KS_EDF) {
        name = "EDF";
      } else if (symbol == KS_EBF) {
        name = "EBF";
      } else if (symbol == KS_FRM) {
        name = code == FRM_NULL ? "N" : code == FRM_SDF ? "SDF" : code == FRM_SBF ? "SBF" : "EOP";
      } else if (symbol == KS_SCW) {
        name = scw_names[(code >> 4) < 7 ? (code >> 4) : 7];
      }
      printf(" %s", name);
    }
    printf("\n");
  }

  void decode_beat(const uint32_t data[4], uint16_t k, bool mark) {
    int crc8_words = 0;
    int ends = 0;
    int nulls = 0;
    bool has_sif = false;
    bool has_retry = false;
    int last_end = -1;
    bool start_after_end = false;
    for (int slot = 0; slot < 4; slot++) {
      uint32_t word = data[slot];
      int flags = (k >> (4 * slot)) & 0xF;
      if (flags == 1 && byte_of(word, 0) == KS_SCW) {
        crc8_words++;
        int type = byte_of(word, 1) >> 4;
        if (type == SCW_SIF) has_sif = true;
        if (type == SCW_RETRY) has_retry = true;
      }
      if (flags == 1 && (byte_of(word, 0) == KS_EDF || byte_of(word, 0) == KS_EBF)) {
        ends++;
        last_end = slot;
      }
      if (flags == 1 && byte_of(word, 0) == KS_FRM && byte_of(word, 1) == FRM_NULL) nulls++;
      if (flags == 1 && byte_of(word, 0) == KS_FRM &&
          (byte_of(word, 1) == FRM_SDF || byte_of(word, 1) == FRM_SBF) && last_end >= 0) {
        start_after_end = true;
      }
    }
    CHECK(crc8_words <= 1, "beat with %d CRC-8 words", crc8_words);
    CHECK(ends <= 1, "beat with %d frame ends", ends);
    CHECK(nulls < 4, "all-NULL beat");
    CHECK(mark == (has_sif || has_retry), "marker request %d on a beat with SIF %d RETRY %d", mark,
          has_sif, has_retry);
    if (start_after_end) cover.end_start++;
    for (int slot = 0; slot < 4; slot++) protocol_word(data[slot], (k >> (4 * slot)) & 0xF);
  }

  // RETRY MODEL
  void build_replay() {
    rp_stream.clear();
    rp_item_start.clear();
    rp_offset = 0;
    std::vector<int> list;
    int last = dut->snc_tx;
    for (int seq = (acked + 1) & 127; seq != ((last + 1) & 127); seq = (seq + 1) & 127) {
      auto found = store.find(seq);
      CHECK(found != store.end(), "item %d not reported by rp_start", seq);
      if (found == store.end()) continue;
      list.push_back(seq);
      rp_item_start.push_back((int)rp_stream.size());
      for (uint64_t entry : found->second.words) rp_stream.push_back(entry);
    }
    replay_lists.push_back(list);
  }

  void take_store_writes() {
    Vysl_txfrm* top = dut.get();
    int enables = top->st_wr_en;
    CHECK(enables == 0 || enables == 1 || enables == 3 || enables == 7 || enables == 15,
          "store write enables %x not from slot 0", enables);
    for (int slot = 0; slot < 4; slot++) {
      if (!((enables >> slot) & 1)) continue;
      uint64_t entry = 0;
      for (int part = 0; part < 36; part++) {
        int bit = 36 * slot + part;
        if ((top->st_wr_entry[bit / 32] >> (bit % 32)) & 1) entry |= (uint64_t)1 << part;
      }
      store_pending.push_back(entry);
    }
    int reports = top->item_valid;
    CHECK(reports == 0 || reports == 1 || reports == 3, "item reports %x", reports);
    bool bc_used = false;
    bool fct_used = false;
    for (int index = 0; index < 2; index++) {
      if (!((reports >> index) & 1)) continue;
      int kind = (top->item_kind >> (2 * index)) & 3;
      int seq = (top->item_seq >> (7 * index)) & 127;
      CHECK(seq == ((last_reported + 1) & 127), "item report %d after %d", seq, last_reported);
      last_reported = seq;
      ItemContent item;
      item.kind = kind;
      if (kind == ITEM_DATA) {
        size_t end = 0;
        bool found = false;
        for (; end < store_pending.size(); end++) {
          uint64_t entry = store_pending[end];
          if ((entry >> 32) == 1 && (entry & 0xFF) == KS_EDF) {
            found = true;
            break;
          }
        }
        CHECK(found, "data item %d reported before its end entry", seq);
        if (found) {
          uint64_t last = store_pending[end];
          CHECK(last == (((uint64_t)1 << 32) | ((uint64_t)seq << 8) | KS_EDF), "end entry %llx for %d",
                (unsigned long long)last, seq);
          item.words.assign(store_pending.begin(), store_pending.begin() + end + 1);
          store_pending.erase(store_pending.begin(), store_pending.begin() + end + 1);
          item.chan = (item.words[0] >> 16) & 0xFF;
        }
      } else if (kind == ITEM_BC) {
        CHECK(top->st_bc_wr && !bc_used, "broadcast item %d without its store write", seq);
        bc_used = true;
        item.message = top->st_bc_data;
        item.words.push_back(((uint64_t)1 << 32) | 0x021C);
        item.words.push_back(item.message & 0xFFFFFFFFu);
        item.words.push_back(item.message >> 32);
        item.words.push_back(((uint64_t)1 << 32) | ((uint64_t)seq << 8) | KS_EBF);
      } else {
        CHECK(top->st_fct_wr && !fct_used, "FCT item %d without its store write", seq);
        fct_used = true;
        item.chan = top->st_fct_chan;
        item.words.push_back(((uint64_t)1 << 32) | ((uint64_t)seq << 16) |
                             ((uint64_t)(0x60 | item.chan) << 8) | KS_SCW);
      }
      store[seq] = item;
    }
    CHECK(!top->st_bc_wr || bc_used, "broadcast store write without an item");
    CHECK(!top->st_fct_wr || fct_used, "token store write without an item");
    if (reports == 3) cover.two_items++;
  }

  // CYCLE
  void step(bool traffic) {
    Vysl_txfrm* top = dut.get();
    drive();
    top->clk = 0;
    bool core_reset = cfg.core_reset_at >= 0 && now_cycle >= cfg.core_reset_at &&
                      now_cycle < cfg.core_reset_at + 8;
    top->rst_n = now_cycle >= 4 && !core_reset;
    top->eval();
    if (now_cycle < 4 || core_reset) {
      // outputs carry random state until the reset has been clocked in
      if (core_reset && now_cycle == cfg.core_reset_at) {
        link_up = false;
        reset_link_state();
      }
      if (core_reset) link_up_at = cfg.core_reset_at + 8;
      top->clk = 1;
      top->eval();
      now_cycle++;
      return;
    }

    // OBSERVE
    // In the first cycle of a link reset the outputs still answer the cycle before, and
    // every neighbour is in its own link reset, so nothing is taken from them.
    bool frame_start = false;
    bool ack_sent = false;
    bool nack_sent = false;
    bool rp_start = false;
    bool rp_take = false;
    bool lctl_sent = false;
    if (link_reset_left == 0) {
      observe(frame_start, ack_sent, nack_sent, rp_start, rp_take, lctl_sent);
      take_store_writes();
    }
    top->clk = 1;
    top->eval();
    now_cycle++;
    next_inputs(traffic, frame_start, ack_sent, nack_sent, rp_start, rp_take, lctl_sent);
  }

  void observe(bool& frame_start, bool& ack_sent, bool& nack_sent, bool& rp_start, bool& rp_take,
               bool& lctl_sent) {
    Vysl_txfrm* top = dut.get();
    bool beat_taken = top->tx_beat_valid && top->tx_beat_ready;
    CHECK(!top->tx_beat_valid || before.link_run, "beat offered while the link was down");
    if (top->tx_beat_valid && !top->tx_beat_ready) cover.skid++;
    if (beat_taken) {
      uint32_t data[4];
      for (int index = 0; index < 4; index++) data[index] = top->tx_beat_data[index];
      if (bound_req && top->bound_ack) {
        CHECK(frame == NONE, "frame open when bound_ack is high");
        for (int index = 0; index < 4; index++) {
          uint8_t symbol = byte_of(data[index], 0);
          bool frame_word = ((top->tx_beat_k >> (4 * index)) & 0xF) == 0 || symbol == KS_EDF ||
                            symbol == KS_EBF ||
                            (symbol == KS_FRM && byte_of(data[index], 1) != FRM_NULL) ||
                            (symbol == KS_SCW && ((byte_of(data[index], 1) >> 4) == SCW_FCT ||
                                                  (byte_of(data[index], 1) >> 4) == SCW_SIF));
          CHECK(!frame_word, "frame word %08x sent while bound_ack is high", data[index]);
        }
      }
      if (cfg.trace) print_beat(data, top->tx_beat_k);
      decode_beat(data, top->tx_beat_k, top->tx_beat_mark);
    }
    for (int index = 0; index < EV_COUNT; index++) {
      if ((top->evt >> index) & 1) events[index]++;
    }

    frame_start = top->frm_start;
    bool read_enable = top->frm_rd_en;
    int read_channel = top->frm_rd_chan;
    int read_number = top->frm_rd_num;
    bool bc_pop = top->bc_tx_pop;
    bool fct_sent = top->fct_sent;
    int fct_chan = top->fct_sent_chan;
    ack_sent = top->ack_sent;
    nack_sent = top->nack_sent;
    rp_start = top->rp_start;
    rp_take = top->rp_valid && top->rp_ready;
    lctl_sent = top->lctl_sent;

    // Each take answers the request txfrm saw in the cycle before, and a request that a
    // take of that cycle answered was stale then.
    CHECK(!top->grant_take || (before.grant_valid && frame_start), "grant_take without a grant");
    CHECK(!frame_start || top->grant_take, "frame start without grant_take");
    CHECK(!ack_sent || before.ack_due, "ACK sent without ack_due");
    CHECK(!ack_sent || !last_ack_sent, "ACK sent on the due of the ACK before");
    CHECK(!nack_sent || before.nack_due, "NACK sent without nack_due");
    CHECK(!nack_sent || !last_nack_sent, "NACK sent on the due of the NACK before");
    // the control of a beat is chosen one cycle before it is placed
    CHECK(!(ack_sent && before_two.nack_due && !nack_sent_two && !last_nack_sent),
          "ACK placed ahead of a due NACK");
    CHECK(!rp_start || before.rp_req, "rp_start without rp_req");
    CHECK(!rp_take || rp_active, "replay taken while not active");
    CHECK(!bc_pop || before.bc_valid, "broadcast pop while not valid");
    CHECK(!lctl_sent || before.lctl_req, "lane-set control without a request");
    if (rp_start) {
      CHECK(!ack_sent && !nack_sent, "RETRY and another control in one beat");
    }
    if (before.grant_valid && top->grant_take && shown.grant_valid) cover.stale_grant++;
    if (ack_sent && shown.ack_due) cover.stale_ack++;
    if (bc_pop && shown.bc_valid) cover.stale_bc++;
    int outstanding = (top->snc_tx - acked) & 127;
    CHECK(outstanding <= 63, "%d items outstanding", outstanding);

    if (ack_sent) {
      expected_acks.push_back((uint32_t)(0x20 << 8) | ((before.rx_pol << 7 | before.rx_seq) << 16));
    }
    if (nack_sent) {
      expected_nacks.push_back((uint32_t)(0x30 << 8) |
                               ((before.nack_pol << 7 | before.nack_seq) << 16));
    }
    if (lctl_sent) {
      expected_lctl.push_back((uint32_t)(((before.lctl_type << 4) | before.lctl_mask) << 8));
    }

    if (frame_start) {
      int chan = top->frm_start_chan;
      int length = top->frm_start_len;
      CHECK(before.tx_ready[chan] && length == before.tx_len[chan],
            "frame start %d length %d expected %d", chan, length, before.tx_len[chan]);
      CHECK(!reading || read_offset == read_frame.size(), "frame start before the last frame was read");
      CHECK(before.grant_chan == chan, "frame start on channel %d granted %d", chan,
            before.grant_chan);
      Expected item;
      item.kind = ITEM_DATA;
      item.chan = chan;
      for (int index = 0; index < length && !waiting[chan].empty(); index++) {
        item.words.push_back(waiting[chan].front());
        waiting[chan].pop_front();
      }
      credit[chan] -= length;
      read_frame = item.words;
      read_offset = 0;
      reading = true;
      read_chan = chan;
      expected_items.push_back(item);
      if (cfg.dr2_prob > 0 && !rp_req && !rp_active && random() < cfg.dr2_prob) {
        rp_req = true;
        rp_req_since = now_cycle;
        cover.dr2++;
      }
    }
    if (read_enable) {
      CHECK(reading && read_channel == read_chan, "read of channel %d with no open frame there",
            read_channel);
      CHECK(read_number >= 1 && read_number <= 4, "read of %d words", read_number);
      CHECK(read_offset + read_number <= read_frame.size(), "read past the frame length");
      Return back;
      back.cycle = now_cycle + 3;
      for (int index = 0; index < read_number && read_offset < read_frame.size(); index++) {
        back.words.push_back(read_frame[read_offset++]);
      }
      returns.push_back(back);
    }
    if (!returns.empty() && returns.front().cycle == now_cycle) returns.pop_front();
    if (bc_pop) {
      Expected item;
      item.kind = ITEM_BC;
      item.chan = 0;
      item.message = bc_fifo.front();
      bc_fifo.pop_front();
      expected_items.push_back(item);
    }
    if (fct_sent) {
      // the token sent in the cycle before still showed in the request txfrm saw
      uint32_t open = before.fct_bits;
      if (last_fct_sent) open &= ~(1u << last_fct_chan);
      CHECK(fct_pending[fct_chan] > 0, "FCT for channel %d not requested", fct_chan);
      CHECK((open >> fct_chan) & 1, "FCT for channel %d on a stale request", fct_chan);
      for (int chan = 0; chan < fct_chan; chan++) {
        CHECK(!((open >> chan) & 1), "FCT %d sent ahead of lower channel %d", fct_chan, chan);
      }
      if (fct_pending[fct_chan] > 0) fct_pending[fct_chan]--;
      if ((shown.fct_bits >> fct_chan) & 1) cover.stale_fct++;
      Expected item;
      item.kind = ITEM_FCT;
      item.chan = fct_chan;
      item.message = 0;
      expected_items.push_back(item);
    }
    last_fct_sent = fct_sent;
    last_fct_chan = fct_chan;
    last_ack_sent = ack_sent;
    nack_sent_two = last_nack_sent;
    last_nack_sent = nack_sent;
  }

  void next_inputs(bool traffic, bool frame_start, bool ack_sent, bool nack_sent, bool rp_start,
                   bool rp_take, bool lctl_sent) {
    Vysl_txfrm* top = dut.get();
    if (link_reset_left > 0) {
      last_fct_sent = false;
      last_ack_sent = false;
      last_nack_sent = false;
      nack_sent_two = false;
    }

    // NEXT INPUTS
    if (port_reset_left > 0) port_reset_left--;
    if (link_reset_left > 0) {
      link_reset_left--;
      if (link_reset_left == 0) link_up_at = cfg.up_at_once ? now_cycle : now_cycle + random_int(2, 20);
    }
    if (!link_up && link_reset_left == 0 && now_cycle >= link_up_at) link_up = true;
    // txfrm registers link_reset, so it acts on it one cycle after the port and keeps
    // working in the first cycle.
    if (cfg.link_reset_at >= 0 && now_cycle == cfg.link_reset_at) port_reset_left = 16;
    if (cfg.link_reset_at >= 0 && now_cycle == cfg.link_reset_at + 1) {
      link_reset_left = 16;
      link_up = false;
      reset_link_state();
      return;
    }
    if (link_reset_left > 0) return;

    if (traffic) refill();
    update_vcbuf_view();
    if (cfg.credit_limited) {
      for (int chan = 0; chan < NUM_CH; chan++) {
        if (credit[chan] < 256 && random() < 0.02) credit[chan] += 64;
      }
    }

    if (frame_start) {
      grant_valid = false;
    } else if (random() < cfg.grant_prob) {
      grant_valid = false;
      for (int offset = 1; offset <= NUM_CH; offset++) {
        int chan = (grant_pointer + offset) % NUM_CH;
        if (tx_ready[chan]) {
          grant_valid = true;
          grant_chan = chan;
          grant_pointer = chan;
          break;
        }
      }
    } else if (grant_valid && !tx_ready[grant_chan]) {
      grant_valid = false;
    }

    if (traffic && random() < cfg.bc_prob && bc_fifo.size() < 16) bc_fifo.push_back(rng());
    if (random() < 0.01) bc_credit = !bc_credit || random() < 0.7;
    if (traffic && random() < cfg.fct_prob) fct_pending[random_int(0, NUM_CH)]++;

    if (ack_sent) ack_due = false;
    if (traffic && random() < cfg.ack_prob) {
      ack_due = true;
      if (random() < 0.5) rx_seq = (rx_seq + 1) & 127;
    }
    if (nack_sent) nack_due = false;
    if (nack_due && random() < cfg.withdraw_prob) {
      nack_due = false;
      cover.withdrawn++;
    }
    if (traffic && !nack_due && random() < cfg.nack_prob) {
      nack_due = true;
      nack_pol = random_int(0, 1);
      nack_seq = random_int(0, 127);
      rx_pol ^= 1;
    }

    // replay control
    if (rp_start) {
      rp_req = false;
      rp_active = true;
      p_tx ^= 1;
      rp_valid = false;
      rp_chunk = 0;
      build_replay();
      rp_tail = random_int(0, 4);
    } else if (rp_active) {
      if (rp_take) {
        rp_offset += rp_chunk;
        rp_valid = false;
        rp_chunk = 0;
      }
      if (!rp_valid && rp_offset < rp_stream.size() && random() < 0.8) {
        rp_chunk = std::min<int>(random_int(1, 4), (int)(rp_stream.size() - rp_offset));
        rp_valid = true;
      }
      if (!rp_valid && rp_offset >= rp_stream.size()) {
        if (rp_tail-- <= 0) rp_active = false;
      }
      bool mid_item = false;
      for (int start : rp_item_start) {
        if ((size_t)start < rp_offset && rp_offset < rp_stream.size()) mid_item = true;
      }
      if (!rp_req && cfg.cut_prob > 0 && mid_item && random() < cfg.cut_prob) {
        rp_req = true;
        rp_req_since = now_cycle;
      }
    }
    if (!rp_req && !rp_active && !rp_start && random() < cfg.replay_prob) {
      rp_req = true;
      rp_req_since = now_cycle;
    }
    if (rp_req) {
      CHECK(now_cycle - rp_req_since < 3000, "rp_req not answered for %ld cycles",
            now_cycle - rp_req_since);
    }
    if (!rp_req && !rp_active && !rp_start && random() < cfg.ack_free_prob) {
      int reported_ahead = (last_reported - acked) & 127;
      if (reported_ahead > 0) acked = (acked + random_int(1, reported_ahead)) & 127;
    }

    // bond controls
    if (lctl_sent) lctl_req = false;
    if (lctl_req && random() < cfg.withdraw_prob) {
      lctl_req = false;
      cover.withdrawn++;
    }
    if (traffic && !lctl_req && random() < cfg.lctl_prob) {
      lctl_req = true;
      lctl_type = 0x8 + random_int(0, 2);
      lctl_mask = random_int(1, 15);
    }
    if (bound_req) {
      if (top->bound_ack) {
        if (!bound_seen_ack) cover.bound++;
        bound_seen_ack = true;
        if (bound_hold-- <= 0) bound_req = false;
      }
      CHECK(now_cycle - bound_since < 3000, "bound_ack not raised in %ld cycles",
            now_cycle - bound_since);
    } else if (traffic && random() < cfg.bound_prob) {
      bound_req = true;
      bound_seen_ack = false;
      bound_hold = random_int(1, 30);
      bound_since = now_cycle;
    }
  }

  int run() {
    long measured_from = cfg.cycles / 4;
    long words_at = 0;
    long payload_at = 0;
    for (long cycle = 0; cycle < cfg.cycles + cfg.drain; cycle++) {
      bool traffic = cycle < cfg.cycles;
      if (cycle == measured_from) {
        words_at = words_sent;
        payload_at = payload_words;
      }
      if (cycle == cfg.cycles) {
        measure_cycles = cycle - measured_from;
        measure_words = words_sent - words_at;
        measure_payload = payload_words - payload_at;
        feed_packets = false;
        cfg.replay_prob = 0;
        cfg.cut_prob = 0;
        cfg.dr2_prob = 0;
        cfg.ack_free_prob = 0.2;
        cfg.ready_prob = std::max(cfg.ready_prob, 0.5);
        cfg.window = 60;
        data_room = true;
      }
      if (traffic && cfg.need_full > 0) data_room = (cycle / 3000) % 2 == 0;
      step(traffic);
      if (errors > 50) break;
    }

    // END OF TEST
    CHECK(expected_items.empty(), "%zu issued items never seen on the line", expected_items.size());
    CHECK(expected_acks.empty(), "%zu ACKs never seen", expected_acks.size());
    CHECK(expected_nacks.empty(), "%zu NACKs never seen", expected_nacks.size());
    CHECK(frame == NONE, "frame still open at the end");
    CHECK(last_thing_idle, "no idle frame after the last item");
    const char* names[EV_COUNT] = {"data", "bc", "fct", "idle", "ack", "nack", "full", "retry"};
    for (int index = 0; index < EV_COUNT; index++) {
      if (cfg.link_reset_at < 0 && cfg.core_reset_at < 0) {
        CHECK(events[index] >= decoded[index] && events[index] <= decoded[index] + 1,
              "evt %s pulses %ld, decoded %ld", names[index], events[index], decoded[index]);
      }
    }
    for (auto& entry : store) {
      auto found = history.find(entry.first);
      if (found == history.end()) continue;
      CHECK(found->second.words == entry.second.words || entry.second.kind != ITEM_DATA,
            "stored entries of item %d differ from the line", entry.first);
    }
    CHECK(cover.end_start >= cfg.need_end_start, "frame end and start in one beat: %d", cover.end_start);
    CHECK(cover.ctrl_in_frame >= cfg.need_ctrl_in_frame, "controls inside frames: %d", cover.ctrl_in_frame);
    CHECK(cover.full >= cfg.need_full, "FULL words: %d", cover.full);
    CHECK(cover.full_repeat >= cfg.need_full_repeat, "repeated FULL: %d", cover.full_repeat);
    CHECK(cover.dr2 >= cfg.need_dr2, "replay requests during a new frame: %d", cover.dr2);
    CHECK(cover.cut >= cfg.need_cut, "replayed frames cut: %d", cover.cut);
    CHECK(cover.idle >= cfg.need_idle, "idle frames: %d", cover.idle);
    CHECK(cover.bound >= cfg.need_bound, "frame boundaries given to bond: %d", cover.bound);
    CHECK(cover.retry >= cfg.need_retry, "RETRY words: %d", cover.retry);
    CHECK(cover.stale_grant >= cfg.need_stale && cover.stale_ack >= cfg.need_stale &&
              cover.stale_bc >= cfg.need_stale && cover.stale_fct >= cfg.need_stale,
          "stale requests at a take: grant %d ack %d broadcast %d token %d", cover.stale_grant,
          cover.stale_ack, cover.stale_bc, cover.stale_fct);
    CHECK(cover.withdrawn >= cfg.need_withdrawn, "withdrawn requests: %d", cover.withdrawn);

    double rate = measure_cycles ? (double)measure_words / measure_cycles : 0.0;
    double payload = measure_cycles ? (double)measure_payload / measure_cycles : 0.0;
    printf("%s seed %u: %ld cycles, words/cycle %.3f, payload words/cycle %.3f\n", cfg.name.c_str(),
           cfg.seed, now_cycle, rate, payload);
    printf("  items data %ld bc %ld fct %ld idle %ld ack %ld nack %ld full %ld retry %ld\n",
           decoded[EV_DATA], decoded[EV_BC], decoded[EV_FCT], decoded[EV_IDLE], decoded[EV_ACK],
           decoded[EV_NACK], decoded[EV_FULL], decoded[EV_RETRY]);
    printf("  cover end+start %d ctrl-in-frame %d full %d full-repeat %d dr2 %d cut %d bound %d two-items %d\n",
           cover.end_start, cover.ctrl_in_frame, cover.full, cover.full_repeat, cover.dr2, cover.cut,
           cover.bound, cover.two_items);
    printf("  cover stale grant %d ack %d broadcast %d token %d, output held %d, withdrawn %d\n",
           cover.stale_grant, cover.stale_ack, cover.stale_bc, cover.stale_fct, cover.skid,
           cover.withdrawn);
    if (cfg.min_words_per_cycle > 0) {
      CHECK(rate >= cfg.min_words_per_cycle, "throughput %.3f words/cycle below %.2f", rate,
            cfg.min_words_per_cycle);
    }
    dut->final();
    printf("%s %s seed %u\n", errors ? "FAIL" : "PASS", cfg.name.c_str(), cfg.seed);
    return errors ? 1 : 0;
  }
};

// TEST LIST
static bool pick_test(const std::string& name, Settings& cfg) {
  cfg.name = name;
  if (name == "random") {
    cfg.need_stale = 1;
    return true;
  }
  if (name == "saturate") {
    cfg.saturate = true;
    cfg.max_packet_words = 64;
    cfg.credit_limited = false;
    cfg.ready_prob = 1.0;
    cfg.grant_prob = 1.0;
    cfg.bc_prob = 0;
    cfg.fct_prob = 0;
    cfg.ack_prob = 0;
    cfg.nack_prob = 0;
    cfg.replay_prob = 0;
    cfg.bound_prob = 0;
    cfg.lctl_prob = 0;
    cfg.ack_free_prob = 0.5;
    cfg.min_words_per_cycle = 3.25;
    cfg.need_end_start = 10;
    return true;
  }
  if (name == "saturate_mix") {
    // one ACK and one FCT per frame as in the budget, packets of 64 to 4,096 bytes
    pick_test("saturate", cfg);
    cfg.name = name;
    cfg.saturate = false;
    cfg.max_packet_words = 1024;
    cfg.ack_prob = 1.0 / 17;
    cfg.fct_prob = 1.0 / 17;
    cfg.need_ctrl_in_frame = 10;
    return true;
  }
  if (name == "controls") {
    cfg.withdraw_prob = 0.1;
    cfg.need_withdrawn = 20;
    cfg.ack_prob = 0.2;
    cfg.nack_prob = 0.01;
    cfg.lctl_prob = 0.01;
    cfg.need_ctrl_in_frame = 50;
    cfg.need_end_start = 5;
    return true;
  }
  if (name == "full") {
    cfg.window = 6;
    cfg.ack_free_prob = 0.002;
    cfg.full_timeout = 60;
    cfg.need_full = 5;
    cfg.need_full_repeat = 2;
    return true;
  }
  if (name == "dr2") {
    cfg.replay_prob = 0;
    cfg.dr2_prob = 0.2;
    cfg.need_dr2 = 5;
    cfg.need_retry = 5;
    return true;
  }
  if (name == "cut") {
    cfg.replay_prob = 0.002;
    cfg.cut_prob = 0.01;
    cfg.ack_free_prob = 0.01;
    cfg.need_cut = 3;
    cfg.need_retry = 5;
    return true;
  }
  if (name == "idle") {
    cfg.grant_prob = 0.02;
    cfg.bc_prob = 0.001;
    cfg.fct_prob = 0.0005;
    cfg.idle_interval = 100;
    cfg.need_idle = 20;
    return true;
  }
  if (name == "idle_slow") {
    // a slow lane: idle frames wait behind queued beats after they are issued
    pick_test("idle", cfg);
    cfg.name = name;
    cfg.ready_prob = 0.15;
    cfg.need_idle = 10;
    return true;
  }
  if (name == "bound") {
    cfg.bound_prob = 0.01;
    cfg.lctl_prob = 0.005;
    cfg.need_bound = 20;
    return true;
  }
  if (name == "link_reset") {
    cfg.link_reset_at = 7000;
    cfg.replay_prob = 0.001;
    cfg.up_at_once = true;
    return true;
  }
  if (name == "core_reset") {
    cfg.core_reset_at = 9000;
    cfg.replay_prob = 0.001;
    return true;
  }
  return false;
}

int main(int argc, char** argv) {
  Settings cfg;
  std::string test = "random";
  for (int index = 1; index < argc; index++) {
    std::string arg = argv[index];
    if (arg.rfind("+test=", 0) == 0) test = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) cfg.seed = (uint32_t)strtoul(arg.c_str() + 6, nullptr, 0);
    if (arg == "+trace") cfg.trace = true;
    if (arg.rfind("+cycles=", 0) == 0) cfg.cycles = strtol(arg.c_str() + 8, nullptr, 0);
  }
  if (!pick_test(test, cfg)) {
    printf("FAIL unknown test %s\n", test.c_str());
    return 2;
  }
  Bench bench(cfg);
  return bench.run();
}
