// Transmit side: the send window edge, parameter writes beside orders, CLOSE with data outstanding
// the payload packet's last tkeep and the cycle of each result
#include "common.h"

using namespace model;

namespace {

// Highest right edge (ACK plus scaled window) the peer of a session has offered, and a check
// that no new data frame of the engine ends past it
struct EdgeWatch {
  bool seen = false;
  uint32_t edge = 0;
  int frames = 0;

  void attach(Bench& bench, int session) {
    bench.peer.peer_filter = [this, &bench, session](int s, Frame& f) {
      if (s != session || !(f.flags & kAck)) return Peer::kPass;
      const Peer::Session& p = bench.peer.session(s);
      uint32_t shift = (f.flags & kSyn) || !p.ws_on ? 0 : p.cfg.wscale;
      uint32_t offered = f.ack + ((uint32_t)f.window << shift);
      if (!seen || seq_gt(offered, edge)) edge = offered;
      seen = true;
      return Peer::kPass;
    };
    bench.peer.on_engine_frame = [this, &bench, session](int s, const Frame& f, uint64_t) {
      if (s != session || f.payload.empty()) return;
      frames++;
      uint32_t end = f.seq + (uint32_t)f.payload.size();
      if (!seen || seq_gt(end, edge))
        bench.fail("session %d: data frame SEQ %u ends at %u, past the highest right edge offered %u", s, f.seq, end,
                   edge);
    };
  }
};

void expect_ready(Bench& bench, int s, const char* where, std::initializer_list<bool> want) {
  int t = 0;
  for (bool bit : want) {
    if (bench.ready(s, t) != bit)
      bench.fail("%s: order_ready of session %d type %d is %d, expected %d", where, s, t, bench.ready(s, t), bit);
    t++;
  }
  bench.check_session(s, where);
}

void expect_outcome(Bench& bench, const Bench::PendingOrder& o, int code, const char* what) {
  if (!o.result_seen) bench.fail("%s: no result", what);
  if ((code == kRefused) != o.refused || o.predicted.result != code)
    bench.fail("%s: %s, expected %s", what, o.refused ? "refused" : result_name(o.predicted.result), result_name(code));
}

// A pure ACK from the peer with its own ACK number and window
void peer_ack(Bench& bench, int s, uint32_t ack, uint32_t window) {
  Peer::Session& p = bench.peer.session(s);
  p.cfg.window = window;
  Frame f = bench.peer.make_segment(s, kAck, {});
  f.ack = ack;
  bench.peer.send_frame(s, f);
  bench.settle(60);
}

}  // namespace

