// Interface models around mtoe_top
#include "agents.h"

#include "bench.h"

// MAC transmit

bool MacTx::ready_in(uint64_t cycle) const {
  if (hold) return false;
  if (pacing == 0) return true;
  uint64_t c = cycle + (uint64_t)phase;
  return ((c + 1) * 15 / 32) != (c * 15 / 32);
}

void MacTx::drive(Vmtoe_top* top, uint64_t cycle) {
  ready_ = ready_in(cycle);
  top->m_mac_tx_tready = ready_;
}

void MacTx::sample(Vmtoe_top* top, uint64_t cycle) {
  bool valid = top->m_mac_tx_tvalid;
  if (in_frame_ && !valid) {
    bench_.fail("MAC tx underrun: tvalid dropped inside a frame after %zu bytes",
                current_.bytes.size());
    in_frame_ = false;
    current_ = TxFrame();
    return;
  }
  if (!valid) return;
  if (!in_frame_) {
    in_frame_ = true;
    current_ = TxFrame();
    current_.first_valid_cycle = cycle;
  }
  if (!ready_) return;

  uint8_t keep = top->m_mac_tx_tkeep;
  bool last = top->m_mac_tx_tlast;
  uint64_t data = top->m_mac_tx_tdata;
  if (!last && keep != 0xff) bench_.fail("MAC tx: partial tkeep 0x%02x before tlast", keep);
  if (last && (keep == 0 || (keep & (keep + 1)) != 0))
    bench_.fail("MAC tx: last-beat tkeep 0x%02x is not contiguous from lane 0", keep);
  for (int i = 0; i < 8; i++)
    if (keep >> i & 1) current_.bytes.push_back((uint8_t)(data >> (8 * i)));
  current_.accept_cycles.push_back(cycle);
  if (on_beat) on_beat(current_, (int)current_.accept_cycles.size() - 1);
  if (last) {
    current_.aborted = top->m_mac_tx_tuser;
    in_frame_ = false;
    frames++;
    if (current_.aborted) aborted_frames++;
    TxFrame done = current_;
    current_ = TxFrame();
    if (on_frame) on_frame(done);
  }
}

void MacTx::reset_cut() {
  in_frame_ = false;
  current_ = TxFrame();
}

// MAC receive

bool MacRx::slot_in(uint64_t cycle) const {
  if (pacing == 0) return true;
  uint64_t c = cycle + (uint64_t)phase;
  return ((c + 1) * 15 / 32) != (c * 15 / 32);
}

void MacRx::drive(Vmtoe_top* top, uint64_t cycle) {
  driving_ = false;
  top->s_mac_rx_tvalid = 0;
  top->s_mac_rx_tlast = 0;
  top->s_mac_rx_tuser = 0;
  if (!active_) {
    if (queue_.empty()) return;
    if (wait_ < queue_.front().gap) {
      wait_++;
      return;
    }
    active_ = true;
    offset_ = 0;
    beat_ = 0;
  }
  if (!top->s_mac_rx_tready || !slot_in(cycle)) return;
  if (bubble_permille) {
    rng = rng * 1103515245u + 12345u;
    if ((rng >> 16) % 1000 < (uint32_t)bubble_permille) return;
  }

  const RxFrame& frame = queue_.front();
  uint64_t data = 0;
  uint8_t keep = 0;
  for (int i = 0; i < 8 && offset_ + i < frame.bytes.size(); i++) {
    data |= (uint64_t)frame.bytes[offset_ + i] << (8 * i);
    keep |= 1 << i;
  }
  bool last = offset_ + 8 >= frame.bytes.size();
  top->s_mac_rx_tdata = data;
  top->s_mac_rx_tkeep = keep;
  top->s_mac_rx_tvalid = 1;
  top->s_mac_rx_tlast = last;
  top->s_mac_rx_tuser = last && frame.bad;
  driving_ = true;
}

void MacRx::sample(Vmtoe_top* top, uint64_t cycle) {
  if (!driving_ || !top->s_mac_rx_tready) return;
  const RxFrame& frame = queue_.front();
  if (beat_ == 0) {
    first_cycle_ = cycle;
    beat_cycles_.clear();
  }
  beat_cycles_.push_back(cycle);
  if (on_beat) on_beat(frame, beat_, cycle);
  beat_++;
  offset_ += 8;
  if (offset_ >= frame.bytes.size()) {
    Entered entered{frame, first_cycle_, cycle, beat_cycles_};
    queue_.pop_front();
    active_ = false;
    wait_ = 0;
    frames++;
    if (on_frame) on_frame(entered);
  }
}

void MacRx::reset_cut() {
  if (active_ && offset_ > 0) queue_.pop_front();
  active_ = false;
  wait_ = 0;
  offset_ = 0;
  beat_ = 0;
}

// Strategy

