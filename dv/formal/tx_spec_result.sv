// One result per order start, and no commit for an aborted order
`include "mtoe_defs.vh"

module tx_spec_result #(
    parameter SESSIONS  = 2,
    parameter SESSION_W = 1,
    parameter PAGE_W    = 6
) (
    input wire clk,
    input wire rst,

    input wire                    s_start_valid,
    input wire [   SESSION_W-1:0] s_start_session,
    input wire [`MTOE_TYPE_W-1:0] s_start_type,
    input wire [`MTOE_DATA_W-1:0] s_order_tdata,
    input wire [`MTOE_KEEP_W-1:0] s_order_tkeep,
    input wire                    s_order_tvalid,
    input wire                    s_order_tlast,
    input wire                    s_late_valid,
    input wire [`MTOE_BEAT_W-1:0] s_late_beat,
    input wire [`MTOE_KEEP_W-1:0] s_late_mask,
    input wire [`MTOE_DATA_W-1:0] s_late_data,
    input wire                    order_commit,
    input wire                    order_abort,

    input wire                        prm_valid,
    input wire [       SESSION_W-1:0] prm_session,
    input wire [`MTOE_PRM_ADDR_W-1:0] prm_addr,
    input wire [                31:0] prm_data,

    input wire [   SESSIONS*`MTOE_STATE_W-1:0] tcp_state,
    input wire [     SESSIONS*`MTOE_SEQ_W-1:0] tcp_snd_lim,
    input wire [     SESSIONS*`MTOE_SEQ_W-1:0] frame_snd_nxt,
    input wire [                 SESSIONS-1:0] tmpl_ready,
    input wire [                 SESSIONS-1:0] conn_closing,
    input wire [SESSIONS*`MTOE_PAGE_CNT_W-1:0] buf_pages_used,
    input wire [                     PAGE_W:0] buf_free_pages,
    input wire                                 buf_rsv_ready,

    input wire                    ord_csum_req,
    input wire                    ord_rd_en,
    input wire [`MTOE_BEAT_W-1:0] ord_rd_beat,
    input wire [ `MTOE_SEQ_W-1:0] ord_ack,
    input wire                    ord_done,
    input wire                    arb_hold
);

  wire                      s_start_ready;
  wire                      s_order_tready;
  wire                      m_result_valid;
  wire [     SESSION_W-1:0] m_result_session;
  wire [`MTOE_RESULT_W-1:0] m_result_code;
  wire [   `MTOE_SEQ_W-1:0] m_result_seq;
  wire [SESSIONS*`MTOE_TYPES-1:0] order_ready;
  wire                      ord_req;
  wire [     SESSION_W-1:0] ord_session;
  wire [  `MTOE_TYPE_W-1:0] ord_type;
  wire [   `MTOE_LEN_W-1:0] ord_len;
  wire                      ord_csum_go;
  wire                      ord_csum_poison;
  wire [  `MTOE_CSUM_W-1:0] ord_psum;
  wire [  `MTOE_DATA_W-1:0] ord_rd_data;
  wire                      cmt_valid;
  wire [     SESSION_W-1:0] cmt_session;
  wire [   `MTOE_SEQ_W-1:0] cmt_seq;
  wire [   `MTOE_LEN_W-1:0] cmt_len;
  wire [  `MTOE_CSUM_W-1:0] cmt_sum;
  wire [  `MTOE_TYPE_W-1:0] cmt_type;
  wire [   `MTOE_SEQ_W-1:0] cmt_ack;
  wire                      bw_valid;
  wire [  `MTOE_DATA_W-1:0] bw_data;
  wire                      bw_last;
  wire                      spec_busy;
  wire [     SESSION_W-1:0] spec_busy_session;
  wire [      SESSIONS-1:0] wnd_blocked;
  wire                      exc_spec_valid;
  wire [   `MTOE_EXC_W-1:0] exc_spec_data;

  mtoe_tx_spec #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W),
      .PAGE_W   (PAGE_W)
  ) u_spec (
      .clk              (clk),
      .rst              (rst),
      .s_start_valid    (s_start_valid),
      .s_start_ready    (s_start_ready),
      .s_start_session  (s_start_session),
      .s_start_type     (s_start_type),
      .s_order_tdata    (s_order_tdata),
      .s_order_tkeep    (s_order_tkeep),
      .s_order_tvalid   (s_order_tvalid),
      .s_order_tready   (s_order_tready),
      .s_order_tlast    (s_order_tlast),
      .s_late_valid     (s_late_valid),
      .s_late_beat      (s_late_beat),
      .s_late_mask      (s_late_mask),
      .s_late_data      (s_late_data),
      .order_commit     (order_commit),
      .order_abort      (order_abort),
      .m_result_valid   (m_result_valid),
      .m_result_session (m_result_session),
      .m_result_code    (m_result_code),
      .m_result_seq     (m_result_seq),
      .order_ready      (order_ready),
      .prm_valid        (prm_valid),
      .prm_session      (prm_session),
      .prm_addr         (prm_addr),
      .prm_data         (prm_data),
      .tcp_state        (tcp_state),
      .tcp_snd_lim      (tcp_snd_lim),
      .frame_snd_nxt    (frame_snd_nxt),
      .tmpl_ready       (tmpl_ready),
      .conn_closing     (conn_closing),
      .buf_pages_used   (buf_pages_used),
      .buf_free_pages   (buf_free_pages),
      .buf_rsv_ready    (buf_rsv_ready),
      .ord_req          (ord_req),
      .ord_session      (ord_session),
      .ord_type         (ord_type),
      .ord_len          (ord_len),
      .ord_csum_req     (ord_csum_req),
      .ord_csum_go      (ord_csum_go),
      .ord_csum_poison  (ord_csum_poison),
      .ord_psum         (ord_psum),
      .ord_rd_en        (ord_rd_en),
      .ord_rd_beat      (ord_rd_beat),
      .ord_rd_data      (ord_rd_data),
      .ord_ack          (ord_ack),
      .ord_done         (ord_done),
      .arb_hold         (arb_hold),
      .cmt_valid        (cmt_valid),
      .cmt_session      (cmt_session),
      .cmt_seq          (cmt_seq),
      .cmt_len          (cmt_len),
      .cmt_sum          (cmt_sum),
      .cmt_type         (cmt_type),
      .cmt_ack          (cmt_ack),
      .bw_valid         (bw_valid),
      .bw_data          (bw_data),
      .bw_last          (bw_last),
      .spec_busy        (spec_busy),
      .spec_busy_session(spec_busy_session),
      .wnd_blocked      (wnd_blocked),
      .exc_spec_valid   (exc_spec_valid),
      .exc_spec_data    (exc_spec_data)
  );

  // Reset first
  reg first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @* if (first) assume (rst);

  // Frame engine: one checksum request per launched frame, then its end
  localparam FRAME_IDLE = 2'd0;
  localparam FRAME_SENT = 2'd1;
  localparam FRAME_SUMMED = 2'd2;
  reg [1:0] frame_state;
  always @(posedge clk) begin
    if (rst) frame_state <= FRAME_IDLE;
    else if (ord_req) frame_state <= FRAME_SENT;
    else if (ord_csum_req) frame_state <= FRAME_SUMMED;
    else if (ord_done) frame_state <= FRAME_IDLE;
  end
  always @* begin
    if (ord_csum_req) assume (frame_state == FRAME_SENT && !ord_req);
    if (ord_done) assume (frame_state == FRAME_SUMMED && !ord_req);
  end

  // Order bookkeeping at the ports
  wire start_fire = s_start_valid && s_start_ready;
  reg [1:0] owed;
  reg decided;
  reg abort_first;
  reg committed;
  always @(posedge clk) begin
    if (rst) begin
      owed        <= 2'd0;
      decided     <= 1'b0;
      abort_first <= 1'b0;
      committed   <= 1'b0;
    end else begin
      owed <= owed + start_fire - m_result_valid;
      if (start_fire) begin
        decided     <= order_commit || order_abort;
        abort_first <= order_abort;
        committed   <= cmt_valid;
      end else begin
        if (!decided && (order_commit || order_abort)) begin
          decided     <= 1'b1;
          abort_first <= order_abort;
        end
        if (cmt_valid) committed <= 1'b1;
      end
    end
  end
  wire abort_now = start_fire ? order_abort : (abort_first || (!decided && order_abort));

