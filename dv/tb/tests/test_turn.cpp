// The control class's turn at a hold, and a fast retransmission behind a hold frame
#include <set>

#include "common.h"

using namespace model;

namespace {

const int64_t kRequestLatency = 24;

// Every frame on the MAC transmit port, whole or cut. The session is the last byte of the peer
// MAC that default_setup gives it, so a cut frame is still placed.
struct WireLog {
  struct Entry {
    uint64_t first;
    uint64_t last;
    bool cut;
    bool order;
    int session;
    uint32_t seq;
    size_t payload;
    bool pure;
  };
  std::vector<Entry> frames;

  void attach(Bench& bench) {
    auto forward = bench.mac_tx.on_frame;
    bench.mac_tx.on_frame = [this, &bench, forward](const MacTx::TxFrame& raw) {
      Entry e{raw.first_valid_cycle, raw.accept_cycles.back(), raw.aborted, bench.order_frame_ >= 0, -1, 0, 0, false};
      const Bytes& b = raw.bytes;
      if (b.size() >= 6) e.session = b[5];
      if (b.size() >= 42) e.seq = (uint32_t)b[38] << 24 | b[39] << 16 | b[40] << 8 | b[41];
      Frame f;
      if (!raw.aborted && parse_frame(b, f).empty()) {
        e.payload = f.payload.size();
        e.pure = pure_ack(f);
      }
      frames.push_back(e);
      forward(raw);
    };
  }

  std::string describe(size_t from, size_t to) const {
    std::string text;
    for (size_t i = from; i < to && i < frames.size(); i++) {
      char item[64];
      const Entry& f = frames[i];
      snprintf(item, sizeof item, " %s%d%s@%llu", f.order ? "O" : "S", f.session, f.cut ? "(cut)" : "",
               (unsigned long long)f.first);
      text += item;
    }
    return text;
  }
};

// Orders of 16 bytes on session s, each queued while the one before is running, so every start
// is raised as soon as s_start_ready allows
struct OrderStream {
  Bench& bench;
  int session;
  size_t base = 0;
  size_t queued = 0;

  OrderStream(Bench& b, int s) : bench(b), session(s) {}
  void start() {
    base = bench.orders.size();
    queued = 0;
    bench.before_edge = [this] {
      if (queued <= bench.orders.size() - base) {
        bench.strategy.queue(make_order(bench, session, 0, 1));
        queued++;
      }
    };
  }
  void stop() {
    bench.before_edge = nullptr;
    bench.run_until([&] { return bench.strategy.idle(); }, 2000, "order stream to end");
  }
};

void expect_loss_warnings(Bench& bench) {
  for (const char* warning :
       {"Previous segment", "ACKed segment that wasn't captured", "Out-Of-Order", "retransmission", "Dup ACK"})
    bench.expect_warning(warning);
}

// The first retransmission of session s logged from index mark on
Bench::Retransmission next_retransmission(Bench& bench, int s, size_t mark, uint64_t timeout, const char* what) {
  auto find = [&]() -> int {
    for (size_t i = mark; i < bench.retransmissions.size(); i++)
      if (bench.retransmissions[i].session == s) return (int)i;
    return -1;
  };
  bench.run_until([&] { return find() >= 0; }, timeout, what);
  return bench.retransmissions[(size_t)find()];
}

// Sessions without timestamps and with the RTO fixed at rto cycles. Type 0 is 16 bytes except on
// session long_session, where it is 1,024.
void bring_up_fixed_rto(Bench& bench, std::initializer_list<int> sessions, uint32_t rto, int phase,
                        int long_session = -1) {
  bench.tick_cycles = 1;
  bench.rto_min = bench.rto_init = bench.rto_max = rto;
  bench.retry_limit = 60;
  bench.mac_tx.pacing = 1;
  bench.peer.engine_filter = nullptr;
  bring_up(bench, sessions, [long_session](int s, SessionSetup& setup) {
    setup.engine.want_ts = false;
    setup.peer.offer_ts = false;
    setup.engine.msg_len[0] = s == long_session ? 1024 : 16;
  });
  bench.mac_tx.phase = phase;

  // One ACK settles SND.WND, because the SYN-ACK window is not scaled
  for (int s : sessions) bench.peer.send_ack(s);
  bench.settle(50);
}

}  // namespace

