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

  // Session 2 has a lookup entry but stays CLOSED, and OPEN is refused on an open session
  bench.configure_session(2, bench.default_setup(2));
  bench.command(2, reg::kCmdInsert);
  bench.command(1, reg::kCmdOpen);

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
  std::set<int> codes;
  for (size_t i = exc_mark; i < bench.host.exceptions.size(); i++) codes.insert(bench.host.exceptions[i].code());
  for (int code : {reg::kExcStateChange, reg::kExcPeerRst, reg::kExcRetryLimit, reg::kExcDeadline,
                   reg::kExcLateStrobe, reg::kExcCmdRefused, reg::kExcOrderLength})
    if (!codes.count(code)) bench.fail("the run raised no exception record of code %d", code);
  bench.finish();
}

namespace {

struct Record {
  int code, session, aux;
  uint32_t data;
  bool operator==(const Record& o) const {
    return code == o.code && session == o.session && aux == o.aux && data == o.data;
  }
};

std::vector<Record> records_since(Bench& bench, size_t from) {
  std::vector<Record> got;
  for (size_t i = from; i < bench.host.exceptions.size(); i++) {
    const Host::Exception& e = bench.host.exceptions[i];
    got.push_back({e.code(), e.session(), e.aux(), e.data()});
  }
  return got;
}

// Takes a record the model expected out of the end-of-test tally, because the engine dropped it
void forget_record(Bench& bench, const Record& r) {
  bench.expected_exceptions[r.code]--;
  if (r.code != reg::kExcLateStrobe) return;
  auto it = bench.expected_late_records.find({r.session, r.aux, r.data});
  if (it != bench.expected_late_records.end()) bench.expected_late_records.erase(it);
}

}  // namespace

// The exception stream held off while every source raises records of its own kinds. The first
// 138 raised must come out in order once the host takes records again, the rest are counted, and
// no source waits: orders, peer data and a peer RST are handled while the queues are full.
static void exc_hold_mix(Bench& bench) {
  bring_up(bench, {0, 1, 2, 3});
  bench.expect_warning("Connection reset");
  bench.settle(200);
  size_t mark = bench.host.exceptions.size();
  bench.host.exc_ready_permille = 0;

  // One record per step, each raised well after the one before
  std::vector<Record> raised;
  uint32_t isn = 0x5eed0000u;
  auto step = [&](int k) {
    switch (k % 5) {
      case 0: {
        bench.host.write(reg::kSession, 0);
        bench.host.write(reg::kIsn, ++isn);
        bench.command(0, reg::kCmdOpen);
        raised.push_back({reg::kExcCmdRefused, 0, reg::kCmdOpen << 4 | reg::kRefuseState, isn});
        break;
      }
      case 1: {
        Strategy::Order order = make_order(bench, 1, 3, 2);
        order.extra_commit_offset = 5;
        const Bench::PendingOrder& o = run_order(bench, order, 20);
        raised.push_back({reg::kExcLateStrobe, 1, 0, o.seq});
        break;
      }
      case 2: {
        const Bench::PendingOrder& o = run_order(bench, make_order(bench, 2, 1, -1), 20);
        raised.push_back({reg::kExcDeadline, 2, 0, o.seq});
        break;
      }
      case 3: {
        Strategy::Order order = make_order(bench, 1, 0, -1);
        order.beats = 5;
        run_order(bench, order, 20);
        raised.push_back({reg::kExcOrderLength, 1, 0, 5});
        break;
      }
      default: {
        Strategy::Order order = make_order(bench, 3, 0, 2);
        uint8_t mask = (uint8_t)(1 + k % 255);
        order.late.push_back({8, 2, mask, 0x1122334455667788ull});
        run_order(bench, order, 20);
        raised.push_back({reg::kExcLateStrobe, 3, 2, late_field_data(2, mask)});
        break;
      }
    }
  };
  const int steps = 150;
  for (int k = 0; k < steps; k++) step(k);

  // Sources keep going with both queues full
  const Bench::PendingOrder& held_order = run_order(bench, make_order(bench, 0, 0, 3));
  if (held_order.predicted.result != kSent)
    bench.fail("order with the exception stream held ended %s", result_name(held_order.predicted.result));
  bench.peer.send_data(0, random_bytes(bench, 200), 100);
  uint32_t rst_seq = bench.peer.session(3).snd_nxt;
  bench.peer.send_frame(3, bench.peer.make_segment(3, kRst, {}));
  bench.peer.session(3).state = Peer::kClosed;
  bench.settle(200);
  raised.push_back({reg::kExcStateChange, 3, kEstablished << 4 | kClosed, 0});
  raised.push_back({reg::kExcPeerRst, 3, 0, rst_seq});
  for (int s : {0, 3}) bench.check_session(s, "exception stream held");
  if (bench.host.exceptions.size() != mark) bench.fail("a record came out while m_exc_tready was low");

  uint32_t dropped = bench.host.read(reg::kExcDropped);
  uint32_t dropped_again = bench.host.read(reg::kExcDropped);
  bench.host.exc_ready_permille = 1000;
  bench.run(400);
  std::vector<Record> got = records_since(bench, mark);
  const size_t capacity = 138;
  printf("%zu records raised while held, %zu delivered after release, EXC_DROPPED %u\n", raised.size(), got.size(),
         dropped);
  if (dropped_again != dropped) bench.fail("EXC_DROPPED read %u, then %u", dropped, dropped_again);
  if (got.size() != capacity) bench.fail("%zu records held, the queues hold %zu", got.size(), capacity);
  if (dropped != raised.size() - capacity)
    bench.fail("EXC_DROPPED %u, expected %zu of %zu raised", dropped, raised.size() - capacity, raised.size());
  for (size_t i = 0; i < std::min(got.size(), raised.size()); i++)
    if (!(got[i] == raised[i])) {
      bench.fail("record %zu after release: code %d session %d aux 0x%04x data 0x%08x, raised %zuth was code %d "
                 "session %d aux 0x%04x data 0x%08x",
                 i, got[i].code, got[i].session, got[i].aux, got[i].data, i, raised[i].code, raised[i].session,
                 raised[i].aux, raised[i].data);
      break;
    }
  for (size_t i = std::min(capacity, raised.size()); i < raised.size(); i++) forget_record(bench, raised[i]);

  // Records flow again, and the count stays until reset
  raised.clear();
  size_t again = bench.host.exceptions.size();
  for (int k = 0; k < 4; k++) step(k);
  bench.run(200);
  std::vector<Record> after = records_since(bench, again);
  if (after.size() != raised.size() || !std::equal(after.begin(), after.end(), raised.begin()))
    bench.fail("%zu records after the release, expected the %zu raised", after.size(), raised.size());
  if (bench.host.read(reg::kExcDropped) != dropped)
    bench.fail("EXC_DROPPED changed to %u with the stream open", bench.host.read(reg::kExcDropped));
  for (int s = 0; s < 4; s++) bench.check_session(s, "after the release");

  bench.finish();
}

