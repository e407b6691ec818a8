// Fairness hold with many waiting requests, the RTO limit with a partial ACK, late window probes
#include <algorithm>

#include "common.h"

using namespace model;

static const uint64_t kStarveLimit = 256;

// Cycles the MAC model needs for a frame of `bytes`, worst pacing phase
static int64_t frame_cycles(size_t bytes) { return (int64_t)(((bytes + 7) / 8) * 32 + 14) / 15 + 1; }

// One frame on the MAC interface, as the hold checks see it
struct WireFrame {
  bool order = false;
  bool aborted = false;
  int session = -1;
  bool retransmission = false;
  bool pure = false;
  uint64_t first = 0;
  uint64_t last = 0;
};

// A continuous order stream on session 0 while every session owes a duplicate ACK, session 1 a
// fast retransmission and session 2 an RTO retransmission. Each hold must let exactly one frame
// out, the fast retransmission at the first order tlast after its request, the RTO
// retransmission ahead of the ACKs, and every other hold at the first order tlast after the wait
// since the previous hold's grant passed the limit. The grant of a hold frame is the cycle after
// the order's tlast. An ACK granted in that idle cycle without a hold is withdrawn by the next
// start, and such withdrawals must not restart the wait. The two rounds differ in the MAC pacing
// phase, which moves every tlast against the limit.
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
      w.aborted = raw.aborted;
      w.first = raw.first_valid_cycle;
      w.last = raw.accept_cycles.back();
      Frame f;
      if (parse_frame(raw.bytes, f).empty()) {
        w.session = bench.peer.find(f);
        w.retransmission = !w.order && !f.payload.empty();
        w.pure = pure_ack(f);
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
    struct Hold {
      size_t index;
      uint64_t tlast;
      uint64_t next_start;
      bool behind_cut;
    };
    std::vector<Hold> holds;
    std::vector<uint64_t> order_ends;
    std::vector<uint64_t> starts;
    for (size_t i = first_order; i < bench.orders.size(); i++) starts.push_back(bench.orders[i].run.start_cycle);
    // A control frame granted in the idle cycle after an order's tlast is cut by a retransmission asked for in
    // the next cycle, because a higher class cuts a lower one. The retransmission then serves that hold.
    std::vector<bool> behind_cut(wire.size(), false);
    for (size_t i = begin; i < end; i++) {
      const WireFrame& w = wire[i];
      if (w.aborted && !w.order && i > begin && wire[i - 1].order && i + 1 < end && wire[i + 1].retransmission) {
        behind_cut[i + 1] = true;
        continue;
      }
      if (w.aborted) bench.fail("frame @%llu cut or poisoned during the stream", (unsigned long long)w.first);
      if (w.order) {
        order_ends.push_back(w.last);
        continue;
      }
      if (!wire[i - 1].order && !behind_cut[i]) {
        bench.fail("frame @%llu (session %d) follows another lower-class frame, not an order", (unsigned long long)w.first,
                   w.session);
        continue;
      }
      uint64_t tlast = wire[behind_cut[i] ? i - 2 : i - 1].last;
      uint64_t next_start = 0;
      for (uint64_t c : starts)
        if (c > tlast) {
          next_start = c;
          break;
        }
      holds.push_back({i, tlast, next_start, behind_cut[i]});
    }

    // Served requests, in wire order
    std::vector<int> served_acks(kSessions, 0);
    bool fast_served = false, rto_served = false;
    int64_t worst_ack_wait = 0;
    uint64_t previous_grant = 0;
    bool have_previous = false;
    // The frame cut at a hold is not cut on its next attempt, so that attempt holds the next start whenever it
    // comes and is not held to the wait
    bool cut_retry = false;
    int index = 0;
    // Starts two cycles after a tlast leave an idle cycle in which an ACK can be granted and withdrawn
    int idle_cycle = 0;
    for (uint64_t t : order_ends)
      for (uint64_t c : starts)
        if (c > t) {
          idle_cycle += c == t + 2;
          break;
        }
    printf("pacing phase %d: %zu orders, %zu holds, %d starts two cycles after a tlast\n", phase, order_ends.size(),
           holds.size(), idle_cycle);
    for (const Hold& h : holds) {
      const WireFrame& w = wire[h.index];
      uint64_t grant = h.tlast + 1;
      const char* kind = w.retransmission ? (w.session == 1 ? "fast" : "RTO") : w.pure ? "ACK" : "other";
      printf("  hold %2d: tlast @%llu, %s of session %d, beat 0 +%lld, next start +%lld, since the previous grant %lld\n",
             index++, (unsigned long long)h.tlast, kind, w.session, (long long)(w.first - h.tlast),
             (long long)(h.next_start - h.tlast), have_previous ? (long long)(grant - previous_grant) : -1LL);

      // One frame per hold, and the order behind it starts once it is granted. A fast retransmission asked for
      // after the tlast holds the start until its grant, which comes before its beat 0.
      bool late_fast = w.retransmission && w.session == 1 && h.next_start > h.tlast + 2 && h.next_start < w.first;
      if (h.next_start != h.tlast + 2 && !late_fast)
        bench.fail("hold after the order tlast @%llu: next start %lld cycles after the tlast, expected 2",
                   (unsigned long long)h.tlast, (long long)(h.next_start - h.tlast));

      // Which request the hold must serve
      bool fast_pending = !fast_served && fast_request && h.tlast >= fast_request + request_latency;
      bool rto_pending = !rto_served && h.tlast >= rto_late;
      if (w.retransmission && w.session == 1) {
        if (fast_served) bench.fail("second fast retransmission @%llu", (unsigned long long)w.first);
        if (!fast_request || h.tlast < fast_request)
          bench.fail("fast retransmission @%llu before its third duplicate ACK", (unsigned long long)w.first);
        for (uint64_t t : order_ends)
          if (t >= fast_request + request_latency && t < h.tlast)
            bench.fail("fast retransmission waited past the order tlast @%llu, which should have held it",
                       (unsigned long long)t);
        fast_served = true;
      } else if (fast_pending) {
        bench.fail("hold after @%llu served %s of session %d while the fast retransmission waited",
                   (unsigned long long)h.tlast, kind, w.session);
      } else if (w.retransmission && w.session == 2) {
        if (rto_served) bench.fail("second RTO retransmission @%llu", (unsigned long long)w.first);
        if (h.tlast < rto_early) bench.fail("RTO retransmission @%llu before its expiry", (unsigned long long)w.first);
        rto_served = true;
      } else if (rto_pending) {
        bench.fail("hold after @%llu served %s of session %d while the RTO retransmission waited",
                   (unsigned long long)h.tlast, kind, w.session);
      } else if (w.pure && w.session >= 0) {
        if (h.tlast < entered[w.session]) bench.fail("ACK of session %d before its segment entered", w.session);
        served_acks[w.session]++;
        worst_ack_wait = std::max(worst_ack_wait, (int64_t)(w.first - entered[w.session]));
      } else {
        bench.fail("hold after @%llu served a frame of session %d that no request explains", (unsigned long long)h.tlast,
                   w.session);
      }

      // Before the first hold the wait counts from the first request, which came long after any grant
      bool fast_hold = w.retransmission && w.session == 1;
      if (!have_previous && !fast_hold) {
        uint64_t first_request = *std::min_element(entered.begin(), entered.end()) + request_latency;
        for (uint64_t t : order_ends)
          if (t < h.tlast && t > first_request && (int64_t)(t - first_request) >= (int64_t)kStarveLimit + 1 + tolerance)
            bench.fail("no hold after the order tlast @%llu, %lld cycles after the first request",
                       (unsigned long long)t, (long long)(t - first_request));
      }

      // The wait counts from the previous hold's grant while requests are pending throughout
      bool retry = cut_retry && !fast_hold && !h.behind_cut;
      if (retry) cut_retry = false;
      if (h.behind_cut) cut_retry = true;
      if (have_previous && !fast_hold) {
        int64_t waited = (int64_t)(h.tlast - previous_grant);
        if (waited < (int64_t)kStarveLimit + 1 - tolerance && !retry)
          bench.fail("hold after the order tlast @%llu came %lld cycles after the previous grant, limit %llu",
                     (unsigned long long)h.tlast, (long long)waited, (unsigned long long)kStarveLimit);
        bool pending_since = false;
        for (int s = 0; s < kSessions; s++)
          if (entered[s] + request_latency <= previous_grant && served_acks[s] == (w.pure && w.session == s ? 1 : 0))
            pending_since = true;
        for (uint64_t t : order_ends)
          if (pending_since && t > previous_grant && t < h.tlast &&
              (int64_t)(t - previous_grant) >= (int64_t)kStarveLimit + 1 + tolerance)
            bench.fail("no hold after the order tlast @%llu, %lld cycles after the previous grant",
                       (unsigned long long)t, (long long)(t - previous_grant));
      }
      previous_grant = grant;
      have_previous = true;
    }
    if (!fast_served) bench.fail("no fast retransmission during the stream");
    if (!rto_served) bench.fail("no RTO retransmission during the stream");
    int acks = 0;
    for (int s = 0; s < kSessions; s++) {
      acks += served_acks[s];
      if (served_acks[s] != 1) bench.fail("session %d: %d duplicate ACKs during the stream, expected 1", s, served_acks[s]);
    }

    // Every request is served within one hold interval per request ahead of it
    int64_t interval = (int64_t)kStarveLimit + 1 + tolerance + frame_cycles(66 + 88) + frame_cycles(66 + 88) + 4;
    int64_t bound = (int64_t)(kSessions + 2) * interval;
    bench.measure("last_ack_behind_orders_cycles", bound).add(worst_ack_wait);
    printf("pacing phase %d: %d ACKs, the last %lld cycles after its segment (%d x %llu = %lld)\n", phase, acks,
           (long long)worst_ack_wait, kSessions, (unsigned long long)kStarveLimit + 1,
           (long long)kSessions * (long long)(kStarveLimit + 1));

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