// A stream of 16-byte orders on session 0 while sessions 1 to 3 lose every copy of one segment,
// so their RTO retransmissions (RTO 200 cycles) come back faster than one per hold. Sessions 4 to
// 6 each owe one duplicate ACK, from an out-of-order segment that enters at a different point of
// the hold cycle. Every whole lower-class frame in the stream ends a hold. A hold served by an RTO
// retransmission while a duplicate ACK was already requested must be followed by a hold that
// sends a control frame. Each ACK must leave within two hold intervals of its request.
//
// A hold interval follows the Readiness rules. The wait passes the limit 257 cycles after the
// grant before, an order may have started in that cycle, its beat 0 comes at most 5 cycles after
// the start, and the hold frame is granted in the cycle after its tlast and shows beat 0 two
// cycles later. Three cycles of tolerance cover where the count starts, and two cover the start.
static void hold_turn(Bench& bench) {
  expect_loss_warnings(bench);
  const int stream_session = 0;
  const std::vector<int> rto_sessions = {1, 2, 3};
  const std::vector<int> ack_sessions = {4, 5, 6};
  const int64_t tolerance = 3;
  const int64_t start_gap = 2;
  const int64_t grant_delay = (int64_t)Bench::kGrantToFirstBeat;
  const int64_t interval =
      (int64_t)kStarveLimit + 1 + tolerance + start_gap + 5 + frame_cycles(54 + 16) + 1 + grant_delay;
  const int64_t ack_bound = 2 * interval + kRequestLatency;
  printf("hold interval %lld cycles, ACK bound %lld cycles\n", (long long)interval, (long long)ack_bound);
  WireLog wire;
  wire.attach(bench);
  OrderStream stream(bench, stream_session);

  for (int round = 0; round < 3; round++) {
    int phase = (round * 13) % 32;
    char context[64];
    snprintf(context, sizeof context, "round %d, phase %d", round, phase);
    bench.context = context;
    bring_up_fixed_rto(bench, {0, 1, 2, 3, 4, 5, 6}, 200, phase);

    // Every copy of one segment on each RTO session is lost
    bool dropping = true;
    bench.peer.engine_filter = [&dropping](int s, Frame& f) {
      return dropping && s >= 1 && s <= 3 && !f.payload.empty() ? Peer::kDrop : Peer::kPass;
    };
    for (int s : rto_sessions) {
      const Bench::PendingOrder& o = run_order(bench, make_order(bench, s, 0, 1), 5);
      if (o.predicted.result != kSent)
        bench.fail("session %d: lost order ended %s", s, result_name(o.predicted.result));
    }

    // Out-of-order segments entering, by the source MAC of the peer
    std::vector<uint64_t> entered(kSessions, 0);
    auto forward_rx = bench.mac_rx.on_frame;
    bench.mac_rx.on_frame = [&, forward_rx](const MacRx::Entered& e) {
      Frame f;
      if (parse_frame(e.frame.bytes, f).empty() && f.payload.size() == 20 && e.frame.bytes[11] < kSessions)
        entered[e.frame.bytes[11]] = e.last_cycle;
      forward_rx(e);
    };

    size_t frames_mark = wire.frames.size();
    size_t log_mark = bench.tx_log.size();
    uint64_t stream_begin = bench.cycle;
    stream.start();
    const uint64_t offsets[3] = {300 + 41 * (uint64_t)round, 1250 + 67 * (uint64_t)round,
                                 2200 + 97 * (uint64_t)round};
    for (int k = 0; k < 3; k++) {
      bench.run(stream_begin + offsets[k] - bench.cycle);
      int s = ack_sessions[(size_t)k];
      Peer::Session& p = bench.peer.session(s);
      bench.peer.send_frame(s, bench.peer.make_segment_at(s, p.snd_nxt + 100, kAck | kPsh, random_bytes(bench, 20)));
    }
    auto acked = [&] {
      for (int s : ack_sessions)
        if (frames_of(bench, s, log_mark, pure_ack).empty()) return false;
      return true;
    };
    bench.run_until(acked, 3 * (uint64_t)interval + 500, "every duplicate ACK sent whole");
    bench.run(2 * (uint64_t)interval);
    stream.stop();
    bench.mac_rx.on_frame = forward_rx;
    dropping = false;
    for (int s : rto_sessions) {
      const SessionModel& m = bench.model.sessions[s];
      bench.run_until([&] { return m.snd_una == m.snd_nxt; }, 3000, "lost segments to be acknowledged");
    }
    bench.settle(300);

    // Holds are the whole lower-class frames between the first and the last order of the stream
    size_t begin = frames_mark, end = wire.frames.size();
    while (begin < end && !wire.frames[begin].order) begin++;
    while (end > begin && !wire.frames[end - 1].order) end--;
    std::vector<size_t> holds;
    for (size_t i = begin; i < end; i++)
      if (!wire.frames[i].order && !wire.frames[i].cut) holds.push_back(i);
    auto is_rto = [&](const WireLog::Entry& f) {
      return f.session >= 1 && f.session <= 3 && f.payload > 0;
    };
    auto is_ack = [&](const WireLog::Entry& f) { return f.session >= 4 && f.session <= 6 && f.pure; };
    std::map<int, size_t> served;
    std::string kinds;
    for (size_t h = 0; h < holds.size(); h++) {
      const WireLog::Entry& f = wire.frames[holds[h]];
      kinds += is_rto(f) ? " R" : is_ack(f) ? " C" : " ?";
      kinds += std::to_string(f.session);
      if (!is_rto(f) && !is_ack(f))
        bench.fail("hold frame of session %d @%llu is neither an RTO retransmission nor a duplicate ACK", f.session,
                   (unsigned long long)f.first);
      if (is_ack(f) && !served.count(f.session)) served[f.session] = h;
    }
    printf("%s: %zu orders, %zu holds:%s\n", context, bench.orders.size() - stream.base, holds.size(), kinds.c_str());
    for (int s : rto_sessions) {
      int cut = 0, whole = 0;
      for (size_t i = begin; i < end; i++)
        if (!wire.frames[i].order && wire.frames[i].session == s) (wire.frames[i].cut ? cut : whole)++;
      printf("%s: session %d's RTO retransmission cut %d times and sent whole %d times in the stream\n", context, s,
             cut, whole);
    }

    // After an RTO hold with an ACK already requested at its grant, the next hold is a control frame.
    // The grant is the cycle after the order tlast ahead of the hold frame.
    int turns = 0;
    for (size_t h = 0; h < holds.size(); h++) {
      const WireLog::Entry& f = wire.frames[holds[h]];
      if (!is_rto(f)) continue;
      const WireLog::Entry& ahead = wire.frames[holds[h] - 1];
      if (!ahead.order) {
        bench.fail("RTO hold frame @%llu does not follow an order:%s", (unsigned long long)f.first,
                   wire.describe(std::max(holds[h], (size_t)2) - 2, holds[h] + 1).c_str());
        continue;
      }
      uint64_t grant = ahead.last + 1;
      int waiting = -1;
      for (int s : ack_sessions) {
        bool requested = entered[s] && entered[s] + (uint64_t)kRequestLatency < grant;
        bool unserved = !served.count(s) || served[s] > h;
        if (requested && unserved) waiting = s;
      }
      if (waiting < 0) continue;
      turns++;
      if (h + 1 >= holds.size()) {
        bench.fail("session %d's duplicate ACK waited at the RTO hold @%llu, and no hold followed", waiting,
                   (unsigned long long)f.first);
        continue;
      }
      const WireLog::Entry& next = wire.frames[holds[h + 1]];
      if (!is_ack(next))
        bench.fail("hold @%llu went to session %d's RTO retransmission while session %d's duplicate ACK waited "
                   "(requested by @%llu), and the next hold @%llu went to session %d, not to a control frame",
                   (unsigned long long)f.first, f.session, waiting,
                   (unsigned long long)(entered[waiting] + kRequestLatency), (unsigned long long)next.first,
                   next.session);
    }
    if (turns == 0) bench.fail("no RTO hold found a duplicate ACK waiting, so the case did not arise");

    // Each ACK within two holds of its request
    for (int s : ack_sessions) {
      if (!entered[s]) {
        bench.fail("session %d's out-of-order segment was not seen entering", s);
        continue;
      }
      if (!served.count(s)) {
        bench.fail("session %d's duplicate ACK was not sent whole at a hold of the stream", s);
        continue;
      }
      const WireLog::Entry& f = wire.frames[holds[served[s]]];
      int64_t wait = (int64_t)f.first - (int64_t)entered[s];
      int ahead = 0;
      for (size_t h = 0; h < served[s]; h++)
        if (wire.frames[holds[h]].first > entered[s] + (uint64_t)(kRequestLatency + grant_delay)) ahead++;
      printf("%s: session %d's duplicate ACK %lld cycles after its segment, behind %d holds\n", context, s,
             (long long)wait, ahead);
      if (ahead > 1) bench.fail("session %d's duplicate ACK was served behind %d holds after its request", s, ahead);
      bench.measure("hold_turn_ack_cycles", ack_bound).add(wait);
    }
    for (int s = 0; s <= 6; s++) bench.check_session(s, "after the stream");
    bench.finish();
  }
  bench.context.clear();
  bench.mac_tx.phase = 0;
  bench.peer.engine_filter = nullptr;
}

