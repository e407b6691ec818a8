// Session parameter writes: partial byte strobes, and writes answered just before a reset
#include "raw_axi.h"

using namespace model;

namespace {

constexpr int kOkay = 0;
constexpr int kSlverr = 2;

void param_warnings(Bench& bench) {
  bench.expect_warning("Previous segment");
  bench.expect_warning("ACKed segment that wasn't captured");
  bench.expect_warning("[Rr]etransmission");
  bench.expect_warning("Dup ACK");
  bench.expect_warning("reused");
}

// Runs until `done` holds, for at most `timeout` cycles. A miss is reported and the test goes on,
// so the checks of the later cases still run.
bool wait_for(Bench& bench, const std::function<bool()>& done, uint64_t timeout, const char* what) {
  for (uint64_t limit = bench.cycle + timeout; bench.cycle < limit; bench.tick())
    if (done()) return true;
  bench.fail("%s: not seen within %llu cycles", what, (unsigned long long)timeout);
  return false;
}

std::string mac_text(const MacAddr& mac) {
  char text[24];
  snprintf(text, sizeof text, "%02x:%02x:%02x:%02x:%02x:%02x", mac[0], mac[1], mac[2], mac[3], mac[4], mac[5]);
  return text;
}

// First SYN with the 4-tuple of c from log index `from`, or nullptr
const Frame* first_syn(const Bench& bench, const SessionConfig& c, size_t from) {
  for (size_t i : frames_with_key(bench, c, from))
    if (bench.tx_log[i].flags == kSyn) return &bench.tx_log[i];
  return nullptr;
}

// INSERT and OPEN of s, with its SYN checked against the configuration the model holds for s.
// The peer answers only a SYN that passed, at its retransmission, and a session whose SYN failed
// is aborted in SYN-SENT, which sends nothing, so that one fault is reported once.
bool open_checked(Bench& bench, int s, const char* what) {
  const SessionConfig& c = bench.model.sessions[s].cfg;
  size_t mark = bench.tx_log.size();
  bench.peer.session(s).answer_syn = false;
  bench.command(s, reg::kCmdInsert);
  bench.command(s, reg::kCmdOpen);
  bool ok = wait_for(bench, [&] { return first_syn(bench, c, mark) != nullptr; }, 2000, what);
  if (ok) {
    const Frame& syn = *first_syn(bench, c, mark);
    printf("%s: SYN TTL %u DSCP %u MSS %u WS %u to %s\n", what, syn.ttl, syn.tos >> 2, syn.options.mss,
           syn.options.wscale, mac_text(syn.dst_mac).c_str());
    if (syn.dst_mac != c.peer_mac) {
      bench.fail("%s: SYN to %s, expected PEER_MAC %s", what, mac_text(syn.dst_mac).c_str(),
                 mac_text(c.peer_mac).c_str());
      ok = false;
    }
    if (syn.ttl != c.ttl || syn.tos >> 2 != c.dscp) {
      bench.fail("%s: SYN TTL %u DSCP %u, expected TTL %u DSCP %u", what, syn.ttl, syn.tos >> 2, c.ttl, c.dscp);
      ok = false;
    }
    if (!syn.options.has_mss || syn.options.mss != c.mss || syn.options.has_wscale != c.want_wscale ||
        (c.want_wscale && syn.options.wscale != c.wscale)) {
      bench.fail("%s: SYN MSS %u WS %u, expected MSS %u WS %u", what, syn.options.mss, syn.options.wscale, c.mss,
                 c.wscale);
      ok = false;
    }
  }
  if (!ok) {
    bench.command(s, reg::kCmdAbort);
    bench.settle(50);
    return false;
  }
  bench.peer.session(s).answer_syn = true;
  const SessionModel& m = bench.model.sessions[s];
  return wait_for(bench, [&] { return m.state == kEstablished && m.templates_built; },
                  (uint64_t)bench.rto_max * bench.tick_cycles, what);
}

// A write of `addr` for session s with strobe `strobe`, after `other` wrote `other_value` to the
// same register. It must be refused with SLVERR, and the shadow must still read `other_value`.
void refused_write(Bench& bench, int s, int other, const char* name, uint32_t addr, uint32_t other_value,
                   uint32_t data, uint8_t strobe) {
  bench.host.write(reg::kSession, (uint32_t)other);
  bench.host.write(addr, other_value);
  bench.host.write(reg::kSession, (uint32_t)s);
  RawAxi axi(bench);
  WriteResult w = raw_write(axi, addr, data, strobe);
  if (w.resp != kSlverr)
    bench.fail("%s = 0x%08x with wstrb %x for session %d: resp %d, expected SLVERR", name, data, strobe, s, w.resp);
  ReadResult r = raw_read(axi, addr);
  if (r.resp != kOkay || r.data != other_value)
    bench.fail("%s reads 0x%08x (resp %d) after the refused write, expected 0x%08x from session %d", name, r.data,
               r.resp, other_value, other);
}

// An order and some peer data on an established session
void run_connection(Bench& bench, int s, const char* what) {
  if (!wait_for(bench, [&] { return bench.ready_all(s); }, 2000, what)) return;
  run_order(bench, make_order(bench, s, 0, 3));
  bench.peer.send_data(s, random_bytes(bench, 300), 150);
  bench.settle(200);
}

}  // namespace

