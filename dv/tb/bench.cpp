// Top-level testbench: clocking, scoreboard and checks against the model
#include "bench.h"

#include <algorithm>
#include <cstdio>
#include <map>

#include "registers.h"
#include "verilated.h"

using namespace model;

Bench::Bench(const Options& opts)
    : options(opts),
      rng(opts.seed),
      mac_tx(*this),
      mac_rx(*this),
      strategy(*this),
      host(*this),
      peer(*this) {
  Verilated::randReset(2);
  Verilated::randSeed((int)opts.seed);
  top = std::make_unique<Vmtoe_top>();
  for (int32_t& id : last_ip_id_) id = -1;
  mac_rx.rng = opts.seed * 2654435761u + 1;
  host.rng = opts.seed * 40503u + 7;
  pcap.open(opts.out_dir + "/" + opts.test + "_" + std::to_string(opts.seed) + ".pcap");
  strategy.message_length = [this](int s, int type) { return model.sessions[s].cfg.msg_len[type]; };
  hook();

  // Inputs idle before the first edge
  top->clk = 0;
  top->rst = 1;
  top->eval();
}

Bench::~Bench() {
  pcap.close();
  top->final();
}

void Bench::fail(const char* format, ...) {
  errors++;
  if (errors > 40) return;
  char text[1024];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  printf("ERROR @%llu: %s%s%s\n", (unsigned long long)cycle, text, context.empty() ? "" : " | ",
         context.c_str());
  if (errors == 40) printf("ERROR: further errors not printed\n");
}

void Bench::note(const char* format, ...) {
  if (!options.verbose) return;
  char text[1024];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  printf("@%llu: %s\n", (unsigned long long)cycle, text);
}

Measure& Bench::measure(const std::string& name, int64_t target) {
  for (Measure& m : measures)
    if (m.name == name) return m;
  measures.push_back({name, {}, target});
  return measures.back();
}

// Clocking

void Bench::tick() {
  if (cycle >= options.max_cycles) {
    fail("watchdog: %llu cycles", (unsigned long long)options.max_cycles);
    throw TestAbort{"watchdog"};
  }
  top->clk = 0;
  top->eval();
  mac_rx.drive(top.get(), cycle);
  strategy.drive(top.get(), cycle);
  host.drive(top.get(), cycle);
  mac_tx.drive(top.get(), cycle);
  if (before_edge) before_edge();
  top->eval();
  if (after_eval) after_eval();

  if (top->rst && reset_cycles_ == 0) {
    // The reset is synchronous, so the first reset cycle still shows the state before it. Only
    // the bad status beat that closes an open segment is defined there.
    reset_cycles_++;
    if (!strategy.open_bytes.empty()) {
      int open = strategy.open_bytes.begin()->first;
      if (!top->m_strat_tvalid || !top->m_strat_tlast || top->m_strat_tkeep ||
          top->m_strat_tuser || (int)top->m_strat_tdest != open)
        fail("first reset cycle: no bad status beat for the open segment of session %d", open);
      else
        strategy.sample_stream(top.get(), cycle);
    }
  } else if (top->rst) {
    // No port may accept a transfer from the second reset cycle on
    reset_cycles_++;
    if (top->s_mac_rx_tready) fail("reset: s_mac_rx_tready high");
    if (top->s_start_ready) fail("reset: s_start_ready high");
    if (top->s_order_tready) fail("reset: s_order_tready high");
    if (top->s_axil_awready || top->s_axil_wready || top->s_axil_arready)
      fail("reset: AXI4-Lite ready high");
    if (top->m_exc_tvalid) fail("reset: m_exc_tvalid high");
    if (top->m_result_valid) fail("reset: m_result_valid high");
    if (top->m_strat_tvalid) fail("reset: strategy beat after the first reset cycle");
  } else {
    if (reset_cycles_ > 0) reset_end_cycle_ = cycle;
    reset_cycles_ = 0;
    mac_rx.sample(top.get(), cycle);
    mac_tx.sample(top.get(), cycle);
    strategy.sample(top.get(), cycle);
    host.sample(top.get(), cycle);
    take_deferred_rx();
  }

  // Simulation time is the cycle number, so checker messages name the cycle
  top->contextp()->time(cycle);

  top->clk = 1;
  top->eval();
  cycle++;
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) tick();
}

void Bench::run_until(const std::function<bool()>& done, uint64_t timeout, const char* what) {
  uint64_t limit = cycle + timeout;
  while (!done()) {
    if (cycle >= limit) {
      fail("timeout after %llu cycles waiting for %s", (unsigned long long)timeout, what);
      throw TestAbort{what};
    }
    tick();
  }
}

void Bench::reset(int cycles) {
  top->rst = 1;
  mac_tx.reset_cut();
  mac_rx.reset_cut();
  host.reset_cut();
  for (int i = 0; i < cycles; i++) {
    tick();
    if (i == 0) {
      // The first reset cycle may close an open segment with a bad status
      strategy.reset_cut();
    }
  }
  strategy.reset_cut();
  strategy.good_stream.clear();
  strategy.data_log.clear();
  deferred_rx_.clear();
  model.reset();
  for (int s = 0; s < kSessions; s++) {
    expected_rst[s].clear();
    old_rst[s].clear();
    abort_done[s] = 0;
    fast_owed[s] = false;
    close_published[s] = 0;
    left_syn_sent[s] = 0;
    slot_seen[s] = false;
    old_bare_ok[s] = false;
    una_history_[s].clear();
  }
  orders.clear();
  order_frame_ = -1;
  for (int s = 0; s < kSessions; s++) {
    last_ip_id_[s] = -1;
    ack_seen_[s] = false;
    last_tsval_[s] = 0;
  }
  top->rst = 0;
}

