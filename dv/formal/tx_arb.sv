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

    // Hold proof only: whether the frame granted now will end cut
    input wire cut_pick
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

  // Start hold, from an order's frame end while arb_hold stays high
  wire order_end = fs_end_valid && fs_end_kind == `MTOE_STX_ORDER;
  reg  start_hold_reg;
  always @(posedge clk) begin
    if (rst) start_hold_reg <= 1'b0;
    else start_hold_reg <= order_end || (start_hold_reg && arb_hold);
  end
  wire start_hold = (order_end || start_hold_reg) && arb_hold;
  wire fast_offer = fs_valid && fs_kind == `MTOE_STX_RTX_FAST;

`ifdef ARB_CUT
  function is_rtx;
    input [`MTOE_STX_W-1:0] kind;
    is_rtx = (kind == `MTOE_STX_RTX_FAST) || (kind == `MTOE_STX_RTX_RTO);
  endfunction

  // Frames end in grant order with their own session and kind, at most two
  // are open, and only a frame granted cuttable ends cut. Orders are never
  // cut.
  wire                   grant = fs_valid && fs_ready;
  wire                   frame_end = fs_end_valid && fs_end_kind != `MTOE_STX_ORDER;
  reg  [            1:0] open_frames;
  reg  [  SESSION_W-1:0] oldest_session;
  reg  [`MTOE_STX_W-1:0] oldest_kind;
  reg                    oldest_cuttable;
  reg  [  SESSION_W-1:0] newest_session;
  reg  [`MTOE_STX_W-1:0] newest_kind;
  reg                    newest_cuttable;
  always @(posedge clk) begin
    if (rst) begin
      open_frames <= 2'd0;
    end else begin
      open_frames <= open_frames + {1'b0, grant} - {1'b0, frame_end};
    end
    if (frame_end && open_frames == 2'd2) begin
      oldest_session  <= newest_session;
      oldest_kind     <= newest_kind;
      oldest_cuttable <= newest_cuttable;
    end else if (grant && (open_frames == 2'd0 || frame_end)) begin
      oldest_session  <= fs_session;
      oldest_kind     <= fs_kind;
      oldest_cuttable <= fs_cuttable;
    end
    if (grant) begin
      newest_session  <= fs_session;
      newest_kind     <= fs_kind;
      newest_cuttable <= fs_cuttable;
    end
  end
  always @* begin
    if (frame_end) begin
      assume (open_frames != 2'd0 && fs_end_session == oldest_session &&
              fs_end_kind == oldest_kind && (oldest_cuttable || !fs_end_cut));
    end
    if (grant && !frame_end) assume (open_frames != 2'd2);
    if (order_end) assume (!fs_end_cut);
  end

  // Last frame end, for the covers
  reg                   last_cut;
  reg [  SESSION_W-1:0] last_session;
  reg [`MTOE_STX_W-1:0] last_kind;
  always @(posedge clk) begin
    if (rst) begin
      last_cut <= 1'b0;
    end else if (fs_end_valid && fs_end_kind != `MTOE_STX_ORDER) begin
      last_cut     <= fs_end_cut && fs_end_sent;
      last_session <= fs_end_session;
      last_kind    <= fs_end_kind;
    end
  end
  wire again = last_cut && last_session == fs_session && last_kind == fs_kind;
  wire again_end = last_cut && last_session == fs_end_session && last_kind == fs_end_kind;

  always @(posedge clk) begin
    if (!rst && !first) begin
      // never an order, and nothing beside an order request
      assert (!(fs_valid && fs_kind == `MTOE_STX_ORDER));
      assert (!(fs_valid && ord_req));

      // a fast retransmission under the start hold is not cuttable
      assert (!(fast_offer && start_hold && fs_cuttable));
    end
  end

  // Reachability
  always @(posedge clk) begin
    if (!rst && !first) begin
      cover (fast_offer && start_hold);
      cover (fs_valid && fs_ready && fs_cuttable && is_rtx(fs_kind));
      cover (fs_valid && fs_cuttable && again && !is_rtx(fs_kind));
      cover (fs_valid && fs_cuttable && again && is_rtx(fs_kind));
      cover (fs_end_valid && fs_end_cut && fs_end_sent && again_end);
    end
  end
