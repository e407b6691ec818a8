// Assertions for the transmit templates
`include "mtoe_defs.vh"

module mtoe_tx_tmpl_chk #(
    parameter SESSIONS  = `MTOE_SESSIONS,
    parameter SESSION_W = 5
) (
    input logic clk,
    input logic rst,

    input logic prm_valid,
    input logic prm_ready,
    input logic [SESSION_W-1:0] prm_session,
    input logic [`MTOE_PRM_ADDR_W-1:0] prm_addr,
    input logic [31:0] prm_data,
    input logic [SESSIONS-1:0] rst_unbuilt,

    input logic bld_valid,
    input logic bld_ready,
    input logic bld_done
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // A held parameter write waits unchanged
  a_prm_held :
  assert property (prm_valid && !prm_ready |=> prm_valid && $stable(
      {prm_session, prm_addr, prm_data}
  ));

  // A parameter write is taken at once unless an owed RST of its session
  // waits for a build
  a_prm_rst_unbuilt :
  assert property (prm_valid && rst_unbuilt[prm_session] |-> !prm_ready);

  a_prm_taken :
  assert property (prm_valid && !rst_unbuilt[prm_session] |-> prm_ready);

  // Nothing is taken during reset
  a_prm_none_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) rst |-> !prm_ready);

  // A build is taken only when idle and ends once
  a_build_taken :
  assert property (bld_valid && bld_ready |=> !bld_ready);

  a_done_idle :
  assert property (bld_done |-> bld_ready);

endmodule

bind mtoe_tx_tmpl mtoe_tx_tmpl_chk #(
    .SESSIONS (SESSIONS),
    .SESSION_W(SESSION_W)
) u_mtoe_tx_tmpl_chk (
    .clk        (clk),
    .rst        (rst),
    .prm_valid  (prm_valid),
    .prm_ready  (prm_ready),
    .prm_session(prm_session),
    .prm_addr   (prm_addr),
    .prm_data   (prm_data),
    .rst_unbuilt(rst_unbuilt),
    .bld_valid  (bld_valid),
    .bld_ready  (bld_ready),
    .bld_done   (bld_done)
);
