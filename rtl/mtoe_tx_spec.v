// Speculative transmit controller
//
// One order at a time: we take the start and its payload packet, launch the
// frame (at once, or later for long messages so the payload can catch up),
// and answer the frame engine's checksum request with go or poison from the
// commit and abort strobes sampled so far. The first strobe decides and abort
// wins a tie. Every accepted start gets one result, and a committed order is
// replayed from staging to the retransmission buffer.
`include "mtoe_defs.vh"

module mtoe_tx_spec #(
    parameter SESSIONS  = `MTOE_SESSIONS,
    parameter SESSION_W = 5,
    parameter PAGE_W    = 10
) (
    input wire clk,
    input wire rst,

    // Order start
    input  wire                    s_start_valid,
    output wire                    s_start_ready,
    input  wire [   SESSION_W-1:0] s_start_session,
    input  wire [`MTOE_TYPE_W-1:0] s_start_type,

    // Order payload
    input  wire [`MTOE_DATA_W-1:0] s_order_tdata,
    input  wire [`MTOE_KEEP_W-1:0] s_order_tkeep,
    input  wire                    s_order_tvalid,
    output wire                    s_order_tready,
    input  wire                    s_order_tlast,

    // Late field
    input wire                    s_late_valid,
    input wire [`MTOE_BEAT_W-1:0] s_late_beat,
    input wire [`MTOE_KEEP_W-1:0] s_late_mask,
    input wire [`MTOE_DATA_W-1:0] s_late_data,

    // Commit and abort strobes
    input wire order_commit,
    input wire order_abort,

    // Order result
    output wire                      m_result_valid,
    output wire [     SESSION_W-1:0] m_result_session,
    output wire [`MTOE_RESULT_W-1:0] m_result_code,
    output wire [   `MTOE_SEQ_W-1:0] m_result_seq,

    output wire [SESSIONS*`MTOE_TYPES-1:0] order_ready,

    // Session parameter writes
    input wire                        prm_valid,
    input wire [       SESSION_W-1:0] prm_session,
    input wire [`MTOE_PRM_ADDR_W-1:0] prm_addr,
    input wire [                31:0] prm_data,

    // Published state
    input wire [   SESSIONS*`MTOE_STATE_W-1:0] tcp_state,
    input wire [     SESSIONS*`MTOE_SEQ_W-1:0] tcp_snd_lim,
    input wire [     SESSIONS*`MTOE_SEQ_W-1:0] frame_snd_nxt,
    input wire [                 SESSIONS-1:0] tmpl_ready,
    input wire [                 SESSIONS-1:0] conn_closing,
    input wire [SESSIONS*`MTOE_PAGE_CNT_W-1:0] buf_pages_used,
    input wire [                     PAGE_W:0] buf_free_pages,
    input wire                                 buf_rsv_ready,

    // Order frame
    output wire                    ord_req,
    output wire [   SESSION_W-1:0] ord_session,
    output wire [`MTOE_TYPE_W-1:0] ord_type,
    output wire [ `MTOE_LEN_W-1:0] ord_len,
    input  wire                    ord_csum_req,
    output wire                    ord_csum_go,
    output wire                    ord_csum_poison,
    output wire [`MTOE_CSUM_W-1:0] ord_psum,
    input  wire                    ord_rd_en,
    input  wire [`MTOE_BEAT_W-1:0] ord_rd_beat,
    output wire [`MTOE_DATA_W-1:0] ord_rd_data,
    input  wire [ `MTOE_SEQ_W-1:0] ord_ack,
    input  wire                    ord_done,
    input  wire                    arb_hold,

    // Commit broadcast
    output wire                    cmt_valid,
    output wire [   SESSION_W-1:0] cmt_session,
    output wire [ `MTOE_SEQ_W-1:0] cmt_seq,
    output wire [ `MTOE_LEN_W-1:0] cmt_len,
    output wire [`MTOE_CSUM_W-1:0] cmt_sum,
    output wire [`MTOE_TYPE_W-1:0] cmt_type,
    output wire [ `MTOE_SEQ_W-1:0] cmt_ack,

    // Committed payload to the buffer
    output wire                    bw_valid,
    output wire [`MTOE_DATA_W-1:0] bw_data,
    output wire                    bw_last,

    output wire                 spec_busy,
    output wire [SESSION_W-1:0] spec_busy_session,
    output wire [ SESSIONS-1:0] wnd_blocked,

    // Exceptions
    output wire                   exc_spec_valid,
    output wire [`MTOE_EXC_W-1:0] exc_spec_data
);

  localparam LEN_W = `MTOE_LEN_W;
  localparam SEQ_W = `MTOE_SEQ_W;
  localparam KEEP_W = `MTOE_KEEP_W;
  localparam BEAT_W = `MTOE_BEAT_W;
  localparam TYPE_W = `MTOE_TYPE_W;
  localparam STATE_W = `MTOE_STATE_W;
  localparam RESULT_W = `MTOE_RESULT_W;
  localparam COUNT_W = 16;
  localparam [BEAT_W-1:0] FIT_BEATS = `MTOE_FIT_BEATS;

  // Message table and readiness
  wire              look_ok;
  wire [ LEN_W-1:0] look_len;
  wire [BEAT_W-1:0] look_last;
  wire [KEEP_W-1:0] look_keep;
  wire              look_fits;
  wire [ SEQ_W-1:0] look_snd_nxt;

  mtoe_tx_spec_ready #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W),
      .PAGE_W   (PAGE_W)
  ) u_ready (
      .clk           (clk),
      .rst           (rst),
      .prm_valid     (prm_valid),
      .prm_session   (prm_session),
      .prm_addr      (prm_addr),
      .prm_data      (prm_data),
      .tcp_state     (tcp_state),
      .tcp_snd_lim   (tcp_snd_lim),
      .frame_snd_nxt (frame_snd_nxt),
      .tmpl_ready    (tmpl_ready),
      .conn_closing  (conn_closing),
      .buf_pages_used(buf_pages_used),
      .buf_free_pages(buf_free_pages),
      .look_session  (s_start_session),
      .look_type     (s_start_type),
      .look_ok       (look_ok),
      .look_len      (look_len),
      .look_last     (look_last),
      .look_keep     (look_keep),
      .look_fits     (look_fits),
      .look_snd_nxt  (look_snd_nxt),
      .order_ready   (order_ready),
      .wnd_blocked   (wnd_blocked)
  );

  // Order registers
  reg active_reg;
  reg [SESSION_W-1:0] session_reg;
  reg [TYPE_W-1:0] type_reg;
  reg [LEN_W-1:0] len_reg;
  reg [BEAT_W-1:0] last_reg;
  reg [KEEP_W-1:0] keep_reg;
  reg [SEQ_W-1:0] seq_reg;
  reg decided_reg;
  reg commit_reg;
  reg abort_reg;
  reg reported_reg;
  reg launch_wait_reg;
  reg [BEAT_W-1:0] launch_count_reg;
  reg frame_reg;
  reg csum_done_reg;
  reg pend_reg;
  reg [RESULT_W-1:0] pend_code_reg;
  reg hold_reg;

  // Payload packet registers
  reg packet_open_reg;
  reg packet_staged_reg;
  reg [COUNT_W-1:0] packet_count_reg;
  reg length_error_reg;

  wire stage_reject;
  wire stage_payload_ok;
  wire stage_late_fold;
  wire stage_fold_busy;
  wire stage_replay_busy;

  // Start
  // A start that will be refused needs no pages, so it is taken while the
  // reservation refills, including the first cycle after reset.
  wire start_ready = !rst && !active_reg && !packet_open_reg && !stage_replay_busy &&
      (buf_rsv_ready || !look_ok) && !(hold_reg && arb_hold);
  wire start_fire = s_start_valid && start_ready;
  wire start_go = start_fire && look_ok;
  wire start_refuse = start_fire && !look_ok;

  assign s_start_ready = start_ready;

  // Values of the order in its start cycle and after. A start is taken only
  // when no order and no payload packet is open, so we pick the start-cycle
  // lookup with that idle flag, which comes straight from flops, rather than
  // with the start itself.
  wire order_idle = !active_reg && !packet_open_reg;
  wire order_on = start_go || active_reg;
  wire [SESSION_W-1:0] session_cur = start_fire ? s_start_session : session_reg;
  wire [KEEP_W-1:0] keep_cur = order_idle ? look_keep : keep_reg;
  wire [SEQ_W-1:0] seq_cur = start_fire ? look_snd_nxt : seq_reg;

  // Strobes: the order takes them until it is decided, reported or past
  // its checksum request. A refused start swallows its own cycle's strobes.
  // The order flags are clear in an idle cycle, where only a start makes the
  // order live.
  wire held_live = active_reg && !decided_reg && !reported_reg && !csum_done_reg;
  wire live = order_idle ? start_go : held_live;
  wire commit_take = live && order_commit && !order_abort;
  wire abort_take = live && order_abort;
  wire abort_convert = active_reg && pend_reg && !decided_reg && order_abort && (pend_code_reg == `MTOE_RES_DEADLINE);
  wire abort_used = abort_take || abort_convert;
  wire commit_late = order_commit && !commit_take && !(order_abort && abort_used) && !start_refuse;
  wire abort_late = order_abort && !abort_used && !start_refuse;
  wire field_take = s_late_valid && live;
  wire field_late = (s_late_valid && !live && !start_refuse) || (field_take && stage_reject);

  // Payload packet. The beat count is zero whenever no packet is open, so
  // it needs no select by the start.
  wire pay_ready = !rst && (packet_open_reg || start_fire);
  wire pay_fire = s_order_tvalid && pay_ready;
  wire packet_staged = order_idle ? start_go : packet_staged_reg;
  wire length_error_cur = order_idle ? 1'b0 : length_error_reg;
  wire [COUNT_W-1:0] last_wide = {{(COUNT_W - BEAT_W) {1'b0}}, last_reg};
  wire held_last = (packet_count_reg == last_wide);
  wire pay_in_order = order_idle || (packet_count_reg <= last_wide);
  wire pay_last = order_idle ? (look_last == {BEAT_W{1'b0}}) : held_last;
  wire pay_stage = pay_fire && packet_staged && pay_in_order;
  wire length_bad = (s_order_tlast != pay_last) || (s_order_tlast && (s_order_tkeep != keep_cur));
  wire length_now = pay_fire && packet_staged && !length_error_cur && length_bad;
  wire length_exc = pay_fire && s_order_tlast && packet_staged && (length_error_cur || length_now);
  wire [  COUNT_W-1:0] packet_next_count = (packet_count_reg == {COUNT_W{1'b1}}) ? packet_count_reg : packet_count_reg + 1'b1;

  assign s_order_tready = pay_ready;

  // Launch
  wire launch_start = start_go && look_fits;
  wire launch_late = launch_wait_reg && (launch_count_reg == {BEAT_W{1'b0}}) && !abort_reg && !reported_reg;

  // A start launches only when no order is open and a late launch only
  // while one is, so the order fields are picked with the idle flag from
  // flops rather than with the start's readiness compare.
  assign ord_req     = launch_start || launch_late;
  assign ord_session = order_idle ? s_start_session : session_reg;
  assign ord_type    = order_idle ? s_start_type : type_reg;
  assign ord_len     = order_idle ? look_len : len_reg;

  // Session state and window at the checksum request. We keep the end of
  // the order in sequence space and the session as a one-hot word in flops,
  // so the limit published in this cycle only passes an and-or select and
  // one compare. SND.NXT + len is within the limit when limit - end is not
  // negative modulo 2^32, and bit 31 of that difference is the xor of both
  // bits 31 with the borrow out of bits 30:0.
  reg [SEQ_W-1:0] order_end_reg;
  reg [SESSIONS-1:0] session_hot_reg;

  always @(posedge clk) begin
    if (rst) begin
      order_end_reg   <= {SEQ_W{1'b0}};
      session_hot_reg <= {SESSIONS{1'b0}};
    end else begin
      order_end_reg <= seq_reg + {{(SEQ_W - LEN_W) {1'b0}}, len_reg};
      if (start_fire) begin
        session_hot_reg <= {{(SESSIONS - 1) {1'b0}}, 1'b1} << s_start_session;
      end
    end
  end

  reg [SEQ_W-1:0] order_limit;
  integer limit_session;
  always @(*) begin
    order_limit = {SEQ_W{1'b0}};
    for (limit_session = 0; limit_session < SESSIONS; limit_session = limit_session + 1) begin
      order_limit = order_limit |
          (tcp_snd_lim[limit_session*SEQ_W+:SEQ_W] & {SEQ_W{session_hot_reg[limit_session]}});
    end
  end

  wire [STATE_W-1:0] order_state = tcp_state[session_reg*STATE_W+:STATE_W];
  // Borrow out of bits 30:0, as a tree of less and equal flags so that its
  // depth grows with the log of the width
  function less_than;
    input [SEQ_W-2:0] a;
    input [SEQ_W-2:0] b;
    reg [SEQ_W-1:0] less;
    reg [SEQ_W-1:0] equal;
    integer span;
    integer i;
    begin
      less  = {1'b0, ~a & b};
      equal = {1'b1, ~(a ^ b)};
      for (span = 1; span < SEQ_W; span = span * 2) begin
        for (i = 0; i + span < SEQ_W; i = i + 2 * span) begin
          less[i]  = less[i+span] | (equal[i+span] & less[i]);
          equal[i] = equal[i+span] & equal[i];
        end
      end
      less_than = less[0];
    end
  endfunction

  wire limit_below = less_than(order_limit[SEQ_W-2:0], order_end_reg[SEQ_W-2:0]);
  wire window_ok = !(order_limit[SEQ_W-1] ^ order_end_reg[SEQ_W-1] ^ limit_below);
  wire state_ok = (order_state == `MTOE_ST_ESTABLISHED) || (order_state == `MTOE_ST_CLOSE_WAIT);

  // Checksum request: go or poison from the order state, this cycle's strobes
  // and the published session state and send limit. A frame is open only
  // while its order is, so the request never meets a start, and the strobes
  // and payload checks here use the held order alone to keep the start-cycle
  // lookup off the go path.
  wire csum_valid = ord_csum_req && frame_reg && !csum_done_reg;
  wire held_fire = !rst && s_order_tvalid && packet_open_reg && packet_staged_reg;
  wire held_bad = (s_order_tlast != held_last) || (s_order_tlast && (s_order_tkeep != keep_reg));
  wire held_length = held_fire && !length_error_reg && held_bad;
  wire commit_all = commit_reg || (held_live && order_commit && !order_abort);
  wire abort_all = abort_reg || (held_live && order_abort);
  // Only a field that the staging folds holds up the sum. A field for a
  // received regfile beat is refused and bytes past the message are
  // dropped, so neither can delay the order.
  wire fold_now = stage_fold_busy || (held_live && s_late_valid && stage_late_fold);
  wire payload_all = stage_payload_ok && !length_error_reg && !held_length;
  wire go = csum_valid && commit_all && !abort_all && payload_all && !fold_now && state_ok && window_ok;

  reg [RESULT_W-1:0] csum_code;
  always @(*) begin
    if (held_length) begin
      csum_code = `MTOE_RES_LENGTH;
    end else if (abort_all) begin
      csum_code = `MTOE_RES_ABORTED;
    end else if (!commit_all || !payload_all || fold_now) begin
      csum_code = `MTOE_RES_DEADLINE;
    end else if (!state_ok) begin
      csum_code = `MTOE_RES_STATE;
    end else if (!window_ok) begin
      csum_code = `MTOE_RES_WINDOW;
    end else begin
      csum_code = `MTOE_RES_SENT;
    end
  end

  assign ord_csum_go     = go;
  assign ord_csum_poison = ord_csum_req && !go;

  // Result selection
  reg                result_fire;
  reg [RESULT_W-1:0] result_code;
  always @(*) begin
    result_fire = 1'b0;
    result_code = `MTOE_RES_REFUSED;
    if (start_refuse) begin
      result_fire = 1'b1;
    end else if (order_on && !reported_reg) begin
      if (pend_reg) begin
        result_fire = 1'b1;
        result_code = abort_convert ? `MTOE_RES_ABORTED : pend_code_reg;
      end else if (!csum_valid && !csum_done_reg && abort_take) begin
        result_fire = 1'b1;
        result_code = `MTOE_RES_ABORTED;
      end else if (!csum_valid && !csum_done_reg && length_now) begin
        result_fire = 1'b1;
        result_code = `MTOE_RES_LENGTH;
      end
    end
  end

  wire deadline_exc = pend_reg && !reported_reg && !abort_convert && (pend_code_reg == `MTOE_RES_DEADLINE);

  // Next order state
  reg reported_next;
  reg frame_next;
  reg launch_wait_next;
  reg [BEAT_W-1:0] launch_count_next;
  reg pend_next;
  reg active_next;
  // A message of B beats launches B - 11 cycles after its start
  wire [BEAT_W-1:0] start_wait = look_last - FIT_BEATS;
  always @(*) begin
    reported_next = reported_reg || (result_fire && !start_refuse);
    frame_next = (frame_reg && !ord_done) || ord_req;
    pend_next = csum_valid && !reported_reg;
    launch_wait_next = launch_wait_reg;
    launch_count_next = launch_count_reg;
    if (start_go && !look_fits) begin
      launch_wait_next  = 1'b1;
      launch_count_next = start_wait;
    end else if (launch_wait_reg) begin
      if (abort_reg || reported_reg || (launch_count_reg == {BEAT_W{1'b0}})) begin
        launch_wait_next = 1'b0;
      end else begin
        launch_count_next = launch_count_reg - 1'b1;
      end
    end
    active_next = order_on && !(reported_next && !frame_next && !launch_wait_next && !pend_next);
  end

  always @(posedge clk) begin
    if (rst) begin
      active_reg       <= 1'b0;
      decided_reg      <= 1'b0;
      commit_reg       <= 1'b0;
      abort_reg        <= 1'b0;
      reported_reg     <= 1'b0;
      launch_wait_reg  <= 1'b0;
      launch_count_reg <= {BEAT_W{1'b0}};
      frame_reg        <= 1'b0;
      csum_done_reg    <= 1'b0;
      pend_reg         <= 1'b0;
      pend_code_reg    <= `MTOE_RES_SENT;
      hold_reg         <= 1'b0;
    end else begin
      active_reg       <= active_next;
      launch_count_reg <= launch_count_next;
      frame_reg        <= frame_next;
      pend_reg         <= pend_next;
      pend_code_reg    <= csum_code;
      hold_reg         <= (ord_done && frame_reg) || (hold_reg && arb_hold);
      if (active_next) begin
        decided_reg     <= decided_reg || commit_take || abort_used;
        commit_reg      <= commit_reg || commit_take;
        abort_reg       <= abort_reg || abort_used;
        reported_reg    <= reported_next;
        launch_wait_reg <= launch_wait_next;
        csum_done_reg   <= csum_done_reg || csum_valid;
      end else begin
        decided_reg     <= 1'b0;
        commit_reg      <= 1'b0;
        abort_reg       <= 1'b0;
        reported_reg    <= 1'b0;
        launch_wait_reg <= 1'b0;
        csum_done_reg   <= 1'b0;
      end
    end
  end

  // Order fields, loaded at the start
  always @(posedge clk) begin
    if (rst) begin
      session_reg <= {SESSION_W{1'b0}};
      type_reg    <= {TYPE_W{1'b0}};
      len_reg     <= {LEN_W{1'b0}};
      last_reg    <= {BEAT_W{1'b0}};
      keep_reg    <= {KEEP_W{1'b0}};
      seq_reg     <= {SEQ_W{1'b0}};
    end else if (start_fire) begin
      session_reg <= s_start_session;
      type_reg    <= s_start_type;
      len_reg     <= look_len;
      last_reg    <= look_last;
      keep_reg    <= look_keep;
      seq_reg     <= look_snd_nxt;
    end
  end

  // Payload packet state
  always @(posedge clk) begin
    if (rst) begin
      packet_open_reg   <= 1'b0;
      packet_staged_reg <= 1'b0;
      packet_count_reg  <= {COUNT_W{1'b0}};
      length_error_reg  <= 1'b0;
    end else begin
      if (pay_fire && s_order_tlast) begin
        packet_open_reg  <= 1'b0;
        packet_count_reg <= {COUNT_W{1'b0}};
      end else if (pay_fire) begin
        packet_open_reg  <= 1'b1;
        packet_count_reg <= packet_next_count;
      end else if (start_fire) begin
        packet_open_reg  <= 1'b1;
        packet_count_reg <= {COUNT_W{1'b0}};
      end
      if (start_fire) begin
        packet_staged_reg <= start_go;
      end
      length_error_reg <= length_error_cur || length_now;
    end
  end

  // Staging, late fields and payload sum
  mtoe_tx_spec_stage u_stage (
      .clk         (clk),
      .rst         (rst),
      .order_start (start_go),
      .order_idle  (order_idle),
      .start_last  (look_last),
      .start_mask  (look_keep),
      .order_last  (last_reg),
      .order_mask  (keep_reg),
      .pay_valid   (pay_stage),
      .pay_index   (packet_count_reg[BEAT_W-1:0]),
      .pay_data    (s_order_tdata),
      .pay_last    (pay_last),
      .late_valid  (field_take),
      .late_beat   (s_late_beat),
      .late_mask   (s_late_mask),
      .late_data   (s_late_data),
      .late_reject (stage_reject),
      .rd_en       (ord_rd_en),
      .rd_beat     (ord_rd_beat),
      .rd_data     (ord_rd_data),
      .psum        (ord_psum),
      .payload_ok  (stage_payload_ok),
      .late_fold   (stage_late_fold),
      .fold_busy   (stage_fold_busy),
      .replay_start(go),
      .replay_busy (stage_replay_busy),
      .bw_valid    (bw_valid),
      .bw_data     (bw_data),
      .bw_last     (bw_last)
  );

  // Result port
  reg                 result_valid_reg;
  reg [SESSION_W-1:0] result_session_reg;
  reg [ RESULT_W-1:0] result_code_reg;
  reg [    SEQ_W-1:0] result_seq_reg;

  always @(posedge clk) begin
    if (rst) begin
      result_valid_reg   <= 1'b0;
      result_session_reg <= {SESSION_W{1'b0}};
      result_code_reg    <= `MTOE_RES_SENT;
      result_seq_reg     <= {SEQ_W{1'b0}};
    end else begin
      result_valid_reg <= result_fire;
      if (result_fire) begin
        result_session_reg <= session_cur;
        result_code_reg    <= result_code;
        result_seq_reg     <= seq_cur;
      end
    end
  end

  assign m_result_valid    = result_valid_reg;
  assign m_result_session  = result_session_reg;
  assign m_result_code     = result_code_reg;
  assign m_result_seq      = result_seq_reg;

  // Commit broadcast
  assign cmt_valid         = go;
  assign cmt_session       = session_reg;
  assign cmt_seq           = seq_reg;
  assign cmt_len           = len_reg;
  assign cmt_sum           = ord_psum;
  assign cmt_type          = type_reg;
  assign cmt_ack           = ord_ack;

  assign spec_busy         = active_reg;
  assign spec_busy_session = session_reg;

  // Exceptions
  mtoe_tx_spec_exc #(
      .SESSION_W(SESSION_W)
  ) u_exc (
      .clk         (clk),
      .rst         (rst),
      .session     (session_cur),
      .seq         (seq_cur),
      .deadline    (deadline_exc),
      .length      (length_exc),
      .length_beats(packet_next_count),
      .late_commit (commit_late),
      .late_abort  (abort_late),
      .late_field  (field_late),
      .field_beat  (s_late_beat),
      .field_mask  (s_late_mask),
      .exc_valid   (exc_spec_valid),
      .exc_data    (exc_spec_data)
  );

endmodule