// Two records raised at once into the last free entry of the held queues: exactly one is kept
// and one is counted. A refused command's CMD_REFUSED and a refused order's LATE_STROBE are raised
// at offsets that sweep across each other, so in some rounds they come in one cycle.
static void exc_hold_tie(Bench& bench) {
  const size_t capacity = 138;
  const int filled = (int)capacity - 1;
  std::vector<char> kept;
  for (int delay = 0; delay < 24; delay++) {
    bench.reset(4);
    bench.host.exc_ready_permille = 0;
    size_t from = bench.host.exceptions.size();
    for (int k = 0; k < filled; k++) bench.command(k % kSessions, 0xf);
    bench.host.write(reg::kSession, 5);

    // The command is written first and the order starts `delay` cycles later, then commits
    Strategy::Order order = make_order(bench, 7, 0, 1);
    order.delay = delay;
    Host::Access write{true, reg::kCommand, 0xe};
    bench.host.issue(&write);
    bench.strategy.queue(order);
    bench.run_until([&] { return write.done && bench.strategy.idle(); }, 400, "command and refused order");
    bench.run(100);
    uint32_t status = bench.host.read(reg::kCmdStatus);
    if (reg::status_refuse(status) != reg::kRefuseOpcode)
      bench.fail("delay %d: CMD_STATUS 0x%08x after opcode 14", delay, status);
    uint32_t lost = bench.host.read(reg::kExcDropped);
    bench.host.exc_ready_permille = 1000;
    bench.run(300);
    std::vector<Record> out = records_since(bench, from);
    int commands = 0, late = 0;
    for (const Record& r : out) (r.code == reg::kExcCmdRefused ? commands : late) += 1;
    bool cmd_kept = commands == filled + 1 && late == 0;
    bool late_kept = commands == filled && late == 1;
    if (lost != 1 || out.size() != capacity || !(cmd_kept || late_kept))
      bench.fail("delay %d: %zu records out (%d CMD_REFUSED, %d LATE_STROBE), EXC_DROPPED %u, expected %zu and 1",
                 delay, out.size(), commands, late, lost, capacity);
    kept.push_back(late_kept ? 'L' : cmd_kept ? 'C' : '?');

    // The raw command is not in the bench's tally, the refused order's LATE_STROBE is
    if (cmd_kept) {
      bench.expected_exceptions[reg::kExcCmdRefused]++;
      forget_record(bench, {reg::kExcLateStrobe, 7, 0, bench.orders.back().result_seq});
    }
  }
  std::string pattern(kept.begin(), kept.end());
  printf("kept record by start delay of the refused order after the command: %s\n", pattern.c_str());
  // A later order can only move its record later, so the kept record changes at most once
  size_t changes = 0;
  for (size_t i = 1; i < pattern.size(); i++) changes += pattern[i] != pattern[i - 1];
  if (changes > 1) bench.fail("the kept record changes %zu times across the sweep", changes);

  // The engine still carries a connection afterwards
  bring_up(bench, {0});
  run_order(bench, make_order(bench, 0, 0, 3));
  bench.finish();
}

