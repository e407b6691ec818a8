// Shared steps of the top-level tests
#pragma once

#include <set>

#include "../bench.h"
#include "../registers.h"

// Starvation limit of the fairness hold, in cycles
const uint64_t kStarveLimit = 256;

// Cycles the MAC model needs for a frame of `bytes` at 10 Gb/s pacing, worst phase
inline int64_t frame_cycles(size_t bytes) { return (int64_t)(((bytes + 7) / 8) * 32 + 14) / 15 + 1; }

// Drops the first copy of each listed SEQ on its way to the peer
struct LossPlan {
  std::set<uint32_t> drop;
  std::set<uint32_t> dropped;
  Peer::Action operator()(int, Frame& f) {
    if (!f.payload.empty() && drop.count(f.seq) && !dropped.count(f.seq)) {
      dropped.insert(f.seq);
      return Peer::kDrop;
    }
    return Peer::kPass;
  }
};

inline Bytes random_bytes(Bench& bench, size_t n) {
  Bytes b(n);
  for (uint8_t& x : b) x = (uint8_t)bench.rng();
  return b;
}

// Reset, global configuration and the given sessions established
inline void bring_up(Bench& bench, std::initializer_list<int> sessions,
                     const std::function<void(int, SessionSetup&)>& adjust = nullptr,
                     bool vlan = false) {
  bench.reset(8);
  bench.configure_global(vlan, 100);
  for (int s : sessions) {
    SessionSetup setup = bench.default_setup(s);
    if (adjust) adjust(s, setup);
    bench.open_session(s, setup);
  }
  bench.settle(100);
}

// Other peer addresses, ports and ISNs for session s, moved by step
struct SetupShift {
  uint8_t mac;
  uint32_t peer_ip;
  uint16_t local_port;
  uint16_t peer_port;
  uint32_t engine_isn;
  uint32_t peer_isn;
};

inline SessionSetup shifted_setup(const Bench& bench, int s, uint32_t step, const SetupShift& shift) {
  SessionSetup setup = bench.default_setup(s);
  setup.engine.peer_mac[4] = shift.mac;
  setup.engine.peer_ip = shift.peer_ip + step;
  setup.engine.local_port = (uint16_t)(shift.local_port + step);
  setup.engine.peer_port = (uint16_t)(shift.peer_port + step);
  setup.engine.isn += shift.engine_isn * (step + 1);
  setup.peer.mac = setup.engine.peer_mac;
  setup.peer.ip = setup.engine.peer_ip;
  setup.peer.engine_port = setup.engine.local_port;
  setup.peer.port = setup.engine.peer_port;
  setup.peer.isn += shift.peer_isn * (step + 1);
  return setup;
}

inline Strategy::Order make_order(Bench& bench, int session, int type, int commit = 4) {
  Strategy::Order order;
  order.session = session;
  order.type = type;
  order.payload = random_bytes(bench, bench.model.sessions[session].cfg.msg_len[type]);
  order.commit_offset = commit;
  return order;
}

// Peer-side warnings of connections that end in a RST
inline void expect_rst_warnings(Bench& bench) {
  bench.expect_warning("Connection reset");
  bench.expect_warning("Previous segment");
  bench.expect_warning("ACKed segment that wasn't captured");
  bench.expect_warning("retransmission");
  bench.expect_warning("Dup ACK");
}

// Drop counters against the model, one 32-bit counter per reason
inline void check_drop_counters(Bench& bench, const char* where) {
  for (int reason = 1; reason < model::kDropReasons; reason++) {
    uint32_t count = bench.host.read(reg::kDropBase + 4u * (uint32_t)reason);
    if (count != (uint32_t)bench.model.drop_counts[reason])
      bench.fail("%s: drop counter %s is %u, model %llu", where, model::drop_name(reason), count,
                 (unsigned long long)bench.model.drop_counts[reason]);
  }
}

// Runs one order on an idle link and waits for its result
inline const Bench::PendingOrder& run_order(Bench& bench, const Strategy::Order& order,
                                            uint64_t settle = 60) {
  size_t before = bench.orders.size();
  bench.strategy.queue(order);
  bench.run_until([&] { return bench.orders.size() > before && bench.orders[before].result_seen; },
                  5000, "order result");
  bench.settle(settle);
  return bench.orders[before];
}

// Cycle in which the MAC model accepts beat 5 of a frame presented from cycle first
inline uint64_t beat5_cycle(const Bench& bench, uint64_t first) {
  int beats = 0;
  for (uint64_t c = first;; c++)
    if (bench.mac_tx.ready_in(c) && ++beats == 6) return c;
}

inline bool pure_ack(const Frame& f) {
  return f.payload.empty() && (f.flags & kAck) && !(f.flags & (kSyn | kFin | kRst));
}

// Engine frames of one session from the log, from index `from` on
inline std::vector<size_t> frames_of(Bench& bench, int s, size_t from, bool (*keep)(const Frame&)) {
  std::vector<size_t> found;
  for (size_t i = from; i < bench.tx_log.size(); i++)
    if (bench.peer.find(bench.tx_log[i]) == s && keep(bench.tx_log[i])) found.push_back(i);
  return found;
}

// Polls the readback until the session shows `state`, returns the cycle
inline uint64_t wait_state(Bench& bench, int s, int state, uint64_t timeout, const char* what) {
  uint64_t limit = bench.cycle + timeout;
  while (bench.cycle < limit) {
    bench.command(s, reg::kCmdReadback);
    if ((int)(bench.host.read(reg::kRbState) & 15) == state) return bench.cycle;
    bench.run(150);
  }
  bench.fail("session %d did not reach %s within %llu cycles (%s)", s, model::state_name(state),
             (unsigned long long)timeout, what);
  throw TestAbort{what};
}

