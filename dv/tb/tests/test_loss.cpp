// Fast retransmission, RTO, partial ACK and sequence wrap
#include <set>

#include "common.h"

using namespace model;

// The given sessions established, each with one ACK in so that its window is settled and the
// first duplicate ACK counts, and the first copies of listed SEQs dropped on the way to the peer
static std::shared_ptr<LossPlan> start_sessions(Bench& bench, std::initializer_list<int> sessions,
                                                const std::function<void(int, SessionSetup&)>& adjust = nullptr) {
  bring_up(bench, sessions, adjust);
  for (const char* warning :
       {"Previous segment", "ACKed segment that wasn't captured", "Out-Of-Order", "retransmission", "Dup ACK"})
    if (std::find(bench.expected_warnings.begin(), bench.expected_warnings.end(), warning) ==
        bench.expected_warnings.end())
      bench.expect_warning(warning);
  for (int s : sessions) bench.peer.send_ack(s);
  bench.settle(50);
  auto plan = std::make_shared<LossPlan>();
  bench.peer.engine_filter = [plan](int s, Frame& f) { return (*plan)(s, f); };
  return plan;
}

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
  std::shared_ptr<LossPlan> plan = start_sessions(bench, {0, 1});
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

// Every frame on the MAC transmit port, whole or cut. The session is the last byte of the
// peer MAC that default_setup gives it, so a cut frame of two beats is still placed.
struct WireLog {
  struct Entry {
    uint64_t first;
    std::vector<uint64_t> accepts;
    bool cut;
    int session;
    bool has_seq;
    uint32_t seq;
  };
  std::vector<Entry> frames;

  void attach(Bench& bench) {
    auto forward = bench.mac_tx.on_frame;
    bench.mac_tx.on_frame = [this, forward](const MacTx::TxFrame& f) {
      Entry e{f.first_valid_cycle, f.accept_cycles, f.aborted, -1, false, 0};
      const Bytes& b = f.bytes;
      if (b.size() >= 6) e.session = b[5];
      if (b.size() >= 42) {
        e.has_seq = true;
        e.seq = (uint32_t)b[38] << 24 | b[39] << 16 | b[40] << 8 | b[41];
      }
      frames.push_back(e);
      forward(f);
    };
  }

  // The frame of session s on the wire in cycle c, or -1
  int at(int s, uint64_t c) const {
    for (size_t i = 0; i < frames.size(); i++)
      if (frames[i].session == s && frames[i].first <= c && frames[i].accepts.back() >= c) return (int)i;
    return -1;
  }
  int beats_by(int i, uint64_t c) const {
    int n = 0;
    for (uint64_t a : frames[(size_t)i].accepts) n += a <= c;
    return n;
  }
};

// Waits for the first retransmission of session s logged from index mark on
static const Bench::Retransmission& next_retransmission(Bench& bench, int s, size_t mark, uint64_t timeout,
                                                        const char* what) {
  auto find = [&]() -> int {
    for (size_t i = mark; i < bench.retransmissions.size(); i++)
      if (bench.retransmissions[i].session == s) return (int)i;
    return -1;
  };
  bench.run_until([&] { return find() >= 0; }, timeout, what);
  return bench.retransmissions[(size_t)find()];
}

// Session B (1) loses a 1,024-byte order, session A (0) its second and third 64-byte orders, so A
// has two segments outstanding after the peer's ACK of the first. Returns the lost SEQs and the
// cycle in which B's commit took effect (the MAC took beat 5), which arms B's RTO.
struct Losses {
  uint32_t b_lost = 0;
  uint32_t a_lost = 0;
  uint64_t b_commit = 0;
};

static Losses lose_segments(Bench& bench, LossPlan* plan, int a, int b) {
  Losses l;
  l.b_lost = bench.model.sessions[b].snd_nxt;
  plan->drop.insert(l.b_lost);
  const Bench::PendingOrder& o = run_order(bench, make_order(bench, b, 3, 4), 5);
  if (o.predicted.result != kSent || o.beat5_cycle < 0) bench.fail("B's 1,024-byte order was not sent");
  l.b_commit = (uint64_t)std::max<int64_t>(o.beat5_cycle, 0);
  bench.settle(200);
  uint32_t first = bench.model.sessions[a].snd_nxt;
  l.a_lost = first + 64;
  plan->drop.insert(first + 64);
  plan->drop.insert(first + 128);
  for (int i = 0; i < 3; i++) {
    run_order(bench, make_order(bench, a, 0, 3), 5);
    bench.settle(100);
  }
  const SessionModel& m = bench.model.sessions[a];
  if (m.snd_una != first + 64 || m.snd_nxt != first + 192)
    bench.fail("session %d: SND.UNA %u and SND.NXT %u, expected the first of three orders acknowledged", a, m.snd_una,
               m.snd_nxt);
  return l;
}

