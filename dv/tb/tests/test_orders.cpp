// Order results and the late-field sweep
#include "common.h"

using namespace model;

static void expect_result(Bench& bench, const Bench::PendingOrder& o, int code, const char* what) {
  if (!o.result_seen) bench.fail("%s: no result", what);
  if (o.predicted.result != code)
    bench.fail("%s: model predicts %s, the case needs %s", what, result_name(o.predicted.result),
               result_name(code));
}

static void order_results(Bench& bench) {
  bring_up(bench, {0});
  Peer::Session& peer = bench.peer.session(0);

  // SENT
  expect_result(bench, run_order(bench, make_order(bench, 0, 0, 3)), kSent, "SENT");

  // ABORTED
  Strategy::Order aborted = make_order(bench, 0, 0, -1);
  aborted.abort_offset = 3;
  expect_result(bench, run_order(bench, aborted), kAborted, "ABORTED");

  // DEADLINE: no strobe
  expect_result(bench, run_order(bench, make_order(bench, 0, 0, -1)), kDeadline, "DEADLINE");

  // DEADLINE: payload stalled past the deadline
  Strategy::Order stalled = make_order(bench, 0, 0, 2);
  stalled.payload_gap_after = 5;
  stalled.payload_gap_cycles = 20;
  expect_result(bench, run_order(bench, stalled), kDeadline, "payload late");

  // Commit then abort: the commit stands, the abort is reported
  Strategy::Order commit_abort = make_order(bench, 0, 1, 3);
  commit_abort.abort_offset = 5;
  expect_result(bench, run_order(bench, commit_abort), kSent, "commit then abort");

  // Commit and abort in one cycle: abort wins
  Strategy::Order tie = make_order(bench, 0, 1, 4);
  tie.abort_offset = 4;
  expect_result(bench, run_order(bench, tie), kAborted, "same-cycle commit and abort");

  // Late field after the commit is ignored and reported
  Strategy::Order late = make_order(bench, 0, 0, 3);
  late.late.push_back({6, 1, 0xff, 0x0123456789abcdefull});
  late.late.push_back({2, 0, 0x0f, 0x00000000deadbeefull});
  expect_result(bench, run_order(bench, late), kSent, "late field after commit");

  // Second commit after the first
  Strategy::Order twice = make_order(bench, 0, 0, 3);
  twice.extra_commit_offset = 7;
  expect_result(bench, run_order(bench, twice), kSent, "second commit");

  // LENGTH: short and long packets
  Strategy::Order short_packet = make_order(bench, 0, 0, 9);
  short_packet.beats = 6;
  expect_result(bench, run_order(bench, short_packet), kLength, "short packet");
  Strategy::Order long_packet = make_order(bench, 0, 0, 10);
  long_packet.beats = 10;
  expect_result(bench, run_order(bench, long_packet), kLength, "long packet");

  // Leftover payload after an abort is discarded, and the next order goes out
  Strategy::Order leftover = make_order(bench, 0, 2, -1);
  leftover.abort_offset = 1;
  size_t leftover_index = bench.orders.size();
  bench.strategy.queue(leftover);
  bench.run_until([&] { return bench.orders.size() > leftover_index; }, 2000, "leftover order start");
  Strategy::Order next = make_order(bench, 0, 1, 2);
  expect_result(bench, run_order(bench, next), kSent, "order after a discarded packet");
  expect_result(bench, bench.orders[leftover_index], kAborted, "abort with leftover");

  // Abort in the deadline cycle itself
  size_t index = bench.orders.size();
  bench.before_edge = [&] {
    const Strategy::Running* run = bench.strategy.current();
    if (!run || !run->started || index >= bench.orders.size()) return;
    int64_t beat5 = bench.orders[index].beat5_cycle;
    if (beat5 >= 0 && bench.cycle == (uint64_t)beat5 + 1) bench.strategy.force_strobe(bench.top.get(), bench.cycle, true);
  };
  bench.strategy.hold_finish = true;
  bench.strategy.queue(make_order(bench, 0, 0, -1));
  bench.run_until([&] { return bench.orders.size() > index && bench.orders[index].beat5_cycle >= 0; },
                  2000, "beat 5 of the order");
  bench.run(3);
  bench.strategy.hold_finish = false;
  bench.settle(60);
  bench.before_edge = nullptr;
  expect_result(bench, bench.orders[index], kAborted, "abort in the deadline cycle");
  bench.check_session(0, "after the single-session cases");

  // WINDOW: the peer closes its window while the frame is in flight
  bench.expect_warning("Zero ?[Ww]indow");
  PeerConfig saved = peer.cfg;
  peer.cfg.window = 0;
  uint64_t frames_in = bench.mac_rx.frames;
  bench.peer.send_ack(0);
  bench.run_until([&] { return bench.mac_rx.frames > frames_in; }, 2000, "window update to enter");
  index = bench.orders.size();
  bench.strategy.queue(make_order(bench, 0, 0, 3));
  bench.run_until([&] { return bench.orders.size() > index && bench.orders[index].result_seen; },
                  3000, "WINDOW result");
  expect_result(bench, bench.orders[index], bench.orders[index].refused ? kRefused : kWindow,
                "window closed in flight");
  peer.cfg = saved;
  bench.peer.send_ack(0);
  bench.settle(200);
  bench.check_session(0, "window reopened");

  // REFUSED on a session that was never opened
  SessionSetup idle = bench.default_setup(1);
  bench.configure_session(1, idle);
  Strategy::Order refused = make_order(bench, 1, 0, 3);
  expect_result(bench, run_order(bench, refused), kRefused, "REFUSED, session closed");

  // STATE: an exact RST from the peer while the frame is in flight
  frames_in = bench.mac_rx.frames;
  bench.peer.send_frame(0, bench.peer.make_segment(0, kRst, {}));
  bench.run_until([&] { return bench.mac_rx.frames > frames_in; }, 2000, "RST to enter");
  index = bench.orders.size();
  bench.strategy.queue(make_order(bench, 0, 0, 3));
  bench.run_until([&] { return bench.orders.size() > index && bench.orders[index].result_seen; },
                  3000, "STATE result");
  expect_result(bench, bench.orders[index], bench.orders[index].refused ? kRefused : kStateResult,
                "RST in flight");
  bench.expect_warning("Connection reset");
  bench.settle(100);

  // REFUSED after the reset
  expect_result(bench, run_order(bench, make_order(bench, 0, 0, 3)), kRefused, "REFUSED after RST");
  bench.finish();
}

