// Cover points of the test plan, bound to mtoe_top
`include "mtoe_defs.vh"

module mtoe_cover #(
    parameter SESSIONS  = `MTOE_SESSIONS,
    parameter SESSION_W = 5
) (
    input logic clk,
    input logic rst
);

  localparam SEQ_W = `MTOE_SEQ_W;
  localparam STATE_W = `MTOE_STATE_W;
  localparam CNT_W = `MTOE_PAGE_CNT_W;

  // Two SEQs on either side of 2^32 and less than 2^30 apart
  function automatic logic straddle(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b + 32'h4000_0000;
    return (a[SEQ_W-1] != b[SEQ_W-1]) && (a[SEQ_W-1] == a[SEQ_W-2]) && (b[SEQ_W-1] == b[SEQ_W-2]) &&
        !diff[SEQ_W-1];
  endfunction

  default clocking @(posedge clk);
  endclocking
  default disable iff (rst);

  // Order results
  wire result_fire = mtoe_top.m_result_valid;
  wire [`MTOE_RESULT_W-1:0] result_code = mtoe_top.m_result_code;
  c_result_sent :
  cover property (result_fire && result_code == `MTOE_RES_SENT);
  c_result_aborted :
  cover property (result_fire && result_code == `MTOE_RES_ABORTED);
  c_result_deadline :
  cover property (result_fire && result_code == `MTOE_RES_DEADLINE);
  c_result_window :
  cover property (result_fire && result_code == `MTOE_RES_WINDOW);
  c_result_state :
  cover property (result_fire && result_code == `MTOE_RES_STATE);
  c_result_refused :
  cover property (result_fire && result_code == `MTOE_RES_REFUSED);
  c_result_length :
  cover property (result_fire && result_code == `MTOE_RES_LENGTH);

  // Drop reasons, parser and session engine
  wire [`MTOE_REASONS-1:0] drop_seen;
  genvar reason;
  generate
    for (reason = 1; reason < `MTOE_REASONS; reason = reason + 1) begin : g_drop
      assign drop_seen[reason] = (mtoe_top.st_rx_valid && mtoe_top.st_rx_reason == reason) ||
                                 (mtoe_top.st_tcp_valid && mtoe_top.st_tcp_reason == reason);
    end
  endgenerate
  assign drop_seen[0] = 1'b0;

  c_drop_mac_error :
  cover property (drop_seen[`MTOE_DROP_MAC_ERROR]);
  c_drop_runt :
  cover property (drop_seen[`MTOE_DROP_RUNT]);
  c_drop_truncated :
  cover property (drop_seen[`MTOE_DROP_TRUNCATED]);
  c_drop_dst_mac :
  cover property (drop_seen[`MTOE_DROP_DST_MAC]);
  c_drop_ethertype :
  cover property (drop_seen[`MTOE_DROP_ETHERTYPE]);
  c_drop_vlan :
  cover property (drop_seen[`MTOE_DROP_VLAN]);
  c_drop_ip_header :
  cover property (drop_seen[`MTOE_DROP_IP_HEADER]);
  c_drop_ip_options :
  cover property (drop_seen[`MTOE_DROP_IP_OPTIONS]);
  c_drop_fragment :
  cover property (drop_seen[`MTOE_DROP_FRAGMENT]);
  c_drop_ip_checksum :
  cover property (drop_seen[`MTOE_DROP_IP_CHECKSUM]);
  c_drop_not_tcp :
  cover property (drop_seen[`MTOE_DROP_NOT_TCP]);
  c_drop_tcp_header :
  cover property (drop_seen[`MTOE_DROP_TCP_HEADER]);
  c_drop_tcp_option :
  cover property (drop_seen[`MTOE_DROP_TCP_OPTION]);
  c_drop_tcp_checksum :
  cover property (drop_seen[`MTOE_DROP_TCP_CHECKSUM]);
  c_drop_no_session :
  cover property (drop_seen[`MTOE_DROP_NO_SESSION]);
  c_drop_paws :
  cover property (drop_seen[`MTOE_DROP_PAWS]);
  c_drop_seq_window :
  cover property (drop_seen[`MTOE_DROP_SEQ_WINDOW]);
  c_drop_out_of_order :
  cover property (drop_seen[`MTOE_DROP_OUT_OF_ORDER]);
  c_drop_rst_challenge :
  cover property (drop_seen[`MTOE_DROP_RST_CHALLENGE]);
  c_drop_rst_invalid :
  cover property (drop_seen[`MTOE_DROP_RST_INVALID]);
  c_drop_syn_challenge :
  cover property (drop_seen[`MTOE_DROP_SYN_CHALLENGE]);
  c_drop_ack_invalid :
  cover property (drop_seen[`MTOE_DROP_ACK_INVALID]);
  c_drop_state :
  cover property (drop_seen[`MTOE_DROP_STATE]);

  // Session states and transitions, on the published state of any session
  wire  [SESSIONS*STATE_W-1:0] state_now = mtoe_top.tcp_state;
  logic [SESSIONS*STATE_W-1:0] state_last;
  always_ff @(posedge clk) state_last <= rst ? {SESSIONS{`MTOE_ST_CLOSED}} : state_now;

  logic [15:0] state_seen;
  logic [15:0] move_seen  [16];
  always_comb begin
    state_seen = '0;
    for (int f = 0; f < 16; f++) move_seen[f] = '0;
    for (int s = 0; s < SESSIONS; s++) begin
      state_seen[state_now[s*STATE_W+:STATE_W]] = 1'b1;
      if (state_now[s*STATE_W+:STATE_W] != state_last[s*STATE_W+:STATE_W])
        move_seen[state_last[s*STATE_W+:STATE_W]][state_now[s*STATE_W+:STATE_W]] = 1'b1;
    end
  end

  c_state_closed :
  cover property (state_seen[`MTOE_ST_CLOSED]);
  c_state_syn_sent :
  cover property (state_seen[`MTOE_ST_SYN_SENT]);
  c_state_syn_received :
  cover property (state_seen[`MTOE_ST_SYN_RECEIVED]);
  c_state_established :
  cover property (state_seen[`MTOE_ST_ESTABLISHED]);
  c_state_fin_wait_1 :
  cover property (state_seen[`MTOE_ST_FIN_WAIT_1]);
  c_state_fin_wait_2 :
  cover property (state_seen[`MTOE_ST_FIN_WAIT_2]);
  c_state_close_wait :
  cover property (state_seen[`MTOE_ST_CLOSE_WAIT]);
  c_state_closing :
  cover property (state_seen[`MTOE_ST_CLOSING]);
  c_state_last_ack :
  cover property (state_seen[`MTOE_ST_LAST_ACK]);
  c_state_time_wait :
  cover property (state_seen[`MTOE_ST_TIME_WAIT]);

  c_move_closed_to_syn_sent :
  cover property (move_seen[`MTOE_ST_CLOSED][`MTOE_ST_SYN_SENT]);
  c_move_syn_sent_to_established :
  cover property (move_seen[`MTOE_ST_SYN_SENT][`MTOE_ST_ESTABLISHED]);
  c_move_syn_sent_to_syn_received :
  cover property (move_seen[`MTOE_ST_SYN_SENT][`MTOE_ST_SYN_RECEIVED]);
  c_move_syn_sent_to_closed :
  cover property (move_seen[`MTOE_ST_SYN_SENT][`MTOE_ST_CLOSED]);
  c_move_syn_received_to_established :
  cover property (move_seen[`MTOE_ST_SYN_RECEIVED][`MTOE_ST_ESTABLISHED]);
  c_move_syn_received_to_closed :
  cover property (move_seen[`MTOE_ST_SYN_RECEIVED][`MTOE_ST_CLOSED]);
  c_move_established_to_fin_wait_1 :
  cover property (move_seen[`MTOE_ST_ESTABLISHED][`MTOE_ST_FIN_WAIT_1]);
  c_move_established_to_close_wait :
  cover property (move_seen[`MTOE_ST_ESTABLISHED][`MTOE_ST_CLOSE_WAIT]);
  c_move_established_to_closed :
  cover property (move_seen[`MTOE_ST_ESTABLISHED][`MTOE_ST_CLOSED]);
  c_move_fin_wait_1_to_fin_wait_2 :
  cover property (move_seen[`MTOE_ST_FIN_WAIT_1][`MTOE_ST_FIN_WAIT_2]);
  c_move_fin_wait_1_to_closing :
  cover property (move_seen[`MTOE_ST_FIN_WAIT_1][`MTOE_ST_CLOSING]);
  c_move_fin_wait_1_to_time_wait :
  cover property (move_seen[`MTOE_ST_FIN_WAIT_1][`MTOE_ST_TIME_WAIT]);
  c_move_fin_wait_1_to_closed :
  cover property (move_seen[`MTOE_ST_FIN_WAIT_1][`MTOE_ST_CLOSED]);
  c_move_fin_wait_2_to_time_wait :
  cover property (move_seen[`MTOE_ST_FIN_WAIT_2][`MTOE_ST_TIME_WAIT]);
  c_move_fin_wait_2_to_closed :
  cover property (move_seen[`MTOE_ST_FIN_WAIT_2][`MTOE_ST_CLOSED]);
  c_move_close_wait_to_last_ack :
  cover property (move_seen[`MTOE_ST_CLOSE_WAIT][`MTOE_ST_LAST_ACK]);
  c_move_close_wait_to_closed :
  cover property (move_seen[`MTOE_ST_CLOSE_WAIT][`MTOE_ST_CLOSED]);
  c_move_closing_to_time_wait :
  cover property (move_seen[`MTOE_ST_CLOSING][`MTOE_ST_TIME_WAIT]);
  c_move_closing_to_closed :
  cover property (move_seen[`MTOE_ST_CLOSING][`MTOE_ST_CLOSED]);
  c_move_last_ack_to_closed :
  cover property (move_seen[`MTOE_ST_LAST_ACK][`MTOE_ST_CLOSED]);
  c_move_time_wait_to_closed :
  cover property (move_seen[`MTOE_ST_TIME_WAIT][`MTOE_ST_CLOSED]);

  // Arbiter grants by class and kind, and cuts by class
  wire grant = mtoe_top.fs_valid && mtoe_top.fs_ready;
  wire [`MTOE_STX_W-1:0] grant_kind = mtoe_top.fs_kind;
  wire ended_cut = mtoe_top.fs_end_valid && mtoe_top.fs_end_cut;
  wire [`MTOE_STX_W-1:0] end_kind = mtoe_top.fs_end_kind;
  wire end_control = (end_kind != `MTOE_STX_ORDER) && (end_kind != `MTOE_STX_RTX_FAST) &&
      (end_kind != `MTOE_STX_RTX_RTO);

  c_grant_order :
  cover property (mtoe_top.u_tx_frame.ord_launch);
  c_grant_rtx_fast :
  cover property (grant && grant_kind == `MTOE_STX_RTX_FAST);
  c_grant_rtx_rto :
  cover property (grant && grant_kind == `MTOE_STX_RTX_RTO);
  c_grant_ack :
  cover property (grant && grant_kind == `MTOE_STX_ACK);
  c_grant_dupack :
  cover property (grant && grant_kind == `MTOE_STX_DUPACK);
  c_grant_challenge :
  cover property (grant && grant_kind == `MTOE_STX_CHALLENGE);
  c_grant_rst :
  cover property (grant && grant_kind == `MTOE_STX_RST);
  c_grant_syn :
  cover property (grant && grant_kind == `MTOE_STX_SYN);
  c_grant_fin :
  cover property (grant && grant_kind == `MTOE_STX_FIN);
  c_grant_probe :
  cover property (grant && grant_kind == `MTOE_STX_PROBE);

  c_cut_control :
  cover property (ended_cut && end_control);
  c_cut_rtx_fast :
  cover property (ended_cut && end_kind == `MTOE_STX_RTX_FAST);
  c_cut_rtx_rto :
  cover property (ended_cut && end_kind == `MTOE_STX_RTX_RTO);
  c_poison :
  cover property (mtoe_top.fs_end_valid && mtoe_top.fs_end_poison);

  // Outcome at the deadline, one point per row
  wire deadline_sample = mtoe_top.u_tx_spec.csum_valid;
  wire [`MTOE_RESULT_W-1:0] deadline_code = mtoe_top.u_tx_spec.csum_code;
  wire deadline_commit = mtoe_top.u_tx_spec.commit_all;
  wire deadline_payload = mtoe_top.u_tx_spec.payload_all;
  wire deadline_fold = mtoe_top.u_tx_spec.fold_now;

  c_deadline_sent :
  cover property (deadline_sample && deadline_code == `MTOE_RES_SENT);
  c_deadline_aborted :
  cover property (deadline_sample && deadline_code == `MTOE_RES_ABORTED);
  c_deadline_no_strobe :
  cover property (deadline_sample && deadline_code == `MTOE_RES_DEADLINE && !deadline_commit);
  c_deadline_payload_short :
  cover property (deadline_sample && deadline_code == `MTOE_RES_DEADLINE && deadline_commit &&
                  !deadline_payload);
  c_deadline_fold_busy :
  cover property (deadline_sample && deadline_code == `MTOE_RES_DEADLINE && deadline_commit &&
                  deadline_payload && deadline_fold);
  c_deadline_abort_converts :
  cover property (mtoe_top.u_tx_spec.abort_convert);
  c_deadline_window :
  cover property (deadline_sample && deadline_code == `MTOE_RES_WINDOW);
  c_deadline_state :
  cover property (deadline_sample && deadline_code == `MTOE_RES_STATE);

  // Pacing phase, as the cycle after the start in which beat 5 is taken
  // (t+7 with the MAC ready in every cycle, t+12 to t+16 at 10 Gb/s).
  // Only orders launched in their start cycle are counted.
  logic [7:0] since_start;
  logic timing_order;
  always_ff @(posedge clk) begin
    if (rst) begin
      since_start  <= '0;
      timing_order <= 1'b0;
    end else if (mtoe_top.u_tx_spec.launch_start) begin
      since_start  <= 8'd1;
      timing_order <= 1'b1;
    end else if (deadline_sample) begin
      timing_order <= 1'b0;
    end else if (since_start != 8'hff) begin
      since_start <= since_start + 8'd1;
    end
  end

  wire phase_sample = deadline_sample && timing_order;
  c_phase_t7 :
  cover property (phase_sample && since_start == 8'd7);
  c_phase_t12 :
  cover property (phase_sample && since_start == 8'd12);
  c_phase_t13 :
  cover property (phase_sample && since_start == 8'd13);
  c_phase_t14 :
  cover property (phase_sample && since_start == 8'd14);
  c_phase_t15 :
  cover property (phase_sample && since_start == 8'd15);
  c_phase_t16 :
  cover property (phase_sample && since_start == 8'd16);

  // Page cap and pool exhaustion
  logic cap_seen;
  always_comb begin
    cap_seen = 1'b0;
    for (int s = 0; s < SESSIONS; s++)
    if (mtoe_top.buf_pages_used[s*CNT_W+:CNT_W] == `MTOE_SESSION_PAGE_CAP) cap_seen = 1'b1;
  end

  c_page_cap :
  cover property (cap_seen);
  c_page_cap_refused :
  cover property (cap_seen && result_fire && result_code == `MTOE_RES_REFUSED);
  c_pool_empty :
  cover property (mtoe_top.buf_free_pages == '0);

  // SEQ wrap in each unit that compares SEQs
  wire [SESSION_W-1:0] event_session = mtoe_top.sev_session;
  wire event_fire = mtoe_top.sev_valid && mtoe_top.sev_ready;
  wire [SEQ_W-1:0] event_rcv_nxt = mtoe_top.tcp_rcv_nxt[event_session*SEQ_W+:SEQ_W];
  wire [SEQ_W-1:0] event_snd_una = mtoe_top.tcp_snd_una[event_session*SEQ_W+:SEQ_W];

  c_wrap_rx_deliver :
  cover property (mtoe_top.ph_hdr_valid && straddle(
      mtoe_top.u_rx_deliver.pred_sel_reg, mtoe_top.ph_hdr_seq
  ));
  c_wrap_rx_tcp_seq :
  cover property (event_fire && straddle(mtoe_top.sev_seq, event_rcv_nxt));
  c_wrap_rx_tcp_ack :
  cover property (event_fire && straddle(mtoe_top.sev_ack, event_snd_una));

  // The buffer compares SND.UNA with the head SEQ for a lookup or a reclaim
  wire buffer_compare = mtoe_top.u_rtx_buf.u_list.sq_state_reg == mtoe_top.u_rtx_buf.u_list.SQ_FETCH;

  c_wrap_rtx_buf :
  cover property (buffer_compare && straddle(
      mtoe_top.u_rtx_buf.u_list.sq_una_reg, mtoe_top.u_rtx_buf.u_list.srec_seq
  ));
  c_wrap_timers_rtt :
  cover property (mtoe_top.u_timers.is_rtt && mtoe_top.u_timers.timing[mtoe_top.u_timers.cmd_session] &&
                  straddle(
      mtoe_top.u_timers.in_tcmd_value_reg, mtoe_top.u_timers.timed_end
  ));
  c_wrap_tx_spec :
  cover property (deadline_sample && straddle(
      mtoe_top.u_tx_spec.order_end_reg, mtoe_top.u_tx_spec.order_limit
  ));

  logic limit_straddle;
  always_comb begin
    limit_straddle = 1'b0;
    for (int s = 0; s < SESSIONS; s++)
    if (straddle(mtoe_top.frame_snd_nxt[s*SEQ_W+:SEQ_W], mtoe_top.tcp_snd_lim[s*SEQ_W+:SEQ_W]))
      limit_straddle = 1'b1;
  end

  c_wrap_tx_spec_ready :
  cover property (limit_straddle);

endmodule

bind mtoe_top mtoe_cover #(
    .SESSIONS (SESSIONS),
    .SESSION_W(SESSION_W)
) u_mtoe_cover (
    .clk(clk),
    .rst(rst)
);
