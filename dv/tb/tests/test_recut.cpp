// Frames cut again on their next attempt, and the starvation bound under repeated cuts
#include <set>

#include "common.h"

using namespace model;

namespace {

const int kA = 0, kB = 1, kC = 2;
const int64_t kRequestLatency = 24;

// Every frame on the MAC transmit port, whole or cut. The session is the last byte of the
// peer MAC that default_setup gives it, so a cut frame of two beats is still placed.
struct Wire {
  struct Entry {
    uint64_t first;
    std::vector<uint64_t> accepts;
    bool cut;
    bool order;
    int session;
    uint32_t seq;
  };
  std::vector<Entry> frames;
  size_t orders = 0;
  uint64_t order_tlast = 0;

  void attach(Bench& bench) {
    auto forward = bench.mac_tx.on_frame;
    bench.mac_tx.on_frame = [this, &bench, forward](const MacTx::TxFrame& f) {
      Entry e{f.first_valid_cycle, f.accept_cycles, f.aborted, bench.order_frame_ >= 0, -1, 0};
      const Bytes& b = f.bytes;
      if (b.size() >= 6) e.session = b[5];
      if (b.size() >= 42) e.seq = (uint32_t)b[38] << 24 | b[39] << 16 | b[40] << 8 | b[41];
      if (e.order) {
        orders++;
        order_tlast = f.accept_cycles.back();
      }
      frames.push_back(e);
      forward(f);
    };
  }

