// Transmit arbitration: the starvation guard and an order start behind a lower-class frame
#include "common.h"

using namespace model;

static uint32_t seq_of(const Bytes& b) {
  return (uint32_t)b[38] << 24 | b[39] << 16 | b[40] << 8 | b[41];
}

static void starve_guard(Bench& bench) {
  bring_up(bench, {0, 1});
  bench.expect_warning("Previous segment");
  bench.expect_warning("ACKed segment that wasn't captured");
  bench.expect_warning("Out-Of-Order");
  bench.expect_warning("Dup ACK");
  bench.expect_warning("retransmission");
  bench.peer.send_ack(0);
  bench.peer.send_ack(1);
  bench.settle(50);

  // Session 1 loses its first of four segments, so the peer's duplicate ACKs arrive while
  // session 0 keeps the order channel busy
  uint32_t lost = bench.model.sessions[1].snd_nxt;
  bench.peer.engine_filter = [lost, n = 0](int s, Frame& f) mutable {
    return (s == 1 && !f.payload.empty() && f.seq == lost && n++ == 0) ? Peer::kDrop : Peer::kPass;
  };
  for (int k = 0; k < 4; k++) bench.strategy.queue(make_order(bench, 1, 0, 3));
  const int stream = 160;
  for (int k = 0; k < stream; k++) bench.strategy.queue(make_order(bench, 0, (int)(bench.rng() % 4), 3));
  size_t rtx_before = bench.retransmissions.size();
  uint64_t frames_cut = bench.mac_tx.aborted_frames;

  // Peer data on session 1 in the middle of the stream: its ACK must not wait for the end
  bench.run(1500);
  bench.peer.send_data(1, random_bytes(bench, 40), 40);
  bench.run_until([&] { return bench.mac_rx.idle(); }, 500, "peer data to enter");
  uint64_t data_in = bench.cycle;
  uint32_t data_end = bench.peer.session(1).snd_nxt;
  bench.run_until([&] { return seq_ge(bench.peer.session(1).last_ack_from_engine, data_end); }, 20000,
                  "ACK of the peer data");
  int64_t ack_wait = (int64_t)(bench.cycle - data_in);
  bool stream_running = !bench.strategy.idle();

  bench.run_until([&] { return bench.retransmissions.size() > rtx_before; }, 20000, "fast retransmission");
  const Bench::Retransmission rtx = bench.retransmissions[rtx_before];
  int64_t rtx_wait = (int64_t)(rtx.cycle - bench.fast_owed_cycle[1]);
  bool rtx_in_stream = !bench.strategy.idle();
  bench.run_until([&] { return bench.strategy.idle(); }, 40000, "order stream to end");
  bench.settle(200);
  bench.peer.engine_filter = nullptr;

  if (rtx.session != 1 || rtx.seq != lost || !rtx.fast)
    bench.fail("first retransmission session %d SEQ %u %s, expected the fast one of SEQ %u", rtx.session, rtx.seq,
               rtx.fast ? "fast" : "RTO", lost);
  if (!rtx_in_stream) bench.fail("the fast retransmission went out only after the order stream ended");
  if (!stream_running) bench.fail("the ACK went out only after the order stream ended");
  if (bench.mac_tx.aborted_frames != frames_cut) bench.fail("%llu frames cut or poisoned during the stream",
                                                            (unsigned long long)(bench.mac_tx.aborted_frames - frames_cut));
  int64_t order_frame = frame_cycles(66 + 88);
  bench.measure("fast_retransmit_behind_orders_cycles", 16 + 2 * order_frame).add(rtx_wait);
  int64_t delack = (int64_t)bench.delack * (int64_t)bench.tick_cycles;
  bench.measure("ack_behind_orders_cycles", delack + 64 + 256 + 2 * order_frame + 40).add(ack_wait);
  int sent = 0;
  for (const Bench::PendingOrder& o : bench.orders) sent += o.predicted.result == kSent;
  if (sent != stream + 4) bench.fail("%d of %d orders SENT", sent, stream + 4);
  bench.check_session(0, "after the stream");
  bench.check_session(1, "after the stream");
  bench.finish();
}

