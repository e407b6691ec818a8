// Order rules model and order stimulus shared by the speculative controller tests

  localparam MAX_BYTES = 1024;
  localparam FLOP_BEATS = 16;
  localparam OVERLAY = 11;

  task automatic fail(input string what);
    errors++;
    if (errors <= 40) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic bit seq_le(input bit [31:0] a, input bit [31:0] b);
    bit [31:0] d = b - a;
    return !d[31];
  endfunction

  function automatic int beats_of(input int len);
    return (len + 7) / 8;
  endfunction

  function automatic bit [7:0] keep_of(input int len);
    return (len % 8 == 0) ? 8'hff : 8'((1 << (len % 8)) - 1);
  endfunction

  // Bytes of beat that lie inside the order
  function automatic bit [7:0] len_mask(input int beat, input int len);
    int beats = beats_of(len);
    if (beat < beats - 1) return 8'hff;
    if (beat == beats - 1) return keep_of(len);
    return 8'h00;
  endfunction

  // Message lengths as the testbench configured them
  int m_len[SESSIONS][4];
  longint last_prm_cycle;

  // Expected results, exceptions and buffer beats
  typedef struct {
    longint cycle;
    int session;
    int code;
    bit [31:0] seq;
  } result_t;
  result_t exp_results[$];
  bit [63:0] exp_exc[$];
  bit [63:0] exp_bw[$];
  int result_counts[7];
  int cover_early, cover_same, cover_fold, cover_reject;
  int cover_decide_refused, cover_decide_dropped, cover_decide_folded;
  int exc_seen;

  // Model of the order rules
  bit o_open;
  int o_s, o_y, o_len, o_beats;
  bit [ 7:0] o_keep;
  bit [31:0] o_seq;
  bit o_decided, o_commit, o_abort, o_reported;
  bit o_launch_wait;
  longint o_launch_at;
  bit o_frame, o_csum_done, o_pend;
  int o_pend_code;
  bit [7:0] o_bytes[MAX_BYTES];
  bit [7:0] o_early[MAX_BYTES];
  bit o_early_valid[MAX_BYTES];
  int o_arrived;
  longint o_last_arrival;
  bit o_fold_prev;
  int o_held[$];
  bit p_open, p_staged, p_lenerr;
  int p_count;
  int last_session;
  bit [31:0] last_seq;
  bit exp_ready[SESSIONS][4];
  bit exp_blocked[SESSIONS];
  // wnd_blocked lags the state one cycle more than order_ready
  bit exp_blocked_prev[SESSIONS];
  bit [31:0] nxt_bump;
  int nxt_bump_session;
  bit nxt_bump_valid;

  function automatic bit [7:0] late_byte(input bit [63:0] data, input int i);
    return data[i*8+:8];
  endfunction

  function automatic bit [15:0] payload_sum();
    bit [31:0] acc = 0;
    for (int i = 0; i < o_len; i += 2) begin
      acc += {o_bytes[i], (i + 1 < o_len) ? o_bytes[i+1] : 8'h00};
      acc = (acc & 32'hffff) + (acc >> 16);
    end
    acc = (acc & 32'hffff) + (acc >> 16);
    return acc[15:0];
  endfunction

  function automatic bit [63:0] beat_bytes(input int beat);
    bit [63:0] d;
    for (int i = 0; i < 8; i++) d[i*8+:8] = o_bytes[beat*8+i];
    return d;
  endfunction

  function automatic bit [63:0] exc_record(input int code, input int session, input int aux,
                                           input bit [31:0] data);
    return {8'(code), 8'(session), 16'(aux), data};
  endfunction

  function automatic bit startable(input int len);
    return len >= 1 && len <= MAX_BYTES;
  endfunction

  // Readiness rule for a message of len bytes on session s, without the
  // window: session state, templates, no CLOSE, page cap and pool
  function automatic bit ready_for(input int s, input int len);
    int pages = (len + 255) / 256;
    bit state_ok = (env_state[s] == `MTOE_ST_ESTABLISHED) || (env_state[s] == `MTOE_ST_CLOSE_WAIT);
    return state_ok && env_tmpl[s] && !env_closing[s] && startable(len) &&
        (env_used[s] + pages <= 64) && (pages <= env_free);
  endfunction

  function automatic bit window_for(input int s, input int len);
    return seq_le(nxt_of(s) + len, env_lim[s]);
  endfunction

  function automatic int longest_of(input int s);
    int longest = 0;
    for (int y = 0; y < 4; y++)
    if (startable(m_len[s][y]) && m_len[s][y] > longest) longest = m_len[s][y];
    return longest;
  endfunction

  // One cycle of the reference, from the inputs and outputs of the cycle
  // that ends at this edge
  task automatic model_step();
    bit start_fire, refuse, live, commit_take, abort_take, abort_convert, abort_used;
    bit commit_late, abort_late, field_take, field_late, field_reject, fold_now;
    bit pay_fire, len_now, len_exc, exp_req, csum_valid, commit_all, abort_all;
    bit payload_all, fold_busy, exp_go, result_fire, deadline_exc;
    bit decided_before, abort_before, reported_before, lenerr_before;
    bit [7:0] eff;
    int staged, idx, result_code, len_beats, exc_session;
    bit [31:0] exc_seq;
    bit absorb;

    decided_before = o_decided;
    abort_before = o_abort;
    reported_before = o_reported;
    start_fire = s_start_valid && s_start_ready;
    refuse = 0;
    if (s_start_ready && (o_open || p_open)) fail("start ready while an order or packet is open");
    if (start_fire) begin
      int s = s_start_session;
      int y = s_start_type;
      refuse = !exp_ready[s][y];
      last_session = s;
      last_seq = nxt_of(s);
      p_open = 1;
      p_staged = !refuse;
      p_count = 0;
      p_lenerr = 0;
      if (!refuse) begin
        o_open = 1;
        o_s = s;
        o_y = y;
        o_len = m_len[s][y];
        o_beats = beats_of(o_len);
        o_keep = keep_of(o_len);
        o_seq = nxt_of(s);
        o_decided = 0;
        o_commit = 0;
        o_abort = 0;
        o_reported = 0;
        o_frame = 0;
        o_csum_done = 0;
        o_pend = 0;
        o_arrived = 0;
        o_fold_prev = 0;
        o_held.delete();
        for (int i = 0; i < MAX_BYTES; i++) begin
          o_bytes[i] = 0;
          o_early_valid[i] = 0;
        end
        o_launch_wait = (o_beats > `MTOE_FIT_BEATS);
        o_launch_at = cycle + o_beats - `MTOE_FIT_BEATS;
        decided_before = 0;
        abort_before = 0;
        reported_before = 0;
      end
    end
    absorb = start_fire && refuse;
    lenerr_before = p_lenerr;

    // Strobes
    live = o_open && !o_decided && !o_reported && !o_csum_done;
    commit_take = live && order_commit && !order_abort;
    abort_take = live && order_abort;
    abort_convert = o_open && o_pend && !o_decided && order_abort && o_pend_code == `MTOE_RES_DEADLINE;
    abort_used = abort_take || abort_convert;
    commit_late = order_commit && !commit_take && !(order_abort && abort_used) && !absorb;
    abort_late = order_abort && !abort_used && !absorb;
    field_take = s_late_valid && live;

    // Payload packet
    if (s_order_tready !== (p_open && !rst)) fail("s_order_tready differs from the packet state");
    pay_fire = s_order_tvalid && p_open;
    len_now = 0;
    len_exc = 0;
    len_beats = 0;
    staged = -1;
    if (pay_fire) begin
      idx = p_count;
      if (p_staged) begin
        bit last = (idx == o_beats - 1);
        if (!p_lenerr)
          len_now = (s_order_tlast != last) || (s_order_tlast && s_order_tkeep != o_keep);
        if (idx < o_beats) staged = idx;
        if (s_order_tlast && (p_lenerr || len_now)) begin
          len_exc   = 1;
          len_beats = idx + 1;
        end
      end
      p_count = s_order_tlast ? 0 : idx + 1;
      if (s_order_tlast) p_open = 0;
      p_lenerr = p_lenerr || len_now;
    end

    // Late field
    field_reject = 0;
    fold_now = 0;
    eff = 0;
    if (field_take) begin
      eff = s_late_mask & len_mask(s_late_beat, o_len);
      if (eff != 0) begin
        bit arrived_before = s_late_beat < o_arrived;
        bit arriving = (staged == s_late_beat);
        if (s_late_beat >= FLOP_BEATS && arrived_before) field_reject = 1;
        else if (s_late_beat >= FLOP_BEATS && !arriving) begin
          bit found = 0;
          foreach (o_held[i]) if (o_held[i] == s_late_beat) found = 1;
          if (!found) begin
            if (o_held.size() < OVERLAY) o_held.push_back(s_late_beat);
            else field_reject = 1;
          end
        end
        if (field_reject) cover_reject++;
        else if (arriving) cover_same++;
        else if (arrived_before) cover_fold++;
        else cover_early++;
        if (!field_reject && !arriving) begin
          for (int i = 0; i < 8; i++) begin
            if (eff[i]) begin
              if (arrived_before) o_bytes[s_late_beat*8+i] = late_byte(s_late_data, i);
              else begin
                o_early[s_late_beat*8+i] = late_byte(s_late_data, i);
                o_early_valid[s_late_beat*8+i] = 1;
              end
            end
          end
          if (arrived_before) fold_now = 1;
        end
      end
    end
    field_late = (s_late_valid && !live && !absorb) || (field_take && field_reject);

    // Arrival merge: newest late byte, then older late bytes, then payload
    if (staged >= 0) begin
      bit [7:0] lm = len_mask(staged, o_len);
      for (int i = 0; i < 8; i++) begin
        int at = staged * 8 + i;
        if (field_take && s_late_beat == staged && eff[i]) o_bytes[at] = late_byte(s_late_data, i);
        else if (o_early_valid[at]) o_bytes[at] = o_early[at];
        else o_bytes[at] = lm[i] ? s_order_tdata[i*8+:8] : 8'h00;
      end
      o_arrived++;
      if (staged == o_beats - 1) o_last_arrival = cycle;
      foreach (o_held[i])
      if (o_held[i] == staged) begin
        o_held.delete(i);
        break;
      end
    end

    // Launch
    exp_req = 0;
    if (start_fire && !refuse && o_beats <= `MTOE_FIT_BEATS) exp_req = 1;
    else if (o_open && o_launch_wait && cycle == o_launch_at && !start_fire) begin
      if (!abort_before && !reported_before) exp_req = 1;
      o_launch_wait = 0;
    end
    if (o_open && o_launch_wait && !start_fire && (abort_before || reported_before))
      o_launch_wait = 0;
    if (ord_req !== exp_req) fail($sformatf("ord_req %0b, expected %0b", ord_req, exp_req));
    else if (exp_req) begin
      checks++;
      if (ord_session != o_s || ord_type != o_y || ord_len != o_len)
        fail("ord_req fields differ from the order");
      frame_launch();
      o_frame = 1;
    end

    // Checksum request
    frame_csum_request(csum_valid);
    commit_all = o_commit || commit_take;
    abort_all = o_abort || abort_take;
    payload_all = (o_arrived >= o_beats) && (o_last_arrival <= cycle - 2) && !lenerr_before && !len_now;
    fold_busy = o_fold_prev || fold_now;
    if (csum_valid && commit_take && field_take && payload_all) begin
      if (field_reject) cover_decide_refused++;
      else if (eff == 0) cover_decide_dropped++;
      else if (fold_now) cover_decide_folded++;
    end
    exp_go = csum_valid && commit_all && !abort_all && payload_all && !fold_busy &&
        (env_state[o_s] == `MTOE_ST_ESTABLISHED || env_state[o_s] == `MTOE_ST_CLOSE_WAIT) &&
        seq_le(o_seq + o_len, env_lim[o_s]);
    if (ord_csum_req) begin
      checks++;
      if (ord_csum_go !== exp_go)
        fail($sformatf("ord_csum_go %0b, expected %0b", ord_csum_go, exp_go));
    end
    if (csum_valid) begin
      if (len_now) result_code = `MTOE_RES_LENGTH;
      else if (abort_all) result_code = `MTOE_RES_ABORTED;
      else if (!commit_all || !payload_all || fold_busy) result_code = `MTOE_RES_DEADLINE;
      else if (!(env_state[o_s] == `MTOE_ST_ESTABLISHED || env_state[o_s] == `MTOE_ST_CLOSE_WAIT))
        result_code = `MTOE_RES_STATE;
      else if (!seq_le(o_seq + o_len, env_lim[o_s])) result_code = `MTOE_RES_WINDOW;
      else result_code = `MTOE_RES_SENT;
    end else result_code = `MTOE_RES_SENT;
    if (cmt_valid !== exp_go) fail("cmt_valid differs from go");
    if (exp_go) begin
      bit [15:0] sum = payload_sum();
      bit sum_ok = (cmt_sum == sum) || (cmt_sum == 16'hffff && sum == 16'h0000) ||
          (cmt_sum == 16'h0000 && sum == 16'hffff);
      checks++;
      if (!sum_ok)
        fail($sformatf("payload sum %04h, expected %04h (len %0d)", cmt_sum, sum, o_len));
      if (ord_psum != cmt_sum) fail("ord_psum and cmt_sum differ");
      if (cmt_session != o_s || cmt_seq != o_seq || cmt_len != o_len || cmt_type != o_y ||
          cmt_ack != ord_ack)
        fail("commit broadcast fields differ");
      for (int b = 0; b < o_beats; b++) exp_bw.push_back(beat_bytes(b));
      nxt_bump_valid = 1;
      nxt_bump_session = o_s;
      nxt_bump = o_seq + o_len;
    end
    frame_decided(csum_valid, exp_go);

    // Results
    result_fire  = 0;
    deadline_exc = 0;
    if (absorb) begin
      exp_results.push_back('{cycle + 1, s_start_session, `MTOE_RES_REFUSED, nxt_of(s_start_session)
                            });
    end else if (o_open && !o_reported) begin
      int code = -1;
      if (o_pend) begin
        code = abort_convert ? `MTOE_RES_ABORTED : o_pend_code;
        deadline_exc = !abort_convert && o_pend_code == `MTOE_RES_DEADLINE;
      end else if (!csum_valid && !o_csum_done && abort_take) code = `MTOE_RES_ABORTED;
      else if (!csum_valid && !o_csum_done && len_now) code = `MTOE_RES_LENGTH;
      if (code >= 0) begin
        result_fire = 1;
        exp_results.push_back('{cycle + 1, o_s, code, o_seq});
      end
    end

    // Exceptions in the order the controller sends them
    exc_session = last_session;
    exc_seq = last_seq;
    if (deadline_exc) exp_exc.push_back(exc_record(`MTOE_EXC_DEADLINE, exc_session, 0, exc_seq));
    if (len_exc) exp_exc.push_back(exc_record(`MTOE_EXC_ORDER_LENGTH, exc_session, 0, len_beats));
    if (commit_late)
      exp_exc.push_back(exc_record(`MTOE_EXC_LATE_STROBE, exc_session, `MTOE_LATE_COMMIT, exc_seq));
    if (abort_late)
      exp_exc.push_back(exc_record(`MTOE_EXC_LATE_STROBE, exc_session, `MTOE_LATE_ABORT, exc_seq));
    if (field_late)
      exp_exc.push_back(
          exc_record(
          `MTOE_EXC_LATE_STROBE, exc_session, `MTOE_LATE_FIELD, {17'd0, s_late_beat, s_late_mask}));

    // State after the cycle
    o_decided = o_decided || commit_take || abort_used;
    o_commit = o_commit || commit_take;
    o_abort = o_abort || abort_used;
    o_reported = o_reported || result_fire;
    o_fold_prev = fold_now;
    if (ord_done && o_frame) o_frame = 0;
    if (csum_valid) begin
      o_csum_done = 1;
      o_pend = !reported_before;
      o_pend_code = result_code;
    end else o_pend = 0;
    if (o_open && o_reported && !o_frame && !o_launch_wait && !o_pend) o_open = 0;
  endtask

  // Compare the outputs that the model queued
  task automatic check_outputs();
    if (m_result_valid) begin
      checks++;
      if (exp_results.size() == 0) fail("unexpected result");
      else begin
        result_t r = exp_results.pop_front();
        if (r.cycle != cycle || r.session != m_result_session || r.code != m_result_code ||
            r.seq != m_result_seq)
          fail($sformatf(
               "result s%0d code %0d seq %08h, expected cycle %0d s%0d code %0d seq %08h",
               m_result_session,
               m_result_code,
               m_result_seq,
               r.cycle,
               r.session,
               r.code,
               r.seq
               ));
        if (m_result_code <= `MTOE_RES_LENGTH) result_counts[m_result_code]++;
      end
    end else if (exp_results.size() != 0 && exp_results[0].cycle <= cycle) begin
      fail($sformatf("missing result code %0d", exp_results[0].code));
      void'(exp_results.pop_front());
    end
    if (exc_spec_valid) begin
      checks++;
      exc_seen++;
      if (exp_exc.size() == 0) fail($sformatf("unexpected exception %016h", exc_spec_data));
      else begin
        bit [63:0] e = exp_exc.pop_front();
        if (e != exc_spec_data)
          fail($sformatf("exception %016h, expected %016h", exc_spec_data, e));
      end
    end
    if (bw_valid) begin
      checks++;
      if (exp_bw.size() == 0) fail("unexpected buffer beat");
      else begin
        bit [63:0] d = exp_bw.pop_front();
        if (d != bw_data) fail($sformatf("buffer beat %016h, expected %016h", bw_data, d));
        if (bw_last != (exp_bw.size() == 0)) fail("bw_last misplaced");
      end
    end
  endtask

  task automatic check_ready();
    if (cycle > last_prm_cycle + 4) begin
      for (int s = 0; s < SESSIONS; s++) begin
        bit [3:0] want = {exp_ready[s][3], exp_ready[s][2], exp_ready[s][1], exp_ready[s][0]};
        if (order_ready[s*4+:4] !== want || wnd_blocked[s] !== exp_blocked_prev[s]) begin
          fail($sformatf(
               "order_ready/wnd_blocked of session %0d is %04b/%0b, expected %04b/%0b",
               s,
               order_ready[s*4+:4],
               wnd_blocked[s],
               want,
               exp_blocked_prev[s]
               ));
        end
      end
    end
    if (spec_busy != o_open) fail("spec_busy differs from the open order");
  endtask

  task automatic model_reset();
    o_open = 0;
    p_open = 0;
    o_pend = 0;
    for (int s = 0; s < SESSIONS; s++) begin
      for (int y = 0; y < 4; y++) exp_ready[s][y] = 0;
      exp_blocked[s] = 0;
      exp_blocked_prev[s] = 0;
    end
    exp_results.delete();
    exp_exc.delete();
    exp_bw.delete();
    nxt_bump_valid = 0;
  endtask

  task automatic update_ready();
    for (int s = 0; s < SESSIONS; s++) begin
      int longest = longest_of(s);
      exp_blocked_prev[s] = exp_blocked[s];
      for (int y = 0; y < 4; y++)
      exp_ready[s][y] = ready_for(s, m_len[s][y]) && window_for(s, m_len[s][y]);
      exp_blocked[s] = ready_for(s, longest) && !window_for(s, longest);
    end
  endtask

  // Stimulus
  typedef struct {
    int offset;
    int beat;
    bit [7:0] mask;
    bit [63:0] data;
  } late_t;

  typedef struct {
    int    session;
    int    type_index;
    int    commits[$];
    int    aborts[$];
    late_t lates[$];
    int    pay_gap;     // percent of cycles with no payload beat offered
    int    pay_beats;   // beats in the packet, 0 for the message length
    bit    bad_keep;
    int    env_offset;  // cycle of an environment change, -1 for none
    int    env_kind;    // 1 window closes, 2 state leaves ESTABLISHED
  } order_t;

  task automatic tick();
    @(posedge clk);
    #0;
  endtask

  task automatic write_len(input int s, input int y, input int len);
    int pair = y / 2;
    // readiness is not compared until the write has settled
    last_prm_cycle = cycle + 4;
    m_len[s][y] = len;
    prm_valid <= 1'b1;
    prm_session <= SESSION_W'(s);
    prm_addr <= pair ? 6'h0b : 6'h0a;
    prm_data <= {5'd0, 11'(m_len[s][pair*2+1]), 5'd0, 11'(m_len[s][pair*2])};
    tick();
    prm_valid <= 1'b0;
    tick();
    last_prm_cycle = cycle + 2;
    lengths_written(s);
  endtask

  task automatic wait_ready();
    int guard = 0;
    while (!(s_start_ready === 1'b1)) begin
      tick();
      guard++;
      if (guard > 5000) begin
        fail("start never became ready");
        break;
      end
    end
  endtask

  task automatic run_order(input order_t o);
    int len = m_len[o.session][o.type_index];
    int beats = (len >= 1 && len <= MAX_BYTES) ? beats_of(len) : 1 + $urandom_range(0, 3);
    int total = (o.pay_beats > 0) ? o.pay_beats : beats;
    int sent = 0;
    int k = 0;
    bit started = 0;
    int last_offset = 0;
    bit holding = 0;
    foreach (o.commits[i]) if (o.commits[i] > last_offset) last_offset = o.commits[i];
    foreach (o.aborts[i]) if (o.aborts[i] > last_offset) last_offset = o.aborts[i];
    foreach (o.lates[i]) if (o.lates[i].offset > last_offset) last_offset = o.lates[i].offset;
    if (o.env_offset > last_offset) last_offset = o.env_offset;
    wait_ready();
    while (!started || sent < total || k <= last_offset + 1) begin
      bit beat_on;
      // inputs of cycle k
      s_start_valid <= !started;
      s_start_session <= SESSION_W'(o.session);
      s_start_type <= 2'(o.type_index);
      beat_on = sent < total && (holding || k == 0 || $urandom_range(0, 99) >= o.pay_gap);
      if (beat_on && !holding) begin
        bit lastb = (sent == total - 1);
        bit [7:0] keep = 8'hff;
        if (lastb && len >= 1 && len <= MAX_BYTES && total == beats) keep = keep_of(len);
        if (lastb && o.bad_keep) keep = keep ^ 8'h80;
        s_order_tdata  <= {$urandom, $urandom};
        s_order_tvalid <= 1'b1;
        s_order_tlast  <= lastb;
        s_order_tkeep  <= keep;
        holding = 1;
      end else if (!beat_on) s_order_tvalid <= 1'b0;
      order_commit <= 1'b0;
      order_abort  <= 1'b0;
      s_late_valid <= 1'b0;
      foreach (o.commits[i]) if (o.commits[i] == k) order_commit <= 1'b1;
      foreach (o.aborts[i]) if (o.aborts[i] == k) order_abort <= 1'b1;
      foreach (o.lates[i]) begin
        if (o.lates[i].offset == k) begin
          s_late_valid <= 1'b1;
          s_late_beat  <= 7'(o.lates[i].beat);
          s_late_mask  <= o.lates[i].mask;
          s_late_data  <= o.lates[i].data;
        end
      end
      if (o.env_offset == k && o.env_kind == 1) env_lim[o.session] <= nxt_of(o.session);
      if (o.env_offset == k && o.env_kind == 2) env_state[o.session] <= `MTOE_ST_CLOSED;
      tick();
      if (!started && s_start_valid && s_start_ready) started = 1;
      if (s_order_tvalid && s_order_tready) begin
        sent++;
        holding = 0;
      end
      k++;
      if (k > 3000) begin
        fail("order stimulus did not finish");
        break;
      end
    end
    // one assignment per signal and edge: the next order drives after a tick
    s_start_valid <= 1'b0;
    s_order_tvalid <= 1'b0;
    order_commit <= 1'b0;
    order_abort <= 1'b0;
    s_late_valid <= 1'b0;
    tick();
    if (o.env_offset >= 0) begin
      // let the frame finish, then restore the session
      repeat (300) tick();
      env_state[o.session] <= `MTOE_ST_ESTABLISHED;
      env_lim[o.session]   <= nxt_of(o.session) + 32'd100000;
      tick();
    end
  endtask

  function automatic order_t plain(input int s, input int y);
    order_t o;
    o.session = s;
    o.type_index = y;
    o.commits = {};
    o.aborts = {};
    o.lates = {};
    o.pay_gap = 0;
    o.pay_beats = 0;
    o.bad_keep = 0;
    o.env_offset = -1;
    o.env_kind = 0;
    return o;
  endfunction

  function automatic late_t random_late(input int offset, input int beats);
    late_t l;
    l.offset = offset;
    l.beat   = $urandom_range(0, beats > 0 ? beats - 1 : 0);
    l.mask   = 8'($urandom_range(1, 255));
    l.data   = {$urandom, $urandom};
    return l;
  endfunction

  // Window wide open for a session
  task automatic ready_session(input int s);
    env_state[s] <= `MTOE_ST_ESTABLISHED;
    env_tmpl[s] <= 1'b1;
    env_closing[s] <= 1'b0;
    env_used[s] <= 7'd0;
    env_lim[s] <= nxt_of(s) + 32'd100000;
  endtask

  task automatic settle();
    repeat (400) tick();
  endtask

  // Idle order inputs, session state closed, reset asserted
  task automatic order_init();
    cycle = 0;
    errors = 0;
    checks = 0;
    exc_seen = 0;
    last_prm_cycle = 0;
    rst = 1'b1;
    s_start_valid = 0;
    s_start_session = 0;
    s_start_type = 0;
    s_order_tdata = 0;
    s_order_tkeep = 0;
    s_order_tvalid = 0;
    s_order_tlast = 0;
    s_late_valid = 0;
    s_late_beat = 0;
    s_late_mask = 0;
    s_late_data = 0;
    order_commit = 0;
    order_abort = 0;
    prm_valid = 0;
    prm_session = 0;
    prm_addr = 0;
    prm_data = 0;
    env_free = 11'd1024;
    env_rsv = 1;
  endtask

  // A late field in the cycle of the deciding commit, or one cycle before it,
  // swept over the sampling cycle. Only a folded field may end the order
  // DEADLINE, so a received regfile beat and bytes past the message must not.
  task automatic late_field_at_decision();
    automatic int lens[5] = '{60, 160, 201, 255, 300};
    automatic int refused = cover_decide_refused;
    automatic int dropped = cover_decide_dropped;
    automatic int folded = cover_decide_folded;
    for (int i = 0; i < 5; i++) begin
      automatic int len = lens[i];
      automatic int beats = beats_of(len);
      write_len(1, 2, len);
      repeat (4) tick();
      for (int kind = 0; kind < 4; kind++) begin
        if (kind == 0 && beats <= FLOP_BEATS) continue;
        if (kind == 1 && beats >= MAX_BEATS) continue;
        if (kind == 3 && keep_of(len) == 8'hff) continue;
        for (int off = beats - 2; off <= beats + 8; off++) begin
          for (int lead = 0; lead < 2; lead++) begin
            automatic order_t o = plain(1, 2);
            automatic late_t l = random_late(off - lead, beats);
            case (kind)
              0: l.beat = $urandom_range(FLOP_BEATS, beats - 1);
              1: l.beat = $urandom_range(beats, MAX_BEATS - 1);
              2: l.beat = $urandom_range(0, (beats < FLOP_BEATS ? beats : FLOP_BEATS) - 1);
              default: begin
                l.beat = beats - 1;
                l.mask = ~keep_of(len);
              end
            endcase
            o.commits.push_back(off);
            o.lates.push_back(l);
            run_order(o);
          end
        end
      end
    end
    settle();
    refused = cover_decide_refused - refused;
    dropped = cover_decide_dropped - dropped;
    folded  = cover_decide_folded - folded;
    $display("late field at the decision: refused %0d, dropped %0d, folded %0d", refused, dropped,
             folded);
    checks++;
    if (refused == 0 || dropped == 0 || folded == 0)
      fail("late fields with the deciding commit missed a case");
  endtask

  task automatic run_scenarios();
    // Sessions 0 to 3 carry orders, 4 has templates missing, 5 is closing
    for (int s = 0; s < 6; s++) begin
      write_len(s, 0, 8 + s);
      write_len(s, 1, 64);
      write_len(s, 2, 300 + s);
      write_len(s, 3, 1024);
    end
    for (int s = 0; s < 4; s++) ready_session(s);
    ready_session(4);
    env_tmpl[4] <= 1'b0;
    ready_session(5);
    env_closing[5] <= 1'b1;
    settle();

    // Every length from 1 to 1,024, commit early, late fields t..t+10
    for (int len = 1; len <= MAX_BYTES; len++) begin
      automatic order_t o = plain(len % 4, 2);
      write_len(len % 4, 2, len);
      repeat (4) tick();
      o.commits.push_back($urandom_range(0, 10));
      for (int i = 0; i < (len % 4); i++)
      o.lates.push_back(random_late($urandom_range(0, 10), beats_of(len)));
      run_order(o);
    end
    settle();
    $display("length sweep: SENT %0d REFUSED %0d DEADLINE %0d", result_counts[`MTOE_RES_SENT],
             result_counts[`MTOE_RES_REFUSED], result_counts[`MTOE_RES_DEADLINE]);

    // Abort and commit at every cycle around the deadline
    for (int i = 0; i < 6; i++) begin
      automatic int lens[6] = '{8, 64, 88, 89, 200, 1024};
      automatic int len = lens[i];
      automatic int span = beats_of(lens[i]) > 11 ? beats_of(lens[i]) - 11 + 20 : 20;
      write_len(1, 2, len);
      repeat (4) tick();
      for (int off = 0; off <= span; off++) begin
        automatic order_t o = plain(1, 2);
        o.aborts.push_back(off);
        run_order(o);
        o = plain(1, 2);
        o.commits.push_back(off);
        o.lates.push_back(random_late(off > 10 ? 10 : off, beats_of(len)));
        run_order(o);
        o = plain(1, 2);
        o.commits.push_back(off);
        o.aborts.push_back(off);
        run_order(o);
        o = plain(1, 2);
        o.commits.push_back(off);
        o.aborts.push_back(off + 1 + $urandom_range(0, 3));
        run_order(o);
        o = plain(1, 2);
        o.aborts.push_back(off);
        o.commits.push_back(off + 1);
        run_order(o);
        o = plain(1, 2);
        o.lates.push_back(random_late(off, beats_of(len)));
        o.commits.push_back(2);
        run_order(o);
        // a late field in the commit cycle, and one cycle before it
        o = plain(1, 2);
        o.commits.push_back(off);
        o.lates.push_back(random_late(off, beats_of(len)));
        run_order(o);
        o = plain(1, 2);
        o.commits.push_back(off);
        o.lates.push_back(random_late(off > 0 ? off - 1 : 0, beats_of(len)));
        run_order(o);
      end
    end
    settle();
    $display("deadline sweep done");

    late_field_at_decision();

    // Refused starts: not ready, templates missing, closing, bad lengths
    write_len(2, 0, 0);
    write_len(3, 0, 1025);
    repeat (4) tick();
    for (int i = 0; i < 40; i++) begin
      automatic order_t o = plain(4 + (i % 4), $urandom_range(0, 3));
      if (i % 4 == 2) o = plain(2, 0);
      if (i % 4 == 3) o = plain(3, 0);
      o.pay_beats = 1 + $urandom_range(0, 20);
      o.commits.push_back($urandom_range(0, 3));
      o.pay_gap = (i % 3 == 0) ? 50 : 0;
      run_order(o);
    end
    settle();
    $display("refusals: %0d", result_counts[`MTOE_RES_REFUSED]);

    // Wrong packet lengths: short, long, bad tkeep, before and after commit
    write_len(0, 2, 100);
    repeat (4) tick();
    for (int i = 0; i < 60; i++) begin
      automatic order_t o = plain(0, (i % 2) ? 2 : 3);
      automatic int beats = beats_of(m_len[0][o.type_index]);
      case (i % 3)
        0: o.pay_beats = 1 + $urandom_range(0, beats - 2);
        1: o.pay_beats = beats + 1 + $urandom_range(0, 5);
        default: o.bad_keep = 1;
      endcase
      if (i % 4 == 0) o.commits.push_back(0);
      else if (i % 4 == 1) o.aborts.push_back($urandom_range(0, 8));
      else if (i % 4 == 2) o.commits.push_back(10);
      run_order(o);
    end
    settle();
    $display("length errors: %0d", result_counts[`MTOE_RES_LENGTH]);

    // Leftover payload: the order resolves before its packet ends
    for (int i = 0; i < 30; i++) begin
      automatic order_t o = plain(i % 4, 3);
      o.pay_gap = 70;
      if (i % 2) o.aborts.push_back($urandom_range(0, 5));
      else o.commits.push_back(1);
      run_order(o);
      // the next start must wait for the tlast of this packet
      o = plain((i + 1) % 4, 0);
      o.commits.push_back(0);
      run_order(o);
    end
    settle();

    // Late-field stress: many fields, both flop and regfile beats, overlay full
    for (int i = 0; i < 200; i++) begin
      automatic order_t o = plain(i % 4, (i % 2) ? 2 : 3);
      automatic int beats = beats_of(m_len[i%4][o.type_index]);
      o.commits.push_back($urandom_range(0, 12));
      for (int k = 0; k <= 10; k++) begin
        automatic late_t l = random_late(k, beats);
        if (i % 5 == 0 && beats > 30) l.beat = 16 + k + (i % 3);
        if (i % 5 == 1) l.beat = k % 3;
        o.lates.push_back(l);
      end
      if (i % 7 == 0) o.lates.push_back(random_late(20 + $urandom_range(0, 40), beats));
      run_order(o);
    end
    settle();

    // Late fields before, with and after their beat, two on one beat, on
    // flop and regfile beats, one for a summed regfile beat, a full overlay
    write_len(0, 3, 1024);
    repeat (4) tick();
    for (int i = 0; i < 24; i++) begin
      automatic order_t o = plain(0, 3);
      automatic int at[10] = '{2, 5, 7, 8, 9, 1, 18, 30, 3, 4};
      automatic int beat[10] = '{5, 5, 5, 6, 6, 17, 18, 20, 6, 6};
      o.commits.push_back(40 + (i % 3));
      for (int k = 0; k < 10; k++) begin
        automatic late_t l = random_late(at[k], 128);
        l.beat = beat[k];
        o.lates.push_back(l);
      end
      // a fold well before the deadline, and a full overlay on odd runs
      o.lates.push_back(random_late(35, 10));
      if (i % 2) begin
        for (int k = 0; k < 13; k++) begin
          automatic late_t l = random_late(10 + k, 128);
          l.offset = (k < 8) ? 10 + k : 19 + k;
          l.beat   = 60 + k;
          o.lates.push_back(l);
        end
      end
      run_order(o);
    end
    settle();

    // Window closing and peer reset while the frame is in flight
    for (int i = 0; i < 40; i++) begin
      automatic order_t o = plain(i % 4, $urandom_range(0, 3));
      o.commits.push_back($urandom_range(0, 6));
      o.env_offset = $urandom_range(0, 14);
      o.env_kind   = 1 + (i % 2);
      run_order(o);
    end
    settle();

    // Readiness per type: the short types of session 0 (8 and 64 bytes)
    // stay ready while the long ones (300 and 1,024 bytes) are refused by
    // the window, by the page cap and by the pool
    write_len(0, 0, 8);
    write_len(0, 1, 64);
    write_len(0, 2, 300);
    write_len(0, 3, 1024);
    for (int limit_case = 0; limit_case < 3; limit_case++) begin
      int sent_before = result_counts[`MTOE_RES_SENT];
      int refused_before = result_counts[`MTOE_RES_REFUSED];
      ready_session(0);
      if (limit_case == 0) env_lim[0] <= nxt_of(0) + 32'd100;
      if (limit_case == 1) env_used[0] <= 7'd63;
      if (limit_case == 2) env_free <= 11'd1;
      repeat (4) tick();
      checks++;
      if (order_ready[3:0] !== 4'b0011 || wnd_blocked[0] !== (limit_case == 0))
        fail($sformatf("limit case %0d: order_ready %04b wnd_blocked %0b", limit_case,
                       order_ready[3:0], wnd_blocked[0]));
      for (int y = 3; y >= 0; y--) begin
        automatic order_t o = plain(0, y);
        o.commits.push_back(2);
        run_order(o);
      end
      settle();
      checks++;
      if (result_counts[`MTOE_RES_REFUSED] - refused_before != 2 ||
          result_counts[`MTOE_RES_SENT] - sent_before != 2)
        fail($sformatf("limit case %0d: %0d SENT and %0d REFUSED, expected 2 and 2", limit_case,
                       result_counts[`MTOE_RES_SENT] - sent_before,
                       result_counts[`MTOE_RES_REFUSED] - refused_before));
      env_free <= 11'd1024;
      tick();
    end
    ready_session(0);
    settle();
    $display("readiness per type done");

    // Random mix with arbiter hold, reservation gaps and window limits
    for (int i = 0; i < 3000; i++) begin
      automatic order_t o = plain($urandom_range(0, 5), $urandom_range(0, 3));
      automatic
      int
      beats = beats_of(
          m_len[o.session][o.type_index] > 0 ? m_len[o.session][o.type_index] : 8
      );
      automatic int n = $urandom_range(0, 3);
      if ($urandom_range(0, 9) < 7) o.commits.push_back($urandom_range(0, 14));
      if ($urandom_range(0, 9) < 2) o.aborts.push_back($urandom_range(0, 16));
      for (int k = 0; k < n; k++) o.lates.push_back(random_late($urandom_range(0, 12), beats));
      if ($urandom_range(0, 19) == 0) o.pay_gap = 40;
      if ($urandom_range(0, 29) == 0) o.pay_beats = 1 + $urandom_range(0, beats + 2);
      mix_hold();
      env_rsv <= ($urandom_range(0, 9) != 0);
      if ($urandom_range(0, 19) == 0) env_used[o.session] <= 7'($urandom_range(56, 64));
      else env_used[o.session] <= 7'd0;
      env_free <= ($urandom_range(0, 29) == 0) ? 11'($urandom_range(0, 4)) : 11'd1024;
      if ($urandom_range(0, 19) == 0)
        env_lim[o.session] <= nxt_of(o.session) + 32'($urandom_range(0, 1100));
      else env_lim[o.session] <= nxt_of(o.session) + 32'd100000;
      tick();
      mix_release();
      env_rsv <= 1'b1;
      run_order(o);
      // strobes with no order in flight
      if ($urandom_range(0, 49) == 0) begin
        settle();
        order_commit <= 1'b1;
        tick();
        order_commit <= 1'b0;
        order_abort  <= 1'b1;
        tick();
        order_abort  <= 1'b0;
        s_late_valid <= 1'b1;
        s_late_beat  <= 7'd3;
        s_late_mask  <= 8'h0f;
        tick();
        s_late_valid <= 1'b0;
      end
    end
    for (int s = 0; s < 4; s++) ready_session(s);
    env_free <= 11'd1024;
    settle();

    // Reset in mid-order, then a start in the first cycle after reset
    begin
      automatic order_t o = plain(0, 3);
      o.commits.push_back(3);
      fork
        run_order(o);
        begin
          repeat (20) tick();
          rst <= 1'b1;
        end
      join_any
      disable fork;
      tick();
      tick();
      for (int s = 0; s < SESSIONS; s++) for (int y = 0; y < 4; y++) m_len[s][y] = 0;
      last_prm_cycle = cycle + 4;
      s_start_valid <= 1'b1;
      s_start_session <= 0;
      s_start_type <= 0;
      s_order_tvalid <= 1'b1;
      s_order_tlast <= 1'b1;
      s_order_tkeep <= 8'hff;
      rst <= 1'b0;
      tick();
      if (s_start_ready !== 1'b1) fail("start not ready in the first cycle after reset");
      s_start_valid <= 1'b0;
      s_order_tvalid <= 1'b0;
      s_order_tlast <= 1'b0;
      order_commit <= 1'b0;
      order_abort <= 1'b0;
      s_late_valid <= 1'b0;
      settle();
    end
  endtask

  task automatic report_results();
    if (exp_results.size() != 0) fail($sformatf("%0d results never came", exp_results.size()));
    if (exp_exc.size() != 0) fail($sformatf("%0d exceptions never came", exp_exc.size()));
    if (exp_bw.size() != 0) fail($sformatf("%0d buffer beats never came", exp_bw.size()));
    $display(
        "results: SENT %0d ABORTED %0d DEADLINE %0d WINDOW %0d STATE %0d REFUSED %0d LENGTH %0d",
        result_counts[0], result_counts[1], result_counts[2], result_counts[3], result_counts[4],
        result_counts[5], result_counts[6]);
  endtask

  // Every result code seen, and late fields in each of their four cases
  function automatic bit order_coverage();
    return cover_early > 0 && cover_same > 0 && cover_fold > 0 && cover_reject > 0 &&
        result_counts[`MTOE_RES_SENT] > 1000 && result_counts[`MTOE_RES_ABORTED] > 0 &&
        result_counts[`MTOE_RES_DEADLINE] > 0 && result_counts[`MTOE_RES_WINDOW] > 0 &&
        result_counts[`MTOE_RES_STATE] > 0 && result_counts[`MTOE_RES_REFUSED] > 0 &&
        result_counts[`MTOE_RES_LENGTH] > 0;
  endfunction
