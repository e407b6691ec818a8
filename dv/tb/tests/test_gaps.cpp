// Overlay limit, SYN challenge, unanswered keepalives and cuts around a list return
#include <algorithm>

#include "common.h"

using namespace model;

static uint16_t src_port_of(const Bytes& b) { return (uint16_t)(b[34] << 8 | b[35]); }
static uint32_t seq_of(const Bytes& b) { return (uint32_t)b[38] << 24 | b[39] << 16 | b[40] << 8 | b[41]; }

// Eleven fields for beats 16 and up fill the overlay, the twelfth is ignored. Every field has
// a beat of its own, so no entry can be shared.
static void overlay_full(Bench& bench) {
  bring_up(bench, {0}, [](int, SessionSetup& setup) {
    setup.engine.msg_len[0] = 240;
    setup.engine.msg_len[1] = 200;
  });
  // A 200-byte message, whose last beat (24) takes a field, and two fields on beats 16 and 17
  Strategy::Order last = make_order(bench, 0, 1, 20);
  for (int k = 0; k < 11; k++) {
    Strategy::Late late;
    late.offset = k;
    late.beat = 16 + k % 9;
    late.mask = (uint8_t)(1u << (k % 8));
    late.data = ((uint64_t)bench.rng() << 32) | bench.rng();
    last.late.push_back(late);
  }
  const Bench::PendingOrder& o2 = run_order(bench, last, 100);
  if (o2.predicted.result != kSent) bench.fail("last beat: order ended %s", result_name(o2.predicted.result));

  for (int fields : {11, 12, 14}) {
    Strategy::Order order = make_order(bench, 0, 0, 20);
    for (int k = 0; k < fields; k++) {
      Strategy::Late late;
      late.offset = k;
      late.beat = 16 + k;
      late.mask = (uint8_t)(1u << (k % 8));
      late.data = ((uint64_t)bench.rng() << 32) | bench.rng();
      order.late.push_back(late);
    }
    size_t records = bench.expected_late_records.size();
    const Bench::PendingOrder& o = run_order(bench, order, 100);
    if (o.predicted.result != kSent) bench.fail("%d fields: order ended %s", fields, result_name(o.predicted.result));
    size_t refused = bench.expected_late_records.size() - records;
    printf("%d late fields for beats 16 and up: %zu refused\n", fields, refused);
    if (refused != (size_t)std::max(0, fields - 11))
      bench.fail("%d fields: model refused %zu, the overlay holds 11", fields, refused);
  }

  // Two fields on one beat replace different bytes, and both must land
  Strategy::Order shared = make_order(bench, 0, 0, 20);
  for (int k = 0; k < 11; k++) {
    Strategy::Late late;
    late.offset = k;
    late.beat = 16 + k % 6;
    late.mask = (uint8_t)(1u << (k % 8));
    late.data = ((uint64_t)bench.rng() << 32) | bench.rng();
    shared.late.push_back(late);
  }
  const Bench::PendingOrder& o = run_order(bench, shared, 100);
  if (o.predicted.result != kSent) bench.fail("shared beats: order ended %s", result_name(o.predicted.result));

  bench.check_session(0, "after the overlay orders");
  bench.finish();
}

