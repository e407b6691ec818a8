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
// reads one cycle ahead of the operation that needs them. The sequencer's
// next-state rules are in mtoe_rtx_buf_seq, and its registers are here.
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
    input  wire                    rr_drop,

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

  // Sequencer and request states that the registers here decode. The
  // transitions and the full set of codes are in mtoe_rtx_buf_seq.
  localparam SQ_W = 4;
  localparam SQ_IDLE = 4'd0;
  localparam SQ_CHECK = 4'd2;
  localparam SQ_DECIDE = 4'd3;
  localparam SQ_WALK_DATA = 4'd5;
  localparam SQ_FETCH = 4'd7;
  localparam RR_W = 2;
  localparam RR_IDLE = 2'd0;

  localparam [FREE_W-1:0] PAGES_TOTAL = PAGES;
  localparam [SEG_W-1:0] SEG_FULL = SEG_PAGES;

  // Per-session lists
  reg [PAGE_W-1:0] tail_reg[0:SESSIONS-1];
  reg [CNT_W-1:0] used_reg[0:SESSIONS-1];
  reg [SESSIONS-1:0] open_reg;
  wire [SESSIONS-1:0] open_next;
  reg [SESSIONS-1:0] reclaim_pend_reg;
  wire [SESSIONS-1:0] reclaim_pend_next;
  reg [SESSIONS-1:0] close_pend_reg;
  wire [SESSIONS-1:0] close_pend_next;

  // Free list, high water and reservation
  reg [PAGE_W-1:0] free_head_reg;
  wire [PAGE_W-1:0] free_head_next;
  reg [FREE_W-1:0] free_len_reg;
  wire [FREE_W-1:0] free_len_next;
  reg [FREE_W-1:0] high_water_reg;
  wire [FREE_W-1:0] high_water_next;
  reg [PAGE_W-1:0] rsv_page_reg[0:SEG_PAGES-1];
  wire [SEG_PAGES*PAGE_W-1:0] rsv_pages_next;
  reg [SEG_W-1:0] rsv_count_reg;
  wire [SEG_W-1:0] rsv_count_next;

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
  wire commit_valid_next;
  reg [SESSION_W-1:0] commit_session_reg;
  reg [SEQ_W-1:0] commit_seq_reg;
  reg [REC_W-1:0] commit_rec_reg;
  reg [PAGE_W-1:0] commit_first_reg;
  reg [PAGE_W-1:0] commit_last_reg;
  reg [SEG_W-1:0] commit_count_reg;
  reg commit_killed_reg;
  wire commit_killed_next;

  // Closed list waiting for its pin to drop
  reg detach_valid_reg;
  wire detach_valid_next;
  reg [PAGE_W-1:0] detach_head_reg;
  reg [PAGE_W-1:0] detach_tail_reg;
  reg [CNT_W-1:0] detach_count_reg;

  // Request in progress
  reg [RR_W-1:0] rr_state_reg;
  wire [RR_W-1:0] rr_state_next;
  reg [SESSION_W-1:0] rr_session_reg;
  reg [SEQ_W-1:0] rr_una_reg;

  // Sequencer
  reg [SQ_W-1:0] sq_state_reg;
  wire [SQ_W-1:0] sq_state_next;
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

  // Two pinned segments, the streamed one (front) and one read behind it.
  // rr_done releases the front and rr_drop the other.
  reg [1:0] slot_valid_reg;
  reg front_reg;
  reg walk_slot_reg;
  reg detach_slot_reg;
  reg [SESSIONS-1:0] slot_block_reg[0:1];
  reg [LEN_W-1:0] slot_len_reg[0:1];
  reg [PAGE_W-1:0] slot_page_reg[0:1][0:SEG_PAGES-1];
  reg [SEG_PAGES-1:0] slot_page_valid_reg[0:1];

  // Pickers and published state
  reg [SESSION_W-1:0] reclaim_pick_reg;
  reg reclaim_any_reg;
  reg [SESSION_W-1:0] reclaim_ptr_reg;
  reg [SESSION_W-1:0] close_pick_reg;
  reg close_any_reg;
  reg [FREE_W-1:0] free_pages_reg;
  reg rsv_ready_reg;

  // RAM ports
  wire link_en;
  wire link_we;
  wire [PAGE_W-1:0] link_addr;
  wire [PAGE_W-1:0] link_wdata;
  wire [PAGE_W-1:0] link_rdata;
  wire rec_en;
  wire rec_we;
  wire [PAGE_W-1:0] rec_addr;
  wire [REC_W-1:0] rec_wdata;
  wire [REC_W-1:0] rec_rdata;
  wire srec_re;
  wire [SREC_W-1:0] srec_rdata;
  wire [PAGE_W-1:0] srec_head = srec_rdata[SEQ_W+:PAGE_W];
  wire [SEQ_W-1:0] srec_seq = srec_rdata[SEQ_W-1:0];

  // Session field writes, one session per cycle
  wire [SESSION_W-1:0] sess_index;
  wire head_we;
  wire [PAGE_W-1:0] head_wdata;
  wire tail_we;
  wire [PAGE_W-1:0] tail_wdata;
  wire [SEQ_W-1:0] seq_wdata;
  wire used_we;
  wire [CNT_W-1:0] used_wdata;

  // Events, watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire ev_pop;
  wire ev_high_water;
  wire ev_link;
  wire ev_commit_free;
  wire ev_splice;
  wire ev_close;
  wire ev_detach;
  wire ev_detach_free;
  wire ev_lookup;
  wire [PAGE_W-1:0] rsv_add_page;
  wire rsv_add;
  /* verilator lint_on UNUSEDSIGNAL */

  integer i;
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
  wire [SESSION_W-1:0] rr_s = rr_session_reg;
  wire [SESSION_W-1:0] sq_s = sq_session_reg;

  wire [SEG_W-1:0] sq_count = {1'b0, sq_rec_reg[REC_COUNT_LSB+:REC_COUNT_W]} + 1'b1;
  wire [LEN_W-1:0] sq_len = sq_rec_reg[REC_LEN_LSB+:LEN_W];
  wire [LEN_W-1:0] rdata_len = rec_rdata[REC_LEN_LSB+:LEN_W];
  wire [SEQ_W-1:0] rdata_left = sq_dist_reg - {{(SEQ_W - LEN_W) {1'b0}}, rdata_len};

  // The pin is the head of its session until the list is closed and detached
  wire [SESSIONS-1:0] pin_block = slot_block_reg[0] | slot_block_reg[1];

  // Pins after this cycle's releases
  wire front_held = slot_valid_reg[front_reg];
  wire back_held = slot_valid_reg[!front_reg] && !rr_drop;
  wire promote = rr_done && back_held;
  wire front_after = promote ? 1'b1 : (front_held && !rr_done);
  wire front_next = promote ? !front_reg : front_reg;
  wire new_slot = front_after ? !front_next : front_next;
  wire detach_pinned = slot_valid_reg[detach_slot_reg];
  wire detach_which = slot_block_reg[1][sq_session_reg];

  wire [FREE_W-1:0] never_used = PAGES_TOTAL - high_water_reg;
  wire pages_left = (free_len_reg != {FREE_W{1'b0}}) || (never_used != {FREE_W{1'b0}});

  // Sequencer rules
  wire [SESSIONS*PAGE_W-1:0] tails;
  wire [(SEG_PAGES+1)*PAGE_W-1:0] sq_pages;
  wire pick_lookup;
  wire [SESSION_W-1:0] idle_target;
  wire [SESSION_W-1:0] reclaim_target;
  wire [SEQ_W-1:0] idle_una = pick_lookup ? rr_una_reg : tcp_snd_una[reclaim_target*SEQ_W+:SEQ_W];

  mtoe_rtx_buf_seq #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W),
      .PAGE_W   (PAGE_W)
  ) u_seq (
      .open_valid        (open_valid),
      .open_session      (open_session),
      .buf_close_valid   (buf_close_valid),
      .buf_close_session (buf_close_session),
      .reclaim_valid     (reclaim_valid),
      .reclaim_session   (reclaim_session),
      .rr_req_valid      (rr_req_valid),
      .rr_req_ready      (rr_req_ready),
      .rr_req_session    (rr_req_session),
      .sq_state          (sq_state_reg),
      .sq_lookup         (sq_lookup_reg),
      .sq_session        (sq_session_reg),
      .sq_index          (sq_index_reg),
      .sq_count          (sq_count),
      .sq_seq            (sq_seq_reg),
      .sq_len            (sq_len),
      .sq_beyond         (sq_beyond_reg),
      .sq_pages          (sq_pages),
      .rr_state          (rr_state_reg),
      .rr_session        (rr_session_reg),
      .detach_pinned     (detach_pinned),
      .pin_block         (pin_block),
      .is_open           (open_reg),
      .reclaim_pend      (reclaim_pend_reg),
      .close_pend        (close_pend_reg),
      .buf_pages_used    (buf_pages_used),
      .tails             (tails),
      .reclaim_any       (reclaim_any_reg),
      .reclaim_pick      (reclaim_pick_reg),
      .close_any         (close_any_reg),
      .close_pick        (close_pick_reg),
      .free_head         (free_head_reg),
      .free_len          (free_len_reg),
      .high_water        (high_water_reg),
      .pages_left        (pages_left),
      .rsv_count         (rsv_count_reg),
      .rsv_pages         (rsv_pages),
      .capture_valid     (capture_valid_reg),
      .capture_session   (capture_session_reg),
      .capture_open      (capture_open_reg),
      .capture_count     (capture_count_reg),
      .commit_valid      (commit_valid_reg),
      .commit_session    (commit_session_reg),
      .commit_seq        (commit_seq_reg),
      .commit_rec        (commit_rec_reg),
      .commit_first      (commit_first_reg),
      .commit_last       (commit_last_reg),
      .commit_count      (commit_count_reg),
      .commit_killed     (commit_killed_reg),
      .detach_valid      (detach_valid_reg),
      .detach_head       (detach_head_reg),
      .detach_tail       (detach_tail_reg),
      .detach_count      (detach_count_reg),
      .link_rdata        (link_rdata),
      .srec_head         (srec_head),
      .pick_lookup       (pick_lookup),
      .idle_target       (idle_target),
      .reclaim_target    (reclaim_target),
      .sq_state_next     (sq_state_next),
      .rr_state_next     (rr_state_next),
      .open_next         (open_next),
      .reclaim_pend_next (reclaim_pend_next),
      .close_pend_next   (close_pend_next),
      .free_head_next    (free_head_next),
      .free_len_next     (free_len_next),
      .high_water_next   (high_water_next),
      .rsv_count_next    (rsv_count_next),
      .rsv_pages_next    (rsv_pages_next),
      .commit_valid_next (commit_valid_next),
      .commit_killed_next(commit_killed_next),
      .detach_valid_next (detach_valid_next),
      .link_en           (link_en),
      .link_we           (link_we),
      .link_addr         (link_addr),
      .link_wdata        (link_wdata),
      .rec_en            (rec_en),
      .rec_we            (rec_we),
      .rec_addr          (rec_addr),
      .rec_wdata         (rec_wdata),
      .srec_re           (srec_re),
      .sess_index        (sess_index),
      .head_we           (head_we),
      .head_wdata        (head_wdata),
      .tail_we           (tail_we),
      .tail_wdata        (tail_wdata),
      .seq_wdata         (seq_wdata),
      .used_we           (used_we),
      .used_wdata        (used_wdata),
      .ev_pop            (ev_pop),
      .ev_high_water     (ev_high_water),
      .ev_link           (ev_link),
      .ev_commit_free    (ev_commit_free),
      .ev_splice         (ev_splice),
      .ev_close          (ev_close),
      .ev_detach         (ev_detach),
      .ev_detach_free    (ev_detach_free),
      .ev_lookup         (ev_lookup),
      .rsv_add           (rsv_add),
      .rsv_add_page      (rsv_add_page)
  );

  // Sequencer registers
  always @(posedge clk) begin
    if (rst) begin
      sq_state_reg           <= SQ_IDLE;
      open_reg               <= {SESSIONS{1'b0}};
      reclaim_pend_reg       <= {SESSIONS{1'b0}};
      close_pend_reg         <= {SESSIONS{1'b0}};
      free_len_reg           <= {FREE_W{1'b0}};
      high_water_reg         <= {FREE_W{1'b0}};
      rsv_count_reg          <= {SEG_W{1'b0}};
      commit_valid_reg       <= 1'b0;
      detach_valid_reg       <= 1'b0;
      slot_valid_reg         <= 2'b00;
      front_reg              <= 1'b0;
      slot_block_reg[0]      <= {SESSIONS{1'b0}};
      slot_block_reg[1]      <= {SESSIONS{1'b0}};
      slot_page_valid_reg[0] <= {SEG_PAGES{1'b0}};
      slot_page_valid_reg[1] <= {SEG_PAGES{1'b0}};
      rr_state_reg           <= RR_IDLE;
      desc_valid_reg         <= 1'b0;
      rd_start_reg           <= 1'b0;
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
      front_reg        <= front_next;
      if (rr_done) begin
        slot_valid_reg[front_reg] <= 1'b0;
        slot_block_reg[front_reg] <= {SESSIONS{1'b0}};
      end
      if (rr_drop) begin
        slot_valid_reg[!front_reg] <= 1'b0;
        slot_block_reg[!front_reg] <= {SESSIONS{1'b0}};
      end
      if (ev_detach) begin
        slot_block_reg[detach_which] <= {SESSIONS{1'b0}};
      end
      if (lookup_found) begin
        slot_valid_reg[new_slot] <= 1'b1;
        slot_block_reg[new_slot] <= {{(SESSIONS - 1) {1'b0}}, 1'b1} << rr_s;
      end
      rr_state_reg   <= rr_state_next;
      desc_valid_reg <= ev_lookup;
      rd_start_reg   <= (lookup_found && !front_after) || promote;
      if (used_we) begin
        used_reg[sess_index] <= used_wdata;
      end
      if (lookup_found) begin
        slot_page_valid_reg[new_slot] <= (sq_count > 3'd1) ? 4'b0011 : 4'b0001;
      end else if ((sq_state_reg == SQ_WALK_DATA) && sq_lookup_reg) begin
        slot_page_valid_reg[walk_slot_reg][sq_index_reg[1:0]+1'b1] <= 1'b1;
      end
    end
  end

  // Datapath registers
  always @(posedge clk) begin
    free_head_reg <= free_head_next;
    for (i = 0; i < SEG_PAGES; i = i + 1) begin
      rsv_page_reg[i] <= rsv_pages_next[i*PAGE_W+:PAGE_W];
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
      detach_slot_reg  <= detach_which;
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
      desc_found_reg <= lookup_found;
      desc_seq_reg   <= sq_seq_reg;
      desc_rec_reg   <= sq_rec_reg[REC_COUNT_LSB-1:0];
    end
    if (lookup_found) begin
      walk_slot_reg <= new_slot;
      slot_len_reg[new_slot] <= sq_rec_reg[REC_LEN_LSB+:LEN_W];
      slot_page_reg[new_slot][0] <= sq_page_reg[0];
      slot_page_reg[new_slot][1] <= sq_page_reg[1];
    end else if ((sq_state_reg == SQ_WALK_DATA) && sq_lookup_reg) begin
      slot_page_reg[walk_slot_reg][sq_index_reg[1:0]+1'b1] <= link_rdata;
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
      assign tails[g*PAGE_W+:PAGE_W]        = tail_reg[g];
    end
    for (g = 0; g <= SEG_PAGES; g = g + 1) begin : g_walk
      assign sq_pages[g*PAGE_W+:PAGE_W] = sq_page_reg[g];
    end
    for (g = 0; g < SEG_PAGES; g = g + 1) begin : g_pages
      assign rsv_pages[g*PAGE_W+:PAGE_W] = rsv_page_reg[g];
      assign rd_pages[g*PAGE_W+:PAGE_W]  = slot_page_reg[front_reg][g];
    end
  endgenerate

  assign rr_req_ready   = (rr_state_reg == RR_IDLE) && !slot_valid_reg[!front_reg] && !rst;
  assign rr_desc_valid  = desc_valid_reg;
  assign rr_desc_found  = desc_found_reg;
  assign rr_desc_seq    = desc_seq_reg;
  assign rr_desc_len    = desc_rec_reg[REC_LEN_LSB+:LEN_W];
  assign rr_desc_sum    = desc_rec_reg[REC_SUM_LSB+:SUM_W];
  assign rr_desc_type   = desc_rec_reg[REC_TYPE_LSB+:TYPE_W];
  assign rd_start       = rd_start_reg;
  assign rd_len         = slot_len_reg[front_reg];
  assign rd_page_valid  = slot_page_valid_reg[front_reg];
  assign buf_free_pages = free_pages_reg;
  assign buf_rsv_ready  = rsv_ready_reg;

endmodule
