// Statistics counters, the exception stream under backpressure and hostile load on every session
#include "common.h"

using namespace model;

namespace {

enum Kind { kOrderKind = 0, kRtxFast, kRtxRto, kAckKind, kDupack, kChallenge, kRstKind, kSynKind, kFinKind, kProbe,
            kCut, kPoison, kKinds };

// Engine frames sorted from the wire and the model, the way TX_KIND sorts them
struct WireCount {
  uint64_t all = 0, aborted = 0, syn = 0, fin = 0, rst = 0, data = 0, pure = 0, probe = 0;
};

void count_wire(Bench& bench, WireCount& wire) {
  auto forward = bench.mac_tx.on_frame;
  bench.mac_tx.on_frame = [&bench, &wire, forward](const MacTx::TxFrame& raw) {
    wire.all++;
    Frame f;
    if (raw.aborted) {
      wire.aborted++;
    } else if (parse_frame(raw.bytes, f).empty()) {
      int s = bench.peer.find(f);
      if (f.flags & kSyn) wire.syn++;
      else if (f.flags & kRst) wire.rst++;
      else if (f.flags & kFin) wire.fin++;
      else if (!f.payload.empty()) wire.data++;
      else wire.pure++;
      // A window probe or keepalive sits one below SND.UNA, which no other pure ACK does
      bool pure = !(f.flags & (kSyn | kRst | kFin)) && f.payload.empty();
      if (pure && s >= 0 && f.seq == bench.model.sessions[s].snd_una - 1) wire.probe++;
    }
    forward(raw);
  };
}

// Segments the model delivered good, counted as they enter
void count_deliveries(Bench& bench, uint64_t& delivered) {
  auto forward = bench.mac_rx.on_frame;
  bench.mac_rx.on_frame = [&bench, &delivered, forward](const MacRx::Entered& entered) {
    size_t before = 0, after = 0;
    for (const SessionModel& m : bench.model.sessions) before += m.delivered.size();
    forward(entered);
    for (const SessionModel& m : bench.model.sessions) after += m.delivered.size();
    if (after > before) delivered++;
  };
}

// STATE_CHANGE records the model expects, one per state it passes through
struct StateWatch {
  int last[kSessions] = {};
  std::map<int, std::vector<std::pair<int, int>>> chains;
};

void watch_states(Bench& bench, StateWatch& watch) {
  for (int s = 0; s < kSessions; s++) watch.last[s] = bench.model.sessions[s].state;
  bench.before_edge = [&bench, &watch]() {
    for (int s = 0; s < kSessions; s++) {
      int now = bench.model.sessions[s].state;
      if (now == watch.last[s]) continue;
      watch.chains[s].push_back({watch.last[s], now});
      watch.last[s] = now;
    }
  };
}

void check_state_records(Bench& bench, const StateWatch& watch, size_t from) {
  std::map<int, std::vector<std::pair<int, int>>> seen;
  for (size_t i = from; i < bench.host.exceptions.size(); i++) {
    const Host::Exception& e = bench.host.exceptions[i];
    if (e.code() == reg::kExcStateChange) seen[e.session()].push_back({e.aux() >> 4 & 15, e.aux() & 15});
  }
  for (int s = 0; s < kSessions; s++) {
    auto want = watch.chains.count(s) ? watch.chains.at(s) : std::vector<std::pair<int, int>>{};
    auto got = seen.count(s) ? seen.at(s) : std::vector<std::pair<int, int>>{};
    if (got == want) continue;
    std::string text, model_text;
    for (auto& [a, b] : got) text += std::string(" ") + state_name(a) + ">" + state_name(b);
    for (auto& [a, b] : want) model_text += std::string(" ") + state_name(a) + ">" + state_name(b);
    bench.fail("session %d STATE_CHANGE records:%s, model:%s", s, text.empty() ? " none" : text.c_str(),
               model_text.empty() ? " none" : model_text.c_str());
  }
}

uint64_t read64(Bench& bench, uint32_t lo_addr) {
  uint32_t lo = bench.counter(lo_addr);
  uint32_t hi = bench.counter(lo_addr + 4);
  return (uint64_t)hi << 32 | lo;
}

void expect_count(Bench& bench, const std::string& what, uint64_t got, uint64_t want) {
  if (got != want)
    bench.fail("counter %s is %llu, expected %llu", what.c_str(), (unsigned long long)got, (unsigned long long)want);
}

void send_broken(Bench& bench, const Bytes& bytes, bool bad = false) { bench.mac_rx.send(bytes, bad, 30, 1); }

}  // namespace

