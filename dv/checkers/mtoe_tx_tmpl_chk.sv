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
    input logic prm_stored,
    input logic prm_push_ready,
    input logic prm_pend,
    input logic prm_drain,
    input logic [SESSIONS-1:0] rst_unbuilt,
    input logic tr_en,
    input logic load_now,
    input logic write_now,

    input logic bld_valid,
    input logic bld_ready,
    input logic bld_done
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // A parameter write waits unchanged for room, so none is lost
  a_prm_held :
  assert property (prm_valid && !prm_ready |=> prm_valid && $stable(
      {prm_session, prm_addr, prm_data}
  ));

  a_prm_room :
  assert property (prm_valid && prm_ready && prm_stored |-> prm_push_ready);

  // No parameter write lands while an owed RST of its session waits for a build
  a_prm_rst_unbuilt :
  assert property (prm_valid && rst_unbuilt[prm_session] |-> !prm_ready);

  // One user of the RAM port per cycle, frame reads first
  a_port_one :
  assert property ($onehot0({tr_en, prm_drain, load_now, write_now}));

  a_drain_waits :
  assert property (prm_pend && !tr_en |-> prm_drain);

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
    .clk           (clk),
    .rst           (rst),
    .prm_valid     (prm_valid),
    .prm_ready     (prm_ready),
    .prm_session   (prm_session),
    .prm_addr      (prm_addr),
    .prm_data      (prm_data),
    .prm_stored    (prm_stored),
    .prm_push_ready(prm_push_ready),
    .prm_pend      (prm_pend),
    .prm_drain     (prm_drain),
    .rst_unbuilt   (rst_unbuilt),
    .tr_en         (tr_en),
    .load_now      (load_now),
    .write_now     (write_now),
    .bld_valid     (bld_valid),
    .bld_ready     (bld_ready),
    .bld_done      (bld_done)
);
