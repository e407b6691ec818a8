// One command at a time through mtoe_conn_mgr
`include "mtoe_defs.vh"

module mtoe_conn_mgr_chk (
    input logic clk,
    input logic rst,
    input logic cmd_valid,
    input logic cmd_ready,
    input logic cmd_done,
    input logic hev_valid,
    input logic hev_ready,
    input logic hev_done,
    input logic bld_valid,
    input logic bld_ready,
    input logic bld_done,
    input logic [4:0] bld_session,
    input logic bld_full,
    input logic [31:0] frame_busy,
    input logic [31:0] synack_ready,
    input logic [31:0] tmpl_ready,
    input logic [31:0] rst_owed,
    input logic [31:0] rst_unbuilt,
    input logic [31:0] tmpl_building,
    input logic [127:0] tcp_state,
    input logic bld_for_cmd_reg,
    input logic lk_cmd_valid,
    input logic lk_cmd_insert,
    input logic [4:0] lk_cmd_session,
    input logic lk_cmd_done,
    input logic open_valid,
    input logic [4:0] open_session
);

  // Outstanding requests, counted from the handshakes
  logic cmd_open;
  logic hev_open;
  logic bld_open;
  logic lk_open;

  always_ff @(posedge clk) begin
    if (rst) begin
      cmd_open <= 1'b0;
      hev_open <= 1'b0;
      bld_open <= 1'b0;
      lk_open  <= 1'b0;
    end else begin
      if (cmd_valid && cmd_ready) cmd_open <= 1'b1;
      if (cmd_done) cmd_open <= 1'b0;
      if (hev_valid && hev_ready) hev_open <= 1'b1;
      if (hev_done) hev_open <= 1'b0;
      if (bld_valid && bld_ready) bld_open <= 1'b1;
      if (bld_done) bld_open <= 1'b0;
      if (lk_cmd_valid) lk_open <= 1'b1;
      if (lk_cmd_done) lk_open <= 1'b0;
    end
  end

  a_one_command :
  assert property (@(posedge clk) disable iff (rst) cmd_open |-> !cmd_ready);
  a_done_open :
  assert property (@(posedge clk) disable iff (rst) cmd_done |-> cmd_open);
  a_one_event :
  assert property (@(posedge clk) disable iff (rst) hev_open |-> !hev_valid);
  a_one_build :
  assert property (@(posedge clk) disable iff (rst) bld_open |-> !bld_valid);
  a_one_lookup :
  assert property (@(posedge clk) disable iff (rst) lk_open |-> !lk_cmd_valid);
  a_hev_held :
  assert property (@(posedge clk) disable iff (rst) hev_valid && !hev_ready |=> hev_valid);
  // No SYN-slot build starts under a frame of its session. The history
  // flops below take their reset values in a reset cycle, because the
  // published values of that cycle still come from before the reset.
  logic [31:0] busy_prev;
  always_ff @(posedge clk) busy_prev <= rst ? 32'd0 : frame_busy;

  a_syn_build_idle :
  assert property (@(posedge clk) disable iff (rst) $rose(
      bld_valid
  ) && !bld_full |-> !busy_prev[bld_session]);
  a_bld_held :
  assert property (@(posedge clk) disable iff (rst) bld_valid && !bld_ready |=> bld_valid);

  // A RST may read the SYN slot while synack_ready is high, so the bit is low
  // whenever that slot is rebuilt
  a_syn_build_unready :
  assert property (@(posedge clk) disable iff (rst)
      bld_valid && !bld_full |-> !synack_ready[bld_session]);

  // OPEN and BUILD rewrite the SYN slot only after a RST owed by the old
  // connection has left. The grant reads a registered copy, so the request
  // rises two cycles after the owed state it was decided on.
  logic [31:0] owed_prev;
  logic [31:0] owed_prev2;
  always_ff @(posedge clk) begin
    if (rst) begin
      owed_prev  <= 32'd0;
      owed_prev2 <= 32'd0;
    end else begin
      owed_prev  <= rst_owed;
      owed_prev2 <= owed_prev;
    end
  end

  a_cmd_build_after_rst :
  assert property (@(posedge clk) disable iff (rst) $rose(
      bld_valid
  ) && bld_for_cmd_reg |-> !owed_prev2[bld_session]);

  // A closed connection starts no build of its own, so an owed RST waits
  // for at most the build already running, and rst_unbuilt and the
  // parameter writes it holds never wait for a frame
  logic [31:0] closed;
  logic [31:0] closed_prev;
  always_comb begin
    for (int s = 0; s < 32; s++) closed[s] = tcp_state[s*4+:4] == `MTOE_ST_CLOSED;
  end
  always_ff @(posedge clk) closed_prev <= rst ? 32'hFFFF_FFFF : closed;

  a_no_build_after_close :
  assert property (@(posedge clk) disable iff (rst) $rose(
      bld_valid
  ) && !bld_for_cmd_reg |-> !closed_prev[bld_session]);

  a_tmpl_building :
  assert property (@(posedge clk) disable iff (rst)
      tmpl_building == ((bld_valid || bld_open) ? 32'd1 << bld_session : 32'd0));

  a_rst_unbuilt_build :
  assert property (@(posedge clk) disable iff (rst) rst_unbuilt == (rst_owed & tmpl_building));

  // DELETE leaves the lookup entry until the RST of the closed connection
  // has left
  a_delete_after_rst :
  assert property (@(posedge clk) disable iff (rst)
      lk_cmd_valid && !lk_cmd_insert && closed[lk_cmd_session] |-> !rst_owed[lk_cmd_session]);

  // An owed RST can wait on the control slot while OPEN's build waits for
  // it, so tmpl_ready falls only after OPEN's open_* broadcast
  logic        open_prev;
  logic [ 4:0] open_session_prev;
  logic [31:0] tmpl_ready_prev;
  always_ff @(posedge clk) begin
    open_prev         <= open_valid && !rst;
    open_session_prev <= open_session;
    tmpl_ready_prev   <= rst ? 32'd0 : tmpl_ready;
  end

  for (genvar s = 0; s < 32; s++) begin : g_tmpl
    a_tmpl_ready_falls_at_open :
    assert property (@(posedge clk) disable iff (rst)
        tmpl_ready_prev[s] && !tmpl_ready[s] |-> open_prev && open_session_prev == s);
  end
endmodule

bind mtoe_conn_mgr mtoe_conn_mgr_chk u_conn_mgr_chk (.*);
