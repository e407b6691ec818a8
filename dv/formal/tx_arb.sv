// Cut rules and starvation hold of the transmit arbiter, one property set per proof
`include "mtoe_defs.vh"

module tx_arb #(
    parameter SESSIONS  = 2,
    parameter SESSION_W = 1
) (
    input wire clk,
    input wire rst,

    input wire                   ord_req,
    input wire                   ctl_valid,
    input wire [  SESSION_W-1:0] ctl_session,
    input wire [`MTOE_CTL_W-1:0] ctl_kind,
    input wire [`MTOE_SEQ_W-1:0] ctl_seq,
    input wire                   rtx_valid,
    input wire [  SESSION_W-1:0] rtx_session,
    input wire [`MTOE_RTX_W-1:0] rtx_kind,
    input wire [`MTOE_SEQ_W-1:0] rtx_una,

    input wire [              SESSIONS-1:0] tmpl_ready,
    input wire [              SESSIONS-1:0] synack_ready,
    input wire [              SESSIONS-1:0] tmpl_building,
    input wire [SESSIONS*`MTOE_STATE_W-1:0] tcp_state,
    input wire [  SESSIONS*`MTOE_SEQ_W-1:0] tcp_snd_una,

    input wire                    rr_req_ready,
    input wire                    rr_desc_valid,
    input wire                    rr_desc_found,
    input wire [ `MTOE_SEQ_W-1:0] rr_desc_seq,
    input wire [ `MTOE_LEN_W-1:0] rr_desc_len,
    input wire [`MTOE_CSUM_W-1:0] rr_desc_sum,
    input wire [`MTOE_TYPE_W-1:0] rr_desc_type,

    input wire                   fs_ready,
    input wire                   fs_end_valid,
    input wire [  SESSION_W-1:0] fs_end_session,
    input wire [`MTOE_STX_W-1:0] fs_end_kind,
    input wire                   fs_end_cut,
    input wire                   fs_end_poison,
    input wire                   fs_end_sent,

    // Hold proof only: whether the frame granted now will be withdrawn
    input wire withdraw_pick
);

  wire                     rr_req_valid;
  wire [    SESSION_W-1:0] rr_req_session;
  wire [  `MTOE_SEQ_W-1:0] rr_req_una;
  wire                     fs_valid;
  wire [    SESSION_W-1:0] fs_session;
  wire [  `MTOE_STX_W-1:0] fs_kind;
  wire [`MTOE_FLAGS_W-1:0] fs_flags;
  wire [ `MTOE_SLOT_W-1:0] fs_slot;
  wire [  `MTOE_SEQ_W-1:0] fs_seq;
  wire [  `MTOE_LEN_W-1:0] fs_len;
  wire [ `MTOE_CSUM_W-1:0] fs_sum;
  wire                     fs_cut;
  wire                     fs_cuttable;
  wire                     fs_rr_release;
  wire                     txs_valid;
  wire [    SESSION_W-1:0] txs_session;
  wire [  `MTOE_STX_W-1:0] txs_kind;
  wire                     arb_hold;
  wire [     SESSIONS-1:0] rst_owed;

  mtoe_tx_arb #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_arb (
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

  // Reset first
  reg first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @* if (first) assume (rst);

