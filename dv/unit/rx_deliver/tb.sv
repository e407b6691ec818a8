// Receive delivery test: scheduled beat streams, an engine model and a byte-exact stream check
`include "mtoe_defs.vh"

module tb;

  localparam SESSIONS = `MTOE_SESSIONS;
  localparam SESSION_W = 5;
  localparam MAXC = 40000;
  localparam WATCHDOG = 400000;
  localparam int BASE_HDR = 54;
  localparam int VLAN_BYTES = 4;
  localparam int TS_BYTES = 12;
  localparam int MIN_FRAME = 60;
  localparam int VERDICT_DELAY = 3;
  localparam int SLOW_VERDICT_DELAY = 14;
  localparam int LATENCY_LIMIT = 4;
  localparam int REAL_SESSION = 7;
  localparam logic [31:0] REAL_ISS = 32'hFFFF_FFF0;
  localparam logic [31:0] REAL_IRS = 32'h0BAD_F00D;

  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic rst = 1'b1;

  // DUT ports
  logic pb_valid;
  logic [63:0] pb_data;
  logic [7:0] pb_keep;
  logic pb_last;
  logic ph_hdr_valid;
  logic ph_hdr_ok;
  logic [31:0] ph_hdr_seq;
  logic [7:0] ph_hdr_flags;
  logic [6:0] ph_hdr_len;
  logic [15:0] ph_hdr_payload_len;
  logic ph_end_valid;
  logic [4:0] ph_end_reason;
  logic [31:0] ph_end_seq;
  logic [31:0] ph_end_ack;
  logic [15:0] ph_end_wnd;
  logic [7:0] ph_end_flags;
  logic [15:0] ph_end_payload_len;
  logic ph_end_mss_valid;
  logic [15:0] ph_end_mss;
  logic ph_end_ws_valid;
  logic [3:0] ph_end_ws;
  logic ph_end_ts_valid;
  logic [31:0] ph_end_tsval;
  logic [31:0] ph_end_tsecr;
  logic lk_res_valid;
  logic lk_res_hit;
  logic [SESSION_W-1:0] lk_res_session;
  logic [SESSIONS*4-1:0] tcp_state;
  logic [SESSIONS*32-1:0] tcp_rcv_lim;
  logic sev_valid;
  logic sev_ready;
  logic [SESSION_W-1:0] sev_session;
  logic [31:0] sev_seq;
  logic [31:0] sev_ack;
  logic [15:0] sev_wnd;
  logic [7:0] sev_flags;
  logic [15:0] sev_payload_len;
  logic sev_mss_valid;
  logic [15:0] sev_mss;
  logic sev_ws_valid;
  logic [3:0] sev_ws;
  logic sev_ts_valid;
  logic [31:0] sev_tsval;
  logic [31:0] sev_tsecr;
  logic sev_deliv;
  logic [31:0] sev_deliv_seq;
  logic [31:0] sev_deliv_end;
  logic vd_valid;
  logic [SESSION_W-1:0] vd_session;
  logic vd_good;
  logic [31:0] vd_rcv_nxt;
  logic [63:0] m_strat_tdata;
  logic [7:0] m_strat_tkeep;
  logic m_strat_tvalid;
  logic m_strat_tlast;
  logic [SESSION_W-1:0] m_strat_tdest;
  logic m_strat_tuser;
  logic st_deliver_valid;

  mtoe_rx_deliver #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .pb_valid          (pb_valid),
      .pb_data           (pb_data),
      .pb_keep           (pb_keep),
      .pb_last           (pb_last),
      .ph_hdr_valid      (ph_hdr_valid),
      .ph_hdr_ok         (ph_hdr_ok),
      .ph_hdr_seq        (ph_hdr_seq),
      .ph_hdr_flags      (ph_hdr_flags),
      .ph_hdr_len        (ph_hdr_len),
      .ph_hdr_payload_len(ph_hdr_payload_len),
      .ph_end_valid      (ph_end_valid),
      .ph_end_reason     (ph_end_reason),
      .ph_end_seq        (ph_end_seq),
      .ph_end_ack        (ph_end_ack),
      .ph_end_wnd        (ph_end_wnd),
      .ph_end_flags      (ph_end_flags),
      .ph_end_payload_len(ph_end_payload_len),
      .ph_end_mss_valid  (ph_end_mss_valid),
      .ph_end_mss        (ph_end_mss),
      .ph_end_ws_valid   (ph_end_ws_valid),
      .ph_end_ws         (ph_end_ws),
      .ph_end_ts_valid   (ph_end_ts_valid),
      .ph_end_tsval      (ph_end_tsval),
      .ph_end_tsecr      (ph_end_tsecr),
      .lk_res_valid      (lk_res_valid),
      .lk_res_hit        (lk_res_hit),
      .lk_res_session    (lk_res_session),
      .tcp_state         (tcp_state),
      .tcp_rcv_lim       (tcp_rcv_lim),
      .sev_valid         (sev_valid),
      .sev_ready         (sev_ready),
      .sev_session       (sev_session),
      .sev_seq           (sev_seq),
      .sev_ack           (sev_ack),
      .sev_wnd           (sev_wnd),
      .sev_flags         (sev_flags),
      .sev_payload_len   (sev_payload_len),
      .sev_mss_valid     (sev_mss_valid),
      .sev_mss           (sev_mss),
      .sev_ws_valid      (sev_ws_valid),
      .sev_ws            (sev_ws),
      .sev_ts_valid      (sev_ts_valid),
      .sev_tsval         (sev_tsval),
      .sev_tsecr         (sev_tsecr),
      .sev_deliv         (sev_deliv),
      .sev_deliv_seq     (sev_deliv_seq),
      .sev_deliv_end     (sev_deliv_end),
      .vd_valid          (vd_valid),
      .vd_session        (vd_session),
      .vd_good           (vd_good),
      .vd_rcv_nxt        (vd_rcv_nxt),
      .m_strat_tdata     (m_strat_tdata),
      .m_strat_tkeep     (m_strat_tkeep),
      .m_strat_tvalid    (m_strat_tvalid),
      .m_strat_tlast     (m_strat_tlast),
      .m_strat_tdest     (m_strat_tdest),
      .m_strat_tuser     (m_strat_tuser),
      .st_deliver_valid  (st_deliver_valid)
  );

  // Second delivery unit on the same beats, answered by the real session engine
  logic r_sev_valid;
  logic r_sev_ready;
  logic [SESSION_W-1:0] r_sev_session;
  logic [31:0] r_sev_seq;
  logic [31:0] r_sev_ack;
  logic [15:0] r_sev_wnd;
  logic [7:0] r_sev_flags;
  logic [15:0] r_sev_payload_len;
  logic r_sev_mss_valid;
  logic [15:0] r_sev_mss;
  logic r_sev_ws_valid;
  logic [3:0] r_sev_ws;
  logic r_sev_ts_valid;
  logic [31:0] r_sev_tsval;
  logic [31:0] r_sev_tsecr;
  logic r_sev_deliv;
  logic [31:0] r_sev_deliv_seq;
  logic [31:0] r_sev_deliv_end;
  logic r_vd_valid;
  logic [SESSION_W-1:0] r_vd_session;
  logic r_vd_good;
  logic [31:0] r_vd_rcv_nxt;
  logic [SESSIONS*4-1:0] r_tcp_state;
  logic [SESSIONS*32-1:0] r_tcp_rcv_lim;
  logic [63:0] r_strat_tdata;
  logic [7:0] r_strat_tkeep;
  logic r_strat_tvalid;
  logic r_strat_tlast;
  logic [SESSION_W-1:0] r_strat_tdest;
  logic r_strat_tuser;
  logic r_st_deliver_valid;
  logic r_prm_valid;
  logic [5:0] r_prm_addr;
  logic [31:0] r_prm_data;
  logic r_hev_valid;
  logic r_hev_ready;
  logic [31:0] r_hev_data;
  logic [SESSIONS*32-1:0] r_frame_snd_nxt;

  mtoe_rx_deliver #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W)
  ) dut_real (
      .clk               (clk),
      .rst               (rst),
      .pb_valid          (pb_valid),
      .pb_data           (pb_data),
      .pb_keep           (pb_keep),
      .pb_last           (pb_last),
      .ph_hdr_valid      (ph_hdr_valid),
      .ph_hdr_ok         (ph_hdr_ok),
      .ph_hdr_seq        (ph_hdr_seq),
      .ph_hdr_flags      (ph_hdr_flags),
      .ph_hdr_len        (ph_hdr_len),
      .ph_hdr_payload_len(ph_hdr_payload_len),
      .ph_end_valid      (ph_end_valid),
      .ph_end_reason     (ph_end_reason),
      .ph_end_seq        (ph_end_seq),
      .ph_end_ack        (ph_end_ack),
      .ph_end_wnd        (ph_end_wnd),
      .ph_end_flags      (ph_end_flags),
      .ph_end_payload_len(ph_end_payload_len),
      .ph_end_mss_valid  (ph_end_mss_valid),
      .ph_end_mss        (ph_end_mss),
      .ph_end_ws_valid   (ph_end_ws_valid),
      .ph_end_ws         (ph_end_ws),
      .ph_end_ts_valid   (ph_end_ts_valid),
      .ph_end_tsval      (ph_end_tsval),
      .ph_end_tsecr      (ph_end_tsecr),
      .lk_res_valid      (lk_res_valid),
      .lk_res_hit        (lk_res_hit),
      .lk_res_session    (lk_res_session),
      .tcp_state         (r_tcp_state),
      .tcp_rcv_lim       (r_tcp_rcv_lim),
      .sev_valid         (r_sev_valid),
      .sev_ready         (r_sev_ready),
      .sev_session       (r_sev_session),
      .sev_seq           (r_sev_seq),
      .sev_ack           (r_sev_ack),
      .sev_wnd           (r_sev_wnd),
      .sev_flags         (r_sev_flags),
      .sev_payload_len   (r_sev_payload_len),
      .sev_mss_valid     (r_sev_mss_valid),
      .sev_mss           (r_sev_mss),
      .sev_ws_valid      (r_sev_ws_valid),
      .sev_ws            (r_sev_ws),
      .sev_ts_valid      (r_sev_ts_valid),
      .sev_tsval         (r_sev_tsval),
      .sev_tsecr         (r_sev_tsecr),
      .sev_deliv         (r_sev_deliv),
      .sev_deliv_seq     (r_sev_deliv_seq),
      .sev_deliv_end     (r_sev_deliv_end),
      .vd_valid          (r_vd_valid),
      .vd_session        (r_vd_session),
      .vd_good           (r_vd_good),
      .vd_rcv_nxt        (r_vd_rcv_nxt),
      .m_strat_tdata     (r_strat_tdata),
      .m_strat_tkeep     (r_strat_tkeep),
      .m_strat_tvalid    (r_strat_tvalid),
      .m_strat_tlast     (r_strat_tlast),
      .m_strat_tdest     (r_strat_tdest),
      .m_strat_tuser     (r_strat_tuser),
      .st_deliver_valid  (r_st_deliver_valid)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  mtoe_rx_tcp #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W)
  ) engine (
      .clk              (clk),
      .rst              (rst),
      .cfg_chack_limit  (16'd100),
      .ts_now           (32'd0),
      .sev_valid        (r_sev_valid),
      .sev_ready        (r_sev_ready),
      .sev_session      (r_sev_session),
      .sev_seq          (r_sev_seq),
      .sev_ack          (r_sev_ack),
      .sev_wnd          (r_sev_wnd),
      .sev_flags        (r_sev_flags),
      .sev_payload_len  (r_sev_payload_len),
      .sev_mss_valid    (r_sev_mss_valid),
      .sev_mss          (r_sev_mss),
      .sev_ws_valid     (r_sev_ws_valid),
      .sev_ws           (r_sev_ws),
      .sev_ts_valid     (r_sev_ts_valid),
      .sev_tsval        (r_sev_tsval),
      .sev_tsecr        (r_sev_tsecr),
      .sev_deliv        (r_sev_deliv),
      .sev_deliv_seq    (r_sev_deliv_seq),
      .sev_deliv_end    (r_sev_deliv_end),
      .vd_valid         (r_vd_valid),
      .vd_session       (r_vd_session),
      .vd_good          (r_vd_good),
      .vd_rcv_nxt       (r_vd_rcv_nxt),
      .prm_valid        (r_prm_valid),
      .prm_session      (REAL_SESSION[SESSION_W-1:0]),
      .prm_addr         (r_prm_addr),
      .prm_data         (r_prm_data),
      .hev_valid        (r_hev_valid),
      .hev_ready        (r_hev_ready),
      .hev_op           (`MTOE_HEV_OPEN),
      .hev_session      (REAL_SESSION[SESSION_W-1:0]),
      .hev_data         (r_hev_data),
      .hev_done         (),
      .hev_refuse       (),
      .rb_state         (),
      .rb_snd_una       (),
      .rb_snd_nxt       (),
      .rb_rcv_nxt       (),
      .rb_snd_wnd       (),
      .rb_ts_recent     (),
      .rb_peer          (),
      .tev_valid        (1'b0),
      .tev_ready        (),
      .tev_session      ({SESSION_W{1'b0}}),
      .tev_kind         (2'd0),
      .tev_limit        (1'b0),
      .frame_snd_nxt    (r_frame_snd_nxt),
      .tcp_state        (r_tcp_state),
      .tcp_rcv_nxt      (),
      .tcp_rcv_lim      (r_tcp_rcv_lim),
      .ts_rd_valid      (1'b0),
      .ts_rd_session    ({SESSION_W{1'b0}}),
      .ts_rd_data       (),
      .tcp_snd_una      (),
      .tcp_snd_lim      (),
      .est_valid        (),
      .est_session      (),
      .est_ts_ok        (),
      .est_ws_ok        (),
      .synrcv_valid     (),
      .synrcv_session   (),
      .synrcv_ts_ok     (),
      .synrcv_ws_ok     (),
      .ctl_valid        (),
      .ctl_session      (),
      .ctl_kind         (),
      .ctl_seq          (),
      .rtx_valid        (),
      .rtx_session      (),
      .rtx_kind         (),
      .rtx_una          (),
      .reclaim_valid    (),
      .reclaim_session  (),
      .buf_close_valid  (),
      .buf_close_session(),
      .tcmd_valid       (),
      .tcmd_session     (),
      .tcmd_op          (),
      .tcmd_value       (),
      .exc_tcp_valid    (),
      .exc_tcp_data     (),
      .st_tcp_valid     (),
      .st_tcp_reason    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Peer byte at a sequence number: every byte names its own position
  function automatic logic [7:0] peer_byte(int s, logic [31:0] q);
    return 8'(q * 8'd7 + q[15:8] * 8'd13 + s * 31 + 1);
  endfunction

  // Frames and the per-cycle schedule
  typedef struct {
    int session;
    logic [31:0] seq;
    int plen;
    logic [7:0] flags;
    bit vlan;
    bit ts;
    int hdr_len;
    bit hdr_ok;
    logic [4:0] reason;
    bit fail;
    bit hit;
    int start;
    logic [31:0] ack;
    logic [31:0] tsval;
    int beats;
  } frame_t;

  typedef struct {
    bit pb_valid;
    logic [63:0] pb_data;
    logic [7:0] pb_keep;
    bit pb_last;
    bit lk_valid;
    int hdr_frame;
    int end_frame;
  } cyc_t;

  frame_t frames[$];
  bit ack_fixed;
  logic [31:0] ack_value;
  logic [31:0] tsval_next;
  cyc_t sched[MAXC];
  int sched_end;
  int cycle;
  int base;
  int errors;
  bit running;

  function automatic void clear_schedule();
    for (int c = 0; c < MAXC; c++) begin
      sched[c].pb_valid  = 0;
      sched[c].pb_data   = '0;
      sched[c].pb_keep   = '0;
      sched[c].pb_last   = 0;
      sched[c].lk_valid  = 0;
      sched[c].hdr_frame = -1;
      sched[c].end_frame = -1;
    end
    sched_end = 0;
  endfunction

  // Build one frame starting at schedule cycle `at`; returns the cycle after its last beat
  function automatic int add_frame(int at, int s, logic [31:0] seq, int plen, bit vlan, bit ts,
                                   logic [7:0] flags, bit hdr_ok, logic [4:0] reason, bit fail,
                                   int end_delay);
    frame_t f;
    int len;
    int id;
    byte unsigned bytes[];
    f.session = s;
    f.seq = seq;
    f.plen = plen;
    f.flags = flags;
    f.vlan = vlan;
    f.ts = ts;
    f.hdr_len = BASE_HDR + (vlan ? VLAN_BYTES : 0) + (ts ? TS_BYTES : 0);
    f.hdr_ok = hdr_ok;
    f.reason = reason;
    f.fail = fail;
    f.hit = 1;
    f.start = at;
    f.ack = ack_fixed ? ack_value : seq + 32'h1000_0000;
    f.tsval = tsval_next;
    tsval_next += 1;
    len = f.hdr_len + plen;
    if (len < MIN_FRAME) len = MIN_FRAME;
    f.beats = (len + 7) / 8;
    bytes   = new[len];
    for (int i = 0; i < len; i++) begin
      if (i < f.hdr_len) bytes[i] = 8'hEE;
      else if (i < f.hdr_len + plen) bytes[i] = peer_byte(s, seq + 32'(i - f.hdr_len));
      else bytes[i] = 8'h55;
    end
    id = frames.size();
    frames.push_back(f);
    for (int b = 0; b < f.beats; b++) begin
      sched[at+b].pb_valid = 1;
      sched[at+b].pb_last  = (b == f.beats - 1);
      for (int i = 0; i < 8; i++) begin
        if (b * 8 + i < len) begin
          sched[at+b].pb_data[i*8+:8] = bytes[b*8+i];
          sched[at+b].pb_keep[i] = 1'b1;
        end
      end
    end
    sched[at+(vlan?5 : 4)].lk_valid = 1;
    sched[at+(vlan?5 : 4)].hdr_frame = -1;
    sched[at+(vlan?6 : 5)].hdr_frame = id;
    sched[at+f.beats-1+end_delay].end_frame = id;
    if (at + f.beats + end_delay > sched_end) sched_end = at + f.beats + end_delay;
    return at + f.beats;
  endfunction

  // Engine model and the prediction rules, written from the interface specification
  logic [31:0] rcv_nxt_m[SESSIONS];
  logic [31:0] pub_nxt_m[SESSIONS];
  logic [31:0] wnd_m[SESSIONS];
  logic [31:0] lim_seen[SESSIONS];
  logic [31:0] pred_m[SESSIONS];
  int pend_m[SESSIONS];
  bit est_m[SESSIONS];

  typedef struct {
    int frame;
    bit deliv;
    logic [31:0] from;
    logic [31:0] to;
  } decision_t;
  decision_t decision[int];

  typedef struct {
    int frame;
    int session;
    logic [31:0] from;
    logic [31:0] to;
    bit resolved;
    bit good;
    int first_cycle;
  } expect_t;
  expect_t expected[$];

  int passing[$];
  typedef struct {
    int at;
    int session;
    bit good;
    logic [31:0] rcv_nxt;
    int frame;
  } verdict_t;
  verdict_t verdicts[$];
  logic [31:0] good_end[SESSIONS];
  bit good_started[SESSIONS];

  // Output monitor state
  byte unsigned seg_bytes[$];
  int seg_dest;
  bit seg_open;
  int seg_first_cycle;
  int max_latency;
  int segments_good;
  int segments_bad;
  int phase_tag;
  bit sev_random_stall;
  int verdict_delay;
  bit phase_bit;
  int unsigned lfsr;

  function automatic int rnd(int n);
    lfsr = lfsr * 1103515245 + 12345;
    return int'((lfsr >> 8) % n);
  endfunction

  function automatic void fail_check(string what);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d phase %0d: %s", cycle, phase_tag, what);
  endfunction

  function automatic void resolve(int frame, bit good);
    for (int i = 0; i < expected.size(); i++) begin
      if (expected[i].frame == frame) begin
        expected[i].resolved = 1;
        expected[i].good = good;
      end
    end
  endfunction

  // Prediction model at a header
  function automatic void model_header(int id);
    frame_t f;
    decision_t d;
    logic [31:0] diff;
    logic [31:0] room;
    logic [31:0] lim_off;
    logic [31:0] end_seq;
    bit covers;
    bit ok;
    int first_byte;
    f = frames[id];
    diff = pred_m[f.session] - f.seq;
    room = lim_seen[f.session] - pred_m[f.session];
    covers = (f.plen > 0) && (diff < 32'(f.plen));
    ok = f.hdr_ok && f.hit && est_m[f.session] && f.flags[4] && !f.flags[1] && !f.flags[2] &&
        covers && ($signed(room) > 0) && (expected.size() < 4);
    d.frame = id;
    d.deliv = ok;
    d.from = pred_m[f.session];
    lim_off = lim_seen[f.session] - f.seq;
    end_seq = (lim_off < 32'(f.plen)) ? lim_seen[f.session] : f.seq + 32'(f.plen);
    d.to = end_seq;
    decision[id] = d;
    if (ok) begin
      expect_t e;
      pred_m[f.session] = end_seq;
      pend_m[f.session]++;
      e.frame = id;
      e.session = f.session;
      e.from = d.from;
      e.to = end_seq;
      e.resolved = 0;
      e.good = 0;
      first_byte = f.hdr_len + int'(diff);
      e.first_cycle = base + f.start + first_byte / 8;
      expected.push_back(e);
    end
  endfunction

  // Per-cycle driver, engine model and monitor
  always @(posedge clk) begin
    int c;
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $finish;
    end
    if (!rst) begin
      // output stream
      if (m_strat_tvalid) begin
        if (!m_strat_tlast) begin
          if (!seg_open) begin
            seg_open = 1;
            seg_dest = int'(m_strat_tdest);
            seg_first_cycle = cycle;
            seg_bytes.delete();
          end
          if (int'(m_strat_tdest) != seg_dest) fail_check("tdest changed inside a segment");
          for (int i = 0; i < 8; i++)
          if (m_strat_tkeep[i]) seg_bytes.push_back(m_strat_tdata[i*8+:8]);
        end else begin
          expect_t e;
          if (expected.size() == 0) begin
            fail_check("status beat with no expected segment");
          end else begin
            e = expected.pop_front();
            if (!seg_open) fail_check("status beat without data");
            if (seg_dest != e.session)
              fail_check($sformatf("segment session %0d, expected %0d", seg_dest, e.session));
            if (int'(m_strat_tdest) != e.session) fail_check("status tdest");
            if (!e.resolved) fail_check("status beat before its verdict");
            if (m_strat_tuser != e.good)
              fail_check($sformatf(
                         "status %0d, expected %0d (frame %0d)", m_strat_tuser, e.good, e.frame));
            if (seg_bytes.size() != int'(e.to - e.from)) begin
              fail_check($sformatf(
                         "segment of %0d bytes, expected %0d (frame %0d)",
                         seg_bytes.size(),
                         int'(e.to - e.from),
                         e.frame
                         ));
            end else begin
              for (int i = 0; i < seg_bytes.size(); i++) begin
                if (seg_bytes[i] != peer_byte(e.session, e.from + 32'(i))) begin
                  fail_check($sformatf("byte %0d of frame %0d", i, e.frame));
                  break;
                end
              end
            end
            if (seg_first_cycle - (e.first_cycle - 1) > max_latency)
              max_latency = seg_first_cycle - (e.first_cycle - 1);
            if (m_strat_tuser) begin
              // good bytes are exactly the in-order stream
              if (good_started[e.session] && e.from != good_end[e.session])
                fail_check("gap or overlap in the good stream");
              good_started[e.session] = 1;
              good_end[e.session] = e.to;
              segments_good++;
            end else begin
              segments_bad++;
            end
          end
          seg_open = 0;
        end
      end

      // header decisions, verdicts and parser drops, in that order
      c = cycle - base;
      if (running && c >= 0 && c < MAXC && sched[c].hdr_frame >= 0)
        model_header(sched[c].hdr_frame);
      if (vd_valid) begin
        verdict_t v;
        v = verdicts[0];
        if (decision.exists(v.frame) && decision[v.frame].deliv) begin
          resolve(v.frame, vd_good);
          if (pend_m[v.session] <= 1) pred_m[v.session] = vd_rcv_nxt;
          pend_m[v.session]--;
        end else if (pend_m[v.session] == 0) begin
          pred_m[v.session] = vd_rcv_nxt;
        end
        // published with the verdict, seen by delivery a cycle later
        pub_nxt_m[v.session] = vd_rcv_nxt;
        void'(verdicts.pop_front());
      end
      if (running && c >= 0 && c < MAXC && sched[c].end_frame >= 0) begin
        int id;
        id = sched[c].end_frame;
        if (frames[id].reason != `MTOE_DROP_NONE) begin
          if (decision.exists(id) && decision[id].deliv) begin
            resolve(id, 0);
            pred_m[frames[id].session] = decision[id].from;
            pend_m[frames[id].session]--;
          end
        end else begin
          passing.push_back(id);
        end
      end
      for (int s = 0; s < SESSIONS; s++) lim_seen[s] = tcp_rcv_lim[s*32+:32];

      // engine: take an event, answer three cycles later
      if (sev_valid && sev_ready) begin
        int id;
        verdict_t v;
        frame_t f;
        bit good;
        if (passing.size() == 0) begin
          fail_check("segment event with no passing frame");
        end else begin
          id = passing.pop_front();
          f  = frames[id];
          if (int'(sev_session) != f.session || sev_seq != f.seq || sev_payload_len != 16'(f.plen) ||
              sev_flags != f.flags || sev_ack != f.ack || sev_tsval != f.tsval)
            fail_check($sformatf("event fields of frame %0d", id));
          if (sev_deliv != decision[id].deliv)
            fail_check($sformatf(
                       "sev_deliv %0d, expected %0d (frame %0d)", sev_deliv, decision[id].deliv, id
                       ));
          if (sev_deliv && (sev_deliv_seq != decision[id].from || sev_deliv_end != decision[id].to))
            fail_check($sformatf("delivered range of frame %0d", id));
          good = sev_deliv && sev_deliv_seq == rcv_nxt_m[f.session] && !f.fail && est_m[f.session];
          if (good) rcv_nxt_m[f.session] = sev_deliv_end;
          v.at = cycle + verdict_delay;
          v.session = f.session;
          v.good = good;
          v.rcv_nxt = rcv_nxt_m[f.session];
          v.frame = id;
          verdicts.push_back(v);
        end
      end
    end

    // drive the next cycle
    phase_bit <= !phase_bit;
    sev_ready <= !rst && !phase_bit && !(sev_random_stall && rnd(3) == 0);
    vd_valid  <= 0;
    for (int i = 0; i < verdicts.size(); i++) begin
      if (verdicts[i].at == cycle + 1) begin
        vd_valid <= 1;
        vd_session <= SESSION_W'(verdicts[i].session);
        vd_good <= verdicts[i].good;
        vd_rcv_nxt <= verdicts[i].rcv_nxt;
      end
    end
    for (int s = 0; s < SESSIONS; s++) begin
      tcp_rcv_lim[s*32+:32] <= pub_nxt_m[s] + wnd_m[s];
      tcp_state[s*4+:4] <= est_m[s] ? `MTOE_ST_ESTABLISHED : `MTOE_ST_CLOSED;
    end
    c = cycle + 1 - base;
    pb_valid <= 0;
    lk_res_valid <= 0;
    ph_hdr_valid <= 0;
    ph_end_valid <= 0;
    if (running && c >= 0 && c < MAXC) begin
      pb_valid <= sched[c].pb_valid;
      pb_data  <= sched[c].pb_data;
      pb_keep  <= sched[c].pb_keep;
      pb_last  <= sched[c].pb_last;
      if (sched[c].lk_valid) begin
        int id;
        id = sched[c+1].hdr_frame;
        lk_res_valid <= 1;
        lk_res_hit <= frames[id].hit;
        lk_res_session <= SESSION_W'(frames[id].session);
      end
      if (sched[c].hdr_frame >= 0) begin
        frame_t f;
        f = frames[sched[c].hdr_frame];
        ph_hdr_valid <= 1;
        ph_hdr_ok <= f.hdr_ok;
        ph_hdr_seq <= f.seq;
        ph_hdr_flags <= f.flags;
        ph_hdr_len <= 7'(f.hdr_len);
        ph_hdr_payload_len <= 16'(f.plen);
      end
      if (sched[c].end_frame >= 0) begin
        frame_t f;
        f = frames[sched[c].end_frame];
        ph_end_valid <= 1;
        ph_end_reason <= f.reason;
        ph_end_seq <= f.seq;
        ph_end_ack <= f.ack;
        ph_end_wnd <= 16'h4000;
        ph_end_flags <= f.flags;
        ph_end_payload_len <= 16'(f.plen);
        ph_end_mss_valid <= 0;
        ph_end_mss <= 0;
        ph_end_ws_valid <= 0;
        ph_end_ws <= 0;
        ph_end_ts_valid <= f.ts;
        ph_end_tsval <= f.tsval;
        ph_end_tsecr <= 0;
      end
    end
  end

  // FIFO high-water marks, printed at the end
  int beat_high;
  int event_high;

  always @(posedge clk) begin
    if (!rst) begin
      if (int'(dut.beat_count) > beat_high) beat_high = int'(dut.beat_count);
      if (int'(dut_real.beat_count) > beat_high) beat_high = int'(dut_real.beat_count);
      if (int'(dut.event_count) > event_high) event_high = int'(dut.event_count);
      if (int'(dut_real.event_count) > event_high) event_high = int'(dut_real.event_count);
    end
  end

  // Real-engine path: every segment good, bytes in order from IRS + 1
  int real_frames[$];
  logic [31:0] real_next;
  int real_good;
  int real_bad;
  int real_latency;
  bit real_open;
  int real_first;
  byte unsigned real_bytes[$];

  always @(posedge clk) begin
    if (!rst && r_strat_tvalid) begin
      if (!r_strat_tlast) begin
        if (!real_open) begin
          real_open  = 1;
          real_first = cycle;
          real_bytes.delete();
        end
        for (int i = 0; i < 8; i++)
        if (r_strat_tkeep[i]) real_bytes.push_back(r_strat_tdata[i*8+:8]);
      end else begin
        int id;
        if (real_frames.size() == 0) begin
          fail_check("real engine: status beat with no data frame left");
        end else begin
          id = real_frames.pop_front();
          if (!real_open) fail_check("real engine: status beat without data");
          if (int'(r_strat_tdest) != REAL_SESSION) fail_check("real engine: tdest");
          if (r_strat_tuser) real_good++;
          else real_bad++;
          if (real_bytes.size() != frames[id].plen)
            fail_check($sformatf(
                       "real engine: %0d bytes, expected %0d", real_bytes.size(), frames[id].plen));
          foreach (real_bytes[i]) begin
            if (real_bytes[i] != peer_byte(REAL_SESSION, real_next + 32'(i))) begin
              fail_check("real engine: byte out of order");
              break;
            end
          end
          real_next += 32'(real_bytes.size());
          if (real_first - (base + frames[id].start + frames[id].hdr_len / 8 - 1) > real_latency)
            real_latency = real_first - (base + frames[id].start + frames[id].hdr_len / 8 - 1);
        end
        real_open = 0;
      end
    end
  end

  localparam logic [7:0] ACK = 8'h10;
  localparam logic [7:0] PSH_ACK = 8'h18;
  localparam logic [7:0] FIN_ACK = 8'h11;
  localparam logic [7:0] SYN_ACK = 8'h12;
  localparam logic [7:0] RST_ACK = 8'h14;

  task automatic play(string name);
    int limit;
    running = 1;
    base = cycle + 1;
    phase_tag++;
    limit = sched_end + 60;
    while (cycle - base < limit) @(posedge clk);
    // let the last verdicts and status beats drain
    repeat (30) @(posedge clk);
    running = 0;
    if (expected.size() != 0)
      fail_check($sformatf("%s: %0d segments never ended", name, expected.size()));
    if (passing.size() != 0 || verdicts.size() != 0)
      fail_check($sformatf("%s: events left over", name));
    $display("%-28s frames %0d good %0d bad %0d max latency %0d errors %0d", name, frames.size(),
             segments_good, segments_bad, max_latency, errors);
    $display("%-28s FIFO high water: beats %0d, events %0d", "", beat_high, event_high);
    beat_high  = 0;
    event_high = 0;
  endtask

  function automatic void model_reset();
    for (int s = 0; s < SESSIONS; s++) begin
      pred_m[s] = 0;
      pend_m[s] = 0;
      lim_seen[s] = 0;
      good_started[s] = 0;
    end
    expected.delete();
    passing.delete();
    verdicts.delete();
    decision.delete();
    frames.delete();
    seg_open = 0;
  endfunction

  function automatic void new_phase();
    clear_schedule();
    decision.delete();
    frames.delete();
    max_latency   = 0;
    segments_good = 0;
    segments_bad  = 0;
  endfunction

  // Every session starts with a pure ACK whose verdict sets the prediction
  function automatic int init_sessions(int at, int count);
    for (int s = 0; s < count; s++) begin
      at = add_frame(at, s, rcv_nxt_m[s], 0, 0, 0, ACK, 1, `MTOE_DROP_NONE, 0, 1) + 12;
    end
    return at;
  endfunction

  int at;
  int lat_worst;
  bit saw_abort;

  initial begin
    errors = 0;
    cycle = 0;
    ack_fixed = 0;
    ack_value = 0;
    tsval_next = 32'd100;
    beat_high = 0;
    event_high = 0;
    r_prm_valid = 0;
    r_prm_addr = 0;
    r_prm_data = 0;
    r_hev_valid = 0;
    r_hev_data = 0;
    r_frame_snd_nxt = '0;
    real_good = 0;
    real_bad = 0;
    real_latency = 0;
    real_open = 0;
    running = 0;
    phase_tag = 0;
    lfsr = 32'd20261220;
    sev_random_stall = 0;
    verdict_delay = VERDICT_DELAY;
    phase_bit = 0;
    for (int s = 0; s < SESSIONS; s++) begin
      rcv_nxt_m[s] = 32'(1000 + s * 1000000);
      pub_nxt_m[s] = rcv_nxt_m[s];
      wnd_m[s] = 32'd65535;
      est_m[s] = 1;
    end
    model_reset();
    repeat (5) @(posedge clk);
    rst = 0;
    @(posedge clk);

    // Latency: 1 to 8 payload bytes, with and without VLAN and timestamps
    new_phase();
    at = init_sessions(0, 1);
    begin
      logic [31:0] q;
      q = rcv_nxt_m[0];
      for (int v = 0; v < 2; v++)
      for (int t = 0; t < 2; t++)
      for (int n = 1; n <= 8; n++) begin
        at = add_frame(at, 0, q, n, v[0], t[0], PSH_ACK, 1, `MTOE_DROP_NONE, 0, 2) + 20;
        q += 32'(n);
      end
    end
    play("latency 1..8 bytes");
    lat_worst = max_latency;
    if (max_latency > LATENCY_LIMIT)
      fail_check($sformatf("latency %0d > %0d", max_latency, LATENCY_LIMIT));
    if (segments_good != 32) fail_check("latency phase: not every segment good");

    // Trims and refusals
    new_phase();
    wnd_m[1] = 32'd50;
    at = init_sessions(0, 2);
    begin
      logic [31:0] q0;
      logic [31:0] q1;
      q0 = rcv_nxt_m[0];
      q1 = rcv_nxt_m[1];
      // left trim: retransmission overlapping 10 old bytes
      at = add_frame(at, 0, q0, 40, 0, 1, PSH_ACK, 1, `MTOE_DROP_NONE, 0, 1) + 20;
      at = add_frame(at, 0, q0 + 30, 37, 0, 0, PSH_ACK, 1, `MTOE_DROP_NONE, 0, 1) + 20;
      // ahead of the prediction: not delivered
      at = add_frame(at, 0, q0 + 100, 20, 0, 0, PSH_ACK, 1, `MTOE_DROP_NONE, 0, 1) + 20;
      // entirely old: not delivered
      at = add_frame(at, 0, q0, 20, 0, 0, PSH_ACK, 1, `MTOE_DROP_NONE, 0, 1) + 20;
      // right trim at the window edge (50 bytes)
      at = add_frame(at, 1, q1, 80, 1, 1, PSH_ACK, 1, `MTOE_DROP_NONE, 0, 1);
      // window closed until that verdict moves the edge: nothing
      at = add_frame(at, 1, q1 + 50, 10, 0, 0, PSH_ACK, 1, `MTOE_DROP_NONE, 0, 1) + 20;
      // SYN, RST, no ACK, header not ok, lookup miss: not delivered
      at = add_frame(at, 0, q0 + 67, 10, 0, 0, SYN_ACK, 1, `MTOE_DROP_NONE, 0, 1) + 20;
      at = add_frame(at, 0, q0 + 67, 10, 0, 0, RST_ACK, 1, `MTOE_DROP_NONE, 0, 1) + 20;
      at = add_frame(at, 0, q0 + 67, 10, 0, 0, 8'h08, 1, `MTOE_DROP_NONE, 0, 1) + 20;
      at = add_frame(at, 0, q0 + 67, 10, 0, 0, PSH_ACK, 0, `MTOE_DROP_IP_OPTIONS, 0, 1) + 20;
      at = add_frame(at, 0, q0 + 67, 10, 0, 0, PSH_ACK, 1, `MTOE_DROP_NO_SESSION, 0, 1) + 20;
      frames[frames.size()-1].hit = 0;
      // data then FIN in one segment
      at = add_frame(at, 0, q0 + 67, 9, 1, 0, FIN_ACK, 1, `MTOE_DROP_NONE, 0, 2) + 20;
      // long segment with odd alignment
      at = add_frame(at, 0, q0 + 76, 1000, 1, 1, PSH_ACK, 1, `MTOE_DROP_NONE, 0, 2) + 20;
    end
    play("trims and refusals");
    if (segments_good != 5)
      fail_check($sformatf("trims: %0d good segments, expected 5", segments_good));
    wnd_m[1] = 32'd65535;

    // DR-6: A delivered, B delivered from A's end before A's verdict, A fails
    new_phase();
    begin
      logic [31:0] q;
      q  = rcv_nxt_m[2];
      at = init_sessions(0, 3);
      at = add_frame(at, 2, q, 100, 0, 1, PSH_ACK, 1, `MTOE_DROP_NONE, 1, 1);
      at = add_frame(at, 2, q, 200, 0, 1, PSH_ACK, 1, `MTOE_DROP_NONE, 0, 1) + 30;
      // the prediction is back at q, so the next copy is delivered whole
      at = add_frame(at, 2, q, 200, 0, 1, PSH_ACK, 1, `MTOE_DROP_NONE, 0, 1) + 30;
    end
    play("stale prediction (DR-6)");
    if (segments_good != 1 || segments_bad != 2) fail_check("DR-6: expected bad, bad, good");

    // Parser drop after delivery: bad status at once, prediction restored
    new_phase();
    begin
      logic [31:0] q;
      q  = rcv_nxt_m[3];
      at = init_sessions(0, 4);
      at = add_frame(at, 3, q, 300, 0, 0, PSH_ACK, 1, `MTOE_DROP_TCP_CHECKSUM, 0, 2) + 1;
      at = add_frame(at, 3, q, 300, 0, 0, PSH_ACK, 1, `MTOE_DROP_NONE, 0, 1) + 30;
    end
    play("parser drop after delivery");
    if (segments_good != 1 || segments_bad != 1) fail_check("parser drop: expected bad then good");

    // Back-to-back minimum frames on one session, one frame per 8 cycles
    new_phase();
    begin
      logic [31:0] q;
      q  = rcv_nxt_m[0];
      at = init_sessions(0, 1);
      for (int i = 0; i < 400; i++) begin
        int n;
        n  = 1 + (i % 6);
        at = add_frame(at, 0, q, n, 0, 0, PSH_ACK, 1, `MTOE_DROP_NONE, 0, 1 + (i % 2));
        q += 32'(n);
      end
    end
    play("back-to-back minimum frames");
    if (segments_good != 400) fail_check("back-to-back: not every segment good");

    // Random mix: sessions, sizes, retransmissions, failures and drops, no gaps
    new_phase();
    begin
      logic [31:0] q[4];
      at = init_sessions(0, 4);
      for (int s = 0; s < 4; s++) q[s] = rcv_nxt_m[s];
      for (int i = 0; i < 3000; i++) begin
        int s;
        int n;
        int kind;
        bit fail;
        logic [31:0] seq;
        logic [4:0] reason;
        s = rnd(4);
        n = rnd(5) == 0 ? 0 : 1 + rnd(rnd(4) == 0 ? 400 : 24);
        kind = rnd(20);
        seq = q[s];
        if (kind == 0) seq = q[s] - 32'(rnd(40));
        else if (kind == 1) seq = q[s] + 32'(1 + rnd(40));
        reason = (rnd(30) == 0) ? `MTOE_DROP_TCP_CHECKSUM : `MTOE_DROP_NONE;
        fail = rnd(25) == 0;
        at = add_frame(at, s, seq, n, rnd(2) == 1, rnd(2) == 1, PSH_ACK, 1, reason, fail,
                       1 + rnd(2)) + (rnd(4) == 0 ? rnd(12) : 0);
        // the next frame follows on unless this one will not be accepted
        if (kind > 1 && reason == `MTOE_DROP_NONE && !fail) q[s] = seq + 32'(n);
        if (at > MAXC - 200) break;
      end
    end
    play("random mix");
    if (segments_good < 100) fail_check("random mix: too few good segments");

    // Verdicts later than the next header: younger segments keep the prediction
    new_phase();
    verdict_delay = SLOW_VERDICT_DELAY;
    begin
      logic [31:0] q;
      q  = rcv_nxt_m[0];
      at = init_sessions(0, 1);
      for (int i = 0; i < 300; i++) begin
        at = add_frame(at, 0, q, 1 + (i % 30), 0, i[0], PSH_ACK, 1, `MTOE_DROP_NONE, 0, 1);
        q += 32'(1 + (i % 30));
      end
    end
    play("slow verdicts");
    verdict_delay = VERDICT_DELAY;
    if (segments_good != 300) fail_check("slow verdicts: not every segment good");

    // Engine slower than usual: verdicts still line up
    new_phase();
    sev_random_stall = 1;
    begin
      logic [31:0] q;
      q  = rcv_nxt_m[1];
      at = init_sessions(0, 2);
      for (int i = 0; i < 200; i++) begin
        at = add_frame(at, 1, q, 20 + (i % 50), i[0], i[1], PSH_ACK, 1, `MTOE_DROP_NONE, 0, 1) + 6;
        q += 32'(20 + (i % 50));
      end
    end
    play("stalled engine");
    sev_random_stall = 0;
    if (segments_good != 200) fail_check("stalled engine: not every segment good");

    // Real engine: handshake through mtoe_rx_tcp, then back-to-back minimum frames
    new_phase();
    @(negedge clk);
    r_prm_valid = 1;
    r_prm_addr  = 6'h08;
    r_prm_data  = 32'h0020_05B4;
    @(negedge clk);
    r_prm_addr = 6'h09;
    r_prm_data = 32'd65535;
    @(negedge clk);
    r_prm_valid = 0;
    r_frame_snd_nxt[REAL_SESSION*32+:32] = REAL_ISS + 1;
    r_hev_data = REAL_ISS;
    r_hev_valid = 1;
    do @(negedge clk); while (!r_hev_ready);
    @(negedge clk);
    r_hev_valid = 0;
    repeat (10) @(negedge clk);
    rcv_nxt_m[REAL_SESSION] = REAL_IRS + 1;
    pub_nxt_m[REAL_SESSION] = REAL_IRS + 1;
    ack_fixed = 1;
    ack_value = REAL_ISS + 1;
    begin
      logic [31:0] q;
      at = add_frame(0, REAL_SESSION, REAL_IRS, 0, 0, 1, SYN_ACK, 1, `MTOE_DROP_NONE, 0, 1) + 12;
      q = REAL_IRS + 1;
      real_next = q;
      for (int i = 0; i < 400; i++) begin
        int n;
        n = 1 + (i % 6);
        real_frames.push_back(frames.size());
        at = add_frame(at, REAL_SESSION, q, n, i[1], i[2], PSH_ACK, 1, `MTOE_DROP_NONE, 0,
                       1 + (i % 2));
        q += 32'(n);
      end
    end
    ack_fixed = 0;
    play("real engine, back-to-back");
    $display("%-28s good %0d bad %0d max latency %0d", "  through mtoe_rx_tcp", real_good,
             real_bad, real_latency);
    if (real_good != 400 || real_bad != 0 || real_frames.size() != 0)
      fail_check("real engine: not every segment good");
    if (real_latency > LATENCY_LIMIT)
      fail_check($sformatf("real engine: latency %0d", real_latency));

    // Reset in the middle of a delivered segment
    new_phase();
    begin
      logic [31:0] q;
      q  = rcv_nxt_m[5];
      at = init_sessions(0, 6);
      at = add_frame(at, 5, q, 600, 0, 0, PSH_ACK, 1, `MTOE_DROP_NONE, 0, 1);
    end
    running = 1;
    base = cycle + 1;
    phase_tag++;
    saw_abort = 0;
    while (!(dut.open_reg && dut.open_dest_reg == 5)) @(posedge clk);
    repeat (10) @(posedge clk);
    @(negedge clk);
    rst = 1;
    #1;
    if (!(m_strat_tvalid && m_strat_tlast && m_strat_tkeep == 0 && !m_strat_tuser && m_strat_tdest == 5))
      fail_check("no bad status beat in the first reset cycle");
    else saw_abort = 1;
    @(negedge clk);
    if (m_strat_tvalid) fail_check("output valid in the second reset cycle");
    running = 0;
    repeat (3) @(posedge clk);
    model_reset();
    for (int s = 0; s < SESSIONS; s++) begin
      rcv_nxt_m[s] = 32'(7000 + s * 1000000);
      pub_nxt_m[s] = rcv_nxt_m[s];
    end
    @(negedge clk);
    rst = 0;
    $display("%-28s abort beat %0d", "reset mid-delivery", saw_abort);

    // First cycle after reset takes traffic
    new_phase();
    begin
      logic [31:0] q;
      q  = rcv_nxt_m[5];
      at = add_frame(0, 5, q, 0, 0, 0, ACK, 1, `MTOE_DROP_NONE, 0, 1) + 12;
      at = add_frame(at, 5, q, 64, 0, 0, PSH_ACK, 1, `MTOE_DROP_NONE, 0, 1) + 12;
    end
    play("after reset");
    if (segments_good != 1) fail_check("after reset: segment not delivered");

    if (errors == 0) $display("PASS rx_deliver (worst isolated latency %0d cycles)", lat_worst);
    else $display("FAIL rx_deliver: %0d errors", errors);
    $finish;
  end

endmodule
