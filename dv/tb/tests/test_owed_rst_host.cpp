// Host writes and DELETE while a RST is still owed
#include <algorithm>
#include <memory>
#include <random>
#include <set>

#include "common.h"

using namespace model;

static constexpr uint64_t kWriteBound = 200;

static bool same_key(const Frame& f, const SessionConfig& c) {
  return f.src_ip == c.local_ip && f.dst_ip == c.peer_ip && f.src_port == c.local_port && f.dst_port == c.peer_port;
}

// The first RST on an old 4-tuple is taken here, ahead of the testbench's own frame checks. The rules
// under test fix its addresses, ports and SEQ and rule out MSS and window scale, but a RST sent from
// the SYN slot may or may not carry timestamps depending on whether the SYN-ACK rebuild ran first,
// so its header is checked by check_old_rst instead. Later RSTs reach the testbench, which owes none.
struct RstCatch {
  bool armed = false;
  bool seen = false;
  SessionConfig key;
  int session = 0;
  // Frames to a 4-tuple that no connection uses yet, counted before the testbench drops them as
  // frames of no configured session
  bool watch_next = false;
  SessionConfig next;
  int next_frames = 0;
  // Frames on the old 4-tuple once its RST has left, while no session uses it
  bool watch_old = false;
  int old_frames = 0;
  Frame frame;
  MacTx::TxFrame raw;
  size_t log_index = 0;
  uint64_t last_beat = 0;
};

class RstCatcher {
 public:
  RstCatcher(Bench& bench, RstCatch& c) : bench_(bench), inner_(bench.mac_tx.on_frame) {
    bench.mac_tx.on_frame = [this, &c](const MacTx::TxFrame& raw) {
      Frame f;
      bool parsed = !raw.aborted && parse_frame(raw.bytes, f).empty();
      if (parsed && c.watch_next && same_key(f, c.next)) c.next_frames++;
      if (parsed && c.watch_old && c.seen && same_key(f, c.key)) c.old_frames++;
      if (c.armed && !c.seen && parsed && (f.flags & kRst) && same_key(f, c.key)) {
        c.seen = true;
        c.frame = f;
        c.raw = raw;
        c.log_index = bench_.tx_log.size();
        c.last_beat = raw.accept_cycles.back();
        bench_.expected_rst[c.session].clear();
        bench_.pcap.write(raw.first_valid_cycle * 3, raw.bytes);
        return;
      }
      inner_(raw);
    };
  }
  ~RstCatcher() { bench_.mac_tx.on_frame = inner_; }

 private:
  Bench& bench_;
  std::function<void(const MacTx::TxFrame&)> inner_;
};

// Arms the catcher on the old 4-tuple of session s, then ABORTs s, which must owe exactly one RST at
// rst_seq. The catcher stays armed as long as the returned object lives.
static std::unique_ptr<RstCatcher> abort_owing_rst(Bench& bench, RstCatch& caught, int s, const SessionConfig& key,
                                                   uint32_t rst_seq, const char* seq_name) {
  caught.key = key;
  caught.session = s;
  caught.armed = true;
  auto catcher = std::make_unique<RstCatcher>(bench, caught);
  bench.command(s, reg::kCmdAbort);
  if (bench.expected_rst[s].size() != 1 || bench.expected_rst[s][0] != rst_seq)
    bench.fail("model owes no RST at %s %u after the ABORT", seq_name, rst_seq);
  return catcher;
}

// Fields of the old connection's RST. IP ID follows the last frame of that connection in the log
// before `until`.
static void check_old_rst(Bench& bench, const RstCatch& c, const SessionConfig& old, uint32_t seq, bool ts_agreed,
                          size_t from, size_t until, const char* where) {
  if (!c.seen) {
    bench.fail("%s: no RST on the old 4-tuple", where);
    return;
  }
  const Frame& f = c.frame;
  int32_t last_id = -1;
  for (size_t i : frames_with_key(bench, old, from))
    if (i < until) last_id = bench.tx_log[i].ip_id;
  std::string wrong;
  if (f.flags != kRst || !f.payload.empty()) wrong += " flags " + flags_text(f.flags) + ",";
  if (f.seq != seq) wrong += " SEQ " + std::to_string(f.seq) + " (expected " + std::to_string(seq) + "),";
  if (f.dst_mac != old.peer_mac || f.src_mac != bench.model.global.mac) wrong += " MAC addresses,";
  if (f.vlan != old.vlan || (f.vlan && f.tci != old.tci)) wrong += " VLAN tag,";
  if (f.ttl != old.ttl || f.tos >> 2 != old.dscp) wrong += " TTL or DSCP,";
  if (!f.ip_checksum_ok || !f.tcp_checksum_ok) wrong += " checksum,";
  if (c.raw.bytes.size() != (f.vlan ? 18u : 14u) + f.ip_total_length) wrong += " frame length,";
  if (f.options.has_mss || f.options.has_wscale) wrong += " MSS or window scale option,";
  bool ts_layout = f.raw_options.size() == 12 && f.raw_options[0] == 1 && f.raw_options[1] == 1 && f.options.has_ts;
  if (!f.raw_options.empty() && !(ts_agreed && ts_layout)) wrong += " options " + hex_dump(f.raw_options) + ",";
  if (last_id >= 0 && f.ip_id != (uint16_t)(last_id + 1))
    wrong += " IP ID " + std::to_string(f.ip_id) + " after " + std::to_string(last_id) + ",";
  if (!wrong.empty()) {
    wrong.pop_back();
    bench.fail("%s: RST of the old connection has wrong%s", where, wrong.c_str());
  }
}

// One AXI4-Lite write, returning the cycles from its issue to bvalid
static uint64_t timed_write(Bench& bench, uint32_t addr, uint32_t data) {
  Host::Access access{true, addr, data};
  uint64_t issued = bench.cycle;
  bench.host.issue(&access);
  bench.run_until([&] { return access.done; }, 20000, "AXI4-Lite write");
  if (access.resp != 0) bench.fail("AXI4-Lite write of 0x%03x answered with resp %u", addr, access.resp);
  return bench.cycle - issued;
}