// Current TSval, estimated from the newest stamped engine frame
inline uint32_t ts_now(Bench& bench) {
  const uint64_t ts_cycles = bench.ts_div * bench.tick_cycles;
  for (size_t i = bench.tx_log.size(); i-- > 0;)
    if (bench.tx_log[i].options.has_ts)
      return bench.tx_log[i].options.tsval + (uint32_t)((bench.cycle - bench.tx_log_cycle[i]) / ts_cycles);
  return 0;
}

// Waits until the TSval clock is well inside an aligned block of 1,000 ticks
inline void align_ts_block(Bench& bench) {
  const uint64_t ts_cycles = bench.ts_div * bench.tick_cycles;
  bench.run_until([&] { uint32_t m = ts_now(bench) % 1000; return m >= 20 && m < 600; }, 2000 * ts_cycles,
                  "TSval phase");
}

// Engine frames of the log from index `from` on that carry the 4-tuple of configuration c
inline std::vector<size_t> frames_with_key(const Bench& bench, const model::SessionConfig& c, size_t from) {
  std::vector<size_t> found;
  for (size_t i = from; i < bench.tx_log.size(); i++) {
    const Frame& f = bench.tx_log[i];
    if (f.src_ip == c.local_ip && f.dst_ip == c.peer_ip && f.src_port == c.local_port && f.dst_port == c.peer_port)
      found.push_back(i);
  }
  return found;
}

// Frames of one 4-tuple in the log, as flags and SEQ, for failure messages
inline std::string list_frames(const Bench& bench, const model::SessionConfig& c, size_t from) {
  std::string text;
  for (size_t i : frames_with_key(bench, c, from))
    text += " " + flags_text(bench.tx_log[i].flags) + "@" + std::to_string(bench.tx_log[i].seq) + "(cycle " +
            std::to_string(bench.tx_log_cycle[i]) + ")";
  return text.empty() ? " none" : text;
}

// OPEN of session s with a peer that leaves the SYN unanswered. Returns the ISS once the SYN has
// left.
inline uint32_t open_without_answer(Bench& bench, int s, const SessionSetup& setup) {
  bench.configure_session(s, setup);
  bench.peer.session(s).answer_syn = false;
  if (!bench.model.sessions[s].inserted) bench.command(s, reg::kCmdInsert);
  size_t mark = bench.tx_log.size();
  bench.command(s, reg::kCmdOpen);
  bench.run_until([&] { return !frames_with_key(bench, setup.engine, mark).empty(); }, 5000, "SYN");
  const Frame& syn = bench.tx_log[frames_with_key(bench, setup.engine, mark)[0]];
  if (syn.flags != kSyn || syn.seq != bench.model.sessions[s].iss)
    bench.fail("session %d: first frame after OPEN is %s SEQ %u, expected SYN at the ISS %u", s,
               flags_text(syn.flags).c_str(), syn.seq, bench.model.sessions[s].iss);
  return bench.model.sessions[s].iss;
}

// The peer's SYN crossing ours, returned once its last beat has entered. The session is then in
// SYN-RECEIVED for the model.
inline void enter_crossed_syn(Bench& bench, int s) {
  bench.peer.send_crossed_syn(s, bench.model.sessions[s].iss);
  bench.run_until([&] { return bench.mac_rx.idle(); }, 500, "crossed SYN to enter");
  if (bench.model.sessions[s].state != model::kSynReceived)
    bench.fail("session %d: model in %s after the crossed SYN", s, model::state_name(bench.model.sessions[s].state));
}

// A MAC held with mac_tx.hold takes frames again from cycle `release` on
inline void release_mac_at(Bench& bench, uint64_t release) {
  bench.before_edge = [&bench, release] {
    if (bench.cycle >= release) bench.mac_tx.hold = false;
  };
}

// Waits for the release that release_mac_at set up, then removes it
inline void wait_mac_release(Bench& bench, uint64_t timeout) {
  bench.run_until([&] { return !bench.mac_tx.hold; }, timeout, "MAC release");
  bench.before_edge = nullptr;
}

// Runs until the model owes session s no RST, for 10,000 cycles at most, then settles
inline void wait_owed_rst(Bench& bench, int s) {
  for (uint64_t limit = bench.cycle + 10000; bench.cycle < limit && !bench.expected_rst[s].empty();) bench.run(50);
  bench.settle(100);
}

// Opens the next connection of session s on setup, after a new lookup entry if `reinsert`, and
// waits until it is established. Returns the log index before its first command.
inline size_t open_next_connection(Bench& bench, int s, const SessionSetup& setup, bool reinsert) {
  bench.configure_session(s, setup);
  size_t mark = bench.tx_log.size();
  if (reinsert) {
    bench.command(s, reg::kCmdDelete);
    bench.command(s, reg::kCmdInsert);
  }
  bench.command(s, reg::kCmdOpen);
  bench.run_until([&] { return bench.model.sessions[s].state == model::kEstablished && bench.ready_all(s); }, 20000,
                  "handshake of the next connection");
  return mark;
}

// New bytes from the peer, kept in its own record so later checks see them as sent
inline Frame peer_data(Bench& bench, int s, const Bytes& data, uint32_t seq) {
  Peer::Session& p = bench.peer.session(s);
  Frame f = bench.peer.make_segment_at(s, seq, kAck | kPsh, data);
  uint32_t end = seq + (uint32_t)data.size();
  if (seq_gt(end, p.snd_nxt)) {
    size_t fresh = end - p.snd_nxt;
    Bytes tail(data.end() - (long)fresh, data.end());
    p.sent[p.snd_nxt] = tail;
    p.sent_stream.insert(p.sent_stream.end(), tail.begin(), tail.end());
    p.snd_nxt = end;
  }
  return f;
}