// A write to a session parameter register whose strobes are not all set is refused with SLVERR
// and changes nothing. Each case writes the target session whole, then the register for another
// session, then part of it for the target, and the target's frames must carry what was written
// whole.
static void probe_param_strobes(Bench& bench) {
  param_warnings(bench);
  bring_up(bench, {0});

  // IP_PARAMS, byte 0 only
  {
    SessionSetup setup = bench.default_setup(2);
    setup.engine.ttl = 64;
    setup.engine.dscp = 57;
    bench.configure_session(2, setup);
    refused_write(bench, 2, 1, "IP_PARAMS", reg::kIpParams, reg::ip_params(77, 42), reg::ip_params(99, 0), 0x1);
    if (open_checked(bench, 2, "IP_PARAMS, wstrb 0001")) run_connection(bench, 2, "order_ready of session 2");
  }

  // PORTS, the peer port half only
  {
    SessionSetup setup = bench.default_setup(3);
    bench.configure_session(3, setup);
    refused_write(bench, 3, 4, "PORTS", reg::kPorts, reg::ports(41004, 9104), reg::ports(0, 9555), 0x3);

    // INSERT takes the last key written for any session, so session 3's key is staged again
    // under an unused session, which leaves the copies of session 3 alone
    const SessionConfig& e = setup.engine;
    bench.host.write(reg::kSession, 7);
    bench.host.write(reg::kLocalIp, e.local_ip);
    bench.host.write(reg::kPeerIp, e.peer_ip);
    bench.host.write(reg::kPorts, reg::ports(e.local_port, e.peer_port));
    if (open_checked(bench, 3, "PORTS, wstrb 0011")) run_connection(bench, 3, "order_ready of session 3");
  }

  // PEER_MAC_LO, the upper half only
  {
    SessionSetup setup = bench.default_setup(5);
    bench.configure_session(5, setup);
    refused_write(bench, 5, 6, "PEER_MAC_LO", reg::kPeerMacLo, 0x5e778899u, 0xaabb0000u, 0xc);
    if (open_checked(bench, 5, "PEER_MAC_LO, wstrb 1100")) run_connection(bench, 5, "order_ready of session 5");
  }
  bench.finish();
}

