// Two-instance link testbench: clocks, PHY and cable, bus models, line checker and reference model.
#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vysl_top.h"
#include "verilated.h"

typedef int64_t ps_t;

constexpr int NUM_CH = 8;
constexpr int BC_INDEX = 8;  // broadcast in per-channel tables
constexpr int NUM_LANES = 4;
constexpr int NUM_DUTS = 2;

// Every unit takes its reset from copies two flops behind the reset port, so the logic of a
// domain enters and leaves reset two of its own clock edges after the port.
constexpr int RESET_LAG = 2;

// LINE CODES
namespace code {
constexpr uint8_t KS_LANE = 0xBC;
constexpr uint8_t KS_MARK = 0x3C;
constexpr uint8_t KS_FRM = 0x1C;
constexpr uint8_t KS_EDF = 0xFB;
constexpr uint8_t KS_EBF = 0xFD;
constexpr uint8_t KS_SCW = 0x5C;
constexpr uint8_t FRM_NULL = 0x00;
constexpr uint8_t FRM_SDF = 0x01;
constexpr uint8_t FRM_SBF = 0x02;
constexpr uint8_t FRM_EOP = 0x03;
constexpr int SCW_SIF = 0x1;
constexpr int SCW_ACK = 0x2;
constexpr int SCW_NACK = 0x3;
constexpr int SCW_FULL = 0x4;
constexpr int SCW_RETRY = 0x5;
constexpr int SCW_FCT = 0x6;
constexpr int SCW_LREQ = 0x8;
constexpr int SCW_LACK = 0x9;
constexpr int SCW_LFAIL = 0xA;
constexpr uint8_t LW_FILL = 0x00;
constexpr uint8_t LW_INIT1 = 0x11;
constexpr uint8_t LW_INIT2 = 0x12;
constexpr uint8_t LW_INIT3 = 0x13;
constexpr uint8_t LW_STANDBY = 0x20;
constexpr int LW_FLAG_FRESH = 0;
constexpr int MARK_TAG = 0xA;
constexpr int FRAME_MAX = 64;
constexpr int TOKEN_WORDS = 64;
constexpr int BC_TOKEN_MSGS = 8;
constexpr int WINDOW = 63;
}  // namespace code

uint16_t crc16_ccitt(const uint8_t* bytes, size_t count, uint16_t crc = 0xFFFF);
uint8_t crc8_07(const uint8_t* bytes, size_t count, uint8_t crc = 0xFF);

// CONFIGURATION
struct Config {
  std::string test;
  uint64_t seed = 1;
  uint64_t max_cycles = 400000;   // core cycles of A, hard watchdog
  uint64_t stall_cycles = 40000;  // no delivery while packets are owed
  double line_gbps = 6.25;
  double core_ppm[NUM_DUTS] = {0, 0};
  double lane_ppm[NUM_DUTS] = {0, 0};
  double delay_ns = 500.0;  // one way
  double skew_ns[NUM_DUTS][NUM_LANES] = {};  // by sending end
  double ready_ns = 200.0;
  double lock_ns = 100.0;
  bool rx_clock_stops = true;
  uint32_t corrupt_every = 0;  // words per corrupted word, 0 is off
  int reset_cycles = 12;
  bool verbose = false;
  std::string trace_file;
  uint32_t idle_interval_cycles = 1024;  // IDLE_INTERVAL reset value
  bool far_end = false;  // instance B replaced by the scripted far end on lane 0
  bool cg_test_en = false;  // every clock gate forced open from power-up
  int gate_rows = 15;    // gates listed in a clock gate report, most enabled first
};

// CLOCKS
// Rising edges are exact events. A falling edge is applied at the next evaluation of its
// instance at or after its nominal time, which halves the evaluations and changes nothing for
// logic on rising edges.
struct Clock {
  double period_ps = 1000.0;
  double next_ps = 0.0;  // next rising edge
  double fall_ps = 0.0;  // nominal falling edge while high
  bool level = false;
  bool running = true;
  uint64_t rises = 0;
  ps_t edge() const { return (ps_t)(next_ps + 0.5); }
  bool rising_at(ps_t t) const { return running && edge() == t; }
  bool fall_due(ps_t t) const { return level && (ps_t)(fall_ps + 0.5) <= t; }
};

class Harness;

