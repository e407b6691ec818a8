// Transaction-level reference model of the engine
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "../net.h"

namespace model {

constexpr int kSessions = 32;
constexpr int kPages = 1024;
constexpr int kPageBytes = 256;
constexpr int kSessionPageCap = 64;
constexpr int kFitBeats = 11;
constexpr int kFlopBeats = 16;
constexpr int kOrderTypes = 4;
constexpr int kOverlayEntries = 11;

enum State {
  kClosed = 0,
  kSynSent,
  kSynReceived,
  kEstablished,
  kFinWait1,
  kFinWait2,
  kCloseWait,
  kClosing,
  kLastAck,
  kTimeWait,
};

enum Drop {
  kDropNone = 0,
  kDropMacError,
  kDropRunt,
  kDropTruncated,
  kDropDstMac,
  kDropEthertype,
  kDropVlan,
  kDropIpHeader,
  kDropIpOptions,
  kDropFragment,
  kDropIpChecksum,
  kDropNotTcp,
  kDropTcpHeader,
  kDropTcpOption,
  kDropTcpChecksum,
  kDropNoSession,
  kDropPaws,
  kDropSeqWindow,
  kDropOutOfOrder,
  kDropRstChallenge,
  kDropRstInvalid,
  kDropSynChallenge,
  kDropAckInvalid,
  kDropState,
  kDropReasons,
};

enum Result {
  kSent = 0,
  kAborted,
  kDeadline,
  kWindow,
  kStateResult,
  kRefused,
  kLength,
};

const char* state_name(int state);
const char* drop_name(int reason);
const char* result_name(int result);

struct GlobalConfig {
  MacAddr mac{};
  bool vlan = false;
  uint16_t vid = 0;
};

struct SessionConfig {
  MacAddr peer_mac{};
  bool vlan = false;
  uint16_t tci = 0;
  uint32_t local_ip = 0;
  uint32_t peer_ip = 0;
  uint16_t local_port = 0;
  uint16_t peer_port = 0;
  uint8_t ttl = 64;
  uint8_t dscp = 0;
  uint16_t mss = 1460;
  uint8_t wscale = 0;
  bool want_wscale = true;
  bool want_ts = true;
  uint32_t rcv_wnd = 65535;
  uint16_t msg_len[4] = {64, 64, 64, 64};
  uint32_t isn = 0;
};

struct Segment {
  uint32_t seq = 0;
  uint32_t len = 0;
  int type = 0;
  Bytes data;
  int pages() const { return (int)((len + kPageBytes - 1) / kPageBytes); }
};

// Control segments the engine owes after a received segment
enum Owed {
  kOweAck = 1,
  kOweDupAck = 2,
  kOweChallenge = 4,
  kOweRst = 8,
  kOweFastRtx = 16,
  kOweSynAck = 32,
};

struct RxOutcome {
  int reason = kDropNone;
  int session = -1;
  bool accepted = false;
  // Delivery's decision at the header: whether bytes went to the strategy, and from which SEQ
  bool delivery_decided = false;
  bool delivered = false;
  uint32_t deliver_seq = 0;
  Bytes good;
  unsigned owed = 0;
  uint32_t rst_seq = 0;
  bool reset = false;
  bool established = false;
  bool third_dupack = false;
  int state_before = kClosed;
  int state_after = kClosed;
  std::string note;
  // Set when the strategy stream fits none of the predictions the model allows
  std::string delivery_error;
};

// Timing and stream view of a received frame, for the delivery prediction. Without it every
// earlier decision counts as made before the frame's header and the stream is not consulted.
struct Arrival {
  // Cycle in which the MAC accepted the TCP flags beat (F), -1 when the frame ended before it
  int64_t flags_cycle = -1;
  // Cycle of the last beat (L), the session engine's slot for it when nothing is held back, and
  // the cycle the model looks at the stream
  int64_t last_cycle = 0;
  int64_t decide_cycle = 0;
  int64_t now = 0;
  // Payload bytes the strategy stream carried for a session from this frame's header on, and
  // the cycle of the first of them
  std::function<int(int session)> observed;
  std::function<int64_t(int session)> first_data;
  // Cycle of the first status beat of a session at or after a cycle: INT64_MAX when none has
  // come yet, INT64_MIN when that cycle is older than what the stream view keeps
  std::function<int64_t(int session, int64_t from)> status_after;
};

// A segment whose changes to the prediction and to the published state may still lie ahead of
// a later header of its session
struct InFlight {
  int64_t flags = 0;
  int64_t last = 0;
  bool sent = false;
  bool parser_drop = false;
  uint32_t from = 0;
  uint32_t end = 0;
  int64_t first_data = -1;
  // Cycles in which the session engine may take it (E). One value once its status beat shows
  // it, up to three while the engine may have held events back.
  std::vector<int64_t> decide;
  uint32_t rcv_nxt_after = 0;
  int state_before = 0;
  uint32_t edge_before = 0;
};

// State and send limit that a received segment replaced, and the cycle the order check sees the change
struct Replaced {
  int64_t from = 0;
  int state = kClosed;
  uint32_t limit = 0;
};

struct SessionModel {
  SessionConfig cfg;
  bool inserted = false;
  int state = kClosed;

  uint32_t iss = 0, irs = 0;
  uint32_t snd_una = 0, snd_nxt = 0, snd_wnd = 0, snd_wl1 = 0, snd_wl2 = 0, max_snd_wnd = 0;
  uint32_t rcv_nxt = 0;
  // Right edge of the receive window, which never moves left
  uint32_t rcv_lim = 0;
  uint8_t snd_shift = 0;
  uint8_t rcv_shift = 0;
  bool ts_on = false;
  bool ws_on = false;
  uint32_t ts_recent = 0;
  uint16_t peer_mss = 536;
  bool templates_built = false;