static void rto_settings(Bench& bench) {
  // RTO fixed at RTO_MIN, 3,200 cycles, so the case's timing does not hang on RTT samples
  bench.rto_min = bench.rto_init = 400;
  bench.rto_max = 4000;
}

// A's third duplicate ACK while B's RTO retransmission of 1,024 bytes is on the wire with about
// ten beats taken, at 10 Gb/s pacing. A's fast retransmission is the higher class, so it cuts
// B's frame, and B's retransmission is sent again later, whole. The peer's partial ACK after A's
// fast retransmission asks for A's next hole while B's next attempt is on the wire, so that
// attempt can be cut as well, by A's frame alone.
static void fast_cuts_rto(Bench& bench) {
  const int a = 0, b = 1;
  rto_settings(bench);
  WireLog wire;
  wire.attach(bench);

  // Last beat of the peer's partial ACK of A
  uint32_t partial_value = 0;
  uint64_t partial_in = 0;
  auto forward_rx = bench.mac_rx.on_frame;
  bench.mac_rx.on_frame = [&, forward_rx](const MacRx::Entered& e) {
    Frame f;
    if (parse_frame(e.frame.bytes, f).empty() && f.payload.empty() && e.frame.bytes[11] == a && f.ack == partial_value)
      partial_in = e.last_cycle;
    forward_rx(e);
  };
  const uint64_t rto_cycles = (uint64_t)bench.rto_min * bench.tick_cycles;
  std::map<int, int> beats_seen;

  for (int round = 0; round < 12; round++) {
    // Duplicate ACKs 1 and 2 long before B's RTO (A's PREFETCH is read and then gives way), or
    // only the first, with the second and third sent back to back once B's frame is out
    bool early = round % 2 == 0;
    int trigger = 4 + (round / 2) % 5;
    int phase = (round * 11) % 32;
    char context[96];
    snprintf(context, sizeof context, "round %d, phase %d, %s", round, phase,
             early ? "two duplicate ACKs before the RTO" : "one duplicate ACK before the RTO");
    bench.context = context;
    bench.mac_tx.pacing = 1;
    std::shared_ptr<LossPlan> plan = start_sessions(bench, {a, b}, [](int s, SessionSetup& setup) {
      if (s == 1) setup.engine.msg_len[3] = 1024;
    });
    bench.mac_tx.phase = phase;
    Losses l = lose_segments(bench, plan.get(), a, b);
    partial_value = l.a_lost + 64;
    partial_in = 0;
    bench.peer.send_ack(a);
    bench.settle(50);
    if (early) {
      bench.peer.send_ack(a);
      bench.settle(50);
    }

    // B's RTO retransmission with its first beats taken
    size_t frames_mark = wire.frames.size();
    bench.run_until(
        [&] {
          if (!bench.mac_tx.in_frame()) return false;
          const MacTx::TxFrame& f = bench.mac_tx.current();
          return f.bytes.size() >= 6 && f.bytes[5] == b && (int)f.accept_cycles.size() >= (early ? trigger : 1);
        },
        rto_cycles + 2000, "B's RTO retransmission on the wire");
    size_t mark = bench.retransmissions.size();
    if (!early) bench.peer.send_frame(a, bench.peer.make_segment(a, kAck, {}), 0);
    bench.peer.send_frame(a, bench.peer.make_segment(a, kAck, {}), early ? 0 : 2);
    bench.run_until([&] { return bench.mac_rx.idle(); }, 200, "A's third duplicate ACK to enter");
    if (!bench.fast_owed[a]) {
      bench.fail("model owes session %d no fast retransmission after its third duplicate ACK", a);
      continue;
    }
    uint64_t third = bench.fast_owed_cycle[a];

    const Bench::Retransmission fast = next_retransmission(bench, a, mark, 3000, "A's fast retransmission");
    const Bench::Retransmission again = next_retransmission(bench, b, mark, rto_cycles * 2 + 3000,
                                                            "B's retransmission sent again");
    bench.settle(300);

    // B's frame on the wire at the third duplicate ACK, and what followed it
    int cut = wire.at(b, third);
    if (cut < 0 || (size_t)cut < frames_mark) {
      bench.fail("no frame of B on the wire when A's third duplicate ACK entered (@%llu)", (unsigned long long)third);
      continue;
    }
    const WireLog::Entry& bf = wire.frames[(size_t)cut];
    int at_third = wire.beats_by(cut, third);
    beats_seen[at_third]++;
    int64_t wait = (int64_t)(fast.cycle - third);
    printf("%s: B had %d beats taken at A's third duplicate ACK, B's frame %s after %zu beats (%d after it), A's fast "
           "retransmission %lld cycles after the ACK, B sent again %lld cycles after it\n",
           context, at_third, bf.cut ? "cut" : "whole", bf.accepts.size(), (int)bf.accepts.size() - at_third,
           (long long)wait, (long long)(again.cycle - third));
    if (!bf.has_seq || bf.seq != l.b_lost) bench.fail("frame of B on the wire is not its RTO retransmission");
    if (!bf.cut) bench.fail("B's RTO retransmission ran whole (%zu beats) past A's fast retransmission request",
                            bf.accepts.size());
    if (!fast.fast || fast.seq != l.a_lost)
      bench.fail("A's first retransmission SEQ %u %s, expected the fast one of SEQ %u", fast.seq,
                 fast.fast ? "fast" : "RTO", l.a_lost);
    if (bf.accepts.back() >= fast.cycle) bench.fail("A's fast retransmission started before B's frame ended");
    bench.measure("fast_cutting_rto_cycles", bench.fast_target).add(wait);
    if (wait > bench.fast_target)
      bench.fail("A's fast retransmission %lld cycles after its third duplicate ACK, bound %lld", (long long)wait,
                 (long long)bench.fast_target);
    if (again.seq != l.b_lost || again.fast || again.cycle <= fast.cycle)
      bench.fail("B's whole retransmission SEQ %u @%llu, expected SEQ %u after A's fast one @%llu", again.seq,
                 (unsigned long long)again.cycle, l.b_lost, (unsigned long long)fast.cycle);

    // B's next attempt may be cut again, but only by A's fast retransmission of the next hole, asked
    // for by the partial ACK while that attempt is on the wire. A's frame must be the next on the
    // wire. Its timing after a partial ACK is printed and not held to the fast figure.
    size_t next = (size_t)cut + 1;
    while (next < wire.frames.size() && wire.frames[next].session != b) next++;
    if (next < wire.frames.size() && wire.frames[next].cut) {
      const WireLog::Entry& retry = wire.frames[next];
      uint64_t cut_beat = retry.accepts.back();
      const WireLog::Entry* cutter = next + 1 < wire.frames.size() ? &wire.frames[next + 1] : nullptr;
      printf("%s: B's next attempt cut after %zu beats, %lld cycles after A's partial ACK, A's next hole %lld cycles "
             "after it\n", context, retry.accepts.size(), (long long)(cut_beat - partial_in),
             cutter ? (long long)(cutter->first - partial_in) : -1LL);
      if (!partial_in || partial_in < retry.first || partial_in >= cut_beat)
        bench.fail("B's next attempt (@%llu to @%llu) was cut, but A's partial ACK did not enter while it was on the "
                   "wire (@%llu)", (unsigned long long)retry.first, (unsigned long long)cut_beat,
                   (unsigned long long)partial_in);
      if (!cutter || cutter->session != a || cutter->cut || !cutter->has_seq || cutter->seq != partial_value)
        bench.fail("B's next attempt was cut, and the next frame is not A's whole retransmission of SEQ %u",
                   partial_value);
      if (again.cycle <= cut_beat) bench.fail("B's whole retransmission came before its cut attempt ended");
    }
    bench.check_session(a, "after the recovery");
    bench.check_session(b, "after the recovery");
    bench.finish();
  }
  bench.context.clear();
  bench.mac_tx.phase = 0;
  bench.mac_rx.on_frame = forward_rx;
  if (!beats_seen.count(10)) bench.fail("no round had B's frame at ten beats when A's third duplicate ACK entered");
}