// CMD_STATUS, with the cycle in which the read address was taken
static uint32_t read_status(Bench& bench, uint64_t* taken) {
  Host::Access access{false, reg::kCmdStatus, 0};
  bench.host.issue(&access);
  uint64_t at = 0;
  bench.run_until(
      [&] {
        if (access.ar_done && !at) at = bench.cycle - 1;
        return access.done;
      },
      5000, "CMD_STATUS read");
  *taken = at ? at : bench.cycle - 1;
  return access.result;
}

// Another peer address, MAC and port pair, and another ISN on both sides
static const SetupShift kMovedShift = {0x55, 0x0a000400, 43000, 9300, 0x00700000u, 0x00800000u};

static SessionSetup moved_setup(const Bench& bench, int s, uint32_t step) {
  return shifted_setup(bench, s, step, kMovedShift);
}

// DELETE of a session whose RST is owed must wait until that RST frame has ended whole before it
// removes the lookup entry, and CMD_STATUS shows it done only then. Session a is ESTABLISHED with
// an order sent, or SYN-RECEIVED after a crossed SYN, when the MAC holds tready low, behind a
// window update of session 0 or on the RST's own frame. The host ABORTs a, writes DELETE, sends a
// segment on a's 4-tuple (which must still find the entry and drop as STATE), stages the same
// 4-tuple for session b and writes INSERT, which must be refused BUSY because the DELETE is still
// running. The MAC is released 300 or 600 cycles after the DELETE write. Exactly one RST with a's
// addresses, ports and SEQ must then leave, the first CMD_STATUS read showing the DELETE done must
// come after the RST's last beat, and b is inserted and opened on the same 4-tuple, its SYN after
// the RST, and carries an order. On a design that ends DELETE early the INSERT and OPEN of b are
// made at once, before the release, as a host that trusts CMD_STATUS would.
static void owed_rst_delete(Bench& bench) {
  const int pairs[4][2] = {{1, 2}, {2, 1}, {3, 6}, {6, 3}};
  const int kRounds = 16;
  int early_done = 0, not_busy = 0, syn_first = 0;
  expect_rst_warnings(bench);
  for (int round = 0; round < kRounds; round++) {
    const int a = pairs[round & 3][0], b = pairs[round & 3][1];
    bool syn_rcvd = round & 4;
    bool own_frame = !syn_rcvd && (round & 8);
    uint64_t release_after = (round & 8) ? 600 : 300;
    bool vlan = (round >> 1) & 1;
    bench.context = "round " + std::to_string(round) + " (session " + std::to_string(a) + " to " +
                    std::to_string(b) + (syn_rcvd ? ", SYN-RECEIVED" : ", ESTABLISHED") +
                    (own_frame ? ", RST frame held" : ", behind a held frame") + ")";

    // Session a up, session 0 beside it
    bring_up(bench, {0}, nullptr, vlan);
    SessionSetup old_setup = bench.default_setup(a);
    old_setup.engine.isn += 0x00100000u * (uint32_t)round;
    size_t mark = bench.tx_log.size();
    if (syn_rcvd) {
      open_without_answer(bench, a, old_setup);
      bench.peer.engine_filter = [&](int session, Frame&) { return session == a ? Peer::kDrop : Peer::kPass; };
    } else {
      bench.open_session(a, old_setup);
      run_order(bench, make_order(bench, a, (round >> 2) & 3, 3), 100);
    }

    // The link is held: session 0's window update in flight, or nothing until the RST
    bench.mac_tx.hold = true;
    if (!own_frame) {
      bench.host.write(reg::kSession, 0);
      bench.host.write(reg::kRcvWnd, 300000u + (uint32_t)round);
      bench.command(0, reg::kCmdWindow);
      bench.run_until([&] { return (bool)bench.top->m_mac_tx_tvalid; }, 500, "window update at the MAC");
    }
    if (syn_rcvd) {
      enter_crossed_syn(bench, a);
      bench.run(30);
    }

    // ABORT owes the RST at SND.NXT
    const SessionModel& ma = bench.model.sessions[a];
    uint32_t rst_seq = ma.snd_nxt;
    bool ts_agreed = ma.ts_on;
    RstCatch caught;
    auto catcher = abort_owing_rst(bench, caught, a, old_setup.engine, rst_seq, "SND.NXT");
    if (own_frame)
      bench.run_until([&] { return (bool)bench.top->m_mac_tx_tvalid; }, 500, "RST at the MAC");

    // DELETE, with the MAC released a fixed time after its write
    bench.host.write(reg::kSession, (uint32_t)a);
    bench.host.write(reg::kCommand, (uint32_t)reg::kCmdDelete);
    uint64_t release = bench.cycle + release_after;
    release_mac_at(bench, release);
    bool delete_done = false;
    uint64_t done_read = 0;
    auto poll_delete = [&](uint64_t until) {
      while (!delete_done && bench.cycle < until) {
        uint64_t taken = 0;
        uint32_t status = read_status(bench, &taken);
        if (reg::status_opcode(status) != reg::kCmdDelete || reg::status_busy(status) || !reg::status_done(status))
          continue;
        delete_done = true;
        done_read = taken;
        if (reg::status_refuse(status) != reg::kRefuseNone)
          bench.fail("DELETE refused with code %d", reg::status_refuse(status));
        bench.model.remove(a);
        if (!caught.seen) {
          early_done++;
          bench.fail("CMD_STATUS read at %llu shows the DELETE done while its session's RST is still owed (MAC %s)",
                     (unsigned long long)taken, bench.mac_tx.hold ? "held" : "released");
        }
      }
    };
    poll_delete(bench.cycle + 40);

    // A segment on a's 4-tuple must still find the entry
    uint32_t state_drops = bench.host.read(reg::kDropBase + 4u * kDropState);
    uint32_t no_session_drops = bench.host.read(reg::kDropBase + 4u * kDropNoSession);
    bench.peer.send_frame(a, bench.peer.make_segment(a, kAck, {}));
    bench.run_until([&] { return bench.mac_rx.idle(); }, 500, "segment on the old 4-tuple to enter");
    bench.run(40);
    uint32_t state_after = bench.host.read(reg::kDropBase + 4u * kDropState);
    uint32_t no_session_after = bench.host.read(reg::kDropBase + 4u * kDropNoSession);
    if (bench.mac_tx.hold && (state_after != state_drops + 1 || no_session_after != no_session_drops))
      bench.fail("segment on the old 4-tuple during the DELETE: STATE drops +%u, NO_SESSION drops +%u, expected the "
                 "entry still found (STATE +1)",
                 state_after - state_drops, no_session_after - no_session_drops);

    // Session b takes the same 4-tuple, and INSERT is written while the MAC still holds the RST
    SessionSetup next = old_setup;
    next.engine.isn = bench.default_setup(b).engine.isn + 0x00200000u * (uint32_t)round;
    next.peer.isn += 0x00300000u * (uint32_t)(round + 1);
    bench.peer.session(a).active = false;
    bench.configure_session(b, next);
    bool insert_in_stall = bench.mac_tx.hold;
    if (!insert_in_stall) bench.fail("INSERT could not be written before the MAC release");
    bench.host.write(reg::kCommand, (uint32_t)reg::kCmdInsert);
    uint32_t status = 0;
    uint64_t taken = 0;
    bench.run_until(
        [&] {
          status = read_status(bench, &taken);
          bool delete_ended = reg::status_opcode(status) == reg::kCmdDelete && !reg::status_busy(status);
          return reg::status_done(status) || delete_ended;
        },
        20000, "INSERT status");
    bool inserted = false;
    if (reg::status_opcode(status) == reg::kCmdInsert && reg::status_busy(status) &&
        reg::status_refuse(status) == reg::kRefuseBusy) {
      // Refused BUSY behind the running DELETE, as expected
    } else {
      not_busy++;
      bench.fail("INSERT on session %d written during the DELETE: CMD_STATUS 0x%08x, expected a BUSY refusal", b,
                 status);
      if (reg::status_opcode(status) == reg::kCmdInsert && !reg::status_busy(status)) {
        int refuse = reg::status_refuse(status);
        if (refuse == reg::kRefuseNone) {
          if (!delete_done) {
            delete_done = true;
            done_read = taken;
            bench.model.remove(a);
          }
          bench.model.insert(b);
          inserted = true;
        } else if (refuse != reg::kRefuseBusy) {
          bench.expected_exceptions[reg::kExcCmdRefused]++;
        }
      }
    }

    // A design that ended DELETE early lets the host open b at once
    if (inserted) {
      bench.command(b, reg::kCmdOpen);
    } else {
      poll_delete(release + 20000);
      if (!delete_done) {
        bench.fail("DELETE not done 20,000 cycles after the MAC release");
        throw TestAbort{"DELETE"};
      }
      bench.command(b, reg::kCmdInsert);
      bench.command(b, reg::kCmdOpen);
    }
    wait_mac_release(bench, 20000);
    bench.run_until([&] { return bench.model.sessions[b].state == kEstablished && bench.ready_all(b); }, 20000,
                    "handshake of session b");
    bench.settle(100);

    // The old RST, then the new SYN; DELETE done after the RST
    size_t syn_at = SIZE_MAX;
    for (size_t i : frames_with_key(bench, old_setup.engine, mark))
      if (bench.tx_log[i].flags == kSyn && bench.tx_log[i].seq == bench.model.sessions[b].iss) {
        syn_at = i;
        break;
      }
    check_old_rst(bench, caught, old_setup.engine, rst_seq, ts_agreed, mark, std::min(caught.log_index, syn_at),
                  "ABORT before DELETE");
    if (syn_at == SIZE_MAX) bench.fail("no SYN of session %d on the 4-tuple", b);
    if (caught.seen && syn_at != SIZE_MAX && bench.tx_log_cycle[syn_at] <= caught.last_beat) {
      syn_first++;
      bench.fail("SYN of session %d at %llu, before the last beat of the old connection's RST at %llu", b,
                 (unsigned long long)bench.tx_log_cycle[syn_at], (unsigned long long)caught.last_beat);
    }
    if (caught.seen && delete_done && done_read <= caught.last_beat)
      bench.fail("CMD_STATUS read at %llu shows the DELETE done, the RST's last beat was accepted at %llu",
                 (unsigned long long)done_read, (unsigned long long)caught.last_beat);
    if (!caught.seen) printf("  frames on the 4-tuple:%s\n", list_frames(bench, old_setup.engine, mark).c_str());
    bench.peer.engine_filter = nullptr;

    run_order(bench, make_order(bench, b, 1, 3), 100);
    check_drop_counters(bench, "DELETE with a RST owed");
    bench.context.clear();
    bench.finish();
  }
  printf("%d of %d rounds with the DELETE done before the RST, %d without a BUSY INSERT, %d with the new SYN first\n",
         early_done, kRounds, not_busy, syn_first);
}