static void send_window_edge(Bench& bench) {
  // The send limit lies past 2^32 for most of the test, and SND.NXT crosses it
  const uint32_t first = 0xfffffc00u;
  bench.rto_min = bench.rto_init = 100000;
  bench.rto_max = 200000;
  bring_up(bench, {0}, [&](int, SessionSetup& setup) {
    setup.engine.isn = first - 1;
    setup.peer.window = 1000;
  });
  // The 1,001-byte type never fits, so the lengths are set once the session is open
  uint16_t lengths[4] = {1000, 1001, 996, 5};
  std::copy(lengths, lengths + 4, bench.model.sessions[0].cfg.msg_len);
  bench.host.write(reg::kSession, 0);
  bench.host.write(reg::kMsgLen01, reg::msg_lens(lengths[0], lengths[1]));
  bench.host.write(reg::kMsgLen23, reg::msg_lens(lengths[2], lengths[3]));
  bench.expect_warning("Previous segment");
  bench.expect_warning("ACKed segment that wasn't captured");
  bench.expect_warning("[Ww]indow");
  EdgeWatch watch;
  watch.attach(bench, 0);
  Peer::Session& p = bench.peer.session(0);
  p.auto_ack = false;
  peer_ack(bench, 0, first, 1000);

  // 1,000 bytes of window: the 1,000-byte type fits exactly and the 1,001-byte type does not
  expect_ready(bench, 0, "1,000 bytes left", {true, false, true, true});
  expect_outcome(bench, run_order(bench, make_order(bench, 0, 1, 3), 10), kRefused, "1,001 bytes into 1,000");
  expect_outcome(bench, run_order(bench, make_order(bench, 0, 2, 3), 10), kSent, "996 bytes into 1,000");
  expect_ready(bench, 0, "4 bytes left", {false, false, false, false});
  expect_outcome(bench, run_order(bench, make_order(bench, 0, 3, 3), 10), kRefused, "5 bytes into 4");

  // The ACK moves the limit past 2^32, and an order ending exactly on it crosses the wrap
  uint32_t una = first + 996;
  peer_ack(bench, 0, una, 1000);
  expect_ready(bench, 0, "limit past 2^32", {true, false, true, true});
  const Bench::PendingOrder& wrap = run_order(bench, make_order(bench, 0, 0, 3), 10);
  expect_outcome(bench, wrap, kSent, "order ending on the limit past 2^32");
  if (wrap.seq != una)
    bench.fail("wrap order at SEQ %u, expected %u", wrap.seq, una);
  expect_ready(bench, 0, "window used up across 2^32", {false, false, false, false});
  expect_outcome(bench, run_order(bench, make_order(bench, 0, 3, 3), 10), kRefused, "5 bytes into 0");

  // Half acknowledged: 500 bytes left beyond the wrap
  una += 500;
  peer_ack(bench, 0, una, 1000);
  expect_ready(bench, 0, "500 bytes left", {false, false, false, true});
  expect_outcome(bench, run_order(bench, make_order(bench, 0, 3, 3), 10), kSent, "5 bytes into 500");

  // The peer shrinks its window below what is outstanding, so the limit is behind SND.NXT
  peer_ack(bench, 0, una, 400);
  const SessionModel& m = bench.model.sessions[0];
  if (!seq_lt(m.snd_limit(), m.snd_nxt))
    bench.fail("model send limit %u not behind SND.NXT %u after the shrink", m.snd_limit(), m.snd_nxt);
  expect_ready(bench, 0, "limit behind SND.NXT", {false, false, false, false});
  expect_outcome(bench, run_order(bench, make_order(bench, 0, 3, 3), 10), kRefused, "5 bytes behind the limit");

  // Everything acknowledged and the window open again
  p.auto_ack = true;
  peer_ack(bench, 0, m.snd_nxt, 4000);
  expect_ready(bench, 0, "window open", {true, true, true, true});
  expect_outcome(bench, run_order(bench, make_order(bench, 0, 1, 3)), kSent, "order after the window opened");
  bench.settle(200);
  printf("%d data frames checked against the offered edge\n", watch.frames);
  if (watch.frames < 4) bench.fail("only %d data frames seen", watch.frames);
  bench.finish();
}

