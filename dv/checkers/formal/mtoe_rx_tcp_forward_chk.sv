// Session word forwarding, as proved in dv/formal/rx_tcp_forward.sv
`include "mtoe_defs.vh"

module mtoe_rx_tcp_forward_chk #(
    parameter SESSIONS  = `MTOE_SESSIONS,
    parameter SESSION_W = 5,
    parameter WORD_W    = 11 * `MTOE_SEQ_W + `MTOE_MSS_W + 2 * `MTOE_WSCALE_W + 8
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 w_valid,
    input logic [SESSION_W-1:0] w_session,
    input logic [   WORD_W-1:0] w_word,
    input logic                 f_valid,
    input logic [SESSION_W-1:0] f_session,
    input logic [   WORD_W-1:0] f_word
);

  // Last word written for every session
  logic [SESSIONS-1:0] written;
  logic [  WORD_W-1:0] shadow  [SESSIONS];
  always_ff @(posedge clk) begin
    if (rst) begin
      written <= '0;
    end else if (w_valid) begin
      written[w_session] <= 1'b1;
      shadow[w_session]  <= w_word;
    end
  end

  wire write_same = w_valid && w_session == f_session;
  wire [WORD_W-1:0] expected = write_same ? w_word : shadow[f_session];

  a_forward_word :
  assert property (@(posedge clk) disable iff (rst)
      f_valid && (written[f_session] || write_same) |-> f_word == expected);

endmodule

bind mtoe_rx_tcp mtoe_rx_tcp_forward_chk #(
    .SESSIONS (SESSIONS),
    .SESSION_W(SESSION_W)
) u_rx_tcp_forward_chk (
    .clk      (clk),
    .rst      (rst),
    .w_valid  (w_valid_reg),
    .w_session(w_session_reg),
    .w_word   (w_word_reg),
    .f_valid  (f_valid_reg),
    .f_session(f_session),
    .f_word   (f_word_raw)
);
