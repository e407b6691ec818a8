// Host side: the AXI4-Lite protocol, the state a reset leaves behind, command refusals and the
// exception stream
#include "raw_axi.h"

using namespace model;

namespace {

struct GlobalRegister {
  uint32_t addr;
  const char* name;
  uint32_t mask;
  uint32_t reset;
};

// Global registers with their stored fields and reset values, as the register map gives them
const GlobalRegister kGlobals[] = {
    {reg::kMacLo, "MAC_LO", 0xffffffffu, 0},
    {reg::kMacHi, "MAC_HI", 0x0000ffffu, 0},
    {reg::kVlan, "VLAN", 0x00010fffu, 0},
    {reg::kTick, "TICK", 0x0000ffffu, 333},
    {reg::kTsDiv, "TS_DIV", 0x0000ffffu, 1000},
    {reg::kRtoMin, "RTO_MIN", 0xffffffffu, 200000},
    {reg::kRtoMax, "RTO_MAX", 0xffffffffu, 60000000},
    {reg::kRtoInit, "RTO_INIT", 0xffffffffu, 1000000},
    {reg::kDelack, "DELACK", 0xffffffffu, 40000},
    {reg::kKeepalive, "KEEPALIVE", 0xffffffffu, 7200000},
    {reg::kTimeWait, "TIME_WAIT", 0xffffffffu, 60000},
    {reg::kRetry, "RETRY", 0x000000ffu, 8},
    {reg::kChack, "CHACK", 0x0000ffffu, 1000},
    {reg::kSession, "SESSION", 0x0000001fu, 0},
};

}  // namespace

