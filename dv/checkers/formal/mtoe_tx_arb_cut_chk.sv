// Cut rules and the starvation hold, as proved in dv/formal/tx_arb_cut.sv
`include "mtoe_defs.vh"

module mtoe_tx_arb_cut_chk #(
    parameter SESSIONS  = `MTOE_SESSIONS,
    parameter SESSION_W = 5
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   ord_req,
    input logic                   fs_valid,
    input logic                   fs_ready,
    input logic [  SESSION_W-1:0] fs_session,
    input logic [`MTOE_STX_W-1:0] fs_kind,
    input logic                   fs_cuttable,
    input logic                   fs_end_valid,
    input logic [  SESSION_W-1:0] fs_end_session,
    input logic [`MTOE_STX_W-1:0] fs_end_kind,
    input logic                   fs_end_cut,
    input logic                   fs_end_sent,
    input logic                   arb_hold,
    input logic                   waiting,
    input logic [SESSIONS*`MTOE_STATE_W-1:0] tcp_state,
    input logic                   rr_req_valid,
    input logic                   rr_req_ready,
    input logic [  SESSION_W-1:0] rr_req_session,
    input logic                   rr_desc_valid,
    input logic                   rr_desc_found
);

  localparam int HOLD_BOUND = `MTOE_STARVE_LIMIT + 1;

  function automatic logic is_rtx(input logic [`MTOE_STX_W-1:0] kind);
    return (kind == `MTOE_STX_RTX_FAST) || (kind == `MTOE_STX_RTX_RTO);
  endfunction

  // Last end of each session and class, a withdrawal not counted as a cut.
  // The cut goes with its request: a close drops every request but the RST,
  // a reopen drops that RST, and a buffer read that finds nothing ends a
  // retransmission. A RST granted while CLOSED that ends after a reopen
  // counts for nothing.
  logic [SESSIONS-1:0] closed;
  logic [SESSIONS-1:0] closed_prev;
  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      closed[s] = (tcp_state[s*`MTOE_STATE_W+:`MTOE_STATE_W] == `MTOE_ST_CLOSED);
    end
  end
  logic [SESSION_W-1:0] read_session;
  always_ff @(posedge clk) begin
    if (rr_req_valid && rr_req_ready) read_session <= rr_req_session;
  end
  logic [SESSIONS-1:0] granted_closed;
  always_ff @(posedge clk) begin
    if (fs_valid && fs_ready && !is_rtx(fs_kind)) granted_closed[fs_session] <= closed[fs_session];
  end

  logic [SESSIONS-1:0] ctl_cut_last;
  logic [SESSIONS-1:0] rtx_cut_last;
  logic [SESSIONS-1:0] ctl_cut_next;
  logic [SESSIONS-1:0] rtx_cut_next;
  always_comb begin
    ctl_cut_next = ctl_cut_last;
    rtx_cut_next = rtx_cut_last;
    if (fs_end_valid && fs_end_kind != `MTOE_STX_ORDER) begin
      if (is_rtx(fs_end_kind)) rtx_cut_next[fs_end_session] = fs_end_cut && fs_end_sent;
      else
        ctl_cut_next[fs_end_session] = fs_end_cut && fs_end_sent &&
            !(granted_closed[fs_end_session] && !closed[fs_end_session]) &&
            (!closed[fs_end_session] || fs_end_kind == `MTOE_STX_RST);
    end
    if (rr_desc_valid && !rr_desc_found) rtx_cut_next[read_session] = 1'b0;
    ctl_cut_next = ctl_cut_next & ~(closed & ~closed_prev) & ~(~closed & closed_prev);
    rtx_cut_next = rtx_cut_next & ~closed;
  end
  always_ff @(posedge clk) begin
    if (rst) begin
      ctl_cut_last <= '0;
      rtx_cut_last <= '0;
      closed_prev  <= '1;
    end else begin
      ctl_cut_last <= ctl_cut_next;
      rtx_cut_last <= rtx_cut_next;
      closed_prev  <= closed;
    end
  end
  wire offer_cut_last = is_rtx(fs_kind) ? rtx_cut_last[fs_session] : ctl_cut_last[fs_session];

  // Cycles a request has waited without a grant
  int  starve_count;
  always_ff @(posedge clk) begin
    if (rst || (fs_valid && fs_ready) || !waiting) starve_count <= 0;
    else if (starve_count != HOLD_BOUND) starve_count <= starve_count + 1;
  end

  a_no_order_offer :
  assert property (@(posedge clk) disable iff (rst)
      fs_valid |-> fs_kind != `MTOE_STX_ORDER && !ord_req);
  a_cut_once :
  assert property (@(posedge clk) disable iff (rst) fs_valid && offer_cut_last |-> !fs_cuttable);
  a_hold_bound :
  assert property (@(posedge clk) disable iff (rst)
      starve_count == HOLD_BOUND |-> arb_hold && !(fs_valid && fs_cuttable));

endmodule

bind mtoe_tx_arb mtoe_tx_arb_cut_chk #(
    .SESSIONS (SESSIONS),
    .SESSION_W(SESSION_W)
) u_tx_arb_cut_chk (
    .clk           (clk),
    .rst           (rst),
    .ord_req       (ord_req),
    .fs_valid      (fs_valid),
    .fs_ready      (fs_ready),
    .fs_session    (fs_session),
    .fs_kind       (fs_kind),
    .fs_cuttable   (fs_cuttable),
    .fs_end_valid  (fs_end_valid),
    .fs_end_session(fs_end_session),
    .fs_end_kind   (fs_end_kind),
    .fs_end_cut    (fs_end_cut),
    .fs_end_sent   (fs_end_sent),
    .arb_hold      (arb_hold),
    .waiting       (waiting),
    .tcp_state     (tcp_state),
    .rr_req_valid  (rr_req_valid),
    .rr_req_ready  (rr_req_ready),
    .rr_req_session(rr_req_session),
    .rr_desc_valid (rr_desc_valid),
    .rr_desc_found (rr_desc_found)
);