static void param_burst(Bench& bench) {
  bring_up(bench, {0});
  bench.expect_warning("Previous segment");
  bench.expect_warning("ACKed segment that wasn't captured");
  // The MAC takes a beat every cycle, so the template RAM is read in most cycles. Only short
  // types can go out SENT at that pace, because the deadline comes at t+7.
  bench.mac_tx.pacing = 0;
  const int orders = 80;
  for (int k = 0; k < orders; k++) bench.strategy.queue(make_order(bench, 0, k % 2 ? 1 : 3, 3));
  bench.run_until([&] { return bench.orders.size() >= 3; }, 2000, "orders to start");

  // Session 1 is configured twice and then its MSS rewritten, all while the orders run
  SessionSetup decoy = bench.default_setup(1);
  decoy.engine.peer_mac = {0x02, 0x00, 0x5e, 0x77, 0x77, 0x77};
  decoy.engine.local_ip = 0x0a0000fe;
  decoy.engine.peer_ip = 0x0a0001fe;
  decoy.engine.local_port = 1234;
  decoy.engine.ttl = 7;
  decoy.engine.dscp = 3;
  decoy.engine.mss = 700;
  decoy.engine.vlan = true;
  decoy.engine.tci = 55;
  decoy.engine.isn = 5;
  bench.configure_session(1, decoy);
  SessionSetup setup = bench.default_setup(1);
  setup.engine.ttl = 33;
  setup.engine.dscp = 10;
  bench.configure_session(1, setup);
  uint64_t write_start = bench.cycle;
  int writes = 0;
  uint64_t slowest = 0;
  for (uint16_t mss : {900, 1000, 1100, 1200}) {
    uint64_t before = bench.cycle;
    bench.host.write(reg::kTcpParams, reg::tcp_params(mss, setup.engine.wscale, true, true));
    slowest = std::max<uint64_t>(slowest, bench.cycle - before);
    writes++;
  }
  bench.model.sessions[1].cfg.mss = 1200;
  printf("%d TCP_PARAMS writes in %llu cycles, slowest %llu, %zu orders started so far\n", writes,
         (unsigned long long)(bench.cycle - write_start), (unsigned long long)slowest, bench.orders.size());
  if (bench.strategy.idle()) bench.fail("the order stream ended before the parameter writes, so they met no frame");

  // The shadows read back the last value written
  struct Shadow {
    uint32_t addr;
    uint32_t value;
  };
  const SessionConfig& e = bench.model.sessions[1].cfg;
  for (const Shadow& r : {Shadow{reg::kPeerMacLo, reg::mac_lo(e.peer_mac)}, Shadow{reg::kPeerMacHi, reg::mac_hi(e.peer_mac)},
                          Shadow{reg::kVlanTag, reg::vlan_tag(e.vlan, e.tci)}, Shadow{reg::kLocalIp, e.local_ip},
                          Shadow{reg::kPeerIp, e.peer_ip}, Shadow{reg::kPorts, reg::ports(e.local_port, e.peer_port)},
                          Shadow{reg::kIpParams, reg::ip_params(e.ttl, e.dscp)},
                          Shadow{reg::kTcpParams, reg::tcp_params(1200, e.wscale, true, true)},
                          Shadow{reg::kRcvWnd, e.rcv_wnd}, Shadow{reg::kIsn, e.isn}}) {
    uint32_t v = bench.host.read(r.addr);
    if (v != r.value) bench.fail("parameter register 0x%03x reads 0x%08x, last written 0x%08x", r.addr, v, r.value);
  }

  // Session 1 opens with the last values while session 0 keeps sending
  bench.command(1, reg::kCmdInsert);
  bench.command(1, reg::kCmdOpen);
  bench.run_until([&] { return bench.model.sessions[1].state == kEstablished && bench.ready_all(1); }, 20000,
                  "session 1 established");
  bool syn_seen = false;
  for (const Frame& f : bench.tx_log)
    if (bench.peer.find(f) == 1 && (f.flags & kSyn)) syn_seen = true;
  if (!syn_seen) bench.fail("no SYN of session 1 in the log");
  bench.run_until([&] { return bench.strategy.idle(); }, 200000, "order stream to end");
  bench.settle(200);
  run_order(bench, make_order(bench, 1, 1, 3));
  bench.peer.send_data(1, random_bytes(bench, 100), 50);
  bench.settle(200);
  int sent = 0;
  for (const Bench::PendingOrder& o : bench.orders) sent += o.predicted.result == kSent;
  if (sent != orders + 1) bench.fail("%d of %d orders SENT", sent, orders + 1);
  bench.finish();
}

static void close_outstanding(Bench& bench) {
  bring_up(bench, {0});
  bench.expect_warning("Previous segment");
  bench.expect_warning("ACKed segment that wasn't captured");
  bench.expect_warning("[Rr]etransmission");
  bench.expect_warning("Out-Of-Order");
  bench.expect_warning("Dup ACK");
  bench.expect_warning("Connection finish");
  Peer::Session& p = bench.peer.session(0);
  p.auto_ack = false;

  // Three orders outstanding, the second lost on the way to the peer
  run_order(bench, make_order(bench, 0, 0, 3), 4);
  uint32_t lost = bench.model.sessions[0].snd_nxt;
  bench.peer.engine_filter = [lost, dropped = false](int, Frame& f) mutable {
    if (dropped || f.seq != lost || f.payload.empty()) return Peer::kPass;
    dropped = true;
    return Peer::kDrop;
  };
  run_order(bench, make_order(bench, 0, 0, 3), 4);

  // CLOSE written while the third order's frame is on the wire
  size_t third = bench.orders.size();
  bench.strategy.queue(make_order(bench, 0, 2, 3));
  bench.run_until([&] { return bench.orders.size() > third && bench.mac_tx.in_frame(); }, 2000, "third order on the wire");
  bench.command(0, reg::kCmdClose);
  bench.run_until([&] { return bench.orders[third].result_seen; }, 2000, "third order result");
  expect_outcome(bench, bench.orders[third], kSent, "order in flight at CLOSE");
  expect_outcome(bench, run_order(bench, make_order(bench, 0, 3, 3), 10), kRefused, "order after CLOSE");
  for (int t = 0; t < kOrderTypes; t++)
    if (bench.model.order_ready(0, t)) bench.fail("model shows type %d ready after CLOSE", t);

  // The FIN follows the last order
  bool fin = false;
  uint32_t fin_seq = 0;
  bench.run_until([&] {
    for (const Frame& f : bench.tx_log)
      if ((f.flags & kFin) && bench.peer.find(f) == 0) fin = true, fin_seq = f.seq;
    return fin;
  }, 5000, "FIN");
  const SessionModel& m = bench.model.sessions[0];
  if (fin_seq != m.snd_nxt - 1) bench.fail("FIN at SEQ %u, model SND.NXT after the orders %u", fin_seq, m.snd_nxt - 1);
  if (m.pages_in_use() != 3) bench.fail("model holds %d pages at the FIN, expected 3", m.pages_in_use());
  bench.check_session(0, "FIN with three segments outstanding");

  // The peer acknowledges up to the hole; the RTO resends it and then the FIN
  p.auto_ack = true;
  bench.peer.send_ack(0);
  bench.run_until([&] { return p.rcv_nxt == m.snd_nxt; }, 40000, "the peer to hold every byte and the FIN");
  if (p.received != m.committed) bench.fail("the peer holds %zu bytes, %zu committed, or they differ", p.received.size(), m.committed.size());
  const uint64_t interval = bench.time_wait_ts * bench.ts_div * bench.tick_cycles;
  wait_state(bench, 0, kClosed, 3 * interval + 20000, "TIME-WAIT end");
  bench.model.timeout_close(0);
  p.state = Peer::kClosed;
  bench.settle(100);
  if (bench.host.read(reg::kFreePages) != (uint32_t)kPages) bench.fail("pages not all returned after the close");
  bench.finish();
}

