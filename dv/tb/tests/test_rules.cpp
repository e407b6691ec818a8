// Fairness hold with many waiting requests, the RTO limit with a partial ACK, late window probes
#include <algorithm>

#include "common.h"

using namespace model;

// One frame on the MAC interface, as the hold checks see it
struct WireFrame {
  bool order = false;
  bool cut = false;
  int session = -1;
  bool retransmission = false;
  bool pure = false;
  // Payload length in a cut frame's header, -1 when the cut came before the header was out
  int cut_payload = -1;
  uint64_t first = 0;
  uint64_t last = 0;
};

// Requests a lower-class frame can serve, one bit each in class order
enum RequestKind { kAckRequest = 1, kRtoRequest = 2, kFastRequest = 4 };

static int highest_kind(int kinds) {
  int highest = 0;
  for (int k = kAckRequest; k <= kFastRequest; k <<= 1)
    if (kinds & k) highest = k;
  return highest;
}

static const char* kinds_name(int kinds) {
  switch (kinds) {
    case kAckRequest: return "ACK";
    case kRtoRequest: return "RTO";
    case kFastRequest: return "fast";
    case 0: return "other";
    default: return "ACK or retransmission";
  }
}

// A continuous order stream on session 0 while every session owes a duplicate ACK, session 1 a
// fast retransmission and session 2 an RTO retransmission. The wait restarts at the grant of a
// control frame or RTO retransmission sent whole, which is the cycle after the order tlast it
// follows. Each hold must let exactly one whole frame out, the fast retransmission at the first
// order tlast after its request, the RTO retransmission ahead of the ACKs, and every other hold at
// the first order tlast after the wait passed the limit. The fast retransmission neither restarts
// the wait nor waits for it. Any other lower-class frame can be granted in the idle cycle after a
// tlast without a hold, and the next start or a later retransmission of a higher class then cuts
// or withdraws it. Such a frame restarts nothing, and a frame that ends a hold is never cut. The
// two rounds differ in the MAC pacing phase, which moves every tlast against the limit.
static void fair_hold_many(Bench& bench) {
  bench.rto_min = bench.rto_max = bench.rto_init = 200;
  bench.expect_warning("Previous segment");
  bench.expect_warning("ACKed segment that wasn't captured");
  bench.expect_warning("Out-Of-Order");
  bench.expect_warning("Dup ACK");
  bench.expect_warning("retransmission");
  const int64_t tolerance = 3;
  const int64_t request_latency = 24;

  auto round = [&](int phase) {
    bench.context = "pacing phase " + std::to_string(phase);
    bench.mac_tx.phase = phase;
    bench.reset(8);
    bench.configure_global(false, 0);
    for (int s = 0; s < kSessions; s++) bench.open_session(s, bench.default_setup(s));
    for (int s = 0; s < kSessions; s++) bench.peer.send_ack(s);
    bench.settle(100);

    // Frame log
    std::vector<WireFrame> wire;
    auto forward = bench.mac_tx.on_frame;
    bench.mac_tx.on_frame = [&, forward](const MacTx::TxFrame& raw) {
      WireFrame w;
      w.order = bench.order_frame_ >= 0;
      w.cut = raw.aborted;
      w.first = raw.first_valid_cycle;
      w.last = raw.accept_cycles.back();
      Frame f;
      const Bytes& b = raw.bytes;
      size_t header = (raw.accept_cycles.size() - 1) * 8;
      if (!raw.aborted && parse_frame(b, f).empty()) {
        w.session = bench.peer.find(f);
        w.retransmission = !w.order && !f.payload.empty();
        w.pure = pure_ack(f);
      } else if (raw.aborted && !w.order && header >= 6) {
        // Only the beats ahead of the cut beat are the frame's own. The peer MAC names the session.
        if (b[0] == 0x02 && b[1] == 0x00 && b[2] == 0x5e && b[3] == 0x20 && b[4] == 0x00 && b[5] < kSessions)
          w.session = b[5];
        if (header >= 47) w.cut_payload = (b[16] << 8 | b[17]) - 20 - (b[46] >> 4) * 4;
      }
      wire.push_back(w);
      forward(raw);
    };

    // First data segment of sessions 1 and 2 is lost
    uint32_t lost1 = bench.model.sessions[1].snd_nxt;
    uint32_t lost2 = bench.model.sessions[2].snd_nxt;
    bench.peer.engine_filter = [lost1, lost2, n1 = 0, n2 = 0](int s, Frame& f) mutable {
      if (s == 1 && !f.payload.empty() && f.seq == lost1 && n1++ == 0) return Peer::kDrop;
      if (s == 2 && !f.payload.empty() && f.seq == lost2 && n2++ == 0) return Peer::kDrop;
      return Peer::kPass;
    };

    const int stream = 420;
    size_t first_order = bench.orders.size();
    for (int k = 0; k < 4; k++) bench.strategy.queue(make_order(bench, 0, k, 3));
    bench.strategy.queue(make_order(bench, 2, 0, 3));
    for (int k = 0; k < 10; k++) bench.strategy.queue(make_order(bench, 0, (int)(bench.rng() % 4), 3));
    for (int k = 0; k < 4; k++) bench.strategy.queue(make_order(bench, 1, 0, 3));
    for (int k = 0; k < stream; k++) bench.strategy.queue(make_order(bench, 0, (int)(bench.rng() % 4), 3));

    // Out-of-order data on every session owes one duplicate ACK each
    bench.run_until([&] { return bench.orders.size() >= first_order + 8; }, 5000, "order stream to run");
    std::vector<uint64_t> entered(kSessions, 0);
    auto forward_rx = bench.mac_rx.on_frame;
    bench.mac_rx.on_frame = [&, forward_rx](const MacRx::Entered& e) {
      Frame f;
      if (parse_frame(e.frame.bytes, f).empty() && f.payload.size() == 20) {
        int s = (int)f.dst_port - 40000;
        if (s >= 0 && s < kSessions) entered[s] = e.last_cycle;
      }
      forward_rx(e);
    };
    for (int s = 0; s < kSessions; s++) {
      Peer::Session& p = bench.peer.session(s);
      bench.peer.send_frame(s, bench.peer.make_segment_at(s, p.snd_nxt + 100, kAck | kPsh, random_bytes(bench, 20)),
                            0);
    }

    bench.run_until([&] { return bench.strategy.idle(); }, 60000, "order stream to end");
    bench.settle(300);
    bench.mac_tx.on_frame = forward;
    bench.mac_rx.on_frame = forward_rx;
    bench.peer.engine_filter = nullptr;

    // Requests and when each is known to be in
    uint64_t fast_request = bench.fast_owed_cycle[1];
    int64_t rto_commit = -1;
    for (size_t i = first_order; i < bench.orders.size(); i++)
      if (bench.orders[i].run.order.session == 2) rto_commit = bench.orders[i].beat5_cycle;
    const uint64_t rto_cycles = (uint64_t)bench.rto_init * bench.tick_cycles;
    uint64_t rto_early = (uint64_t)rto_commit + rto_cycles - 2 * bench.tick_cycles;
    uint64_t rto_late = (uint64_t)rto_commit + rto_cycles + 2 * bench.tick_cycles + 64 + request_latency;
    for (int s = 0; s < kSessions; s++)
      if (!entered[s]) bench.fail("out-of-order segment of session %d never entered", s);

    // Frames of the stream, from the first order frame to the last
    size_t begin = 0, end = wire.size();
    while (begin < wire.size() && !wire[begin].order) begin++;
    while (end > begin && !wire[end - 1].order) end--;
    std::vector<uint64_t> starts;
    for (size_t i = first_order; i < bench.orders.size(); i++) starts.push_back(bench.orders[i].run.start_cycle);
    auto start_after = [&](uint64_t tlast) {
      for (uint64_t c : starts)
        if (c > tlast) return c;
      return (uint64_t)0;
    };

    // Served requests, in wire order
    std::vector<int> served_acks(kSessions, 0);
    bool fast_served = false, rto_served = false;
    int64_t worst_ack_wait = 0;
    const int64_t limit = (int64_t)kStarveLimit + 1;
    // Before the first restart the wait counts from the first request, which came long after any grant
    uint64_t first_request = *std::min_element(entered.begin(), entered.end()) + request_latency;
    uint64_t restart = first_request;
    bool restarted = false;
    std::vector<uint64_t> order_ends, hold_ends;
    uint64_t tlast = 0;
    int holds = 0, cuts = 0;

    // What a lower-class frame behind the order tlast t can be. A whole frame shows it, and a cut frame
    // is narrowed to the requests of its session that are still open.
    auto kinds_of = [&](const WireFrame& w, uint64_t t) {
      if (!w.cut) {
        if (w.retransmission) return w.session == 1 ? (int)kFastRequest : w.session == 2 ? (int)kRtoRequest : 0;
        return w.pure && w.session >= 0 ? (int)kAckRequest : 0;
      }
      int kinds = 0;
      if (w.session >= 0 && !served_acks[w.session] && t >= entered[w.session]) kinds |= kAckRequest;
      if (w.session == 2 && !rto_served && t >= rto_early) kinds |= kRtoRequest;
      if (w.session == 1 && !fast_served && fast_request && t >= fast_request) kinds |= kFastRequest;
      if (w.cut_payload == 0) kinds &= kAckRequest;
      if (w.cut_payload > 0) kinds &= kRtoRequest | kFastRequest;
      return kinds;
    };

    for (size_t i = begin; i < end; i++) {
      const WireFrame& w = wire[i];
      if (w.order) {
        if (w.cut) bench.fail("order @%llu poisoned during the stream", (unsigned long long)w.first);
        order_ends.push_back(w.last);
        tlast = w.last;
        continue;
      }

      // Every lower-class frame is granted in the idle cycle behind an order's tlast, or right behind a frame
      // cut there
      const WireFrame& before = wire[i - 1];
      if (!before.order && !before.cut) {
        bench.fail("frame @%llu (session %d) follows a whole lower-class frame, not an order",
                   (unsigned long long)w.first, w.session);
        continue;
      }
      int kinds = kinds_of(w, tlast);
      int64_t waited = (int64_t)(tlast - restart);
      bool fast_pending = !fast_served && fast_request && tlast >= fast_request + request_latency;
      bool rto_pending = !rto_served && tlast >= rto_late;

      // Cut frames
      if (w.cut) {
        cuts++;
        printf("  cut @%llu: %s of session %d behind the order tlast @%llu, waited %lld\n", (unsigned long long)w.first,
               kinds_name(kinds), w.session, (unsigned long long)tlast, (long long)waited);
        if (!kinds) {
          bench.fail("cut frame @%llu of session %d that no request explains", (unsigned long long)w.first, w.session);
          continue;
        }
        if (kinds == kFastRequest || fast_pending)
          bench.fail("frame @%llu (session %d) cut behind the order tlast @%llu, where the waiting fast "
                     "retransmission ends a hold",
                     (unsigned long long)w.first, w.session, (unsigned long long)tlast);
        if (waited >= limit + tolerance)
          bench.fail("frame @%llu (session %d) cut, granted %lld cycles after the wait restarted, so it ends a hold",
                     (unsigned long long)w.first, w.session, (long long)waited);
        if (rto_pending && kinds == kAckRequest)
          bench.fail("ACK of session %d @%llu granted while the RTO retransmission waited", w.session,
                     (unsigned long long)w.first);
        const WireFrame& next = wire[i + 1];
        if (!next.order) {
          int next_kinds = kinds_of(next, tlast);
          int lowest_next = next_kinds & -next_kinds;
          if (!next_kinds || next.session == w.session || lowest_next <= highest_kind(kinds))
            bench.fail("frame @%llu (session %d) cut with no order or higher class behind it",
                       (unsigned long long)w.first, w.session);
        }
        continue;
      }

      // Holds
      bool fast = kinds == kFastRequest;
      uint64_t grant = tlast + 1;
      uint64_t next_start = start_after(tlast);
      printf("  hold %2d: tlast @%llu, %s of session %d, beat 0 +%lld, next start +%lld, waited %lld\n", holds++,
             (unsigned long long)tlast, kinds_name(kinds), w.session, (long long)(w.first - tlast),
             (long long)(next_start - tlast), (long long)waited);

      // One frame per hold, and the order behind it starts once it is granted. A fast retransmission asked for
      // after the tlast, or a retransmission that cut the frame granted there, holds the start until its grant,
      // which comes before its beat 0.
      bool late = (fast || before.cut) && next_start > tlast + 2 && next_start < w.first;
      if (next_start != tlast + 2 && !late)
        bench.fail("hold after the order tlast @%llu: next start %lld cycles after the tlast, expected 2",
                   (unsigned long long)tlast, (long long)(next_start - tlast));

      // Requests waiting since the restart, before this hold serves one
      bool pending_since = !restarted || (!rto_served && rto_late <= restart);
      for (int s = 0; s < kSessions; s++)
        if (!served_acks[s] && entered[s] + request_latency <= restart) pending_since = true;

      // Which request the hold must serve
      if (fast) {
        if (fast_served) bench.fail("second fast retransmission @%llu", (unsigned long long)w.first);
        if (!fast_request || tlast < fast_request)
          bench.fail("fast retransmission @%llu before its third duplicate ACK", (unsigned long long)w.first);
        for (uint64_t t : order_ends)
          if (t >= fast_request + request_latency && t < tlast)
            bench.fail("fast retransmission waited past the order tlast @%llu, which should have held it",
                       (unsigned long long)t);
        fast_served = true;
      } else if (fast_pending) {
        bench.fail("hold after @%llu served %s of session %d while the fast retransmission waited",
                   (unsigned long long)tlast, kinds_name(kinds), w.session);
      } else if (kinds == kRtoRequest) {
        if (rto_served) bench.fail("second RTO retransmission @%llu", (unsigned long long)w.first);
        if (tlast < rto_early) bench.fail("RTO retransmission @%llu before its expiry", (unsigned long long)w.first);
        rto_served = true;
      } else if (rto_pending) {
        bench.fail("hold after @%llu served %s of session %d while the RTO retransmission waited",
                   (unsigned long long)tlast, kinds_name(kinds), w.session);
      } else if (kinds == kAckRequest) {
        if (tlast < entered[w.session]) bench.fail("ACK of session %d before its segment entered", w.session);
        served_acks[w.session]++;
        worst_ack_wait = std::max(worst_ack_wait, (int64_t)(w.first - entered[w.session]));
      } else {
        bench.fail("hold after @%llu served a frame of session %d that no request explains", (unsigned long long)tlast,
                   w.session);
      }

      // Other holds come at the first order tlast past the limit, counted from the restart
      if (!fast) {
        if (restarted && waited < limit - tolerance)
          bench.fail("hold after the order tlast @%llu came %lld cycles after the last whole control frame or RTO "
                     "retransmission, limit %llu",
                     (unsigned long long)tlast, (long long)waited, (unsigned long long)kStarveLimit);
        for (uint64_t t : order_ends)
          if (pending_since && t > restart && t < tlast && (int64_t)(t - restart) >= limit + tolerance &&
              std::find(hold_ends.begin(), hold_ends.end(), t) == hold_ends.end())
            bench.fail("no hold after the order tlast @%llu, %lld cycles after the wait restarted",
                       (unsigned long long)t, (long long)(t - restart));
        restart = grant;
        restarted = true;
      }
      hold_ends.push_back(tlast);
    }
    int two_cycle_starts = 0;
    for (uint64_t t : order_ends) two_cycle_starts += start_after(t) == t + 2;
    printf("pacing phase %d: %zu orders, %d holds, %d cut frames, %d starts two cycles after a tlast\n", phase,
           order_ends.size(), holds, cuts, two_cycle_starts);
    if (!fast_served) bench.fail("no fast retransmission during the stream");
    if (!rto_served) bench.fail("no RTO retransmission during the stream");
    int acks = 0;
    for (int s = 0; s < kSessions; s++) {
      acks += served_acks[s];
      if (served_acks[s] != 1)
        bench.fail("session %d: %d duplicate ACKs during the stream, expected 1", s, served_acks[s]);
    }

    // The last ACK against the Readiness figure, taken to this stimulus. Each frame that restarts the wait
    // (32 ACKs and the RTO retransmission) is granted at most one interval after the one before it: the
    // limit, the start two cycles after a tlast, beat 0 up to 5 cycles behind a cut, the longest order
    // frame (88 bytes behind a 66-byte header) and the grant. The fast retransmission restarts nothing
    // but holds the wire once for its own frame.
    int64_t interval = limit + tolerance + 2 + 5 + frame_cycles(66 + 88) + 1;
    int64_t fast_frame = 5 + frame_cycles(66 + 64);
    int64_t bound = request_latency + (kSessions + 1) * interval + fast_frame + (int64_t)Bench::kGrantToFirstBeat;
    bench.measure("last_ack_behind_orders_cycles", bound).add(worst_ack_wait);
    printf("pacing phase %d: %d ACKs, the last %lld cycles after its segment (bound %lld, %d x %lld and a fast "
           "retransmission)\n",
           phase, acks, (long long)worst_ack_wait, (long long)bound, kSessions + 1, (long long)interval);

    int sent = 0;
    for (size_t i = first_order; i < bench.orders.size(); i++) sent += bench.orders[i].predicted.result == kSent;
    if (sent != (int)(bench.orders.size() - first_order))
      bench.fail("%d of %zu orders SENT", sent, bench.orders.size() - first_order);
    for (int s = 0; s < kSessions; s++) bench.check_session(s, "after the stream");
    bench.finish();
    bench.context.clear();
  };

  round(0);
  round(13);
  bench.mac_tx.phase = 0;
}