`ifdef SPEC_RESPONSE
  // Bounded response. The frame engine asks for the checksum at most
  // FRAME_LIMIT cycles after the launch (beat 5 at 10 Gb/s on an idle link),
  // and the longest message launches 117 cycles after its start, so every
  // accepted start has its result within RESULT_LIMIT cycles.
  localparam FRAME_LIMIT = 16;
  localparam LAUNCH_LIMIT = (1 << `MTOE_BEAT_W) - `MTOE_FIT_BEATS;
  localparam RESULT_LIMIT = LAUNCH_LIMIT + FRAME_LIMIT + 2;
  reg [4:0] since_launch;
  always @(posedge clk) begin
    if (rst) since_launch <= 5'd0;
    else if (ord_req) since_launch <= 5'd1;
    else if (since_launch != FRAME_LIMIT) since_launch <= since_launch + 1'b1;
  end
  always @* begin
    if (frame_state == FRAME_SENT && since_launch == FRAME_LIMIT) assume (ord_csum_req);
  end

  reg [7:0] age;
  reg [`MTOE_BEAT_W-1:0] launch_wait;
  reg [1:0] since_csum;
  always @(posedge clk) begin
    if (rst) begin
      age         <= 8'd0;
      launch_wait <= 0;
      since_csum  <= 2'd3;
    end else begin
      if (start_fire) begin
        age         <= 8'd1;
        launch_wait <= u_spec.look_fits ? {`MTOE_BEAT_W{1'b0}} : u_spec.start_wait;
      end else if (age != 8'hff) begin
        age <= age + 1'b1;
      end
      if (ord_csum_req) since_csum <= 2'd1;
      else if (since_csum != 2'd3) since_csum <= since_csum + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst && !first) begin
      // every start answered within the bound
      assert (!(owed != 2'd0 && age > RESULT_LIMIT));

      // the wait, the frame and the result step that make up the bound
      assert (!(owed != 2'd0 && u_spec.launch_wait_reg &&
                {1'b0, age} + u_spec.launch_count_reg != launch_wait + 9'd1));
      assert (launch_wait < LAUNCH_LIMIT);
      assert (!(owed != 2'd0 && frame_state == FRAME_SENT && age > since_launch + LAUNCH_LIMIT));
      assert (!(owed != 2'd0 && (frame_state == FRAME_SUMMED || u_spec.pend_reg) &&
                (since_csum > 2'd2 || age > since_csum + LAUNCH_LIMIT + FRAME_LIMIT)));

      // our counts follow the unit's own order, frame and checksum flags
      assert (owed == 2'd0 || owed == 2'd1);
      assert ((owed == 2'd1) == ((u_spec.active_reg && !u_spec.reported_reg) || m_result_valid));
      assert (!(owed == 2'd1 && frame_state == FRAME_SUMMED && since_csum == 2'd1 &&
                !u_spec.reported_reg && !u_spec.pend_reg));
      assert (!(owed == 2'd1 && frame_state == FRAME_SUMMED && since_csum == 2'd2 && !m_result_valid));
      assert (!(u_spec.active_reg && !u_spec.reported_reg && !u_spec.launch_wait_reg &&
                !u_spec.frame_reg && !u_spec.pend_reg));
      assert (!(owed == 2'd1 && u_spec.pend_reg && since_csum != 2'd1));
      assert (frame_state != 2'd3);
      assert (since_launch <= FRAME_LIMIT && since_csum != 2'd0);
      assert ((frame_state != FRAME_IDLE) == u_spec.frame_reg);
      assert (!(u_spec.launch_wait_reg && (u_spec.frame_reg || u_spec.csum_done_reg)));
      assert (!(u_spec.frame_reg && !u_spec.active_reg));
      assert (!(frame_state == FRAME_SUMMED && !u_spec.csum_done_reg));
      assert (!(frame_state == FRAME_SENT && u_spec.csum_done_reg));
    end
  end

  // Reachability
  always @(posedge clk) begin
    if (!rst && !first) begin
      cover (u_spec.launch_late && owed != 2'd0);
      cover (m_result_valid && launch_wait != 0 && since_csum == 2'd2);
    end
  end
`else
  always @(posedge clk) begin
    if (!rst && !first) begin
      // a result only for a start, and one order at a time
      assert (!(m_result_valid && owed == 2'd0 && !start_fire));
      assert (!(start_fire && owed != 2'd0 && !m_result_valid));
      assert (owed != 2'd2 && owed != 2'd3);

      // no commit for an aborted order, and one commit per order
      assert (!(cmt_valid && abort_now));
      assert (!(cmt_valid && committed && !start_fire));
      assert (!(cmt_valid && !ord_csum_go));
    end
  end

  // Reachability
  always @(posedge clk) begin
    if (!rst && !first) begin
      cover (cmt_valid);
      cover (m_result_valid && m_result_code == `MTOE_RES_ABORTED && frame_state != FRAME_IDLE);
      cover (ord_csum_poison && decided && abort_first);
      cover (cmt_valid && order_abort);
    end
  end

`endif

endmodule