// A MAC that holds tready low. Session C (2) owes a duplicate ACK, which is granted and presents
// beat 0. B's RTO expires, so B's retransmission is to cut C, and then A's third duplicate ACK
// comes in. Once the MAC takes beats again A's fast retransmission must go out ahead of B's
// RTO retransmission, and no control frame may be granted while A's waits. Every third round
// leaves out A's third duplicate ACK, so C is cut by B alone and B leaves ahead of C's ACK.
static void fast_behind_held(Bench& bench) {
  const int a = 0, b = 1, c = 2;
  rto_settings(bench);
  WireLog wire;
  wire.attach(bench);
  const uint64_t rto_cycles = (uint64_t)bench.rto_min * bench.tick_cycles;

  for (int round = 0; round < 12; round++) {
    bool with_a = round % 3 != 0;
    int phase = (round * 5) % 32;
    // The expiry is seen at most 64 cycles after the tick in which the RTO runs out
    uint64_t after_rto = 120 + 60 * (uint64_t)(round % 4);
    char context[96];
    snprintf(context, sizeof context, "round %d, phase %d%s", round, phase, with_a ? "" : ", without A");
    bench.context = context;
    std::shared_ptr<LossPlan> plan = start_sessions(bench, {a, b, c}, [](int s, SessionSetup& setup) {
      if (s == 1) setup.engine.msg_len[3] = 1024;
    });
    bench.mac_tx.phase = phase;
    Losses l = lose_segments(bench, plan.get(), a, b);
    bench.peer.send_ack(a);
    bench.settle(50);
    bench.peer.send_ack(a);
    bench.settle(50);

    // C's duplicate ACK presented to the held MAC well before B's RTO
    uint64_t expiry = l.b_commit + rto_cycles;
    if (bench.cycle + 300 > expiry) {
      bench.fail("setup ran past B's RTO (@%llu)", (unsigned long long)expiry);
      continue;
    }
    bench.run(expiry - 300 - bench.cycle);
    bench.mac_tx.hold = true;
    size_t frames_mark = wire.frames.size();
    size_t mark = bench.retransmissions.size();
    Peer::Session& pc = bench.peer.session(c);
    bench.peer.send_frame(c, bench.peer.make_segment_at(c, pc.snd_nxt + 200, kAck | kPsh, random_bytes(bench, 20)));
    bench.run_until([&] { return bench.top->m_mac_tx_tvalid; }, 200, "C's duplicate ACK presented");
    if ((uint8_t)(bench.top->m_mac_tx_tdata >> 40) != c) bench.fail("the frame presented is not C's");

    // B's RTO expires, then A's third duplicate ACK
    bench.run(expiry + after_rto - bench.cycle);
    uint64_t third = 0;
    if (with_a) {
      bench.peer.send_ack(a);
      bench.run_until([&] { return bench.mac_rx.idle(); }, 200, "A's third duplicate ACK to enter");
      if (!bench.fast_owed[a]) bench.fail("model owes session %d no fast retransmission", a);
      third = bench.fast_owed_cycle[a];
    }
    bench.run(30);
    uint64_t release = bench.cycle;
    bench.mac_tx.hold = false;

    const Bench::Retransmission rto = next_retransmission(bench, b, mark, 4000, "B's RTO retransmission");
    Bench::Retransmission fast{};
    if (with_a) fast = next_retransmission(bench, a, mark, 4000, "A's fast retransmission");
    bench.settle(300);

    // Frames after the release in wire order
    std::string order;
    int c_cut = -1, c_ack = -1;
    for (size_t i = frames_mark; i < wire.frames.size(); i++) {
      const WireLog::Entry& f = wire.frames[i];
      char item[48];
      char name = f.session == a ? 'A' : f.session == b ? 'B' : f.session == c ? 'C' : '?';
      snprintf(item, sizeof item, " %c%s@%llu", name, f.cut ? "(cut)" : "", (unsigned long long)f.first);
      order += item;
      if (f.session == c && f.cut && c_cut < 0) c_cut = (int)i;
      if (f.session == c && !f.cut && c_ack < 0) c_ack = (int)i;
    }
    printf("%s: frames from the hold on:%s\n", context, order.c_str());
    if (c_cut != (int)frames_mark)
      bench.fail("the first frame after the hold is not C's, cut:%s", order.c_str());
    if (c_ack < 0) bench.fail("C's duplicate ACK was not sent again after its cut");
    if (rto.seq != l.b_lost || rto.fast)
      bench.fail("B's retransmission SEQ %u, expected the RTO one of %u", rto.seq, l.b_lost);
    if (c_ack >= 0 && wire.frames[(size_t)c_ack].first < rto.cycle)
      bench.fail("C's duplicate ACK left ahead of B's RTO retransmission:%s", order.c_str());
    if (with_a) {
      if (!fast.fast || fast.seq != l.a_lost)
        bench.fail("A's retransmission SEQ %u %s, expected the fast one of %u", fast.seq, fast.fast ? "fast" : "RTO",
                   l.a_lost);
      if (fast.cycle > rto.cycle)
        bench.fail("A's fast retransmission (@%llu) left after B's RTO retransmission (@%llu):%s",
                   (unsigned long long)fast.cycle, (unsigned long long)rto.cycle, order.c_str());
      // Between C's cut and A's frame only B's retransmission may start. B owes no control
      // segment, so every frame of B is its retransmission, and a whole one fails above.
      for (size_t i = frames_mark + 1; i < wire.frames.size() && wire.frames[i].first < fast.cycle; i++) {
        const WireLog::Entry& f = wire.frames[i];
        if (f.session == b) continue;
        bench.fail("a %s frame of session %d was granted while A's fast retransmission waited:%s",
                   f.session == c ? "control" : "other", f.session, order.c_str());
        break;
      }
      printf("%s: A's fast retransmission %lld cycles after the release, %lld after its third duplicate ACK\n",
             context, (long long)(fast.cycle - release), (long long)(fast.cycle - third));
    }
    bench.check_session(a, "after the recovery");
    bench.check_session(b, "after the recovery");
    bench.check_session(c, "after the recovery");
    bench.finish();
  }
  bench.context.clear();
  bench.mac_tx.phase = 0;
}