// AXI4-STREAM MASTER
struct Packet {
  std::vector<uint8_t> bytes;
  bool user = false;      // TUSER on the last beat
  bool bad_keep = false;  // non-contiguous TKEEP on the last beat
  uint64_t id = 0;
};

struct PacketShape {
  int min_bytes = 1;
  int max_bytes = 4096;
  double gap_prob = 0.2;      // chance of an idle cycle between beats
  double user_prob = 0.0;
  double bad_keep_prob = 0.0;
  bool noise = false;  // random TKEEP and TUSER on beats without TLAST
  double start_prob = 1.0;  // chance per idle cycle of starting the next packet
};

struct AxisMaster {
  int dut = 0;
  int channel = 0;
  std::mt19937_64 rng;
  PacketShape shape;
  uint64_t packets_to_send = 0;
  uint64_t packets_started = 0;
  bool infinite = false;
  // drive state
  bool valid = false;
  uint64_t data = 0;
  uint8_t keep = 0;
  bool last = false;
  bool user = false;
  Packet current;
  size_t offset = 0;  // next byte of current
  bool have_packet = false;
  uint64_t accepted_beats = 0;
  uint64_t bad_keep_packets = 0;
  bool done() const { return !infinite && packets_started >= packets_to_send && !have_packet && !valid; }
  void drive(Harness& h);
  void next_beat();
};

struct BcMaster {
  int dut = 0;
  std::mt19937_64 rng;
  uint64_t messages_to_send = 0;
  uint64_t messages_started = 0;
  bool infinite = false;
  double gap_prob = 0.3;
  bool valid = false;
  uint64_t data = 0;
  bool done() const { return !infinite && messages_started >= messages_to_send && !valid; }
  void drive(Harness& h);
};

struct AxisSink {
  int dut = 0;
  int channel = 0;  // BC_INDEX for broadcast
  std::mt19937_64 rng;
  double ready_prob = 1.0;
  bool ready = false;
  // protocol check
  bool waiting = false;
  uint64_t held_data = 0;
  uint8_t held_keep = 0;
  bool held_last = false, held_user = false;
  void drive(Harness& h);
};

// APB4 MASTER
struct ApbOp {
  uint16_t addr = 0;
  bool write = false;
  uint32_t wdata = 0;
  uint8_t strb = 0xF;
  uint8_t prot = 0;
  // results
  bool done = false;
  uint32_t rdata = 0;
  bool slverr = false;
  int wait_states = 0;
  uint64_t start_cycle = 0;
  uint64_t done_cycle = 0;
};

struct ApbMaster {
  int dut = 0;
  enum State { IDLE, SETUP, ACCESS } state = IDLE;
  std::deque<std::shared_ptr<ApbOp>> queue;
  std::shared_ptr<ApbOp> active;
  std::shared_ptr<ApbOp> submit(uint16_t addr, bool write, uint32_t wdata = 0, uint8_t strb = 0xF, uint8_t prot = 0);
  void drive(Harness& h);
  void sample(Harness& h);
  bool idle() const { return state == IDLE && queue.empty(); }
};

// PHY AND CABLE
struct Symbol {
  ps_t arrival;
  uint8_t byte;
  bool k;
  bool err;
};

struct LaneWire {  // one lane in one direction
  int from = 0, to = 1, lane = 0;
  std::deque<Symbol> symbols;
  std::deque<std::pair<ps_t, bool>> signal_changes;  // arrival time, signal on
  bool signal_at_source = false;
  bool signal_at_sink = false;
  ps_t cut_from = -1, cut_until = -1;  // lane loss hook
  bool drop_ready = false;             // loss also drops the sink PHY ready
  // alignment
  bool locked = false;
  ps_t lock_start = -1;
  int offset = 0;
  uint64_t underruns = 0;
  // corruption
  uint64_t words_sent = 0;
  uint64_t next_corrupt = 0;
  uint64_t corrupted_words = 0;
  uint64_t flagged_words = 0;  // corruptions shown in phy_rx_err
  // Code-error burst at the receiving PHY: one random byte of eight flagged in each of the
  // next error_burst recovered-clock cycles that deliver data. Bytes and K flags stay as sent.
  int error_burst = 0;
  uint64_t burst_cycles = 0;
  std::mt19937_64 rng;
  // The hook sees each word as sent and may change it, and returns true when it did. Tests use
  // it to damage one chosen word or only to watch the lane.
  std::function<bool(uint32_t& word, uint8_t& k)> tamper;
  uint8_t tamper_err = 0;  // code-error flags per byte that the hook adds to the word it changed
  uint64_t tampered_words = 0;
  ps_t last_tamper = -1;  // sending time
  bool cut_at(ps_t t) const { return cut_from >= 0 && t >= cut_from && t < cut_until; }
};

