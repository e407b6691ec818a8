// Top-level testbench: mtoe_top, its interface models, the peer and the reference model
#pragma once

#include <cstdarg>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <tuple>
#include <string>
#include <vector>

#include "Vmtoe_top.h"
#include "agents.h"
#include "model/engine_model.h"
#include "pcap.h"
#include "peer.h"

struct Options {
  std::string test;
  uint32_t seed = 1;
  uint64_t frames = 2000;
  uint64_t max_cycles = 2000000;
  std::string out_dir = ".";
  bool verbose = false;
  // Fuzz frame from which verbose notes start
  uint64_t verbose_from = UINT64_MAX;
};

struct TestAbort {
  std::string why;
};

// Everything a test sets for one session, engine and peer side
struct SessionSetup {
  model::SessionConfig engine;
  PeerConfig peer;
};

struct Readback {
  uint32_t state, snd_una, snd_nxt, rcv_nxt, snd_wnd, ts_recent, peer, pages;
};

// Timing figures a test measures, printed at the end. A figure that the specification gives no
// bound for is recorded with kNoTarget and printed only.
struct Measure {
  static constexpr int64_t kNoTarget = INT64_MAX;
  std::string name;
  std::vector<int64_t> samples;
  int64_t target;
  void add(int64_t v) { samples.push_back(v); }
  int64_t worst() const {
    int64_t w = INT64_MIN;
    for (int64_t v : samples) w = std::max(w, v);
    return w;
  }
};

class Bench {
 public:
  explicit Bench(const Options& options);
  ~Bench();

  Options options;
  std::unique_ptr<Vmtoe_top> top;
  uint64_t cycle = 0;
  std::mt19937 rng;

  MacTx mac_tx;
  MacRx mac_rx;
  Strategy strategy;
  Host host;
  Peer peer;
  model::EngineModel model;
  PcapWriter pcap;
  PcapWriter pcap_mutated;

  // Clocking
  void tick();
  void run(uint64_t cycles);
  void run_until(const std::function<bool()>& done, uint64_t timeout, const char* what);
  void reset(int cycles = 4);
  bool in_reset() const { return top->rst; }
  // order_ready bit of session s and message type t, and all four types of s
  bool ready(int s, int t) const;
  bool ready_all(int s) const;
  std::function<void()> before_edge;
  // Called once the inputs of the cycle are applied, to look at outputs that depend on them
  std::function<void()> after_eval;