uint16_t Strategy::length_of(int session, int type) const {
  return message_length ? message_length(session, type) : 64;
}

void Strategy::drive(Vmtoe_top* top, uint64_t cycle) {
  top->s_start_valid = 0;
  top->s_order_tvalid = 0;
  top->s_order_tlast = 0;
  top->s_late_valid = 0;
  top->order_commit = 0;
  top->order_abort = 0;
  start_valid_ = false;
  payload_valid_ = false;

  if (!running_) {
    if (orders_.empty()) return;
    run_ = Running();
    run_.order = orders_.front();
    run_.id = next_id_++;
    orders_.pop_front();
    int length = length_of(run_.order.session, run_.order.type);
    run_.beats_total = run_.order.beats >= 0 ? run_.order.beats : (length + 7) / 8;
    delay_ = run_.order.delay;
    running_ = true;
  }
  Order& order = run_.order;

  // Start
  bool fires_now = false;
  if (!run_.started) {
    if (delay_ > 0) {
      delay_--;
      return;
    }
    if (start_gate && !start_gate()) return;
    top->s_start_valid = 1;
    top->s_start_session = order.session;
    top->s_start_type = order.type;
    start_valid_ = true;
    if (!top->s_start_ready) return;
    fires_now = true;
  }
  uint64_t t = fires_now ? cycle : run_.start_cycle;
  uint64_t offset = cycle - t;

  // Payload, one beat a cycle from the start cycle
  if (run_.beats_sent < run_.beats_total) {
    if (run_.stall > 0) {
      run_.stall--;
    } else {
      int beat = run_.beats_sent;
      uint64_t data = 0;
      for (int i = 0; i < 8; i++) {
        size_t at = (size_t)beat * 8 + i;
        if (at < order.payload.size()) data |= (uint64_t)order.payload[at] << (8 * i);
      }
      bool last = beat == run_.beats_total - 1;
      int length = length_of(order.session, order.type);
      int tail = length - beat * 8;
      uint8_t keep = (last && tail > 0 && tail < 8) ? (uint8_t)((1 << tail) - 1) : 0xff;
      if (last && order.last_keep >= 0) keep = (uint8_t)order.last_keep;
      top->s_order_tdata = data;
      top->s_order_tkeep = keep;
      top->s_order_tlast = last;
      top->s_order_tvalid = 1;
      payload_valid_ = true;
    }
  }

  // Strobes and late fields
  if (order.commit_offset >= 0 && offset == (uint64_t)order.commit_offset) {
    top->order_commit = 1;
    run_.commit_cycles.push_back(cycle);
  }
  if (order.extra_commit_offset >= 0 && offset == (uint64_t)order.extra_commit_offset) {
    top->order_commit = 1;
    run_.commit_cycles.push_back(cycle);
  }
  if (order.abort_offset >= 0 && offset == (uint64_t)order.abort_offset) {
    top->order_abort = 1;
    run_.abort_cycles.push_back(cycle);
  }
  // The port takes one field a cycle, so a second field in one cycle would be recorded but
  // never driven
  bool late_driven = false;
  for (const Late& late : order.late) {
    if (offset != (uint64_t)late.offset) continue;
    if (late_driven) bench_.fail("strategy: two late fields at offset %d, the port takes one a cycle", late.offset);
    late_driven = true;
    top->s_late_valid = 1;
    top->s_late_beat = late.beat;
    top->s_late_mask = late.mask;
    top->s_late_data = late.data;
    run_.late_cycles.push_back({cycle, late});
  }
}

void Strategy::sample(Vmtoe_top* top, uint64_t cycle) {
  // Order channel
  if (running_) {
    if (start_valid_ && top->s_start_ready) {
      run_.started = true;
      run_.start_cycle = cycle;
      if (on_start) on_start(run_);
    }
    if (payload_valid_ && top->s_order_tready) {
      run_.beats_sent++;
      run_.last_beat_cycle = cycle;
      run_.beat_cycles.push_back(cycle);
      if (run_.order.payload_gap_after == run_.beats_sent - 1)
        run_.stall = run_.order.payload_gap_cycles;
    }
    if (run_.started) {
      int horizon = std::max({run_.order.commit_offset, run_.order.abort_offset,
                              run_.order.extra_commit_offset, 0});
      for (const Late& late : run_.order.late) horizon = std::max(horizon, late.offset);
      bool strobes_done = cycle >= run_.start_cycle + (uint64_t)horizon;
      if (strobes_done && run_.beats_sent >= run_.beats_total && !hold_finish) {
        running_ = false;
        if (on_finish) on_finish(run_);
      }
    }
  }

  // Results
  sample_results(top, cycle);
  sample_stream(top, cycle);
}

void Strategy::sample_results(Vmtoe_top* top, uint64_t cycle) {
  if (top->m_result_valid) {
    ResultEvent event{cycle, (int)top->m_result_session, (int)top->m_result_code,
                      (uint32_t)top->m_result_seq};
    results.push_back(event);
    if (on_result) on_result(event);
  }
}