// Damage of a chosen kind to one word on one lane
enum class WordDamage {
  FILL_TO_INVALID,  // FILL becomes an unknown K symbol, which the lane keeps as an extra word
  DATA_TO_FILL,     // a data word becomes FILL and is deleted, so the lane misses a word
  MARKER_COUNT,     // bit 0 of a lane marker's count is flipped
  MARKER_CODE_ERR,  // a lane marker arrives with a code error on its count byte
};

struct PhyEnd {  // PHY state of one instance
  bool powerdown[NUM_LANES] = {};
  bool ready[NUM_LANES] = {};
  ps_t ready_at[NUM_LANES] = {};
};

// LINE CHECKER (transmit side, one direction)
struct LineWord {
  uint32_t word;
  uint8_t k;
  bool corrupted;  // damaged on the cable
  ps_t time;
  uint32_t received = 0;  // as it reaches the far PHY, with its K and code-error flags
  uint8_t received_k = 0, received_err = 0;
};

struct FrameRecord {
  std::vector<uint32_t> words;  // SDF, data and EOP words as sent
  std::vector<uint8_t> kflags;
  int channel = 0;
  bool broadcast = false;
};

class Tlm;

class LineChecker {
 public:
  int from = 0;  // sending instance
  Harness* h = nullptr;
  Tlm* tlm = nullptr;
  uint64_t errors = 0;
  std::vector<std::string> messages;

  // statistics
  uint64_t words_total = 0, fill_words = 0, null_words = 0;
  uint64_t data_frames = 0, bc_frames = 0, idle_frames = 0, fcts = 0;
  uint64_t new_data_frames = 0, new_bc_frames = 0, new_fcts = 0;
  uint64_t new_frames_by_channel[NUM_CH] = {};
  std::vector<std::pair<ps_t, int>> frame_starts;  // new data frames, when recording
  bool record_starts = false;
  uint64_t acks = 0, nacks = 0, fulls = 0, retries = 0, replayed_items = 0, markers = 0;
  uint64_t payload_words = 0, resync_dropped = 0, fresh_starts = 0;
  uint64_t new_fcts_by_channel[NUM_CH + 1] = {};
  // line-word budget, counted while budget_on, one class per lane word slot
  enum BudgetClass { B_PAYLOAD, B_FRAME, B_BROADCAST, B_REPLAY, B_ACK, B_NACK, B_FCT, B_FULL, B_RETRY, B_IDLE,
                     B_LANE_SET, B_MARKER, B_NULL, B_FILL, B_LANE, B_UNPLACED, B_CLASSES };
  bool budget_on = false;
  uint64_t budget[B_CLASSES] = {};
  void print_budget(FILE* out, double window_ns) const;
  uint64_t damaged_frames = 0, resent_damaged = 0, unverifiable_damaged = 0;
  double worst_resend_cycles = 0;  // corrupted word to the clean resend of its frame end
  // damaged frames resent clean and waiting for the receiver's ACK or NACK that covers them
  std::vector<std::pair<int64_t, ps_t>> awaiting_ack;  // item, arrival of its first error
  std::vector<std::pair<int64_t, double>> accept_delays;  // item, cycles from error to acceptance

  void lane_word(int lane, const LineWord& w);
  void lane_silent(int lane);
  std::function<void(const LineWord&)> on_core_word;  // every core word in wire order
  void feedback(int pol, int seq, ps_t arrival);  // ACK or NACK from the far end
  void report(const char* fmt, ...);
  void dump_recent(FILE* out);
  std::deque<std::string> recent;