// Wiring

void Bench::hook() {
  mac_tx.on_frame = [this](const MacTx::TxFrame& f) { on_tx_frame(f); };
  mac_tx.on_beat = [this](const MacTx::TxFrame& f, int beat) { on_tx_beat(f, beat); };
  mac_rx.on_frame = [this](const MacRx::Entered& e) {
    // The transmit side is seen as it was when the last beat entered, also for a deferred frame
    bool link_idle = !mac_tx.in_frame() && !top->m_mac_tx_tvalid;
    if (observe_delivery)
      deferred_rx_.push_back({e, link_idle, mac_tx.frames});
    else
      on_rx_frame(e, link_idle, mac_tx.frames);
  };
  strategy.on_start = [this](const Strategy::Running& r) { on_order_start(r); };
  strategy.on_finish = [this](const Strategy::Running& r) { on_order_finish(r); };
  strategy.on_result = [this](const Strategy::ResultEvent& e) { on_result(e); };
  strategy.on_segment = [this](const Strategy::Segment& s) { on_segment(s); };
}

// Receive direction: the model sees each frame when its last beat is taken, or a few cycles
// later when it reads the delivery off the strategy stream

void Bench::take_deferred_rx() {
  strategy.log_data = observe_delivery;
  while (!deferred_rx_.empty() && deferred_rx_.front().entered.last_cycle + kDeliveryView <= cycle) {
    DeferredRx next = deferred_rx_.front();
    deferred_rx_.pop_front();
    on_rx_frame(next.entered, next.link_idle, next.tx_frames);
  }
  if (!deferred_rx_.empty()) return;
  for (int s = 0; s < kSessions; s++)
    if (good_check_owed_[s]) {
      good_check_owed_[s] = false;
      check_good_stream(s);
    }
  while (!strategy.data_log.empty() && strategy.data_log.front().cycle + 2000 < cycle) strategy.data_log.pop_front();
}

void Bench::on_rx_frame(const MacRx::Entered& entered, bool link_idle, uint64_t tx_frames) {
  rx_frames_offered++;
  // Deliberately broken frames go to their own capture, which is not dissected
  if (entered.frame.tag == 1) {
    if (!pcap_mutated.is_open())
      pcap_mutated.open(options.out_dir + "/" + options.test + "_" + std::to_string(options.seed) +
                        "_mutated.pcap");
    pcap_mutated.write(entered.first_cycle * 3, entered.frame.bytes);
  } else if (!entered.frame.bad) {
    pcap.write(entered.first_cycle * 3, entered.frame.bytes);
  }
  uint32_t una_before[kSessions];
  uint32_t limit_before[kSessions];
  for (int s = 0; s < kSessions; s++) {
    una_before[s] = model.sessions[s].snd_una;
    limit_before[s] = model.sessions[s].snd_limit();
  }
  // Events are taken in even cycles, so the change lands 8 or 9 cycles after the last beat
  uint64_t last = entered.last_cycle;
  uint64_t published = last + 8 + ((last - reset_end_cycle_) & 1);
  Arrival arrival;
  const Bytes& bytes = entered.frame.bytes;
  size_t header_beat = bytes.size() > 13 && bytes[12] == 0x81 && bytes[13] == 0x00 ? 6 : 5;
  if (entered.beat_cycles.size() > header_beat) arrival.flags_cycle = (int64_t)entered.beat_cycles[header_beat];
  arrival.last_cycle = (int64_t)last;
  arrival.decide_cycle = (int64_t)(last + 4 + ((last - reset_end_cycle_) & 1));
  arrival.now = (int64_t)cycle;
  int64_t from = arrival.flags_cycle + 1;
  const std::deque<Strategy::DataBeat>& log = strategy.data_log;
  arrival.observed = [&](int s) {
    int seen = 0;
    for (const Strategy::DataBeat& beat : log)
      if (beat.session == s && beat.bytes > 0 && (int64_t)beat.cycle >= from) seen += beat.bytes;
    return seen;
  };
  arrival.first_data = [&](int s) {
    for (const Strategy::DataBeat& beat : log)
      if (beat.session == s && beat.bytes > 0 && (int64_t)beat.cycle >= from) return (int64_t)beat.cycle;
    return (int64_t)-1;
  };
  arrival.status_after = [&](int s, int64_t from) {
    if (log.empty() || (int64_t)log.front().cycle > from) return INT64_MIN;
    for (const Strategy::DataBeat& beat : log)
      if (beat.session == s && beat.bytes == 0 && (int64_t)beat.cycle >= from) return (int64_t)beat.cycle;
    return INT64_MAX;
  };
  RxOutcome out = model.receive(bytes, entered.frame.bad, observe_delivery ? &arrival : nullptr);
  if (!out.delivery_error.empty()) fail("delivery of a frame entered @%llu: %s", (unsigned long long)entered.first_cycle,
                                        out.delivery_error.c_str());
  if (out.session >= 0 && (out.state_after != out.state_before ||
                           model.sessions[out.session].snd_limit() != limit_before[out.session]))
    model.publish(out.session, (int64_t)published, out.state_before, limit_before[out.session]);
  if (out.session >= 0 && out.state_before == kSynSent && out.state_after != kSynSent)
    left_syn_sent[out.session] = published;
  if (out.session >= 0 && out.state_before != kClosed && out.state_after == kClosed) {
    close_published[out.session] = published;
    fast_owed[out.session] = false;
  }
  if (out.session >= 0 && model.sessions[out.session].snd_una != una_before[out.session]) {
    old_snd_una_[out.session] = una_before[out.session];
    snd_una_moved_[out.session] = entered.last_cycle;
    auto& history = una_history_[out.session];
    history.push_back({entered.last_cycle, una_before[out.session]});
    if (history.size() > 16) history.pop_front();
  }
  if (out.reset) expected_exceptions[reg::kExcPeerRst]++;
  if (out.owed & kOweRst) expected_rst[out.session].push_back(out.rst_seq);
  if ((out.owed & kOweFastRtx) && !fast_owed[out.session]) {
    fast_owed[out.session] = true;
    fast_owed_cycle[out.session] = entered.last_cycle;
    fast_owed_idle[out.session] = out.third_dupack && link_idle;
    fast_owed_frames[out.session] = tx_frames;
  }
  note("rx frame %zu bytes, beats @%llu to @%llu: session %d %s, state %s -> %s, good %zu bytes%s",
       entered.frame.bytes.size(), (unsigned long long)entered.first_cycle, (unsigned long long)last, out.session,
       drop_name(out.reason), state_name(out.state_before), state_name(out.state_after), out.good.size(),
       out.delivered ? (", delivered from " + std::to_string(out.deliver_seq)).c_str() : "");
}

