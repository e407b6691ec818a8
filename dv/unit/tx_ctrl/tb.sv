// Transmit path unit test: templates, frame engine and arbiter
//
// Expected frames are built here from the session parameters and the
// published state, with both checksums computed over the bytes, and every
// byte on the MAC stream is compared. The speculative controller and the
// retransmission buffer are simple models.
`timescale 1ns / 1ps
`include "mtoe_defs.vh"

module tb;

  localparam int SESSIONS = `MTOE_SESSIONS;
  localparam int SESSION_W = 5;
  localparam int WATCHDOG = 300000;
  localparam int TEST_SESSIONS = 4;
  localparam int MAC_MODES = 3;
  localparam int MODE_PACED = 0;
  localparam int MODE_RANDOM = 1;
  localparam int MODE_FULL = 2;
  localparam int MODE_HOLD = 3;

  // Clock, reset, cycle count
  logic clk = 1'b0;
  logic rst = 1'b1;
  longint cycle = 0;
  int errors = 0;
  int frames_checked = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // DUT signals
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

  logic [`MTOE_DATA_W-1:0] tdata;
  logic [`MTOE_KEEP_W-1:0] tkeep;
  logic tvalid;
  logic tready = 0;
  logic tlast;
  logic tuser;

  logic ord_req = 0;
  logic [SESSION_W-1:0] ord_session = 0;
  logic [`MTOE_TYPE_W-1:0] ord_type = 0;
  logic [`MTOE_LEN_W-1:0] ord_len = 0;
  logic ord_csum_req;
  logic ord_csum_go;
  logic ord_csum_poison;
  logic [`MTOE_CSUM_W-1:0] ord_psum;
  logic ord_rd_en;
  logic [`MTOE_BEAT_W-1:0] ord_rd_beat;
  logic [`MTOE_DATA_W-1:0] ord_rd_data;
  logic [`MTOE_SEQ_W-1:0] ord_ack;
  logic ord_done;

  logic cmt_valid;
  logic [SESSION_W-1:0] cmt_session;
  logic [`MTOE_LEN_W-1:0] cmt_len;
  logic open_valid = 0;
  logic [SESSION_W-1:0] open_session = 0;
  logic [`MTOE_SEQ_W-1:0] open_isn = 0;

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
  logic rr_desc_valid;
  logic rr_desc_found;
  logic [`MTOE_SEQ_W-1:0] rr_desc_seq;
  logic [`MTOE_LEN_W-1:0] rr_desc_len;
  logic [`MTOE_CSUM_W-1:0] rr_desc_sum;
  logic [`MTOE_TYPE_W-1:0] rr_desc_type;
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
  logic arb_hold;
  logic [SESSIONS-1:0] rst_owed;

  // The builds this testbench starts, reported as the connection manager
  // does: the session of the build requested or running, and its owed RST
  logic [SESSIONS-1:0] build_running = '0;

  always @(posedge clk) begin
    if (rst || bld_done) begin
      build_running <= '0;
    end else if (bld_valid && bld_ready) begin
      build_running <= SESSIONS'(1) << bld_session;
    end
  end

  wire [SESSIONS-1:0] tmpl_building =
      build_running | (bld_valid ? SESSIONS'(1) << bld_session : '0);
  wire [SESSIONS-1:0] rst_unbuilt = rst_owed & tmpl_building;

  // Published state driven by the testbench
  logic [`MTOE_STATE_W-1:0] st_state[SESSIONS];
  logic [31:0] st_rcv_nxt[SESSIONS];
  logic [31:0] st_rcv_lim[SESSIONS];
  logic [31:0] st_ts_recent[SESSIONS];
  logic [31:0] st_snd_una[SESSIONS];
  logic [31:0] st_snd_lim[SESSIONS];
  logic [SESSIONS-1:0] tmpl_ready = '0;
  logic [SESSIONS-1:0] synack_ready = '1;
  logic [`MTOE_TS_W-1:0] ts_now = 32'h1000_0000;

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
      .rst_unbuilt (rst_unbuilt),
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
      // the SYN slot is rebuilt here before a SYN-ACK is asked for, and only
      // the RST cases clear this
      .synack_ready  (synack_ready),
      .tmpl_building (tmpl_building),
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
      .rst_owed      (rst_owed)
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
      .synack_ready   (synack_ready),
      .tcp_rcv_nxt    (tcp_rcv_nxt),
      .tcp_rcv_lim    (tcp_rcv_lim),
      .ts_rd_valid    (ts_rd_valid),
      .ts_rd_session  (ts_rd_session),
      .ts_rd_data     (ts_rd_data),
      .tcp_snd_una    (tcp_snd_una),
      .ts_now         (ts_now),
      .frame_snd_nxt  (frame_snd_nxt)
  );

  mtoe_tx_frame_window_chk #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_window_chk (
      .clk          (clk),
      .rst          (rst),
      .cmt_valid    (cmt_valid),
      .cmt_session  (cmt_session),
      .open_valid   (open_valid),
      .open_session (open_session),
      .frame_snd_nxt(frame_snd_nxt),
      .tcp_snd_una  (tcp_snd_una),
      .tcp_snd_lim  (tcp_snd_lim)
  );

  // Reference model of what the frame engine owns
  logic [31:0] m_snd_nxt[SESSIONS];
  logic [15:0] m_ip_id[SESSIONS];
  bit m_fin_sent[SESSIONS];
  bit m_ts_on[SESSIONS];
  logic [3:0] m_shift[SESSIONS];

  `include "mtoe_tb_pace.svh"
  `include "mtoe_tb_frame.svh"

  // Expected control frame from the model and the published state
  function automatic bytes_t expect_ctl(int s, int kind, logic [31:0] rst_seq);
    bytes_t none;
    // A RST from the SYN slot has no MSS or window scale, and timestamps
    // only once the slot holds the agreed options
    bit bare = (kind == `MTOE_CTL_RST) && !tmpl_ready[s];
    bit syn_slot = (kind == `MTOE_CTL_SYN);
    bit has_ts = syn_slot ? p_req_ts[s] : (bare ? p_req_ts[s] && synack_ready[s] : m_ts_on[s]);
    logic [7:0] flags;
    logic [31:0] seq;
    case (kind)
      `MTOE_CTL_SYN: begin
        flags = 8'h02;
        seq   = st_snd_una[s];
      end
      `MTOE_CTL_RST: begin
        flags = 8'h04;
        seq   = rst_seq;
      end
      `MTOE_CTL_FIN: begin
        flags = 8'h11;
        seq   = m_fin_sent[s] ? m_snd_nxt[s] - 1 : m_snd_nxt[s];
      end
      `MTOE_CTL_PROBE, `MTOE_CTL_KEEPALIVE: begin
        flags = 8'h10;
        seq   = st_snd_una[s] - 1;
      end
      default: begin
        flags = 8'h10;
        seq   = m_snd_nxt[s];
      end
    endcase
    return build_frame(
        s,
        syn_slot,
        flags,
        seq,
        flags[4] ? st_rcv_nxt[s] : 32'd0,
        window_of(
            s, syn_slot || bare
        ),
        m_ip_id[s],
        has_ts,
        ts_now,
        flags[4] ? st_ts_recent[s] : 32'd0,
        none
    );
  endfunction

  // Model update for a completed good control frame
  function automatic void apply_ctl(int s, int kind);
    m_ip_id[s]++;
    if (kind == `MTOE_CTL_SYN) m_snd_nxt[s] = st_snd_una[s] + 1;
    if (kind == `MTOE_CTL_FIN && !m_fin_sent[s]) begin
      m_snd_nxt[s]++;
      m_fin_sent[s] = 1;
    end
  endfunction

  // MAC model: pacing pattern and frame capture
  class Frame;
    bytes_t data;
    bit user;
    int beats;
    longint first_cycle;
    longint last_cycle;
    longint taken[$];
    bit keep_ok;
  endclass

  int mac_mode = MODE_FULL;
  int mac_phase = 0;
  logic [31:0] lfsr = 32'hACE1_2468;
  Frame rx_q[$];
  Frame rx_cur;
  bit presented = 0;
  longint present_cycle;

  always @(negedge clk) begin
    longint c;
    c = cycle + mac_phase;
    lfsr = {lfsr[30:0], lfsr[31] ^ lfsr[21] ^ lfsr[1] ^ lfsr[0]};
    case (mac_mode)
      MODE_PACED: tready <= pace(c + 1);
      MODE_RANDOM: tready <= lfsr[3:0] > 4'd5;
      MODE_HOLD: tready <= 1'b0;
      default: tready <= 1'b1;
    endcase
  end

  // A frame cut by a reset never ends, so the MAC drops it
  always @(posedge clk) begin
    if (rst) begin
      presented = 0;
    end else if (tvalid) begin
      if (!presented) begin
        presented = 1;
        present_cycle = cycle;
        rx_cur = new();
        rx_cur.first_cycle = cycle;
        rx_cur.keep_ok = 1;
      end
      if (tready) begin
        for (int k = 0; k < 8; k++) begin
          if (tkeep[k]) rx_cur.data.push_back(tdata[k*8+:8]);
        end
        if (!tlast && tkeep != 8'hFF) rx_cur.keep_ok = 0;
        if (tlast && (tkeep == 0 || (tkeep & (tkeep + 8'd1)) != 0)) rx_cur.keep_ok = 0;
        rx_cur.beats++;
        rx_cur.taken.push_back(cycle);
        if (tlast) begin
          rx_cur.user = tuser;
          rx_cur.last_cycle = cycle;
          rx_q.push_back(rx_cur);
          presented = 0;
        end
      end
    end
  end

  // TS.Recent is read only for a frame asked for since reset, and never
  // from the second cycle of reset on
  logic [SESSIONS-1:0] asked = '0;
  logic rst_before = 1'b0;

  always @(posedge clk) begin
    rst_before <= rst;
    if (rst) begin
      asked <= '0;
      if (rst_before && ts_rd_valid) error("TS.Recent read in reset");
    end else begin
      if (ord_req) asked[ord_session] <= 1'b1;
      if (fs_valid && fs_ready) asked[fs_session] <= 1'b1;
      if (ts_rd_valid && !asked[ts_rd_session] && !(ord_req && ord_session == ts_rd_session)
          && !(fs_valid && fs_ready && fs_session == ts_rd_session)) begin
        error($sformatf("TS.Recent of s%0d read with no frame of it since reset", ts_rd_session));
      end
    end
  end

  // Speculative controller model
  bytes_t ord_pay;
  int ord_sess = 0;
  bit ord_poison = 0;
  longint ord_req_cycle = 0;
  logic [15:0] ord_sum;

  assign ord_csum_go = ord_csum_req && !ord_poison;
  assign ord_csum_poison = ord_csum_req && ord_poison;
  assign ord_psum = ord_sum;
  assign cmt_valid = ord_csum_go;
  assign cmt_session = SESSION_W'(ord_sess);
  assign cmt_len = `MTOE_LEN_W'(ord_pay.size());

  always @(posedge clk) begin
    if (ord_req) ord_req_cycle <= cycle;
    if (ord_rd_en) begin
      for (int k = 0; k < 8; k++) begin
        automatic int i = int'(ord_rd_beat) * 8 + k;
        ord_rd_data[k*8+:8] <= (i < ord_pay.size()) ? ord_pay[i] : 8'h00;
      end
    end
  end

  // Buffer reads, for the prefetch checks
  int reads = 0;

  always @(posedge clk) if (rr_req_valid && rr_req_ready) reads <= reads + 1;

  // Parameter words sent, and the word a session's register file holds
  typedef struct {
    int session;
    int index;
    logic [31:0] data;
  } prm_word_t;

  prm_word_t prm_sent[$];
  bit prm_watch = 0;
  int prm_stalls = 0;

  always @(posedge clk) begin
    if (!rst && prm_watch && prm_valid && !prm_ready) prm_stalls++;
  end

  function automatic logic [31:0] stored_word(int s, int index);
    logic [45:0] word;
    case (index)
      0: word = u_tx_tmpl.g_prm[0].u_prm_ram.g_col[0].g_rf32.u_macro.mem[s];
      1: word = u_tx_tmpl.g_prm[1].u_prm_ram.g_col[0].g_rf32.u_macro.mem[s];
      2: word = u_tx_tmpl.g_prm[2].u_prm_ram.g_col[0].g_rf32.u_macro.mem[s];
      3: word = u_tx_tmpl.g_prm[3].u_prm_ram.g_col[0].g_rf32.u_macro.mem[s];
      4: word = u_tx_tmpl.g_prm[4].u_prm_ram.g_col[0].g_rf32.u_macro.mem[s];
      5: word = u_tx_tmpl.g_prm[5].u_prm_ram.g_col[0].g_rf32.u_macro.mem[s];
      6: word = u_tx_tmpl.g_prm[6].u_prm_ram.g_col[0].g_rf32.u_macro.mem[s];
      default: word = u_tx_tmpl.g_prm[7].u_prm_ram.g_col[0].g_rf32.u_macro.mem[s];
    endcase
    return word[31:0];
  endfunction

  // One parameter write per cycle whenever the template takes it
  task automatic prm_burst(int count);
    @(negedge clk);
    for (int n = 0; n < count; n++) begin
      int s = 9 + n % 3;
      int index = $urandom % 8;
      logic [31:0] value = $urandom;
      prm_valid   = 1;
      prm_session = SESSION_W'(s);
      prm_addr    = `MTOE_PRM_ADDR_W'((`MTOE_REG_PEER_MAC_LO - `MTOE_REG_SESSION) / 4 + index);
      prm_data    = value;
      prm_sent.push_back('{s, index, value});
      while (!prm_ready) @(negedge clk);
      @(negedge clk);
    end
    prm_valid = 0;
  endtask

  // Stimulus helpers
  task automatic ctl(int s, int kind, logic [31:0] seq = 0);
    @(negedge clk);
    ctl_valid   = 1;
    ctl_session = SESSION_W'(s);
    ctl_kind    = `MTOE_CTL_W'(kind);
    ctl_seq     = seq;
    @(negedge clk);
    ctl_valid = 0;
  endtask

  task automatic rtx(int s, int kind);
    rtx_valid   = 1;
    rtx_session = SESSION_W'(s);
    rtx_kind    = `MTOE_RTX_W'(kind);
    rtx_una     = st_snd_una[s];
    @(negedge clk);
    rtx_valid = 0;
  endtask

  task automatic launch_order(int s, int t, bit poison, int seed);
    ord_pay.delete();
    for (int i = 0; i < p_len[s][t]; i++)
      ord_pay.push_back(8'((i * 37 + seed * 11 + 5) ^ (i >> 3)));
    ord_sum    = payload_sum(ord_pay);
    ord_sess   = s;
    ord_poison = poison;
    ord_req    = 1;
    ord_session = SESSION_W'(s);
    ord_type   = `MTOE_TYPE_W'(t);
    ord_len    = `MTOE_LEN_W'(p_len[s][t]);
    @(negedge clk);
    ord_req = 0;
  endtask

  task automatic get_frame(output Frame f);
    longint start = cycle;
    while (rx_q.size() == 0) begin
      @(negedge clk);
      if (cycle - start > 5000) begin
        $display("FAIL no frame within 5000 cycles at cycle %0d", cycle);
        $fatal(1);
      end
    end
    f = rx_q.pop_front();
  endtask

  function automatic void error(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void compare(Frame got, input bytes_t exp, input string what);
    frames_checked++;
    if (!got.user && got.data.size() >= 54) check_checksums(got.data, what);
    if (got.user) error($sformatf("%s: tuser set on a good frame", what));
    if (!got.keep_ok) error($sformatf("%s: bad tkeep pattern", what));
    if (got.data.size() != exp.size()) begin
      error($sformatf("%s: %0d bytes, expected %0d", what, got.data.size(), exp.size()));
    end
    for (int i = 0; i < exp.size() && i < got.data.size(); i++) begin
      if (got.data[i] !== exp[i]) begin
        error($sformatf("%s: byte %0d is %02x, expected %02x", what, i, got.data[i], exp[i]));
        break;
      end
    end
  endfunction

  // A cut or poisoned frame: every beat but the last matches, and the last has tuser
  function automatic void compare_cut(Frame got, input bytes_t exp, input string what);
    int prefix = (got.beats - 1) * 8;
    int exp_beats = (exp.size() + 7) / 8;
    frames_checked++;
    if (!got.user) error($sformatf("%s: expected tuser on the last beat", what));
    if (got.beats > exp_beats)
      error($sformatf("%s: %0d beats, longer than the frame", what, got.beats));
    for (int i = 0; i < prefix && i < exp.size(); i++) begin
      if (got.data[i] !== exp[i]) begin
        error($sformatf("%s: byte %0d is %02x, expected %02x", what, i, got.data[i], exp[i]));
        break;
      end
    end
  endfunction

  // Both checksums recomputed over the bytes as received, whatever the template held
  function automatic void check_checksums(input bytes_t f, input string what);
    int ip_at = (f[12] == 8'h81 && f[13] == 8'h00) ? 18 : 14;
    int ip_len = int'(f[ip_at] & 8'h0F) * 4;
    int total = {f[ip_at+2], f[ip_at+3]};
    int tcp_at = ip_at + ip_len;
    logic [31:0] acc;
    if (f.size() != ip_at + total) begin
      error($sformatf("%s: IP total length %0d for a %0d-byte frame", what, total, f.size()));
      return;
    end
    if (fold(sum_bytes(f, ip_at, ip_len, 0)) != 16'hFFFF) error({what, ": bad IP checksum"});
    acc = 32'(total - ip_len) + 32'd6;
    acc = sum_bytes(f, ip_at + 12, 8, acc);
    if (fold(sum_bytes(f, tcp_at, total - ip_len, acc)) != 16'hFFFF) begin
      error({what, ": bad TCP checksum"});
    end
  endfunction

  // Published SND.NXT against the model
  function automatic void check_snd_nxt(int s, string what);
    logic [31:0] snd_nxt = frame_snd_nxt[s*32+:32];
    if (snd_nxt !== m_snd_nxt[s]) begin
      error($sformatf("%s: SND.NXT %08x, expected %08x", what, snd_nxt, m_snd_nxt[s]));
    end
  endfunction

  // SYN-ACK of a simultaneous open: the SYN slot is rebuilt with the options
  // agreed with the peer's SYN, then sent with SYN and ACK
  task automatic check_synack(int s, bit ts_ok, bit ws_ok, int kind, string what);
    bytes_t none;
    bytes_t exp;
    Frame f;
    bit has_ts = p_req_ts[s] && ts_ok;
    bit has_ws = p_req_ws[s] && ws_ok;
    bit req_ws = p_req_ws[s];
    build(s, 0, ts_ok, ws_ok);
    if (tr_syn_ts[s] !== has_ts || tr_syn_ws[s] !== has_ws) begin
      error($sformatf("%s: published SYN options ts %0b ws %0b", what, tr_syn_ts[s], tr_syn_ws[s]));
    end

    // The frame builder takes the window-scale option from the request
    p_req_ws[s] = has_ws;
    exp = build_frame(
        s,
        1,
        8'h12,
        st_snd_una[s],
        st_rcv_nxt[s],
        window_of(
            s, 1
        ),
        m_ip_id[s],
        has_ts,
        ts_now,
        st_ts_recent[s],
        none
    );
    p_req_ws[s] = req_ws;
    ctl(s, kind);
    get_frame(f);
    compare(f, exp, what);
    m_ip_id[s]++;
    m_snd_nxt[s] = st_snd_una[s] + 1;
    tick(2);
    check_snd_nxt(s, what);
  endtask

  // Test steps
  task automatic check_ctl(int s, int kind, logic [31:0] seq, string what);
    bytes_t exp;
    Frame   f;
    exp = expect_ctl(s, kind, seq);
    ctl(s, kind, seq);
    get_frame(f);
    compare(f, exp, what);
    apply_ctl(s, kind);
  endtask

  function automatic bytes_t expect_order(int s, int t, logic [31:0] seq, input bytes_t pay);
    return build_frame(
        s,
        0,
        8'h18,
        seq,
        st_rcv_nxt[s],
        window_of(
            s, 0
        ),
        m_ip_id[s],
        m_ts_on[s],
        ts_now,
        st_ts_recent[s],
        pay
    );
  endfunction

  task automatic check_order(int s, int t, bit idle, string what);
    bytes_t exp;
    Frame   f;
    launch_order(s, t, 0, int'(cycle));
    exp = expect_order(s, t, m_snd_nxt[s], ord_pay);
    get_frame(f);
    compare(f, exp, what);
    if (idle && f.first_cycle != ord_req_cycle + 2) begin
      error($sformatf("%s: beat 0 at +%0d cycles, expected +2", what, f.first_cycle - ord_req_cycle
            ));
    end
    if (ord_ack !== st_rcv_nxt[s]) error($sformatf("%s: ord_ack %08x", what, ord_ack));
    b_valid[s] = 1;
    b_seq[s]   = m_snd_nxt[s];
    b_type[s]  = t;
    b_pay[s]   = ord_pay;
    m_snd_nxt[s] += ord_pay.size();
    m_ip_id[s]++;
    tick(2);
    check_snd_nxt(s, what);
  endtask

  task automatic check_poison(int s, int t, string what);
    bytes_t exp;
    Frame   f;
    launch_order(s, t, 1, int'(cycle));
    exp = expect_order(s, t, m_snd_nxt[s], ord_pay);
    get_frame(f);
    compare_cut(f, exp, what);
    if (f.beats != `MTOE_CSUM_BEAT + 1)
      error($sformatf("%s: %0d beats, expected 7", what, f.beats));
    tick(2);
    if (frame_snd_nxt[s*32+:32] !== m_snd_nxt[s]) error($sformatf("%s: SND.NXT moved", what));
  endtask

  function automatic bytes_t expect_rtx(int s);
    return build_frame(
        s,
        0,
        8'h18,
        b_seq[s],
        st_rcv_nxt[s],
        window_of(
            s, 0
        ),
        m_ip_id[s],
        m_ts_on[s],
        ts_now,
        st_ts_recent[s],
        b_pay[s]
    );
  endfunction

  task automatic check_rtx(int s, int kind, string what);
    bytes_t exp;
    Frame   f;
    exp = expect_rtx(s);
    @(negedge clk);
    rtx(s, kind);
    get_frame(f);
    compare(f, exp, what);
    m_ip_id[s]++;
  endtask

  // Control frame cut by an order
  task automatic cut_by_order(int a, int b, int t, string what);
    bytes_t exp_a;
    bytes_t exp_b;
    Frame   fa;
    Frame   fb;
    exp_a = expect_ctl(a, `MTOE_CTL_ACK, 0);
    ctl(a, `MTOE_CTL_ACK);
    while (!(tvalid && tready)) @(negedge clk);
    @(negedge clk);
    launch_order(b, t, 0, int'(cycle));
    exp_b = expect_order(b, t, m_snd_nxt[b], ord_pay);
    get_frame(fa);
    get_frame(fb);
    compare_cut(fa, exp_a, {what, " cut frame"});
    compare(fb, exp_b, {what, " order"});
    if (fb.first_cycle != fa.last_cycle + 1) begin
      error($sformatf(
            "%s: order beat 0 %0d cycles after the cut beat", what, fb.first_cycle - fa.last_cycle
            ));
    end
    b_valid[b] = 1;
    b_seq[b]   = m_snd_nxt[b];
    b_type[b]  = t;
    b_pay[b]   = ord_pay;
    m_snd_nxt[b] += ord_pay.size();
    m_ip_id[b]++;
    exp_a = expect_ctl(a, `MTOE_CTL_ACK, 0);
    get_frame(fa);
    compare(fa, exp_a, {what, " resent"});
    apply_ctl(a, `MTOE_CTL_ACK);
  endtask

  // Control frame cut by a fast retransmission that was prefetched
  task automatic cut_by_fast(int a, int r, string what);
    bytes_t exp_a;
    bytes_t exp_r;
    Frame fa;
    Frame fr;
    int reads_before = reads;
    @(negedge clk);
    rtx(r, `MTOE_RTX_PREFETCH);
    tick(12);
    if (reads != reads_before + 1) error({what, ": prefetch did not read the buffer"});
    exp_a = expect_ctl(a, `MTOE_CTL_ACK, 0);
    ctl(a, `MTOE_CTL_ACK);
    while (!(tvalid && tready)) @(negedge clk);
    @(negedge clk);
    exp_r = expect_rtx(r);
    rtx(r, `MTOE_RTX_FAST);
    get_frame(fa);
    get_frame(fr);
    compare_cut(fa, exp_a, {what, " cut frame"});
    compare(fr, exp_r, {what, " retransmission"});
    if (fr.first_cycle != fa.last_cycle + 1) begin
      error($sformatf(
            "%s: retransmission %0d cycles after the cut beat", what, fr.first_cycle - fa.last_cycle
            ));
    end
    m_ip_id[r]++;
    exp_a = expect_ctl(a, `MTOE_CTL_ACK, 0);
    get_frame(fa);
    compare(fa, exp_a, {what, " resent"});
    apply_ctl(a, `MTOE_CTL_ACK);
  endtask

  // Fast retransmission on an idle link after a prefetch
  task automatic fast_idle(int r, string what);
    bytes_t exp_r;
    Frame   fr;
    longint t0;
    @(negedge clk);
    rtx(r, `MTOE_RTX_PREFETCH);
    tick(12);
    exp_r = expect_rtx(r);
    t0 = cycle;
    rtx(r, `MTOE_RTX_FAST);
    get_frame(fr);
    compare(fr, exp_r, what);
    if (fr.first_cycle > t0 + 2) begin
      error($sformatf("%s: first beat %0d cycles after the request", what, fr.first_cycle - t0));
    end
    m_ip_id[r]++;
  endtask

  // A launch in cycle t puts the cut beat right behind the beat on the wire
  // in t: next if that beat is taken in t, else after it
  function automatic void check_cut_place(Frame f, longint t, string what);
    int taken_before = 0;
    bit taken_then = 0;
    foreach (f.taken[i]) begin
      if (f.taken[i] <= t) taken_before++;
      if (f.taken[i] == t) taken_then = 1;
    end
    if (f.beats != taken_before + (taken_then ? 1 : 2)) begin
      error($sformatf(
            "%s: cut beat is beat %0d, %0d beats taken by the launch cycle%s",
            what,
            f.beats - 1,
            taken_before,
            taken_then ? ", the last of them in it" : ""
            ));
    end
  endfunction

  // Model of an order committed on the wire
  function automatic void apply_order(int s, int t);
    b_valid[s] = 1;
    b_seq[s]   = m_snd_nxt[s];
    b_type[s]  = t;
    b_pay[s]   = ord_pay;
    m_snd_nxt[s] += ord_pay.size();
    m_ip_id[s]++;
  endfunction

  // A control frame is cut by an order on its first attempt and again on
  // its retry, and goes out whole on the third with no order behind it
  task automatic cut_again(int a, int b, string what);
    bytes_t exp_a;
    bytes_t exp_b;
    Frame   fa;
    Frame   fb;
    exp_a = expect_ctl(a, `MTOE_CTL_ACK, 0);
    ctl(a, `MTOE_CTL_ACK);
    for (int attempt = 0; attempt < 2; attempt++) begin
      automatic string tag = $sformatf("%s attempt %0d", what, attempt);
      while (!(tvalid && tready)) @(negedge clk);
      @(negedge clk);
      launch_order(b, attempt, 0, int'(cycle));
      exp_b = expect_order(b, attempt, m_snd_nxt[b], ord_pay);
      get_frame(fa);
      get_frame(fb);
      compare_cut(fa, exp_a, tag);
      check_cut_place(fa, ord_req_cycle, tag);
      compare(fb, exp_b, {tag, " order"});
      if (fb.first_cycle != fa.last_cycle + 1) begin
        error($sformatf(
              "%s: order beat 0 %0d cycles after the cut beat", tag, fb.first_cycle - fa.last_cycle
              ));
      end
      apply_order(b, attempt);
    end
    exp_a = expect_ctl(a, `MTOE_CTL_ACK, 0);
    get_frame(fa);
    compare(fa, exp_a, {what, " third attempt"});
    apply_ctl(a, `MTOE_CTL_ACK);
  endtask

  // A fast retransmission never cuts an order, and holds order starts while it waits
  task automatic fast_behind_order(int b, int r, string what);
    bytes_t exp_b;
    bytes_t exp_r;
    Frame   fb;
    Frame   fr;
    @(negedge clk);
    rtx(r, `MTOE_RTX_PREFETCH);
    tick(12);
    launch_order(b, 3, 0, int'(cycle));
    exp_b = expect_order(b, 3, m_snd_nxt[b], ord_pay);
    while (!(tvalid && tready)) @(negedge clk);
    tick(3);
    exp_r = expect_rtx(r);
    rtx(r, `MTOE_RTX_FAST);
    if (!arb_hold) error({what, ": arb_hold low while the fast retransmission waits"});
    get_frame(fb);
    get_frame(fr);
    compare(fb, exp_b, {what, " order"});
    compare(fr, exp_r, {what, " retransmission"});
    m_snd_nxt[b] += ord_pay.size();
    m_ip_id[b]++;
    m_ip_id[r]++;
  endtask

  // A fast retransmission that leaves within 2 cycles of its request
  task automatic fast_prompt(int r, string what);
    bytes_t exp_r;
    Frame   fr;
    longint t0;
    exp_r = expect_rtx(r);
    t0 = cycle;
    rtx(r, `MTOE_RTX_FAST);
    get_frame(fr);
    compare(fr, exp_r, what);
    if (fr.first_cycle > t0 + 2) begin
      error($sformatf("%s: first beat %0d cycles after the request", what, fr.first_cycle - t0));
    end
    m_ip_id[r]++;
  endtask

  // A held PREFETCH stays when another session prefetches, and the newer
  // one is read once the first session's frame has ended, so both FAST
  // requests leave at once
  task automatic prefetch_kept(int r, int q, string what);
    int reads_before;
    @(negedge clk);
    reads_before = reads;
    rtx(r, `MTOE_RTX_PREFETCH);
    tick(12);
    rtx(q, `MTOE_RTX_PREFETCH);
    tick(12);
    fast_prompt(r, {what, " first session"});
    tick(12);
    if (reads != reads_before + 2) begin
      error($sformatf("%s: %0d buffer reads, expected 2", what, reads - reads_before));
    end
    fast_prompt(q, {what, " second session"});
  endtask

  // A held PREFETCH that gives way to another session's FAST is read again
  // after that frame, also when the newer PREFETCH sat in the queue
  task automatic prefetch_requeued(int r, int q, string what);
    bytes_t exp_q;
    Frame   fq;
    @(negedge clk);
    rtx(r, `MTOE_RTX_PREFETCH);
    tick(12);
    rtx(q, `MTOE_RTX_PREFETCH);
    tick(4);
    exp_q = expect_rtx(q);
    rtx(q, `MTOE_RTX_FAST);
    get_frame(fq);
    compare(fq, exp_q, {what, " second session"});
    m_ip_id[q]++;
    tick(12);
    fast_prompt(r, {what, " first session"});
  endtask

  // A FAST or RTO retransmission whose descriptor is still being read goes
  // before a control request made in the same cycle, so the control frame is
  // neither granted ahead of it nor cut by it
  task automatic rtx_before_ctl(int a, int r, int kind, string what);
    bytes_t exp_a;
    bytes_t exp_r;
    Frame   fa;
    Frame   fr;
    exp_a = expect_ctl(a, `MTOE_CTL_ACK, 0);
    exp_r = expect_rtx(r);
    @(negedge clk);
    ctl_valid   = 1;
    ctl_session = SESSION_W'(a);
    ctl_kind    = `MTOE_CTL_ACK;
    rtx(r, kind);
    ctl_valid = 0;
    get_frame(fr);
    compare(fr, exp_r, {what, " retransmission"});
    m_ip_id[r]++;
    get_frame(fa);
    compare(fa, exp_a, {what, " control frame"});
    apply_ctl(a, `MTOE_CTL_ACK);
  endtask

  // The MAC holds tready low. A duplicate ACK of session c is presented,
  // an RTO retransmission of session b cuts it, and then session a asks for
  // a fast retransmission with nothing prefetched. Once the MAC takes beats
  // again b's frame is cut on its first beat, and the fast retransmission
  // leaves before b's frame and the duplicate ACK are sent again.
  task automatic fast_behind_rto(int c, int b, int a, string what);
    bytes_t exp_c;
    bytes_t exp_b;
    bytes_t exp_a;
    Frame   f;
    longint begun;
    mac_mode = MODE_HOLD;
    exp_c = expect_ctl(c, `MTOE_CTL_DUPACK, 0);
    ctl(c, `MTOE_CTL_DUPACK);
    while (!tvalid) @(negedge clk);
    exp_b = expect_rtx(b);
    rtx(b, `MTOE_RTX_RTO);
    begun = cycle;
    while (!(fs_valid && fs_ready && fs_kind == `MTOE_STX_RTX_RTO && fs_session == b)) begin
      @(negedge clk);
      if (cycle - begun > 100) begin
        error({what, ": RTO retransmission never granted"});
        return;
      end
    end
    tick(3);
    exp_a = expect_rtx(a);
    rtx(a, `MTOE_RTX_FAST);
    tick(30);
    mac_mode = MODE_FULL;
    get_frame(f);
    compare_cut(f, exp_c, {what, " cut duplicate ACK"});
    get_frame(f);
    compare_cut(f, exp_b, {what, " cut RTO retransmission"});
    if (f.beats != 2) error($sformatf("%s: RTO retransmission cut after %0d beats", what, f.beats));
    get_frame(f);
    compare(f, exp_a, {what, " fast retransmission"});
    m_ip_id[a]++;
    get_frame(f);
    compare(f, exp_b, {what, " RTO retransmission again"});
    m_ip_id[b]++;
    get_frame(f);
    compare(f, exp_c, {what, " duplicate ACK again"});
    apply_ctl(c, `MTOE_CTL_DUPACK);
  endtask

  // A fast retransmission requested while another session's RTO
  // retransmission is on the wire is read while that frame runs, and its
  // launch cuts the frame on its next beat, as an order would. The RTO
  // retransmission is sent again whole afterwards. The fast frame's beat 0
  // comes at most FAST_AFTER_CUT cycles after the cut beat is taken. With
  // a PREFETCH read during the RTO frame, the cut also comes within two
  // beats of the FAST request.
  localparam int FAST_AFTER_CUT = 2;

  task automatic fast_cuts_rto(int b, int a, int beats, string what, bit pref = 0);
    bytes_t exp_b;
    bytes_t exp_a;
    Frame   fb;
    Frame   fa;
    longint t0;
    int     taken;
    bytes_t long_pay;

    // B's segment is long enough to be still on the wire when A's read ends
    for (int i = 0; i < 240; i++) long_pay.push_back(8'(i * 7 + b));
    b_pay[b] = long_pay;
    exp_b = expect_rtx(b);
    @(negedge clk);
    rtx(b, `MTOE_RTX_RTO);
    if (pref) begin
      while (!(presented && rx_cur.beats >= 2)) @(negedge clk);
      rtx(a, `MTOE_RTX_PREFETCH);
    end
    while (!(presented && rx_cur.beats >= beats)) @(negedge clk);
    taken = rx_cur.beats;
    exp_a = expect_rtx(a);
    t0 = cycle;
    rtx(a, `MTOE_RTX_FAST);
    get_frame(fb);
    get_frame(fa);
    compare_cut(fb, exp_b, {what, " cut RTO retransmission"});
    if (pref && fb.beats > taken + 2) begin
      error($sformatf(
            "%s: RTO retransmission cut after %0d beats, %0d taken at the request",
            what,
            fb.beats,
            taken
            ));
    end
    compare(fa, exp_a, {what, " fast retransmission"});
    m_ip_id[a]++;
    if (fa.first_cycle > fb.last_cycle + FAST_AFTER_CUT) begin
      error($sformatf(
            "%s: fast retransmission %0d cycles after the cut beat",
            what,
            fa.first_cycle - fb.last_cycle
            ));
    end
    $display("%s: beat 0 %0d cycles after the request, %0d after the cut beat", what,
             fa.first_cycle - t0, fa.first_cycle - fb.last_cycle);
    get_frame(fb);
    compare(fb, exp_b, {what, " RTO retransmission again"});
    m_ip_id[b]++;
  endtask

  // An RTO retransmission cut by an order is cut again on its retry by a
  // prefetched fast retransmission of another session, and goes out whole
  // on its third attempt
  task automatic fast_cuts_cut_rto(int b, int a, int o, string what);
    bytes_t exp_b;
    bytes_t exp_a;
    bytes_t exp_o;
    Frame   fb;
    Frame   fa;
    Frame   fo;
    int     taken;
    bytes_t long_pay;
    for (int i = 0; i < 240; i++) long_pay.push_back(8'(i * 5 + b));
    b_pay[b] = long_pay;
    exp_b = expect_rtx(b);
    @(negedge clk);
    rtx(b, `MTOE_RTX_RTO);

    // First attempt cut by an order
    while (!(presented && rx_cur.beats >= 3)) @(negedge clk);
    launch_order(o, 1, 0, int'(cycle));
    exp_o = expect_order(o, 1, m_snd_nxt[o], ord_pay);
    get_frame(fb);
    get_frame(fo);
    compare_cut(fb, exp_b, {what, " first attempt"});
    check_cut_place(fb, ord_req_cycle, {what, " first attempt"});
    compare(fo, exp_o, {what, " order"});
    if (fo.first_cycle != fb.last_cycle + 1) begin
      error($sformatf(
            "%s: order beat 0 %0d cycles after the cut beat", what, fo.first_cycle - fb.last_cycle
            ));
    end
    apply_order(o, 1);

    // Retry cut by the fast retransmission
    while (!(presented && rx_cur.beats >= 2)) @(negedge clk);
    rtx(a, `MTOE_RTX_PREFETCH);
    while (!(presented && rx_cur.beats >= 12)) @(negedge clk);
    taken = rx_cur.beats;
    exp_a = expect_rtx(a);
    rtx(a, `MTOE_RTX_FAST);
    get_frame(fb);
    get_frame(fa);
    compare_cut(fb, exp_b, {what, " retry"});
    if (fb.beats > taken + 2) begin
      error($sformatf(
            "%s: retry cut after %0d beats, %0d taken at the request", what, fb.beats, taken));
    end
    compare(fa, exp_a, {what, " fast retransmission"});
    m_ip_id[a]++;
    if (fa.first_cycle > fb.last_cycle + FAST_AFTER_CUT) begin
      error($sformatf(
            "%s: fast retransmission %0d cycles after the cut beat",
            what,
            fa.first_cycle - fb.last_cycle
            ));
    end
    get_frame(fb);
    compare(fb, exp_b, {what, " third attempt"});
    m_ip_id[b]++;
  endtask

  // An RTO retransmission that waited past the starvation limit behind an
  // order the MAC holds ends the hold. A fast retransmission of another
  // session asked for while it is on the wire does not cut it and follows
  // its tlast.
  task automatic fast_behind_held_rto(int b, int a, int o, string what);
    int     mode = mac_mode;
    bytes_t exp_b;
    bytes_t exp_a;
    bytes_t exp_o;
    Frame   fb;
    Frame   fa;
    Frame   fo;
    mac_mode = MODE_HOLD;
    @(negedge clk);
    launch_order(o, 3, 0, int'(cycle));
    exp_o = expect_order(o, 3, m_snd_nxt[o], ord_pay);
    while (!tvalid) @(negedge clk);
    exp_b = expect_rtx(b);
    rtx(b, `MTOE_RTX_RTO);
    tick(`MTOE_STARVE_LIMIT + 20);
    if (!arb_hold) error({what, ": arb_hold low past the starvation limit"});
    mac_mode = mode;
    get_frame(fo);
    compare(fo, exp_o, {what, " order"});
    apply_order(o, 3);

    while (!(presented && rx_cur.beats >= 2)) @(negedge clk);
    rtx(a, `MTOE_RTX_PREFETCH);
    while (!(presented && rx_cur.beats >= 12)) @(negedge clk);
    exp_a = expect_rtx(a);
    rtx(a, `MTOE_RTX_FAST);
    get_frame(fb);
    compare(fb, exp_b, {what, " RTO retransmission"});
    m_ip_id[b]++;
    get_frame(fa);
    compare(fa, exp_a, {what, " fast retransmission"});
    m_ip_id[a]++;

    // Granted in the cycle after the tlast, with beat 0 two cycles later
    if (fa.first_cycle != fb.last_cycle + 3) begin
      error(
          $sformatf(
          "%s: fast retransmission %0d cycles after the tlast", what, fa.first_cycle - fb.last_cycle
          ));
    end
  endtask

  // A session that closes drops every request but the owed RST, whether it
  // closes before the grant, in the cycle of the request or while the
  // requests wait behind an order frame
  task automatic closed_drop(int s, int o, string what);
    bytes_t exp_o;
    bytes_t exp_r;
    Frame f;
    logic [31:0] rst_seq = 32'h2468_ACE0 + 32'(s);

    ctl(s, `MTOE_CTL_ACK);
    st_state[s] = `MTOE_ST_CLOSED;
    tick(40);
    if (rx_q.size() != 0 || tvalid) error({what, ": ACK sent after the close"});

    ctl(s, `MTOE_CTL_DUPACK);
    ctl(s, `MTOE_CTL_CHALLENGE);
    tick(40);
    if (rx_q.size() != 0 || tvalid) error({what, ": request of a CLOSED session sent"});

    st_state[s] = `MTOE_ST_ESTABLISHED;
    launch_order(o, 3, 0, int'(cycle));
    exp_o = expect_order(o, 3, m_snd_nxt[o], ord_pay);
    while (!(tvalid && tready)) @(negedge clk);
    ctl(s, `MTOE_CTL_ACK);
    ctl(s, `MTOE_CTL_DUPACK);
    ctl(s, `MTOE_CTL_CHALLENGE);
    ctl(s, `MTOE_CTL_PROBE);
    ctl(s, `MTOE_CTL_FIN);
    st_state[s] = `MTOE_ST_CLOSED;
    exp_r = expect_ctl(s, `MTOE_CTL_RST, rst_seq);
    ctl(s, `MTOE_CTL_RST, rst_seq);
    get_frame(f);
    compare(f, exp_o, {what, " order"});
    m_snd_nxt[o] += ord_pay.size();
    m_ip_id[o]++;
    get_frame(f);
    compare(f, exp_r, {what, " owed RST"});
    apply_ctl(s, `MTOE_CTL_RST);
    tick(200);
    if (rx_q.size() != 0) error($sformatf("%s: %0d frames after the RST", what, rx_q.size()));

    // The session comes back, and its first request goes out alone
    st_state[s] = `MTOE_ST_ESTABLISHED;
    check_ctl(s, `MTOE_CTL_ACK, 0, {what, " ACK after reopening"});
    tick(40);
    if (rx_q.size() != 0)
      error($sformatf("%s: %0d stale frames after reopening", what, rx_q.size()));
  endtask

  // A pinned read is released whenever its request goes away: a held
  // prefetch whose session closes, before or after its descriptor, an RTO
  // withdrawn by an order start and then closed, and a prefetch with no FAST
  // behind it while another session needs the reader. The model buffer takes
  // no new read while a segment is pinned, so a lost release also stops the
  // other session's retransmission.
  int withdrawals = 0;

  always @(posedge clk) begin
    if (!rst && fs_end_valid && fs_end_cut && !fs_end_sent && fs_end_kind == `MTOE_STX_RTX_RTO)
      withdrawals <= withdrawals + 1;
  end

  task automatic wait_unpinned(int bound, string what);
    longint begun = cycle;
    while (stream_on && cycle - begun < bound) @(negedge clk);
    if (stream_on) begin
      error($sformatf("%s: segment of s%0d still pinned after %0d cycles", what, stream_sess, bound
            ));
      $display("FAIL tx_ctrl: %0d errors in %0d frames", errors, frames_checked);
      $finish;
      return;
    end
  endtask

  task automatic rtx_within(int r, int bound, string what);
    bytes_t exp;
    Frame   f;
    longint begun;
    exp = expect_rtx(r);
    @(negedge clk);
    rtx(r, `MTOE_RTX_RTO);
    begun = cycle;
    while (rx_q.size() == 0 && cycle - begun < bound) @(negedge clk);
    if (rx_q.size() == 0) begin
      error($sformatf("%s: RTO retransmission of s%0d not sent within %0d cycles", what, r, bound));
      $display("FAIL tx_ctrl: %0d errors in %0d frames", errors, frames_checked);
      $finish;
      return;
    end
    f = rx_q.pop_front();
    compare(f, exp, what);
    m_ip_id[r]++;
  endtask

  task automatic pin_release(int s, int r, int o, string what);
    Frame f;
    bytes_t exp_o;
    int withdrawn_then;
    longint begun;

    // Prefetch held, then the session closes
    @(negedge clk);
    rtx(s, `MTOE_RTX_PREFETCH);
    tick(12);
    if (!stream_on || stream_sess != s) error({what, ": prefetch did not pin its segment"});
    st_state[s] = `MTOE_ST_CLOSED;
    wait_unpinned(20, {what, " prefetch then close"});
    rtx_within(r, 200, {what, " RTO after a closed prefetch"});
    st_state[s] = `MTOE_ST_ESTABLISHED;

    // The close lands while the descriptor is read
    @(negedge clk);
    rtx(s, `MTOE_RTX_PREFETCH);
    tick(2);
    st_state[s] = `MTOE_ST_CLOSED;
    tick(6);
    wait_unpinned(20, {what, " close during the prefetch read"});
    rtx_within(r, 200, {what, " RTO after a close during the read"});
    st_state[s] = `MTOE_ST_ESTABLISHED;

    // RTO granted, withdrawn by an order start in the next cycle, then closed
    withdrawn_then = withdrawals;
    @(negedge clk);
    rtx(s, `MTOE_RTX_RTO);
    begun = cycle;
    while (!(fs_valid && fs_ready && fs_kind == `MTOE_STX_RTX_RTO && fs_session == s)) begin
      @(negedge clk);
      if (cycle - begun > 100) begin
        error({what, ": RTO retransmission never granted"});
        return;
      end
    end
    @(negedge clk);
    launch_order(o, 0, 0, int'(cycle));
    exp_o = expect_order(o, 0, m_snd_nxt[o], ord_pay);
    st_state[s] = `MTOE_ST_CLOSED;
    get_frame(f);
    compare(f, exp_o, {what, " order after the withdrawal"});
    m_snd_nxt[o] += ord_pay.size();
    m_ip_id[o]++;
    if (withdrawals != withdrawn_then + 1)
      error({what, ": RTO retransmission was not withdrawn by the start"});
    wait_unpinned(20, {what, " withdrawn RTO then close"});
    rtx_within(r, 200, {what, " RTO after a withdrawn and closed one"});
    tick(40);
    if (rx_q.size() != 0) error({what, ": retransmission of the closed session sent"});
    st_state[s] = `MTOE_ST_ESTABLISHED;

    // Prefetch with no FAST behind it, and another session's RTO
    @(negedge clk);
    rtx(s, `MTOE_RTX_PREFETCH);
    tick(12);
    rtx_within(r, 200, {what, " RTO of another session behind a prefetch"});
    st_snd_una[s] += 1;
    wait_unpinned(20, {what, " prefetch after SND.UNA moved"});
    st_snd_una[s] -= 1;
    tick(20);
  endtask

  // Session open, SYN and handshake
  task automatic connect(int s);
    logic [31:0] isn = 32'hFFFF_FF00 + 32'(s * 64);
    open_connection(s, isn);
    m_snd_nxt[s] = isn;
    m_ip_id[s] = 0;
    m_fin_sent[s] = 0;
    st_state[s] = `MTOE_ST_SYN_SENT;
    st_snd_una[s] = isn;
    st_snd_lim[s] = isn + 1;
    st_rcv_nxt[s] = 0;
    st_rcv_lim[s] = 32'h0004_0000;
    st_ts_recent[s] = 0;
    check_ctl(s, `MTOE_CTL_SYN, 0, $sformatf("SYN s%0d", s));
    if (frame_snd_nxt[s*32+:32] !== isn + 1) error($sformatf("SYN s%0d: SND.NXT not ISN+1", s));

    // Simultaneous open: the peer's SYN crossed ours
    st_state[s] = `MTOE_ST_SYN_RECEIVED;
    st_rcv_nxt[s] = 32'hA000_0001 + 32'(s * 77);
    st_ts_recent[s] = 32'h3300_0000 + 32'(s);
    st_rcv_lim[s] = st_rcv_nxt[s] + 32'd65535;
    for (int k = 0; k < 4; k++) begin
      ts_now += 7;
      check_synack(s, k[0], k[1], `MTOE_CTL_SYNACK, $sformatf(
                   "SYN-ACK s%0d ts_ok %0d ws_ok %0d", s, k[0], k[1]));
    end

    // Handshake settled
    st_state[s] = `MTOE_ST_ESTABLISHED;
    st_snd_una[s] = isn + 1;
    st_snd_lim[s] = isn + 1 + 32'd100000;
    st_rcv_nxt[s] = 32'h5000_0000 + 32'(s * 1000);
    st_rcv_lim[s] = st_rcv_nxt[s] + 32'd262144 + 32'(s * 4096);
    st_ts_recent[s] = 32'h7700_0000 + 32'(s);
    m_ts_on[s] = p_req_ts[s];
    m_shift[s] = p_req_ws[s] ? p_ws[s] : 4'd0;
    build(s, 1, p_req_ts[s], p_req_ws[s]);
    tmpl_ready[s] = 1'b1;
  endtask

  // Back-to-back frames of one session each stamp the IP ID the last one left
  task automatic dupacks_back_to_back(int s, string what);
    bytes_t exp;
    Frame   f;
    longint last_end = 0;
    ctl(s, `MTOE_CTL_DUPACK);
    ctl(s, `MTOE_CTL_DUPACK);
    ctl(s, `MTOE_CTL_DUPACK);
    for (int i = 0; i < 3; i++) begin
      exp = expect_ctl(s, `MTOE_CTL_DUPACK, 0);
      get_frame(f);
      compare(f, exp, $sformatf("%s %0d", what, i));
      if (i > 0 && mac_mode == MODE_FULL && f.first_cycle > last_end + 3) begin
        error($sformatf(
              "%s %0d: %0d cycles after the previous tlast", what, i, f.first_cycle - last_end));
      end
      last_end = f.last_cycle;
      apply_ctl(s, `MTOE_CTL_DUPACK);
    end
  endtask

  // An order starts a few cycles into an ACK of the same session. The ACK
  // is either cut and sent again after the order, or ends good first.
  task automatic order_behind_ack(int s, int delay, string what);
    bytes_t exp;
    Frame   f;
    ctl(s, `MTOE_CTL_ACK);
    while (!(tvalid && tready)) @(negedge clk);
    @(negedge clk);
    tick(delay);
    launch_order(s, 0, 0, int'(cycle));
    get_frame(f);
    if (f.user) begin
      compare_cut(f, expect_ctl(s, `MTOE_CTL_ACK, 0), {what, " cut ACK"});
      exp = expect_order(s, 0, m_snd_nxt[s], ord_pay);
      get_frame(f);
      compare(f, exp, {what, " order"});
      m_snd_nxt[s] += ord_pay.size();
      m_ip_id[s]++;
      exp = expect_ctl(s, `MTOE_CTL_ACK, 0);
      get_frame(f);
      compare(f, exp, {what, " ACK resent"});
      apply_ctl(s, `MTOE_CTL_ACK);
    end else begin
      compare(f, expect_ctl(s, `MTOE_CTL_ACK, 0), {what, " ACK"});
      apply_ctl(s, `MTOE_CTL_ACK);
      exp = expect_order(s, 0, m_snd_nxt[s], ord_pay);
      get_frame(f);
      compare(f, exp, {what, " order"});
      m_snd_nxt[s] += ord_pay.size();
      m_ip_id[s]++;
    end
    b_valid[s] = 1;
    b_seq[s]   = m_snd_nxt[s] - ord_pay.size();
    b_type[s]  = 0;
    b_pay[s]   = ord_pay;
    tick(2);
    if (frame_snd_nxt[s*32+:32] !== m_snd_nxt[s]) error({what, ": SND.NXT"});
  endtask

  // A session reopened while a RST of its old connection is still on the
  // wire. The new connection starts from IP ID zero with no FIN sent, also
  // when its first SYN is cut and sent again.
  task automatic reopen_under_rst(int s, int o, string what);
    bytes_t exp;
    Frame f;
    logic [31:0] isn = 32'h0BAD_F00D + 32'(s);
    logic [31:0] rst_seq = m_snd_nxt[s];

    st_state[s] = `MTOE_ST_CLOSED;
    build(s, 0, 1, 1);
    exp = expect_ctl(s, `MTOE_CTL_RST, rst_seq);
    ctl(s, `MTOE_CTL_RST, rst_seq);
    while (!(tvalid && tready)) @(negedge clk);
    open_valid   = 1;
    open_session = SESSION_W'(s);
    open_isn     = isn;
    @(negedge clk);
    open_valid = 0;
    get_frame(f);
    compare(f, exp, {what, " old RST"});
    m_snd_nxt[s] = isn;
    m_ip_id[s] = 0;
    m_fin_sent[s] = 0;

    // First SYN cut by an order of another session
    st_state[s] = `MTOE_ST_SYN_SENT;
    st_snd_una[s] = isn;
    st_snd_lim[s] = isn + 1;
    exp = expect_ctl(s, `MTOE_CTL_SYN, 0);
    ctl(s, `MTOE_CTL_SYN);
    while (!(tvalid && tready)) @(negedge clk);
    @(negedge clk);
    launch_order(o, 1, 0, int'(cycle));
    get_frame(f);
    compare_cut(f, exp, {what, " first SYN"});
    get_frame(f);
    compare(f, expect_order(o, 1, m_snd_nxt[o], ord_pay), {what, " order"});
    b_valid[o] = 1;
    b_seq[o]   = m_snd_nxt[o];
    b_type[o]  = 1;
    b_pay[o]   = ord_pay;
    m_snd_nxt[o] += ord_pay.size();
    m_ip_id[o]++;
    exp = expect_ctl(s, `MTOE_CTL_SYN, 0);
    get_frame(f);
    compare(f, exp, {what, " SYN retry"});
    apply_ctl(s, `MTOE_CTL_SYN);

    // The FIN of the new connection takes a fresh sequence number
    st_state[s]   = `MTOE_ST_ESTABLISHED;
    st_snd_una[s] = isn + 1;
    st_snd_lim[s] = isn + 1 + 32'd100000;
    check_ctl(s, `MTOE_CTL_FIN, 0, {what, " FIN"});
    tick(2);
    check_snd_nxt(s, what);
  endtask

  // A RST owed by a CLOSED session whose control slot is not built leaves
  // from the SYN slot that OPEN built, without options. It does not read that
  // slot while a build of it runs, and after a SYN-ACK rebuild it carries the
  // agreed timestamps.
  task automatic rst_without_slot(int s, string what);
    bytes_t exp;
    Frame f;
    logic [31:0] rst_seq = m_snd_nxt[s];

    st_state[s] = `MTOE_ST_CLOSED;
    tmpl_ready[s] = 1'b0;
    synack_ready[s] = 1'b0;
    check_ctl(s, `MTOE_CTL_RST, rst_seq, {what, " RST from the SYN slot"});

    fork
      build(s, 0, 1, 0);
      begin
        while (!tmpl_building[s]) @(negedge clk);
        ctl(s, `MTOE_CTL_RST, rst_seq + 32'd1);
      end
    join
    if (rx_q.size() != 0 || tvalid) error({what, ": RST read the SYN slot while it was rebuilt"});
    synack_ready[s] = 1'b1;
    exp = expect_ctl(s, `MTOE_CTL_RST, rst_seq + 32'd1);
    get_frame(f);
    compare(f, exp, {what, " RST after the rebuild"});
    apply_ctl(s, `MTOE_CTL_RST);
  endtask

  // A RST owed in SYN-SENT (the answer to an unacceptable ACK) is still
  // waiting behind an order when the session closes from SYN-SENT. It leaves
  // in CLOSED from the SYN slot of that connection, without options, and the
  // session then opens again and sends its SYN and nothing else.
  task automatic rst_after_syn_sent(int s, int o, int t, string what);
    bytes_t exp_r;
    bytes_t exp_o;
    Frame fr;
    Frame fo;
    longint start;
    logic [31:0] old_isn = 32'h5EED_0000 + 32'(s * 3);
    logic [31:0] isn = 32'h7A11_0000 + 32'(s * 5);
    logic [31:0] rst_seq = 32'h0BAD_ACC0 + 32'(s);

    tmpl_ready[s]   = 1'b0;
    synack_ready[s] = 1'b0;
    open_connection(s, old_isn);
    m_snd_nxt[s] = old_isn;
    m_ip_id[s] = 0;
    m_fin_sent[s] = 0;
    st_state[s] = `MTOE_ST_SYN_SENT;
    st_snd_una[s] = old_isn;
    st_snd_lim[s] = old_isn + 1;
    check_ctl(s, `MTOE_CTL_SYN, 0, {what, " SYN"});

    launch_order(o, t, 0, int'(cycle));
    exp_o = expect_order(o, t, m_snd_nxt[o], ord_pay);
    exp_r = expect_ctl(s, `MTOE_CTL_RST, rst_seq);
    ctl(s, `MTOE_CTL_RST, rst_seq);
    st_state[s] = `MTOE_ST_CLOSED;
    get_frame(fo);
    compare(fo, exp_o, {what, " order"});
    b_valid[o] = 1;
    b_seq[o]   = m_snd_nxt[o];
    b_type[o]  = t;
    b_pay[o]   = ord_pay;
    m_snd_nxt[o] += ord_pay.size();
    m_ip_id[o]++;

    start = cycle;
    while (rx_q.size() == 0 && cycle - start < 2000) @(negedge clk);
    if (rx_q.size() == 0) begin
      error({what, ": RST owed in SYN-SENT never sent after the close"});
    end else begin
      get_frame(fr);
      compare(fr, exp_r, {what, " RST in CLOSED"});
      apply_ctl(s, `MTOE_CTL_RST);
    end
    tick(4);
    if (rst_owed[s]) error({what, ": rst_owed after the RST left"});

    open_connection(s, isn);
    m_snd_nxt[s] = isn;
    m_ip_id[s] = 0;
    m_fin_sent[s] = 0;
    st_state[s] = `MTOE_ST_SYN_SENT;
    st_snd_una[s] = isn;
    st_snd_lim[s] = isn + 1;
    check_ctl(s, `MTOE_CTL_SYN, 0, {what, " SYN of the new connection"});
    tick(200);
    if (rx_q.size() != 0) error($sformatf("%s: %0d frames after the SYN", what, rx_q.size()));
    rx_q.delete();
    synack_ready[s] = 1'b1;
  endtask

  // Parameter writes while a RST is owed. After a crossed SYN whose rebuild
  // never ran, the RST leaves from the SYN slot that OPEN built, so with the
  // MAC holding tready low a write of a new peer address is taken at once,
  // and the RST leaves after the stall with the old address and no options.
  // A rebuild already running holds the write until it is done.
  localparam int PRM_ANSWER_BOUND = 200;
  bit prm_taken_seen = 0;
  longint prm_taken_cycle = 0;

  always @(posedge clk) begin
    if (!rst && prm_valid && prm_ready && !prm_taken_seen) begin
      prm_taken_seen  <= 1'b1;
      prm_taken_cycle <= cycle;
    end
  end

  task automatic prm_during_owed_rst(int s, string what);
    bytes_t exp;
    Frame f;
    logic [31:0] rst_seq = 32'h0ACE_0000 + 32'(s);
    logic [31:0] old_ip = p_pip[s];
    logic [31:0] new_ip = 32'h0B0B_0000 + 32'(s * 11);
    longint start;
    longint built = 0;
    int saved_mode = mac_mode;

    open_connection(s, rst_seq - 32'd1);
    m_snd_nxt[s] = rst_seq - 32'd1;
    m_ip_id[s] = 0;
    m_fin_sent[s] = 0;
    tmpl_ready[s] = 1'b0;
    synack_ready[s] = 1'b0;
    st_state[s] = `MTOE_ST_SYN_RECEIVED;
    tick(2);
    st_state[s] = `MTOE_ST_CLOSED;
    mac_mode = MODE_HOLD;
    exp = expect_ctl(s, `MTOE_CTL_RST, rst_seq);
    ctl(s, `MTOE_CTL_RST, rst_seq);
    tick(10);
    prm_taken_seen = 0;
    start = cycle;
    prm_write(s, `MTOE_REG_PEER_IP, new_ip);
    if (!prm_taken_seen || prm_taken_cycle - start > PRM_ANSWER_BOUND) begin
      error($sformatf(
            "%s: parameter write taken %0d cycles after it was presented",
            what,
            prm_taken_cycle - start
            ));
    end
    $display("%s: write taken %0d cycles after it was presented, MAC held", what,
             prm_taken_cycle - start);
    if (rx_q.size() != 0 || !tvalid) error({what, ": RST not held at the MAC"});
    mac_mode = saved_mode;
    get_frame(f);
    compare(f, exp, {what, " RST after the stall"});
    apply_ctl(s, `MTOE_CTL_RST);

    // The write reached the parameters: a rebuild carries the new address
    p_pip[s] = new_ip;
    build(s, 0, 1, 0);
    synack_ready[s] = 1'b1;
    check_ctl(s, `MTOE_CTL_RST, rst_seq + 32'd1, {what, " RST with the new address"});

    // A rebuild running when the RST is owed holds the write until it ends
    synack_ready[s] = 1'b0;
    prm_taken_seen  = 0;
    fork
      begin
        build(s, 0, 1, 0);
        synack_ready[s] = 1'b1;
        built = cycle;
      end
      begin
        while (!tmpl_building[s]) @(negedge clk);
        ctl(s, `MTOE_CTL_RST, rst_seq + 32'd2);
        prm_write(s, `MTOE_REG_PEER_IP, old_ip);
      end
    join
    exp = expect_ctl(s, `MTOE_CTL_RST, rst_seq + 32'd2);
    if (!prm_taken_seen || prm_taken_cycle < built) begin
      error($sformatf(
            "%s: parameter write taken in cycle %0d, rebuild done in %0d",
            what,
            prm_taken_cycle,
            built
            ));
    end
    get_frame(f);
    compare(f, exp, {what, " RST after a running rebuild"});
    apply_ctl(s, `MTOE_CTL_RST);
    p_pip[s] = old_ip;
  endtask

  // rst_owed of a session stays high from the RST request until the RST
  // leaves whole, across a cut by an order and the resend, and falls soon
  // after
  bit owed_watch = 0;
  int owed_session = 0;
  longint owed_cycle[$];
  bit owed_value[$];

  always @(posedge clk) begin
    if (owed_watch) begin
      owed_cycle.push_back(cycle);
      owed_value.push_back(rst_owed[owed_session]);
    end
  end

  // Two RST requests of one session before its grant leave as one RST with
  // the later SEQ. A request in the grant cycle of the first leaves after it.
  task automatic rst_pair(int s, string what);
    bytes_t exp;
    Frame f;
    logic [31:0] early_seq = 32'h5EC0_0001 + 32'(s);
    logic [31:0] late_seq = 32'h5EC0_0100 + 32'(s);

    st_state[s] = `MTOE_ST_CLOSED;

    // Replaced before the grant
    @(negedge clk);
    ctl_valid   = 1;
    ctl_session = SESSION_W'(s);
    ctl_kind    = `MTOE_CTL_W'(`MTOE_CTL_RST);
    ctl_seq     = early_seq;
    @(negedge clk);
    ctl_seq = late_seq;
    @(negedge clk);
    ctl_valid = 0;
    exp = expect_ctl(s, `MTOE_CTL_RST, late_seq);
    get_frame(f);
    compare(f, exp, {what, " replaced SEQ"});
    apply_ctl(s, `MTOE_CTL_RST);
    tick(100);
    if (rx_q.size() != 0) error($sformatf("%s: %0d frames after one RST", what, rx_q.size()));

    // Requested in the grant cycle
    ctl(s, `MTOE_CTL_RST, early_seq);
    while (!(u_tx_arb.ctl_grant && u_tx_arb.cs == SESSION_W'(s))) @(negedge clk);
    ctl_valid   = 1;
    ctl_session = SESSION_W'(s);
    ctl_kind    = `MTOE_CTL_W'(`MTOE_CTL_RST);
    ctl_seq     = late_seq;
    @(negedge clk);
    ctl_valid = 0;
    exp = expect_ctl(s, `MTOE_CTL_RST, early_seq);
    get_frame(f);
    compare(f, exp, {what, " granted RST"});
    apply_ctl(s, `MTOE_CTL_RST);
    exp = expect_ctl(s, `MTOE_CTL_RST, late_seq);
    get_frame(f);
    compare(f, exp, {what, " RST requested in the grant cycle"});
    apply_ctl(s, `MTOE_CTL_RST);
    tick(100);
    if (rx_q.size() != 0) error($sformatf("%s: %0d frames after two RSTs", what, rx_q.size()));
  endtask

  task automatic rst_owed_cut(int s, int o, int t, string what);
    bytes_t exp_r;
    bytes_t exp_o;
    Frame fr;
    Frame fo;
    logic [31:0] rst_seq = 32'h0DD5_1000 + 32'(s);
    longint start;
    longint sent;

    st_state[s]  = `MTOE_ST_CLOSED;
    owed_session = s;
    owed_cycle.delete();
    owed_value.delete();
    exp_r = expect_ctl(s, `MTOE_CTL_RST, rst_seq);
    ctl(s, `MTOE_CTL_RST, rst_seq);
    start = cycle;
    owed_watch = 1;
    while (!(tvalid && tready)) @(negedge clk);
    @(negedge clk);
    launch_order(o, t, 0, int'(cycle));
    exp_o = expect_order(o, t, m_snd_nxt[o], ord_pay);
    get_frame(fr);
    compare_cut(fr, exp_r, {what, " cut RST"});
    get_frame(fo);
    compare(fo, exp_o, {what, " order"});
    b_valid[o] = 1;
    b_seq[o]   = m_snd_nxt[o];
    b_type[o]  = t;
    b_pay[o]   = ord_pay;
    m_snd_nxt[o] += ord_pay.size();
    m_ip_id[o]++;
    exp_r = expect_ctl(s, `MTOE_CTL_RST, rst_seq);
    get_frame(fr);
    compare(fr, exp_r, {what, " RST resent"});
    apply_ctl(s, `MTOE_CTL_RST);
    sent = fr.last_cycle;
    tick(10);
    owed_watch = 0;

    foreach (owed_cycle[i]) begin
      if (owed_cycle[i] >= start && owed_cycle[i] <= sent && !owed_value[i]) begin
        error($sformatf(
              "%s: rst_owed low in cycle %0d, RST sent whole in %0d", what, owed_cycle[i], sent));
        break;
      end
      if (owed_cycle[i] >= sent + 3 && owed_value[i]) begin
        error($sformatf(
              "%s: rst_owed high in cycle %0d, RST sent whole in %0d", what, owed_cycle[i], sent));
        break;
      end
    end
    st_state[s] = `MTOE_ST_ESTABLISHED;
  endtask

  // Reset while an order of session c is on the wire, then OPEN and an
  // order of session s in the first cycle after reset. The order belongs to
  // the new connection (SEQ at the ISN, IP ID 0) and leaves at once.
  task automatic order_after_reset(int c, int s, int t, string what);
    bytes_t exp;
    Frame f;
    int beats = 0;
    logic [31:0] isn = 32'h6000_0000 + 32'(s * 5);

    mac_mode = MODE_FULL;
    launch_order(c, 3, 0, int'(cycle));
    while (beats < 10) begin
      if (tvalid && tready) beats++;
      @(negedge clk);
    end
    rst = 1;
    @(negedge clk);
    repeat (3) begin
      if (tvalid) error({what, ": frame still presented in reset"});
      @(negedge clk);
    end
    rst = 0;
    if (rx_q.size() != 0) error({what, ": the cut frame ended"});
    rx_q.delete();

    m_snd_nxt[s] = isn;
    m_ip_id[s] = 0;
    m_fin_sent[s] = 0;
    st_snd_una[s] = isn;
    st_snd_lim[s] = isn + 32'd100000;
    open_valid = 1;
    open_session = SESSION_W'(s);
    open_isn = isn;
    launch_order(s, t, 0, int'(cycle));
    open_valid = 0;
    exp = expect_order(s, t, isn, ord_pay);
    get_frame(f);
    compare(f, exp, what);
    if (f.first_cycle != ord_req_cycle + 2) begin
      error($sformatf("%s: beat 0 at +%0d cycles, expected +2", what, f.first_cycle - ord_req_cycle
            ));
    end
    m_snd_nxt[s] += ord_pay.size();
    m_ip_id[s]++;
    tick(2);
    check_snd_nxt(s, what);
  endtask

  // A parameter write that the template has taken is kept over a reset
  // that starts in the cycle its response would be valid, or one cycle
  // later, although an order of session a reads the template in those
  // cycles. Session b is CLOSED, and its SYN after the reset carries the new
  // TTL and DSCP.
  int prm_races = 0;

  always @(posedge clk) begin
    if (!rst && prm_handshake && tr_en) prm_races <= prm_races + 1;
  end

  task automatic prm_across_reset(int a, int b, int delay, int gap, string what);
    logic [31:0] isn = 32'h7100_0000 + 32'(delay * 8 + gap);

    p_ttl[b]  = 8'd17;
    p_dscp[b] = 6'd5;
    prm_write(b, `MTOE_REG_IP_PARAMS, {18'd0, p_dscp[b], p_ttl[b]});

    mac_mode = MODE_FULL;
    open_valid = 1;
    open_session = SESSION_W'(a);
    open_isn = isn;
    launch_order(a, 3, 0, int'(cycle));
    open_valid = 0;
    tick(delay);
    p_ttl[b]  = 8'd99;
    p_dscp[b] = 6'd33;
    prm_write(b, `MTOE_REG_IP_PARAMS, {18'd0, p_dscp[b], p_ttl[b]});
    tick(gap);
    rst = 1;
    tick(2);
    rst = 0;
    rx_q.delete();

    m_snd_nxt[b] = isn;
    m_ip_id[b] = 0;
    m_fin_sent[b] = 0;
    st_state[b] = `MTOE_ST_SYN_SENT;
    st_snd_una[b] = isn;
    st_snd_lim[b] = isn + 1;
    tmpl_ready[b] = 1'b0;
    open_connection(b, isn);
    check_ctl(b, `MTOE_CTL_SYN, 0, what);
    st_state[b] = `MTOE_ST_CLOSED;
  endtask

  // Held parameter write under template traffic. Sessions 0 to 3 keep the
  // template port busy with control frames, RTO retransmissions and aborted
  // orders, and session 5, CLOSED with a RST owed, starts a SYN-slot build
  // in the cycle its write is presented. The write waits for the whole
  // build. The wait is counted
  // from the register block's address and data handshake (one cycle before
  // prm_valid) to its bvalid (one cycle after the take).
  localparam int HELD_BOUND_LINE = 300;
  localparam int HELD_BOUND_ANY = 1300;
  localparam int HELD_SESSION = 5;
  localparam int CHAIN_READS = 37;

  bit traffic_on = 0;
  int traffic_rst = -1;
  bit held_watch = 0;
  longint held_present = 0;
  longint held_taken = 0;
  longint held_built = 0;
  int held_reads = 0;
  int read_run = 0;
  int read_run_max = 0;

  // Frames cut one by another read the template with no free cycle between
  // them, but a class cuts only a lower one, so a run holds four frames at most
  always @(posedge clk) begin
    if (rst || !tr_en) begin
      read_run <= 0;
    end else if (traffic_on) begin
      read_run <= read_run + 1;
      if (read_run + 1 > read_run_max) read_run_max <= read_run + 1;
    end
  end

  always @(posedge clk) begin
    if (!rst && bld_done) held_built <= cycle;
    if (!rst && held_watch) begin
      if (held_present == 0) held_present <= cycle;
      if (tr_en) held_reads <= held_reads + 1;
      if (prm_valid && prm_ready) begin
        held_taken <= cycle;
        held_watch <= 1'b0;
      end
    end
  end

  // Control requests every cycle, and the owed RST when asked for
  task automatic traffic_ctl();
    int n = 0;
    while (traffic_on) begin
      // Just after the edge, so a RST asked for at this edge goes out in this cycle
      @(negedge clk);
      #1;
      ctl_valid = 1;
      if (traffic_rst >= 0) begin
        ctl_session = SESSION_W'(traffic_rst);
        ctl_kind    = `MTOE_CTL_RST;
        ctl_seq     = 32'h0DD0_0000 + 32'(n);
        traffic_rst = -1;
      end else begin
        ctl_session = SESSION_W'(n % TEST_SESSIONS);
        ctl_kind    = (n % 3 == 2) ? `MTOE_CTL_CHALLENGE : `MTOE_CTL_ACK;
      end
      n++;
    end
    @(negedge clk);
    ctl_valid = 0;
  endtask

  task automatic traffic_rtx();
    int n = 0;
    while (traffic_on) begin
      tick(150 + 13 * (n % 7));
      rtx(n % TEST_SESSIONS, `MTOE_RTX_RTO);
      n++;
    end
  endtask

  // Aborted orders a few cycles after the last one ends, as the controller
  // starts them (never while arb_hold holds a request after an order)
  task automatic traffic_orders();
    int n = 0;
    while (traffic_on) begin
      tick(1 + n % 5);
      while (arb_hold) @(negedge clk);
      launch_order(n % TEST_SESSIONS, n % 2, 1, n);
      while (!ord_done) @(negedge clk);
      @(negedge clk);
      while (arb_hold) @(negedge clk);
      n++;
    end
  endtask

  task automatic held_write_bound(int mode, int bound, int trials, string what);
    Frame f;
    int   h = HELD_SESSION;
    int   worst = 0;
    int   good = 0;

    // Short stored segments, so a retransmission reads the template in every beat
    for (int s = 0; s < TEST_SESSIONS; s++) begin
      b_valid[s] = 1;
      b_seq[s]   = st_snd_una[s];
      b_type[s]  = 0;
      b_pay[s]   = '{8'h5A, 8'hC3};
    end
    mac_mode = mode;
    read_run_max = 0;
    tmpl_ready[h] = 1'b0;
    st_state[h] = `MTOE_ST_CLOSED;
    traffic_on = 1;
    fork
      traffic_ctl();
      traffic_rtx();
      traffic_orders();
    join_none

    for (int trial = 0; trial < trials; trial++) begin
      string tag = $sformatf("%s trial %0d", what, trial);
      int n = 0;
      int waited;
      tick(60 + 29 * trial);
      // Build, owed RST and the write, all in one cycle
      while (!bld_ready) @(negedge clk);
      held_present = 0;
      held_built = 0;
      held_reads = 0;
      held_watch = 1;
      prm_valid = 1;
      prm_session = SESSION_W'(h);
      prm_addr = `MTOE_PRM_ADDR_W'((`MTOE_REG_PEER_IP - `MTOE_REG_SESSION) / 4);
      prm_data = p_pip[h];
      bld_valid = 1;
      bld_session = SESSION_W'(h);
      bld_full = 0;
      bld_ts_ok = 1;
      bld_ws_ok = 1;
      traffic_rst = h;
      @(negedge clk);
      bld_valid = 0;
      while (held_watch) begin
        @(negedge clk);
        if (cycle - held_present > 5 * bound) break;
      end
      prm_valid = 0;

      waited = int'(held_taken - held_present) + 2;
      if (held_watch) begin
        error({tag, ": write not taken"});
        held_watch = 0;
      end else if (waited > bound) begin
        error($sformatf("%s: write answered after %0d cycles, bound %0d", tag, waited, bound));
      end
      if (held_built == 0 || held_taken <= held_built) begin
        error($sformatf("%s: taken in cycle %0d, build done in %0d", tag, held_taken, held_built));
      end
      if (held_reads * 4 < waited) begin
        error($sformatf("%s: template read in only %0d of %0d cycles", tag, held_reads, waited));
      end
      if (waited > worst) worst = waited;
      $display("%s: answered after %0d cycles, %0d template reads", tag, waited, held_reads);

      // The RST leaves before the next trial
      n = 0;
      while (rst_owed[h] && n < 20000) begin
        @(negedge clk);
        n++;
      end
      if (rst_owed[h]) error({tag, ": RST still owed"});
    end

    // Drain the link, then check the frames that went out whole
    traffic_on = 0;
    wait fork;
    for (int quiet = 0; quiet < 100; quiet++) begin
      @(negedge clk);
      if (tvalid || fs_valid || ord_req) quiet = 0;
    end
    while (rx_q.size() != 0) begin
      f = rx_q.pop_front();
      if (!f.user) begin
        if (!f.keep_ok) error($sformatf("%s: bad tkeep pattern", what));
        check_checksums(f.data, what);
        good++;
      end
    end
    if (read_run_max > CHAIN_READS) begin
      error($sformatf("%s: %0d template reads in a row", what, read_run_max));
    end
    $display("%s: longest wait %0d cycles of %0d, %0d whole frames, %0d reads in a row", what,
             worst, bound, good, read_run_max);
  endtask

  // Main sequence
  initial begin
    for (int s = 0; s < SESSIONS; s++) begin
      st_state[s] = `MTOE_ST_CLOSED;
      st_rcv_nxt[s] = 0;
      st_rcv_lim[s] = 0;
      st_ts_recent[s] = 0;
      st_snd_una[s] = 0;
      st_snd_lim[s] = 0;
      b_valid[s] = 0;
      m_ts_on[s] = 0;
      m_shift[s] = 0;
    end
    tick(5);
    rst = 0;
    tick(2);

    for (int s = 0; s < TEST_SESSIONS; s++) configure(s, 300 + 17 * s);
    for (int s = 0; s < TEST_SESSIONS; s++) connect(s);

    // Parameter writes at the full bus rate while frames run, then a session built from them
    fork
      begin
        for (int i = 0; i < 150; i++) begin
          prm_write(6 + i % 3, `MTOE_REG_PEER_MAC_LO + 12'(4 * (i % 8)), 32'(i * 32'h9E37_79B9));
        end
        configure(5, 200);
      end
    join_none

    for (int mode = 0; mode < MAC_MODES; mode++) begin
      for (int phase = 0; phase < ((mode == MODE_PACED) ? PACE_PERIOD : 1); phase++) begin
        mac_mode  = mode;
        mac_phase = phase;
        $display("MAC mode %0d phase %0d at cycle %0d", mode, mac_phase, cycle);
        for (int s = 0; s < TEST_SESSIONS; s++) begin
          automatic string tag = $sformatf("m%0d p%0d s%0d", mode, mac_phase, s);
          ts_now += 3;
          check_ctl(s, `MTOE_CTL_ACK, 0, {tag, " ACK"});
          st_rcv_nxt[s] += 32'd1234;
          check_ctl(s, `MTOE_CTL_CHALLENGE, 0, {tag, " challenge"});
          check_ctl(s, `MTOE_CTL_PROBE, 0, {tag, " probe"});
          check_ctl(s, `MTOE_CTL_KEEPALIVE, 0, {tag, " keepalive"});
          for (int t = 0; t < 4; t++) begin
            check_order(s, t, 1, $sformatf("%s order type %0d", tag, t));
          end
          check_poison(s, (phase + s) % 4, {tag, " poisoned order"});
          st_snd_una[s] = b_seq[s];
          check_rtx(s, `MTOE_RTX_RTO, {tag, " RTO retransmission"});
          check_ctl(s, `MTOE_CTL_RST, 32'h1357_9BDF + 32'(s), {tag, " RST"});
        end
        cut_by_order(0, 3, 1, $sformatf("m%0d cut by order", mode));
        cut_by_order(1, 2, 2, $sformatf("m%0d cut by order 2", mode));
        cut_by_fast(2, 1, $sformatf("m%0d cut by fast", mode));
        cut_by_fast(3, 0, $sformatf("m%0d cut by fast 2", mode));
        fast_idle(3, $sformatf("m%0d fast after prefetch", mode));
      end
    end

    for (int mode = 0; mode < MAC_MODES; mode++) begin
      mac_mode = mode;
      cut_again(0, 1, $sformatf("m%0d cut again", mode));
      cut_again(3, 2, $sformatf("m%0d cut again 2", mode));
      fast_behind_order(1, 2, $sformatf("m%0d fast behind order", mode));
      prefetch_kept(1, 2, $sformatf("m%0d prefetch kept", mode));
      prefetch_requeued(3, 0, $sformatf("m%0d prefetch read again", mode));
      rtx_before_ctl(0, 1, `MTOE_RTX_FAST, $sformatf("m%0d fast before a control frame", mode));
      rtx_before_ctl(3, 2, `MTOE_RTX_RTO, $sformatf("m%0d RTO before a control frame", mode));
      fast_cuts_rto(1, 2, 10, $sformatf("m%0d fast cuts an RTO retransmission", mode));
      fast_cuts_rto(1, 2, 16, $sformatf("m%0d prefetched fast cuts an RTO retransmission", mode),
                    1);
      fast_cuts_cut_rto(1, 2, 3, $sformatf("m%0d fast cuts a cut RTO retransmission", mode));
      fast_behind_held_rto(1, 2, 3, $sformatf("m%0d fast behind a held RTO retransmission", mode));
    end
    fast_behind_rto(2, 3, 1, "fast behind a cutting RTO retransmission");

    wait fork;
    connect(5);
    check_ctl(5, `MTOE_CTL_ACK, 0, "ACK s5");
    for (int t = 0; t < 4; t++) check_order(5, t, 1, $sformatf("s5 order type %0d", t));

    // A long burst of parameter writes while orders stream back to back into
    // a MAC that takes every beat: every write is taken in the cycle it is
    // presented, and each word keeps the last value written
    mac_mode  = MODE_FULL;
    prm_watch = 1;
    begin
      bit burst_done = 0;
      int burst_orders = 0;
      fork
        begin
          prm_burst(600);
          burst_done = 1;
        end
        begin
          while (!burst_done) begin
            check_order(burst_orders % TEST_SESSIONS, burst_orders % 2, 1, $sformatf(
                        "order %0d during parameter burst", burst_orders));
            burst_orders++;
          end
        end
      join
      tick(2);
      prm_watch = 0;
      begin
        logic [31:0] last[int];
        foreach (prm_sent[k]) last[prm_sent[k].session*8+prm_sent[k].index] = prm_sent[k].data;
        foreach (last[key]) begin
          if (stored_word(key / 8, key % 8) !== last[key]) begin
            error($sformatf(
                  "s%0d parameter word %0d holds %h after the burst, last written %h",
                  key / 8,
                  key % 8,
                  stored_word(
                      key / 8, key % 8
                  ),
                  last[key]
                  ));
          end
        end
      end
      if (prm_stalls != 0) error($sformatf("the burst was held for %0d cycles", prm_stalls));
      $display("parameter burst: %0d writes, %0d orders, held %0d cycles", prm_sent.size(),
               burst_orders, prm_stalls);
    end

    // Duplicate ACKs are owed one frame each
    begin
      bytes_t exp;
      Frame   f;
      mac_mode = MODE_PACED;
      ctl(2, `MTOE_CTL_DUPACK);
      ctl(2, `MTOE_CTL_DUPACK);
      ctl(2, `MTOE_CTL_DUPACK);
      for (int i = 0; i < 3; i++) begin
        exp = expect_ctl(2, `MTOE_CTL_DUPACK, 0);
        get_frame(f);
        compare(f, exp, $sformatf("duplicate ACK %0d", i));
        apply_ctl(2, `MTOE_CTL_DUPACK);
      end
    end

    // FIN, then its retransmission with the same SEQ
    for (int s = 0; s < TEST_SESSIONS; s++) begin
      check_ctl(s, `MTOE_CTL_FIN, 0, $sformatf("FIN s%0d", s));
      check_ctl(s, `MTOE_CTL_FIN, 0, $sformatf("FIN again s%0d", s));
    end

    // IP ID and FIN-sent across back-to-back frames and a reopen
    for (int mode = 0; mode < MAC_MODES; mode++) begin
      mac_mode = mode;
      dupacks_back_to_back(2, $sformatf("m%0d back-to-back duplicate ACK", mode));
      for (int d = 0; d < 12; d++) begin
        order_behind_ack(0, d, $sformatf("m%0d order %0d cycles into an ACK", mode, d));
      end
    end
    mac_mode = MODE_FULL;
    reopen_under_rst(3, 0, "reopen under a RST");
    rst_without_slot(3, "RST without a built slot");
    rst_after_syn_sent(3, 0, 1, "RST owed in SYN-SENT after the close");
    prm_during_owed_rst(3, "parameter write with a RST owed");
    rst_owed_cut(1, 2, 1, "RST owed across a cut");
    rst_pair(1, "two RSTs of one session");

    for (int mode = 0; mode < MAC_MODES; mode++) begin
      mac_mode = mode;
      closed_drop(1, 2, $sformatf("m%0d closed session", mode));
    end

    for (int mode = 0; mode < MAC_MODES; mode++) begin
      mac_mode = mode;
      pin_release(1, 2, 0, $sformatf("m%0d pin release", mode));
    end

    held_write_bound(MODE_PACED, HELD_BOUND_LINE, 8, "held write, paced MAC");
    held_write_bound(MODE_FULL, HELD_BOUND_ANY, 8, "held write, MAC taking every beat");

    order_after_reset(1, 0, 2, "order in the first cycle after reset");

    configure(6, 100);
    prm_races = 0;
    for (int delay = 0; delay < 5; delay++) begin
      for (int gap = 0; gap < 2; gap++) begin
        prm_across_reset(0, 6, delay, gap, $sformatf(
                         "SYN after a reset %0d cycles after a parameter write %0d cycles into an order",
                         gap + 1,
                         delay
                         ));
      end
    end
    if (prm_races < 5) error($sformatf("only %0d of 10 writes met a template read", prm_races));

    // Session 2 reconnects after the reset and stamps TS.Recent again
    tmpl_ready[2] = 1'b0;
    connect(2);
    check_order(2, 1, 1, "s2 order after reset");

    tick(20);
    if (rx_q.size() != 0) error($sformatf("%0d unexpected frames", rx_q.size()));
    if (errors == 0 && frames_checked > 0) begin
      $display("PASS tx_ctrl: %0d frames checked", frames_checked);
    end else begin
      $display("FAIL tx_ctrl: %0d errors in %0d frames", errors, frames_checked);
    end
    $finish;
  end

endmodule