`ifdef ARB_CUT
  function is_rtx;
    input [`MTOE_STX_W-1:0] kind;
    is_rtx = (kind == `MTOE_STX_RTX_FAST) || (kind == `MTOE_STX_RTX_RTO);
  endfunction

  // Last end of each session and class, as seen at the ports. A frame
  // withdrawn before its first beat (cut, not sent) was not cut on the wire.
  // The cut goes with its request: a session that closes drops every request
  // but the RST, a session that opens again drops that RST, and a buffer read
  // that finds nothing ends a retransmission. A RST granted while CLOSED that
  // ends after the session opened again counts for nothing.
  wire [SESSIONS-1:0] closed;
  reg  [SESSIONS-1:0] closed_prev;
  genvar g;
  generate
    for (g = 0; g < SESSIONS; g = g + 1) begin : g_closed
      assign closed[g] = (tcp_state[g*`MTOE_STATE_W+:`MTOE_STATE_W] == `MTOE_ST_CLOSED);
    end
  endgenerate
  wire [SESSIONS-1:0] closing = closed & ~closed_prev;
  wire [SESSIONS-1:0] opening = ~closed & closed_prev;

  reg  [SESSIONS-1:0] granted_closed;
  always @(posedge clk) begin
    if (fs_valid && fs_ready && !is_rtx(fs_kind)) granted_closed[fs_session] <= closed[fs_session];
  end

  reg [SESSION_W-1:0] read_session;
  always @(posedge clk) begin
    if (rr_req_valid && rr_req_ready) read_session <= rr_req_session;
  end

  reg [SESSIONS-1:0] ctl_cut_last;
  reg [SESSIONS-1:0] rtx_cut_last;
  reg [SESSIONS-1:0] ctl_cut_next;
  reg [SESSIONS-1:0] rtx_cut_next;
  always @* begin
    ctl_cut_next = ctl_cut_last;
    rtx_cut_next = rtx_cut_last;
    if (fs_end_valid && fs_end_kind != `MTOE_STX_ORDER) begin
      if (is_rtx(fs_end_kind)) begin
        rtx_cut_next[fs_end_session] = fs_end_cut && fs_end_sent;
      end else begin
        ctl_cut_next[fs_end_session] = fs_end_cut && fs_end_sent &&
            !(granted_closed[fs_end_session] && !closed[fs_end_session]) &&
            (!closed[fs_end_session] || fs_end_kind == `MTOE_STX_RST);
      end
    end
    if (rr_desc_valid && !rr_desc_found) rtx_cut_next[read_session] = 1'b0;
    ctl_cut_next = ctl_cut_next & ~closing & ~opening;
    rtx_cut_next = rtx_cut_next & ~closed;
  end

  always @(posedge clk) begin
    if (rst) begin
      ctl_cut_last <= 0;
      rtx_cut_last <= 0;
      closed_prev  <= {SESSIONS{1'b1}};
    end else begin
      ctl_cut_last <= ctl_cut_next;
      rtx_cut_last <= rtx_cut_next;
      closed_prev  <= closed;
    end
  end

  // The frame engine cuts or withdraws only a frame granted cuttable
  reg [SESSIONS-1:0] ctl_granted_cuttable;
  reg [SESSIONS-1:0] rtx_granted_cuttable;
  always @(posedge clk) begin
    if (rst) begin
      ctl_granted_cuttable <= 0;
      rtx_granted_cuttable <= 0;
    end else if (fs_valid && fs_ready) begin
      if (is_rtx(fs_kind)) rtx_granted_cuttable[fs_session] <= fs_cuttable;
      else ctl_granted_cuttable[fs_session] <= fs_cuttable;
    end
  end
  always @* begin
    if (fs_end_valid && fs_end_cut && fs_end_kind != `MTOE_STX_ORDER) begin
      assume (is_rtx(fs_end_kind) ? rtx_granted_cuttable[fs_end_session] :
              ctl_granted_cuttable[fs_end_session]);
    end
  end
  wire offer_cut_last = is_rtx(fs_kind) ? rtx_cut_last[fs_session] : ctl_cut_last[fs_session];

  always @(posedge clk) begin
    if (!rst && !first) begin
      // never an order, and nothing beside an order request
      assert (!(fs_valid && fs_kind == `MTOE_STX_ORDER));
      assert (!(fs_valid && ord_req));

      // a frame cut once is offered uncuttable
      assert (!(fs_valid && fs_cuttable && offer_cut_last));
    end
  end

  // Reachability
  always @(posedge clk) begin
    if (!rst && !first) begin
      cover (fs_valid && !fs_cuttable && offer_cut_last);
      cover (fs_valid && fs_ready && fs_cuttable && is_rtx(fs_kind));
      cover (fs_end_valid && fs_end_cut && is_rtx(fs_end_kind));
    end
  end
`elsif ARB_HOLD
  localparam WAIT_W = 10;
  localparam [WAIT_W-1:0] HOLD_BOUND = `MTOE_STARVE_LIMIT + 1;

  // A frame is withdrawn only in the few cycles after its own grant
  reg [2:0] since_grant;
  reg       granted;
  always @(posedge clk) begin
    if (rst) begin
      granted     <= 1'b0;
      since_grant <= 3'd4;
    end else if (fs_valid && fs_ready) begin
      granted     <= 1'b1;
      since_grant <= 3'd0;
    end else if (since_grant != 3'd4) begin
      since_grant <= since_grant + 1'b1;
    end
  end
  wire withdrawal = fs_end_valid && fs_end_cut && !fs_end_sent;
  always @* begin
    if (withdrawal)
      assume (granted && since_grant != 3'd0 && since_grant <= 3'd3 && !(fs_valid && fs_ready));
  end

  // Frames end in grant order, one end per grant, and at most two are open
  wire frame_end = fs_end_valid && fs_end_kind != `MTOE_STX_ORDER;
  reg [1:0] open_frames;
  always @(posedge clk) begin
    if (rst) open_frames <= 2'd0;
    else open_frames <= open_frames + {1'b0, fs_valid && fs_ready} - {1'b0, frame_end};
  end
  always @* begin
    if (frame_end) assume (open_frames != 2'd0);
    if (fs_valid && fs_ready && !frame_end) assume (open_frames != 2'd2);
  end

  // Cycles a request has waited without a grant
  wire grant = fs_valid && fs_ready;
  reg [WAIT_W-1:0] starve_count;
  always @(posedge clk) begin
    if (rst || grant || !u_arb.waiting) starve_count <= 0;
    else if (starve_count != HOLD_BOUND) starve_count <= starve_count + 1'b1;
  end

  // Each open frame is chosen at its grant to be withdrawn or to stand, and
  // its end must agree. The wait since the last grant that stands lies
  // between a count that also restarts when nothing waits and one that
  // does not.
  reg [1:0] picks;
  reg [WAIT_W-1:0] stand_wait;
  reg [WAIT_W-1:0] stand_age;
  wire pick_oldest = (open_frames == 2'd2) ? picks[1] : picks[0];
  wire stands = grant && !withdraw_pick;
  always @(posedge clk) begin
    if (grant) picks <= {picks[0], withdraw_pick};
    if (rst || stands || !u_arb.waiting) stand_wait <= 0;
    else if (stand_wait != HOLD_BOUND) stand_wait <= stand_wait + 1'b1;
    if (rst || stands) stand_age <= 0;
    else if (stand_age != HOLD_BOUND) stand_age <= stand_age + 1'b1;
  end
  always @* begin
    if (frame_end) assume (withdrawal == pick_oldest);
    if (withdrawal) assume (frame_end);
  end

  always @(posedge clk) begin
    if (!rst && !first) begin
      // hold and no cut once the wait passes the limit
      assert (!(starve_count == HOLD_BOUND && !(arb_hold && (!fs_valid || !fs_cuttable))));

      // with every frame ended, the wait counts from the last grant that stands
      assert (!(open_frames == 2'd0 && stand_wait > u_arb.wait_reg));
      assert (!(open_frames == 2'd0 && u_arb.wait_reg > stand_age));

      // induction invariants: our counts against the unit's wait and its
      // kept counts, by which open frames were chosen to be withdrawn
      assert (starve_count <= u_arb.wait_reg);
      assert (u_arb.open_reg == open_frames);
      assert (open_frames != 2'd3);
      assert (!(open_frames != 2'd0 && starve_count > u_arb.back_new_reg));
      assert (!(open_frames == 2'd2 && starve_count > u_arb.back_old_reg));
      assert (stand_age <= HOLD_BOUND);
      assert (stand_wait <= stand_age);
      assert (u_arb.wait_reg <= stand_age);
      assert (!(open_frames == 2'd1 && !picks[0] && stand_wait > u_arb.wait_reg));
      assert (!(open_frames == 2'd1 && picks[0] && stand_wait > u_arb.back_new_reg));
      assert (!(open_frames == 2'd1 && picks[0] && u_arb.back_new_reg > stand_age));
      assert (!(open_frames == 2'd2 && !picks[0] && stand_wait > u_arb.wait_reg));
      assert (!(open_frames == 2'd2 && picks[1] && picks[0] && stand_wait > u_arb.back_old_reg));
      assert (!(open_frames == 2'd2 && picks[1] && picks[0] && u_arb.back_old_reg > stand_age));
      assert (!(open_frames == 2'd2 && !picks[1] && picks[0] && stand_wait > u_arb.back_new_reg));
      assert (!(open_frames == 2'd2 && !picks[1] && picks[0] && u_arb.back_new_reg > stand_age));
    end
  end

  // Reachability
  always @(posedge clk) begin
    if (!rst && !first) begin
      cover (starve_count == 5'd20 && fs_valid);
      cover (fs_end_valid && fs_end_cut && !fs_end_sent && starve_count != 0);
      cover (open_frames == 2'd0 && stand_wait >= starve_count + 5'd3);
      cover (withdrawal && open_frames == 2'd2);
    end
  end
`else
  initial $fatal(1, "define ARB_CUT or ARB_HOLD");
`endif

endmodule
