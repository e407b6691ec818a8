// Interface models around mtoe_top
#pragma once

#include <algorithm>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "Vmtoe_top.h"
#include "net.h"

class Bench;

// MAC transmit: 10 Gb/s slot pacing, frame reassembly, underrun check
class MacTx {
 public:
  struct Beat {
    uint64_t cycle;
    uint64_t data;
    uint8_t keep;
  };
  struct TxFrame {
    Bytes bytes;
    bool aborted = false;
    uint64_t first_valid_cycle = 0;
    std::vector<uint64_t> accept_cycles;
  };

  explicit MacTx(Bench& bench) : bench_(bench) {}

  // Pacing: 0 = always ready, 1 = fifteen slots in 32 cycles
  int pacing = 1;
  int phase = 0;
  bool hold = false;

  bool ready_in(uint64_t cycle) const;
  void drive(Vmtoe_top* top, uint64_t cycle);
  void sample(Vmtoe_top* top, uint64_t cycle);
  void reset_cut();

  bool in_frame() const { return in_frame_; }
  const TxFrame& current() const { return current_; }
  std::function<void(const TxFrame&)> on_frame;
  std::function<void(const TxFrame&, int beat)> on_beat;
  uint64_t frames = 0;
  uint64_t aborted_frames = 0;

 private:
  Bench& bench_;
  bool ready_ = false;
  bool in_frame_ = false;
  bool valid_seen_ = false;
  TxFrame current_;
};

// MAC receive: frames as beats, never driven while tready is low
class MacRx {
 public:
  struct RxFrame {
    Bytes bytes;
    bool bad = false;
    int gap = 0;
    int tag = 0;
  };
  struct Entered {
    RxFrame frame;
    uint64_t first_cycle;
    uint64_t last_cycle;
    std::vector<uint64_t> beat_cycles;
  };

  explicit MacRx(Bench& bench) : bench_(bench) {}

  void send(const Bytes& bytes, bool bad = false, int gap = 0, int tag = 0) {
    queue_.push_back({bytes, bad, gap, tag});
  }
  bool idle() const { return queue_.empty() && !active_; }
  void drive(Vmtoe_top* top, uint64_t cycle);
  void sample(Vmtoe_top* top, uint64_t cycle);
  void reset_cut();

  // Idle cycles inserted between frames by default
  int default_gap = 2;
  // Pacing: 0 = a beat in any cycle, 1 = fifteen slots in 32 cycles as on the transmit side. The
  // gap still counts cycles, and a frame's beat 0 then waits for the next slot.
  int pacing = 0;
  int phase = 0;
  bool slot_in(uint64_t cycle) const;
  // Probability (per mille) of an idle cycle inside a frame
  int bubble_permille = 0;
  std::function<void(const Entered&)> on_frame;
  std::function<void(const RxFrame&, int beat, uint64_t cycle)> on_beat;
  uint64_t frames = 0;
  uint32_t rng = 1;

 private:
  Bench& bench_;
  std::deque<RxFrame> queue_;
  bool active_ = false;
  size_t offset_ = 0;
  int wait_ = 0;
  int beat_ = 0;
  bool driving_ = false;
  uint64_t first_cycle_ = 0;
  std::vector<uint64_t> beat_cycles_;
};

// Strategy: order channel driver and receive stream collector
class Strategy {
 public:
  struct Late {
    int offset;
    int beat;
    uint8_t mask;
    uint64_t data;
  };
  struct Order {
    int session = 0;
    int type = 0;
    Bytes payload;
    int beats = -1;             // payload beats sent, -1 for the message length
    int commit_offset = 0;      // cycles after start acceptance, -1 none
    int abort_offset = -1;
    int extra_commit_offset = -1;
    std::vector<Late> late;
    int last_keep = -1;         // tkeep of the last payload beat, -1 for the one the length gives
    int payload_gap_after = -1; // beat index followed by a stall
    int payload_gap_cycles = 0;
    int delay = 0;              // idle cycles before start is raised
  };
  struct Running {
    Order order;
    bool started = false;
    uint64_t start_cycle = 0;
    int beats_sent = 0;
    int beats_total = 0;
    int stall = 0;
    uint64_t last_beat_cycle = 0;
    std::vector<uint64_t> beat_cycles;
    std::vector<uint64_t> commit_cycles, abort_cycles;
    std::vector<std::pair<uint64_t, Late>> late_cycles;
    bool done_payload = false;
    bool done_strobes = false;
    uint64_t id = 0;
  };
  struct ResultEvent {
    uint64_t cycle;
    int session;
    int code;
    uint32_t seq;
  };
  struct Segment {
    int session;
    Bytes data;
    bool good;
    uint64_t first_cycle;
    uint64_t status_cycle;
  };

