// Many sessions at once, the page limits, and a close that meets a pinned retransmission
#include "common.h"

using namespace model;

// Waits out TIME-WAIT for the listed sessions and closes them in the model
static void pass_time_wait(Bench& bench, const std::vector<int>& sessions) {
  uint64_t ts_cycles = bench.ts_div * bench.tick_cycles;
  bench.run((bench.time_wait_ts + 2) * ts_cycles + 200);
  for (int s : sessions)
    if (bench.model.sessions[s].state == kTimeWait) bench.model.timeout_close(s);
}

static void multi_session(Bench& bench) {
  std::vector<int> all;
  for (int s = 0; s < kSessions; s++) all.push_back(s);
  bench.reset(8);
  bench.configure_global();
  for (int s : all) bench.open_session(s, bench.default_setup(s));
  bench.settle(100);
  for (int s = 0; s < kSessions; s++)
    if (!bench.ready_all(s)) bench.fail("session %d not ready after the handshake", s);

  // Orders and peer data interleaved across sessions
  int orders = 0;
  for (int round = 0; round < 12; round++) {
    for (int k = 0; k < 16; k++) {
      int s = (int)(bench.rng() % kSessions);
      Strategy::Order order = make_order(bench, s, (int)(bench.rng() % 4), 3);
      bench.strategy.queue(order);
      orders++;
      int peer_session = (int)(bench.rng() % kSessions);
      bench.peer.send_data(peer_session, random_bytes(bench, 1 + bench.rng() % 200), 100);
    }
    bench.run_until([&] { return bench.strategy.idle() && bench.mac_rx.idle(); }, 40000,
                    "round of orders and peer data");
    bench.settle(100);
  }
  bench.settle(300);
  int sent = 0;
  for (const Bench::PendingOrder& o : bench.orders) sent += o.predicted_valid && o.predicted.result == kSent;
  if (sent != orders) bench.fail("%d of %d orders SENT", sent, orders);
  for (int s : all) bench.check_session(s, "after interleaved traffic");
  for (int s : all) {
    const Peer::Session& p = bench.peer.session(s);
    Bytes committed;
    for (const Bench::PendingOrder& o : bench.orders)
      if (o.run.order.session == s && o.predicted.result == kSent)
        committed.insert(committed.end(), o.predicted.payload.begin(), o.predicted.payload.end());
    if (p.received != committed)
      bench.fail("session %d: peer received %zu bytes, %zu committed", s, p.received.size(),
                 committed.size());
  }

  // CLOSE every session; each peer answers with its own FIN
  for (int s : all) bench.command(s, reg::kCmdClose);
  bench.settle(400);
  for (int s : all)
    if (bench.model.sessions[s].state != kTimeWait)
      bench.fail("session %d in %s after CLOSE", s, state_name(bench.model.sessions[s].state));
  pass_time_wait(bench, all);
  if (bench.host.read(reg::kFreePages) != (uint32_t)kPages) bench.fail("pool not full after closing all");
  printf("multi_session: %d orders on %d sessions\n", orders, kSessions);
  bench.finish();
}

// Waits for the buffer to return acknowledged pages, which it does a segment at a time
static void wait_reclaim(Bench& bench, const char* what) {
  uint64_t from = bench.cycle;
  int expected = bench.model.free_pages();
  uint32_t free_pages = 0;
  bench.run_until([&] { return (int)(free_pages = bench.host.read(reg::kFreePages)) == expected; }, 20000, what);
  printf("MEASURE reclaim_cycles: %s, %llu cycles until FREE_PAGES read %d\n", what,
         (unsigned long long)(bench.cycle - from), expected);
}

// Sends type-3 orders on a session until order_ready falls, returns how many went out
static int fill_session(Bench& bench, int s, int limit) {
  int sent = 0;
  while (bench.ready_all(s) && sent < limit) {
    const Bench::PendingOrder& o = run_order(bench, make_order(bench, s, 3, 4), 4);
    if (o.predicted.result != kSent) {
      bench.fail("session %d: order %d ended %s", s, sent, result_name(o.predicted.result));
      break;
    }
    sent++;
  }
  bench.settle(20);
  return sent;
}