`elsif ARB_HOLD
  localparam WAIT_W = 10;
  localparam [WAIT_W-1:0] HOLD_BOUND = `MTOE_STARVE_LIMIT + 1;

  // Counted frames end in grant order, one end per grant, and at most two
  // are open. Fast retransmissions, like orders, are not counted.
  wire grant = fs_valid && fs_ready && fs_kind != `MTOE_STX_RTX_FAST;
  wire frame_end = fs_end_valid && fs_end_kind != `MTOE_STX_ORDER &&
      fs_end_kind != `MTOE_STX_RTX_FAST;
  wire frame_cut = frame_end && fs_end_cut;
  reg [1:0] open_frames;
  always @(posedge clk) begin
    if (rst) open_frames <= 2'd0;
    else open_frames <= open_frames + {1'b0, grant} - {1'b0, frame_end};
  end
  always @* begin
    if (frame_end) assume (open_frames != 2'd0);
    if (grant && !frame_end) assume (open_frames != 2'd2);
  end

  // Cycles a request has waited without a grant, and cycles since the
  // latest grant
  reg [WAIT_W-1:0] starve_count;
  reg [WAIT_W-1:0] grant_age;
  always @(posedge clk) begin
    if (rst || grant || !u_arb.waiting) starve_count <= 0;
    else if (starve_count != HOLD_BOUND) starve_count <= starve_count + 1'b1;
    if (rst || grant) grant_age <= 0;
    else if (grant_age != HOLD_BOUND) grant_age <= grant_age + 1'b1;
  end

  // Each frame is chosen at its grant to end cut (withdrawn included) or
  // whole, and its end must agree. The wait since the last frame sent whole
  // lies between a count that also restarts when nothing waits and one
  // that does not.
  reg [1:0] picks;
  reg [WAIT_W-1:0] stand_wait;
  reg [WAIT_W-1:0] stand_age;
  wire pick_oldest = (open_frames == 2'd2) ? picks[1] : picks[0];
  wire stands = grant && !cut_pick;
  always @(posedge clk) begin
    if (grant) picks <= {picks[0], cut_pick};
    if (rst || stands || !u_arb.waiting) stand_wait <= 0;
    else if (stand_wait != HOLD_BOUND) stand_wait <= stand_wait + 1'b1;
    if (rst || stands) stand_age <= 0;
    else if (stand_age != HOLD_BOUND) stand_age <= stand_age + 1'b1;
  end
  always @* begin
    if (frame_end) assume (frame_cut == pick_oldest);
    if (frame_cut) assume (frame_end);
  end

  // Cycles since the latest grant that can still restart the wait, which
  // is the last frame sent whole once every frame has ended
  wire [WAIT_W-1:0] live_age = (open_frames == 2'd0) ? stand_age : grant_age;
  wire hold_now = arb_hold && !(fs_valid && fs_cuttable);

  always @(posedge clk) begin
    if (!rst && !first) begin
      // hold and no cut once the wait passes the limit, counted from any
      // grant, or from the last frame sent whole once every frame has ended
      assert (!(starve_count == HOLD_BOUND && !hold_now));
      assert (!(open_frames == 2'd0 && stand_wait == HOLD_BOUND && !hold_now));

      // with every frame ended, the wait counts from the last frame sent whole
      assert (!(open_frames == 2'd0 && stand_wait > u_arb.wait_reg));
      assert (!(open_frames == 2'd0 && u_arb.wait_reg > stand_age));

      // a frame is offered not cuttable only when it ends a hold
      assert (!(fs_valid && !fs_cuttable && !(arb_hold && live_age == HOLD_BOUND) &&
                !(fast_offer && start_hold)));

      // induction invariants: our counts against the unit's wait and its
      // kept counts, by which open frames were chosen to be cut
      assert (starve_count <= u_arb.wait_reg);
      assert (u_arb.open_reg == open_frames);
      assert (open_frames != 2'd3);
      assert (start_hold_reg == u_arb.start_held_reg);
      assert (!(open_frames != 2'd0 && u_arb.wait_reg > grant_age));
      assert (grant_age <= stand_age);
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
      cover (fs_end_valid && fs_end_cut && fs_end_sent && open_frames == 2'd1);
      cover (open_frames == 2'd0 && stand_wait >= starve_count + 5'd3);
      cover (frame_cut && open_frames == 2'd2);
      cover (fast_offer && !fs_cuttable);
    end
  end
`else
  initial $fatal(1, "define ARB_CUT or ARB_HOLD");
`endif

endmodule