// RETRY of 1 with two segments outstanding and the peer silent. An ACK of both or of the first
// alone enters at every cycle around the first RTO expiry, which is the retry limit. Each round
// starts from reset with the same stimulus, so the expiry falls where it did in the calibration
// round. A full ACK either wins (no abort) or comes after the abort. A partial ACK either restarts
// the RTO (the abort follows one RTO later, with the new SND.UNA), is taken between the flag and
// the session engine (the abort comes now, with the new SND.UNA), or comes after the abort (the
// old SND.UNA). Outcomes must follow that order as the ACK moves later, and a partial ACK taken
// before the abort must find a full ACK winning in the same cycle.
static void rto_limit_partial_ack(Bench& bench) {
  bench.retry_limit = 1;
  bench.rto_min = bench.rto_max = bench.rto_init = 200;
  bench.expect_warning("retransmission");
  bench.expect_warning("Previous segment");
  bench.expect_warning("ACKed segment that wasn't captured");
  bench.expect_warning("Connection reset");
  bench.expect_warning("Dup ACK");
  enum { kWin = 0, kRestart = 0, kTaken = 1, kAfter = 2, kBroken = 3 };
  const uint64_t rto_cycles = (uint64_t)bench.rto_init * bench.tick_cycles;
  int64_t calibrated_rst = -1;

  struct Rst {
    int64_t at;
    uint32_t seq;
    uint8_t flags;
    size_t payload;
  };

  // One round: returns the outcome's rank
  auto round = [&](int index, int64_t ack_at, bool full) -> int {
    uint64_t base = bench.cycle;
    bench.context = "round " + std::to_string(index) + (ack_at < 0 ? "" : full ? " full ACK" : " partial ACK");
    bring_up(bench, {0}, [index](int, SessionSetup& setup) {
      setup.engine.local_port = (uint16_t)(42000 + index);
      setup.peer.engine_port = setup.engine.local_port;
    });
    size_t exc_mark = bench.host.exceptions.size();
    std::vector<Rst> rsts;
    bench.peer.engine_filter = [](int, Frame& f) { return f.payload.empty() ? Peer::kPass : Peer::kDrop; };
    bench.peer.on_engine_frame = [&](int s, const Frame& f, uint64_t cycle) {
      if (s == 0 && (f.flags & kRst)) rsts.push_back({(int64_t)(cycle - base), f.seq, f.flags, f.payload.size()});
    };

    // Two segments outstanding
    size_t first = bench.orders.size();
    uint32_t una = bench.model.sessions[0].snd_una;
    bench.strategy.queue(make_order(bench, 0, 0, 3));
    bench.strategy.queue(make_order(bench, 0, 1, 3));
    bench.run_until([&] { return bench.orders.size() == first + 2 && bench.orders[first + 1].result_seen; }, 5000,
                    "two orders");
    uint32_t mid = una + bench.model.sessions[0].cfg.msg_len[0];
    uint32_t nxt = bench.model.sessions[0].snd_nxt;
    if (nxt != mid + bench.model.sessions[0].cfg.msg_len[1]) bench.fail("orders not both SENT");
    bench.expected_rst[0].push_back(nxt);
    uint32_t acked = full ? nxt : mid;
    uint64_t budget = 4 * rto_cycles + 5000;
    if (ack_at >= 0) {
      bench.run_until([&] { return (int64_t)(bench.cycle - base) >= ack_at; }, budget, "ACK cycle");
      Frame ack = bench.peer.make_segment(0, kAck, {});
      ack.ack = acked;
      bench.peer.send_frame(0, ack);
      // The ACK may find the session closed and be answered with <SEQ=SEG.ACK><CTL=RST>
      bench.expected_rst[0].push_back(acked);
    }
    bench.run_until([&] { return !rsts.empty() || (full && ack_at >= 0 && bench.model.sessions[0].snd_una == nxt); },
                    budget, "RST or the ACK taken");
    bench.run(2 * rto_cycles + 400);
    bench.peer.engine_filter = nullptr;
    bench.peer.on_engine_frame = nullptr;
    bench.expected_rst[0].clear();

    // Retry-limit records and RSTs
    int limits = 0;
    uint32_t limit_una = 0;
    for (size_t i = exc_mark; i < bench.host.exceptions.size(); i++) {
      const Host::Exception& e = bench.host.exceptions[i];
      if (e.code() != reg::kExcRetryLimit) continue;
      limits++;
      limit_una = e.data();
      if (e.session() != 0 || e.aux() != 0) bench.fail("RETRY_LIMIT record session %d aux %d", e.session(), e.aux());
    }
    int at_nxt = 0, other = 0;
    for (const Rst& r : rsts) {
      if (r.flags != kRst || r.payload)
        bench.fail("RST frame with flags %s and %zu payload bytes", flags_text(r.flags).c_str(), r.payload);
      if (r.seq == nxt)
        at_nxt++;
      else if (r.seq == acked)
        other++;
      else
        bench.fail("RST at SEQ %u (SND.NXT %u, ACK %u)", r.seq, nxt, acked);
    }
    uint32_t rst_count = bench.counter(reg::kTxKindBase + 4u * 6u);
    uint32_t rto_count = bench.counter(reg::kTxKindBase + 4u * 2u);
    if (rst_count != rsts.size()) bench.fail("TX_KIND[RST] %u, %zu RST frames on the wire", rst_count, rsts.size());
    if (rto_count != 0) bench.fail("TX_KIND[RTX_RTO] %u with RETRY 1, expected no retransmission", rto_count);
    int rank = kBroken;

    if (limits == 0) {
      if (!rsts.empty()) bench.fail("RST without a RETRY_LIMIT record");
      if (ack_at < 0 || !full) bench.fail("no abort although %s", ack_at < 0 ? "no ACK came" : "the ACK was partial");
      if (bench.model.sessions[0].snd_una != nxt) bench.fail("full ACK not taken by the model");
      bench.check_session(0, "after the ACK won");
      rank = kWin;
    } else {
      if (limits > 1) bench.fail("%d RETRY_LIMIT records", limits);
      int64_t abort_rst = -1;
      for (const Rst& r : rsts)
        if (r.seq == nxt) {
          abort_rst = r.at;
          break;
        }
      if (abort_rst < 0) bench.fail("RETRY_LIMIT without a RST at SND.NXT %u", nxt);
      bool late = abort_rst >= 0 && ack_at >= 0 && abort_rst > ack_at + (int64_t)rto_cycles / 2;
      if (ack_at < 0) {
        if (limit_una != una) bench.fail("calibration: RETRY_LIMIT carries %u, SND.UNA %u", limit_una, una);
        if (!rsts.empty()) calibrated_rst = rsts[0].at;
        rank = kAfter;
      } else if (limit_una == una) {
        // Taken after the expiry: the abort reports the old SND.UNA, and the ACK may be answered
        if (late) bench.fail("abort with the old SND.UNA one RTO after the ACK");
        int answers = full ? at_nxt - 1 : other;
        if (at_nxt < 1 || answers > 1 || (full ? other : at_nxt - 1) != 0)
          bench.fail("%zu RSTs (%d at SND.NXT, %d at the ACK), expected the abort's and at most one answer", rsts.size(),
                     at_nxt, other);
        rank = kAfter;
      } else if (limit_una == mid && !full) {
        // Taken before the expiry: the partial ACK moved SND.UNA, and no RST answers it
        if (rsts.size() != 1) bench.fail("%zu RSTs after a partial ACK taken before the abort", rsts.size());
        rank = late ? kRestart : kTaken;
        if (late && abort_rst < ack_at + (int64_t)rto_cycles - 2 * (int64_t)bench.tick_cycles)
          bench.fail("abort %lld cycles after the partial ACK, before a whole RTO", (long long)(abort_rst - ack_at));
      } else {
        bench.fail("RETRY_LIMIT carries %u (SND.UNA %u, partial %u, SND.NXT %u) after a %s ACK", limit_una, una, mid, nxt,
                   full ? "full" : "partial");
      }
      bench.model.timeout_close(0);
      bench.check_session(0, "after the abort");
    }
    return rank;
  };

  round(0, -1, false);
  if (calibrated_rst < 0) {
    bench.fail("calibration round sent no RST");
    bench.finish();
    return;
  }
  printf("calibration: RST %lld cycles after reset\n", (long long)calibrated_rst);

  const int points = 80;
  std::vector<int> full_rank(points), partial_rank(points);
  int index = 1;
  for (int k = 0; k < points; k++) {
    int64_t at = calibrated_rst - 70 + k;
    full_rank[k] = round(index++, at, true);
    partial_rank[k] = round(index++, at, false);
  }
  bench.context.clear();

  // Ordering along the sweep and agreement between the two ACKs of one cycle
  int counts[2][4] = {};
  std::string trace;
  for (int k = 0; k < points; k++) {
    counts[0][full_rank[k]]++;
    counts[1][partial_rank[k]]++;
    trace += (char)('0' + partial_rank[k]);
    if (k > 0 && full_rank[k] < full_rank[k - 1])
      bench.fail("full ACK %lld cycles after the calibrated RST wins after an earlier one came too late",
                 (long long)(k - 70));
    if (k > 0 && partial_rank[k] < partial_rank[k - 1])
      bench.fail("partial ACK at %lld: outcome %d after outcome %d for an earlier ACK", (long long)(k - 70),
                 partial_rank[k], partial_rank[k - 1]);
    if ((partial_rank[k] == kAfter) != (full_rank[k] == kAfter))
      bench.fail("ACK at %lld: the partial ACK %s the abort, the full ACK %s", (long long)(k - 70),
                 partial_rank[k] == kAfter ? "came after" : "was taken before",
                 full_rank[k] == kAfter ? "came after" : "won");
  }
  printf("full ACK over %d cycles: %d won, %d after the abort\n", points, counts[0][kWin], counts[0][kAfter]);
  printf("partial ACK: %d restarted the RTO, %d taken between the flag and the abort, %d after the abort\n",
         counts[1][kRestart], counts[1][kTaken], counts[1][kAfter]);
  printf("partial ACK outcomes along the sweep: %s\n", trace.c_str());
  if (counts[0][kWin] == 0 || counts[0][kAfter] == 0) bench.fail("the full-ACK sweep did not straddle the abort");
  if (counts[1][kRestart] == 0 || counts[1][kAfter] == 0) bench.fail("the partial-ACK sweep did not straddle the expiry");
  if (counts[1][kTaken] == 0) bench.fail("no partial ACK was taken between the flag and the abort");
  bench.finish();
}

