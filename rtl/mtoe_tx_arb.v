// Transmit arbiter and control-segment generator
//
// Control requests from the session engine become per-session flags (with a
// small count for duplicate ACKs), and one session at a time is picked round
// robin. Retransmissions read their segment descriptor from the buffer
// first, and a PREFETCH reads it ahead so that the FAST request can go out
// in its own cycle. We offer the frame engine a retransmission before a
// control frame and mark it as allowed to cut a control frame in flight, and
// while a retransmission waits for its read no control frame is offered.
// Orders go to the frame engine directly and always win.
`include "mtoe_defs.vh"

module mtoe_tx_arb #(
    parameter SESSIONS  = `MTOE_SESSIONS,
    parameter SESSION_W = 5
) (
    input wire clk,
    input wire rst,

    input wire ord_req,

    // Control-segment requests
    input wire                   ctl_valid,
    input wire [  SESSION_W-1:0] ctl_session,
    input wire [`MTOE_CTL_W-1:0] ctl_kind,
    input wire [`MTOE_SEQ_W-1:0] ctl_seq,

    // Retransmission requests
    input wire                   rtx_valid,
    input wire [  SESSION_W-1:0] rtx_session,
    input wire [`MTOE_RTX_W-1:0] rtx_kind,
    /* verilator lint_off UNUSEDSIGNAL */
    // The buffer read uses the session's current SND.UNA, never older than this
    input wire [`MTOE_SEQ_W-1:0] rtx_una,
    /* verilator lint_on UNUSEDSIGNAL */

    // Published state
    input wire [              SESSIONS-1:0] tmpl_ready,
    input wire [              SESSIONS-1:0] synack_ready,
    input wire [              SESSIONS-1:0] tmpl_building,
    input wire [SESSIONS*`MTOE_STATE_W-1:0] tcp_state,
    input wire [  SESSIONS*`MTOE_SEQ_W-1:0] tcp_snd_una,

    // Retransmission reads
    output wire                    rr_req_valid,
    input  wire                    rr_req_ready,
    output wire [   SESSION_W-1:0] rr_req_session,
    output wire [ `MTOE_SEQ_W-1:0] rr_req_una,
    input  wire                    rr_desc_valid,
    input  wire                    rr_desc_found,
    input  wire [ `MTOE_SEQ_W-1:0] rr_desc_seq,
    input  wire [ `MTOE_LEN_W-1:0] rr_desc_len,
    input  wire [`MTOE_CSUM_W-1:0] rr_desc_sum,
    input  wire [`MTOE_TYPE_W-1:0] rr_desc_type,

    // Frames to the frame engine
    output wire                     fs_valid,
    input  wire                     fs_ready,
    output wire [    SESSION_W-1:0] fs_session,
    output wire [  `MTOE_STX_W-1:0] fs_kind,
    output wire [`MTOE_FLAGS_W-1:0] fs_flags,
    output wire [ `MTOE_SLOT_W-1:0] fs_slot,
    output wire [  `MTOE_SEQ_W-1:0] fs_seq,
    output wire [  `MTOE_LEN_W-1:0] fs_len,
    output wire [ `MTOE_CSUM_W-1:0] fs_sum,
    output wire                     fs_cut,
    output wire                     fs_cuttable,
    output wire                     fs_rr_release,
    output wire                     rr_drop,
    input  wire                     fs_end_valid,
    input  wire [    SESSION_W-1:0] fs_end_session,
    input  wire [  `MTOE_STX_W-1:0] fs_end_kind,
    input  wire                     fs_end_cut,
    input  wire                     fs_end_poison,
    input  wire                     fs_end_sent,

    // Frames sent
    output wire                   txs_valid,
    output wire [  SESSION_W-1:0] txs_session,
    output wire [`MTOE_STX_W-1:0] txs_kind,

    output wire                arb_hold,
    output wire [SESSIONS-1:0] rst_owed
);

  localparam DUP_W = 2;
  localparam [DUP_W-1:0] DUP_MAX = 2'd3;
  localparam WAIT_W = 10;
  localparam [WAIT_W-1:0] STARVE_LIMIT = `MTOE_STARVE_LIMIT;

  localparam [`MTOE_FLAGS_W-1:0] FLAG_ACK = 1 << `MTOE_FLAG_ACK;
  localparam [`MTOE_FLAGS_W-1:0] FLAG_SYN = 1 << `MTOE_FLAG_SYN;
  localparam [`MTOE_FLAGS_W-1:0] FLAG_FIN = 1 << `MTOE_FLAG_FIN;
  localparam [`MTOE_FLAGS_W-1:0] FLAG_RST = 1 << `MTOE_FLAG_RST;
  localparam [`MTOE_FLAGS_W-1:0] FLAG_PSH = 1 << `MTOE_FLAG_PSH;

  // Buffer reader states
  localparam RD_W = 3;
  localparam [RD_W-1:0] RD_IDLE = 3'd0;
  localparam [RD_W-1:0] RD_REQ = 3'd1;
  localparam [RD_W-1:0] RD_WAIT = 3'd2;
  localparam [RD_W-1:0] RD_HOLD = 3'd3;

  function [SESSION_W-1:0] first_one;
    input [SESSIONS-1:0] bits;
    integer k;
    begin
      first_one = {SESSION_W{1'b0}};
      for (k = SESSIONS - 1; k >= 0; k = k - 1) begin
        if (bits[k]) begin
          first_one = k[SESSION_W-1:0];
        end
      end
    end
  endfunction

  function is_ctl_kind;
    input [`MTOE_STX_W-1:0] kind;
    is_ctl_kind = (kind != `MTOE_STX_ORDER) && (kind != `MTOE_STX_RTX_FAST) &&
        (kind != `MTOE_STX_RTX_RTO);
  endfunction

  // Control flags
  reg [SESSIONS-1:0] ack_reg;
  reg [SESSIONS-1:0] chal_reg;
  reg [SESSIONS-1:0] rst_reg;
  reg [SESSIONS-1:0] syn_reg;
  reg [SESSIONS-1:0] synack_reg;
  reg [SESSIONS-1:0] fin_reg;
  reg [SESSIONS-1:0] probe_reg;
  reg [SESSIONS-1:0] keep_reg;
  reg [SESSIONS*DUP_W-1:0] dup_reg;

  // Retransmission requests
  reg [SESSIONS-1:0] fast_pend_reg;
  reg [SESSIONS-1:0] rto_pend_reg;
  reg pref_valid_reg;
  reg [SESSION_W-1:0] pref_session_reg;

  // Eligible sessions. A CLOSED session may only send the RST it owes, so
  // its other flags are dropped when the published state shows CLOSED. A RST
  // goes out from the control slot once it is built, else from the SYN slot,
  // which holds OPEN's build or the SYN-ACK rebuild. It waits only while a
  // build of its session runs, because that build may rewrite its slot.
  wire [SESSIONS-1:0] elig;
  wire [SESSIONS-1:0] in_syn_sent;
  wire [SESSIONS-1:0] in_syn_rcvd;
  wire [SESSIONS-1:0] closed;
  wire [SESSIONS-1:0] rst_slot_ok = tmpl_ready | ~tmpl_building;
  genvar g;
  generate
    for (g = 0; g < SESSIONS; g = g + 1) begin : g_elig
      wire syn_sent = (tcp_state[g*`MTOE_STATE_W+:`MTOE_STATE_W] == `MTOE_ST_SYN_SENT);
      wire syn_rcvd = (tcp_state[g*`MTOE_STATE_W+:`MTOE_STATE_W] == `MTOE_ST_SYN_RECEIVED);
      assign in_syn_sent[g] = syn_sent;
      assign in_syn_rcvd[g] = syn_rcvd;
      wire others = fin_reg[g] || chal_reg[g] || (dup_reg[g*DUP_W+:DUP_W] != {DUP_W{1'b0}}) ||
          ack_reg[g] || probe_reg[g] || keep_reg[g];
      assign closed[g] = (tcp_state[g*`MTOE_STATE_W+:`MTOE_STATE_W] == `MTOE_ST_CLOSED);
      assign elig[g] = (rst_reg[g] && rst_slot_ok[g]) ||
          (syn_reg[g] && syn_sent) ||
          (synack_reg[g] && syn_rcvd && synack_ready[g]) || (!closed[g] && tmpl_ready[g] && others);
    end
  endgenerate

  // Round-robin pick, registered
  reg [SESSION_W-1:0] rr_ptr_reg;
  reg cand_valid_reg;
  reg [SESSION_W-1:0] cand_session_reg;
  wire ctl_grant;

  reg [SESSIONS-1:0] above_ptr;
  integer k;
  always @* begin
    for (k = 0; k < SESSIONS; k = k + 1) begin
      above_ptr[k] = (k >= rr_ptr_reg);
    end
  end

  wire [SESSIONS-1:0] elig_high = elig & above_ptr;
  wire [SESSION_W-1:0] pick = (|elig_high) ? first_one(elig_high) : first_one(elig);

  // RST sequence numbers, read with the pick. An RST request for the picked
  // session in the read cycle is forwarded, because the read returns the old
  // word.
  wire rst_seq_write = ctl_valid && (ctl_kind == `MTOE_CTL_RST);
  wire [`MTOE_SEQ_W-1:0] rst_seq_read;
  reg rst_seq_fwd_reg;
  reg [`MTOE_SEQ_W-1:0] rst_seq_fwd_value_reg;

  mtoe_ram_1r1w #(
      .WIDTH (`MTOE_SEQ_W),
      .DEPTH (SESSIONS),
      .ADDR_W(SESSION_W),
      .MACRO (`MTOE_MACRO_RF_32X46)
  ) u_rst_seq (
      .clk  (clk),
      .re   (1'b1),
      .raddr(pick),
      .rdata(rst_seq_read),
      .we   (rst_seq_write),
      .waddr(ctl_session),
      .wdata(ctl_seq)
  );

  always @(posedge clk) begin
    if (rst) begin
      rst_seq_fwd_reg <= 1'b0;
    end else begin
      rst_seq_fwd_reg <= rst_seq_write && (ctl_session == pick);
    end
    rst_seq_fwd_value_reg <= ctl_seq;
  end

  wire [`MTOE_SEQ_W-1:0] c_rst_seq = rst_seq_fwd_reg ? rst_seq_fwd_value_reg : rst_seq_read;

  // Candidate frame of the picked session
  wire [SESSION_W-1:0] cs = cand_session_reg;
  wire c_ready = tmpl_ready[cs];
  wire c_closed = closed[cs];
  wire [`MTOE_STATE_W-1:0] c_state = tcp_state[cs*`MTOE_STATE_W+:`MTOE_STATE_W];
  // Before the control slot is built a RST goes out from the SYN slot
  wire c_rst_ok = rst_reg[cs] && rst_slot_ok[cs];
  wire c_dup = (dup_reg[cs*DUP_W+:DUP_W] != {DUP_W{1'b0}});
  wire c_syn_ok = syn_reg[cs] && (c_state == `MTOE_ST_SYN_SENT);
  wire c_synack_ok = synack_reg[cs] && synack_ready[cs] && (c_state == `MTOE_ST_SYN_RECEIVED);
  reg [`MTOE_CTL_W-1:0] c_kind;

  always @* begin
    if (c_rst_ok) begin
      c_kind = `MTOE_CTL_RST;
    end else if (c_closed) begin
      c_kind = `MTOE_CTL_NONE;
    end else if (c_syn_ok) begin
      c_kind = `MTOE_CTL_SYN;
    end else if (c_synack_ok) begin
      c_kind = `MTOE_CTL_SYNACK;
    end else if (!c_ready) begin
      c_kind = `MTOE_CTL_NONE;
    end else if (fin_reg[cs]) begin
      c_kind = `MTOE_CTL_FIN;
    end else if (chal_reg[cs]) begin
      c_kind = `MTOE_CTL_CHALLENGE;
    end else if (c_dup) begin
      c_kind = `MTOE_CTL_DUPACK;
    end else if (ack_reg[cs]) begin
      c_kind = `MTOE_CTL_ACK;
    end else if (probe_reg[cs]) begin
      c_kind = `MTOE_CTL_PROBE;
    end else if (keep_reg[cs]) begin
      c_kind = `MTOE_CTL_KEEPALIVE;
    end else begin
      c_kind = `MTOE_CTL_NONE;
    end
  end

  reg [  `MTOE_STX_W-1:0] c_stx;
  reg [`MTOE_FLAGS_W-1:0] c_flags;
  reg [ `MTOE_SLOT_W-1:0] c_slot;

  always @* begin
    c_slot  = `MTOE_SLOT_CTRL;
    c_flags = FLAG_ACK;
    case (c_kind)
      `MTOE_CTL_RST: begin
        c_flags = FLAG_RST;
        c_slot  = c_ready ? `MTOE_SLOT_CTRL : `MTOE_SLOT_SYN;
      end
      `MTOE_CTL_SYN: begin
        c_flags = FLAG_SYN;
        c_slot  = `MTOE_SLOT_SYN;
      end
      `MTOE_CTL_SYNACK: begin
        c_flags = FLAG_SYN | FLAG_ACK;
        c_slot  = `MTOE_SLOT_SYN;
      end
      `MTOE_CTL_FIN: c_flags = FLAG_FIN | FLAG_ACK;
      default: ;
    endcase
  end

  // Frame kind of the candidate, taken from the flags first so that the
  // published state selects among a few values at the end
  reg [`MTOE_STX_W-1:0] flag_stx;

  always @* begin
    if (fin_reg[cs]) begin
      flag_stx = `MTOE_STX_FIN;
    end else if (chal_reg[cs]) begin
      flag_stx = `MTOE_STX_CHALLENGE;
    end else if (c_dup) begin
      flag_stx = `MTOE_STX_DUPACK;
    end else if (ack_reg[cs]) begin
      flag_stx = `MTOE_STX_ACK;
    end else if (probe_reg[cs] || keep_reg[cs]) begin
      flag_stx = `MTOE_STX_PROBE;
    end else begin
      flag_stx = `MTOE_STX_ACK;
    end

    if (c_rst_ok) begin
      c_stx = `MTOE_STX_RST;
    end else if (c_closed) begin
      c_stx = `MTOE_STX_ACK;
    end else if (c_syn_ok || c_synack_ok) begin
      c_stx = `MTOE_STX_SYN;
    end else if (!c_ready) begin
      c_stx = `MTOE_STX_ACK;
    end else begin
      c_stx = flag_stx;
    end
  end

  // A waiting retransmission keeps control frames back, so none is granted
  // ahead of it while its descriptor is read
  wire fast_now = rtx_valid && (rtx_kind == `MTOE_RTX_FAST);
  wire rto_now = rtx_valid && (rtx_kind == `MTOE_RTX_RTO);
  wire rtx_wait = (|fast_pend_reg) || (|rto_pend_reg) || fast_now || rto_now;

  // Starvation guard
  reg [WAIT_W-1:0] wait_reg;
  wire starved = (wait_reg > STARVE_LIMIT);

  // A hold served by an RTO retransmission while a control frame waits gives
  // the next hold to the control frame, ahead of any RTO retransmission.
  // Otherwise RTO retransmissions that come faster than one per hold would
  // keep an owed RST back for good, because the control frame granted
  // between two orders is cut every time.
  reg ctl_turn_reg;
  wire ctl_cand = cand_valid_reg && (c_kind != `MTOE_CTL_NONE);
  wire ctl_waiting = cand_valid_reg || (|elig);
  wire ctl_first = starved && ctl_turn_reg && ctl_cand && !(|fast_pend_reg) && !fast_now;
  wire ctl_offer = ctl_cand && (!rtx_wait || ctl_first);

  // Buffer reader
  reg [RD_W-1:0] rd_state_reg;
  reg [SESSION_W-1:0] rd_session_reg;
  reg [`MTOE_SEQ_W-1:0] rd_una_reg;
  reg [`MTOE_SEQ_W-1:0] d_seq_reg;
  reg [`MTOE_LEN_W-1:0] d_len_reg;
  reg [`MTOE_CSUM_W-1:0] d_sum_reg;
  reg [`MTOE_TYPE_W-1:0] d_type_reg;

  // Retransmission frames granted and not yet ended, oldest first. Each
  // keeps its segment pinned in the buffer, and the reader may hold one
  // more, so a read starts only while at most one of them is open.
  reg run0_valid_reg;
  reg run1_valid_reg;
  reg [SESSION_W-1:0] run0_session_reg;
  reg [SESSION_W-1:0] run1_session_reg;
  reg run0_fast_reg;
  reg run1_fast_reg;
  reg run0_rto_reg;
  reg run1_rto_reg;

  // Sessions of the open frames and of the reader, kept one-hot beside their
  // numbers so that no decoder sits in front of the offer. A run's bits are
  // zero while it is not valid.
  reg [SESSIONS-1:0] run0_bits_reg;
  reg [SESSIONS-1:0] run1_bits_reg;
  reg [SESSIONS-1:0] rd_onehot_reg;
  wire [SESSIONS-1:0] run_bits = run0_bits_reg | run1_bits_reg;

  wire pref_now = rtx_valid && (rtx_kind == `MTOE_RTX_PREFETCH);
  wire [SESSION_W-1:0] rs = rd_session_reg;
  wire fast_now_rs = fast_now && (rtx_session == rs);
  wire fast_now_run = (run0_valid_reg && (rtx_session == run0_session_reg)) ||
      (run1_valid_reg && (rtx_session == run1_session_reg));
  wire want_fast = (|(fast_pend_reg & rd_onehot_reg)) || fast_now_rs;
  wire want_rto = |(rto_pend_reg & rd_onehot_reg);
  wire other_fast = (|(fast_pend_reg & ~rd_onehot_reg & ~run_bits)) ||
      (fast_now && (rtx_session != rs) && !fast_now_run);
  wire other_rto = |(rto_pend_reg & ~rd_onehot_reg & ~run_bits);
  // A FAST of a session whose last retransmission frame is still open waits
  // for that frame to end before it can be read, and keeps RTO frames back
  // meanwhile without taking the held descriptor away
  wire fast_run = (|(fast_pend_reg & run_bits)) || (fast_now && fast_now_run);
  wire closed_rs = |(closed & rd_onehot_reg);

  // The held descriptor's SND.UNA has its own select on the one-hot session,
  // apart from the one that starts a read, so that the priority pick of the
  // next read stays out of the offer path.
  reg [`MTOE_SEQ_W-1:0] una_held;
  integer u;
  always @* begin
    una_held = {`MTOE_SEQ_W{1'b0}};
    for (u = 0; u < SESSIONS; u = u + 1) begin
      una_held = una_held |
          (tcp_snd_una[u*`MTOE_SEQ_W+:`MTOE_SEQ_W] & {`MTOE_SEQ_W{rd_onehot_reg[u]}});
    end
  end

  wire stale = (una_held != rd_una_reg);
  wire holding = (rd_state_reg == RD_HOLD);
  wire unused_pref = holding && !want_fast && !want_rto;
  wire pref_yield = unused_pref && (other_fast || other_rto) && !stale && !closed_rs;
  // A held PREFETCH stays for a newer PREFETCH of another session, which
  // waits in the queue until the reader is free
  wire rd_release = holding && (stale || closed_rs || (other_fast && !want_fast) ||
      (unused_pref && other_rto));

  // Offer of the held descriptor, the same as holding && !rd_release with a
  // FAST or RTO behind it. SND.UNA arrives last, so stale enters last.
  wire rtx_ready = holding && !closed_rs && (want_fast || (want_rto && !other_fast && !fast_run));
  wire rtx_offer = rtx_ready && !stale && !ctl_first;

  wire [SESSIONS-1:0] fast_pick_bits = fast_pend_reg & ~run_bits;
  wire [SESSIONS-1:0] rto_pick_bits = rto_pend_reg & ~run_bits;
  wire pref_ok = pref_valid_reg && !run_bits[pref_session_reg];
  wire [SESSION_W-1:0] next_rd_session = (|fast_pick_bits) ? first_one(
      fast_pick_bits
  ) : (|rto_pick_bits) ? first_one(
      rto_pick_bits
  ) : pref_session_reg;
  wire rd_start = (rd_state_reg == RD_IDLE) && !run1_valid_reg &&
      ((|fast_pick_bits) || (|rto_pick_bits) || pref_ok);
  wire pref_covered = pref_valid_reg && (fast_pend_reg[pref_session_reg] ||
      rto_pend_reg[pref_session_reg] || ((fast_now || rto_now) && rtx_session == pref_session_reg));

  wire [`MTOE_SEQ_W-1:0] una_start = tcp_snd_una[next_rd_session*`MTOE_SEQ_W+:`MTOE_SEQ_W];

  // The controller holds order start from an order's frame end while
  // arb_hold stays high, and releases it as soon as the held request is
  // granted. The frame granted then must not be cut, or the next start takes
  // the link back before the frame reaches the wire.
  reg start_held_reg;
  wire order_end = fs_end_valid && (fs_end_kind == `MTOE_STX_ORDER);
  wire start_held = (order_end || start_held_reg) && arb_hold;

  always @(posedge clk) begin
    if (rst) begin
      start_held_reg <= 1'b0;
    end else begin
      start_held_reg <= order_end || (start_held_reg && arb_hold);
    end
  end

  // Offer to the frame engine
  assign fs_valid = !rst && !ord_req && (rtx_offer || ctl_offer);
  assign fs_session = rtx_offer ? rs : cs;
  assign fs_kind = rtx_offer ? (want_fast ? `MTOE_STX_RTX_FAST : `MTOE_STX_RTX_RTO) : c_stx;
  assign fs_flags = rtx_offer ? FLAG_ACK | FLAG_PSH : c_flags;
  assign fs_slot = rtx_offer ?
      `MTOE_SLOT_ORDER0 + {{(`MTOE_SLOT_W - `MTOE_TYPE_W) {1'b0}}, d_type_reg} : c_slot;
  // A SYN or SYN-ACK takes SND.UNA (the ISS) in the grant cycle, because the
  // handshake may complete one cycle later and move SND.UNA past the ISS.
  wire [`MTOE_SEQ_W-1:0] c_una = tcp_snd_una[cs*`MTOE_SEQ_W+:`MTOE_SEQ_W];
  wire [`MTOE_SEQ_W-1:0] c_seq = (c_stx == `MTOE_STX_SYN) ? c_una : c_rst_seq;
  assign fs_seq = rtx_offer ? d_seq_reg : c_seq;
  assign fs_len = rtx_offer ? d_len_reg : {`MTOE_LEN_W{1'b0}};
  assign fs_sum = rtx_offer ? d_sum_reg : {`MTOE_CSUM_W{1'b0}};
  assign fs_cut = rtx_offer;
  assign fs_cuttable = !starved && !(start_held && rtx_offer && want_fast);
  // A held segment let go while a frame stays open is the buffer's newer
  // pin, otherwise its only one
  wire end_rtx;
  wire run_after = run1_valid_reg || (run0_valid_reg && !end_rtx);
  reg  rr_drop_reg;

  always @(posedge clk) begin
    if (rst) begin
      rr_drop_reg <= 1'b0;
    end else begin
      rr_drop_reg <= rd_release && run_after;
    end
  end

  assign fs_rr_release = rd_release && !run_after;
  assign rr_drop = rr_drop_reg;

  wire grant = fs_valid && fs_ready;
  wire rtx_grant = grant && rtx_offer;
  assign ctl_grant = grant && !rtx_offer;

  // Control turn at a hold
  always @(posedge clk) begin
    if (rst) begin
      ctl_turn_reg <= 1'b0;
    end else if (!ctl_waiting) begin
      ctl_turn_reg <= 1'b0;
    end else if (grant && starved && !(rtx_offer && want_fast)) begin
      ctl_turn_reg <= rtx_offer;
    end
  end

  assign rr_req_valid = (rd_state_reg == RD_REQ);
  assign rr_req_session = rd_session_reg;
  assign rr_req_una = rd_una_reg;

  // Frame in flight, for restoring a cut request
  reg [SESSION_W-1:0] inf_session_reg;
  reg [`MTOE_CTL_W-1:0] inf_kind_reg;
  reg inf_ack_reg;
  reg inf_closed_reg;

  always @(posedge clk) begin
    if (ctl_grant) begin
      inf_session_reg <= cs;
      inf_kind_reg    <= c_kind;
      inf_ack_reg     <= ack_reg[cs] && c_flags[`MTOE_FLAG_ACK];
      inf_closed_reg  <= c_closed;
    end
  end

  // A RST granted while CLOSED whose session has been opened again by its
  // end belongs to the old connection, so a cut does not put it back
  wire end_ctl = fs_end_valid && is_ctl_kind(fs_end_kind);
  assign end_rtx = fs_end_valid && !is_ctl_kind(fs_end_kind) && (fs_end_kind != `MTOE_STX_ORDER);
  wire end_reopened = inf_closed_reg && !closed[inf_session_reg] &&
      (fs_end_session == inf_session_reg);
  wire ctl_restore = end_ctl && fs_end_cut && !end_reopened;
  wire rtx_restore = end_rtx && fs_end_cut;

  // Round-robin pointer and candidate
  always @(posedge clk) begin
    if (rst) begin
      cand_valid_reg <= 1'b0;
      rr_ptr_reg     <= {SESSION_W{1'b0}};
    end else begin
      cand_valid_reg <= (|elig) && !ctl_grant;
      // A cut or withdrawn control frame keeps its session's turn
      if (ctl_restore) begin
        rr_ptr_reg <= inf_session_reg;
      end else if (ctl_grant) begin
        rr_ptr_reg <= cand_session_reg + 1'b1;
      end
    end
    cand_session_reg <= pick;
  end

  // Flag updates: set, then restore, then clear on grant
  wire [SESSIONS-1:0] one = {{(SESSIONS - 1) {1'b0}}, 1'b1};
  wire [SESSIONS-1:0] set_bit = ctl_valid ? (one << ctl_session) : {SESSIONS{1'b0}};
  wire [SESSIONS-1:0] restore_bit = ctl_restore ? (one << inf_session_reg) : {SESSIONS{1'b0}};
  wire [SESSIONS-1:0] cand_bit = one << cs;
  wire [SESSIONS-1:0] rst_set = (ctl_kind == `MTOE_CTL_RST) ? set_bit : {SESSIONS{1'b0}};

  // The grant meets the kind before the session decode, so the candidate's
  // kind drives a few gates instead of one per session and flag.
  function [SESSIONS-1:0] flag_next;
    input [SESSIONS-1:0] flags;
    input [`MTOE_CTL_W-1:0] kind;
    begin
      flag_next = (flags | ((ctl_kind == kind) ? set_bit : {SESSIONS{1'b0}}) |
          ((inf_kind_reg == kind) ? restore_bit : {SESSIONS{1'b0}})) &
          ~((ctl_grant && (c_kind == kind)) ? cand_bit : {SESSIONS{1'b0}});
    end
  endfunction

  // A plain ACK is also carried by any other frame with the ACK flag
  wire [SESSIONS-1:0] ack_next = (ack_reg | ((ctl_kind == `MTOE_CTL_ACK) ? set_bit :
      {SESSIONS{1'b0}}) | (inf_ack_reg ? restore_bit : {SESSIONS{1'b0}})) &
      ~((ctl_grant && c_flags[`MTOE_FLAG_ACK]) ? cand_bit : {SESSIONS{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      ack_reg    <= {SESSIONS{1'b0}};
      chal_reg   <= {SESSIONS{1'b0}};
      rst_reg    <= {SESSIONS{1'b0}};
      syn_reg    <= {SESSIONS{1'b0}};
      synack_reg <= {SESSIONS{1'b0}};
      fin_reg    <= {SESSIONS{1'b0}};
      probe_reg  <= {SESSIONS{1'b0}};
      keep_reg   <= {SESSIONS{1'b0}};
    end else begin
      ack_reg    <= ack_next & ~closed;
      chal_reg   <= flag_next(chal_reg, `MTOE_CTL_CHALLENGE) & ~closed;
      // A RST requested in the grant cycle of another is owed again
      rst_reg    <= flag_next(rst_reg, `MTOE_CTL_RST) | rst_set;
      // A handshake request left over from an earlier state is dropped
      syn_reg    <= flag_next(syn_reg, `MTOE_CTL_SYN) & in_syn_sent;
      synack_reg <= flag_next(synack_reg, `MTOE_CTL_SYNACK) & in_syn_rcvd;
      fin_reg    <= flag_next(fin_reg, `MTOE_CTL_FIN) & ~closed;
      probe_reg  <= flag_next(probe_reg, `MTOE_CTL_PROBE) & ~closed;
      keep_reg   <= flag_next(keep_reg, `MTOE_CTL_KEEPALIVE) & ~closed;
    end
  end

  // Owed duplicate ACKs
  wire dup_granted = ctl_grant && (c_kind == `MTOE_CTL_DUPACK);

  generate
    for (g = 0; g < SESSIONS; g = g + 1) begin : g_dup
      wire [DUP_W-1:0] dup = dup_reg[g*DUP_W+:DUP_W];
      wire dup_set = set_bit[g] && (ctl_kind == `MTOE_CTL_DUPACK);
      wire dup_restore = restore_bit[g] && (inf_kind_reg == `MTOE_CTL_DUPACK);
      wire dup_grant = cand_bit[g] && dup_granted;
      wire [DUP_W:0] dup_up = {1'b0, dup} + {{DUP_W{1'b0}}, dup_set} + {{DUP_W{1'b0}}, dup_restore};
      wire [DUP_W:0] dup_down = dup_up - {{DUP_W{1'b0}}, dup_grant};

      always @(posedge clk) begin
        if (rst) begin
          dup_reg[g*DUP_W+:DUP_W] <= {DUP_W{1'b0}};
        end else begin
          if (closed[g]) begin
            dup_reg[g*DUP_W+:DUP_W] <= {DUP_W{1'b0}};
          end else if (dup_down > {1'b0, DUP_MAX}) begin
            dup_reg[g*DUP_W+:DUP_W] <= DUP_MAX;
          end else begin
            dup_reg[g*DUP_W+:DUP_W] <= dup_down[DUP_W-1:0];
          end
        end
      end
    end
  endgenerate

  // Retransmission flags: set, restore after a cut, clear when granted,
  // nothing is left or the session is CLOSED
  wire [SESSIONS-1:0] rtx_set_bit = rtx_valid ? (one << rtx_session) : {SESSIONS{1'b0}};
  wire none_found = (rd_state_reg == RD_WAIT) && rr_desc_valid && !rr_desc_found;
  wire [SESSIONS-1:0] rtx_clear_bit =
      ((rtx_grant || none_found) ? rd_onehot_reg : {SESSIONS{1'b0}}) | closed;
  wire [SESSIONS-1:0] rtx_restore_bit = rtx_restore ? (one << fs_end_session) : {SESSIONS{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      fast_pend_reg <= {SESSIONS{1'b0}};
      rto_pend_reg  <= {SESSIONS{1'b0}};
    end else begin
      fast_pend_reg <= (fast_pend_reg | (fast_now ? rtx_set_bit : {SESSIONS{1'b0}}) |
          (run0_fast_reg ? rtx_restore_bit : {SESSIONS{1'b0}})) & ~rtx_clear_bit;
      rto_pend_reg <= (rto_pend_reg | (rto_now ? rtx_set_bit : {SESSIONS{1'b0}}) |
          (run0_rto_reg ? rtx_restore_bit : {SESSIONS{1'b0}})) & ~rtx_clear_bit;
    end
  end

  // Reader sequence
  always @(posedge clk) begin
    if (rst) begin
      rd_state_reg   <= RD_IDLE;
      pref_valid_reg <= 1'b0;
    end else begin
      // A prefetch that gave the reader to another session is read again. It
      // may take the queue from a prefetch whose session has a FAST or RTO
      // of its own waiting, because that one is read anyway.
      if (pref_now) begin
        pref_valid_reg   <= 1'b1;
        pref_session_reg <= rtx_session;
      end else if (pref_yield && (!pref_valid_reg || pref_covered)) begin
        pref_valid_reg   <= 1'b1;
        pref_session_reg <= rs;
      end else if (rd_start && pref_ok && (next_rd_session == pref_session_reg)) begin
        pref_valid_reg <= 1'b0;
      end

      case (rd_state_reg)
        RD_IDLE: begin
          if (rd_start) begin
            rd_state_reg   <= RD_REQ;
            rd_session_reg <= next_rd_session;
            rd_onehot_reg  <= one << next_rd_session;
            rd_una_reg     <= una_start;
          end
        end
        RD_REQ: begin
          if (rr_req_ready) begin
            rd_state_reg <= RD_WAIT;
          end
        end
        RD_WAIT: begin
          if (rr_desc_valid) begin
            rd_state_reg <= rr_desc_found ? RD_HOLD : RD_IDLE;
            d_seq_reg    <= rr_desc_seq;
            d_len_reg    <= rr_desc_len;
            d_sum_reg    <= rr_desc_sum;
            d_type_reg   <= rr_desc_type;
          end
        end
        RD_HOLD: begin
          if (rd_release) begin
            rd_state_reg <= RD_IDLE;
          end else if (rtx_grant) begin
            rd_state_reg <= RD_IDLE;
          end
        end
        default: rd_state_reg <= RD_IDLE;
      endcase
    end
  end

  // Run queue
  wire run_pop = end_rtx && run0_valid_reg;
  wire [SESSIONS-1:0] grant_bits = rtx_grant ? rd_onehot_reg : {SESSIONS{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      run0_valid_reg <= 1'b0;
      run1_valid_reg <= 1'b0;
      run0_bits_reg  <= {SESSIONS{1'b0}};
      run1_bits_reg  <= {SESSIONS{1'b0}};
    end else begin
      if (run_pop) begin
        run0_valid_reg   <= run1_valid_reg || rtx_grant;
        run0_session_reg <= run1_valid_reg ? run1_session_reg : rs;
        run0_bits_reg    <= run1_valid_reg ? run1_bits_reg : grant_bits;
        run0_fast_reg    <= run1_valid_reg ? run1_fast_reg : want_fast;
        run0_rto_reg     <= run1_valid_reg ? run1_rto_reg : want_rto;
        run1_valid_reg   <= run1_valid_reg && rtx_grant;
        run1_bits_reg    <= run1_valid_reg ? grant_bits : {SESSIONS{1'b0}};
        if (run1_valid_reg) begin
          run1_session_reg <= rs;
          run1_fast_reg    <= want_fast;
          run1_rto_reg     <= want_rto;
        end
      end else if (rtx_grant && !run0_valid_reg) begin
        run0_valid_reg   <= 1'b1;
        run0_session_reg <= rs;
        run0_bits_reg    <= rd_onehot_reg;
        run0_fast_reg    <= want_fast;
        run0_rto_reg     <= want_rto;
      end else if (rtx_grant) begin
        run1_valid_reg   <= 1'b1;
        run1_session_reg <= rs;
        run1_bits_reg    <= rd_onehot_reg;
        run1_fast_reg    <= want_fast;
        run1_rto_reg     <= want_rto;
      end
    end
  end

  // Wait counter for the fairness hold. Fast retransmissions hold orders
  // on their own, so like orders they neither wait nor restart the wait.
  // Otherwise a run of them could cut one RTO retransmission again and again
  // and keep it from ever reaching the limit.
  wire waiting = (|rto_pend_reg) || cand_valid_reg || (|elig);

  // A grant restarts the wait only if its frame goes out whole, so that
  // repeated cuts or withdrawals cannot hold a request back past the limit.
  // For every counted frame not yet ended we keep the wait as if that grant
  // had not happened, and a cut or withdrawal puts that count back.
  // Counted frames end in grant order, and at most two are open at once (a
  // cut control frame and the RTO retransmission that cut it).
  localparam OPEN_W = 2;
  reg [OPEN_W-1:0] open_reg;
  reg [WAIT_W-1:0] back_new_reg;
  reg [WAIT_W-1:0] back_old_reg;
  wire count_grant = grant && !(rtx_offer && want_fast);
  wire end_frame = fs_end_valid && (fs_end_kind != `MTOE_STX_ORDER) &&
      (fs_end_kind != `MTOE_STX_RTX_FAST);
  wire [WAIT_W-1:0] wait_up = starved ? wait_reg : wait_reg + 1'b1;
  wire [WAIT_W-1:0] back_new_up = (back_new_reg > STARVE_LIMIT) ? back_new_reg : back_new_reg + 1'b1;
  wire [WAIT_W-1:0] back_old_up = (back_old_reg > STARVE_LIMIT) ? back_old_reg : back_old_reg + 1'b1;

  // Counts after this cycle's frame end, before its grant
  wire last_cut = end_frame && fs_end_cut && (open_reg == 2'd1);
  wire older_cut = end_frame && fs_end_cut && (open_reg == 2'd2);
  wire [WAIT_W-1:0] wait_kept = last_cut ? back_new_up : (waiting ? wait_up : {WAIT_W{1'b0}});
  wire [WAIT_W-1:0] back_kept = older_cut ? back_old_up : back_new_up;

  always @(posedge clk) begin
    if (rst) begin
      open_reg     <= {OPEN_W{1'b0}};
      wait_reg     <= {WAIT_W{1'b0}};
      back_new_reg <= {WAIT_W{1'b0}};
      back_old_reg <= {WAIT_W{1'b0}};
    end else begin
      open_reg <= open_reg + {{(OPEN_W - 1) {1'b0}}, count_grant} -
          {{(OPEN_W - 1) {1'b0}}, end_frame};
      if (count_grant) begin
        wait_reg     <= {WAIT_W{1'b0}};
        back_new_reg <= wait_kept;
        back_old_reg <= back_kept;
      end else begin
        wait_reg     <= wait_kept;
        back_new_reg <= back_kept;
        back_old_reg <= back_old_up;
      end
    end
  end

  assign arb_hold = (|fast_pend_reg) || starved;

  // Owed RSTs for the connection manager. A granted RST stays owed until
  // its frame ends, because a cut puts it back only then.
  reg  rst_fly_reg;
  wire rst_grant = ctl_grant && (c_kind == `MTOE_CTL_RST);

  always @(posedge clk) begin
    if (rst) begin
      rst_fly_reg <= 1'b0;
    end else if (rst_grant) begin
      rst_fly_reg <= 1'b1;
    end else if (end_ctl) begin
      rst_fly_reg <= 1'b0;
    end
  end

  wire [SESSIONS-1:0] fly_bit = rst_fly_reg ? (one << inf_session_reg) : {SESSIONS{1'b0}};
  assign rst_owed = rst_reg | rst_set | fly_bit;

  // Statistics
  assign txs_valid = fs_end_valid && fs_end_sent;
  assign txs_session = fs_end_session;
  assign txs_kind = fs_end_cut ? `MTOE_STX_CUT : (fs_end_poison ? `MTOE_STX_POISON : fs_end_kind);

endmodule