// Every counter of the register map after a run that gives each drop reason, result, frame kind
// and exception at least once. Expectations come from the model, the wire and the stimulus.
static void counter_census(Bench& bench) {
  bench.retry_limit = 2;
  WireCount wire;
  count_wire(bench, wire);
  uint64_t delivered = 0;
  count_deliveries(bench, delivered);
  bring_up(bench, {0, 1, 3, 4});
  StateWatch watch;
  for (const char* warning : {"Connection reset", "Previous segment", "Out-Of-Order", "Dup ACK", "retransmission",
                              "Zero ?[Ww]indow", "ACKed segment that wasn't captured", "Spurious", "Keep-Alive",
                              "Window full", "Window update"})
    bench.expect_warning(warning);
  Peer::Session& p0 = bench.peer.session(0);
  const SessionModel& m0 = bench.model.sessions[0];
  for (int s : {0, 1, 3, 4}) bench.peer.send_ack(s);
  bench.settle(100);
  // Records of the handshakes are already in, so the watch starts from the open sessions
  size_t exc_mark = bench.host.exceptions.size();
  watch_states(bench, watch);

  // Session 2 has a lookup entry but stays CLOSED
  bench.configure_session(2, bench.default_setup(2));
  bench.command(2, reg::kCmdInsert);

  // Order results on session 0
  run_order(bench, make_order(bench, 0, 0, 3));
  Strategy::Order aborted = make_order(bench, 0, 1, -1);
  aborted.abort_offset = 2;
  run_order(bench, aborted);
  run_order(bench, make_order(bench, 0, 2, -1));
  Strategy::Order short_packet = make_order(bench, 0, 0, 9);
  short_packet.beats = 5;
  run_order(bench, short_packet);
  Strategy::Order twice = make_order(bench, 0, 3, 2);
  twice.extra_commit_offset = 5;
  run_order(bench, twice);
  run_order(bench, make_order(bench, 2, 0, 3));

  // Parser drops, each frame aimed at session 0 and broken in one place
  auto base = [&](size_t payload) { return bench.peer.make_segment(0, kAck | kPsh, random_bytes(bench, payload)); };
  send_broken(bench, build_frame(base(40)), true);
  {
    Bytes runt = build_frame(base(0));
    runt.resize(50);
    send_broken(bench, runt);
  }
  {
    Bytes truncated = build_frame(base(100));
    truncated.resize(120);
    send_broken(bench, truncated);
  }
  {
    Frame f = base(40);
    f.dst_mac[5] ^= 1;
    send_broken(bench, build_frame(f));
  }
  {
    Frame f = base(40);
    f.ethertype = 0x86dd;
    send_broken(bench, build_frame(f));
  }
  {
    Frame f = base(40);
    f.vlan = true;
    f.tci = 5;
    send_broken(bench, build_frame(f));
  }
  {
    Frame f = base(40);
    f.ip_version = 6;
    send_broken(bench, build_frame(f));
  }
  {
    Frame f = base(40);
    f.ip_options = {1, 1, 1, 0};
    send_broken(bench, build_frame(f));
  }
  {
    Frame f = base(40);
    f.frag = 0x2000;
    send_broken(bench, build_frame(f));
  }
  {
    Bytes b = build_frame(base(40));
    b[14 + 10] ^= 0x5a;
    send_broken(bench, b);
  }
  {
    Frame f = base(40);
    f.protocol = 17;
    send_broken(bench, build_frame(f));
  }
  {
    Bytes b = build_frame(base(40));
    b[14 + 20 + 12] = (uint8_t)(4 << 4);
    send_broken(bench, b);
  }
  {
    Frame f = base(40);
    f.raw_options = {1, 1, 8, 40, 0, 0, 0, 0, 0, 0, 0, 0};
    send_broken(bench, build_frame(f));
  }
  {
    Bytes b = build_frame(base(40));
    b.back() ^= 0x01;
    send_broken(bench, b);
  }
  {
    Frame f = base(40);
    f.src_port = 9001;
    send_broken(bench, build_frame(f));
  }
  bench.settle(200);

  // Session engine drops on session 0, one at a time so every answer is its own frame
  auto hostile = [&](Frame f) {
    bench.peer.send_frame(0, f, 30);
    bench.settle(200);
  };
  {
    Frame stale = bench.peer.make_segment(0, kAck, {});
    stale.options.tsval = m0.ts_recent - 5;
    hostile(stale);
  }
  hostile(bench.peer.make_segment_at(0, p0.snd_nxt + 1000000, kAck | kPsh, random_bytes(bench, 20)));
  for (uint32_t k = 0; k < 3; k++)
    hostile(bench.peer.make_segment_at(0, p0.snd_nxt + 100 + 50 * k, kAck | kPsh, random_bytes(bench, 20)));
  hostile(bench.peer.make_segment_at(0, p0.snd_nxt + 100, kRst, {}));
  hostile(bench.peer.make_segment_at(0, p0.snd_nxt + 1000000, kRst, {}));
  hostile(bench.peer.make_segment(0, kSyn | kAck, {}));
  {
    Frame beyond = bench.peer.make_segment(0, kAck, {});
    beyond.ack = m0.snd_nxt + 1;
    hostile(beyond);
  }
  bench.peer.send_frame(2, bench.peer.make_segment(2, kAck, {}), 30);
  bench.peer.send_data(0, random_bytes(bench, 300), 100, 30);
  bench.settle(200);
  const uint64_t expected_dupacks = 3, expected_challenges = 2;

  // Fast retransmission: one order frame of session 0 is lost, the next three draw duplicate ACKs
  {
    bool lost = false;
    bench.peer.engine_filter = [&lost](int s, Frame& f) {
      if (s != 0 || lost || f.payload.empty()) return Peer::kPass;
      lost = true;
      return Peer::kDrop;
    };
    for (int k = 0; k < 4; k++) run_order(bench, make_order(bench, 0, 3, 3), 100);
    bench.settle(300);
    bench.peer.engine_filter = nullptr;
  }

  // WINDOW on session 1, then window probes while the window stays closed
  {
    Peer::Session& p1 = bench.peer.session(1);
    PeerConfig saved = p1.cfg;
    p1.cfg.window = 0;
    uint64_t frames_in = bench.mac_rx.frames;
    bench.peer.send_ack(1);
    bench.run_until([&] { return bench.mac_rx.frames > frames_in; }, 2000, "window update to enter");
    size_t index = bench.orders.size();
    bench.strategy.queue(make_order(bench, 1, 0, 3));
    bench.run_until([&] { return bench.orders.size() > index && bench.orders[index].result_seen; }, 3000,
                    "order into the closing window");
    uint64_t probes = wire.probe;
    bench.run_until([&] { return wire.probe >= probes + 2; }, 8 * (uint64_t)bench.rto_max * bench.tick_cycles,
                    "window probes");
    p1.cfg = saved;
    bench.peer.send_ack(1);
    bench.settle(200);
  }

  // CUT: an order on session 1 starts while an ACK of session 0 is on the wire
  uint64_t cuts = 0;
  for (int attempt = 0; attempt < 4 && cuts == 0; attempt++) {
    uint64_t aborted_before = wire.aborted;
    uint16_t port0 = m0.cfg.local_port;
    bench.peer.send_data(0, random_bytes(bench, 30), 30);
    bench.run_until(
        [&] {
          if (!bench.mac_tx.in_frame()) return false;
          const MacTx::TxFrame& f = bench.mac_tx.current();
          if (f.accept_cycles.size() != 5 || f.bytes.size() < 40) return false;
          uint16_t src = (uint16_t)(f.bytes[34] << 8 | f.bytes[35]);
          return src == port0;
        },
        20000, "ACK of session 0 on the wire");
    run_order(bench, make_order(bench, 1, 0, 3));
    bench.settle(200);
    cuts += wire.aborted - aborted_before;
    if (!cuts) printf("attempt %d: the ACK was not cut\n", attempt);
  }

  // STATE on session 3: an exact RST while its order frame is in flight, then REFUSED
  {
    uint64_t frames_in = bench.mac_rx.frames;
    bench.peer.send_frame(3, bench.peer.make_segment(3, kRst, {}));
    bench.run_until([&] { return bench.mac_rx.frames > frames_in; }, 2000, "RST to enter");
    size_t index = bench.orders.size();
    bench.strategy.queue(make_order(bench, 3, 0, 3));
    bench.run_until([&] { return bench.orders.size() > index && bench.orders[index].result_seen; }, 3000,
                    "order meeting the RST");
    bench.peer.session(3).state = Peer::kClosed;
    bench.settle(100);
    run_order(bench, make_order(bench, 3, 1, 3));
  }

  // RETRY_LIMIT on session 4: the peer hears nothing after one order
  {
    bench.peer.engine_filter = [](int s, Frame&) { return s == 4 ? Peer::kDrop : Peer::kPass; };
    run_order(bench, make_order(bench, 4, 0, 3), 10);
    uint32_t una = bench.model.sessions[4].snd_una;
    bench.expected_rst[4].push_back(bench.model.sessions[4].snd_nxt);
    size_t mark = bench.host.exceptions.size();
    bench.run_until([&] { return bench.expected_rst[4].empty(); },
                    (uint64_t)(bench.rto_init + 3 * bench.rto_max) * bench.tick_cycles * 2, "RST at the retry limit");
    bench.model.timeout_close(4);
    bench.settle(100);
    bench.peer.engine_filter = nullptr;
    bench.peer.session(4).state = Peer::kClosed;
    int limits = 0;
    for (size_t i = mark; i < bench.host.exceptions.size(); i++) {
      const Host::Exception& e = bench.host.exceptions[i];
      if (e.code() != reg::kExcRetryLimit) continue;
      limits++;
      if (e.session() != 4 || e.aux() != 0 || e.data() != una)
        bench.fail("RETRY_LIMIT record session %d aux %d data %u, expected session 4, 0 and SND.UNA %u", e.session(),
                   e.aux(), e.data(), una);
    }
    if (limits != 1) bench.fail("%d RETRY_LIMIT records, expected one", limits);
  }

  // FIN: session 0 closes and waits out TIME-WAIT
  bench.command(0, reg::kCmdClose);
  bench.run_until([&] { return m0.state == kTimeWait; }, 20000, "TIME-WAIT on session 0");
  wait_state(bench, 0, kClosed, bench.time_wait_ts * bench.ts_div * bench.tick_cycles + 5000, "TIME-WAIT to end");
  bench.model.timeout_close(0);
  bench.peer.session(0).state = Peer::kClosed;
  bench.settle(300);

  // Drop counters, each reason at least once
  for (int reason = 1; reason < kDropReasons; reason++)
    if (bench.model.drop_counts[reason] == 0) bench.fail("the run gave no %s drop", drop_name(reason));
  check_drop_counters(bench, "census");

  // Results, counted from the model's predictions
  uint64_t by_code[7] = {};
  for (const Bench::PendingOrder& o : bench.orders)
    if (o.predicted_valid) by_code[o.predicted.result]++;
  for (int code = 0; code < 7; code++) {
    if (!by_code[code]) bench.fail("the run gave no %s result", result_name(code));
    expect_count(bench, std::string("RESULT[") + result_name(code) + "]",
                 bench.counter(reg::kResultBase + 4u * (uint32_t)code), by_code[code]);
  }

  // Frame kinds
  uint64_t fast = 0, rto = 0, good_orders = 0, poisoned = 0;
  for (const Bench::Retransmission& r : bench.retransmissions) (r.fast ? fast : rto)++;
  for (const Bench::PendingOrder& o : bench.orders)
    if (o.frame_seen) (o.predicted.result == kSent ? good_orders : poisoned)++;
  uint64_t kind[kKinds];
  for (int k = 0; k < kKinds; k++) kind[k] = bench.counter(reg::kTxKindBase + 4u * (uint32_t)k);
  expect_count(bench, "TX_KIND[ORDER]", kind[kOrderKind], good_orders);
  expect_count(bench, "TX_KIND[RTX_FAST]", kind[kRtxFast], fast);
  expect_count(bench, "TX_KIND[RTX_RTO]", kind[kRtxRto], rto);
  expect_count(bench, "TX_KIND[ORDER + RTX]", kind[kOrderKind] + kind[kRtxFast] + kind[kRtxRto], wire.data);
  expect_count(bench, "TX_KIND[DUPACK]", kind[kDupack], expected_dupacks);
  expect_count(bench, "TX_KIND[CHALLENGE]", kind[kChallenge], expected_challenges);
  expect_count(bench, "TX_KIND[PROBE]", kind[kProbe], wire.probe);
  expect_count(bench, "TX_KIND[ACK]", kind[kAckKind], wire.pure - expected_dupacks - expected_challenges - wire.probe);
  expect_count(bench, "TX_KIND[RST]", kind[kRstKind], wire.rst);
  expect_count(bench, "TX_KIND[SYN]", kind[kSynKind], wire.syn);
  expect_count(bench, "TX_KIND[FIN]", kind[kFinKind], wire.fin);
  expect_count(bench, "TX_KIND[POISON]", kind[kPoison], poisoned);
  expect_count(bench, "TX_KIND[CUT]", kind[kCut], wire.aborted - poisoned);
  const char* kind_names[kKinds] = {"ORDER", "RTX_FAST", "RTX_RTO", "ACK", "DUPACK", "CHALLENGE",
                                    "RST", "SYN", "FIN", "PROBE", "CUT", "POISON"};
  for (int k = 0; k < kKinds; k++)
    if (!kind[k]) bench.fail("the run sent no %s frame", kind_names[k]);

  // Frame counters, read low half first
  uint64_t parsed = bench.rx_frames_offered;
  for (int reason = 1; reason <= kDropNoSession; reason++) parsed -= bench.model.drop_counts[reason];
  expect_count(bench, "TX_FRAMES", read64(bench, reg::kTxFramesLo), wire.all);
  expect_count(bench, "RX_FRAMES", read64(bench, reg::kRxFramesLo), parsed);
  expect_count(bench, "RX_DELIVERED", bench.counter(reg::kRxDelivered), delivered);
  expect_count(bench, "EXC_DROPPED", bench.host.read(reg::kExcDropped), 0);

  // Reading clears nothing
  std::vector<uint32_t> addresses = {reg::kTxFramesLo, reg::kRxFramesLo, reg::kRxDelivered};
  for (int reason = 1; reason < kDropReasons; reason++) addresses.push_back(reg::kDropBase + 4u * (uint32_t)reason);
  for (int k = 0; k < kKinds; k++) addresses.push_back(reg::kTxKindBase + 4u * (uint32_t)k);
  for (int code = 0; code < 7; code++) addresses.push_back(reg::kResultBase + 4u * (uint32_t)code);
  std::vector<uint32_t> first;
  for (uint32_t a : addresses) first.push_back(bench.counter(a));
  for (size_t i = 0; i < addresses.size(); i++) {
    uint32_t again = bench.counter(addresses[i]);
    if (again != first[i]) bench.fail("counter 0x%03x read %u, then %u with no traffic", addresses[i], first[i], again);
  }
  printf("census: %llu frames out (%llu cut or poisoned, %llu probes), %llu in, %llu delivered, %zu orders\n",
         (unsigned long long)wire.all, (unsigned long long)wire.aborted, (unsigned long long)wire.probe,
         (unsigned long long)bench.rx_frames_offered, (unsigned long long)delivered, bench.orders.size());

  bench.before_edge = nullptr;
  check_state_records(bench, watch, exc_mark);
  bench.finish();
}

namespace {
struct Register {
  Register() { register_test("counter_census", counter_census); }
} registration;
}  // namespace