static void page_limits(Bench& bench) {
  const int sessions = 17;
  const int page_orders = kSessionPageCap / 4;
  // The peers hold their ACKs for a long time, so the RTO is pushed past the end of the test
  bench.rto_min = bench.rto_init = 100000;
  bench.rto_max = 200000;
  bench.reset(8);
  bench.configure_global();
  for (int s = 0; s < sessions; s++) {
    SessionSetup setup = bench.default_setup(s);
    setup.engine.msg_len[3] = 1024;
    bench.open_session(s, setup);
  }
  bench.settle(100);
  for (int s = 0; s < sessions; s++) bench.peer.session(s).auto_ack = false;

  // The per-session cap: 16 orders of four pages, then REFUSED
  int sent = fill_session(bench, 0, 40);
  if (sent != page_orders) bench.fail("session 0 took %d four-page orders before the cap, expected %d", sent, page_orders);
  bench.check_session(0, "session at its page cap");
  const Bench::PendingOrder& refused = run_order(bench, make_order(bench, 0, 0, 3), 10);
  if (!refused.refused) bench.fail("order at the page cap was not refused");
  bench.peer.send_ack(0);
  bench.settle(20);
  wait_reclaim(bench, "64 pages of one session");
  bench.check_session(0, "cap released by the ACK");
  if (!bench.ready_all(0)) bench.fail("session 0 not ready after its pages were freed");

  // Pool exhaustion: sixteen sessions at their cap hold all 1,024 pages
  for (int s = 0; s < 16; s++) {
    int n = fill_session(bench, s, 40);
    if (n != page_orders) bench.fail("session %d took %d orders, expected %d", s, n, page_orders);
  }
  uint32_t free_pages = bench.host.read(reg::kFreePages);
  if (free_pages != 0) bench.fail("free pages %u with sixteen sessions at the cap, expected 0", free_pages);
  if (bench.ready_all(16)) bench.fail("session 16 ready with the pool empty");
  bench.check_session(16, "pool empty");
  const Bench::PendingOrder& starved = run_order(bench, make_order(bench, 16, 1, 3), 10);
  if (!starved.refused) bench.fail("order with the pool empty was not refused");

  // One peer's ACK returns its pages and the starved session runs again
  uint64_t ack_at = bench.cycle;
  bench.peer.send_ack(5);
  bench.run_until([&] { return bench.ready_all(16); }, 2000, "session 16 ready after the ACK");
  printf("page_limits: order_ready of session 16 back %llu cycles after the ACK was queued\n",
         (unsigned long long)(bench.cycle - ack_at));
  const Bench::PendingOrder& resumed = run_order(bench, make_order(bench, 16, 3, 4), 20);
  if (resumed.predicted.result != kSent) bench.fail("order after the pool refilled ended %s", result_name(resumed.predicted.result));

  // Everything acknowledged: the pool is full again
  for (int s = 0; s < sessions; s++) {
    bench.peer.session(s).auto_ack = true;
    bench.peer.send_ack(s);
  }
  bench.settle(20);
  wait_reclaim(bench, "1,024 pages of seventeen sessions");
  for (int s = 0; s < sessions; s++) bench.check_session(s, "all acknowledged");
  bench.finish();
}

