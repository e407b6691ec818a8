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

    input wire       order_start,
    input wire [2:0] start_pages,
    input wire       order_drop
);

  localparam CNT_W = `MTOE_PAGE_CNT_W;
  localparam SUM_W = CNT_W + 2;
  localparam OPEN_GAP = 8;

  wire                                 rr_req_ready;
  wire                                 rr_desc_valid;
  wire                                 rr_desc_found;
  wire [              `MTOE_SEQ_W-1:0] rr_desc_seq;
  wire [              `MTOE_LEN_W-1:0] rr_desc_len;
  wire [             `MTOE_CSUM_W-1:0] rr_desc_sum;
  wire [             `MTOE_TYPE_W-1:0] rr_desc_type;
  wire [ `MTOE_SEG_PAGES_MAX*PAGE_W-1:0] rsv_pages;
  wire                                 rd_start;
  wire [              `MTOE_LEN_W-1:0] rd_len;
  wire [ `MTOE_SEG_PAGES_MAX*PAGE_W-1:0] rd_pages;
  wire [      `MTOE_SEG_PAGES_MAX-1:0] rd_page_valid;
  wire [     SESSIONS*CNT_W-1:0] buf_pages_used;
  wire [                 PAGE_W:0] buf_free_pages;
  wire                             buf_rsv_ready;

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
  reg       order_open;
  reg [3:0] order_age;
  reg [2:0] order_pages;
  wire      cmt_partial = (cmt_len[7:0] != 8'd0) || (cmt_len == 0);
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
  always @* begin
    if (order_start) begin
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

  always @(posedge clk) begin
    if (!rst && !first) begin
      assert (owned + unowned + in_commit + in_detach == PAGES);
    end
  end

  // Owner of every page, moved by the list operations. Each move checks
  // the page's current owner, so a page handed out twice is caught at its
  // second owner.
  localparam OWN_NEVER = 3'd0;
  localparam OWN_FREE = 3'd1;
  localparam OWN_RSV = 3'd2;
  localparam OWN_SLOT = 3'd3;
  localparam OWN_DETACH = 3'd4;
  localparam OWN_SESSION = 3'd6;

  wire [PAGE_W-1:0] rsv_page[0:3];
  wire [PAGE_W-1:0] sq_page[0:3];
  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_pages
      assign rsv_page[g] = u_list.rsv_page_reg[g];
      assign sq_page[g]  = u_list.sq_page_reg[g];
    end
  endgenerate

  reg [2:0] owner[0:PAGES-1];
  reg [2:0] owner_next[0:PAGES-1];
  reg       move_error;
  integer p;
  integer k;
  always @* begin
    move_error = 1'b0;
    for (p = 0; p < PAGES; p = p + 1) owner_next[p] = owner[p];

    // reservation fills from the pages never used or the free list
    if (u_list.rsv_add) begin
      if (owner[u_list.rsv_add_page] != (u_list.ev_pop ? OWN_FREE : OWN_NEVER)) move_error = 1'b1;
      owner_next[u_list.rsv_add_page] = OWN_RSV;
    end

    // a commit takes the front of the reservation
    if (u_list.capture_valid_reg) begin
      for (k = 0; k < 4; k = k + 1) begin
        if (k < u_list.capture_count_reg) begin
          if (owner[rsv_page[k]] != OWN_RSV) move_error = 1'b1;
          owner_next[rsv_page[k]] = OWN_SLOT;
        end
      end
    end

    // the slot links to its session, or frees its pages under a close
    if (u_list.ev_link || u_list.ev_commit_free) begin
      for (p = 0; p < PAGES; p = p + 1) begin
        if (owner[p] == OWN_SLOT) begin
          owner_next[p] = u_list.ev_link ? OWN_SESSION + u_list.commit_session_reg : OWN_FREE;
        end
      end
    end

    // an acknowledged head segment returns to the free list
    if (u_list.ev_splice) begin
      for (k = 0; k < 4; k = k + 1) begin
        if (k < u_list.sq_count) begin
          if (owner[sq_page[k]] != OWN_SESSION + u_list.sq_session_reg) move_error = 1'b1;
          owner_next[sq_page[k]] = OWN_FREE;
        end
      end
    end

    // a closed list is freed, or detached while its segment is pinned
    if (u_list.ev_close) begin
      for (p = 0; p < PAGES; p = p + 1) begin
        if (owner[p] == OWN_SESSION + u_list.sess_index) begin
          owner_next[p] = u_list.ev_detach ? OWN_DETACH : OWN_FREE;
        end
      end
    end
    if (u_list.ev_detach_free) begin
      for (p = 0; p < PAGES; p = p + 1) begin
        if (owner[p] == OWN_DETACH) owner_next[p] = OWN_FREE;
      end
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < PAGES; p = p + 1) owner[p] <= rst ? OWN_NEVER : owner_next[p];
  end

  // Pages per owner against the unit's own counts
  reg [PAGE_W:0] count_session[0:SESSIONS-1];
  reg [PAGE_W:0] count_free;
  reg [PAGE_W:0] count_rsv;
  reg [PAGE_W:0] count_never;
  always @* begin
    count_free  = 0;
    count_rsv   = 0;
    count_never = 0;
    for (s = 0; s < SESSIONS; s = s + 1) count_session[s] = 0;
    for (p = 0; p < PAGES; p = p + 1) begin
      if (owner[p] == OWN_FREE) count_free = count_free + 1'b1;
      if (owner[p] == OWN_RSV) count_rsv = count_rsv + 1'b1;
      if (owner[p] == OWN_NEVER) count_never = count_never + 1'b1;
      for (s = 0; s < SESSIONS; s = s + 1) begin
        if (owner[p] == OWN_SESSION + s) count_session[s] = count_session[s] + 1'b1;
      end
    end
  end

  reg count_error;
  always @* begin
    count_error = (count_free != u_list.free_len_reg) || (count_rsv != u_list.rsv_count_reg) ||
        (count_never != PAGES - u_list.high_water_reg);
    for (s = 0; s < SESSIONS; s = s + 1) begin
      if (count_session[s] != buf_pages_used[s*CNT_W+:CNT_W]) count_error = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst && !first) begin
      assert (!move_error);
      assert (!count_error);

      // a waiting commit is linked before the next one is captured
      assert (!(u_list.capture_valid_reg && u_list.commit_valid_reg && !u_list.pick_commit));
    end
  end

  // Reachability
  always @(posedge clk) begin
    if (!rst && !first) begin
      cover (u_list.ev_link);
      cover (u_list.ev_splice);
    end
  end

endmodule