static void order_length_keep(Bench& bench) {
  bring_up(bench, {0}, [](int, SessionSetup& setup) {
    setup.engine.msg_len[0] = 61;
    setup.engine.msg_len[1] = 64;
    setup.engine.msg_len[2] = 1;
    setup.engine.msg_len[3] = 8;
  });

  // The right number of beats, with the last tkeep shorter, longer or other than the length gives
  struct Case {
    int type;
    int keep;
    int result;
  };
  const Case cases[] = {{0, 0x3f, kLength}, {0, 0x1f, kSent}, {0, 0x0f, kLength}, {0, 0xff, kLength},
                        {1, 0x7f, kLength}, {1, 0xff, kSent}, {2, 0x03, kLength}, {2, 0x01, kSent},
                        {3, 0x7f, kLength}, {3, 0x00, kLength}, {3, 0xff, kSent}, {0, 0x1e, kLength}};
  std::vector<uint32_t> length_beats;
  for (const Case& c : cases) {
    Strategy::Order order = make_order(bench, 0, c.type, 3);
    order.last_keep = c.keep;
    const Bench::PendingOrder& o = run_order(bench, order, 20);
    char what[64];
    snprintf(what, sizeof what, "type %d with last tkeep 0x%02x", c.type, c.keep);
    expect_outcome(bench, o, c.result, what);
    if (c.result == kLength) length_beats.push_back((uint32_t)(bench.model.sessions[0].cfg.msg_len[c.type] + 7) / 8);
  }
  bench.settle(100);
  bench.check_session(0, "after the tkeep cases");

  // One ORDER_LENGTH record per packet, carrying its beat count
  std::vector<uint32_t> records;
  for (const Host::Exception& e : bench.host.exceptions)
    if (e.code() == reg::kExcOrderLength) records.push_back(e.data());
  if (records != length_beats) {
    bench.fail("%zu ORDER_LENGTH records, expected %zu", records.size(), length_beats.size());
    for (size_t i = 0; i < records.size(); i++) printf("  ORDER_LENGTH data %u\n", records[i]);
  }
  uint32_t counted = bench.counter(reg::kResultBase + 4u * kLength);
  if (counted != length_beats.size()) bench.fail("RESULT[LENGTH] reads %u, expected %zu", counted, length_beats.size());
  bench.finish();
}

