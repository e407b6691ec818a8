// Long random traffic on eight sessions, checked against the model
#include <algorithm>
#include <cstdio>
#include <memory>
#include <set>

#include "common.h"

using namespace model;

namespace {

constexpr int kStressSessions = 8;

class Stress {
 public:
  explicit Stress(Bench& bench) : b(bench), random(bench.options.seed * 2246822519u + 3) {}

  Bench& b;
  std::mt19937 random;

  // Fault rates per mille, engine to peer and peer to engine
  int tx_drop = 0, tx_duplicate = 0, tx_hold = 0;
  int rx_drop = 0, rx_duplicate = 0, rx_hold = 0;

  struct HeldTx {
    int session;
    Frame frame;
    uint64_t release;
  };
  struct HeldRx {
    Bytes bytes;
    uint64_t release;
  };
  std::vector<HeldTx> held_tx;
  std::vector<HeldRx> held_rx;
  bool releasing = false;

  // Highest SEQ the peer has ever allowed, ACK plus window
  uint32_t right_edge[kStressSessions] = {};
  bool edge_known[kStressSessions] = {};
  size_t connection_start[kStressSessions] = {};
  uint32_t generation[kStressSessions] = {};

  std::map<std::string, uint64_t> counts;

  uint32_t pick(uint32_t n) { return n ? random() % n : 0; }
  bool chance(int permille) { return (int)pick(1000) < permille; }

  void faults(bool on) {
    tx_drop = on ? 30 : 0;
    tx_duplicate = on ? 15 : 0;
    tx_hold = on ? 20 : 0;
    rx_drop = on ? 30 : 0;
    rx_duplicate = on ? 20 : 0;
    rx_hold = on ? 25 : 0;
  }

  // Session parameters
  SessionSetup setup_for(int s) {
    SessionSetup setup = b.default_setup(s);
    model::SessionConfig& e = setup.engine;
    PeerConfig& p = setup.peer;
    e.want_ts = s % 4 != 3;
    e.want_wscale = s % 3 != 2;
    e.wscale = (uint8_t)pick(6);
    p.offer_ts = s % 5 != 4;
    p.offer_wscale = s % 6 != 5;
    p.wscale = (uint8_t)pick(5);
    e.rcv_wnd = e.want_wscale ? (1u << 18) : 65535;
    e.msg_len[0] = (uint16_t)(1 + pick(88));
    e.msg_len[1] = (uint16_t)(1 + pick(40));
    e.msg_len[2] = (uint16_t)(350 + pick(251));
    e.msg_len[3] = (uint16_t)(40 + pick(49));
    // ISNs just below 2^32, so both directions wrap early and during recoveries
    e.isn = 0u - (uint32_t)(200 + pick(1500)) + 0x00100000u * generation[s];
    p.isn = 0u - (uint32_t)(100 + pick(2000)) + 0x00200000u * generation[s];
    p.window = 20000 + pick(45536);
    return setup;
  }

  // Fault hooks
  void install() {
    b.peer.engine_filter = [this](int s, Frame& f) { return engine_to_peer(s, f); };
    b.peer.peer_filter = [this](int s, Frame& f) { return peer_to_engine(s, f); };
    b.after_eval = [this] { release_due(); };
  }

  Peer::Action engine_to_peer(int s, Frame& f) {
    if (!f.payload.empty() && edge_known[s] &&
        seq_gt(f.seq + (uint32_t)f.payload.size(), right_edge[s]))
      b.fail("session %d: data SEQ %u len %zu ends past the right edge %u the peer ever offered", s,
             f.seq, f.payload.size(), right_edge[s]);
    if (releasing) return Peer::kPass;
    if (chance(tx_drop)) {
      counts["tx dropped"]++;
      return Peer::kDrop;
    }
    if (chance(tx_hold)) {
      counts["tx held"]++;
      held_tx.push_back({s, f, b.cycle + 20 + pick(400)});
      return Peer::kDrop;
    }
    if (chance(tx_duplicate)) {
      counts["tx duplicated"]++;
      held_tx.push_back({s, f, b.cycle + pick(30)});
    }
    return Peer::kPass;
  }