// RFC 5961 section 4: a SYN in a synchronised state draws a challenge ACK
static void syn_challenge(Bench& bench) {
  bring_up(bench, {0});
  bench.expect_warning("Previous segment");
  bench.expect_warning("ACKed segment that wasn't captured");
  bench.expect_warning("Dup ACK");
  bench.expect_warning("[Rr]euse");
  bench.expect_warning("out-of-order");
  bench.expect_warning("retransmission");
  Peer::Session& p = bench.peer.session(0);
  bench.peer.send_data(0, random_bytes(bench, 64), 64);
  bench.settle(200);
  const SessionModel& m = bench.model.sessions[0];

  for (uint32_t offset : {0u, 1000u}) {
    size_t mark = bench.tx_log.size();
    Frame syn = bench.peer.make_segment_at(0, p.snd_nxt + offset, kSyn | kAck, {});
    bench.peer.send_frame(0, syn);
    bench.settle(200);
    std::vector<size_t> answers = frames_of(bench, 0, mark, pure_ack);
    if (answers.size() != 1) bench.fail("SYN at RCV.NXT + %u: %zu ACKs, expected one challenge ACK", offset, answers.size());
    for (size_t i : answers)
      if (bench.tx_log[i].seq != m.snd_nxt || bench.tx_log[i].ack != m.rcv_nxt)
        bench.fail("challenge ACK SEQ %u ACK %u, expected %u and %u", bench.tx_log[i].seq, bench.tx_log[i].ack,
                   m.snd_nxt, m.rcv_nxt);
    if (m.state != kEstablished) bench.fail("model left ESTABLISHED on a SYN");
  }

  // The connection goes on
  run_order(bench, make_order(bench, 0, 1, 3), 100);
  bench.peer.send_data(0, random_bytes(bench, 64), 64);
  bench.settle(200);
  check_drop_counters(bench, "after the SYNs");
  bench.check_session(0, "after the SYNs");
  bench.finish();
}

// Keepalives into a silent peer end in the abort, its RST and one RETRY_LIMIT record
static void keepalive_abort(Bench& bench) {
  const uint64_t ts_cycles = bench.ts_div * bench.tick_cycles;
  bench.keepalive_ts = 40;
  bench.retry_limit = 3;
  bring_up(bench, {0});
  bench.expect_warning("Keep-Alive");
  bench.expect_warning("Previous segment");
  bench.expect_warning("ACKed segment that wasn't captured");
  bench.expect_warning("Connection reset");
  run_order(bench, make_order(bench, 0, 0, 3), 100);
  bench.settle(100);

  size_t mark = bench.tx_log.size();
  size_t exc_mark = bench.host.exceptions.size();
  uint32_t una = bench.model.sessions[0].snd_una;
  bench.expected_rst[0].push_back(bench.model.sessions[0].snd_nxt);
  bench.peer.engine_filter = [](int, Frame& f) { return (f.flags & kRst) ? Peer::kPass : Peer::kDrop; };
  uint64_t silent = bench.cycle;
  uint64_t budget = (uint64_t)(bench.retry_limit + 2) *
                        (bench.keepalive_ts * ts_cycles + (uint64_t)bench.rto_max * bench.tick_cycles) + 5000;
  bench.run_until([&] { return bench.expected_rst[0].empty(); }, budget, "RST after unanswered keepalives");
  bench.model.timeout_close(0);
  bench.peer.engine_filter = nullptr;
  bench.peer.session(0).state = Peer::kClosed;
  bench.settle(100);

  size_t probes = frames_of(bench, 0, mark, pure_ack).size();
  printf("MEASURE keepalive_abort: %zu probes, RST %llu cycles after the peer fell silent\n", probes,
         (unsigned long long)(bench.cycle - silent));
  if (probes < 1) bench.fail("no keepalive before the abort");
  int limits = 0;
  for (size_t i = exc_mark; i < bench.host.exceptions.size(); i++) {
    const Host::Exception& e = bench.host.exceptions[i];
    if (e.code() != reg::kExcRetryLimit) continue;
    limits++;
    if (e.session() != 0 || e.data() != una)
      bench.fail("RETRY_LIMIT record session %d data %u, expected session 0 SND.UNA %u", e.session(), e.data(), una);
  }
  if (limits != 1) bench.fail("%d RETRY_LIMIT records, expected one", limits);
  bench.check_session(0, "after the keepalive abort");
  bench.finish();
}