// Start to wire when the start meets a control frame, an RTO and a fast retransmission
static void start_behind(Bench& bench) {
  bring_up(bench, {0, 1}, [](int s, SessionSetup& setup) {
    if (s == 1) setup.engine.msg_len[3] = 1024;
  });
  bench.expect_warning("Previous segment");
  bench.expect_warning("ACKed segment that wasn't captured");
  bench.expect_warning("Out-Of-Order");
  bench.expect_warning("Dup ACK");
  bench.expect_warning("retransmission");
  bench.peer.send_ack(0);
  bench.peer.send_ack(1);
  bench.settle(50);

  std::vector<MacTx::TxFrame> cut_frames;
  auto forward = bench.mac_tx.on_frame;
  bench.mac_tx.on_frame = [&cut_frames, forward](const MacTx::TxFrame& f) {
    if (f.aborted) cut_frames.push_back(f);
    forward(f);
  };

  // Queues an order on session 0 once the frame picked by `match` has six beats on the wire
  auto start_on = [&](const char* what, const std::function<bool(const Bytes&)>& match) {
    bench.run_until(
        [&] {
          if (!bench.mac_tx.in_frame()) return false;
          const MacTx::TxFrame& f = bench.mac_tx.current();
          return f.accept_cycles.size() == 6 && match(f.bytes);
        },
        60000, what);
    size_t cuts = cut_frames.size();
    size_t index = bench.orders.size();
    bench.strategy.queue(make_order(bench, 0, 0, 3));
    bench.run_until([&] { return bench.orders.size() > index && bench.orders[index].result_seen; }, 3000,
                    "order behind the frame");
    const Bench::PendingOrder& o = bench.orders[index];
    if (o.predicted.result != kSent) bench.fail("%s: order ended %s", what, result_name(o.predicted.result));
    int64_t wire = (int64_t)(o.first_valid - o.run.start_cycle);
    if (cut_frames.size() != cuts + 1) {
      bench.fail("%s: the frame in flight was not cut (%zu cut frames)", what, cut_frames.size() - cuts);
      printf("MEASURE start_behind %s: start to wire %lld cycles, no cut\n", what, (long long)wire);
      return;
    }
    const MacTx::TxFrame& cut = cut_frames.back();
    uint64_t cut_beat = cut.accept_cycles.back();
    int after_start = 0;
    for (uint64_t c : cut.accept_cycles) after_start += c > o.run.start_cycle;
    int64_t follow = (int64_t)o.first_valid - (int64_t)cut_beat;
    printf("MEASURE start_behind %s: start to wire %lld cycles, cut frame %zu beats (%d after the start cycle), "
           "order beat 0 presented %lld cycles after the cut beat was taken\n",
           what, (long long)wire, cut.accept_cycles.size(), after_start, (long long)follow);
    if (follow != 1) bench.fail("%s: order beat 0 presented %lld cycles after the cut beat", what, (long long)follow);
    // The cut beat comes right behind the beat on the bus, so after the start cycle at most that
    // beat, if it was not yet taken, and the cut beat go out
    if (after_start > 2)
      bench.fail("%s: %d beats of the cut frame taken after the start cycle, expected at most the beat on the "
                 "bus and the cut beat", what, after_start);
  };

  // Control frame: the delayed ACK of peer data on session 1
  bench.peer.send_data(1, random_bytes(bench, 40), 40);
  uint16_t port1 = bench.model.sessions[1].cfg.local_port;
  start_on("control frame", [port1](const Bytes& b) {
    return (uint16_t)(b[34] << 8 | b[35]) == port1 && (uint16_t)(b[16] << 8 | b[17]) <= 52 + 12;
  });
  bench.settle(200);
  if (bench.peer.session(1).last_ack_from_engine != bench.peer.session(1).snd_nxt)
    bench.fail("the cut ACK was not sent again");

  // RTO retransmission of a lost 1,024-byte segment
  uint32_t lost = bench.model.sessions[1].snd_nxt;
  bench.peer.engine_filter = [lost, n = 0](int s, Frame& f) mutable {
    return (s == 1 && !f.payload.empty() && f.seq == lost && n++ == 0) ? Peer::kDrop : Peer::kPass;
  };
  run_order(bench, make_order(bench, 1, 3, 4), 5);
  start_on("RTO retransmission", [lost](const Bytes& b) { return seq_of(b) == lost; });
  bench.settle(300);
  if (bench.model.sessions[1].snd_una != bench.model.sessions[1].snd_nxt)
    bench.fail("the cut RTO retransmission was not sent again");

  // Fast retransmission: four segments, the first lost
  lost = bench.model.sessions[1].snd_nxt;
  bench.peer.engine_filter = [lost, n = 0](int s, Frame& f) mutable {
    return (s == 1 && !f.payload.empty() && f.seq == lost && n++ == 0) ? Peer::kDrop : Peer::kPass;
  };
  for (int k = 0; k < 4; k++) bench.strategy.queue(make_order(bench, 1, 3, 4));
  bench.run_until([&] { return bench.strategy.idle(); }, 20000, "four long orders");
  start_on("fast retransmission", [lost](const Bytes& b) { return seq_of(b) == lost; });
  bench.settle(300);
  bench.peer.engine_filter = nullptr;
  if (bench.model.sessions[1].snd_una != bench.model.sessions[1].snd_nxt)
    bench.fail("the cut fast retransmission was not sent again");
  bench.check_session(0, "after the cuts");
  bench.check_session(1, "after the cuts");
  bench.finish();
}