  Peer::Action peer_to_engine(int s, Frame& f) {
    const Peer::Session& p = b.peer.session(s);
    if (f.flags & kAck) {
      bool syn = f.flags & kSyn;
      uint32_t window = syn ? f.window : (uint32_t)f.window << (p.ws_on ? p.cfg.wscale : 0);
      uint32_t edge = f.ack + window;
      if (!edge_known[s] || seq_gt(edge, right_edge[s])) right_edge[s] = edge;
      edge_known[s] = true;
    }
    if (f.flags & kSyn) return Peer::kPass;
    if (chance(rx_drop)) {
      counts["rx dropped"]++;
      return Peer::kDrop;
    }
    if (chance(rx_hold)) {
      counts["rx held"]++;
      held_rx.push_back({build_frame(f), b.cycle + 20 + pick(600)});
      return Peer::kDrop;
    }
    if (chance(rx_duplicate)) {
      counts["rx duplicated"]++;
      return Peer::kDuplicate;
    }
    return Peer::kPass;
  }

  void release_due(bool all = false) {
    if (releasing) return;
    releasing = true;
    for (size_t i = 0; i < held_tx.size();) {
      if (all || held_tx[i].release <= b.cycle) {
        HeldTx h = held_tx[i];
        held_tx.erase(held_tx.begin() + (long)i);
        b.peer.from_engine(h.frame, b.cycle);
      } else {
        i++;
      }
    }
    for (size_t i = 0; i < held_rx.size();) {
      if (all || held_rx[i].release <= b.cycle) {
        b.peer.send_bytes(held_rx[i].bytes);
        held_rx.erase(held_rx.begin() + (long)i);
      } else {
        i++;
      }
    }
    releasing = false;
  }

  // Keeps segments acknowledged while their retransmission may be on the wire, so that frame
  // still matches committed bytes when it ends
  void wrap_receive() {
    auto inner = b.mac_rx.on_frame;
    b.mac_rx.on_frame = [this, inner](const MacRx::Entered& entered) {
      std::deque<Segment> before[kStressSessions];
      for (int s = 0; s < kStressSessions; s++) before[s] = b.model.sessions[s].segments;
      inner(entered);
      for (int s = 0; s < kStressSessions; s++) {
        const SessionModel& m = b.model.sessions[s];
        for (const Segment& segment : before[s]) {
          bool kept = std::any_of(m.segments.begin(), m.segments.end(),
                                  [&](const Segment& x) { return x.seq == segment.seq; });
          if (kept) continue;
          auto& recent = b.closed_segments[s];
          recent.push_back(segment);
          while (recent.size() > 32) recent.pop_front();
        }
      }
    };
  }

  bool established(int s) const {
    return b.model.sessions[s].state == kEstablished &&
           b.peer.session(s).state == Peer::kEstablished;
  }

