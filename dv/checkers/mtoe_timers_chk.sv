// Expiry handshake and RTO bounds at mtoe_timers
`include "mtoe_defs.vh"

module mtoe_timers_chk #(
    parameter SESSION_W = 5
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 tev_valid,
    input logic                 tev_ready,
    input logic [SESSION_W-1:0] tev_session,
    input logic [          1:0] tev_kind,
    input logic                 tev_limit,
    input logic                 tev_first,
    input logic [         31:0] cfg_rto_min,
    input logic [         31:0] cfg_rto_max,
    input logic                 est_valid,
    input logic [         31:0] est_rto,
    input logic                 is_backoff,
    input logic [         31:0] rto_now,
    input logic                 is_init,
    input logic [         31:0] rto_init_reg
);

  a_tev_held :
  assert property (@(posedge clk) disable iff (rst)
    tev_valid && !tev_ready |=> tev_valid && $stable(
      tev_session
  ) && $stable(
      tev_kind
  ) && $stable(
      tev_limit
  ) && $stable(
      tev_first
  ));

  // Only RTO and keepalive expiries carry the retry limit
  a_limit_kind :
  assert property (@(posedge clk) disable iff (rst)
    tev_valid && tev_limit |-> tev_kind == `MTOE_TEV_RTO || tev_kind == `MTOE_TEV_KEEPALIVE);

  a_first_kind :
  assert property (@(posedge clk) disable iff (rst) tev_valid && tev_first |-> tev_kind == `MTOE_TEV_RTO);

  // Every RTO update lands inside the configured range
  logic range_ok;
  assign range_ok = cfg_rto_min <= cfg_rto_max;

  a_rto_estimate :
  assert property (@(posedge clk) disable iff (rst)
    est_valid && range_ok |-> est_rto >= cfg_rto_min && est_rto <= cfg_rto_max);
  a_rto_backoff :
  assert property (@(posedge clk) disable iff (rst)
    is_backoff && range_ok |-> rto_now >= cfg_rto_min && rto_now <= cfg_rto_max);
  a_rto_init :
  assert property (@(posedge clk) disable iff (rst) is_init && range_ok && $stable(
      cfg_rto_min
  ) && $stable(
      cfg_rto_max
  ) && $stable(
      rto_init_reg
  ) |-> rto_init_reg >= cfg_rto_min && rto_init_reg <= cfg_rto_max);

endmodule

bind mtoe_timers mtoe_timers_chk #(.SESSION_W(SESSION_W)) u_timers_chk (.*);