void Bench::on_segment(const Strategy::Segment& segment) {
  if (!segment.good) return;
  // A status beat may come before the model has taken its frame
  if (!deferred_rx_.empty())
    good_check_owed_[segment.session] = true;
  else
    check_good_stream(segment.session);
}

void Bench::check_good_stream(int s) {
  const Bytes& expected = model.sessions[s].delivered;
  const Bytes& got = strategy.good_stream[s];
  if (got.size() > expected.size() || !std::equal(got.begin(), got.end(), expected.begin()))
    fail("session %d: bytes marked good diverge from the model's in-order stream "
         "(%zu good, model %zu)",
         s, got.size(), expected.size());
}

// Transmit direction

// The order frame is recognised at beat 5, when its length, ports and SEQ are in
void Bench::on_tx_beat(const MacTx::TxFrame& frame, int beat) {
  if (beat != 5) return;
  const Bytes& b = frame.bytes;
  size_t ip = (b[12] == 0x81 && b[13] == 0x00) ? 18 : 14;
  uint16_t total = (uint16_t)(b[ip + 2] << 8 | b[ip + 3]);
  uint16_t src_port = (uint16_t)(b[ip + 20] << 8 | b[ip + 21]);
  uint32_t seq = (uint32_t)b[ip + 24] << 24 | b[ip + 25] << 16 | b[ip + 26] << 8 | b[ip + 27];
  // Only the newest order that was not refused can own the frame. An older one aborted before
  // its delayed launch never had a frame and must not claim this one.
  for (size_t i = orders.size(); i-- > 0;) {
    PendingOrder& o = orders[i];
    if (o.refused) continue;
    if (o.launched || o.frame_seen) break;
    const SessionModel& m = model.sessions[o.run.order.session];
    size_t header = 40 + (m.ts_on ? 12 : 0);
    if (src_port != m.cfg.local_port || seq != m.snd_nxt ||
        total != header + m.cfg.msg_len[o.run.order.type])
      break;
    o.launched = true;
    o.first_valid = frame.first_valid_cycle;
    o.beat5_cycle = (int64_t)cycle;
    order_frame_ = (int)i;
    break;
  }
}

OrderRecord Bench::record_of(PendingOrder& o) {
  const Strategy::Running* live = strategy.current();
  if (live && live->id == o.run.id) o.run = *live;

  OrderRecord record;
  record.session = o.run.order.session;
  record.type = o.run.order.type;
  record.start_cycle = o.run.start_cycle;
  record.payload_beats = o.run.beats_sent;
  record.tlast_beat = o.run.beats_sent == o.run.beats_total ? o.run.beats_total - 1 : -1;
  record.last_beat_cycle = o.run.last_beat_cycle;
  record.beat_cycles = o.run.beat_cycles;
  int length = model.sessions[record.session].cfg.msg_len[record.type];
  int beats = (length + 7) / 8;
  if (o.run.beats_total != beats) record.tlast_beat = o.run.beats_total - 1;
  int tail = length - (beats - 1) * 8;
  uint8_t keep = tail < 8 ? (uint8_t)((1 << tail) - 1) : 0xff;
  record.keep_error = o.run.order.last_keep >= 0 && o.run.beats_total == beats && o.run.order.last_keep != keep;
  if (!o.run.commit_cycles.empty()) record.commit_cycle = (int64_t)o.run.commit_cycles[0];
  if (!o.run.abort_cycles.empty()) record.abort_cycle = (int64_t)o.run.abort_cycles[0];
  for (auto& [c, late] : o.run.late_cycles)
    record.late.push_back({c, late.beat, late.mask, late.data});
  record.payload = o.run.order.payload;
  return record;
}