// With the MAC taking a beat in every cycle, duplicate ACKs in the order A, A, B, B, A with 2 to
// 12 idle cycles between frames. B's newer PREFETCH displaces A's, and A's fast retransmission
// must still leave within the loss-recovery figure, as it does with A alone.
static void fast_dupack_mix(Bench& bench) {
  const int a = 0, b = 1;
  rto_settings(bench);
  auto duplicate_acks = [&](const std::vector<int>& sessions, const std::vector<int>& gaps) {
    bench.mac_tx.pacing = 0;
    for (size_t i = 0; i < sessions.size(); i++)
      bench.peer.send_frame(sessions[i], bench.peer.make_segment(sessions[i], kAck, {}), gaps[i]);
    bench.run_until([&] { return bench.mac_rx.idle(); }, 500, "duplicate ACKs to enter");
  };
  // Orders are sent at 10 Gb/s, because a MAC taking every beat has beat 5 in t+7, before a
  // 64-byte payload is in
  auto lose_two = [&](LossPlan* plan, int s) {
    bench.mac_tx.pacing = 1;
    uint32_t first = bench.model.sessions[s].snd_nxt;
    plan->drop.insert(first);
    plan->drop.insert(first + 64);
    for (int i = 0; i < 2; i++) {
      run_order(bench, make_order(bench, s, 0, 3), 5);
      bench.settle(50);
    }
    return first;
  };
  auto wait_of = [&](int s, size_t mark, uint32_t lost, const char* what) -> int64_t {
    if (!bench.fast_owed[s]) {
      bench.fail("%s: model owes session %d no fast retransmission", what, s);
      return INT64_MAX;
    }
    uint64_t third = bench.fast_owed_cycle[s];
    const Bench::Retransmission r = next_retransmission(bench, s, mark, 3000, what);
    if (!r.fast || r.seq != lost)
      bench.fail("%s: retransmission SEQ %u %s, expected the fast one of %u", what, r.seq, r.fast ? "fast" : "RTO",
                 lost);
    return (int64_t)(r.cycle - third);
  };

  for (int round = 0; round < 15; round++) {
    std::vector<int> gaps(5);
    for (int i = 0; i < 5; i++) gaps[i] = round < 11 ? 2 + round : 2 + (int)(bench.rng() % 11);
    char context[96];
    snprintf(context, sizeof context, "round %d, gaps %d %d %d %d %d", round, gaps[0], gaps[1], gaps[2], gaps[3],
             gaps[4]);
    bench.context = context;
    bench.mac_tx.pacing = 1;
    std::shared_ptr<LossPlan> plan = start_sessions(bench, {a, b});

    // A alone
    uint32_t lost = lose_two(plan.get(), a);
    size_t mark = bench.retransmissions.size();
    duplicate_acks({a, a, a}, {gaps[0], gaps[1], gaps[4]});
    int64_t alone = wait_of(a, mark, lost, "A alone");
    bench.settle(300);

    // A and B, B's duplicate ACKs between A's second and third
    lost = lose_two(plan.get(), a);
    uint32_t b_lost = lose_two(plan.get(), b);
    mark = bench.retransmissions.size();
    duplicate_acks({a, a, b, b, a}, gaps);
    int64_t mixed = wait_of(a, mark, lost, "A after B's two duplicate ACKs");
    printf("%s: A's fast retransmission %lld cycles after its third duplicate ACK alone, %lld with B's between\n",
           context, (long long)alone, (long long)mixed);
    bench.measure("fast_alone_unpaced_cycles", bench.fast_target).add(alone);
    bench.measure("fast_behind_prefetch_cycles", bench.fast_target).add(mixed);
    if (alone > bench.fast_target || mixed > bench.fast_target)
      bench.fail("A's fast retransmission %lld cycles after its third duplicate ACK alone and %lld with B's between, "
                 "bound %lld", (long long)alone, (long long)mixed, (long long)bench.fast_target);
    bench.settle(200);

    // B's own third duplicate ACK ends its recovery
    mark = bench.retransmissions.size();
    duplicate_acks({b}, {2});
    wait_of(b, mark, b_lost, "B's fast retransmission");
    bench.settle(300);
    bench.check_session(a, "after the recoveries");
    bench.check_session(b, "after the recoveries");
    bench.finish();
  }
  bench.context.clear();
  bench.mac_tx.pacing = 1;
}