// DR-20: ABORT or a peer RST while a retransmission of the session is on the wire
static void dr20_close_pinned(Bench& bench) {
  bring_up(bench, {0, 1}, [](int, SessionSetup& setup) { setup.engine.msg_len[3] = 1024; });
  bench.expect_warning("Connection reset");
  bench.expect_warning("Previous segment");
  bench.expect_warning("ACKed segment that wasn't captured");
  bench.expect_warning("retransmission");
  const int cut_beats[] = {6, 9, 40, 120};
  int round = 0;
  for (int use_rst = 0; use_rst < 2; use_rst++) {
    for (int beats : cut_beats) {
      round++;
      // Two segments outstanding, the first lost, so the RTO resends the 1,024-byte head
      uint32_t lost = bench.model.sessions[0].snd_nxt;
      bench.peer.engine_filter = [lost](int, Frame& f) {
        return (!f.payload.empty() && f.seq == lost) ? Peer::kDrop : Peer::kPass;
      };
      run_order(bench, make_order(bench, 0, 3, 4), 4);
      run_order(bench, make_order(bench, 0, 0, 3), 4);
      size_t rtx_before = bench.retransmissions.size();
      bench.host.write(reg::kSession, 0);

      // Wait for the retransmission to be `beats` beats into the MAC
      bench.run_until(
          [&] {
            if (!bench.mac_tx.in_frame() || !bench.strategy.idle()) return false;
            const MacTx::TxFrame& f = bench.mac_tx.current();
            if (f.accept_cycles.size() != (size_t)beats || f.bytes.size() < 48) return false;
            uint32_t seq = (uint32_t)f.bytes[38] << 24 | f.bytes[39] << 16 | f.bytes[40] << 8 | f.bytes[41];
            return seq == lost;
          },
          60000, "retransmission on the wire");
      uint32_t rst_seq = bench.model.sessions[0].snd_nxt;
      bench.closed_segments[0] = bench.model.sessions[0].segments;
      uint64_t closed_at = bench.cycle;
      if (use_rst) {
        bench.peer.session(0).state = Peer::kClosed;
        bench.peer.send_frame(0, bench.peer.make_segment(0, kRst, {}), 0);
      } else {
        Host::Access access{true, reg::kCommand, (uint32_t)reg::kCmdAbort};
        bench.expected_rst[0].push_back(rst_seq);
        bench.host.issue(&access);
        bench.run_until([&] { return access.done; }, 200, "ABORT write");
        bool rst;
        bench.model.abort(0, &rst, &rst_seq);
      }
      bench.settle(300);
      bench.peer.engine_filter = nullptr;
      bench.closed_segments[0].clear();
      if (bench.model.sessions[0].state != kClosed) bench.fail("round %d: model session not closed", round);
      bench.check_session(0, "after close on a pinned retransmission");
      uint32_t free_pages = bench.host.read(reg::kFreePages);
      if (free_pages != (uint32_t)kPages)
        bench.fail("%s at beat %d: %u free pages after the close, expected %d", use_rst ? "RST" : "ABORT",
                   beats, free_pages, kPages);
      printf("dr20 %s at retransmission beat %d (@%llu): %zu retransmission frames left good\n",
             use_rst ? "RST" : "ABORT", beats, (unsigned long long)closed_at,
             bench.retransmissions.size() - rtx_before);

      // The slot reopens cleanly and carries an order and peer data
      SessionSetup setup = bench.default_setup(0);
      setup.engine.msg_len[3] = 1024;
      setup.engine.isn += 0x01000000u * (uint32_t)round;
      setup.peer.isn += 0x00300000u * (uint32_t)round;
      bench.configure_session(0, setup);
      // A new connection starts a new byte stream on both sides
      bench.model.sessions[0].delivered.clear();
      bench.strategy.good_stream[0].clear();
      bench.command(0, reg::kCmdOpen);
      bench.run_until([&] { return bench.model.sessions[0].state == kEstablished && (bench.ready_all(0)); },
                      20000, "reopen");
      bench.peer.send_ack(0);
      run_order(bench, make_order(bench, 0, 3, 4), 100);
      bench.peer.send_data(0, random_bytes(bench, 100), 100);
      bench.settle(200);
      bench.check_session(0, "reopened");
    }
  }
  bench.finish();
}

namespace {
struct Register {
  Register() {
    register_test("multi_session", multi_session);
    register_test("page_limits", page_limits);
    register_test("dr20_close_pinned", dr20_close_pinned);
  }
} registration;
}  // namespace