// Writes made once the ABORT is done: the new addresses, ports and ISN of session s, then session
// o's SESSION select, one of its parameter registers, a global register and a READBACK of o. Every
// one must be answered within kWriteBound cycles of its issue. Returns the cycle the last was
// answered.
static uint64_t bounded_writes(Bench& bench, int s, int o, const SessionConfig& next, bool isn_first,
                               const char* where, uint64_t* first = nullptr) {
  const SessionConfig& other = bench.model.sessions[o].cfg;
  struct Write {
    const char* name;
    uint32_t addr, data;
  };
  std::vector<Write> writes = {
      {"PEER_IP", reg::kPeerIp, next.peer_ip},
      {"PORTS", reg::kPorts, reg::ports(next.local_port, next.peer_port)},
      {"PEER_MAC_LO", reg::kPeerMacLo, reg::mac_lo(next.peer_mac)},
      {"PEER_MAC_HI", reg::kPeerMacHi, reg::mac_hi(next.peer_mac)},
      {"ISN", reg::kIsn, next.isn},
      {"SESSION", reg::kSession, (uint32_t)o},
      {"IP_PARAMS of another session", reg::kIpParams, reg::ip_params(other.ttl, other.dscp)},
      {"DELACK", reg::kDelack, bench.delack},
      {"COMMAND", reg::kCommand, (uint32_t)reg::kCmdReadback},
  };
  if (isn_first) std::rotate(writes.begin(), writes.begin() + 4, writes.begin() + 5);
  bench.host.write(reg::kSession, (uint32_t)s);
  for (const Write& w : writes) {
    uint64_t took = timed_write(bench, w.addr, w.data);
    if (first && &w == &writes[0]) *first = took;
    if (took > kWriteBound)
      bench.fail("%s: write of %s answered %llu cycles after its issue, bound %llu", where, w.name,
                 (unsigned long long)took, (unsigned long long)kWriteBound);
  }
  uint64_t answered = bench.cycle;
  uint32_t status = 0;
  uint64_t taken = 0;
  bench.run_until(
      [&] {
        status = read_status(bench, &taken);
        return !reg::status_busy(status) && reg::status_done(status);
      },
      20000, "READBACK");
  if (reg::status_opcode(status) != reg::kCmdReadback || reg::status_refuse(status) != reg::kRefuseNone)
    bench.fail("%s: READBACK of session %d: CMD_STATUS 0x%08x", where, o, status);
  return answered;
}