namespace {

// Hostile segments a blind attacker can aim at a session
enum Attack { kRstInWindow, kRstOutside, kSynInWindow, kSynOutside, kDataOutside, kDataAhead, kDataBadAck, kOldAck,
              kStaleTs, kAttacks };

const char* attack_name(int a) {
  static const char* names[] = {"RST in window",   "RST outside",  "SYN in window", "SYN outside", "data outside",
                                "data ahead",      "data bad ACK", "old ACK",       "stale TSval"};
  return names[a];
}

bool draws_challenge(int a) { return a == kRstInWindow || a == kSynInWindow || a == kOldAck; }

}  // namespace

// RFC 5961 sections 3 to 5 at line rate: blind RSTs, SYNs and data with in-window and
// out-of-window numbers on all 32 sessions, mixed with the peers' own data and a stream of orders.
// Challenge ACKs share one CHACK budget across sessions, and legitimate traffic keeps its figures.
static void hostile_flood(Bench& bench) {
  bench.chack = 12;
  bench.reset(8);
  bench.configure_global();
  for (int s = 0; s < kSessions; s++) bench.open_session(s, bench.default_setup(s));
  bench.settle(100);
  for (const char* warning : {"Connection reset", "Previous segment", "Out-Of-Order", "Dup ACK", "retransmission",
                              "ACKed segment that wasn't captured", "Spurious", "Window update", "Keep-Alive",
                              "Unseen segment", "reused ports", "out-of-order segment"})
    bench.expect_warning(warning);
  for (int s = 0; s < kSessions; s++) bench.peer.send_ack(s);
  bench.settle(200);

  // First payload byte to the strategy, for the peers' own segments only
  Measure& latency = bench.measure("rx_first_byte_cycles", 4);
  std::map<int, std::deque<uint64_t>> entered;
  bench.mac_rx.on_beat = [&](const MacRx::RxFrame& frame, int beat, uint64_t cycle) {
    if (frame.tag != 2) return;
    Frame f;
    if (!parse_frame(frame.bytes, f).empty() || f.payload.empty()) return;
    if (beat != (int)(f.header_bytes / 8)) return;
    for (int s = 0; s < kSessions; s++)
      if (bench.model.sessions[s].cfg.local_port == f.dst_port) entered[s].push_back(cycle);
  };
  bench.strategy.on_data_beat = [&](int s, uint64_t cycle, int) {
    if (bench.strategy.open_first[s] != cycle) return;
    if (entered[s].empty()) {
      bench.fail("session %d: strategy data beat with no peer segment entered", s);
      return;
    }
    latency.add((int64_t)(cycle - entered[s].front()));
    entered[s].pop_front();
  };

  // MAC transmit activity per cycle, to find the orders that started on an idle link
  std::vector<uint8_t> tx_valid;
  bench.after_eval = [&]() {
    if (tx_valid.size() <= bench.cycle) tx_valid.resize(bench.cycle + 1, 0);
    tx_valid[bench.cycle] = bench.top->m_mac_tx_tvalid;
  };

  auto send_legit = [&](int s, size_t size) {
    Peer::Session& p = bench.peer.session(s);
    Bytes chunk = random_bytes(bench, size);
    Frame f = bench.peer.make_segment(s, kAck | kPsh, chunk);
    p.sent[p.snd_nxt] = chunk;
    p.sent_stream.insert(p.sent_stream.end(), chunk.begin(), chunk.end());
    p.snd_nxt += (uint32_t)size;
    bench.mac_rx.send(build_frame(f), false, 14, 2);
  };
  int attacks[kAttacks] = {};
  auto send_attack = [&](int s, int a) {
    Peer::Session& p = bench.peer.session(s);
    const SessionModel& m = bench.model.sessions[s];
    uint32_t near = 1 + bench.rng() % 2000;
    uint32_t far = 0x40000000u + bench.rng() % 0x10000000u;
    Frame f;
    switch (a) {
      case kRstInWindow: f = bench.peer.make_segment_at(s, p.snd_nxt + near, kRst, {}); break;
      case kRstOutside: f = bench.peer.make_segment_at(s, p.snd_nxt + far, kRst, {}); break;
      case kSynInWindow: f = bench.peer.make_segment_at(s, p.snd_nxt + near, kSyn, {}); break;
      case kSynOutside: f = bench.peer.make_segment_at(s, p.snd_nxt - far, kSyn, {}); break;
      case kDataOutside: f = bench.peer.make_segment_at(s, p.snd_nxt + far, kAck | kPsh, random_bytes(bench, 6)); break;
      case kDataAhead: f = bench.peer.make_segment_at(s, p.snd_nxt + near, kAck | kPsh, random_bytes(bench, 6)); break;
      case kDataBadAck:
        f = bench.peer.make_segment_at(s, p.snd_nxt + near, kAck | kPsh, random_bytes(bench, 6));
        f.ack = m.snd_nxt + far;
        break;
      case kOldAck:
        f = bench.peer.make_segment(s, kAck, {});
        f.ack = m.snd_una - m.max_snd_wnd - near;
        break;
      default:
        f = bench.peer.make_segment(s, kAck, {});
        f.options.tsval = m.ts_recent - near;
        break;
    }
    attacks[a]++;
    bench.peer.send_frame(s, f, 14);
  };

  // The flood: one frame per session per round, half of them hostile. The first round puts a
  // challenge on 16 different sessions, more than CHACK, so the budget runs out on distinct sessions.
  const int rounds = 24;
  const uint64_t ts_cycles = bench.ts_div * bench.tick_cycles;
  bench.run_until([&] { uint32_t phase = ts_now(bench) % 1000; return phase >= 20 && phase < 150; }, 1100 * ts_cycles,
                  "start of a block of 1,000 TSval ticks");
  uint32_t block = ts_now(bench) / 1000;
  uint64_t challenge_before = bench.counter(reg::kTxKindBase + 4u * kChallenge);
  size_t index_before = bench.orders.size();

  // Orders on sessions 0 to 29 while the flood runs
  const int order_count = 80;
  for (int k = 0; k < order_count; k++) {
    Strategy::Order order = make_order(bench, (int)(bench.rng() % 30), (int)(bench.rng() % 4), 3);
    order.delay = 120 + (int)(bench.rng() % 120);
    bench.strategy.queue(order);
  }

  int challenges = 0;
  for (int round = 0; round < rounds; round++) {
    for (int s = 0; s < kSessions; s++) {
      if (s >= 30 && round > rounds / 2) continue;
      if (s >= 30 && round == rounds / 2) {
        bench.peer.send_frame(s, bench.peer.make_segment(s, kRst, {}), 14);
        bench.peer.session(s).state = Peer::kClosed;
        continue;
      }
      bool hostile = round == 0 ? s % 2 == 1 : (bench.rng() % 2) == 0;
      if (!hostile) {
        send_legit(s, 1 + bench.rng() % 8);
        continue;
      }
      int a = round == 0 ? (s / 2 % 3 == 0 ? kRstInWindow : s / 2 % 3 == 1 ? kSynInWindow : kOldAck)
                         : (int)(bench.rng() % kAttacks);
      challenges += draws_challenge(a);
      send_attack(s, a);
    }
  }

  // RX_FRAMES polled throughout: a frame counted in the cycle of a read must show in the next one
  uint32_t last_count = bench.counter(reg::kRxFramesLo);
  int polls = 0;
  while (!bench.mac_rx.idle()) {
    uint32_t now = bench.counter(reg::kRxFramesLo);
    if (now < last_count) bench.fail("RX_FRAMES_LO went back from %u to %u", last_count, now);
    last_count = now;
    polls++;
  }
  uint32_t block_end = ts_now(bench) / 1000;
  bench.run_until([&] { return bench.strategy.idle(); }, 40000, "orders to finish");
  bench.settle(400);
  uint64_t challenge_frames = bench.counter(reg::kTxKindBase + 4u * kChallenge) - challenge_before;
  printf("flood: %d rounds, %d challenge triggers, %llu challenge ACKs, CHACK %u, %d RX_FRAMES polls\n", rounds,
         challenges, (unsigned long long)challenge_frames, bench.chack, polls);
  for (int a = 0; a < kAttacks; a++) printf("  %-14s %d\n", attack_name(a), attacks[a]);
  if (block_end != block) bench.fail("the flood crossed into the next block of 1,000 TSval ticks");
  if (challenge_frames != std::min<uint64_t>((uint64_t)challenges, bench.chack))
    bench.fail("%llu challenge ACKs for %d challenges in one block, CHACK %u", (unsigned long long)challenge_frames,
               challenges, bench.chack);

  // Every order SENT, every legitimate byte good, no frame lost by the parser
  int sent = 0;
  for (size_t i = index_before; i < bench.orders.size(); i++)
    sent += bench.orders[i].predicted_valid && bench.orders[i].predicted.result == kSent;
  if (sent != order_count) bench.fail("%d of %d orders SENT during the flood", sent, order_count);
  int64_t idle_start = 0, busy_start = 0;
  for (size_t i = index_before; i < bench.orders.size(); i++) {
    const Bench::PendingOrder& o = bench.orders[i];
    uint64_t t = o.run.start_cycle;
    int64_t wire = (int64_t)(o.first_valid - t);
    if (t + 1 < tx_valid.size() && !tx_valid[t] && !tx_valid[t + 1]) {
      bench.measure("start_to_wire_idle_cycles", 2).add(wire);
      idle_start++;
    } else {
      busy_start = std::max(busy_start, wire);
    }
  }
  printf("orders: %lld started on an idle link, worst start to wire behind a frame %lld cycles\n",
         (long long)idle_start, (long long)busy_start);
  for (int reason = 1; reason <= kDropNoSession; reason++)
    if (bench.model.drop_counts[reason]) bench.fail("model drops %s frames, the flood sends none", drop_name(reason));
  check_drop_counters(bench, "flood");
  for (int s = 0; s < 30; s++) {
    const Peer::Session& p = bench.peer.session(s);
    if (bench.strategy.good_stream[s] != p.sent_stream)
      bench.fail("session %d: %zu good bytes of the %zu the peer sent", s, bench.strategy.good_stream[s].size(),
                 p.sent_stream.size());
  }
  for (int s = 0; s < kSessions; s++)
    if (!entered[s].empty()) bench.fail("session %d: %zu peer segments never reached the strategy", s, entered[s].size());

  // A later block answers challenges below the limit in full, one per session
  bench.run_until([&] { return ts_now(bench) / 1000 != block_end; }, 1100 * bench.ts_div * bench.tick_cycles,
                  "next block");
  align_ts_block(bench);
  challenge_before = bench.counter(reg::kTxKindBase + 4u * kChallenge);
  const int spread = 8;
  for (int s = 0; s < spread; s++) {
    send_attack(s * 3, kRstInWindow);
    bench.run(100);
  }
  bench.settle(300);
  challenge_frames = bench.counter(reg::kTxKindBase + 4u * kChallenge) - challenge_before;
  printf("next block: %llu challenge ACKs for %d in-window RSTs on %d sessions\n",
         (unsigned long long)challenge_frames, spread, spread);
  if (challenge_frames != (uint64_t)spread)
    bench.fail("%llu challenge ACKs for %d RSTs under the limit", (unsigned long long)challenge_frames, spread);

  bench.mac_rx.on_beat = nullptr;
  bench.strategy.on_data_beat = nullptr;
  bench.after_eval = nullptr;
  bench.finish();
}

namespace {
struct Register {
  Register() {
    register_test("counter_census", counter_census);
    register_test("exc_hold_mix", exc_hold_mix);
    register_test("exc_hold_tie", exc_hold_tie);
    register_test("hostile_flood", hostile_flood);
  }
} registration;
}  // namespace
