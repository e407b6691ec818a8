// Session lookup table and answer timing checks
`include "mtoe_defs.vh"

module mtoe_rx_lookup_chk #(
    parameter int SESSIONS = `MTOE_SESSIONS,
    parameter int KEY_W = 96
) (
    input logic                clk,
    input logic                rst,
    input logic                lk_req_valid,
    input logic                lk_res_valid,
    input logic                lk_res_hit,
    input logic                lk_cmd_valid,
    input logic                lk_cmd_done,
    input logic [SESSIONS-1:0] key_valid_reg,
    input logic [   KEY_W-1:0] key_reg      [SESSIONS],
    input logic [SESSIONS-1:0] match_reg
);

  // Answers one cycle after the request. A request seen in a reset cycle
  // is not taken, even after a reset of one cycle.
  answer_after_request :
  assert property (@(posedge clk) disable iff (rst) lk_res_valid == $past(lk_req_valid && !rst));

  done_after_command :
  assert property (@(posedge clk) disable iff (rst) lk_cmd_done == $past(lk_cmd_valid && !rst));

  hit_is_one_entry :
  assert property (@(posedge clk) disable iff (rst) lk_res_hit |-> (lk_res_valid && $onehot(
      match_reg
  )));

  // No key held by two valid entries
  logic duplicate;

  always_comb begin
    duplicate = 1'b0;
    for (int a = 0; a < SESSIONS; a++) begin
      for (int b = a + 1; b < SESSIONS; b++) begin
        if (key_valid_reg[a] && key_valid_reg[b] && key_reg[a] == key_reg[b]) duplicate = 1'b1;
      end
    end
  end

  unique_keys :
  assert property (@(posedge clk) disable iff (rst) !duplicate);

endmodule

bind mtoe_rx_lookup mtoe_rx_lookup_chk #(
    .SESSIONS(SESSIONS),
    .KEY_W   (KEY_W)
) u_rx_lookup_chk (
    .clk          (clk),
    .rst          (rst),
    .lk_req_valid (lk_req_valid),
    .lk_res_valid (lk_res_valid),
    .lk_res_hit   (lk_res_hit),
    .lk_cmd_valid (lk_cmd_valid),
    .lk_cmd_done  (lk_cmd_done),
    .key_valid_reg(key_valid_reg),
    .key_reg      (key_reg),
    .match_reg    (match_reg)
);