// The next connection of session s on new parameters, with an order
static void next_connection(Bench& bench, int s, const SessionSetup& next, RstCatch& caught) {
  caught.watch_old = true;
  size_t mark = open_next_connection(bench, s, next, true);
  std::vector<size_t> syns = frames_with_key(bench, next.engine, mark);
  if (syns.empty() || bench.tx_log[syns[0]].flags != kSyn || bench.tx_log[syns[0]].dst_mac != next.engine.peer_mac)
    bench.fail("the next connection does not start with a SYN to the new peer");
  run_order(bench, make_order(bench, s, 0, 3), 100);
  bench.check_session(s, "next connection");
  if (caught.old_frames) bench.fail("%d frames on the old 4-tuple after its RST", caught.old_frames);
  caught.watch_old = false;
}

// A parameter write for a session that owes a RST is answered within 200 cycles even while the MAC
// holds tready low, and the writes behind it are not held either. Session s opens with the peer
// silent, its SYN retransmission is granted and held at the MAC, and a crossed SYN takes it to
// SYN-RECEIVED, so its SYN-ACK rebuild waits for the held frame. ABORT then owes a RST at ISS + 1.
// 0 to 60 cycles after CMD_STATUS shows the ABORT done, new addresses, ports and ISN of s are
// written (PEER_IP or ISN first), then another session's register, a global register and a
// COMMAND. Every write must be answered within the bound and all of them before the MAC is
// released, 2,500 cycles after the ABORT. Once released, exactly one RST with the old addresses,
// ports and SEQ and without MSS or window scale must leave, nothing may reach the new 4-tuple
// before the next OPEN, and the next connection uses the new parameters and carries an order.
static void owed_rst_write_stall(Bench& bench) {
  bench.rto_min = bench.rto_init = 100;
  const int s = 2, o = 0;
  const uint64_t kStall = 2500;
  const int offsets[] = {0, 5, 20, 60};
  const int kRounds = 8;
  int held = 0;
  expect_rst_warnings(bench);
  for (int round = 0; round < kRounds; round++) {
    int k = offsets[round & 3];
    bool isn_first = round & 4;
    bring_up(bench, {o}, nullptr, round & 1);
    bench.context = "round " + std::to_string(round) + ", writes " + std::to_string(k) + " cycles after the ABORT";

    SessionSetup old_setup = bench.default_setup(s);
    old_setup.engine.isn += 0x00100000u * (uint32_t)round;
    old_setup.peer.isn += 0x00200000u * (uint32_t)round;
    size_t mark = bench.tx_log.size();
    uint32_t iss = open_without_answer(bench, s, old_setup);
    bench.peer.engine_filter = [&](int session, Frame&) { return session == s ? Peer::kDrop : Peer::kPass; };
    bench.mac_tx.hold = true;
    bench.run_until([&] { return (bool)bench.top->m_mac_tx_tvalid; }, 20000, "SYN retransmission at the MAC");
    bench.host.write(reg::kSession, (uint32_t)s);
    enter_crossed_syn(bench, s);
    bool ts_agreed = bench.model.sessions[s].ts_on;
    bench.run(20);

    RstCatch caught;
    auto catcher = abort_owing_rst(bench, caught, s, old_setup.engine, iss + 1, "ISS + 1");
    uint64_t release = bench.cycle + kStall;
    release_mac_at(bench, release);
    bench.run(k);

    SessionSetup next = moved_setup(bench, s, (uint32_t)round);
    caught.next = next.engine;
    caught.watch_next = true;
    uint64_t answered = bounded_writes(bench, s, o, next.engine, isn_first, "MAC held");
    if (answered > release) {
      held++;
      bench.fail("writes answered up to %llu cycles after the ABORT, past the MAC release at %llu",
                 (unsigned long long)(answered - (release - kStall)), (unsigned long long)kStall);
    }
    wait_mac_release(bench, 20000);
    bench.run_until([&] { return caught.seen; }, 10000, "RST after the MAC release");
    bench.settle(100);

    check_old_rst(bench, caught, old_setup.engine, iss + 1, ts_agreed, mark, caught.log_index, "stalled ABORT");
    if (caught.next_frames) bench.fail("%d frames on the new 4-tuple before its OPEN", caught.next_frames);
    caught.watch_next = false;
    bench.peer.engine_filter = nullptr;

    next_connection(bench, s, next, caught);
    bench.check_session(o, "session beside the stall");
    bench.context.clear();
    bench.finish();
  }
  printf("%d of %d rounds with a write held past the MAC release\n", held, kRounds);
}