// Three orders of session s with the second and third lost, so the peer's ACK of the first is in
// and two segments are outstanding. Returns the first lost SEQ.
static uint32_t lose_after_first(Bench& bench, LossPlan* plan, int s) {
  uint32_t first = bench.model.sessions[s].snd_nxt;
  plan->drop.insert(first + 64);
  plan->drop.insert(first + 128);
  for (int i = 0; i < 3; i++) {
    run_order(bench, make_order(bench, s, 0, 3), 5);
    bench.settle(100);
  }
  const SessionModel& m = bench.model.sessions[s];
  if (m.snd_una != first + 64 || m.snd_nxt != first + 192)
    bench.fail("session %d: SND.UNA %u and SND.NXT %u, expected the first of three orders acknowledged", s, m.snd_una,
               m.snd_nxt);
  return first + 64;
}

// Pure duplicate ACKs in the order given, each after `gap` idle cycles
static void send_duplicate_acks(Bench& bench, const std::vector<int>& sessions, int gap) {
  for (int s : sessions) bench.peer.send_frame(s, bench.peer.make_segment(s, kAck, {}), gap);
  bench.run_until([&] { return bench.mac_rx.idle(); }, 1000, "duplicate ACKs to enter");
}

// Cycles from the last beat of the third duplicate ACK of session s to beat 0 of its fast
// retransmission, which must be the one of SEQ lost
static int64_t fast_wait(Bench& bench, int s, size_t mark, uint32_t lost, const char* what) {
  if (!bench.fast_owed[s]) {
    bench.fail("%s: model owes session %d no fast retransmission", what, s);
    return INT64_MAX;
  }
  uint64_t third = bench.fast_owed_cycle[s];
  const Bench::Retransmission r = next_retransmission(bench, s, mark, 3000, what);
  if (!r.fast || r.seq != lost)
    bench.fail("%s: retransmission SEQ %u %s, expected the fast one of %u", what, r.seq, r.fast ? "fast" : "RTO", lost);
  return (int64_t)(r.cycle - third);
}

