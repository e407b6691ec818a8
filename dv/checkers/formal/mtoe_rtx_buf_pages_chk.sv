// Page conservation in the buffer lists, as proved in dv/formal/rtx_buf_pages.sv
`include "mtoe_defs.vh"

module mtoe_rtx_buf_pages_chk #(
    parameter SESSIONS = `MTOE_SESSIONS,
    parameter PAGES    = `MTOE_PAGES,
    parameter PAGE_W   = 10
) (
    input logic                                 clk,
    input logic                                 rst,
    input logic [SESSIONS*`MTOE_PAGE_CNT_W-1:0] buf_pages_used,
    input logic [                     PAGE_W:0] free_len,
    input logic [                          2:0] rsv_count,
    input logic [                     PAGE_W:0] high_water,
    input logic                                 commit_valid,
    input logic [                          2:0] commit_count,
    input logic                                 detach_valid,
    input logic [         `MTOE_PAGE_CNT_W-1:0] detach_count,
    input logic                                 capture_valid,
    input logic                                 commit_linked,
    input logic                                 rsv_ready,
    input logic                                 commit_freed,
    input logic                                 splice,
    input logic [                          2:0] splice_count,
    input logic [         `MTOE_PAGE_CNT_W-1:0] splice_used,
    input logic                                 capture_same,
    input logic                                 commit_same,
    input logic                                 commit_list_empty
);

  localparam CNT_W = `MTOE_PAGE_CNT_W;

  // Pages on a session list, free, reserved, never used or in flight
  int owned;
  int in_flight;
  always_comb begin
    owned = 0;
    for (int s = 0; s < SESSIONS; s++) owned += int'(buf_pages_used[s*CNT_W+:CNT_W]);
    in_flight = (commit_valid ? int'(commit_count) : 0) + (detach_valid ? int'(detach_count) : 0);
  end

  a_pages_conserved :
  assert property (@(posedge clk) disable iff (rst)
      owned + int'(free_len) + int'(rsv_count) + (PAGES - int'(high_water)) + in_flight == PAGES);

  // A commit waiting in the slot is linked or freed before the next capture
  a_slot_free :
  assert property (@(posedge clk) disable iff (rst)
      capture_valid && commit_valid |-> commit_linked);

  // The reservation is never ready while a commit waits in the slot
  a_ready_slot_empty :
  assert property (@(posedge clk) disable iff (rst) rsv_ready |-> !commit_valid);

  // A commit of the reclaimed session, captured or waiting while the splice
  // empties its one-segment list, and later linked to the empty list
  logic meet_pending;
  always_ff @(posedge clk) begin
    if (rst) meet_pending <= 1'b0;
    else if (splice && (capture_same || commit_same) && splice_used == CNT_W'(splice_count))
      meet_pending <= 1'b1;
    else if (commit_linked) meet_pending <= 1'b0;
  end

  c_walk_four :
  cover property (@(posedge clk) disable iff (rst) splice && splice_count == 3'd4);

  c_meet_linked :
  cover property (@(posedge clk) disable iff (rst)
      meet_pending && commit_linked && !commit_freed && commit_list_empty);

endmodule

bind mtoe_rtx_buf_list mtoe_rtx_buf_pages_chk #(
    .SESSIONS(SESSIONS),
    .PAGES   (PAGES),
    .PAGE_W  (PAGE_W)
) u_rtx_buf_pages_chk (
    .clk              (clk),
    .rst              (rst),
    .buf_pages_used   (buf_pages_used),
    .free_len         (free_len_reg),
    .rsv_count        (rsv_count_reg),
    .high_water       (high_water_reg),
    .commit_valid     (commit_valid_reg),
    .commit_count     (commit_count_reg),
    .detach_valid     (detach_valid_reg),
    .detach_count     (detach_count_reg),
    .capture_valid    (capture_valid_reg),
    .commit_linked    (ev_link || ev_commit_free),
    .rsv_ready        (rsv_ready_reg),
    .commit_freed     (ev_commit_free),
    .splice           (ev_splice),
    .splice_count     (sq_count),
    .splice_used      (used_reg[sq_session_reg]),
    .capture_same     (capture_valid_reg && capture_session_reg == sq_session_reg),
    .commit_same      (commit_valid_reg && commit_session_reg == sq_session_reg),
    .commit_list_empty(used_reg[commit_session_reg] == 0)
);
