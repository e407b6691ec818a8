// AXI4-Lite and command handshake rules at mtoe_regs
`include "mtoe_defs.vh"

module mtoe_regs_chk #(
    parameter SESSION_W = 5
) (
    input logic                        clk,
    input logic                        rst,
    input logic [                11:0] s_axil_awaddr,
    input logic                        s_axil_awvalid,
    input logic                        s_axil_awready,
    input logic [                31:0] s_axil_wdata,
    input logic [                 3:0] s_axil_wstrb,
    input logic                        s_axil_wvalid,
    input logic                        s_axil_wready,
    input logic [                 1:0] s_axil_bresp,
    input logic                        s_axil_bvalid,
    input logic                        s_axil_bready,
    input logic [                11:0] s_axil_araddr,
    input logic                        s_axil_arvalid,
    input logic                        s_axil_arready,
    input logic [                31:0] s_axil_rdata,
    input logic [                 1:0] s_axil_rresp,
    input logic                        s_axil_rvalid,
    input logic                        s_axil_rready,
    input logic                        prm_valid,
    input logic                        prm_ready,
    input logic [       SESSION_W-1:0] prm_session,
    input logic [`MTOE_PRM_ADDR_W-1:0] prm_addr,
    input logic [                31:0] prm_data,
    input logic                        cmd_valid,
    input logic                        cmd_ready,
    input logic [                 3:0] cmd_op,
    input logic [                31:0] cmd_data,
    input logic                        cmd_done,
    input logic                        busy_reg
);

  // Nothing is taken during reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  // Requests from the host stay until taken
  a_aw_held :
  assert property (@(posedge clk) disable iff (rst)
    s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  a_w_held :
  assert property (@(posedge clk) disable iff (rst)
    s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ));
  a_ar_held :
  assert property (@(posedge clk) disable iff (rst)
    s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // Address and data are taken together
  a_aw_with_w :
  assert property (@(posedge clk) s_axil_awready == s_axil_wready);

  // Responses stay until accepted
  a_b_held :
  assert property (@(posedge clk) disable iff (rst)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_held :
  assert property (@(posedge clk) disable iff (rst)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // A read answers in one or two cycles
  a_r_latency :
  assert property (@(posedge clk) disable iff (rst)
    s_axil_arvalid && s_axil_arready |=> ##[0:1] s_axil_rvalid);

  // A parameter write holds the write channel and its B until it is taken
  a_prm_held :
  assert property (@(posedge clk) disable iff (rst)
    prm_valid && !prm_ready |=> prm_valid && $stable(
      {prm_session, prm_addr, prm_data}
  ));
  a_prm_no_b :
  assert property (@(posedge clk) disable iff (rst) prm_valid |-> !s_axil_bvalid && !s_axil_awready);
  a_prm_b_next :
  assert property (@(posedge clk) disable iff (rst) prm_valid && prm_ready |=> s_axil_bvalid);

  // A parameter write with a byte strobe low is refused and never broadcast
  localparam [11:0] PRM_FIRST = `MTOE_REG_PEER_MAC_LO;
  localparam [11:0] PRM_LAST = `MTOE_REG_ISN;
  wire write_param = s_axil_awaddr >= PRM_FIRST && s_axil_awaddr <= PRM_LAST
      && s_axil_awaddr[1:0] == 2'b00;
  wire write_partial = s_axil_awvalid && s_axil_awready && write_param && !(&s_axil_wstrb);

  a_prm_strobe :
  assert property (@(posedge clk) disable iff (rst)
    write_partial |=> s_axil_bvalid && s_axil_bresp == 2'b10 && !prm_valid);

  a_prm_from_write :
  assert property (@(posedge clk) disable iff (rst) !prm_valid ##1 prm_valid |-> $past(
      s_axil_awvalid && s_axil_awready
  ));

  // Command handshake
  a_cmd_held :
  assert property (@(posedge clk) disable iff (rst)
    cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_op
  ) && $stable(
      cmd_data
  ));
  a_cmd_busy :
  assert property (@(posedge clk) disable iff (rst) cmd_valid |-> busy_reg);
  a_done_busy :
  assert property (@(posedge clk) disable iff (rst) cmd_done |-> busy_reg);

endmodule

bind mtoe_regs mtoe_regs_chk #(.SESSION_W(SESSION_W)) u_regs_chk (.*);

// Counter deltas of mtoe_stats never overflow before the sweep folds them
module mtoe_stats_chk (
    input logic         clk,
    input logic         rst,
    input logic         st_rx_valid,
    input logic [  4:0] st_rx_reason,
    input logic         st_tcp_valid,
    input logic [  4:0] st_tcp_reason,
    input logic         st_deliver_valid,
    input logic         txs_valid,
    input logic [  3:0] txs_kind,
    input logic         m_result_valid,
    input logic [  2:0] m_result_code,
    input logic         stat_rd_en,
    input logic         sweep_issue,
    input logic [  5:0] sweep_reg,
    input logic [511:0] delta_flat
);

  // Events per slot, as the slot map of mtoe_stats places them
  function automatic int events(input int slot);
    int count = 0;
    if (slot < 24) begin
      if (st_rx_valid && st_rx_reason == 5'(slot)) count++;
      if (slot != 0 && st_tcp_valid && st_tcp_reason == 5'(slot)) count++;
    end
    if (slot == 24 && txs_valid) count++;
    if (slot == 25 && st_deliver_valid) count++;
    if (slot >= 32 && slot < 44 && txs_valid && txs_kind == 4'(slot - 32)) count++;
    if (slot >= 48 && slot < 56 && m_result_valid && m_result_code == 3'(slot - 48)) count++;
    return count;
  endfunction

  // Each delta holds exactly the events since its slot was last folded
  for (genvar slot = 0; slot < 64; slot++) begin : g_slot
    wire [7:0] delta = delta_flat[slot*8+:8];
    wire drain = sweep_issue && sweep_reg == 6'(slot);
    int pending;

    always @(posedge clk) begin
      if (rst) pending <= 0;
      else pending <= (drain ? 0 : pending) + events(slot);
    end

    a_delta_exact :
    assert property (@(posedge clk) disable iff (rst) int'(delta) == pending);
  end

  // The delta widths assume at most one host read in three cycles
  a_read_spacing :
  assert property (@(posedge clk) disable iff (rst) stat_rd_en |=> !stat_rd_en ##1 !stat_rd_en);

endmodule

bind mtoe_stats mtoe_stats_chk u_stats_chk (.*);