// Duplicate ACKs A, A, B, B, B at the 10 Gb/s receive pace with 2 to 12 idle cycles between
// frames, and A's third once B has recovered. A read its PREFETCH first, so B's fast
// retransmission needs a read of its own. A's PREFETCH is read again after B's grant, so A must
// still meet the port figure.
static void fast_interleaved(Bench& bench) {
  const int a = 0, b = 1;
  rto_settings(bench);

  for (int round = 0; round < 15; round++) {
    int gap = round < 11 ? 2 + round : 2 + (int)(bench.rng() % 11);
    int phase = (round * 7) % 32;
    char context[64];
    snprintf(context, sizeof context, "round %d, gap %d, receive phase %d", round, gap, phase);
    bench.context = context;
    bench.mac_rx.pacing = 0;
    std::shared_ptr<LossPlan> plan = start_sessions(bench, {a, b});
    uint32_t a_lost = lose_after_first(bench, plan.get(), a);
    uint32_t b_lost = lose_after_first(bench, plan.get(), b);

    bench.mac_rx.pacing = 1;
    bench.mac_rx.phase = phase;
    size_t mark = bench.retransmissions.size();
    send_duplicate_acks(bench, {a, a, b, b, b}, gap);
    if (bench.fast_owed[a]) bench.fail("model owes A a fast retransmission after two duplicate ACKs");
    int64_t b_wait = fast_wait(bench, b, mark, b_lost, "B's fast retransmission");
    bench.settle(200);
    bench.check_session(b, "after B's recovery");

    bench.run((uint64_t)gap);
    mark = bench.retransmissions.size();
    send_duplicate_acks(bench, {a}, gap);
    int64_t a_wait = fast_wait(bench, a, mark, a_lost, "A's fast retransmission");
    printf("%s: B's fast retransmission %lld cycles after its third duplicate ACK, A's %lld after its own\n", context,
           (long long)b_wait, (long long)a_wait);
    bench.measure("fast_own_read_cycles", Measure::kNoTarget).add(b_wait);
    bench.measure("fast_prefetch_again_cycles", bench.fast_target).add(a_wait);
    bench.settle(200);
    bench.check_session(a, "after the recoveries");
    bench.check_session(b, "after the recoveries");
    bench.finish();
  }
  bench.context.clear();
  bench.mac_rx.pacing = 0;
  bench.mac_rx.phase = 0;
}

