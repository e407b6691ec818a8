// Maulstick-TOE top level
//
// Every unit is instantiated here and connected by name. Per-session state
// is published by its single owner as flat vectors, session s at bits
// [s*W +: W]. Requests between units carry the value they were decided on.
`include "mtoe_defs.vh"

module mtoe_top #(
    parameter SESSIONS  = `MTOE_SESSIONS,
    parameter SESSION_W = 5,
    parameter PAGES     = `MTOE_PAGES,
    parameter PAGE_W    = 10
) (
    input wire clk,
    input wire rst,

    // MAC receive
    input  wire [`MTOE_DATA_W-1:0] s_mac_rx_tdata,
    input  wire [`MTOE_KEEP_W-1:0] s_mac_rx_tkeep,
    input  wire                    s_mac_rx_tvalid,
    output wire                    s_mac_rx_tready,
    input  wire                    s_mac_rx_tlast,
    input  wire                    s_mac_rx_tuser,

    // MAC transmit
    output wire [`MTOE_DATA_W-1:0] m_mac_tx_tdata,
    output wire [`MTOE_KEEP_W-1:0] m_mac_tx_tkeep,
    output wire                    m_mac_tx_tvalid,
    input  wire                    m_mac_tx_tready,
    output wire                    m_mac_tx_tlast,
    output wire                    m_mac_tx_tuser,

    // Order start
    input  wire                    s_start_valid,
    output wire                    s_start_ready,
    input  wire [   SESSION_W-1:0] s_start_session,
    input  wire [`MTOE_TYPE_W-1:0] s_start_type,

    // Order payload
    input  wire [`MTOE_DATA_W-1:0] s_order_tdata,
    input  wire [`MTOE_KEEP_W-1:0] s_order_tkeep,
    input  wire                    s_order_tvalid,
    output wire                    s_order_tready,
    input  wire                    s_order_tlast,

    // Order late field
    input wire                    s_late_valid,
    input wire [`MTOE_BEAT_W-1:0] s_late_beat,
    input wire [`MTOE_KEEP_W-1:0] s_late_mask,
    input wire [`MTOE_DATA_W-1:0] s_late_data,

    // Order commit and abort strobes
    input wire order_commit,
    input wire order_abort,

    // Order result
    output wire                      m_result_valid,
    output wire [     SESSION_W-1:0] m_result_session,
    output wire [`MTOE_RESULT_W-1:0] m_result_code,
    output wire [   `MTOE_SEQ_W-1:0] m_result_seq,

    // Order readiness per session and message type, bit s*TYPES+t
    output wire [SESSIONS*`MTOE_TYPES-1:0] order_ready,

    // Strategy receive
    output wire [`MTOE_DATA_W-1:0] m_strat_tdata,
    output wire [`MTOE_KEEP_W-1:0] m_strat_tkeep,
    output wire                    m_strat_tvalid,
    output wire                    m_strat_tlast,
    output wire [   SESSION_W-1:0] m_strat_tdest,
    output wire                    m_strat_tuser,

    // Host registers
    input  wire [  `MTOE_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                           s_axil_awvalid,
    output wire                           s_axil_awready,
    input  wire [  `MTOE_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [`MTOE_AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  wire                           s_axil_wvalid,
    output wire                           s_axil_wready,
    output wire [                    1:0] s_axil_bresp,
    output wire                           s_axil_bvalid,
    input  wire                           s_axil_bready,
    input  wire [  `MTOE_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire                           s_axil_arvalid,
    output wire                           s_axil_arready,
    output wire [  `MTOE_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                    1:0] s_axil_rresp,
    output wire                           s_axil_rvalid,
    input  wire                           s_axil_rready,

    // Exceptions
    output wire [`MTOE_EXC_W-1:0] m_exc_tdata,
    output wire                   m_exc_tvalid,
    input  wire                   m_exc_tready
);

  localparam CNT_W = `MTOE_PAGE_CNT_W;

  // Global configuration
  wire [            `MTOE_MAC_W-1:0] cfg_mac_addr;
  wire                               cfg_vlan_en;
  wire [            `MTOE_VID_W-1:0] cfg_vlan_vid;
  wire [                       15:0] cfg_tick_div;
  wire [                       15:0] cfg_ts_div;
  wire [           `MTOE_TIME_W-1:0] cfg_rto_min;
  wire [           `MTOE_TIME_W-1:0] cfg_rto_max;
  wire [           `MTOE_TIME_W-1:0] cfg_rto_init;
  wire [           `MTOE_TIME_W-1:0] cfg_delack;
  wire [           `MTOE_TIME_W-1:0] cfg_keepalive;
  wire [           `MTOE_TIME_W-1:0] cfg_time_wait;
  wire [                        7:0] cfg_retry_limit;
  wire [                       15:0] cfg_chack_limit;

  // Session parameter write bus
  wire                               prm_valid;
  wire                               prm_ready;
  wire                               prm_take;
  wire [              SESSION_W-1:0] prm_session;
  wire [       `MTOE_PRM_ADDR_W-1:0] prm_addr;
  wire [                       31:0] prm_data;

  // Host commands
  wire                               cmd_valid;
  wire                               cmd_ready;
  wire [            `MTOE_CMD_W-1:0] cmd_op;
  wire [              SESSION_W-1:0] cmd_session;
  wire [                       31:0] cmd_data;
  wire                               cmd_done;
  wire [         `MTOE_REFUSE_W-1:0] cmd_refuse;
  wire                               rb_valid;
  wire [          `MTOE_STATE_W-1:0] rb_state;
  wire [            `MTOE_SEQ_W-1:0] rb_snd_una;
  wire [            `MTOE_SEQ_W-1:0] rb_snd_nxt;
  wire [            `MTOE_SEQ_W-1:0] rb_rcv_nxt;
  wire [            `MTOE_SEQ_W-1:0] rb_snd_wnd;
  wire [             `MTOE_TS_W-1:0] rb_ts_recent;
  wire [                       31:0] rb_peer;
  wire [                  CNT_W-1:0] rb_pages;

  // Statistics read port
  wire                               stat_rd_en;
  wire [      `MTOE_AXIL_ADDR_W-1:0] stat_rd_addr;
  wire [      `MTOE_AXIL_DATA_W-1:0] stat_rd_data;

  // Lookup commands
  wire                               lk_cmd_valid;
  wire                               lk_cmd_insert;
  wire [              SESSION_W-1:0] lk_cmd_session;
  wire                               lk_cmd_done;
  wire [         `MTOE_REFUSE_W-1:0] lk_cmd_refuse;

  // Lookup request from the parser and its registered result
  wire                               lk_req_valid;
  wire [             `MTOE_IP_W-1:0] lk_req_peer_ip;
  wire [             `MTOE_IP_W-1:0] lk_req_local_ip;
  wire [           `MTOE_PORT_W-1:0] lk_req_peer_port;
  wire [           `MTOE_PORT_W-1:0] lk_req_local_port;
  wire                               lk_res_valid;
  wire                               lk_res_hit;
  wire [              SESSION_W-1:0] lk_res_session;

  // Template build
  wire                               bld_valid;
  wire                               bld_ready;
  wire [              SESSION_W-1:0] bld_session;
  wire                               bld_full;
  wire                               bld_ts_ok;
  wire                               bld_ws_ok;
  wire                               bld_done;
  wire [               SESSIONS-1:0] tmpl_ready;
  wire [               SESSIONS-1:0] conn_closing;

  // Connection open broadcast
  wire                               open_valid;
  wire [              SESSION_W-1:0] open_session;
  wire [            `MTOE_SEQ_W-1:0] open_isn;

  // Host events to the session engine
  wire                               hev_valid;
  wire                               hev_ready;
  wire [            `MTOE_HEV_W-1:0] hev_op;
  wire [              SESSION_W-1:0] hev_session;
  wire [                       31:0] hev_data;
  wire                               hev_done;
  wire [         `MTOE_REFUSE_W-1:0] hev_refuse;

  // Handshake settled
  wire                               est_valid;
  wire [              SESSION_W-1:0] est_session;
  wire                               est_ts_ok;
  wire                               est_ws_ok;

  // SYN received in SYN-SENT, and the SYN slot rebuilt for the SYN-ACK
  wire                               synrcv_valid;
  wire [              SESSION_W-1:0] synrcv_session;
  wire                               synrcv_ts_ok;
  wire                               synrcv_ws_ok;
  wire [               SESSIONS-1:0] synack_ready;
  wire [               SESSIONS-1:0] frame_busy;
  wire [               SESSIONS-1:0] rst_owed;
  wire [               SESSIONS-1:0] rst_unbuilt;
  wire [               SESSIONS-1:0] tmpl_building;

  // Parsed receive beats and header events
  wire                               pb_valid;
  wire [           `MTOE_DATA_W-1:0] pb_data;
  wire [           `MTOE_KEEP_W-1:0] pb_keep;
  wire                               pb_last;
  wire                               ph_hdr_valid;
  wire                               ph_hdr_ok;
  wire [            `MTOE_SEQ_W-1:0] ph_hdr_seq;
  wire [          `MTOE_FLAGS_W-1:0] ph_hdr_flags;
  wire [                        6:0] ph_hdr_len;
  wire [                       15:0] ph_hdr_payload_len;
  wire                               ph_end_valid;
  wire [         `MTOE_REASON_W-1:0] ph_end_reason;
  wire [            `MTOE_SEQ_W-1:0] ph_end_seq;
  wire [            `MTOE_SEQ_W-1:0] ph_end_ack;
  wire [            `MTOE_WND_W-1:0] ph_end_wnd;
  wire [          `MTOE_FLAGS_W-1:0] ph_end_flags;
  wire [                       15:0] ph_end_payload_len;
  wire                               ph_end_mss_valid;
  wire [            `MTOE_MSS_W-1:0] ph_end_mss;
  wire                               ph_end_ws_valid;
  wire [         `MTOE_WSCALE_W-1:0] ph_end_ws;
  wire                               ph_end_ts_valid;
  wire [             `MTOE_TS_W-1:0] ph_end_tsval;
  wire [             `MTOE_TS_W-1:0] ph_end_tsecr;

  // Segment events from delivery to the session engine
  wire                               sev_valid;
  wire                               sev_ready;
  wire [              SESSION_W-1:0] sev_session;
  wire [            `MTOE_SEQ_W-1:0] sev_seq;
  wire [            `MTOE_SEQ_W-1:0] sev_ack;
  wire [            `MTOE_WND_W-1:0] sev_wnd;
  wire [          `MTOE_FLAGS_W-1:0] sev_flags;
  wire [                       15:0] sev_payload_len;
  wire                               sev_mss_valid;
  wire [            `MTOE_MSS_W-1:0] sev_mss;
  wire                               sev_ws_valid;
  wire [         `MTOE_WSCALE_W-1:0] sev_ws;
  wire                               sev_ts_valid;
  wire [             `MTOE_TS_W-1:0] sev_tsval;
  wire [             `MTOE_TS_W-1:0] sev_tsecr;
  wire                               sev_deliv;
  wire [            `MTOE_SEQ_W-1:0] sev_deliv_seq;
  wire [            `MTOE_SEQ_W-1:0] sev_deliv_end;

  // Verdicts from the session engine to delivery, in event order
  wire                               vd_valid;
  wire [              SESSION_W-1:0] vd_session;
  wire                               vd_good;
  wire [            `MTOE_SEQ_W-1:0] vd_rcv_nxt;

  // Published session-engine state
  wire [ SESSIONS*`MTOE_STATE_W-1:0] tcp_state;
  wire [   SESSIONS*`MTOE_SEQ_W-1:0] tcp_rcv_nxt;
  wire [   SESSIONS*`MTOE_SEQ_W-1:0] tcp_rcv_lim;
  wire                               ts_rd_valid;
  wire [              SESSION_W-1:0] ts_rd_session;
  wire [             `MTOE_TS_W-1:0] ts_rd_data;
  wire [   SESSIONS*`MTOE_SEQ_W-1:0] tcp_snd_una;
  wire [   SESSIONS*`MTOE_SEQ_W-1:0] tcp_snd_lim;

  // Published transmit state
  wire [   SESSIONS*`MTOE_SEQ_W-1:0] frame_snd_nxt;

  // Control and retransmission requests
  wire                               ctl_valid;
  wire [              SESSION_W-1:0] ctl_session;
  wire [            `MTOE_CTL_W-1:0] ctl_kind;
  wire [            `MTOE_SEQ_W-1:0] ctl_seq;
  wire                               rtx_valid;
  wire [              SESSION_W-1:0] rtx_session;
  wire [            `MTOE_RTX_W-1:0] rtx_kind;
  wire [            `MTOE_SEQ_W-1:0] rtx_una;

  // Buffer requests from the session engine
  wire                               reclaim_valid;
  wire [              SESSION_W-1:0] reclaim_session;
  wire                               buf_close_valid;
  wire [              SESSION_W-1:0] buf_close_session;

  // Timer commands and expiries
  wire                               tcmd_valid;
  wire [              SESSION_W-1:0] tcmd_session;
  wire [           `MTOE_TCMD_W-1:0] tcmd_op;
  wire [                       31:0] tcmd_value;
  wire                               tev_valid;
  wire                               tev_ready;
  wire [              SESSION_W-1:0] tev_session;
  wire [            `MTOE_TEV_W-1:0] tev_kind;
  wire                               tev_limit;
  wire                               tev_first;
  wire [             `MTOE_TS_W-1:0] ts_now;
  wire [               SESSIONS-1:0] wnd_blocked;

  // Order frame between the speculative controller and the frame engine
  wire                               ord_req;
  wire [              SESSION_W-1:0] ord_session;
  wire [           `MTOE_TYPE_W-1:0] ord_type;
  wire [            `MTOE_LEN_W-1:0] ord_len;
  wire                               ord_csum_req;
  wire                               ord_csum_go;
  wire                               ord_csum_poison;
  wire [           `MTOE_CSUM_W-1:0] ord_psum;
  wire                               ord_rd_en;
  wire [           `MTOE_BEAT_W-1:0] ord_rd_beat;
  wire [           `MTOE_DATA_W-1:0] ord_rd_data;
  wire [            `MTOE_SEQ_W-1:0] ord_ack;
  wire                               ord_done;
  wire                               arb_hold;

  // Commit broadcast
  wire                               cmt_valid;
  wire [              SESSION_W-1:0] cmt_session;
  wire [            `MTOE_SEQ_W-1:0] cmt_seq;
  wire [            `MTOE_LEN_W-1:0] cmt_len;
  wire [           `MTOE_CSUM_W-1:0] cmt_sum;
  wire [           `MTOE_TYPE_W-1:0] cmt_type;
  wire [            `MTOE_SEQ_W-1:0] cmt_ack;

  // Order in flight
  wire                               spec_busy;
  wire [              SESSION_W-1:0] spec_busy_session;

  // Committed payload into the buffer
  wire                               bw_valid;
  wire [           `MTOE_DATA_W-1:0] bw_data;
  wire                               bw_last;

  // Buffer state
  wire [         SESSIONS*CNT_W-1:0] buf_pages_used;
  wire [                   PAGE_W:0] buf_free_pages;
  wire                               buf_rsv_ready;

  // Retransmission reads
  wire                               rr_req_valid;
  wire                               rr_req_ready;
  wire [              SESSION_W-1:0] rr_req_session;
  wire [            `MTOE_SEQ_W-1:0] rr_req_una;
  wire                               rr_desc_valid;
  wire                               rr_desc_found;
  wire [            `MTOE_SEQ_W-1:0] rr_desc_seq;
  wire [            `MTOE_LEN_W-1:0] rr_desc_len;
  wire [           `MTOE_CSUM_W-1:0] rr_desc_sum;
  wire [           `MTOE_TYPE_W-1:0] rr_desc_type;
  wire                               rr_data_valid;
  wire                               rr_data_ready;
  wire [           `MTOE_DATA_W-1:0] rr_data;
  wire                               rr_done;
  wire                               rr_drop;

  // Template reads
  wire                               tr_en;
  wire [              SESSION_W-1:0] tr_session;
  wire [           `MTOE_SLOT_W-1:0] tr_slot;
  wire [      `MTOE_SLOT_WORD_W-1:0] tr_word;
  wire [           `MTOE_DATA_W-1:0] tr_data;
  wire [               SESSIONS-1:0] tr_vlan;
  wire [               SESSIONS-1:0] tr_ts;
  wire [SESSIONS*`MTOE_WSCALE_W-1:0] tr_shift;
  wire [               SESSIONS-1:0] tr_syn_ws;
  wire [               SESSIONS-1:0] tr_syn_ts;

  // Frame scheduling between arbiter and frame engine
  wire                               fs_valid;
  wire                               fs_ready;
  wire [              SESSION_W-1:0] fs_session;
  wire [            `MTOE_STX_W-1:0] fs_kind;
  wire [          `MTOE_FLAGS_W-1:0] fs_flags;
  wire [           `MTOE_SLOT_W-1:0] fs_slot;
  wire [            `MTOE_SEQ_W-1:0] fs_seq;
  wire [            `MTOE_LEN_W-1:0] fs_len;
  wire [           `MTOE_CSUM_W-1:0] fs_sum;
  wire                               fs_cut;
  wire                               fs_cuttable;
  wire                               fs_rr_release;
  wire                               fs_end_valid;
  wire [              SESSION_W-1:0] fs_end_session;
  wire [            `MTOE_STX_W-1:0] fs_end_kind;
  wire                               fs_end_cut;
  wire                               fs_end_poison;
  wire                               fs_end_sent;

  // Frames sent
  wire                               txs_valid;
  wire [              SESSION_W-1:0] txs_session;
  wire [            `MTOE_STX_W-1:0] txs_kind;

  // Exceptions
  wire                               exc_tcp_valid;
  wire [            `MTOE_EXC_W-1:0] exc_tcp_data;
  wire                               exc_spec_valid;
  wire [            `MTOE_EXC_W-1:0] exc_spec_data;
  wire                               exc_conn_valid;
  wire [            `MTOE_EXC_W-1:0] exc_conn_data;
  wire [                       31:0] exc_dropped;

  // Statistics events
  wire                               st_rx_valid;
  wire [         `MTOE_REASON_W-1:0] st_rx_reason;
  wire                               st_tcp_valid;
  wire [         `MTOE_REASON_W-1:0] st_tcp_reason;
  wire                               st_deliver_valid;

  // Only the template unit can hold a parameter write, and the other units
  // see it in the cycle it is taken
  assign prm_take = prm_valid && prm_ready;

  // Host registers
  mtoe_regs #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W),
      .PAGES    (PAGES),
      .PAGE_W   (PAGE_W)
  ) u_regs (
      .clk            (clk),
      .rst            (rst),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .cfg_mac_addr   (cfg_mac_addr),
      .cfg_vlan_en    (cfg_vlan_en),
      .cfg_vlan_vid   (cfg_vlan_vid),
      .cfg_tick_div   (cfg_tick_div),
      .cfg_ts_div     (cfg_ts_div),
      .cfg_rto_min    (cfg_rto_min),
      .cfg_rto_max    (cfg_rto_max),
      .cfg_rto_init   (cfg_rto_init),
      .cfg_delack     (cfg_delack),
      .cfg_keepalive  (cfg_keepalive),
      .cfg_time_wait  (cfg_time_wait),
      .cfg_retry_limit(cfg_retry_limit),
      .cfg_chack_limit(cfg_chack_limit),
      .prm_valid      (prm_valid),
      .prm_ready      (prm_ready),
      .prm_session    (prm_session),
      .prm_addr       (prm_addr),
      .prm_data       (prm_data),
      .cmd_valid      (cmd_valid),
      .cmd_ready      (cmd_ready),
      .cmd_op         (cmd_op),
      .cmd_session    (cmd_session),
      .cmd_data       (cmd_data),
      .cmd_done       (cmd_done),
      .cmd_refuse     (cmd_refuse),
      .rb_valid       (rb_valid),
      .rb_state       (rb_state),
      .rb_snd_una     (rb_snd_una),
      .rb_snd_nxt     (rb_snd_nxt),
      .rb_rcv_nxt     (rb_rcv_nxt),
      .rb_snd_wnd     (rb_snd_wnd),
      .rb_ts_recent   (rb_ts_recent),
      .rb_peer        (rb_peer),
      .rb_pages       (rb_pages),
      .stat_rd_en     (stat_rd_en),
      .stat_rd_addr   (stat_rd_addr),
      .stat_rd_data   (stat_rd_data),
      .buf_free_pages (buf_free_pages),
      .exc_dropped    (exc_dropped)
  );

  // Counters
  mtoe_stats u_stats (
      .clk             (clk),
      .rst             (rst),
      .st_rx_valid     (st_rx_valid),
      .st_rx_reason    (st_rx_reason),
      .st_tcp_valid    (st_tcp_valid),
      .st_tcp_reason   (st_tcp_reason),
      .st_deliver_valid(st_deliver_valid),
      .txs_valid       (txs_valid),
      .txs_kind        (txs_kind),
      .m_result_valid  (m_result_valid),
      .m_result_code   (m_result_code),
      .stat_rd_en      (stat_rd_en),
      .stat_rd_addr    (stat_rd_addr),
      .stat_rd_data    (stat_rd_data)
  );

  // Exception stream
  mtoe_exc u_exc (
      .clk           (clk),
      .rst           (rst),
      .exc_tcp_valid (exc_tcp_valid),
      .exc_tcp_data  (exc_tcp_data),
      .exc_spec_valid(exc_spec_valid),
      .exc_spec_data (exc_spec_data),
      .exc_conn_valid(exc_conn_valid),
      .exc_conn_data (exc_conn_data),
      .m_exc_tdata   (m_exc_tdata),
      .m_exc_tvalid  (m_exc_tvalid),
      .m_exc_tready  (m_exc_tready),
      .exc_dropped   (exc_dropped)
  );

  // Connection manager
  mtoe_conn_mgr #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_conn_mgr (
      .clk              (clk),
      .rst              (rst),
      .cmd_valid        (cmd_valid),
      .cmd_ready        (cmd_ready),
      .cmd_op           (cmd_op),
      .cmd_session      (cmd_session),
      .cmd_data         (cmd_data),
      .cmd_done         (cmd_done),
      .cmd_refuse       (cmd_refuse),
      .rb_valid         (rb_valid),
      .rb_pages         (rb_pages),
      .buf_pages_used   (buf_pages_used),
      .lk_cmd_valid     (lk_cmd_valid),
      .lk_cmd_insert    (lk_cmd_insert),
      .lk_cmd_session   (lk_cmd_session),
      .lk_cmd_done      (lk_cmd_done),
      .lk_cmd_refuse    (lk_cmd_refuse),
      .bld_valid        (bld_valid),
      .bld_ready        (bld_ready),
      .bld_session      (bld_session),
      .bld_full         (bld_full),
      .bld_ts_ok        (bld_ts_ok),
      .bld_ws_ok        (bld_ws_ok),
      .bld_done         (bld_done),
      .tmpl_ready       (tmpl_ready),
      .conn_closing     (conn_closing),
      .open_valid       (open_valid),
      .open_session     (open_session),
      .open_isn         (open_isn),
      .hev_valid        (hev_valid),
      .hev_ready        (hev_ready),
      .hev_op           (hev_op),
      .hev_session      (hev_session),
      .hev_data         (hev_data),
      .hev_done         (hev_done),
      .hev_refuse       (hev_refuse),
      .est_valid        (est_valid),
      .est_session      (est_session),
      .est_ts_ok        (est_ts_ok),
      .est_ws_ok        (est_ws_ok),
      .synrcv_valid     (synrcv_valid),
      .synrcv_session   (synrcv_session),
      .synrcv_ts_ok     (synrcv_ts_ok),
      .synrcv_ws_ok     (synrcv_ws_ok),
      .synack_ready     (synack_ready),
      .frame_busy       (frame_busy),
      .rst_owed         (rst_owed),
      .rst_unbuilt      (rst_unbuilt),
      .tmpl_building    (tmpl_building),
      .tcp_state        (tcp_state),
      .spec_busy        (spec_busy),
      .spec_busy_session(spec_busy_session),
      .exc_conn_valid   (exc_conn_valid),
      .exc_conn_data    (exc_conn_data)
  );

  // Receive parser and validator
  mtoe_rx_parse #(
      .SESSION_W(SESSION_W)
  ) u_rx_parse (
      .clk               (clk),
      .rst               (rst),
      .s_mac_rx_tdata    (s_mac_rx_tdata),
      .s_mac_rx_tkeep    (s_mac_rx_tkeep),
      .s_mac_rx_tvalid   (s_mac_rx_tvalid),
      .s_mac_rx_tready   (s_mac_rx_tready),
      .s_mac_rx_tlast    (s_mac_rx_tlast),
      .s_mac_rx_tuser    (s_mac_rx_tuser),
      .cfg_mac_addr      (cfg_mac_addr),
      .cfg_vlan_en       (cfg_vlan_en),
      .cfg_vlan_vid      (cfg_vlan_vid),
      .lk_req_valid      (lk_req_valid),
      .lk_req_peer_ip    (lk_req_peer_ip),
      .lk_req_local_ip   (lk_req_local_ip),
      .lk_req_peer_port  (lk_req_peer_port),
      .lk_req_local_port (lk_req_local_port),
      .lk_res_valid      (lk_res_valid),
      .lk_res_hit        (lk_res_hit),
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
      .st_rx_valid       (st_rx_valid),
      .st_rx_reason      (st_rx_reason)
  );

  // Session lookup
  mtoe_rx_lookup #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_rx_lookup (
      .clk              (clk),
      .rst              (rst),
      .prm_valid        (prm_take),
      .prm_session      (prm_session),
      .prm_addr         (prm_addr),
      .prm_data         (prm_data),
      .lk_cmd_valid     (lk_cmd_valid),
      .lk_cmd_insert    (lk_cmd_insert),
      .lk_cmd_session   (lk_cmd_session),
      .lk_cmd_done      (lk_cmd_done),
      .lk_cmd_refuse    (lk_cmd_refuse),
      .tcp_state        (tcp_state),
      .lk_req_valid     (lk_req_valid),
      .lk_req_peer_ip   (lk_req_peer_ip),
      .lk_req_local_ip  (lk_req_local_ip),
      .lk_req_peer_port (lk_req_peer_port),
      .lk_req_local_port(lk_req_local_port),
      .lk_res_valid     (lk_res_valid),
      .lk_res_hit       (lk_res_hit),
      .lk_res_session   (lk_res_session)
  );

  // Receive delivery
  mtoe_rx_deliver #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_rx_deliver (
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

  // Session engine
  mtoe_rx_tcp #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_rx_tcp (
      .clk              (clk),
      .rst              (rst),
      .cfg_chack_limit  (cfg_chack_limit),
      .ts_now           (ts_now),
      .sev_valid        (sev_valid),
      .sev_ready        (sev_ready),
      .sev_session      (sev_session),
      .sev_seq          (sev_seq),
      .sev_ack          (sev_ack),
      .sev_wnd          (sev_wnd),
      .sev_flags        (sev_flags),
      .sev_payload_len  (sev_payload_len),
      .sev_mss_valid    (sev_mss_valid),
      .sev_mss          (sev_mss),
      .sev_ws_valid     (sev_ws_valid),
      .sev_ws           (sev_ws),
      .sev_ts_valid     (sev_ts_valid),
      .sev_tsval        (sev_tsval),
      .sev_tsecr        (sev_tsecr),
      .sev_deliv        (sev_deliv),
      .sev_deliv_seq    (sev_deliv_seq),
      .sev_deliv_end    (sev_deliv_end),
      .vd_valid         (vd_valid),
      .vd_session       (vd_session),
      .vd_good          (vd_good),
      .vd_rcv_nxt       (vd_rcv_nxt),
      .prm_valid        (prm_take),
      .prm_session      (prm_session),
      .prm_addr         (prm_addr),
      .prm_data         (prm_data),
      .hev_valid        (hev_valid),
      .hev_ready        (hev_ready),
      .hev_op           (hev_op),
      .hev_session      (hev_session),
      .hev_data         (hev_data),
      .hev_done         (hev_done),
      .hev_refuse       (hev_refuse),
      .rb_state         (rb_state),
      .rb_snd_una       (rb_snd_una),
      .rb_snd_nxt       (rb_snd_nxt),
      .rb_rcv_nxt       (rb_rcv_nxt),
      .rb_snd_wnd       (rb_snd_wnd),
      .rb_ts_recent     (rb_ts_recent),
      .rb_peer          (rb_peer),
      .tev_valid        (tev_valid),
      .tev_ready        (tev_ready),
      .tev_session      (tev_session),
      .tev_kind         (tev_kind),
      .tev_limit        (tev_limit),
      .tev_first        (tev_first),
      .frame_snd_nxt    (frame_snd_nxt),
      .tcp_state        (tcp_state),
      .tcp_rcv_nxt      (tcp_rcv_nxt),
      .tcp_rcv_lim      (tcp_rcv_lim),
      .ts_rd_valid      (ts_rd_valid),
      .ts_rd_session    (ts_rd_session),
      .ts_rd_data       (ts_rd_data),
      .tcp_snd_una      (tcp_snd_una),
      .tcp_snd_lim      (tcp_snd_lim),
      .est_valid        (est_valid),
      .est_session      (est_session),
      .est_ts_ok        (est_ts_ok),
      .est_ws_ok        (est_ws_ok),
      .synrcv_valid     (synrcv_valid),
      .synrcv_session   (synrcv_session),
      .synrcv_ts_ok     (synrcv_ts_ok),
      .synrcv_ws_ok     (synrcv_ws_ok),
      .ctl_valid        (ctl_valid),
      .ctl_session      (ctl_session),
      .ctl_kind         (ctl_kind),
      .ctl_seq          (ctl_seq),
      .rtx_valid        (rtx_valid),
      .rtx_session      (rtx_session),
      .rtx_kind         (rtx_kind),
      .rtx_una          (rtx_una),
      .reclaim_valid    (reclaim_valid),
      .reclaim_session  (reclaim_session),
      .buf_close_valid  (buf_close_valid),
      .buf_close_session(buf_close_session),
      .tcmd_valid       (tcmd_valid),
      .tcmd_session     (tcmd_session),
      .tcmd_op          (tcmd_op),
      .tcmd_value       (tcmd_value),
      .exc_tcp_valid    (exc_tcp_valid),
      .exc_tcp_data     (exc_tcp_data),
      .st_tcp_valid     (st_tcp_valid),
      .st_tcp_reason    (st_tcp_reason)
  );

  // Timer wheel
  mtoe_timers #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_timers (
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

  // Speculative transmit controller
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
      .prm_valid        (prm_take),
      .prm_session      (prm_session),
      .prm_addr         (prm_addr),
      .prm_data         (prm_data),
      .tcp_state        (tcp_state),
      .tcp_snd_lim      (tcp_snd_lim),
      .frame_snd_nxt    (frame_snd_nxt),
      .tmpl_ready       (tmpl_ready),
      .conn_closing     (conn_closing),
      .buf_pages_used   (buf_pages_used),
      .buf_free_pages   (buf_free_pages),
      .buf_rsv_ready    (buf_rsv_ready),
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

  // Retransmission buffer
  mtoe_rtx_buf #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W),
      .PAGES    (PAGES),
      .PAGE_W   (PAGE_W)
  ) u_rtx_buf (
      .clk              (clk),
      .rst              (rst),
      .cmt_valid        (cmt_valid),
      .cmt_session      (cmt_session),
      .cmt_seq          (cmt_seq),
      .cmt_len          (cmt_len),
      .cmt_sum          (cmt_sum),
      .cmt_type         (cmt_type),
      .bw_valid         (bw_valid),
      .bw_data          (bw_data),
      .bw_last          (bw_last),
      .open_valid       (open_valid),
      .open_session     (open_session),
      .buf_close_valid  (buf_close_valid),
      .buf_close_session(buf_close_session),
      .reclaim_valid    (reclaim_valid),
      .reclaim_session  (reclaim_session),
      .tcp_snd_una      (tcp_snd_una),
      .rr_req_valid     (rr_req_valid),
      .rr_req_ready     (rr_req_ready),
      .rr_req_session   (rr_req_session),
      .rr_req_una       (rr_req_una),
      .rr_desc_valid    (rr_desc_valid),
      .rr_desc_found    (rr_desc_found),
      .rr_desc_seq      (rr_desc_seq),
      .rr_desc_len      (rr_desc_len),
      .rr_desc_sum      (rr_desc_sum),
      .rr_desc_type     (rr_desc_type),
      .rr_data_valid    (rr_data_valid),
      .rr_data_ready    (rr_data_ready),
      .rr_data          (rr_data),
      .rr_done          (rr_done),
      .rr_drop          (rr_drop),
      .buf_pages_used   (buf_pages_used),
      .buf_free_pages   (buf_free_pages),
      .buf_rsv_ready    (buf_rsv_ready)
  );

  // Transmit templates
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

  // Transmit arbiter and control-segment generator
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

  // Frame engine
  mtoe_tx_frame #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_tx_frame (
      .clk            (clk),
      .rst            (rst),
      .m_mac_tx_tdata (m_mac_tx_tdata),
      .m_mac_tx_tkeep (m_mac_tx_tkeep),
      .m_mac_tx_tvalid(m_mac_tx_tvalid),
      .m_mac_tx_tready(m_mac_tx_tready),
      .m_mac_tx_tlast (m_mac_tx_tlast),
      .m_mac_tx_tuser (m_mac_tx_tuser),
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
      .frame_snd_nxt  (frame_snd_nxt),
      .frame_busy     (frame_busy)
  );

endmodule