 private:
  // lane layer
  enum LaneState { LS_OFF, LS_INIT, LS_ACTIVE };
  LaneState lane_state[NUM_LANES] = {LS_OFF, LS_OFF, LS_OFF, LS_OFF};
  uint8_t last_init[NUM_LANES] = {};
  bool standby_sent[NUM_LANES] = {};
  std::deque<LineWord> lane_queue[NUM_LANES];
  int mask = 0;
  bool resync = false;  // a lane of the set was lost, wait for a marker
  bool hunting = false;  // resync ended inside a frame, wait for a frame start
  bool fresh_in_init[NUM_LANES] = {};
  bool fresh_before_item = false;  // link state restarted, no sequenced item since
  bool pol_unknown = false;  // a RETRY may have been lost with the lane share
  void lane_lost(int lane);
  void assemble();
  // beats
  bool beat_known = false;
  int beat_words = 0, beat_crc8 = 0, beat_ends = 0;
  uint64_t beats_since_marker = 0;
  bool marker_seen = false;
  int marker_count = -1;
  uint32_t last_marker_word = 0;
  int last_marker_lanes = 0;  // lanes whose copy of that marker was taken
  int words_since_marker = 1000;
  void marker(uint32_t word);
  // core word layer
  void core_word(const LineWord& w);
  void scw(const LineWord& w);
  void sequenced_item(int pol, int seq, const LineWord& w, int kind, const FrameRecord* frame);
  void fresh_start();
  void restart_line();
  enum FrameState { F_OUT, F_DATA, F_BC, F_IDLE } fstate = F_OUT;
  FrameRecord open;
  std::vector<uint8_t> crc_bytes;
  int frame_data_words = 0;
  uint64_t open_budget_data = 0, open_budget_other = 0;  // words of the open frame seen while budget_on
  void count(BudgetClass c) {
    if (budget_on) budget[c]++;
  }
  void flush_open(BudgetClass c);
  void budget_core_word(const LineWord& w);
  bool last_was_data = false;
  int idle_words = 0;
  // sequence state
  bool seq_started = false;
  int pol = 0;
  int64_t last_abs = 0, max_abs = 0;
  bool after_retry = false;
  bool jump_allowed = false;
  std::map<int64_t, FrameRecord> sent_items;
  std::map<int64_t, int> item_kind;
  ps_t last_sif_time = -1;
  bool item_since_sif = true;
  ps_t open_time = 0;
  ps_t open_damaged = -1;
  std::map<int64_t, ps_t> damaged;  // item, time of its first corrupted word
  // acknowledgements seen coming back, for the window bound
  std::deque<std::pair<ps_t, int>> feedback_queue;
  int64_t acked_bound = 0;
};

// REFERENCE MODEL
// Data-frame arbitration of one sender, with every channel ready. The test gives the register
// values and the slot timing, and every new data frame on the line is judged against the rule.
struct QosModel {
  bool on = false;
  int priority[NUM_CH] = {}, reservation[NUM_CH] = {};
  uint64_t schedule[NUM_CH] = {};  // bit t allows slot t
  int64_t credit[NUM_CH] = {};
  int64_t limit = 4096;
  int last = -1;  // channel of the last data frame
  ps_t slot_origin = 0;  // start of slot slot_at_origin
  int slot_at_origin = 0;
  double slot_ps = 0;
  double latency_min_ps = 0, latency_max_ps = 0;  // decision to frame start on the line
  uint64_t warmup = 0;                             // frames that update credit but are not judged
  uint64_t frames = 0, judged = 0, two_slots = 0, mismatches = 0;
  uint64_t by_channel[NUM_CH] = {};
  int slot_at(ps_t t) const;
  int winner(int slot) const;
};

struct ExpectedPacket {
  Packet packet;
  bool at_risk = false;  // may be cut or lost by a reset
  ps_t accepted_at = 0;
};

struct DeliveryStats {
  uint64_t packets = 0, bytes = 0;
};

class Tlm {
 public:
  Harness* h = nullptr;
  uint64_t errors = 0;
  std::vector<std::string> messages;

  // deliveries, direction d carries packets from instance d to instance 1-d
  std::deque<ExpectedPacket> expected[NUM_DUTS][NUM_CH + 1];
  Packet source_open[NUM_DUTS][NUM_CH];
  bool source_open_valid[NUM_DUTS][NUM_CH] = {};
  Packet sink_open[NUM_DUTS][NUM_CH];
  bool sink_open_valid[NUM_DUTS][NUM_CH] = {};
  DeliveryStats delivered[NUM_DUTS][NUM_CH + 1];
  uint64_t accepted_packets[NUM_DUTS][NUM_CH + 1] = {};
  uint64_t last_delivery_cycle = 0;
  uint64_t next_id = 1;