  // First frame of session s other than an order, from index `from` on, whose beat 0 came after
  // cycle `after`
  int next_of(int s, size_t from, uint64_t after) const {
    for (size_t i = from; i < frames.size(); i++)
      if (frames[i].session == s && !frames[i].order && frames[i].first > after) return (int)i;
    return -1;
  }
};

// The frame in flight with at least `beats` beats taken, of session s, first presented after `after`
bool in_flight(Bench& bench, int s, int beats, uint64_t after) {
  if (!bench.mac_tx.in_frame()) return false;
  const MacTx::TxFrame& f = bench.mac_tx.current();
  return f.first_valid_cycle > after && f.bytes.size() >= 6 && f.bytes[5] == s &&
         (int)f.accept_cycles.size() >= beats;
}

// Sessions A, B and C without timestamps. B's type 0 is 1,024 bytes, A's and C's 16 bytes, and
// the RTO is fixed at 1,500 cycles.
std::shared_ptr<LossPlan> bring_up_three(Bench& bench, int phase) {
  bench.tick_cycles = 1;
  bench.rto_min = bench.rto_init = bench.rto_max = 1500;
  bench.retry_limit = 50;
  bench.mac_tx.pacing = 1;
  bench.peer.engine_filter = nullptr;
  bring_up(bench, {kA, kB, kC}, [](int s, SessionSetup& setup) {
    setup.engine.want_ts = false;
    setup.peer.offer_ts = false;
    setup.engine.msg_len[0] = s == kB ? 1024 : 16;
  });
  bench.mac_tx.phase = phase;

  // One ACK settles SND.WND, because the SYN-ACK window is not scaled
  for (int s : {kA, kB, kC}) bench.peer.send_ack(s);
  bench.settle(50);
  auto losses = std::make_shared<LossPlan>();
  bench.peer.engine_filter = [losses](int s, Frame& f) { return (*losses)(s, f); };
  return losses;
}

void expect_loss_warnings(Bench& bench) {
  for (const char* warning :
       {"Previous segment", "ACKed segment that wasn't captured", "Out-Of-Order", "retransmission", "Dup ACK"})
    bench.expect_warning(warning);
}

// B's order is lost, which arms its RTO. Returns the cycle of its commit.
uint64_t lose_b(Bench& bench, LossPlan& losses, uint32_t* lost, int type = 0) {
  *lost = bench.model.sessions[kB].snd_nxt;
  losses.drop.insert(*lost);
  const Bench::PendingOrder& o = run_order(bench, make_order(bench, kB, type, 4), 5);
  if (o.predicted.result != kSent || o.beat5_cycle < 0) bench.fail("B's order was not sent");
  return (uint64_t)std::max<int64_t>(o.beat5_cycle, 0);
}

// A sends three 16-byte orders, the peer gets only the first and acknowledges it. The peer then
// stops acknowledging A, so the partial ACK after the fast retransmission cannot start a second
// one in the middle of a case. Returns the SEQ that the fast retransmission resends.
uint32_t lose_a(Bench& bench, LossPlan& losses) {
  uint32_t first = bench.model.sessions[kA].snd_nxt;
  losses.drop.insert(first + 16);
  losses.drop.insert(first + 32);
  for (int i = 0; i < 3; i++) run_order(bench, make_order(bench, kA, 0, 1), 5);
  bench.settle(50);
  const SessionModel& m = bench.model.sessions[kA];
  if (m.snd_una != first + 16 || m.snd_nxt != first + 48)
    bench.fail("session A: SND.UNA %u and SND.NXT %u, expected the first of three orders acknowledged", m.snd_una,
               m.snd_nxt);
  bench.peer.session(kA).auto_ack = false;
  return first + 16;
}

// Three duplicate ACKs of A, one beat a cycle with two idle cycles between. Returns the cycle of
// the last beat of the third.
uint64_t duplicate_acks(Bench& bench) {
  for (int gap : {0, 2, 2}) bench.peer.send_frame(kA, bench.peer.make_segment(kA, kAck, {}), gap);
  bench.run_until([&] { return bench.mac_rx.idle(); }, 200, "A's duplicate ACKs to enter");
  if (!bench.fast_owed[kA]) {
    bench.fail("model owes A no fast retransmission after its third duplicate ACK");
    throw TestAbort{"no fast retransmission owed"};
  }
  return bench.fast_owed_cycle[kA];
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

// Queues a 16-byte order of session s, committed with its beat 1, and waits for its result
const Bench::PendingOrder& start_order(Bench& bench, int s, const char* what) {
  size_t index = bench.orders.size();
  bench.strategy.queue(make_order(bench, s, 0, 1));
  bench.run_until([&] { return bench.orders.size() > index && bench.orders[index].result_seen; }, 3000, what);
  const Bench::PendingOrder& o = bench.orders[index];
  if (o.predicted.result != kSent) bench.fail("%s: order ended %s", what, result_name(o.predicted.result));
  return o;
}

// An order started in t behind frame `cut`: the frame ends with a cut beat right behind its beat
// on the wire, and the order's beat 0 comes in the cycle after the cut beat is taken, 3 to 5
// cycles after t at 10 Gb/s pacing. Returns start to wire.
int64_t check_cut_by_order(Bench& bench, const Wire& wire, int cut, const Bench::PendingOrder& o, const char* what) {
  uint64_t t = o.run.start_cycle;
  int64_t wire_cycles = (int64_t)(o.first_valid - t);
  if (cut < 0) {
    bench.fail("%s: no frame of the session behind the start @%llu", what, (unsigned long long)t);
    return wire_cycles;
  }
  const Wire::Entry& f = wire.frames[(size_t)cut];
  if (!f.cut) {
    bench.fail("%s: the frame ran whole (%zu beats) past the order start @%llu, and the order's beat 0 came %lld "
               "cycles after the start", what, f.accepts.size(), (unsigned long long)t, (long long)wire_cycles);
    return wire_cycles;
  }
  bool taken_in_start = false;
  int after = 0;
  for (uint64_t c : f.accepts) {
    taken_in_start |= c == t;
    after += c > t;
  }
  int expected = taken_in_start ? 1 : 2;
  if (after != expected)
    bench.fail("%s: %d beats of the cut frame taken after the start cycle, expected %d (%s)", what, after, expected,
               taken_in_start ? "a beat was taken in t, so the next one is the cut beat"
                              : "the beat on the wire, then the cut beat");
  if (o.first_valid != f.accepts.back() + 1)
    bench.fail("%s: the order's beat 0 presented %lld cycles after the cut beat was taken, expected 1", what,
               (long long)(o.first_valid - f.accepts.back()));
  if (wire_cycles < 3 || wire_cycles > 5)
    bench.fail("%s: the order's beat 0 %lld cycles after its start, expected 3 to 5", what, (long long)wire_cycles);
  return wire_cycles;
}

// The peer takes A's traffic again and acknowledges what it holds, so the partial ACK sends the
// last hole
void recover_a(Bench& bench) {
  bench.peer.session(kA).auto_ack = true;
  bench.peer.send_ack(kA);
  const SessionModel& m = bench.model.sessions[kA];
  bench.run_until([&] { return m.snd_una == m.snd_nxt; }, 10000, "A's last hole to be acknowledged");
}

void check_three(Bench& bench, const char* where) {
  for (int s : {kA, kB, kC}) bench.check_session(s, where);
}

}  // namespace

// A's fast retransmission cuts B's RTO retransmission, and during B's next attempt an order of C
// cuts it again
static void recut_fast_order(Bench& bench) {
  expect_loss_warnings(bench);
  Wire wire;
  wire.attach(bench);
  const uint64_t rto_cycles = 1500;

  for (int round = 0; round < 10; round++) {
    int trigger = 6 + (round * 13) % 35;
    int beats = 4 + (round * 23) % 57;
    int phase = (round * 11) % 32;
    char context[96];
    snprintf(context, sizeof context, "round %d, phase %d, %d then %d beats", round, phase, trigger, beats);
    bench.context = context;
    std::shared_ptr<LossPlan> losses = bring_up_three(bench, phase);
    uint32_t b_lost = 0;
    lose_b(bench, *losses, &b_lost);
    uint32_t a_lost = lose_a(bench, *losses);
    size_t mark = bench.retransmissions.size();
    size_t frames_mark = wire.frames.size();

    // Duplicate ACKs while B's first attempt is on the wire
    bench.run_until([&] { return in_flight(bench, kB, trigger, 0); }, rto_cycles + 2000, "B's RTO retransmission");
    uint64_t third = duplicate_acks(bench);
    Bench::Retransmission fast = next_retransmission(bench, kA, mark, 3000, "A's fast retransmission");
    int64_t fast_wait = (int64_t)(fast.cycle - third);
    if (!fast.fast || fast.seq != a_lost)
      bench.fail("A's retransmission SEQ %u %s, expected the fast one of SEQ %u", fast.seq, fast.fast ? "fast" : "RTO",
                 a_lost);
    if (fast_wait > bench.fast_target)
      bench.fail("A's fast retransmission %lld cycles after its third duplicate ACK, bound %lld", (long long)fast_wait,
                 (long long)bench.fast_target);
    int first_attempt = wire.next_of(kB, frames_mark, 0);
    if (first_attempt < 0 || !wire.frames[(size_t)first_attempt].cut ||
        wire.frames[(size_t)first_attempt].seq != b_lost)
      bench.fail("B's first RTO retransmission was not cut by A's fast retransmission");

    // C's order during B's next attempt
    bench.run_until([&] { return in_flight(bench, kB, beats, fast.cycle); }, 3000, "B's next attempt");
    const Bench::PendingOrder& o = start_order(bench, kC, "C's order");
    uint64_t order_beat0 = o.first_valid;
    int second_attempt = wire.next_of(kB, frames_mark, fast.cycle);
    int64_t start_to_wire = check_cut_by_order(bench, wire, second_attempt, o, "B's second attempt");
    bench.measure("recut_fast_order_cycles", 5).add(start_to_wire);
    printf("%s: A's fast retransmission %lld cycles after its third duplicate ACK, C's beat 0 %lld cycles after its "
           "start\n", context, (long long)fast_wait, (long long)start_to_wire);

    Bench::Retransmission again = next_retransmission(bench, kB, mark, 2 * rto_cycles + 3000, "B's whole retransmission");
    if (again.seq != b_lost || again.fast)
      bench.fail("B's whole retransmission SEQ %u, expected the RTO one of SEQ %u", again.seq, b_lost);
    if (again.cycle <= order_beat0)
      bench.fail("B's whole retransmission @%llu came before C's order @%llu", (unsigned long long)again.cycle,
                 (unsigned long long)order_beat0);
    recover_a(bench);
    bench.settle(200);
    check_three(bench, "after the recovery");
    bench.finish();
  }
  bench.context.clear();
  bench.mac_tx.phase = 0;
}

// C's order cuts B's RTO retransmission, and during B's next attempt A's fast retransmission cuts
// it again
static void recut_order_fast(Bench& bench) {
  expect_loss_warnings(bench);
  Wire wire;
  wire.attach(bench);
  const uint64_t rto_cycles = 1500;

  for (int round = 0; round < 10; round++) {
    int first_beats = 6 + (round * 13) % 35;
    int trigger = 6 + (round * 19) % 35;
    int phase = (round * 7) % 32;
    char context[96];
    snprintf(context, sizeof context, "round %d, phase %d, %d then %d beats", round, phase, first_beats, trigger);
    bench.context = context;
    std::shared_ptr<LossPlan> losses = bring_up_three(bench, phase);
    uint32_t b_lost = 0;
    lose_b(bench, *losses, &b_lost);
    uint32_t a_lost = lose_a(bench, *losses);
    size_t mark = bench.retransmissions.size();
    size_t frames_mark = wire.frames.size();

    // C's order cuts B's first attempt
    bench.run_until([&] { return in_flight(bench, kB, first_beats, 0); }, rto_cycles + 2000, "B's RTO retransmission");
    const Bench::PendingOrder& o = start_order(bench, kC, "C's order");
    check_cut_by_order(bench, wire, wire.next_of(kB, frames_mark, 0), o, "B's first attempt");
    uint64_t order_beat0 = o.first_valid;

    // A's duplicate ACKs during B's next attempt
    bench.run_until([&] { return in_flight(bench, kB, trigger, order_beat0); }, 3000, "B's next attempt");
    uint64_t third = duplicate_acks(bench);
    Bench::Retransmission fast = next_retransmission(bench, kA, mark, 3000, "A's fast retransmission");
    int64_t wait = (int64_t)(fast.cycle - third);
    if (!fast.fast || fast.seq != a_lost)
      bench.fail("A's retransmission SEQ %u %s, expected the fast one of SEQ %u", fast.seq, fast.fast ? "fast" : "RTO",
                 a_lost);
    int second_attempt = wire.next_of(kB, frames_mark, order_beat0);
    if (second_attempt < 0) {
      bench.fail("no second attempt of B on the wire");
    } else {
      const Wire::Entry& f = wire.frames[(size_t)second_attempt];
      if (!f.cut)
        bench.fail("B's second attempt ran whole (%zu beats) past A's fast retransmission request", f.accepts.size());
      if (f.accepts.back() >= fast.cycle) bench.fail("A's fast retransmission started before B's frame ended");
    }
    bench.measure("recut_order_fast_cycles", bench.fast_target).add(wait);
    if (wait > bench.fast_target)
      bench.fail("A's fast retransmission %lld cycles after its third duplicate ACK, bound %lld", (long long)wait,
                 (long long)bench.fast_target);
    printf("%s: A's fast retransmission %lld cycles after its third duplicate ACK\n", context, (long long)wait);

    Bench::Retransmission again = next_retransmission(bench, kB, mark, 2 * rto_cycles + 3000, "B's whole retransmission");
    if (again.seq != b_lost || again.fast)
      bench.fail("B's whole retransmission SEQ %u, expected the RTO one of SEQ %u", again.seq, b_lost);
    if (again.cycle <= fast.cycle)
      bench.fail("B's whole retransmission @%llu came before A's fast retransmission @%llu",
                 (unsigned long long)again.cycle, (unsigned long long)fast.cycle);
    recover_a(bench);
    bench.settle(200);
    check_three(bench, "after the recovery");
    bench.finish();
  }
  bench.context.clear();
  bench.mac_tx.phase = 0;
}

// C's order cuts B's RTO retransmission, and a second order of C cuts B's next attempt
static void recut_order_order(Bench& bench) {
  expect_loss_warnings(bench);
  Wire wire;
  wire.attach(bench);
  const uint64_t rto_cycles = 1500;

  for (int round = 0; round < 10; round++) {
    int first_beats = 6 + (round * 13) % 35;
    int beats = 4 + (round * 23) % 57;
    int phase = (round * 5 + 3) % 32;
    char context[96];
    snprintf(context, sizeof context, "round %d, phase %d, %d then %d beats", round, phase, first_beats, beats);
    bench.context = context;
    std::shared_ptr<LossPlan> losses = bring_up_three(bench, phase);
    uint32_t b_lost = 0;
    lose_b(bench, *losses, &b_lost);
    size_t mark = bench.retransmissions.size();
    size_t frames_mark = wire.frames.size();

    bench.run_until([&] { return in_flight(bench, kB, first_beats, 0); }, rto_cycles + 2000, "B's RTO retransmission");
    const Bench::PendingOrder& first = start_order(bench, kC, "C's first order");
    check_cut_by_order(bench, wire, wire.next_of(kB, frames_mark, 0), first, "B's first attempt");
    uint64_t first_beat0 = first.first_valid;

    bench.run_until([&] { return in_flight(bench, kB, beats, first_beat0); }, 3000, "B's next attempt");
    const Bench::PendingOrder& second = start_order(bench, kC, "C's second order");
    int64_t start_to_wire =
        check_cut_by_order(bench, wire, wire.next_of(kB, frames_mark, first_beat0), second, "B's second attempt");
    uint64_t second_beat0 = second.first_valid;
    bench.measure("recut_order_order_cycles", 5).add(start_to_wire);
    printf("%s: C's second beat 0 %lld cycles after its start\n", context, (long long)start_to_wire);

    Bench::Retransmission again = next_retransmission(bench, kB, mark, 2 * rto_cycles + 3000, "B's whole retransmission");
    if (again.seq != b_lost || again.fast)
      bench.fail("B's whole retransmission SEQ %u, expected the RTO one of SEQ %u", again.seq, b_lost);
    if (again.cycle <= second_beat0)
      bench.fail("B's whole retransmission @%llu came before C's second order @%llu", (unsigned long long)again.cycle,
                 (unsigned long long)second_beat0);
    bench.settle(200);
    check_three(bench, "after the recovery");
    bench.finish();
  }
  bench.context.clear();
  bench.mac_tx.phase = 0;
}

// C's duplicate ACK is cut by an order of A started in the cycle its beat 0 is taken, and a
// second order of A cuts the ACK's next attempt
static void recut_ctl_order(Bench& bench) {
  expect_loss_warnings(bench);
  Wire wire;
  wire.attach(bench);

  for (int round = 0; round < 12; round++) {
    int beats = 1 + round % 3;
    int phase = (round * 7) % 32;
    char context[96];
    snprintf(context, sizeof context, "round %d, phase %d, %d beats", round, phase, beats);
    bench.context = context;
    bring_up_three(bench, phase);
    size_t frames_mark = wire.frames.size();
    size_t log_mark = bench.tx_log.size();

    // A's first order starts in the cycle that the MAC takes beat 0 of C's duplicate ACK
    size_t index = bench.orders.size();
    bench.strategy.start_gate = [&bench] {
      return bench.top->m_mac_tx_tvalid && bench.mac_tx.ready_in(bench.cycle) &&
             (!bench.mac_tx.in_frame() || bench.mac_tx.current().accept_cycles.empty()) &&
             (uint8_t)(bench.top->m_mac_tx_tdata >> 40) == kC;
    };
    bench.strategy.queue(make_order(bench, kA, 0, 1));
    Peer::Session& pc = bench.peer.session(kC);
    bench.peer.send_frame(kC, bench.peer.make_segment_at(kC, pc.snd_nxt + 100, kAck | kPsh, random_bytes(bench, 20)));
    bench.run_until([&] { return bench.orders.size() > index; }, 500, "A's first order to start");
    bench.strategy.start_gate = nullptr;
    bench.run_until([&] { return bench.orders[index].result_seen; }, 3000, "A's first order");
    const Bench::PendingOrder& first = bench.orders[index];
    if (first.predicted.result != kSent) bench.fail("A's first order ended %s", result_name(first.predicted.result));
    int first_attempt = wire.next_of(kC, frames_mark, 0);
    if (first_attempt >= 0 && wire.frames[(size_t)first_attempt].accepts.front() != first.run.start_cycle)
      bench.fail("A's first order started @%llu, not in the cycle the ACK's beat 0 was taken",
                 (unsigned long long)first.run.start_cycle);
    check_cut_by_order(bench, wire, first_attempt, first, "C's first attempt");
    uint64_t first_beat0 = first.first_valid;

    bench.run_until([&] { return in_flight(bench, kC, beats, first_beat0); }, 500, "C's next attempt");
    const Bench::PendingOrder& second = start_order(bench, kA, "A's second order");
    int64_t start_to_wire =
        check_cut_by_order(bench, wire, wire.next_of(kC, frames_mark, first_beat0), second, "C's second attempt");
    bench.measure("recut_ctl_order_cycles", 5).add(start_to_wire);
    printf("%s: A's second beat 0 %lld cycles after its start\n", context, (long long)start_to_wire);

    bench.run_until([&] { return !frames_of(bench, kC, log_mark, pure_ack).empty(); }, 1000, "C's whole duplicate ACK");
    bench.settle(200);
    check_three(bench, "after the duplicate ACK");
    bench.finish();
  }
  bench.context.clear();
  bench.mac_tx.phase = 0;
}

// A continuous stream of 16-byte orders on A while B's RTO retransmission and then C's duplicate
// ACK wait. Each start comes 0 to 8 cycles after the earliest cycle s_start_ready allows, so most
// starts cut the lower-class frame granted behind the order's tlast and some withdraw it. Each
// request must be cut at least twice and still be sent whole within one hold interval of its
// request, or of the previous frame sent whole when that came later. B's lost segment is 24 bytes,
// so its whole frame is far shorter than the limit and C's ACK meets starts behind it too.
//
// The interval follows the Readiness rules. The wait passes the limit 257 cycles after its base.
// An order may have been started in that cycle, or at most the longest strategy gap later, and
// its beat 0 comes at most 5 cycles after the start. The hold is raised at its tlast, the frame is
// granted in the next cycle and its beat 0 comes two cycles after the grant. Three cycles of
// tolerance cover where the count starts.
static void recut_starve_bound(Bench& bench) {
  expect_loss_warnings(bench);
  const int64_t tolerance = 3;
  const int64_t longest_gap = 8;
  const int64_t order_frame = frame_cycles(54 + 16);
  const int64_t grant_delay = (int64_t)Bench::kGrantToFirstBeat;
  const int64_t interval = (int64_t)kStarveLimit + 1 + tolerance + longest_gap + 5 + order_frame + 1 + grant_delay;
  const uint64_t rto_cycles = 1500;
  printf("hold interval %lld cycles (a 16-byte order frame takes %lld)\n", (long long)interval, (long long)order_frame);
  Wire wire;
  wire.attach(bench);

  for (int phase : {0, 19}) {
    char context[64];
    snprintf(context, sizeof context, "phase %d", phase);
    bench.context = context;
    std::shared_ptr<LossPlan> losses = bring_up_three(bench, phase);
    uint32_t b_lost = 0;
    uint64_t expiry = lose_b(bench, *losses, &b_lost, 1) + rto_cycles;
    if (bench.cycle + 400 > expiry) {
      bench.fail("setup ran past B's RTO");
      continue;
    }
    bench.run(expiry - 400 - bench.cycle);

    // The stream, one order queued behind the running one
    size_t frames_mark = wire.frames.size();
    size_t base = bench.orders.size();
    size_t orders_mark = wire.orders;
    bool running = true;
    bench.strategy.start_gate = [&] {
      size_t started = bench.orders.size() - base;
      if (wire.orders - orders_mark < started) return false;
      uint64_t gap = (uint64_t)(started * 5) % (uint64_t)(longest_gap + 1);
      return started == 0 || bench.cycle >= wire.order_tlast + 1 + gap;
    };
    bench.before_edge = [&] {
      if (running && bench.strategy.idle()) bench.strategy.queue(make_order(bench, kA, 0, 1));
    };

    // C's out-of-order segment enters once B's RTO has expired, so both wait at B's hold
    uint64_t c_entered = 0;
    auto forward_rx = bench.mac_rx.on_frame;
    bench.mac_rx.on_frame = [&, forward_rx](const MacRx::Entered& e) {
      Frame f;
      if (parse_frame(e.frame.bytes, f).empty() && f.payload.size() == 20 && e.frame.bytes[11] == kC)
        c_entered = e.last_cycle;
      forward_rx(e);
    };
    bench.run(500);
    Peer::Session& pc = bench.peer.session(kC);
    bench.peer.send_frame(kC, bench.peer.make_segment_at(kC, pc.snd_nxt + 100, kAck | kPsh, random_bytes(bench, 20)));

    auto whole = [&](int s) {
      for (size_t i = frames_mark; i < wire.frames.size(); i++)
        if (wire.frames[i].session == s && !wire.frames[i].order && !wire.frames[i].cut) return (int)i;
      return -1;
    };
    bench.run_until([&] { return whole(kB) >= 0 && whole(kC) >= 0; }, 6000, "B's retransmission and C's ACK");
    bench.run(200);
    running = false;
    bench.before_edge = nullptr;
    bench.run_until([&] { return bench.strategy.idle(); }, 2000, "order stream to end");
    bench.strategy.start_gate = nullptr;
    bench.mac_rx.on_frame = forward_rx;
    bench.settle(300);

    // Cuts before each request was served, each by an order start or, for the ACK, by B's retransmission
    int served_b = whole(kB), served_c = whole(kC);
    int last_order = (int)frames_mark;
    for (size_t i = frames_mark; i < wire.frames.size(); i++)
      if (wire.frames[i].order) last_order = (int)i;
    int cuts[3] = {0, 0, 0};
    int64_t first_seen_b = -1;
    for (size_t i = frames_mark; i < (size_t)last_order; i++) {
      const Wire::Entry& f = wire.frames[i];
      if (f.order) continue;
      const Wire::Entry& next = wire.frames[i + 1];
      if (f.session == kB && first_seen_b < 0) first_seen_b = (int64_t)f.first;
      if (f.cut) {
        if (f.session == kB || f.session == kC) cuts[f.session]++;
        if (!next.order && !(f.session == kC && next.session == kB))
          bench.fail("frame of session %d @%llu cut with no order or higher class behind it", f.session,
                     (unsigned long long)f.first);
      } else if (!next.order) {
        bench.fail("whole frame of session %d @%llu is followed by another lower-class frame, not an order",
                   f.session, (unsigned long long)f.first);
      }
    }
    const Wire::Entry& fb = wire.frames[(size_t)served_b];
    const Wire::Entry& fc = wire.frames[(size_t)served_c];
    printf("%s: %zu orders, B cut %d times then sent whole @%llu, C's ACK cut %d times then sent whole @%llu\n", context,
           bench.orders.size() - base, cuts[kB], (unsigned long long)fb.first, cuts[kC], (unsigned long long)fc.first);
    if (cuts[kB] < 2) bench.fail("B's retransmission was cut %d times before it was sent whole, the case needs two", cuts[kB]);
    if (cuts[kC] < 2) bench.fail("C's duplicate ACK was cut %d times before it was sent whole, the case needs two", cuts[kC]);
    if (fb.seq != b_lost) bench.fail("B's whole frame carries SEQ %u, the lost segment is %u", fb.seq, b_lost);
    if (!c_entered) bench.fail("C's out-of-order segment was not seen entering");
    if (served_c < served_b)
      bench.fail("C's duplicate ACK @%llu was served ahead of B's RTO retransmission, which waited from @%lld",
                 (unsigned long long)fc.first, (long long)first_seen_b);

    // Latest cycle each request can have been made, so the waits are never overstated. The RTO
    // expiry is seen at most 64 cycles after the tick that reaches it.
    int64_t request_b = std::min<int64_t>(first_seen_b - grant_delay,
                                          (int64_t)(expiry + bench.tick_cycles + 64) + kRequestLatency);
    int64_t request_c = (int64_t)c_entered + kRequestLatency;
    int64_t wait_b = (int64_t)fb.first - request_b;
    int64_t wait_c = (int64_t)fc.first - std::max(request_c, (int64_t)fb.first - grant_delay);
    int64_t ack_wait = (int64_t)fc.first - (int64_t)c_entered;
    printf("%s: B sent whole %lld cycles after its request, C %lld cycles after B's grant, %lld after its segment\n",
           context, (long long)wait_b, (long long)wait_c, (long long)ack_wait);
    bench.measure("recut_starve_rto_cycles", interval).add(wait_b);
    bench.measure("recut_starve_ack_cycles", interval).add(wait_c);
    bench.measure("recut_starve_ack_total_cycles", 2 * interval + kRequestLatency).add(ack_wait);
    check_three(bench, "after the stream");
    bench.finish();
  }
  bench.context.clear();
  bench.mac_tx.phase = 0;
}

namespace {
struct Register {
  Register() {
    register_test("recut_fast_order", recut_fast_order);
    register_test("recut_order_fast", recut_order_fast);
    register_test("recut_order_order", recut_order_order);
    register_test("recut_ctl_order", recut_ctl_order);
    register_test("recut_starve_bound", recut_starve_bound);
  }
} registration;
}  // namespace
