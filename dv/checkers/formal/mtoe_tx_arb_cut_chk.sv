// Cut rules and the starvation hold, as proved in dv/formal/tx_arb.sv
`include "mtoe_defs.vh"

module mtoe_tx_arb_cut_chk #(
    parameter SESSIONS  = `MTOE_SESSIONS,
    parameter SESSION_W = 5,
    parameter WAIT_W    = 10
) (
    input logic                              clk,
    input logic                              rst,
    input logic                              ord_req,
    input logic                              fs_valid,
    input logic                              fs_ready,
    input logic [             SESSION_W-1:0] fs_session,
    input logic [           `MTOE_STX_W-1:0] fs_kind,
    input logic                              fs_cuttable,
    input logic                              fs_end_valid,
    input logic [             SESSION_W-1:0] fs_end_session,
    input logic [           `MTOE_STX_W-1:0] fs_end_kind,
    input logic                              fs_end_cut,
    input logic                              fs_end_sent,
    input logic                              arb_hold,
    input logic [                WAIT_W-1:0] wait_count,
    input logic                              waiting,
    input logic [SESSIONS*`MTOE_STATE_W-1:0] tcp_state,
    input logic                              rr_req_valid,
    input logic                              rr_req_ready,
    input logic [             SESSION_W-1:0] rr_req_session,
    input logic                              rr_desc_valid,
    input logic                              rr_desc_found
);

  localparam int HOLD_BOUND = `MTOE_STARVE_LIMIT + 1;

  function automatic logic is_rtx(input logic [`MTOE_STX_W-1:0] kind);
    return (kind == `MTOE_STX_RTX_FAST) || (kind == `MTOE_STX_RTX_RTO);
  endfunction

  // Cycles a request has waited without a grant
  int starve_count;
  always_ff @(posedge clk) begin
    if (rst || (fs_valid && fs_ready) || !waiting) starve_count <= 0;
    else if (starve_count != HOLD_BOUND) starve_count <= starve_count + 1;
  end

  a_no_order_offer :
  assert property (@(posedge clk) disable iff (rst)
      fs_valid |-> fs_kind != `MTOE_STX_ORDER && !ord_req);
  a_hold_bound :
  assert property (@(posedge clk) disable iff (rst)
      starve_count == HOLD_BOUND |-> arb_hold && !(fs_valid && fs_cuttable));

  // Granted frames not yet ended, oldest first, with their grant cycles and
  // the wait of the cycle after each grant as if it had not happened. A
  // frame stands only if it ends whole, neither cut nor withdrawn.
  longint cycle;
  longint stand_cycle;
  longint idle_cycle;
  longint open_cycle[$];
  int open_base[$];
  int handed;
  // Fast retransmissions, like orders, are not counted
  wire grant_now = fs_valid && fs_ready && fs_kind != `MTOE_STX_RTX_FAST;
  wire end_now = fs_end_valid && fs_end_kind != `MTOE_STX_ORDER &&
      fs_end_kind != `MTOE_STX_RTX_FAST;
  wire cut_now = end_now && fs_end_cut;

  always_ff @(posedge clk) begin
    if (rst) begin
      cycle       <= 0;
      stand_cycle <= -1;
      idle_cycle  <= -1;
      open_cycle.delete();
      open_base.delete();
    end else begin
      cycle <= cycle + 1;
      if (!waiting) idle_cycle <= cycle;
      if (end_now && open_cycle.size() != 0) begin
        if (!cut_now) stand_cycle <= open_cycle[0];
        // a cut or withdrawn frame hands its base to the frame granted after it
        if (cut_now && open_cycle.size() > 1) begin
          handed = open_base[0] + int'(open_cycle[1] - open_cycle[0]);
          open_base[1] = handed > HOLD_BOUND ? HOLD_BOUND : handed;
        end
        void'(open_cycle.pop_front());
        void'(open_base.pop_front());
      end
      if (grant_now) begin
        open_cycle.push_back(cycle);
        open_base.push_back(
            !waiting ? 0 : int'(wait_count) >= HOLD_BOUND ? HOLD_BOUND : int'(wait_count) + 1);
      end
    end
  end

  // Until a frame ends we take it to stand, as the unit does
  longint grant_age;
  longint stand_wait;
  int restored_wait;
  always_comb begin
    grant_age  = cycle - (open_cycle.size() != 0 ? open_cycle[$] : stand_cycle) - 1;
    stand_wait = cycle - (idle_cycle > stand_cycle ? idle_cycle : stand_cycle) - 1;
    if (grant_age > HOLD_BOUND) grant_age = HOLD_BOUND;
    if (stand_wait > HOLD_BOUND) stand_wait = HOLD_BOUND;
    restored_wait = 0;
    if (open_cycle.size() == 1) begin
      restored_wait = open_base[0] + int'(cycle - open_cycle[0]);
      if (restored_wait > HOLD_BOUND) restored_wait = HOLD_BOUND;
    end
  end

  // Frames end in grant order, one end per grant, and at most two are open
  a_frame_end_granted :
  assert property (@(posedge clk) disable iff (rst) end_now |-> open_cycle.size() != 0);
  a_frames_open :
  assert property (@(posedge clk) disable iff (rst) open_cycle.size() <= 2);

  // The wait counts from the last grant that stands, and never passes it
  a_wait_since_grant :
  assert property (@(posedge clk) disable iff (rst) wait_count <= grant_age);
  a_wait_stands :
  assert property (@(posedge clk) disable iff (rst)
      open_cycle.size() == 0 |-> stand_wait <= wait_count);

  // Cutting or withdrawing the only open frame puts back the wait it
  // restarted
  a_wait_put_back :
  assert property (@(posedge clk) disable iff (rst)
      cut_now && open_cycle.size() == 1 && !grant_now |=>
      int'(wait_count) == $past(
      restored_wait
  ));

endmodule

bind mtoe_tx_arb mtoe_tx_arb_cut_chk #(
    .SESSIONS (SESSIONS),
    .SESSION_W(SESSION_W),
    .WAIT_W   (WAIT_W)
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
    .wait_count    (wait_reg),
    .waiting       (waiting),
    .tcp_state     (tcp_state),
    .rr_req_valid  (rr_req_valid),
    .rr_req_ready  (rr_req_ready),
    .rr_req_session(rr_req_session),
    .rr_desc_valid (rr_desc_valid),
    .rr_desc_found (rr_desc_found)
);
