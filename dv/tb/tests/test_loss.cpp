// Fast retransmission, RTO, partial ACK and sequence wrap
#include <set>

#include "common.h"

using namespace model;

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

static uint32_t order_seq(Bench& bench, int k) { return bench.model.sessions[0].snd_nxt + 64u * (uint32_t)k; }

static void send_orders(Bench& bench, int count) {
  for (int i = 0; i < count; i++) run_order(bench, make_order(bench, 0, 0, 3), 5);
}

// Session 0 established with its ISN placing SEQ 2^32 inside the recoveries
static std::shared_ptr<LossPlan> start_losses(Bench& bench, bool sack_peer) {
  bring_up(bench, {0}, [sack_peer](int, SessionSetup& setup) {
    setup.engine.isn = 0xfffffe00u;
    setup.peer.offer_sack = sack_peer;
  });
  bench.expect_warning("Previous segment");
  bench.expect_warning("ACKed segment that wasn't captured");
  bench.expect_warning("Out-Of-Order");
  bench.expect_warning("retransmission");
  // The SYN-ACK window is not scaled, so one ACK first settles SND.WND. Otherwise the first
  // duplicate ACK would carry a window update and not count.
  bench.peer.send_ack(0);
  bench.settle(50);
  auto plan = std::make_shared<LossPlan>();
  bench.peer.engine_filter = [plan](int s, Frame& f) { return (*plan)(s, f); };
  return plan;
}

// Four single losses, then two losses with a partial ACK
static void fast_recoveries(Bench& bench, LossPlan* plan) {
  // Fast retransmission after three duplicate ACKs
  for (int round = 0; round < 4; round++) {
    plan->drop.insert(order_seq(bench, 0));
    size_t before = bench.retransmissions.size();
    send_orders(bench, 4);
    bench.run_until([&] { return bench.retransmissions.size() > before; }, 4000,
                    "fast retransmission");
    if (!bench.retransmissions[before].fast)
      bench.fail("round %d: retransmission was not the fast one", round);
    bench.settle(200);
    bench.check_session(0, "after fast retransmission");
  }

  // Two losses: the partial ACK retransmits the second hole at once
  {
    uint32_t first = order_seq(bench, 0), second = order_seq(bench, 2);
    plan->drop.insert(first);
    plan->drop.insert(second);
    size_t before = bench.retransmissions.size();
    send_orders(bench, 6);
    bench.run_until([&] { return bench.retransmissions.size() >= before + 2; }, 6000,
                    "both holes retransmitted");
    const Bench::Retransmission& a = bench.retransmissions[before];
    const Bench::Retransmission& b = bench.retransmissions[before + 1];
    if (a.seq != first || b.seq != second)
      bench.fail("partial ACK: retransmitted %u then %u, expected %u then %u", a.seq, b.seq, first,
                 second);
    if (!b.fast) bench.fail("partial ACK: second hole waited for the RTO");
    bench.settle(200);
    bench.check_session(0, "after partial ACK");
  }
}

static void loss_recovery(Bench& bench) {
  std::shared_ptr<LossPlan> plan = start_losses(bench, false);
  fast_recoveries(bench, plan.get());

  // RTO: the last segment is lost, then its first retransmission too
  {
    uint32_t seq = order_seq(bench, 0);
    plan->drop.insert(seq);
    size_t before = bench.retransmissions.size();
    uint64_t sent_at = bench.cycle;
    send_orders(bench, 1);
    bench.run_until([&] { return bench.retransmissions.size() > before; }, 100000, "RTO retransmission");
    uint64_t first_wait = bench.retransmissions[before].cycle - sent_at;
    if (bench.retransmissions[before].fast) bench.fail("RTO case retransmitted as fast");
    uint64_t lower = 100 * bench.tick_cycles, upper = 4000 * bench.tick_cycles + 200;
    if (first_wait < lower || first_wait > upper)
      bench.fail("RTO fired after %llu cycles, outside [%llu, %llu]", (unsigned long long)first_wait,
                 (unsigned long long)lower, (unsigned long long)upper);
    bench.settle(200);
    bench.check_session(0, "after RTO");

    // Backoff doubles the next interval
    seq = order_seq(bench, 0);
    plan->drop.insert(seq);
    bench.peer.engine_filter = [plan, seq, count = 0](int s, Frame& f) mutable {
      if (!f.payload.empty() && f.seq == seq && count < 2) {
        count++;
        return Peer::kDrop;
      }
      return (*plan)(s, f);
    };
    before = bench.retransmissions.size();
    send_orders(bench, 1);
    bench.run_until([&] { return bench.retransmissions.size() >= before + 2; }, 400000,
                    "second RTO retransmission");
    uint64_t one = bench.retransmissions[before].cycle;
    uint64_t two = bench.retransmissions[before + 1].cycle;
    int64_t first_interval = (int64_t)(one - bench.orders.back().run.start_cycle);
    int64_t second_interval = (int64_t)(two - one);
    int64_t slack = 2 * (64 + 2 * (int64_t)bench.tick_cycles) + 20;
    bench.note("RTO intervals: %lld then %lld", (long long)first_interval, (long long)second_interval);
    if (second_interval + slack < 2 * first_interval)
      bench.fail("RTO backoff: %lld cycles after a first interval of %lld, expected about twice",
                 (long long)second_interval, (long long)first_interval);
    bench.settle(200);
    bench.check_session(0, "after backoff");
  }
  bench.finish();
}