// Three duplicate ACKs of one session without TCP options, with the MAC taking every beat: back to
// back, 2 idle cycles apart, 5 to 12 apart, and at the 10 Gb/s receive pace
static void arrival_one_session(Bench& bench) {
  struct Condition {
    int pacing;
    int gap;
    const char* measure;
  };
  std::vector<Condition> conditions;
  for (int i = 0; i < 4; i++) conditions.push_back({0, 0, "fast_dupacks_back_to_back_cycles"});
  for (int i = 0; i < 4; i++) conditions.push_back({0, 2, "fast_dupacks_gap2_cycles"});
  for (int gap = 5; gap <= 12; gap++) conditions.push_back({0, gap, "fast_dupacks_gap5_to_12_cycles"});
  for (int gap = 2; gap <= 12; gap++) conditions.push_back({1, gap, "fast_dupacks_paced_cycles"});

  bench.mac_rx.pacing = 0;
  std::shared_ptr<LossPlan> plan =
      start_sessions(bench, {0}, [](int, SessionSetup& setup) { setup.engine.want_ts = false; });
  for (size_t i = 0; i < conditions.size(); i++) {
    const Condition& c = conditions[i];
    char context[64];
    snprintf(context, sizeof context, "one session, %s, gap %d", c.pacing ? "paced" : "a beat per cycle", c.gap);
    bench.context = context;
    bench.mac_tx.pacing = 1;
    uint32_t lost = lose_after_first(bench, plan.get(), 0);

    bench.mac_tx.pacing = 0;
    bench.mac_rx.pacing = c.pacing;
    bench.mac_rx.phase = (int)(i * 5 % 32);
    bench.run(i & 1);
    size_t mark = bench.retransmissions.size();
    send_duplicate_acks(bench, {0, 0, 0}, c.gap);
    int64_t wait = fast_wait(bench, 0, mark, lost, "fast retransmission");
    printf("%s: fast retransmission %lld cycles after the third duplicate ACK\n", context, (long long)wait);
    bench.measure(c.measure, bench.fast_target).add(wait);
    bench.mac_rx.pacing = 0;
    bench.settle(300);
    bench.check_session(0, "after the recovery");
  }
  bench.context.clear();
  bench.finish();
}