// A parameter write answered before a reset is kept by every unit. Session A is ESTABLISHED and
// session B CLOSED with every parameter written. With the MAC taking a beat every cycle, an order
// of A starts in cycle t, and a write of B's IP_PARAMS (then of its TCP_PARAMS) is taken in t + k.
// rst is raised for two cycles in the cycle after bvalid rises. After the reset only B's key and
// ISN are written again before INSERT and OPEN, so B's SYN must carry the value of that write.
static void probe_reset_answered_write(Bench& bench) {
  param_warnings(bench);
  const int a = 0, b = 1;
  struct Case {
    const char* name;
    uint32_t addr;
  };
  const Case cases[] = {{"IP_PARAMS", reg::kIpParams}, {"TCP_PARAMS", reg::kTcpParams}};
  int round = 0;
  for (const Case& c : cases) {
    for (int k = 0; k <= 5; k++, round++) {
      char what[96];
      snprintf(what, sizeof what, "%s written in t + %d", c.name, k);
      bench.host.exceptions.clear();
      bench.expected_exceptions.clear();
      bench.mac_tx.pacing = 1;
      bring_up(bench, {a});

      SessionSetup before = bench.default_setup(b);
      before.engine.ttl = 17;
      before.engine.dscp = 5;
      before.engine.isn += 0x00100000u * (uint32_t)round;
      bench.configure_session(b, before);
      SessionSetup after = before;
      after.engine.isn += 0x01000000u;
      after.peer.isn += 0x02000000u * (uint32_t)(round + 1);
      uint32_t value;
      if (c.addr == reg::kIpParams) {
        after.engine.ttl = 99;
        after.engine.dscp = 33;
        value = reg::ip_params(after.engine.ttl, after.engine.dscp);
      } else {
        after.engine.mss = 1000;
        after.engine.wscale = 5;
        const SessionConfig& e = after.engine;
        value = reg::tcp_params(e.mss, e.wscale, e.want_wscale, e.want_ts);
      }
      bench.settle(50);

      // The order of A starts in t, and the write is presented only in t + k
      bench.mac_tx.pacing = 0;
      size_t orders = bench.orders.size();
      const uint64_t t = bench.cycle + 8;
      bench.strategy.start_gate = [&bench, t] { return bench.cycle == t; };
      bench.strategy.queue(make_order(bench, a, 0, 3));
      {
        RawAxi axi(bench);
        axi.awaddr = c.addr;
        axi.wdata = value;
        axi.wstrb = 0xf;
        while (bench.cycle < t + (uint64_t)k) axi.step();
        axi.awvalid = axi.wvalid = true;
        axi.step();
        if (!axi.aw_fire || !axi.w_fire)
          bench.fail("%s: write not taken in the cycle it was presented (AW %d, W %d)", what, axi.aw_fire, axi.w_fire);
        uint64_t taken = bench.cycle - 1;
        bool in_frame = bench.mac_tx.in_frame();
        for (int n = 0; n < 2000 && !axi.bvalid; n++) axi.step();
        if (!axi.bvalid) {
          bench.fail("%s: no write response", what);
          throw TestAbort{"write response"};
        }
        uint64_t answered = bench.cycle - 1;
        if (axi.bresp != kOkay) bench.fail("%s: resp %d, expected OKAY", what, axi.bresp);
        if (bench.orders.size() <= orders || bench.orders[orders].run.start_cycle != t)
          bench.fail("%s: the order of session %d did not start in t", what, a);
        printf("%s: taken @%llu (t + %d), bvalid @%llu, order frame on the wire %d, rst @%llu\n", what,
               (unsigned long long)taken, k, (unsigned long long)answered, in_frame,
               (unsigned long long)bench.cycle);
        bench.strategy.start_gate = nullptr;
        bench.reset(2);
      }
      bench.mac_tx.pacing = 1;

      // After the reset only the key and the ISN are written again
      bench.configure_global();
      bench.model.sessions[b].cfg = after.engine;
      bench.peer.configure(b, after.peer);
      const SessionConfig& e = after.engine;
      bench.host.write(reg::kSession, (uint32_t)b);
      bench.host.write(reg::kLocalIp, e.local_ip);
      bench.host.write(reg::kPeerIp, e.peer_ip);
      bench.host.write(reg::kPorts, reg::ports(e.local_port, e.peer_port));
      bench.host.write(reg::kIsn, e.isn);

      // The lengths return to unset in a reset, so they are written before the order
      if (open_checked(bench, b, what)) {
        bench.host.write(reg::kSession, (uint32_t)b);
        bench.host.write(reg::kMsgLen01, reg::msg_lens(e.msg_len[0], e.msg_len[1]));
        bench.host.write(reg::kMsgLen23, reg::msg_lens(e.msg_len[2], e.msg_len[3]));
        run_connection(bench, b, what);
      }
      bench.context = what;
      bench.finish();
      bench.context.clear();
    }
  }
}

namespace {
struct Register {
  Register() {
    register_test("probe_param_strobes", probe_param_strobes);
    register_test("probe_reset_answered_write", probe_reset_answered_write);
  }
} registration;
}  // namespace