static void axil_protocol(Bench& bench) {
  bring_up(bench, {0});
  run_order(bench, make_order(bench, 0, 0, 3));
  run_order(bench, make_order(bench, 0, 1, 3));
  bench.settle(100);
  uint32_t sent = 0;
  for (const Strategy::ResultEvent& e : bench.strategy.results) sent += e.code == kSent;

  {
    RawAxi axi(bench);

    // Address before data, data before address, and a held response
    WriteResult w = raw_write(axi, reg::kDelack, 1111, 0xf, 0, 3, 0);
    if (w.resp != 0 || w.response != w.taken + 1)
      bench.fail("DELACK write, W 3 cycles after AW: resp %d, response %lld cycles after the write", w.resp,
                 (long long)(w.response - w.taken));
    w = raw_write(axi, reg::kDelack, 2222, 0xf, 4, 0, 5);
    if (w.resp != 0 || w.response != w.taken + 1)
      bench.fail("DELACK write, AW 4 cycles after W, bready low for 5 cycles: resp %d, response after %lld cycles",
                 w.resp, (long long)(w.response - w.taken));
    ReadResult r = raw_read(axi, reg::kDelack, 0, 4);
    if (r.data != 2222 || r.resp != 0 || r.response != r.taken + 1)
      bench.fail("DELACK read with rready low for 4 cycles: 0x%08x resp %d after %lld cycles, expected 2222 OKAY after 1",
                 r.data, r.resp, (long long)(r.response - r.taken));

    // Counters answer one cycle later than local registers
    r = raw_read(axi, reg::kResultBase + 4u * kSent, 0, 3);
    if (r.data != sent || r.resp != 0 || r.response != r.taken + 2)
      bench.fail("RESULT[SENT] read: %u resp %d after %lld cycles, expected %u OKAY after 2", r.data, r.resp,
                 (long long)(r.response - r.taken), sent);

    // A write and a read of one register taken in the same cycle: the read sees the old value
    axi.awaddr = reg::kDelack;
    axi.wdata = 3333;
    axi.wstrb = 0xf;
    axi.araddr = reg::kDelack;
    axi.awvalid = axi.wvalid = axi.arvalid = true;
    axi.bready = axi.rready = true;
    axi.step();
    if (!axi.aw_fire || !axi.w_fire || !axi.ar_fire)
      bench.fail("write and read presented together on an idle bus: AW %d, W %d, AR %d taken", axi.aw_fire,
                 axi.w_fire, axi.ar_fire);
    bool b_seen = false, r_seen = false;
    uint32_t same_cycle = 0;
    for (int k = 0; k < 20 && !(b_seen && r_seen); k++) {
      axi.step();
      if (axi.b_fire) b_seen = true;
      if (axi.r_fire) r_seen = true, same_cycle = axi.rdata;
    }
    if (!b_seen || !r_seen) bench.fail("simultaneous write and read: response missing (B %d, R %d)", b_seen, r_seen);
    if (same_cycle != 2222) bench.fail("read taken with a write of the same register returned %u, expected the old 2222", same_cycle);
    r = raw_read(axi, reg::kDelack);
    if (r.data != 3333) bench.fail("DELACK reads %u after the simultaneous write of 3333", r.data);

    // A read taken in the cycle after a write sees the new value
    axi.awaddr = reg::kDelack;
    axi.wdata = 4444;
    axi.awvalid = axi.wvalid = true;
    axi.step();
    axi.araddr = reg::kDelack;
    axi.arvalid = true;
    uint32_t next_cycle = 0;
    bool next_seen = false;
    for (int k = 0; k < 20 && !next_seen; k++) {
      axi.step();
      if (axi.r_fire) next_seen = true, next_cycle = axi.rdata;
    }
    if (next_cycle != 4444) bench.fail("read presented the cycle after a DELACK write returned %u, expected 4444", next_cycle);
    axi.step();

    // A second write waits for the first one's response, and each keeps its own data
    axi.awaddr = reg::kRtoMin;
    axi.wdata = 150;
    axi.awvalid = axi.wvalid = true;
    axi.bready = false;
    int64_t first_taken = -1, first_b = -1, second_taken = -1;
    int b_count = 0;
    for (int k = 0; k < 60 && b_count < 2; k++) {
      int64_t now = (int64_t)bench.cycle;
      if (first_taken >= 0 && second_taken < 0 && !axi.awvalid) {
        axi.awaddr = reg::kRtoInit;
        axi.wdata = 350;
        axi.awvalid = axi.wvalid = true;
      }
      axi.bready = first_taken >= 0 && now >= first_taken + 6;
      axi.step();
      if (axi.aw_fire) (first_taken < 0 ? first_taken : second_taken) = now;
      if (axi.b_fire) {
        b_count++;
        if (first_b < 0) first_b = now;
      }
    }
    axi.bready = true;
    axi.step();
    if (b_count != 2) bench.fail("two writes, the first response held 6 cycles: %d responses", b_count);
    if (second_taken >= 0 && second_taken <= first_b)
      bench.fail("second write taken @%lld while the first one's response was still held (handshake @%lld)",
                 (long long)second_taken, (long long)first_b);
    if ((r = raw_read(axi, reg::kRtoMin)).data != 150) bench.fail("RTO_MIN reads %u, expected 150", r.data);
    if ((r = raw_read(axi, reg::kRtoInit)).data != 350) bench.fail("RTO_INIT reads %u, expected 350", r.data);

    // A read waits for the previous read's data, and each returns its own register
    axi.araddr = reg::kId;
    axi.arvalid = true;
    axi.rready = false;
    std::vector<uint32_t> got;
    int64_t first_ar = -1;
    bool second_presented = false;
    for (int k = 0; k < 60 && got.size() < 2; k++) {
      int64_t now = (int64_t)bench.cycle;
      if (first_ar >= 0 && !second_presented && !axi.arvalid) {
        axi.araddr = reg::kCaps;
        axi.arvalid = true;
        second_presented = true;
      }
      axi.rready = first_ar >= 0 && now >= first_ar + 5;
      axi.step();
      if (axi.ar_fire && first_ar < 0) first_ar = now;
      if (axi.r_fire) got.push_back(axi.rdata);
    }
    axi.rready = true;
    axi.step();
    if (got.size() != 2 || got[0] != reg::kIdValue || got[1] != 0x04000020u)
      bench.fail("ID then CAPS with the first data held 5 cycles: %zu responses (0x%08x, 0x%08x)", got.size(),
                 got.size() > 0 ? got[0] : 0, got.size() > 1 ? got[1] : 0);

    // Byte strobes
    raw_write(axi, reg::kRtoMax, 0xaabbccddu);
    raw_write(axi, reg::kRtoMax, 0x11223344u, 0x5);
    if ((r = raw_read(axi, reg::kRtoMax)).data != 0xaa22cc44u)
      bench.fail("RTO_MAX after a write with strobes 0101 reads 0x%08x, expected 0xaa22cc44", r.data);
    raw_write(axi, reg::kRtoMax, 0x55555555u, 0x0);
    if ((r = raw_read(axi, reg::kRtoMax)).data != 0xaa22cc44u)
      bench.fail("RTO_MAX changed by a write without strobes: 0x%08x", r.data);

    // COMMAND starts nothing without byte 0
    uint32_t status_before = raw_read(axi, reg::kCmdStatus).data;
    raw_write(axi, reg::kCommand, (uint32_t)reg::kCmdReadback, 0xe);
    for (int k = 0; k < 50; k++) axi.step();
    uint32_t status_after = raw_read(axi, reg::kCmdStatus).data;
    if (status_after != status_before)
      bench.fail("COMMAND written without byte 0 changed CMD_STATUS from 0x%08x to 0x%08x", status_before, status_after);

    // Only the fields of a global register are stored, and every parameter bit is
    for (const GlobalRegister& g : kGlobals) {
      uint32_t old = raw_read(axi, g.addr).data;
      raw_write(axi, g.addr, 0xffffffffu);
      uint32_t all = raw_read(axi, g.addr).data;
      if (all != g.mask) bench.fail("%s reads 0x%08x after all ones, field mask 0x%08x", g.name, all, g.mask);
      raw_write(axi, g.addr, old);
    }
    uint32_t kept = raw_read(axi, reg::kPeerIp).data;
    raw_write(axi, reg::kPeerIp, 0xfedcba98u);
    if ((r = raw_read(axi, reg::kPeerIp)).data != 0xfedcba98u) bench.fail("PEER_IP reads 0x%08x, all 32 bits are stored", r.data);
    raw_write(axi, reg::kPeerIp, kept);

    // Unmapped addresses next to mapped ones get SLVERR and change nothing
    std::vector<uint32_t> snapshot;
    for (const GlobalRegister& g : kGlobals) snapshot.push_back(raw_read(axi, g.addr).data);
    for (uint32_t addr : {0x00cu, 0x01cu, 0x050u, 0x0ffu, 0x13cu, 0x160u, 0x400u, 0x460u, 0x494u, 0x4bcu, 0x4f0u,
                          0x51cu, 0xffcu}) {
      r = raw_read(axi, addr, 0, 2);
      if (r.resp != 2) bench.fail("read of unmapped 0x%03x answered %d, expected SLVERR", addr, r.resp);
      w = raw_write(axi, addr, 0xffffffffu, 0xf, 0, 0, 2);
      if (w.resp != 2) bench.fail("write to unmapped 0x%03x answered %d, expected SLVERR", addr, w.resp);
    }
    for (size_t i = 0; i < snapshot.size(); i++)
      if ((r = raw_read(axi, kGlobals[i].addr)).data != snapshot[i])
        bench.fail("%s changed from 0x%08x to 0x%08x by writes to unmapped addresses", kGlobals[i].name, snapshot[i],
                   r.data);

    // The last mapped counters answer OKAY, and a write to one is ignored
    for (uint32_t addr : {reg::kDropBase + 4u * 23, reg::kTxKindBase + 4u * 11, reg::kResultBase + 4u * 6,
                          reg::kRxDelivered, (uint32_t)reg::kRbPages, (uint32_t)reg::kExcDropped}) {
      ReadResult before = raw_read(axi, addr);
      w = raw_write(axi, addr, 0x5a5a5a5au);
      ReadResult after = raw_read(axi, addr);
      if (before.resp != 0 || w.resp != 0 || after.resp != 0 || after.data != before.data)
        bench.fail("read-only 0x%03x: read resp %d, write resp %d, 0x%08x became 0x%08x", addr, before.resp, w.resp,
                   before.data, after.data);
    }

    // A parameter write answers two cycles after it is taken at the earliest
    w = raw_write(axi, reg::kSession, 1);
    w = raw_write(axi, reg::kRcvWnd, 65536);
    if (w.resp != 0 || w.response < w.taken + 2)
      bench.fail("RCV_WND write: resp %d, response %lld cycles after the write, expected at least 2", w.resp,
                 (long long)(w.response - w.taken));
    raw_write(axi, reg::kSession, 0);
  }

  // The engine still carries traffic with the restored configuration
  bench.configure_global();
  run_order(bench, make_order(bench, 0, 2, 3));
  bench.peer.send_data(0, random_bytes(bench, 100), 50);
  bench.settle(200);
  bench.finish();
}