  explicit Strategy(Bench& bench) : bench_(bench) {}

  void queue(const Order& order) { orders_.push_back(order); }
  bool idle() const { return orders_.empty() && !running_; }
  const Running* current() const { return running_ ? &run_ : nullptr; }
  // Strobe in this cycle, called between drive and the clock edge
  void force_strobe(Vmtoe_top* top, uint64_t cycle, bool abort) {
    if (!running_ || !run_.started) return;
    if (abort) {
      top->order_abort = 1;
      run_.abort_cycles.push_back(cycle);
    } else {
      top->order_commit = 1;
      run_.commit_cycles.push_back(cycle);
    }
  }
  bool hold_finish = false;
  // When set, a start is raised only in cycles where it returns true
  std::function<bool()> start_gate;
  void drive(Vmtoe_top* top, uint64_t cycle);
  void sample(Vmtoe_top* top, uint64_t cycle);
  void sample_results(Vmtoe_top* top, uint64_t cycle);
  void sample_stream(Vmtoe_top* top, uint64_t cycle);
  void reset_cut();

  std::function<void(const Running&)> on_start;
  std::function<void(const Running&)> on_finish;
  std::function<void(const ResultEvent&)> on_result;
  std::function<void(const Segment&)> on_segment;
  std::function<void(int session, uint64_t cycle, int beat)> on_data_beat;

  std::vector<ResultEvent> results;
  std::map<int, Bytes> good_stream;
  std::map<int, Bytes> open_bytes;
  std::map<int, uint64_t> open_first;
  uint64_t status_good = 0, status_bad = 0;
  // Beats as cycle, session and byte count (0 for a status beat), kept while log_data is set
  struct DataBeat {
    uint64_t cycle;
    int session;
    int bytes;
  };
  bool log_data = false;
  std::deque<DataBeat> data_log;
  uint16_t length_of(int session, int type) const;
  std::function<uint16_t(int, int)> message_length;

 private:
  Bench& bench_;
  std::deque<Order> orders_;
  bool running_ = false;
  Running run_;
  int delay_ = 0;
  uint64_t next_id_ = 0;
  bool start_valid_ = false;
  bool payload_valid_ = false;
};

// Host: AXI4-Lite master and exception sink
class Host {
 public:
  struct Access {
    bool write;
    uint32_t addr;
    uint32_t data;
    bool done = false;
    uint32_t result = 0;
    uint32_t resp = 0;
    bool aw_done = false, w_done = false, ar_done = false;
  };
  struct Exception {
    uint64_t cycle;
    uint64_t record;
    int code() const { return (int)(record >> 56); }
    int session() const { return (int)(record >> 48 & 0xff); }
    int aux() const { return (int)(record >> 32 & 0xffff); }
    uint32_t data() const { return (uint32_t)record; }
  };

  explicit Host(Bench& bench) : bench_(bench) {}

  uint32_t read(uint32_t addr);
  void write(uint32_t addr, uint32_t data);
  void drive(Vmtoe_top* top, uint64_t cycle);
  void sample(Vmtoe_top* top, uint64_t cycle);
  void reset_cut();

  int exc_ready_permille = 1000;
  // Leaves the AXI4-Lite pins to a test that drives them itself
  bool passive = false;
  std::vector<Exception> exceptions;
  uint32_t rng = 7;
  bool busy() const { return current_ != nullptr; }
  // Issue without waiting, for accesses in an exact cycle
  void issue(Access* access) { current_ = access; }

 private:
  Bench& bench_;
  Access* current_ = nullptr;
  bool exc_ready_ = true;
};