  // credit, direction d
  int64_t consumed[NUM_DUTS][NUM_CH + 1] = {};
  int64_t granted[NUM_DUTS][NUM_CH + 1] = {};
  std::deque<std::pair<ps_t, int>> pending_grants[NUM_DUTS];  // arrival, channel
  std::map<int64_t, bool> counted_fct[NUM_DUTS];              // by sender
  bool credit_suspended[NUM_DUTS] = {};
  bool at_risk[NUM_DUTS] = {};  // a reset is under way on this direction
  bool source_open_risk[NUM_DUTS][NUM_CH] = {};
  bool source_open_cut[NUM_DUTS][NUM_CH] = {};  // its prefix was delivered cut
  uint64_t credit_checks = 0;
  uint64_t cut_packets[NUM_DUTS] = {}, lost_packets[NUM_DUTS] = {};  // across link resets
  uint64_t lost_by_channel[NUM_DUTS][NUM_CH + 1] = {};
  uint64_t sink_bytes[NUM_DUTS] = {};  // every byte taken at the sinks, counted beat by beat
  QosModel qos[NUM_DUTS];

  void source_beat(int dut, int ch, uint64_t data, uint8_t keep, bool last, bool user);
  void source_bc(int dut, uint64_t data);
  void sink_beat(int dut, int ch, uint64_t data, uint8_t keep, bool last, bool user);
  void sink_bc(int dut, uint64_t data);
  void core_reset(int dut);
  void new_data_frame(int from, int ch, int data_words, ps_t t);
  void new_bc_frame(int from, ps_t t);
  void fct_on_line(int from, int ch, ps_t t, bool corrupted, int64_t item);
  void link_fresh(int from);
  void item_after_fresh(int from);
  void fresh_again(int from);
  void expect_link_reset();
  bool up_after_fresh[NUM_DUTS] = {};
  bool restarted[NUM_DUTS] = {};  // fresh INIT seen from this end since the reset was expected
  uint64_t owed() const;
  bool all_delivered() const;
  void finish_check();
  void report(const char* fmt, ...);
  void receive(int dir, int ch, const Packet& got) { complete(dir, ch, got); }  // far end deliveries

 private:
  void complete(int dir, int ch, const Packet& got);
  void apply_grants(int dir, ps_t t);
  void qos_frame(int from, int ch, ps_t t);
};

// CLOCK GATE ACTIVITY
struct GateActivity {
  std::string path;  // below ysl_top
  int flops = 0;
  uint64_t disabled = 0, total = 0;  // cycles of the gate's own clock in the window
  std::string domain;  // clk, tx, rx0 to rx3, or gated
};

struct GateReport {
  std::vector<GateActivity> gates;
  uint64_t core_cycles = 0, tx_cycles = 0, rx_cycles[NUM_LANES] = {};
  double disabled_share() const;  // weighted by the flops behind each gate
};

struct GateScope {  // one counter, registered on the first evaluation of its model
  int dut = 0;
  void* scope = nullptr;  // svScope
  std::string path;
  int flops = 0;
};

void print_gate_report(FILE* out, const char* label, const GateReport& report, int worst_gates);

// HARNESS
// Edges of one reset domain around its reset port. The logic is in reset from the third edge
// with the port low to the second edge after it rises, and transfers on the two edges at either
// end are real, because the logic still runs there.
struct ResetWindow {
  int low_edges = 0;            // edges with the port low since it fell
  int high_edges = RESET_LAG;   // edges with the port high since it rose, up to RESET_LAG
  bool held = false;            // the logic was in reset at the last edge
  bool edge(bool port_high) {   // one rising edge, with the port as sampled there
    if (!port_high) {
      high_edges = 0;
      held = ++low_edges > RESET_LAG;
    } else {
      low_edges = 0;
      held = high_edges < RESET_LAG;
      if (held) high_edges++;
    }
    return held;
  }
};

struct Dut {
  Vysl_top* top = nullptr;
  Clock clk, tx_clk, rx_clk[NUM_LANES];
  int core_reset_hold = 0, tx_reset_hold = 0, rx_reset_hold[NUM_LANES] = {};
  bool rst_n = false, tx_rst_n = false, rx_rst_n[NUM_LANES] = {};
  uint64_t cycles = 0;
  uint64_t reset_end_cycle = 0;
  ResetWindow core_window, tx_window;
  bool reset_pending_model = false;  // rst_n fell and the model has not yet seen the reset
  AxisMaster masters[NUM_CH];
  BcMaster bc_master;
  AxisSink sinks[NUM_CH + 1];
  ApbMaster apb;
  std::function<void(int)> on_core_reset_end;
  // reset window checks
  uint64_t port_violations = 0;
  uint64_t lanes_awake_cycles[NUM_LANES + 1] = {};  // by count of lanes not powered down
};

