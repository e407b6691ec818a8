// Timer wheel unit test against a cycle-level clock model and RFC 6298
`include "mtoe_defs.vh"

module tb;

  localparam SESSIONS = 32;
  localparam SESSION_W = 5;
  localparam SEQ_W = 32;

  // Both clocks start close to their wrap so most checks run across it
  localparam [31:0] NOW_RESET = 32'hFFFF_FF38;
  localparam [31:0] TS_RESET = 32'hFFFF_FFF6;

  localparam int TICK_DIV = 4;
  localparam int TS_DIV = 8;
  localparam int RTO_MIN = 40;
  localparam int RTO_MAX = 4000;
  localparam int RTO_INIT = 300;
  localparam int DELACK = 100;
  localparam int KEEPALIVE = 30;
  localparam int TIME_WAIT = 20;
  localparam int RETRY = 3;
  localparam int SEEN_LIMIT = 64;
  localparam longint WATCHDOG = 2_000_000;
  localparam int SEED = 20261;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic [15:0] cfg_tick_div = 16'(TICK_DIV);
  logic [15:0] cfg_ts_div = 16'(TS_DIV);
  logic [31:0] cfg_rto_min = RTO_MIN;
  logic [31:0] cfg_rto_max = RTO_MAX;
  logic [31:0] cfg_rto_init = RTO_INIT;
  logic [31:0] cfg_delack = DELACK;
  logic [31:0] cfg_keepalive = KEEPALIVE;
  logic [31:0] cfg_time_wait = TIME_WAIT;
  logic [7:0] cfg_retry_limit = 8'(RETRY);

  logic tcmd_valid = 1'b0;
  logic [SESSION_W-1:0] tcmd_session = '0;
  logic [`MTOE_TCMD_W-1:0] tcmd_op = '0;
  logic [31:0] tcmd_value = '0;
  logic cmt_valid = 1'b0;
  logic [SESSION_W-1:0] cmt_session = '0;
  logic [SEQ_W-1:0] cmt_seq = '0;
  logic [`MTOE_LEN_W-1:0] cmt_len = '0;
  logic [SEQ_W-1:0] cmt_ack = '0;
  logic txs_valid = 1'b0;
  logic [SESSION_W-1:0] txs_session = '0;
  logic [`MTOE_STX_W-1:0] txs_kind = '0;
  logic [SESSIONS*SEQ_W-1:0] frame_snd_nxt = '0;
  logic [SESSIONS*SEQ_W-1:0] tcp_rcv_nxt = '0;
  logic [SESSIONS-1:0] wnd_blocked = '0;
  logic tev_ready = 1'b1;
  wire tev_valid;
  wire [SESSION_W-1:0] tev_session;
  wire [`MTOE_TEV_W-1:0] tev_kind;
  wire tev_limit;
  wire tev_first;
  wire [31:0] ts_now;

  mtoe_timers #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W),
      .NOW_RESET(NOW_RESET),
      .TS_RESET (TS_RESET)
  ) u_dut (
      .clk            (clk),
      .rst            (rst),
      .cfg_tick_div   (cfg_tick_div),
      .cfg_ts_div     (cfg_ts_div),
      .cfg_rto_min    (cfg_rto_min),
      .cfg_rto_max    (cfg_rto_max),
      .cfg_rto_init   (cfg_rto_init),
      .cfg_delack     (cfg_delack),
      .cfg_keepalive  (cfg_keepalive),
      .cfg_time_wait  (cfg_time_wait),
      .cfg_retry_limit(cfg_retry_limit),
      .tcmd_valid     (tcmd_valid),
      .tcmd_session   (tcmd_session),
      .tcmd_op        (tcmd_op),
      .tcmd_value     (tcmd_value),
      .cmt_valid      (cmt_valid),
      .cmt_session    (cmt_session),
      .cmt_seq        (cmt_seq),
      .cmt_len        (cmt_len),
      .cmt_ack        (cmt_ack),
      .txs_valid      (txs_valid),
      .txs_session    (txs_session),
      .txs_kind       (txs_kind),
      .frame_snd_nxt  (frame_snd_nxt),
      .tcp_rcv_nxt    (tcp_rcv_nxt),
      .wnd_blocked    (wnd_blocked),
      .tev_valid      (tev_valid),
      .tev_ready      (tev_ready),
      .tev_session    (tev_session),
      .tev_kind       (tev_kind),
      .tev_limit      (tev_limit),
      .tev_first      (tev_first),
      .ts_now         (ts_now)
  );

  // Bookkeeping
  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  task automatic fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) fail(what);
  endtask

  // Clock model: a microsecond every TICK_DIV cycles, a TSval tick every
  // TS_DIV microseconds, both counted from the first cycle out of reset
  int unsigned m_now;
  int unsigned m_ts;
  int tick_phase;
  int ts_phase;

  always @(posedge clk) begin
    if (rst) begin
      m_now <= NOW_RESET;
      m_ts <= TS_RESET;
      tick_phase <= 0;
      ts_phase <= 0;
    end else begin
      cycle <= cycle + 1;
      if (tick_phase + 1 >= TICK_DIV) begin
        tick_phase <= 0;
        m_now <= m_now + 1;
        if (ts_phase + 1 >= TS_DIV) begin
          ts_phase <= 0;
          m_ts <= m_ts + 1;
        end else begin
          ts_phase <= ts_phase + 1;
        end
      end else begin
        tick_phase <= tick_phase + 1;
      end
    end
  end

  // TSval clock follows the model
  always @(posedge clk) begin
    if (!rst) begin
      checks++;
      if (ts_now !== m_ts) fail($sformatf("ts_now %0d, model %0d", ts_now, m_ts));
    end
  end

  // Expiry log
  typedef struct {
    longint cycle;
    int session;
    int kind;
    bit limit;
    bit first;
  } event_t;

  event_t events[$];
  logic hold_valid = 1'b0;
  logic [SESSION_W-1:0] hold_session;
  logic [`MTOE_TEV_W-1:0] hold_kind;
  logic hold_limit;

  always @(posedge clk) begin
    if (!rst && tev_valid && tev_ready) begin
      events.push_back('{cycle, tev_session, tev_kind, tev_limit, tev_first});
    end
  end

  // Handshake stability seen from the consumer side
  always @(posedge clk) begin
    if (rst) begin
      hold_valid <= 1'b0;
    end else begin
      if (hold_valid) begin
        checks++;
        if (!tev_valid || tev_session !== hold_session || tev_kind !== hold_kind
            || tev_limit !== hold_limit) begin
          fail("tev changed while stalled");
        end
      end
      hold_valid <= tev_valid && !tev_ready;
      hold_session <= tev_session;
      hold_kind <= tev_kind;
      hold_limit <= tev_limit;
    end
  end

  // Stimulus is driven on the falling edge with blocking assignments, so
  // that pulses from back-to-back task calls join up
  task automatic step(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic tcmd(input int s, input int op, input int unsigned value = 0);
    tcmd_valid = 1'b1;
    tcmd_session = s[SESSION_W-1:0];
    tcmd_op = op[`MTOE_TCMD_W-1:0];
    tcmd_value = value;
    step();
    tcmd_valid = 1'b0;
  endtask

  task automatic commit(input int s, input int unsigned seq, input int len, input int unsigned ack);
    cmt_valid = 1'b1;
    cmt_session = s[SESSION_W-1:0];
    cmt_seq = seq;
    cmt_len = len[`MTOE_LEN_W-1:0];
    cmt_ack = ack;
    step();
    cmt_valid = 1'b0;
  endtask

  task automatic sent(input int s, input int kind);
    txs_valid = 1'b1;
    txs_session = s[SESSION_W-1:0];
    txs_kind = kind[`MTOE_STX_W-1:0];
    step();
    txs_valid = 1'b0;
  endtask

  // Align to the first cycle of a microsecond, so that the few cycles a
  // command takes to land all see the same time
  task automatic align();
    step();
    while (tick_phase != 0) step();
  endtask

  function automatic bit reached(input int unsigned now, input int unsigned deadline);
    int unsigned diff;
    diff = now - deadline;
    return diff[31] == 1'b0;
  endfunction

  // Wait for one expiry of session s and kind, due at the deadline on the
  // microsecond or TSval clock. It must not come early and must come within
  // SEEN_LIMIT cycles of the deadline.
  task automatic expect_tev(input int s, input int kind, input int unsigned deadline,
                            input bit on_ts, input bit limit, input string what);
    longint due;
    bit found;
    due   = -1;
    found = 0;
    while (!found) begin
      if (due < 0 && reached(on_ts ? m_ts : m_now, deadline)) due = cycle;
      for (int i = 0; i < events.size() && !found; i++) begin
        if (events[i].session == s && events[i].kind == kind) begin
          found = 1;
          check(due >= 0, $sformatf("%s: early expiry", what));
          check(events[i].limit == limit, $sformatf("%s: limit %0d", what, events[i].limit));
          events.delete(i);
        end
      end
      if (!found) begin
        if (due >= 0 && cycle > due + SEEN_LIMIT) begin
          fail($sformatf("%s: no expiry %0d cycles after the deadline", what, cycle - due));
          return;
        end
        step();
      end
    end
  endtask

  task automatic expect_quiet(input int n, input string what);
    step(n);
    check(events.size() == 0, $sformatf("%s: %0d unexpected expiries", what, events.size()));
    foreach (events[i]) begin
      $display("  unexpected: session %0d kind %0d cycle %0d", events[i].session, events[i].kind,
               events[i].cycle);
    end
    events.delete();
  endtask

  function automatic int clamp(input longint value);
    if (value < RTO_MIN) return RTO_MIN;
    if (value > RTO_MAX) return RTO_MAX;
    return int'(value);
  endfunction

  // The RTO is held as a base (initial RTO or last estimate) in a regfile
  // and a count of doublings in flops
  function automatic int unsigned peek_rto(input int s);
    longint base;
    if (u_dut.rto_on_init_reg[s]) base = u_dut.rto_init_reg;
    else base = u_dut.u_rto_base.g_col[0].g_rf32.u_macro.mem[s][31:0];
    return clamp(base << u_dut.rto_shift_reg[s]);
  endfunction

  // Reference RTT estimators: one in the documented fixed point, one in
  // real arithmetic straight from RFC 6298 section 2
  typedef struct {
    bit has;
    longint srtt8;
    longint rttvar4;
    real srtt;
    real rttvar;
  } est_t;

  est_t est[SESSIONS];

  function automatic int model_sample(input int s, input longint r);
    longint delta;
    if (!est[s].has) begin
      est[s].srtt8 = r * 8;
      est[s].rttvar4 = r * 2;
      est[s].srtt = r;
      est[s].rttvar = r / 2.0;
      est[s].has = 1;
    end else begin
      delta = r - (est[s].srtt8 >>> 3);
      if (delta < 0) delta = -delta;
      est[s].rttvar4 = est[s].rttvar4 - (est[s].rttvar4 >>> 2) + delta;
      est[s].srtt8 = est[s].srtt8 - (est[s].srtt8 >>> 3) + r;
      est[s].rttvar = 0.75 * est[s].rttvar + 0.25 * ((est[s].srtt > r) ? est[s].srtt - r : r - est[s].srtt);
      est[s].srtt = 0.875 * est[s].srtt + 0.125 * r;
    end
    return clamp((est[s].srtt8 >>> 3) + ((est[s].rttvar4 == 0) ? 1 : est[s].rttvar4));
  endfunction

  function automatic real rfc_rto(input int s);
    real rto;
    rto = est[s].srtt + ((4.0 * est[s].rttvar > 1.0) ? 4.0 * est[s].rttvar : 1.0);
    if (rto < RTO_MIN) rto = RTO_MIN;
    if (rto > RTO_MAX) rto = RTO_MAX;
    return rto;
  endfunction

  task automatic set_snd_nxt(input int s, input int unsigned value);
    frame_snd_nxt[s*SEQ_W+:SEQ_W] = value;
  endtask

  task automatic set_rcv_nxt(input int s, input int unsigned value);
    tcp_rcv_nxt[s*SEQ_W+:SEQ_W] = value;
  endtask

  // Watchdog
  initial begin
    #(WATCHDOG * 2);
    $display("FAIL watchdog after %0d cycles", cycle);
    $finish;
  end

  // Tests
  int unsigned t0;
  int unsigned rto_now;
  int unsigned seq;
  int rnd;

  initial begin
    void'($urandom(SEED));
    step(5);
    rst = 1'b0;

    // INIT gives the initial RTO on every session
    for (int s = 0; s < SESSIONS; s++) tcmd(s, `MTOE_TCMD_INIT);
    step(4);
    for (int s = 0; s < SESSIONS; s++) begin
      check(peek_rto(s) == RTO_INIT, $sformatf("INIT rto of %0d is %0d", s, peek_rto(s)));
      est[s].has = 0;
    end
    expect_quiet(200, "after INIT");

    // RTO start and TIME-WAIT expiries, across the wrap of both clocks
    align();
    rnd = m_ts;
    tcmd(20, `MTOE_TCMD_TIME_WAIT);
    t0 = m_now;
    tcmd(1, `MTOE_TCMD_RTO_START);
    expect_tev(20, `MTOE_TEV_TIME_WAIT, rnd + TIME_WAIT, 1, 0, "time-wait across wrap");
    check(m_ts < rnd, "TSval clock did not wrap during the first TIME-WAIT");
    expect_tev(1, `MTOE_TEV_RTO, t0 + RTO_INIT, 0, 0, "rto across wrap");
    check(m_now < t0, "microsecond clock did not wrap during the first RTO");

    // START while armed keeps the first deadline
    align();
    t0 = m_now;
    tcmd(2, `MTOE_TCMD_RTO_START);
    step(40);
    tcmd(2, `MTOE_TCMD_RTO_START);
    expect_tev(2, `MTOE_TEV_RTO, t0 + RTO_INIT, 0, 0, "start while armed");
    expect_quiet(100, "start while armed");

    // STOP with nothing new sent disarms
    set_snd_nxt(3, 32'h1000);
    tcmd(3, `MTOE_TCMD_RTO_START);
    step(20);
    tcmd(3, `MTOE_TCMD_RTO_STOP, 32'h1000);
    expect_quiet(RTO_INIT * TICK_DIV + 200, "stop disarms");

    // DR-1: STOP decided on an old SND.UNA after SND.NXT moved restarts
    set_snd_nxt(4, 32'h2000);
    tcmd(4, `MTOE_TCMD_RTO_START);
    step(200);
    set_snd_nxt(4, 32'h2040);
    align();
    t0 = m_now;
    tcmd(4, `MTOE_TCMD_RTO_STOP, 32'h2000);
    expect_tev(4, `MTOE_TEV_RTO, t0 + RTO_INIT, 0, 0, "stop turns restart");
    expect_quiet(100, "stop turns restart");

    // DR-1: ACK for everything, then a commit one cycle later while the
    // published SND.NXT still lags; the segment must stay timed
    set_snd_nxt(5, 32'h3000);
    tcmd(5, `MTOE_TCMD_RTO_START);
    step(100);
    align();
    t0 = m_now;
    fork
      tcmd(5, `MTOE_TCMD_RTO_STOP, 32'h3000);
      begin
        step();
        commit(5, 32'h3000, 64, 0);
      end
    join
    step(2);
    expect_tev(5, `MTOE_TEV_RTO, t0 + RTO_INIT, 0, 0, "stop then commit");
    expect_quiet(100, "stop then commit");

    // Commit one cycle before the STOP, SND.NXT published late
    set_snd_nxt(6, 32'h4000);
    tcmd(6, `MTOE_TCMD_RTO_START);
    step(100);
    align();
    t0 = m_now;
    fork
      commit(6, 32'h4000, 64, 0);
      begin
        step();
        tcmd(6, `MTOE_TCMD_RTO_STOP, 32'h4000);
      end
    join
    expect_tev(6, `MTOE_TEV_RTO, t0 + RTO_INIT, 0, 0, "commit then stop");
    expect_quiet(100, "commit then stop");

    // STOP and commit in the same cycle
    set_snd_nxt(7, 32'h5000);
    tcmd(7, `MTOE_TCMD_RTO_START);
    step(100);
    align();
    t0 = m_now;
    fork
      commit(7, 32'h5000, 64, 0);
      tcmd(7, `MTOE_TCMD_RTO_STOP, 32'h5000);
    join
    expect_tev(7, `MTOE_TEV_RTO, t0 + RTO_INIT, 0, 0, "commit with stop");
    expect_quiet(100, "commit with stop");

    // RESTART moves the deadline
    tcmd(8, `MTOE_TCMD_RTO_START);
    step(RTO_INIT * TICK_DIV / 2);
    align();
    t0 = m_now;
    tcmd(8, `MTOE_TCMD_RTO_RESTART);
    expect_tev(8, `MTOE_TEV_RTO, t0 + RTO_INIT, 0, 0, "restart");
    expect_quiet(50, "restart");

    // Backoff doubles the RTO up to the maximum and the limit comes on the
    // RETRY-th consecutive expiry
    rto_now = RTO_INIT;
    align();
    t0 = m_now;
    tcmd(9, `MTOE_TCMD_RTO_START);
    for (int n = 1; n <= 6; n++) begin
      expect_tev(9, `MTOE_TEV_RTO, t0 + rto_now, 0, n >= RETRY, $sformatf("backoff %0d", n));
      rto_now = (rto_now * 2 > RTO_MAX) ? RTO_MAX : rto_now * 2;
      align();
      t0 = m_now;
      tcmd(9, `MTOE_TCMD_RTO_BACKOFF);
      step(3);
      check(peek_rto(9) == rto_now, $sformatf("backoff rto %0d, expected %0d", peek_rto(9), rto_now
            ));
    end
    align();
    t0 = m_now;
    tcmd(9, `MTOE_TCMD_RTO_RESTART);
    expect_tev(9, `MTOE_TEV_RTO, t0 + rto_now, 0, 0, "restart clears the count");
    tcmd(9, `MTOE_TCMD_INIT);
    expect_quiet(50, "backoff");

    // RTT samples against both references
    seq = 32'hFFFF_FF00;
    for (int n = 0; n < 40; n++) begin
      int r;
      int unsigned ack_at;
      r = 5 + ($urandom % 900);
      if (n % 7 == 6) r = 2000 + ($urandom % 3000);
      align();
      ack_at = m_now + r;
      commit(10, seq, 100, 0);
      seq = seq + 100;
      // a second commit while timing must not restart the measurement
      step(2);
      commit(10, seq, 50, 0);
      seq = seq + 50;
      // an ACK short of the timed end takes no sample
      while (m_now != ack_at - 1) step();
      tcmd(10, `MTOE_TCMD_RTT_ACK, seq - 151);
      while (!(m_now == ack_at && tick_phase == 0)) step();
      tcmd(10, `MTOE_TCMD_RTT_ACK, seq - 50);
      rnd = model_sample(10, r);
      step(12);
      check(peek_rto(10) == rnd, $sformatf(
            "sample %0d: rto %0d, fixed point %0d", r, peek_rto(10), rnd));
      check((peek_rto(10) - rfc_rto(10)) < 8.0 && (rfc_rto(10) - peek_rto(10)) < 8.0, $sformatf(
            "sample %0d: rto %0d, RFC 6298 %f", r, peek_rto(10), rfc_rto(10)));
    end
    tcmd(10, `MTOE_TCMD_CLEAR);

    // Karn: a retransmission of the timed data voids the sample
    tcmd(11, `MTOE_TCMD_INIT);
    est[11].has = 0;
    align();
    commit(11, 1000, 100, 0);
    step(30);
    sent(11, `MTOE_STX_RTX_RTO);
    step(30);
    tcmd(11, `MTOE_TCMD_RTT_ACK, 1100);
    step(12);
    check(peek_rto(11) == RTO_INIT, "Karn: sample taken from retransmitted data");
    align();
    t0 = m_now;
    commit(11, 1100, 100, 0);
    while (m_now != t0 + 77 || tick_phase != 0) step();
    tcmd(11, `MTOE_TCMD_RTT_ACK, 1200);
    step(12);
    rnd = model_sample(11, 77);
    check(peek_rto(11) == rnd, $sformatf(
          "Karn: next sample rto %0d, expected %0d", peek_rto(11), rnd));
    tcmd(11, `MTOE_TCMD_CLEAR);

    // The commits above armed real RTOs on these sessions, which may have
    // fired when a sample was longer than the RTO
    for (int i = events.size() - 1; i >= 0; i--) begin
      if (events[i].kind == `MTOE_TEV_RTO && (events[i].session == 10 || events[i].session == 11)) begin
        events.delete(i);
      end
    end
    expect_quiet(20, "rtt");

    // Delayed ACK expires
    align();
    t0 = m_now;
    tcmd(12, `MTOE_TCMD_DELACK_ARM);
    expect_tev(12, `MTOE_TEV_DELACK, t0 + DELACK, 0, 0, "delack");

    // DR-5: a commit carrying the current RCV.NXT cancels it
    set_rcv_nxt(12, 32'h7000);
    tcmd(12, `MTOE_TCMD_DELACK_ARM);
    step(10);
    commit(12, 0, 10, 32'h7000);
    step(5);
    tcmd(12, `MTOE_TCMD_RTO_STOP, 0);
    expect_quiet(DELACK * TICK_DIV + 200, "delack cancelled");

    // DR-5: RCV.NXT moved after the ACK field went out, no cancel
    set_rcv_nxt(13, 32'h8000);
    align();
    t0 = m_now;
    tcmd(13, `MTOE_TCMD_DELACK_ARM);
    set_rcv_nxt(13, 32'h8100);
    step(10);
    commit(13, 0, 10, 32'h8000);
    step(5);
    tcmd(13, `MTOE_TCMD_RTO_STOP, 0);
    expect_tev(13, `MTOE_TEV_DELACK, t0 + DELACK, 0, 0, "delack kept for new data");

    // Delayed ACK stop
    tcmd(14, `MTOE_TCMD_DELACK_ARM);
    step(10);
    tcmd(14, `MTOE_TCMD_DELACK_STOP);
    expect_quiet(DELACK * TICK_DIV + 200, "delack stop");

    // TIME-WAIT and keepalive count TSval ticks, and the TSval clock wraps
    align();
    t0 = m_ts;
    tcmd(15, `MTOE_TCMD_TIME_WAIT);
    expect_tev(15, `MTOE_TEV_TIME_WAIT, t0 + TIME_WAIT, 1, 0, "time-wait");
    align();
    t0 = m_ts;
    tcmd(16, `MTOE_TCMD_KEEPALIVE);
    expect_tev(16, `MTOE_TEV_KEEPALIVE, t0 + KEEPALIVE, 1, 0, "keepalive");
    tcmd(16, `MTOE_TCMD_KEEPALIVE);
    step(20);
    tcmd(16, `MTOE_TCMD_LONG_STOP);
    expect_quiet(KEEPALIVE * TS_DIV * TICK_DIV + 200, "long stop");

    // Window probe at the RTO interval while blocked, then keepalive again
    tcmd(17, `MTOE_TCMD_KEEPALIVE);
    step(10);
    align();
    t0 = m_now;
    wnd_blocked[17] = 1'b1;
    expect_tev(17, `MTOE_TEV_KEEPALIVE, t0 + RTO_INIT, 0, 0, "probe 1");
    t0 = m_now;
    expect_tev(17, `MTOE_TEV_KEEPALIVE, t0 + RTO_INIT - 1, 0, 0, "probe 2");
    align();
    t0 = m_ts;
    wnd_blocked[17] = 1'b0;
    expect_tev(17, `MTOE_TEV_KEEPALIVE, t0 + KEEPALIVE, 1, 0, "keepalive after probe");
    tcmd(17, `MTOE_TCMD_CLEAR);
    expect_quiet(50, "probe");

    // Unanswered keepalives: the expiry after RETRY probes carries the
    // limit, and so does every later one until the peer is heard again
    align();
    t0 = m_ts;
    tcmd(18, `MTOE_TCMD_KEEPALIVE);
    for (int n = 1; n <= RETRY + 2; n++) begin
      expect_tev(18, `MTOE_TEV_KEEPALIVE, t0 + KEEPALIVE, 1, n > RETRY, $sformatf("keepalive %0d", n
                 ));
      align();
      t0 = m_ts;
      tcmd(18, (n == RETRY + 2) ? `MTOE_TCMD_KEEPALIVE : `MTOE_TCMD_KEEPALIVE_AGAIN);
    end
    expect_tev(18, `MTOE_TEV_KEEPALIVE, t0 + KEEPALIVE, 1, 0, "keepalive after the peer");

    // TIME-WAIT ends the run
    align();
    t0 = m_ts;
    tcmd(18, `MTOE_TCMD_KEEPALIVE_AGAIN);
    expect_tev(18, `MTOE_TEV_KEEPALIVE, t0 + KEEPALIVE, 1, 0, "keepalive before time-wait");
    align();
    t0 = m_ts;
    tcmd(18, `MTOE_TCMD_TIME_WAIT);
    expect_tev(18, `MTOE_TEV_TIME_WAIT, t0 + TIME_WAIT, 1, 0, "time-wait in a run");
    for (int n = 1; n <= RETRY + 1; n++) begin
      align();
      t0 = m_ts;
      tcmd(18, `MTOE_TCMD_KEEPALIVE_AGAIN);
      expect_tev(18, `MTOE_TEV_KEEPALIVE, t0 + KEEPALIVE, 1, n > RETRY, $sformatf(
                 "keepalive %0d after time-wait", n));
    end

    // Window probes neither count nor end the run
    align();
    t0 = m_now;
    tcmd(18, `MTOE_TCMD_KEEPALIVE_AGAIN);
    wnd_blocked[18] = 1'b1;
    expect_tev(18, `MTOE_TEV_KEEPALIVE, t0 + RTO_INIT, 0, 0, "probe in a run");
    tcmd(18, `MTOE_TCMD_KEEPALIVE_AGAIN);
    align();
    t0 = m_ts;
    wnd_blocked[18] = 1'b0;
    expect_tev(18, `MTOE_TEV_KEEPALIVE, t0 + KEEPALIVE, 1, 1, "keepalive after probe in a run");
    tcmd(18, `MTOE_TCMD_LONG_STOP);
    align();
    t0 = m_ts;
    tcmd(18, `MTOE_TCMD_KEEPALIVE_AGAIN);
    expect_tev(18, `MTOE_TEV_KEEPALIVE, t0 + KEEPALIVE, 1, 0, "keepalive after long stop");
    tcmd(18, `MTOE_TCMD_CLEAR);

    // A RETRY of zero still lets one probe out
    cfg_retry_limit = 8'd0;
    align();
    t0 = m_ts;
    tcmd(19, `MTOE_TCMD_KEEPALIVE);
    expect_tev(19, `MTOE_TEV_KEEPALIVE, t0 + KEEPALIVE, 1, 0, "retry 0, first keepalive");
    align();
    t0 = m_ts;
    tcmd(19, `MTOE_TCMD_KEEPALIVE_AGAIN);
    expect_tev(19, `MTOE_TEV_KEEPALIVE, t0 + KEEPALIVE, 1, 1, "retry 0, second keepalive");
    tcmd(19, `MTOE_TCMD_CLEAR);
    cfg_retry_limit = 8'(RETRY);
    expect_quiet(50, "keepalive count");

    // LONG_STOP acts on its own session only. Session 24 never ran a
    // keepalive, so once its window opens again it has no long timer,
    // while session 25 keeps the keepalive it had.
    tcmd(23, `MTOE_TCMD_KEEPALIVE);
    step(10);
    align();
    rnd = m_ts;
    tcmd(25, `MTOE_TCMD_KEEPALIVE);
    tcmd(23, `MTOE_TCMD_LONG_STOP);
    align();
    t0 = m_now;
    wnd_blocked[24] = 1'b1;
    expect_tev(25, `MTOE_TEV_KEEPALIVE, rnd + KEEPALIVE, 1, 0, "keepalive beside a long stop");
    expect_tev(24, `MTOE_TEV_KEEPALIVE, t0 + RTO_INIT, 0, 0, "probe without keepalive");
    wnd_blocked[24] = 1'b0;
    expect_quiet(KEEPALIVE * TS_DIV * TICK_DIV + RTO_INIT * TICK_DIV + 200,
                 "window open without keepalive");
    for (int s = 23; s <= 25; s++) tcmd(s, `MTOE_TCMD_CLEAR);

    // Rearm a timer whose old deadline is long past, at every phase of the
    // scanner; the old deadline must never fire the new arming
    for (int k = 0; k < 2 * SESSIONS; k++) begin
      step(k);
      t0 = m_now;
      tcmd(21, `MTOE_TCMD_DELACK_ARM);
      expect_tev(21, `MTOE_TEV_DELACK, t0 + DELACK, 0, 0, $sformatf("delack rearm %0d", k));
      step(k);
      t0 = m_now;
      tcmd(22, `MTOE_TCMD_RTO_RESTART);
      expect_tev(22, `MTOE_TEV_RTO, t0 + RTO_INIT, 0, 0, $sformatf("rto rearm %0d", k));
    end
    expect_quiet(50, "rearm");

    // Every session expires at its own deadline, seen within the bound
    begin
      int unsigned deadline[SESSIONS];
      for (int s = 0; s < SESSIONS; s++) tcmd(s, `MTOE_TCMD_INIT);
      for (int s = 0; s < SESSIONS; s++) begin
        align();
        deadline[s] = m_now + RTO_INIT;
        tcmd(s, `MTOE_TCMD_RTO_START);
      end
      for (int s = 0; s < SESSIONS; s++) begin
        expect_tev(s, `MTOE_TEV_RTO, deadline[s], 0, 0, $sformatf("sweep %0d", s));
      end
      expect_quiet(50, "sweep");
    end

    // Same deadline on all sessions with a stalling consumer: nothing lost
    begin
      int seen[SESSIONS];
      longint stop_at;
      for (int s = 0; s < SESSIONS; s++) seen[s] = 0;
      for (int s = 0; s < SESSIONS; s++) begin
        tcmd_valid = 1'b1;
        tcmd_session = s[SESSION_W-1:0];
        tcmd_op = `MTOE_TCMD_DELACK_ARM;
        step();
      end
      tcmd_valid = 1'b0;
      stop_at = cycle + DELACK * TICK_DIV + 2000;
      while (cycle < stop_at) begin
        tev_ready = ($urandom % 3) == 0;
        step();
      end
      tev_ready = 1'b1;
      step(5);
      foreach (events[i]) begin
        if (events[i].kind == `MTOE_TEV_DELACK) seen[events[i].session]++;
      end
      for (int s = 0; s < SESSIONS; s++) begin
        check(seen[s] == 1, $sformatf("stalled consumer: session %0d seen %0d times", s, seen[s]));
      end
      events.delete();
    end

    // Random commands on a few sessions against a model of every timer. An
    // expiry may lag a withdrawing command by a few cycles (it was already
    // on its way out), and otherwise must match an armed timer that is due.
    begin
      localparam int RANDOM_SESSIONS = 4;
      localparam int RANDOM_CYCLES = 150_000;
      localparam int STALE_CYCLES = 6;
      localparam int LATE_SLACK = SEEN_LIMIT + 16;
      localparam int RANDOM_KEEPALIVE = 6;
      bit armed[RANDOM_SESSIONS][3];
      int unsigned deadline[RANDOM_SESSIONS][3];
      bit on_ts[RANDOM_SESSIONS][3];
      bit time_wait[RANDOM_SESSIONS];
      longint changed[RANDOM_SESSIONS][3];
      longint due_at[RANDOM_SESSIONS][3];
      int unsigned model_rto[RANDOM_SESSIONS];
      int backoff[RANDOM_SESSIONS];
      longint stop_at;
      int fired;
      int keep_count[RANDOM_SESSIONS];
      bit keep_unsure[RANDOM_SESSIONS];
      int keep_limits;
      int again_session;

      for (int s = 0; s < RANDOM_SESSIONS; s++) begin
        tcmd(s, `MTOE_TCMD_INIT);
        model_rto[s] = RTO_INIT;
        backoff[s] = 0;
        time_wait[s] = 0;
        keep_count[s] = 0;
        keep_unsure[s] = 0;
        for (int t = 0; t < 3; t++) begin
          armed[s][t]   = 0;
          changed[s][t] = cycle;
          due_at[s][t]  = -1;
          on_ts[s][t]   = (t == 2);
        end
      end
      // A short keepalive, so that runs of unanswered probes reach the limit
      cfg_keepalive = RANDOM_KEEPALIVE;
      step(200);
      events.delete();
      fired = 0;
      keep_limits = 0;
      again_session = -1;
      stop_at = cycle + RANDOM_CYCLES;

      while (cycle < stop_at) begin
        int s;
        int pick;
        int unsigned value;

        // Expiries seen in the last cycle
        while (events.size() > 0) begin
          event_t ev;
          int t;
          ev = events.pop_front();
          t  = (ev.kind == `MTOE_TEV_RTO) ? 0 : ((ev.kind == `MTOE_TEV_DELACK) ? 1 : 2);
          if (ev.session >= RANDOM_SESSIONS) begin
            fail($sformatf("random: expiry on idle session %0d", ev.session));
          end else if (armed[ev.session][t] && reached(
                  on_ts[ev.session][t] ? m_ts : m_now, deadline[ev.session][t]
              )) begin
            checks++;
            fired++;
            if (t == 2 && ev.kind != (time_wait[ev.session] ? `MTOE_TEV_TIME_WAIT :
                                      `MTOE_TEV_KEEPALIVE)) begin
              fail($sformatf("random: long timer of %0d expired as kind %0d", ev.session, ev.kind));
            end
            if (t == 0) begin
              check(ev.limit == (backoff[ev.session] + 1 >= RETRY), "random: retry limit flag");
              check(ev.first == (backoff[ev.session] == 0), "random: first-of-run flag");
            end else if (t == 1) begin
              check(!ev.limit, "random: limit flag on a delayed ACK");
            end else if (time_wait[ev.session]) begin
              check(!ev.limit, "random: limit flag on TIME-WAIT");
            end else begin
              // the session engine answers a keepalive with a probe and KEEPALIVE_AGAIN
              if (!keep_unsure[ev.session]) begin
                check(ev.limit == (keep_count[ev.session] >= RETRY), $sformatf(
                      "random: keepalive limit flag %0d after %0d probes",
                      ev.limit,
                      keep_count[ev.session]
                      ));
                if (ev.limit) keep_limits++;
              end
              keep_count[ev.session]++;
              again_session = ev.session;
            end
            armed[ev.session][t]   = 0;
            changed[ev.session][t] = cycle;
            due_at[ev.session][t]  = -1;
          end else if (cycle - changed[ev.session][t] > STALE_CYCLES) begin
            fail($sformatf(
                 "random: session %0d timer %0d expired while %s",
                 ev.session,
                 t,
                 armed[ev.session][t] ? "not due" : "disarmed"
                 ));
          end else if (ev.kind == `MTOE_TEV_KEEPALIVE) begin
            // a late expiry may or may not have been counted before the command
            keep_unsure[ev.session] = 1;
          end
        end

        // Every due timer must have been seen
        for (int ss = 0; ss < RANDOM_SESSIONS; ss++) begin
          for (int t = 0; t < 3; t++) begin
            if (armed[ss][t]) begin
              if (due_at[ss][t] < 0 && reached(
                      on_ts[ss][t] ? m_ts : m_now, deadline[ss][t] + 1
                  )) begin
                due_at[ss][t] = cycle;
              end
              if (due_at[ss][t] >= 0 && cycle > due_at[ss][t] + LATE_SLACK) begin
                fail($sformatf("random: session %0d timer %0d never expired", ss, t));
                armed[ss][t] = 0;
              end
            end
          end
        end

        // Next command, or a quiet cycle, with dense and sparse stretches
        if (again_session >= 0) begin
          s = again_session;
          again_session = -1;
          armed[s][2] = 1;
          deadline[s][2] = m_ts + RANDOM_KEEPALIVE;
          changed[s][2] = cycle;
          due_at[s][2] = -1;
          tcmd(s, `MTOE_TCMD_KEEPALIVE_AGAIN);
          continue;
        end
        if ($urandom % (((cycle / 3000) % 2 == 0) ? 3 : 80) != 0) begin
          step();
          continue;
        end
        s = $urandom % RANDOM_SESSIONS;
        pick = $urandom % 100;
        if (pick < 20) begin
          if (!armed[s][0]) begin
            armed[s][0] = 1;
            deadline[s][0] = m_now + model_rto[s];
            changed[s][0] = cycle;
            due_at[s][0] = -1;
          end
          tcmd(s, `MTOE_TCMD_RTO_START);
        end else if (pick < 30) begin
          value = $urandom % 2;
          set_snd_nxt(s, 32'd500);
          if (value == 1) begin
            armed[s][0] = 1;
            deadline[s][0] = m_now + model_rto[s];
            due_at[s][0] = -1;
          end else begin
            armed[s][0] = 0;
          end
          changed[s][0] = cycle;
          tcmd(s, `MTOE_TCMD_RTO_STOP, (value == 1) ? 32'd400 : 32'd500);
        end else if (pick < 38) begin
          armed[s][0] = 1;
          deadline[s][0] = m_now + model_rto[s];
          changed[s][0] = cycle;
          due_at[s][0] = -1;
          backoff[s] = 0;
          tcmd(s, `MTOE_TCMD_RTO_RESTART);
        end else if (pick < 44) begin
          model_rto[s] = (model_rto[s] * 2 > RTO_MAX) ? RTO_MAX : model_rto[s] * 2;
          backoff[s]++;
          armed[s][0] = 1;
          deadline[s][0] = m_now + model_rto[s];
          changed[s][0] = cycle;
          due_at[s][0] = -1;
          tcmd(s, `MTOE_TCMD_RTO_BACKOFF);
        end else if (pick < 64) begin
          if (!armed[s][1]) begin
            armed[s][1] = 1;
            deadline[s][1] = m_now + DELACK;
            changed[s][1] = cycle;
            due_at[s][1] = -1;
          end
          tcmd(s, `MTOE_TCMD_DELACK_ARM);
        end else if (pick < 72) begin
          armed[s][1]   = 0;
          changed[s][1] = cycle;
          tcmd(s, `MTOE_TCMD_DELACK_STOP);
        end else if (pick < 82) begin
          // KEEPALIVE after a segment, KEEPALIVE_AGAIN after a probe
          value = $urandom % 3;
          armed[s][2] = 1;
          deadline[s][2] = m_ts + RANDOM_KEEPALIVE;
          changed[s][2] = cycle;
          due_at[s][2] = -1;
          time_wait[s] = 0;
          if (value != 0) begin
            keep_count[s]  = 0;
            keep_unsure[s] = 0;
          end
          tcmd(s, (value != 0) ? `MTOE_TCMD_KEEPALIVE : `MTOE_TCMD_KEEPALIVE_AGAIN);
        end else if (pick < 88) begin
          armed[s][2] = 1;
          deadline[s][2] = m_ts + TIME_WAIT;
          changed[s][2] = cycle;
          due_at[s][2] = -1;
          time_wait[s] = 1;
          keep_count[s] = 0;
          keep_unsure[s] = 0;
          tcmd(s, `MTOE_TCMD_TIME_WAIT);
        end else if (pick < 94) begin
          armed[s][2] = 0;
          changed[s][2] = cycle;
          keep_count[s] = 0;
          keep_unsure[s] = 0;
          tcmd(s, `MTOE_TCMD_LONG_STOP);
        end else if (pick < 97) begin
          for (int t = 0; t < 3; t++) begin
            armed[s][t]   = 0;
            changed[s][t] = cycle;
          end
          keep_count[s]  = 0;
          keep_unsure[s] = 0;
          tcmd(s, `MTOE_TCMD_CLEAR);
        end else begin
          for (int t = 0; t < 3; t++) begin
            armed[s][t]   = 0;
            changed[s][t] = cycle;
          end
          model_rto[s] = RTO_INIT;
          backoff[s] = 0;
          keep_count[s] = 0;
          keep_unsure[s] = 0;
          tcmd(s, `MTOE_TCMD_INIT);
        end
      end
      check(fired > 200, $sformatf("random: only %0d expiries", fired));
      check(keep_limits > 0, "random: no keepalive reached the limit");
      $display("random: %0d expiries checked, %0d at the keepalive limit", fired, keep_limits);
      cfg_keepalive = KEEPALIVE;
      for (int s = 0; s < RANDOM_SESSIONS; s++) tcmd(s, `MTOE_TCMD_CLEAR);
      step(20);
      events.delete();
    end

    // Reset with timers armed, estimates running and an expiry stalled on
    // the output; afterwards nothing fires and a command in the first cycle
    // out of reset works
    for (int s = 0; s < SESSIONS; s++) begin
      tcmd(s,
           (s % 3 == 0) ? `MTOE_TCMD_RTO_START :
           ((s % 3 == 1) ? `MTOE_TCMD_DELACK_ARM : `MTOE_TCMD_KEEPALIVE));
    end
    commit(30, 100, 10, 0);
    wnd_blocked = 32'h0000_0F00;
    tev_ready   = 1'b0;
    step(DELACK * TICK_DIV + 100);
    check(tev_valid, "no expiry waiting before the reset");
    rst = 1'b1;
    step(3);
    wnd_blocked = '0;
    rst = 1'b0;
    events.delete();
    tev_ready = 1'b1;
    t0 = NOW_RESET;
    tcmd(3, `MTOE_TCMD_DELACK_ARM);
    check(!tev_valid, "expiry survived the reset");
    expect_tev(3, `MTOE_TEV_DELACK, t0 + DELACK, 0, 0, "first command after reset");
    expect_quiet(RTO_MAX * TICK_DIV / 4, "after reset");

    step(10);
    if (errors == 0) begin
      $display("PASS timers: %0d checks", checks);
    end else begin
      $display("FAIL timers: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