// B's RTO retransmission of 1,024 bytes ends a hold behind a stream of 16-byte orders on A, and
// while it is on the wire C's third duplicate ACK enters. B's frame must be sent whole, and C's
// fast retransmission must start after its tlast, behind at most the order started behind it.
static void fast_behind_hold(Bench& bench) {
  expect_loss_warnings(bench);
  const int kA = 0, kB = 1, kC = 2;
  const uint64_t rto_cycles = 1500;
  WireLog wire;
  wire.attach(bench);
  OrderStream stream(bench, kA);

  for (int round = 0; round < 6; round++) {
    int trigger = 12 + 16 * round;
    int phase = (round * 11) % 32;
    char context[64];
    snprintf(context, sizeof context, "round %d, phase %d, %d beats", round, phase, trigger);
    bench.context = context;
    bring_up_fixed_rto(bench, {kA, kB, kC}, (uint32_t)rto_cycles, phase, kB);

    // First copies of B's order and of C's second and third orders are lost
    std::set<uint32_t> drop, dropped;
    bench.peer.engine_filter = [&](int, Frame& f) {
      if (!f.payload.empty() && drop.count(f.seq) && !dropped.count(f.seq)) {
        dropped.insert(f.seq);
        return Peer::kDrop;
      }
      return Peer::kPass;
    };
    uint32_t b_lost = bench.model.sessions[kB].snd_nxt;
    drop.insert(b_lost);
    const Bench::PendingOrder& b_order = run_order(bench, make_order(bench, kB, 0, 4), 5);
    if (b_order.predicted.result != kSent || b_order.beat5_cycle < 0) bench.fail("B's order was not sent");
    uint64_t expiry = (uint64_t)std::max<int64_t>(b_order.beat5_cycle, 0) + rto_cycles;

    // C's orders late enough that its own RTO stays far off
    if (bench.cycle + 600 < expiry) bench.run(expiry - 600 - bench.cycle);
    uint32_t c_first = bench.model.sessions[kC].snd_nxt;
    drop.insert(c_first + 16);
    drop.insert(c_first + 32);
    for (int i = 0; i < 3; i++) run_order(bench, make_order(bench, kC, 0, 1), 5);
    bench.settle(50);
    const SessionModel& mc = bench.model.sessions[kC];
    if (mc.snd_una != c_first + 16 || mc.snd_nxt != c_first + 48)
      bench.fail("session C: SND.UNA %u and SND.NXT %u, expected the first of three orders acknowledged", mc.snd_una,
                 mc.snd_nxt);
    bench.peer.session(kC).auto_ack = false;
    if (bench.cycle + 300 > expiry) {
      bench.fail("setup ran past B's RTO");
      continue;
    }
    bench.run(expiry - 300 - bench.cycle);

    // B's hold frame, then C's duplicate ACKs while it is on the wire
    size_t frames_mark = wire.frames.size();
    size_t mark = bench.retransmissions.size();
    uint64_t stream_begin = bench.cycle;
    stream.start();
    bench.run_until(
        [&] {
          if (!bench.mac_tx.in_frame()) return false;
          const MacTx::TxFrame& f = bench.mac_tx.current();
          return f.first_valid_cycle > stream_begin && f.bytes.size() >= 6 && f.bytes[5] == kB &&
                 (int)f.accept_cycles.size() >= trigger;
        },
        rto_cycles + 2000, "B's RTO retransmission at the hold");
    for (int gap : {0, 2, 2}) bench.peer.send_frame(kC, bench.peer.make_segment(kC, kAck, {}), gap);
    bench.run_until([&] { return bench.mac_rx.idle(); }, 200, "C's duplicate ACKs to enter");
    if (!bench.fast_owed[kC]) {
      bench.fail("model owes C no fast retransmission after its third duplicate ACK");
      stream.stop();
      continue;
    }
    uint64_t third = bench.fast_owed_cycle[kC];
    Bench::Retransmission fast = next_retransmission(bench, kC, mark, 3000, "C's fast retransmission");
    bench.run(100);
    stream.stop();
    bench.peer.session(kC).auto_ack = true;
    bench.peer.send_ack(kC);
    bench.run_until([&] { return mc.snd_una == mc.snd_nxt; }, 10000, "C's last hole to be acknowledged");
    const SessionModel& mb = bench.model.sessions[kB];
    bench.run_until([&] { return mb.snd_una == mb.snd_nxt; }, 3 * rto_cycles, "B's segment to be acknowledged");
    bench.settle(300);

    // B's frame at the hold, C's fast retransmission and what lies between
    int b_frame = -1, c_frame = -1;
    for (size_t i = frames_mark; i < wire.frames.size(); i++) {
      const WireLog::Entry& f = wire.frames[i];
      if (f.order) continue;
      if (b_frame < 0 && f.session == kB && f.last - f.first + 1 >= (uint64_t)trigger) b_frame = (int)i;
      if (c_frame < 0 && f.session == kC && f.first == fast.cycle) c_frame = (int)i;
    }
    if (b_frame < 0 || c_frame < 0) {
      bench.fail("B's hold frame or C's fast retransmission not found on the wire:%s",
                 wire.describe(frames_mark, wire.frames.size()).c_str());
      bench.finish();
      continue;
    }
    const WireLog::Entry& fb = wire.frames[(size_t)b_frame];
    const WireLog::Entry& fc = wire.frames[(size_t)c_frame];
    std::string seen = wire.describe((size_t)std::max(b_frame - 2, (int)frames_mark), (size_t)c_frame + 2);
    if (!fast.fast || fast.seq != c_first + 16)
      bench.fail("C's retransmission SEQ %u %s, expected the fast one of SEQ %u", fast.seq, fast.fast ? "fast" : "RTO",
                 c_first + 16);
    if (third < fb.first || third > fb.last)
      bench.fail("C's third duplicate ACK @%llu did not enter while B's frame was on the wire (@%llu to @%llu)",
                 (unsigned long long)third, (unsigned long long)fb.first, (unsigned long long)fb.last);
    if (fb.cut || fb.seq != b_lost || fb.payload != 1024)
      bench.fail("B's frame at the hold was %s with %zu bytes of SEQ %u, expected whole with 1,024 bytes of SEQ %u:%s",
                 fb.cut ? "cut" : "whole", fb.payload, fb.seq, b_lost, seen.c_str());
    if (fc.cut) bench.fail("C's fast retransmission was cut:%s", seen.c_str());
    if (fc.first <= fb.last)
      bench.fail("C's fast retransmission @%llu started before B's tlast @%llu:%s", (unsigned long long)fc.first,
                 (unsigned long long)fb.last, seen.c_str());

    // Only an order started while B's frame was on the wire may come between
    int between = 0;
    for (int i = b_frame + 1; i < c_frame; i++) {
      const WireLog::Entry& f = wire.frames[(size_t)i];
      between++;
      bool started_behind = false;
      for (size_t k = stream.base; k < bench.orders.size(); k++)
        if (bench.orders[k].first_valid == f.first && bench.orders[k].run.start_cycle <= fb.last)
          started_behind = true;
      if (!f.order || !started_behind)
        bench.fail("a frame of session %d @%llu came between B's tlast and C's fast retransmission, and it is not an "
                   "order started behind B's frame:%s", f.session, (unsigned long long)f.first, seen.c_str());
    }
    if (between > 1) bench.fail("%d frames between B's tlast and C's fast retransmission:%s", between, seen.c_str());
    const WireLog::Entry& ahead = wire.frames[(size_t)c_frame - 1];
    int64_t after_tlast = (int64_t)fc.first - (int64_t)ahead.last;
    int64_t wait = (int64_t)fc.first - (int64_t)third;
    printf("%s: B's frame @%llu to @%llu, third duplicate ACK @%llu, fast retransmission @%llu, %lld cycles after "
           "it and %lld after the tlast ahead of it:%s\n", context, (unsigned long long)fb.first,
           (unsigned long long)fb.last, (unsigned long long)third, (unsigned long long)fc.first, (long long)wait,
           (long long)after_tlast, seen.c_str());
    bench.measure("fast_behind_hold_cycles", Measure::kNoTarget).add(wait);
    bench.measure("fast_behind_hold_tlast_cycles", Measure::kNoTarget).add(after_tlast);

    for (int s : {kA, kB, kC}) bench.check_session(s, "after the recovery");
    bench.finish();
  }
  bench.context.clear();
  bench.mac_tx.phase = 0;
  bench.peer.engine_filter = nullptr;
}

namespace {
struct Register {
  Register() {
    register_test("hold_turn", hold_turn);
    register_test("fast_behind_hold", fast_behind_hold);
  }
} registration;
}  // namespace
