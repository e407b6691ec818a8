// Page conservation in the retransmission buffer lists
`include "mtoe_defs.vh"

module rtx_buf_pages #(
    parameter SESSIONS  = 2,
    parameter SESSION_W = 1,
    parameter PAGES     = 8,
    parameter PAGE_W    = 6
) (
    input wire clk,
    input wire rst,

    input wire                    cmt_valid,
    input wire [   SESSION_W-1:0] cmt_session,
    input wire [ `MTOE_SEQ_W-1:0] cmt_seq,
    input wire [ `MTOE_LEN_W-1:0] cmt_len,
    input wire [`MTOE_CSUM_W-1:0] cmt_sum,
    input wire [`MTOE_TYPE_W-1:0] cmt_type,

    input wire                            open_valid,
    input wire [           SESSION_W-1:0] open_session,
    input wire                            buf_close_valid,
    input wire [           SESSION_W-1:0] buf_close_session,
    input wire                            reclaim_valid,
    input wire [           SESSION_W-1:0] reclaim_session,
    input wire [SESSIONS*`MTOE_SEQ_W-1:0] tcp_snd_una,

    input wire                   rr_req_valid,
    input wire [  SESSION_W-1:0] rr_req_session,
    input wire [`MTOE_SEQ_W-1:0] rr_req_una,
    input wire                   rr_done,
    input wire                   rr_drop,

    input wire       order_start,
    input wire [2:0] start_pages,
    input wire       order_drop
);

  localparam CNT_W = `MTOE_PAGE_CNT_W;
  localparam SUM_W = CNT_W + 2;
  localparam OPEN_GAP = 8;

  wire                                  rr_req_ready;
  wire                                  rr_desc_valid;
  wire                                  rr_desc_found;
  wire [               `MTOE_SEQ_W-1:0] rr_desc_seq;
  wire [               `MTOE_LEN_W-1:0] rr_desc_len;
  wire [              `MTOE_CSUM_W-1:0] rr_desc_sum;
  wire [              `MTOE_TYPE_W-1:0] rr_desc_type;
  wire [`MTOE_SEG_PAGES_MAX*PAGE_W-1:0] rsv_pages;
  wire                                  rd_start;
  wire [               `MTOE_LEN_W-1:0] rd_len;
  wire [`MTOE_SEG_PAGES_MAX*PAGE_W-1:0] rd_pages;
  wire [       `MTOE_SEG_PAGES_MAX-1:0] rd_page_valid;
  wire [            SESSIONS*CNT_W-1:0] buf_pages_used;
  wire [                      PAGE_W:0] buf_free_pages;
  wire                                  buf_rsv_ready;

  mtoe_rtx_buf_list #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W),
      .PAGES    (PAGES),
      .PAGE_W   (PAGE_W)
  ) u_list (
      .clk              (clk),
      .rst              (rst),
      .cmt_valid        (cmt_valid),
      .cmt_session      (cmt_session),
      .cmt_seq          (cmt_seq),
      .cmt_len          (cmt_len),
      .cmt_sum          (cmt_sum),
      .cmt_type         (cmt_type),
      .open_valid       (open_valid),
      .open_session     (open_session),
      .buf_close_valid  (buf_close_valid),
      .buf_close_session(buf_close_session),
      .reclaim_valid    (reclaim_valid),
      .reclaim_session  (reclaim_session),
      .tcp_snd_una      (tcp_snd_una),
      .rr_req_valid     (rr_req_valid),
      .rr_req_ready     (rr_req_ready),
      .rr_req_session   (rr_req_session),
      .rr_req_una       (rr_req_una),
      .rr_desc_valid    (rr_desc_valid),
      .rr_desc_found    (rr_desc_found),
      .rr_desc_seq      (rr_desc_seq),
      .rr_desc_len      (rr_desc_len),
      .rr_desc_sum      (rr_desc_sum),
      .rr_desc_type     (rr_desc_type),
      .rr_done          (rr_done),
      .rr_drop          (rr_drop),
      .rsv_pages        (rsv_pages),
      .rd_start         (rd_start),
      .rd_len           (rd_len),
      .rd_pages         (rd_pages),
      .rd_page_valid    (rd_page_valid),
      .buf_pages_used   (buf_pages_used),
      .buf_free_pages   (buf_free_pages),
      .buf_rsv_ready    (buf_rsv_ready)
  );

  // Reset first
  reg first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @* if (first) assume (rst);

  // Order path: one order at a time, started only with the reservation
  // ready and the pool holding its pages. Its commit comes no earlier than
  // beat 5 of its frame, seven cycles after the start, and an abort ends
  // it without one.
  localparam COMMIT_WAIT = 7;
  localparam START_GAP = 3;
  localparam AGE_MAX = 3'd7;
  reg        order_open;
  reg  [3:0] order_age;
  reg  [2:0] order_pages;
  wire       cmt_partial = (cmt_len[7:0] != 8'd0) || (cmt_len == 0);
  wire [3:0] cmt_pages = cmt_len[`MTOE_LEN_W-1:8] + cmt_partial;
  always @(posedge clk) begin
    if (rst) begin
      order_open <= 1'b0;
    end else if (order_start) begin
      order_open  <= 1'b1;
      order_age   <= 4'd1;
      order_pages <= start_pages;
    end else if (cmt_valid || order_drop) begin
      order_open <= 1'b0;
    end else if (order_age != COMMIT_WAIT) begin
      order_age <= order_age + 1'b1;
    end
  end
  // Cycles since the last commit. The next start waits for the order frame
  // to end, at least two beats after the commit beat, and for ord_done.
  reg [2:0] cmt_age;
  always @(posedge clk) begin
    if (rst) cmt_age <= AGE_MAX;
    else cmt_age <= cmt_valid ? 3'd1 : (cmt_age != AGE_MAX) ? cmt_age + 1'b1 : cmt_age;
  end
  wire capture_last = (cmt_age == 3'd2);

  always @* begin
    if (order_start) begin
      assume (cmt_age >= START_GAP);
      assume (!order_open && buf_rsv_ready);
      assume (start_pages != 0 && start_pages <= 3'd4 && start_pages <= buf_free_pages);
    end
    if (cmt_valid) begin
      assume (order_open && order_age == COMMIT_WAIT && !order_drop);
      assume (cmt_len <= 11'd1024 && cmt_pages <= order_pages);
    end
  end

  // A session closes once per OPEN, and host commands are spaced
  reg [SESSIONS-1:0] opened;
  reg [3:0] open_age;
  always @(posedge clk) begin
    if (rst) begin
      opened   <= 0;
      open_age <= OPEN_GAP;
    end else begin
      if (open_valid) opened[open_session] <= 1'b1;
      if (buf_close_valid) opened[buf_close_session] <= 1'b0;
      if (open_valid) open_age <= 4'd0;
      else if (open_age != OPEN_GAP) open_age <= open_age + 1'b1;
    end
  end
  // The reader never asks again for a session whose segment it has pinned
  always @* if (rr_req_valid) assume (!u_list.pin_block[rr_req_session]);

  always @* begin
    if (buf_close_valid) assume (opened[buf_close_session]);
    if (open_valid) assume (open_age == OPEN_GAP && !opened[open_session]);
    if (open_valid && buf_close_valid) assume (open_session != buf_close_session);
  end

  // Pages in flight between the lists
  reg [SUM_W-1:0] owned;
  integer s;
  always @* begin
    owned = 0;
    for (s = 0; s < SESSIONS; s = s + 1) begin
      owned = owned + buf_pages_used[s*CNT_W+:CNT_W];
    end
  end
  wire [SUM_W-1:0] in_commit = u_list.commit_valid_reg ? u_list.commit_count_reg : 0;
  wire [SUM_W-1:0] in_detach = u_list.detach_valid_reg ? u_list.detach_count_reg : 0;
  wire [SUM_W-1:0] unowned = u_list.free_len_reg + u_list.rsv_count_reg +
      (PAGES - u_list.high_water_reg);

  // Owner of every page, moved by the list operations. Each move checks
  // the page's current owner, so a page handed out twice is caught at its
  // second owner.
  localparam OWN_NEVER = 3'd0;
  localparam OWN_FREE = 3'd1;
  localparam OWN_RSV = 3'd2;
  localparam OWN_SLOT = 3'd3;
  localparam OWN_DETACH = 3'd4;
  localparam OWN_SESSION = 3'd6;

  // Record count field, one less than the pages of the segment
  localparam REC_COUNT_LSB = `MTOE_LEN_W + `MTOE_CSUM_W + `MTOE_TYPE_W;

  wire [PAGE_W-1:0] rsv_page[0:3];
  wire [PAGE_W-1:0] sq_page [0:4];
  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_pages
      assign rsv_page[g] = u_list.rsv_page_reg[g];
    end
    for (g = 0; g < 5; g = g + 1) begin : g_walk
      assign sq_page[g] = u_list.sq_page_reg[g];
    end
  endgenerate

  // Each page also has its position on its chain and, on a session list or
  // in the slot, the pages left in its segment after it. Positions run from
  // the head, so a chain is the pages of one owner in position order.
  reg [2:0] owner[0:PAGES-1];
  reg [2:0] owner_next[0:PAGES-1];
  reg [2:0] position[0:PAGES-1];
  reg [2:0] position_next[0:PAGES-1];
  reg [1:0] remain[0:PAGES-1];
  reg [1:0] remain_next[0:PAGES-1];
  reg move_error;
  integer p;
  integer q;
  integer k;

  // Pages moved by each operation
  wire [2:0] capture_count = u_list.capture_count_reg;
  wire [2:0] splice_count = u_list.sq_count;
  wire [2:0] link_base = u_list.used_reg[u_list.commit_session_reg][2:0];
  wire [2:0] close_count = u_list.used_reg[u_list.sess_index][2:0];
  wire [2:0] detach_count = u_list.detach_count_reg[2:0];
  wire [2:0] commit_count = u_list.commit_count_reg;

  always @* begin
    move_error = 1'b0;
    for (p = 0; p < PAGES; p = p + 1) begin
      owner_next[p]    = owner[p];
      position_next[p] = position[p];
      remain_next[p]   = remain[p];
    end

    // reservation fills from the pages never used or the free list
    if (u_list.rsv_add) begin
      if (owner[u_list.rsv_add_page] != (u_list.ev_pop ? OWN_FREE : OWN_NEVER)) move_error = 1'b1;
      if (u_list.ev_pop) begin
        for (p = 0; p < PAGES; p = p + 1) begin
          if (owner[p] == OWN_FREE) position_next[p] = position[p] - 1'b1;
        end
      end
      owner_next[u_list.rsv_add_page]    = OWN_RSV;
      position_next[u_list.rsv_add_page] = u_list.rsv_count_reg;
    end

    // a commit takes the front of the reservation
    if (u_list.capture_valid_reg) begin
      for (p = 0; p < PAGES; p = p + 1) begin
        if (owner[p] == OWN_RSV) position_next[p] = position[p] - capture_count;
      end
      for (k = 0; k < 4; k = k + 1) begin
        if (k < capture_count) begin
          if (owner[rsv_page[k]] != OWN_RSV) move_error = 1'b1;
          owner_next[rsv_page[k]]    = OWN_SLOT;
          position_next[rsv_page[k]] = k;
          remain_next[rsv_page[k]]   = capture_count - 1'b1 - k;
        end
      end
    end

    // the slot links to its session, or frees its pages under a close
    if (u_list.ev_link || u_list.ev_commit_free) begin
      for (p = 0; p < PAGES; p = p + 1) begin
        if (u_list.ev_commit_free && owner[p] == OWN_FREE) begin
          position_next[p] = position[p] + commit_count;
        end
        if (owner[p] == OWN_SLOT) begin
          owner_next[p] = u_list.ev_link ? OWN_SESSION + u_list.commit_session_reg : OWN_FREE;
          if (u_list.ev_link) position_next[p] = position[p] + link_base;
        end
      end
    end

    // an acknowledged head segment returns to the free list
    if (u_list.ev_splice) begin
      for (p = 0; p < PAGES; p = p + 1) begin
        if (owner[p] == OWN_FREE) position_next[p] = position[p] + splice_count;
        if (owner[p] == OWN_SESSION + u_list.sq_session_reg) begin
          position_next[p] = position[p] - splice_count;
        end
      end
      for (k = 0; k < 4; k = k + 1) begin
        if (k < splice_count) begin
          if (owner[sq_page[k]] != OWN_SESSION + u_list.sq_session_reg) move_error = 1'b1;
          owner_next[sq_page[k]]    = OWN_FREE;
          position_next[sq_page[k]] = k;
        end
      end
    end

    // a closed list is freed, or detached while its segment is pinned
    if (u_list.ev_close) begin
      for (p = 0; p < PAGES; p = p + 1) begin
        if (!u_list.ev_detach && owner[p] == OWN_FREE) position_next[p] = position[p] + close_count;
        if (owner[p] == OWN_SESSION + u_list.sess_index) begin
          owner_next[p] = u_list.ev_detach ? OWN_DETACH : OWN_FREE;
        end
      end
    end
    if (u_list.ev_detach_free) begin
      for (p = 0; p < PAGES; p = p + 1) begin
        if (owner[p] == OWN_FREE) position_next[p] = position[p] + detach_count;
        if (owner[p] == OWN_DETACH) owner_next[p] = OWN_FREE;
      end
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < PAGES; p = p + 1) begin
      owner[p]    <= rst ? OWN_NEVER : owner_next[p];
      position[p] <= position_next[p];
      remain[p]   <= remain_next[p];
    end
  end

  // Pages per owner against the unit's own counts
  reg [PAGE_W:0] count_session[0:SESSIONS-1];
  reg [PAGE_W:0] count_free;
  reg [PAGE_W:0] count_rsv;
  reg [PAGE_W:0] count_never;
  reg [PAGE_W:0] count_slot;
  reg [PAGE_W:0] count_detach;
  always @* begin
    count_free   = 0;
    count_rsv    = 0;
    count_never  = 0;
    count_slot   = 0;
    count_detach = 0;
    for (s = 0; s < SESSIONS; s = s + 1) count_session[s] = 0;
    for (p = 0; p < PAGES; p = p + 1) begin
      if (owner[p] == OWN_FREE) count_free = count_free + 1'b1;
      if (owner[p] == OWN_RSV) count_rsv = count_rsv + 1'b1;
      if (owner[p] == OWN_NEVER) count_never = count_never + 1'b1;
      if (owner[p] == OWN_SLOT) count_slot = count_slot + 1'b1;
      if (owner[p] == OWN_DETACH) count_detach = count_detach + 1'b1;
      for (s = 0; s < SESSIONS; s = s + 1) begin
        if (owner[p] == OWN_SESSION + s) count_session[s] = count_session[s] + 1'b1;
      end
    end
  end

  reg count_error;
  always @* begin
    count_error = (count_free != u_list.free_len_reg) || (count_rsv != u_list.rsv_count_reg) ||
        (count_never != PAGES - u_list.high_water_reg) || (count_slot != in_commit) ||
        (count_detach != in_detach);
    for (s = 0; s < SESSIONS; s = s + 1) begin
      if (count_session[s] != buf_pages_used[s*CNT_W+:CNT_W]) count_error = 1'b1;
    end
  end

  // Chain length of each owner, for the two sessions of the proof
  wire [CNT_W-1:0] chain_length[0:7];
  assign chain_length[OWN_NEVER]     = 0;
  assign chain_length[OWN_FREE]      = u_list.free_len_reg;
  assign chain_length[OWN_RSV]       = u_list.rsv_count_reg;
  assign chain_length[OWN_SLOT]      = in_commit;
  assign chain_length[OWN_DETACH]    = in_detach;
  assign chain_length[5]             = 0;
  assign chain_length[OWN_SESSION]   = buf_pages_used[0+:CNT_W];
  assign chain_length[OWN_SESSION+1] = buf_pages_used[CNT_W+:CNT_W];

  wire [1:0] record_count[0:PAGES-1];
  generate
    for (g = 0; g < PAGES; g = g + 1) begin : g_records
      assign record_count[g] = u_list.u_record_ram.mem[g][REC_COUNT_LSB+:2];
    end
  endgenerate

  // Chain shape. Positions of one owner are distinct and below its length,
  // each page links to the next position, and the unit's head and tail
  // pointers name the first and last pages.
  reg chain_error;
  reg pointer_error;
  reg segment_error;
  reg [CNT_W-1:0] length[0:PAGES-1];
  always @* begin
    for (p = 0; p < PAGES; p = p + 1) length[p] = chain_length[owner[p]];
  end

  always @* begin
    chain_error   = 1'b0;
    pointer_error = 1'b0;
    segment_error = 1'b0;
    for (p = 0; p < PAGES; p = p + 1) begin
      if ((owner[p] == OWN_NEVER) != (p >= u_list.high_water_reg)) chain_error = 1'b1;
      if (owner[p] != OWN_NEVER && owner[p] != 3'd5) begin
        if (position[p] >= length[p]) chain_error = 1'b1;
        for (q = 0; q < PAGES; q = q + 1) begin
          if (q != p && owner[q] == owner[p]) begin
            if (position[q] == position[p]) chain_error = 1'b1;
            if ({1'b0, position[q]} == position[p] + 4'd1 && u_list.u_link_ram.mem[p] != q) begin
              chain_error = 1'b1;
            end
          end
        end
      end
      if (owner[p] == 3'd5) chain_error = 1'b1;

      // head and tail pointers
      case (owner[p])
        OWN_FREE:  if (position[p] == 0 && u_list.free_head_reg != p) pointer_error = 1'b1;
        OWN_RSV:   if (rsv_page[position[p][1:0]] != p) pointer_error = 1'b1;
        OWN_SLOT: begin
          if (position[p] == 0 && u_list.commit_first_reg != p) pointer_error = 1'b1;
          if (position[p] == length[p] - 1 && u_list.commit_last_reg != p) pointer_error = 1'b1;
        end
        OWN_DETACH: begin
          if (position[p] == 0 && u_list.detach_head_reg != p) pointer_error = 1'b1;
          if (position[p] == length[p] - 1 && u_list.detach_tail_reg != p) pointer_error = 1'b1;
        end
        OWN_NEVER: ;
        default: begin
          if (position[p] == 0 &&
              u_list.u_session_ram.mem[owner[p]-OWN_SESSION][`MTOE_SEQ_W+:PAGE_W] != p) begin
            pointer_error = 1'b1;
          end
          if (position[p] == length[p] - 1 && u_list.tail_reg[owner[p]-OWN_SESSION] != p) begin
            pointer_error = 1'b1;
          end
        end
      endcase

      // Segments. The slot is one segment. On a session list the head and
      // every page after a segment's last page start a segment, and each
      // segment start holds its length in its record.
      if (owner[p] == OWN_SLOT) begin
        if (remain[p] != commit_count - 1'b1 - position[p]) segment_error = 1'b1;
      end
      if (owner[p] >= OWN_SESSION) begin
        if (position[p] + remain[p] >= length[p]) segment_error = 1'b1;
        if (position[p] == 0 && record_count[p] != remain[p]) segment_error = 1'b1;
        for (q = 0; q < PAGES; q = q + 1) begin
          if (q != p && owner[q] == owner[p] && {1'b0, position[q]} == position[p] + 4'd1) begin
            if (remain[p] != 0 && remain[q] != remain[p] - 1'b1) segment_error = 1'b1;
            if (remain[p] == 0 && record_count[q] != remain[q]) segment_error = 1'b1;
          end
        end
      end
    end
    if (u_list.commit_valid_reg) begin
      if (commit_count == 0 || commit_count > 4) segment_error = 1'b1;
      if (u_list.commit_rec_reg[REC_COUNT_LSB+:2] != commit_count - 1'b1) segment_error = 1'b1;
    end
  end

  // Every position below a chain's length is held by a page. This follows
  // from the counts, but stated directly it spares the solver a counting
  // argument over the pages.
  localparam [3*6-1:0] CHAINS = {
    OWN_FREE, OWN_RSV, OWN_SLOT, OWN_DETACH, OWN_SESSION, OWN_SESSION + 3'd1
  };
  reg gap_error;
  reg [PAGES-1:0] held[0:5];
  integer c;
  integer i;
  always @* begin
    gap_error = 1'b0;
    for (c = 0; c < 6; c = c + 1) begin
      held[c] = 0;
      for (p = 0; p < PAGES; p = p + 1) begin
        if (owner[p] == CHAINS[c*3+:3]) held[c][position[p]] = 1'b1;
      end
      for (i = 0; i < PAGES; i = i + 1) begin
        if (i < chain_length[CHAINS[c*3+:3]] && !held[c][i]) gap_error = 1'b1;
      end
    end
  end

  // Sequencer reads. The word held in each RAM's read register is the one
  // the current state uses, and the walk has read the head segment so far.
  localparam SQ_IDLE = 4'd0;
  localparam SQ_POP = 4'd1;
  localparam SQ_CHECK = 4'd2;
  localparam SQ_DECIDE = 4'd3;
  localparam SQ_WALK_READ = 4'd4;
  localparam SQ_WALK_DATA = 4'd5;
  localparam SQ_SPLICE = 4'd6;
  localparam SQ_FETCH = 4'd7;
  localparam SQ_CLOSE = 4'd8;
  wire [3:0] sq_state = u_list.sq_state_reg;
  wire [2:0] sq_chain = OWN_SESSION + u_list.sq_session_reg;
  wire [2:0] sq_index = u_list.sq_index_reg;
  wire       sq_lookup = u_list.sq_lookup_reg;
  reg  [2:0] walked;
  reg        read_error;
  always @* begin
    read_error = 1'b0;
    case (sq_state)
      SQ_CHECK: walked = 3'd0;
      SQ_DECIDE: walked = 3'd1;
      SQ_WALK_READ, SQ_WALK_DATA, SQ_SPLICE: walked = sq_index;
      default: walked = 3'd0;
    endcase

    // pop: the free head's link
    if (sq_state == SQ_POP) begin
      if (u_list.free_len_reg == 0 || u_list.rsv_count_reg >= 3'd4) read_error = 1'b1;
      if (u_list.link_rdata != u_list.u_link_ram.mem[u_list.free_head_reg]) read_error = 1'b1;
    end

    // fetch and close: the session word
    if (sq_state == SQ_FETCH || sq_state == SQ_CLOSE) begin
      if (u_list.srec_rdata != u_list.u_session_ram.mem[u_list.sq_session_reg]) read_error = 1'b1;
    end

    // segment read of a non-empty list
    if (sq_state >= SQ_CHECK && sq_state <= SQ_FETCH) begin
      if (buf_pages_used[u_list.sq_session_reg*CNT_W+:CNT_W] == 0) read_error = 1'b1;
    end
    if (sq_state == SQ_CHECK) begin
      if (u_list.link_rdata != u_list.u_link_ram.mem[sq_page[0]]) read_error = 1'b1;
      if (u_list.rec_rdata != u_list.u_record_ram.mem[sq_page[0]]) read_error = 1'b1;
    end
    if (sq_state >= SQ_DECIDE && sq_state <= SQ_SPLICE) begin
      if (u_list.sq_rec_reg != u_list.u_record_ram.mem[sq_page[0]]) read_error = 1'b1;
    end
    if (sq_state == SQ_FETCH || sq_state == SQ_CHECK || sq_state == SQ_DECIDE) begin
      if (sq_index != 1) read_error = 1'b1;
    end
    if (sq_state == SQ_WALK_READ || sq_state == SQ_WALK_DATA) begin
      if (sq_index == 0) read_error = 1'b1;
      if ({1'b0, sq_index} + (sq_lookup ? 4'd2 : 4'd1) > {1'b0, splice_count}) read_error = 1'b1;
    end
    if (sq_state == SQ_WALK_DATA) begin
      if (u_list.link_rdata != u_list.u_link_ram.mem[sq_page[sq_index]]) read_error = 1'b1;
    end
    if (sq_state == SQ_SPLICE && (sq_lookup || sq_index != splice_count)) read_error = 1'b1;
    for (p = 0; p < PAGES; p = p + 1) begin
      if (sq_state >= SQ_CHECK && sq_state <= SQ_SPLICE && owner[p] == sq_chain) begin
        for (k = 0; k < 5; k = k + 1) begin
          if (k <= walked && position[p] == k && sq_page[k] != p) read_error = 1'b1;
        end
      end
    end
  end

  // Order path against the reservation. A start is taken only when the
  // reservation holds its pages, and nothing takes them before its commit.
  reg order_error;
  always @* begin
    order_error = 1'b0;
    if (cmt_age == 0 || u_list.capture_valid_reg != (cmt_age == 3'd1)) order_error = 1'b1;
    if (!capture_last && u_list.rsv_ready_reg && u_list.rsv_count_reg != 3'd4 &&
        u_list.rsv_count_reg < u_list.free_pages_reg) begin
      order_error = 1'b1;
    end
    if (u_list.free_pages_reg > PAGES) order_error = 1'b1;
    if (order_open && (cmt_age < 3'd4 || order_pages > u_list.rsv_count_reg)) order_error = 1'b1;
    if (order_open && (order_pages == 0 || order_pages > 3'd4)) order_error = 1'b1;
    if (order_open && order_age > COMMIT_WAIT) order_error = 1'b1;
    if (u_list.capture_valid_reg) begin
      if (capture_count == 0 || capture_count > u_list.rsv_count_reg) order_error = 1'b1;
    end
    if (u_list.rsv_count_reg > 3'd4) order_error = 1'b1;
    if (order_open && (u_list.commit_valid_reg || u_list.capture_valid_reg)) order_error = 1'b1;
  end

  // Two pins at most, each on its own session, the second only behind the
  // first. A detached list's session is no longer blocked.
  localparam RR_WAIT = 2'd1;
  wire [SESSIONS-1:0] block0 = u_list.slot_block_reg[0];
  wire [SESSIONS-1:0] block1 = u_list.slot_block_reg[1];
  reg pin_error;
  always @* begin
    pin_error = 1'b0;
    if ((block0 & (block0 - 1'b1)) != 0 || (block1 & (block1 - 1'b1)) != 0) pin_error = 1'b1;
    if ((block0 & block1) != 0) pin_error = 1'b1;
    if ((block0 != 0 && !u_list.slot_valid_reg[0]) || (block1 != 0 && !u_list.slot_valid_reg[1])) begin
      pin_error = 1'b1;
    end
    if (u_list.slot_valid_reg[!u_list.front_reg] && !u_list.slot_valid_reg[u_list.front_reg]) begin
      pin_error = 1'b1;
    end
    if (u_list.detach_valid_reg && u_list.slot_block_reg[u_list.detach_slot_reg] != 0) begin
      pin_error = 1'b1;
    end
    if (u_list.detach_valid_reg && u_list.detach_count_reg == 0) pin_error = 1'b1;
    if (sq_lookup && (sq_state == SQ_FETCH || sq_state == SQ_CHECK || sq_state == SQ_DECIDE)) begin
      if (u_list.rr_state_reg != RR_WAIT || u_list.detach_valid_reg ||
          u_list.sq_session_reg != u_list.rr_session_reg ||
          u_list.slot_valid_reg[!u_list.front_reg]) begin
        pin_error = 1'b1;
      end
    end
  end

  // A capture that meets a commit still waiting in the slot overwrites it
  wire slot_overwrite = u_list.capture_valid_reg && u_list.commit_valid_reg &&
      !(u_list.ev_link || u_list.ev_commit_free);
  wire ready_waiting = u_list.rsv_ready_reg && u_list.commit_valid_reg;

  // Checked combinationally, in the cycle they describe. Yosys checks an
  // assertion in a clocked block one step late, which costs a step of the
  // bound and leaves an induction step without its last hypothesis.
  always @* begin
    if (!rst && !first) begin
      assert (owned + unowned + in_commit + in_detach == PAGES);
      assert (!move_error);
      assert (!count_error);

      // a waiting commit is linked or freed before the next one is captured
      assert (!slot_overwrite);
      assert (!ready_waiting);

`ifdef PAGES_CHAIN
      // chain invariants, three to four times the cost of a step
      assert (!chain_error);
      assert (!pointer_error);
      assert (!segment_error);
      assert (!read_error);
      assert (!order_error);
      assert (!pin_error);
      assert (!gap_error);
`endif
    end
  end

  // A commit that meets a reclaim of its own session waits in the slot. If
  // the splice empties the list, the commit is then linked to the empty list.
  wire [CNT_W-1:0] sq_used = u_list.used_reg[u_list.sq_session_reg];
  wire meet_capture = u_list.capture_valid_reg &&
      u_list.capture_session_reg == u_list.sq_session_reg;
  wire meet_slot = u_list.commit_valid_reg && u_list.commit_session_reg == u_list.sq_session_reg;
  wire splice_meet = u_list.ev_splice && (meet_capture || meet_slot) &&
      sq_used == {{(CNT_W - 3) {1'b0}}, splice_count};
  reg meet_pending;
  always @(posedge clk) begin
    if (rst) meet_pending <= 1'b0;
    else if (splice_meet) meet_pending <= 1'b1;
    else if (u_list.ev_link || u_list.ev_commit_free) meet_pending <= 1'b0;
  end
  wire meet_linked = u_list.ev_link && meet_pending &&
      u_list.used_reg[u_list.commit_session_reg] == 0;

  // Cycle after a four-page splice and after the link behind it
  reg walk_four_done;
  reg meet_linked_done;
  always @(posedge clk) begin
    walk_four_done   <= !rst && u_list.ev_splice && splice_count == 3'd4;
    meet_linked_done <= !rst && meet_linked;
  end

  // Reachability. The short set is for runs bounded below step 31.
  always @* begin
    if (!rst && !first) begin
`ifdef PAGES_SHORT
      cover (u_list.ev_link);
      cover (u_list.ev_splice);
`else
      cover (u_list.ev_detach_free);
      cover (walk_four_done);
      cover (meet_linked_done);
`endif
    end
  end

endmodule
