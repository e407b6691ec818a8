// Good bytes in order per session, as proved in dv/formal/rx_deliver_order.sv
`include "mtoe_defs.vh"

module mtoe_rx_deliver_order_chk #(
    parameter SESSIONS  = `MTOE_SESSIONS,
    parameter SESSION_W = 5
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    ph_end_valid,
    input logic                    end_pass,
    input logic                    frame_open,
    input logic [   SESSION_W-1:0] frame_session,
    input logic                    sev_valid,
    input logic                    sev_ready,
    input logic [   SESSION_W-1:0] sev_session,
    input logic                    sev_deliv,
    input logic [ `MTOE_SEQ_W-1:0] sev_deliv_seq,
    input logic [ `MTOE_SEQ_W-1:0] sev_deliv_end,
    input logic                    vd_valid,
    input logic [   SESSION_W-1:0] vd_session,
    input logic                    vd_good,
    input logic [ `MTOE_SEQ_W-1:0] vd_rcv_nxt,
    input logic                    m_strat_tvalid,
    input logic                    m_strat_tlast,
    input logic [`MTOE_KEEP_W-1:0] m_strat_tkeep,
    input logic [   SESSION_W-1:0] m_strat_tdest,
    input logic                    m_strat_tuser
);

  typedef struct packed {
    logic [SESSION_W-1:0]   session;
    logic                   deliv;
    logic [`MTOE_SEQ_W-1:0] seq;
    logic [`MTOE_SEQ_W-1:0] last;
  } event_t;

  typedef struct packed {
    logic                   good;
    logic [`MTOE_SEQ_W-1:0] seq;
    logic [`MTOE_SEQ_W-1:0] last;
  } verdict_t;

  // Events in order, delivering frames and verdicts per session
  event_t                     events          [       $];
  bit                         segments        [SESSIONS] [$];
  verdict_t                   verdicts        [SESSIONS] [$];
  int                         bytes           [SESSIONS];
  logic     [`MTOE_SEQ_W-1:0] good_end        [SESSIONS];
  bit                         good_known      [SESSIONS];
  bit                         error_status;
  bit                         error_bytes;
  bit                         error_order;
  bit                         good_after_good;
  event_t                     head;
  verdict_t                   v;

  always_ff @(posedge clk) begin
    error_status <= 1'b0;
    error_bytes <= 1'b0;
    error_order <= 1'b0;
    good_after_good <= 1'b0;
    if (rst) begin
      events.delete();
      for (int s = 0; s < SESSIONS; s++) begin
        segments[s].delete();
        verdicts[s].delete();
        bytes[s]      <= 0;
        good_known[s] <= 1'b0;
      end
    end else begin
      // a delivering frame ends, with or without its event
      if (ph_end_valid && frame_open) segments[frame_session].push_back(end_pass);

      if (sev_valid && sev_ready)
        events.push_back('{sev_session, sev_deliv, sev_deliv_seq, sev_deliv_end});

      if (vd_valid && events.size() != 0) begin
        head = events.pop_front();
        if (head.deliv) begin
          verdicts[head.session].push_back('{vd_good, head.seq, head.last});
        end else if (good_known[head.session] && vd_rcv_nxt != good_end[head.session]) begin
          // a new connection or a SYN moved RCV.NXT
          good_known[head.session] <= 1'b0;
        end
      end

      if (m_strat_tvalid && !m_strat_tlast) begin
        bytes[m_strat_tdest] <= bytes[m_strat_tdest] + $countones(m_strat_tkeep);
      end

      if (m_strat_tvalid && m_strat_tlast) begin
        bytes[m_strat_tdest] <= 0;
        if (segments[m_strat_tdest].size() == 0) begin
          error_status <= 1'b1;
        end else if (!segments[m_strat_tdest].pop_front()) begin
          if (m_strat_tuser) error_status <= 1'b1;
        end else if (verdicts[m_strat_tdest].size() == 0) begin
          error_status <= 1'b1;
        end else begin
          v = verdicts[m_strat_tdest].pop_front();
          if (m_strat_tuser != v.good) error_status <= 1'b1;
          if (v.good) begin
            if (bytes[m_strat_tdest] != int'(v.last - v.seq)) error_bytes <= 1'b1;
            if (good_known[m_strat_tdest] && v.seq != good_end[m_strat_tdest]) error_order <= 1'b1;
            good_after_good <= good_known[m_strat_tdest];
            good_end[m_strat_tdest] <= v.last;
            good_known[m_strat_tdest] <= 1'b1;
          end
        end
      end
    end
  end

  a_status_verdict :
  assert property (@(posedge clk) disable iff (rst) !error_status);
  a_good_bytes :
  assert property (@(posedge clk) disable iff (rst) !error_bytes);
  a_good_order :
  assert property (@(posedge clk) disable iff (rst) !error_order);
  c_good_after_good :
  cover property (@(posedge clk) disable iff (rst) good_after_good);

endmodule

bind mtoe_rx_deliver mtoe_rx_deliver_order_chk #(
    .SESSIONS (SESSIONS),
    .SESSION_W(SESSION_W)
) u_rx_deliver_order_chk (
    .clk           (clk),
    .rst           (rst),
    .ph_end_valid  (ph_end_valid),
    .end_pass      (end_pass),
    .frame_open    (fr_open_reg),
    .frame_session (fr_session_reg),
    .sev_valid     (sev_valid),
    .sev_ready     (sev_ready),
    .sev_session   (sev_session),
    .sev_deliv     (sev_deliv),
    .sev_deliv_seq (sev_deliv_seq),
    .sev_deliv_end (sev_deliv_end),
    .vd_valid      (vd_valid),
    .vd_session    (vd_session),
    .vd_good       (vd_good),
    .vd_rcv_nxt    (vd_rcv_nxt),
    .m_strat_tvalid(m_strat_tvalid),
    .m_strat_tlast (m_strat_tlast),
    .m_strat_tkeep (m_strat_tkeep),
    .m_strat_tdest (m_strat_tdest),
    .m_strat_tuser (m_strat_tuser)
);
