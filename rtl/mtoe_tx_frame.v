// Transmit frame engine
//
// Each launch (an order, or a frame granted by the arbiter) reads its template
// a word per cycle, stamps the per-frame fields and both checksums, realigns
// the payload and queues the beats in front of the MAC. An order's checksum
// beat is assembled again every cycle until the MAC takes beat 5, so its
// payload bytes and the final payload sum come from the same moment. A higher-class launch
// cuts a lower-class frame: one beat with tlast and tuser follows the head.
`include "mtoe_defs.vh"

module mtoe_tx_frame #(
    parameter SESSIONS  = `MTOE_SESSIONS,
    parameter SESSION_W = 5
) (
    input wire clk,
    input wire rst,

    // MAC transmit
    output wire [`MTOE_DATA_W-1:0] m_mac_tx_tdata,
    output wire [`MTOE_KEEP_W-1:0] m_mac_tx_tkeep,
    output wire                    m_mac_tx_tvalid,
    input  wire                    m_mac_tx_tready,
    output wire                    m_mac_tx_tlast,
    output wire                    m_mac_tx_tuser,

    // Order frame
    input  wire                    ord_req,
    input  wire [   SESSION_W-1:0] ord_session,
    input  wire [`MTOE_TYPE_W-1:0] ord_type,
    input  wire [ `MTOE_LEN_W-1:0] ord_len,
    output wire                    ord_csum_req,
    input  wire                    ord_csum_go,
    input  wire                    ord_csum_poison,
    input  wire [`MTOE_CSUM_W-1:0] ord_psum,
    output wire                    ord_rd_en,
    output wire [`MTOE_BEAT_W-1:0] ord_rd_beat,
    input  wire [`MTOE_DATA_W-1:0] ord_rd_data,
    output wire [ `MTOE_SEQ_W-1:0] ord_ack,
    output wire                    ord_done,

    // Commit and open
    input wire                   cmt_valid,
    input wire [  SESSION_W-1:0] cmt_session,
    input wire [`MTOE_LEN_W-1:0] cmt_len,
    input wire                   open_valid,
    input wire [  SESSION_W-1:0] open_session,
    input wire [`MTOE_SEQ_W-1:0] open_isn,

    // Frames from the arbiter
    input  wire                     fs_valid,
    output wire                     fs_ready,
    input  wire [    SESSION_W-1:0] fs_session,
    input  wire [  `MTOE_STX_W-1:0] fs_kind,
    input  wire [`MTOE_FLAGS_W-1:0] fs_flags,
    input  wire [ `MTOE_SLOT_W-1:0] fs_slot,
    input  wire [  `MTOE_SEQ_W-1:0] fs_seq,
    input  wire [  `MTOE_LEN_W-1:0] fs_len,
    input  wire [ `MTOE_CSUM_W-1:0] fs_sum,
    input  wire                     fs_cut,
    input  wire                     fs_cuttable,
    input  wire                     fs_rr_release,
    output wire                     fs_end_valid,
    output wire [    SESSION_W-1:0] fs_end_session,
    output wire [  `MTOE_STX_W-1:0] fs_end_kind,
    output wire                     fs_end_cut,
    output wire                     fs_end_poison,
    output wire                     fs_end_sent,

    // Retransmission payload
    input  wire                    rr_data_valid,
    output wire                    rr_data_ready,
    input  wire [`MTOE_DATA_W-1:0] rr_data,
    output wire                    rr_done,

    // Template reads
    output wire                               tr_en,
    output wire [              SESSION_W-1:0] tr_session,
    output wire [           `MTOE_SLOT_W-1:0] tr_slot,
    output wire [      `MTOE_SLOT_WORD_W-1:0] tr_word,
    input  wire [           `MTOE_DATA_W-1:0] tr_data,
    input  wire [               SESSIONS-1:0] tr_vlan,
    input  wire [               SESSIONS-1:0] tr_ts,
    input  wire [SESSIONS*`MTOE_WSCALE_W-1:0] tr_shift,
    input  wire [               SESSIONS-1:0] tr_syn_ws,
    input  wire [               SESSIONS-1:0] tr_syn_ts,
    input  wire [               SESSIONS-1:0] synack_ready,

    // Published state
    input  wire [SESSIONS*`MTOE_SEQ_W-1:0] tcp_rcv_nxt,
    input  wire [SESSIONS*`MTOE_SEQ_W-1:0] tcp_rcv_lim,
    output wire                            ts_rd_valid,
    output wire [           SESSION_W-1:0] ts_rd_session,
    input  wire [          `MTOE_TS_W-1:0] ts_rd_data,
    input  wire [SESSIONS*`MTOE_SEQ_W-1:0] tcp_snd_una,
    input  wire [          `MTOE_TS_W-1:0] ts_now,
    output wire [SESSIONS*`MTOE_SEQ_W-1:0] frame_snd_nxt,
    output wire [            SESSIONS-1:0] frame_busy
);

  localparam OVL_BYTES = 56;
  localparam OVL_FIRST_BEAT = 2;
  localparam OVL_LAST_BEAT = 8;
  localparam QUEUE_DEPTH = 3;
  localparam [7:0] CSUM_BEAT = `MTOE_CSUM_BEAT;
  localparam [7:0] READY_BEAT = CSUM_BEAT - 1'b1;
  localparam [7:0] AFTER_HOLD_BEAT = CSUM_BEAT + 1'b1;
  localparam [7:0] IP_CSUM_BEAT = 8'd3;
  // The shortest header ends in beat 6, so beats 0 to 5 never carry payload
  localparam [7:0] MIN_SPLIT = `MTOE_HDR_BASE / 8;
  localparam [2:0] IP_CSUM_LANE = 3'd0;
  localparam [2:0] TCP_CSUM_LANE = 3'd2;
  localparam [2:0] TAG_LANES = 3'd4;
  localparam [2:0] SPLIT_SHORT = 3'd2;
  localparam [`MTOE_KEEP_W-1:0] KEEP_ALL = {`MTOE_KEEP_W{1'b1}};

  // 16-bit words of the IP addresses and ports in beats 3 to 5, without and
  // with a tag
  localparam [3:0] ADDR_WORDS_B3 = 4'b1110;
  localparam [3:0] ADDR_WORDS_B4 = 4'b0111;
  localparam [3:0] ADDR_WORDS_B3_TAG = 4'b1000;
  localparam [3:0] ADDR_WORDS_B4_TAG = 4'b1111;
  localparam [3:0] ADDR_WORDS_B5_TAG = 4'b0001;
  localparam ADDR_SUM_W = 19;

  // Frame classes, higher cuts lower
  localparam CLASS_W = 2;
  localparam [CLASS_W-1:0] CLASS_CTRL = 2'd0;
  localparam [CLASS_W-1:0] CLASS_RTO = 2'd1;
  localparam [CLASS_W-1:0] CLASS_FAST = 2'd2;
  localparam [CLASS_W-1:0] CLASS_ORDER = 2'd3;

  localparam [`MTOE_FLAGS_W-1:0] ORDER_FLAGS = (1 << `MTOE_FLAG_ACK) | (1 << `MTOE_FLAG_PSH);

  function [CLASS_W-1:0] class_of;
    input [`MTOE_STX_W-1:0] kind;
    case (kind)
      `MTOE_STX_ORDER: class_of = CLASS_ORDER;
      `MTOE_STX_RTX_FAST: class_of = CLASS_FAST;
      `MTOE_STX_RTX_RTO: class_of = CLASS_RTO;
      default: class_of = CLASS_CTRL;
    endcase
  endfunction

  function [15:0] ones_add;
    input [15:0] a;
    input [15:0] b;
    reg [16:0] sum;
    begin
      sum = {1'b0, a} + {1'b0, b};
      ones_add = sum[15:0] + {15'd0, sum[16]};
    end
  endfunction

  // Payload beat, template read, payload read and beat present, for one beat
  localparam PLAN_W = `MTOE_BEAT_W + 3;

  function [PLAN_W-1:0] beat_plan;
    input [7:0] beat;
    input [7:0] split_beat;
    input [7:0] pay_beats;
    input [7:0] beats;
    reg [7:0] index;
    begin
      index = beat - split_beat;
      beat_plan = {
        index[`MTOE_BEAT_W-1:0],
        (beat < MIN_SPLIT) || (beat <= split_beat),
        (beat >= MIN_SPLIT) && (beat >= split_beat) && (index < pay_beats),
        (beat < MIN_SPLIT) || (beat < beats)
      };
    end
  endfunction

  function [63:0] lanes;
    input [7:0] mask;
    integer k;
    begin
      for (k = 0; k < 8; k = k + 1) begin
        lanes[k*8+:8] = {8{mask[k]}};
      end
    end
  endfunction

  // Output queue, entry 0 drives the MAC
  reg [`MTOE_DATA_W-1:0] q_data_reg  [0:QUEUE_DEPTH-1];
  reg [`MTOE_KEEP_W-1:0] q_keep_reg  [0:QUEUE_DEPTH-1];
  reg [ QUEUE_DEPTH-1:0] q_valid_reg;
  reg [ QUEUE_DEPTH-1:0] q_last_reg;
  reg [ QUEUE_DEPTH-1:0] q_user_reg;
  reg [ QUEUE_DEPTH-1:0] q_tail_reg;
  reg [ QUEUE_DEPTH-1:0] q_ready_reg;

  assign m_mac_tx_tdata  = q_data_reg[0];
  assign m_mac_tx_tkeep  = q_keep_reg[0];
  assign m_mac_tx_tvalid = q_valid_reg[0];
  assign m_mac_tx_tlast  = q_last_reg[0];
  assign m_mac_tx_tuser  = q_user_reg[0];

  wire pop = q_valid_reg[0] && m_mac_tx_tready;
  wire pop_ready = pop && q_ready_reg[0];
  wire head_last = q_valid_reg[0] && q_last_reg[0] && !q_tail_reg[0];

  // Frame in progress
  reg cur_active_reg;
  reg [SESSION_W-1:0] cur_session_reg;
  reg [`MTOE_SLOT_W-1:0] cur_slot_reg;
  reg [`MTOE_STX_W-1:0] cur_kind_reg;
  reg [CLASS_W-1:0] cur_class_reg;
  reg cur_cuttable_reg;
  reg [7:0] issue_beat_reg;
  reg issue_done_reg;

  wire cur_order = (cur_class_reg == CLASS_ORDER);
  wire cur_rtx = (cur_class_reg == CLASS_FAST) || (cur_class_reg == CLASS_RTO);

  // What is left of a cut frame
  reg tail_active_reg;
  reg [SESSION_W-1:0] tail_session_reg;
  reg [`MTOE_STX_W-1:0] tail_kind_reg;
  reg tail_rtx_reg;

  // Order waiting for the link
  reg ord_pend_reg;
  reg [SESSION_W-1:0] pend_session_reg;
  reg [`MTOE_TYPE_W-1:0] pend_type_reg;
  reg [`MTOE_LEN_W-1:0] pend_len_reg;

  wire ord_any = !rst && (ord_req || ord_pend_reg);
  wire [SESSION_W-1:0] ord_src_session = ord_pend_reg ? pend_session_reg : ord_session;
  wire [`MTOE_TYPE_W-1:0] ord_src_type = ord_pend_reg ? pend_type_reg : ord_type;
  wire [`MTOE_LEN_W-1:0] ord_src_len = ord_pend_reg ? pend_len_reg : ord_len;

  // Launch and cut decisions
  wire can_idle = !cur_active_reg && !tail_active_reg;
  wire can_cut = cur_active_reg && !tail_active_reg && cur_cuttable_reg && !head_last;
  wire ord_launch = ord_any && (can_idle || (can_cut && cur_class_reg != CLASS_ORDER));
  wire fs_cut_ok = fs_cut && can_cut && (class_of(fs_kind) > cur_class_reg);
  assign fs_ready = !rst && !ord_any && (can_idle || fs_cut_ok);
  wire fs_launch = fs_valid && fs_ready;
  wire launch = ord_launch || fs_launch;
  wire launch_cut = launch && cur_active_reg;
  wire cut_cancel = launch_cut && !q_valid_reg[0];
  wire cut_tail = launch_cut && q_valid_reg[0];

  wire [SESSION_W-1:0] l_session = ord_launch ? ord_src_session : fs_session;
  wire [`MTOE_SLOT_W-1:0] l_slot = ord_launch ?
      `MTOE_SLOT_ORDER0 + {{(`MTOE_SLOT_W - `MTOE_TYPE_W) {1'b0}}, ord_src_type} : fs_slot;
  wire [`MTOE_STX_W-1:0] l_kind = ord_launch ? `MTOE_STX_ORDER : fs_kind;
  wire [`MTOE_FLAGS_W-1:0] l_flags = ord_launch ? ORDER_FLAGS : fs_flags;
  wire [`MTOE_LEN_W-1:0] l_len = ord_launch ? ord_src_len : fs_len;
  wire [`MTOE_CSUM_W-1:0] l_sum = ord_launch ? {`MTOE_CSUM_W{1'b0}} : fs_sum;

  // State table
  wire [SESSIONS*`MTOE_SEQ_W-1:0] snd_nxt;
  wire [`MTOE_SEQ_W-1:0] cur_snd_nxt;
  wire [`MTOE_IPID_W-1:0] launch_ip_id;
  wire launch_fin_sent;
  wire done_valid;
  wire [`MTOE_SEQ_W-1:0] hdr_seq;
  wire [`MTOE_IPID_W-1:0] hdr_ip_id;
  wire hdr_fin_sent;

  assign frame_snd_nxt = snd_nxt;

  mtoe_tx_frame_state #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_state (
      .clk            (clk),
      .rst            (rst),
      .open_valid     (open_valid),
      .open_session   (open_session),
      .open_isn       (open_isn),
      .launch         (launch),
      .launch_session (l_session),
      .launch_ip_id   (launch_ip_id),
      .launch_fin_sent(launch_fin_sent),
      .cmt_valid      (cmt_valid),
      .cmt_session    (cmt_session),
      .cmt_len        (cmt_len),
      .done_valid     (done_valid),
      .done_session   (cur_session_reg),
      .done_syn       (cur_kind_reg == `MTOE_STX_SYN),
      .done_fin       (cur_kind_reg == `MTOE_STX_FIN),
      .done_seq       (hdr_seq),
      .frame_ip_id    (hdr_ip_id),
      .frame_fin_sent (hdr_fin_sent),
      .snd_nxt        (snd_nxt),
      .session_snd_nxt(cur_snd_nxt)
  );

  // Header fields
  wire hdr_vlan;
  wire [7:0] hdr_beats;
  wire [7:0] hdr_split_beat;
  wire [2:0] hdr_split_lane;
  wire [7:0] hdr_pay_beats;
  wire [7:0] hdr_last_keep;
  wire [`MTOE_CSUM_W-1:0] hdr_ip_add;
  wire [`MTOE_SEQ_W-1:0] hdr_ack;
  wire [OVL_BYTES*8-1:0] ovl_data;
  wire [OVL_BYTES-1:0] ovl_mask;
  wire [`MTOE_CSUM_W-1:0] dyn_sum;

  mtoe_tx_frame_hdr #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W),
      .OVL_BYTES(OVL_BYTES)
  ) u_hdr (
      .clk            (clk),
      .rst            (rst),
      .launch         (launch),
      .launch_session (l_session),
      .launch_slot    (l_slot),
      .launch_kind    (l_kind),
      .launch_flags   (l_flags),
      .launch_seq     (fs_seq),
      .launch_len     (l_len),
      .launch_sum     (l_sum),
      .tcp_rcv_nxt    (tcp_rcv_nxt),
      .tcp_rcv_lim    (tcp_rcv_lim),
      .ts_rd_valid    (ts_rd_valid),
      .ts_rd_session  (ts_rd_session),
      .ts_rd_data     (ts_rd_data),
      .tcp_snd_una    (tcp_snd_una),
      .session_snd_nxt(cur_snd_nxt),
      .launch_ip_id   (launch_ip_id),
      .launch_fin_sent(launch_fin_sent),
      .tr_vlan        (tr_vlan),
      .tr_ts          (tr_ts),
      .tr_shift       (tr_shift),
      .tr_syn_ws      (tr_syn_ws),
      .tr_syn_ts      (tr_syn_ts),
      .synack_ready   (synack_ready),
      .ts_now         (ts_now),
      .hdr_vlan       (hdr_vlan),
      .hdr_beats      (hdr_beats),
      .hdr_split_beat (hdr_split_beat),
      .hdr_split_lane (hdr_split_lane),
      .hdr_pay_beats  (hdr_pay_beats),
      .hdr_last_keep  (hdr_last_keep),
      .hdr_ip_id      (hdr_ip_id),
      .hdr_ip_add     (hdr_ip_add),
      .hdr_fin_sent   (hdr_fin_sent),
      .hdr_seq        (hdr_seq),
      .hdr_ack        (hdr_ack),
      .ovl_data       (ovl_data),
      .ovl_mask       (ovl_mask),
      .dyn_sum        (dyn_sum)
  );

  assign ord_ack = hdr_ack;

  // Sessions with a frame granted this cycle or in flight
  genvar b;
  generate
    for (b = 0; b < SESSIONS; b = b + 1) begin : g_busy
      assign frame_busy[b] = (launch && l_session == b) || (cur_active_reg && cur_session_reg == b);
    end
  endgenerate

  // Read stage register (data from the template and payload arrive here)
  reg s1_valid_reg;
  reg [7:0] s1_beat_reg;
  reg s1_tmpl_reg;
  reg s1_pay_reg;
  reg s1_hold_reg;
  reg s1_repeat_reg;
  reg [`MTOE_DATA_W-1:0] hold_word_reg;
  reg [`MTOE_DATA_W-1:0] s1_rr_reg;
  reg [47:0] carry_reg;

  wire s1_append = s1_valid_reg && !launch_cut && (!s1_hold_reg || pop_ready);
  wire [1:0] q_count = {1'b0, q_valid_reg[0]} + {1'b0, q_valid_reg[1]} + {1'b0, q_valid_reg[2]};
  wire credit_ok = ({1'b0, q_count} + {2'd0, s1_valid_reg && !s1_hold_reg}) < QUEUE_DEPTH;

  // The order's checksum beat waits here while beat 5 is in the queue
  wire hold_beat = cur_order && (issue_beat_reg == CSUM_BEAT);
  wire issuing = cur_active_reg && !issue_done_reg && !launch_cut;

  // Issue selection
  // A held checksum beat moves on only to the beat after it, so that beat's
  // plan is worked out ahead and the MAC's ready just picks it.
  wire advance = hold_beat && pop_ready;
  wire [7:0] next_beat = advance ? AFTER_HOLD_BEAT : issue_beat_reg;
  wire [PLAN_W-1:0] plan_now = beat_plan(issue_beat_reg, hdr_split_beat, hdr_pay_beats, hdr_beats);
  wire [PLAN_W-1:0] plan_after = beat_plan(
      AFTER_HOLD_BEAT, hdr_split_beat, hdr_pay_beats, hdr_beats
  );
  wire [PLAN_W-1:0] plan = advance ? plan_after : plan_now;
  wire [`MTOE_BEAT_W-1:0] pay_index = plan[PLAN_W-1:3];
  wire need_tmpl = plan[2];
  wire need_pay = plan[1];
  wire beat_exists = plan[0];
  wire pay_ok = !need_pay || !cur_rtx || rr_data_valid;
  wire normal_issue = issuing && !hold_beat && credit_ok && pay_ok;
  wire hold_issue = issuing && hold_beat && beat_exists;
  wire issue = launch || normal_issue || hold_issue;
  wire issue_tmpl = launch || need_tmpl;
  wire issue_pay = !launch && need_pay;

  // Underrun of a retransmission's payload ends the frame as cut
  wire underrun = pop && !q_last_reg[0] && !q_valid_reg[1] && !s1_append && cur_active_reg &&
      !launch_cut && !issue_done_reg;

  // Exactly one of go and poison comes back, and anything else poisons the frame
  wire csum_good = ord_csum_go && !ord_csum_poison;
  wire poison_now = pop_ready && !csum_good;
  wire kill = poison_now || underrun;

  // Repeats of the held checksum beat reuse the template word of its first
  // issue, so a long MAC stall never keeps the template RAM port busy.
  wire hold_repeat = hold_issue && !pop_ready && s1_valid_reg && s1_hold_reg;

  assign tr_en = issue && issue_tmpl && !hold_repeat;
  assign tr_session = launch ? l_session : cur_session_reg;
  assign tr_slot = launch ? l_slot : cur_slot_reg;
  assign tr_word = launch ? {`MTOE_SLOT_WORD_W{1'b0}} : next_beat[`MTOE_SLOT_WORD_W-1:0];
  assign ord_rd_en = issue && issue_pay && cur_order;
  assign ord_rd_beat = pay_index;
  assign rr_data_ready = issue && issue_pay && cur_rtx;
  assign ord_csum_req = pop_ready;

  // Issue bookkeeping
  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg   <= 1'b0;
      issue_done_reg <= 1'b0;
      issue_beat_reg <= 8'd0;
    end else begin
      s1_valid_reg <= issue && !(kill && !launch);
      if (launch) begin
        issue_beat_reg <= 8'd1;
        issue_done_reg <= 1'b0;
      end else if (kill) begin
        issue_done_reg <= 1'b1;
      end else if (hold_beat) begin
        if (pop_ready) begin
          issue_beat_reg <= issue_beat_reg + 8'd2;
          issue_done_reg <= !beat_exists || (next_beat + 1'b1 == hdr_beats);
        end
      end else if (normal_issue) begin
        issue_beat_reg <= issue_beat_reg + 1'b1;
        issue_done_reg <= (issue_beat_reg >= READY_BEAT) && (issue_beat_reg + 1'b1 == hdr_beats);
      end
    end
  end

  always @(posedge clk) begin
    s1_beat_reg <= launch ? 8'd0 : next_beat;
    s1_tmpl_reg <= issue_tmpl;
    s1_pay_reg <= issue_pay;
    s1_hold_reg <= !launch && hold_beat && !pop_ready;
    s1_repeat_reg <= !launch && hold_repeat;
    if (rr_data_ready) begin
      s1_rr_reg <= rr_data;
    end
  end

  // Beat assembly
  wire [7:0] beat = s1_beat_reg;
  wire [`MTOE_DATA_W-1:0] tmpl_word = !s1_tmpl_reg ? {`MTOE_DATA_W{1'b0}} :
      (s1_repeat_reg ? hold_word_reg : tr_data);

  always @(posedge clk) begin
    if (s1_hold_reg) begin
      hold_word_reg <= tmpl_word;
    end
  end

  wire in_ovl = (beat >= OVL_FIRST_BEAT) && (beat <= OVL_LAST_BEAT);
  wire [2:0] ovl_index = beat[2:0] - OVL_FIRST_BEAT[2:0];
  wire [`MTOE_DATA_W-1:0] ovl_word = ovl_data[ovl_index*`MTOE_DATA_W+:`MTOE_DATA_W];
  wire [`MTOE_KEEP_W-1:0] ovl_lanes = ovl_mask[ovl_index*`MTOE_KEEP_W+:`MTOE_KEEP_W];
  wire [`MTOE_DATA_W-1:0] stamped = in_ovl ? (tmpl_word & ~lanes(ovl_lanes)) | ovl_word : tmpl_word;

  // IP checksum from the stored value, the stamped ID and the payload length
  wire [2:0] ip_lane = IP_CSUM_LANE + (hdr_vlan ? TAG_LANES : 3'd0);
  wire [15:0] ip_stored = {stamped[ip_lane*8+:8], stamped[ip_lane*8+8+:8]};
  wire [15:0] ip_csum = ~ones_add(~ip_stored, hdr_ip_add);

  // A RST from the SYN slot drops the slot's options, so the slot's partial
  // TCP sum does not fit it. We sum the addresses and ports as they pass
  // and let the header stage add the fixed words.
  wire bare = (cur_slot_reg == `MTOE_SLOT_SYN) && (cur_kind_reg == `MTOE_STX_RST);
  reg [3:0] addr_words;
  reg [ADDR_SUM_W-1:0] addr_sum_reg;

  always @* begin
    case (beat)
      8'd3: addr_words = hdr_vlan ? ADDR_WORDS_B3_TAG : ADDR_WORDS_B3;
      8'd4: addr_words = hdr_vlan ? ADDR_WORDS_B4_TAG : ADDR_WORDS_B4;
      8'd5: addr_words = hdr_vlan ? ADDR_WORDS_B5_TAG : 4'b0000;
      default: addr_words = 4'b0000;
    endcase
  end

  wire [15:0] addr_word0 = addr_words[0] ? {tmpl_word[7:0], tmpl_word[15:8]} : 16'd0;
  wire [15:0] addr_word1 = addr_words[1] ? {tmpl_word[23:16], tmpl_word[31:24]} : 16'd0;
  wire [15:0] addr_word2 = addr_words[2] ? {tmpl_word[39:32], tmpl_word[47:40]} : 16'd0;
  wire [15:0] addr_word3 = addr_words[3] ? {tmpl_word[55:48], tmpl_word[63:56]} : 16'd0;

  always @(posedge clk) begin
    if (launch) begin
      addr_sum_reg <= {ADDR_SUM_W{1'b0}};
    end else if (s1_valid_reg) begin
      addr_sum_reg <= addr_sum_reg + {3'd0, addr_word0} + {3'd0, addr_word1} +
          {3'd0, addr_word2} + {3'd0, addr_word3};
    end
  end

  wire [16:0] addr_fold1 = {1'b0, addr_sum_reg[15:0]} + {14'd0, addr_sum_reg[ADDR_SUM_W-1:16]};
  wire [15:0] addr_fold2 = addr_fold1[15:0] + {15'd0, addr_fold1[16]};

  // TCP checksum from the partial sum, the dynamic fields and the payload sum
  wire [2:0] tcp_lane = TCP_CSUM_LANE + (hdr_vlan ? TAG_LANES : 3'd0);
  wire [15:0] tcp_stored = bare ? addr_fold2 : {stamped[tcp_lane*8+:8], stamped[tcp_lane*8+8+:8]};
  wire [15:0] tcp_fixed = ones_add(tcp_stored, dyn_sum);
  wire [15:0] tcp_csum = ~(cur_order ? ones_add(tcp_fixed, ord_psum) : tcp_fixed);

  reg [`MTOE_DATA_W-1:0] with_csum;

  always @* begin
    with_csum = stamped;
    if (beat == IP_CSUM_BEAT) begin
      with_csum[ip_lane*8+:16] = {ip_csum[7:0], ip_csum[15:8]};
    end
    if (beat == CSUM_BEAT) begin
      with_csum[tcp_lane*8+:16] = {tcp_csum[7:0], tcp_csum[15:8]};
    end
  end

  // Payload realignment behind a header ending 2 or 6 bytes into a beat
  wire [`MTOE_DATA_W-1:0] pay_word = !s1_pay_reg ? {`MTOE_DATA_W{1'b0}} :
      (cur_order ? ord_rd_data : s1_rr_reg);
  wire in_pay = (beat >= MIN_SPLIT) && (beat >= hdr_split_beat);
  wire [47:0] low_part = (beat == hdr_split_beat) ? with_csum[47:0] : carry_reg;
  wire [`MTOE_DATA_W-1:0] merged = (hdr_split_lane == SPLIT_SHORT) ?
      {pay_word[47:0], low_part[15:0]} : {pay_word[15:0], low_part[47:0]};
  wire [`MTOE_DATA_W-1:0] s1_data = in_pay ? merged : with_csum;
  wire s1_last = (beat >= MIN_SPLIT) && (beat + 1'b1 == hdr_beats);
  wire [`MTOE_KEEP_W-1:0] s1_keep = s1_last ? hdr_last_keep : KEEP_ALL;
  wire s1_poison = s1_hold_reg && !csum_good;

  always @(posedge clk) begin
    if (s1_append && s1_pay_reg) begin
      carry_reg <= (hdr_split_lane == SPLIT_SHORT) ? {32'd0, pay_word[63:48]} : pay_word[63:16];
    end
  end

  // Queue update
  reg [`MTOE_DATA_W-1:0] n_data[0:QUEUE_DEPTH-1];
  reg [`MTOE_KEEP_W-1:0] n_keep[0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] n_valid;
  reg [QUEUE_DEPTH-1:0] n_last;
  reg [QUEUE_DEPTH-1:0] n_user;
  reg [QUEUE_DEPTH-1:0] n_tail;
  reg [QUEUE_DEPTH-1:0] n_ready;
  reg cut_placed;
  integer e;

  always @* begin
    // Shift out the head
    for (e = 0; e < QUEUE_DEPTH; e = e + 1) begin
      if (pop && e < QUEUE_DEPTH - 1) begin
        n_data[e]  = q_data_reg[e+1];
        n_keep[e]  = q_keep_reg[e+1];
        n_valid[e] = q_valid_reg[e+1];
        n_last[e]  = q_last_reg[e+1];
        n_user[e]  = q_user_reg[e+1];
        n_tail[e]  = q_tail_reg[e+1];
        n_ready[e] = q_ready_reg[e+1];
      end else if (pop) begin
        n_data[e]  = q_data_reg[e];
        n_keep[e]  = q_keep_reg[e];
        n_valid[e] = 1'b0;
        n_last[e]  = 1'b0;
        n_user[e]  = 1'b0;
        n_tail[e]  = 1'b0;
        n_ready[e] = 1'b0;
      end else begin
        n_data[e]  = q_data_reg[e];
        n_keep[e]  = q_keep_reg[e];
        n_valid[e] = q_valid_reg[e];
        n_last[e]  = q_last_reg[e];
        n_user[e]  = q_user_reg[e];
        n_tail[e]  = q_tail_reg[e];
        n_ready[e] = q_ready_reg[e];
      end
    end

    // A cut keeps only the head that is on the wire and puts the cut beat behind it
    cut_placed = 1'b0;
    for (e = 0; e < QUEUE_DEPTH; e = e + 1) begin
      if ((cut_tail && (e > 0 || pop)) || cut_cancel) begin
        if (cut_tail && !cut_placed && !cut_cancel) begin
          n_data[e]  = {`MTOE_DATA_W{1'b0}};
          n_keep[e]  = KEEP_ALL;
          n_valid[e] = 1'b1;
          n_last[e]  = 1'b1;
          n_user[e]  = 1'b1;
          n_tail[e]  = 1'b1;
          n_ready[e] = 1'b0;
          cut_placed = 1'b1;
        end else begin
          n_valid[e] = 1'b0;
        end
      end
    end

    if (underrun) begin
      n_data[0]  = {`MTOE_DATA_W{1'b0}};
      n_keep[0]  = KEEP_ALL;
      n_valid[0] = 1'b1;
      n_last[0]  = 1'b1;
      n_user[0]  = 1'b1;
      n_tail[0]  = 1'b0;
      n_ready[0] = 1'b0;
    end

    // Append the assembled beat at the first free entry
    if (s1_append) begin
      if (!n_valid[0]) begin
        n_data[0]  = s1_data;
        n_keep[0]  = s1_keep;
        n_valid[0] = 1'b1;
        n_last[0]  = s1_last || s1_poison;
        n_user[0]  = s1_poison;
        n_tail[0]  = 1'b0;
        n_ready[0] = cur_order && (beat == READY_BEAT);
      end else if (!n_valid[1]) begin
        n_data[1]  = s1_data;
        n_keep[1]  = s1_keep;
        n_valid[1] = 1'b1;
        n_last[1]  = s1_last || s1_poison;
        n_user[1]  = s1_poison;
        n_tail[1]  = 1'b0;
        n_ready[1] = cur_order && (beat == READY_BEAT);
      end else begin
        n_data[2]  = s1_data;
        n_keep[2]  = s1_keep;
        n_valid[2] = 1'b1;
        n_last[2]  = s1_last || s1_poison;
        n_user[2]  = s1_poison;
        n_tail[2]  = 1'b0;
        n_ready[2] = cur_order && (beat == READY_BEAT);
      end
    end
  end

  integer w;
  always @(posedge clk) begin
    for (w = 0; w < QUEUE_DEPTH; w = w + 1) begin
      q_data_reg[w] <= n_data[w];
      q_keep_reg[w] <= n_keep[w];
    end
    if (rst) begin
      q_valid_reg <= {QUEUE_DEPTH{1'b0}};
      q_last_reg  <= {QUEUE_DEPTH{1'b0}};
      q_user_reg  <= {QUEUE_DEPTH{1'b0}};
      q_tail_reg  <= {QUEUE_DEPTH{1'b0}};
      q_ready_reg <= {QUEUE_DEPTH{1'b0}};
    end else begin
      q_valid_reg <= n_valid;
      q_last_reg  <= n_last;
      q_user_reg  <= n_user;
      q_tail_reg  <= n_tail;
      q_ready_reg <= n_ready;
    end
  end

  // Frame ends
  wire main_end = pop && q_last_reg[0] && !q_tail_reg[0];
  wire tail_end = pop && q_last_reg[0] && q_tail_reg[0];

  assign done_valid = main_end && !cur_order && !q_user_reg[0];

  // Frame context
  always @(posedge clk) begin
    if (rst) begin
      cur_active_reg  <= 1'b0;
      cur_class_reg   <= CLASS_CTRL;
      tail_active_reg <= 1'b0;
      ord_pend_reg    <= 1'b0;
    end else begin
      if (launch) begin
        cur_active_reg   <= 1'b1;
        cur_session_reg  <= l_session;
        cur_slot_reg     <= l_slot;
        cur_kind_reg     <= l_kind;
        cur_class_reg    <= class_of(l_kind);
        cur_cuttable_reg <= !ord_launch && fs_cuttable;
      end else if (main_end) begin
        cur_active_reg <= 1'b0;
      end

      if (cut_tail) begin
        tail_active_reg  <= 1'b1;
        tail_session_reg <= cur_session_reg;
        tail_kind_reg    <= cur_kind_reg;
        tail_rtx_reg     <= cur_rtx;
      end else if (tail_end) begin
        tail_active_reg <= 1'b0;
      end

      if (ord_req && !ord_launch) begin
        ord_pend_reg     <= 1'b1;
        pend_session_reg <= ord_session;
        pend_type_reg    <= ord_type;
        pend_len_reg     <= ord_len;
      end else if (ord_launch) begin
        ord_pend_reg <= 1'b0;
      end
    end
  end

  // Reports, one cycle after the last beat is taken
  reg end_valid_reg;
  reg [SESSION_W-1:0] end_session_reg;
  reg [`MTOE_STX_W-1:0] end_kind_reg;
  reg end_cut_reg;
  reg end_poison_reg;
  reg end_sent_reg;
  reg ord_done_reg;
  reg rr_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      end_valid_reg <= 1'b0;
      ord_done_reg  <= 1'b0;
      rr_done_reg   <= 1'b0;
    end else begin
      end_valid_reg <= main_end || tail_end || cut_cancel;
      ord_done_reg <= main_end && cur_order;
      rr_done_reg   <= (main_end && cur_rtx) || (tail_end && tail_rtx_reg) ||
          (cut_cancel && cur_rtx) || fs_rr_release;
    end
    if (tail_end) begin
      end_session_reg <= tail_session_reg;
      end_kind_reg    <= tail_kind_reg;
      end_cut_reg     <= 1'b1;
      end_poison_reg  <= 1'b0;
      end_sent_reg    <= 1'b1;
    end else begin
      end_session_reg <= cur_session_reg;
      end_kind_reg    <= cur_kind_reg;
      end_cut_reg     <= cut_cancel || (!cur_order && q_user_reg[0]);
      end_poison_reg  <= cur_order && q_user_reg[0];
      end_sent_reg    <= !cut_cancel;
    end
  end

  assign fs_end_valid   = end_valid_reg;
  assign fs_end_session = end_session_reg;
  assign fs_end_kind    = end_kind_reg;
  assign fs_end_cut     = end_cut_reg;
  assign fs_end_poison  = end_poison_reg;
  assign fs_end_sent    = end_sent_reg;
  assign ord_done       = ord_done_reg;
  assign rr_done        = rr_done_reg;

endmodule