// A's three duplicate ACKs without TCP options, 2 idle cycles apart, at a beat per cycle or at
// the 10 Gb/s receive pace, while B's RTO retransmission of 1,024 bytes is on the wire at 10 Gb/s
// MAC pacing. A's fast retransmission cuts B's frame, and B's retransmission is later sent whole.
static void arrival_cutting_rto(Bench& bench) {
  const int a = 0, b = 1;
  WireLog wire;
  wire.attach(bench);
  const uint64_t rto_cycles = (uint64_t)bench.rto_min * bench.tick_cycles;

  for (int round = 0; round < 32; round++) {
    int pacing = round % 2;
    int trigger = 1 + (round / 2) % 8;
    int phase = (round * 11 + round / 16) % 32;
    char context[96];
    snprintf(context, sizeof context, "cutting an RTO retransmission, %s, trigger %d, phase %d",
             pacing ? "paced" : "a beat per cycle", trigger, phase);
    bench.context = context;
    bench.mac_tx.pacing = 1;
    bench.mac_rx.pacing = 0;
    std::shared_ptr<LossPlan> plan = start_sessions(bench, {a, b}, [](int s, SessionSetup& setup) {
      setup.engine.want_ts = false;
      if (s == 1) setup.engine.msg_len[3] = 1024;
    });
    bench.mac_tx.phase = phase;
    Losses l = lose_segments(bench, plan.get(), a, b);

    // B's RTO retransmission with its first beats taken
    size_t frames_mark = wire.frames.size();
    bench.run_until(
        [&] {
          if (!bench.mac_tx.in_frame()) return false;
          const MacTx::TxFrame& f = bench.mac_tx.current();
          return f.bytes.size() >= 6 && f.bytes[5] == b && (int)f.accept_cycles.size() >= trigger;
        },
        rto_cycles + 2000, "B's RTO retransmission on the wire");
    bench.mac_rx.pacing = pacing;
    bench.mac_rx.phase = (round * 3) % 32;
    size_t mark = bench.retransmissions.size();
    send_duplicate_acks(bench, {a, a, a}, 2);
    if (!bench.fast_owed[a]) {
      bench.fail("model owes session %d no fast retransmission after its third duplicate ACK", a);
      continue;
    }
    uint64_t third = bench.fast_owed_cycle[a];
    int64_t wait = fast_wait(bench, a, mark, l.a_lost, "A's fast retransmission");
    const Bench::Retransmission again =
        next_retransmission(bench, b, mark, rto_cycles * 2 + 3000, "B's retransmission sent whole");
    bench.mac_rx.pacing = 0;
    bench.settle(300);

    int cut = wire.at(b, third);
    if (cut < 0 || (size_t)cut < frames_mark) {
      bench.fail("no frame of B on the wire when A's third duplicate ACK entered (@%llu)", (unsigned long long)third);
      continue;
    }
    const WireLog::Entry& bf = wire.frames[(size_t)cut];
    printf("%s: B had %d beats taken at A's third duplicate ACK, B's frame %s after %zu beats, A's fast "
           "retransmission %lld cycles after the ACK\n",
           context, wire.beats_by(cut, third), bf.cut ? "cut" : "whole", bf.accepts.size(), (long long)wait);
    if (!bf.has_seq || bf.seq != l.b_lost) bench.fail("frame of B on the wire is not its RTO retransmission");
    if (!bf.cut) bench.fail("B's RTO retransmission ran whole past A's fast retransmission request");
    if (bf.accepts.back() >= third + (uint64_t)wait)
      bench.fail("A's fast retransmission started before B's frame ended");
    bench.measure(pacing ? "fast_cutting_rto_paced_cycles" : "fast_cutting_rto_gap2_cycles", bench.fast_target)
        .add(wait);
    if (again.seq != l.b_lost || again.fast || again.cycle <= third + (uint64_t)wait)
      bench.fail("B's whole retransmission SEQ %u @%llu, expected SEQ %u after A's fast one", again.seq,
                 (unsigned long long)again.cycle, l.b_lost);
    bench.check_session(a, "after the recovery");
    bench.check_session(b, "after the recovery");
    bench.finish();
  }
  bench.context.clear();
  bench.mac_tx.phase = 0;
  bench.mac_rx.phase = 0;
}

static void fast_arrival(Bench& bench) {
  rto_settings(bench);
  arrival_one_session(bench);
  arrival_cutting_rto(bench);
}

namespace {
struct Register {
  Register() {
    register_test("loss_recovery", loss_recovery);
    register_test("sack_peer_refused", sack_peer_refused);
    register_test("fast_two_sessions", fast_two_sessions);
    register_test("fast_cuts_rto", fast_cuts_rto);
    register_test("fast_behind_held", fast_behind_held);
    register_test("fast_dupack_mix", fast_dupack_mix);
    register_test("fast_interleaved", fast_interleaved);
    register_test("fast_arrival", fast_arrival);
  }
} registration;
}  // namespace