  int dupacks = 0;
  bool recovering = false;
  uint32_t recover = 0;

  bool fin_sent = false;
  bool close_requested = false;

  uint16_t ip_id = 0;
  std::deque<Segment> segments;
  // Segments held when the session last went to CLOSED
  std::deque<Segment> segments_at_close;
  Bytes delivered;
  // Every committed byte since OPEN, the first at SEQ ISN + 1
  Bytes committed;
  // Right edges seen for each RCV.NXT, newest last, so a frame's window can be judged on its ACK
  std::deque<std::pair<uint32_t, uint32_t>> edges;
  // Changes by received segments, oldest first
  std::deque<Replaced> replaced;
  // Delivery's prediction before the segments in flight, one value unless an unknown E left it open
  std::vector<uint32_t> predictions;
  int64_t prediction_cycle = INT64_MIN;
  std::vector<InFlight> in_flight;

  int pages_in_use() const;
  uint32_t snd_limit() const { return snd_una + snd_wnd; }
  uint32_t rcv_window() const { return rcv_lim - rcv_nxt; }
  void advance_edge();
  // Committed byte at SEQ x, or -1 when x was never committed
  int committed_at(uint32_t x) const;
  bool synchronized() const { return state >= kEstablished || state == kSynReceived; }
  bool order_state() const { return state == kEstablished || state == kCloseWait; }
};

// One order as seen at the strategy and MAC interfaces, in cycles
struct OrderRecord {
  int session = 0;
  int type = 0;
  uint64_t start_cycle = 0;
  int payload_beats = 0;
  int tlast_beat = -1;
  // The last beat's tkeep disagrees with the length
  bool keep_error = false;
  uint64_t last_beat_cycle = 0;
  // Cycle each payload beat was taken, or empty for one beat a cycle from the start
  std::vector<uint64_t> beat_cycles;
  int64_t commit_cycle = -1;
  int64_t abort_cycle = -1;
  struct Late {
    uint64_t cycle;
    int beat;
    uint8_t mask;
    uint64_t data;
  };
  std::vector<Late> late;
  Bytes payload;
};

struct OrderOutcome {
  int result = kSent;
  uint32_t seq = 0;
  bool frame_expected = true;
  bool late_exception = false;
  int late_exceptions = 0;
  // LATE_STROBE records: aux (0 commit, 1 abort, 2 late field) and data
  std::vector<std::pair<int, uint32_t>> late_records;
  // SENT may become DEADLINE because a late-field fold can still be running
  bool fold_uncertain = false;
  Bytes payload;
};

class EngineModel {
 public:
  GlobalConfig global;
  std::array<SessionModel, kSessions> sessions;

  // Options for rules the specification leaves open
  bool drop_without_ts = false;

  // Timer outcomes the test decides from the wire (TIME-WAIT, FIN-WAIT-2 timeout, retry limit)
  void timeout_close(int s) { close_session(sessions[s]); }

  void reset();

  // Host commands; return a refusal code (0 accepted)
  int insert(int s);
  int remove(int s);
  int open(int s);
  int close(int s);
  int abort(int s, bool* rst_sent, uint32_t* rst_seq);

  int free_pages() const;
  bool order_ready(int s, int type) const;
  bool order_ready(int s) const;
  int longest_message(int s) const;
  int window(int s, uint32_t rcv_wnd);

  RxOutcome receive(const Bytes& frame, bool mac_error, const Arrival* arrival = nullptr);
  int validate(const Bytes& frame, bool mac_error, Frame& parsed) const;
  int lookup(const Frame& parsed) const;

  // A received segment's change to the state or send limit reaches the order check in `from`
  void publish(int s, int64_t from, int state_before, uint32_t limit_before);

  // Order rules. The deadline cycle is the one in which the MAC accepted beat 5.
  OrderOutcome refused_or_launch(const OrderRecord& order, bool* refused) const;
  OrderOutcome resolve(const OrderRecord& order, int64_t beat5_cycle, bool apply);
  static uint64_t launch_delay(int payload_beats);

  // Timer events, applied when the harness sees their frame
  bool rto_fired(int s);
  void retransmitted(int s, uint32_t seq);

  uint64_t drop_counts[kDropReasons] = {};
  // Headers for which an unknown E left more than one outcome, and how many of them the stream
  // settled on an outcome other than the nominal one
  uint64_t open_predictions = 0;
  uint64_t held_outcomes = 0;
  // Segments sent from a byte other than RCV.NXT, and segments sent by a frame the parser drops
  uint64_t stale_deliveries = 0;
  uint64_t dropped_sent = 0;
  std::vector<std::string> log;

 private:
  RxOutcome synchronized_receive(SessionModel& m, const Frame& f, RxOutcome out);
  void delivery_step(SessionModel& m, int s, uint32_t seq, uint32_t len, uint32_t available, uint8_t flags,
                     const Arrival* arrival, RxOutcome& out);
  void late_parser_drop(const Bytes& bytes, const Arrival* arrival, RxOutcome& out);
  RxOutcome syn_sent_receive(SessionModel& m, const Frame& f, RxOutcome out);
  void reclaim(SessionModel& m);
  void close_session(SessionModel& m);
};

Bytes apply_late_fields(const OrderRecord& order, size_t length, uint64_t until_cycle,
                        int* ignored);
std::vector<bool> overlay_refused(const OrderRecord& order, size_t length, uint64_t until_cycle);
bool beat_arrived(const OrderRecord& order, int beat, uint64_t cycle);

// Data word of a LATE_STROBE record for an ignored late field
inline uint32_t late_field_data(int beat, uint8_t mask) { return (uint32_t)(beat & 0x7f) << 8 | mask; }

}  // namespace model
