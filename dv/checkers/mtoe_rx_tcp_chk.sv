// Session engine pipeline, forwarding and sequence-space checks
`include "mtoe_defs.vh"

module mtoe_rx_tcp_chk #(
    parameter int SESSIONS = `MTOE_SESSIONS,
    parameter int SESSION_W = 5,
    parameter int WORD_W = 352
) (
    input logic                              clk,
    input logic                              rst,
    input logic                              take,
    input logic                              take_seg,
    input logic                              sev_valid,
    input logic                              sev_ready,
    input logic                              hev_valid,
    input logic                              hev_ready,
    input logic                              tev_valid,
    input logic                              tev_ready,
    input logic [             SESSION_W-1:0] sev_session,
    input logic                              w_valid_reg,
    input logic [             SESSION_W-1:0] w_session_reg,
    input logic [                WORD_W-1:0] w_word_reg,
    input logic                              d_valid_reg,
    input logic [             SESSION_W-1:0] d_session,
    input logic [         `MTOE_STATE_W-1:0] d_state_reg,
    input logic [                WORD_W-1:0] d_word_reg,
    input logic                              vd_valid,
    input logic [             SESSION_W-1:0] vd_session,
    input logic                              synrcv_valid,
    input logic [             SESSION_W-1:0] synrcv_session,
    input logic                              tcmd_push,
    input logic                              tcmd_full,
    input logic                              exc_push,
    input logic                              exc_full,
    input logic [         `MTOE_STATE_W-1:0] w_state_reg,
    input logic [           `MTOE_SEQ_W-1:0] w_rcv_wnd,
    input logic [           `MTOE_SEQ_W-1:0] w_rcv_wnd_cfg,
    input logic [SESSIONS*`MTOE_STATE_W-1:0] tcp_state,
    input logic [  SESSIONS*`MTOE_SEQ_W-1:0] tcp_rcv_lim,
    input logic [  SESSIONS*`MTOE_SEQ_W-1:0] tcp_snd_una,
    input logic [  SESSIONS*`MTOE_SEQ_W-1:0] frame_snd_nxt,
    input logic                              ctl_valid,
    input logic [             SESSION_W-1:0] ctl_session,
    input logic                              ctl_seq_nxt,
    input logic                              buf_close_valid,
    input logic [             SESSION_W-1:0] buf_close_session
);

  // At most one event every two cycles, and never a read in a write cycle
  one_event_per_two_cycles :
  assert property (@(posedge clk) disable iff (rst) take |=> !take);

  read_not_in_write_slot :
  assert property (@(posedge clk) disable iff (rst) !(take && w_valid_reg));

  segment_first :
  assert property (@(posedge clk) disable iff (rst) (hev_ready || tev_ready) |-> !sev_valid);

  host_before_timer :
  assert property (@(posedge clk) disable iff (rst) tev_ready |-> !hev_valid);

  // Decide always sees the last word written for its session
  logic [WORD_W-1:0] shadow[SESSIONS];
  logic [SESSIONS-1:0] shadow_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      shadow_valid <= '0;
    end else if (w_valid_reg) begin
      shadow[w_session_reg] <= w_word_reg;
      shadow_valid[w_session_reg] <= 1'b1;
    end
  end

  forwarding_newest_word :
  assert property (@(posedge clk) disable iff (rst)
      (d_valid_reg && (d_state_reg != `MTOE_ST_CLOSED) && shadow_valid[d_session]) |->
      (d_word_reg == shadow[d_session]));

  // Exactly one verdict per segment event, in the order taken
  logic [SESSION_W-1:0] pending[$];
  logic verdict_error;

  always_ff @(posedge clk) begin
    if (rst) begin
      pending.delete();
      verdict_error <= 1'b0;
    end else begin
      if (vd_valid) begin
        if (pending.size() == 0) verdict_error <= 1'b1;
        else begin
          if (pending[0] != vd_session) verdict_error <= 1'b1;
          void'(pending.pop_front());
        end
      end
      if (take_seg) pending.push_back(sev_session);
    end
  end

  verdict_per_segment :
  assert property (@(posedge clk) disable iff (rst) !verdict_error);

  // The SYN-ACK rebuild is asked for only as the session enters SYN-RECEIVED
  synrcv_in_syn_received :
  assert property (@(posedge clk) disable iff (rst)
      synrcv_valid |->
      (tcp_state[synrcv_session*`MTOE_STATE_W+:`MTOE_STATE_W] == `MTOE_ST_SYN_RECEIVED));

  verdicts_bounded :
  assert property (@(posedge clk) disable iff (rst) pending.size() <= 2);

  // Delivery's FIFO depths rest on these two bounds
  verdict_three_cycles :
  assert property (@(posedge clk) disable iff (rst) (sev_valid && sev_ready) |-> ##3 vd_valid);

  // Takes of the last three cycles. A reset empties the pipeline, so it
  // clears them, even when it lasts one cycle.
  logic [2:0] take_history;

  always_ff @(posedge clk) begin
    if (rst) take_history <= '0;
    else take_history <= {take_history[1:0], sev_valid && sev_ready};
  end

  verdict_only_after_take :
  assert property (@(posedge clk) disable iff (rst) vd_valid |-> take_history[2]);

  logic [2:0] sev_wait;

  always_ff @(posedge clk) begin
    if (rst || sev_ready) sev_wait <= '0;
    else if (sev_wait != 3'd7) sev_wait <= sev_wait + 1'b1;
  end

  sev_ready_within_six :
  assert property (@(posedge clk) disable iff (rst) !sev_ready |-> (sev_wait < 3'd5));

  // Request queues never overflow
  tcmd_queue_room :
  assert property (@(posedge clk) disable iff (rst) tcmd_push |-> !tcmd_full);

  exc_queue_room :
  assert property (@(posedge clk) disable iff (rst) exc_push |-> !exc_full);

  // SND.UNA <= SND.NXT in every synchronised state
  logic order_error;

  always_comb begin
    order_error = 1'b0;
    for (int s = 0; s < SESSIONS; s++) begin
      logic [`MTOE_STATE_W-1:0] state;
      logic [  `MTOE_SEQ_W-1:0] gap;
      state = tcp_state[s*`MTOE_STATE_W+:`MTOE_STATE_W];
      gap   = frame_snd_nxt[s*`MTOE_SEQ_W+:`MTOE_SEQ_W] - tcp_snd_una[s*`MTOE_SEQ_W+:`MTOE_SEQ_W];
      if (state != `MTOE_ST_CLOSED && state != `MTOE_ST_SYN_SENT && gap[`MTOE_SEQ_W-1]) begin
        order_error = 1'b1;
      end
    end
  end

  snd_una_not_past_snd_nxt :
  assert property (@(posedge clk) disable iff (rst) !order_error);

  // The receive window never drops below the host's window, and its right
  // edge never moves left while the connection stays synchronised
  window_not_below_host :
  assert property (@(posedge clk) disable iff (rst)
      (w_valid_reg && (w_state_reg != `MTOE_ST_CLOSED)) |-> (w_rcv_wnd >= w_rcv_wnd_cfg));

  logic [SESSIONS*`MTOE_STATE_W-1:0] state_last;
  logic [SESSIONS*`MTOE_SEQ_W-1:0] rcv_lim_last;
  logic edge_error;

  // The published values of a reset cycle still come from before it, so
  // the copies take the reset values instead
  always_ff @(posedge clk) begin
    if (rst) begin
      state_last   <= {SESSIONS{`MTOE_ST_CLOSED}};
      rcv_lim_last <= '0;
    end else begin
      state_last   <= tcp_state;
      rcv_lim_last <= tcp_rcv_lim;
    end
  end

  function automatic logic synced(logic [`MTOE_STATE_W-1:0] state);
    return (state != `MTOE_ST_CLOSED) && (state != `MTOE_ST_SYN_SENT);
  endfunction

  always_comb begin
    edge_error = 1'b0;
    for (int s = 0; s < SESSIONS; s++) begin
      logic [`MTOE_STATE_W-1:0] old_state;
      logic [`MTOE_STATE_W-1:0] new_state;
      logic [  `MTOE_SEQ_W-1:0] step;
      old_state = state_last[s*`MTOE_STATE_W+:`MTOE_STATE_W];
      new_state = tcp_state[s*`MTOE_STATE_W+:`MTOE_STATE_W];
      step = tcp_rcv_lim[s*`MTOE_SEQ_W+:`MTOE_SEQ_W] - rcv_lim_last[s*`MTOE_SEQ_W+:`MTOE_SEQ_W];
      if (synced(old_state) && synced(new_state) && step[`MTOE_SEQ_W-1]) edge_error = 1'b1;
    end
  end

  rcv_lim_never_left :
  assert property (@(posedge clk) disable iff (rst) !edge_error);

  // A RST at SND.NXT samples it in the first cycle CLOSED is published,
  // which is what makes it include every commit that saw the session open
  rst_seq_at_close :
  assert property (@(posedge clk) disable iff (rst)
      (ctl_valid && ctl_seq_nxt) |->
      ((tcp_state[ctl_session*`MTOE_STATE_W+:`MTOE_STATE_W] == `MTOE_ST_CLOSED) &&
       (state_last[ctl_session*`MTOE_STATE_W+:`MTOE_STATE_W] != `MTOE_ST_CLOSED)));

  // One list return per connection, so a commit in the buffer's slot waits
  // behind at most one close of its own session
  buf_close_once :
  assert property (@(posedge clk) disable iff (rst)
      buf_close_valid |->
      ((tcp_state[buf_close_session*`MTOE_STATE_W+:`MTOE_STATE_W] == `MTOE_ST_CLOSED) &&
       (state_last[buf_close_session*`MTOE_STATE_W+:`MTOE_STATE_W] != `MTOE_ST_CLOSED)));

endmodule

bind mtoe_rx_tcp mtoe_rx_tcp_chk #(
    .SESSIONS (SESSIONS),
    .SESSION_W(SESSION_W),
    .WORD_W   (WORD_W)
) u_rx_tcp_chk (
    .clk              (clk),
    .rst              (rst),
    .take             (take),
    .take_seg         (take_seg),
    .sev_valid        (sev_valid),
    .sev_ready        (sev_ready),
    .hev_valid        (hev_valid),
    .hev_ready        (hev_ready),
    .tev_valid        (tev_valid),
    .tev_ready        (tev_ready),
    .sev_session      (sev_session),
    .w_valid_reg      (w_valid_reg),
    .w_session_reg    (w_session_reg),
    .w_word_reg       (w_word_reg),
    .d_valid_reg      (d_valid_reg),
    .d_session        (d_session),
    .d_state_reg      (d_state),
    .d_word_reg       (d_word),
    .vd_valid         (vd_valid),
    .vd_session       (vd_session),
    .synrcv_valid     (synrcv_valid),
    .synrcv_session   (synrcv_session),
    .tcmd_push        (w_valid_reg && (w_tcmd_valid != 0)),
    .tcmd_full        (tcmd_full),
    .exc_push         (w_valid_reg && (w_exc_valid != 0)),
    .exc_full         (exc_full),
    .w_state_reg      (w_state_reg),
    .w_rcv_wnd        (w_rcv_wnd),
    .w_rcv_wnd_cfg    (w_rcv_wnd_cfg),
    .tcp_state        (tcp_state),
    .tcp_rcv_lim      (tcp_rcv_lim),
    .tcp_snd_una      (tcp_snd_una),
    .frame_snd_nxt    (frame_snd_nxt),
    .ctl_valid        (ctl_valid),
    .ctl_session      (ctl_session),
    .ctl_seq_nxt      (ctl_seq_nxt_reg),
    .buf_close_valid  (buf_close_valid),
    .buf_close_session(buf_close_session)
);
