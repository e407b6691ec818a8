// Host side: exception backpressure, counters, commands, refusals and bus errors
#include "common.h"

using namespace model;

namespace {

// Frames on the wire sorted the way the TX_KIND counters sort them
struct WireCount {
  uint64_t all = 0, aborted = 0, syn = 0, fin = 0, rst = 0, data = 0, pure = 0;
  uint64_t dupack = 0;
};

enum Kind { kOrder = 0, kRtxFast, kRtxRto, kAckKind, kDupack, kChallenge, kRstKind, kSynKind, kFinKind, kProbe, kCut, kPoison };

Host::Access raw_access(Bench& bench, bool write, uint32_t addr, uint32_t data = 0) {
  Host::Access access{write, addr, data};
  bench.host.issue(&access);
  bench.run_until([&] { return access.done; }, 200, "raw AXI4-Lite access");
  return access;
}

}  // namespace

static void host_misc(Bench& bench) {
  WireCount wire;
  auto forward = bench.mac_tx.on_frame;
  bench.mac_tx.on_frame = [&wire, forward](const MacTx::TxFrame& raw) {
    wire.all++;
    if (raw.aborted) {
      wire.aborted++;
    } else {
      Frame f;
      if (parse_frame(raw.bytes, f).empty()) {
        if (f.flags & kSyn) wire.syn++;
        else if (f.flags & kRst) wire.rst++;
        else if (f.flags & kFin) wire.fin++;
        else if (!f.payload.empty()) wire.data++;
        else wire.pure++;
      }
    }
    forward(raw);
  };
  bring_up(bench, {0, 1});
  bench.expect_warning("Connection reset");
  bench.expect_warning("Previous segment");
  bench.expect_warning("Out-Of-Order");
  bench.expect_warning("Dup ACK");
  bench.expect_warning("retransmission");
  Peer::Session& p0 = bench.peer.session(0);

  // Orders of every result the link can give on its own
  run_order(bench, make_order(bench, 0, 0, 3));
  run_order(bench, make_order(bench, 1, 1, 3));
  Strategy::Order aborted = make_order(bench, 0, 0, -1);
  aborted.abort_offset = 2;
  run_order(bench, aborted);
  run_order(bench, make_order(bench, 0, 2, -1));
  Strategy::Order short_packet = make_order(bench, 1, 0, 9);
  short_packet.beats = 5;
  run_order(bench, short_packet);
  SessionSetup closed = bench.default_setup(2);
  bench.configure_session(2, closed);
  run_order(bench, make_order(bench, 2, 0, 3));

  // Exactly three duplicate ACKs and one challenge ACK
  uint32_t hole = p0.snd_nxt;
  bench.peer.peer_filter = [hole, dropped = false](int, Frame& f) mutable {
    if (dropped || f.seq != hole || f.payload.empty()) return Peer::kPass;
    dropped = true;
    return Peer::kDrop;
  };
  bench.peer.send_data(0, random_bytes(bench, 64), 16, 30);
  bench.settle(200);
  bench.peer.peer_filter = nullptr;
  for (uint32_t k = 0; k < 4; k++) bench.peer.retransmit(0, hole + 16 * k, 10);
  bench.settle(200);
  bench.peer.send_frame(0, bench.peer.make_segment_at(0, p0.snd_nxt + 500, kRst, {}));
  bench.settle(200);
  bench.peer.send_data(1, random_bytes(bench, 300), 100);
  bench.settle(300);

  // Counters against what crossed the ports
  uint64_t fast = 0, rto = 0;
  for (const Bench::Retransmission& r : bench.retransmissions) (r.fast ? fast : rto)++;
  uint64_t good_orders = 0, poisoned = 0;
  for (const Bench::PendingOrder& o : bench.orders)
    if (o.frame_seen) (o.predicted.result == kSent ? good_orders : poisoned)++;
  uint32_t kind[12];
  for (int k = 0; k < 12; k++) kind[k] = bench.counter(reg::kTxKindBase + 4u * (uint32_t)k);
  auto expect = [&](const char* what, uint64_t got, uint64_t want) {
    if (got != want) bench.fail("counter %s is %llu, expected %llu", what, (unsigned long long)got, (unsigned long long)want);
  };
  expect("TX_KIND[ORDER]", kind[kOrder], good_orders);
  expect("TX_KIND[RTX_FAST]", kind[kRtxFast], fast);
  expect("TX_KIND[RTX_RTO]", kind[kRtxRto], rto);
  expect("TX_KIND[RTX] + ORDER", (uint64_t)kind[kOrder] + kind[kRtxFast] + kind[kRtxRto], wire.data);
  expect("TX_KIND[DUPACK]", kind[kDupack], 3);
  expect("TX_KIND[CHALLENGE]", kind[kChallenge], 1);
  expect("TX_KIND[PROBE]", kind[kProbe], 0);
  expect("TX_KIND[ACK + DUPACK + CHALLENGE + PROBE]",
         (uint64_t)kind[kAckKind] + kind[kDupack] + kind[kChallenge] + kind[kProbe], wire.pure);
  expect("TX_KIND[RST]", kind[kRstKind], wire.rst);
  expect("TX_KIND[SYN]", kind[kSynKind], wire.syn);
  expect("TX_KIND[FIN]", kind[kFinKind], wire.fin);
  expect("TX_KIND[POISON]", kind[kPoison], poisoned);
  expect("TX_KIND[CUT]", kind[kCut], wire.aborted - poisoned);
  uint32_t tx_lo = bench.counter(reg::kTxFramesLo);
  uint32_t tx_hi = bench.counter(reg::kTxFramesLo + 4);
  expect("TX_FRAMES", ((uint64_t)tx_hi << 32) | tx_lo, wire.all);
  uint64_t parsed = bench.rx_frames_offered;
  for (int reason = 1; reason <= kDropNoSession; reason++) parsed -= bench.model.drop_counts[reason];
  uint32_t rx_lo = bench.counter(reg::kRxFramesLo);
  uint32_t rx_hi = bench.counter(reg::kRxFramesLo + 4);
  expect("RX_FRAMES", ((uint64_t)rx_hi << 32) | rx_lo, parsed);
  expect("RX_DELIVERED", bench.counter(reg::kRxDelivered), bench.strategy.status_good);
  uint64_t by_code[7] = {};
  for (const Strategy::ResultEvent& e : bench.strategy.results) by_code[e.code]++;
  for (int code = 0; code < 7; code++) {
    std::string name = std::string("RESULT[") + result_name(code) + "]";
    expect(name.c_str(), bench.counter(reg::kResultBase + 4u * (uint32_t)code), by_code[code]);
  }
  for (int code : {kSent, kAborted, kDeadline, kRefused, kLength})
    if (!by_code[code]) bench.fail("no %s result in the counter case", result_name(code));
  // The high half reads the copy taken by the low read, even after more frames went out
  run_order(bench, make_order(bench, 0, 3, 3));
  uint32_t held_hi = bench.counter(reg::kTxFramesLo + 4);
  expect("TX_FRAMES_HI after LO", held_hi, tx_hi);
  printf("counters: %llu frames out (%llu pure ACK, %llu data), %llu parsed in\n", (unsigned long long)wire.all,
         (unsigned long long)wire.pure, (unsigned long long)wire.data, (unsigned long long)parsed);

  // Exception stream held off until the queues fill
  bench.host.exc_ready_permille = 0;
  const int refusals = 160;
  for (int k = 0; k < refusals; k++) bench.command(0, reg::kCmdOpen);
  const Bench::PendingOrder& held_order = run_order(bench, make_order(bench, 0, 0, 3));
  if (held_order.predicted.result != kSent) bench.fail("order with the exception stream held ended %s",
                                                       result_name(held_order.predicted.result));
  bench.peer.send_data(0, random_bytes(bench, 120), 60);
  bench.settle(200);
  bench.check_session(0, "exception stream held");
  uint32_t dropped = bench.host.read(reg::kExcDropped);
  size_t before = bench.host.exceptions.size();
  bench.host.exc_ready_permille = 1000;
  bench.run(400);
  size_t drained = bench.host.exceptions.size() - before;
  printf("MEASURE exception_queue: %zu records held, %u dropped of %d\n", drained, dropped, refusals);
  if (drained + dropped != (size_t)refusals)
    bench.fail("%zu records delivered and %u dropped, %d were raised", drained, dropped, refusals);
  if (drained < 138) bench.fail("only %zu records held, the queues hold 138", drained);
  bench.expected_exceptions[reg::kExcCmdRefused] -= (int)dropped;

  // WINDOW sends a window update with the new receive window
  size_t mark = bench.tx_log.size();
  bench.host.write(reg::kSession, 0);
  bench.host.write(reg::kRcvWnd, 300000);
  // The update can leave before CMD_STATUS shows done, so the model takes the window first
  bench.model.sessions[0].cfg.rcv_wnd = 300000;
  bench.command(0, reg::kCmdWindow);
  bench.settle(100);
  uint16_t advertised = (uint16_t)std::min<uint32_t>(65535, 300000u >> bench.model.sessions[0].rcv_shift);
  bool update = false;
  for (size_t i = mark; i < bench.tx_log.size(); i++)
    update |= bench.peer.find(bench.tx_log[i]) == 0 && bench.tx_log[i].window == advertised;
  if (!update) bench.fail("no window update advertising %u after WINDOW", advertised);
  bench.command(2, reg::kCmdWindow);

  // BUILD on a closed session, refused on an open one
  bench.command(2, reg::kCmdBuild);
  bench.command(0, reg::kCmdBuild);

  // Refusals: OPCODE, STATE, NO_KEY, DUPLICATE
  bench.command(0, 0xf);
  bench.command(0, 0);
  bench.command(1, reg::kCmdOpen);
  bench.command(2, reg::kCmdOpen);
  SessionSetup twin = bench.default_setup(3);
  SessionSetup first = bench.default_setup(0);
  twin.engine.local_ip = first.engine.local_ip;
  twin.engine.peer_ip = first.engine.peer_ip;
  twin.engine.local_port = first.engine.local_port;
  twin.engine.peer_port = first.engine.peer_port;
  bench.configure_session(3, twin);
  bench.command(3, reg::kCmdInsert);
  bench.peer.session(3).active = false;

  // BUSY: a command written while OPEN runs
  bench.configure_session(2, bench.default_setup(2));
  bench.command(2, reg::kCmdInsert);
  bench.host.write(reg::kSession, 2);
  raw_access(bench, true, reg::kCommand, (uint32_t)reg::kCmdOpen);
  raw_access(bench, true, reg::kCommand, (uint32_t)reg::kCmdReadback);
  uint32_t status = bench.host.read(reg::kCmdStatus);
  if (!reg::status_busy(status) || !reg::status_done(status) || reg::status_refuse(status) != reg::kRefuseBusy ||
      reg::status_opcode(status) != reg::kCmdReadback)
    bench.fail("CMD_STATUS 0x%08x after a command written during OPEN, expected busy, done, BUSY, READBACK", status);
  bench.run_until([&] { return !reg::status_busy(status = bench.host.read(reg::kCmdStatus)); }, 5000, "OPEN to end");
  if (reg::status_opcode(status) != reg::kCmdOpen || reg::status_refuse(status) != reg::kRefuseNone)
    bench.fail("CMD_STATUS 0x%08x after OPEN ended, expected OPEN with no refusal", status);
  bench.model.open(2);
  bench.run_until([&] { return bench.model.sessions[2].state == kEstablished; }, 20000, "session 2 established");

  // Bus errors and ignored writes
  for (uint32_t addr : {0x008u, 0x002u, 0x400u, 0x0fcu, 0x7f0u}) {
    Host::Access read = raw_access(bench, false, addr);
    if (read.resp != 2) bench.fail("read of unmapped 0x%03x answered %u, expected SLVERR", addr, read.resp);
    Host::Access write = raw_access(bench, true, addr, 0xffffffffu);
    if (write.resp != 2) bench.fail("write to unmapped 0x%03x answered %u, expected SLVERR", addr, write.resp);
  }
  Host::Access id_write = raw_access(bench, true, reg::kId, 0x12345678u);
  if (id_write.resp != 0) bench.fail("write to read-only ID answered %u, expected OKAY", id_write.resp);
  if (bench.host.read(reg::kId) != reg::kIdValue) bench.fail("ID changed by a write");
  if (bench.host.read(reg::kCommand) != 0) bench.fail("COMMAND did not read as zero");
  if (bench.host.read(reg::kRetry) != bench.retry_limit) bench.fail("RETRY changed by unmapped writes");
  bench.finish();
}

namespace {
struct Register {
  Register() { register_test("host_misc", host_misc); }
} registration;
}  // namespace