class FarEnd;
class Harness;

extern Harness* gate_registering_harness;  // the models register their counters here
extern int gate_registering_dut;

class Harness {
 public:
  Config cfg;
  VerilatedContext* ctx = nullptr;
  Dut dut[NUM_DUTS];
  PhyEnd phy[NUM_DUTS];
  LaneWire wire[NUM_DUTS][NUM_LANES];  // indexed by sending instance
  LineChecker line[NUM_DUTS];
  Tlm tlm;
  ps_t now = 0;
  uint64_t errors = 0;
  std::vector<std::string> messages;
  FILE* trace = nullptr;
  std::mt19937_64 rng;
  uint64_t evals = 0;
  uint64_t power_up_asserts = 0;  // assertion messages on the first RESET_LAG edges of a clock
  std::unique_ptr<FarEnd> far;  // set with Config::far_end

  explicit Harness(const Config& config);
  ~Harness();
  void step();
  bool run_cycles(uint64_t cycles);  // core cycles of A, false on watchdog
  bool run_until(const std::function<bool()>& done, uint64_t limit, const char* what);
  void error(const char* fmt, ...);
  bool failed() const;
  void print_summary(FILE* out);

  // reset hooks, cycles of the domain's own clock
  void reset_core(int d, int cycles);
  void reset_lane_tx(int d, int cycles);
  void reset_lane_rx(int d, int lane, int cycles);
  bool in_core_reset(int d) const { return !dut[d].rst_n; }

  // cable hooks
  void cut_lane(int from, int lane, double start_ns, double length_ns, bool drop_ready);
  void set_corruption(uint32_t every);
  void damage_word(int from, int lane, WordDamage kind, const std::function<bool()>& when = nullptr);

  // traffic
  void start_traffic(int d, const PacketShape& shape, uint64_t packets_per_channel, uint64_t bc_messages,
                     int channel_mask = 0xFF);
  void set_backpressure(double ready_prob);
  bool traffic_done() const;
  void stop_sources();  // every source ends with the packet it has started
  bool drain(uint64_t limit);  // all delivered, 3,000 more cycles, then the model's final check
  double core_period_ns(int d) const { return dut[d].clk.period_ps / 1000.0; }

  // clock gate counters, opened and closed once per run
  std::vector<GateScope> gate_scopes;
  void* gate_window_scope[NUM_DUTS] = {};
  void gate_window(bool open);
  GateReport gate_report(int d);

 private:
  void sample_core(int d);
  void drive_core(int d);
  void phy_status(int d);
  void phy_sample_tx(int d);
  void phy_drive_rx(int d, int lane, ps_t at);
  void far_tx();
  void check_reset_ports(int d);
  void check_tx_reset(int d);
};

// REGISTER ACCESS
// One APB access of instance d, run to completion; PSLVERR and a hang are errors
const char* end_name(int d);
uint32_t read_reg(Harness& h, int d, uint16_t addr);
void write_reg(Harness& h, int d, uint16_t addr, uint32_t value);

// Every channel of both instances sends packets of this shape for the rest of the run
void endless_traffic(Harness& h, const PacketShape& shape);

// PORT ACCESS
inline uint64_t wide64(const VlWide<16>& w, int index) {
  return (uint64_t)w[2 * index] | ((uint64_t)w[2 * index + 1] << 32);
}
inline void set_wide64(VlWide<16>& w, int index, uint64_t value) {
  w[2 * index] = (uint32_t)value;
  w[2 * index + 1] = (uint32_t)(value >> 32);
}
inline bool bit(uint64_t v, int n) { return (v >> n) & 1; }
std::string hex_bytes(const std::vector<uint8_t>& bytes, size_t from, size_t count);

// LANE TESTS
// Lane, bonding and long round-trip tests, found by the test name in Config::test.
void lane_test_configure(Config& c);
void lane_test_run(Harness& h);

// LANE ALIGNMENT TESTS
// Two ends that took different first lanes, found by the test name in Config::test.
void align_test_configure(Config& c);
void align_test_run(Harness& h);

// STANDBY LOSS TESTS
// A far end that powers a lane down soon after answering STANDBY, and lane losses before standby.
void standby_test_configure(Config& c);
void standby_test_run(Harness& h);