void Strategy::sample_stream(Vmtoe_top* top, uint64_t cycle) {
  if (top->m_strat_tvalid) {
    int session = top->m_strat_tdest;
    uint8_t keep = top->m_strat_tkeep;
    if (top->m_strat_tlast) {
      if (keep != 0) bench_.fail("strategy rx: tlast beat with tkeep 0x%02x, expected 0", keep);
      Segment segment{session, open_bytes[session], (bool)top->m_strat_tuser,
                      open_first.count(session) ? open_first[session] : cycle, cycle};
      open_bytes.erase(session);
      open_first.erase(session);
      if (log_data) data_log.push_back({cycle, session, 0});
      if (segment.good) {
        status_good++;
        Bytes& stream = good_stream[session];
        stream.insert(stream.end(), segment.data.begin(), segment.data.end());
      } else {
        status_bad++;
      }
      if (on_segment) on_segment(segment);
    } else {
      if (keep == 0) bench_.fail("strategy rx: data beat with tkeep 0");
      uint64_t data = top->m_strat_tdata;
      Bytes& bytes = open_bytes[session];
      if (bytes.empty() && !open_first.count(session)) open_first[session] = cycle;
      for (int i = 0; i < 8; i++)
        if (keep >> i & 1) bytes.push_back((uint8_t)(data >> (8 * i)));
      if (log_data) data_log.push_back({cycle, session, __builtin_popcount(keep)});
      if (on_data_beat) on_data_beat(session, cycle, (int)bytes.size());
    }
  }
}

void Strategy::reset_cut() {
  running_ = false;
  orders_.clear();
  open_bytes.clear();
  open_first.clear();
}

// Host

void Host::drive(Vmtoe_top* top, uint64_t cycle) {
  (void)cycle;
  rng = rng * 1103515245u + 12345u;
  exc_ready_ = (int)((rng >> 16) % 1000) < exc_ready_permille;
  top->m_exc_tready = exc_ready_;
  if (passive) return;
  top->s_axil_awvalid = 0;
  top->s_axil_wvalid = 0;
  top->s_axil_arvalid = 0;
  top->s_axil_bready = 1;
  top->s_axil_rready = 1;
  if (current_) {
    if (current_->write) {
      top->s_axil_awaddr = current_->addr;
      top->s_axil_awvalid = !current_->aw_done;
      top->s_axil_wdata = current_->data;
      top->s_axil_wstrb = 0xf;
      top->s_axil_wvalid = !current_->w_done;
    } else {
      top->s_axil_araddr = current_->addr;
      top->s_axil_arvalid = !current_->ar_done;
    }
  }
}

void Host::sample(Vmtoe_top* top, uint64_t cycle) {
  if (passive) {
    // The test checks its own accesses
  } else if (current_) {
    Access& a = *current_;
    if (a.write) {
      bool aw_fire = top->s_axil_awvalid && top->s_axil_awready;
      bool w_fire = top->s_axil_wvalid && top->s_axil_wready;
      if (aw_fire) a.aw_done = true;
      if (w_fire) a.w_done = true;
      if (top->s_axil_bvalid) {
        if (!a.aw_done || !a.w_done)
          bench_.fail("AXI4-Lite: bvalid before address and data were taken");
        a.resp = top->s_axil_bresp;
        a.done = true;
        current_ = nullptr;
      }
    } else {
      if (top->s_axil_arvalid && top->s_axil_arready) a.ar_done = true;
      if (top->s_axil_rvalid) {
        if (!a.ar_done) bench_.fail("AXI4-Lite: rvalid before the address was taken");
        a.result = top->s_axil_rdata;
        a.resp = top->s_axil_rresp;
        a.done = true;
        current_ = nullptr;
      }
    }
  } else if (top->s_axil_bvalid || top->s_axil_rvalid) {
    bench_.fail("AXI4-Lite: response with no access outstanding");
  }
  if (top->m_exc_tvalid && exc_ready_) exceptions.push_back({cycle, top->m_exc_tdata});
}

void Host::reset_cut() { current_ = nullptr; }

uint32_t Host::read(uint32_t addr) {
  Access access{false, addr, 0};
  current_ = &access;
  bench_.run_until([&] { return access.done; }, 5000, "AXI4-Lite read");
  if (access.resp != 0) bench_.fail("AXI4-Lite read of 0x%03x answered with resp %u", addr, access.resp);
  return access.result;
}

void Host::write(uint32_t addr, uint32_t data) {
  Access access{true, addr, data};
  current_ = &access;
  bench_.run_until([&] { return access.done; }, 5000, "AXI4-Lite write");
  if (access.resp != 0)
    bench_.fail("AXI4-Lite write of 0x%03x answered with resp %u", addr, access.resp);
}
