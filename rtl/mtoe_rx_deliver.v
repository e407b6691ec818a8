// Receive delivery
//
// We decide at header time, from a predicted RCV.NXT kept per session, whether
// a segment's payload goes to the strategy, and pass its beats through with the
// first beat shifted down to the first new byte. Each frame that passes the
// parser becomes one segment event for the session engine. The event's verdict
// releases the status beat that ends the segment, and beats of a later segment
// wait in a small FIFO behind it.
`include "mtoe_defs.vh"

module mtoe_rx_deliver #(
    parameter SESSIONS  = `MTOE_SESSIONS,
    parameter SESSION_W = 5
) (
    input wire clk,
    input wire rst,

    // Parsed beats and header events
    input wire                      pb_valid,
    input wire [  `MTOE_DATA_W-1:0] pb_data,
    input wire [  `MTOE_KEEP_W-1:0] pb_keep,
    input wire                      pb_last,
    input wire                      ph_hdr_valid,
    input wire                      ph_hdr_ok,
    input wire [   `MTOE_SEQ_W-1:0] ph_hdr_seq,
    // Only ACK, SYN and RST matter at header time
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ `MTOE_FLAGS_W-1:0] ph_hdr_flags,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [               6:0] ph_hdr_len,
    input wire [              15:0] ph_hdr_payload_len,
    input wire                      ph_end_valid,
    input wire [`MTOE_REASON_W-1:0] ph_end_reason,
    input wire [   `MTOE_SEQ_W-1:0] ph_end_seq,
    input wire [   `MTOE_SEQ_W-1:0] ph_end_ack,
    input wire [   `MTOE_WND_W-1:0] ph_end_wnd,
    input wire [ `MTOE_FLAGS_W-1:0] ph_end_flags,
    input wire [              15:0] ph_end_payload_len,
    input wire                      ph_end_mss_valid,
    input wire [   `MTOE_MSS_W-1:0] ph_end_mss,
    input wire                      ph_end_ws_valid,
    input wire [`MTOE_WSCALE_W-1:0] ph_end_ws,
    input wire                      ph_end_ts_valid,
    input wire [    `MTOE_TS_W-1:0] ph_end_tsval,
    input wire [    `MTOE_TS_W-1:0] ph_end_tsecr,

    // Lookup result
    input wire                 lk_res_valid,
    input wire                 lk_res_hit,
    input wire [SESSION_W-1:0] lk_res_session,

    // Published session-engine state
    input wire [SESSIONS*`MTOE_STATE_W-1:0] tcp_state,
    input wire [  SESSIONS*`MTOE_SEQ_W-1:0] tcp_rcv_lim,

    // Segment events
    output wire                      sev_valid,
    input  wire                      sev_ready,
    output wire [     SESSION_W-1:0] sev_session,
    output wire [   `MTOE_SEQ_W-1:0] sev_seq,
    output wire [   `MTOE_SEQ_W-1:0] sev_ack,
    output wire [   `MTOE_WND_W-1:0] sev_wnd,
    output wire [ `MTOE_FLAGS_W-1:0] sev_flags,
    output wire [              15:0] sev_payload_len,
    output wire                      sev_mss_valid,
    output wire [   `MTOE_MSS_W-1:0] sev_mss,
    output wire                      sev_ws_valid,
    output wire [`MTOE_WSCALE_W-1:0] sev_ws,
    output wire                      sev_ts_valid,
    output wire [    `MTOE_TS_W-1:0] sev_tsval,
    output wire [    `MTOE_TS_W-1:0] sev_tsecr,
    output wire                      sev_deliv,
    output wire [   `MTOE_SEQ_W-1:0] sev_deliv_seq,
    output wire [   `MTOE_SEQ_W-1:0] sev_deliv_end,

    // Verdicts
    input wire                   vd_valid,
    input wire [  SESSION_W-1:0] vd_session,
    input wire                   vd_good,
    input wire [`MTOE_SEQ_W-1:0] vd_rcv_nxt,

    // Strategy receive
    output wire [`MTOE_DATA_W-1:0] m_strat_tdata,
    output wire [`MTOE_KEEP_W-1:0] m_strat_tkeep,
    output wire                    m_strat_tvalid,
    output wire                    m_strat_tlast,
    output wire [   SESSION_W-1:0] m_strat_tdest,
    output wire                    m_strat_tuser,

    output wire st_deliver_valid
);

  localparam SEQ_W = `MTOE_SEQ_W;
  localparam STATE_W = `MTOE_STATE_W;
  localparam DATA_W = `MTOE_DATA_W;
  localparam KEEP_W = `MTOE_KEEP_W;
  localparam LEN_W = 16;
  localparam OFF_W = LEN_W + 1;
  localparam LANE_W = 3;
  localparam BEAT_W = OFF_W - LANE_W;
  localparam HDR_LEN_W = 7;

  // Status slots: delivering segments between header and status beat
  localparam SLOTS = 4;
  localparam SLOT_W = 2;
  localparam SLOT_CNT_W = SLOT_W + 1;

  // Per-session count of delivering segments waiting for a verdict
  localparam PEND_W = SLOT_CNT_W;

  // Beat FIFO entry: marker, slot, session, keep, data
  localparam BEAT_DEPTH = 8;
  localparam BEAT_CNT_W = 4;
  localparam BEAT_ENTRY_W = 1 + SLOT_W + SESSION_W + KEEP_W + DATA_W;

  // Segment event FIFO and the verdict tracking FIFO behind it
  localparam EVENT_DEPTH = 4;
  localparam EVENT_CNT_W = 3;
  localparam EVENT_W = SESSION_W + 4 * SEQ_W + `MTOE_WND_W + `MTOE_FLAGS_W + LEN_W + 1 +
      `MTOE_MSS_W + 1 + `MTOE_WSCALE_W + 1 + 2 * `MTOE_TS_W + 1;
  localparam TRACK_DEPTH = 8;
  localparam TRACK_CNT_W = 4;
  localparam TRACK_W = 1 + SLOT_W + SESSION_W;

  localparam [KEEP_W-1:0] KEEP_ALL = {KEEP_W{1'b1}};

  // Session under lookup and its published state
  reg lk_hit_reg;
  reg [SESSION_W-1:0] sel_session_reg;
  reg [SEQ_W-1:0] pred_sel_reg;
  reg [STATE_W-1:0] state_sel_reg;
  reg [SEQ_W-1:0] lim_sel_reg;
  wire [SESSION_W-1:0] sel_session_next = lk_res_valid ? lk_res_session : sel_session_reg;

  // Predicted RCV.NXT and delivering segments in flight, per session
  reg [SEQ_W-1:0] pred_reg[0:SESSIONS-1];
  reg [PEND_W-1:0] pend_reg[0:SESSIONS-1];

  // Frame decision, written at the header and held to the end of the frame
  reg hdr_pulse_reg;
  reg fr_deliv_reg;
  reg [SESSION_W-1:0] fr_session_reg;
  reg [BEAT_W-1:0] fr_start_beat_reg;
  reg [LANE_W-1:0] fr_start_lane_reg;
  reg [BEAT_W-1:0] fr_last_beat_reg;
  reg [LANE_W-1:0] fr_last_lane_reg;
  reg [SEQ_W-1:0] fr_deliv_seq_reg;
  reg [SEQ_W-1:0] fr_deliv_end_reg;
  reg [SLOT_W-1:0] fr_slot_reg;
  reg fr_open_reg;
  reg fr_active_reg;
  reg marker_pend_reg;
  reg [BEAT_W-1:0] beat_idx_reg;

  // Status slots
  reg [SLOTS-1:0] slot_done_reg;
  reg [SLOTS-1:0] slot_good_reg;
  reg [SLOT_W-1:0] slot_alloc_reg;
  reg [SLOT_CNT_W-1:0] slot_count_reg;

  // Output register and the open-segment flop
  reg out_valid_reg;
  reg [DATA_W-1:0] out_data_reg;
  reg [KEEP_W-1:0] out_keep_reg;
  reg out_last_reg;
  reg [SESSION_W-1:0] out_dest_reg;
  reg out_user_reg;
  reg out_good_reg;
  reg open_reg;
  reg [SESSION_W-1:0] open_dest_reg;

  // Header decision
  wire [SEQ_W-1:0] diff = pred_sel_reg - ph_hdr_seq;
  wire [SEQ_W-1:0] lim_off = lim_sel_reg - ph_hdr_seq;
  wire [SEQ_W-1:0] room = lim_sel_reg - pred_sel_reg;
  wire covers = (diff[SEQ_W-1:LEN_W] == 0) && (diff[LEN_W-1:0] < ph_hdr_payload_len);
  wire window_open = !room[SEQ_W-1] && (room != 0);
  wire trim = (lim_off[SEQ_W-1:LEN_W] == 0) && (lim_off[LEN_W-1:0] < ph_hdr_payload_len);
  wire                   state_ok = (state_sel_reg == `MTOE_ST_ESTABLISHED) ||
                                    (state_sel_reg == `MTOE_ST_FIN_WAIT_1) ||
                                    (state_sel_reg == `MTOE_ST_FIN_WAIT_2);
  wire                   flags_ok = ph_hdr_flags[`MTOE_FLAG_ACK] && !ph_hdr_flags[`MTOE_FLAG_SYN] &&
                                    !ph_hdr_flags[`MTOE_FLAG_RST];
  // With every status slot taken the segment is simply not delivered
  wire slot_free = (slot_count_reg != SLOTS[SLOT_CNT_W-1:0]);
  wire                   hdr_deliv = ph_hdr_valid && ph_hdr_ok && lk_hit_reg && state_ok && flags_ok &&
                                     (ph_hdr_payload_len != 0) && covers && window_open && slot_free &&
                                     !(pb_valid && pb_last);
  wire [OFF_W-1:0] hdr_len_ext = {{(OFF_W - HDR_LEN_W) {1'b0}}, ph_hdr_len};
  wire [OFF_W-1:0] start_off = hdr_len_ext + {1'b0, diff[LEN_W-1:0]};
  wire [LEN_W-1:0] end_rel = trim ? lim_off[LEN_W-1:0] : ph_hdr_payload_len;
  wire [OFF_W-1:0] last_off = hdr_len_ext + {1'b0, end_rel} - 1'b1;
  wire [      SEQ_W-1:0] deliv_end = trim ? lim_sel_reg : ph_hdr_seq + {{(SEQ_W - LEN_W) {1'b0}}, ph_hdr_payload_len};

  // Beat realignment
  wire deliv_now = fr_active_reg || (hdr_pulse_reg && fr_deliv_reg);
  wire beat_first = (beat_idx_reg == fr_start_beat_reg);
  wire beat_last = (beat_idx_reg == fr_last_beat_reg);
  wire                   beat_in = deliv_now && pb_valid && (beat_idx_reg >= fr_start_beat_reg) &&
                                   (beat_idx_reg <= fr_last_beat_reg);
  wire [KEEP_W-1:0] lo_mask = beat_first ? (KEEP_ALL << fr_start_lane_reg) : KEEP_ALL;
  wire [KEEP_W-1:0] hi_mask = beat_last ? (KEEP_ALL >> (3'd7 - fr_last_lane_reg)) : KEEP_ALL;
  wire [LANE_W-1:0] shift = beat_first ? fr_start_lane_reg : {LANE_W{1'b0}};
  wire [KEEP_W-1:0] beat_keep = (lo_mask & hi_mask & pb_keep) >> shift;
  wire [DATA_W-1:0] beat_data = pb_data >> {shift, 3'b000};
  wire data_push = beat_in && (beat_keep != 0);

  // FIFO ready and count signals are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire beat_s_ready;
  wire [BEAT_CNT_W-1:0] beat_count;
  wire event_s_ready;
  wire [EVENT_CNT_W-1:0] event_count;
  wire track_s_ready;
  wire track_m_valid;
  wire [TRACK_CNT_W-1:0] track_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Beat FIFO
  wire beat_s_valid = data_push || marker_pend_reg;
  wire [BEAT_ENTRY_W-1:0] beat_s_data = marker_pend_reg ?
      {1'b1, fr_slot_reg, fr_session_reg, {KEEP_W{1'b0}}, {DATA_W{1'b0}}} :
      {1'b0, fr_slot_reg, fr_session_reg, beat_keep, beat_data};
  wire beat_m_valid;
  wire beat_m_ready;
  wire [BEAT_ENTRY_W-1:0] beat_m_data;

  wire head_marker = beat_m_data[BEAT_ENTRY_W-1];
  wire [SLOT_W-1:0] head_slot = beat_m_data[BEAT_ENTRY_W-2-:SLOT_W];
  wire [SESSION_W-1:0] head_dest = beat_m_data[KEEP_W+DATA_W+:SESSION_W];
  wire [KEEP_W-1:0] head_keep = beat_m_data[DATA_W+:KEEP_W];
  wire [DATA_W-1:0] head_data = beat_m_data[DATA_W-1:0];
  wire head_go = beat_m_valid && (!head_marker || slot_done_reg[head_slot]);
  assign beat_m_ready = head_go;

  // Segment events
  wire end_pass = ph_end_valid && (ph_end_reason == `MTOE_DROP_NONE) && lk_hit_reg;
  wire end_drop_deliv = ph_end_valid && (ph_end_reason != `MTOE_DROP_NONE) && fr_open_reg;
  wire [EVENT_W-1:0] event_s_data = {
    fr_session_reg,
    ph_end_seq,
    ph_end_ack,
    ph_end_wnd,
    ph_end_flags,
    ph_end_payload_len,
    ph_end_mss_valid,
    ph_end_mss,
    ph_end_ws_valid,
    ph_end_ws,
    ph_end_ts_valid,
    ph_end_tsval,
    ph_end_tsecr,
    fr_open_reg,
    fr_deliv_seq_reg,
    fr_deliv_end_reg
  };
  wire [EVENT_W-1:0] event_m_data;

  // Verdict tracking
  wire [TRACK_W-1:0] track_m_data;
  wire track_deliv = track_m_data[TRACK_W-1];
  wire [SLOT_W-1:0] track_slot = track_m_data[SESSION_W+:SLOT_W];
  wire vd_deliv = vd_valid && track_deliv;
  // Only younger segments that moved the prediction keep it, so a verdict behind
  // a refused segment still brings the prediction back to RCV.NXT
  wire                    vd_younger = (pend_reg[vd_session] > {{(PEND_W - 1) {1'b0}}, vd_deliv}) ||
                                       (hdr_pulse_reg && fr_deliv_reg && (fr_session_reg == vd_session));

  mtoe_fifo #(
      .WIDTH  (BEAT_ENTRY_W),
      .DEPTH  (BEAT_DEPTH),
      .COUNT_W(BEAT_CNT_W)
  ) u_beat_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(beat_s_valid),
      .s_ready(beat_s_ready),
      .s_data (beat_s_data),
      .m_valid(beat_m_valid),
      .m_ready(beat_m_ready),
      .m_data (beat_m_data),
      .count  (beat_count)
  );

  mtoe_fifo #(
      .WIDTH  (EVENT_W),
      .DEPTH  (EVENT_DEPTH),
      .COUNT_W(EVENT_CNT_W)
  ) u_event_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(end_pass),
      .s_ready(event_s_ready),
      .s_data (event_s_data),
      .m_valid(sev_valid),
      .m_ready(sev_ready),
      .m_data (event_m_data),
      .count  (event_count)
  );

  mtoe_fifo #(
      .WIDTH  (TRACK_W),
      .DEPTH  (TRACK_DEPTH),
      .COUNT_W(TRACK_CNT_W)
  ) u_track_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(end_pass),
      .s_ready(track_s_ready),
      .s_data ({fr_open_reg, fr_slot_reg, fr_session_reg}),
      .m_valid(track_m_valid),
      .m_ready(vd_valid),
      .m_data (track_m_data),
      .count  (track_count)
  );

  // Event record fields
  assign {sev_session,
          sev_seq,
          sev_ack,
          sev_wnd,
          sev_flags,
          sev_payload_len,
          sev_mss_valid,
          sev_mss,
          sev_ws_valid,
          sev_ws,
          sev_ts_valid,
          sev_tsval,
          sev_tsecr,
          sev_deliv,
          sev_deliv_seq,
          sev_deliv_end} = event_m_data;

  // Prediction and pending-count writes. The frame's session and the
  // verdict's session each take at most one write a cycle, and when they are
  // the same session the frame's write carries both.
  wire hdr_fire = hdr_pulse_reg && fr_deliv_reg;
  wire fr_write = hdr_fire || end_drop_deliv;
  wire vd_same = (vd_session == fr_session_reg);
  wire [SEQ_W-1:0] fr_pred_new = hdr_fire ? fr_deliv_end_reg : fr_deliv_seq_reg;
  wire [PEND_W-1:0] fr_pend_new = pend_reg[fr_session_reg] + {{(PEND_W - 1) {1'b0}}, hdr_fire} -
      {{(PEND_W - 1) {1'b0}}, end_drop_deliv} - {{(PEND_W - 1) {1'b0}}, vd_deliv && vd_same};
  wire vd_pred_write = vd_valid && !vd_younger && !(fr_write && vd_same);
  wire vd_pend_write = vd_deliv && !(fr_write && vd_same);
  wire [PEND_W-1:0] vd_pend_new = pend_reg[vd_session] - {{(PEND_W - 1) {1'b0}}, 1'b1};
  integer k;

  always @(posedge clk) begin
    if (rst) begin
      for (k = 0; k < SESSIONS; k = k + 1) begin
        pred_reg[k] <= {SEQ_W{1'b0}};
        pend_reg[k] <= {PEND_W{1'b0}};
      end
    end else begin
      if (fr_write) begin
        pred_reg[fr_session_reg] <= fr_pred_new;
        pend_reg[fr_session_reg] <= fr_pend_new;
      end
      if (vd_pred_write) begin
        pred_reg[vd_session] <= vd_rcv_nxt;
      end
      if (vd_pend_write) begin
        pend_reg[vd_session] <= vd_pend_new;
      end
    end
  end

  // Prediction of the session under lookup, with this cycle's writes applied
  wire [SEQ_W-1:0] pred_lookup = (fr_write && (fr_session_reg == sel_session_next)) ?
      fr_pred_new : (vd_pred_write && (vd_session == sel_session_next)) ? vd_rcv_nxt :
      pred_reg[sel_session_next];

  // Lookup result and the selected session's state
  always @(posedge clk) begin
    if (rst) begin
      lk_hit_reg      <= 1'b0;
      sel_session_reg <= {SESSION_W{1'b0}};
      pred_sel_reg    <= {SEQ_W{1'b0}};
      state_sel_reg   <= `MTOE_ST_CLOSED;
      lim_sel_reg     <= {SEQ_W{1'b0}};
    end else begin
      if (lk_res_valid) begin
        lk_hit_reg <= lk_res_hit;
      end else if (ph_end_valid) begin
        lk_hit_reg <= 1'b0;
      end
      sel_session_reg <= sel_session_next;
      pred_sel_reg    <= pred_lookup;
      state_sel_reg   <= tcp_state[sel_session_next*STATE_W+:STATE_W];
      lim_sel_reg     <= tcp_rcv_lim[sel_session_next*SEQ_W+:SEQ_W];
    end
  end

  // Frame decision
  always @(posedge clk) begin
    if (rst) begin
      hdr_pulse_reg     <= 1'b0;
      fr_deliv_reg      <= 1'b0;
      fr_session_reg    <= {SESSION_W{1'b0}};
      fr_start_beat_reg <= {BEAT_W{1'b0}};
      fr_start_lane_reg <= {LANE_W{1'b0}};
      fr_last_beat_reg  <= {BEAT_W{1'b0}};
      fr_last_lane_reg  <= {LANE_W{1'b0}};
      fr_deliv_seq_reg  <= {SEQ_W{1'b0}};
      fr_deliv_end_reg  <= {SEQ_W{1'b0}};
      fr_slot_reg       <= {SLOT_W{1'b0}};
      fr_open_reg       <= 1'b0;
      fr_active_reg     <= 1'b0;
      marker_pend_reg   <= 1'b0;
      beat_idx_reg      <= {BEAT_W{1'b0}};
    end else begin
      hdr_pulse_reg <= ph_hdr_valid;
      if (ph_hdr_valid) begin
        fr_deliv_reg      <= hdr_deliv;
        fr_start_beat_reg <= start_off[OFF_W-1:LANE_W];
        fr_start_lane_reg <= start_off[LANE_W-1:0];
        fr_last_beat_reg  <= last_off[OFF_W-1:LANE_W];
        fr_last_lane_reg  <= last_off[LANE_W-1:0];
        fr_deliv_seq_reg  <= pred_sel_reg;
        fr_deliv_end_reg  <= deliv_end;
        fr_slot_reg       <= slot_alloc_reg;
      end
      if (lk_res_valid) begin
        fr_session_reg <= lk_res_session;
      end

      // open from the header to the frame's end event
      if (hdr_pulse_reg && fr_deliv_reg) begin
        fr_open_reg <= 1'b1;
      end else if (ph_end_valid) begin
        fr_open_reg <= 1'b0;
      end

      // beats flow from the header to the frame's last beat
      if (pb_valid && pb_last) begin
        fr_active_reg <= 1'b0;
      end else if (hdr_pulse_reg && fr_deliv_reg) begin
        fr_active_reg <= 1'b1;
      end
      marker_pend_reg <= deliv_now && pb_valid && pb_last;

      if (pb_valid) begin
        beat_idx_reg <= pb_last ? {BEAT_W{1'b0}} : beat_idx_reg + 1'b1;
      end
    end
  end

  // Status slots
  always @(posedge clk) begin
    if (rst) begin
      slot_done_reg  <= {SLOTS{1'b0}};
      slot_good_reg  <= {SLOTS{1'b0}};
      slot_alloc_reg <= {SLOT_W{1'b0}};
      slot_count_reg <= {SLOT_CNT_W{1'b0}};
    end else begin
      if (hdr_pulse_reg && fr_deliv_reg) begin
        slot_done_reg[fr_slot_reg] <= 1'b0;
        slot_alloc_reg             <= slot_alloc_reg + 1'b1;
      end
      if (vd_deliv) begin
        slot_done_reg[track_slot] <= 1'b1;
        slot_good_reg[track_slot] <= vd_good;
      end
      if (end_drop_deliv) begin
        slot_done_reg[fr_slot_reg] <= 1'b1;
        slot_good_reg[fr_slot_reg] <= 1'b0;
      end
      case ({
        hdr_pulse_reg && fr_deliv_reg, head_go && head_marker
      })
        2'b10:   slot_count_reg <= slot_count_reg + 1'b1;
        2'b01:   slot_count_reg <= slot_count_reg - 1'b1;
        default: slot_count_reg <= slot_count_reg;
      endcase
    end
  end

  // Output beat
  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      out_data_reg  <= {DATA_W{1'b0}};
      out_keep_reg  <= {KEEP_W{1'b0}};
      out_last_reg  <= 1'b0;
      out_dest_reg  <= {SESSION_W{1'b0}};
      out_user_reg  <= 1'b0;
      out_good_reg  <= 1'b0;
      open_reg      <= 1'b0;
      open_dest_reg <= {SESSION_W{1'b0}};
    end else begin
      out_valid_reg <= head_go;
      out_data_reg  <= head_marker ? {DATA_W{1'b0}} : head_data;
      out_keep_reg  <= head_marker ? {KEEP_W{1'b0}} : head_keep;
      // Qualified by head_go, so the FIFO's unwritten storage never reaches tlast or tuser
      out_last_reg  <= head_go && head_marker;
      out_dest_reg  <= head_dest;
      out_user_reg  <= head_go && head_marker && slot_good_reg[head_slot];
      out_good_reg  <= head_go && head_marker && slot_good_reg[head_slot];
      if (out_valid_reg) begin
        open_reg      <= !out_last_reg;
        open_dest_reg <= out_dest_reg;
      end
    end
  end

  // A segment left open by reset gets a bad status beat in the first reset cycle
  assign m_strat_tvalid   = rst ? open_reg : out_valid_reg;
  assign m_strat_tdata    = rst ? {DATA_W{1'b0}} : out_data_reg;
  assign m_strat_tkeep    = rst ? {KEEP_W{1'b0}} : out_keep_reg;
  assign m_strat_tlast    = rst ? 1'b1 : out_last_reg;
  assign m_strat_tdest    = rst ? open_dest_reg : out_dest_reg;
  assign m_strat_tuser    = rst ? 1'b0 : out_user_reg;
  assign st_deliver_valid = out_good_reg && !rst;

endmodule
