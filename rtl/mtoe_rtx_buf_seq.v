// Retransmission buffer sequencer rules
//
// This is the combinational half of the list sequencer in mtoe_rtx_buf_list.
// In an idle cycle it picks one operation in a fixed order, and in the other
// states it steps the running one. It gives the next list state, the link,
// record and head regfile controls and the session field writes, and the
// registers they load stay in mtoe_rtx_buf_list.
`include "mtoe_defs.vh"

module mtoe_rtx_buf_seq #(
    parameter SESSIONS  = `MTOE_SESSIONS,
    parameter SESSION_W = 5,
    parameter PAGE_W    = 10
) (
    // Connection events, reclaim and retransmission requests
    input wire                 open_valid,
    input wire [SESSION_W-1:0] open_session,
    input wire                 buf_close_valid,
    input wire [SESSION_W-1:0] buf_close_session,
    input wire                 reclaim_valid,
    input wire [SESSION_W-1:0] reclaim_session,
    input wire                 rr_req_valid,
    input wire                 rr_req_ready,
    input wire [SESSION_W-1:0] rr_req_session,

    // Sequencer and request state
    input wire [                               3:0] sq_state,
    input wire                                      sq_lookup,
    input wire [                     SESSION_W-1:0] sq_session,
    input wire [                               2:0] sq_index,
    input wire [                               2:0] sq_count,
    input wire [                   `MTOE_SEQ_W-1:0] sq_seq,
    input wire [                   `MTOE_LEN_W-1:0] sq_len,
    input wire                                      sq_beyond,
    input wire [(`MTOE_SEG_PAGES_MAX+1)*PAGE_W-1:0] sq_pages,
    input wire [                               1:0] rr_state,
    input wire [                     SESSION_W-1:0] rr_session,
    input wire                                      detach_pinned,
    input wire [                      SESSIONS-1:0] pin_block,

    // Session lists
    input wire [SESSIONS-1:0] is_open,
    input wire [SESSIONS-1:0] reclaim_pend,
    input wire [SESSIONS-1:0] close_pend,
    input wire [SESSIONS*`MTOE_PAGE_CNT_W-1:0] buf_pages_used,
    input wire [SESSIONS*PAGE_W-1:0] tails,

    // Pickers
    input wire                 reclaim_any,
    input wire [SESSION_W-1:0] reclaim_pick,
    input wire                 close_any,
    input wire [SESSION_W-1:0] close_pick,

    // Free list and reservation
    input wire [                    PAGE_W-1:0] free_head,
    input wire [                      PAGE_W:0] free_len,
    input wire [                      PAGE_W:0] high_water,
    input wire                                  pages_left,
    input wire [                           2:0] rsv_count,
    input wire [`MTOE_SEG_PAGES_MAX*PAGE_W-1:0] rsv_pages,

    // Commit capture and slot
    input wire                                             capture_valid,
    input wire [                            SESSION_W-1:0] capture_session,
    input wire                                             capture_open,
    input wire [                                      2:0] capture_count,
    input wire                                             commit_valid,
    input wire [                            SESSION_W-1:0] commit_session,
    input wire [                          `MTOE_SEQ_W-1:0] commit_seq,
    input wire [`MTOE_LEN_W+`MTOE_CSUM_W+`MTOE_TYPE_W+1:0] commit_rec,
    input wire [                               PAGE_W-1:0] commit_first,
    input wire [                               PAGE_W-1:0] commit_last,
    input wire [                                      2:0] commit_count,
    input wire                                             commit_killed,

    // Closed list waiting for its pin to drop
    input wire                        detach_valid,
    input wire [          PAGE_W-1:0] detach_head,
    input wire [          PAGE_W-1:0] detach_tail,
    input wire [`MTOE_PAGE_CNT_W-1:0] detach_count,

    // RAM read data
    input wire [PAGE_W-1:0] link_rdata,
    input wire [PAGE_W-1:0] srec_head,

    // Idle pick
    output wire                 pick_lookup,
    output wire [SESSION_W-1:0] idle_target,
    output wire [SESSION_W-1:0] reclaim_target,

    // Next state
    output reg  [                           3:0] sq_state_next,
    output reg  [                           1:0] rr_state_next,
    output reg  [                  SESSIONS-1:0] open_next,
    output reg  [                  SESSIONS-1:0] reclaim_pend_next,
    output reg  [                  SESSIONS-1:0] close_pend_next,
    output reg  [                    PAGE_W-1:0] free_head_next,
    output reg  [                      PAGE_W:0] free_len_next,
    output reg  [                      PAGE_W:0] high_water_next,
    output reg  [                           2:0] rsv_count_next,
    output wire [`MTOE_SEG_PAGES_MAX*PAGE_W-1:0] rsv_pages_next,
    output reg                                   commit_valid_next,
    output reg                                   commit_killed_next,
    output reg                                   detach_valid_next,

    // RAM ports
    output reg                                             link_en,
    output reg                                             link_we,
    output reg [                               PAGE_W-1:0] link_addr,
    output reg [                               PAGE_W-1:0] link_wdata,
    output reg                                             rec_en,
    output reg                                             rec_we,
    output reg [                               PAGE_W-1:0] rec_addr,
    output reg [`MTOE_LEN_W+`MTOE_CSUM_W+`MTOE_TYPE_W+1:0] rec_wdata,
    output reg                                             srec_re,

    // Session field writes
    output reg [       SESSION_W-1:0] sess_index,
    output reg                        head_we,
    output reg [          PAGE_W-1:0] head_wdata,
    output reg                        tail_we,
    output reg [          PAGE_W-1:0] tail_wdata,
    output reg [     `MTOE_SEQ_W-1:0] seq_wdata,
    output reg                        used_we,
    output reg [`MTOE_PAGE_CNT_W-1:0] used_wdata,

    // Events
    output reg              ev_pop,
    output reg              ev_high_water,
    output reg              ev_link,
    output reg              ev_commit_free,
    output reg              ev_splice,
    output reg              ev_close,
    output reg              ev_detach,
    output reg              ev_detach_free,
    output reg              ev_lookup,
    output reg              rsv_add,
    output reg [PAGE_W-1:0] rsv_add_page
);

  localparam SEQ_W = `MTOE_SEQ_W;
  localparam LEN_W = `MTOE_LEN_W;
  localparam CNT_W = `MTOE_PAGE_CNT_W;
  localparam FREE_W = PAGE_W + 1;
  localparam SEG_PAGES = `MTOE_SEG_PAGES_MAX;
  localparam SEG_W = 3;

  // Sequencer and request states. mtoe_rtx_buf_list decodes some of them
  // and keeps its own copy of those codes.
  localparam SQ_IDLE = 4'd0;
  localparam SQ_POP = 4'd1;
  localparam SQ_CHECK = 4'd2;
  localparam SQ_DECIDE = 4'd3;
  localparam SQ_WALK_READ = 4'd4;
  localparam SQ_WALK_DATA = 4'd5;
  localparam SQ_SPLICE = 4'd6;
  localparam SQ_FETCH = 4'd7;
  localparam SQ_CLOSE = 4'd8;
  localparam RR_IDLE = 2'd0;
  localparam RR_WAIT = 2'd1;

  localparam [SEG_W-1:0] SEG_FULL = SEG_PAGES;

  integer i;
  integer j;

  // Lists and pages by index
  wire [CNT_W-1:0] used[0:SESSIONS-1];
  wire [PAGE_W-1:0] tail[0:SESSIONS-1];
  wire [PAGE_W-1:0] sq_page[0:SEG_PAGES];
  wire [PAGE_W-1:0] rsv_page[0:SEG_PAGES-1];
  reg [PAGE_W-1:0] rsv_page_next[0:SEG_PAGES-1];

  genvar g;
  generate
    for (g = 0; g < SESSIONS; g = g + 1) begin : g_session
      assign used[g] = buf_pages_used[g*CNT_W+:CNT_W];
      assign tail[g] = tails[g*PAGE_W+:PAGE_W];
    end
    for (g = 0; g <= SEG_PAGES; g = g + 1) begin : g_walk
      assign sq_page[g] = sq_pages[g*PAGE_W+:PAGE_W];
    end
    for (g = 0; g < SEG_PAGES; g = g + 1) begin : g_reserve
      assign rsv_page[g] = rsv_pages[g*PAGE_W+:PAGE_W];
      assign rsv_pages_next[g*PAGE_W+:PAGE_W] = rsv_page_next[g];
    end
  endgenerate

  // Operation eligibility in the idle sequencer
  // One detached list at a time, so a second pinned close waits for it
  wire close_ok = close_pend[close_pick] && close_any && !(detach_valid && pin_block[close_pick]);
  wire go_detach_free = detach_valid && !detach_pinned;
  wire go_commit_close = commit_valid && close_pend[commit_session] &&
      !(detach_valid && pin_block[commit_session]);
  wire go_commit = commit_valid && !close_pend[commit_session];
  wire go_lookup = (rr_state == RR_WAIT) && !reclaim_pend[rr_session] && !close_pend[rr_session] &&
      !detach_valid && !capture_valid;
  wire go_refill = (rsv_count != SEG_FULL) && pages_left && !capture_valid;
  wire go_reclaim_rr = (rr_state == RR_WAIT) && reclaim_pend[rr_session] && !pin_block[rr_session];
  wire go_reclaim = reclaim_any && reclaim_pend[reclaim_pick] && !pin_block[reclaim_pick];

  // One operation per idle cycle, in this order
  wire pick_detach_free = go_detach_free;
  wire pick_close = !pick_detach_free && (go_commit_close || (!go_commit && close_ok));
  wire pick_commit = !pick_detach_free && !go_commit_close && go_commit;
  assign pick_lookup = !pick_detach_free && !pick_close && !pick_commit && go_lookup;
  wire pick_refill = !pick_detach_free && !pick_close && !pick_commit && !pick_lookup && go_refill;
  wire pick_reclaim = !pick_detach_free && !pick_close && !pick_commit && !pick_lookup &&
      !pick_refill && (go_reclaim_rr || go_reclaim);
  assign reclaim_target = go_reclaim_rr ? rr_session : reclaim_pick;
  assign idle_target = pick_close ? (go_commit_close ? commit_session : close_pick) :
      pick_commit ? commit_session : pick_lookup ? rr_session : reclaim_target;

  // Sequencer and list updates
  always @* begin
    sq_state_next      = sq_state;
    open_next          = is_open;
    reclaim_pend_next  = reclaim_pend;
    close_pend_next    = close_pend;
    free_head_next     = free_head;
    free_len_next      = free_len;
    high_water_next    = high_water;
    rsv_count_next     = rsv_count;
    commit_valid_next  = commit_valid;
    commit_killed_next = commit_killed;
    detach_valid_next  = detach_valid;
    rr_state_next      = rr_state;
    j                  = 0;
    for (i = 0; i < SEG_PAGES; i = i + 1) begin
      rsv_page_next[i] = rsv_page[i];
    end

    link_en        = 1'b0;
    link_we        = 1'b0;
    link_addr      = free_head;
    link_wdata     = free_head;
    rec_en         = 1'b0;
    rec_we         = 1'b0;
    rec_addr       = commit_first;
    rec_wdata      = commit_rec;
    srec_re        = 1'b0;

    sess_index     = sq_session;
    head_we        = 1'b0;
    head_wdata     = sq_page[0];
    tail_we        = 1'b0;
    tail_wdata     = commit_last;
    seq_wdata      = commit_seq;
    used_we        = 1'b0;
    used_wdata     = used[sq_session];

    ev_pop         = 1'b0;
    ev_high_water  = 1'b0;
    ev_link        = 1'b0;
    ev_commit_free = 1'b0;
    ev_splice      = 1'b0;
    ev_close       = 1'b0;
    ev_detach      = 1'b0;
    ev_detach_free = 1'b0;
    ev_lookup      = 1'b0;
    rsv_add        = 1'b0;
    rsv_add_page   = high_water[PAGE_W-1:0];

    case (sq_state)
      SQ_IDLE: begin
        if (pick_detach_free) begin
          // closed list whose pin has dropped
          ev_detach_free    = 1'b1;
          link_en           = 1'b1;
          link_we           = 1'b1;
          link_addr         = detach_tail;
          link_wdata        = free_head;
          free_head_next    = detach_head;
          free_len_next     = free_len + {{(FREE_W - CNT_W) {1'b0}}, detach_count};
          detach_valid_next = 1'b0;
        end else if (pick_close) begin
          srec_re       = 1'b1;
          sq_state_next = SQ_CLOSE;
        end else if (pick_commit) begin
          commit_valid_next = 1'b0;
          sess_index        = commit_session;
          if (!commit_killed) begin
            // append one segment
            ev_link    = 1'b1;
            rec_en     = 1'b1;
            rec_we     = 1'b1;
            tail_we    = 1'b1;
            used_we    = 1'b1;
            used_wdata = used[commit_session] + {{(CNT_W - SEG_W) {1'b0}}, commit_count};
            if (used[commit_session] == {CNT_W{1'b0}}) begin
              head_we    = 1'b1;
              head_wdata = commit_first;
            end else begin
              link_en    = 1'b1;
              link_we    = 1'b1;
              link_addr  = tail[commit_session];
              link_wdata = commit_first;
            end
          end else begin
            // session closed under the commit
            ev_commit_free = 1'b1;
            link_en        = 1'b1;
            link_we        = 1'b1;
            link_addr      = commit_last;
            link_wdata     = free_head;
            free_head_next = commit_first;
            free_len_next  = free_len + {{(FREE_W - SEG_W) {1'b0}}, commit_count};
          end
        end else if (pick_lookup) begin
          if (used[rr_session] == {CNT_W{1'b0}}) begin
            ev_lookup     = 1'b1;
            rr_state_next = RR_IDLE;
          end else begin
            srec_re       = 1'b1;
            sq_state_next = SQ_FETCH;
          end
        end else if (pick_refill) begin
          if (free_len != {FREE_W{1'b0}}) begin
            link_en       = 1'b1;
            link_addr     = free_head;
            sq_state_next = SQ_POP;
          end else begin
            // never-used page
            ev_high_water   = 1'b1;
            rsv_add         = 1'b1;
            high_water_next = high_water + 1'b1;
          end
        end else if (pick_reclaim) begin
          sess_index                    = reclaim_target;
          reclaim_pend_next[sess_index] = 1'b0;
          if (used[sess_index] != {CNT_W{1'b0}}) begin
            srec_re       = 1'b1;
            sq_state_next = SQ_FETCH;
          end
        end
      end

      SQ_POP: begin
        // hold while a capture shifts the reservation
        if (!capture_valid) begin
          ev_pop         = 1'b1;
          rsv_add        = 1'b1;
          rsv_add_page   = free_head;
          free_head_next = link_rdata;
          free_len_next  = free_len - 1'b1;
          sq_state_next  = SQ_IDLE;
        end
      end

      SQ_FETCH: begin
        rec_en        = 1'b1;
        rec_addr      = srec_head;
        link_en       = 1'b1;
        link_addr     = srec_head;
        sq_state_next = SQ_CHECK;
      end

      SQ_CLOSE: begin
        // whole list back to the free list, or held while its head is pinned
        ev_close                      = 1'b1;
        close_pend_next[sq_session]   = 1'b0;
        reclaim_pend_next[sq_session] = 1'b0;
        used_we                       = 1'b1;
        used_wdata                    = {CNT_W{1'b0}};
        if (used[sq_session] != {CNT_W{1'b0}}) begin
          if (pin_block[sq_session]) begin
            ev_detach         = 1'b1;
            detach_valid_next = 1'b1;
          end else begin
            link_en        = 1'b1;
            link_we        = 1'b1;
            link_addr      = tail[sq_session];
            link_wdata     = free_head;
            free_head_next = srec_head;
            free_len_next  = free_len + {{(FREE_W - CNT_W) {1'b0}}, used[sq_session]};
          end
        end
        sq_state_next = SQ_IDLE;
      end

      SQ_CHECK: begin
        sq_state_next = SQ_DECIDE;
      end

      SQ_DECIDE: begin
        if (sq_lookup) begin
          ev_lookup = 1'b1;
          if (sq_beyond) begin
            rr_state_next = RR_IDLE;
            sq_state_next = (sq_count > 3'd2) ? SQ_WALK_READ : SQ_IDLE;
          end else begin
            rr_state_next = RR_IDLE;
            sq_state_next = SQ_IDLE;
          end
        end else if (sq_beyond) begin
          sq_state_next = SQ_IDLE;
        end else begin
          sq_state_next = (sq_count == 3'd1) ? SQ_SPLICE : SQ_WALK_READ;
        end
      end

      SQ_WALK_READ: begin
        link_en       = 1'b1;
        link_addr     = sq_page[sq_index];
        sq_state_next = SQ_WALK_DATA;
      end

      SQ_WALK_DATA: begin
        if (sq_lookup) begin
          sq_state_next = (sq_index + 3'd2 == sq_count) ? SQ_IDLE : SQ_WALK_READ;
        end else begin
          sq_state_next = (sq_index + 3'd1 == sq_count) ? SQ_SPLICE : SQ_WALK_READ;
        end
      end

      SQ_SPLICE: begin
        // acknowledged head segment onto the free list
        ev_splice                     = 1'b1;
        link_en                       = 1'b1;
        link_we                       = 1'b1;
        link_addr                     = sq_page[sq_count-1'b1];
        link_wdata                    = free_head;
        free_head_next                = sq_page[0];
        free_len_next                 = free_len + {{(FREE_W - SEG_W) {1'b0}}, sq_count};
        head_we                       = 1'b1;
        head_wdata                    = sq_page[sq_count];
        seq_wdata                     = sq_seq + {{(SEQ_W - LEN_W) {1'b0}}, sq_len};
        used_we                       = 1'b1;
        used_wdata                    = used[sq_session] - {{(CNT_W - SEG_W) {1'b0}}, sq_count};
        reclaim_pend_next[sq_session] = 1'b1;
        sq_state_next                 = SQ_IDLE;
      end

      default: begin
        sq_state_next = SQ_IDLE;
      end
    endcase

    // reservation: a capture and an append never share a cycle
    if (capture_valid) begin
      for (j = 1; j <= SEG_PAGES; j = j + 1) begin
        if (capture_count == j[SEG_W-1:0]) begin
          for (i = 0; i + j < SEG_PAGES; i = i + 1) begin
            rsv_page_next[i] = rsv_page[i+j];
          end
        end
      end
      rsv_count_next = (rsv_count > capture_count) ? rsv_count - capture_count : {SEG_W{1'b0}};
    end else if (rsv_add) begin
      rsv_page_next[rsv_count[1:0]] = rsv_add_page;
      rsv_count_next = rsv_count + 1'b1;
      if (rsv_count != {SEG_W{1'b0}}) begin
        link_en    = 1'b1;
        link_we    = 1'b1;
        link_addr  = rsv_page[rsv_count[1:0]-1'b1];
        link_wdata = rsv_add_page;
      end
    end

    // commit slot
    if (capture_valid) begin
      commit_valid_next = 1'b1;
      commit_killed_next = !capture_open ||
          (buf_close_valid && (buf_close_session == capture_session));
    end else if (commit_valid && buf_close_valid && (buf_close_session == commit_session)) begin
      commit_killed_next = 1'b1;
    end

    // connection events
    if (open_valid) begin
      open_next[open_session] = 1'b1;
    end
    if (buf_close_valid) begin
      open_next[buf_close_session]       = 1'b0;
      close_pend_next[buf_close_session] = 1'b1;
    end
    if (reclaim_valid) begin
      reclaim_pend_next[reclaim_session] = 1'b1;
    end

    // retransmission request
    if (rr_req_valid && rr_req_ready) begin
      rr_state_next                     = RR_WAIT;
      reclaim_pend_next[rr_req_session] = 1'b1;
    end
  end

endmodule
