// Speculative controller with the real templates, frame engine and arbiter
//
// Every order frame on the MAC stream is parsed here: both checksums are
// recomputed from the frame bytes and the testbench's own payload, and the
// outcome of every order is checked against the same cycle model of the
// order rules as the controller's unit test.
`include "mtoe_defs.vh"

module tb;

  localparam SESSIONS = 32;
  localparam SESSION_W = 5;
  localparam PAGE_W = 10;
  localparam SEQ_W = 32;
  localparam MAX_BEATS = 128;
  localparam HDR_BYTES = 54;
  localparam WATCHDOG = 4000000;
  localparam SEED = 32'h5eed_0002;
  localparam [47:0] LOCAL_MAC = 48'h02_00_00_00_00_01;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  reg rst;
  longint trace_from = 0;
  initial void'($value$plusargs("trace=%d", trace_from));
  longint cycle;
  int errors;
  int checks;

  // DUT inputs
  reg s_start_valid;
  reg [SESSION_W-1:0] s_start_session;
  reg [1:0] s_start_type;
  reg [63:0] s_order_tdata;
  reg [7:0] s_order_tkeep;
  reg s_order_tvalid;
  reg s_order_tlast;
  reg s_late_valid;
  reg [6:0] s_late_beat;
  reg [7:0] s_late_mask;
  reg [63:0] s_late_data;
  reg order_commit;
  reg order_abort;
  reg prm_valid;
  reg [SESSION_W-1:0] prm_session;
  reg [5:0] prm_addr;
  reg [31:0] prm_data;
  reg [3:0] env_state[SESSIONS];
  reg [31:0] env_lim[SESSIONS];
  reg env_tmpl[SESSIONS];
  reg env_closing[SESSIONS];
  reg [6:0] env_used[SESSIONS];
  reg [PAGE_W:0] env_free;
  reg env_rsv;
  wire ord_csum_req;
  wire ord_rd_en;
  wire [6:0] ord_rd_beat;
  wire [31:0] ord_ack;
  wire ord_done;
  wire arb_hold;
  reg open_valid;
  reg [SESSION_W-1:0] open_session;
  reg [31:0] open_isn;
  reg mac_tready;
  reg [SESSIONS*32-1:0] rcv_nxt_flat;
  reg [SESSIONS*32-1:0] rcv_lim_flat;
  reg [SESSIONS*32-1:0] ts_recent_flat;

  // TS.Recent read port of the session engine, one cycle after the read
  wire ts_rd_valid;
  wire [SESSION_W-1:0] ts_rd_session;
  logic [31:0] ts_rd_data;

  always @(posedge clk) if (ts_rd_valid) ts_rd_data <= ts_recent_flat[ts_rd_session*32+:32];
  wire [SESSIONS*32-1:0] snd_una_flat;
  reg [31:0] ts_now;
  reg bld_valid;
  reg [SESSION_W-1:0] bld_session;
  reg bld_ts_ok;
  wire bld_ready;
  wire bld_done;

  wire [SESSIONS*4-1:0] tcp_state;
  wire [SESSIONS*32-1:0] tcp_snd_lim;
  wire [SESSIONS*32-1:0] frame_snd_nxt;
  wire [SESSIONS-1:0] tmpl_ready;
  wire [SESSIONS-1:0] conn_closing;
  wire [SESSIONS*7-1:0] buf_pages_used;

  genvar gs;
  generate
    for (gs = 0; gs < SESSIONS; gs++) begin : g_env
      assign tcp_state[gs*4+:4] = env_state[gs];
      assign tcp_snd_lim[gs*32+:32] = env_lim[gs];
      assign tmpl_ready[gs] = env_tmpl[gs];
      assign conn_closing[gs] = env_closing[gs];
      assign buf_pages_used[gs*7+:7] = env_used[gs];
      // SND.UNA well behind the send limit, so SND.NXT stays between them
      assign snd_una_flat[gs*32+:32] = env_lim[gs] - 32'd200000;
    end
  endgenerate

  // DUT outputs
  wire s_start_ready;
  wire s_order_tready;
  wire m_result_valid;
  wire [SESSION_W-1:0] m_result_session;
  wire [2:0] m_result_code;
  wire [31:0] m_result_seq;
  wire [SESSIONS*4-1:0] order_ready;
  wire ord_req;
  wire [SESSION_W-1:0] ord_session;
  wire [1:0] ord_type;
  wire [10:0] ord_len;
  wire ord_csum_go;
  wire ord_csum_poison;
  wire [15:0] ord_psum;
  wire [63:0] ord_rd_data;
  wire cmt_valid;
  wire [SESSION_W-1:0] cmt_session;
  wire [31:0] cmt_seq;
  wire [10:0] cmt_len;
  wire [15:0] cmt_sum;
  wire [1:0] cmt_type;
  wire [31:0] cmt_ack;
  wire bw_valid;
  wire [63:0] bw_data;
  wire bw_last;
  wire spec_busy;
  wire [SESSION_W-1:0] spec_busy_session;
  wire [SESSIONS-1:0] wnd_blocked;
  wire exc_spec_valid;
  wire [63:0] exc_spec_data;

  mtoe_tx_spec #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W),
      .PAGE_W   (PAGE_W)
  ) dut (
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
      .s_late_valid     (s_late_valid),
      .s_late_beat      (s_late_beat),
      .s_late_mask      (s_late_mask),
      .s_late_data      (s_late_data),
      .order_commit     (order_commit),
      .order_abort      (order_abort),
      .m_result_valid   (m_result_valid),
      .m_result_session (m_result_session),
      .m_result_code    (m_result_code),
      .m_result_seq     (m_result_seq),
      .order_ready      (order_ready),
      .prm_valid        (prm_valid),
      .prm_session      (prm_session),
      .prm_addr         (prm_addr),
      .prm_data         (prm_data),
      .tcp_state        (tcp_state),
      .tcp_snd_lim      (tcp_snd_lim),
      .frame_snd_nxt    (frame_snd_nxt),
      .tmpl_ready       (tmpl_ready),
      .conn_closing     (conn_closing),
      .buf_pages_used   (buf_pages_used),
      .buf_free_pages   (env_free),
      .buf_rsv_ready    (env_rsv),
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

  // Transmit path: templates, frame engine, arbiter
  wire tr_en;
  wire [SESSION_W-1:0] tr_session;
  wire [2:0] tr_slot;
  wire [3:0] tr_word;
  wire [63:0] tr_data;
  wire [SESSIONS-1:0] tr_vlan;
  wire [SESSIONS-1:0] tr_ts;
  wire [SESSIONS*4-1:0] tr_shift;
  wire [SESSIONS-1:0] tr_syn_ws;
  wire [SESSIONS-1:0] tr_syn_ts;
  wire fs_valid;
  wire fs_ready;
  wire [SESSION_W-1:0] fs_session;
  wire [3:0] fs_kind;
  wire [7:0] fs_flags;
  wire [2:0] fs_slot;
  wire [31:0] fs_seq;
  wire [10:0] fs_len;
  wire [15:0] fs_sum;
  wire fs_cut;
  wire fs_cuttable;
  wire fs_rr_release;
  wire fs_end_valid;
  wire [SESSION_W-1:0] fs_end_session;
  wire [3:0] fs_end_kind;
  wire fs_end_cut;
  wire fs_end_poison;
  wire fs_end_sent;
  wire rr_req_valid;
  wire [SESSION_W-1:0] rr_req_session;
  wire [31:0] rr_req_una;
  wire rr_data_ready;
  wire rr_done;
  wire txs_valid;
  wire [SESSION_W-1:0] txs_session;
  wire [3:0] txs_kind;
  wire [63:0] mac_tdata;
  wire [7:0] mac_tkeep;
  wire mac_tvalid;
  wire mac_tlast;
  wire mac_tuser;

  mtoe_tx_tmpl #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_tmpl (
      .clk         (clk),
      .rst         (rst),
      .cfg_mac_addr(LOCAL_MAC),
      .prm_valid   (prm_valid),
      .prm_session (prm_session),
      .prm_addr    (prm_addr),
      .prm_data    (prm_data),
      .rst_unbuilt ('0),
      .bld_valid   (bld_valid),
      .bld_ready   (bld_ready),
      .bld_session (bld_session),
      .bld_full    (1'b1),
      .bld_ts_ok   (bld_ts_ok),
      .bld_ws_ok   (1'b0),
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
  ) u_arb (
      .clk           (clk),
      .rst           (rst),
      .ord_req       (ord_req),
      .ctl_valid     (1'b0),
      .ctl_session   ({SESSION_W{1'b0}}),
      .ctl_kind      (4'd0),
      .ctl_seq       (32'd0),
      .rtx_valid     (1'b0),
      .rtx_session   ({SESSION_W{1'b0}}),
      .rtx_kind      (2'd0),
      .rtx_una       (32'd0),
      .tmpl_ready    (tmpl_ready),
      .synack_ready  ({SESSIONS{1'b0}}),
      .tmpl_building ({SESSIONS{1'b0}}),
      .tcp_state     (tcp_state),
      .tcp_snd_una   (snd_una_flat),
      .rr_req_valid  (rr_req_valid),
      .rr_req_ready  (1'b0),
      .rr_req_session(rr_req_session),
      .rr_req_una    (rr_req_una),
      .rr_desc_valid (1'b0),
      .rr_desc_found (1'b0),
      .rr_desc_seq   (32'd0),
      .rr_desc_len   (11'd0),
      .rr_desc_sum   (16'd0),
      .rr_desc_type  (2'd0),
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
  ) u_frame (
      .clk            (clk),
      .rst            (rst),
      .m_mac_tx_tdata (mac_tdata),
      .m_mac_tx_tkeep (mac_tkeep),
      .m_mac_tx_tvalid(mac_tvalid),
      .m_mac_tx_tready(mac_tready),
      .m_mac_tx_tlast (mac_tlast),
      .m_mac_tx_tuser (mac_tuser),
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
      .rr_data_valid  (1'b0),
      .rr_data_ready  (rr_data_ready),
      .rr_data        (64'd0),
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
      .tcp_rcv_nxt    (rcv_nxt_flat),
      .tcp_rcv_lim    (rcv_lim_flat),
      .ts_rd_valid    (ts_rd_valid),
      .ts_rd_session  (ts_rd_session),
      .ts_rd_data     (ts_rd_data),
      .tcp_snd_una    (snd_una_flat),
      .ts_now         (ts_now),
      .frame_snd_nxt  (frame_snd_nxt)
  );

  `include "mtoe_tb_pace.svh"
  `include "mtoe_tb_orders.svh"

  function automatic bit [31:0] nxt_of(input int s);
    return frame_snd_nxt[s*32+:32];
  endfunction

  // MAC model and frame monitor
  int mac_phase;
  bit mon_active;
  int mon_beat;
  bit [7:0] mon_bytes[$];
  bit mon_beat5;
  longint launch_cycle;
  bit launch_seen;
  bit frame_expect_good;
  bit frame_expect_known;
  int frame_session, frame_len;
  bit [31:0] frame_seq;
  bit [ 7:0] frame_payload[MAX_BYTES];
  int frames_good, frames_poisoned;
  bit [47:0] peer_mac[SESSIONS];
  bit [31:0] local_ip[SESSIONS];
  bit [31:0] peer_ip[SESSIONS];
  bit [15:0] local_port[SESSIONS];
  bit [15:0] peer_port[SESSIONS];
  bit use_vlan[SESSIONS];
  bit use_ts[SESSIONS];

  task automatic frame_launch();
    launch_cycle = cycle;
    launch_seen = 0;
    frame_expect_known = 0;
    frame_session = o_s;
    frame_len = o_len;
    frame_seq = o_seq;
    mac_phase = $urandom_range(0, PACE_PERIOD - 1);
  endtask

  task automatic frame_csum_request(output bit csum_valid);
    if (ord_csum_req !== mon_beat5) fail("checksum request is not the cycle the MAC took beat 5");
    csum_valid = mon_beat5 && o_open && o_frame && !o_csum_done;
    if (mon_beat5 && !csum_valid) fail("beat 5 of a frame with no order");
  endtask

  task automatic frame_decided(input bit csum_valid, input bit go);
    if (go) for (int i = 0; i < o_len; i++) frame_payload[i] = o_bytes[i];
    if (csum_valid) begin
      frame_expect_known = 1;
      frame_expect_good  = go;
    end
  endtask

  // The order slots carry the TCP length, so they are rebuilt
  task automatic lengths_written(input int s);
    if (s < 4) build(s);
  endtask

  // The arbiter drives arb_hold here
  task automatic mix_hold();
  endtask

  task automatic mix_release();
  endtask

  function automatic bit [15:0] get16(input int at);
    return {mon_bytes[at], mon_bytes[at+1]};
  endfunction

  function automatic bit [31:0] get32(input int at);
    return {mon_bytes[at], mon_bytes[at+1], mon_bytes[at+2], mon_bytes[at+3]};
  endfunction

  // One's complement sum of 16-bit words, folded
  function automatic bit [31:0] fold(input bit [31:0] acc);
    acc = (acc & 32'hffff) + (acc >> 16);
    acc = (acc & 32'hffff) + (acc >> 16);
    return acc;
  endfunction

  // Check one order frame from its bytes and the testbench's own payload
  task automatic check_frame(input bit user);
    int eth, ip, tcp, ip_hdr, tcp_hdr, total, hdr_bytes;
    bit [31:0] acc;
    checks++;
    if (!frame_expect_known) begin
      fail("frame ended before its checksum request");
      return;
    end
    if (!frame_expect_good) begin
      frames_poisoned++;
      if (!user || mon_bytes.size() != 7 * 8)
        fail($sformatf("poisoned frame: tuser %0b, %0d bytes", user, mon_bytes.size()));
      return;
    end
    frames_good++;
    if (user) fail("good frame ended with tuser");
    eth = 12;
    if (get16(12) == 16'h8100) eth = 16;
    if (use_vlan[frame_session] != (eth == 16)) fail("VLAN tag presence differs from the session");
    if (get16(eth) != 16'h0800) fail("ethertype is not IPv4");
    if ({mon_bytes[0], mon_bytes[1], mon_bytes[2], mon_bytes[3], mon_bytes[4], mon_bytes[5]} !=
        peer_mac[frame_session] || {mon_bytes[6], mon_bytes[7], mon_bytes[8], mon_bytes[9],
        mon_bytes[10], mon_bytes[11]} != LOCAL_MAC)
      fail("Ethernet addresses differ");
    ip = eth + 2;
    ip_hdr = (mon_bytes[ip] & 8'h0f) * 4;
    if (mon_bytes[ip] != 8'h45) fail("IPv4 version or IHL");
    tcp = ip + ip_hdr;
    tcp_hdr = (mon_bytes[tcp+12] >> 4) * 4;
    hdr_bytes = tcp + tcp_hdr;
    if (hdr_bytes != (use_vlan[frame_session] ? 4 : 0) + (use_ts[frame_session] ? 12 : 0) + HDR_BYTES)
      fail($sformatf("header of %0d bytes", hdr_bytes));
    total = get16(ip + 2);
    if (total != ip_hdr + tcp_hdr + frame_len) fail($sformatf("IPv4 total length %0d", total));
    if (mon_bytes.size() != hdr_bytes + frame_len)
      fail($sformatf("frame of %0d bytes, expected %0d", mon_bytes.size(), hdr_bytes + frame_len));
    if (mon_bytes[ip+9] != 8'd6) fail("protocol is not TCP");
    if (get32(ip + 12) != local_ip[frame_session] || get32(ip + 16) != peer_ip[frame_session])
      fail("IPv4 addresses differ");
    if (get16(tcp) != local_port[frame_session] || get16(tcp + 2) != peer_port[frame_session])
      fail("TCP ports differ");
    if (get32(tcp + 4) != frame_seq)
      fail($sformatf("SEQ %08h, expected %08h", get32(tcp + 4), frame_seq));
    if ((mon_bytes[tcp+13] & 8'h18) != 8'h18) fail("ACK and PSH not set");

    // IPv4 header checksum over the frame's header
    acc = 0;
    for (int i = 0; i < ip_hdr; i += 2) acc += get16(ip + i);
    if (fold(acc) != 32'hffff) fail("IPv4 header checksum");

    // TCP checksum: pseudo-header, header from the frame, our own payload
    acc = 0;
    acc += local_ip[frame_session][31:16] + local_ip[frame_session][15:0];
    acc += peer_ip[frame_session][31:16] + peer_ip[frame_session][15:0];
    acc += 16'd6 + 16'(tcp_hdr + frame_len);
    for (int i = 0; i < tcp_hdr; i += 2) acc += get16(tcp + i);
    for (int i = 0; i < frame_len; i += 2)
      acc += {frame_payload[i], (i + 1 < frame_len) ? frame_payload[i+1] : 8'h00};
    if (fold(acc) != 32'hffff) fail($sformatf("TCP checksum (len %0d)", frame_len));

    // Payload bytes on the wire
    for (int i = 0; i < frame_len && hdr_bytes + i < mon_bytes.size(); i++) begin
      if (mon_bytes[hdr_bytes+i] != frame_payload[i]) begin
        fail($sformatf(
             "payload byte %0d is %02h, expected %02h", i, mon_bytes[hdr_bytes+i], frame_payload[i]
             ));
        break;
      end
    end
  endtask

  // MAC side: accepted beats, beat 5 and the frame end
  task automatic mac_step();
    mon_beat5 = 0;
    if (o_frame && !launch_seen && mac_tvalid) begin
      launch_seen = 1;
      checks++;
      if (cycle != launch_cycle + 2)
        fail($sformatf("first beat %0d cycles after the launch", cycle - launch_cycle));
    end
    if (mac_tvalid && mac_tready) begin
      if (mon_beat == 5) mon_beat5 = 1;
      for (int i = 0; i < 8; i++) if (mac_tkeep[i]) mon_bytes.push_back(mac_tdata[i*8+:8]);
      mon_beat++;
      if (mac_tlast) begin
        check_frame(mac_tuser);
        mon_bytes.delete();
        mon_beat = 0;
      end
    end
  endtask

  // Sampling and model, every edge
  always @(posedge clk) begin
    if (rst) begin
      model_reset();
      o_frame  = 0;
      mon_beat = 0;
      mon_bytes.delete();
    end else begin
      // +trace=N prints 80 cycles of handshakes from cycle N
      if (trace_from > 0 && cycle >= trace_from && cycle < trace_from + 80)
        $display(
            "%0d sv%0b sr%0b tv%0b tr%0b tl%0b req%0b csum%0b go%0b po%0b done%0b res%0b act%0b o_open%0b p_open%0b mv%0b mr%0b",
            cycle,
            s_start_valid,
            s_start_ready,
            s_order_tvalid,
            s_order_tready,
            s_order_tlast,
            ord_req,
            ord_csum_req,
            ord_csum_go,
            ord_csum_poison,
            ord_done,
            m_result_valid,
            spec_busy,
            o_open,
            p_open,
            mac_tvalid,
            mac_tready
        );
      check_outputs();
      check_ready();
      mac_step();
      model_step();
      if (nxt_bump_valid) begin
        env_lim[nxt_bump_session] <= nxt_bump + 32'd100000;
        nxt_bump_valid = 0;
      end
      update_ready();
    end
    mac_tready <= pace(cycle + 1 + mac_phase);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic write_prm(input int s, input bit [11:0] offset, input bit [31:0] data);
    bit [11:0] index = (offset - `MTOE_REG_SESSION) >> 2;
    prm_valid <= 1'b1;
    prm_session <= SESSION_W'(s);
    prm_addr <= index[5:0];
    prm_data <= data;
    tick();
    prm_valid <= 1'b0;
    tick();
  endtask

  task automatic build(input int s);
    int guard = 0;
    while (spec_busy === 1'b1 || o_frame || mac_tvalid === 1'b1) tick();
    bld_valid   <= 1'b1;
    bld_session <= SESSION_W'(s);
    bld_ts_ok   <= use_ts[s];
    tick();
    while (!(bld_ready === 1'b1)) tick();
    bld_valid <= 1'b0;
    tick();
    while (!(bld_done === 1'b1) && guard < 5000) begin
      tick();
      guard++;
    end
    if (guard >= 5000) fail("template build never finished");
    tick();
  endtask

  initial begin
    void'($urandom(SEED));
    order_init();
    open_valid = 0;
    open_session = 0;
    open_isn = 0;
    bld_valid = 0;
    bld_session = 0;
    bld_ts_ok = 0;
    mac_phase = 0;
    mac_tready = 0;
    ts_now = 32'h0102_0304;
    frames_good = 0;
    frames_poisoned = 0;
    for (int s = 0; s < SESSIONS; s++) begin
      rcv_nxt_flat[s*32+:32] = 32'h1000_0000 + s * 32'h111;
      rcv_lim_flat[s*32+:32] = 32'h1000_0000 + s * 32'h111 + 32'd65535;
      ts_recent_flat[s*32+:32] = 32'h0a0b_0c00 + s;
      peer_mac[s] = 48'h0a_0b_0c_0d_0e_00 + s;
      local_ip[s] = 32'hc0a8_0001;
      peer_ip[s] = 32'h0a00_0100 + s;
      local_port[s] = 16'd40000 + 16'(s);
      peer_port[s] = 16'd9000 + 16'(s);
      use_vlan[s] = s[0];
      use_ts[s] = s[1];
      env_state[s] = `MTOE_ST_CLOSED;
      env_lim[s] = 32'd0;
      env_tmpl[s] = 0;
      env_closing[s] = 0;
      env_used[s] = 0;
      for (int y = 0; y < 4; y++) m_len[s][y] = 0;
    end
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    tick();

    // Sessions 0 to 3 carry orders, one per header variant
    for (int s = 0; s < 4; s++) begin
      write_prm(s, `MTOE_REG_PEER_MAC_LO, peer_mac[s][31:0]);
      write_prm(s, `MTOE_REG_PEER_MAC_HI, {16'd0, peer_mac[s][47:32]});
      write_prm(s, `MTOE_REG_VLAN_TAG, {15'd0, use_vlan[s], 16'h0120 + 16'(s)});
      write_prm(s, `MTOE_REG_LOCAL_IP, local_ip[s]);
      write_prm(s, `MTOE_REG_PEER_IP, peer_ip[s]);
      write_prm(s, `MTOE_REG_PORTS, {local_port[s], peer_port[s]});
      write_prm(s, `MTOE_REG_IP_PARAMS, {18'd0, 6'd10, 8'd64});
      write_prm(s, `MTOE_REG_TCP_PARAMS, {10'd0, use_ts[s], 1'b0, 4'd0, 16'd1460});
      // SND.NXT a few kilobytes below the wrap
      open_valid <= 1'b1;
      open_session <= SESSION_W'(s);
      open_isn <= 32'hffff_f000 - s * 32'h0001_0000;
      tick();
      open_valid <= 1'b0;
      tick();
    end

    run_scenarios();

    report_results();
    $display("checks %0d, exceptions %0d, frames good %0d poisoned %0d, cycles %0d", checks,
             exc_seen, frames_good, frames_poisoned, cycle);
    $display("late fields: before arrival %0d, with it %0d, folded %0d, refused %0d", cover_early,
             cover_same, cover_fold, cover_reject);
    if (errors == 0 && checks > 0 && frames_good > 1000 && frames_poisoned > 0 && order_coverage())
      $display("PASS tx_spec_frame");
    else $display("FAIL tx_spec_frame: %0d errors", errors);
    $finish;
  end

endmodule