// A SACK-capable peer meets an engine whose SYN does not offer SACK, so it must send no SACK
// option, and the losses are recovered from plain duplicate ACKs (RFC 2018 section 2)
static void sack_peer_refused(Bench& bench) {
  std::shared_ptr<LossPlan> plan = start_losses(bench, true);
  for (const Frame& f : bench.tx_log)
    if ((f.flags & kSyn) && f.options.sack_permitted) bench.fail("engine SYN offers SACK-permitted");
  const Peer::Session& p = bench.peer.session(0);
  if (p.sack_on || p.sack_permitted_sent) bench.fail("peer agreed to SACK without the engine's offer");
  fast_recoveries(bench, plan.get());
  if (p.sack_segments) bench.fail("peer sent %d segments with a SACK option", p.sack_segments);
  bench.finish();
}

// Fast retransmission of session 0 when session 1 also recovers a loss. Session 0's second
// duplicate ACK is in, and then session 1 gets nothing, two duplicate ACKs (a newer PREFETCH), or
// an RTO retransmission, before session 0's third. Each third duplicate ACK comes on an idle link
// with nothing else sent before its retransmission, so every one is held to the 16-cycle port
// figure. A PREFETCH that gives way to a retransmission is read again, and a newer PREFETCH waits
// behind a held one, so every case must meet it.
static void fast_two_sessions(Bench& bench) {
  bring_up(bench, {0, 1});
  bench.expect_warning("Previous segment");
  bench.expect_warning("ACKed segment that wasn't captured");
  bench.expect_warning("Out-Of-Order");
  bench.expect_warning("retransmission");
  bench.expect_warning("Dup ACK");
  bench.peer.send_ack(0);
  bench.peer.send_ack(1);
  bench.settle(50);
  auto plan = std::make_shared<LossPlan>();
  bench.peer.engine_filter = [plan](int s, Frame& f) { return (*plan)(s, f); };
  const int64_t bound = 16;
  const uint64_t rto_cycles = (uint64_t)bench.rto_init * bench.tick_cycles;

  // Orders one at a time, each answered before the next
  auto orders = [&](int s, int count) {
    for (int i = 0; i < count; i++) {
      run_order(bench, make_order(bench, s, 0, 3), 5);
      bench.settle(100);
    }
  };
  auto retransmission_of = [&](int s, size_t mark, const char* what) -> const Bench::Retransmission& {
    bench.run_until(
        [&] {
          for (size_t i = mark; i < bench.retransmissions.size(); i++)
            if (bench.retransmissions[i].session == s) return true;
          return false;
        },
        rto_cycles + 4000, what);
    size_t i = mark;
    while (bench.retransmissions[i].session != s) i++;
    return bench.retransmissions[i];
  };

  const char* cases[] = {"alone", "session 1 PREFETCH between", "session 1 RTO retransmission between"};
  for (int c = 0; c < 3; c++) {
    bench.context = cases[c];
    size_t other_mark = bench.retransmissions.size();
    if (c == 2) {
      // Session 1's RTO is timed to fire after session 0's second duplicate ACK
      plan->drop.insert(bench.model.sessions[1].snd_nxt);
      orders(1, 1);
      bench.run(rto_cycles - 900);
    }
    plan->drop.insert(bench.model.sessions[0].snd_nxt);
    orders(0, 3);
    uint64_t second_in = bench.cycle;
    if (c == 1) {
      plan->drop.insert(bench.model.sessions[1].snd_nxt);
      orders(1, 3);
    }
    if (c == 2) {
      const Bench::Retransmission& rto = retransmission_of(1, other_mark, "RTO retransmission of session 1");
      if (rto.fast || rto.cycle < second_in)
        bench.fail("session 1 %s retransmission @%llu, expected an RTO one after session 0's second duplicate ACK "
                   "(@%llu)", rto.fast ? "fast" : "RTO", (unsigned long long)rto.cycle, (unsigned long long)second_in);
      bench.settle(100);
    }
    size_t mark = bench.retransmissions.size();
    orders(0, 1);
    const Bench::Retransmission& own = retransmission_of(0, mark, "fast retransmission of session 0");
    int64_t wait = (int64_t)(own.cycle - bench.fast_owed_cycle[0]);
    printf("%s: session 0 fast retransmission %lld cycles after its third duplicate ACK\n", cases[c], (long long)wait);
    if (!own.fast) bench.fail("session 0 retransmission was not the fast one");
    if (wait > bound)
      bench.fail("session 0 fast retransmission %lld cycles after its third duplicate ACK, bound %lld", (long long)wait,
                 (long long)bound);
    if (c == 1) {
      mark = bench.retransmissions.size();
      orders(1, 1);
      const Bench::Retransmission& other = retransmission_of(1, mark, "fast retransmission of session 1");
      printf("%s: session 1 fast retransmission %lld cycles after its third duplicate ACK\n", cases[c],
             (long long)(other.cycle - bench.fast_owed_cycle[1]));
    }
    bench.settle(300);
    bench.check_session(0, "after the recovery");
    bench.check_session(1, "after the recovery");
  }
  bench.context.clear();
  bench.peer.engine_filter = nullptr;
  bench.finish();
}

namespace {
struct Register {
  Register() {
    register_test("loss_recovery", loss_recovery);
    register_test("sack_peer_refused", sack_peer_refused);
    register_test("fast_two_sessions", fast_two_sessions);
  }
} registration;
}  // namespace