static void result_timing(Bench& bench) {
  bring_up(bench, {0, 1}, [](int, SessionSetup& setup) { setup.engine.msg_len[2] = 200; });
  SessionSetup closed = bench.default_setup(2);
  bench.configure_session(2, closed);

  // Runs one order and returns its result event, with the number of MAC frames it caused
  auto run = [&](const Strategy::Order& order, uint64_t* frames) {
    size_t index = bench.strategy.results.size();
    uint64_t before = bench.mac_tx.frames;
    run_order(bench, order, 120);
    if (frames) *frames = bench.mac_tx.frames - before;
    if (bench.strategy.results.size() <= index) throw TestAbort{"result"};
    return std::make_pair(bench.strategy.results[index], &bench.orders.back());
  };
  auto expect_cycle = [&](const char* what, uint64_t got, uint64_t want) {
    if (got != want) bench.fail("%s: result @%llu, expected @%llu", what, (unsigned long long)got, (unsigned long long)want);
  };

  // REFUSED with every strobe in the start cycle: no LATE_STROBE, and with them a cycle later: one each
  Strategy::Order refused = make_order(bench, 2, 0, 0);
  refused.abort_offset = 0;
  refused.late.push_back({0, 1, 0xff, 0x1122334455667788ull});
  uint64_t frames = 0;
  auto [event, o] = run(refused, &frames);
  if (!o->refused || event.code != kRefused || frames)
    bench.fail("start on a closed session: code %d, %llu frames", event.code, (unsigned long long)frames);
  Strategy::Order refused_late = make_order(bench, 2, 0, 1);
  refused_late.abort_offset = 2;
  refused_late.late.push_back({1, 1, 0x0f, 0x55667788ull});
  run(refused_late, nullptr);

  // An abort before the deadline answers in the next cycle
  Strategy::Order aborted = make_order(bench, 0, 0, -1);
  aborted.abort_offset = 4;
  std::tie(event, o) = run(aborted, nullptr);
  expect_outcome(bench, *o, kAborted, "abort at t+4");
  expect_cycle("abort at t+4", event.cycle, o->run.abort_cycles[0] + 1);

  // LENGTH answers one cycle after its tlast, or after beat B-1 of a long packet
  Strategy::Order short_packet = make_order(bench, 0, 0, 6);
  short_packet.beats = 3;
  std::tie(event, o) = run(short_packet, nullptr);
  expect_outcome(bench, *o, kLength, "3 of 8 beats");
  expect_cycle("3 of 8 beats", event.cycle, o->run.last_beat_cycle + 1);
  Strategy::Order long_packet = make_order(bench, 0, 0, 10);
  long_packet.beats = 10;
  std::tie(event, o) = run(long_packet, nullptr);
  expect_outcome(bench, *o, kLength, "10 of 8 beats");
  expect_cycle("10 of 8 beats", event.cycle, o->run.start_cycle + 7 + 1);

  // A delayed launch is cancelled by an abort or a LENGTH that comes first, so no frame goes out
  Strategy::Order long_abort = make_order(bench, 0, 2, -1);
  long_abort.abort_offset = 3;
  std::tie(event, o) = run(long_abort, &frames);
  expect_outcome(bench, *o, kAborted, "200-byte message aborted at t+3");
  expect_cycle("200-byte message aborted at t+3", event.cycle, o->run.abort_cycles[0] + 1);
  if (frames) bench.fail("200-byte message aborted before its launch: %llu frames on the wire", (unsigned long long)frames);
  Strategy::Order long_short = make_order(bench, 0, 2, 20);
  long_short.beats = 5;
  std::tie(event, o) = run(long_short, &frames);
  expect_outcome(bench, *o, kLength, "200-byte message with 5 beats");
  expect_cycle("200-byte message with 5 beats", event.cycle, o->run.last_beat_cycle + 1);
  if (frames) bench.fail("200-byte message ended LENGTH before its launch: %llu frames on the wire", (unsigned long long)frames);

  // Orders decided at the deadline answer in r+2, on both sessions and for every pacing phase
  for (int phase = 0; phase < 32; phase += 5) {
    bench.mac_tx.phase = phase;
    Strategy::Order sent = make_order(bench, phase % 2, 1, 3);
    std::tie(event, o) = run(sent, &frames);
    expect_outcome(bench, *o, kSent, "SENT");
    if (o->beat5_cycle < 0 || event.cycle != (uint64_t)o->beat5_cycle + 2)
      bench.fail("SENT at phase %d: result @%llu, beat 5 taken @%lld", phase, (unsigned long long)event.cycle,
                 (long long)o->beat5_cycle);
    Strategy::Order late = make_order(bench, phase % 2, 3, -1);
    std::tie(event, o) = run(late, &frames);
    expect_outcome(bench, *o, kDeadline, "DEADLINE");
    if (o->beat5_cycle < 0 || event.cycle != (uint64_t)o->beat5_cycle + 2)
      bench.fail("DEADLINE at phase %d: result @%llu, beat 5 taken @%lld", phase, (unsigned long long)event.cycle,
                 (long long)o->beat5_cycle);
  }
  bench.settle(100);
  bench.finish();
}

namespace {
struct Register {
  Register() {
    register_test("send_window_edge", send_window_edge);
    register_test("param_burst", param_burst);
    register_test("close_outstanding", close_outstanding);
    register_test("order_length_keep", order_length_keep);
    register_test("result_timing", result_timing);
  }
} registration;
}  // namespace