static void reset_state(Bench& bench) {
  bring_up(bench, {0, 1});
  bench.expect_warning("Previous segment");
  bench.expect_warning("ACKed segment that wasn't captured");
  bench.expect_warning("[Rr]etransmission");

  // Pages held, timers armed, a delayed ACK owed and a record waiting for the host
  bench.peer.session(0).auto_ack = false;
  for (int k = 0; k < 3; k++) run_order(bench, make_order(bench, 0, 0, 3), 4);
  bench.peer.session(1).auto_ack = false;
  bench.peer.send_data(1, random_bytes(bench, 40), 40);
  bench.host.exc_ready_permille = 0;
  bench.command(0, reg::kCmdOpen);
  bench.run_until([&] { return bench.mac_rx.idle(); }, 2000, "peer data to enter");

  // Reset while an order frame of session 1 is on the wire
  bench.strategy.queue(make_order(bench, 1, 2, 3));
  bench.run_until([&] { return bench.mac_tx.in_frame() && bench.mac_tx.current().accept_cycles.size() >= 3; }, 2000,
                  "order frame to start");
  bench.reset(4);
  // The record raised before the reset is emptied with the queues
  bench.expected_exceptions[reg::kExcCmdRefused]--;
  bench.host.exc_ready_permille = 1000;
  uint64_t frames = bench.mac_tx.frames, records = bench.host.exceptions.size();
  size_t results = bench.strategy.results.size();
  uint64_t status = bench.strategy.status_good + bench.strategy.status_bad;

  // Registers back at their reset values
  for (const GlobalRegister& g : kGlobals) {
    uint32_t v = bench.host.read(g.addr);
    if (v != g.reset) bench.fail("after reset %s reads 0x%08x, reset value 0x%08x", g.name, v, g.reset);
  }
  struct Fixed {
    uint32_t addr;
    const char* name;
    uint32_t value;
  };
  for (const Fixed& f : {Fixed{reg::kId, "ID", reg::kIdValue}, Fixed{reg::kCaps, "CAPS", 0x04000020u},
                         Fixed{reg::kFreePages, "FREE_PAGES", (uint32_t)kPages}, Fixed{reg::kExcDropped, "EXC_DROPPED", 0},
                         Fixed{reg::kCmdStatus, "CMD_STATUS", 0}, Fixed{reg::kRbState, "RB_STATE", 0},
                         Fixed{reg::kRbSndUna, "RB_SND_UNA", 0}, Fixed{reg::kRbSndNxt, "RB_SND_NXT", 0},
                         Fixed{reg::kRbRcvNxt, "RB_RCV_NXT", 0}, Fixed{reg::kRbSndWnd, "RB_SND_WND", 0},
                         Fixed{reg::kRbTsRecent, "RB_TS_RECENT", 0}, Fixed{reg::kRbPeer, "RB_PEER", 0},
                         Fixed{reg::kRbPages, "RB_PAGES", 0}}) {
    uint32_t v = bench.host.read(f.addr);
    if (v != f.value) bench.fail("after reset %s reads 0x%08x, expected 0x%08x", f.name, v, f.value);
  }

  // Every counter cleared
  std::vector<std::pair<uint32_t, std::string>> counters;
  for (int reason = 1; reason < kDropReasons; reason++)
    counters.push_back({reg::kDropBase + 4u * (uint32_t)reason, std::string("DROP[") + drop_name(reason) + "]"});
  for (int k = 0; k < 12; k++) counters.push_back({reg::kTxKindBase + 4u * (uint32_t)k, "TX_KIND[" + std::to_string(k) + "]"});
  for (int k = 0; k < 7; k++) counters.push_back({reg::kResultBase + 4u * (uint32_t)k, std::string("RESULT[") + result_name(k) + "]"});
  counters.push_back({reg::kRxFramesLo, "RX_FRAMES_LO"});
  counters.push_back({reg::kRxFramesLo + 4, "RX_FRAMES_HI"});
  counters.push_back({reg::kTxFramesLo, "TX_FRAMES_LO"});
  counters.push_back({reg::kTxFramesLo + 4, "TX_FRAMES_HI"});
  counters.push_back({reg::kRxDelivered, "RX_DELIVERED"});
  for (auto& [addr, name] : counters) {
    uint32_t v = bench.host.read(addr);
    if (v != 0) bench.fail("after reset %s reads %u, expected 0", name.c_str(), v);
  }

  // No readiness, and nothing owed from before the reset comes out, also with fast timers
  for (int s = 0; s < kSessions; s++)
    for (int t = 0; t < kOrderTypes; t++)
      if (bench.ready(s, t)) bench.fail("after reset order_ready bit %d is high", s * 4 + t);
  bench.configure_global();
  const uint64_t rto_cycles = (uint64_t)bench.rto_init * bench.tick_cycles;
  bench.run(3 * rto_cycles);
  if (bench.mac_tx.frames != frames)
    bench.fail("%llu frames sent after the reset with no session open", (unsigned long long)(bench.mac_tx.frames - frames));
  if (bench.host.exceptions.size() != records)
    bench.fail("%zu exception records after the reset, first code %d", bench.host.exceptions.size() - records,
               bench.host.exceptions[records].code());
  if (bench.strategy.results.size() != results) bench.fail("order result after the reset");
  if (bench.strategy.status_good + bench.strategy.status_bad != status) bench.fail("strategy segment after the reset");

  // Every session CLOSED with no pages and no lookup entry
  for (int s = 0; s < 2; s++) bench.check_session(s, "after reset");
  bench.peer.send_frame(0, bench.peer.make_segment(0, kAck | kPsh, random_bytes(bench, 16)));
  bench.settle(100);
  check_drop_counters(bench, "after reset");
  if (bench.model.drop_counts[kDropNoSession] != 1) bench.fail("the model did not take the segment as NO_SESSION");
  bench.command(1, reg::kCmdOpen);

  // And the engine opens and carries traffic again
  SessionSetup setup = bench.default_setup(0);
  setup.engine.isn += 0x1000;
  bench.open_session(0, setup);
  run_order(bench, make_order(bench, 0, 0, 3));
  bench.peer.send_data(0, random_bytes(bench, 100), 50);
  bench.settle(200);
  bench.finish();
}

