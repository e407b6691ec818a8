// Read-modify-write forwarding of the session word in the session engine
`include "mtoe_defs.vh"

module rx_tcp_forward #(
    parameter SESSIONS  = 2,
    parameter SESSION_W = 1
) (
    input wire clk,
    input wire rst,
    input wire [15:0] cfg_chack_limit,
    input wire [`MTOE_TS_W-1:0] ts_now,
    input wire sev_valid,
    input wire [SESSION_W-1:0] sev_session,
    input wire [`MTOE_SEQ_W-1:0] sev_seq,
    input wire [`MTOE_SEQ_W-1:0] sev_ack,
    input wire [`MTOE_WND_W-1:0] sev_wnd,
    input wire [`MTOE_FLAGS_W-1:0] sev_flags,
    input wire [15:0] sev_payload_len,
    input wire sev_mss_valid,
    input wire [`MTOE_MSS_W-1:0] sev_mss,
    input wire sev_ws_valid,
    input wire [`MTOE_WSCALE_W-1:0] sev_ws,
    input wire sev_ts_valid,
    input wire [`MTOE_TS_W-1:0] sev_tsval,
    input wire [`MTOE_TS_W-1:0] sev_tsecr,
    input wire sev_deliv,
    input wire [`MTOE_SEQ_W-1:0] sev_deliv_seq,
    input wire [`MTOE_SEQ_W-1:0] sev_deliv_end,
    input wire prm_valid,
    input wire [SESSION_W-1:0] prm_session,
    input wire [`MTOE_PRM_ADDR_W-1:0] prm_addr,
    input wire [31:0] prm_data,
    input wire hev_valid,
    input wire [`MTOE_HEV_W-1:0] hev_op,
    input wire [SESSION_W-1:0] hev_session,
    input wire [31:0] hev_data,
    input wire tev_valid,
    input wire [SESSION_W-1:0] tev_session,
    input wire [`MTOE_TEV_W-1:0] tev_kind,
    input wire tev_limit,
    input wire [SESSIONS*`MTOE_SEQ_W-1:0] frame_snd_nxt,
    input wire ts_rd_valid,
    input wire [SESSION_W-1:0] ts_rd_session,

    input wire [SESSION_W-1:0] watch
);

  localparam WORD_W = 11 * `MTOE_SEQ_W + `MTOE_MSS_W + 2 * `MTOE_WSCALE_W + 8;

  wire sev_ready;
  wire vd_valid;
  wire [SESSION_W-1:0] vd_session;
  wire vd_good;
  wire [`MTOE_SEQ_W-1:0] vd_rcv_nxt;
  wire hev_ready;
  wire hev_done;
  wire [`MTOE_REFUSE_W-1:0] hev_refuse;
  wire [`MTOE_STATE_W-1:0] rb_state;
  wire [`MTOE_SEQ_W-1:0] rb_snd_una;
  wire [`MTOE_SEQ_W-1:0] rb_snd_nxt;
  wire [`MTOE_SEQ_W-1:0] rb_rcv_nxt;
  wire [`MTOE_SEQ_W-1:0] rb_snd_wnd;
  wire [`MTOE_TS_W-1:0] rb_ts_recent;
  wire [31:0] rb_peer;
  wire tev_ready;
  wire [SESSIONS*`MTOE_STATE_W-1:0] tcp_state;
  wire [SESSIONS*`MTOE_SEQ_W-1:0] tcp_rcv_nxt;
  wire [SESSIONS*`MTOE_SEQ_W-1:0] tcp_rcv_lim;
  wire [SESSIONS*`MTOE_SEQ_W-1:0] tcp_snd_una;
  wire [SESSIONS*`MTOE_SEQ_W-1:0] tcp_snd_lim;
  wire [`MTOE_TS_W-1:0] ts_rd_data;
  wire est_valid;
  wire [SESSION_W-1:0] est_session;
  wire est_ts_ok;
  wire est_ws_ok;
  wire synrcv_valid;
  wire [SESSION_W-1:0] synrcv_session;
  wire synrcv_ts_ok;
  wire synrcv_ws_ok;
  wire ctl_valid;
  wire [SESSION_W-1:0] ctl_session;
  wire [`MTOE_CTL_W-1:0] ctl_kind;
  wire [`MTOE_SEQ_W-1:0] ctl_seq;
  wire rtx_valid;
  wire [SESSION_W-1:0] rtx_session;
  wire [`MTOE_RTX_W-1:0] rtx_kind;
  wire [`MTOE_SEQ_W-1:0] rtx_una;
  wire reclaim_valid;
  wire [SESSION_W-1:0] reclaim_session;
  wire buf_close_valid;
  wire [SESSION_W-1:0] buf_close_session;
  wire tcmd_valid;
  wire [SESSION_W-1:0] tcmd_session;
  wire [`MTOE_TCMD_W-1:0] tcmd_op;
  wire [31:0] tcmd_value;
  wire exc_tcp_valid;
  wire [`MTOE_EXC_W-1:0] exc_tcp_data;
  wire st_tcp_valid;
  wire [`MTOE_REASON_W-1:0] st_tcp_reason;

  mtoe_rx_tcp #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_tcp (
      .clk(clk),
      .rst(rst),
      .cfg_chack_limit(cfg_chack_limit),
      .ts_now(ts_now),
      .sev_valid(sev_valid),
      .sev_session(sev_session),
      .sev_seq(sev_seq),
      .sev_ack(sev_ack),
      .sev_wnd(sev_wnd),
      .sev_flags(sev_flags),
      .sev_payload_len(sev_payload_len),
      .sev_mss_valid(sev_mss_valid),
      .sev_mss(sev_mss),
      .sev_ws_valid(sev_ws_valid),
      .sev_ws(sev_ws),
      .sev_ts_valid(sev_ts_valid),
      .sev_tsval(sev_tsval),
      .sev_tsecr(sev_tsecr),
      .sev_deliv(sev_deliv),
      .sev_deliv_seq(sev_deliv_seq),
      .sev_deliv_end(sev_deliv_end),
      .prm_valid(prm_valid),
      .prm_session(prm_session),
      .prm_addr(prm_addr),
      .prm_data(prm_data),
      .hev_valid(hev_valid),
      .hev_op(hev_op),
      .hev_session(hev_session),
      .hev_data(hev_data),
      .tev_valid(tev_valid),
      .tev_session(tev_session),
      .tev_kind(tev_kind),
      .tev_limit(tev_limit),
      .frame_snd_nxt(frame_snd_nxt),
      .ts_rd_valid(ts_rd_valid),
      .ts_rd_session(ts_rd_session),
      .sev_ready(sev_ready),
      .vd_valid(vd_valid),
      .vd_session(vd_session),
      .vd_good(vd_good),
      .vd_rcv_nxt(vd_rcv_nxt),
      .hev_ready(hev_ready),
      .hev_done(hev_done),
      .hev_refuse(hev_refuse),
      .rb_state(rb_state),
      .rb_snd_una(rb_snd_una),
      .rb_snd_nxt(rb_snd_nxt),
      .rb_rcv_nxt(rb_rcv_nxt),
      .rb_snd_wnd(rb_snd_wnd),
      .rb_ts_recent(rb_ts_recent),
      .rb_peer(rb_peer),
      .tev_ready(tev_ready),
      .tcp_state(tcp_state),
      .tcp_rcv_nxt(tcp_rcv_nxt),
      .tcp_rcv_lim(tcp_rcv_lim),
      .tcp_snd_una(tcp_snd_una),
      .tcp_snd_lim(tcp_snd_lim),
      .ts_rd_data(ts_rd_data),
      .est_valid(est_valid),
      .est_session(est_session),
      .est_ts_ok(est_ts_ok),
      .est_ws_ok(est_ws_ok),
      .synrcv_valid(synrcv_valid),
      .synrcv_session(synrcv_session),
      .synrcv_ts_ok(synrcv_ts_ok),
      .synrcv_ws_ok(synrcv_ws_ok),
      .ctl_valid(ctl_valid),
      .ctl_session(ctl_session),
      .ctl_kind(ctl_kind),
      .ctl_seq(ctl_seq),
      .rtx_valid(rtx_valid),
      .rtx_session(rtx_session),
      .rtx_kind(rtx_kind),
      .rtx_una(rtx_una),
      .reclaim_valid(reclaim_valid),
      .reclaim_session(reclaim_session),
      .buf_close_valid(buf_close_valid),
      .buf_close_session(buf_close_session),
      .tcmd_valid(tcmd_valid),
      .tcmd_session(tcmd_session),
      .tcmd_op(tcmd_op),
      .tcmd_value(tcmd_value),
      .exc_tcp_valid(exc_tcp_valid),
      .exc_tcp_data(exc_tcp_data),
      .st_tcp_valid(st_tcp_valid),
      .st_tcp_reason(st_tcp_reason)
  );

  // Reset first
  reg first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @* if (first) assume (rst);

  // One watched session, any of them
  reg [SESSION_W-1:0] watch_reg;
  always @(posedge clk) watch_reg <= watch;
  always @* if (!first) assume (watch == watch_reg);

  // Last word written for the watched session
  reg              written;
  reg [WORD_W-1:0] shadow;
  always @(posedge clk) begin
    if (rst) begin
      written <= 1'b0;
    end else if (u_tcp.w_valid_reg && u_tcp.w_session_reg == watch) begin
      written <= 1'b1;
      shadow  <= u_tcp.w_word_reg;
    end
  end

  // The word the forward stage must see: this cycle's write, else the last
  wire write_now = u_tcp.w_valid_reg && u_tcp.w_session_reg == watch;
  wire [WORD_W-1:0] expected = write_now ? u_tcp.w_word_reg : shadow;
  wire read_now = u_tcp.f_valid_reg && u_tcp.f_session == watch && (written || write_now);

  always @(posedge clk) begin
    if (!rst && !first) begin
      assert (!(read_now && u_tcp.f_word_raw != expected));

      // the stored word is the last one written
      assert (!(written && u_tcp.u_state_ram.mem[watch][WORD_W-1:0] != shadow));
    end
  end

  // Reachability
  always @(posedge clk) begin
    if (!rst && !first) begin
      cover (read_now && write_now);
      cover (read_now && !write_now);
    end
  end

endmodule