// Late fields from t to t+10 against every pacing phase of the MAC
static void late_sweep(Bench& bench) {
  bring_up(bench, {0});
  int orders = 0;
  for (int phase = 0; phase < 32; phase++) {
    bench.mac_tx.phase = phase;
    for (int offset = 0; offset <= 10; offset++) {
      Strategy::Order order = make_order(bench, 0, (int)(bench.rng() % 3), 10);
      int beats = (bench.model.sessions[0].cfg.msg_len[order.type] + 7) / 8;
      Strategy::Late late;
      late.offset = offset;
      late.beat = (int)(bench.rng() % beats);
      late.mask = (uint8_t)(bench.rng() | 1);
      late.data = ((uint64_t)bench.rng() << 32) | bench.rng();
      order.late.push_back(late);
      // A second field on the same beat in the next cycle
      if (offset < 10 && bench.rng() % 3 == 0) {
        Strategy::Late again = late;
        again.offset = offset + 1;
        again.mask = (uint8_t)bench.rng();
        again.data = ((uint64_t)bench.rng() << 32) | bench.rng();
        order.late.push_back(again);
      }
      const Bench::PendingOrder& o = run_order(bench, order, 20);
      if (o.launched)
        bench.measure("start_to_wire_cycles", 2).add((int64_t)(o.first_valid - o.run.start_cycle));
      if (o.predicted.result != kSent)
        bench.fail("phase %d late offset %d: model result %s", phase, offset,
                   result_name(o.predicted.result));
      orders++;
    }
  }
  bench.mac_tx.phase = 0;
  bench.settle(200);
  bench.check_session(0, "after the sweep");
  if (bench.peer.session(0).data_frames != orders)
    bench.fail("peer saw %d data frames for %d orders", bench.peer.session(0).data_frames, orders);
  bench.finish();
}

