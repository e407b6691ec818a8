// Transaction-level reference model of the engine
#include "engine_model.h"

#include <algorithm>

namespace model {

const char* state_name(int state) {
  static const char* names[] = {"CLOSED",     "SYN-SENT",   "SYN-RECEIVED", "ESTABLISHED",
                                "FIN-WAIT-1", "FIN-WAIT-2", "CLOSE-WAIT",   "CLOSING",
                                "LAST-ACK",   "TIME-WAIT"};
  return state >= 0 && state < 10 ? names[state] : "?";
}

const char* drop_name(int reason) {
  static const char* names[] = {
      "NONE",         "MAC_ERROR",   "RUNT",         "TRUNCATED",     "DST_MAC",
      "ETHERTYPE",    "VLAN",        "IP_HEADER",    "IP_OPTIONS",    "FRAGMENT",
      "IP_CHECKSUM",  "NOT_TCP",     "TCP_HEADER",   "TCP_OPTION",    "TCP_CHECKSUM",
      "NO_SESSION",   "PAWS",        "SEQ_WINDOW",   "OUT_OF_ORDER",  "RST_CHALLENGE",
      "RST_INVALID",  "SYN_CHALLENGE", "ACK_INVALID", "STATE"};
  return reason >= 0 && reason < kDropReasons ? names[reason] : "?";
}

const char* result_name(int result) {
  static const char* names[] = {"SENT", "ABORTED", "DEADLINE", "WINDOW",
                                "STATE", "REFUSED", "LENGTH"};
  return result >= 0 && result < 7 ? names[result] : "?";
}

int SessionModel::pages_in_use() const {
  int pages = 0;
  for (const Segment& segment : segments) pages += segment.pages();
  return pages;
}

void EngineModel::reset() {
  for (SessionModel& m : sessions) {
    SessionConfig cfg = m.cfg;
    m = SessionModel();
    m.cfg = cfg;
  }
  std::fill(std::begin(drop_counts), std::end(drop_counts), 0);
  global = GlobalConfig();
}

// Host commands

int EngineModel::insert(int s) {
  SessionModel& m = sessions[s];
  for (int other = 0; other < kSessions; other++) {
    const SessionModel& o = sessions[other];
    if (other == s || !o.inserted) continue;
    if (o.cfg.local_ip == m.cfg.local_ip && o.cfg.peer_ip == m.cfg.peer_ip &&
        o.cfg.local_port == m.cfg.local_port && o.cfg.peer_port == m.cfg.peer_port)
      return 2;
  }
  m.inserted = true;
  return 0;
}

int EngineModel::remove(int s) {
  SessionModel& m = sessions[s];
  if (m.state != kClosed) return 1;
  m.inserted = false;
  return 0;
}

int EngineModel::open(int s) {
  SessionModel& m = sessions[s];
  if (m.state != kClosed) return 1;
  m.state = kSynSent;
  m.iss = m.cfg.isn;
  m.snd_una = m.iss;
  m.snd_nxt = m.iss + 1;
  m.snd_wnd = 0;
  m.max_snd_wnd = 0;
  m.ip_id = 0;
  m.replaced.clear();
  m.templates_built = false;
  m.fin_sent = false;
  m.close_requested = false;
  m.recovering = false;
  m.dupacks = 0;
  m.ts_on = false;
  m.ws_on = false;
  m.snd_shift = 0;
  m.rcv_shift = 0;
  m.segments.clear();
  m.segments_at_close.clear();
  m.committed.clear();
  m.edges.clear();
  m.rcv_nxt = 0;
  m.rcv_lim = 0;
  m.predictions.clear();
  m.prediction_cycle = INT64_MIN;
  m.in_flight.clear();
  return 0;
}

int EngineModel::window(int s, uint32_t rcv_wnd) {
  SessionModel& m = sessions[s];
  if (m.state == kClosed) return 1;
  m.cfg.rcv_wnd = rcv_wnd;
  if (m.state != kSynSent) m.advance_edge();
  return 0;
}

// A smaller window waits for RCV.NXT to catch up, so the edge only moves right
void SessionModel::advance_edge() {
  uint32_t edge = rcv_nxt + cfg.rcv_wnd;
  if (seq_gt(edge, rcv_lim)) rcv_lim = edge;
  if (edges.empty() || edges.back() != std::make_pair(rcv_nxt, rcv_lim)) edges.push_back({rcv_nxt, rcv_lim});
  while (edges.size() > 64) edges.pop_front();
}

int SessionModel::committed_at(uint32_t x) const {
  uint32_t offset = x - (iss + 1);
  return offset < committed.size() ? committed[offset] : -1;
}

int EngineModel::close(int s) {
  SessionModel& m = sessions[s];
  if (m.state == kEstablished) {
    m.state = kFinWait1;
  } else if (m.state == kCloseWait) {
    m.state = kLastAck;
  } else {
    return 1;
  }
  m.close_requested = true;
  m.fin_sent = true;
  m.snd_nxt += 1;
  return 0;
}

int EngineModel::abort(int s, bool* rst_sent, uint32_t* rst_seq) {
  SessionModel& m = sessions[s];
  *rst_sent = false;
  if (m.state == kClosed) return 1;
  if (m.state != kSynSent) {
    *rst_sent = true;
    *rst_seq = m.snd_nxt;
  }
  close_session(m);
  return 0;
}

void EngineModel::close_session(SessionModel& m) {
  m.state = kClosed;
  m.segments_at_close = std::move(m.segments);
  m.segments.clear();
  m.templates_built = false;
  m.recovering = false;
  m.dupacks = 0;
}

// Buffer

int EngineModel::free_pages() const {
  int used = 0;
  for (const SessionModel& m : sessions) used += m.pages_in_use();
  return kPages - used;
}

int EngineModel::longest_message(int s) const {
  const SessionModel& m = sessions[s];
  return *std::max_element(m.cfg.msg_len, m.cfg.msg_len + 4);
}

// Each message type is judged on its own length
bool EngineModel::order_ready(int s, int type) const {
  const SessionModel& m = sessions[s];
  if (!m.order_state() || !m.templates_built || m.close_requested) return false;
  uint32_t length = m.cfg.msg_len[type];
  int pages = (int)((length + kPageBytes - 1) / kPageBytes);
  if (m.pages_in_use() + pages > kSessionPageCap) return false;
  if (pages > free_pages()) return false;
  return seq_le(m.snd_nxt + length, m.snd_limit());
}

bool EngineModel::order_ready(int s) const {
  for (int type = 0; type < kOrderTypes; type++)
    if (!order_ready(s, type)) return false;
  return true;
}

void EngineModel::reclaim(SessionModel& m) {
  while (!m.segments.empty()) {
    const Segment& head = m.segments.front();
    if (!seq_le(head.seq + head.len, m.snd_una)) break;
    m.segments.pop_front();
  }
}

// Parser checks in the order of the drop-reason table

static uint16_t rd16(const Bytes& b, size_t at) { return (uint16_t)(b[at] << 8 | b[at + 1]); }

int EngineModel::validate(const Bytes& b, bool mac_error, Frame& f) const {
  if (mac_error) return kDropMacError;
  if (b.size() < 60) return kDropRunt;

  // Truncation is judged from the IPv4 header wherever the ethertype says IPv4
  size_t ip = 14;
  uint16_t type = rd16(b, 12);
  bool tagged = false;
  uint16_t tci = 0;
  if (type == 0x8100) {
    tagged = true;
    tci = rd16(b, 14);
    type = rd16(b, 16);
    ip = 18;
  }
  uint8_t version = b[ip] >> 4;
  size_t ihl = b[ip] & 15;
  uint16_t total = rd16(b, ip + 2);
  if (type == 0x0800) {
    if (b.size() < ip + total) return kDropTruncated;
    if (ihl == 5 && b[ip + 9] == 6 && b.size() < ip + 20 + (b[ip + 32] >> 4) * 4u)
      return kDropTruncated;
  }

  // Ethernet and VLAN
  if (!std::equal(global.mac.begin(), global.mac.end(), b.begin())) return kDropDstMac;
  if (type != 0x0800) return kDropEthertype;
  if (tagged != global.vlan || (tagged && (tci & 0xfff) != global.vid)) return kDropVlan;

  // IPv4
  if (version != 4 || ihl < 5 || total < 40) return kDropIpHeader;
  if (ihl > 5) return kDropIpOptions;
  if (rd16(b, ip + 6) & 0x3fff) return kDropFragment;
  if (csum_fold(csum_add(0, &b[ip], 20)) != 0xffff) return kDropIpChecksum;
  if (b[ip + 9] != 6) return kDropNotTcp;

  // TCP
  size_t tcp = ip + 20;
  size_t offset = (b[tcp + 12] >> 4) * 4u;
  if (offset < 20 || offset > (size_t)total - 20) return kDropTcpHeader;
  for (size_t i = tcp + 20; i < tcp + offset;) {
    uint8_t kind = b[i];
    if (kind == 0) break;
    if (kind == 1) {
      i++;
      continue;
    }
    if (i + 1 >= tcp + offset) return kDropTcpOption;
    uint8_t len = b[i + 1];
    if (len < 2 || i + len > tcp + offset) return kDropTcpOption;
    i += len;
  }
  std::string error = parse_frame(b, f);
  if (!error.empty()) return kDropTcpHeader;
  if (!f.tcp_checksum_ok) return kDropTcpChecksum;
  return kDropNone;
}

int EngineModel::lookup(const Frame& f) const {
  for (int s = 0; s < kSessions; s++) {
    const SessionModel& m = sessions[s];
    if (m.inserted && m.cfg.peer_ip == f.src_ip && m.cfg.local_ip == f.dst_ip &&
        m.cfg.peer_port == f.src_port && m.cfg.local_port == f.dst_port)
      return s;
  }
  return -1;
}

// Delivery

static bool takes_data(int state) { return state == kEstablished || state == kFinWait1 || state == kFinWait2; }

// A segment that its flags alone fail in a synchronised state
static bool flags_fail(uint8_t flags) { return !(flags & kAck) || (flags & (kSyn | kRst)); }

struct Delivery {
  bool delivered = false;
  uint32_t from = 0;
  uint32_t end = 0;
};

// A segment whose data covers the prediction goes out from it, trimmed at the window edge
static Delivery deliver_from(uint32_t prediction, uint32_t seq, uint32_t len, uint32_t edge) {
  Delivery d;
  uint32_t end = seq_gt(seq + len, edge) ? edge : seq + len;
  if (len == 0 || seq_gt(seq, prediction) || !seq_lt(prediction, end)) return d;
  d.delivered = true;
  d.from = prediction;
  d.end = end;
  return d;
}

// One reading of the cycles the model cannot see: a prediction and an E for every segment in flight
struct Scenario {
  uint32_t prediction = 0;
  std::vector<int64_t> decide;
};

struct Header {
  uint32_t prediction = 0;
  int state = kClosed;
  uint32_t edge = 0;
};

// Prediction, published state and receive edge that a header in cycle F finds
static Header header_view(const SessionModel& m, const Scenario& scenario, int64_t flags) {
  struct Change {
    int64_t cycle;
    int order;
    size_t index;
  };
  std::vector<Change> changes;
  const std::vector<InFlight>& list = m.in_flight;
  for (size_t i = 0; i < list.size(); i++) {
    if (list[i].sent) changes.push_back({list[i].flags + 2, 0, i});
    if (list[i].parser_drop && list[i].sent) changes.push_back({list[i].last + 3, 1, i});
    if (!list[i].parser_drop) changes.push_back({scenario.decide[i] + 3, 2, i});
  }
  std::sort(changes.begin(), changes.end(),
            [](const Change& x, const Change& y) { return x.cycle != y.cycle ? x.cycle < y.cycle : x.order < y.order; });

  // A decision moves the prediction only when no later segment sent by then still waits
  auto waits = [&](size_t j, int64_t cycle) {
    const InFlight& other = list[j];
    if (!other.sent || other.flags + 2 > cycle) return false;
    return other.parser_drop ? other.last + 3 >= cycle : scenario.decide[j] + 3 > cycle;
  };
  Header view;
  view.prediction = scenario.prediction;
  for (const Change& change : changes) {
    if (change.cycle > flags) break;
    if (change.cycle <= m.prediction_cycle) continue;
    const InFlight& segment = list[change.index];
    if (change.order == 0) view.prediction = segment.end;
    if (change.order == 1) view.prediction = segment.from;
    if (change.order == 2) {
      bool blocked = false;
      for (size_t j = 0; j < list.size(); j++) blocked |= j != change.index && waits(j, change.cycle);
      if (!blocked) view.prediction = segment.rcv_nxt_after;
    }
  }

  // The oldest decision not yet published in F holds the values it replaced
  view.state = m.state;
  view.edge = m.rcv_lim;
  for (size_t i = 0; i < list.size(); i++)
    if (!list[i].parser_drop && scenario.decide[i] + 4 > flags) {
      view.state = list[i].state_before;
      view.edge = list[i].edge_before;
      break;
    }
  return view;
}

// Delivery decides at the flags beat from the prediction, the published state and the receive
// edge. E of a segment that is sent comes from its status beat, five cycles later. E of one that
// is not sent is seen nowhere at the ports, so while the session engine may have held events
// back every E it allows stays open, and the stream settles which one delivery saw.
void EngineModel::delivery_step(SessionModel& m, int s, uint32_t seq, uint32_t len, uint32_t available,
                                uint8_t flags, const Arrival* arrival, RxOutcome& out) {
  out.delivery_decided = true;
  if (!arrival) {
    Delivery d;
    if (takes_data(m.state) && !flags_fail(flags)) d = deliver_from(m.rcv_nxt, seq, std::min(len, available), m.rcv_lim);
    if (d.delivered && !seq_lt(m.rcv_nxt, m.rcv_lim)) d = Delivery();
    out.delivered = d.delivered;
    out.deliver_seq = d.from;
    return;
  }
  if (m.predictions.empty()) m.predictions.push_back(m.rcv_nxt);
  int64_t flags_cycle = arrival->flags_cycle;

  // E from the status beat, or the slots its absence still allows
  for (InFlight& segment : m.in_flight) {
    if (segment.parser_drop || segment.decide.size() == 1 || !segment.sent || segment.first_data < 0) continue;
    int64_t status = arrival->status_after(s, segment.first_data);
    if (status != INT64_MAX && status != INT64_MIN) {
      segment.decide.assign(1, status - 5);
      continue;
    }
    std::vector<int64_t> left;
    for (int64_t e : segment.decide)
      if (e + 5 > arrival->now) left.push_back(e);
    if (!left.empty()) segment.decide = left;
  }

  // Every reading of the unknown cycles
  std::vector<Scenario> scenarios;
  for (uint32_t prediction : m.predictions) scenarios.push_back({prediction, {}});
  for (const InFlight& segment : m.in_flight) {
    std::vector<Scenario> next;
    for (const Scenario& scenario : scenarios)
      for (int64_t e : segment.decide.empty() ? std::vector<int64_t>{0} : segment.decide) {
        Scenario more = scenario;
        more.decide.push_back(e);
        next.push_back(more);
      }
    scenarios = next;
  }

  struct Reading {
    Header view;
    Delivery delivery;
  };
  std::vector<Reading> readings;
  for (const Scenario& scenario : scenarios) {
    Header view = header_view(m, scenario, flags_cycle);
    Delivery d;
    if (takes_data(view.state) && !flags_fail(flags) && seq_lt(view.prediction, view.edge))
      d = deliver_from(view.prediction, seq, len, view.edge);
    if (d.delivered && seq_gt(d.end, seq + available)) d.end = seq + available;
    if (d.delivered && !seq_lt(d.from, d.end)) d.end = d.from;
    readings.push_back({view, d});
  }

  int seen = arrival->observed ? arrival->observed(s) : -1;
  std::vector<size_t> fits;
  for (size_t i = 0; i < readings.size(); i++) {
    const Delivery& d = readings[i].delivery;
    int bytes = d.delivered ? (int)(d.end - d.from) : 0;
    if (seen < 0 || bytes == seen) fits.push_back(i);
  }
  bool open = false;
  for (const Reading& reading : readings)
    open |= reading.delivery.delivered != readings.front().delivery.delivered ||
            reading.delivery.from != readings.front().delivery.from || reading.delivery.end != readings.front().delivery.end;
  if (open) open_predictions++;
  if (open && !fits.empty() && fits.front() != 0) held_outcomes++;
  if (fits.empty()) {
    std::string allowed;
    for (const Reading& reading : readings) {
      const Delivery& d = reading.delivery;
      allowed += " " + std::to_string(d.delivered ? d.end - d.from : 0) + " (prediction " +
                 std::to_string(reading.view.prediction) + ", state " + state_name(reading.view.state) + ")";
    }
    out.delivery_error = "segment SEQ " + std::to_string(seq) + " with " + std::to_string(len) +
                         " bytes, flags beat @" + std::to_string(flags_cycle) + ": the strategy stream carried " +
                         std::to_string(seen) + " bytes, the specification gives" + allowed;
    fits.push_back(0);
  }
  const Delivery chosen = readings[fits.front()].delivery;

  // The prediction of this header becomes the base, and segments whose changes all lie at or
  // before it leave
  std::vector<uint32_t> found;
  for (size_t i : fits) {
    uint32_t prediction = readings[i].view.prediction;
    if (std::find(found.begin(), found.end(), prediction) == found.end()) found.push_back(prediction);
  }
  m.predictions = found;
  m.prediction_cycle = flags_cycle;
  std::vector<InFlight> keep;
  for (const InFlight& segment : m.in_flight) {
    int64_t latest = segment.sent ? segment.flags + 2 : INT64_MIN;
    if (segment.parser_drop && segment.sent) latest = std::max(latest, segment.last + 3);
    for (int64_t e : segment.decide) latest = std::max(latest, e + 4);
    if (latest > flags_cycle) keep.push_back(segment);
  }
  m.in_flight = keep;

  InFlight segment;
  segment.flags = flags_cycle;
  segment.last = arrival->last_cycle;
  segment.sent = chosen.delivered;
  segment.from = chosen.from;
  segment.end = chosen.end;
  segment.first_data = chosen.delivered ? arrival->first_data(s) : -1;
  int64_t e = arrival->decide_cycle;
  segment.decide = {e, e + 2, e + 4};
  segment.state_before = m.state;
  segment.edge_before = m.rcv_lim;
  m.in_flight.push_back(segment);
  if (m.in_flight.size() > 16) m.in_flight.erase(m.in_flight.begin());

  if (chosen.delivered && chosen.from != m.rcv_nxt) stale_deliveries++;
  out.delivered = chosen.delivered;
  out.deliver_seq = chosen.from;
}

// The header checks up to TCP_HEADER and the lookup, which delivery knows at the flags beat
static bool header_passes(const Bytes& b, const GlobalConfig& global, size_t& ip) {
  ip = 14;
  bool tagged = b.size() >= 18 && rd16(b, 12) == 0x8100;
  if (tagged) ip = 18;
  if (b.size() < ip + 34) return false;
  if (!std::equal(global.mac.begin(), global.mac.end(), b.begin())) return false;
  if (rd16(b, ip - 2) != 0x0800) return false;
  if (tagged != global.vlan || (tagged && (rd16(b, 14) & 0xfff) != global.vid)) return false;
  uint16_t total = rd16(b, ip + 2);
  if (b[ip] != 0x45 || total < 40) return false;
  if (rd16(b, ip + 6) & 0x3fff) return false;
  if (csum_fold(csum_add(0, &b[ip], 20)) != 0xffff) return false;
  if (b[ip + 9] != 6) return false;
  size_t offset = (b[ip + 32] >> 4) * 4u;
  return offset >= 20 && offset <= (size_t)total - 20;
}

// A frame the parser drops at its end may be sent as far as it holds its bytes, and then ends
// bad. The session engine never sees it.
void EngineModel::late_parser_drop(const Bytes& b, const Arrival* arrival, RxOutcome& out) {
  if (out.reason != kDropMacError && out.reason != kDropRunt && out.reason != kDropTruncated &&
      out.reason != kDropTcpOption && out.reason != kDropTcpChecksum)
    return;
  size_t ip = 14;
  if (!arrival || arrival->flags_cycle < 0 || !header_passes(b, global, ip)) return;
  // A frame that ends with its flags beat is never sent
  if (b.size() <= (ip == 18 ? 56u : 48u)) return;
  Frame f;
  f.src_ip = (uint32_t)rd16(b, ip + 12) << 16 | rd16(b, ip + 14);
  f.dst_ip = (uint32_t)rd16(b, ip + 16) << 16 | rd16(b, ip + 18);
  f.src_port = rd16(b, ip + 20);
  f.dst_port = rd16(b, ip + 22);
  int s = lookup(f);
  if (s < 0) return;
  SessionModel& m = sessions[s];
  uint32_t seq = (uint32_t)rd16(b, ip + 24) << 16 | rd16(b, ip + 26);
  uint32_t header = 20 + (b[ip + 32] >> 4) * 4u;
  uint16_t total = rd16(b, ip + 2);
  uint32_t len = total > header ? total - header : 0;
  uint32_t available = b.size() > ip + header ? (uint32_t)(b.size() - ip - header) : 0;
  delivery_step(m, s, seq, len, std::min(len, available), b[ip + 33], arrival, out);
  m.in_flight.back().parser_drop = true;
  m.in_flight.back().decide.clear();
  if (!out.delivered) m.in_flight.pop_back();
  if (out.delivered) dropped_sent++;
}

RxOutcome EngineModel::receive(const Bytes& bytes, bool mac_error, const Arrival* arrival) {
  RxOutcome out;
  Frame f;
  out.reason = validate(bytes, mac_error, f);
  if (out.reason == kDropNone) {
    out.session = lookup(f);
    if (out.session < 0) out.reason = kDropNoSession;
  }
  if (out.reason != kDropNone) {
    drop_counts[out.reason]++;
    late_parser_drop(bytes, arrival, out);
    out.session = -1;
    return out;
  }

  SessionModel& m = sessions[out.session];
  out.state_before = m.state;
  uint32_t len = (uint32_t)f.payload.size();
  if (arrival && arrival->flags_cycle >= 0) delivery_step(m, out.session, f.seq, len, len, f.flags, arrival, out);
  if (!arrival && m.synchronized()) delivery_step(m, out.session, f.seq, len, len, f.flags, arrival, out);
  if (m.state == kClosed)
    out.reason = kDropState;
  else if (m.state == kSynSent)
    out = syn_sent_receive(m, f, out);
  else
    out = synchronized_receive(m, f, out);
  out.state_after = m.state;
  if (out.reason != kDropNone) drop_counts[out.reason]++;
  if (arrival && arrival->flags_cycle >= 0) m.in_flight.back().rcv_nxt_after = m.rcv_nxt;
  return out;
}

// RFC 9293 section 3.10.7.3
RxOutcome EngineModel::syn_sent_receive(SessionModel& m, const Frame& f, RxOutcome out) {
  bool has_ack = f.flags & kAck;
  if (has_ack && (seq_le(f.ack, m.iss) || seq_gt(f.ack, m.snd_nxt))) {
    if (!(f.flags & kRst)) {
      out.owed |= kOweRst;
      out.rst_seq = f.ack;
    }
    out.reason = kDropAckInvalid;
    return out;
  }
  if (f.flags & kRst) {
    if (has_ack) {
      close_session(m);
      out.reset = true;
    } else {
      out.reason = kDropRstInvalid;
    }
    return out;
  }
  if (!(f.flags & kSyn)) {
    out.reason = kDropState;
    return out;
  }

  m.irs = f.seq;
  m.rcv_nxt = f.seq + 1;
  m.rcv_lim = m.rcv_nxt;
  m.advance_edge();
  m.ts_on = m.cfg.want_ts && f.options.has_ts;
  if (m.ts_on) m.ts_recent = f.options.tsval;
  m.ws_on = m.cfg.want_wscale && f.options.has_wscale;
  if (m.ws_on) {
    m.snd_shift = std::min<uint8_t>(f.options.wscale, 14);
    m.rcv_shift = m.cfg.wscale;
  } else {
    m.snd_shift = 0;
    m.rcv_shift = 0;
  }
  m.peer_mss = f.options.has_mss ? f.options.mss : 536;
  out.accepted = true;
  if (!has_ack) {
    // Simultaneous open: our SYN-ACK answers the peer's options (RFC 9293 section 3.5)
    m.state = kSynReceived;
    out.owed |= kOweSynAck;
    return out;
  }

  // The window of a SYN is never scaled (RFC 7323 section 2.2)
  m.snd_una = f.ack;
  m.snd_wnd = f.window;
  m.max_snd_wnd = m.snd_wnd;
  m.snd_wl1 = f.seq;
  m.snd_wl2 = f.ack;
  m.state = kEstablished;
  m.templates_built = true;
  out.established = true;
  out.owed |= kOweAck;
  return out;
}

// RFC 9293 section 3.10.7.4 with RFC 5961 and RFC 7323
RxOutcome EngineModel::synchronized_receive(SessionModel& m, const Frame& f, RxOutcome out) {
  bool rst = f.flags & kRst;
  bool syn = f.flags & kSyn;
  bool fin = f.flags & kFin;
  uint32_t data_len = (uint32_t)f.payload.size();
  uint32_t seg_len = data_len + (syn ? 1 : 0) + (fin ? 1 : 0);
  uint32_t wnd = m.rcv_window();
  uint32_t edge = m.rcv_lim;

  // The peer's SYN-ACK crossing ours in a simultaneous open (RFC 9293 section 3.5, figure 8)
  if (m.state == kSynReceived && syn && !rst && (f.flags & kAck) && f.seq == m.irs &&
      f.ack == m.iss + 1) {
    m.snd_una = f.ack;
    m.snd_wnd = f.window;
    m.max_snd_wnd = m.snd_wnd;
    m.snd_wl1 = f.seq;
    m.snd_wl2 = f.ack;
    m.state = kEstablished;
    m.templates_built = true;
    if (m.ts_on && f.options.has_ts && seq_ge(f.options.tsval, m.ts_recent))
      m.ts_recent = f.options.tsval;
    out.accepted = true;
    out.established = true;
    return out;
  }

  // PAWS
  if (m.ts_on && !rst) {
    if (!f.options.has_ts && drop_without_ts) {
      out.reason = kDropPaws;
      return out;
    }
    if (f.options.has_ts && seq_lt(f.options.tsval, m.ts_recent)) {
      out.owed |= kOweAck;
      out.reason = kDropPaws;
      return out;
    }
  }

  // The peer's FIN again in TIME-WAIT, with or without its data, is acknowledged and is not a drop
  if (m.state == kTimeWait && fin && !syn && !rst && f.seq + data_len == m.rcv_nxt - 1) {
    out.owed |= kOweAck;
    out.accepted = true;
    return out;
  }

  // Sequence acceptability
  auto in_window = [&](uint32_t x) { return seq_le(m.rcv_nxt, x) && seq_lt(x, m.rcv_nxt + wnd); };
  bool acceptable;
  if (wnd == 0)
    acceptable = seg_len == 0 && f.seq == m.rcv_nxt;
  else
    acceptable = seg_len == 0 ? in_window(f.seq) : in_window(f.seq) || in_window(f.seq + seg_len - 1);
  if (!acceptable) {
    if (rst) {
      out.reason = kDropRstInvalid;
    } else {
      out.owed |= kOweAck;
      out.reason = kDropSeqWindow;
    }
    return out;
  }

  // RST and SYN (RFC 5961 sections 3 and 4)
  if (rst) {
    if (f.seq == m.rcv_nxt) {
      close_session(m);
      out.reset = true;
    } else {
      out.owed |= kOweChallenge;
      out.reason = kDropRstChallenge;
    }
    return out;
  }
  if (syn) {
    out.owed |= kOweChallenge;
    out.reason = kDropSynChallenge;
    return out;
  }

  // ACK acceptability (RFC 5961 section 5.2)
  if (!(f.flags & kAck)) {
    out.reason = kDropAckInvalid;
    return out;
  }
  if (seq_gt(f.ack, m.snd_nxt)) {
    out.owed |= kOweAck;
    out.reason = kDropAckInvalid;
    return out;
  }
  if (m.state == kSynReceived) {
    if (!seq_gt(f.ack, m.snd_una)) {
      out.owed |= kOweRst;
      out.rst_seq = f.ack;
      out.reason = kDropAckInvalid;
      return out;
    }
    // The first window of the connection after the SYNs, scaled (RFC 7323 section 2.2)
    m.snd_wnd = (uint32_t)f.window << m.snd_shift;
    m.max_snd_wnd = m.snd_wnd;
    m.snd_wl1 = f.seq;
    m.snd_wl2 = f.ack;
    m.state = kEstablished;
    m.templates_built = true;
    out.established = true;
  }
  // An ACK older than SND.UNA - MAX.SND.WND draws a rate-limited ACK (RFC 5961 section 5.2)
  if (seq_lt(f.ack, m.snd_una - m.max_snd_wnd)) {
    out.owed |= kOweChallenge;
    out.reason = kDropAckInvalid;
    return out;
  }
  out.accepted = true;

  // TS.Recent (RFC 7323 section 4.3)
  if (m.ts_on && f.options.has_ts && seq_le(f.seq, m.rcv_nxt) &&
      seq_ge(f.options.tsval, m.ts_recent))
    m.ts_recent = f.options.tsval;

  // SND.UNA, duplicate ACKs and recovery
  uint32_t new_wnd = (uint32_t)f.window << m.snd_shift;
  bool duplicate = f.ack == m.snd_una && data_len == 0 && !fin && new_wnd == m.snd_wnd &&
                   m.snd_nxt != m.snd_una;
  if (seq_gt(f.ack, m.snd_una)) {
    m.snd_una = f.ack;
    reclaim(m);
    m.dupacks = 0;
    if (m.recovering) {
      if (seq_lt(f.ack, m.recover) && !m.segments.empty())
        out.owed |= kOweFastRtx;
      else
        m.recovering = false;
    }
  } else if (duplicate) {
    m.dupacks++;
    if (m.dupacks == 3 && !m.recovering) {
      out.owed |= kOweFastRtx;
      out.third_dupack = true;
      m.recovering = true;
      m.recover = m.snd_nxt;
    }
  }

  // Window update, only from an ACK at or above SND.UNA (RFC 9293 section 3.10.7.4)
  if (seq_ge(f.ack, m.snd_una) &&
      (seq_lt(m.snd_wl1, f.seq) || (m.snd_wl1 == f.seq && seq_le(m.snd_wl2, f.ack)))) {
    m.snd_wnd = new_wnd;
    m.snd_wl1 = f.seq;
    m.snd_wl2 = f.ack;
    m.max_snd_wnd = std::max(m.max_snd_wnd, m.snd_wnd);
  }

  // Our FIN acknowledged
  bool fin_acked = m.fin_sent && m.snd_una == m.snd_nxt;
  if (m.state == kFinWait1 && fin_acked) m.state = kFinWait2;
  if (m.state == kClosing && fin_acked) m.state = kTimeWait;
  if (m.state == kLastAck && fin_acked) {
    close_session(m);
    return out;
  }

  // Text
  bool receiving = m.state == kEstablished || m.state == kFinWait1 || m.state == kFinWait2;
  if (data_len && receiving) {
    if (seq_gt(f.seq, m.rcv_nxt)) {
      out.owed |= kOweDupAck;
      out.reason = kDropOutOfOrder;
      return out;
    }
    uint32_t skip = m.rcv_nxt - f.seq;
    // Data delivered from a stale prediction, or held back by one, is not taken
    bool stale = out.delivery_decided && !(out.delivered && out.deliver_seq == m.rcv_nxt) &&
                 seq_lt(m.rcv_nxt, edge);
    if (skip < data_len && stale) {
      out.delivered = false;
      out.owed |= kOweDupAck;
      out.reason = kDropOutOfOrder;
      return out;
    }
    if (skip < data_len) {
      uint32_t take = std::min(data_len - skip, wnd);
      out.delivered = true;
      out.deliver_seq = m.rcv_nxt;
      out.good.assign(f.payload.begin() + skip, f.payload.begin() + skip + take);
      m.delivered.insert(m.delivered.end(), out.good.begin(), out.good.end());
      m.rcv_nxt += take;
      m.advance_edge();
      out.owed |= kOweAck;
    }
  }

  // FIN, which must lie inside the window the segment arrived in
  if (fin && f.seq + data_len == m.rcv_nxt && seq_lt(m.rcv_nxt, edge)) {
    m.rcv_nxt += 1;
    m.advance_edge();
    out.owed |= kOweAck;
    if (m.state == kEstablished || m.state == kSynReceived)
      m.state = kCloseWait;
    else if (m.state == kFinWait1)
      m.state = fin_acked ? kTimeWait : kClosing;
    else if (m.state == kFinWait2)
      m.state = kTimeWait;
  }
  return out;
}

// Timers

bool EngineModel::rto_fired(int s) {
  SessionModel& m = sessions[s];
  if (m.segments.empty()) return false;
  m.recovering = true;
  m.recover = m.snd_nxt;
  m.dupacks = 0;
  return true;
}

void EngineModel::retransmitted(int s, uint32_t seq) { (void)s, (void)seq; }

// Orders

uint64_t EngineModel::launch_delay(int payload_beats) {
  return payload_beats > kFitBeats ? (uint64_t)(payload_beats - kFitBeats) : 0;
}

bool beat_arrived(const OrderRecord& order, int beat, uint64_t cycle) {
  if (!order.beat_cycles.empty()) return beat < (int)order.beat_cycles.size() && order.beat_cycles[beat] < cycle;
  return beat < order.payload_beats && order.start_cycle + (uint64_t)beat < cycle;
}

// A field with no byte inside the message is dropped whatever its beat, so it is neither folded,
// nor held in the overlay, nor reported
static bool inside_message(const OrderRecord::Late& late, uint32_t length) {
  for (int i = 0; i < 8; i++)
    if ((late.mask >> i & 1) && (uint32_t)late.beat * 8 + (uint32_t)i < length) return true;
  return false;
}

// A field for a beat of 16 or more that has not arrived takes that beat's overlay entry, or
// shares it when the beat holds one already. An entry is given back in the cycle its payload
// beat is taken and is free for another beat from the next cycle on. A field for a new beat
// that finds all entries taken is ignored like a late strobe. Fields wholly past the message
// are dropped and take no entry.
std::vector<bool> overlay_refused(const OrderRecord& order, size_t length, uint64_t until_cycle) {
  std::vector<bool> refused(order.late.size(), false);
  std::vector<int> held;
  std::vector<size_t> by_cycle(order.late.size());
  for (size_t i = 0; i < by_cycle.size(); i++) by_cycle[i] = i;
  std::stable_sort(by_cycle.begin(), by_cycle.end(),
                   [&](size_t a, size_t b) { return order.late[a].cycle < order.late[b].cycle; });
  for (size_t i : by_cycle) {
    const OrderRecord::Late& late = order.late[i];
    if (late.cycle > until_cycle || late.beat < kFlopBeats || !inside_message(late, (uint32_t)length)) continue;
    if (beat_arrived(order, late.beat, late.cycle)) continue;

    // Entries whose beat was taken before this cycle
    held.erase(std::remove_if(held.begin(), held.end(),
                              [&](int beat) { return beat_arrived(order, beat, late.cycle); }),
               held.end());

    if (std::find(held.begin(), held.end(), late.beat) != held.end()) continue;
    if ((int)held.size() == kOverlayEntries)
      refused[i] = true;
    else
      held.push_back(late.beat);
  }
  return refused;
}

Bytes apply_late_fields(const OrderRecord& order, size_t length, uint64_t until_cycle,
                        int* ignored) {
  Bytes bytes = order.payload;
  bytes.resize(length, 0);
  *ignored = 0;
  std::vector<bool> refused = overlay_refused(order, length, until_cycle);
  for (size_t i = 0; i < order.late.size(); i++) {
    const OrderRecord::Late& late = order.late[i];
    if (late.cycle > until_cycle || refused[i]) {
      (*ignored)++;
      continue;
    }
    if (late.beat >= kFlopBeats && beat_arrived(order, late.beat, late.cycle)) continue;
    for (int lane = 0; lane < 8; lane++) {
      size_t at = (size_t)late.beat * 8 + lane;
      if ((late.mask >> lane & 1) && at < length) bytes[at] = (uint8_t)(late.data >> (8 * lane));
    }
  }
  return bytes;
}

OrderOutcome EngineModel::refused_or_launch(const OrderRecord& order, bool* refused) const {
  OrderOutcome out;
  const SessionModel& m = sessions[order.session];
  out.seq = m.snd_nxt;
  *refused = !order_ready(order.session, order.type);
  if (*refused) {
    out.result = kRefused;
    out.frame_expected = false;
  }
  return out;
}

void EngineModel::publish(int s, int64_t from, int state_before, uint32_t limit_before) {
  SessionModel& m = sessions[s];
  while (!m.replaced.empty() && m.replaced.front().from + 4096 < from) m.replaced.pop_front();
  m.replaced.push_back({from, state_before, limit_before});
}

OrderOutcome EngineModel::resolve(const OrderRecord& order, int64_t beat5_cycle, bool apply) {
  OrderOutcome out;
  SessionModel& m = sessions[order.session];
  uint32_t length = m.cfg.msg_len[order.type];
  int beats = (int)((length + 7) / 8);
  out.seq = m.snd_nxt;

  // The first of commit or abort decides, and abort wins a tie
  bool commit_seen = order.commit_cycle >= 0;
  bool abort_seen = order.abort_cycle >= 0;
  bool commit_first = commit_seen && (!abort_seen || order.commit_cycle < order.abort_cycle);

  // State and send limit as published in the cycle the MAC accepts beat 5
  int seen_state = m.state;
  uint32_t seen_limit = m.snd_limit();
  for (const Replaced& change : m.replaced) {
    if (change.from <= beat5_cycle) continue;
    seen_state = change.state;
    seen_limit = change.limit;
    break;
  }
  bool seen_order_state = seen_state == kEstablished || seen_state == kCloseWait;
  bool abort_first = abort_seen && !commit_first;
  int64_t deadline = beat5_cycle + 1;

  // The frame engine decides in the cycle the MAC accepts beat 5 and counts a commit sampled
  // in that cycle. An abort still counts in the deadline cycle after it.
  bool commit_in_time = commit_first && order.commit_cycle <= beat5_cycle;
  bool abort_in_time = abort_first && order.abort_cycle <= deadline;
  bool length_error = order.tlast_beat >= 0 && (order.tlast_beat != beats - 1 || order.keep_error);
  bool payload_in = order.payload_beats >= beats && (int64_t)order.last_beat_cycle + 2 <= beat5_cycle;

  // A wrong packet length is seen at its tlast, or at beat B-1 without tlast
  uint64_t length_seen = order.start_cycle + (uint64_t)std::min(order.tlast_beat, beats - 1);
  bool aborted_before_length = abort_first && (uint64_t)order.abort_cycle < length_seen;

  int64_t decided = beat5_cycle;
  if (length_error && !aborted_before_length) {
    out.result = kLength;
    // A commit before the wrong beat still resolves the order, so later fields are ignored
    decided = (int64_t)length_seen;
    if (commit_first && order.commit_cycle < decided) decided = order.commit_cycle;
  } else if (commit_in_time) {
    decided = order.commit_cycle;
    // A fold of a field taken in the cycle before the decision, or with the deciding commit,
    // cannot finish in time. Between t+10 and that the specification gives no fold latency.
    bool fold_busy = false;
    for (const OrderRecord::Late& late : order.late) {
      bool folded = late.beat < kFlopBeats && beat_arrived(order, late.beat, late.cycle) &&
                    inside_message(late, length);
      if (!folded || (int64_t)late.cycle > decided) continue;
      if ((int64_t)late.cycle + 1 >= beat5_cycle)
        fold_busy = true;
      else if (late.cycle > order.start_cycle + 10)
        out.fold_uncertain = true;
    }
    if (!payload_in || fold_busy)
      out.result = kDeadline;
    else if (!seen_order_state)
      out.result = kStateResult;
    else if (seq_gt(m.snd_nxt + length, seen_limit))
      out.result = kWindow;
    else
      out.result = kSent;
  } else if (abort_in_time) {
    // An order still open when the MAC accepts beat 5 is resolved then, and an abort in the
    // deadline cycle only turns its result into ABORTED
    decided = std::min<int64_t>(order.abort_cycle, beat5_cycle);
    out.result = kAborted;
  } else {
    out.result = kDeadline;
  }

  // Every strobe or late field after the deciding one is ignored and reported
  out.payload = apply_late_fields(order, length, (uint64_t)decided, &out.late_exceptions);
  std::vector<bool> refused = overlay_refused(order, length, (uint64_t)decided);
  for (size_t i = 0; i < order.late.size(); i++) {
    const OrderRecord::Late& late = order.late[i];
    bool too_late = (int64_t)late.cycle > decided;
    bool beat_gone = late.beat >= kFlopBeats && inside_message(late, length) && (int64_t)late.cycle <= decided &&
                     beat_arrived(order, late.beat, late.cycle);
    if (beat_gone) out.late_exceptions++;
    if (too_late || beat_gone || refused[i])
      out.late_records.push_back({2, late_field_data(late.beat, late.mask)});
  }
  if (commit_seen && order.commit_cycle > decided) {
    out.late_exceptions++;
    out.late_records.push_back({0, out.seq});
  }
  if (abort_seen && order.abort_cycle > decided && !(out.result == kAborted)) {
    out.late_exceptions++;
    out.late_records.push_back({1, out.seq});
  }
  out.late_exception = out.late_exceptions > 0;

  if (apply && out.result == kSent) {
    Segment segment;
    segment.seq = m.snd_nxt;
    segment.len = length;
    segment.type = order.type;
    segment.data = out.payload;
    m.segments.push_back(segment);
    m.committed.insert(m.committed.end(), out.payload.begin(), out.payload.end());
    m.snd_nxt += length;
    m.ip_id++;
    // A segment the order did not see has closed the session and returns the new one too
    if (m.state == kClosed) m.segments.clear();
  }
  return out;
}

}  // namespace model