void Bench::predict_order(PendingOrder& o) {
  if (o.predicted_valid) return;
  OrderRecord record = record_of(o);
  int64_t beat5 = o.beat5_cycle >= 0 ? o.beat5_cycle : INT64_MAX / 2;
  o.predicted = model.resolve(record, beat5, true);
  o.predicted_valid = true;
  if (o.predicted.fold_uncertain)
    fail("order at @%llu: a late field after t+10 is folded at the commit, so the model cannot "
         "tell SENT from DEADLINE; keep such fields out of the test",
         (unsigned long long)record.start_cycle);
  o.seq = o.predicted.seq;
  if (o.predicted.result == kDeadline) expected_exceptions[reg::kExcDeadline]++;
  if (o.predicted.result == kLength) expected_exceptions[reg::kExcOrderLength]++;
  note("order session %d type %d predicted %s seq %u", record.session, record.type,
       result_name(o.predicted.result), o.predicted.seq);
}

// Ignored strobes and fields are counted once every strobe of the order is known
void Bench::account_strobes(PendingOrder& o) {
  if (!o.finished || !o.result_seen || o.strobes_accounted) return;
  o.strobes_accounted = true;
  int late = 0;
  int s = o.run.order.session;
  if (o.refused) {
    // A refused order is resolved at its start, so every later strobe or field is ignored. It
    // has no frame, so its sequence number is the one its result carried.
    for (uint64_t c : o.run.commit_cycles)
      if (c > o.run.start_cycle) expected_late_records.insert({s, 0, o.result_seq}), late++;
    for (uint64_t c : o.run.abort_cycles)
      if (c > o.run.start_cycle) expected_late_records.insert({s, 1, o.result_seq}), late++;
    for (auto& entry : o.run.late_cycles)
      if (entry.first > o.run.start_cycle)
        expected_late_records.insert({s, 2, late_field_data(entry.second.beat, entry.second.mask)}),
            late++;
  } else {
    OrderRecord record = record_of(o);
    int64_t beat5 = o.beat5_cycle >= 0 ? o.beat5_cycle : INT64_MAX / 2;
    OrderOutcome again = model.resolve(record, beat5, false);
    late = again.late_exceptions;
    // The model has applied the commit by now, so the order's own SEQ is the predicted one
    for (auto& [aux, data] : again.late_records)
      expected_late_records.insert({s, aux, aux == 2 ? data : o.seq});
    int extra_commits = std::max(0, (int)o.run.commit_cycles.size() - 1);
    int extra_aborts = std::max(0, (int)o.run.abort_cycles.size() - 1);
    for (int i = 0; i < extra_commits; i++) expected_late_records.insert({s, 0, o.seq});
    for (int i = 0; i < extra_aborts; i++) expected_late_records.insert({s, 1, o.seq});
    late += extra_commits + extra_aborts;
  }
  expected_exceptions[reg::kExcLateStrobe] += late;
}

bool Bench::ready(int s, int t) const {
  int bit = MTOE_ORDER_READY_BIT(s, t);
  return (top->order_ready[bit / 32] >> (bit % 32)) & 1;
}

bool Bench::ready_all(int s) const {
  for (int t = 0; t < model::kOrderTypes; t++)
    if (!ready(s, t)) return false;
  return true;
}

void Bench::on_order_start(const Strategy::Running& run) {
  PendingOrder o;
  o.run = run;
  int s = run.order.session;
  bool ready = this->ready(s, run.order.type);
  if (!ready) {
    o.refused = true;
    o.predicted.result = kRefused;
    o.predicted.frame_expected = false;
    o.predicted_valid = true;
  }
  orders.push_back(o);
}

void Bench::on_order_finish(const Strategy::Running& run) {
  for (PendingOrder& o : orders) {
    if (o.run.id != run.id) continue;
    o.run = run;
    o.finished = true;
    account_strobes(o);
  }
}

void Bench::on_result(const Strategy::ResultEvent& event) {
  for (PendingOrder& o : orders) {
    if (o.result_seen) continue;
    o.result_seen = true;
    o.result_seq = event.seq;
    if (event.session != o.run.order.session)
      fail("order result for session %d, expected session %d", event.session, o.run.order.session);
    if (o.refused && event.cycle != o.run.start_cycle + 1)
      fail("REFUSED result %llu cycles after the start, expected 1",
           (unsigned long long)(event.cycle - o.run.start_cycle));
    // A result before beat 5 (an abort or a wrong length) is predicted from the strobes so far
    if (!o.predicted_valid) predict_order(o);
    bool tolerated = std::find(tolerated_results.begin(), tolerated_results.end(), event.code) !=
                         tolerated_results.end() &&
                     std::find(tolerated_results.begin(), tolerated_results.end(),
                               o.predicted.result) != tolerated_results.end();
    if (event.code != o.predicted.result && !tolerated)
      fail("order (session %d, start @%llu) result %s, model %s", event.session,
           (unsigned long long)o.run.start_cycle, result_name(event.code),
           result_name(o.predicted.result));
    if (!o.refused && event.seq != o.predicted.seq)
      fail("order result SEQ %u, model %u", event.seq, o.predicted.seq);
    account_strobes(o);
    return;
  }
  fail("order result with no order outstanding (session %d, code %d)", event.session, event.code);
}

