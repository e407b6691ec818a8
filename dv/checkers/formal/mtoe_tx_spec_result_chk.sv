// Order results and commits, as proved in dv/formal/tx_spec_result.sv
`include "mtoe_defs.vh"

module mtoe_tx_spec_result_chk (
    input logic clk,
    input logic rst,
    input logic s_start_valid,
    input logic s_start_ready,
    input logic order_commit,
    input logic order_abort,
    input logic m_result_valid,
    input logic ord_csum_go,
    input logic cmt_valid
);

  // Order bookkeeping at the ports
  wire start_fire = s_start_valid && s_start_ready;
  logic [1:0] owed;
  logic decided;
  logic abort_first;
  logic committed;
  always_ff @(posedge clk) begin
    if (rst) begin
      owed        <= 2'd0;
      decided     <= 1'b0;
      abort_first <= 1'b0;
      committed   <= 1'b0;
    end else begin
      owed <= owed + 2'(start_fire) - 2'(m_result_valid);
      if (start_fire) begin
        decided     <= order_commit || order_abort;
        abort_first <= order_abort;
        committed   <= cmt_valid;
      end else begin
        if (!decided && (order_commit || order_abort)) begin
          decided     <= 1'b1;
          abort_first <= order_abort;
        end
        if (cmt_valid) committed <= 1'b1;
      end
    end
  end
  wire abort_now = start_fire ? order_abort : (abort_first || (!decided && order_abort));

  // One result per accepted start
  a_result_started :
  assert property (@(posedge clk) disable iff (rst) m_result_valid |-> owed != 2'd0 || start_fire);
  a_start_owed :
  assert property (@(posedge clk) disable iff (rst) start_fire |-> owed == 2'd0 || m_result_valid);
  a_owed_one :
  assert property (@(posedge clk) disable iff (rst) owed <= 2'd1);

  // An abort that comes first leaves no commit
  a_abort_no_commit :
  assert property (@(posedge clk) disable iff (rst) cmt_valid |-> !abort_now && ord_csum_go);
  a_commit_once :
  assert property (@(posedge clk) disable iff (rst) cmt_valid && !start_fire |-> !committed);

endmodule

bind mtoe_tx_spec mtoe_tx_spec_result_chk u_tx_spec_result_chk (
    .clk           (clk),
    .rst           (rst),
    .s_start_valid (s_start_valid),
    .s_start_ready (s_start_ready),
    .order_commit  (order_commit),
    .order_abort   (order_abort),
    .m_result_valid(m_result_valid),
    .ord_csum_go   (ord_csum_go),
    .cmt_valid     (cmt_valid)
);
