// Self-check of the packet library and the reference model on hand-worked cases
#include <algorithm>
#include <cstdio>

#include "../model/engine_model.h"
#include "../net.h"

using namespace model;

static int failures = 0;
#define CHECK(cond)                                                  \
  do {                                                               \
    if (!(cond)) {                                                   \
      printf("FAIL %s:%d: %s\n", __FILE__, __LINE__, #cond);         \
      failures++;                                                    \
    }                                                                \
  } while (0)

struct Fixture {
  EngineModel engine;
  Frame base;
  uint32_t peer_seq = 5000;

  Fixture(uint32_t isn = 1000) {
    engine.global.mac = {2, 0, 0, 0, 0, 1};
    SessionConfig& c = engine.sessions[0].cfg;
    c.peer_mac = {2, 0, 0, 0, 0, 2};
    c.local_ip = 0x0a000001;
    c.peer_ip = 0x0a000002;
    c.local_port = 40000;
    c.peer_port = 9000;
    c.wscale = 3;
    c.rcv_wnd = 4096;
    c.isn = isn;
    c.msg_len[0] = 64;
    c.msg_len[1] = 300;
    c.msg_len[2] = 8;
    c.msg_len[3] = 8;
    base.dst_mac = engine.global.mac;
    base.src_mac = c.peer_mac;
    base.src_ip = c.peer_ip;
    base.dst_ip = c.local_ip;
    base.src_port = c.peer_port;
    base.dst_port = c.local_port;
    engine.insert(0);
    engine.open(0);
  }

  RxOutcome send(Frame f) { return engine.receive(build_frame(f), false); }

  void establish(uint16_t window = 1000, bool ts = true) {
    Frame f = base;
    f.flags = kSyn | kAck;
    f.seq = peer_seq;
    f.ack = engine.sessions[0].iss + 1;
    f.window = window;
    f.options.has_mss = true;
    f.options.mss = 1400;
    f.options.has_wscale = true;
    f.options.wscale = 2;
    f.options.has_ts = ts;
    f.options.tsval = 100;
    send(f);
    peer_seq++;
  }

  Frame data(uint32_t seq, size_t len, uint32_t tsval = 200) {
    Frame f = base;
    f.flags = kAck | kPsh;
    f.seq = seq;
    f.ack = engine.sessions[0].snd_nxt;
    f.window = 1000;
    f.options.has_ts = true;
    f.options.tsval = tsval;
    for (size_t i = 0; i < len; i++) f.payload.push_back((uint8_t)(seq + i));
    return f;
  }
};

static void checksums() {
  // RFC 1071 section 3 example
  uint8_t bytes[] = {0x00, 0x01, 0xf2, 0x03, 0xf4, 0xf5, 0xf6, 0xf7};
  CHECK(csum_fold(csum_add(0, bytes, sizeof bytes)) == 0xddf2);

  Frame f;
  f.src_ip = 0xc0a80001;
  f.dst_ip = 0xc0a80002;
  f.flags = kAck;
  f.payload = {1, 2, 3};
  Frame back;
  CHECK(parse_frame(build_frame(f), back).empty());
  CHECK(back.ip_checksum_ok && back.tcp_checksum_ok);
  CHECK(back.payload == f.payload);

  // RFC 1624 section 3 incremental update agrees with a recomputation
  Bytes frame = build_frame(f);
  uint16_t hc = (uint16_t)(frame[50] << 8 | frame[51]);
  uint16_t m = (uint16_t)(frame[54] << 8 | frame[55]);
  uint16_t m2 = 0xbeef;
  uint16_t updated = ~csum_fold((uint16_t)~hc + (uint32_t)(uint16_t)~m + m2) & 0xffff;
  frame[54] = 0xbe;
  frame[55] = 0xef;
  CHECK(parse_frame(frame, back).empty());
  frame[50] = updated >> 8;
  frame[51] = updated & 0xff;
  CHECK(parse_frame(frame, back).empty() && back.tcp_checksum_ok);
}

static void handshake_and_receive() {
  Fixture x;
  x.establish();
  SessionModel& m = x.engine.sessions[0];
  CHECK(m.state == kEstablished);
  CHECK(m.rcv_nxt == 5001);
  CHECK(m.snd_wnd == 1000);  // SYN window is not scaled
  CHECK(m.snd_shift == 2 && m.rcv_shift == 3 && m.ts_on && m.ts_recent == 100);

  // In order, then out of order, then the gap
  RxOutcome a = x.send(x.data(5001, 10));
  CHECK(a.reason == kDropNone && a.good.size() == 10 && m.rcv_nxt == 5011);
  RxOutcome b = x.send(x.data(5021, 10));
  CHECK(b.reason == kDropOutOfOrder && (b.owed & kOweDupAck) && b.good.empty());
  RxOutcome c = x.send(x.data(5011, 20));
  CHECK(c.good.size() == 20 && m.rcv_nxt == 5031);

  // Overlap delivers only the new part
  RxOutcome d = x.send(x.data(5021, 20));
  CHECK(d.good.size() == 10 && d.deliver_seq == 5031 && m.rcv_nxt == 5041);

  // Old duplicate is outside the window
  RxOutcome e = x.send(x.data(5001, 10));
  CHECK(e.reason == kDropSeqWindow && (e.owed & kOweAck));

  // PAWS
  RxOutcome p = x.send(x.data(5041, 10, 150));
  CHECK(p.reason == kDropPaws && m.rcv_nxt == 5041);

  // Window trim on the right
  RxOutcome w = x.send(x.data(5041 + 4090, 20));
  CHECK(w.reason == kDropOutOfOrder);

  // RST in window but not exact, then exact
  Frame rst = x.base;
  rst.flags = kRst;
  rst.seq = 5045;
  RxOutcome r1 = x.send(rst);
  CHECK(r1.reason == kDropRstChallenge && (r1.owed & kOweChallenge) && m.state == kEstablished);
  rst.seq = 5041 + 5000;
  CHECK(x.send(rst).reason == kDropRstInvalid);

  // SYN in a synchronised state
  Frame syn = x.data(5041, 0);
  syn.flags = kSyn;
  CHECK(x.send(syn).reason == kDropSynChallenge);

  // ACK beyond SND.NXT
  Frame ack = x.data(5041, 0);
  ack.ack = m.snd_nxt + 10;
  RxOutcome bad = x.send(ack);
  CHECK(bad.reason == kDropAckInvalid && (bad.owed & kOweAck));

  rst.seq = 5041;
  RxOutcome r2 = x.send(rst);
  CHECK(r2.reset && m.state == kClosed);
}

static void orders_and_buffer() {
  Fixture x(0xffffff80u);  // SEQ wraps within the first orders
  x.establish(60000);
  SessionModel& m = x.engine.sessions[0];
  CHECK(x.engine.order_ready(0));

  OrderRecord o;
  o.session = 0;
  o.type = 0;
  o.start_cycle = 100;
  o.payload_beats = 8;
  o.tlast_beat = 7;
  o.last_beat_cycle = 107;
  o.commit_cycle = 108;
  o.payload = Bytes(64, 0x11);
  o.late.push_back({105, 2, 0x0f, 0x44332211});
  OrderOutcome sent = x.engine.resolve(o, 112, true);
  CHECK(sent.result == kSent && sent.seq == 0xffffff81u);
  CHECK(sent.payload[16] == 0x11 && sent.payload[17] == 0x22 && sent.payload[20] == 0x11);
  CHECK(m.snd_nxt == 0xffffff81u + 64 && m.pages_in_use() == 1);

  // Abort wins a tie, no sequence space used
  o.abort_cycle = 108;
  OrderOutcome tie = x.engine.resolve(o, 112, true);
  CHECK(tie.result == kAborted && m.snd_nxt == 0xffffff81u + 64 && !tie.late_exception);

  // Commit then abort: commit stands and the abort is reported
  o.abort_cycle = 109;
  CHECK(x.engine.resolve(o, 112, false).result == kSent);
  CHECK(x.engine.resolve(o, 112, false).late_exceptions == 1);

  // A commit in the beat 5 cycle counts, one in the deadline cycle is late and reported
  o.abort_cycle = -1;
  o.commit_cycle = 112;
  CHECK(x.engine.resolve(o, 112, false).result == kSent);

  // The last payload beat must be taken by r-2, and a field folded from r-1 on is too late
  o.last_beat_cycle = 110;
  CHECK(x.engine.resolve(o, 112, false).result == kSent);
  o.last_beat_cycle = 111;
  CHECK(x.engine.resolve(o, 112, false).result == kDeadline);
  o.last_beat_cycle = 107;
  o.late.push_back({110, 1, 0xff, 0});
  CHECK(x.engine.resolve(o, 112, false).result == kSent);
  o.late.back().cycle = 111;
  CHECK(x.engine.resolve(o, 112, false).result == kDeadline);
  o.late.back().cycle = 112;
  CHECK(x.engine.resolve(o, 112, false).result == kDeadline);
  o.late.pop_back();
  o.commit_cycle = 113;
  CHECK(x.engine.resolve(o, 112, false).result == kDeadline);
  CHECK(x.engine.resolve(o, 112, false).late_exceptions == 1);

  // An abort in the deadline cycle turns DEADLINE into ABORTED, one after it is reported
  o.commit_cycle = -1;
  o.abort_cycle = 113;
  CHECK(x.engine.resolve(o, 112, false).result == kAborted);
  CHECK(x.engine.resolve(o, 112, false).late_exceptions == 0);
  o.abort_cycle = 114;
  CHECK(x.engine.resolve(o, 112, false).result == kDeadline);
  CHECK(x.engine.resolve(o, 112, false).late_exceptions == 1);
  o.abort_cycle = -1;
  o.commit_cycle = -1;
  CHECK(x.engine.resolve(o, 112, false).result == kDeadline);

  // Short packet
  o.commit_cycle = 108;
  o.tlast_beat = 5;
  CHECK(x.engine.resolve(o, 112, false).result == kLength);

  // Window closes in flight
  o.tlast_beat = 7;
  m.snd_wnd = 70;
  CHECK(x.engine.resolve(o, 112, false).result == kWindow);
  CHECK(!x.engine.order_ready(0));
  m.snd_wnd = 60000;

  // 300-byte orders take two pages; 32 of them hit the session cap
  o.type = 1;
  o.payload = Bytes(300, 0x22);
  o.tlast_beat = 37;
  o.payload_beats = 38;
  m.snd_wnd = 1u << 30;
  for (int i = 0; i < 31; i++) CHECK(x.engine.resolve(o, 150, true).result == kSent);
  CHECK(m.pages_in_use() == 63);
  CHECK(!x.engine.order_ready(0));
  CHECK(x.engine.free_pages() == kPages - 63);

  // Cumulative ACK across the wrap frees whole segments only
  Frame ack = x.data(x.engine.sessions[0].rcv_nxt, 0);
  ack.ack = 0xffffff81u + 64 + 300 + 10;
  ack.window = 60000;
  x.send(ack);
  CHECK(m.pages_in_use() == 60);

  // Three duplicate ACKs, then a partial ACK
  for (int i = 0; i < 3; i++) {
    RxOutcome d = x.send(ack);
    CHECK(((d.owed & kOweFastRtx) != 0) == (i == 2));
  }
  CHECK(x.send(ack).owed == 0);
  ack.ack = 0xffffff81u + 64 + 600;
  CHECK(x.send(ack).owed & kOweFastRtx);
  ack.ack = m.snd_nxt;
  CHECK((x.send(ack).owed & kOweFastRtx) == 0);
  CHECK(m.pages_in_use() == 0 && !m.recovering);
}

// An exact RST frees the list, but the segments held at that moment are kept for a retransmission
// granted before the close took effect
static void close_with_segments() {
  Fixture x;
  x.establish(60000);
  SessionModel& m = x.engine.sessions[0];
  OrderRecord o;
  o.session = 0;
  o.type = 0;
  o.start_cycle = 100;
  o.payload_beats = 8;
  o.tlast_beat = 7;
  o.last_beat_cycle = 107;
  o.commit_cycle = 108;
  o.payload = Bytes(64, 0x5a);
  uint32_t first = m.snd_nxt;
  CHECK(x.engine.resolve(o, 112, true).result == kSent);
  CHECK(x.engine.resolve(o, 112, true).result == kSent);

  Frame rst = x.base;
  rst.flags = kRst;
  rst.seq = m.rcv_nxt;
  CHECK(x.send(rst).reset && m.state == kClosed);
  CHECK(m.segments.empty() && m.pages_in_use() == 0 && x.engine.free_pages() == kPages);
  CHECK(m.segments_at_close.size() == 2 && m.segments_at_close[0].seq == first &&
        m.segments_at_close[1].seq == first + 64 && m.segments_at_close[1].data == o.payload);
  x.engine.open(0);
  CHECK(m.segments_at_close.empty());
}

// TIME-WAIT: the peer's FIN again is acknowledged without a drop, PAWS first, other old segments
// are SEQ_WINDOW
static void time_wait_fin() {
  Fixture x;
  x.establish(60000);
  SessionModel& m = x.engine.sessions[0];
  CHECK(x.engine.close(0) == 0);
  Frame ack = x.data(m.rcv_nxt, 0);
  ack.flags = kAck;
  ack.ack = m.snd_nxt;
  x.send(ack);
  CHECK(m.state == kFinWait2);
  Frame fin = x.data(m.rcv_nxt, 10, 300);
  fin.flags = kAck | kFin;
  x.send(fin);
  CHECK(m.state == kTimeWait);
  uint64_t window_drops = x.engine.drop_counts[kDropSeqWindow];
  RxOutcome again = x.send(fin);
  CHECK(again.reason == kDropNone && (again.owed & kOweAck) && m.state == kTimeWait);
  Frame bare = x.data(m.rcv_nxt - 1, 0, 300);
  bare.flags = kAck | kFin;
  CHECK(x.send(bare).reason == kDropNone);
  CHECK(x.engine.drop_counts[kDropSeqWindow] == window_drops);
  Frame stale = fin;
  stale.options.tsval = 299;
  CHECK(x.send(stale).reason == kDropPaws);
  Frame old = x.data(m.rcv_nxt - 5, 4, 300);
  RxOutcome dropped = x.send(old);
  CHECK(dropped.reason == kDropSeqWindow && (dropped.owed & kOweAck));
  Frame early = fin;
  early.seq -= 1;
  CHECK(x.send(early).reason == kDropSeqWindow);
}

// The send window moves only for an ACK at or above SND.UNA and a newer SEQ, or the same SEQ and
// a newer ACK
static void window_update_rule() {
  Fixture x;
  x.establish(60000);
  SessionModel& m = x.engine.sessions[0];
  OrderRecord o;
  o.session = 0;
  o.type = 0;
  o.start_cycle = 100;
  o.payload_beats = 8;
  o.tlast_beat = 7;
  o.last_beat_cycle = 107;
  o.commit_cycle = 108;
  o.payload = Bytes(64, 0x11);
  CHECK(x.engine.resolve(o, 112, true).result == kSent);
  Frame ack = x.data(m.rcv_nxt, 0);
  ack.flags = kAck;
  x.send(ack);
  const uint32_t wnd = m.snd_wnd;
  CHECK(m.snd_una == m.snd_nxt && wnd == 1000u << 2);
  CHECK(x.send(x.data(m.rcv_nxt, 10)).reason == kDropNone);
  Frame older = x.data(m.rcv_nxt, 10);
  older.ack = m.snd_una - 1;
  older.window = 0;
  CHECK(x.send(older).reason == kDropNone && m.snd_wnd == wnd);
  Frame same = x.data(m.rcv_nxt, 0);
  same.flags = kAck;
  same.window = 0;
  x.send(same);
  CHECK(m.snd_wnd == 0);
}

// Drop reasons in code order, with TRUNCATED third
static void drop_order() {
  Fixture x;
  Frame f = x.data(7000, 40);
  Frame parsed;
  Bytes good = build_frame(f);
  CHECK(x.engine.validate(good, false, parsed) == kDropNone);

  Bytes cut(good.begin(), good.end() - 4);
  CHECK(x.engine.validate(cut, false, parsed) == kDropTruncated);
  cut[0] ^= 0x40;
  CHECK(x.engine.validate(cut, false, parsed) == kDropTruncated);
  CHECK(x.engine.validate(cut, true, parsed) == kDropMacError);

  Bytes broadcast = good;
  for (int i = 0; i < 6; i++) broadcast[i] = 0xff;
  CHECK(x.engine.validate(broadcast, false, parsed) == kDropDstMac);

  // Data offset 15 reaches past the end of a 60-byte frame
  Frame small = x.data(7000, 0);
  small.options.has_ts = false;
  Bytes offset = build_frame(small);
  CHECK(offset.size() == 60);
  offset[14 + 32] = 0xf0;
  CHECK(x.engine.validate(offset, false, parsed) == kDropTruncated);
  offset[14 + 32] = 0x60;
  CHECK(x.engine.validate(offset, false, parsed) == kDropTcpHeader);

  // Repeated option: the last value counts, and a scale above 14 is taken as 14
  Frame repeated = x.data(7000, 0);
  repeated.raw_options = {3, 3, 9, 3, 3, 15, 1, 1, 8, 10, 0, 0, 0, 1, 0, 0, 0, 0};
  repeated.raw_options.resize(20, 0);
  Bytes options = build_frame(repeated);
  CHECK(x.engine.validate(options, false, parsed) == kDropNone);
  CHECK(parsed.options.has_wscale && parsed.options.wscale == 15 && parsed.options.has_ts);
}

// Receive window edge, the FIN on it, an old ACK and readiness per type
static void window_and_ready() {
  Fixture x;
  x.establish(1000);
  SessionModel& m = x.engine.sessions[0];
  uint32_t start = m.rcv_nxt;
  CHECK(m.rcv_lim == start + 4096);

  // A shrink keeps the edge until RCV.NXT + RCV.WND passes it
  CHECK(x.engine.window(0, 1000) == 0);
  CHECK(m.rcv_lim == start + 4096);
  x.send(x.data(start, 3000));
  CHECK(m.rcv_nxt == start + 3000 && m.rcv_lim == start + 4096);
  x.send(x.data(start + 3000, 500));
  CHECK(m.rcv_nxt == start + 3500 && m.rcv_lim == start + 4500);

  // Data is trimmed to the edge, and a FIN on the edge is one past the window
  Frame edge = x.data(m.rcv_nxt, 1000);
  edge.flags |= kFin;
  x.send(edge);
  CHECK(m.rcv_nxt == start + 4500 && m.state == kEstablished);
  Frame inside = x.data(m.rcv_nxt, 999);
  inside.flags |= kFin;
  x.send(inside);
  CHECK(m.rcv_nxt == start + 5500 && m.state == kCloseWait);

  // An ACK below SND.UNA - MAX.SND.WND owes a challenge ACK, one on the bound nothing
  Frame old = x.data(m.rcv_nxt, 0);
  old.ack = m.snd_una - m.max_snd_wnd;
  RxOutcome on_bound = x.send(old);
  CHECK(on_bound.reason == kDropNone && on_bound.owed == 0);
  old.ack -= 1;
  RxOutcome below = x.send(old);
  CHECK(below.reason == kDropAckInvalid && (below.owed & kOweChallenge));

  // Each type judged on its own length: 50 bytes of window fit the two 8-byte types only
  Fixture y;
  y.establish(1000);
  SessionModel& n = y.engine.sessions[0];
  n.snd_wnd = 50;
  CHECK(!y.engine.order_ready(0, 0) && !y.engine.order_ready(0, 1));
  CHECK(y.engine.order_ready(0, 2) && y.engine.order_ready(0, 3) && !y.engine.order_ready(0));
}

// A SYN in SYN-SENT leads to SYN-RECEIVED, the peer's SYN-ACK then establishes
static void simultaneous_open() {
  Fixture x;
  SessionModel& m = x.engine.sessions[0];
  Frame syn = x.base;
  syn.flags = kSyn;
  syn.seq = 9000;
  syn.window = 2000;
  syn.options.has_mss = true;
  syn.options.mss = 1200;
  syn.options.has_wscale = true;
  syn.options.wscale = 1;
  RxOutcome first = x.send(syn);
  CHECK(m.state == kSynReceived && (first.owed & kOweSynAck) && m.ws_on && !m.ts_on);
  Frame synack = syn;
  synack.flags = kSyn | kAck;
  synack.ack = m.iss + 1;
  RxOutcome second = x.send(synack);
  CHECK(second.established && m.state == kEstablished && m.snd_una == m.iss + 1 && m.snd_wnd == 2000);
}

// Overlay entries are counted in beats, so only a twelfth beat of 16 or more finds it full
static void overlay() {
  OrderRecord o;
  o.start_cycle = 100;
  o.payload_beats = 30;
  for (int k = 0; k < 12; k++) o.late.push_back({100u + (uint64_t)k, 16 + k % 9, 1, 0});
  o.late.push_back({112, 4, 1, 0});
  std::vector<bool> refused = overlay_refused(o, 240, 200);
  CHECK(std::count(refused.begin(), refused.end(), true) == 0);

  o.late.clear();
  for (int k = 0; k < 11; k++) o.late.push_back({100u + (uint64_t)k, 16 + k, 1, 0});
  o.late.push_back({111, 27, 1, 0});
  o.late.push_back({112, 16, 2, 0});
  o.late.push_back({113, 31, 1, 0});
  refused = overlay_refused(o, 240, 200);
  CHECK(std::count(refused.begin(), refused.end(), true) == 1 && refused[11]);

  // Beat 16, taken in 116, gives its entry back then, so beat 28 finds the overlay full in 116
  // and takes the entry in 117. A field for beat 16 itself in 116 still shares its entry.
  o.late.clear();
  for (int k = 0; k < 11; k++) o.late.push_back({100u + (uint64_t)k, 16 + k, 1, 0});
  o.late.push_back({116, 28, 1, 0});
  refused = overlay_refused(o, 240, 200);
  CHECK(std::count(refused.begin(), refused.end(), true) == 1 && refused[11]);
  o.late.back().cycle = 117;
  refused = overlay_refused(o, 240, 200);
  CHECK(std::count(refused.begin(), refused.end(), true) == 0);
  o.late.back() = {116, 16, 2, 0};
  refused = overlay_refused(o, 240, 200);
  CHECK(std::count(refused.begin(), refused.end(), true) == 0);

  // Each entry is free one cycle after its own beat is taken. With beats 17 and up stalled by
  // 20 cycles, beat 27 takes the entry of beat 16 in 117, beat 28 finds none in 118 or in 137
  // (beat 17 taken), and beat 29 takes the entry of beat 17 in 138.
  o.late.clear();
  for (int k = 0; k < 11; k++) o.late.push_back({100u + (uint64_t)k, 16 + k, 1, 0});
  o.late.push_back({117, 27, 1, 0});
  o.late.push_back({118, 28, 1, 0});
  o.late.push_back({137, 28, 2, 0});
  o.late.push_back({138, 29, 1, 0});
  for (int k = 0; k < 30; k++) o.beat_cycles.push_back(100u + (uint64_t)k + (k >= 17 ? 20 : 0));
  refused = overlay_refused(o, 240, 200);
  CHECK(std::count(refused.begin(), refused.end(), true) == 2 && !refused[11] && refused[12] && refused[13] &&
        !refused[14]);
  o.beat_cycles.clear();

  // A beat taken late has not arrived, so its field still takes an entry
  o.late.clear();
  o.late.push_back({120, 18, 1, 0});
  CHECK(beat_arrived(o, 18, 120));
  for (int k = 0; k < 30; k++) o.beat_cycles.push_back(100u + (uint64_t)k + (k >= 10 ? 40 : 0));
  CHECK(!beat_arrived(o, 18, 120) && beat_arrived(o, 9, 120));
}

// A field on the last beat whose bytes all lie past a 60-byte message is not folded
static void tail_field() {
  Fixture x;
  x.establish(60000);
  x.engine.sessions[0].cfg.msg_len[0] = 60;
  OrderRecord o;
  o.session = 0;
  o.type = 0;
  o.start_cycle = 100;
  o.payload_beats = 8;
  o.tlast_beat = 7;
  o.last_beat_cycle = 107;
  o.commit_cycle = 112;
  o.payload = Bytes(60, 0x11);
  o.late.push_back({112, 7, 0xf0, 0});
  OrderOutcome tail = x.engine.resolve(o, 112, false);
  CHECK(tail.result == kSent && tail.late_records.empty());
  o.late.back().mask = 0x18;
  CHECK(x.engine.resolve(o, 112, false).result == kDeadline);
}

// Fields taken in r-1 or with the commit in r on a 300-byte message (38 beats). Only a fold of
// an arrived beat below 16 is too late. A received beat from 16 on is reported, and a beat past
// the message, or the bytes past its end in beat 37, are dropped without a record.
static void late_fields_at_commit() {
  Fixture x;
  x.establish(60000);
  OrderRecord o;
  o.session = 0;
  o.type = 1;
  o.start_cycle = 100;
  o.payload_beats = 38;
  o.tlast_beat = 37;
  o.last_beat_cycle = 137;
  o.commit_cycle = 140;
  o.payload = Bytes(300, 0x5a);
  const int64_t r = 140;
  for (int64_t cycle : {r - 1, r}) {
    o.late = {{(uint64_t)cycle, 20, 0x0f, 0x01020304}};
    OrderOutcome received = x.engine.resolve(o, r, false);
    CHECK(received.result == kSent && received.late_records.size() == 1 && received.payload[160] == 0x5a);
    for (int beat : {38, 39, 127}) {
      o.late = {{(uint64_t)cycle, beat, 0xff, 0}};
      OrderOutcome past = x.engine.resolve(o, r, false);
      CHECK(past.result == kSent && past.late_exceptions == 0 && past.late_records.empty());
    }
    o.late = {{(uint64_t)cycle, 37, 0xf0, 0}};
    OrderOutcome tail = x.engine.resolve(o, r, false);
    CHECK(tail.result == kSent && tail.late_exceptions == 0 && tail.late_records.empty());
    o.late = {{(uint64_t)cycle, 15, 0x01, 0}};
    CHECK(x.engine.resolve(o, r, false).result == kDeadline);
  }
}

int main() {
  checksums();
  drop_order();
  handshake_and_receive();
  orders_and_buffer();
  close_with_segments();
  window_and_ready();
  simultaneous_open();
  overlay();
  late_fields_at_commit();
  tail_field();
  time_wait_fin();
  window_update_rule();
  printf("%s model_check (%d failures)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