  // Orders with random types, lengths, strobes and late fields
  Strategy::Order random_order(int s) {
    int type = (int)pick(4);
    int length = b.model.sessions[s].cfg.msg_len[type];
    int beats = (length + 7) / 8;
    Strategy::Order order = make_order(b, s, type, -1);
    order.delay = (int)pick(4);
    int reach = std::max(14, beats + 4);
    uint32_t kind = pick(100);
    if (kind < 55) {
      order.commit_offset = (int)pick((uint32_t)reach);
      counts["order commit"]++;
    } else if (kind < 67) {
      order.abort_offset = (int)pick((uint32_t)reach);
      if (chance(500)) order.commit_offset = order.abort_offset + (int)pick(3);
      counts["order abort"]++;
    } else if (kind < 72) {
      counts["order no strobe"]++;
    } else if (kind < 80) {
      order.commit_offset = (int)pick(12);
      if (chance(500))
        order.extra_commit_offset = order.commit_offset + 1 + (int)pick(6);
      else
        order.abort_offset = order.commit_offset + 1 + (int)pick(6);
      counts["order second strobe"]++;
    } else if (kind < 87 && beats > 1) {
      order.beats = beats + (chance(500) ? 1 : -1);
      order.commit_offset = (int)pick((uint32_t)reach);
      counts["order wrong length"]++;
    } else if (kind < 92 && beats > 2) {
      order.commit_offset = (int)pick(10);
      order.payload_gap_after = (int)pick((uint32_t)beats - 1);
      order.payload_gap_cycles = 30 + (int)pick(20);
      counts["order payload stall"]++;
    } else {
      order.commit_offset = (int)pick(12);
      counts["order commit"]++;
    }

    // Late fields at distinct offsets up to t+10, or after the deciding strobe
    int first_strobe = -1;
    if (order.commit_offset >= 0) first_strobe = order.commit_offset;
    if (order.abort_offset >= 0 && (first_strobe < 0 || order.abort_offset < first_strobe))
      first_strobe = order.abort_offset;
    std::set<int> used;
    int fields = (int)pick(4);
    for (int i = 0; i < fields; i++) {
      int offset = (int)pick(11);
      if (first_strobe >= 0 && first_strobe <= 10 && chance(200)) offset = first_strobe + 1 + (int)pick(8);
      if (used.count(offset)) continue;
      used.insert(offset);
      Strategy::Late late;
      late.offset = offset;
      late.beat = (int)pick((uint32_t)beats + 1);
      late.mask = (uint8_t)(random() | 1);
      late.data = (uint64_t)random() << 32 | random();
      order.late.push_back(late);
      counts["late field"]++;
    }
    return order;
  }

  // Adversarial segments, each with its own expected drop
  void hostile(int s) {
    Peer& peer = b.peer;
    Peer::Session& p = peer.session(s);
    const SessionModel& m = b.model.sessions[s];
    uint32_t window = m.cfg.rcv_wnd;
    Frame f;
    uint32_t kind = pick(7);
    int gap = chance(300) ? 0 : -1;
    switch (kind) {
      case 0:
        // In window but not exact
        f = peer.make_segment_at(s, m.rcv_nxt + 1 + pick(std::min<uint32_t>(window - 1, 5000)), kRst, {});
        counts["rst in window"]++;
        break;
      case 1:
        f = peer.make_segment_at(s, m.rcv_nxt + pick(4000), kSyn | (chance(500) ? kAck : 0), {});
        counts["syn"]++;
        break;
      case 2:
        if (!p.ts_on) return;
        f = peer.make_segment_at(s, p.snd_nxt, kAck | kPsh, random_bytes(b, 1 + pick(60)));
        f.options.tsval = m.ts_recent - 1 - pick(100000);
        counts["stale timestamp"]++;
        break;
      case 3:
        f = peer.make_segment_at(s, m.rcv_nxt + window + pick(100000), kAck | kPsh,
                                 random_bytes(b, 1 + pick(60)));
        counts["seq past window"]++;
        break;
      case 4:
        f = peer.make_segment_at(s, m.rcv_nxt - 70000 - pick(100000), kAck | kPsh,
                                 random_bytes(b, 1 + pick(60)));
        counts["seq below window"]++;
        break;
      case 5:
        f = peer.make_segment_at(s, p.snd_nxt, kAck, {});
        f.ack = m.snd_nxt + 0x10000 + pick(100000);
        counts["ack past snd.nxt"]++;
        break;
      default:
        f = peer.make_segment_at(s, p.snd_nxt, kAck, {});
        f.ack = m.snd_una - m.max_snd_wnd - 1000 - pick(100000);
        counts["ack too old"]++;
        break;
    }
    peer.send_bytes(build_frame(f), false, gap);
  }

