// Assertions for the transmit arbiter
`include "mtoe_defs.vh"

module mtoe_tx_arb_chk #(
    parameter SESSIONS  = `MTOE_SESSIONS,
    parameter SESSION_W = 5,
    parameter WAIT_W    = 10
) (
    input logic clk,
    input logic rst,

    input logic ord_req,
    input logic ctl_valid,
    input logic [`MTOE_CTL_W-1:0] ctl_kind,
    input logic [SESSION_W-1:0] ctl_session,
    input logic [`MTOE_SEQ_W-1:0] ctl_seq,
    input logic rtx_valid,
    input logic [`MTOE_RTX_W-1:0] rtx_kind,
    input logic [SESSION_W-1:0] rtx_session,

    input logic                   rr_req_valid,
    input logic                   rr_req_ready,
    input logic [  SESSION_W-1:0] rr_req_session,
    input logic [`MTOE_SEQ_W-1:0] rr_req_una,
    input logic                   rr_desc_valid,
    input logic                   rr_desc_found,

    input logic                    fs_valid,
    input logic                    fs_ready,
    input logic [   SESSION_W-1:0] fs_session,
    input logic [ `MTOE_STX_W-1:0] fs_kind,
    input logic [ `MTOE_SEQ_W-1:0] fs_seq,
    input logic [`MTOE_SLOT_W-1:0] fs_slot,
    input logic                    fs_cuttable,
    input logic                    fs_rr_release,
    input logic                    rr_drop,
    input logic                    fs_end_valid,
    input logic [   SESSION_W-1:0] fs_end_session,
    input logic [ `MTOE_STX_W-1:0] fs_end_kind,
    input logic                    fs_end_cut,
    input logic                    fs_end_sent,

    input logic arb_hold,
    input logic [WAIT_W-1:0] wait_count,
    input logic waiting,
    input logic [SESSIONS-1:0] rst_owed,

    input logic [              SESSIONS-1:0] tmpl_ready,
    input logic [              SESSIONS-1:0] tmpl_building,
    input logic [SESSIONS*`MTOE_STATE_W-1:0] tcp_state,

    input logic                 rd_unused_pref,
    input logic                 rd_stale,
    input logic                 rd_release,
    input logic [SESSION_W-1:0] rd_session,
    input logic                 pref_valid,
    input logic [ SESSIONS-1:0] rto_pend,

    input logic                 run0_valid,
    input logic                 run1_valid,
    input logic [SESSION_W-1:0] run0_session,
    input logic [SESSION_W-1:0] run1_session,
    input logic [ SESSIONS-1:0] run0_bits,
    input logic [ SESSIONS-1:0] run1_bits,
    input logic [ SESSIONS-1:0] rd_onehot
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  function automatic logic is_rtx(input logic [`MTOE_STX_W-1:0] kind);
    return kind == `MTOE_STX_RTX_FAST || kind == `MTOE_STX_RTX_RTO;
  endfunction

  // Request interface
  a_ctl_kind :
  assert property (ctl_valid |-> ctl_kind != `MTOE_CTL_NONE && ctl_kind <= `MTOE_CTL_SYNACK);

  a_rtx_kind :
  assert property (rtx_valid |-> rtx_kind <= `MTOE_RTX_PREFETCH);

  // Buffer reads: held until taken, one in progress at a time
  a_rr_req_held :
  assert property (rr_req_valid && !rr_req_ready |=> rr_req_valid && $stable(
      rr_req_session
  ) && $stable(
      rr_req_una
  ));

  logic read_open;
  always_ff @(posedge clk) begin
    if (rst) begin
      read_open <= 1'b0;
    end else if (rr_req_valid && rr_req_ready) begin
      read_open <= 1'b1;
    end else if (rr_desc_valid) begin
      read_open <= 1'b0;
    end
  end

  a_rr_one_read :
  assert property (read_open |-> !rr_req_valid);

  // Retransmission frames granted and not yet ended, in grant order. Each
  // keeps its segment pinned and the reader may hold one more, so a read
  // starts only while at most one is open, and never for a session with an
  // open frame.
  int rtx_open_q[$];
  logic [SESSIONS-1:0] rtx_open_bits;
  logic rtx_open_after;

  always_comb begin
    rtx_open_bits = '0;
    foreach (rtx_open_q[k]) rtx_open_bits[rtx_open_q[k]] = 1'b1;
  end

  wire rtx_end_now = fs_end_valid && is_rtx(fs_end_kind);
  assign rtx_open_after = rtx_open_q.size() > (rtx_end_now ? 1 : 0);

  always_ff @(posedge clk) begin
    if (rst) begin
      rtx_open_q.delete();
    end else begin
      if (rtx_end_now && rtx_open_q.size() > 0) begin
        if (rtx_open_q[0] != int'(fs_end_session)) begin
          $error("tx_arb_chk: retransmission of session %0d ended, oldest open is %0d",
                 fs_end_session, rtx_open_q[0]);
        end
        void'(rtx_open_q.pop_front());
      end
      if (fs_valid && fs_ready && is_rtx(fs_kind)) rtx_open_q.push_back(int'(fs_session));
    end
  end

  a_rtx_open_two :
  assert property (rtx_open_q.size() <= 2);
  a_read_room :
  assert property (rr_req_valid |-> rtx_open_q.size() <= 1 && !rtx_open_bits[rr_req_session]);

  // A held segment let go while a frame stays open is the buffer's newer
  // pin and is released with rr_drop a cycle later, otherwise its only one
  a_release_front :
  assert property (fs_rr_release == (rd_release && !rtx_open_after));
  a_release_behind :
  assert property (rr_drop == $past(rd_release && rtx_open_after));

  // An order in the same cycle goes first
  a_order_first :
  assert property (ord_req |-> !(fs_valid && fs_ready));

  // A CLOSED session sends only the RST it owes
  logic [SESSIONS-1:0] closed;
  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      closed[s] = tcp_state[s*`MTOE_STATE_W+:`MTOE_STATE_W] == `MTOE_ST_CLOSED;
    end
  end

  a_closed_rst_only :
  assert property (fs_valid && fs_ready && fs_kind != `MTOE_STX_ORDER && closed[fs_session] |->
                   fs_kind == `MTOE_STX_RST);

  // A RST reads the control slot once it is built, else the SYN slot, and
  // never the SYN slot while a build of its session is requested or running
  a_rst_slot :
  assert property (fs_valid && fs_ready && fs_kind == `MTOE_STX_RST |->
                   tmpl_ready[fs_session] ? fs_slot == `MTOE_SLOT_CTRL :
                   (fs_slot == `MTOE_SLOT_SYN && !tmpl_building[fs_session]));

  // A RST granted once the session has left CLOSED was requested since it
  // left, because the connection manager opens a session again only after
  // the old connection's RST has left
  logic [SESSIONS-1:0] rst_this_open;
  logic [SESSIONS-1:0] was_closed;
  always_ff @(posedge clk) begin
    if (rst) begin
      rst_this_open <= '0;
      was_closed    <= '1;
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        if (ctl_valid && ctl_kind == `MTOE_CTL_RST && ctl_session == s) rst_this_open[s] <= 1'b1;
        else if (!closed[s] && was_closed[s]) rst_this_open[s] <= 1'b0;
      end
      was_closed <= closed;
    end
  end

  // A granted RST is reported owed until its frame ends, because a cut
  // puts it back only then
  logic [SESSIONS-1:0] rst_on_wire;
  always_ff @(posedge clk) begin
    if (rst) begin
      rst_on_wire <= '0;
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        if (fs_valid && fs_ready && fs_kind == `MTOE_STX_RST && fs_session == s)
          rst_on_wire[s] <= 1'b1;
        else if (fs_end_valid && fs_end_kind == `MTOE_STX_RST && fs_end_session == s)
          rst_on_wire[s] <= 1'b0;
      end
    end
  end

  a_rst_owed_on_wire :
  assert property ((rst_on_wire & ~rst_owed) == '0);

  a_rst_of_this_open :
  assert property (fs_valid && fs_ready && fs_kind == `MTOE_STX_RST && !closed[fs_session] |->
                   !was_closed[fs_session] && rst_this_open[fs_session]);

  logic [SESSION_W-1:0] read_session;
  always_ff @(posedge clk) begin
    if (rr_req_valid && rr_req_ready) read_session <= rr_req_session;
  end

  // A fast retransmission holds orders back until it is granted, or dropped because the
  // published state of its session shows CLOSED
  logic fast_waiting;
  logic [SESSION_W-1:0] fast_session;
  always_ff @(posedge clk) begin
    if (rst) begin
      fast_waiting <= 1'b0;
      fast_session <= '0;
    end else if ((fs_valid && fs_ready && fs_kind == `MTOE_STX_RTX_FAST) ||
                 (rr_desc_valid && !rr_desc_found) || (fast_waiting && closed[fast_session])) begin
      fast_waiting <= 1'b0;
    end else if (rtx_valid && rtx_kind == `MTOE_RTX_FAST) begin
      fast_waiting <= 1'b1;
      fast_session <= rtx_session;
    end
  end

  a_hold_fast :
  assert property (fast_waiting && !closed[fast_session] |-> arb_hold);

  // The fast retransmission that ends the order-start hold is not cut
  wire  order_end = fs_end_valid && fs_end_kind == `MTOE_STX_ORDER;
  logic start_held;
  always_ff @(posedge clk) begin
    if (rst) begin
      start_held <= 1'b0;
    end else begin
      start_held <= order_end || (start_held && arb_hold);
    end
  end

  a_held_fast_uncut :
  assert property ((order_end || start_held) && arb_hold && fs_valid && fs_ready &&
                   fs_kind == `MTOE_STX_RTX_FAST |-> !fs_cuttable);

  // Only a frame that ends a hold is offered as not cuttable: any frame
  // while the wait is past the limit, and a fast retransmission under the
  // start hold. Every other frame can be cut on every attempt.
  wire past_limit = wait_count > WAIT_W'(`MTOE_STARVE_LIMIT);
  wire held_fast = (order_end || start_held) && arb_hold && fs_kind == `MTOE_STX_RTX_FAST;

  a_uncuttable_ends_hold :
  assert property (fs_valid |-> fs_cuttable == !(past_limit || held_fast));

  // A frame granted as not cuttable is neither cut nor withdrawn. Frames
  // other than orders end in the order they were granted.
  wire        frame_grant = fs_valid && fs_ready;
  wire        frame_end = fs_end_valid && fs_end_kind != `MTOE_STX_ORDER;
  logic [3:0] cuttable_fifo;
  logic [2:0] cuttable_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      cuttable_fifo  <= '0;
      cuttable_count <= '0;
    end else begin
      logic [3:0] bits;
      logic [2:0] count;
      bits  = cuttable_fifo;
      count = cuttable_count;
      if (frame_end && count != 0) begin
        bits  = bits >> 1;
        count = count - 1'b1;
      end
      if (frame_grant) begin
        bits[count[1:0]] = fs_cuttable;
        count = count + 1'b1;
      end
      cuttable_fifo  <= bits;
      cuttable_count <= count;
    end
  end

  a_uncuttable_whole :
  assert property (frame_end && fs_end_cut |-> cuttable_count != 0 && cuttable_fifo[0]);

  // A descriptor held for a session that is CLOSED is released at once, so
  // its pin cannot hold back the list return
  logic read_held;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_held <= 1'b0;
    end else if (rr_desc_valid) begin
      read_held <= rr_desc_found;
    end else if (rd_release || (frame_grant && is_rtx(fs_kind))) begin
      read_held <= 1'b0;
    end
  end

  a_closed_read_released :
  assert property (read_held && closed[read_session] |-> rd_release);

  // A RST leaves with the SEQ of the last RST request of its session made
  // before the grant cycle
  logic [`MTOE_SEQ_W-1:0] last_rst_seq[SESSIONS];
  always_ff @(posedge clk) begin
    if (ctl_valid && ctl_kind == `MTOE_CTL_RST) last_rst_seq[ctl_session] <= ctl_seq;
  end

  a_rst_seq_last :
  assert property (fs_valid && fs_ready && fs_kind == `MTOE_STX_RST |->
                   fs_seq == last_rst_seq[fs_session]);

  // Only a control or retransmission grant restarts the fairness wait, so
  // a stream of orders still raises the hold
  a_wait_orders_ignored :
  assert property (wait_count != 0 && waiting && !(fs_valid && fs_ready) &&
                   !(fs_end_valid && fs_end_cut && !fs_end_sent) |=> wait_count != 0);

  // Every FAST request waiting, as seen at the ports. A grant of its session
  // as FAST ends it, and so do a read that finds nothing and a close. A cut
  // or withdrawn FAST frame puts it back.
  logic [SESSIONS-1:0] fast_owed;
  always_ff @(posedge clk) begin
    if (rst) begin
      fast_owed <= '0;
    end else begin
      logic [SESSIONS-1:0] owed;
      owed = fast_owed;
      if (fs_end_valid && fs_end_cut && fs_end_kind == `MTOE_STX_RTX_FAST) begin
        owed[fs_end_session] = 1'b1;
      end
      if (rtx_valid && rtx_kind == `MTOE_RTX_FAST) owed[rtx_session] = 1'b1;
      if (frame_grant && fs_kind == `MTOE_STX_RTX_FAST) owed[fs_session] = 1'b0;
      if (rr_desc_valid && !rr_desc_found) owed[read_session] = 1'b0;
      fast_owed <= owed & ~closed;
    end
  end

  // Nothing of a lower class is granted while a FAST waits, from the cycle
  // of its request on
  wire fast_now = rtx_valid && rtx_kind == `MTOE_RTX_FAST && !closed[rtx_session];
  a_fast_before_lower :
  assert property (frame_grant && ((fast_owed & ~closed) != '0 || fast_now) |->
                   fs_kind == `MTOE_STX_RTX_FAST);

  // A held PREFETCH with no request behind it keeps the reader until a FAST
  // or RTO of another session needs it, SND.UNA moves or the session closes.
  // A newer PREFETCH only waits in the queue.
  wire [SESSIONS-1:0] rd_bit = 1 << rd_session;
  wire other_request = (fast_owed & ~rd_bit) != '0 || (fast_now && rtx_session != rd_session) ||
      (rto_pend & ~rd_bit) != '0;
  a_pref_kept :
  assert property (rd_unused_pref && fs_rr_release |->
                   rd_stale || closed[rd_session] || other_request);

  // Every RTO request waiting, kept as the FAST ones. A grant of either
  // retransmission kind for the session ends it.
  logic [SESSIONS-1:0] rto_owed;
  always_ff @(posedge clk) begin
    if (rst) begin
      rto_owed <= '0;
    end else begin
      logic [SESSIONS-1:0] owed;
      owed = rto_owed;
      if (fs_end_valid && fs_end_cut && fs_end_kind == `MTOE_STX_RTX_RTO) begin
        owed[fs_end_session] = 1'b1;
      end
      if (rtx_valid && rtx_kind == `MTOE_RTX_RTO) owed[rtx_session] = 1'b1;
      if (frame_grant && is_rtx(fs_kind)) owed[fs_session] = 1'b0;
      if (rr_desc_valid && !rr_desc_found) owed[read_session] = 1'b0;
      rto_owed <= owed & ~closed;
    end
  end

  // No control frame is granted while an RTO waits, except at a hold after
  // one that an RTO retransmission served, before a control frame has had a
  // hold
  logic rto_hold_served;
  always_ff @(posedge clk) begin
    if (rst) begin
      rto_hold_served <= 1'b0;
    end else if (frame_grant && fs_kind == `MTOE_STX_RTX_RTO && past_limit) begin
      rto_hold_served <= 1'b1;
    end else if (frame_grant && !is_rtx(fs_kind) && past_limit) begin
      rto_hold_served <= 1'b0;
    end
  end

  wire rto_now = rtx_valid && rtx_kind == `MTOE_RTX_RTO && !closed[rtx_session];
  a_rto_before_control :
  assert property (frame_grant && ((rto_owed & ~closed) != '0 || rto_now) && !is_rtx(
      fs_kind
  ) |-> past_limit && rto_hold_served);

  // A PREFETCH that gives way to another session's request is queued
  a_pref_queued :
  assert property (rd_unused_pref && rd_release && !rd_stale && !closed[rd_session] |=> pref_valid);

  // One-hot copies of the run and reader sessions. The reader's session is
  // not reset, so its copy is compared from the first read on.
  logic rd_loaded;
  always_ff @(posedge clk) begin
    if (rst) begin
      rd_loaded <= 1'b0;
    end else if (rr_req_valid) begin
      rd_loaded <= 1'b1;
    end
  end

  a_run0_onehot :
  assert property (run0_bits == (run0_valid ? SESSIONS'(1) << run0_session : '0));
  a_run1_onehot :
  assert property (run1_bits == (run1_valid ? SESSIONS'(1) << run1_session : '0));
  a_rd_onehot :
  assert property (rr_req_valid || rd_loaded |-> rd_onehot == SESSIONS'(1) << rd_session);

endmodule

bind mtoe_tx_arb mtoe_tx_arb_chk #(
    .SESSIONS (SESSIONS),
    .SESSION_W(SESSION_W),
    .WAIT_W   (WAIT_W)
) u_mtoe_tx_arb_chk (
    .clk           (clk),
    .rst           (rst),
    .ord_req       (ord_req),
    .ctl_valid     (ctl_valid),
    .ctl_kind      (ctl_kind),
    .ctl_session   (ctl_session),
    .ctl_seq       (ctl_seq),
    .rtx_valid     (rtx_valid),
    .rtx_kind      (rtx_kind),
    .rtx_session   (rtx_session),
    .rr_req_valid  (rr_req_valid),
    .rr_req_ready  (rr_req_ready),
    .rr_req_session(rr_req_session),
    .rr_req_una    (rr_req_una),
    .rr_desc_valid (rr_desc_valid),
    .rr_desc_found (rr_desc_found),
    .fs_valid      (fs_valid),
    .fs_ready      (fs_ready),
    .fs_session    (fs_session),
    .fs_kind       (fs_kind),
    .fs_seq        (fs_seq),
    .fs_slot       (fs_slot),
    .fs_cuttable   (fs_cuttable),
    .fs_rr_release (fs_rr_release),
    .rr_drop       (rr_drop),
    .fs_end_valid  (fs_end_valid),
    .fs_end_session(fs_end_session),
    .fs_end_kind   (fs_end_kind),
    .fs_end_cut    (fs_end_cut),
    .fs_end_sent   (fs_end_sent),
    .arb_hold      (arb_hold),
    .wait_count    (wait_reg),
    .waiting       (waiting),
    .rst_owed      (rst_owed),
    .tmpl_ready    (tmpl_ready),
    .tmpl_building (tmpl_building),
    .tcp_state     (tcp_state),
    .rd_unused_pref(unused_pref),
    .rd_stale      (stale),
    .rd_release    (rd_release),
    .rd_session    (rd_session_reg),
    .pref_valid    (pref_valid_reg),
    .rto_pend      (rto_pend_reg),
    .run0_valid    (run0_valid_reg),
    .run1_valid    (run1_valid_reg),
    .run0_session  (run0_session_reg),
    .run1_session  (run1_session_reg),
    .run0_bits     (run0_bits_reg),
    .run1_bits     (run1_bits_reg),
    .rd_onehot     (rd_onehot_reg)
);
