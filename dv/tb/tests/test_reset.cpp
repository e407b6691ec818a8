// Reset in mid-traffic on every interface, then an access in the first cycle after it
#include "common.h"

using namespace model;

// Presents a frame, an order start and a register access in the first cycle after reset
static void first_cycle_access(Bench& bench, bool write) {
  Frame f = bench.peer.make_segment(0, kAck, random_bytes(bench, 8));
  bench.mac_rx.send(build_frame(f), false, 0);
  Strategy::Order order = make_order(bench, 0, 0, 3);
  bench.strategy.queue(order);
  Host::Access access{write, write ? reg::kRetry : reg::kId, 5};
  bench.host.issue(&access);
  bool checked = false;
  bench.after_eval = [&] {
    if (checked) return;
    checked = true;
    if (!bench.top->s_mac_rx_tready) bench.fail("first cycle after reset: s_mac_rx_tready low");
    if (!bench.top->s_start_ready) bench.fail("first cycle after reset: s_start_ready low");
    if (write && !(bench.top->s_axil_awready && bench.top->s_axil_wready))
      bench.fail("first cycle after reset: AXI4-Lite write not accepted");
    if (!write && !bench.top->s_axil_arready)
      bench.fail("first cycle after reset: AXI4-Lite read not accepted");
  };
  bench.tick();
  bench.after_eval = nullptr;
  uint64_t after = 1;
  while (!bench.top->s_start_ready && after < 200) {
    bench.tick();
    after++;
  }
  printf("s_start_ready high %llu cycles after reset\n", (unsigned long long)after);
  bench.run_until([&] { return access.done; }, 200, "first-cycle register access");
  if (!write && access.result != reg::kIdValue) bench.fail("ID read in the first cycle returned 0x%08x", access.result);
  bench.settle(50);
}

static void reset_traffic(Bench& bench) {
  bring_up(bench, {0});
  // A frame cut by the reset never reaches the capture, so tshark sees a gap after it
  bench.expect_warning("Previous segment");

  // Mid-delivery and mid-frame on MAC receive
  uint64_t bad_before = bench.strategy.status_bad;
  Bytes good_before = bench.strategy.good_stream[0];
  bench.peer.send_data(0, random_bytes(bench, 600), 600);
  bench.run_until([&] { return bench.strategy.open_bytes.count(0) && bench.strategy.open_bytes[0].size() >= 64; },
                  2000, "delivery to start");
  bench.reset(4);
  if (bench.strategy.status_bad != bad_before + 1)
    bench.fail("reset during delivery: %llu bad status beats, expected one",
               (unsigned long long)(bench.strategy.status_bad - bad_before));
  first_cycle_access(bench, false);
  check_drop_counters(bench, "after reset during delivery");

  // Mid-frame on MAC transmit and mid-packet on the order channel
  bring_up(bench, {0});
  Strategy::Order order = make_order(bench, 0, 2, 8);
  bench.strategy.queue(order);
  bench.run_until([&] { return bench.mac_tx.in_frame() && bench.mac_tx.current().accept_cycles.size() >= 3; },
                  2000, "order frame to start");
  bench.reset(3);
  first_cycle_access(bench, true);

  // Mid register write
  bring_up(bench, {0});
  Host::Access access{true, reg::kRetry, 3};
  bench.host.issue(&access);
  bench.reset(2);
  first_cycle_access(bench, false);

  // The engine works normally afterwards
  bring_up(bench, {0});
  run_order(bench, make_order(bench, 0, 0, 3), 100);
  bench.peer.send_data(0, random_bytes(bench, 200), 100);
  bench.settle(300);
  bench.check_session(0, "traffic after resets");
  bench.finish();
}

// One-cycle resets in two-way traffic on sessions 0 and 1: during an order frame, during a received
// frame and during an RTO retransmission. After each, an access in the first cycle must be taken,
// every session must read back CLOSED with no order_ready bit, and both sessions must open and
// run again.
static void reset_one_cycle(Bench& bench) {
  for (const char* pattern : {"Previous segment", "ACKed segment that wasn't captured", "[Rr]etransmission",
                              "Dup ACK", "Out-Of-Order", "reused", "Spurious", "Duplicate"})
    bench.expect_warning(pattern);
  bring_up(bench, {0, 1});
  uint32_t lost = 0;
  bool drop = false;
  bench.peer.engine_filter = [&](int s, Frame& f) {
    if (!drop || s != 0 || f.payload.empty() || f.seq != lost) return Peer::kPass;
    drop = false;
    return Peer::kDrop;
  };

  const char* points[] = {"order frame", "received frame", "RTO retransmission"};
  for (int point = 0; point < 3; point++) {
    bench.context = points[point];
    bench.peer.send_data(1, random_bytes(bench, 600), 300);
    bench.strategy.queue(make_order(bench, 1, 0, 3));
    if (point == 0) {
      bench.strategy.queue(make_order(bench, 0, 2, 8));
      bench.run_until([&] { return bench.mac_tx.in_frame() && bench.mac_tx.current().accept_cycles.size() >= 3 &&
                                   bench.strategy.current() && bench.strategy.current()->order.session == 0; },
                      4000, "order frame of session 0 on the wire");
    } else if (point == 1) {
      bench.peer.send_data(0, random_bytes(bench, 600), 600);
      bench.run_until([&] { return bench.strategy.open_bytes.count(0) && bench.strategy.open_bytes[0].size() >= 64; },
                      4000, "delivery of session 0 to start");
    } else {
      lost = bench.model.sessions[0].snd_nxt;
      drop = true;
      run_order(bench, make_order(bench, 0, 0, 3), 5);
      auto seq_on_wire = [&] {
        const Bytes& b = bench.mac_tx.current().bytes;
        return (uint32_t)b[38] << 24 | b[39] << 16 | b[40] << 8 | b[41];
      };
      // Session 1 keeps receiving while the RTO runs
      for (uint64_t limit = bench.cycle + (uint64_t)bench.rto_max * bench.tick_cycles;;) {
        if (bench.mac_tx.in_frame() && bench.mac_tx.current().bytes.size() >= 56 && seq_on_wire() == lost) break;
        if (bench.cycle > limit) {
          bench.fail("no RTO retransmission of session 0 on the wire");
          throw TestAbort{"retransmission"};
        }
        if (bench.cycle % 400 == 0) bench.peer.send_data(1, random_bytes(bench, 40), 40);
        bench.tick();
      }
    }

    bench.reset(1);
    first_cycle_access(bench, point == 1);
    for (int s = 0; s < kSessions; s++) bench.check_session(s, "after a one-cycle reset");

    // Both sessions again, on new ISNs
    bench.configure_global(false, 100);
    for (int s = 0; s < 2; s++) {
      SessionSetup setup = bench.default_setup(s);
      setup.engine.isn += 0x01000000u * (uint32_t)(point + 1);
      setup.peer.isn += 0x02000000u * (uint32_t)(point + 1);
      bench.open_session(s, setup);
    }
    run_order(bench, make_order(bench, 0, 0, 3));
    run_order(bench, make_order(bench, 1, 1, 3));
    bench.peer.send_data(0, random_bytes(bench, 200), 100);
    bench.settle(300);
    bench.check_session(0, "traffic after a one-cycle reset");
    bench.check_session(1, "traffic after a one-cycle reset");
  }
  bench.context.clear();
  bench.peer.engine_filter = nullptr;
  bench.finish();
}

namespace {
struct Register {
  Register() {
    register_test("reset_traffic", reset_traffic);
    register_test("reset_one_cycle", reset_one_cycle);
  }
} registration;
}  // namespace