  // The peer resends whatever the engine has not acknowledged, oldest first
  void peer_retransmit(int s) {
    Peer::Session& p = b.peer.session(s);
    if (p.state != Peer::kEstablished) return;
    std::vector<uint32_t> seqs;
    for (auto& [seq, data] : p.sent) seqs.push_back(seq);
    std::sort(seqs.begin(), seqs.end(),
              [&](uint32_t x, uint32_t y) { return x - p.snd_una < y - p.snd_una; });
    for (uint32_t seq : seqs) {
      b.peer.retransmit(s, seq);
      counts["peer retransmission"]++;
    }
  }

  // Faults off, held frames out, and every byte in both directions acknowledged
  void quiesce(const char* where) {
    faults(false);
    release_due(true);
    uint64_t limit = b.cycle + 200000;
    for (;;) {
      b.settle(150);
      bool done = true;
      for (int s = 0; s < kStressSessions; s++) {
        const SessionModel& m = b.model.sessions[s];
        const Peer::Session& p = b.peer.session(s);
        if (m.state == kClosed) continue;
        if (m.snd_una != m.snd_nxt || !p.sent.empty()) done = false;
        if (!p.sent.empty()) peer_retransmit(s);
      }
      if (done) break;
      if (b.cycle > limit) {
        b.fail("%s: traffic did not settle with every byte acknowledged", where);
        throw TestAbort{"quiesce"};
      }
      b.run(300);
    }
  }

  void check_all(const char* where) {
    for (int s = 0; s < kStressSessions; s++) {
      b.check_session(s, where);
      const SessionModel& m = b.model.sessions[s];
      if (m.state == kClosed) continue;
      Readback r = b.readback(s);
      if (!seq_le(r.snd_una, r.snd_nxt))
        b.fail("%s: session %d SND.UNA %u past SND.NXT %u", where, s, r.snd_una, r.snd_nxt);
      if (edge_known[s] && seq_gt(r.snd_nxt, right_edge[s]))
        b.fail("%s: session %d SND.NXT %u past the peer's right edge %u", where, s, r.snd_nxt,
               right_edge[s]);

      // The peer holds exactly the committed bytes of this connection
      Bytes committed;
      for (size_t i = connection_start[s]; i < b.orders.size(); i++) {
        const Bench::PendingOrder& o = b.orders[i];
        if (o.run.order.session == s && o.predicted_valid && o.predicted.result == kSent)
          committed.insert(committed.end(), o.predicted.payload.begin(), o.predicted.payload.end());
      }
      if (b.peer.session(s).received != committed)
        b.fail("%s: session %d peer received %zu bytes, %zu committed", where, s,
               b.peer.session(s).received.size(), committed.size());
    }
    check_drop_counters(b, where);
  }

  // Runs queued work to completion with the faults as set
  void drain(uint64_t timeout = 60000) {
    b.run_until([&] { return b.strategy.idle() && b.mac_rx.idle(); }, timeout, "queued traffic");
  }

  // Round types

  void busy_round() {
    faults(true);
    b.mac_rx.default_gap = (int)std::vector<int>{0, 2, 2, 14}[pick(4)];
    int orders = 1 + (int)pick(6);
    for (int i = 0; i < orders; i++) b.strategy.queue(random_order((int)pick(kStressSessions)));
    int senders = (int)pick(4);
    for (int i = 0; i < senders; i++) {
      int s = (int)pick(kStressSessions);
      if (!established(s)) continue;
      size_t size = 1 + pick(400);
      size_t segment = 1 + pick(200);
      b.peer.send_data(s, random_bytes(b, size), segment, chance(300) ? 0 : -1);
      counts["peer data"]++;
    }
    int hostiles = (int)pick(3);
    for (int i = 0; i < hostiles; i++) {
      int s = (int)pick(kStressSessions);
      if (established(s)) hostile(s);
    }
    drain();
    b.run(pick(800));
    if (chance(400))
      for (int s = 0; s < kStressSessions; s++) peer_retransmit(s);
  }