// The same bound without a MAC stall, while the slot of the owed RST may still be being built.
// ABORT comes 0 to 200 cycles after a crossed SYN's move to SYN-RECEIVED was published, before,
// while or after the SYN-ACK rebuild runs, and as long after the peer's SYN-ACK moved the session
// to ESTABLISHED, around the control-slot build. The writes of owed_rst_write_stall
// follow as soon as CMD_STATUS shows the ABORT done. Every write must be answered within the
// bound, exactly one RST at ISS + 1 with the old addresses and ports and without MSS or window
// scale must leave, and the next connection uses the new parameters. At least one ABORT must land
// before the SYN-ACK is sent, and at least one before order_ready rises.
static void owed_rst_write_bound(Bench& bench) {
  const int s = 3, o = 1;
  const int delays[] = {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 14, 18, 24, 32, 40, 50, 60, 80, 100, 130, 160, 200};
  const int kDelays = 24;
  int no_synack = 0, unready = 0;
  uint64_t slowest[2] = {};
  expect_rst_warnings(bench);
  for (int established = 0; established < 2; established++) {
    for (int step = 0; step < kDelays; step++) {
      int delay = delays[step];
      int round = established * kDelays + step;
      bench.reset(8);
      bench.configure_global(step & 1, 100);
      bench.context = std::string(established ? "ESTABLISHED" : "SYN-RECEIVED") + ", ABORT " +
                      std::to_string(delay) + " cycles after the move";

      SessionSetup old_setup = bench.default_setup(s);
      old_setup.engine.isn += 0x00100000u * (uint32_t)round;
      old_setup.peer.isn += 0x00200000u * (uint32_t)round;
      size_t mark = bench.tx_log.size();
      bool ready_seen = false;
      if (established) {
        bench.configure_session(s, old_setup);
        bench.command(s, reg::kCmdInsert);
        bench.after_eval = [&] {
          for (int t = 0; t < kOrderTypes; t++)
            if (bench.ready(s, t)) ready_seen = true;
        };
        bench.command(s, reg::kCmdOpen);
        bench.run_until([&] { return bench.model.sessions[s].state == kEstablished; }, 20000, "peer SYN-ACK");
      } else {
        open_without_answer(bench, s, old_setup);
        bench.host.write(reg::kSession, (uint32_t)s);
        enter_crossed_syn(bench, s);
      }
      bench.run_until([&] { return bench.cycle >= bench.left_syn_sent[s]; }, 100, "published move");
      bench.run(delay);
      bench.peer.engine_filter = [&](int session, Frame&) { return session == s ? Peer::kDrop : Peer::kPass; };
      bool ts_agreed = bench.model.sessions[s].ts_on;
      uint32_t rst_seq = bench.model.sessions[s].iss + 1;

      RstCatch caught;
      auto catcher = abort_owing_rst(bench, caught, s, old_setup.engine, rst_seq, "ISS + 1");
      bench.run(4);
      bench.after_eval = nullptr;
      if (established && !ready_seen) unready++;

      SessionSetup next = moved_setup(bench, s, (uint32_t)round);
      caught.next = next.engine;
      caught.watch_next = true;
      uint64_t first = 0;
      bounded_writes(bench, s, o, next.engine, step & 2, "no stall", &first);
      slowest[established] = std::max(slowest[established], first);
      bench.run_until([&] { return caught.seen; }, 10000, "RST");
      bench.settle(100);
      bool synack = false;
      for (size_t i : frames_with_key(bench, old_setup.engine, mark))
        if ((bench.tx_log[i].flags & (kSyn | kAck)) == (kSyn | kAck)) synack = true;
      if (!established && !synack) no_synack++;

      check_old_rst(bench, caught, old_setup.engine, rst_seq, ts_agreed, mark, caught.log_index,
                    established ? "ABORT after the handshake" : "ABORT in SYN-RECEIVED");
      if (caught.next_frames) bench.fail("%d frames on the new 4-tuple before its OPEN", caught.next_frames);
      caught.watch_next = false;
      bench.peer.engine_filter = nullptr;

      next_connection(bench, s, next, caught);
      bench.context.clear();
      bench.finish();
    }
  }
  printf("%d of %d ABORTs in SYN-RECEIVED before the SYN-ACK, %d of %d in ESTABLISHED before order_ready\n",
         no_synack, kDelays, unready, kDelays);
  printf("first write answered after at most %llu cycles in SYN-RECEIVED and %llu in ESTABLISHED\n",
         (unsigned long long)slowest[0], (unsigned long long)slowest[1]);
  if (no_synack == 0) bench.fail("no ABORT in SYN-RECEIVED landed before the SYN-ACK");
  if (unready == 0) bench.fail("no ABORT in ESTABLISHED landed before order_ready rose");
}

// Held writes under link traffic

static constexpr uint64_t kPacedBound = 300;
static constexpr uint64_t kBusyBound = 1300;
static constexpr int kPacedBeats = 15;
static constexpr int kPacedWindow = 32;
// Waits longer than this count as held, to show that the case was reached at all
static constexpr uint64_t kHeldWait = 8;

// Loads the link from the ports while it runs: back-to-back orders on the busy sessions (some
// aborted, some past their deadline), peer data on them in short segments with some segments
// duplicated, which the engine answers with ACKs, and the first copy of some order frames lost on
// the way to the peer, so its duplicate ACKs and the RTO force retransmissions. Frames of the
// quiet session are dropped at the peer once it is set.
class LinkLoad {
 public:
  LinkLoad(Bench& bench, const std::vector<int>& sessions, uint32_t seed)
      : bench_(bench), sessions_(sessions), random_(seed) {
    base_orders_ = bench.orders.size();
    bench.peer.engine_filter = [this](int s, Frame& f) { return to_peer(s, f); };
    bench.peer.peer_filter = [this](int s, Frame& f) { return to_engine(s, f); };
    bench.before_edge = [this] { pump(); };
    bench.after_eval = [this] { watch_mac(); };
  }
  ~LinkLoad() {
    bench_.peer.engine_filter = nullptr;
    bench_.peer.peer_filter = nullptr;
    bench_.before_edge = nullptr;
    bench_.after_eval = nullptr;
  }

  bool running = true;
  bool orders_paused = false;
  int quiet = -1;
  bool paced = false;

  uint32_t pick(uint32_t n) { return n ? random_() % n : 0; }
  bool chance(int permille) { return (int)pick(1000) < permille; }

  // Cycles and accepted beats while a span is open
  void open_span() {
    span_cycles = span_beats = 0;
    span_open_ = true;
  }
  void close_span() { span_open_ = false; }
  uint64_t span_cycles = 0, span_beats = 0;