static void command_matrix(Bench& bench) {
  // Long timers, so no session leaves the state it is put in while the commands run
  bench.rto_min = bench.rto_init = 100000;
  bench.rto_max = 200000;
  bench.time_wait_ts = 100000;
  bench.reset(8);
  bench.configure_global();
  bench.expect_warning("Previous segment");
  bench.expect_warning("ACKed segment that wasn't captured");
  bench.expect_warning("Connection finish");

  // Session 0 CLOSED without a key, 1 CLOSED with one, 2 SYN-SENT, 3 ESTABLISHED, 4 CLOSE-WAIT,
  // 5 FIN-WAIT-2, 6 LAST-ACK and 7 TIME-WAIT
  bench.configure_session(0, bench.default_setup(0));
  bench.configure_session(1, bench.default_setup(1));
  bench.command(1, reg::kCmdInsert);
  SessionSetup silent = bench.default_setup(2);
  bench.configure_session(2, silent);
  bench.peer.session(2).answer_syn = false;
  bench.command(2, reg::kCmdInsert);
  bench.command(2, reg::kCmdOpen);
  for (int s = 3; s < 8; s++) {
    bench.open_session(s, bench.default_setup(s));
    bench.peer.session(s).auto_close = s == 7;
  }
  bench.peer.engine_filter = [](int s, Frame& f) { return s == 6 && (f.flags & kFin) ? Peer::kDrop : Peer::kPass; };
  for (int s : {4, 6}) bench.peer.send_fin(s);
  bench.settle(200);
  for (int s : {5, 6, 7}) bench.command(s, reg::kCmdClose);
  bench.settle(400);
  const int want[8] = {kClosed, kClosed, kSynSent, kEstablished, kCloseWait, kFinWait2, kLastAck, kTimeWait};
  for (int s = 0; s < 8; s++)
    if (bench.model.sessions[s].state != want[s])
      bench.fail("session %d: model in %s, the case needs %s", s, state_name(bench.model.sessions[s].state),
                 state_name(want[s]));
  for (int s = 1; s < 8; s++) bench.check_session(s, "states set up");

  // Every command that the state refuses, and the unknown opcodes, on every session
  struct Refusal {
    int session, opcode, code;
    uint32_t data;
  };
  std::vector<Refusal> refusals;
  uint32_t isn = 0x5eed0000u;
  auto issue = [&](int s, int opcode) {
    uint32_t data = 0;
    if (opcode == reg::kCmdOpen) {
      data = ++isn;
      bench.host.write(reg::kIsn, data);
    }
    if (opcode == reg::kCmdWindow) data = bench.host.read(reg::kRcvWnd);
    if (opcode == reg::kCmdInsert) {
      // Stage a key that no entry holds, so only the valid entry refuses it
      const SessionConfig& c = bench.model.sessions[s].cfg;
      bench.host.write(reg::kLocalIp, c.local_ip);
      bench.host.write(reg::kPeerIp, c.peer_ip);
      bench.host.write(reg::kPorts, reg::ports((uint16_t)(50000 + s), c.peer_port));
    }
    int code = bench.command(s, opcode);
    if (code != reg::kRefuseNone) refusals.push_back({s, opcode, code, data});
  };
  for (int s = 0; s < 8; s++) {
    int state = bench.model.sessions[s].state;
    bool inserted = bench.model.sessions[s].inserted;
    if (inserted) issue(s, reg::kCmdInsert);
    if (state != kClosed) issue(s, reg::kCmdDelete);
    if (state != kClosed || !inserted) issue(s, reg::kCmdOpen);
    if (state == kClosed || state == kFinWait2 || state == kLastAck || state == kTimeWait) issue(s, reg::kCmdClose);
    if (state == kClosed) issue(s, reg::kCmdAbort);
    if (state == kClosed) issue(s, reg::kCmdWindow);
    if (state != kClosed) issue(s, reg::kCmdBuild);
    issue(s, reg::kCmdReadback);
    for (int opcode : {0, 9, 12, 15}) issue(s, opcode);
  }
  printf("%zu refusals\n", refusals.size());
  bench.settle(200);
  for (int s = 1; s < 8; s++) bench.check_session(s, "after the refusals");

  // One CMD_REFUSED record per refusal, in order, with opcode, code and data word
  std::vector<Host::Exception> records;
  for (const Host::Exception& e : bench.host.exceptions)
    if (e.code() == reg::kExcCmdRefused) records.push_back(e);
  if (records.size() != refusals.size())
    bench.fail("%zu CMD_REFUSED records for %zu refusals", records.size(), refusals.size());
  for (size_t i = 0; i < std::min(records.size(), refusals.size()); i++) {
    const Refusal& r = refusals[i];
    const Host::Exception& e = records[i];
    int aux = (r.opcode & 15) << 4 | r.code;
    if (e.session() != r.session || e.aux() != aux || e.data() != r.data)
      bench.fail("CMD_REFUSED record %zu: session %d aux 0x%04x data 0x%08x, expected session %d aux 0x%04x data 0x%08x",
                 i, e.session(), e.aux(), e.data(), r.session, aux, r.data);
  }
  bench.finish();
}