  // The peer's window closes just before an order's deadline, then opens again
  void window_round() {
    quiesce("before window change");
    int s = (int)pick(kStressSessions);
    if (!established(s)) return;
    Peer::Session& p = b.peer.session(s);
    PeerConfig saved = p.cfg;
    const SessionConfig& c = b.model.sessions[s].cfg;
    bool long_message = chance(500);
    int type = long_message ? 2 : (int)pick(2);
    p.cfg.window = chance(500) ? 0 : pick(c.msg_len[type]);
    size_t index = b.orders.size();
    if (long_message) {
      // The launch waits for the payload, so an ACK sent at the start lands before beat 5
      b.strategy.queue(make_order(b, s, type, 5));
      b.run_until([&] { return b.orders.size() > index; }, 2000, "long order start");
      b.peer.send_frame(s, b.peer.make_segment(s, kAck, {}), 0);
    } else {
      uint64_t entered = b.mac_rx.frames;
      b.peer.send_ack(s);
      b.run_until([&] { return b.mac_rx.frames > entered; }, 2000, "window update to enter");
      b.strategy.queue(make_order(b, s, type, 3));
    }
    b.run_until([&] { return b.orders.size() > index && b.orders[index].result_seen; }, 4000,
                "order result under a closing window");
    const Bench::PendingOrder& o = b.orders[index];
    counts[std::string("window closed, ") + result_name(o.predicted.result)]++;
    if (long_message && !o.refused && o.predicted.result != kWindow)
      b.fail("session %d: order with the window closed before its launch predicted %s", s,
             result_name(o.predicted.result));

    // A few more starts while closed, then the window opens with frames in flight
    for (int i = 0; i < 2; i++) b.strategy.queue(random_order(s));
    b.run(pick(3000));
    p.cfg = saved;
    p.cfg.window = 20000 + pick(45536);
    b.peer.send_ack(s);
    for (int i = 0; i < 3; i++) b.strategy.queue(random_order(s));
    drain();
  }

  // Commit or abort in the cycle beat 5 is accepted, or in the deadline cycle after it
  void deadline_round() {
    int s = (int)pick(kStressSessions);
    if (!established(s)) return;
    int variant = (int)pick(4);
    static const char* names[] = {"abort on beat 5", "abort on deadline", "commit on beat 5",
                                  "commit on deadline"};
    bool abort = variant < 2;
    uint64_t after = variant % 2;
    size_t index = b.orders.size();
    // Beat 5 is recorded only after the edge, so its cycle is found from the MAC's own pacing
    b.before_edge = [this, index, abort, after] {
      const Strategy::Running* run = b.strategy.current();
      if (!run || !run->started || index >= b.orders.size()) return;
      const MacTx& mac = b.mac_tx;
      bool order_frame = mac.in_frame() && mac.current().first_valid_cycle > run->start_cycle;
      bool beat5_now = order_frame && mac.current().accept_cycles.size() == 5 && mac.ready_in(b.cycle);
      int64_t beat5 = b.orders[index].beat5_cycle;
      bool fire = after == 0 ? beat5_now : beat5 >= 0 && b.cycle == (uint64_t)beat5 + 1;
      if (fire) b.strategy.force_strobe(b.top.get(), b.cycle, abort);
    };
    b.strategy.hold_finish = true;
    b.strategy.queue(make_order(b, s, (int)pick(2), -1));
    b.run_until([&] { return b.orders.size() > index && (b.orders[index].beat5_cycle >= 0 ||
                                                          b.orders[index].result_seen); },
                4000, "beat 5 of the order");
    b.run(4);
    b.strategy.hold_finish = false;
    b.run_until([&] { return b.orders[index].result_seen && b.strategy.idle(); }, 4000, "result");
    b.before_edge = nullptr;
    const Bench::PendingOrder& o = b.orders[index];
    counts[std::string(names[variant]) + ", " + result_name(o.predicted.result)]++;
  }

  // The peer holds its ACKs so the RTO fires and backs off
  void silent_round() {
    faults(false);
    int s = (int)pick(kStressSessions);
    if (!established(s)) return;
    Peer::Session& p = b.peer.session(s);
    p.auto_ack = false;
    int orders = 2 + (int)pick(6);
    for (int i = 0; i < orders; i++) b.strategy.queue(random_order(s));
    drain();
    b.run(2000 + pick(6000));
    p.auto_ack = true;
    b.peer.send_ack(s);
    counts["peer silent"]++;
  }