// One late field in r-1 or with the commit in r, on messages of 8 to 38 beats at every pacing
// phase. Only a folded field (an arrived beat below 16 with bytes inside the message) is too
// late. A field for a received beat from 16 on is ignored and reported, and one whose bytes all
// lie past the message is dropped without a record, whatever its beat.
static void late_commit_edges(Bench& bench) {
  const uint16_t long_types[kOrderTypes] = {160, 203, 256, 300};
  const uint16_t short_types[kOrderTypes] = {60, 84, 100, 124};
  // Session 0 takes the long types and session 1 the short ones
  auto start = [&] {
    bring_up(bench, {0, 1}, [&](int s, SessionSetup& setup) {
      for (int t = 0; t < kOrderTypes; t++) setup.engine.msg_len[t] = s == 0 ? long_types[t] : short_types[t];
    });
  };
  start();

  // kTail is the last beat of a message that ends inside it, with only the bytes past the end,
  // which is not a fold
  enum Target { kReceived, kPast, kTail, kFolded };
  struct Case {
    const char* name;
    Target target;
    int late;  // offset from r
    int expect;
  };
  const Case cases[] = {
      {"received beat from 16 with the commit in r", kReceived, 0, kSent},
      {"beat past the message with the commit in r", kPast, 0, kSent},
      {"bytes past the end of the last beat with the commit in r", kTail, 0, kSent},
      {"folded beat below 16 with the commit in r", kFolded, 0, kDeadline},
      {"received beat from 16 in r-1", kReceived, -1, kSent},
      {"beat past the message in r-1", kPast, -1, kSent},
      {"bytes past the end of the last beat in r-1", kTail, -1, kSent},
      {"folded beat below 16 in r-1", kFolded, -1, kDeadline},
  };

  auto records = [&](size_t from, int code, int s) {
    int n = 0;
    for (size_t i = from; i < bench.host.exceptions.size(); i++)
      n += bench.host.exceptions[i].code() == code && bench.host.exceptions[i].session() == s;
    return n;
  };

  int counts[7] = {};
  std::map<std::string, std::pair<int, int>> tally;
  std::map<std::string, std::string> first_failure;
  for (int s = 0; s < 2; s++) {
    const uint16_t* lengths = s == 0 ? long_types : short_types;
    for (int phase = 0; phase < 32; phase++) {
      bench.mac_tx.phase = phase;
      for (int type = 0; type < kOrderTypes; type++)
        for (const Case& c : cases) {
          int beats = (lengths[type] + 7) / 8;
          int tail = lengths[type] % 8;
          if (c.target == kReceived && beats <= kFlopBeats) continue;
          if (c.target == kTail && tail == 0) continue;
          tally[c.name].second++;

          // A failed case leaves the model and the engine apart, so the next one starts afresh
          int errors = bench.errors;
          char what[200];
          std::string seen = "no result";
          auto resync = [&] {
            if (bench.errors == errors) return;
            if (!tally[c.name].first++) first_failure[c.name] = std::string(what) + ": " + seen;
            start();
            bench.mac_tx.phase = phase;
          };

          // Launched in t, or in t + B - 11 past 11 beats, with beat 0 out two cycles later
          uint64_t t = bench.cycle;
          uint64_t r = beat5_cycle(bench, t + (uint64_t)std::max(2, beats - 9));
          int d = (int)(r - t);

          Strategy::Order order = make_order(bench, s, type, d);
          Strategy::Late late;
          late.offset = d + c.late;
          late.mask = (uint8_t)(bench.rng() | 1);
          late.data = ((uint64_t)bench.rng() << 32) | bench.rng();
          if (c.target == kReceived) late.beat = kFlopBeats + (int)(bench.rng() % (uint32_t)(beats - kFlopBeats));
          if (c.target == kPast)
            late.beat = phase % 4 == 0 ? beats : beats + (int)(bench.rng() % (uint32_t)(128 - beats));
          if (c.target == kTail) {
            late.beat = beats - 1;
            late.mask = (uint8_t)((0xff << tail) & (bench.rng() | 0x80));
          }
          if (c.target == kFolded) late.beat = (int)(bench.rng() % (uint32_t)std::min(beats, kFlopBeats));
          order.late.push_back(late);
          snprintf(what, sizeof what, "phase %d, %u bytes, %s (beat %d mask 0x%02x, t %llu, r %llu)", phase,
                   lengths[type], c.name, late.beat, late.mask, (unsigned long long)t, (unsigned long long)r);
          if (t + (uint64_t)beats - 1 > r - 2) bench.fail("%s: last payload beat after r-2", what);

          size_t exceptions = bench.host.exceptions.size();
          uint64_t cut = bench.mac_tx.aborted_frames;
          int data_frames = bench.peer.session(s).data_frames;
          const Bench::PendingOrder& o = run_order(bench, order, 40);
          if (o.run.start_cycle != t || o.beat5_cycle != (int64_t)r) {
            bench.fail("%s: start in %llu and beat 5 in %lld, the case was built for %llu and %llu", what,
                       (unsigned long long)o.run.start_cycle, (long long)o.beat5_cycle, (unsigned long long)t,
                       (unsigned long long)r);
            resync();
            continue;
          }
          if (o.run.late_cycles.size() != 1 || o.run.late_cycles[0].first != r + (uint64_t)c.late ||
              o.run.commit_cycles.size() != 1 || o.run.commit_cycles[0] != r)
            bench.fail("%s: field or commit not driven in the cycle the case needs", what);

          // The rule first, then the ports
          if (o.predicted.result != c.expect)
            bench.fail("%s: model predicts %s, the deadline rule gives %s", what, result_name(o.predicted.result),
                       result_name(c.expect));
          if (c.expect == kSent && o.predicted.payload != order.payload)
            bench.fail("%s: model applied an ignored or dropped field to the payload", what);
          counts[o.predicted.result]++;
          if (!o.result_seen) {
            resync();
            continue;
          }
          int code = bench.strategy.results.back().code;
          if (code != c.expect)
            bench.fail("%s: result %s, expected %s", what, result_name(code), result_name(c.expect));
          int poisoned = (int)(bench.mac_tx.aborted_frames - cut);
          int delivered = bench.peer.session(s).data_frames - data_frames;
          if (c.expect == kSent && (poisoned != 0 || delivered != 1))
            bench.fail("%s: %d frames poisoned and %d delivered, expected one good frame", what, poisoned, delivered);
          if (c.expect == kDeadline && (poisoned != 1 || delivered != 0))
            bench.fail("%s: %d frames poisoned and %d delivered, expected the frame poisoned", what, poisoned,
                       delivered);
          int late_records = records(exceptions, reg::kExcLateStrobe, s);
          int deadline_records = records(exceptions, reg::kExcDeadline, s);
          seen = std::string(result_name(code)) + (poisoned ? ", poisoned, " : ", good, ") +
                 std::to_string(late_records) + " LATE_STROBE and " + std::to_string(deadline_records) +
                 " DEADLINE records";
          int late_expected = c.target == kReceived ? 1 : 0;
          int deadline_expected = c.expect == kDeadline ? 1 : 0;
          if (late_records != late_expected || deadline_records != deadline_expected)
            bench.fail("%s: %d LATE_STROBE and %d DEADLINE records, expected %d and %d", what, late_records,
                       deadline_records, late_expected, deadline_expected);
          resync();
        }
    }
    bench.mac_tx.phase = 0;
    bench.settle(200);
    bench.check_session(s, "after the sweep");
  }
  printf("late commit edges: %d SENT, %d DEADLINE\n", counts[kSent], counts[kDeadline]);
  for (auto& [name, n] : tally)
    if (n.first)
      printf("late commit edges: %s failed in %d of %d orders, first %s\n", name.c_str(), n.first, n.second,
             first_failure[name].c_str());
  bench.finish();
}

namespace {
struct Register {
  Register() {
    register_test("order_results", order_results);
    register_test("late_sweep", late_sweep);
    register_test("late_commit_edges", late_commit_edges);
  }
} registration;
}  // namespace