// ABORT while a retransmission is on the wire, and an order start then cuts that frame
static void return_cut(Bench& bench) {
  bring_up(bench, {0, 1}, [](int, SessionSetup& setup) { setup.engine.msg_len[3] = 1024; });
  bench.expect_warning("Connection reset");
  bench.expect_warning("Previous segment");
  bench.expect_warning("ACKed segment that wasn't captured");
  bench.expect_warning("retransmission");
  uint64_t cuts_before = bench.mac_tx.aborted_frames;
  for (int round = 0; round < 3; round++) {
    // The head of two segments is lost, so the RTO resends its 1,024 bytes
    uint32_t lost = bench.model.sessions[0].snd_nxt;
    bench.peer.engine_filter = [lost](int, Frame& f) {
      return (!f.payload.empty() && f.seq == lost) ? Peer::kDrop : Peer::kPass;
    };
    run_order(bench, make_order(bench, 0, 3, 4), 4);
    run_order(bench, make_order(bench, 0, 0, 3), 4);
    bench.host.write(reg::kSession, 0);
    bench.run_until(
        [&] {
          if (!bench.mac_tx.in_frame() || !bench.strategy.idle()) return false;
          const MacTx::TxFrame& f = bench.mac_tx.current();
          return f.accept_cycles.size() == (size_t)(8 + 4 * round) && f.bytes.size() >= 48 && seq_of(f.bytes) == lost;
        },
        60000, "retransmission on the wire");

    // ABORT first, then an order on session 1 cuts the pinned retransmission
    uint32_t rst_seq = bench.model.sessions[0].snd_nxt;
    bench.closed_segments[0] = bench.model.sessions[0].segments;
    Host::Access access{true, reg::kCommand, (uint32_t)reg::kCmdAbort};
    bench.expected_rst[0].push_back(rst_seq);
    bench.host.issue(&access);
    bench.run_until([&] { return access.done; }, 200, "ABORT write");
    bool rst;
    bench.model.abort(0, &rst, &rst_seq);
    bench.run(2 * round);
    uint64_t cuts = bench.mac_tx.aborted_frames;
    bool still_on_wire = bench.mac_tx.in_frame() && seq_of(bench.mac_tx.current().bytes) == lost;
    const Bench::PendingOrder& o = run_order(bench, make_order(bench, 1, 0, 3), 300);
    if (o.predicted.result != kSent) bench.fail("round %d: order on session 1 ended %s", round, result_name(o.predicted.result));
    int64_t wire = (int64_t)(o.first_valid - o.run.start_cycle);
    printf("round %d: retransmission %s when the order started, %llu frames cut, start to wire %lld cycles\n",
           round, still_on_wire ? "on the wire" : "already ended", (unsigned long long)(bench.mac_tx.aborted_frames - cuts),
           (long long)wire);
    // Granted on an idle link, the retransmission ends no hold, so the order cuts it
    if (still_on_wire && (bench.mac_tx.aborted_frames == cuts || wire > 5))
      bench.fail("round %d: the order waited %lld cycles behind the retransmission of the aborted session", round,
                 (long long)wire);
    bench.peer.engine_filter = nullptr;
    bench.closed_segments[0].clear();
    uint32_t free_pages = bench.host.read(reg::kFreePages);
    if ((int)free_pages != bench.model.free_pages())
      bench.fail("round %d: %u free pages after the cut, model %d", round, free_pages, bench.model.free_pages());
    bench.check_session(0, "after the cut");
    bench.check_session(1, "after the cut");

    // The slot reopens and carries an order
    SessionSetup setup = bench.default_setup(0);
    setup.engine.msg_len[3] = 1024;
    setup.engine.isn += 0x01000000u * (uint32_t)(round + 1);
    setup.peer.isn += 0x00300000u * (uint32_t)(round + 1);
    bench.configure_session(0, setup);
    bench.model.sessions[0].delivered.clear();
    bench.strategy.good_stream[0].clear();
    bench.command(0, reg::kCmdOpen);
    bench.run_until([&] { return bench.model.sessions[0].state == kEstablished && bench.ready_all(0); }, 20000,
                    "reopen");
    bench.peer.send_ack(0);
    run_order(bench, make_order(bench, 0, 3, 4), 100);
    bench.check_session(0, "reopened");
  }
  if (bench.mac_tx.aborted_frames == cuts_before) bench.fail("no retransmission was cut");
  bench.finish();
}

