// The shipped UDP flop updates at once under Verilator, so we model it like the flow's dff.v
`timescale 1ns / 10ps
module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D, CLK;

  always @(posedge CLK) begin
    Q <= D;
  end
endmodule