  uint64_t queued = 0, aborted = 0, lost = 0, duplicated = 0, data_bursts = 0;
  int most_ready = 0;

 private:
  bool busy_session(int s) const { return std::find(sessions_.begin(), sessions_.end(), s) != sessions_.end(); }

  bool established(int s) const {
    return bench_.model.sessions[s].state == model::kEstablished &&
           bench_.peer.session(s).state == Peer::kEstablished;
  }

  Peer::Action to_peer(int s, Frame& f) {
    if (s == quiet) return Peer::kDrop;
    if (!running || !busy_session(s) || f.payload.empty()) return Peer::kPass;
    uint64_t key = (uint64_t)s << 32 | f.seq;
    if (lost_seqs_.count(key) || !chance(40)) return Peer::kPass;
    lost_seqs_.insert(key);
    lost++;
    return Peer::kDrop;
  }

  Peer::Action to_engine(int s, Frame& f) {
    if (!running || !busy_session(s) || f.payload.empty() || !chance(250)) return Peer::kPass;
    duplicated++;
    return Peer::kDuplicate;
  }

  // One order waits behind the running one, so starts follow each other's tlast
  void pump() {
    if (!running) return;
    uint64_t started = bench_.orders.size() - base_orders_;
    if (queued <= started && !orders_paused) {
      int s = sessions_[pick((uint32_t)sessions_.size())];
      if (established(s)) {
        uint32_t kind = pick(100);
        Strategy::Order order = make_order(bench_, s, (int)pick(model::kOrderTypes), -1);
        if (kind < 70) {
          order.commit_offset = (int)pick(5);
        } else {
          order.abort_offset = (int)pick(9);
          aborted++;
        }
        bench_.strategy.queue(order);
        queued++;
      }
    }
    if (bench_.mac_rx.idle()) {
      int s = sessions_[pick((uint32_t)sessions_.size())];
      if (established(s)) {
        bench_.peer.send_data(s, random_bytes(bench_, 1 + pick(90)), 1 + pick(30), chance(500) ? 0 : -1);
        data_bursts++;
      }
    }
  }

  // The paced MAC model must offer at most 15 beats in any 32 consecutive cycles
  void watch_mac() {
    bool ready = bench_.top->m_mac_tx_tready;
    bool beat = ready && bench_.top->m_mac_tx_tvalid;
    ready_count_ += (int)ready - (int)ready_ring_[bench_.cycle % kPacedWindow];
    ready_ring_[bench_.cycle % kPacedWindow] = ready;
    if (++window_fill_ >= kPacedWindow) most_ready = std::max(most_ready, ready_count_);
    if (paced && ready_count_ > kPacedBeats && !pace_failed_) {
      pace_failed_ = true;
      bench_.fail("MAC model offered %d beats in 32 cycles, above the 10GBASE-R rate", ready_count_);
    }
    if (span_open_) {
      span_cycles++;
      span_beats += beat;
    }
  }

  Bench& bench_;
  std::vector<int> sessions_;
  std::mt19937 random_;
  size_t base_orders_ = 0;
  std::set<uint64_t> lost_seqs_;
  bool ready_ring_[kPacedWindow] = {};
  int ready_count_ = 0;
  uint64_t window_fill_ = 0;
  bool pace_failed_ = false;
  bool span_open_ = false;
};

// One AXI4-Lite write: the cycle it was presented, the cycle in which both its address and data
// had been taken, and the first cycle with bvalid
struct WriteTiming {
  uint64_t issued = 0, taken = 0, answered = 0;
};

static WriteTiming handshake_write(Bench& bench, uint32_t addr, uint32_t data) {
  Host::Access access{true, addr, data};
  WriteTiming timing;
  timing.issued = bench.cycle;
  bench.host.issue(&access);
  uint64_t limit = bench.cycle + 20000;
  bool taken = false;
  while (!access.done) {
    if (bench.cycle >= limit) {
      bench.fail("AXI4-Lite write of 0x%03x not answered in 20,000 cycles", addr);
      throw TestAbort{"AXI4-Lite write"};
    }
    bench.tick();
    if (!taken && access.aw_done && access.w_done) {
      taken = true;
      timing.taken = bench.cycle - 1;
    }
  }
  timing.answered = bench.cycle - 1;
  if (access.resp != 0) bench.fail("AXI4-Lite write of 0x%03x answered with resp %u", addr, access.resp);
  return timing;
}

// Parameter write number i of session o (SESSION already selects o). It leaves the value as it
// is, so it only fills the queue.
static void earlier_write(Bench& bench, int o, int i) {
  const SessionConfig& c = bench.model.sessions[o].cfg;
  const uint32_t writes[][2] = {
      {reg::kIpParams, reg::ip_params(c.ttl, c.dscp)},
      {reg::kPeerMacLo, reg::mac_lo(c.peer_mac)},
      {reg::kPeerMacHi, reg::mac_hi(c.peer_mac)},
      {reg::kVlanTag, reg::vlan_tag(c.vlan, c.tci)},
      {reg::kMsgLen01, reg::msg_lens(c.msg_len[0], c.msg_len[1])},
      {reg::kMsgLen23, reg::msg_lens(c.msg_len[2], c.msg_len[3])},
  };
  bench.host.write(writes[i % 6][0], writes[i % 6][1]);
}

// Every byte in both directions acknowledged, with the link quiet
static void quiesce_sessions(Bench& bench, const std::vector<int>& sessions) {
  uint64_t limit = bench.cycle + 200000;
  for (;;) {
    bench.settle(150);
    bool done = true;
    for (int s : sessions) {
      const SessionModel& m = bench.model.sessions[s];
      if (m.state != kClosed && (m.snd_una != m.snd_nxt || !bench.peer.session(s).sent.empty())) done = false;
    }
    if (done) return;
    if (bench.cycle > limit) {
      bench.fail("traffic did not settle with every byte acknowledged");
      throw TestAbort{"quiesce"};
    }
    bench.run(300);
  }
}