void Bench::on_tx_frame(const MacTx::TxFrame& raw) {
  // Order frame
  bool was_order = order_frame_ >= 0;
  if (order_frame_ >= 0) {
    PendingOrder& o = orders[order_frame_];
    order_frame_ = -1;
    predict_order(o);
    o.frame_seen = true;
    bool sent = o.predicted.result == kSent;
    bool tolerated = std::find(tolerated_results.begin(), tolerated_results.end(),
                               o.predicted.result) != tolerated_results.end();
    if (raw.aborted == sent && !tolerated)
      fail("order frame %s, model result %s", raw.aborted ? "poisoned" : "left good",
           result_name(o.predicted.result));
    if (raw.aborted && raw.accept_cycles.size() != 7)
      fail("poisoned order frame has %zu beats, expected tlast on beat 6",
           raw.accept_cycles.size());
    if (!raw.aborted) {
      Frame f;
      std::string error = parse_frame(raw.bytes, f);
      if (error.empty()) {
        if (f.seq != o.predicted.seq) fail("order frame SEQ %u, model %u", f.seq, o.predicted.seq);
        if (f.payload != o.predicted.payload) {
          size_t at = 0;
          while (at < f.payload.size() && at < o.predicted.payload.size() &&
                 f.payload[at] == o.predicted.payload[at])
            at++;
          fail("order frame payload differs from the committed bytes from byte %zu\n  got   %s\n  model %s", at,
               hex_dump(Bytes(f.payload.begin() + std::min(at, f.payload.size()), f.payload.end())).c_str(),
               hex_dump(Bytes(o.predicted.payload.begin() + std::min(at, o.predicted.payload.size()),
                              o.predicted.payload.end()))
                   .c_str());
        }
      }
    }
  }
  if (raw.aborted) return;

  tx_frames_good++;
  pcap.write(raw.first_valid_cycle * 3, raw.bytes);

  Frame f;
  std::string error = parse_frame(raw.bytes, f);
  if (!error.empty()) {
    fail("engine frame does not parse (%s): %s", error.c_str(), hex_dump(raw.bytes).c_str());
    return;
  }
  // Short frames go out unpadded, so every frame ends exactly at its IPv4 total length
  if (raw.bytes.size() != (f.vlan ? 18u : 14u) + f.ip_total_length)
    fail("engine frame of %zu bytes for an IPv4 total length of %u", raw.bytes.size(),
         f.ip_total_length);
  if (!f.ip_checksum_ok) fail("engine frame: bad IPv4 header checksum");
  if (!f.tcp_checksum_ok) fail("engine frame: bad TCP checksum: %s", hex_dump(raw.bytes, 96).c_str());
  int s = peer.find(f);
  bool old_key = false;
  if (s < 0) {
    s = old_connection_of(f);
    old_key = s >= 0;
  }
  if (s < 0) {
    fail("engine frame for no configured session: %s", hex_dump(raw.bytes, 64).c_str());
    return;
  }
  tx_log.push_back(f);
  tx_log_cycle.push_back(raw.first_valid_cycle);
  note("tx frame: session %d %s SEQ %u ACK %u, %zu bytes of payload%s", s, flags_text(f.flags).c_str(), f.seq, f.ack,
       f.payload.size(), old_key ? ", old connection's addresses" : "");
  check_engine_frame(s, f, raw, was_order, old_key);
  // The peer has moved on to the new 4-tuple, so the old connection's RST reaches nobody
  if (!old_key) peer.from_engine(f, cycle);
}

static bool same_key(const Frame& f, const SessionConfig& c) {
  return f.src_ip == c.local_ip && f.dst_ip == c.peer_ip && f.src_port == c.local_port && f.dst_port == c.peer_port;
}

// Session whose RST this is when the peer has already moved to a new 4-tuple: one owed by the
// connection before the latest OPEN, or by the latest connection after its session was given new
// addresses for the next OPEN
int Bench::old_connection_of(const Frame& f) const {
  if (!(f.flags & kRst)) return -1;
  for (int s = 0; s < kSessions; s++) {
    if (!old_rst[s].empty() && same_key(f, old_cfg[s])) return s;
    if (!expected_rst[s].empty() && same_key(f, connection_cfg[s])) return s;
  }
  return -1;
}

