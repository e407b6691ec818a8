// Cut rules and the starvation hold, as proved in dv/formal/tx_arb.sv
`include "mtoe_defs.vh"

module mtoe_tx_arb_cut_chk #(
    parameter WAIT_W = 10
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   ord_req,
    input logic                   fs_valid,
    input logic                   fs_ready,
    input logic [`MTOE_STX_W-1:0] fs_kind,
    input logic                   fs_cuttable,
    input logic                   fs_end_valid,
    input logic [`MTOE_STX_W-1:0] fs_end_kind,
    input logic                   fs_end_cut,
    input logic                   arb_hold,
    input logic [     WAIT_W-1:0] wait_count,
    input logic                   waiting
);

  localparam int HOLD_BOUND = `MTOE_STARVE_LIMIT + 1;

  // Cycles a request has waited without a grant
  int starve_count;
  always_ff @(posedge clk) begin
    if (rst || (fs_valid && fs_ready) || !waiting) starve_count <= 0;
    else if (starve_count != HOLD_BOUND) starve_count <= starve_count + 1;
  end

  a_no_order_offer :
  assert property (@(posedge clk) disable iff (rst)
      fs_valid |-> fs_kind != `MTOE_STX_ORDER && !ord_req);
  a_hold_bound :
  assert property (@(posedge clk) disable iff (rst)
      starve_count == HOLD_BOUND |-> arb_hold && !(fs_valid && fs_cuttable));

  // Granted frames not yet ended, oldest first, with their grant cycles and
  // the wait of the cycle after each grant as if it had not happened. A
  // frame stands only if it ends whole, neither cut nor withdrawn.
  longint cycle;
  longint stand_cycle;
  longint idle_cycle;
  longint open_cycle[$];
  int open_base[$];
  int handed;
  // Fast retransmissions, like orders, are not counted
  wire grant_now = fs_valid && fs_ready && fs_kind != `MTOE_STX_RTX_FAST;
  wire end_now = fs_end_valid && fs_end_kind != `MTOE_STX_ORDER &&
      fs_end_kind != `MTOE_STX_RTX_FAST;
  wire cut_now = end_now && fs_end_cut;

  always_ff @(posedge clk) begin
    if (rst) begin
      cycle       <= 0;
      stand_cycle <= -1;
      idle_cycle  <= -1;
      open_cycle.delete();
      open_base.delete();
    end else begin
      cycle <= cycle + 1;
      if (!waiting) idle_cycle <= cycle;
      if (end_now && open_cycle.size() != 0) begin
        if (!cut_now) stand_cycle <= open_cycle[0];
        // a cut or withdrawn frame hands its base to the frame granted after it
        if (cut_now && open_cycle.size() > 1) begin
          handed = open_base[0] + int'(open_cycle[1] - open_cycle[0]);
          open_base[1] = handed > HOLD_BOUND ? HOLD_BOUND : handed;
        end
        void'(open_cycle.pop_front());
        void'(open_base.pop_front());
      end
      if (grant_now) begin
        open_cycle.push_back(cycle);
        open_base.push_back(
            !waiting ? 0 : int'(wait_count) >= HOLD_BOUND ? HOLD_BOUND : int'(wait_count) + 1);
      end
    end
  end

  // Until a frame ends we take it to stand, as the unit does
  longint grant_age;
  longint stand_wait;
  int restored_wait;
  always_comb begin
    grant_age  = cycle - (open_cycle.size() != 0 ? open_cycle[$] : stand_cycle) - 1;
    stand_wait = cycle - (idle_cycle > stand_cycle ? idle_cycle : stand_cycle) - 1;
    if (grant_age > HOLD_BOUND) grant_age = HOLD_BOUND;
    if (stand_wait > HOLD_BOUND) stand_wait = HOLD_BOUND;
    restored_wait = 0;
    if (open_cycle.size() == 1) begin
      restored_wait = open_base[0] + int'(cycle - open_cycle[0]);
      if (restored_wait > HOLD_BOUND) restored_wait = HOLD_BOUND;
    end
  end

  // Frames end in grant order, one end per grant, and at most two are open
  a_frame_end_granted :
  assert property (@(posedge clk) disable iff (rst) end_now |-> open_cycle.size() != 0);
  a_frames_open :
  assert property (@(posedge clk) disable iff (rst) open_cycle.size() <= 2);

  // The wait counts from the last grant that stands, and never passes it
  a_wait_since_grant :
  assert property (@(posedge clk) disable iff (rst) wait_count <= grant_age);
  a_wait_stands :
  assert property (@(posedge clk) disable iff (rst)
      open_cycle.size() == 0 |-> stand_wait <= wait_count);

  // Cutting or withdrawing the only open frame puts back the wait it
  // restarted
  a_wait_put_back :
  assert property (@(posedge clk) disable iff (rst)
      cut_now && open_cycle.size() == 1 && !grant_now |=>
      int'(wait_count) == $past(
      restored_wait
  ));

  // Once every frame has ended, a wait since the last frame sent whole past
  // the limit holds orders and allows no cut
  a_hold_after_cut :
  assert property (@(posedge clk) disable iff (rst)
      open_cycle.size() == 0 && stand_wait == HOLD_BOUND |->
      arb_hold && !(fs_valid && fs_cuttable));

  // Start hold, from an order's frame end while arb_hold stays high
  wire  order_end = fs_end_valid && fs_end_kind == `MTOE_STX_ORDER;
  logic start_hold_reg;
  always_ff @(posedge clk) begin
    if (rst) start_hold_reg <= 1'b0;
    else start_hold_reg <= order_end || (start_hold_reg && arb_hold);
  end
  wire start_hold = (order_end || start_hold_reg) && arb_hold;
  wire fast_offer = fs_valid && fs_kind == `MTOE_STX_RTX_FAST;

  // Frames that end a hold are offered not cuttable, and no others
  a_fast_hold_whole :
  assert property (@(posedge clk) disable iff (rst) fast_offer && start_hold |-> !fs_cuttable);
  a_whole_ends_hold :
  assert property (@(posedge clk) disable iff (rst)
      fs_valid && !fs_cuttable |->
      (arb_hold && grant_age == HOLD_BOUND) || (fast_offer && start_hold));

  // A hold raised by a wait put back after a cut or withdrawal
  c_hold_put_back :
  cover property (@(posedge clk) disable iff (rst)
      fs_valid && !fs_cuttable && !fast_offer && starve_count != HOLD_BOUND);

endmodule

bind mtoe_tx_arb mtoe_tx_arb_cut_chk #(
    .WAIT_W(WAIT_W)
) u_tx_arb_cut_chk (
    .clk         (clk),
    .rst         (rst),
    .ord_req     (ord_req),
    .fs_valid    (fs_valid),
    .fs_ready    (fs_ready),
    .fs_kind     (fs_kind),
    .fs_cuttable (fs_cuttable),
    .fs_end_valid(fs_end_valid),
    .fs_end_kind (fs_end_kind),
    .fs_end_cut  (fs_end_cut),
    .arb_hold    (arb_hold),
    .wait_count  (wait_reg),
    .waiting     (waiting)
);
