// Bound assertions for the speculative transmit controller and its staging
`include "mtoe_defs.vh"

module mtoe_tx_spec_chk #(
    parameter SESSIONS  = `MTOE_SESSIONS,
    parameter SESSION_W = 5
) (
    input logic clk,
    input logic rst,

    input logic                    s_start_valid,
    input logic                    s_start_ready,
    input logic [`MTOE_DATA_W-1:0] s_order_tdata,
    input logic [`MTOE_KEEP_W-1:0] s_order_tkeep,
    input logic                    s_order_tvalid,
    input logic                    s_order_tready,
    input logic                    s_order_tlast,

    input logic m_result_valid,

    input logic [                SESSION_W-1:0] s_start_session,
    input logic [             `MTOE_TYPE_W-1:0] s_start_type,
    input logic                                 look_ok,
    input logic [              `MTOE_LEN_W-1:0] look_len,
    input logic [SESSIONS*`MTOE_PAGE_CNT_W-1:0] buf_pages_used,

    input logic [SESSIONS*`MTOE_SEQ_W-1:0] tcp_snd_lim,

    input logic                        prm_valid,
    input logic [       SESSION_W-1:0] prm_session,
    input logic [`MTOE_PRM_ADDR_W-1:0] prm_addr,
    input logic [                31:0] prm_data,

    input logic                    ord_req,
    input logic [   SESSION_W-1:0] ord_session,
    input logic [`MTOE_TYPE_W-1:0] ord_type,
    input logic [ `MTOE_LEN_W-1:0] ord_len,

    input logic                   ord_csum_req,
    input logic                   ord_csum_go,
    input logic                   ord_csum_poison,
    input logic                   cmt_valid,
    input logic [  SESSION_W-1:0] cmt_session,
    input logic [`MTOE_SEQ_W-1:0] cmt_seq,
    input logic [`MTOE_LEN_W-1:0] cmt_len,
    input logic                   bw_valid,
    input logic                   bw_last,

    input logic ord_done,
    input logic arb_hold,

    input logic        active_reg,
    input logic        frame_reg,
    input logic        packet_open_reg,
    input logic [15:0] packet_count_reg
);

  localparam SEQ_W = `MTOE_SEQ_W;

  // Starts still owed a result
  logic [1:0] owed;
  wire start_fire = s_start_valid && s_start_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      owed <= 2'd0;
    end else begin
      owed <= owed + {1'b0, start_fire} - {1'b0, m_result_valid};
    end
  end

  // Committed beats still owed to the buffer
  logic [8:0] bw_owed;
  always_ff @(posedge clk) begin
    if (rst) begin
      bw_owed <= 9'd0;
    end else begin
      bw_owed <= bw_owed + (cmt_valid ? 9'((cmt_len + 7) >> 3) : 9'd0) - {8'd0, bw_valid};
    end
  end

  // Checksum request answer
  a_csum_one :
  assert property (@(posedge clk) disable iff (rst) ord_csum_req |-> (ord_csum_go ^ ord_csum_poison));
  a_csum_idle :
  assert property (@(posedge clk) disable iff (rst) !ord_csum_req |-> !ord_csum_go && !ord_csum_poison);

  // Commit only with go
  a_commit_go :
  assert property (@(posedge clk) disable iff (rst) cmt_valid |-> ord_csum_go);
  a_go_commit :
  assert property (@(posedge clk) disable iff (rst) ord_csum_go |-> cmt_valid);

  // One result per accepted start
  a_result_owed :
  assert property (@(posedge clk) disable iff (rst) m_result_valid |-> owed != 2'd0);
  a_start_resolved :
  assert property (@(posedge clk) disable iff (rst) start_fire |-> (owed == 2'd0) || (owed == 2'd1 && m_result_valid));

  // Start not ready while an order is open
  a_start_busy :
  assert property (@(posedge clk) disable iff (rst) active_reg |-> !s_start_ready);
  a_start_unresolved :
  assert property (@(posedge clk) disable iff (rst) (owed != 2'd0 && !m_result_valid) |-> !s_start_ready);
  a_start_reset :
  assert property (@(posedge clk) rst |-> !s_start_ready && !s_order_tready);

  // Held order state that stands in for the start-cycle values: the beat
  // count is zero while no packet is open, and a frame is open only with
  // its order
  a_count_closed :
  assert property (@(posedge clk) disable iff (rst) !packet_open_reg |-> packet_count_reg == 16'd0);
  a_frame_active :
  assert property (@(posedge clk) disable iff (rst) frame_reg |-> active_reg);

  // Fairness hold: from an order's frame end, no start while arb_hold stays high
  logic hold_seen;
  always_ff @(posedge clk) begin
    if (rst) begin
      hold_seen <= 1'b0;
    end else begin
      hold_seen <= ord_done || (hold_seen && arb_hold);
    end
  end

  a_start_hold :
  assert property (@(posedge clk) disable iff (rst) hold_seen && arb_hold |-> !s_start_ready);

  // Payload handshake: the strategy holds a beat until it is taken
  a_payload_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_order_tvalid && !s_order_tready |=> s_order_tvalid && $stable(
      s_order_tdata
  ) && $stable(
      s_order_tkeep
  ) && $stable(
      s_order_tlast
  ));

  // A start is taken only with room under the page cap for the length it
  // launches, judged on the page counts of the cycle before
  localparam CNT_W = `MTOE_PAGE_CNT_W;
  localparam PAGE_SHIFT = 8;

  logic [SESSIONS*CNT_W-1:0] used_before;
  always_ff @(posedge clk) used_before <= buf_pages_used;

  wire [CNT_W-1:0] start_used = used_before[s_start_session*CNT_W+:CNT_W];
  wire [`MTOE_LEN_W-1:0] start_pages = (look_len + `MTOE_LEN_W'(255)) >> PAGE_SHIFT;
  a_start_page_cap :
  assert property (@(posedge clk) disable iff (rst)
      start_fire && look_ok |-> 32'(start_used) + 32'(start_pages) <= `MTOE_SESSION_PAGE_CAP);

  // SND.NXT + len never passes the published send limit at a commit
  wire [SEQ_W-1:0] commit_end = cmt_seq + {{(SEQ_W - `MTOE_LEN_W) {1'b0}}, cmt_len};
  wire [SEQ_W-1:0] commit_limit = tcp_snd_lim[cmt_session*SEQ_W+:SEQ_W];
  wire [SEQ_W-1:0] commit_room = commit_limit - commit_end;
  a_commit_window :
  assert property (@(posedge clk) disable iff (rst) cmt_valid |-> !commit_room[SEQ_W-1]);

  // Every committed beat reaches the buffer before the next commit
  a_replay_done :
  assert property (@(posedge clk) disable iff (rst) cmt_valid |-> bw_owed == 9'd0);
  a_replay_owed :
  assert property (@(posedge clk) disable iff (rst) bw_valid |-> bw_owed != 9'd0);
  a_replay_last :
  assert property (@(posedge clk) disable iff (rst) bw_valid |-> (bw_last == (bw_owed == 9'd1)));

  // Message lengths as written on the parameter bus, unset after reset
  localparam TYPES = `MTOE_TYPES;
  localparam TYPE_W = `MTOE_TYPE_W;
  localparam LEN_W = `MTOE_LEN_W;
  localparam [`MTOE_AXIL_ADDR_W-1:0] PRM_BASE = 12'h100;
  localparam [`MTOE_AXIL_ADDR_W-1:0] LEN01_OFFSET = `MTOE_REG_MSG_LEN01 - PRM_BASE;
  localparam [`MTOE_AXIL_ADDR_W-1:0] LEN23_OFFSET = `MTOE_REG_MSG_LEN23 - PRM_BASE;

  logic [LEN_W-1:0] msg_len[SESSIONS*TYPES];
  logic [SESSIONS*TYPES-1:0] msg_set;

  wire len_write = prm_valid && (32'(prm_session) < SESSIONS) &&
      ((32'(prm_addr) == 32'(LEN01_OFFSET >> 2)) || (32'(prm_addr) == 32'(LEN23_OFFSET >> 2)));
  wire len_high_pair = (32'(prm_addr) == 32'(LEN23_OFFSET >> 2));

  always_ff @(posedge clk) begin
    if (rst) begin
      msg_set <= '0;
    end else if (len_write) begin
      msg_set[{prm_session, len_high_pair, 1'b0}] <= 1'b1;
      msg_set[{prm_session, len_high_pair, 1'b1}] <= 1'b1;
      msg_len[{prm_session, len_high_pair, 1'b0}] <= prm_data[LEN_W-1:0];
      msg_len[{prm_session, len_high_pair, 1'b1}] <= prm_data[16+:LEN_W];
    end
  end

  // Session, type and length of the last accepted start
  logic [SESSION_W-1:0] last_session;
  logic [TYPE_W-1:0] last_type;
  logic [LEN_W-1:0] last_len;
  logic last_len_set;

  wire [SESSION_W+TYPE_W-1:0] start_entry = {s_start_session, s_start_type};
  wire [LEN_W-1:0] start_len = msg_len[start_entry];
  wire start_len_set = msg_set[start_entry];

  always_ff @(posedge clk) begin
    if (rst) begin
      last_session <= '0;
      last_type    <= '0;
      last_len     <= '0;
      last_len_set <= 1'b0;
    end else if (start_fire) begin
      last_session <= s_start_session;
      last_type    <= s_start_type;
      last_len     <= start_len;
      last_len_set <= start_len_set;
    end
  end

  // Order fields at a launch request: the start of this cycle, else the
  // last one. A launched length was written and lies within 1 to the
  // longest message.
  wire [SESSION_W-1:0] expect_session = start_fire ? s_start_session : last_session;
  wire [TYPE_W-1:0] expect_type = start_fire ? s_start_type : last_type;
  wire [LEN_W-1:0] expect_len = start_fire ? start_len : last_len;
  wire expect_len_set = start_fire ? start_len_set : last_len_set;
  wire expect_len_legal = expect_len_set && (expect_len != '0) &&
      (32'(expect_len) <= `MTOE_MAX_ORDER_BYTES);

  a_ord_session :
  assert property (@(posedge clk) disable iff (rst) ord_req |-> ord_session == expect_session);
  a_ord_type :
  assert property (@(posedge clk) disable iff (rst) ord_req |-> ord_type == expect_type);
  a_ord_len :
  assert property (@(posedge clk) disable iff (rst)
      ord_req |-> expect_len_legal && ord_len == expect_len);

endmodule

// Overlay rule: the newest late write to a byte wins over older late writes
// and over the payload. The checker keeps its own copy of the newest late
// byte of every payload byte of the order.
module mtoe_tx_spec_stage_chk (
    input logic clk,
    input logic rst,

    input logic                    order_start,
    input logic                    order_idle,
    input logic                    field,
    input logic                    field_low,
    input logic                    late_reject,
    input logic [`MTOE_BEAT_W-1:0] late_beat,
    input logic [`MTOE_KEEP_W-1:0] late_bytes,
    input logic [`MTOE_DATA_W-1:0] late_data,
    input logic                    pay_valid,
    input logic                    pay_low,
    input logic [`MTOE_BEAT_W-1:0] pay_index,
    input logic [`MTOE_DATA_W-1:0] pay_merged,
    input logic [`MTOE_DATA_W-1:0] stage_reg  [0:`MTOE_FLOP_BEATS-1]
);

  localparam BEATS = `MTOE_MAX_ORDER_BYTES / `MTOE_KEEP_W;

  logic [`MTOE_KEEP_W-1:0] shadow_valid                         [0:BEATS-1];
  logic [`MTOE_DATA_W-1:0] shadow_data                          [0:BEATS-1];

  wire                     shadow_write = field && !late_reject;

  always_ff @(posedge clk) begin
    for (int beat = 0; beat < BEATS; beat++) begin
      if (rst || order_start) begin
        shadow_valid[beat] <= '0;
      end
      if (!rst && shadow_write && late_beat == beat) begin
        for (int i = 0; i < `MTOE_KEEP_W; i++) begin
          if (late_bytes[i]) begin
            shadow_valid[beat][i] <= 1'b1;
            shadow_data[beat][i*8+:8] <= late_data[i*8+:8];
          end
        end
      end
    end
  end

  // Flop beats hold the newest late bytes at all times
  logic flop_mismatch;
  always_comb begin
    flop_mismatch = 1'b0;
    for (int beat = 0; beat < `MTOE_FLOP_BEATS; beat++) begin
      for (int i = 0; i < `MTOE_KEEP_W; i++) begin
        if (shadow_valid[beat][i] && stage_reg[beat][i*8+:8] != shadow_data[beat][i*8+:8]) begin
          flop_mismatch = 1'b1;
        end
      end
    end
  end

  // A regfile beat is written with the newest late bytes merged in
  logic arrive_mismatch;
  always_comb begin
    arrive_mismatch = 1'b0;
    for (int i = 0; i < `MTOE_KEEP_W; i++) begin
      if (!order_start && shadow_valid[pay_index][i] && pay_merged[i*8+:8] != shadow_data[pay_index][i*8+:8] &&
          !(field && late_beat == pay_index && late_bytes[i])) begin
        arrive_mismatch = 1'b1;
      end
      if (field && !late_reject && late_beat == pay_index && late_bytes[i] &&
          pay_merged[i*8+:8] != late_data[i*8+:8]) begin
        arrive_mismatch = 1'b1;
      end
    end
  end

  a_flop_newest :
  assert property (@(posedge clk) disable iff (rst || order_start) !flop_mismatch);
  a_ram_newest :
  assert property (@(posedge clk) disable iff (rst) pay_valid && !pay_low |-> !arrive_mismatch);
  a_flop_arrive :
  assert property (@(posedge clk) disable iff (rst) pay_valid && pay_low |-> !arrive_mismatch);

  // A start comes only in an idle cycle, where only beat 0 can arrive
  a_start_idle :
  assert property (@(posedge clk) disable iff (rst) order_start |-> order_idle);
  a_idle_beat :
  assert property (@(posedge clk) disable iff (rst) order_idle |-> pay_index == '0);

  // Late fields for regfile beats that already arrived are never applied
  a_field_low_taken :
  assert property (@(posedge clk) disable iff (rst) field && field_low |-> !late_reject);

endmodule

bind mtoe_tx_spec mtoe_tx_spec_chk #(
    .SESSIONS (SESSIONS),
    .SESSION_W(SESSION_W)
) u_mtoe_tx_spec_chk (.*);

bind mtoe_tx_spec_stage mtoe_tx_spec_stage_chk u_mtoe_tx_spec_stage_chk (.*);
