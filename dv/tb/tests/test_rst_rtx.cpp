// Peer RST against a retransmission that is already granted
#include "common.h"

using namespace model;

// The fast retransmission goes out within a few cycles of the third duplicate ACK, and a RST sent
// right behind that ACK takes effect 8 or 9 cycles after its last beat, after the grant. The RST
// enters just before beat 0 or during the frame, and the frame must still go out whole with the
// committed bytes. A RST without the timestamp option is one beat shorter and enters earlier.
static void rst_before_rtx(Bench& bench) {
  const int rounds = 16;
  const int short_rounds = 8;
  bring_up(bench, {0});
  for (const char* pattern : {"Connection reset", "Previous segment", "ACKed segment that wasn't captured",
                              "retransmission", "Dup ACK", "reused"})
    bench.expect_warning(pattern);

  uint64_t rst_last = 0;
  auto inner = bench.mac_rx.on_frame;
  bench.mac_rx.on_frame = [&](const MacRx::Entered& entered) {
    Frame f;
    if (parse_frame(entered.frame.bytes, f).empty() && (f.flags & kRst)) rst_last = entered.last_cycle;
    inner(entered);
  };
  uint32_t lost = 0;
  bool dropped = true;
  bench.peer.engine_filter = [&](int, Frame& f) {
    if (dropped || f.payload.empty() || f.seq != lost) return Peer::kPass;
    dropped = true;
    return Peer::kDrop;
  };

  int entered_first = 0;
  for (int round = 0; round < rounds; round++) {
    int gap = round % short_rounds;
    bool short_rst = round < short_rounds;

    // One ACK settles the scaled window, so the next three are duplicates
    bench.peer.send_ack(0);
    bench.settle(50);

    // A 24-byte order that the peer never sees
    lost = bench.model.sessions[0].snd_nxt;
    dropped = false;
    const Bench::PendingOrder& order = run_order(bench, make_order(bench, 0, 1, 3), 20);
    if (order.predicted.result != kSent || order.result_seq != lost) {
      bench.fail("round %d: order ended %s at SEQ %u, expected SENT at %u", round, result_name(order.predicted.result),
                 order.result_seq, lost);
      return;
    }

    // Three duplicate ACKs, then a RST at RCV.NXT `gap` idle cycles after the third
    size_t rtx_before = bench.retransmissions.size();
    for (int k = 0; k < 3; k++) bench.peer.send_frame(0, bench.peer.make_segment(0, kAck, {}), 16);
    Frame rst = bench.peer.make_segment(0, kRst | kAck, {});
    if (short_rst) rst.options.has_ts = false;
    bench.peer.send_frame(0, rst, gap);
    bench.peer.session(0).state = Peer::kClosed;
    bench.run_until([&] { return bench.mac_rx.idle(); }, 500, "RST to enter");
    bench.settle(200);

    if (bench.model.sessions[0].state != kClosed)
      bench.fail("round %d: model in %s after the RST", round, state_name(bench.model.sessions[0].state));
    bench.check_session(0, "after the RST");
    const Bench::Retransmission* rtx = nullptr;
    for (size_t i = rtx_before; i < bench.retransmissions.size(); i++)
      if (bench.retransmissions[i].session == 0 && bench.retransmissions[i].seq == lost)
        rtx = &bench.retransmissions[i];
    if (!rtx) {
      bench.fail("round %d: no retransmission of SEQ %u before the RST took effect", round, lost);
    } else {
      int64_t lead = (int64_t)rtx->cycle - (int64_t)rst_last;
      printf("round %d: %s RST after %d idle cycles, retransmission beat 0 at %+lld cycles from its last beat\n", round,
             short_rst ? "short" : "stamped", gap, (long long)lead);
      if (lead >= 0) entered_first++;
    }

    // Next connection, with new ISNs on both sides
    SessionSetup setup = bench.default_setup(0);
    setup.engine.isn += 0x01000000u * (uint32_t)(round + 1);
    setup.peer.isn += 0x02000000u * (uint32_t)(round + 1);
    bench.configure_session(0, setup);
    bench.command(0, reg::kCmdOpen);
    bench.run_until([&] { return bench.model.sessions[0].state == kEstablished && bench.ready_all(0); }, 20000,
                    "session reopened");
    bench.settle(100);
  }
  if (entered_first == 0)
    bench.fail("no round had the RST fully entered before the retransmission's first beat");
  bench.peer.engine_filter = nullptr;
  bench.finish();
  bench.mac_rx.on_frame = inner;
}

namespace {
struct Register {
  Register() { register_test("rst_before_rtx", rst_before_rtx); }
} registration;
}  // namespace
