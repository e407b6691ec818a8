// Retransmission buffer
//
// Committed segments are kept in 256-byte pages on per-session linked lists
// until the peer acknowledges them. The list half owns the pages, the
// reservation, reclaim and the retransmission lookup. The data half gathers
// payload into whole RAM words and streams a pinned segment back out.
`include "mtoe_defs.vh"

module mtoe_rtx_buf #(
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

    // Committed payload
    input wire                    bw_valid,
    input wire [`MTOE_DATA_W-1:0] bw_data,
    input wire                    bw_last,

    // Connection events and reclaim
    input wire                            open_valid,
    input wire [           SESSION_W-1:0] open_session,
    input wire                            buf_close_valid,
    input wire [           SESSION_W-1:0] buf_close_session,
    input wire                            reclaim_valid,
    input wire [           SESSION_W-1:0] reclaim_session,
    input wire [SESSIONS*`MTOE_SEQ_W-1:0] tcp_snd_una,

    // Retransmission reads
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
    output wire                    rr_data_valid,
    input  wire                    rr_data_ready,
    output wire [`MTOE_DATA_W-1:0] rr_data,
    input  wire                    rr_done,
    input  wire                    rr_drop,

    // Published state
    output wire [SESSIONS*`MTOE_PAGE_CNT_W-1:0] buf_pages_used,
    output wire [                     PAGE_W:0] buf_free_pages,
    output wire                                 buf_rsv_ready
);

  localparam SEG_PAGES = `MTOE_SEG_PAGES_MAX;

  wire [SEG_PAGES*PAGE_W-1:0] rsv_pages;
  wire                        rd_start;
  wire [     `MTOE_LEN_W-1:0] rd_len;
  wire [SEG_PAGES*PAGE_W-1:0] rd_pages;
  wire [       SEG_PAGES-1:0] rd_page_valid;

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

  mtoe_rtx_buf_data #(
      .PAGES (PAGES),
      .PAGE_W(PAGE_W)
  ) u_data (
      .clk          (clk),
      .rst          (rst),
      .cmt_valid    (cmt_valid),
      .rsv_pages    (rsv_pages),
      .bw_valid     (bw_valid),
      .bw_data      (bw_data),
      .bw_last      (bw_last),
      .rd_start     (rd_start),
      .rd_len       (rd_len),
      .rd_pages     (rd_pages),
      .rd_page_valid(rd_page_valid),
      .rr_data_valid(rr_data_valid),
      .rr_data_ready(rr_data_ready),
      .rr_data      (rr_data),
      .rr_done      (rr_done)
  );

endmodule
