// Late-field overlay entries shared per beat
#include <set>

#include "common.h"

using namespace model;

namespace {

struct Field {
  int offset;
  int beat;
  uint8_t mask;
};

struct Seen {
  bool frame = false;
  Frame wire;
  std::vector<Host::Exception> late_records;
};

// The order frame on the wire and the LATE_STROBE records raised since the marks were taken
Seen seen_since(Bench& bench, size_t tx_mark, size_t exception_mark, uint32_t seq, size_t length) {
  Seen seen;
  for (size_t i = tx_mark; i < bench.tx_log.size(); i++) {
    const Frame& f = bench.tx_log[i];
    if (f.seq == seq && f.payload.size() == length) {
      seen.frame = true;
      seen.wire = f;
    }
  }
  for (size_t i = exception_mark; i < bench.host.exceptions.size(); i++)
    if (bench.host.exceptions[i].code() == reg::kExcLateStrobe) seen.late_records.push_back(bench.host.exceptions[i]);
  return seen;
}

// Runs one order of type 0, committed in t+20, and checks the result, the bytes on the wire and
// the records. `ignored` lists the fields the specification ignores with a LATE_STROBE record,
// and the bytes the test expects are merged here from the fields in order, so the model is
// checked too.
void run_fields(Bench& bench, const char* what, const std::vector<Field>& fields, const std::set<size_t>& ignored) {
  Strategy::Order order = make_order(bench, 0, 0, 20);
  Bytes expected = order.payload;
  for (size_t i = 0; i < fields.size(); i++) {
    Strategy::Late late;
    late.offset = fields[i].offset;
    late.beat = fields[i].beat;
    late.mask = fields[i].mask;
    late.data = ((uint64_t)bench.rng() << 32) | bench.rng();
    order.late.push_back(late);
    if (ignored.count(i)) continue;
    for (int lane = 0; lane < 8; lane++) {
      size_t at = (size_t)late.beat * 8 + lane;
      if ((late.mask >> lane & 1) && at < expected.size()) expected[at] = (uint8_t)(late.data >> (8 * lane));
    }
  }

  size_t tx_mark = bench.tx_log.size();
  size_t exception_mark = bench.host.exceptions.size();
  size_t records_mark = bench.expected_late_records.size();
  const Bench::PendingOrder& o = run_order(bench, order, 150);
  Seen seen = seen_since(bench, tx_mark, exception_mark, o.predicted.seq, expected.size());

  // The cases count cycles from beats taken one a cycle from t
  size_t beats = (expected.size() + 7) / 8;
  if (o.run.beat_cycles.size() != beats)
    bench.fail("%s: %zu payload beats taken, expected %zu", what, o.run.beat_cycles.size(), beats);
  for (size_t k = 0; k < o.run.beat_cycles.size(); k++)
    if (o.run.beat_cycles[k] != o.run.start_cycle + k)
      bench.fail("%s: payload beat %zu taken in t+%llu, expected t+%zu", what, k,
                 (unsigned long long)(o.run.beat_cycles[k] - o.run.start_cycle), k);

  // Model against the specification
  if (o.predicted.result != kSent) bench.fail("%s: model predicts %s, expected SENT", what, result_name(o.predicted.result));
  if (o.predicted.payload != expected) bench.fail("%s: model payload differs from the fields merged newest first", what);
  size_t model_records = bench.expected_late_records.size() - records_mark;
  if (model_records != ignored.size())
    bench.fail("%s: model expects %zu LATE_STROBE records, expected %zu", what, model_records, ignored.size());

  // Engine against the model
  if (!o.result_seen) bench.fail("%s: no result", what);
  if (!seen.frame) {
    bench.fail("%s: no good order frame with SEQ %u on the wire", what, o.predicted.seq);
  } else {
    if (seen.wire.payload != o.predicted.payload) bench.fail("%s: payload on the wire differs from the model", what);
    if (!seen.wire.tcp_checksum_ok) bench.fail("%s: order frame has a bad TCP checksum", what);
  }
  if (seen.late_records.size() != ignored.size())
    bench.fail("%s: %zu LATE_STROBE records raised, expected %zu", what, seen.late_records.size(), ignored.size());
  for (const Host::Exception& e : seen.late_records) {
    bool listed = false;
    for (size_t i : ignored)
      listed = listed || (e.aux() == 2 && e.data() == late_field_data(fields[i].beat, fields[i].mask));
    if (!listed)
      bench.fail("%s: LATE_STROBE record aux %d data 0x%08x is for no ignored field", what, e.aux(), e.data());
  }
  printf("%s: %s, %zu LATE_STROBE records\n", what, result_name(o.predicted.result), seen.late_records.size());
}

}  // namespace

// Beat k of a 30-beat message is taken in t+k, so beats 16 and up arrive from t+16. The port
// takes one field a cycle, so twelve fields run from t to t+11.
static void overlay_shared(Bench& bench) {
  bring_up(bench, {0}, [](int, SessionSetup& setup) { setup.engine.msg_len[0] = 240; });

  // Twelve fields over beats 16 to 24. Beat 16 gets fields in t, t+1 and t+11, beat 18 in t+3
  // and t+8, and overlapping masks test that the newest byte wins.
  const std::vector<Field> nine_beats = {
      {0, 16, 0x0f}, {1, 16, 0x3c}, {2, 17, 0xff}, {3, 18, 0x01}, {4, 19, 0x80},  {5, 20, 0xf0},
      {6, 21, 0x18}, {7, 22, 0x42}, {8, 18, 0x03}, {9, 23, 0x24}, {10, 24, 0x81}, {11, 16, 0xc0},
  };

  // Eleven beats fill the overlay, so beat 27 in t+11 is ignored. Beat 16 still holds its entry
  // in t+12, and in t+16 its field meets the payload beat and wins.
  std::vector<Field> full;
  for (int k = 0; k <= 10; k++) full.push_back({k, 16 + k, (uint8_t)(1u << (k % 8))});
  full.push_back({11, 27, 0x55});
  full.push_back({12, 16, 0xf0});
  full.push_back({16, 16, 0x0c});

  // Beat 16 is accepted in t+16 and gives its entry back then, so a field for beat 28 in t+16
  // still finds the overlay full and one in t+17 takes the freed entry
  std::vector<Field> refill;
  for (int k = 0; k <= 10; k++) refill.push_back({k, 16 + k, (uint8_t)(1u << (k % 8))});
  std::vector<Field> in_release = refill;
  in_release.push_back({16, 28, 0xff});
  std::vector<Field> after_release = refill;
  after_release.push_back({17, 28, 0xff});

  for (int phase : {0, 7, 19}) {
    bench.mac_tx.phase = phase;
    char what[96];
    snprintf(what, sizeof what, "phase %d, twelve fields over nine beats", phase);
    run_fields(bench, what, nine_beats, {});
    snprintf(what, sizeof what, "phase %d, twelfth beat with the overlay full", phase);
    run_fields(bench, what, full, {11});
    snprintf(what, sizeof what, "phase %d, beat 28 in the cycle beat 16 is accepted", phase);
    run_fields(bench, what, in_release, {11});
    snprintf(what, sizeof what, "phase %d, beat 28 in the cycle after beat 16 is accepted", phase);
    run_fields(bench, what, after_release, {});
  }
  bench.mac_tx.phase = 0;
  bench.check_session(0, "after the overlay orders");
  bench.finish();
}

namespace {
struct Register {
  Register() { register_test("overlay_shared", overlay_shared); }
} registration;
}  // namespace