static void axil_unaligned(Bench& bench) {
  bring_up(bench, {0});
  run_order(bench, make_order(bench, 0, 0, 3));
  const uint32_t shadows[] = {reg::kPeerMacLo, reg::kPeerMacHi, reg::kVlanTag, reg::kLocalIp, reg::kPeerIp,
                              reg::kPorts, reg::kIpParams, reg::kTcpParams, reg::kRcvWnd, reg::kMsgLen01,
                              reg::kMsgLen23, reg::kIsn};
  int failures = 0;
  {
    RawAxi axi(bench);
    std::vector<uint32_t> before;
    for (const GlobalRegister& g : kGlobals) before.push_back(raw_read(axi, g.addr).data);
    for (uint32_t addr : shadows) before.push_back(raw_read(axi, addr).data);
    before.push_back(raw_read(axi, reg::kCmdStatus).data);

    // Every byte offset of one register in each part of the map
    for (uint32_t base : {(uint32_t)reg::kRetry, (uint32_t)reg::kPeerMacLo, (uint32_t)reg::kTcpParams,
                          (uint32_t)reg::kMsgLen01, (uint32_t)reg::kCommand, (uint32_t)reg::kRbState,
                          reg::kDropBase + 4u, (uint32_t)reg::kTxFramesLo, reg::kResultBase}) {
      for (uint32_t offset = 1; offset < 4; offset++) {
        uint32_t addr = base + offset;
        ReadResult r = raw_read(axi, addr);
        WriteResult w = raw_write(axi, addr, addr == reg::kCommand + offset ? (uint32_t)reg::kCmdReadback << (8 * offset) : 0u);
        if (r.resp != 2 || w.resp != 2) {
          if (failures++ < 12)
            bench.fail("unaligned 0x%03x: read answered %d, write answered %d, expected SLVERR", addr, r.resp, w.resp);
        }
      }
    }
    std::vector<uint32_t> after;
    for (const GlobalRegister& g : kGlobals) after.push_back(raw_read(axi, g.addr).data);
    for (uint32_t addr : shadows) after.push_back(raw_read(axi, addr).data);
    after.push_back(raw_read(axi, reg::kCmdStatus).data);
    for (size_t i = 0; i < before.size(); i++)
      if (after[i] != before[i]) bench.fail("register %zu of the snapshot changed from 0x%08x to 0x%08x", i, before[i], after[i]);
  }
  printf("%d unaligned addresses answered OKAY\n", failures);

  // Session 0 still sends with its own header
  run_order(bench, make_order(bench, 0, 1, 3));
  bench.settle(100);
  bench.finish();
}

