// AXI4-Lite accesses driven on the pins, one cycle at a time
#pragma once

#include "common.h"

// Drives the AXI4-Lite pins cycle by cycle, so a test can hold any channel off
struct RawAxi {
  Bench& bench;
  bool awvalid = false, wvalid = false, arvalid = false, bready = true, rready = true;
  uint32_t awaddr = 0, wdata = 0, araddr = 0;
  uint8_t wstrb = 0xf;

  // Seen in the last cycle
  bool aw_fire = false, w_fire = false, ar_fire = false, b_fire = false, r_fire = false;
  bool bvalid = false, rvalid = false;
  int bresp = 0, rresp = 0;
  uint32_t rdata = 0;

  explicit RawAxi(Bench& b) : bench(b) {
    bench.host.passive = true;
    bench.before_edge = [this] {
      Vmtoe_top* t = bench.top.get();
      t->s_axil_awvalid = awvalid;
      t->s_axil_awaddr = awaddr;
      t->s_axil_wvalid = wvalid;
      t->s_axil_wdata = wdata;
      t->s_axil_wstrb = wstrb;
      t->s_axil_arvalid = arvalid;
      t->s_axil_araddr = araddr;
      t->s_axil_bready = bready;
      t->s_axil_rready = rready;
    };
    bench.after_eval = [this] {
      Vmtoe_top* t = bench.top.get();
      aw_fire = awvalid && t->s_axil_awready;
      w_fire = wvalid && t->s_axil_wready;
      ar_fire = arvalid && t->s_axil_arready;
      bvalid = t->s_axil_bvalid;
      rvalid = t->s_axil_rvalid;
      b_fire = bvalid && bready;
      r_fire = rvalid && rready;
      bresp = t->s_axil_bresp;
      rresp = t->s_axil_rresp;
      rdata = t->s_axil_rdata;
    };
  }
  ~RawAxi() {
    bench.before_edge = nullptr;
    bench.after_eval = nullptr;
    bench.top->s_axil_awvalid = 0;
    bench.top->s_axil_wvalid = 0;
    bench.top->s_axil_arvalid = 0;
    bench.host.passive = false;
  }

  // One clock; a channel that transferred drops its valid
  void step() {
    bench.tick();
    if (aw_fire) awvalid = false;
    if (w_fire) wvalid = false;
    if (ar_fire) arvalid = false;
  }
};

struct WriteResult {
  int resp = -1;
  int64_t taken = -1;     // cycle address and data were taken
  int64_t response = -1;  // first cycle of bvalid
};

struct ReadResult {
  int resp = -1;
  uint32_t data = 0;
  int64_t taken = -1;
  int64_t response = -1;
};

// A write with AW and W presented `aw_delay` and `w_delay` cycles from now, and bready held low
// for the first `b_hold` cycles of bvalid
inline WriteResult raw_write(RawAxi& axi, uint32_t addr, uint32_t data, uint8_t strb = 0xf, int aw_delay = 0,
                      int w_delay = 0, int b_hold = 0) {
  Bench& bench = axi.bench;
  WriteResult result;
  axi.awaddr = addr;
  axi.wdata = data;
  axi.wstrb = strb;
  bool aw_done = false, w_done = false;
  int held = 0;
  int first_resp = -1;
  for (int k = 0; k < 400; k++) {
    axi.awvalid = !aw_done && k >= aw_delay;
    axi.wvalid = !w_done && k >= w_delay;
    axi.bready = held >= b_hold;
    axi.step();
    int64_t now = (int64_t)bench.cycle - 1;
    if (axi.aw_fire != axi.w_fire)
      bench.fail("write of 0x%03x: AW and W taken in different cycles (AW %d, W %d)", addr, axi.aw_fire, axi.w_fire);
    if (axi.aw_fire) aw_done = true, result.taken = now;
    if (axi.w_fire) w_done = true;
    if (axi.bvalid) {
      if (result.taken < 0 || now == result.taken)
        bench.fail("write of 0x%03x: bvalid before the write was taken", addr);
      if (result.response < 0) result.response = now, first_resp = axi.bresp;
      if (axi.bresp != first_resp) bench.fail("write of 0x%03x: bresp changed while bready was low", addr);
      held++;
      if (axi.b_fire) {
        result.resp = axi.bresp;
        axi.bready = true;
        axi.step();
        if (axi.bvalid) bench.fail("write of 0x%03x: bvalid still high after its handshake", addr);
        return result;
      }
    }
  }
  bench.fail("write of 0x%03x: no response", addr);
  throw TestAbort{"raw write"};
}

inline ReadResult raw_read(RawAxi& axi, uint32_t addr, int ar_delay = 0, int r_hold = 0) {
  Bench& bench = axi.bench;
  ReadResult result;
  axi.araddr = addr;
  bool ar_done = false;
  int held = 0;
  for (int k = 0; k < 400; k++) {
    axi.arvalid = !ar_done && k >= ar_delay;
    axi.rready = held >= r_hold;
    axi.step();
    int64_t now = (int64_t)bench.cycle - 1;
    if (axi.ar_fire) ar_done = true, result.taken = now;
    if (axi.rvalid) {
      if (result.taken < 0 || now == result.taken) bench.fail("read of 0x%03x: rvalid before the address was taken", addr);
      if (result.response < 0) {
        result.response = now;
        result.data = axi.rdata;
        result.resp = axi.rresp;
      }
      if (axi.rdata != result.data || axi.rresp != result.resp)
        bench.fail("read of 0x%03x: rdata or rresp changed while rready was low", addr);
      held++;
      if (axi.r_fire) {
        axi.rready = true;
        axi.step();
        if (axi.rvalid) bench.fail("read of 0x%03x: rvalid still high after its handshake", addr);
        return result;
      }
    }
  }
  bench.fail("read of 0x%03x: no response", addr);
  throw TestAbort{"raw read"};
}