void Bench::check_engine_frame(int s, const Frame& f, const MacTx::TxFrame& raw, bool was_order, bool old_key) {
  SessionModel& m = model.sessions[s];
  uint64_t cycle_of_frame = raw.first_valid_cycle;
  bool reopened = !old_rst[s].empty();
  bool old_rst_frame = (f.flags & kRst) && reopened &&
                       std::find(old_rst[s].begin(), old_rst[s].end(), f.seq) != old_rst[s].end();
  if (old_key && !old_rst_frame &&
      std::find(expected_rst[s].begin(), expected_rst[s].end(), f.seq) == expected_rst[s].end()) {
    fail("session %d: RST SEQ %u with the old connection's addresses, which owes no such RST", s, f.seq);
    return;
  }
  if (old_rst_frame && !same_key(f, old_cfg[s]))
    fail("session %d: RST of the old connection (SEQ %u) does not carry its addresses and ports", s, f.seq);
  const SessionConfig& c = old_rst_frame ? old_cfg[s] : old_key ? connection_cfg[s] : m.cfg;

  // Ethernet and IPv4
  if (f.dst_mac != c.peer_mac || f.src_mac != model.global.mac)
    fail("session %d: frame MAC addresses differ from the configuration", s);
  if (f.vlan != c.vlan || (f.vlan && f.tci != c.tci))
    fail("session %d: VLAN tag %s (TCI 0x%04x), configured %s", s, f.vlan ? "present" : "absent",
         f.tci, c.vlan ? "present" : "absent");
  if (f.ttl != c.ttl) fail("session %d: TTL %u, configured %u", s, f.ttl, c.ttl);
  if (f.tos >> 2 != c.dscp) fail("session %d: DSCP %u, configured %u", s, f.tos >> 2, c.dscp);
  if (f.frag != 0x4000) fail("session %d: IP flags/offset 0x%04x, expected DF only", s, f.frag);
  if (f.ihl != 5) fail("session %d: IP options sent", s);

  bool syn = f.flags & kSyn;
  bool synack = syn && (f.flags & kAck);

  // A SYN-ACK granted before an ABORT took effect is sent whole
  if (synack && abort_done[s] && raw.first_valid_cycle <= abort_done[s] && f.seq == abort_iss[s] &&
      f.ack == abort_rcv_nxt[s] && (reopened || m.state == kClosed)) {
    int32_t& id = reopened ? old_ip_id[s] : last_ip_id_[s];
    if (id >= 0 && f.ip_id != (uint16_t)(id + 1))
      fail("session %d: IP ID %u of the old SYN-ACK after %d", s, f.ip_id, id);
    id = f.ip_id;
    note("session %d: SYN-ACK presented before the ABORT read done", s);
    return;
  }

  // RST owed by the connection before the latest OPEN. It must leave before the new SYN.
  if (old_rst_frame) {
    old_rst[s].erase(std::find(old_rst[s].begin(), old_rst[s].end(), f.seq));
    if (syn_since_open[s]) fail("session %d: RST of the old connection (SEQ %u) after the new SYN", s, f.seq);
    if (f.flags != kRst || !f.payload.empty())
      fail("session %d: old connection's RST has flags %s", s, flags_text(f.flags).c_str());
    size_t bare_header = old_cfg[s].vlan ? 58 : 54;
    bool bare_ok = old_bare_ok[s] && f.header_bytes == bare_header && f.raw_options.empty();
    if (f.header_bytes != old_header[s] && !bare_ok)
      fail("session %d: old connection's RST header of %zu bytes, expected %zu", s, f.header_bytes, old_header[s]);
    if (old_ip_id[s] >= 0 && f.ip_id != (uint16_t)(old_ip_id[s] + 1))
      fail("session %d: old connection's RST IP ID %u after %d", s, f.ip_id, old_ip_id[s]);
    old_ip_id[s] = f.ip_id;
    return;
  }
  if (syn && !synack) syn_since_open[s] = true;
  if (synack || !(f.flags & (kSyn | kRst))) slot_seen[s] = true;

  if (syn && last_ip_id_[s] >= 0 && m.state == kSynSent && f.ip_id == 0) last_ip_id_[s] = -1;
  if (last_ip_id_[s] >= 0 && f.ip_id != (uint16_t)(last_ip_id_[s] + 1))
    fail("session %d: IP ID %u after %d, expected one more per good frame", s, f.ip_id,
         last_ip_id_[s]);
  if (last_ip_id_[s] < 0 && f.ip_id != 0) fail("session %d: first IP ID after OPEN is %u", s, f.ip_id);
  last_ip_id_[s] = f.ip_id;

  // SYN, and the SYN-ACK of a simultaneous open, which answers the peer's options
  if (syn) {
    bool want_ws = synack ? m.ws_on : c.want_wscale;
    bool want_ts = synack ? m.ts_on : c.want_ts;
    // A SYN granted before a crossed SYN moved the session on is sent whole from the old slot
    bool granted_before = !synack && left_syn_sent[s] && cycle_of_frame < left_syn_sent[s] + kGrantToFirstBeat;
    if (m.state != (synack ? kSynReceived : kSynSent) && !granted_before)
      fail("session %d: %s in state %s", s, synack ? "SYN-ACK" : "SYN", state_name(m.state));
    if (f.seq != m.iss) fail("session %d: SYN SEQ %u, ISN %u", s, f.seq, m.iss);
    if (synack && f.ack != m.rcv_nxt)
      fail("session %d: SYN-ACK acknowledges %u, the peer's ISN + 1 is %u", s, f.ack, m.rcv_nxt);
    if (synack && want_ts && f.options.tsecr != m.ts_recent)
      fail("session %d: SYN-ACK TSecr %u, the peer's TSval %u", s, f.options.tsecr, m.ts_recent);
    if (!f.options.has_mss || f.options.mss != c.mss)
      fail("session %d: SYN MSS option %s %u, configured %u", s,
           f.options.has_mss ? "" : "missing", f.options.mss, c.mss);
    if (f.options.has_wscale != want_ws || (want_ws && f.options.wscale != c.wscale))
      fail("session %d: SYN window scale option wrong", s);
    if (f.options.has_ts != want_ts) fail("session %d: SYN timestamp option wrong", s);
    Bytes layout;
    if (want_ts) layout.insert(layout.end(), {1, 1, 8, 10});
    size_t ts_at = layout.size();
    if (want_ts) layout.resize(layout.size() + 8);
    layout.insert(layout.end(), {2, 4, (uint8_t)(c.mss >> 8), (uint8_t)c.mss});
    if (want_ws) layout.insert(layout.end(), {1, 3, 3, c.wscale});
    Bytes got = f.raw_options;
    if (got.size() == layout.size() && want_ts)
      std::copy(layout.begin() + ts_at, layout.begin() + ts_at + 8, got.begin() + ts_at);
    if (got != layout)
      fail("session %d: SYN options %s, expected NOP NOP TS, MSS, NOP WS layout %s", s,
           hex_dump(f.raw_options).c_str(), hex_dump(layout).c_str());
    if (f.window != std::min<uint32_t>(65535, c.rcv_wnd))
      fail("session %d: SYN window %u, expected %u", s, f.window,
           std::min<uint32_t>(65535, c.rcv_wnd));
    return;
  }

  // Header layout of every later frame. A RST read from the SYN slot that OPEN built has no
  // options, even when timestamps were agreed, because the SYN-ACK rebuild never ran.
  bool bare_rst = (f.flags & kRst) && f.raw_options.empty() && !slot_seen[s];
  bool ts_expected = m.ts_on && !bare_rst;
  size_t expected_header = (c.vlan ? 58 : 54) + (ts_expected ? 12 : 0);
  if (f.header_bytes != expected_header)
    fail("session %d: header of %zu bytes, expected %zu", s, f.header_bytes, expected_header);
  if (ts_expected) {
    if (!f.options.has_ts || f.raw_options.size() != 12 || f.raw_options[0] != 1 ||
        f.raw_options[1] != 1)
      fail("session %d: timestamps agreed but the option is not NOP, NOP, TS", s);
    if (f.options.has_ts) {
      if (seq_lt(f.options.tsval, last_tsval_[s]))
        fail("session %d: TSval went back from %u to %u", s, last_tsval_[s], f.options.tsval);
      last_tsval_[s] = f.options.tsval;
      if (seq_gt(f.options.tsecr, m.ts_recent))
        fail("session %d: TSecr %u beyond TS.Recent %u", s, f.options.tsecr, m.ts_recent);
    }
  } else if (!f.raw_options.empty()) {
    fail("session %d: options sent although timestamps were not agreed", s);
  }

  if (f.flags & kRst) {
    auto& queue = expected_rst[s];
    auto it = std::find(queue.begin(), queue.end(), f.seq);
    if (it == queue.end())
      fail("session %d: unexpected RST with SEQ %u", s, f.seq);
    else if (rst_any_of[s])
      queue.clear();
    else
      queue.erase(it);
    return;
  }
  if (!(f.flags & kAck)) fail("session %d: frame without ACK: %s", s, flags_text(f.flags).c_str());
  // The window is judged against every right edge the model had while RCV.NXT was this ACK
  bool ack_known = false, window_ok = false;
  uint32_t window = 0;
  for (auto& [nxt, lim] : m.edges) {
    if (nxt != f.ack) continue;
    ack_known = true;
    window = std::min<uint32_t>(65535, (lim - nxt) >> m.rcv_shift);
    if (f.window == window) window_ok = true;
  }
  if (!ack_known)
    fail("session %d: ACK %u was never the model's RCV.NXT (now %u)", s, f.ack, m.rcv_nxt);
  else if (!window_ok)
    fail("session %d: window %u at ACK %u, expected %u", s, f.window, f.ack, window);
  if (seq_gt(f.ack, m.rcv_nxt))
    fail("session %d: ACK %u beyond the model's RCV.NXT %u", s, f.ack, m.rcv_nxt);
  if (check_ack_monotonic && ack_seen_[s] && seq_lt(f.ack, last_ack_sent_[s]))
    fail("session %d: ACK went back from %u to %u", s, last_ack_sent_[s], f.ack);
  ack_seen_[s] = true;
  last_ack_sent_[s] = f.ack;

  // Payload: the order frame was checked above, anything else is a retransmission
  if (!f.payload.empty()) {
    if (was_order) return;
    const Segment* match = nullptr;
    for (const Segment& segment : m.segments)
      if (segment.seq == f.seq) match = &segment;
    if (!match) {
      for (const Segment& segment : closed_segments[s])
        if (segment.seq == f.seq && segment.data == f.payload) {
          retransmissions.push_back({s, f.seq, cycle_of_frame, false});
          return;
        }
    }
    // A retransmission granted before a received segment's close is published is sent whole.
    // Beat 0 comes at least two cycles after the grant, so a frame that starts by the published
    // cycle plus one was granted while the session was still open.
    if (!match && m.state == kClosed && cycle_of_frame < close_published[s] + kGrantToFirstBeat) {
      for (const Segment& segment : m.segments_at_close)
        if (segment.seq == f.seq && segment.data == f.payload) {
          retransmissions.push_back({s, f.seq, cycle_of_frame, false});
          note("session %d: retransmission of SEQ %u, beat 0 at %lld cycles from the published close", s, f.seq,
               (long long)(cycle_of_frame - close_published[s]));
          return;
        }
    }
    // A retransmission decided just before an ACK moved SND.UNA can still send the segment that
    // ACK covered. Several ACKs may have entered since the decision, some of them while the frame
    // was on the wire, so the segment must only have been unacknowledged before one of them.
    uint32_t end = f.seq + (uint32_t)f.payload.size();
    bool recently_covered = false;
    for (auto& [entered, before] : una_history_[s])
      if (cycle_of_frame <= entered + kStaleRetransmitCycles && seq_ge(f.seq, before)) recently_covered = true;
    if (!match && seq_le(end, m.snd_una) && recently_covered) {
      stale_retransmissions++;
      note("session %d: retransmission of SEQ %u acknowledged %lld cycles before its first beat", s, f.seq,
           (long long)(cycle_of_frame - snd_una_moved_[s]));
      for (size_t i = 0; i < f.payload.size(); i++)
        if (m.committed_at(f.seq + (uint32_t)i) != f.payload[i]) {
          fail("session %d: retransmitted byte at SEQ %u differs from the committed stream", s, f.seq + (uint32_t)i);
          break;
        }
      return;
    }
    if (!match) {
      fail("session %d: data frame SEQ %u len %zu matches no unacknowledged segment (SND.UNA %u, before the last "
           "ACK %u, which entered %lld cycles before the first beat)",
           s, f.seq, f.payload.size(), m.snd_una, old_snd_una_[s], (long long)(cycle_of_frame - snd_una_moved_[s]));
      std::string held;
      for (const Segment& segment : m.segments) held += " " + std::to_string(segment.seq) + "+" + std::to_string(segment.len);
      printf("  model segments:%s\n  SND.NXT %u, payload %s\n", held.empty() ? " none" : held.c_str(), m.snd_nxt,
             hex_dump(f.payload).c_str());
      return;
    }
    // Every byte against the committed stream at its SEQ, which may wrap past 2^32
    for (size_t i = 0; i < f.payload.size(); i++) {
      uint32_t at = f.seq + (uint32_t)i;
      int committed = m.committed_at(at);
      if (committed != f.payload[i]) {
        fail("session %d: retransmitted byte at SEQ %u is 0x%02x, committed %s0x%02x", s, at,
             f.payload[i], committed < 0 ? "nothing, not " : "", committed & 0xff);
        break;
      }
    }
    for (const Segment& segment : m.segments) {
      if (seq_gt(segment.seq + segment.len, m.snd_una)) {
        if (&segment != match)
          fail("session %d: retransmitted SEQ %u while SEQ %u is the first unacknowledged", s,
               f.seq, segment.seq);
        break;
      }
    }
    bool fast = fast_owed[s];
    retransmissions.push_back({s, f.seq, cycle_of_frame, fast});
    if (fast) {
      fast_owed[s] = false;
      // The bound applies from the third duplicate ACK on an idle link. Partial ACKs and busy
      // links are printed for information.
      int64_t wait = (int64_t)(cycle_of_frame - fast_owed_cycle[s]);
      if (fast_owed_idle[s] && mac_tx.frames == fast_owed_frames[s] + 1) {
        note("fast retransmission of SEQ %u after %lld cycles on an idle link", f.seq, (long long)wait);
        measure("fast_retransmit_cycles", fast_target).add(wait);
      } else
        printf("fast retransmission of SEQ %u after %lld cycles (partial ACK, or another frame first)\n", f.seq,
               (long long)wait);
    } else {
      model.rto_fired(s);
    }
    return;
  }

  // FIN, pure ACK or window probe
  if (f.flags & kFin) {
    if (!m.fin_sent || f.seq != m.snd_nxt - 1)
      fail("session %d: FIN SEQ %u, model SND.NXT %u (FIN %s)", s, f.seq, m.snd_nxt,
           m.fin_sent ? "sent" : "not requested");
    return;
  }
  // Before its FIN goes out an ACK still carries the SEQ below it. A probe built before an ACK
  // moved SND.UNA keeps the SEQ below the old SND.UNA.
  bool before_fin = m.fin_sent && f.seq == m.snd_nxt - 1;
  bool old_probe = snd_una_moved_[s] >= cycle_of_frame && f.seq == old_snd_una_[s] - 1;
  if (f.seq != m.snd_nxt && f.seq != m.snd_una - 1 && !before_fin && !old_probe)
    fail("session %d: ACK frame SEQ %u, model SND.NXT %u", s, f.seq, m.snd_nxt);
}
