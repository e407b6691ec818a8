// Retransmission buffer checker: shadow page ownership, list shape and handshakes
`include "mtoe_defs.vh"

module mtoe_rtx_buf_chk #(
    parameter SESSIONS  = `MTOE_SESSIONS,
    parameter SESSION_W = 5,
    parameter PAGES     = `MTOE_PAGES,
    parameter PAGE_W    = 10
) (
    input wire clk,
    input wire rst,

    // unit ports
    input wire                                 cmt_valid,
    input wire                                 bw_valid,
    input wire                                 bw_last,
    input wire                                 rr_req_valid,
    input wire                                 rr_req_ready,
    input wire [                SESSION_W-1:0] rr_req_session,
    input wire [              `MTOE_SEQ_W-1:0] rr_req_una,
    input wire                                 rr_desc_valid,
    input wire                                 rr_desc_found,
    input wire                                 rr_data_valid,
    input wire                                 rr_data_ready,
    input wire [             `MTOE_DATA_W-1:0] rr_data,
    input wire                                 rr_done,
    input wire                                 rr_drop,
    input wire [SESSIONS*`MTOE_PAGE_CNT_W-1:0] buf_pages_used,
    input wire [                     PAGE_W:0] buf_free_pages,
    input wire                                 buf_rsv_ready,

    // list internals
    input wire                                  ev_pop,
    input wire                                  ev_high_water,
    input wire                                  ev_link,
    input wire                                  ev_commit_free,
    input wire                                  ev_splice,
    input wire                                  ev_close,
    input wire                                  ev_detach,
    input wire                                  ev_detach_free,
    input wire                                  capture_valid,
    input wire [                           2:0] capture_count,
    input wire [                           2:0] rsv_count,
    input wire [`MTOE_SEG_PAGES_MAX*PAGE_W-1:0] rsv_pages,
    input wire [                    PAGE_W-1:0] free_head,
    input wire [                    PAGE_W-1:0] free_head_next,
    input wire [                      PAGE_W:0] high_water,
    input wire                                  commit_valid,
    input wire [                 SESSION_W-1:0] commit_session,
    input wire [                 SESSION_W-1:0] sess_index,
    input wire [                 SESSION_W-1:0] sq_session,
    input wire [                           2:0] sq_count,
    input wire [                    PAGE_W-1:0] sq_page0,
    input wire [                    PAGE_W-1:0] sq_page1,
    input wire [                    PAGE_W-1:0] sq_page2,
    input wire [                    PAGE_W-1:0] sq_page3,
    input wire                                  head_we,
    input wire [                    PAGE_W-1:0] head_wdata,
    input wire                                  tail_we,
    input wire [                    PAGE_W-1:0] tail_wdata,
    input wire                                  detach_valid,
    input wire                                  rd_start,
    input wire [`MTOE_SEG_PAGES_MAX*PAGE_W-1:0] rd_pages,
    input wire                                  srec_re,
    input wire [                 SESSION_W-1:0] srec_raddr,
    input wire [        PAGE_W+`MTOE_SEQ_W-1:0] srec_rdata,
    input wire [               `MTOE_SEQ_W-1:0] seq_wdata
);

  localparam CNT_W = `MTOE_PAGE_CNT_W;
  localparam SEG_PAGES = `MTOE_SEG_PAGES_MAX;
  localparam int OWN_NEVER = -1;
  localparam int OWN_FREE = SESSIONS;
  localparam int OWN_RSV = SESSIONS + 1;
  localparam int OWN_COMMIT = SESSIONS + 2;
  localparam int OWN_DETACH = SESSIONS + 3;

  int owner[PAGES];
  int free_q[$];
  int rsv_q[$];
  int commit_q[$];
  int detach_q[$];
  int session_q[SESSIONS][$];
  // Pinned heads, the streamed one first
  int pin_q[$];
  int free_count_prev;
  bit rsv_full_prev;
  int page;
  int s;
  int chain[$];
  bit own_error;
  bit size_error;
  logic [SESSION_W-1:0] rr_session_hold;
  logic rr_busy;
  logic rr_streaming;

  function automatic int sq_page(input int k);
    case (k)
      0: return int'(sq_page0);
      1: return int'(sq_page1);
      2: return int'(sq_page2);
      default: return int'(sq_page3);
    endcase
  endfunction

  // move one page between owners after checking its current owner
  function automatic void move_page(input int page, input int from, input int to,
                                    input string what);
    if (owner[page] != from) begin
      $error("rtx_buf_chk: %s page %0d owned by %0d, expected %0d", what, page, owner[page], from);
      own_error = 1'b1;
    end
    owner[page] = to;
  endfunction

  // chain pushed at the front of the free list, first page first
  function automatic void free_chain(input int pages[$], input int from, input string what);
    for (int k = pages.size() - 1; k >= 0; k--) begin
      move_page(pages[k], from, OWN_FREE, what);
      free_q.push_front(pages[k]);
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      foreach (owner[p]) owner[p] = OWN_NEVER;
      free_q.delete();
      rsv_q.delete();
      commit_q.delete();
      detach_q.delete();
      foreach (session_q[s]) session_q[s].delete();
      pin_q.delete();
      free_count_prev = 0;
      rsv_full_prev = 1'b0;
      own_error = 1'b0;
      size_error = 1'b0;
    end else begin
      // published counts against the shadow
      for (int t = 0; t < SESSIONS; t++) begin
        if (int'(buf_pages_used[t*CNT_W+:CNT_W]) != session_q[t].size()) begin
          $error("rtx_buf_chk: session %0d pages_used %0d, list holds %0d", t,
                 buf_pages_used[t*CNT_W+:CNT_W], session_q[t].size());
          size_error = 1'b1;
        end
      end
      if (buf_rsv_ready != rsv_full_prev) begin
        $error("rtx_buf_chk: buf_rsv_ready %0d, expected %0d", buf_rsv_ready, rsv_full_prev);
        size_error = 1'b1;
      end
      if (int'(buf_free_pages) != free_count_prev) begin
        $error("rtx_buf_chk: buf_free_pages %0d, expected %0d", buf_free_pages, free_count_prev);
        size_error = 1'b1;
      end
      if (int'(rsv_count) != rsv_q.size()) begin
        $error("rtx_buf_chk: reservation count %0d, shadow %0d", rsv_count, rsv_q.size());
        own_error = 1'b1;
      end
      for (int k = 0; k < rsv_q.size() && k < SEG_PAGES; k++) begin
        if (int'(rsv_pages[k*PAGE_W+:PAGE_W]) != rsv_q[k]) begin
          $error("rtx_buf_chk: reservation slot %0d holds %0d, shadow %0d", k,
                 rsv_pages[k*PAGE_W+:PAGE_W], rsv_q[k]);
          own_error = 1'b1;
        end
      end
      if (free_q.size() > 0 && int'(free_head) != free_q[0]) begin
        $error("rtx_buf_chk: free head %0d, shadow %0d", free_head, free_q[0]);
        own_error = 1'b1;
      end

      // published values follow the state at this edge by one cycle
      free_count_prev = free_q.size() + rsv_q.size() + (PAGES - int'(high_water));
      rsv_full_prev = (rsv_q.size() == SEG_PAGES) ||
          (free_q.size() + (PAGES - int'(high_water)) == 0);

      // sequencer events
      if (ev_pop) begin
        page = free_q.pop_front();
        move_page(page, OWN_FREE, OWN_RSV, "pop");
        rsv_q.push_back(page);
        if (free_q.size() > 0 && int'(free_head_next) != free_q[0]) begin
          $error("rtx_buf_chk: pop of %0d leaves head %0d, shadow %0d", page, free_head_next,
                 free_q[0]);
          own_error = 1'b1;
        end
      end
      if (ev_high_water) begin
        move_page(int'(high_water), OWN_NEVER, OWN_RSV, "high water");
        rsv_q.push_back(int'(high_water));
      end
      if (ev_link) begin
        s = int'(commit_session);
        if (session_q[s].size() == 0 && !(head_we && int'(head_wdata) == commit_q[0])) begin
          $error("rtx_buf_chk: append to empty session %0d does not set head", s);
          own_error = 1'b1;
        end
        if (!(tail_we && int'(tail_wdata) == commit_q[$])) begin
          $error("rtx_buf_chk: append to session %0d sets tail %0d, expected %0d", s, tail_wdata,
                 commit_q[$]);
          own_error = 1'b1;
        end
        foreach (commit_q[k]) begin
          move_page(commit_q[k], OWN_COMMIT, s, "append");
          session_q[s].push_back(commit_q[k]);
        end
        commit_q.delete();
      end
      if (ev_commit_free) begin
        free_chain(commit_q, OWN_COMMIT, "closed commit");
        commit_q.delete();
      end
      if (ev_splice) begin
        s = int'(sq_session);
        chain.delete();
        if (session_q[s].size() < int'(sq_count)) begin
          $error("rtx_buf_chk: splice of %0d pages from session %0d holding %0d", sq_count, s,
                 session_q[s].size());
          own_error = 1'b1;
        end else begin
          for (int k = 0; k < int'(sq_count); k++) begin
            if (sq_page(k) != session_q[s][k]) begin
              $error("rtx_buf_chk: splice page %0d is %0d, list has %0d", k, sq_page(k),
                     session_q[s][k]);
              own_error = 1'b1;
            end
            if (session_q[s][k] inside {pin_q}) begin
              $error("rtx_buf_chk: splice of pinned page %0d", session_q[s][k]);
              own_error = 1'b1;
            end
            chain.push_back(session_q[s][k]);
          end
          repeat (int'(sq_count)) void'(session_q[s].pop_front());
          free_chain(chain, s, "splice");
          if (session_q[s].size() > 0 && !(head_we && int'(head_wdata) == session_q[s][0])) begin
            $error("rtx_buf_chk: splice leaves head %0d, list has %0d", head_wdata,
                   session_q[s][0]);
            own_error = 1'b1;
          end
        end
      end
      if (ev_close) begin
        s = int'(sess_index);
        if (ev_detach) begin
          if (detach_valid) begin
            $error("rtx_buf_chk: second detached list while one waits");
            own_error = 1'b1;
          end
          foreach (session_q[s][k]) begin
            move_page(session_q[s][k], s, OWN_DETACH, "detach");
            detach_q.push_back(session_q[s][k]);
          end
        end else begin
          foreach (session_q[s][k]) begin
            if (session_q[s][k] inside {pin_q}) begin
              $error("rtx_buf_chk: close frees pinned page %0d", session_q[s][k]);
              own_error = 1'b1;
            end
          end
          free_chain(session_q[s], s, "close");
        end
        session_q[s].delete();
      end
      if (ev_detach_free) begin
        foreach (detach_q[k]) begin
          if (detach_q[k] inside {pin_q}) begin
            $error("rtx_buf_chk: detached list freed while its page %0d is pinned", detach_q[k]);
            own_error = 1'b1;
          end
        end
        free_chain(detach_q, OWN_DETACH, "detached list");
        detach_q.delete();
      end

      // commit capture
      if (capture_valid) begin
        if (commit_q.size() != 0) begin
          $error("rtx_buf_chk: commit captured while the previous one is unlinked");
          own_error = 1'b1;
        end
        if (ev_pop || ev_high_water) begin
          $error("rtx_buf_chk: reservation grows in a capture cycle");
          own_error = 1'b1;
        end
        if (int'(capture_count) > rsv_q.size()) begin
          $error("rtx_buf_chk: commit of %0d pages with %0d reserved", capture_count, rsv_q.size());
          own_error = 1'b1;
        end else begin
          commit_q.delete();
          repeat (int'(capture_count)) begin
            page = rsv_q.pop_front();
            move_page(page, OWN_RSV, OWN_COMMIT, "capture");
            commit_q.push_back(page);
          end
        end
      end

      // no start while a commit waits in the slot
      if (commit_q.size() != 0) rsv_full_prev = 1'b0;

      // pin
      if (rr_desc_valid && rr_desc_found) begin
        if (session_q[int'(rr_session_hold)].size() == 0) begin
          $error("rtx_buf_chk: segment found in empty session %0d", rr_session_hold);
          own_error = 1'b1;
        end else begin
          pin_q.push_back(session_q[int'(rr_session_hold)][0]);
        end
      end
      if (rd_start) begin
        if (pin_q.size() == 0 || int'(rd_pages[PAGE_W-1:0]) != pin_q[0]) begin
          $error("rtx_buf_chk: streamed page %0d is not the older pinned head",
                 rd_pages[PAGE_W-1:0]);
          own_error = 1'b1;
        end
      end
      if (rr_drop) begin
        if (pin_q.size() != 2) begin
          $error("rtx_buf_chk: rr_drop with %0d pins", pin_q.size());
          own_error = 1'b1;
        end else begin
          void'(pin_q.pop_back());
        end
      end
      if (rr_done && pin_q.size() > 0) void'(pin_q.pop_front());

      for (int t = 0; t < SESSIONS; t++) begin
        if (session_q[t].size() >= (1 << CNT_W)) begin
          $error("rtx_buf_chk: session %0d holds %0d pages", t, session_q[t].size());
          size_error = 1'b1;
        end
      end
    end
  end

  // request being served
  int pins;

  always @(posedge clk) begin
    if (rst) begin
      rr_busy <= 1'b0;
      pins <= 0;
    end else begin
      if (rr_desc_valid) rr_busy <= 1'b0;
      if (rr_req_valid && rr_req_ready) begin
        rr_busy <= 1'b1;
        rr_session_hold <= rr_req_session;
      end
      pins <= pins + ((rr_desc_valid && rr_desc_found) ? 1 : 0) - (rr_done ? 1 : 0) -
          (rr_drop ? 1 : 0);
    end
  end

  assign rr_streaming = (pins > 0);

  // ownership and sizes
  a_single_owner :
  assert property (@(posedge clk) disable iff (rst) !own_error);
  a_pages_used :
  assert property (@(posedge clk) disable iff (rst) !size_error);

  // requester holds its request
  a_rr_req_stable :
  assert property (@(posedge clk) disable iff (rst) rr_req_valid && !rr_req_ready |=>
      rr_req_valid && $stable(
      rr_req_session
  ) && $stable(
      rr_req_una
  ));
  a_rr_req_one :
  assert property (@(posedge clk) disable iff (rst) ((rr_busy && !rr_desc_valid) || pins >= 2) |->
      !rr_req_ready);
  a_rr_desc_once :
  assert property (@(posedge clk) disable iff (rst) rr_desc_valid |-> rr_busy && pins < 2);
  a_rr_data_found :
  assert property (@(posedge clk) disable iff (rst) rr_data_valid |-> rr_streaming);
  a_rr_data_stable :
  assert property (@(posedge clk) disable iff (rst) rr_data_valid && !rr_data_ready && !rr_done |=>
      rr_data_valid && $stable(
      rr_data
  ));
  a_rr_done_stream :
  assert property (@(posedge clk) disable iff (rst) rr_done |-> rr_streaming);
  a_rr_drop_second :
  assert property (@(posedge clk) disable iff (rst) rr_drop |-> pins == 2);

  // payload stream only inside a commit
  logic bw_open;
  always @(posedge clk) begin
    if (rst) bw_open <= 1'b0;
    else if (cmt_valid) bw_open <= 1'b1;
    else if (bw_valid && bw_last) bw_open <= 1'b0;
  end
  a_bw_open :
  assert property (@(posedge clk) disable iff (rst) bw_valid |-> bw_open && !cmt_valid);

  // The session record regfile would return the old word to a read that
  // meets a write of the same session
  a_srec_no_collision :
  assert property (@(posedge clk) disable iff (rst)
    !(srec_re && head_we && srec_raddr == sess_index));

  // Session word shadow
  logic [PAGE_W+`MTOE_SEQ_W-1:0] srec_shadow[SESSIONS];
  logic [SESSIONS-1:0] srec_known;
  logic srec_use;
  logic [SESSION_W-1:0] srec_use_session;

  always @(posedge clk) begin
    if (rst) begin
      srec_known <= '0;
      srec_use   <= 1'b0;
    end else begin
      srec_use         <= srec_re;
      srec_use_session <= srec_raddr;
      if (head_we) begin
        srec_shadow[sess_index] <= {head_wdata, seq_wdata};
        srec_known[sess_index]  <= 1'b1;
      end
    end
  end

  // The word used in the cycle after its read must include every write made
  // up to the read, or a splice starts again from a head already freed
  a_srec_fresh :
  assert property (@(posedge clk) disable iff (rst)
    srec_use && srec_known[srec_use_session] |-> srec_rdata == srec_shadow[srec_use_session]);
endmodule

bind mtoe_rtx_buf mtoe_rtx_buf_chk #(
    .SESSIONS (SESSIONS),
    .SESSION_W(SESSION_W),
    .PAGES    (PAGES),
    .PAGE_W   (PAGE_W)
) u_rtx_buf_chk (
    .clk           (clk),
    .rst           (rst),
    .cmt_valid     (cmt_valid),
    .bw_valid      (bw_valid),
    .bw_last       (bw_last),
    .rr_req_valid  (rr_req_valid),
    .rr_req_ready  (rr_req_ready),
    .rr_req_session(rr_req_session),
    .rr_req_una    (rr_req_una),
    .rr_desc_valid (rr_desc_valid),
    .rr_desc_found (rr_desc_found),
    .rr_data_valid (rr_data_valid),
    .rr_data_ready (rr_data_ready),
    .rr_data       (rr_data),
    .rr_done       (rr_done),
    .rr_drop       (rr_drop),
    .buf_pages_used(buf_pages_used),
    .buf_free_pages(buf_free_pages),
    .buf_rsv_ready (buf_rsv_ready),
    .ev_pop        (u_list.ev_pop),
    .ev_high_water (u_list.ev_high_water),
    .ev_link       (u_list.ev_link),
    .ev_commit_free(u_list.ev_commit_free),
    .ev_splice     (u_list.ev_splice),
    .ev_close      (u_list.ev_close),
    .ev_detach     (u_list.ev_detach),
    .ev_detach_free(u_list.ev_detach_free),
    .capture_valid (u_list.capture_valid_reg),
    .capture_count (u_list.capture_count_reg),
    .rsv_count     (u_list.rsv_count_reg),
    .rsv_pages     (u_list.rsv_pages),
    .free_head     (u_list.free_head_reg),
    .free_head_next(u_list.free_head_next),
    .high_water    (u_list.high_water_reg),
    .commit_valid  (u_list.commit_valid_reg),
    .commit_session(u_list.commit_session_reg),
    .sess_index    (u_list.sess_index),
    .sq_session    (u_list.sq_session_reg),
    .sq_count      (u_list.sq_count),
    .sq_page0      (u_list.sq_page_reg[0]),
    .sq_page1      (u_list.sq_page_reg[1]),
    .sq_page2      (u_list.sq_page_reg[2]),
    .sq_page3      (u_list.sq_page_reg[3]),
    .head_we       (u_list.head_we),
    .head_wdata    (u_list.head_wdata),
    .tail_we       (u_list.tail_we),
    .tail_wdata    (u_list.tail_wdata),
    .detach_valid  (u_list.detach_valid_reg),
    .rd_start      (u_list.rd_start),
    .rd_pages      (u_list.rd_pages),
    .srec_re       (u_list.srec_re),
    .srec_raddr    (u_list.idle_target),
    .srec_rdata    (u_list.srec_rdata),
    .seq_wdata     (u_list.seq_wdata)
);
