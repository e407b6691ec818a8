// Transmit arbiter and control-segment generator
//
// Control requests from the session engine become per-session flags (with a
// small count for duplicate ACKs), and one session at a time is picked round
// robin. Retransmissions read their segment descriptor from the buffer
// first, and a PREFETCH reads it ahead so that the FAST request can go out
// in its own cycle. We offer the frame engine a retransmission before a
// control frame and mark it as allowed to cut a control frame in flight.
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

    output wire arb_hold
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
  localparam [RD_W-1:0] RD_RUN = 3'd4;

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
  reg [`MTOE_SEQ_W-1:0] rst_seq_reg[0:SESSIONS-1];
  reg [SESSIONS-1:0] ctl_cut_once_reg;

  // Retransmission requests
  reg [SESSIONS-1:0] fast_pend_reg;
  reg [SESSIONS-1:0] rto_pend_reg;
  reg [SESSIONS-1:0] rtx_cut_once_reg;
  reg pref_valid_reg;
  reg [SESSION_W-1:0] pref_session_reg;

  // Eligible sessions
  wire [SESSIONS-1:0] elig;
  wire [SESSIONS-1:0] in_syn_sent;
  wire [SESSIONS-1:0] in_syn_rcvd;
  genvar g;
  generate
    for (g = 0; g < SESSIONS; g = g + 1) begin : g_elig
      wire syn_sent = (tcp_state[g*`MTOE_STATE_W+:`MTOE_STATE_W] == `MTOE_ST_SYN_SENT);
      wire syn_rcvd = (tcp_state[g*`MTOE_STATE_W+:`MTOE_STATE_W] == `MTOE_ST_SYN_RECEIVED);
      assign in_syn_sent[g] = syn_sent;
      assign in_syn_rcvd[g] = syn_rcvd;
      wire others = fin_reg[g] || chal_reg[g] || (dup_reg[g*DUP_W+:DUP_W] != {DUP_W{1'b0}}) ||
          ack_reg[g] || probe_reg[g] || keep_reg[g];
      assign elig[g] = (rst_reg[g] && (tmpl_ready[g] || syn_sent)) || (syn_reg[g] && syn_sent) ||
          (synack_reg[g] && syn_rcvd && synack_ready[g]) || (tmpl_ready[g] && others);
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

  wire [ SESSIONS-1:0] elig_high = elig & above_ptr;
  wire [SESSION_W-1:0] pick = (|elig_high) ? first_one(elig_high) : first_one(elig);

  always @(posedge clk) begin
    if (rst) begin
      cand_valid_reg <= 1'b0;
      rr_ptr_reg     <= {SESSION_W{1'b0}};
    end else begin
      cand_valid_reg <= (|elig) && !ctl_grant;
      if (ctl_grant) begin
        rr_ptr_reg <= cand_session_reg + 1'b1;
      end
    end
    cand_session_reg <= pick;
  end

  // Candidate frame of the picked session
  wire [SESSION_W-1:0] cs = cand_session_reg;
  wire c_ready = tmpl_ready[cs];
  wire [`MTOE_STATE_W-1:0] c_state = tcp_state[cs*`MTOE_STATE_W+:`MTOE_STATE_W];
  wire c_rst_ok = rst_reg[cs] && (c_ready || c_state == `MTOE_ST_SYN_SENT);
  wire c_dup = (dup_reg[cs*DUP_W+:DUP_W] != {DUP_W{1'b0}});
  wire c_syn_ok = syn_reg[cs] && (c_state == `MTOE_ST_SYN_SENT);
  wire c_synack_ok = synack_reg[cs] && synack_ready[cs] && (c_state == `MTOE_ST_SYN_RECEIVED);
  reg [`MTOE_CTL_W-1:0] c_kind;

  always @* begin
    if (c_rst_ok) begin
      c_kind = `MTOE_CTL_RST;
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
        c_stx   = `MTOE_STX_RST;
        c_flags = FLAG_RST;
        c_slot  = c_ready ? `MTOE_SLOT_CTRL : `MTOE_SLOT_SYN;
      end
      `MTOE_CTL_SYN: begin
        c_stx   = `MTOE_STX_SYN;
        c_flags = FLAG_SYN;
        c_slot  = `MTOE_SLOT_SYN;
      end
      `MTOE_CTL_SYNACK: begin
        c_stx   = `MTOE_STX_SYN;
        c_flags = FLAG_SYN | FLAG_ACK;
        c_slot  = `MTOE_SLOT_SYN;
      end
      `MTOE_CTL_FIN: begin
        c_stx   = `MTOE_STX_FIN;
        c_flags = FLAG_FIN | FLAG_ACK;
      end
      `MTOE_CTL_CHALLENGE: c_stx = `MTOE_STX_CHALLENGE;
      `MTOE_CTL_DUPACK: c_stx = `MTOE_STX_DUPACK;
      `MTOE_CTL_PROBE, `MTOE_CTL_KEEPALIVE: c_stx = `MTOE_STX_PROBE;
      default: c_stx = `MTOE_STX_ACK;
    endcase
  end

  wire ctl_offer = cand_valid_reg && (c_kind != `MTOE_CTL_NONE);

  // Buffer reader
  reg [RD_W-1:0] rd_state_reg;
  reg [SESSION_W-1:0] rd_session_reg;
  reg [`MTOE_SEQ_W-1:0] rd_una_reg;
  reg [`MTOE_SEQ_W-1:0] d_seq_reg;
  reg [`MTOE_LEN_W-1:0] d_len_reg;
  reg [`MTOE_CSUM_W-1:0] d_sum_reg;
  reg [`MTOE_TYPE_W-1:0] d_type_reg;

  wire fast_now = rtx_valid && (rtx_kind == `MTOE_RTX_FAST);
  wire rto_now = rtx_valid && (rtx_kind == `MTOE_RTX_RTO);
  wire pref_now = rtx_valid && (rtx_kind == `MTOE_RTX_PREFETCH);
  wire [SESSION_W-1:0] rs = rd_session_reg;
  wire [SESSIONS-1:0] rd_onehot = {{(SESSIONS - 1) {1'b0}}, 1'b1} << rs;
  wire want_fast = fast_pend_reg[rs] || (fast_now && rtx_session == rs);
  wire want_rto = rto_pend_reg[rs];
  wire other_fast = (|(fast_pend_reg & ~rd_onehot)) || (fast_now && rtx_session != rs);
  wire stale = (tcp_snd_una[rs*`MTOE_SEQ_W+:`MTOE_SEQ_W] != rd_una_reg);
  wire newer_pref = pref_valid_reg && (pref_session_reg != rs);
  wire holding = (rd_state_reg == RD_HOLD);
  wire rd_release = holding && (stale || (other_fast && !want_fast) ||
      (!want_fast && !want_rto && newer_pref));
  wire rtx_offer = holding && !rd_release && (want_fast || want_rto);

  wire [SESSIONS-1:0] fast_pick_bits = fast_pend_reg;
  wire [SESSIONS-1:0] rto_pick_bits = rto_pend_reg;
  wire [SESSION_W-1:0] next_rd_session = (|fast_pick_bits) ? first_one(
      fast_pick_bits
  ) : (|rto_pick_bits) ? first_one(
      rto_pick_bits
  ) : pref_session_reg;
  wire rd_start = (rd_state_reg == RD_IDLE) && ((|fast_pick_bits) || (|rto_pick_bits) ||
      pref_valid_reg);
  wire rd_start_pref = rd_start && !(|fast_pick_bits) && !(|rto_pick_bits);

  // Starvation guard
  reg [WAIT_W-1:0] wait_reg;
  wire starved = (wait_reg > STARVE_LIMIT);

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
  assign fs_seq = rtx_offer ? d_seq_reg : rst_seq_reg[cs];
  assign fs_len = rtx_offer ? d_len_reg : {`MTOE_LEN_W{1'b0}};
  assign fs_sum = rtx_offer ? d_sum_reg : {`MTOE_CSUM_W{1'b0}};
  assign fs_cut = rtx_offer;
  assign fs_cuttable = !starved && !(start_held && rtx_offer && want_fast) &&
      (rtx_offer ? !rtx_cut_once_reg[rs] : !ctl_cut_once_reg[cs]);
  assign fs_rr_release = rd_release;

  wire grant = fs_valid && fs_ready;
  wire rtx_grant = grant && rtx_offer;
  assign ctl_grant = grant && !rtx_offer;

  assign rr_req_valid = (rd_state_reg == RD_REQ);
  assign rr_req_session = rd_session_reg;
  assign rr_req_una = rd_una_reg;

  // Frame in flight, for restoring a cut request
  reg [SESSION_W-1:0] inf_session_reg;
  reg [`MTOE_CTL_W-1:0] inf_kind_reg;
  reg inf_ack_reg;
  reg inf_fast_reg;
  reg inf_rto_reg;

  always @(posedge clk) begin
    if (ctl_grant) begin
      inf_session_reg <= cs;
      inf_kind_reg    <= c_kind;
      inf_ack_reg     <= ack_reg[cs] && c_flags[`MTOE_FLAG_ACK];
    end
    if (rtx_grant) begin
      inf_fast_reg <= fast_pend_reg[rs] || fast_now;
      inf_rto_reg  <= rto_pend_reg[rs];
    end
  end

  wire end_ctl = fs_end_valid && is_ctl_kind(fs_end_kind);
  wire end_rtx = fs_end_valid && !is_ctl_kind(fs_end_kind) && (fs_end_kind != `MTOE_STX_ORDER);
  wire ctl_restore = end_ctl && fs_end_cut;
  wire rtx_restore = end_rtx && fs_end_cut;

  // Per-session flag updates: set, then restore, then clear on grant
  generate
    for (g = 0; g < SESSIONS; g = g + 1) begin : g_flags
      wire set_hit = ctl_valid && (ctl_session == g);
      wire restore_hit = ctl_restore && (inf_session_reg == g);
      wire grant_hit = ctl_grant && (cs == g);
      wire [DUP_W-1:0] dup = dup_reg[g*DUP_W+:DUP_W];
      wire [DUP_W:0] dup_up = {1'b0, dup} + {{DUP_W{1'b0}}, set_hit && ctl_kind == `MTOE_CTL_DUPACK} +
          {{DUP_W{1'b0}}, restore_hit && inf_kind_reg == `MTOE_CTL_DUPACK};
      wire [DUP_W:0] dup_down = dup_up - {{DUP_W{1'b0}}, grant_hit && c_kind == `MTOE_CTL_DUPACK};
      wire carries_ack = grant_hit && c_flags[`MTOE_FLAG_ACK];

      always @(posedge clk) begin
        if (rst) begin
          ack_reg[g]              <= 1'b0;
          chal_reg[g]             <= 1'b0;
          rst_reg[g]              <= 1'b0;
          syn_reg[g]              <= 1'b0;
          synack_reg[g]           <= 1'b0;
          fin_reg[g]              <= 1'b0;
          probe_reg[g]            <= 1'b0;
          keep_reg[g]             <= 1'b0;
          dup_reg[g*DUP_W+:DUP_W] <= {DUP_W{1'b0}};
          ctl_cut_once_reg[g]     <= 1'b0;
        end else begin
          ack_reg[g] <= ((ack_reg[g] || (set_hit && ctl_kind == `MTOE_CTL_ACK) ||
              (restore_hit && inf_ack_reg)) && !carries_ack);
          chal_reg[g] <= ((chal_reg[g] || (set_hit && ctl_kind == `MTOE_CTL_CHALLENGE) ||
              (restore_hit && inf_kind_reg == `MTOE_CTL_CHALLENGE)) &&
              !(grant_hit && c_kind == `MTOE_CTL_CHALLENGE));
          rst_reg[g] <= ((rst_reg[g] || (set_hit && ctl_kind == `MTOE_CTL_RST) ||
              (restore_hit && inf_kind_reg == `MTOE_CTL_RST)) &&
              !(grant_hit && c_kind == `MTOE_CTL_RST));
          // A handshake request left over from an earlier state is dropped
          syn_reg[g] <= ((syn_reg[g] || (set_hit && ctl_kind == `MTOE_CTL_SYN) ||
              (restore_hit && inf_kind_reg == `MTOE_CTL_SYN)) &&
              !(grant_hit && c_kind == `MTOE_CTL_SYN)) && in_syn_sent[g];
          synack_reg[g] <= ((synack_reg[g] || (set_hit && ctl_kind == `MTOE_CTL_SYNACK) ||
              (restore_hit && inf_kind_reg == `MTOE_CTL_SYNACK)) &&
              !(grant_hit && c_kind == `MTOE_CTL_SYNACK)) && in_syn_rcvd[g];
          fin_reg[g] <= ((fin_reg[g] || (set_hit && ctl_kind == `MTOE_CTL_FIN) ||
              (restore_hit && inf_kind_reg == `MTOE_CTL_FIN)) &&
              !(grant_hit && c_kind == `MTOE_CTL_FIN));
          probe_reg[g] <= ((probe_reg[g] || (set_hit && ctl_kind == `MTOE_CTL_PROBE) ||
              (restore_hit && inf_kind_reg == `MTOE_CTL_PROBE)) &&
              !(grant_hit && c_kind == `MTOE_CTL_PROBE));
          keep_reg[g] <= ((keep_reg[g] || (set_hit && ctl_kind == `MTOE_CTL_KEEPALIVE) ||
              (restore_hit && inf_kind_reg == `MTOE_CTL_KEEPALIVE)) &&
              !(grant_hit && c_kind == `MTOE_CTL_KEEPALIVE));
          dup_reg[g*DUP_W+:DUP_W] <= (dup_down > {1'b0, DUP_MAX}) ? DUP_MAX : dup_down[DUP_W-1:0];
          if (end_ctl && fs_end_session == g) begin
            ctl_cut_once_reg[g] <= fs_end_cut;
          end
        end
      end

      always @(posedge clk) begin
        if (set_hit && ctl_kind == `MTOE_CTL_RST) begin
          rst_seq_reg[g] <= ctl_seq;
        end
      end

      // Retransmission flags: set, restore after a cut, clear when granted or nothing is left
      wire rtx_hit = (rs == g);
      wire none_found = (rd_state_reg == RD_WAIT) && rr_desc_valid && !rr_desc_found && rtx_hit;
      always @(posedge clk) begin
        if (rst) begin
          fast_pend_reg[g]    <= 1'b0;
          rto_pend_reg[g]     <= 1'b0;
          rtx_cut_once_reg[g] <= 1'b0;
        end else begin
          fast_pend_reg[g] <= ((fast_pend_reg[g] || (fast_now && rtx_session == g) ||
              (rtx_restore && rtx_hit && inf_fast_reg)) &&
              !(rtx_grant && rtx_hit) && !none_found);
          rto_pend_reg[g] <= ((rto_pend_reg[g] || (rto_now && rtx_session == g) ||
              (rtx_restore && rtx_hit && inf_rto_reg)) &&
              !(rtx_grant && rtx_hit) && !none_found);
          if (end_rtx && fs_end_session == g) begin
            rtx_cut_once_reg[g] <= fs_end_cut;
          end
        end
      end
    end
  endgenerate

  // Reader sequence
  always @(posedge clk) begin
    if (rst) begin
      rd_state_reg   <= RD_IDLE;
      pref_valid_reg <= 1'b0;
    end else begin
      if (pref_now) begin
        pref_valid_reg   <= 1'b1;
        pref_session_reg <= rtx_session;
      end else if (rd_start_pref) begin
        pref_valid_reg <= 1'b0;
      end

      case (rd_state_reg)
        RD_IDLE: begin
          if (rd_start) begin
            rd_state_reg   <= RD_REQ;
            rd_session_reg <= next_rd_session;
            rd_una_reg     <= tcp_snd_una[next_rd_session*`MTOE_SEQ_W+:`MTOE_SEQ_W];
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
            rd_state_reg <= RD_RUN;
          end
        end
        RD_RUN: begin
          if (end_rtx) begin
            rd_state_reg <= RD_IDLE;
          end
        end
        default: rd_state_reg <= RD_IDLE;
      endcase
    end
  end

  // Wait counter for the fairness hold
  wire waiting = (|fast_pend_reg) || (|rto_pend_reg) || cand_valid_reg;

  always @(posedge clk) begin
    if (rst || grant || !waiting) begin
      wait_reg <= {WAIT_W{1'b0}};
    end else if (!starved) begin
      wait_reg <= wait_reg + 1'b1;
    end
  end

  assign arb_hold = (|fast_pend_reg) || starved;

  // Statistics
  assign txs_valid = fs_end_valid && fs_end_sent;
  assign txs_session = fs_end_session;
  assign txs_kind = fs_end_cut ? `MTOE_STX_CUT : (fs_end_poison ? `MTOE_STX_POISON : fs_end_kind);

endmodule