// The peer closes its window, and its window update enters at every cycle around the first
// window probe. A probe requested before the update was taken is still sent, and every probe is
// a pure ACK at SND.UNA - 1. Each round starts from reset with the same stimulus, so the only
// probe allowed is the one of the calibration round. Once the update is in no further probe may
// come, and the next order is sent.
static void window_probe_late(Bench& bench) {
  bench.rto_min = bench.rto_max = bench.rto_init = 200;
  bench.expect_warning("Previous segment");
  bench.expect_warning("ACKed segment that wasn't captured");
  bench.expect_warning("Zero ?[Ww]indow");
  bench.expect_warning("Window update");
  bench.expect_warning("Keep-Alive");
  bench.expect_warning("Dup ACK");
  const uint64_t rto_cycles = (uint64_t)bench.rto_init * bench.tick_cycles;
  enum { kNone = 0, kLate = 1, kEarly = 2 };
  const int64_t probe_slack = 64;
  int64_t calibrated_probe = -1;

  // One round: no probe, the probe after the update entered, or the probe before it
  auto round = [&](int index, int64_t open_at) -> int {
    uint64_t base = bench.cycle;
    bench.context = "round " + std::to_string(index);
    bring_up(bench, {0}, [index](int, SessionSetup& setup) {
      setup.engine.local_port = (uint16_t)(43000 + index);
      setup.peer.engine_port = setup.engine.local_port;
    });
    bench.peer.send_ack(0);
    run_order(bench, make_order(bench, 0, 0, 3), 100);
    Peer::Session& p = bench.peer.session(0);
    uint32_t una = bench.model.sessions[0].snd_una;
    if (una != bench.model.sessions[0].snd_nxt) bench.fail("order not acknowledged before the window closed");

    // Window closed
    std::vector<std::pair<int64_t, Frame>> probes;
    // Beat 0 of a frame on an idle link does not depend on the MAC pacing phase
    bench.peer.on_engine_frame = [&](int s, const Frame& f, uint64_t) {
      if (s == 0 && f.payload.empty() && !(f.flags & (kSyn | kFin | kRst)))
        probes.push_back({(int64_t)(bench.tx_log_cycle.back() - base), f});
    };
    uint32_t saved_window = p.cfg.window;
    p.cfg.window = 0;
    bench.peer.send_ack(0);
    bench.run_until([&] { return bench.mac_rx.idle(); }, 200, "window-closing ACK");
    bench.run(20);
    if (bench.ready_all(0) || bench.model.order_ready(0)) bench.fail("order_ready high with the peer's window closed");

    // Window update
    int64_t opened = -1;
    if (open_at >= 0) {
      bench.run_until([&] { return (int64_t)(bench.cycle - base) >= open_at; }, 4 * rto_cycles, "update cycle");
      p.cfg.window = saved_window;
      bench.peer.send_ack(0);
      bench.run_until([&] { return bench.mac_rx.idle(); }, 200, "window update");
      opened = (int64_t)(bench.cycle - base);
      bench.run_until([&] { return bench.ready_all(0); }, 500, "order_ready after the window opened");
      bench.run(3 * rto_cycles);
    } else {
      bench.run_until([&] { return !probes.empty(); }, 3 * rto_cycles, "first window probe");
      calibrated_probe = probes[0].first;
      bench.run(100);
    }
    bench.peer.on_engine_frame = nullptr;

    // Every probe is a pure ACK at SND.UNA - 1, and it is the calibration round's probe
    int outcome = kNone;
    for (auto& [at, f] : probes) {
      if (f.seq != una - 1 || f.flags != kAck || !f.payload.empty())
        bench.fail("probe @%lld: SEQ %u flags %s, %zu payload bytes, expected a pure ACK at SND.UNA - 1 = %u",
                   (long long)at, f.seq, flags_text(f.flags).c_str(), f.payload.size(), una - 1);
      if (f.ack != bench.model.sessions[0].rcv_nxt)
        bench.fail("probe ACK %u, RCV.NXT %u", f.ack, bench.model.sessions[0].rcv_nxt);
      // The probe requested before the update is the calibration round's. The update can still
      // delay its frame a little (the probe reads the session's state as it leaves), but never
      // advance it, and a probe a timer scan later would be a new request.
      if (calibrated_probe >= 0 && (at < calibrated_probe || at > calibrated_probe + probe_slack))
        bench.fail("probe beat 0 @%lld after reset, the calibration round's @%lld, window update entered @%lld",
                   (long long)at, (long long)calibrated_probe, (long long)opened);
      outcome = opened >= 0 && at >= opened ? kLate : kEarly;
      if (calibrated_probe >= 0 && at != calibrated_probe)
        printf("round %d: probe %lld cycles after the calibration round's, window update entered %lld cycles before it\n",
               index, (long long)(at - calibrated_probe), (long long)(at - opened));
    }
    if (probes.size() > 1) bench.fail("%zu probes, expected at most the first", probes.size());
    uint32_t probe_count = bench.counter(reg::kTxKindBase + 4u * 9u);
    if (probe_count != probes.size())
      bench.fail("TX_KIND[PROBE] %u, %zu probes on the wire", probe_count, probes.size());

    // The order flow resumes
    if (open_at >= 0) {
      const Bench::PendingOrder& o = run_order(bench, make_order(bench, 0, 2, 3), 100);
      if (o.predicted.result != kSent) bench.fail("order after the update ended %s", result_name(o.predicted.result));
      bench.check_session(0, "after the window update");
    }
    return outcome;
  };

  round(0, -1);
  if (calibrated_probe < 0) {
    bench.fail("calibration round sent no probe");
    bench.finish();
    return;
  }
  printf("calibration: probe beat 0 %lld cycles after reset\n", (long long)calibrated_probe);

  const int points = 70;
  std::string trace;
  int counts[3] = {};
  int previous = kNone;
  for (int k = 0; k < points; k++) {
    int outcome = round(k + 1, calibrated_probe - 60 + k);
    trace += (char)('0' + outcome);
    counts[outcome]++;
    if (outcome < previous) bench.fail("update sent at %d: outcome %d after outcome %d for an earlier update", k - 60,
                                       outcome, previous);
    previous = outcome;
  }
  bench.context.clear();
  printf("updates over %d cycles: %d without a probe, %d with the probe after the update, %d with it before (%s)\n",
         points, counts[kNone], counts[kLate], counts[kEarly], trace.c_str());
  if (!counts[kNone] || !counts[kEarly]) bench.fail("the sweep did not straddle the probe");

  // Message length writes can leave wnd_blocked wrong for a cycle, which may move a probe but
  // neither stop the probes nor start them. With a 100-byte window type 2 is kept too long for it.
  bench.context = "length writes";
  bring_up(bench, {0});
  bench.peer.send_ack(0);
  run_order(bench, make_order(bench, 0, 0, 3), 100);
  Peer::Session& p = bench.peer.session(0);
  SessionModel& m = bench.model.sessions[0];
  uint32_t una = m.snd_una;
  std::vector<uint64_t> probes;
  bench.peer.on_engine_frame = [&](int s, const Frame& f, uint64_t) {
    if (s == 0 && pure_ack(f) && f.seq == una - 1) probes.push_back(bench.tx_log_cycle.back());
  };
  auto write_lengths = [&](uint16_t l0, uint16_t l1, uint16_t l2, uint16_t l3) {
    bench.host.write(reg::kMsgLen01, reg::msg_lens(l0, l1));
    bench.host.write(reg::kMsgLen23, reg::msg_lens(l2, l3));
    m.cfg.msg_len[0] = l0, m.cfg.msg_len[1] = l1, m.cfg.msg_len[2] = l2, m.cfg.msg_len[3] = l3;
  };
  uint32_t saved_window = p.cfg.window;
  p.cfg.window = 100;
  bench.peer.send_ack(0);
  write_lengths(64, 24, 200, 8);
  bench.run(100);
  if (bench.model.order_ready(0, 2) || !bench.model.order_ready(0, 0)) bench.fail("model: type 2 not the only one blocked");
  if (bench.ready(0, 2) || !bench.ready(0, 0)) bench.fail("order_ready: type 2 not the only one blocked");
  uint64_t from = bench.cycle;
  while (bench.cycle < from + 8 * rto_cycles) {
    write_lengths((uint16_t)(8 + bench.rng() % 90), (uint16_t)(8 + bench.rng() % 90), (uint16_t)(150 + bench.rng() % 250),
                  (uint16_t)(1 + bench.rng() % 7));
    bench.run(20 + bench.rng() % 300);
  }
  uint64_t blocked_end = bench.cycle;
  int64_t longest_gap = (int64_t)(probes.empty() ? blocked_end - from : probes.front() - from);
  for (size_t i = 1; i < probes.size(); i++) longest_gap = std::max(longest_gap, (int64_t)(probes[i] - probes[i - 1]));
  if (!probes.empty()) longest_gap = std::max(longest_gap, (int64_t)(blocked_end - probes.back()));
  printf("length writes while blocked: %zu probes over %llu cycles, longest gap %lld\n", probes.size(),
         (unsigned long long)(blocked_end - from), (long long)longest_gap);
  if (longest_gap > (int64_t)(2 * rto_cycles + 64 + 2 * bench.tick_cycles + 40))
    bench.fail("%lld cycles without a probe while type 2 stayed blocked by the window", (long long)longest_gap);

  // The window opens: no probe once the update is in, whatever lengths are written
  p.cfg.window = saved_window;
  bench.peer.send_ack(0);
  bench.run_until([&] { return bench.mac_rx.idle(); }, 200, "window update");
  uint64_t opened = bench.cycle;
  bench.run(200);
  size_t before = probes.size();
  for (const auto& probe : probes)
    if (probe > opened + probe_slack) bench.fail("probe %llu cycles after the window opened", (unsigned long long)(probe - opened));
  from = bench.cycle;
  while (bench.cycle < from + 6 * rto_cycles) {
    write_lengths((uint16_t)(8 + bench.rng() % 400), (uint16_t)(8 + bench.rng() % 400), (uint16_t)(8 + bench.rng() % 400),
                  (uint16_t)(8 + bench.rng() % 400));
    bench.run(20 + bench.rng() % 300);
  }
  bench.peer.on_engine_frame = nullptr;
  if (probes.size() != before) bench.fail("%zu probes while the window was open", probes.size() - before);
  bench.run(20);
  const Bench::PendingOrder& o = run_order(bench, make_order(bench, 0, 2, 3), 100);
  if (o.predicted.result != kSent) bench.fail("order after the length writes ended %s", result_name(o.predicted.result));
  bench.check_session(0, "after the length writes");
  bench.context.clear();
  bench.finish();
}

namespace {
struct Register {
  Register() {
    register_test("fair_hold_many", fair_hold_many);
    register_test("rto_limit_partial_ack", rto_limit_partial_ack);
    register_test("window_probe_late", window_probe_late);
  }
} registration;
}  // namespace
