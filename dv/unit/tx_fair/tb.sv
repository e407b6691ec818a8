// Transmit fairness and cut cases: controller, templates, frame engine and arbiter
`timescale 1ns / 1ps
`include "mtoe_defs.vh"

module tb;

  localparam int SESSIONS = `MTOE_SESSIONS;
  localparam int SESSION_W = 5;
  localparam int PAGE_W = 10;
  localparam int WATCHDOG = 3000000;
  localparam int ORDER_SESSIONS = 3;
  localparam int REQ = 3;
  localparam int USED_SESSIONS = 4;
  localparam int STARVE_LIMIT = `MTOE_STARVE_LIMIT;
  localparam int POISON_BEATS = `MTOE_CSUM_BEAT + 1;
  localparam int LOG_DEPTH = 8192;
  localparam int FRAME_TIMEOUT = 6000;
  localparam int LONG_TYPE = 3;
  localparam int SEED = 32'h5eed_0f41;

  // A control request starts counting as waiting two cycles after its strobe
  localparam int WAIT_SLACK = 2;

  localparam int KIND_ACK = 0;
  localparam int KIND_RTO = 1;
  localparam int KIND_FAST = 2;
  localparam int KINDS = 3;
  localparam int KIND_BOTH = 3;

  // Cycles either side of the point where the wait passes the limit, in
  // which a request may or may not be held
  localparam int HOLD_SLACK = 3;

  localparam int DRIVE_IDLE = 0;
  localparam int DRIVE_ALWAYS = 1;
  localparam int DRIVE_ONE = 2;

  // Clock, reset, cycle count
  logic clk = 1'b0;
  logic rst = 1'b1;
  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tx_fair: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Order channel
  logic s_start_valid = 0;
  logic s_start_ready;
  logic [SESSION_W-1:0] s_start_session = 0;
  logic [`MTOE_TYPE_W-1:0] s_start_type = 0;
  logic [`MTOE_DATA_W-1:0] s_order_tdata = 0;
  logic [`MTOE_KEEP_W-1:0] s_order_tkeep = 0;
  logic s_order_tvalid = 0;
  logic s_order_tready;
  logic s_order_tlast = 0;
  logic order_commit = 0;
  logic order_abort = 0;
  logic m_result_valid;
  logic [SESSION_W-1:0] m_result_session;
  logic [`MTOE_RESULT_W-1:0] m_result_code;
  logic [`MTOE_SEQ_W-1:0] m_result_seq;
  logic [SESSIONS*4-1:0] order_ready;

  // Parameters, templates, open
  logic [`MTOE_MAC_W-1:0] cfg_mac_addr = 48'h02_00_5E_10_20_30;
  logic prm_valid = 0;
  logic prm_ready;
  logic [SESSION_W-1:0] prm_session = 0;
  logic [`MTOE_PRM_ADDR_W-1:0] prm_addr = 0;
  logic [31:0] prm_data = 0;
  logic bld_valid = 0;
  logic bld_ready;
  logic [SESSION_W-1:0] bld_session = 0;
  logic bld_full = 0;
  logic bld_ts_ok = 0;
  logic bld_ws_ok = 0;
  logic bld_done;
  logic open_valid = 0;
  logic [SESSION_W-1:0] open_session = 0;
  logic [`MTOE_SEQ_W-1:0] open_isn = 0;

  // Internal transmit buses
  logic ord_req;
  logic [SESSION_W-1:0] ord_session;
  logic [`MTOE_TYPE_W-1:0] ord_type;
  logic [`MTOE_LEN_W-1:0] ord_len;
  logic ord_csum_req;
  logic ord_csum_go;
  logic ord_csum_poison;
  logic [`MTOE_CSUM_W-1:0] ord_psum;
  logic ord_rd_en;
  logic [`MTOE_BEAT_W-1:0] ord_rd_beat;
  logic [`MTOE_DATA_W-1:0] ord_rd_data;
  logic [`MTOE_SEQ_W-1:0] ord_ack;
  logic ord_done;
  logic arb_hold;
  logic cmt_valid;
  logic [SESSION_W-1:0] cmt_session;
  logic [`MTOE_SEQ_W-1:0] cmt_seq;
  logic [`MTOE_LEN_W-1:0] cmt_len;
  logic [`MTOE_CSUM_W-1:0] cmt_sum;
  logic [`MTOE_TYPE_W-1:0] cmt_type;
  logic [`MTOE_SEQ_W-1:0] cmt_ack;
  logic bw_valid;
  logic [`MTOE_DATA_W-1:0] bw_data;
  logic bw_last;
  logic spec_busy;
  logic [SESSION_W-1:0] spec_busy_session;
  logic [SESSIONS-1:0] wnd_blocked;
  logic exc_spec_valid;
  logic [`MTOE_EXC_W-1:0] exc_spec_data;

  logic tr_en;
  logic [SESSION_W-1:0] tr_session;
  logic [`MTOE_SLOT_W-1:0] tr_slot;
  logic [`MTOE_SLOT_WORD_W-1:0] tr_word;
  logic [`MTOE_DATA_W-1:0] tr_data;
  logic [SESSIONS-1:0] tr_vlan;
  logic [SESSIONS-1:0] tr_ts;
  logic [SESSIONS*`MTOE_WSCALE_W-1:0] tr_shift;
  logic [SESSIONS-1:0] tr_syn_ws;
  logic [SESSIONS-1:0] tr_syn_ts;

  logic ctl_valid = 0;
  logic [SESSION_W-1:0] ctl_session = 0;
  logic [`MTOE_CTL_W-1:0] ctl_kind = 0;
  logic [`MTOE_SEQ_W-1:0] ctl_seq = 0;
  logic rtx_valid = 0;
  logic [SESSION_W-1:0] rtx_session = 0;
  logic [`MTOE_RTX_W-1:0] rtx_kind = 0;
  logic [`MTOE_SEQ_W-1:0] rtx_una = 0;

  logic rr_req_valid;
  logic rr_req_ready;
  logic [SESSION_W-1:0] rr_req_session;
  logic [`MTOE_SEQ_W-1:0] rr_req_una;
  logic rr_desc_valid = 0;
  logic rr_desc_found = 0;
  logic [`MTOE_SEQ_W-1:0] rr_desc_seq = 0;
  logic [`MTOE_LEN_W-1:0] rr_desc_len = 0;
  logic [`MTOE_CSUM_W-1:0] rr_desc_sum = 0;
  logic [`MTOE_TYPE_W-1:0] rr_desc_type = 0;
  logic rr_data_valid;
  logic rr_data_ready;
  logic [`MTOE_DATA_W-1:0] rr_data;
  logic rr_done;

  logic fs_valid;
  logic fs_ready;
  logic [SESSION_W-1:0] fs_session;
  logic [`MTOE_STX_W-1:0] fs_kind;
  logic [`MTOE_FLAGS_W-1:0] fs_flags;
  logic [`MTOE_SLOT_W-1:0] fs_slot;
  logic [`MTOE_SEQ_W-1:0] fs_seq;
  logic [`MTOE_LEN_W-1:0] fs_len;
  logic [`MTOE_CSUM_W-1:0] fs_sum;
  logic fs_cut;
  logic fs_cuttable;
  logic fs_rr_release;
  logic rr_drop;
  logic fs_end_valid;
  logic [SESSION_W-1:0] fs_end_session;
  logic [`MTOE_STX_W-1:0] fs_end_kind;
  logic fs_end_cut;
  logic fs_end_poison;
  logic fs_end_sent;
  logic txs_valid;
  logic [SESSION_W-1:0] txs_session;
  logic [`MTOE_STX_W-1:0] txs_kind;

  // MAC transmit
  logic [`MTOE_DATA_W-1:0] tdata;
  logic [`MTOE_KEEP_W-1:0] tkeep;
  logic tvalid;
  logic tready = 0;
  logic tlast;
  logic tuser;

  // Published state driven by the testbench
  logic [`MTOE_STATE_W-1:0] st_state[SESSIONS];
  logic [31:0] st_rcv_nxt[SESSIONS];
  logic [31:0] st_rcv_lim[SESSIONS];
  logic [31:0] st_ts_recent[SESSIONS];
  logic [31:0] st_snd_una[SESSIONS];
  logic [31:0] st_snd_lim[SESSIONS];
  logic [SESSIONS-1:0] tmpl_ready = '0;
  logic [`MTOE_TS_W-1:0] ts_now = 32'h2000_0100;

  logic [SESSIONS*`MTOE_STATE_W-1:0] tcp_state;
  logic [SESSIONS*32-1:0] tcp_rcv_nxt;
  logic [SESSIONS*32-1:0] tcp_rcv_lim;
  logic [SESSIONS*32-1:0] tcp_ts_recent;

  // TS.Recent read port of the session engine, one cycle after the read
  wire ts_rd_valid;
  wire [SESSION_W-1:0] ts_rd_session;
  logic [31:0] ts_rd_data;

  always @(posedge clk) if (ts_rd_valid) ts_rd_data <= tcp_ts_recent[ts_rd_session*32+:32];

  logic [SESSIONS*32-1:0] tcp_snd_una;
  logic [SESSIONS*32-1:0] tcp_snd_lim;
  logic [SESSIONS*32-1:0] frame_snd_nxt;

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      tcp_state[s*`MTOE_STATE_W+:`MTOE_STATE_W] = st_state[s];
      tcp_rcv_nxt[s*32+:32] = st_rcv_nxt[s];
      tcp_rcv_lim[s*32+:32] = st_rcv_lim[s];
      tcp_ts_recent[s*32+:32] = st_ts_recent[s];
      tcp_snd_una[s*32+:32] = st_snd_una[s];
      tcp_snd_lim[s*32+:32] = st_snd_lim[s];
    end
  end

  // Units under test
  mtoe_tx_spec #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W),
      .PAGE_W   (PAGE_W)
  ) u_tx_spec (
      .clk              (clk),
      .rst              (rst),
      .s_start_valid    (s_start_valid),
      .s_start_ready    (s_start_ready),
      .s_start_session  (s_start_session),
      .s_start_type     (s_start_type),
      .s_order_tdata    (s_order_tdata),
      .s_order_tkeep    (s_order_tkeep),
      .s_order_tvalid   (s_order_tvalid),
      .s_order_tready   (s_order_tready),
      .s_order_tlast    (s_order_tlast),
      .s_late_valid     (1'b0),
      .s_late_beat      ({`MTOE_BEAT_W{1'b0}}),
      .s_late_mask      ({`MTOE_KEEP_W{1'b0}}),
      .s_late_data      ({`MTOE_DATA_W{1'b0}}),
      .order_commit     (order_commit),
      .order_abort      (order_abort),
      .m_result_valid   (m_result_valid),
      .m_result_session (m_result_session),
      .m_result_code    (m_result_code),
      .m_result_seq     (m_result_seq),
      .order_ready      (order_ready),
      .prm_valid        (prm_valid && prm_ready),
      .prm_session      (prm_session),
      .prm_addr         (prm_addr),
      .prm_data         (prm_data),
      .tcp_state        (tcp_state),
      .tcp_snd_lim      (tcp_snd_lim),
      .frame_snd_nxt    (frame_snd_nxt),
      .tmpl_ready       (tmpl_ready),
      .conn_closing     ({SESSIONS{1'b0}}),
      .buf_pages_used   ({(SESSIONS * `MTOE_PAGE_CNT_W) {1'b0}}),
      .buf_free_pages   (11'd1024),
      .buf_rsv_ready    (1'b1),
      .ord_req          (ord_req),
      .ord_session      (ord_session),
      .ord_type         (ord_type),
      .ord_len          (ord_len),
      .ord_csum_req     (ord_csum_req),
      .ord_csum_go      (ord_csum_go),
      .ord_csum_poison  (ord_csum_poison),
      .ord_psum         (ord_psum),
      .ord_rd_en        (ord_rd_en),
      .ord_rd_beat      (ord_rd_beat),
      .ord_rd_data      (ord_rd_data),
      .ord_ack          (ord_ack),
      .ord_done         (ord_done),
      .arb_hold         (arb_hold),
      .cmt_valid        (cmt_valid),
      .cmt_session      (cmt_session),
      .cmt_seq          (cmt_seq),
      .cmt_len          (cmt_len),
      .cmt_sum          (cmt_sum),
      .cmt_type         (cmt_type),
      .cmt_ack          (cmt_ack),
      .bw_valid         (bw_valid),
      .bw_data          (bw_data),
      .bw_last          (bw_last),
      .spec_busy        (spec_busy),
      .spec_busy_session(spec_busy_session),
      .wnd_blocked      (wnd_blocked),
      .exc_spec_valid   (exc_spec_valid),
      .exc_spec_data    (exc_spec_data)
  );

  mtoe_tx_tmpl #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_tx_tmpl (
      .clk         (clk),
      .rst         (rst),
      .cfg_mac_addr(cfg_mac_addr),
      .prm_valid   (prm_valid),
      .prm_ready   (prm_ready),
      .prm_session (prm_session),
      .prm_addr    (prm_addr),
      .prm_data    (prm_data),
      .rst_unbuilt ('0),
      .bld_valid   (bld_valid),
      .bld_ready   (bld_ready),
      .bld_session (bld_session),
      .bld_full    (bld_full),
      .bld_ts_ok   (bld_ts_ok),
      .bld_ws_ok   (bld_ws_ok),
      .bld_done    (bld_done),
      .tr_en       (tr_en),
      .tr_session  (tr_session),
      .tr_slot     (tr_slot),
      .tr_word     (tr_word),
      .tr_data     (tr_data),
      .tr_vlan     (tr_vlan),
      .tr_ts       (tr_ts),
      .tr_shift    (tr_shift),
      .tr_syn_ws   (tr_syn_ws),
      .tr_syn_ts   (tr_syn_ts)
  );

  mtoe_tx_arb #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_tx_arb (
      .clk           (clk),
      .rst           (rst),
      .ord_req       (ord_req),
      .ctl_valid     (ctl_valid),
      .ctl_session   (ctl_session),
      .ctl_kind      (ctl_kind),
      .ctl_seq       (ctl_seq),
      .rtx_valid     (rtx_valid),
      .rtx_session   (rtx_session),
      .rtx_kind      (rtx_kind),
      .rtx_una       (rtx_una),
      .tmpl_ready    (tmpl_ready),
      .synack_ready  ({SESSIONS{1'b0}}),
      .tmpl_building ({SESSIONS{1'b0}}),
      .tcp_state     (tcp_state),
      .tcp_snd_una   (tcp_snd_una),
      .rr_req_valid  (rr_req_valid),
      .rr_req_ready  (rr_req_ready),
      .rr_req_session(rr_req_session),
      .rr_req_una    (rr_req_una),
      .rr_desc_valid (rr_desc_valid),
      .rr_desc_found (rr_desc_found),
      .rr_desc_seq   (rr_desc_seq),
      .rr_desc_len   (rr_desc_len),
      .rr_desc_sum   (rr_desc_sum),
      .rr_desc_type  (rr_desc_type),
      .fs_valid      (fs_valid),
      .fs_ready      (fs_ready),
      .fs_session    (fs_session),
      .fs_kind       (fs_kind),
      .fs_flags      (fs_flags),
      .fs_slot       (fs_slot),
      .fs_seq        (fs_seq),
      .fs_len        (fs_len),
      .fs_sum        (fs_sum),
      .fs_cut        (fs_cut),
      .fs_cuttable   (fs_cuttable),
      .fs_rr_release (fs_rr_release),
      .rr_drop       (rr_drop),
      .fs_end_valid  (fs_end_valid),
      .fs_end_session(fs_end_session),
      .fs_end_kind   (fs_end_kind),
      .fs_end_cut    (fs_end_cut),
      .fs_end_poison (fs_end_poison),
      .fs_end_sent   (fs_end_sent),
      .txs_valid     (txs_valid),
      .txs_session   (txs_session),
      .txs_kind      (txs_kind),
      .arb_hold      (arb_hold),
      .rst_owed      ()
  );

  mtoe_tx_frame #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_tx_frame (
      .clk            (clk),
      .rst            (rst),
      .m_mac_tx_tdata (tdata),
      .m_mac_tx_tkeep (tkeep),
      .m_mac_tx_tvalid(tvalid),
      .m_mac_tx_tready(tready),
      .m_mac_tx_tlast (tlast),
      .m_mac_tx_tuser (tuser),
      .ord_req        (ord_req),
      .ord_session    (ord_session),
      .ord_type       (ord_type),
      .ord_len        (ord_len),
      .ord_csum_req   (ord_csum_req),
      .ord_csum_go    (ord_csum_go),
      .ord_csum_poison(ord_csum_poison),
      .ord_psum       (ord_psum),
      .ord_rd_en      (ord_rd_en),
      .ord_rd_beat    (ord_rd_beat),
      .ord_rd_data    (ord_rd_data),
      .ord_ack        (ord_ack),
      .ord_done       (ord_done),
      .cmt_valid      (cmt_valid),
      .cmt_session    (cmt_session),
      .cmt_len        (cmt_len),
      .open_valid     (open_valid),
      .open_session   (open_session),
      .open_isn       (open_isn),
      .fs_valid       (fs_valid),
      .fs_ready       (fs_ready),
      .fs_session     (fs_session),
      .fs_kind        (fs_kind),
      .fs_flags       (fs_flags),
      .fs_slot        (fs_slot),
      .fs_seq         (fs_seq),
      .fs_len         (fs_len),
      .fs_sum         (fs_sum),
      .fs_cut         (fs_cut),
      .fs_cuttable    (fs_cuttable),
      .fs_rr_release  (fs_rr_release),
      .fs_end_valid   (fs_end_valid),
      .fs_end_session (fs_end_session),
      .fs_end_kind    (fs_end_kind),
      .fs_end_cut     (fs_end_cut),
      .fs_end_poison  (fs_end_poison),
      .fs_end_sent    (fs_end_sent),
      .rr_data_valid  (rr_data_valid),
      .rr_data_ready  (rr_data_ready),
      .rr_data        (rr_data),
      .rr_done        (rr_done),
      .tr_en          (tr_en),
      .tr_session     (tr_session),
      .tr_slot        (tr_slot),
      .tr_word        (tr_word),
      .tr_data        (tr_data),
      .tr_vlan        (tr_vlan),
      .tr_ts          (tr_ts),
      .tr_shift       (tr_shift),
      .tr_syn_ws      (tr_syn_ws),
      .tr_syn_ts      (tr_syn_ts),
      .synack_ready   ({SESSIONS{1'b0}}),
      .tcp_rcv_nxt    (tcp_rcv_nxt),
      .tcp_rcv_lim    (tcp_rcv_lim),
      .ts_rd_valid    (ts_rd_valid),
      .ts_rd_session  (ts_rd_session),
      .ts_rd_data     (ts_rd_data),
      .tcp_snd_una    (tcp_snd_una),
      .ts_now         (ts_now),
      .frame_snd_nxt  (frame_snd_nxt)
  );

  // What the frame engine owns, as the testbench expects it
  logic [31:0] m_snd_nxt[SESSIONS];
  logic [15:0] m_ip_id  [SESSIONS];
  logic [ 3:0] m_shift  [SESSIONS];

  `include "mtoe_tb_pace.svh"
  `include "mtoe_tb_frame.svh"

  task automatic error(input string msg);
    errors++;
    if (errors <= 60) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // Order and request frames of an established session
  function automatic bytes_t session_frame(int s, logic [7:0] flags, logic [31:0] seq,
                                           logic [15:0] ip_id, input bytes_t pay);
    return build_frame(
        s,
        0,
        flags,
        seq,
        st_rcv_nxt[s],
        window_of(
            s, 0
        ),
        ip_id,
        p_req_ts[s],
        ts_now,
        st_ts_recent[s],
        pay
    );
  endfunction

  // 10 Gb/s MAC
  int mac_phase = 0;

  always @(negedge clk) begin
    automatic longint c = cycle + mac_phase;
    tready <= pace(c + 1);
  end

  // Strategy orders
  class Order;
    int session;
    int type_index;
    int len;
    int beats;
    bit commit;
    int strobe_at;
    int gap;
    bit framed;
    bytes_t pay;
    longint start;
    logic [31:0] seq;
  endclass

  // Frames seen on the MAC
  class WireFrame;
    int session;
    int kind;
    longint first;
    longint last;
    longint taken[$];
    bit user;
    int beats;
    bytes_t data;
    Order order;
  endclass

  WireFrame wire_log[$];
  WireFrame wire_cur;
  bit wire_on = 0;
  bit ready_log[LOG_DEPTH];
  bit valid_log[LOG_DEPTH];

  Order frame_q[$];
  Order result_q[$];
  int drive_mode = DRIVE_IDLE;
  bit drive_kick = 0;
  int start_gap = 0;
  int ready_streak = 0;
  int long_percent = 0;
  int only_session = -1;
  int only_type = -1;
  bit long_short = 0;
  bit next_short = 0;
  int abort_percent = 70;
  Order drive_order;
  bit drive_started = 0;
  int drive_sent = 0;
  longint last_start = 0;
  int orders_started = 0;
  int orders_sent = 0;
  int orders_aborted = 0;

  // Request frames, compared against what the scenario asked for
  int req_kind = KIND_ACK;
  int req_good = 0;
  int req_cut = 0;

  function automatic int session_of(input logic [`MTOE_DATA_W-1:0] beat);
    logic [47:0] dst;
    for (int i = 0; i < 6; i++) dst[(5-i)*8+:8] = beat[i*8+:8];
    for (int s = 0; s < USED_SESSIONS; s++) if (p_mac[s] == dst) return s;
    return -1;
  endfunction

  function automatic Order new_order();
    Order o = new();
    o.session = (only_session >= 0) ? only_session : $urandom_range(0, ORDER_SESSIONS - 1);
    o.type_index = ($urandom_range(0, 99) < long_percent) ? LONG_TYPE : $urandom_range(0, 2);
    if (only_type >= 0) o.type_index = only_type;
    if (long_short) begin
      o.type_index = next_short ? 0 : LONG_TYPE;
      next_short   = !next_short;
    end
    o.len = p_len[o.session][o.type_index];
    o.beats = (o.len + 7) / 8;
    o.commit = $urandom_range(0, 99) >= abort_percent;
    o.strobe_at = $urandom_range(1, 3);
    o.gap = (start_gap > 0) ? $urandom_range(0, start_gap) : 0;
    // an abort sampled before a delayed launch cancels the frame
    o.framed = o.commit || (o.beats <= `MTOE_FIT_BEATS) || (o.strobe_at >= o.beats - `MTOE_FIT_BEATS);
    for (int i = 0; i < o.len; i++) o.pay.push_back(8'($urandom));
    return o;
  endfunction

  function automatic logic [`MTOE_DATA_W-1:0] order_beat(Order o, int beat);
    logic [`MTOE_DATA_W-1:0] d = '0;
    for (int k = 0; k < 8; k++) if (beat * 8 + k < o.len) d[k*8+:8] = o.pay[beat*8+k];
    return d;
  endfunction

  function automatic logic [`MTOE_KEEP_W-1:0] order_keep(Order o, int beat);
    int left = o.len - beat * 8;
    return (left >= 8) ? 8'hFF : 8'((1 << left) - 1);
  endfunction

  // Order frame: committed ones whole, aborted ones end poisoned on beat 6
  task automatic check_order_frame(WireFrame f);
    Order   o;
    bytes_t exp;
    checks++;
    if (frame_q.size() == 0) begin
      error($sformatf("order frame of session %0d with no order started", f.session));
      return;
    end
    o = frame_q.pop_front();
    f.order = o;
    if (o.session != f.session) begin
      error($sformatf("order frame of session %0d, expected session %0d", f.session, o.session));
      return;
    end
    exp = session_frame(o.session, 8'h18, o.seq, m_ip_id[o.session], o.pay);
    if (o.commit) begin
      if (f.user) error("committed order frame ended with tuser");
      if (f.data.size() != exp.size())
        error($sformatf("order frame of %0d bytes, expected %0d", f.data.size(), exp.size()));
      for (int i = 0; i < exp.size() && i < f.data.size(); i++) begin
        if (f.data[i] !== exp[i]) begin
          error($sformatf("order byte %0d is %02x, expected %02x", i, f.data[i], exp[i]));
          break;
        end
      end
      m_snd_nxt[o.session] += o.len;
      m_ip_id[o.session]++;
    end else begin
      if (!f.user || f.beats != POISON_BEATS)
        error($sformatf("aborted order frame: tuser %0b, %0d beats", f.user, f.beats));
      for (int i = 0; i < (POISON_BEATS - 1) * 8 && i < f.data.size(); i++) begin
        if (f.data[i] !== exp[i]) begin
          error($sformatf("aborted order byte %0d is %02x, expected %02x", i, f.data[i], exp[i]));
          break;
        end
      end
    end
  endtask

  function automatic bit prefix_match(WireFrame f, input bytes_t exp);
    for (int i = 0; i < (f.beats - 1) * 8 && i < exp.size(); i++)
    if (f.data[i] !== exp[i]) return 0;
    return 1;
  endfunction

  // Request frame: whole if good, a matching prefix if cut. With an ACK and
  // a retransmission both asked for, the length tells a whole frame.
  task automatic check_req_frame(WireFrame f);
    bytes_t none;
    bytes_t exp;
    bytes_t exp_ack;
    checks++;
    exp_ack = session_frame(REQ, 8'h10, m_snd_nxt[REQ], m_ip_id[REQ], none);
    exp = session_frame(REQ, 8'h18, b_seq[REQ], m_ip_id[REQ], b_pay[REQ]);
    f.kind = KIND_RTO;
    if (req_kind == KIND_ACK || (req_kind == KIND_BOTH && (f.user ? prefix_match(
            f, exp_ack
        ) : f.data.size() == exp_ack.size()))) begin
      exp = exp_ack;
      f.kind = KIND_ACK;
    end
    if (f.user) begin
      req_cut++;
      if (f.beats > (exp.size() + 7) / 8) error("cut request frame longer than the frame");
      for (int i = 0; i < (f.beats - 1) * 8 && i < exp.size(); i++) begin
        if (f.data[i] !== exp[i]) begin
          error($sformatf("cut request byte %0d is %02x, expected %02x", i, f.data[i], exp[i]));
          break;
        end
      end
    end else begin
      req_good++;
      if (f.data.size() != exp.size())
        error($sformatf("request frame of %0d bytes, expected %0d", f.data.size(), exp.size()));
      for (int i = 0; i < exp.size() && i < f.data.size(); i++) begin
        if (f.data[i] !== exp[i]) begin
          error($sformatf("request byte %0d is %02x, expected %02x", i, f.data[i], exp[i]));
          break;
        end
      end
      m_ip_id[REQ]++;
    end
  endtask

  task automatic finish_frame(WireFrame f);
    if (f.session >= 0 && f.session < ORDER_SESSIONS) check_order_frame(f);
    else if (f.session == REQ) check_req_frame(f);
    else error("frame for an unknown destination");
    wire_log.push_back(f);
  endtask

  // Strategy: handshakes of the cycle that ends at this edge
  task automatic strategy_sample();
    ready_streak = s_start_ready ? ready_streak + 1 : 0;
    if (drive_order == null) return;
    if (s_start_valid && s_start_ready && !drive_started) begin
      drive_started = 1;
      drive_order.start = cycle;
      drive_order.seq = m_snd_nxt[drive_order.session];
      last_start = cycle;
      orders_started++;
      result_q.push_back(drive_order);
      if (drive_order.framed) frame_q.push_back(drive_order);
    end
    if (s_order_tvalid && s_order_tready) drive_sent++;
  endtask

  // Strategy: inputs of the next cycle. A new start is offered as soon as
  // the previous packet and strobe are done.
  task automatic strategy_drive();
    int next;
    if (drive_order != null && drive_started && drive_sent == drive_order.beats &&
        cycle >= drive_order.start + drive_order.strobe_at)
      drive_order = null;
    if (drive_order == null && (drive_mode == DRIVE_ALWAYS || drive_kick)) begin
      drive_order = new_order();
      drive_started = 0;
      drive_sent = 0;
      drive_kick = 0;
    end
    if (drive_order == null) begin
      s_start_valid  <= 1'b0;
      s_order_tvalid <= 1'b0;
      s_order_tlast  <= 1'b0;
      order_commit   <= 1'b0;
      order_abort    <= 1'b0;
      return;
    end
    next = drive_started ? int'(cycle + 1 - drive_order.start) : 0;
    s_start_valid <= !drive_started && ready_streak >= drive_order.gap;
    s_start_session <= SESSION_W'(drive_order.session);
    s_start_type <= `MTOE_TYPE_W'(drive_order.type_index);
    s_order_tvalid <= drive_sent < drive_order.beats;
    s_order_tdata <= order_beat(drive_order, drive_sent);
    s_order_tkeep <= order_keep(drive_order, drive_sent);
    s_order_tlast <= drive_sent == drive_order.beats - 1;
    order_commit <= drive_started && next == drive_order.strobe_at && drive_order.commit;
    order_abort <= drive_started && next == drive_order.strobe_at && !drive_order.commit;
  endtask

  task automatic check_result();
    Order o;
    int   code;
    if (!m_result_valid) return;
    checks++;
    if (result_q.size() == 0) begin
      error("result with no order started");
      return;
    end
    o = result_q.pop_front();
    code = o.commit ? `MTOE_RES_SENT : `MTOE_RES_ABORTED;
    if (m_result_session != o.session || m_result_code != code || m_result_seq != o.seq)
      error($sformatf(
            "result s%0d code %0d seq %08x, expected s%0d code %0d seq %08x",
            m_result_session,
            m_result_code,
            m_result_seq,
            o.session,
            code,
            o.seq
            ));
    if (o.commit) orders_sent++;
    else orders_aborted++;
  endtask

  task automatic mac_monitor();
    ready_log[cycle%LOG_DEPTH] = s_start_ready;
    valid_log[cycle%LOG_DEPTH] = s_start_valid;
    if (tvalid && !wire_on) begin
      wire_on = 1;
      wire_cur = new();
      wire_cur.first = cycle;
      wire_cur.session = session_of(tdata);
    end
    if (tvalid && tready) begin
      for (int k = 0; k < 8; k++) if (tkeep[k]) wire_cur.data.push_back(tdata[k*8+:8]);
      wire_cur.beats++;
      wire_cur.taken.push_back(cycle);
      if (tlast) begin
        wire_cur.last = cycle;
        wire_cur.user = tuser;
        finish_frame(wire_cur);
        wire_on = 0;
      end
    end
  endtask

  // A request granted and withdrawn before its first beat reached the MAC
  // shows only at the arbiter, so it is counted there for the report.
  int attempts_req = 0;
  int withdrawn_req = 0;

  // +trace=N prints 60 cycles of handshakes from cycle N
  longint trace_from = 0;
  initial void'($value$plusargs("trace=%d", trace_from));

  always @(posedge clk) begin
    if (trace_from > 0 && cycle >= trace_from && cycle < trace_from + 60)
      $display(
          "%0d sv%0b sr%0b req%0b done%0b hold%0b fv%0b fr%0b fk%0d cuttable%0b end%0b/%0b mv%0b mr%0b ml%0b mu%0b",
          cycle,
          s_start_valid,
          s_start_ready,
          ord_req,
          ord_done,
          arb_hold,
          fs_valid,
          fs_ready,
          fs_kind,
          fs_cuttable,
          fs_end_valid,
          fs_end_cut,
          tvalid,
          tready,
          tlast,
          tuser
      );
    if (rst) begin
      wire_on = 0;
      drive_order = null;
    end else begin
      strategy_sample();
      mac_monitor();
      check_result();
      strategy_drive();
      if (fs_end_valid && fs_end_session == REQ) attempts_req++;
      if (fs_end_valid && fs_end_session == REQ && fs_end_cut && !fs_end_sent) withdrawn_req++;
    end
  end

  // Stimulus helpers
  task automatic request(int kind);
    req_kind = kind;
    if (kind == KIND_ACK) begin
      ctl_valid   = 1;
      ctl_session = SESSION_W'(REQ);
      ctl_kind    = `MTOE_CTL_ACK;
      ctl_seq     = 0;
    end else begin
      rtx_valid   = 1;
      rtx_session = SESSION_W'(REQ);
      rtx_kind    = (kind == KIND_FAST) ? `MTOE_RTX_FAST : `MTOE_RTX_RTO;
      rtx_una     = st_snd_una[REQ];
    end
    @(negedge clk);
    ctl_valid = 0;
    rtx_valid = 0;
  endtask

  task automatic prefetch();
    rtx_valid   = 1;
    rtx_session = SESSION_W'(REQ);
    rtx_kind    = `MTOE_RTX_PREFETCH;
    rtx_una     = st_snd_una[REQ];
    @(negedge clk);
    rtx_valid = 0;
  endtask

  // Index of the next request frame in the log from a given entry
  task automatic wait_req_frame(input int from, input bit uncut, output int index);
    longint begun = cycle;
    index = -1;
    while (index < 0) begin
      for (int i = from; i < wire_log.size(); i++) begin
        if (wire_log[i].session == REQ && (!uncut || !wire_log[i].user)) begin
          index = i;
          break;
        end
      end
      if (index < 0) begin
        if (cycle - begun > FRAME_TIMEOUT) begin
          error("request frame never sent");
          return;
        end
        @(negedge clk);
      end
    end
  endtask

  task automatic wait_log(input int count);
    longint begun = cycle;
    while (wire_log.size() < count) begin
      if (cycle - begun > FRAME_TIMEOUT) begin
        error("expected frame never ended");
        return;
      end
      @(negedge clk);
    end
  endtask

  // The beat 0 of an order frame has just been presented, of a 1,024-byte
  // order if asked for
  task automatic wait_order_beat0(input bit long_only = 0);
    longint begun = cycle;
    do begin
      @(negedge clk);
      if (cycle - begun > FRAME_TIMEOUT) begin
        error("no order frame started");
        return;
      end
    end while (!(wire_on && wire_cur.first == cycle - 1 && wire_cur.session >= 0 &&
                 wire_cur.session < ORDER_SESSIONS && frame_q.size() > 0 &&
                 (!long_only || frame_q[0].len == p_len[0][LONG_TYPE])));
  endtask

  task automatic dump_log(input int from, input int upto, input longint asked);
    for (int i = from; i <= upto && i < wire_log.size(); i++)
      $display(
          "  frame %0d: session %0d beat 0 at +%0d, tlast at +%0d, tuser %0b, start at +%0d",
          i,
          wire_log[i].session,
          wire_log[i].first - asked,
          wire_log[i].last - asked,
          wire_log[i].user,
          wire_log[i].order != null ? wire_log[i].order.start - asked : 0
      );
  endtask

  // No order, no frame and no request left
  task automatic quiesce();
    drive_mode = DRIVE_IDLE;
    while (drive_order != null || wire_on || result_q.size() != 0 || frame_q.size() != 0 ||
           spec_busy)
      @(negedge clk);
    tick(40);
  endtask

  // Figures
  int fair_runs[2];
  int fair_min [2];
  int fair_max [2];
  int fair_ready_min = 1 << 30, fair_ready_max = -(1 << 30);
  int wait_runs[KINDS];
  int wait_max[KINDS];
  int wait_orders_max[KINDS];
  int wait_starved[KINDS];
  int past_limit[KINDS];
  int cut_runs[KINDS];
  int wire_min[KINDS];
  int wire_max[KINDS];
  longint wire_sum[KINDS];
  int wire_count[KINDS];
  int behind_min[KINDS];
  int again_runs[KINDS];
  int again_min[KINDS];
  int again_max[KINDS];
  int retry_wait_max[KINDS];
  int long_runs[KINDS];
  int long_min[KINDS];
  int long_max[KINDS];
  int behind_max[KINDS];
  int idle_runs = 0;

  function automatic string kind_name(int kind);
    case (kind)
      KIND_ACK: return "control (ACK)";
      KIND_RTO: return "RTO retransmission";
      default:  return "fast retransmission";
    endcase
  endfunction

  // 1. A fast retransmission behind a continuous order stream goes right
  // after the order frame in flight, and is not cut. It is asked for early in
  // that frame, or while its last beat is on the wire so that the buffer read
  // is still running after the tlast and only the start hold keeps the next
  // order back.
  task automatic fast_behind_orders(int run);
    int fi;
    int ri;
    longint tlast_at;
    longint rtx_at;
    longint ready_at;
    bit pre = run % 2;
    bit late = (run / 2) % 2;
    mac_phase = run % PACE_PERIOD;
    long_percent = 0;
    abort_percent = 70;
    drive_mode = DRIVE_ALWAYS;
    wait_order_beat0();
    fi = wire_log.size();
    if (pre) prefetch();
    if (late) while (!(tvalid && tlast)) @(negedge clk);
    else tick($urandom_range(0, 6));
    request(KIND_FAST);
    wait_req_frame(fi, 0, ri);
    if (ri < 0) return;
    fair_runs[late]++;
    checks++;
    tlast_at = wire_log[fi].last;
    rtx_at   = wire_log[ri].first;
    if (wire_log[fi].session == REQ) error("fast retransmission cut into the order frame");
    if (ri != fi + 1)
      error($sformatf(
            "run %0d: %0d order frame(s) went ahead of the fast retransmission", run, ri - fi - 1));
    if (wire_log[ri].user) error($sformatf("run %0d: fast retransmission was cut", run));

    // Order start stays low from the order's tlast until the retransmission is granted
    ready_at = -1;
    for (longint c = tlast_at + 1; c < rtx_at && ready_at < 0; c++)
      if (ready_log[c%LOG_DEPTH]) ready_at = c;
    if (ready_at >= 0 && ready_at < rtx_at - 1)
      error($sformatf(
            "run %0d: order start ready %0d cycles after the tlast, retransmission at +%0d",
            run,
            ready_at - tlast_at,
            rtx_at - tlast_at
            ));
    if (rtx_at - tlast_at < fair_min[late]) fair_min[late] = int'(rtx_at - tlast_at);
    if (rtx_at - tlast_at > fair_max[late]) fair_max[late] = int'(rtx_at - tlast_at);
    if (ready_at >= 0) begin
      if (ready_at - rtx_at < fair_ready_min) fair_ready_min = int'(ready_at - rtx_at);
      if (ready_at - rtx_at > fair_ready_max) fair_ready_max = int'(ready_at - rtx_at);
    end

    // Whatever order was taken meanwhile waits behind the retransmission
    wait_log(ri + 2);
    if (wire_log.size() > ri + 1 && wire_log[ri+1].session == REQ)
      error("retransmission sent twice");
  endtask

  // 2. An RTO retransmission or an ACK waits at most the starvation limit
  // plus one order frame. When the order frame in flight outlasts the limit,
  // the request is the next frame. Otherwise it can be granted as an ordinary
  // frame just short of the limit and cut by the next start, and then at most
  // that one order started past the limit goes ahead of it. Starts are what
  // count, because a long order's frame reaches the wire only when its
  // payload can catch up.
  task automatic wait_behind_orders(int run, int kind);
    int fi;
    int ri;
    int ahead = 0;
    int late_starts;
    int errors_then = errors;
    longint asked;
    bit starve = (run % 3 == 2);
    mac_phase = (run * 7) % PACE_PERIOD;
    long_percent = (run % 3 == 0) ? 0 : (run % 3 == 1) ? 30 : 100;
    abort_percent = starve ? 0 : 70;
    only_session = starve ? 0 : -1;
    drive_mode = DRIVE_ALWAYS;
    wait_order_beat0();
    // a 1,024-byte order frame outlasts the limit
    if (starve) wait_order_beat0(1);
    fi = wire_log.size();
    tick($urandom_range(0, starve ? 20 : 40));
    asked = cycle;
    request(kind);
    wait_req_frame(fi, 1, ri);
    if (ri < 0) return;
    wait_runs[kind]++;
    checks++;
    late_starts = 0;
    for (int i = fi; i < ri; i++) begin
      if (wire_log[i].session == REQ) continue;
      if (wire_log[i].first > asked) ahead++;
      if (wire_log[i].order != null && wire_log[i].order.start > asked + STARVE_LIMIT + WAIT_SLACK)
        late_starts++;
    end
    if (wire_log[fi].last >= asked + STARVE_LIMIT + WAIT_SLACK) begin
      past_limit[kind]++;
      if (ri != fi + 1)
        error($sformatf(
              "run %0d %s: waited past the limit in the order frame, but was not the next frame",
              run,
              kind_name(
                  kind
              )
              ));
    end else if (late_starts > 1) begin
      error($sformatf(
            "run %0d %s: %0d orders started past the limit went ahead of it",
            run,
            kind_name(
                kind
            ),
            late_starts
            ));
    end
    if (wire_log[ri].first - asked > STARVE_LIMIT) wait_starved[kind]++;
    if (wire_log[ri].first - asked > wait_max[kind])
      wait_max[kind] = int'(wire_log[ri].first - asked);
    if (ahead > wait_orders_max[kind]) wait_orders_max[kind] = ahead;
    if (errors != errors_then) dump_log(fi, ri, asked);
    only_session = -1;
  endtask

  // A launch in cycle t puts the cut beat right behind the beat on the wire
  // in t: next if that beat is taken in t, else after it
  function automatic bit cut_placed(WireFrame f, longint t);
    int taken_before = 0;
    bit taken_then = 0;
    foreach (f.taken[i]) begin
      if (f.taken[i] <= t) taken_before++;
      if (f.taken[i] == t) taken_then = 1;
    end
    return f.beats == taken_before + (taken_then ? 1 : 2);
  endfunction

  // 3 and 4. A request in flight cut by an order launch, the order's beat 0
  // right after the cut beat. The retry of an ACK or RTO retransmission is
  // cut again by the next start and goes out whole on the attempt after,
  // unless it was granted past the limit. The retry of a fast retransmission
  // ends the start hold, so it is not cut and the next start waits behind it.
  // The long order (40 beats of payload) launches 29 cycles after its start,
  // well inside a retransmission of 47 beats.
  task automatic start_one(output longint started);
    longint begun = cycle;
    int taken_so_far = orders_started;
    drive_kick = 1;
    while (orders_started == taken_so_far) begin
      @(negedge clk);
      if (cycle - begun > FRAME_TIMEOUT) begin
        error("order start never taken");
        started = -1;
        return;
      end
    end
    started = last_start;
  endtask

  task automatic cut_and_retry(int run, int kind, bit long_order);
    int xi;
    int beats;
    int skip;
    int delay = 0;
    int taken_so_far;
    int ri;
    longint t;
    longint t2;
    longint asked;
    longint retry_wait;
    bytes_t none;
    bytes_t shape;
    WireFrame cut;
    WireFrame ord;
    WireFrame retry;
    WireFrame ord2;
    quiesce();
    mac_phase = run % PACE_PERIOD;
    long_percent = 0;
    abort_percent = 50;
    drive_mode = DRIVE_ONE;
    if (kind == KIND_ACK) shape = session_frame(REQ, 8'h10, 0, 0, none);
    else shape = session_frame(REQ, 8'h18, 0, 0, b_pay[REQ]);
    beats = (shape.size() + 7) / 8;
    skip  = run % (beats - 3);
    if (long_order) begin
      abort_percent = 0;
      only_session = 1;
      only_type = LONG_TYPE;
      delay = (p_len[1][LONG_TYPE] + 7) / 8 - `MTOE_FIT_BEATS;
      skip = run % (beats - 3 - delay);
    end
    xi = wire_log.size();
    asked = cycle;
    request(kind);

    // Let the request's frame reach the wire and run a few beats
    while (!(wire_on && wire_cur.session == REQ && wire_cur.beats >= skip)) begin
      @(negedge clk);
      if (wire_log.size() > xi) begin
        error($sformatf("%s ended before the order start", kind_name(kind)));
        return;
      end
    end
    start_one(t);
    only_session = -1;
    only_type = -1;
    abort_percent = 50;
    wait_log(xi + 2);
    if (wire_log.size() < xi + 2) return;
    cut = wire_log[xi];
    ord = wire_log[xi+1];
    if (long_order) begin
      long_runs[kind]++;
      if (ord.first - (t + delay) < long_min[kind]) long_min[kind] = int'(ord.first - (t + delay));
      if (ord.first - (t + delay) > long_max[kind]) long_max[kind] = int'(ord.first - (t + delay));
    end else cut_runs[kind]++;
    checks++;
    if (cut.session != REQ || !cut.user)
      error($sformatf("run %0d: %s in flight was not cut by the order", run, kind_name(kind)));
    if (ord.session >= ORDER_SESSIONS) error("frame after the cut is not the order");
    else if (ord.first != cut.last + 1)
      error(
          $sformatf(
          "run %0d: order beat 0 %0d cycles after the cut beat was taken", run, ord.first - cut.last
          ));
    if (!long_order && cut.user && !cut_placed(cut, t))
      error($sformatf(
            "run %0d: %s cut after %0d beats, not behind the beat on the wire at the start",
            run,
            kind_name(
                kind
            ),
            cut.beats
            ));
    if (!long_order) begin
      if (ord.first - t < wire_min[kind]) wire_min[kind] = int'(ord.first - t);
      if (ord.first - t > wire_max[kind]) wire_max[kind] = int'(ord.first - t);
      wire_sum[kind] += ord.first - t;
      wire_count[kind]++;
    end

    // The retry goes next, and another start comes while it is on the wire
    while (!(wire_on && wire_cur.session == REQ)) begin
      @(negedge clk);
      if (wire_log.size() > xi + 2) begin
        error($sformatf("run %0d: %s not sent again after the order", run, kind_name(kind)));
        return;
      end
    end
    skip = $urandom_range(0, beats - 3);
    while (wire_on && wire_cur.beats < skip) @(negedge clk);
    taken_so_far = wire_log.size();
    start_one(t2);
    wait_log(xi + 4);
    if (wire_log.size() < xi + 4) return;
    retry = wire_log[xi+2];
    ord2  = wire_log[xi+3];
    if (retry.session != REQ) begin
      error("frame after the order is not the retry");
      return;
    end
    if (taken_so_far != xi + 2 || t2 > retry.last)
      error($sformatf("run %0d: second start was not taken during the retry", run));
    if (ord2.session >= ORDER_SESSIONS) begin
      error("frame after the retry is not the order");
      return;
    end

    // A retry granted while the wait is within the limit can be cut. It is
    // granted two cycles before its beat 0 and the wait counts from the
    // cycle after the request, so runs close to the limit are left out.
    retry_wait = retry.first - asked;
    if (retry_wait > retry_wait_max[kind]) retry_wait_max[kind] = int'(retry_wait);
    if (kind != KIND_FAST && retry_wait <= STARVE_LIMIT + 1) begin
      again_runs[kind]++;
      if (!retry.user)
        error($sformatf("run %0d: retry of the %s was not cut by the start", run, kind_name(kind)));
      else if (ord2.first != retry.last + 1)
        error($sformatf(
              "run %0d: order beat 0 %0d cycles after the retry's cut beat was taken",
              run,
              ord2.first - retry.last
              ));
      else if (!cut_placed(retry, t2))
        error($sformatf(
              "run %0d: retry of the %s cut after %0d beats, not behind the beat on the wire at the start",
              run,
              kind_name(
                  kind
              ),
              retry.beats
              ));
      if (ord2.first - t2 < again_min[kind]) again_min[kind] = int'(ord2.first - t2);
      if (ord2.first - t2 > again_max[kind]) again_max[kind] = int'(ord2.first - t2);

      // With no start behind it, the attempt after goes out whole
      wait_req_frame(xi + 4, 0, ri);
      if (ri < 0) return;
      if (ri != xi + 4 || wire_log[ri].user)
        error($sformatf(
              "run %0d: third attempt of the %s was not sent whole next", run, kind_name(kind)));
    end else if (kind == KIND_FAST || retry_wait > STARVE_LIMIT + WAIT_SLACK + HOLD_SLACK) begin
      if (retry.user)
        error($sformatf("run %0d: retry of the %s that ends a hold was cut", run, kind_name(kind)));
      if (ord2.first <= retry.last) error("order overlapped the retry");
      if (ord2.first - t2 < behind_min[kind]) behind_min[kind] = int'(ord2.first - t2);
      if (ord2.first - t2 > behind_max[kind]) behind_max[kind] = int'(ord2.first - t2);
    end
  endtask

  // 5. An ACK granted in the idle cycle after an order's tlast is withdrawn
  // by the next start before its first beat. Its retry is cut by a start
  // while it is on the wire, and the order's beat 0 follows the cut beat.
  int withdraw_tries = 0;
  int withdraw_runs = 0;

  task automatic withdraw_then_cut(int run);
    int xi;
    int ri;
    int seen_then;
    int skip;
    longint t;
    longint begun;
    WireFrame retry;
    WireFrame ord;
    quiesce();
    mac_phase = run % PACE_PERIOD;
    long_percent = 0;
    abort_percent = 0;
    only_session = 0;
    only_type = 0;
    drive_mode = DRIVE_ONE;
    withdraw_tries++;
    xi = wire_log.size();
    start_one(t);
    while (!(wire_on && wire_cur.session == 0)) @(negedge clk);
    request(KIND_ACK);
    seen_then = withdrawn_req;
    while (!(tvalid && tlast)) @(negedge clk);
    start_one(t);
    wait_log(xi + 2);
    if (wire_log.size() < xi + 2) return;
    if (withdrawn_req == seen_then) begin
      only_session = -1;
      only_type = -1;
      return;
    end
    withdraw_runs++;
    checks++;
    if (wire_log[xi+1].session != 0) error($sformatf("run %0d: withdrawn ACK went ahead", run));

    // The retry is on the wire when the next start comes
    begun = cycle;
    while (!(wire_on && wire_cur.session == REQ)) begin
      @(negedge clk);
      if (cycle - begun > FRAME_TIMEOUT) begin
        error("ACK not sent again after the withdrawal");
        return;
      end
    end
    skip = 1 + run % 3;
    while (wire_on && wire_cur.beats < skip) @(negedge clk);
    ri = wire_log.size();
    start_one(t);
    only_session = -1;
    only_type = -1;
    wait_log(ri + 2);
    if (wire_log.size() < ri + 2) return;
    retry = wire_log[ri];
    ord   = wire_log[ri+1];
    if (retry.session != REQ) error($sformatf("run %0d: frame in flight is not the retry", run));
    else if (!retry.user)
      error($sformatf("run %0d: retry after a withdrawal was not cut by the start", run));
    if (ord.session != 0) error($sformatf("run %0d: frame after the cut is not the order", run));
    else if (ord.first != retry.last + 1)
      error($sformatf(
            "run %0d: order beat 0 %0d cycles after the cut beat was taken",
            run,
            ord.first - retry.last
            ));

    // The attempt after the cut goes out whole
    wait_req_frame(ri + 2, 1, ri);
  endtask

  // 6. A retransmission cut after its session closed, or after its list ran
  // empty, is not sent again. The next retransmission is cut by a start and
  // sent again whole.
  int drop_runs = 0;

  task automatic cut_after_drop(int run);
    int xi;
    int skip;
    longint t;
    bytes_t shape;
    bit close = (run % 2 == 0);
    string cause = "close";
    quiesce();
    mac_phase = run % PACE_PERIOD;
    long_percent = 0;
    abort_percent = 0;
    drive_mode = DRIVE_ONE;
    shape = session_frame(REQ, 8'h18, 0, 0, b_pay[REQ]);
    skip = 2 + run % ((shape.size() + 7) / 8 - 5);
    for (int round = 0; round < 2; round++) begin
      xi = wire_log.size();
      request(KIND_RTO);
      while (!(wire_on && wire_cur.session == REQ && wire_cur.beats >= skip)) begin
        @(negedge clk);
        if (wire_log.size() > xi) begin
          error($sformatf("run %0d round %0d: retransmission ended before the start", run, round));
          return;
        end
      end
      if (round == 0) begin
        if (close) st_state[REQ] = `MTOE_ST_CLOSED;
        else begin
          b_valid[REQ] = 0;
          cause = "list ran empty";
        end
      end
      start_one(t);
      wait_log(xi + 2);
      if (wire_log.size() < xi + 2) return;
      checks++;
      if (wire_log[xi].session != REQ || !wire_log[xi].user)
        error($sformatf("run %0d round %0d: retransmission in flight was not cut", run, round));
      else if (wire_log[xi+1].first != wire_log[xi].last + 1)
        error($sformatf(
              "run %0d round %0d: order beat 0 %0d cycles after the cut beat",
              run,
              round,
              wire_log[xi+1].first - wire_log[xi].last
              ));
      if (round == 0) begin
        quiesce();
        if (wire_on || wire_log.size() != xi + 2)
          error($sformatf("run %0d: retransmission sent again after the %s", run, cause));
        quiesce();
        st_state[REQ] = `MTOE_ST_ESTABLISHED;
        b_valid[REQ]  = 1;
      end
    end

    // The retry after the second cut goes out whole
    wait_req_frame(xi + 2, 1, xi);
    drop_runs++;
  endtask

  // 7. A request held behind a strategy that offers a start whenever it can,
  // alternating 1,024-byte orders, which outlast the limit, with short ones
  // that launch in their start cycle. The request is granted in the idle
  // cycle after the long order's tlast and the short order's start is taken a
  // cycle later, so the frame granted under the hold must be neither
  // withdrawn nor cut. Two rounds run back to back, because a withdrawal
  // would repeat after every order.
  int held_runs[KINDS];
  int held_pressed = 0;

  task automatic held_after_tlast(int run, int kind);
    int fi;
    int ri;
    int withdrawn_then;
    longint asked;
    longint tlast_at;
    longint req_at;
    longint ready_at;
    quiesce();
    mac_phase = run % PACE_PERIOD;
    only_session = 0;
    abort_percent = 0;
    long_short = 1;
    next_short = 0;
    drive_mode = DRIVE_ALWAYS;
    for (int round = 0; round < 2; round++) begin
      wait_order_beat0(1);
      fi = wire_log.size();
      tick($urandom_range(0, 10));
      asked = cycle;
      withdrawn_then = withdrawn_req;
      request(kind);
      wait_req_frame(fi, 0, ri);
      if (ri < 0) break;
      tlast_at = wire_log[fi].last;
      req_at   = wire_log[ri].first;
      if (kind != KIND_FAST && tlast_at < asked + STARVE_LIMIT + WAIT_SLACK) continue;
      held_runs[kind]++;
      checks++;
      if (ri != fi + 1)
        error($sformatf(
              "run %0d round %0d %s: %0d frame(s) went ahead of the held request",
              run,
              round,
              kind_name(
                  kind
              ),
              ri - fi - 1
              ));
      if (wire_log[ri].user)
        error($sformatf("run %0d round %0d %s: held request was cut", run, round, kind_name(kind)));
      if (withdrawn_req != withdrawn_then)
        error($sformatf(
              "run %0d round %0d %s: held request withdrawn %0d time(s)",
              run,
              round,
              kind_name(
                  kind
              ),
              withdrawn_req - withdrawn_then
              ));

      // No start before the grant, and count the rounds where one was waiting
      ready_at = -1;
      for (longint c = tlast_at + 1; c <= req_at + 2 && ready_at < 0; c++)
      if (ready_log[c%LOG_DEPTH]) ready_at = c;
      if (ready_at >= 0 && ready_at < req_at - 1)
        error($sformatf(
              "run %0d round %0d %s: order start ready %0d cycles after the tlast, request at +%0d",
              run,
              round,
              kind_name(
                  kind
              ),
              ready_at - tlast_at,
              req_at - tlast_at
              ));
      if (ready_at >= 0 && valid_log[ready_at%LOG_DEPTH]) held_pressed++;
    end
    only_session = -1;
    long_short   = 0;
  endtask

  // 8. Requests behind a stream of short orders, each started up to six
  // cycles after s_start_ready rises. A request is granted in the gap after
  // an order's tlast and cut or withdrawn by the next start, attempt after
  // attempt. Those attempts do not restart the wait, so once it passes the
  // limit the start after an order's tlast is held, and the request goes
  // out whole right after that order frame. An RTO retransmission and an
  // ACK asked for together are served one per hold in class order, and the
  // ACK's wait counts from the retransmission's grant.
  int cut_hold_runs[KIND_BOTH+1];
  int cut_hold_attempts_max = 0;
  int cut_hold_wire_max = 0;
  int cut_hold_late_max = 0;

  task automatic request_both();
    req_kind    = KIND_BOTH;
    ctl_valid   = 1;
    ctl_session = SESSION_W'(REQ);
    ctl_kind    = `MTOE_CTL_ACK;
    ctl_seq     = 0;
    rtx_valid   = 1;
    rtx_session = SESSION_W'(REQ);
    rtx_kind    = `MTOE_RTX_RTO;
    rtx_una     = st_snd_una[REQ];
    @(negedge clk);
    ctl_valid = 0;
    rtx_valid = 0;
  endtask

  // The first whole request frame from entry from, of the given kind, whose
  // wait counts from the cycle after since. The order frame right before it
  // ends no earlier than the wait passes the limit, and no later than the
  // first order frame that ends after it passed.
  task automatic served_at_hold(int run, int kind, int from, longint since, int withdrawn_then,
                                output int ri);
    int cut_on_wire = 0;
    int sure = -1;
    longint hold_from = since + STARVE_LIMIT + 1;
    string tag = $sformatf("run %0d %s", run, kind_name(kind));
    wait_req_frame(from, 1, ri);
    if (ri < 0) return;
    checks++;
    if (wire_log[ri].kind != kind) begin
      error($sformatf("%s: first whole request frame is of another kind", tag));
      return;
    end
    for (int i = from; i < ri; i++) begin
      if (wire_log[i].session == REQ) cut_on_wire++;
      else if (sure < 0 && wire_log[i].last >= hold_from + HOLD_SLACK) sure = i;
    end
    if (ri == from || wire_log[ri-1].session >= ORDER_SESSIONS) begin
      error($sformatf("%s: whole frame not right after an order frame", tag));
      return;
    end
    if (wire_log[ri-1].last < hold_from - HOLD_SLACK)
      error($sformatf(
            "%s: sent whole after an order frame ending %0d cycles before the wait passed the limit",
            tag,
            hold_from - wire_log[ri-1].last
            ));
    if (sure >= 0 && ri > sure + 1)
      error($sformatf(
            "%s: %0d order frame(s) went ahead after the wait passed the limit", tag, ri - sure - 1
            ));
    if (cut_on_wire > cut_hold_wire_max) cut_hold_wire_max = cut_on_wire;
    if (cut_on_wire + withdrawn_req - withdrawn_then > cut_hold_attempts_max)
      cut_hold_attempts_max = cut_on_wire + withdrawn_req - withdrawn_then;
    if (wire_log[ri].first - hold_from > cut_hold_late_max)
      cut_hold_late_max = int'(wire_log[ri].first - hold_from);
  endtask

  task automatic cut_until_hold(int run, int kind);
    int fi;
    int ri;
    int withdrawn_then;
    longint asked;
    quiesce();
    mac_phase = (run * 5) % PACE_PERIOD;
    long_percent = 0;
    abort_percent = 50;
    start_gap = 6;
    drive_mode = DRIVE_ALWAYS;
    wait_order_beat0();
    tick($urandom_range(0, 20));
    fi = wire_log.size();
    withdrawn_then = withdrawn_req;
    asked = cycle;
    if (kind == KIND_BOTH) request_both();
    else request(kind);
    served_at_hold(run, (kind == KIND_BOTH) ? KIND_RTO : kind, fi, asked, withdrawn_then, ri);
    if (kind == KIND_BOTH && ri >= 0) begin
      withdrawn_then = withdrawn_req;
      served_at_hold(run, KIND_ACK, ri + 1, wire_log[ri].first - 2, withdrawn_then, ri);
    end
    if (ri >= 0) cut_hold_runs[kind]++;
    start_gap = 0;
  endtask

  // Start to wire on an idle link
  task automatic idle_start(int run);
    int xi;
    longint t;
    quiesce();
    mac_phase = run % PACE_PERIOD;
    drive_mode = DRIVE_ONE;
    xi = wire_log.size();
    start_one(t);
    wait_log(xi + 1);
    if (wire_log.size() < xi + 1) return;
    idle_runs++;
    checks++;
    if (wire_log[xi].first != t + 2)
      error($sformatf("idle link: order beat 0 at t+%0d", wire_log[xi].first - t));
  endtask

  // Open and settle a session without a handshake on the wire
  task automatic connect(int s);
    logic [31:0] isn = 32'hFFFF_F000 - 32'(s * 32'h0100_0000);
    open_connection(s, isn);
    m_snd_nxt[s] = isn;
    m_ip_id[s] = 0;
    m_shift[s] = p_req_ws[s] ? p_ws[s] : 4'd0;
    st_snd_una[s] = isn;
    st_snd_lim[s] = isn + 32'h4000_0000;
    st_rcv_nxt[s] = 32'h5000_0000 + 32'(s * 1000);
    st_rcv_lim[s] = st_rcv_nxt[s] + 32'd262144 + 32'(s * 4096);
    st_ts_recent[s] = 32'h7700_0000 + 32'(s);
    build(s, 1, p_req_ts[s], p_req_ws[s]);
    st_state[s]   = `MTOE_ST_ESTABLISHED;
    tmpl_ready[s] = 1'b1;
  endtask

  initial begin
    void'($urandom(SEED));
    for (int s = 0; s < SESSIONS; s++) begin
      st_state[s] = `MTOE_ST_CLOSED;
      st_rcv_nxt[s] = 0;
      st_rcv_lim[s] = 0;
      st_ts_recent[s] = 0;
      st_snd_una[s] = 0;
      st_snd_lim[s] = 0;
      b_valid[s] = 0;
      b_seq[s] = 0;
      b_type[s] = 0;
      m_shift[s] = 0;
      p_mac[s] = 0;
    end
    for (int late = 0; late < 2; late++) begin
      fair_runs[late] = 0;
      fair_min[late]  = 1 << 30;
      fair_max[late]  = 0;
    end
    for (int k = 0; k < KINDS; k++) begin
      wait_runs[k] = 0;
      wait_max[k] = 0;
      wait_orders_max[k] = 0;
      wait_starved[k] = 0;
      past_limit[k] = 0;
      cut_runs[k] = 0;
      wire_min[k] = 1 << 30;
      wire_max[k] = 0;
      wire_sum[k] = 0;
      wire_count[k] = 0;
      behind_min[k] = 1 << 30;
      again_runs[k] = 0;
      again_min[k] = 1 << 30;
      again_max[k] = 0;
      retry_wait_max[k] = 0;
      long_runs[k] = 0;
      long_min[k] = 1 << 30;
      long_max[k] = 0;
      behind_max[k] = 0;
    end
    tick(5);
    rst = 0;
    tick(2);

    for (int s = 0; s < USED_SESSIONS; s++) configure(s, (s == 0) ? 1024 : 300 + 17 * s);
    for (int s = 0; s < USED_SESSIONS; s++) connect(s);

    // The retransmitted segment, a message of the long type just below SND.NXT
    b_valid[REQ] = 1;
    b_type[REQ]  = LONG_TYPE;
    for (int i = 0; i < p_len[REQ][LONG_TYPE]; i++)
    b_pay[REQ].push_back(8'((i * 29 + 7) ^ (i >> 4)));
    b_seq[REQ] = m_snd_nxt[REQ] - p_len[REQ][LONG_TYPE];
    tick(10);

    for (int run = 0; run < PACE_PERIOD; run++) idle_start(run);
    $display("idle link: %0d starts, beat 0 at t+2", idle_runs);

    for (int run = 0; run < 4 * PACE_PERIOD; run++) fast_behind_orders(run);
    quiesce();
    $display("fast retransmission behind continuous orders, beat 0 after the order's tlast:");
    $display("  asked early in the order frame: %0d runs, %0d to %0d cycles", fair_runs[0],
             fair_min[0], fair_max[0]);
    $display("  asked during its last beat: %0d runs, %0d to %0d cycles", fair_runs[1],
             fair_min[1], fair_max[1]);
    if (fair_ready_max > -(1 << 30))
      $display(
          "  order start first ready %0d to %0d cycles from the retransmission's beat 0",
          fair_ready_min,
          fair_ready_max
      );

    for (int run = 0; run < 24; run++) wait_behind_orders(run, KIND_RTO);
    for (int run = 0; run < 24; run++) wait_behind_orders(run, KIND_ACK);
    quiesce();
    for (int k = KIND_ACK; k <= KIND_RTO; k++)
    $display(
        "%s behind continuous orders: %0d runs, uncut frame within %0d cycles, %0d waits past the limit, %0d of them in one order frame, at most %0d order frame(s) ahead",
        kind_name(
            k
        ),
        wait_runs[k],
        wait_max[k],
        wait_starved[k],
        past_limit[k],
        wait_orders_max[k]
    );

    for (int k = 0; k < KINDS; k++)
    for (int run = 0; run < 3 * PACE_PERIOD; run++) cut_and_retry(run, k, 0);
    for (int k = KIND_RTO; k <= KIND_FAST; k++)
    for (int run = 0; run < PACE_PERIOD; run++) cut_and_retry(run, k, 1);
    quiesce();
    for (int k = 0; k < KINDS; k++) begin
      $display("start to wire behind a %s in flight: %0d runs, t+%0d to t+%0d, mean t+%0.1f",
               kind_name(k), wire_count[k], wire_min[k], wire_max[k],
               wire_count[k] ? real'(wire_sum[k]) / wire_count[k] : 0.0);
      if (again_runs[k] > 0)
        $display(
            "  retry cut again by a start: %0d runs, beat 0 at t+%0d to t+%0d",
            again_runs[k],
            again_min[k],
            again_max[k]
        );
      if (behind_max[k] > 0)
        $display(
            "  start during its retry under the hold: beat 0 at t+%0d to t+%0d",
            behind_min[k],
            behind_max[k]
        );
      $display("  retry beat 0 at most %0d cycles after the request", retry_wait_max[k]);
      if (long_runs[k] > 0)
        $display(
            "  320-byte order launched at t+29 into it: %0d runs, beat 0 at launch+%0d to +%0d",
            long_runs[k],
            long_min[k],
            long_max[k]
        );
    end
    for (int run = 0; run < 2 * PACE_PERIOD; run++) withdraw_then_cut(run);
    quiesce();
    $display("ACK withdrawn before its first beat, then cut on the wire: %0d of %0d runs",
             withdraw_runs, withdraw_tries);
    for (int run = 0; run < 2 * PACE_PERIOD; run++) cut_after_drop(run);
    quiesce();
    $display("retransmission cut after a close or an empty list, then a new one cut: %0d runs",
             drop_runs);

    for (int k = 0; k < KINDS; k++) begin
      held_runs[k] = 0;
      for (int run = 0; run < PACE_PERIOD; run++) held_after_tlast(run, k);
    end
    quiesce();
    $display(
        "held request after the tlast, strategy always starting: %0d ACK, %0d RTO, %0d fast rounds, %0d with a start waiting",
        held_runs[KIND_ACK], held_runs[KIND_RTO], held_runs[KIND_FAST], held_pressed);

    for (int k = 0; k <= KIND_BOTH; k++) cut_hold_runs[k] = 0;
    for (int run = 0; run < PACE_PERIOD; run++) begin
      cut_until_hold(run, KIND_ACK);
      cut_until_hold(run, KIND_RTO);
      cut_until_hold(run, KIND_BOTH);
    end
    quiesce();
    $display(
        "request cut on every attempt until the hold: %0d ACK, %0d RTO, %0d with both, up to %0d cut on the wire and %0d attempts in all, beat 0 at most %0d cycles after the wait passed the limit",
        cut_hold_runs[KIND_ACK], cut_hold_runs[KIND_RTO], cut_hold_runs[KIND_BOTH],
        cut_hold_wire_max, cut_hold_attempts_max, cut_hold_late_max);

    $display("request frames: %0d good, %0d cut on the wire, %0d grants in all", req_good, req_cut,
             attempts_req);
    $display("orders: %0d started, %0d sent, %0d aborted", orders_started, orders_sent,
             orders_aborted);

    tick(20);
    if (result_q.size() != 0) error($sformatf("%0d results never came", result_q.size()));
    if (frame_q.size() != 0) error($sformatf("%0d order frames never came", frame_q.size()));
    if (errors == 0 && checks > 0 && idle_runs > 0 && fair_runs[0] > 0 && fair_runs[1] > 0 && wait_runs[KIND_RTO] > 0 &&
        wait_runs[KIND_ACK] > 0 && past_limit[KIND_RTO] > 0 && past_limit[KIND_ACK] > 0 && cut_runs[KIND_ACK] > 0 &&
        cut_runs[KIND_RTO] > 0 && cut_runs[KIND_FAST] > 0 && long_runs[KIND_RTO] > 0 &&
        long_runs[KIND_FAST] > 0 && withdraw_runs > 0 && drop_runs > 0 &&
        held_runs[KIND_ACK] > 0 && held_runs[KIND_RTO] > 0 && held_runs[KIND_FAST] > 0 && held_pressed > 0 && orders_sent > 0 && orders_aborted > 0 &&
        again_runs[KIND_ACK] > 0 && again_runs[KIND_RTO] > 0 && cut_hold_runs[KIND_BOTH] > 0 &&
        cut_hold_wire_max >= 2)
      $display("PASS tx_fair: %0d checks", checks);
    else $display("FAIL tx_fair: %0d errors, %0d checks", errors, checks);
    $finish;
  end

endmodule
