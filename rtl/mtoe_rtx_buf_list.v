// Retransmission buffer page lists
//
// Every page is on exactly one chain: the free list, the reservation, one
// session's list, the commit waiting to be linked or the list of a closed
// session whose segment is still pinned. All link and record RAM traffic
// goes through one sequencer that runs one list operation at a time, so an
// append and a splice of the same session can never interleave. Commits are
// captured into a one-entry slot in the cycle after cmt_valid and linked as
// soon as the running operation ends, and the next order waits for the slot
// to empty because the reservation is not ready meanwhile. A commit
// belongs to the connection that was open when it arrived, so if that
// connection has closed by then its pages go back to the free list. Each
// session's head page and head SEQ sit in a small regfile that the sequencer
// reads one cycle ahead of the operation that needs them.
`include "mtoe_defs.vh"

module mtoe_rtx_buf_list #(
    parameter SESSIONS  = `MTOE_SESSIONS,
    parameter SESSION_W = 5,
    parameter PAGES     = `MTOE_PAGES,
    parameter PAGE_W    = 10
) (
    input wire clk,
    input wire rst,

    // Commit broadcast
    input wire                    cmt_valid,
    input wire [   SESSION_W-1:0] cmt_session,
    input wire [ `MTOE_SEQ_W-1:0] cmt_seq,
    input wire [ `MTOE_LEN_W-1:0] cmt_len,
    input wire [`MTOE_CSUM_W-1:0] cmt_sum,
    input wire [`MTOE_TYPE_W-1:0] cmt_type,

    // Connection events and reclaim
    input wire                            open_valid,
    input wire [           SESSION_W-1:0] open_session,
    input wire                            buf_close_valid,
    input wire [           SESSION_W-1:0] buf_close_session,
    input wire                            reclaim_valid,
    input wire [           SESSION_W-1:0] reclaim_session,
    input wire [SESSIONS*`MTOE_SEQ_W-1:0] tcp_snd_una,

    // Retransmission lookup
    input  wire                    rr_req_valid,
    output wire                    rr_req_ready,
    input  wire [   SESSION_W-1:0] rr_req_session,
    input  wire [ `MTOE_SEQ_W-1:0] rr_req_una,
    output wire                    rr_desc_valid,
    output wire                    rr_desc_found,
    output wire [ `MTOE_SEQ_W-1:0] rr_desc_seq,
    output wire [ `MTOE_LEN_W-1:0] rr_desc_len,
    output wire [`MTOE_CSUM_W-1:0] rr_desc_sum,
    output wire [`MTOE_TYPE_W-1:0] rr_desc_type,
    input  wire                    rr_done,

    // Pages for the payload path
    output wire [`MTOE_SEG_PAGES_MAX*PAGE_W-1:0] rsv_pages,
    output wire                                  rd_start,
    output wire [               `MTOE_LEN_W-1:0] rd_len,
    output wire [`MTOE_SEG_PAGES_MAX*PAGE_W-1:0] rd_pages,
    output wire [       `MTOE_SEG_PAGES_MAX-1:0] rd_page_valid,

    // Published state
    output wire [SESSIONS*`MTOE_PAGE_CNT_W-1:0] buf_pages_used,
    output wire [                     PAGE_W:0] buf_free_pages,
    output wire                                 buf_rsv_ready
);

  localparam SEQ_W = `MTOE_SEQ_W;
  localparam LEN_W = `MTOE_LEN_W;
  localparam SUM_W = `MTOE_CSUM_W;
  localparam TYPE_W = `MTOE_TYPE_W;
  localparam CNT_W = `MTOE_PAGE_CNT_W;
  localparam FREE_W = PAGE_W + 1;
  localparam SEG_PAGES = `MTOE_SEG_PAGES_MAX;
  localparam SEG_W = 3;
  localparam PAGE_SHIFT = 8;

  // Record fields, first page of a segment
  localparam REC_COUNT_W = 2;
  localparam REC_LEN_LSB = 0;
  localparam REC_SUM_LSB = REC_LEN_LSB + LEN_W;
  localparam REC_TYPE_LSB = REC_SUM_LSB + SUM_W;
  localparam REC_COUNT_LSB = REC_TYPE_LSB + TYPE_W;
  localparam REC_W = REC_COUNT_LSB + REC_COUNT_W;

  // Session record: head page and head SEQ
  localparam SREC_W = PAGE_W + SEQ_W;

  // Sequencer states
  localparam SQ_W = 4;
  localparam SQ_IDLE = 4'd0;
  localparam SQ_POP = 4'd1;
  localparam SQ_CHECK = 4'd2;
  localparam SQ_DECIDE = 4'd3;
  localparam SQ_WALK_READ = 4'd4;
  localparam SQ_WALK_DATA = 4'd5;
  localparam SQ_SPLICE = 4'd6;
  localparam SQ_FETCH = 4'd7;
  localparam SQ_CLOSE = 4'd8;

  // Retransmission request states
  localparam RR_W = 2;
  localparam RR_IDLE = 2'd0;
  localparam RR_WAIT = 2'd1;
  localparam RR_STREAM = 2'd2;

  localparam [FREE_W-1:0] PAGES_TOTAL = PAGES;
  localparam [SEG_W-1:0] SEG_FULL = SEG_PAGES;

  // Per-session lists
  reg [PAGE_W-1:0] tail_reg[0:SESSIONS-1];
  reg [CNT_W-1:0] used_reg[0:SESSIONS-1];
  reg [SESSIONS-1:0] open_reg;
  reg [SESSIONS-1:0] open_next;
  reg [SESSIONS-1:0] reclaim_pend_reg;
  reg [SESSIONS-1:0] reclaim_pend_next;
  reg [SESSIONS-1:0] close_pend_reg;
  reg [SESSIONS-1:0] close_pend_next;

  // Free list, high water and reservation
  reg [PAGE_W-1:0] free_head_reg;
  reg [PAGE_W-1:0] free_head_next;
  reg [FREE_W-1:0] free_len_reg;
  reg [FREE_W-1:0] free_len_next;
  reg [FREE_W-1:0] high_water_reg;
  reg [FREE_W-1:0] high_water_next;
  reg [PAGE_W-1:0] rsv_page_reg[0:SEG_PAGES-1];
  reg [PAGE_W-1:0] rsv_page_next[0:SEG_PAGES-1];
  reg [SEG_W-1:0] rsv_count_reg;
  reg [SEG_W-1:0] rsv_count_next;

  // Commit capture and the slot waiting to be linked
  reg capture_valid_reg;
  reg [SESSION_W-1:0] capture_session_reg;
  reg [SEQ_W-1:0] capture_seq_reg;
  reg [LEN_W-1:0] capture_len_reg;
  reg [SUM_W-1:0] capture_sum_reg;
  reg [TYPE_W-1:0] capture_type_reg;
  reg capture_open_reg;
  reg [SEG_W-1:0] capture_count_reg;
  reg commit_valid_reg;
  reg commit_valid_next;
  reg [SESSION_W-1:0] commit_session_reg;
  reg [SEQ_W-1:0] commit_seq_reg;
  reg [REC_W-1:0] commit_rec_reg;
  reg [PAGE_W-1:0] commit_first_reg;
  reg [PAGE_W-1:0] commit_last_reg;
  reg [SEG_W-1:0] commit_count_reg;
  reg commit_killed_reg;
  reg commit_killed_next;

  // Closed list waiting for its pin to drop
  reg detach_valid_reg;
  reg detach_valid_next;
  reg [PAGE_W-1:0] detach_head_reg;
  reg [PAGE_W-1:0] detach_tail_reg;
  reg [CNT_W-1:0] detach_count_reg;

  // Pinned segment and the request in progress
  reg pin_valid_reg;
  reg pin_valid_next;
  reg [SESSIONS-1:0] pin_block_reg;
  reg [RR_W-1:0] rr_state_reg;
  reg [RR_W-1:0] rr_state_next;
  reg [SESSION_W-1:0] rr_session_reg;
  reg [SEQ_W-1:0] rr_una_reg;

  // Sequencer
  reg [SQ_W-1:0] sq_state_reg;
  reg [SQ_W-1:0] sq_state_next;
  reg sq_lookup_reg;
  reg [SESSION_W-1:0] sq_session_reg;
  reg [PAGE_W-1:0] sq_page_reg[0:SEG_PAGES];
  reg [SEG_W-1:0] sq_index_reg;
  reg [SEQ_W-1:0] sq_una_reg;
  reg [SEQ_W-1:0] sq_seq_reg;
  reg [SEQ_W-1:0] sq_dist_reg;
  reg [REC_W-1:0] sq_rec_reg;
  reg sq_beyond_reg;

  // Lookup answer and stream pages
  reg desc_valid_reg;
  reg desc_found_reg;
  reg [SEQ_W-1:0] desc_seq_reg;
  reg [REC_COUNT_LSB-1:0] desc_rec_reg;
  reg rd_start_reg;
  reg [PAGE_W-1:0] rd_page_reg[0:SEG_PAGES-1];
  reg [SEG_PAGES-1:0] rd_page_valid_reg;

  // Pickers and published state
  reg [SESSION_W-1:0] reclaim_pick_reg;
  reg reclaim_any_reg;
  reg [SESSION_W-1:0] reclaim_ptr_reg;
  reg [SESSION_W-1:0] close_pick_reg;
  reg close_any_reg;
  reg [FREE_W-1:0] free_pages_reg;
  reg rsv_ready_reg;

  // RAM ports
  reg link_en;
  reg link_we;
  reg [PAGE_W-1:0] link_addr;
  reg [PAGE_W-1:0] link_wdata;
  wire [PAGE_W-1:0] link_rdata;
  reg rec_en;
  reg rec_we;
  reg [PAGE_W-1:0] rec_addr;
  reg [REC_W-1:0] rec_wdata;
  wire [REC_W-1:0] rec_rdata;
  reg srec_re;
  wire [SREC_W-1:0] srec_rdata;
  wire [PAGE_W-1:0] srec_head = srec_rdata[SEQ_W+:PAGE_W];
  wire [SEQ_W-1:0] srec_seq = srec_rdata[SEQ_W-1:0];

  // Session field writes, one session per cycle
  reg [SESSION_W-1:0] sess_index;
  reg head_we;
  reg [PAGE_W-1:0] head_wdata;
  reg tail_we;
  reg [PAGE_W-1:0] tail_wdata;
  reg [SEQ_W-1:0] seq_wdata;
  reg used_we;
  reg [CNT_W-1:0] used_wdata;

  // Events, watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  reg ev_pop;
  reg ev_high_water;
  reg ev_link;
  reg ev_commit_free;
  reg ev_splice;
  reg ev_close;
  reg ev_detach;
  reg ev_detach_free;
  reg ev_lookup;
  reg [PAGE_W-1:0] rsv_add_page;
  reg rsv_add;

  integer i;
  integer j;
  integer k;

  wire lookup_found = (sq_state_reg == SQ_DECIDE) && sq_lookup_reg && sq_beyond_reg;

  // Commit length in pages, at least one
  wire cmt_partial = (cmt_len[PAGE_SHIFT-1:0] != {PAGE_SHIFT{1'b0}}) || (cmt_len == {LEN_W{1'b0}});
  wire [SEG_W-1:0] cmt_count = cmt_len[LEN_W-1:PAGE_SHIFT] + {{(SEG_W - 1) {1'b0}}, cmt_partial};

  always @(posedge clk) begin
    if (rst) begin
      capture_valid_reg <= 1'b0;
    end else begin
      capture_valid_reg <= cmt_valid;
    end
    capture_session_reg <= cmt_session;
    capture_seq_reg <= cmt_seq;
    capture_len_reg <= cmt_len;
    capture_sum_reg <= cmt_sum;
    capture_type_reg <= cmt_type;
    capture_open_reg    <= open_reg[cmt_session] &&
        !(buf_close_valid && (buf_close_session == cmt_session));
    capture_count_reg <= cmt_count;
  end

  // Selected session views
  wire [SESSION_W-1:0] commit_s = commit_session_reg;
  wire [SESSION_W-1:0] rr_s = rr_session_reg;
  wire [SESSION_W-1:0] close_s = close_pick_reg;
  wire [SESSION_W-1:0] reclaim_s = reclaim_pick_reg;
  wire [SESSION_W-1:0] sq_s = sq_session_reg;

  wire [SEG_W-1:0] sq_count = {1'b0, sq_rec_reg[REC_COUNT_LSB+:REC_COUNT_W]} + 1'b1;
  wire [LEN_W-1:0] sq_len = sq_rec_reg[REC_LEN_LSB+:LEN_W];
  wire [LEN_W-1:0] rdata_len = rec_rdata[REC_LEN_LSB+:LEN_W];
  wire [SEQ_W-1:0] rdata_left = sq_dist_reg - {{(SEQ_W - LEN_W) {1'b0}}, rdata_len};

  // The pin is the head of its session until the list is closed and detached
  wire [SESSIONS-1:0] pin_block = pin_block_reg;

  wire [FREE_W-1:0] never_used = PAGES_TOTAL - high_water_reg;
  wire pages_left = (free_len_reg != {FREE_W{1'b0}}) || (never_used != {FREE_W{1'b0}});

  // Operation eligibility in the idle sequencer
  wire close_ok = close_pend_reg[close_s] && close_any_reg;
  wire go_detach_free = detach_valid_reg && !pin_valid_reg;
  wire go_commit_close = commit_valid_reg && close_pend_reg[commit_s];
  wire go_commit = commit_valid_reg && !close_pend_reg[commit_s];
  wire go_lookup = (rr_state_reg == RR_WAIT) && !reclaim_pend_reg[rr_s] && !close_pend_reg[rr_s] &&
      !detach_valid_reg && !capture_valid_reg;
  wire go_refill = (rsv_count_reg != SEG_FULL) && pages_left && !capture_valid_reg;
  wire go_reclaim_rr = (rr_state_reg == RR_WAIT) && reclaim_pend_reg[rr_s] && !pin_block[rr_s];
  wire go_reclaim = reclaim_any_reg && reclaim_pend_reg[reclaim_s] && !pin_block[reclaim_s];

  // One operation per idle cycle, in this order
  wire pick_detach_free = go_detach_free;
  wire pick_close = !pick_detach_free && (go_commit_close || (!go_commit && close_ok));
  wire pick_commit = !pick_detach_free && !go_commit_close && go_commit;
  wire pick_lookup = !pick_detach_free && !pick_close && !pick_commit && go_lookup;
  wire pick_refill = !pick_detach_free && !pick_close && !pick_commit && !pick_lookup && go_refill;
  wire pick_reclaim = !pick_detach_free && !pick_close && !pick_commit && !pick_lookup &&
      !pick_refill && (go_reclaim_rr || go_reclaim);
  wire [SESSION_W-1:0] reclaim_target = go_reclaim_rr ? rr_s : reclaim_s;
  wire [SESSION_W-1:0] idle_target = pick_close ? (go_commit_close ? commit_s : close_s) :
      pick_commit ? commit_s : pick_lookup ? rr_s : reclaim_target;
  wire [SEQ_W-1:0] idle_una = pick_lookup ? rr_una_reg : tcp_snd_una[reclaim_target*SEQ_W+:SEQ_W];

  // Sequencer and list updates
  always @* begin
    sq_state_next      = sq_state_reg;
    open_next          = open_reg;
    reclaim_pend_next  = reclaim_pend_reg;
    close_pend_next    = close_pend_reg;
    free_head_next     = free_head_reg;
    free_len_next      = free_len_reg;
    high_water_next    = high_water_reg;
    rsv_count_next     = rsv_count_reg;
    commit_valid_next  = commit_valid_reg;
    commit_killed_next = commit_killed_reg;
    detach_valid_next  = detach_valid_reg;
    pin_valid_next     = pin_valid_reg;
    rr_state_next      = rr_state_reg;
    j                  = 0;
    for (i = 0; i < SEG_PAGES; i = i + 1) begin
      rsv_page_next[i] = rsv_page_reg[i];
    end

    link_en        = 1'b0;
    link_we        = 1'b0;
    link_addr      = free_head_reg;
    link_wdata     = free_head_reg;
    rec_en         = 1'b0;
    rec_we         = 1'b0;
    rec_addr       = commit_first_reg;
    rec_wdata      = commit_rec_reg;
    srec_re        = 1'b0;

    sess_index     = sq_s;
    head_we        = 1'b0;
    head_wdata     = sq_page_reg[0];
    tail_we        = 1'b0;
    tail_wdata     = commit_last_reg;
    seq_wdata      = commit_seq_reg;
    used_we        = 1'b0;
    used_wdata     = used_reg[sq_s];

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
    rsv_add_page   = high_water_reg[PAGE_W-1:0];

    case (sq_state_reg)
      SQ_IDLE: begin
        if (pick_detach_free) begin
          // closed list whose pin has dropped
          ev_detach_free    = 1'b1;
          link_en           = 1'b1;
          link_we           = 1'b1;
          link_addr         = detach_tail_reg;
          link_wdata        = free_head_reg;
          free_head_next    = detach_head_reg;
          free_len_next     = free_len_reg + {{(FREE_W - CNT_W) {1'b0}}, detach_count_reg};
          detach_valid_next = 1'b0;
        end else if (pick_close) begin
          srec_re       = 1'b1;
          sq_state_next = SQ_CLOSE;
        end else if (pick_commit) begin
          commit_valid_next = 1'b0;
          sess_index        = commit_s;
          if (!commit_killed_reg) begin
            // append one segment
            ev_link    = 1'b1;
            rec_en     = 1'b1;
            rec_we     = 1'b1;
            tail_we    = 1'b1;
            used_we    = 1'b1;
            used_wdata = used_reg[commit_s] + {{(CNT_W - SEG_W) {1'b0}}, commit_count_reg};
            if (used_reg[commit_s] == {CNT_W{1'b0}}) begin
              head_we    = 1'b1;
              head_wdata = commit_first_reg;
            end else begin
              link_en    = 1'b1;
              link_we    = 1'b1;
              link_addr  = tail_reg[commit_s];
              link_wdata = commit_first_reg;
            end
          end else begin
            // session closed under the commit
            ev_commit_free = 1'b1;
            link_en        = 1'b1;
            link_we        = 1'b1;
            link_addr      = commit_last_reg;
            link_wdata     = free_head_reg;
            free_head_next = commit_first_reg;
            free_len_next  = free_len_reg + {{(FREE_W - SEG_W) {1'b0}}, commit_count_reg};
          end
        end else if (pick_lookup) begin
          if (used_reg[rr_s] == {CNT_W{1'b0}}) begin
            ev_lookup     = 1'b1;
            rr_state_next = RR_IDLE;
          end else begin
            srec_re       = 1'b1;
            sq_state_next = SQ_FETCH;
          end
        end else if (pick_refill) begin
          if (free_len_reg != {FREE_W{1'b0}}) begin
            link_en       = 1'b1;
            link_addr     = free_head_reg;
            sq_state_next = SQ_POP;
          end else begin
            // never-used page
            ev_high_water   = 1'b1;
            rsv_add         = 1'b1;
            high_water_next = high_water_reg + 1'b1;
          end
        end else if (pick_reclaim) begin
          sess_index                    = reclaim_target;
          reclaim_pend_next[sess_index] = 1'b0;
          if (used_reg[sess_index] != {CNT_W{1'b0}}) begin
            srec_re       = 1'b1;
            sq_state_next = SQ_FETCH;
          end
        end
      end

      SQ_POP: begin
        // hold while a capture shifts the reservation
        if (!capture_valid_reg) begin
          ev_pop         = 1'b1;
          rsv_add        = 1'b1;
          rsv_add_page   = free_head_reg;
          free_head_next = link_rdata;
          free_len_next  = free_len_reg - 1'b1;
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
        ev_close                = 1'b1;
        close_pend_next[sq_s]   = 1'b0;
        reclaim_pend_next[sq_s] = 1'b0;
        used_we                 = 1'b1;
        used_wdata              = {CNT_W{1'b0}};
        if (used_reg[sq_s] != {CNT_W{1'b0}}) begin
          if (pin_block[sq_s]) begin
            ev_detach         = 1'b1;
            detach_valid_next = 1'b1;
          end else begin
            link_en        = 1'b1;
            link_we        = 1'b1;
            link_addr      = tail_reg[sq_s];
            link_wdata     = free_head_reg;
            free_head_next = srec_head;
            free_len_next  = free_len_reg + {{(FREE_W - CNT_W) {1'b0}}, used_reg[sq_s]};
          end
        end
        sq_state_next = SQ_IDLE;
      end

      SQ_CHECK: begin
        sq_state_next = SQ_DECIDE;
      end

      SQ_DECIDE: begin
        if (sq_lookup_reg) begin
          ev_lookup = 1'b1;
          if (sq_beyond_reg) begin
            pin_valid_next = 1'b1;
            rr_state_next  = RR_STREAM;
            sq_state_next  = (sq_count > 3'd2) ? SQ_WALK_READ : SQ_IDLE;
          end else begin
            rr_state_next = RR_IDLE;
            sq_state_next = SQ_IDLE;
          end
        end else if (sq_beyond_reg) begin
          sq_state_next = SQ_IDLE;
        end else begin
          sq_state_next = (sq_count == 3'd1) ? SQ_SPLICE : SQ_WALK_READ;
        end
      end

      SQ_WALK_READ: begin
        link_en       = 1'b1;
        link_addr     = sq_page_reg[sq_index_reg];
        sq_state_next = SQ_WALK_DATA;
      end

      SQ_WALK_DATA: begin
        if (sq_lookup_reg) begin
          sq_state_next = (sq_index_reg + 3'd2 == sq_count) ? SQ_IDLE : SQ_WALK_READ;
        end else begin
          sq_state_next = (sq_index_reg + 3'd1 == sq_count) ? SQ_SPLICE : SQ_WALK_READ;
        end
      end

      SQ_SPLICE: begin
        // acknowledged head segment onto the free list
        ev_splice               = 1'b1;
        link_en                 = 1'b1;
        link_we                 = 1'b1;
        link_addr               = sq_page_reg[sq_count-1'b1];
        link_wdata              = free_head_reg;
        free_head_next          = sq_page_reg[0];
        free_len_next           = free_len_reg + {{(FREE_W - SEG_W) {1'b0}}, sq_count};
        head_we                 = 1'b1;
        head_wdata              = sq_page_reg[sq_count];
        seq_wdata               = sq_seq_reg + {{(SEQ_W - LEN_W) {1'b0}}, sq_len};
        used_we                 = 1'b1;
        used_wdata              = used_reg[sq_s] - {{(CNT_W - SEG_W) {1'b0}}, sq_count};
        reclaim_pend_next[sq_s] = 1'b1;
        sq_state_next           = SQ_IDLE;
      end

      default: begin
        sq_state_next = SQ_IDLE;
      end
    endcase

    // reservation: a capture and an append never share a cycle
    if (capture_valid_reg) begin
      for (j = 1; j <= SEG_PAGES; j = j + 1) begin
        if (capture_count_reg == j[SEG_W-1:0]) begin
          for (i = 0; i + j < SEG_PAGES; i = i + 1) begin
            rsv_page_next[i] = rsv_page_reg[i+j];
          end
        end
      end
      rsv_count_next = (rsv_count_reg > capture_count_reg) ? rsv_count_reg - capture_count_reg :
          {SEG_W{1'b0}};
    end else if (rsv_add) begin
      rsv_page_next[rsv_count_reg[1:0]] = rsv_add_page;
      rsv_count_next = rsv_count_reg + 1'b1;
      if (rsv_count_reg != {SEG_W{1'b0}}) begin
        link_en    = 1'b1;
        link_we    = 1'b1;
        link_addr  = rsv_page_reg[rsv_count_reg[1:0]-1'b1];
        link_wdata = rsv_add_page;
      end
    end

    // commit slot
    if (capture_valid_reg) begin
      commit_valid_next = 1'b1;
      commit_killed_next = !capture_open_reg ||
          (buf_close_valid && (buf_close_session == capture_session_reg));
    end else if (commit_valid_reg && buf_close_valid && (buf_close_session == commit_session_reg)) begin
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
    if (rr_done && (rr_state_reg == RR_STREAM)) begin
      rr_state_next  = RR_IDLE;
      pin_valid_next = 1'b0;
    end
  end

  // Sequencer registers
  always @(posedge clk) begin
    if (rst) begin
      sq_state_reg      <= SQ_IDLE;
      open_reg          <= {SESSIONS{1'b0}};
      reclaim_pend_reg  <= {SESSIONS{1'b0}};
      close_pend_reg    <= {SESSIONS{1'b0}};
      free_len_reg      <= {FREE_W{1'b0}};
      high_water_reg    <= {FREE_W{1'b0}};
      rsv_count_reg     <= {SEG_W{1'b0}};
      commit_valid_reg  <= 1'b0;
      detach_valid_reg  <= 1'b0;
      pin_valid_reg     <= 1'b0;
      pin_block_reg     <= {SESSIONS{1'b0}};
      rr_state_reg      <= RR_IDLE;
      desc_valid_reg    <= 1'b0;
      rd_start_reg      <= 1'b0;
      rd_page_valid_reg <= {SEG_PAGES{1'b0}};
      for (i = 0; i < SESSIONS; i = i + 1) begin
        used_reg[i] <= {CNT_W{1'b0}};
      end
    end else begin
      sq_state_reg     <= sq_state_next;
      open_reg         <= open_next;
      reclaim_pend_reg <= reclaim_pend_next;
      close_pend_reg   <= close_pend_next;
      free_len_reg     <= free_len_next;
      high_water_reg   <= high_water_next;
      rsv_count_reg    <= rsv_count_next;
      commit_valid_reg <= commit_valid_next;
      detach_valid_reg <= detach_valid_next;
      pin_valid_reg    <= pin_valid_next;
      if (lookup_found) begin
        pin_block_reg <= {{(SESSIONS - 1) {1'b0}}, 1'b1} << rr_s;
      end else if (ev_detach || !pin_valid_next) begin
        pin_block_reg <= {SESSIONS{1'b0}};
      end
      rr_state_reg   <= rr_state_next;
      desc_valid_reg <= ev_lookup;
      rd_start_reg   <= lookup_found;
      if (used_we) begin
        used_reg[sess_index] <= used_wdata;
      end
      if (lookup_found) begin
        rd_page_valid_reg <= (sq_count > 3'd1) ? 4'b0011 : 4'b0001;
      end else if ((sq_state_reg == SQ_WALK_DATA) && sq_lookup_reg) begin
        rd_page_valid_reg[sq_index_reg[1:0]+1'b1] <= 1'b1;
      end
    end
  end

  // Datapath registers
  always @(posedge clk) begin
    free_head_reg <= free_head_next;
    for (i = 0; i < SEG_PAGES; i = i + 1) begin
      rsv_page_reg[i] <= rsv_page_next[i];
    end
    if (tail_we) begin
      tail_reg[sess_index] <= tail_wdata;
    end

    // commit slot contents
    if (capture_valid_reg) begin
      commit_session_reg <= capture_session_reg;
      commit_seq_reg <= capture_seq_reg;
      commit_rec_reg <= {
        capture_count_reg[REC_COUNT_W-1:0] - 1'b1,
        capture_type_reg,
        capture_sum_reg,
        capture_len_reg
      };
      commit_first_reg <= rsv_page_reg[0];
      commit_last_reg <= rsv_page_reg[capture_count_reg[1:0]-1'b1];
      commit_count_reg <= capture_count_reg;
    end
    commit_killed_reg <= commit_killed_next;

    // closed list
    if (ev_detach) begin
      detach_head_reg  <= srec_head;
      detach_tail_reg  <= tail_reg[sess_index];
      detach_count_reg <= used_reg[sess_index];
    end

    // request and pin
    if (rr_req_valid && rr_req_ready) begin
      rr_session_reg <= rr_req_session;
      rr_una_reg     <= rr_req_una;
    end

    // segment read
    if (sq_state_reg == SQ_IDLE) begin
      sq_lookup_reg  <= pick_lookup;
      sq_session_reg <= idle_target;
      sq_una_reg     <= idle_una;
      sq_index_reg   <= 3'd1;
    end
    if (sq_state_reg == SQ_FETCH) begin
      sq_page_reg[0] <= srec_head;
      sq_seq_reg     <= srec_seq;
      sq_dist_reg    <= sq_una_reg - srec_seq;
    end
    if (sq_state_reg == SQ_CHECK) begin
      sq_rec_reg     <= rec_rdata;
      sq_page_reg[1] <= link_rdata;
      sq_beyond_reg  <= rdata_left[SEQ_W-1];
    end
    if (sq_state_reg == SQ_WALK_DATA) begin
      sq_page_reg[sq_index_reg+1'b1] <= link_rdata;
      sq_index_reg                   <= sq_index_reg + 1'b1;
    end

    // lookup answer
    if (ev_lookup) begin
      desc_found_reg <= pin_valid_next && !pin_valid_reg;
      desc_seq_reg   <= sq_seq_reg;
      desc_rec_reg   <= sq_rec_reg[REC_COUNT_LSB-1:0];
    end
    if (lookup_found) begin
      rd_page_reg[0] <= sq_page_reg[0];
      rd_page_reg[1] <= sq_page_reg[1];
    end else if ((sq_state_reg == SQ_WALK_DATA) && sq_lookup_reg) begin
      rd_page_reg[sq_index_reg[1:0]+1'b1] <= link_rdata;
    end
  end

  // Round-robin reclaim pick and fixed-order close pick, one cycle ahead
  reg [SESSION_W-1:0] reclaim_upper;
  reg reclaim_upper_found;
  reg [SESSION_W-1:0] reclaim_lower;
  reg reclaim_found;
  reg [SESSION_W-1:0] close_first;
  reg close_found;
  wire [SESSIONS-1:0] reclaim_request = reclaim_pend_reg & ~pin_block;

  always @* begin
    reclaim_upper       = {SESSION_W{1'b0}};
    reclaim_upper_found = 1'b0;
    reclaim_lower       = {SESSION_W{1'b0}};
    reclaim_found       = 1'b0;
    close_first         = {SESSION_W{1'b0}};
    close_found         = 1'b0;
    for (k = SESSIONS - 1; k >= 0; k = k - 1) begin
      if (reclaim_request[k] && (k[SESSION_W-1:0] >= reclaim_ptr_reg)) begin
        reclaim_upper       = k[SESSION_W-1:0];
        reclaim_upper_found = 1'b1;
      end
      if (reclaim_request[k]) begin
        reclaim_lower = k[SESSION_W-1:0];
        reclaim_found = 1'b1;
      end
      if (close_pend_reg[k]) begin
        close_first = k[SESSION_W-1:0];
        close_found = 1'b1;
      end
    end
  end
  wire [SESSION_W-1:0] reclaim_choice = reclaim_upper_found ? reclaim_upper : reclaim_lower;

  always @(posedge clk) begin
    if (rst) begin
      reclaim_any_reg <= 1'b0;
      reclaim_ptr_reg <= {SESSION_W{1'b0}};
      close_any_reg   <= 1'b0;
      free_pages_reg  <= {FREE_W{1'b0}};
      rsv_ready_reg   <= 1'b0;
    end else begin
      reclaim_any_reg <= reclaim_found;
      close_any_reg   <= close_found;
      if (ev_splice || ((sq_state_reg == SQ_DECIDE) && !sq_lookup_reg)) begin
        reclaim_ptr_reg <= (sq_s == SESSIONS[SESSION_W-1:0] - 1'b1) ? {SESSION_W{1'b0}} :
            sq_s + 1'b1;
      end
      free_pages_reg <= {{(FREE_W - SEG_W) {1'b0}}, rsv_count_reg} + free_len_reg + never_used;
      // An empty pool keeps the reservation ready, so we also hold it while
      // the slot is full. The next commit cannot then be captured before the
      // waiting one is linked, however long the sequencer keeps it waiting.
      rsv_ready_reg  <= ((rsv_count_reg == SEG_FULL) || !pages_left) && !commit_valid_next;
    end
    reclaim_pick_reg <= reclaim_choice;
    close_pick_reg   <= close_first;
  end

  // Session records. Head and head SEQ are always written together, and a
  // write never meets a read of the same session because both come from the
  // one sequencer in different operations.
  mtoe_ram_1r1w #(
      .WIDTH (SREC_W),
      .DEPTH (SESSIONS),
      .ADDR_W(SESSION_W),
      .MACRO (`MTOE_MACRO_RF_32X46)
  ) u_session_ram (
      .clk  (clk),
      .re   (srec_re),
      .raddr(idle_target),
      .rdata(srec_rdata),
      .we   (head_we),
      .waddr(sess_index),
      .wdata({head_wdata, seq_wdata})
  );

  // Link and record macros
  mtoe_ram_sp #(
      .WIDTH (PAGE_W),
      .DEPTH (PAGES),
      .ADDR_W(PAGE_W),
      .MACRO (`MTOE_MACRO_RAM_2048X39)
  ) u_link_ram (
      .clk  (clk),
      .en   (link_en),
      .we   (link_we),
      .addr (link_addr),
      .wdata(link_wdata),
      .rdata(link_rdata)
  );

  mtoe_ram_sp #(
      .WIDTH (REC_W),
      .DEPTH (PAGES),
      .ADDR_W(PAGE_W),
      .MACRO (`MTOE_MACRO_RAM_2048X39)
  ) u_record_ram (
      .clk  (clk),
      .en   (rec_en),
      .we   (rec_we),
      .addr (rec_addr),
      .wdata(rec_wdata),
      .rdata(rec_rdata)
  );

  // Outputs
  genvar g;
  generate
    for (g = 0; g < SESSIONS; g = g + 1) begin : g_used
      assign buf_pages_used[g*CNT_W+:CNT_W] = used_reg[g];
    end
    for (g = 0; g < SEG_PAGES; g = g + 1) begin : g_pages
      assign rsv_pages[g*PAGE_W+:PAGE_W] = rsv_page_reg[g];
      assign rd_pages[g*PAGE_W+:PAGE_W]  = rd_page_reg[g];
    end
  endgenerate

  assign rr_req_ready   = (rr_state_reg == RR_IDLE) && !rst;
  assign rr_desc_valid  = desc_valid_reg;
  assign rr_desc_found  = desc_found_reg;
  assign rr_desc_seq    = desc_seq_reg;
  assign rr_desc_len    = desc_rec_reg[REC_LEN_LSB+:LEN_W];
  assign rr_desc_sum    = desc_rec_reg[REC_SUM_LSB+:SUM_W];
  assign rr_desc_type   = desc_rec_reg[REC_TYPE_LSB+:TYPE_W];
  assign rd_start       = rd_start_reg;
  assign rd_len         = desc_rec_reg[REC_LEN_LSB+:LEN_W];
  assign rd_page_valid  = rd_page_valid_reg;
  assign buf_free_pages = free_pages_reg;
  assign buf_rsv_ready  = rsv_ready_reg;

endmodule