  // One data frame lost in a run of orders, so the peer's duplicate ACKs start a recovery
  void fast_round() {
    faults(false);
    int s = (int)pick(kStressSessions);
    if (!established(s)) return;
    int losses = 1 + (int)chance(300);
    auto lost = std::make_shared<int>(0);
    auto inner = b.peer.engine_filter;
    b.peer.engine_filter = [this, s, losses, lost, inner](int session, Frame& f) {
      bool lose = session == s && !f.payload.empty() && !releasing && *lost < losses && chance(400);
      if (lose) {
        (*lost)++;
        counts["tx dropped for recovery"]++;
        return Peer::kDrop;
      }
      return inner(session, f);
    };
    int orders = 5 + (int)pick(6);
    for (int i = 0; i < orders; i++) {
      Strategy::Order order = make_order(b, s, (int)pick(4), 2 + (int)pick(6));
      order.delay = (int)pick(40);
      b.strategy.queue(order);
    }
    drain();
    b.run(500 + pick(2000));
    b.peer.engine_filter = inner;
  }

  // Exact RST or host ABORT, then the slot reopens with a fresh ISN near 2^32
  void reset_round() {
    quiesce("before reset");
    int s = (int)pick(kStressSessions);
    if (!established(s)) return;
    bool use_rst = chance(500);
    if (use_rst) {
      b.peer.session(s).state = Peer::kClosed;
      b.peer.send_frame(s, b.peer.make_segment(s, kRst, {}));
      counts["peer rst"]++;
    } else {
      b.command(s, reg::kCmdAbort);
      counts["host abort"]++;
    }
    b.settle(300);
    if (b.model.sessions[s].state != kClosed) b.fail("session %d: model not closed after reset", s);
    b.check_session(s, "after reset");
    open_again(s);
  }

