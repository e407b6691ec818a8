// Orders with the MAC ready in every cycle
#include "common.h"

using namespace model;

static void need(Bench& bench, const Bench::PendingOrder& o, int code, const char* what) {
  if (!o.result_seen) bench.fail("%s: no result", what);
  if (o.predicted.result != code)
    bench.fail("%s: model predicts %s, the case needs %s", what, result_name(o.predicted.result),
               result_name(code));
}

static Strategy::Late late_field(Bench& bench, int offset, int beat) {
  Strategy::Late late;
  late.offset = offset;
  late.beat = beat;
  late.mask = (uint8_t)(bench.rng() | 1);
  late.data = ((uint64_t)bench.rng() << 32) | bench.rng();
  return late;
}

// With the MAC ready in every cycle, beat 5 is taken at t+7, so only a message whose last
// payload beat comes by t+5 (48 bytes) can leave good. The 64 and 88-byte types end DEADLINE.
static void line_rate_orders(Bench& bench) {
  bring_up(bench, {0});
  bench.mac_tx.pacing = 0;
  int sent = 0;
  for (int type = 0; type < 4; type++) {
    int beats = (bench.model.sessions[0].cfg.msg_len[type] + 7) / 8;
    for (int commit = 2; commit <= 8; commit++) {
      Strategy::Order order = make_order(bench, 0, type, commit);
      int late_offset = (int)(bench.rng() % 6);
      if (late_offset <= commit) order.late.push_back(late_field(bench, late_offset, (int)(bench.rng() % beats)));
      const Bench::PendingOrder& o = run_order(bench, order, 20);
      char what[64];
      snprintf(what, sizeof what, "type %d commit at t+%d", type, commit);
      if (!o.launched) {
        bench.fail("%s: no order frame", what);
        continue;
      }
      int64_t start = (int64_t)o.run.start_cycle;
      bench.measure("start_to_wire_cycles", 2).add((int64_t)o.first_valid - start);
      if (o.beat5_cycle - start != 7)
        bench.fail("%s: beat 5 taken at t+%lld, the MAC is ready in every cycle", what,
                   (long long)(o.beat5_cycle - start));
      need(bench, o, (commit <= 7 && beats <= 6) ? kSent : kDeadline, what);
      if (o.predicted.result == kSent) sent++;
    }
  }

  // An abort in the deadline cycle turns DEADLINE into ABORTED
  Strategy::Order converted = make_order(bench, 0, 1, -1);
  converted.abort_offset = 8;
  need(bench, run_order(bench, converted, 20), kAborted, "abort at t+8");

  bench.mac_tx.pacing = 1;
  bench.settle(200);
  bench.check_session(0, "after the line-rate orders");
  if (bench.peer.session(0).data_frames != sent)
    bench.fail("peer saw %d data frames for %d orders sent", bench.peer.session(0).data_frames, sent);
  bench.finish();
}

namespace {
struct Register {
  Register() { register_test("line_rate_orders", line_rate_orders); }
} registration;
}  // namespace