// A session owes a RST while a build of its slot runs, with the link loaded from the ports as
// LinkLoad does on six other sessions. Session s is taken to SYN-RECEIVED by a crossed SYN or to
// ESTABLISHED by the peer's SYN-ACK. Up to 40 parameter writes of another session are made until
// the move is published, the ABORT follows 0 to 60 cycles after the move, while the SYN-ACK
// rebuild or the control-slot build may still run, and then up to 20 more of those writes, so the
// queue holds as many as it takes. SESSION and the new addresses, ports, peer MAC and ISN of s
// come next. Each must be answered within the bound, counted from the cycle its address and data
// were taken to the first with bvalid. Exactly one RST with the old addresses, ports and
// SEQ = ISS + 1, without MSS or window scale, must then leave, nothing may use the new 4-tuple
// before its OPEN, the next connection carries an order on the new parameters, and every session
// must end as the model has it. The MAC takes beats at the 10GBASE-R rate or in every cycle. It
// must be kept busy at no less than half the offered rate from the first earlier write to the last
// answer of each trial, and during the waits of all trials together.
static void owed_rst_write_traffic(Bench& bench, bool paced) {
  const std::vector<int> busy = {0, 1, 4, 5, 6, 7};
  const uint64_t bound = paced ? kPacedBound : kBusyBound;
  const double offered_rate = paced ? (double)kPacedBeats / kPacedWindow : 1.0;
  const int kTrials = 48;
  std::mt19937 random(bench.options.seed * 0x9e3779b9u + (paced ? 11 : 23));
  auto pick = [&](uint32_t n) { return (uint32_t)(random() % n); };
  bench.rto_min = bench.rto_init = 100;
  bench.expect_warning("Out-Of-Order");
  // A SYN retransmission can cross the peer's SYN-ACK on the wire, and
  // tshark then takes it for an out-of-order segment
  bench.expect_warning("out-of-order segment");
  bench.expect_warning("Duplicate");
  bench.expect_warning("Spurious");
  expect_rst_warnings(bench);

  uint64_t worst = 0, worst_issued = 0, held_writes = 0, wait_cycles = 0, wait_beats = 0;
  double least_load = 1.0;
  int no_synack = 0, syn_received_trials = 0;
  uint64_t retransmissions = 0, fast = 0, poisoned = 0, lost = 0, duplicated = 0, bursts = 0, orders = 0;
  uint64_t aborts = 0;
  int most_ready = 0;
  for (int trial = 0; trial < kTrials; trial++) {
    const int s = 2 + (trial & 1);
    const int o = busy[pick((uint32_t)busy.size())];
    const bool established = trial & 2;
    const int delay = pick(3) ? (int)pick(12) : (int)pick(61);
    const int before_abort = (int)pick(41);
    const int after_abort = (trial & 4) ? 16 + (int)pick(5) : (int)pick(21);
    const uint32_t warmup = 200 + pick(800);
    char context[160];
    snprintf(context, sizeof context,
             "trial %d (session %d %s, ABORT %d cycles after the move, %d writes of session %d before and %d after)",
             trial, s, established ? "ESTABLISHED" : "SYN-RECEIVED", delay, before_abort, o, after_abort);

    // The reset drops the orders that finish() matches the records against, so each trial's
    // records are checked on their own
    bench.host.exceptions.clear();
    bench.expected_exceptions.clear();
    bench.mac_tx.pacing = 1;
    bring_up(bench, {0, 1, 4, 5, 6, 7}, nullptr, trial & 8);
    for (int b : busy) bench.peer.send_ack(b);
    bench.settle(50);
    bench.context = context;
    bench.mac_tx.pacing = paced ? 1 : 0;
    bench.mac_tx.phase = (int)pick(32);
    size_t rtx_mark = bench.retransmissions.size();
    uint64_t poisoned_mark = bench.mac_tx.aborted_frames;
    LinkLoad load(bench, busy, bench.options.seed * 977u + (uint32_t)trial);
    load.paced = paced;
    bench.run(warmup);

    // Session s up to the move, with the link loaded
    SessionSetup old_setup = bench.default_setup(s);
    old_setup.engine.isn += 0x00100000u * (uint32_t)trial;
    old_setup.peer.isn += 0x00200000u * (uint32_t)trial;
    size_t mark = bench.tx_log.size();
    if (established) {
      bench.configure_session(s, old_setup);
      bench.command(s, reg::kCmdInsert);
      bench.command(s, reg::kCmdOpen);
    } else {
      // Strict class order lets the order stream and the ACKs hold a SYN back for thousands of
      // cycles, so orders pause until it has left
      load.orders_paused = true;
      open_without_answer(bench, s, old_setup);
      load.orders_paused = false;
      load.quiet = s;
      bench.peer.send_crossed_syn(s, bench.model.sessions[s].iss);
    }

    // Earlier writes until the move is published, so the queue is full when the build starts
    int moved_state = established ? kEstablished : kSynReceived;
    auto moved = [&] {
      const uint64_t published = bench.left_syn_sent[s];
      return bench.model.sessions[s].state == moved_state && published && bench.cycle >= published;
    };
    load.open_span();
    int filled = 0;
    uint64_t fill_limit = bench.cycle + 20000;
    bench.host.write(reg::kSession, (uint32_t)o);
    while (!moved()) {
      if (filled < before_abort) {
        earlier_write(bench, o, filled++);
      } else {
        bench.tick();
      }
      if (bench.cycle > fill_limit) {
        bench.fail("session %d did not reach %s", s, model::state_name(moved_state));
        throw TestAbort{"move"};
      }
    }
    bench.run((uint64_t)delay);
    load.quiet = s;
    bool ts_agreed = bench.model.sessions[s].ts_on;
    uint32_t rst_seq = bench.model.sessions[s].iss + 1;

    // ABORT, more earlier writes, then the writes of s
    RstCatch caught;
    auto catcher = abort_owing_rst(bench, caught, s, old_setup.engine, rst_seq, "ISS + 1");
    bench.host.write(reg::kSession, (uint32_t)o);
    for (int i = 0; i < after_abort; i++) earlier_write(bench, o, i);
    SessionSetup next = moved_setup(bench, s, (uint32_t)trial);
    caught.next = next.engine;
    caught.watch_next = true;
    const SessionConfig& n = next.engine;
    struct Write {
      const char* name;
      uint32_t addr, data;
    };
    std::vector<Write> writes = {
        {"PEER_IP", reg::kPeerIp, n.peer_ip},
        {"PORTS", reg::kPorts, reg::ports(n.local_port, n.peer_port)},
        {"PEER_MAC_LO", reg::kPeerMacLo, reg::mac_lo(n.peer_mac)},
        {"PEER_MAC_HI", reg::kPeerMacHi, reg::mac_hi(n.peer_mac)},
        {"ISN", reg::kIsn, n.isn},
    };
    std::rotate(writes.begin(), writes.begin() + pick((uint32_t)writes.size()), writes.end());
    writes.insert(writes.begin(), {"SESSION", reg::kSession, (uint32_t)s});
    for (const Write& w : writes) {
      uint64_t span_cycles = load.span_cycles, span_beats = load.span_beats;
      WriteTiming timing = handshake_write(bench, w.addr, w.data);
      wait_cycles += load.span_cycles - span_cycles;
      wait_beats += load.span_beats - span_beats;
      uint64_t wait = timing.answered - timing.taken;
      bench.measure(paced ? "held_write_paced_cycles" : "held_write_busy_cycles", (int64_t)bound).add((int64_t)wait);
      worst = std::max(worst, wait);
      worst_issued = std::max(worst_issued, timing.answered - timing.issued);
      if (wait > kHeldWait) held_writes++;
      if (wait > bound)
        bench.fail("write of %s answered %llu cycles after its address and data were taken, bound %llu", w.name,
                   (unsigned long long)wait, (unsigned long long)bound);
    }
    load.close_span();
    double share = load.span_cycles ? (double)load.span_beats / (double)load.span_cycles : 0.0;
    least_load = std::min(least_load, share / offered_rate);
    if (share < offered_rate / 2)
      bench.fail("the MAC took a beat in %llu of %llu cycles around the writes, the link was not loaded",
                 (unsigned long long)load.span_beats, (unsigned long long)load.span_cycles);

    // Traffic stops, the RST leaves and the link settles
    bench.run_until([&] { return caught.seen; }, 20000, "RST of the old connection");
    load.running = false;
    bench.run_until([&] { return bench.strategy.idle() && bench.mac_rx.idle(); }, 60000, "queued traffic");
    quiesce_sessions(bench, busy);
    bool synack = false;
    for (size_t i : frames_with_key(bench, old_setup.engine, mark))
      if (i < caught.log_index && (bench.tx_log[i].flags & (kSyn | kAck)) == (kSyn | kAck)) synack = true;
    if (!established) {
      syn_received_trials++;
      if (!synack) no_synack++;
    }
    check_old_rst(bench, caught, old_setup.engine, rst_seq, ts_agreed, mark, caught.log_index,
                  established ? "ABORT after the handshake under traffic" : "ABORT in SYN-RECEIVED under traffic");
    if (caught.next_frames) bench.fail("%d frames on the new 4-tuple before its OPEN", caught.next_frames);
    caught.watch_next = false;
    load.quiet = -1;

    for (size_t i = rtx_mark; i < bench.retransmissions.size(); i++) fast += bench.retransmissions[i].fast;
    retransmissions += bench.retransmissions.size() - rtx_mark;
    poisoned += bench.mac_tx.aborted_frames - poisoned_mark;
    lost += load.lost;
    duplicated += load.duplicated;
    bursts += load.data_bursts;
    orders += load.queued;
    aborts += load.aborted;
    most_ready = std::max(most_ready, load.most_ready);

    next_connection(bench, s, next, caught);
    bench.context.clear();
    bench.finish();
    if (bench.errors) break;
  }
  bench.mac_tx.pacing = 1;
  double wait_share = wait_cycles ? (double)wait_beats / (double)wait_cycles : 0.0;
  printf("%s MAC: writes of the session answered after at most %llu cycles from the handshake (%llu from their "
         "issue), %llu after more than %llu\n",
         paced ? "paced" : "always ready", (unsigned long long)worst, (unsigned long long)worst_issued,
         (unsigned long long)held_writes, (unsigned long long)kHeldWait);
  printf("MAC beats during those waits at %.0f%% of the offered rate, and at least %.0f%% around the writes of each "
         "trial, most beats offered in 32 cycles %d\n",
         wait_share / offered_rate * 100.0, least_load * 100.0, most_ready);
  printf("%llu orders (%llu with an abort strobe), %llu poisoned frames, %llu order frames lost, %llu retransmissions "
         "(%llu fast), %llu peer data bursts, %llu duplicated segments\n",
         (unsigned long long)orders, (unsigned long long)aborts, (unsigned long long)poisoned, (unsigned long long)lost,
         (unsigned long long)retransmissions, (unsigned long long)fast, (unsigned long long)bursts,
         (unsigned long long)duplicated);
  printf("%d of %d ABORTs in SYN-RECEIVED before the SYN-ACK\n", no_synack, syn_received_trials);
  if (!bench.errors) {
    if (wait_share < offered_rate / 2)
      bench.fail("the MAC took a beat in %llu of %llu cycles while the writes waited, the link was not loaded",
                 (unsigned long long)wait_beats, (unsigned long long)wait_cycles);
    if (held_writes == 0) bench.fail("no write of the session waited, so the hold was never reached");
    if (retransmissions == 0 || fast == 0) bench.fail("no fast retransmission under the traffic");
    if (poisoned == 0) bench.fail("no poisoned order frame under the traffic");
    if (no_synack == 0) bench.fail("no ABORT in SYN-RECEIVED landed before the SYN-ACK");
  }
}

static void owed_rst_write_paced(Bench& bench) { owed_rst_write_traffic(bench, true); }

static void owed_rst_write_busy(Bench& bench) { owed_rst_write_traffic(bench, false); }

namespace {
struct Register {
  Register() {
    register_test("owed_rst_delete", owed_rst_delete);
    register_test("owed_rst_write_stall", owed_rst_write_stall);
    register_test("owed_rst_write_bound", owed_rst_write_bound);
    register_test("owed_rst_write_paced", owed_rst_write_paced);
    register_test("owed_rst_write_busy", owed_rst_write_busy);
  }
} registration;
}  // namespace