// A SYN behind orders streaming back to back on three sessions while eight sessions owe ACKs and
// duplicate ACKs. Each of four OPENs in a round must see its SYN leave within the bound below,
// counted from the cycle CMD_STATUS shows the OPEN done. OPEN reports done only after its SYN-slot
// build, so the SYN is requested by then. One round paces the MAC at the 10GBASE-R rate, the
// other takes a beat in every cycle.
//
// The bound follows the class order and the starvation hold. A SYN is a control segment, below
// orders and both retransmission classes, so under a continuous order stream it can only leave
// in a hold. A hold comes at the first order tlast after a request has waited more than 256
// cycles since the last grant of a control or retransmission frame, with at most one more order
// started behind the one in flight, and it lets exactly one frame out. Holds are therefore at
// most 257 cycles, two order frames and a few grant cycles apart, and the first comes at most one
// such interval after the request. Control segments are served round-robin across sessions, so
// each other session that can owe a control segment takes at most one hold ahead of the SYN, and
// each retransmission sent in the meantime takes one more. That gives
// (1 + other sessions open + retransmissions) hold intervals. The text does not say whether a
// session owing several duplicate ACKs sends them in one turn or in several, and the bound takes
// one frame per turn.
static void syn_behind_orders(Bench& bench) {
  bench.expect_warning("Previous segment");
  bench.expect_warning("ACKed segment that wasn't captured");
  bench.expect_warning("Out-Of-Order");
  bench.expect_warning("Dup ACK");
  bench.expect_warning("retransmission");
  bench.expect_warning("Spurious");
  bench.expect_warning("Duplicate");
  bench.expect_warning("out-of-order segment");
  const std::vector<int> streaming = {0, 1, 2};
  const std::vector<int> owing = {0, 1, 2, 3, 4, 5, 6, 7};
  const std::vector<int> opened = {8, 9, 10, 11};
  const int64_t starve_limit = 256;
  const int64_t tolerance = 3;
  std::mt19937 random(bench.options.seed * 7919u + 5);
  auto pick = [&](uint32_t n) { return (uint32_t)(random() % n); };

  int64_t worst_margin = INT64_MIN;
  uint64_t acks_in_waits = 0;
  for (int paced = 1; paced >= 0; paced--) {
    bench.context = paced ? "MAC at the 10GBASE-R rate" : "MAC taking every beat";
    bench.mac_tx.pacing = 1;
    bring_up(bench, {0, 1, 2, 3, 4, 5, 6, 7});
    for (int s : owing) bench.peer.send_ack(s);
    bench.settle(50);
    bench.mac_tx.pacing = paced;
    bench.mac_tx.phase = (int)pick(32);

    // Longest order frame, and the hold interval it gives
    size_t longest = 0;
    for (int s : streaming)
      for (int t = 0; t < kOrderTypes; t++)
        longest = std::max(longest, (size_t)bench.model.sessions[s].cfg.msg_len[t]);
    int64_t order_frame = paced ? frame_cycles(66 + longest) : (int64_t)((66 + longest + 7) / 8) + 1;
    int64_t interval = starve_limit + 1 + tolerance + 2 * order_frame + 4;

    // Frames on the wire
    int64_t syn_first[kSessions];
    std::fill(syn_first, syn_first + kSessions, (int64_t)-1);
    std::vector<uint64_t> ack_frames;
    std::vector<std::pair<uint64_t, int>> control_frames;
    auto forward = bench.mac_tx.on_frame;
    bench.mac_tx.on_frame = [&, forward](const MacTx::TxFrame& raw) {
      bool order = bench.order_frame_ >= 0;
      Frame f;
      if (!raw.aborted && !order && parse_frame(raw.bytes, f).empty()) {
        int s = bench.peer.find(f);
        if (s >= 0 && (f.flags & kSyn) && syn_first[s] < 0) syn_first[s] = (int64_t)raw.first_valid_cycle;
        if (s >= 0 && pure_ack(f)) ack_frames.push_back(raw.first_valid_cycle);
        if (s >= 0 && f.payload.empty()) control_frames.push_back({raw.first_valid_cycle, s});
      }
      forward(raw);
    };

    // One order waits behind the running one, and peer data, in order or ahead of RCV.NXT, enters
    // every 60 cycles or so
    bool running = true;
    size_t base = bench.orders.size();
    size_t queued = 0;
    uint64_t busy_cycles = 0;
    bench.before_edge = [&] {
      if (!running) return;
      busy_cycles += bench.top->m_mac_tx_tvalid;
      if (queued <= bench.orders.size() - base) {
        int s = streaming[pick((uint32_t)streaming.size())];
        bench.strategy.queue(make_order(bench, s, (int)pick(kOrderTypes), (int)pick(4)));
        queued++;
      }
      if (bench.mac_rx.idle() && pick(60) == 0) {
        int s = owing[pick((uint32_t)owing.size())];
        Peer::Session& p = bench.peer.session(s);
        if (pick(3) == 0) {
          Frame ahead = bench.peer.make_segment_at(s, p.snd_nxt + 200, kAck | kPsh, random_bytes(bench, 20));
          bench.peer.send_frame(s, ahead, 0);
        } else {
          bench.peer.send_data(s, random_bytes(bench, 1 + pick(60)), 64, 0);
        }
      }
    };
    bench.run(1500);

    for (int s : opened) {
      int others = 0;
      for (int o = 0; o < kSessions; o++) others += o != s && bench.model.sessions[o].state != kClosed;
      size_t order_mark = bench.orders.size();
      size_t ack_mark = ack_frames.size();
      size_t rtx_mark = bench.retransmissions.size();
      bench.configure_session(s, bench.default_setup(s));
      bench.command(s, reg::kCmdInsert);
      uint64_t issued = bench.cycle;
      uint64_t busy_mark = busy_cycles;
      bench.command(s, reg::kCmdOpen);
      uint64_t done = bench.cycle;
      bench.run_until([&] { return syn_first[s] >= 0; }, 60000, "SYN of the opened session");
      int64_t wait = syn_first[s] - (int64_t)done;
      bool stream_on = bench.orders.size() > order_mark + 2 && !bench.strategy.idle();
      int retransmitted = 0;
      for (size_t i = rtx_mark; i < bench.retransmissions.size(); i++) {
        int64_t at = (int64_t)bench.retransmissions[i].cycle;
        retransmitted += at >= (int64_t)issued && at < syn_first[s];
      }
      int64_t bound = (int64_t)(1 + others + retransmitted) * interval;
      uint64_t span = bench.cycle - issued;
      acks_in_waits += ack_frames.size() - ack_mark;
      printf("%s: session %d SYN %lld cycles after OPEN done (%lld after its write), bound %lld = (1 + %d + %d) x %lld, "
             "%zu orders and %zu ACK frames meanwhile, link busy %llu of %llu cycles\n",
             bench.context.c_str(), s, (long long)wait, (long long)(syn_first[s] - (int64_t)issued), (long long)bound,
             others, retransmitted, (long long)interval, bench.orders.size() - order_mark,
             ack_frames.size() - ack_mark, (unsigned long long)(busy_cycles - busy_mark), (unsigned long long)span);
      std::string name = std::string("syn_behind_orders_") + (paced ? "paced_" : "busy_") + std::to_string(others) +
                         "_open_" + std::to_string(retransmitted) + "_rtx_cycles";
      bench.measure(name, bound).add(wait);
      worst_margin = std::max(worst_margin, wait - bound);

      // Round-robin: every other session gets one turn, a run of its frames, before the SYN's
      std::vector<int> turns;
      for (const auto& [first, session] : control_frames)
        if (first >= done && (int64_t)first < syn_first[s] && (turns.empty() || turns.back() != session))
          turns.push_back(session);
      for (size_t i = 0; i < turns.size(); i++)
        for (size_t j = i + 1; j < turns.size(); j++)
          if (turns[i] == turns[j]) {
            bench.fail("session %d: session %d had a second turn (turn %zu of %zu) while the SYN waited", s, turns[i],
                       j + 1, turns.size());
            i = turns.size();
            break;
          }

      if (!stream_on) bench.fail("session %d: the order stream stopped before its SYN left", s);
      if ((busy_cycles - busy_mark) * 2 < span)
        bench.fail("session %d: the link was busy in %llu of %llu cycles before the SYN, not loaded", s,
                   (unsigned long long)(busy_cycles - busy_mark), (unsigned long long)span);
      bench.run_until([&] { return bench.model.sessions[s].state == kEstablished; }, 60000,
                      "handshake of the opened session");
      bench.run(200 + pick(300));
    }

    running = false;
    bench.before_edge = nullptr;
    bench.run_until([&] { return bench.strategy.idle() && bench.mac_rx.idle(); }, 60000, "traffic to drain");
    bench.settle(2000);
    bench.mac_tx.on_frame = forward;
    bench.mac_tx.pacing = 1;
    for (int s = 0; s < 12; s++) bench.check_session(s, "after the stream");
    bench.finish();
    bench.context.clear();
  }
  if (acks_in_waits == 0) bench.fail("no ACK frame left while a SYN waited, so nothing competed with it");
  printf("largest wait over its bound %lld cycles\n", (long long)worst_margin);
}

namespace {
struct Register {
  Register() {
    register_test("starve_guard", starve_guard);
    register_test("start_behind", start_behind);
    register_test("syn_behind_orders", syn_behind_orders);
  }
} registration;
}  // namespace
