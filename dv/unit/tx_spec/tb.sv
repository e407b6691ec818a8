// Speculative transmit controller against a cycle model of the order rules
`include "mtoe_defs.vh"

module tb;

  localparam SESSIONS = 32;
  localparam SESSION_W = 5;
  localparam PAGE_W = 10;
  localparam SEQ_W = 32;
  localparam MAX_BEATS = 128;
  localparam HDR_BYTES = 54;
  localparam WATCHDOG = 4000000;
  localparam SEED = 32'h5eed_0001;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  reg rst;
  longint trace_from = 0;
  initial void'($value$plusargs("trace=%d", trace_from));
  longint cycle;
  int errors;
  int checks;

  // DUT inputs
  reg s_start_valid;
  reg [SESSION_W-1:0] s_start_session;
  reg [1:0] s_start_type;
  reg [63:0] s_order_tdata;
  reg [7:0] s_order_tkeep;
  reg s_order_tvalid;
  reg s_order_tlast;
  reg s_late_valid;
  reg [6:0] s_late_beat;
  reg [7:0] s_late_mask;
  reg [63:0] s_late_data;
  reg order_commit;
  reg order_abort;
  reg prm_valid;
  reg [SESSION_W-1:0] prm_session;
  reg [5:0] prm_addr;
  reg [31:0] prm_data;
  reg [3:0] env_state[SESSIONS];
  reg [31:0] env_lim[SESSIONS];
  reg [31:0] env_nxt[SESSIONS];
  reg env_tmpl[SESSIONS];
  reg env_closing[SESSIONS];
  reg [6:0] env_used[SESSIONS];
  reg [PAGE_W:0] env_free;
  reg env_rsv;
  reg ord_csum_req;
  reg ord_rd_en;
  reg [6:0] ord_rd_beat;
  reg [31:0] ord_ack;
  reg ord_done;
  reg arb_hold;

  wire [SESSIONS*4-1:0] tcp_state;
  wire [SESSIONS*32-1:0] tcp_snd_lim;
  wire [SESSIONS*32-1:0] frame_snd_nxt;
  wire [SESSIONS-1:0] tmpl_ready;
  wire [SESSIONS-1:0] conn_closing;
  wire [SESSIONS*7-1:0] buf_pages_used;

  genvar gs;
  generate
    for (gs = 0; gs < SESSIONS; gs++) begin : g_env
      assign tcp_state[gs*4+:4] = env_state[gs];
      assign tcp_snd_lim[gs*32+:32] = env_lim[gs];
      assign frame_snd_nxt[gs*32+:32] = env_nxt[gs];
      assign tmpl_ready[gs] = env_tmpl[gs];
      assign conn_closing[gs] = env_closing[gs];
      assign buf_pages_used[gs*7+:7] = env_used[gs];
    end
  endgenerate

  // DUT outputs
  wire s_start_ready;
  wire s_order_tready;
  wire m_result_valid;
  wire [SESSION_W-1:0] m_result_session;
  wire [2:0] m_result_code;
  wire [31:0] m_result_seq;
  wire [SESSIONS*4-1:0] order_ready;
  wire ord_req;
  wire [SESSION_W-1:0] ord_session;
  wire [1:0] ord_type;
  wire [10:0] ord_len;
  wire ord_csum_go;
  wire ord_csum_poison;
  wire [15:0] ord_psum;
  wire [63:0] ord_rd_data;
  wire cmt_valid;
  wire [SESSION_W-1:0] cmt_session;
  wire [31:0] cmt_seq;
  wire [10:0] cmt_len;
  wire [15:0] cmt_sum;
  wire [1:0] cmt_type;
  wire [31:0] cmt_ack;
  wire bw_valid;
  wire [63:0] bw_data;
  wire bw_last;
  wire spec_busy;
  wire [SESSION_W-1:0] spec_busy_session;
  wire [SESSIONS-1:0] wnd_blocked;
  wire exc_spec_valid;
  wire [63:0] exc_spec_data;

  mtoe_tx_spec #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W),
      .PAGE_W   (PAGE_W)
  ) dut (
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
      .buf_free_pages   (env_free),
      .buf_rsv_ready    (env_rsv),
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

  `include "mtoe_tb_pace.svh"
  `include "mtoe_tb_orders.svh"

  function automatic bit [31:0] nxt_of(input int s);
    return env_nxt[s];
  endfunction

  // Frame engine and MAC model
  bit f_active, f_go, f_poison;
  longint f_launch;
  int f_frame_beats, f_index, f_phase, f_len;
  bit [63:0] rd_expect;
  bit rd_check;

  task automatic frame_launch();
    f_active = 1;
    f_go = 0;
    f_poison = 0;
    f_launch = cycle;
    f_len = o_len;
    f_frame_beats = (HDR_BYTES + o_len + 7) / 8;
    f_index = 0;
    f_phase = $urandom_range(0, PACE_PERIOD - 1);
  endtask

  task automatic frame_csum_request(output bit csum_valid);
    csum_valid = ord_csum_req && o_open && o_frame && !o_csum_done;
    if (ord_csum_req && !csum_valid) fail("checksum request without an order frame");
  endtask

  task automatic frame_decided(input bit csum_valid, input bit go);
    if (go) f_go = 1;
    if (ord_csum_req && !go) f_poison = 1;
  endtask

  task automatic lengths_written(input int s);
  endtask

  task automatic mix_hold();
    arb_hold <= ($urandom_range(0, 9) == 0);
  endtask

  task automatic mix_release();
    arb_hold <= 1'b0;
  endtask

  task automatic check_reads();
    if (rd_check) begin
      checks++;
      if (ord_rd_data != rd_expect)
        fail($sformatf("read data %016h, expected %016h", ord_rd_data, rd_expect));
    end
  endtask

  // Frame engine side: beat 5 accepted raises the checksum request, the
  // frame ends after beat 6 when poisoned, payload reads follow the beats
  task automatic frame_next();
    longint n = cycle + 1;
    bit accept;
    ord_csum_req <= 1'b0;
    ord_done <= 1'b0;
    ord_rd_en <= 1'b0;
    rd_check = 0;
    if (f_active && pace(cycle + f_phase) && cycle >= f_launch + 2) begin
      // beat f_index was accepted in this cycle
      if (f_index == f_frame_beats - 1 || (f_index == 6 && f_poison)) f_active = 0;
      f_index++;
    end
    accept = f_active && pace(n + f_phase) && n >= f_launch + 2;
    if (accept && f_index == 5) ord_csum_req <= 1'b1;
    if (accept && (f_index == f_frame_beats - 1 || (f_index == 6 && f_poison))) ord_done <= 1'b1;
    if (accept && f_index >= 5 && (f_index == 5 || f_go) && f_index - 5 < beats_of(f_len)) begin
      ord_rd_en   <= 1'b1;
      ord_rd_beat <= 7'(f_index - 5);
    end else if (f_active && f_go && $urandom_range(0, 3) == 0) begin
      ord_rd_en   <= 1'b1;
      ord_rd_beat <= 7'($urandom_range(0, beats_of(f_len) - 1));
    end
  endtask

  // Length write next to a start. Session 2 holds 61 to 63 pages and type 0
  // grows from 200 bytes (one page) to 1,000 bytes (four pages), so a start
  // in any of the three cycles after the write must be refused.
  task automatic length_write_starts();
    for (int used = 61; used <= 63; used++) begin
      for (int gap = 1; gap <= 3; gap++) begin
        automatic order_t o = plain(2, 0);
        automatic int refused_before = result_counts[`MTOE_RES_REFUSED];
        automatic int results_before = result_total();
        write_len(2, 0, 200);
        ready_session(2);
        env_used[2] <= 7'(used);
        repeat (4) tick();
        checks++;
        if (order_ready[2*4] !== 1'b1) fail($sformatf("%0d pages: 200 bytes not ready", used));

        // write in cycle w, start in w + gap
        last_prm_cycle = cycle + 6;
        m_len[2][0] = 1000;
        prm_valid <= 1'b1;
        prm_session <= SESSION_W'(2);
        prm_addr <= 6'h0a;
        prm_data <= {5'd0, 11'(m_len[2][1]), 5'd0, 11'd1000};
        tick();
        prm_valid <= 1'b0;
        repeat (gap - 1) tick();
        o.commits.push_back(2);
        run_order(o);
        settle();

        checks++;
        if (result_counts[`MTOE_RES_REFUSED] - refused_before != 1 ||
            result_total() - results_before != 1)
          fail($sformatf("%0d pages, start %0d cycles after the write: %0d results, %0d REFUSED",
                         used, gap, result_total() - results_before,
                         result_counts[`MTOE_RES_REFUSED] - refused_before));
      end
    end
    env_used[2] <= 7'd0;
    settle();
    $display("length write next to a start done");
  endtask

  function automatic int result_total();
    int total = 0;
    foreach (result_counts[i]) total += result_counts[i];
    return total;
  endfunction

  // Sampling and model, every edge
  bit rd_pending;
  always @(posedge clk) begin
    if (rst) begin
      model_reset();
      f_active = 0;
      rd_pending = 0;
      rd_check = 0;
      ord_csum_req <= 1'b0;
      ord_done <= 1'b0;
      ord_rd_en <= 1'b0;
    end else begin
      // a read issued in the previous cycle returns now
      rd_check = rd_pending && f_go;
      // +trace=N prints 80 cycles of handshakes from cycle N
      if (trace_from > 0 && cycle >= trace_from && cycle < trace_from + 80)
        $display(
            "%0d sv%0b sr%0b tv%0b tr%0b tl%0b req%0b csum%0b go%0b po%0b done%0b res%0b act%0b o_open%0b p_open%0b fa%0b fi%0d",
            cycle,
            s_start_valid,
            s_start_ready,
            s_order_tvalid,
            s_order_tready,
            s_order_tlast,
            ord_req,
            ord_csum_req,
            ord_csum_go,
            ord_csum_poison,
            ord_done,
            m_result_valid,
            spec_busy,
            o_open,
            p_open,
            f_active,
            f_index
        );
      check_outputs();
      check_reads();
      check_ready();
      model_step();
      rd_pending = ord_rd_en;
      if (ord_rd_en) rd_expect = beat_bytes(ord_rd_beat);
      frame_next();
      if (nxt_bump_valid) begin
        env_nxt[nxt_bump_session] <= nxt_bump;
        env_lim[nxt_bump_session] <= nxt_bump + 32'd100000;
        nxt_bump_valid = 0;
      end
      ord_ack <= $urandom;
      update_ready();
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  initial begin
    void'($urandom(SEED));
    order_init();
    arb_hold = 0;
    ord_ack = 0;
    ord_rd_beat = 0;
    for (int s = 0; s < SESSIONS; s++) begin
      env_state[s] = `MTOE_ST_CLOSED;
      env_lim[s] = 32'hffff_0000 + s * 32'h1000;
      env_nxt[s] = 32'hffff_0000 + s * 32'h1000;
      env_tmpl[s] = 0;
      env_closing[s] = 0;
      env_used[s] = 0;
      for (int y = 0; y < 4; y++) m_len[s][y] = 0;
    end
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    tick();

    run_scenarios();
    length_write_starts();

    report_results();
    $display("checks %0d, exceptions %0d, cycles %0d", checks, exc_seen, cycle);
    $display("late fields: before arrival %0d, with it %0d, folded %0d, refused %0d", cover_early,
             cover_same, cover_fold, cover_reject);
    if (errors == 0 && checks > 0 && order_coverage()) $display("PASS tx_spec");
    else $display("FAIL tx_spec: %0d errors", errors);
    $finish;
  end

endmodule
