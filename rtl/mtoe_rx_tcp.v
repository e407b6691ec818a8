// Session engine
//
// Every change to per-session TCP state happens here. Segments, host events
// and timer expiries are taken one every two cycles and run through select,
// SRAM read, forward and decode, decide, and write back. The session word is
// read and written whole, reads and writes in alternate cycles, and a read that
// meets the write of the event ahead of it takes the written word instead.
`include "mtoe_defs.vh"

module mtoe_rx_tcp #(
    parameter SESSIONS  = `MTOE_SESSIONS,
    parameter SESSION_W = 5
) (
    input wire clk,
    input wire rst,

    input wire [          15:0] cfg_chack_limit,
    input wire [`MTOE_TS_W-1:0] ts_now,

    // Segment events
    input  wire                      sev_valid,
    output wire                      sev_ready,
    input  wire [     SESSION_W-1:0] sev_session,
    input  wire [   `MTOE_SEQ_W-1:0] sev_seq,
    input  wire [   `MTOE_SEQ_W-1:0] sev_ack,
    input  wire [   `MTOE_WND_W-1:0] sev_wnd,
    input  wire [ `MTOE_FLAGS_W-1:0] sev_flags,
    input  wire [              15:0] sev_payload_len,
    input  wire                      sev_mss_valid,
    input  wire [   `MTOE_MSS_W-1:0] sev_mss,
    input  wire                      sev_ws_valid,
    input  wire [`MTOE_WSCALE_W-1:0] sev_ws,
    input  wire                      sev_ts_valid,
    input  wire [    `MTOE_TS_W-1:0] sev_tsval,
    // RTT is timed locally by the timers, so TSecr is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `MTOE_TS_W-1:0] sev_tsecr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      sev_deliv,
    input  wire [   `MTOE_SEQ_W-1:0] sev_deliv_seq,
    input  wire [   `MTOE_SEQ_W-1:0] sev_deliv_end,

    // Verdicts
    output reg                   vd_valid,
    output reg [  SESSION_W-1:0] vd_session,
    output reg                   vd_good,
    output reg [`MTOE_SEQ_W-1:0] vd_rcv_nxt,

    // Session parameters
    input wire                        prm_valid,
    input wire [       SESSION_W-1:0] prm_session,
    input wire [`MTOE_PRM_ADDR_W-1:0] prm_addr,
    input wire [                31:0] prm_data,

    // Host events
    input  wire                      hev_valid,
    output wire                      hev_ready,
    input  wire [   `MTOE_HEV_W-1:0] hev_op,
    input  wire [     SESSION_W-1:0] hev_session,
    input  wire [              31:0] hev_data,
    output reg                       hev_done,
    output reg  [`MTOE_REFUSE_W-1:0] hev_refuse,
    output reg  [ `MTOE_STATE_W-1:0] rb_state,
    output reg  [   `MTOE_SEQ_W-1:0] rb_snd_una,
    output reg  [   `MTOE_SEQ_W-1:0] rb_snd_nxt,
    output reg  [   `MTOE_SEQ_W-1:0] rb_rcv_nxt,
    output reg  [   `MTOE_SEQ_W-1:0] rb_snd_wnd,
    output reg  [    `MTOE_TS_W-1:0] rb_ts_recent,
    output reg  [              31:0] rb_peer,

    // Timer expiries
    input  wire                   tev_valid,
    output wire                   tev_ready,
    input  wire [  SESSION_W-1:0] tev_session,
    input  wire [`MTOE_TEV_W-1:0] tev_kind,
    input  wire                   tev_limit,
    input  wire                   tev_first,

    // Published state
    input  wire [  SESSIONS*`MTOE_SEQ_W-1:0] frame_snd_nxt,
    output wire [SESSIONS*`MTOE_STATE_W-1:0] tcp_state,
    output wire [  SESSIONS*`MTOE_SEQ_W-1:0] tcp_rcv_nxt,
    output wire [  SESSIONS*`MTOE_SEQ_W-1:0] tcp_rcv_lim,
    output wire [  SESSIONS*`MTOE_SEQ_W-1:0] tcp_snd_una,
    output wire [  SESSIONS*`MTOE_SEQ_W-1:0] tcp_snd_lim,

    // TS.Recent by session, one cycle after the read
    input  wire                  ts_rd_valid,
    input  wire [ SESSION_W-1:0] ts_rd_session,
    output wire [`MTOE_TS_W-1:0] ts_rd_data,

    // Handshake settled
    output reg                 est_valid,
    output reg [SESSION_W-1:0] est_session,
    output reg                 est_ts_ok,
    output reg                 est_ws_ok,

    // SYN received in SYN-SENT
    output reg                 synrcv_valid,
    output reg [SESSION_W-1:0] synrcv_session,
    output reg                 synrcv_ts_ok,
    output reg                 synrcv_ws_ok,

    // Requests
    output reg                       ctl_valid,
    output reg  [     SESSION_W-1:0] ctl_session,
    output reg  [   `MTOE_CTL_W-1:0] ctl_kind,
    output wire [   `MTOE_SEQ_W-1:0] ctl_seq,
    output reg                       rtx_valid,
    output reg  [     SESSION_W-1:0] rtx_session,
    output reg  [   `MTOE_RTX_W-1:0] rtx_kind,
    output reg  [   `MTOE_SEQ_W-1:0] rtx_una,
    output reg                       reclaim_valid,
    output reg  [     SESSION_W-1:0] reclaim_session,
    output reg                       buf_close_valid,
    output reg  [     SESSION_W-1:0] buf_close_session,
    output wire                      tcmd_valid,
    output wire [     SESSION_W-1:0] tcmd_session,
    output wire [  `MTOE_TCMD_W-1:0] tcmd_op,
    output wire [              31:0] tcmd_value,
    output wire                      exc_tcp_valid,
    output wire [   `MTOE_EXC_W-1:0] exc_tcp_data,
    output reg                       st_tcp_valid,
    output reg  [`MTOE_REASON_W-1:0] st_tcp_reason
);

  localparam SEQ_W = `MTOE_SEQ_W;
  localparam STATE_W = `MTOE_STATE_W;
  localparam TS_W = `MTOE_TS_W;
  localparam WSCALE_W = `MTOE_WSCALE_W;
  localparam TCMD_W = `MTOE_TCMD_W;
  localparam EXC_W = `MTOE_EXC_W;
  localparam VALUE_W = 32;
  localparam LEN_W = 16;

  // Session word in the SRAM
  localparam WORD_W = 11 * SEQ_W + `MTOE_MSS_W + 2 * WSCALE_W + 8;
  localparam RAM_W = 512;

  // Event record from select to decide
  localparam [1:0] EV_SEG = 2'd0;
  localparam [1:0] EV_HOST = 2'd1;
  localparam [1:0] EV_TIMER = 2'd2;
  localparam EVENT_W = 2 + SESSION_W + 9 * SEQ_W + `MTOE_WND_W + `MTOE_FLAGS_W + LEN_W + 1 +
      `MTOE_MSS_W + 1 + WSCALE_W + 1 + 1 + `MTOE_HEV_W + `MTOE_TEV_W + 2;

  // Session parameter registers
  localparam [`MTOE_AXIL_ADDR_W-1:0] PRM_TCP_PARAMS = (`MTOE_REG_TCP_PARAMS - `MTOE_REG_SESSION) >> 2;
  localparam [`MTOE_AXIL_ADDR_W-1:0] PRM_RCV_WND = (`MTOE_REG_RCV_WND - `MTOE_REG_SESSION) >> 2;
  localparam PRM_PAD_W = `MTOE_AXIL_ADDR_W - `MTOE_PRM_ADDR_W;
  localparam PRM_WSCALE_LSB = 16;
  localparam PRM_REQ_WS_BIT = 20;
  localparam PRM_REQ_TS_BIT = 21;

  // Request queues and the challenge-ACK budget
  localparam TCMD_SLOTS = 4;
  localparam TCMD_ITEM_W = TCMD_W + VALUE_W + SESSION_W;
  localparam EXC_SLOTS = 2;
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_CNT_W = 3;
  localparam [TS_W-1:0] CHACK_PERIOD = 32'd1000;
  localparam CHACK_W = 16;

  genvar s;

  // Slot phase: reads only in phase 0, so writes three cycles later never meet a read
  reg phase_reg;

  // Pipeline valid bits and event records
  reg f_valid_reg;
  reg d_valid_reg;
  reg w_valid_reg;
  reg [EVENT_W-1:0] f_event_reg;
  reg [EVENT_W-1:0] d_event_reg;
  reg [SESSION_W-1:0] w_session_reg;
  reg [STATE_W-1:0] w_state_reg;
  reg [WORD_W-1:0] w_word_reg;
  reg [STATE_W-1:0] d_state_reg;
  reg [WORD_W-1:0] d_word_reg;

  // Published state
  reg [STATE_W-1:0] pub_state_reg[0:SESSIONS-1];
  reg [SEQ_W-1:0] pub_rcv_nxt_reg[0:SESSIONS-1];
  reg [SEQ_W-1:0] pub_rcv_lim_reg[0:SESSIONS-1];
  reg [SEQ_W-1:0] pub_snd_una_reg[0:SESSIONS-1];
  reg [SEQ_W-1:0] pub_snd_lim_reg[0:SESSIONS-1];

  // Session parameters
  reg prm_req_ts_reg[0:SESSIONS-1];
  reg prm_req_ws_reg[0:SESSIONS-1];
  reg [WSCALE_W-1:0] prm_wscale_reg[0:SESSIONS-1];
  reg [SESSIONS-1:0] prm_wnd_set_reg;
  reg d_prm_req_ts_reg;
  reg d_prm_req_ws_reg;
  reg [WSCALE_W-1:0] d_prm_wscale_reg;
  reg d_prm_wnd_set_reg;

  // Segment accepted since the last keepalive expiry, kept beside the word.
  // Events reach decide at least two cycles apart, so the next one on the
  // session always reads the updated bit and no forwarding is needed.
  reg [SESSIONS-1:0] peer_heard_reg;
  reg [SESSIONS-1:0] una_moved_reg;

  // Challenge-ACK budget
  reg [CHACK_W-1:0] chack_count_reg;
  reg [TS_W-1:0] chack_start_reg;
  reg chack_ok_reg;

  // Request queues; the full flags are read by the bound checker
  wire [QUEUE_CNT_W-1:0] tcmd_count;
  wire [QUEUE_CNT_W-1:0] exc_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire tcmd_full;
  wire exc_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] in_flight = {1'b0, f_valid_reg} + {1'b0, d_valid_reg} + {1'b0, w_valid_reg};
  wire room = ({1'b0, tcmd_count} + {2'b00, in_flight} < QUEUE_DEPTH) &&
              ({1'b0, exc_count} + {2'b00, in_flight} < QUEUE_DEPTH);

  // Select
  wire slot_open = !rst && !phase_reg && room;
  wire take_seg = slot_open && sev_valid;
  wire take_host = slot_open && !sev_valid && hev_valid;
  wire take_timer = slot_open && !sev_valid && !hev_valid && tev_valid;
  wire take = take_seg || take_host || take_timer;
  wire [SESSION_W-1:0] sel_session = sev_valid ? sev_session : hev_valid ? hev_session : tev_session;

  assign sev_ready = slot_open;
  assign hev_ready = slot_open && !sev_valid;
  assign tev_ready = slot_open && !sev_valid && !hev_valid;

  wire [LEN_W:0] seg_len = {1'b0, sev_payload_len} + {{LEN_W{1'b0}}, sev_flags[`MTOE_FLAG_SYN]} +
      {{LEN_W{1'b0}}, sev_flags[`MTOE_FLAG_FIN]};
  wire [SEQ_W-1:0] sel_seq_last = sev_seq + {{(SEQ_W - LEN_W - 1) {1'b0}}, seg_len} - 1'b1;
  wire [SEQ_W-1:0] sel_seq_end = sev_seq + {{(SEQ_W - LEN_W) {1'b0}}, sev_payload_len};
  wire [SEQ_W-1:0] sel_snd_nxt = frame_snd_nxt[sel_session*SEQ_W+:SEQ_W];
  wire [1:0] sel_kind = sev_valid ? EV_SEG : hev_valid ? EV_HOST : EV_TIMER;
  wire [EVENT_W-1:0] sel_event = {
    sel_kind,
    sel_session,
    sev_seq,
    sev_ack,
    sev_wnd,
    sev_flags,
    sev_payload_len,
    sev_mss_valid,
    sev_mss,
    sev_ws_valid,
    sev_ws,
    sev_ts_valid,
    sev_tsval,
    sev_deliv,
    sev_deliv_seq,
    sev_deliv_end,
    hev_op,
    hev_data,
    tev_kind,
    tev_limit,
    tev_first,
    sel_seq_last,
    sel_seq_end,
    sel_snd_nxt
  };

  // Event fields in the forward stage; the rest travel on to decide in the record
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] f_kind;
  wire [SESSION_W-1:0] f_session;
  wire [SEQ_W-1:0] f_seq;
  wire [SEQ_W-1:0] f_ack;
  wire [`MTOE_WND_W-1:0] f_wnd;
  wire [`MTOE_FLAGS_W-1:0] f_flags;
  wire [LEN_W-1:0] f_payload_len;
  wire f_mss_valid;
  wire [`MTOE_MSS_W-1:0] f_mss;
  wire f_ws_valid;
  wire [WSCALE_W-1:0] f_ws;
  wire f_ts_valid;
  wire [TS_W-1:0] f_tsval;
  wire f_deliv;
  wire [SEQ_W-1:0] f_deliv_seq;
  wire [SEQ_W-1:0] f_deliv_end;
  wire [`MTOE_HEV_W-1:0] f_hev_op;
  wire [31:0] f_hev_data;
  wire [`MTOE_TEV_W-1:0] f_tev_kind;
  wire f_tev_limit;
  wire f_tev_first;
  wire [SEQ_W-1:0] f_seq_last;
  wire [SEQ_W-1:0] f_seq_end;
  wire [SEQ_W-1:0] f_snd_nxt;
  assign {f_kind,
          f_session,
          f_seq,
          f_ack,
          f_wnd,
          f_flags,
          f_payload_len,
          f_mss_valid,
          f_mss,
          f_ws_valid,
          f_ws,
          f_ts_valid,
          f_tsval,
          f_deliv,
          f_deliv_seq,
          f_deliv_end,
          f_hev_op,
          f_hev_data,
          f_tev_kind,
          f_tev_limit,
          f_tev_first,
          f_seq_last,
          f_seq_end,
          f_snd_nxt} = f_event_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // Session SRAM; the word does not fill the second macro
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RAM_W-1:0] ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ram_en = take || w_valid_reg;
  wire [SESSION_W-1:0] ram_addr = w_valid_reg ? w_session_reg : sel_session;

  mtoe_ram_sp #(
      .WIDTH (RAM_W),
      .DEPTH (SESSIONS),
      .ADDR_W(SESSION_W),
      .MACRO (`MTOE_MACRO_RAM_64X256)
  ) u_state_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (w_valid_reg),
      .addr (ram_addr),
      .wdata({{(RAM_W - WORD_W) {1'b0}}, w_word_reg}),
      .rdata(ram_rdata)
  );

  // Forward the word being written by the event ahead
  wire forward = w_valid_reg && (w_session_reg == f_session);
  wire [STATE_W-1:0] f_state = forward ? w_state_reg : pub_state_reg[f_session];
  wire [WORD_W-1:0] f_word_raw = forward ? w_word_reg : ram_rdata[WORD_W-1:0];

  // A closed session's word may never have been written, so it reads as zero
  wire [WORD_W-1:0] f_word = (f_state == `MTOE_ST_CLOSED) ? {WORD_W{1'b0}} : f_word_raw;

  /* verilator lint_off UNUSEDSIGNAL */
  // Word fields not compared in decode travel on in the word
  wire [SEQ_W-1:0] f_snd_una;
  wire [SEQ_W-1:0] f_snd_wnd;
  wire [SEQ_W-1:0] f_snd_wl1;
  wire [SEQ_W-1:0] f_snd_wl2;
  wire [SEQ_W-1:0] f_max_snd_wnd;
  wire [SEQ_W-1:0] f_rcv_nxt;
  wire [SEQ_W-1:0] f_rcv_wnd;
  wire [SEQ_W-1:0] f_rcv_wnd_cfg;
  wire [TS_W-1:0] f_ts_recent;
  wire [SEQ_W-1:0] f_recover;
  wire [SEQ_W-1:0] f_fin_end;
  wire [`MTOE_MSS_W-1:0] f_peer_mss;
  wire [WSCALE_W-1:0] f_snd_scale;
  wire [WSCALE_W-1:0] f_rcv_scale;
  wire [7:0] f_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  assign {f_snd_una,
          f_snd_wnd,
          f_snd_wl1,
          f_snd_wl2,
          f_max_snd_wnd,
          f_rcv_nxt,
          f_rcv_wnd,
          f_rcv_wnd_cfg,
          f_ts_recent,
          f_recover,
          f_fin_end,
          f_peer_mss,
          f_snd_scale,
          f_rcv_scale,
          f_bits} = f_word;

  // Decode: one subtract or compare per flag, registered for decide
  wire [SEQ_W-1:0] seq_minus_rcv = f_seq - f_rcv_nxt;
  wire [SEQ_W-1:0] last_minus_rcv = f_seq_last - f_rcv_nxt;
  wire [SEQ_W-1:0] ack_minus_una = f_ack - f_snd_una;
  wire [SEQ_W-1:0] ack_minus_nxt = f_ack - f_snd_nxt;
  wire [SEQ_W-1:0] ack_minus_recover = f_ack - f_recover;
  wire [SEQ_W-1:0] ts_minus_recent = f_tsval - f_ts_recent;
  wire [SEQ_W-1:0] wl1_minus_seq = f_snd_wl1 - f_seq;
  wire [SEQ_W-1:0] wl2_minus_ack = f_snd_wl2 - f_ack;
  wire [SEQ_W-1:0] fin_minus_una = f_fin_end - f_snd_una;
  wire [SEQ_W-1:0] seq_minus_end = f_seq - f_rcv_nxt - f_rcv_wnd;
  wire [SEQ_W-1:0] last_minus_end = f_seq_last - f_rcv_nxt - f_rcv_wnd;
  wire [SEQ_W-1:0] ack_minus_floor = f_ack - f_snd_una + f_max_snd_wnd;
  wire [SEQ_W-1:0] f_wnd_scaled = {{(SEQ_W - `MTOE_WND_W) {1'b0}}, f_wnd} << f_snd_scale;

  reg d_seq_eq_rcv;
  reg d_seq_ge_rcv;
  reg d_seq_before_rcv;
  reg d_last_before_rcv;
  reg d_last_ge_rcv;
  reg d_seq_lt_win;
  reg d_last_lt_win;
  reg d_rcv_wnd_zero;
  reg d_ack_gt_una;
  reg d_ack_eq_una;
  reg d_ack_gt_nxt;
  reg d_ack_eq_nxt;
  reg d_ack_lt_floor;
  reg d_ack_ge_recover;
  reg d_ack_eq_fin;
  reg d_una_is_fin;
  reg d_outstanding;
  reg d_ts_older;
  reg d_wl1_lt_seq;
  reg d_wl1_eq_seq;
  reg d_wl2_le_ack;
  reg d_dseq_eq_rcv;
  reg d_fin_at_dend;
  reg [SEQ_W-1:0] d_wnd_scaled;
  reg d_wnd_same;
  reg d_wnd_above_max;
  reg [SEQ_W-1:0] d_seq_next;
  reg [SEQ_W-1:0] d_rcv_nxt_next;
  reg [SEQ_W-1:0] d_deliv_end_next;
  reg [SEQ_W-1:0] d_snd_nxt_next;

  // Window left up to the right edge once RCV.NXT passes the data, the data
  // and FIN, or the FIN alone
  reg [SEQ_W-1:0] d_wnd_data;
  reg [SEQ_W-1:0] d_wnd_data_fin;
  reg [SEQ_W-1:0] d_wnd_fin;
  reg d_wnd_fin_short;

  always @(posedge clk) begin
    d_seq_eq_rcv      <= (f_seq == f_rcv_nxt);
    d_seq_ge_rcv      <= !seq_minus_rcv[SEQ_W-1];
    d_seq_before_rcv  <= (seq_minus_rcv == {SEQ_W{1'b1}});
    d_last_before_rcv <= (last_minus_rcv == {SEQ_W{1'b1}});
    d_last_ge_rcv     <= !last_minus_rcv[SEQ_W-1];
    d_seq_lt_win      <= seq_minus_end[SEQ_W-1];
    d_last_lt_win     <= last_minus_end[SEQ_W-1];
    d_rcv_wnd_zero    <= (f_rcv_wnd == {SEQ_W{1'b0}});
    d_ack_gt_una      <= !ack_minus_una[SEQ_W-1] && (ack_minus_una != {SEQ_W{1'b0}});
    d_ack_eq_una      <= (f_ack == f_snd_una);
    d_ack_gt_nxt      <= !ack_minus_nxt[SEQ_W-1] && (ack_minus_nxt != {SEQ_W{1'b0}});
    d_ack_eq_nxt      <= (f_ack == f_snd_nxt);
    d_ack_lt_floor    <= ack_minus_floor[SEQ_W-1];
    d_ack_ge_recover  <= !ack_minus_recover[SEQ_W-1];
    d_ack_eq_fin      <= (f_ack == f_fin_end);
    d_una_is_fin      <= (fin_minus_una == {{(SEQ_W - 1) {1'b0}}, 1'b1});
    d_outstanding     <= (f_snd_una != f_snd_nxt);
    d_ts_older        <= ts_minus_recent[SEQ_W-1];
    d_wl1_lt_seq      <= wl1_minus_seq[SEQ_W-1];
    d_wl1_eq_seq      <= (f_snd_wl1 == f_seq);
    d_wl2_le_ack      <= wl2_minus_ack[SEQ_W-1] || (wl2_minus_ack == {SEQ_W{1'b0}});
    d_dseq_eq_rcv     <= (f_deliv_seq == f_rcv_nxt);
    d_fin_at_dend     <= (f_deliv_end == f_seq_end);
    d_wnd_scaled      <= f_wnd_scaled;
    d_wnd_same        <= (f_wnd_scaled == f_snd_wnd);
    d_wnd_above_max   <= (f_wnd_scaled > f_max_snd_wnd);
    d_seq_next        <= f_seq + 1'b1;
    d_rcv_nxt_next    <= f_rcv_nxt + 1'b1;
    d_deliv_end_next  <= f_deliv_end + 1'b1;
    d_snd_nxt_next    <= f_snd_nxt + 1'b1;
    d_wnd_data        <= f_rcv_nxt + f_rcv_wnd - f_deliv_end;
    d_wnd_data_fin    <= f_rcv_nxt + f_rcv_wnd + ~f_deliv_end;
    d_wnd_fin         <= f_rcv_wnd - 1'b1;
    d_wnd_fin_short   <= (f_rcv_wnd <= f_rcv_wnd_cfg);
    d_state_reg       <= f_state;
    d_word_reg        <= f_word;
    d_event_reg       <= f_event_reg;
    d_prm_req_ts_reg  <= prm_req_ts_reg[f_session];
    d_prm_req_ws_reg  <= prm_req_ws_reg[f_session];
    d_prm_wscale_reg  <= prm_wscale_reg[f_session];
    d_prm_wnd_set_reg <= prm_wnd_set_reg[f_session];
  end

  // Receive window parameter, read in the forward stage for decide. A
  // session whose RCV_WND was never written reads zero, as the register does.
  wire prm_wnd_write = prm_valid && ({{PRM_PAD_W{1'b0}}, prm_addr} == PRM_RCV_WND);
  wire [31:0] prm_wnd_rdata;
  wire [31:0] d_prm_rcv_wnd = d_prm_wnd_set_reg ? prm_wnd_rdata : 32'd0;

  mtoe_ram_1r1w #(
      .WIDTH (32),
      .DEPTH (SESSIONS),
      .ADDR_W(SESSION_W),
      .MACRO (`MTOE_MACRO_RF_32X46)
  ) u_prm_wnd_ram (
      .clk  (clk),
      .re   (f_valid_reg),
      .raddr(f_session),
      .rdata(prm_wnd_rdata),
      .we   (prm_wnd_write),
      .waddr(prm_session),
      .wdata(prm_data)
  );

  // Event and word fields in the decide stage
  wire [1:0] d_kind;
  wire [SESSION_W-1:0] d_session;
  wire [SEQ_W-1:0] d_seq;
  wire [SEQ_W-1:0] d_ack;
  wire [`MTOE_WND_W-1:0] d_wnd;
  wire [`MTOE_FLAGS_W-1:0] d_flags;
  wire [LEN_W-1:0] d_payload_len;
  wire d_mss_valid;
  wire [`MTOE_MSS_W-1:0] d_mss;
  wire d_ws_valid;
  wire [WSCALE_W-1:0] d_ws;
  wire d_ts_valid;
  wire [TS_W-1:0] d_tsval;
  wire d_deliv;
  /* verilator lint_off UNUSEDSIGNAL */
  // Compared in the decode stage only
  wire [SEQ_W-1:0] d_deliv_seq;
  wire [SEQ_W-1:0] d_seq_end;
  wire [SEQ_W-1:0] d_seq_last;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SEQ_W-1:0] d_deliv_end;
  wire [`MTOE_HEV_W-1:0] d_hev_op;
  wire [31:0] d_hev_data;
  wire [`MTOE_TEV_W-1:0] d_tev_kind;
  wire d_tev_limit;
  wire d_tev_first;
  wire [SEQ_W-1:0] d_snd_nxt;
  assign {d_kind,
          d_session,
          d_seq,
          d_ack,
          d_wnd,
          d_flags,
          d_payload_len,
          d_mss_valid,
          d_mss,
          d_ws_valid,
          d_ws,
          d_ts_valid,
          d_tsval,
          d_deliv,
          d_deliv_seq,
          d_deliv_end,
          d_hev_op,
          d_hev_data,
          d_tev_kind,
          d_tev_limit,
          d_tev_first,
          d_seq_last,
          d_seq_end,
          d_snd_nxt} = d_event_reg;

  wire [SEQ_W-1:0] d_snd_una;
  wire [SEQ_W-1:0] d_snd_wnd;
  wire [SEQ_W-1:0] d_snd_wl1;
  wire [SEQ_W-1:0] d_snd_wl2;
  wire [SEQ_W-1:0] d_max_snd_wnd;
  wire [SEQ_W-1:0] d_rcv_nxt;
  wire [SEQ_W-1:0] d_rcv_wnd;
  wire [SEQ_W-1:0] d_rcv_wnd_cfg;
  wire [TS_W-1:0] d_ts_recent;
  wire [SEQ_W-1:0] d_recover;
  wire [SEQ_W-1:0] d_fin_end;
  wire [`MTOE_MSS_W-1:0] d_peer_mss;
  wire [WSCALE_W-1:0] d_snd_scale;
  wire [WSCALE_W-1:0] d_rcv_scale;
  wire d_ts_ok;
  wire d_ws_ok;
  wire d_req_ts;
  wire d_req_ws;
  wire d_recovering;
  wire [1:0] d_dup_count;
  wire d_ack_owed;
  assign {d_snd_una,
          d_snd_wnd,
          d_snd_wl1,
          d_snd_wl2,
          d_max_snd_wnd,
          d_rcv_nxt,
          d_rcv_wnd,
          d_rcv_wnd_cfg,
          d_ts_recent,
          d_recover,
          d_fin_end,
          d_peer_mss,
          d_snd_scale,
          d_rcv_scale,
          d_ts_ok,
          d_ws_ok,
          d_req_ts,
          d_req_ws,
          d_recovering,
          d_dup_count,
          d_ack_owed} = d_word_reg;

  // Decide
  wire [STATE_W-1:0] n_state;
  wire [SEQ_W-1:0] n_snd_una;
  wire [SEQ_W-1:0] n_snd_wnd;
  wire [SEQ_W-1:0] n_snd_wl1;
  wire [SEQ_W-1:0] n_snd_wl2;
  wire [SEQ_W-1:0] n_max_snd_wnd;
  wire [SEQ_W-1:0] n_rcv_nxt;
  wire [SEQ_W-1:0] n_rcv_wnd;
  wire [SEQ_W-1:0] n_rcv_wnd_cfg;
  wire [TS_W-1:0] n_ts_recent;
  wire [SEQ_W-1:0] n_recover;
  wire [SEQ_W-1:0] n_fin_end;
  wire [`MTOE_MSS_W-1:0] n_peer_mss;
  wire [WSCALE_W-1:0] n_snd_scale;
  wire [WSCALE_W-1:0] n_rcv_scale;
  wire n_ts_ok;
  wire n_ws_ok;
  wire n_req_ts;
  wire n_req_ws;
  wire n_recovering;
  wire [1:0] n_dup_count;
  wire n_ack_owed;
  wire n_peer_heard;
  wire n_una_moved;

  wire dc_vd_valid;
  wire dc_vd_good;
  wire dc_ctl_valid;
  wire [`MTOE_CTL_W-1:0] dc_ctl_kind;
  wire [SEQ_W-1:0] dc_ctl_seq;
  wire dc_ctl_seq_nxt;
  wire dc_rtx_valid;
  wire [`MTOE_RTX_W-1:0] dc_rtx_kind;
  wire [SEQ_W-1:0] dc_rtx_una;
  wire dc_reclaim;
  wire dc_buf_close;
  wire dc_est_valid;
  wire dc_synrcv_valid;
  wire dc_hev_done;
  wire [`MTOE_REFUSE_W-1:0] dc_hev_refuse;
  wire dc_drop_valid;
  wire [`MTOE_REASON_W-1:0] dc_drop_reason;
  wire dc_chack_use;
  wire [TCMD_SLOTS-1:0] dc_tcmd_valid;
  wire [TCMD_SLOTS*TCMD_W-1:0] dc_tcmd_op;
  wire [TCMD_SLOTS*VALUE_W-1:0] dc_tcmd_value;
  wire dc_exc_valid;
  wire [`MTOE_EXC_CODE_W-1:0] dc_exc_code;
  wire [`MTOE_EXC_DATA_W-1:0] dc_exc_data;

  mtoe_rx_tcp_decide #(
      .TCMD_SLOTS(TCMD_SLOTS)
  ) u_decide (
      .kind           (d_kind),
      .seq            (d_seq),
      .ack            (d_ack),
      .wnd            (d_wnd),
      .flags          (d_flags),
      .payload_len    (d_payload_len),
      .mss_valid      (d_mss_valid),
      .mss            (d_mss),
      .ws_valid       (d_ws_valid),
      .ws             (d_ws),
      .ts_valid       (d_ts_valid),
      .tsval          (d_tsval),
      .deliv          (d_deliv),
      .deliv_end      (d_deliv_end),
      .hev_op         (d_hev_op),
      .hev_data       (d_hev_data),
      .tev_kind       (d_tev_kind),
      .tev_limit      (d_tev_limit),
      .tev_first      (d_tev_first),
      .snd_nxt        (d_snd_nxt),
      .state          (d_state_reg),
      .snd_una        (d_snd_una),
      .snd_wnd        (d_snd_wnd),
      .snd_wl1        (d_snd_wl1),
      .snd_wl2        (d_snd_wl2),
      .max_snd_wnd    (d_max_snd_wnd),
      .rcv_nxt        (d_rcv_nxt),
      .rcv_wnd        (d_rcv_wnd),
      .rcv_wnd_cfg    (d_rcv_wnd_cfg),
      .ts_recent      (d_ts_recent),
      .recover        (d_recover),
      .fin_end        (d_fin_end),
      .peer_mss       (d_peer_mss),
      .snd_scale      (d_snd_scale),
      .rcv_scale      (d_rcv_scale),
      .ts_ok          (d_ts_ok),
      .ws_ok          (d_ws_ok),
      .req_ts         (d_req_ts),
      .req_ws         (d_req_ws),
      .recovering     (d_recovering),
      .dup_count      (d_dup_count),
      .ack_owed       (d_ack_owed),
      .peer_heard     (peer_heard_reg[d_session]),
      .una_moved      (una_moved_reg[d_session]),
      .seq_eq_rcv     (d_seq_eq_rcv),
      .seq_ge_rcv     (d_seq_ge_rcv),
      .seq_before_rcv (d_seq_before_rcv),
      .last_before_rcv(d_last_before_rcv),
      .last_ge_rcv    (d_last_ge_rcv),
      .seq_lt_win     (d_seq_lt_win),
      .last_lt_win    (d_last_lt_win),
      .rcv_wnd_zero   (d_rcv_wnd_zero),
      .ack_gt_una     (d_ack_gt_una),
      .ack_eq_una     (d_ack_eq_una),
      .ack_gt_nxt     (d_ack_gt_nxt),
      .ack_eq_nxt     (d_ack_eq_nxt),
      .ack_lt_floor   (d_ack_lt_floor),
      .ack_ge_recover (d_ack_ge_recover),
      .ack_eq_fin     (d_ack_eq_fin),
      .una_is_fin     (d_una_is_fin),
      .outstanding    (d_outstanding),
      .ts_older       (d_ts_older),
      .wl1_lt_seq     (d_wl1_lt_seq),
      .wl1_eq_seq     (d_wl1_eq_seq),
      .wl2_le_ack     (d_wl2_le_ack),
      .dseq_eq_rcv    (d_dseq_eq_rcv),
      .fin_at_dend    (d_fin_at_dend),
      .wnd_scaled     (d_wnd_scaled),
      .wnd_same       (d_wnd_same),
      .wnd_above_max  (d_wnd_above_max),
      .seq_next       (d_seq_next),
      .rcv_nxt_next   (d_rcv_nxt_next),
      .deliv_end_next (d_deliv_end_next),
      .snd_nxt_next   (d_snd_nxt_next),
      .wnd_data       (d_wnd_data),
      .wnd_data_fin   (d_wnd_data_fin),
      .wnd_fin        (d_wnd_fin),
      .wnd_fin_short  (d_wnd_fin_short),
      .prm_req_ts     (d_prm_req_ts_reg),
      .prm_req_ws     (d_prm_req_ws_reg),
      .prm_wscale     (d_prm_wscale_reg),
      .prm_rcv_wnd    (d_prm_rcv_wnd),
      .chack_ok       (chack_ok_reg),
      .n_state        (n_state),
      .n_snd_una      (n_snd_una),
      .n_snd_wnd      (n_snd_wnd),
      .n_snd_wl1      (n_snd_wl1),
      .n_snd_wl2      (n_snd_wl2),
      .n_max_snd_wnd  (n_max_snd_wnd),
      .n_rcv_nxt      (n_rcv_nxt),
      .n_rcv_wnd      (n_rcv_wnd),
      .n_rcv_wnd_cfg  (n_rcv_wnd_cfg),
      .n_ts_recent    (n_ts_recent),
      .n_recover      (n_recover),
      .n_fin_end      (n_fin_end),
      .n_peer_mss     (n_peer_mss),
      .n_snd_scale    (n_snd_scale),
      .n_rcv_scale    (n_rcv_scale),
      .n_ts_ok        (n_ts_ok),
      .n_ws_ok        (n_ws_ok),
      .n_req_ts       (n_req_ts),
      .n_req_ws       (n_req_ws),
      .n_recovering   (n_recovering),
      .n_dup_count    (n_dup_count),
      .n_ack_owed     (n_ack_owed),
      .n_peer_heard   (n_peer_heard),
      .n_una_moved    (n_una_moved),
      .vd_valid       (dc_vd_valid),
      .vd_good        (dc_vd_good),
      .ctl_valid      (dc_ctl_valid),
      .ctl_kind       (dc_ctl_kind),
      .ctl_seq        (dc_ctl_seq),
      .ctl_seq_nxt    (dc_ctl_seq_nxt),
      .rtx_valid      (dc_rtx_valid),
      .rtx_kind       (dc_rtx_kind),
      .rtx_una        (dc_rtx_una),
      .reclaim        (dc_reclaim),
      .buf_close      (dc_buf_close),
      .est_valid      (dc_est_valid),
      .synrcv_valid   (dc_synrcv_valid),
      .hev_done       (dc_hev_done),
      .hev_refuse     (dc_hev_refuse),
      .drop_valid     (dc_drop_valid),
      .drop_reason    (dc_drop_reason),
      .chack_use      (dc_chack_use),
      .tcmd_valid     (dc_tcmd_valid),
      .tcmd_op        (dc_tcmd_op),
      .tcmd_value     (dc_tcmd_value),
      .exc_valid      (dc_exc_valid),
      .exc_code       (dc_exc_code),
      .exc_data       (dc_exc_data)
  );

  wire [WORD_W-1:0] n_word = {
    n_snd_una,
    n_snd_wnd,
    n_snd_wl1,
    n_snd_wl2,
    n_max_snd_wnd,
    n_rcv_nxt,
    n_rcv_wnd,
    n_rcv_wnd_cfg,
    n_ts_recent,
    n_recover,
    n_fin_end,
    n_peer_mss,
    n_snd_scale,
    n_rcv_scale,
    n_ts_ok,
    n_ws_ok,
    n_req_ts,
    n_req_ws,
    n_recovering,
    n_dup_count,
    n_ack_owed
  };

  // Exception records: the state change first, then the event's own
  wire state_changed = d_valid_reg && (n_state != d_state_reg);
  wire [EXC_W-1:0] change_record = {
    `MTOE_EXC_STATE_CHANGE,
    {(8 - SESSION_W) {1'b0}},
    d_session,
    8'd0,
    d_state_reg,
    n_state,
    {`MTOE_EXC_DATA_W{1'b0}}
  };
  wire [EXC_W-1:0] event_record = {
    dc_exc_code, {(8 - SESSION_W) {1'b0}}, d_session, {`MTOE_EXC_AUX_W{1'b0}}, dc_exc_data
  };

  // Write-back stage registers
  reg w_ctl_valid;
  reg [`MTOE_CTL_W-1:0] w_ctl_kind;
  reg [SEQ_W-1:0] w_ctl_seq;
  reg w_ctl_seq_nxt;
  reg w_rtx_valid;
  reg [`MTOE_RTX_W-1:0] w_rtx_kind;
  reg [SEQ_W-1:0] w_rtx_una;
  reg w_reclaim;
  reg w_buf_close;
  reg w_est_valid;
  reg w_synrcv_valid;
  reg w_est_ts_ok;
  reg w_est_ws_ok;
  reg w_hev_done;
  reg [`MTOE_REFUSE_W-1:0] w_hev_refuse;
  reg w_drop_valid;
  reg [`MTOE_REASON_W-1:0] w_drop_reason;
  reg [TCMD_SLOTS-1:0] w_tcmd_valid;
  reg [TCMD_SLOTS*TCMD_ITEM_W-1:0] w_tcmd_items;
  reg [EXC_SLOTS-1:0] w_exc_valid;
  reg [EXC_SLOTS*EXC_W-1:0] w_exc_items;
  reg [STATE_W-1:0] w_rb_state;
  reg [SEQ_W-1:0] w_rb_snd_una;
  reg [SEQ_W-1:0] w_rb_snd_nxt;
  reg [SEQ_W-1:0] w_rb_rcv_nxt;
  reg [SEQ_W-1:0] w_rb_snd_wnd;
  reg [TS_W-1:0] w_rb_ts_recent;
  reg [31:0] w_rb_peer;

  wire [SEQ_W-1:0] w_snd_una = w_word_reg[WORD_W-1-:SEQ_W];
  wire [SEQ_W-1:0] w_snd_wnd = w_word_reg[WORD_W-1-SEQ_W-:SEQ_W];
  wire [SEQ_W-1:0] w_rcv_nxt = w_word_reg[WORD_W-1-5*SEQ_W-:SEQ_W];
  wire [SEQ_W-1:0] w_rcv_wnd = w_word_reg[WORD_W-1-6*SEQ_W-:SEQ_W];
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SEQ_W-1:0] w_rcv_wnd_cfg = w_word_reg[WORD_W-1-7*SEQ_W-:SEQ_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TS_W-1:0] w_ts_recent = w_word_reg[WORD_W-1-8*SEQ_W-:TS_W];

  integer k;

  // Pipeline control
  always @(posedge clk) begin
    if (rst) begin
      phase_reg   <= 1'b0;
      f_valid_reg <= 1'b0;
      d_valid_reg <= 1'b0;
      w_valid_reg <= 1'b0;
    end else begin
      phase_reg   <= !phase_reg;
      f_valid_reg <= take;
      d_valid_reg <= f_valid_reg;
      w_valid_reg <= d_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      peer_heard_reg <= {SESSIONS{1'b0}};
      una_moved_reg  <= {SESSIONS{1'b0}};
    end else if (d_valid_reg) begin
      peer_heard_reg[d_session] <= n_peer_heard;
      una_moved_reg[d_session]  <= n_una_moved;
    end
  end

  // Event capture and write-back data
  always @(posedge clk) begin
    if (take) begin
      f_event_reg <= sel_event;
    end
    w_session_reg <= d_session;
    w_state_reg   <= n_state;
    w_word_reg    <= n_word;
  end

  // Requests, registered through write back
  always @(posedge clk) begin
    if (rst) begin
      vd_valid       <= 1'b0;
      vd_session     <= {SESSION_W{1'b0}};
      vd_good        <= 1'b0;
      vd_rcv_nxt     <= {SEQ_W{1'b0}};
      w_ctl_valid    <= 1'b0;
      w_rtx_valid    <= 1'b0;
      w_reclaim      <= 1'b0;
      w_buf_close    <= 1'b0;
      w_est_valid    <= 1'b0;
      w_synrcv_valid <= 1'b0;
      w_hev_done     <= 1'b0;
      w_drop_valid   <= 1'b0;
      w_tcmd_valid   <= {TCMD_SLOTS{1'b0}};
      w_exc_valid    <= {EXC_SLOTS{1'b0}};
    end else begin
      vd_valid       <= d_valid_reg && dc_vd_valid;
      vd_session     <= d_session;
      vd_good        <= dc_vd_good;
      vd_rcv_nxt     <= n_rcv_nxt;
      w_ctl_valid    <= d_valid_reg && dc_ctl_valid;
      w_rtx_valid    <= d_valid_reg && dc_rtx_valid;
      w_reclaim      <= d_valid_reg && dc_reclaim;
      w_buf_close    <= d_valid_reg && dc_buf_close;
      w_est_valid    <= d_valid_reg && dc_est_valid;
      w_synrcv_valid <= d_valid_reg && dc_synrcv_valid;
      w_hev_done     <= d_valid_reg && dc_hev_done;
      w_drop_valid   <= d_valid_reg && dc_drop_valid;
      w_tcmd_valid   <= d_valid_reg ? dc_tcmd_valid : {TCMD_SLOTS{1'b0}};
      w_exc_valid    <= {d_valid_reg && dc_exc_valid, state_changed};
    end
    vd_session    <= d_session;
    vd_good       <= dc_vd_good;
    vd_rcv_nxt    <= n_rcv_nxt;
    w_ctl_kind    <= dc_ctl_kind;
    w_ctl_seq     <= dc_ctl_seq;
    w_ctl_seq_nxt <= dc_ctl_seq_nxt;
    w_rtx_kind    <= dc_rtx_kind;
    w_rtx_una     <= dc_rtx_una;
    w_est_ts_ok   <= n_ts_ok;
    w_est_ws_ok   <= n_ws_ok;
    w_hev_refuse  <= dc_hev_refuse;
    w_drop_reason <= dc_drop_reason;
    for (k = 0; k < TCMD_SLOTS; k = k + 1) begin
      w_tcmd_items[k*TCMD_ITEM_W+:TCMD_ITEM_W] <= {
        d_session, dc_tcmd_op[k*TCMD_W+:TCMD_W], dc_tcmd_value[k*VALUE_W+:VALUE_W]
      };
    end
    w_exc_items    <= {event_record, change_record};
    w_rb_state     <= d_state_reg;
    w_rb_snd_una   <= d_snd_una;
    w_rb_snd_nxt   <= frame_snd_nxt[d_session*SEQ_W+:SEQ_W];
    w_rb_rcv_nxt   <= d_rcv_nxt;
    w_rb_snd_wnd   <= d_snd_wnd;
    w_rb_ts_recent <= d_ts_recent;
    w_rb_peer      <= {10'd0, d_ts_ok, d_ws_ok, d_snd_scale, d_peer_mss};
  end

  // A RST at SND.NXT takes the frame engine's SND.NXT in the cycle it
  // leaves. CLOSED is published in that cycle, so every commit that saw the
  // session open has stepped SND.NXT by then and any later one ends STATE.
  reg [SEQ_W-1:0] ctl_seq_reg;
  reg ctl_seq_nxt_reg;

  assign ctl_seq = ctl_seq_nxt_reg ? frame_snd_nxt[ctl_session*SEQ_W+:SEQ_W] : ctl_seq_reg;

  // Requests leave with the published state they were decided on
  always @(posedge clk) begin
    if (rst) begin
      ctl_valid         <= 1'b0;
      rtx_valid         <= 1'b0;
      reclaim_valid     <= 1'b0;
      buf_close_valid   <= 1'b0;
      est_valid         <= 1'b0;
      hev_done          <= 1'b0;
      st_tcp_valid      <= 1'b0;
      ctl_session       <= {SESSION_W{1'b0}};
      ctl_kind          <= `MTOE_CTL_NONE;
      ctl_seq_reg       <= {SEQ_W{1'b0}};
      ctl_seq_nxt_reg   <= 1'b0;
      rtx_session       <= {SESSION_W{1'b0}};
      rtx_kind          <= `MTOE_RTX_FAST;
      rtx_una           <= {SEQ_W{1'b0}};
      reclaim_session   <= {SESSION_W{1'b0}};
      buf_close_session <= {SESSION_W{1'b0}};
      est_session       <= {SESSION_W{1'b0}};
      est_ts_ok         <= 1'b0;
      est_ws_ok         <= 1'b0;
      synrcv_valid      <= 1'b0;
      synrcv_session    <= {SESSION_W{1'b0}};
      synrcv_ts_ok      <= 1'b0;
      synrcv_ws_ok      <= 1'b0;
      hev_refuse        <= `MTOE_REFUSE_NONE;
      st_tcp_reason     <= `MTOE_DROP_NONE;
      rb_state          <= `MTOE_ST_CLOSED;
      rb_snd_una        <= {SEQ_W{1'b0}};
      rb_snd_nxt        <= {SEQ_W{1'b0}};
      rb_rcv_nxt        <= {SEQ_W{1'b0}};
      rb_snd_wnd        <= {SEQ_W{1'b0}};
      rb_ts_recent      <= {TS_W{1'b0}};
      rb_peer           <= 32'd0;
    end else begin
      ctl_valid         <= w_valid_reg && w_ctl_valid;
      rtx_valid         <= w_valid_reg && w_rtx_valid;
      reclaim_valid     <= w_valid_reg && w_reclaim;
      buf_close_valid   <= w_valid_reg && w_buf_close;
      est_valid         <= w_valid_reg && w_est_valid;
      hev_done          <= w_valid_reg && w_hev_done;
      st_tcp_valid      <= w_valid_reg && w_drop_valid;
      ctl_session       <= w_session_reg;
      ctl_kind          <= w_ctl_kind;
      ctl_seq_reg       <= w_ctl_seq;
      ctl_seq_nxt_reg   <= w_ctl_seq_nxt;
      rtx_session       <= w_session_reg;
      rtx_kind          <= w_rtx_kind;
      rtx_una           <= w_rtx_una;
      reclaim_session   <= w_session_reg;
      buf_close_session <= w_session_reg;
      est_session       <= w_session_reg;
      est_ts_ok         <= w_est_ts_ok;
      est_ws_ok         <= w_est_ws_ok;
      synrcv_valid      <= w_valid_reg && w_synrcv_valid;
      synrcv_session    <= w_session_reg;
      synrcv_ts_ok      <= w_est_ts_ok;
      synrcv_ws_ok      <= w_est_ws_ok;
      hev_refuse        <= w_hev_refuse;
      st_tcp_reason     <= w_drop_reason;
      rb_state          <= w_rb_state;
      rb_snd_una        <= w_rb_snd_una;
      rb_snd_nxt        <= w_rb_snd_nxt;
      rb_rcv_nxt        <= w_rb_rcv_nxt;
      rb_snd_wnd        <= w_rb_snd_wnd;
      rb_ts_recent      <= w_rb_ts_recent;
      rb_peer           <= w_rb_peer;
    end
  end

  // Timer commands and exceptions, queued when an event raises several
  wire [TCMD_ITEM_W-1:0] tcmd_item;

  mtoe_rx_tcp_queue #(
      .SLOTS  (TCMD_SLOTS),
      .ITEM_W (TCMD_ITEM_W),
      .DEPTH  (QUEUE_DEPTH),
      .COUNT_W(QUEUE_CNT_W)
  ) u_tcmd_queue (
      .clk         (clk),
      .rst         (rst),
      .s_slot_valid(w_valid_reg ? w_tcmd_valid : {TCMD_SLOTS{1'b0}}),
      .s_items     (w_tcmd_items),
      .m_valid     (tcmd_valid),
      .m_item      (tcmd_item),
      .count       (tcmd_count),
      .full        (tcmd_full)
  );

  assign {tcmd_session, tcmd_op, tcmd_value} = tcmd_item;

  mtoe_rx_tcp_queue #(
      .SLOTS  (EXC_SLOTS),
      .ITEM_W (EXC_W),
      .DEPTH  (QUEUE_DEPTH),
      .COUNT_W(QUEUE_CNT_W)
  ) u_exc_queue (
      .clk         (clk),
      .rst         (rst),
      .s_slot_valid(w_valid_reg ? w_exc_valid : {EXC_SLOTS{1'b0}}),
      .s_items     (w_exc_items),
      .m_valid     (exc_tcp_valid),
      .m_item      (exc_tcp_data),
      .count       (exc_count),
      .full        (exc_full)
  );

  // Challenge-ACK budget over CHACK_PERIOD ticks of the TSval clock
  wire [TS_W-1:0] chack_age = ts_now - chack_start_reg;
  wire chack_new_period = (chack_age >= CHACK_PERIOD);
  wire chack_used = d_valid_reg && dc_chack_use;
  wire [CHACK_W-1:0] chack_count_next = chack_new_period ? {{(CHACK_W - 1) {1'b0}}, chack_used} :
      chack_count_reg + {{(CHACK_W - 1) {1'b0}}, chack_used};

  always @(posedge clk) begin
    if (rst) begin
      chack_count_reg <= {CHACK_W{1'b0}};
      chack_start_reg <= ts_now;
      chack_ok_reg    <= 1'b0;
    end else begin
      chack_count_reg <= chack_count_next;
      if (chack_new_period) begin
        chack_start_reg <= ts_now;
      end
      chack_ok_reg <= (chack_count_next < cfg_chack_limit);
    end
  end

  // TS.Recent is only ever read for one session at a time, by the frame
  // engine a cycle ahead, so its published copy is a regfile written at
  // write-back like the flops
  mtoe_ram_1r1w #(
      .WIDTH (TS_W),
      .DEPTH (SESSIONS),
      .ADDR_W(SESSION_W),
      .MACRO (`MTOE_MACRO_RF_32X46)
  ) u_ts_recent_ram (
      .clk  (clk),
      .re   (ts_rd_valid),
      .raddr(ts_rd_session),
      .rdata(ts_rd_data),
      .we   (w_valid_reg),
      .waddr(w_session_reg),
      .wdata(w_ts_recent)
  );

  // Published state and session parameters
  generate
    for (s = 0; s < SESSIONS; s = s + 1) begin : g_session
      localparam [SESSION_W-1:0] ID = s;

      always @(posedge clk) begin
        if (rst) begin
          pub_state_reg[s]   <= `MTOE_ST_CLOSED;
          pub_rcv_nxt_reg[s] <= {SEQ_W{1'b0}};
          pub_rcv_lim_reg[s] <= {SEQ_W{1'b0}};
          pub_snd_una_reg[s] <= {SEQ_W{1'b0}};
          pub_snd_lim_reg[s] <= {SEQ_W{1'b0}};
        end else if (w_valid_reg && (w_session_reg == ID)) begin
          pub_state_reg[s]   <= w_state_reg;
          pub_rcv_nxt_reg[s] <= w_rcv_nxt;
          pub_rcv_lim_reg[s] <= w_rcv_nxt + w_rcv_wnd;
          pub_snd_una_reg[s] <= w_snd_una;
          pub_snd_lim_reg[s] <= w_snd_una + w_snd_wnd;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          prm_req_ts_reg[s]  <= 1'b0;
          prm_req_ws_reg[s]  <= 1'b0;
          prm_wscale_reg[s]  <= {WSCALE_W{1'b0}};
          prm_wnd_set_reg[s] <= 1'b0;
        end else if (prm_valid && (prm_session == ID)) begin
          if ({{PRM_PAD_W{1'b0}}, prm_addr} == PRM_TCP_PARAMS) begin
            prm_req_ts_reg[s] <= prm_data[PRM_REQ_TS_BIT];
            prm_req_ws_reg[s] <= prm_data[PRM_REQ_WS_BIT];
            prm_wscale_reg[s] <= prm_data[PRM_WSCALE_LSB+:WSCALE_W];
          end
          if (prm_wnd_write) begin
            prm_wnd_set_reg[s] <= 1'b1;
          end
        end
      end

      assign tcp_state[s*STATE_W+:STATE_W] = pub_state_reg[s];
      assign tcp_rcv_nxt[s*SEQ_W+:SEQ_W]   = pub_rcv_nxt_reg[s];
      assign tcp_rcv_lim[s*SEQ_W+:SEQ_W]   = pub_rcv_lim_reg[s];
      assign tcp_snd_una[s*SEQ_W+:SEQ_W]   = pub_snd_una_reg[s];
      assign tcp_snd_lim[s*SEQ_W+:SEQ_W]   = pub_snd_lim_reg[s];
    end
  endgenerate

endmodule
