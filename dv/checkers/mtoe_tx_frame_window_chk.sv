// Commit against the send window, bound at the top where the limit is
`include "mtoe_defs.vh"

module mtoe_tx_frame_window_chk #(
    parameter SESSIONS  = `MTOE_SESSIONS,
    parameter SESSION_W = 5
) (
    input logic clk,
    input logic rst,

    input logic                 cmt_valid,
    input logic [SESSION_W-1:0] cmt_session,
    input logic                 open_valid,
    input logic [SESSION_W-1:0] open_session,

    input logic [SESSIONS*`MTOE_SEQ_W-1:0] frame_snd_nxt,
    input logic [SESSIONS*`MTOE_SEQ_W-1:0] tcp_snd_una,
    input logic [SESSIONS*`MTOE_SEQ_W-1:0] tcp_snd_lim
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // A commit never takes SND.NXT past SND.UNA plus the window
  genvar s;
  generate
    for (s = 0; s < SESSIONS; s = s + 1) begin : g_session
      wire [`MTOE_SEQ_W-1:0] nxt = frame_snd_nxt[s*`MTOE_SEQ_W+:`MTOE_SEQ_W];
      wire [`MTOE_SEQ_W-1:0] una = tcp_snd_una[s*`MTOE_SEQ_W+:`MTOE_SEQ_W];
      wire [`MTOE_SEQ_W-1:0] lim = tcp_snd_lim[s*`MTOE_SEQ_W+:`MTOE_SEQ_W];

      logic [`MTOE_SEQ_W-1:0] una_prev;
      logic [`MTOE_SEQ_W-1:0] lim_prev;
      logic committed;
      always_ff @(posedge clk) begin
        una_prev  <= una;
        lim_prev  <= lim;
        committed <= cmt_valid && cmt_session == s && !(open_valid && open_session == s) && !rst;
      end

      a_snd_nxt_window :
      assert property (committed |-> (nxt - una_prev) <= (lim_prev - una_prev));
    end
  endgenerate

endmodule

bind mtoe_top mtoe_tx_frame_window_chk #(
    .SESSIONS (SESSIONS),
    .SESSION_W(SESSION_W)
) u_mtoe_tx_frame_window_chk (
    .clk          (clk),
    .rst          (rst),
    .cmt_valid    (cmt_valid),
    .cmt_session  (cmt_session),
    .open_valid   (open_valid),
    .open_session (open_session),
    .frame_snd_nxt(frame_snd_nxt),
    .tcp_snd_una  (tcp_snd_una),
    .tcp_snd_lim  (tcp_snd_lim)
);