// A duplicate ACK that an order start withdrew before its first beat, or cut, goes out after the
// order and is cut again by the next order start, with that order's beat 0 as behind any frame
static void cut_withdrawn(Bench& bench) {
  bring_up(bench, {0, 1});
  bench.expect_warning("Previous segment");
  bench.expect_warning("ACKed segment that wasn't captured");
  bench.expect_warning("Out-Of-Order");
  bench.expect_warning("Dup ACK");
  bench.expect_warning("retransmission");
  bench.peer.send_ack(0);
  bench.peer.send_ack(1);
  bench.settle(50);
  uint16_t port1 = bench.model.sessions[1].cfg.local_port;
  auto is_dupack = [port1](const Bytes& b) { return b.size() >= 36 && src_port_of(b) == port1; };
  int hidden = 0, shown = 0;

  for (int delay = 0; delay < 28; delay++) {
    // An out-of-order segment owes a duplicate ACK at once
    Peer::Session& p1 = bench.peer.session(1);
    bench.peer.send_frame(1, bench.peer.make_segment_at(1, p1.snd_nxt + 100, kAck | kPsh, random_bytes(bench, 20)));
    bench.run_until([&] { return bench.mac_rx.idle(); }, 500, "segment to enter");
    bench.run(delay);
    uint64_t cuts = bench.mac_tx.aborted_frames;
    size_t mark = bench.tx_log.size();
    run_order(bench, make_order(bench, 0, 0, 3), 0);
    bool visible_cut = bench.mac_tx.aborted_frames != cuts;
    if (!frames_of(bench, 1, mark, pure_ack).empty() ||
        (bench.mac_tx.in_frame() && is_dupack(bench.mac_tx.current().bytes))) {
      // The duplicate ACK left before the order
      bench.settle(50);
      continue;
    }

    // The duplicate ACK goes out after the order, and a second order starts once its ports are in
    bench.run_until(
        [&] {
          if (!bench.mac_tx.in_frame()) return false;
          const MacTx::TxFrame& f = bench.mac_tx.current();
          return f.accept_cycles.size() == 5 && is_dupack(f.bytes);
        },
        5000, "duplicate ACK on the wire");
    cuts = bench.mac_tx.aborted_frames;
    const Bench::PendingOrder& second = run_order(bench, make_order(bench, 0, 0, 3), 100);
    bool second_cut = bench.mac_tx.aborted_frames != cuts;
    int64_t wire = (int64_t)(second.first_valid - second.run.start_cycle);
    hidden += !visible_cut;
    shown += visible_cut;
    if (!second_cut) {
      bench.fail("delay %d: the duplicate ACK, %s by the first order, was not cut by the next one, which waited %lld "
                 "cycles for it", delay, visible_cut ? "cut" : "withdrawn", (long long)wire);
      continue;
    }
    bench.measure("cut_withdrawn_start_to_wire_cycles", 5).add(wire);
    if (wire < 3) bench.fail("delay %d: the second order's beat 0 %lld cycles after its start, expected 3 to 5", delay,
                             (long long)wire);
  }
  printf("cut_withdrawn: the first order withdrew the duplicate ACK %d times and cut it %d times\n", hidden, shown);
  if (!hidden || !shown) bench.fail("the sweep has %d withdrawn and %d cut duplicate ACKs, it needs both", hidden, shown);
  bench.check_session(0, "after the sweep");
  bench.check_session(1, "after the sweep");
  bench.finish();
}

namespace {
struct Register {
  Register() {
    register_test("overlay_full", overlay_full);
    register_test("syn_challenge", syn_challenge);
    register_test("keepalive_abort", keepalive_abort);
    register_test("return_cut", return_cut);
    register_test("cut_withdrawn", cut_withdrawn);
  }
} registration;
}  // namespace