  void open_again(int s) {
    generation[s]++;
    SessionSetup setup = setup_for(s);
    b.configure_session(s, setup);
    b.model.sessions[s].delivered.clear();
    b.strategy.good_stream[s].clear();
    b.closed_segments[s].clear();
    edge_known[s] = false;
    connection_start[s] = b.orders.size();
    b.command(s, reg::kCmdOpen);
    b.run_until([&] { return b.model.sessions[s].state == kEstablished && b.ready_all(s); },
                20000, "session reopened");
    b.peer.send_ack(s);
    b.settle(50);
  }
};

void stress_mix(Bench& bench) {
  uint64_t rounds = bench.options.frames;
  bench.options.max_cycles = rounds * 60000 + 2000000;
  bench.retry_limit = 15;
  bool vlan = bench.options.seed & 1;
  for (const char* pattern : {"Previous segment", "ACKed segment that wasn't captured", "Out-Of-Order", "out-of-order",
                              "retransmission", "Connection reset", "Duplicate", "window", "Window",
                              "Keep-Alive", "reused", "Spurious"})
    bench.expect_warning(pattern);

  auto stress = std::make_unique<Stress>(bench);
  Stress& st = *stress;
  bench.reset(8);
  bench.configure_global(vlan, 100);
  st.install();
  st.wrap_receive();
  for (int s = 0; s < kStressSessions; s++) {
    bench.open_session(s, st.setup_for(s));
    bench.peer.send_ack(s);
  }
  bench.settle(100);

  for (uint64_t round = 0; round < rounds; round++) {
    char context[64];
    snprintf(context, sizeof context, "stress seed %u round %llu", bench.options.seed,
             (unsigned long long)round);
    bench.context = context;
    uint32_t kind = st.pick(100);
    if (kind < 70)
      st.busy_round();
    else if (kind < 80)
      st.window_round();
    else if (kind < 86)
      st.deadline_round();
    else if (kind < 90)
      st.silent_round();
    else if (kind < 96)
      st.fast_round();
    else
      st.reset_round();
    if (round % 10 == 9 || round + 1 == rounds) {
      st.quiesce(context);
      st.check_all(context);
    }
    if (bench.errors) break;
  }

  // Close every session and wait out TIME-WAIT, the pool must be full
  bench.context = "stress close";
  st.quiesce("before close");
  for (int s = 0; s < kStressSessions; s++)
    if (bench.model.sessions[s].state == kEstablished) bench.command(s, reg::kCmdClose);
  bench.settle(400);
  for (int s = 0; s < kStressSessions; s++)
    if (bench.model.sessions[s].state != kTimeWait)
      bench.fail("session %d in %s after CLOSE", s, state_name(bench.model.sessions[s].state));
  bench.run((bench.time_wait_ts + 2) * bench.ts_div * bench.tick_cycles + 200);
  for (int s = 0; s < kStressSessions; s++)
    if (bench.model.sessions[s].state == kTimeWait) bench.model.timeout_close(s);
  uint32_t free_pages = bench.host.read(reg::kFreePages);
  if (free_pages != (uint32_t)kPages) bench.fail("FREE_PAGES %u with every session closed", free_pages);

  uint64_t results[7] = {};
  for (const Bench::PendingOrder& o : bench.orders)
    if (o.predicted_valid) results[o.predicted.result]++;
  printf("stress_mix: %llu rounds, %zu orders (", (unsigned long long)rounds, bench.orders.size());
  for (int r = 0; r < 7; r++) printf("%s%s %llu", r ? ", " : "", result_name(r), (unsigned long long)results[r]);
  int fast = 0, near_wrap = 0;
  for (const Bench::Retransmission& r : bench.retransmissions) {
    fast += r.fast;
    near_wrap += r.seq + 4096u < 8192u;
  }
  printf("), %zu retransmissions (%d fast, %d within 4 KiB of SEQ 2^32)\n", bench.retransmissions.size(),
         fast, near_wrap);
  for (auto& [name, count] : st.counts) printf("  %s: %llu\n", name.c_str(), (unsigned long long)count);
  bench.context.clear();
  bench.finish();
}

// RETRY counts consecutive RTO expiries, so single expiries separated by ACKs of new data never
// reach the limit
void stress_retry_count(Bench& bench) {
  bench.retry_limit = 4;
  bring_up(bench, {0});
  bench.expect_warning("Previous segment");
  bench.expect_warning("ACKed segment that wasn't captured");
  bench.expect_warning("retransmission");
  bench.peer.send_ack(0);
  bench.settle(50);
  for (int round = 0; round < 8; round++) {
    uint32_t lost = bench.model.sessions[0].snd_nxt;
    bool dropped = false;
    bench.peer.engine_filter = [lost, &dropped](int, Frame& f) {
      if (f.payload.empty() || f.seq != lost || dropped) return Peer::kPass;
      dropped = true;
      return Peer::kDrop;
    };
    size_t before = bench.retransmissions.size();
    run_order(bench, make_order(bench, 0, 0, 3), 4);
    bench.run_until([&] { return bench.retransmissions.size() > before; }, 100000, "RTO retransmission");
    bench.settle(300);
    bench.peer.engine_filter = nullptr;
    if (bench.model.sessions[0].snd_una != bench.model.sessions[0].snd_nxt)
      bench.fail("round %d: retransmission not acknowledged", round);
    bench.check_session(0, "after one RTO expiry and its ACK");
    if (bench.errors) break;
  }
  for (const Host::Exception& e : bench.host.exceptions)
    if (e.code() == reg::kExcRetryLimit)
      bench.fail("RETRY_LIMIT @%llu with SND.UNA %u after single RTO expiries separated by ACKs",
                 (unsigned long long)e.cycle, e.data());
  bench.finish();
}

struct Register {
  Register() {
    register_test("stress_mix", stress_mix);
    register_test("stress_retry_count", stress_retry_count);
  }
} registration;

}  // namespace