static void exc_stream_order(Bench& bench) {
  bring_up(bench, {0, 1});

  // Each step raises exactly one record: a second commit (LATE_STROBE with the order's SEQ) or a
  // refused OPEN (CMD_REFUSED with the staged ISN). Steps do not overlap, so the stream must keep
  // their order.
  struct Raised {
    int code;
    int session;
    uint32_t data;
  };
  std::vector<Raised> raised;
  uint32_t isn = 0x7e570000u;
  auto step = [&](int k) {
    int s = k % 2;
    if (k % 3 == 0) {
      bench.host.write(reg::kIsn, ++isn);
      bench.command(s, reg::kCmdOpen);
      raised.push_back({reg::kExcCmdRefused, s, isn});
    } else {
      Strategy::Order order = make_order(bench, s, 3, 2);
      order.extra_commit_offset = 4;
      const Bench::PendingOrder& o = run_order(bench, order, 4);
      raised.push_back({reg::kExcLateStrobe, s, o.seq});
    }
  };
  auto delivered = [&]() {
    std::vector<Raised> got;
    for (const Host::Exception& e : bench.host.exceptions)
      if (e.code() == reg::kExcCmdRefused || e.code() == reg::kExcLateStrobe)
        got.push_back({e.code(), e.session(), e.data()});
    return got;
  };
  auto compare = [&](const char* where, const std::vector<Raised>& got, size_t count) {
    if (got.size() != count) bench.fail("%s: %zu records delivered, expected %zu", where, got.size(), count);
    for (size_t i = 0; i < std::min(got.size(), count); i++)
      if (got[i].code != raised[i].code || got[i].session != raised[i].session || got[i].data != raised[i].data) {
        bench.fail("%s: record %zu is code %d session %d data 0x%08x, raised as code %d session %d data 0x%08x", where,
                   i, got[i].code, got[i].session, got[i].data, raised[i].code, raised[i].session, raised[i].data);
        break;
      }
  };

  // The host takes a record in about one cycle of seven, slower than they come for a while
  bench.host.exc_ready_permille = 150;
  for (int k = 0; k < 90; k++) step(k);
  bench.run_until([&] { return delivered().size() >= raised.size(); }, 20000, "records to drain");
  bench.run(200);
  compare("host at 15 %", delivered(), raised.size());
  if (bench.host.read(reg::kExcDropped) != 0) bench.fail("EXC_DROPPED is not zero with the queues never full");

  // Held off until the queues overflow: the earliest records are kept, the newest dropped
  size_t first = raised.size();
  size_t already = delivered().size();
  bench.host.exc_ready_permille = 0;
  for (int k = 0; k < 160; k++) step(k);
  uint32_t dropped = bench.host.read(reg::kExcDropped);
  bench.host.exc_ready_permille = 1000;
  bench.run(500);
  std::vector<Raised> got = delivered();
  std::vector<Raised> second(got.begin() + (long)already, got.end());
  size_t kept = raised.size() - first - dropped;
  printf("%zu records raised while held, %zu kept, %u dropped\n", raised.size() - first, second.size(), dropped);
  if (kept < 138) bench.fail("only %zu records kept, the queues hold 138", kept);
  std::vector<Raised> tail(raised.begin() + (long)first, raised.end());
  raised = tail;
  compare("host held off", second, kept);

  // The dropped records are the newest, and no longer expected at the end
  for (size_t i = kept; i < raised.size(); i++) {
    const Raised& r = raised[i];
    bench.expected_exceptions[r.code]--;
    if (r.code == reg::kExcLateStrobe) {
      auto it = bench.expected_late_records.find({r.session, 0, r.data});
      if (it != bench.expected_late_records.end()) bench.expected_late_records.erase(it);
    }
  }
  bench.finish();
}

namespace {
struct Register {
  Register() {
    register_test("axil_protocol", axil_protocol);
    register_test("reset_state", reset_state);
    register_test("axil_unaligned", axil_unaligned);
    register_test("command_matrix", command_matrix);
    register_test("exc_stream_order", exc_stream_order);
  }
} registration;
}  // namespace