  // Reporting
  void fail(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void note(const char* format, ...) __attribute__((format(printf, 2, 3)));
  int errors = 0;
  std::string context;
  std::vector<Measure> measures;
  Measure& measure(const std::string& name, int64_t target);
  void expect_warning(const std::string& pattern) { expected_warnings.push_back(pattern); }
  std::vector<std::string> expected_warnings;

  // Host helpers
  void configure_global(bool vlan = false, uint16_t vid = 0);
  void configure_session(int s, const SessionSetup& setup);
  int command(int s, int opcode, uint64_t timeout = 20000);
  Readback readback(int s);
  uint32_t counter(uint32_t addr);
  SessionSetup default_setup(int s) const;
  void open_session(int s, const SessionSetup& setup);

  // Checks against the model
  void finish();
  std::map<int, int> expected_exceptions;
  bool check_peer_stream = true;
  void check_session(int s, const char* where);
  void check_idle_stream(int s, const char* where);
  // The model takes each received frame a few cycles after its last beat, once the strategy
  // stream shows how much of it delivery sent, and follows the prediction that fits
  bool observe_delivery = false;
  static constexpr uint64_t kDeliveryView = 6;
  bool rx_model_idle() const { return deferred_rx_.empty(); }
  // Cycles count from 0 at the first cycle after reset, so the session engine's slots are even
  uint64_t since_reset(uint64_t c) const { return c - reset_end_cycle_; }
  // The session engine takes events in even cycles counted from this one
  bool odd_cycle(uint64_t c) const { return ((c - reset_end_cycle_) & 1) != 0; }
  bool quiet() const;
  void settle(uint64_t cycles = 400);

  // Order bookkeeping between the strategy, the MAC and the model
  struct PendingOrder {
    Strategy::Running run;
    model::OrderOutcome predicted;
    bool predicted_valid = false;
    bool refused = false;
    bool launched = false;
    int64_t beat5_cycle = -1;
    uint64_t first_valid = 0;
    bool finished = false;
    bool result_seen = false;
    bool strobes_accounted = false;
    bool frame_seen = false;
    uint32_t seq = 0;
    uint32_t result_seq = 0;
  };
  std::vector<PendingOrder> orders;
  // LATE_STROBE records the model expects: session, aux and data
  std::multiset<std::tuple<int, int, uint32_t>> expected_late_records;
  int order_frame_ = -1;
  uint64_t tx_frames_good = 0;
  std::vector<Frame> tx_log;
  std::vector<uint64_t> tx_log_cycle;
  uint64_t rx_frames_offered = 0;
  struct Retransmission {
    int session;
    uint32_t seq;
    uint64_t cycle;
    bool fast;
  };
  std::vector<Retransmission> retransmissions;
  // Retransmissions of a segment acknowledged just before their first beat
  uint64_t stale_retransmissions = 0;
  static constexpr uint64_t kStaleRetransmitCycles = 1000;
  std::vector<uint32_t> expected_rst[model::kSessions];
  // Cycle in which the latest close by a received segment was published, per session
  uint64_t close_published[model::kSessions] = {};
  static constexpr uint64_t kGrantToFirstBeat = 2;

  // Settings tests change
  std::vector<int> tolerated_results;
  bool rst_any_of[model::kSessions] = {};
  bool fast_owed[model::kSessions] = {};
  uint64_t fast_owed_cycle[model::kSessions] = {};
  bool fast_owed_idle[model::kSessions] = {};
  uint64_t fast_owed_frames[model::kSessions] = {};
  bool check_ack_monotonic = true;
  int64_t fast_target = 16;
  uint64_t tick_cycles = 8;
  uint64_t ts_div = 4;
  uint64_t time_wait_ts = 200;
  uint32_t rto_min = 100, rto_max = 4000, rto_init = 300;
  uint32_t delack = 20;
  uint32_t keepalive_ts = 1000000;
  uint32_t retry_limit = 8;
  uint32_t chack = 1000;
  // Segments of a session closed while one of its retransmissions was still on the wire
  std::deque<model::Segment> closed_segments[model::kSessions];
  // RSTs still owed by a connection when OPEN of its session completed, and that connection's
  // IP ID and header length
  std::vector<uint32_t> old_rst[model::kSessions];
  int32_t old_ip_id[model::kSessions] = {};
  size_t old_header[model::kSessions] = {};
  // Last ABORT of each session: the cycle it read done and the SYN-ACK it may still let out
  uint64_t abort_done[model::kSessions] = {};
  uint32_t abort_iss[model::kSessions] = {};
  uint32_t abort_rcv_nxt[model::kSessions] = {};
  bool syn_since_open[model::kSessions] = {};
  // A SYN-ACK or a frame from the control slot has left since the latest OPEN, so the slot that a
  // RST reads holds the agreed options. Before that a RST may leave without options.
  bool slot_seen[model::kSessions] = {};
  bool old_bare_ok[model::kSessions] = {};
  // Configuration at the latest OPEN of each session and at the OPEN before it. A RST still owed
  // by the older connection must carry its addresses and ports.
  model::SessionConfig connection_cfg[model::kSessions];
  model::SessionConfig old_cfg[model::kSessions];
  // Cycle in which a received segment's move out of SYN-SENT was published
  uint64_t left_syn_sent[model::kSessions] = {};

 private:
  void hook();
  void on_tx_frame(const MacTx::TxFrame& frame);
  void on_tx_beat(const MacTx::TxFrame& frame, int beat);
  void on_rx_frame(const MacRx::Entered& entered, bool link_idle, uint64_t tx_frames);
  void take_deferred_rx();
  void check_good_stream(int s);
  void on_order_start(const Strategy::Running& run);
  void on_order_finish(const Strategy::Running& run);
  void on_result(const Strategy::ResultEvent& event);
  void on_segment(const Strategy::Segment& segment);
  void check_engine_frame(int s, const Frame& f, const MacTx::TxFrame& raw, bool was_order, bool old_key);
  int old_connection_of(const Frame& f) const;
  void predict_order(PendingOrder& order);
  model::OrderRecord record_of(PendingOrder& order);
  void account_strobes(PendingOrder& order);

  uint32_t last_ack_sent_[model::kSessions] = {};
  bool ack_seen_[model::kSessions] = {};
  int32_t last_ip_id_[model::kSessions];
  int reset_cycles_ = 0;
  uint64_t reset_end_cycle_ = 0;
  uint32_t last_tsval_[model::kSessions] = {};
  struct DeferredRx {
    MacRx::Entered entered;
    bool link_idle;
    uint64_t tx_frames;
  };
  std::deque<DeferredRx> deferred_rx_;
  bool good_check_owed_[model::kSessions] = {};
  uint32_t old_snd_una_[model::kSessions] = {};
  uint64_t snd_una_moved_[model::kSessions] = {};
  // Recent advances of SND.UNA: the cycle the ACK entered and SND.UNA before it
  std::deque<std::pair<uint64_t, uint32_t>> una_history_[model::kSessions];
};

using TestFunction = std::function<void(Bench&)>;
void register_test(const std::string& name, TestFunction function);
std::vector<std::string> test_names();
