// Assertions for the transmit frame engine
`include "mtoe_defs.vh"

module mtoe_tx_frame_chk #(
    parameter SESSIONS  = `MTOE_SESSIONS,
    parameter SESSION_W = 5
) (
    input logic clk,
    input logic rst,

    input logic [`MTOE_DATA_W-1:0] m_mac_tx_tdata,
    input logic [`MTOE_KEEP_W-1:0] m_mac_tx_tkeep,
    input logic                    m_mac_tx_tvalid,
    input logic                    m_mac_tx_tready,
    input logic                    m_mac_tx_tlast,
    input logic                    m_mac_tx_tuser,

    input logic                   ord_req,
    input logic                   cmt_valid,
    input logic [  SESSION_W-1:0] cmt_session,
    input logic                   open_valid,
    input logic [  SESSION_W-1:0] open_session,
    input logic                   done_valid,
    input logic [  SESSION_W-1:0] cur_session_reg,
    input logic [`MTOE_STX_W-1:0] cur_kind_reg,

    input logic [SESSIONS*`MTOE_SEQ_W-1:0] frame_snd_nxt,

    input logic launch_cut,
    input logic cur_active_reg,
    input logic cur_cuttable_reg,
    input logic cur_order,
    input logic tail_active_reg,
    input logic pop_ready,
    input logic s1_valid_reg,
    input logic s1_hold_reg,
    input logic s1_repeat_reg,
    input logic tr_en,

    input logic launch,
    input logic [SESSION_W-1:0] l_session,
    input logic [SESSION_W-1:0] write_session,
    input logic write_back
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // MAC stream
  a_tvalid_held :
  assert property (m_mac_tx_tvalid && !(m_mac_tx_tready && m_mac_tx_tlast) |=> m_mac_tx_tvalid);

  a_stable :
  assert property (m_mac_tx_tvalid && !m_mac_tx_tready |=> $stable(
      m_mac_tx_tdata
  ) && $stable(
      m_mac_tx_tkeep
  ) && $stable(
      m_mac_tx_tlast
  ) && $stable(
      m_mac_tx_tuser
  ));

  a_tuser_last :
  assert property (m_mac_tx_tvalid && m_mac_tx_tuser |-> m_mac_tx_tlast);

  a_keep_full :
  assert property (m_mac_tx_tvalid && !m_mac_tx_tlast |-> m_mac_tx_tkeep == 8'hFF);

  // Cuts: never an order, never a frame launched as not cuttable
  a_cut_allowed :
  assert property (launch_cut |-> cur_cuttable_reg && !cur_order);

  // Order start on an idle link
  a_order_start :
  assert property (ord_req && !cur_active_reg && !tail_active_reg && !m_mac_tx_tvalid |->
      ##2 m_mac_tx_tvalid);

  // The checksum beat is always ready when beat 5 is taken
  a_hold_ready :
  assert property (pop_ready |-> s1_valid_reg && s1_hold_reg);

  // A held checksum beat reuses its word only while the RAM is left alone
  a_repeat_no_read :
  assert property (s1_repeat_reg |-> $past(!tr_en));

  // One IP ID write per cycle, and never under a read of the same entry
  a_one_write :
  assert property (!(cmt_valid && done_valid));

  a_read_after_write :
  assert property (!(launch && write_back && l_session == write_session));

  // SND.NXT moves only by commit, open, or a completed SYN or FIN
  genvar s;
  generate
    for (s = 0; s < SESSIONS; s = s + 1) begin : g_session
      wire [`MTOE_SEQ_W-1:0] nxt = frame_snd_nxt[s*`MTOE_SEQ_W+:`MTOE_SEQ_W];
      wire cmt_hit = cmt_valid && cmt_session == s;
      wire open_hit = open_valid && open_session == s;
      wire ctl_hit = done_valid && cur_session_reg == s &&
          (cur_kind_reg == `MTOE_STX_SYN || cur_kind_reg == `MTOE_STX_FIN);

      // Previous cycle, kept in flops
      logic [`MTOE_SEQ_W-1:0] nxt_prev;
      logic moved_ok;
      always_ff @(posedge clk) begin
        nxt_prev <= nxt;
        moved_ok <= rst || cmt_hit || open_hit || ctl_hit;
      end

      a_snd_nxt_source :
      assert property (!moved_ok |-> nxt == nxt_prev);
    end
  endgenerate

endmodule

bind mtoe_tx_frame mtoe_tx_frame_chk #(
    .SESSIONS (SESSIONS),
    .SESSION_W(SESSION_W)
) u_mtoe_tx_frame_chk (
    .clk             (clk),
    .rst             (rst),
    .m_mac_tx_tdata  (m_mac_tx_tdata),
    .m_mac_tx_tkeep  (m_mac_tx_tkeep),
    .m_mac_tx_tvalid (m_mac_tx_tvalid),
    .m_mac_tx_tready (m_mac_tx_tready),
    .m_mac_tx_tlast  (m_mac_tx_tlast),
    .m_mac_tx_tuser  (m_mac_tx_tuser),
    .ord_req         (ord_req),
    .cmt_valid       (cmt_valid),
    .cmt_session     (cmt_session),
    .open_valid      (open_valid),
    .open_session    (open_session),
    .done_valid      (done_valid),
    .cur_session_reg (cur_session_reg),
    .cur_kind_reg    (cur_kind_reg),
    .frame_snd_nxt   (frame_snd_nxt),
    .launch_cut      (launch_cut),
    .cur_active_reg  (cur_active_reg),
    .cur_cuttable_reg(cur_cuttable_reg),
    .cur_order       (cur_order),
    .tail_active_reg (tail_active_reg),
    .pop_ready       (pop_ready),
    .s1_valid_reg    (s1_valid_reg),
    .s1_hold_reg     (s1_hold_reg),
    .s1_repeat_reg   (s1_repeat_reg),
    .tr_en           (tr_en),
    .launch          (launch),
    .l_session       (l_session),
    .write_session   (u_state.write_session),
    .write_back      (u_state.write_back)
);
