// Retransmission buffer unit test against a list model kept in the testbench
`include "mtoe_defs.vh"

module tb;

  localparam SESSIONS = `MTOE_SESSIONS;
  localparam SESSION_W = 5;
  localparam PAGES = `MTOE_PAGES;
  localparam PAGE_W = 10;
  localparam CNT_W = `MTOE_PAGE_CNT_W;
  localparam SEQ_W = `MTOE_SEQ_W;
  localparam CAP = `MTOE_SESSION_PAGE_CAP;
  localparam PAGE_BYTES = `MTOE_PAGE_BYTES;
  localparam MAX_LEN = `MTOE_MAX_ORDER_BYTES;
  localparam RANDOM_OPS = 16000;
  localparam CHECK_EVERY = 400;
  localparam SETTLE = 200;
  localparam WATCHDOG = 3000000;
  localparam SEED = 32'h5eed_0b0f;

  reg clk = 1'b0;
  always #1 clk = ~clk;
  reg                       rst;

  // DUT ports
  reg                       cmt_valid;
  reg  [     SESSION_W-1:0] cmt_session;
  reg  [         SEQ_W-1:0] cmt_seq;
  reg  [   `MTOE_LEN_W-1:0] cmt_len;
  reg  [  `MTOE_CSUM_W-1:0] cmt_sum;
  reg  [  `MTOE_TYPE_W-1:0] cmt_type;
  reg                       bw_valid;
  reg  [  `MTOE_DATA_W-1:0] bw_data;
  reg                       bw_last;
  reg                       open_valid;
  reg  [     SESSION_W-1:0] open_session;
  reg                       buf_close_valid;
  reg  [     SESSION_W-1:0] buf_close_session;
  reg                       reclaim_valid;
  reg  [     SESSION_W-1:0] reclaim_session;
  reg  [SESSIONS*SEQ_W-1:0] tcp_snd_una;
  reg                       rr_req_valid;
  wire                      rr_req_ready;
  reg  [     SESSION_W-1:0] rr_req_session;
  reg  [         SEQ_W-1:0] rr_req_una;
  wire                      rr_desc_valid;
  wire                      rr_desc_found;
  wire [         SEQ_W-1:0] rr_desc_seq;
  wire [   `MTOE_LEN_W-1:0] rr_desc_len;
  wire [  `MTOE_CSUM_W-1:0] rr_desc_sum;
  wire [  `MTOE_TYPE_W-1:0] rr_desc_type;
  wire                      rr_data_valid;
  reg                       rr_data_ready;
  wire [  `MTOE_DATA_W-1:0] rr_data;
  reg                       rr_done;
  reg                       rr_drop = 1'b0;
  wire [SESSIONS*CNT_W-1:0] buf_pages_used;
  wire [          PAGE_W:0] buf_free_pages;
  wire                      buf_rsv_ready;

  mtoe_rtx_buf #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W),
      .PAGES    (PAGES),
      .PAGE_W   (PAGE_W)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .cmt_valid        (cmt_valid),
      .cmt_session      (cmt_session),
      .cmt_seq          (cmt_seq),
      .cmt_len          (cmt_len),
      .cmt_sum          (cmt_sum),
      .cmt_type         (cmt_type),
      .bw_valid         (bw_valid),
      .bw_data          (bw_data),
      .bw_last          (bw_last),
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
      .rr_data_valid    (rr_data_valid),
      .rr_data_ready    (rr_data_ready),
      .rr_data          (rr_data),
      .rr_done          (rr_done),
      .rr_drop          (rr_drop),
      .buf_pages_used   (buf_pages_used),
      .buf_free_pages   (buf_free_pages),
      .buf_rsv_ready    (buf_rsv_ready)
  );

  // Random numbers
  bit [31:0] rng_state = SEED;
  function automatic bit [31:0] rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction
  function automatic int unsigned below(input int unsigned bound);
    return rnd() % bound;
  endfunction
  function automatic bit coin();
    bit [31:0] value = rnd();
    return value[0];
  endfunction

  // Model: segments per session, payload by segment id
  typedef struct packed {
    logic [31:0] id;
    logic [31:0] seq;
    logic [10:0] len;
    logic [15:0] sum;
    logic [1:0]  kind;
  } seg_t;

  seg_t model_q[SESSIONS][$];
  bit [63:0] payload[int][int];
  bit model_open[SESSIONS];
  bit [31:0] snd_nxt[SESSIONS];
  bit [31:0] una[SESSIONS];
  bit locked[SESSIONS];
  int next_id;
  int writing_id;
  int errors;
  int checks;
  int cycle;
  bit pause;
  bit stop;
  int busy;

  function automatic int seg_pages(input int len);
    int count = (len + PAGE_BYTES - 1) / PAGE_BYTES;
    return (count == 0) ? 1 : count;
  endfunction

  function automatic int seg_beats(input int len);
    return (len + 7) / 8;
  endfunction

  function automatic bit acked(input seg_t seg, input bit [31:0] point);
    bit [31:0] seg_end = seg.seq + 32'(seg.len);
    bit [31:0] diff = point - seg_end;
    return !diff[31];
  endfunction

  function automatic int model_pages(input int s);
    int total = 0;
    foreach (model_q[s][k]) total += seg_pages(int'(model_q[s][k].len));
    return total;
  endfunction

  function automatic void prune(input int s);
    while (model_q[s].size() > 0 && acked(model_q[s][0], una[s])) void'(model_q[s].pop_front());
  endfunction

  task automatic fail(input string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Commit: the strobe and the model update in the current cycle, payload after
  task automatic start_commit(input int s, input int len, output int id);
    seg_t seg;
    id = next_id++;
    seg.id = id;
    seg.seq = snd_nxt[s];
    seg.len = 11'(len);
    seg.sum = 16'(rnd());
    seg.kind = 2'(rnd());
    for (int b = 0; b < seg_beats(len); b++) payload[id][b] = {rnd(), rnd()};
    cmt_valid = 1'b1;
    cmt_session = SESSION_W'(s);
    cmt_seq = seg.seq;
    cmt_len = seg.len;
    cmt_sum = seg.sum;
    cmt_type = seg.kind;
    if (model_open[s]) begin
      model_q[s].push_back(seg);
      snd_nxt[s] = snd_nxt[s] + 32'(len);
    end
    writing_id = id;
  endtask

  task automatic send_payload(input int id, input int len, input bit gaps);
    int beats = seg_beats(len);
    for (int b = 0; b < beats; b++) begin
      if (gaps) repeat (below(3)) @(negedge clk);
      bw_valid = 1'b1;
      bw_data  = payload[id][b];
      bw_last  = (b == beats - 1);
      @(negedge clk);
      bw_valid = 1'b0;
      bw_last  = 1'b0;
    end
    writing_id = -1;
  endtask

  task automatic commit(input int s, input int len, input bit gaps);
    int id;
    start_commit(s, len, id);
    @(negedge clk);
    cmt_valid = 1'b0;
    send_payload(id, len, gaps);
  endtask

  // Wait until a commit of this many pages can be taken, as the order controller would
  task automatic wait_room(input int pages);
    repeat (4) @(negedge clk);
    while (!(buf_rsv_ready && int'(buf_free_pages) >= pages)) @(negedge clk);
  endtask

  task automatic set_una(input int s, input bit [31:0] value);
    una[s] = value;
    tcp_snd_una[s*SEQ_W+:SEQ_W] = value;
    reclaim_valid = 1'b1;
    reclaim_session = SESSION_W'(s);
    @(negedge clk);
    reclaim_valid = 1'b0;
  endtask

  task automatic close_session(input int s);
    model_open[s] = 1'b0;
    model_q[s].delete();
    buf_close_valid   = 1'b1;
    buf_close_session = SESSION_W'(s);
    @(negedge clk);
    buf_close_valid = 1'b0;
  endtask

  task automatic open_session_now(input int s, input bit [31:0] isn);
    model_open[s] = 1'b1;
    snd_nxt[s] = isn;
    una[s] = isn;
    tcp_snd_una[s*SEQ_W+:SEQ_W] = isn;
    open_valid = 1'b1;
    open_session = SESSION_W'(s);
    @(negedge clk);
    open_valid = 1'b0;
  endtask

  // A new connection starts close to the sequence wrap half of the time
  function automatic bit [31:0] pick_isn();
    return coin() ? (32'hffff_ffff - 32'(below(4000))) : rnd();
  endfunction

  // Retransmission read, with the payload checked beat by beat
  task automatic retransmit(input int s, input bit [31:0] request_una, input int ready_mode,
                            input bit cut);
    seg_t expect_seg;
    bit   expect_found;
    int   beats;
    int   taken;
    int   stop_at;
    int   bubbles;
    bit   check_bubbles;
    bit   ready_now;
    locked[s] = 1'b1;
    while (!rr_req_ready) @(negedge clk);
    rr_req_valid = 1'b1;
    rr_req_session = SESSION_W'(s);
    rr_req_una = request_una;
    @(negedge clk);
    rr_req_valid = 1'b0;
    while (!rr_desc_valid) @(negedge clk);
    prune(s);
    expect_found = 1'b0;
    if (model_q[s].size() > 0 && !acked(model_q[s][0], request_una)) begin
      expect_found = 1'b1;
      expect_seg   = model_q[s][0];
    end
    checks++;
    locked[s] = 1'b0;
    if (rr_desc_found !== expect_found) begin
      fail($sformatf(
           "session %0d lookup found %0d, expected %0d (una %h, request %h, %0d pages)",
           s,
           rr_desc_found,
           expect_found,
           una[s],
           request_una,
           buf_pages_used[s*CNT_W+:CNT_W]
           ));
      return;
    end
    if (!expect_found) return;
    if (rr_desc_seq !== expect_seg.seq || rr_desc_len !== expect_seg.len ||
        rr_desc_sum !== expect_seg.sum || rr_desc_type !== expect_seg.kind) begin
      fail($sformatf(
           "session %0d descriptor %h/%0d/%h/%0d, expected %h/%0d/%h/%0d",
           s,
           rr_desc_seq,
           rr_desc_len,
           rr_desc_sum,
           rr_desc_type,
           expect_seg.seq,
           expect_seg.len,
           expect_seg.sum,
           expect_seg.kind
           ));
    end
    beats = seg_beats(int'(expect_seg.len));
    stop_at = cut ? int'(below(beats + 1)) : beats;
    check_bubbles = (writing_id != int'(expect_seg.id)) && (ready_mode != 2);
    taken = 0;
    bubbles = 0;
    while (taken < stop_at) begin
      @(negedge clk);
      ready_now = (ready_mode == 0) || (ready_mode == 1 && cycle[0]) || (ready_mode == 2 && coin());
      rr_data_ready = ready_now;
      if (rr_data_ready && rr_data_valid) begin
        checks++;
        if (rr_data !== payload[expect_seg.id][taken]) begin
          fail($sformatf(
               "session %0d seq %h beat %0d is %h, expected %h",
               s,
               expect_seg.seq,
               taken,
               rr_data,
               payload[expect_seg.id][taken]
               ));
        end
        taken++;
      end else if (rr_data_ready && taken > 0) begin
        bubbles++;
      end
    end
    @(negedge clk);
    rr_data_ready = 1'b0;
    if (check_bubbles && bubbles != 0) begin
      fail($sformatf("session %0d stream stalled %0d cycles", s, bubbles));
    end
    repeat (below(4)) @(negedge clk);
    rr_done = 1'b1;
    @(negedge clk);
    rr_done = 1'b0;
    @(negedge clk);
    if (rr_data_valid) fail("stream still valid after rr_done");
  endtask

  // Quiescent comparison of every list and the pool
  task automatic compare_all(input string where, input int settle = SETTLE);
    int total = 0;
    repeat (settle) @(negedge clk);
    for (int s = 0; s < SESSIONS; s++) begin
      int expect_pages;
      prune(s);
      expect_pages = model_pages(s);
      total += expect_pages;
      checks++;
      if (int'(buf_pages_used[s*CNT_W+:CNT_W]) != expect_pages) begin
        fail($sformatf(
             "%s: session %0d uses %0d pages, model %0d",
             where,
             s,
             buf_pages_used[s*CNT_W+:CNT_W],
             expect_pages
             ));
      end
    end
    checks++;
    if (int'(buf_free_pages) != PAGES - total) begin
      fail($sformatf("%s: %0d free pages, model %0d", where, buf_free_pages, PAGES - total));
    end
    if (!buf_rsv_ready) fail($sformatf("%s: reservation not refilled", where));
  endtask

  // Random traffic processes
  task automatic commit_process();
    int s;
    int len;
    while (!stop) begin
      s = int'(below(SESSIONS));
      len = below(4) == 0 ? int'(PAGE_BYTES * (1 + below(4))) - int'(below(2)) :
          1 + int'(below(MAX_LEN));
      while (pause && !stop) @(negedge clk);
      if (stop) break;
      busy++;
      if (!locked[s] && model_pages(s) + seg_pages(len) <= CAP) begin
        wait_room(seg_pages(len));
        if (!locked[s]) commit(s, len, coin());
      end
      busy--;
      repeat (below(8)) @(negedge clk);
    end
  endtask

  task automatic reclaim_process();
    int s;
    bit [31:0] outstanding;
    bit [31:0] point;
    while (!stop) begin
      s = int'(below(SESSIONS));
      while (pause && !stop) @(negedge clk);
      if (stop) break;
      prune(s);
      if (!locked[s] && model_open[s] && snd_nxt[s] != una[s]) begin
        outstanding = snd_nxt[s] - una[s];
        case (below(
            4
        ))
          0: point = snd_nxt[s];
          1: point = model_q[s].size() > 0 ? model_q[s][0].seq + 32'(model_q[s][0].len) : una[s];
          default: point = una[s] + (rnd() % (outstanding + 1));
        endcase
        busy++;
        set_una(s, point);
        busy--;
      end
      repeat (below(24)) @(negedge clk);
    end
  endtask

  task automatic retransmit_process();
    int s;
    bit [31:0] request_una;
    while (!stop) begin
      s = int'(below(SESSIONS));
      // mostly sessions that hold data
      for (int k = 0; k < SESSIONS && below(5) != 0 && model_q[s].size() == 0; k++) begin
        s = (s + 1) % SESSIONS;
      end
      while (pause && !stop) @(negedge clk);
      if (stop) break;
      request_una = una[s] - (below(2) == 0 ? 32'(below(3000)) : 32'd0);
      busy++;
      retransmit(s, request_una, int'(below(3)), below(4) == 0);
      busy--;
      repeat (below(20)) @(negedge clk);
    end
  endtask

  task automatic connection_process();
    int s;
    while (!stop) begin
      s = int'(below(SESSIONS));
      repeat (50 + below(400)) @(negedge clk);
      while (pause && !stop) @(negedge clk);
      if (stop) break;
      if (!locked[s] && model_open[s]) begin
        busy++;
        close_session(s);
        repeat (1 + below(60)) @(negedge clk);
        open_session_now(s, pick_isn());
        busy--;
      end
    end
  endtask

  task automatic quiesce();
    pause = 1'b1;
    @(negedge clk);
    while (busy != 0) @(negedge clk);
  endtask

  // Commit and reclaim on one session at every offset
  task automatic same_session_offsets();
    int s = 3;
    set_una(s, snd_nxt[s]);
    for (int offset = -8; offset <= 8; offset++) begin
      for (int emptied = 0; emptied < 2; emptied++) begin
        bit [31:0] point;
        compare_all("offset setup");
        if (emptied == 0) commit(s, 300, 1'b0);
        commit(s, 200, 1'b0);
        wait_room(4);
        point = snd_nxt[s];
        fork
          begin
            if (offset > 0) repeat (offset) @(negedge clk);
            commit(s, 1 + int'(below(MAX_LEN)), 1'b0);
          end
          begin
            if (offset < 0) repeat (-offset) @(negedge clk);
            set_una(s, point);
          end
        join
        compare_all($sformatf("commit and reclaim at offset %0d", offset));
        set_una(s, snd_nxt[s]);
      end
    end
  endtask

  // A second read is answered while another session's segment streams.
  // Its segment stays pinned behind that stream, and streams from beat 0
  // once rr_done ends the first one, or is let go with rr_drop. A reclaim
  // of its session meanwhile must leave the pinned head alone.
  task automatic take_beats(input seg_t seg, input int from, input int upto);
    int taken = from;
    int waited = 0;
    while (taken < upto) begin
      @(negedge clk);
      rr_data_ready = 1'b1;
      if (rr_data_valid) begin
        checks++;
        waited = 0;
        if (rr_data !== payload[seg.id][taken]) begin
          fail($sformatf("seq %h beat %0d is %h, expected %h", seg.seq, taken, rr_data,
                         payload[seg.id][taken]));
        end
        taken++;
      end else if (++waited > 40) begin
        fail($sformatf("seq %h stream stopped at beat %0d", seg.seq, taken));
        break;
      end
    end
    @(negedge clk);
    rr_data_ready = 1'b0;
  endtask

  task automatic read_request(input int s, input seg_t seg);
    int waited = 0;
    while (!rr_req_ready) begin
      @(negedge clk);
      if (++waited > 40) begin
        fail($sformatf("session %0d read not taken", s));
        return;
      end
    end
    rr_req_valid = 1'b1;
    rr_req_session = SESSION_W'(s);
    rr_req_una = una[s];
    @(negedge clk);
    rr_req_valid = 1'b0;
    while (!rr_desc_valid) @(negedge clk);
    checks++;
    if (rr_desc_found !== 1'b1 || rr_desc_seq !== seg.seq || rr_desc_len !== seg.len ||
        rr_desc_sum !== seg.sum) begin
      fail($sformatf("session %0d descriptor %0d/%h/%0d, expected seq %h length %0d", s,
                     rr_desc_found, rr_desc_seq, rr_desc_len, seg.seq, seg.len));
    end
  endtask

  task automatic pulse_done(input bit drop);
    if (drop) rr_drop = 1'b1;
    else rr_done = 1'b1;
    @(negedge clk);
    rr_drop = 1'b0;
    rr_done = 1'b0;
  endtask

  task automatic read_behind_stream();
    int b = 5;
    int a = 6;
    seg_t seg_b;
    seg_t seg_a;
    for (int drop = 0; drop < 2; drop++) begin
      compare_all("read behind setup");
      set_una(a, snd_nxt[a]);
      set_una(b, snd_nxt[b]);
      commit(b, 700, 1'b0);
      commit(a, 600, 1'b0);
      commit(a, 100, 1'b0);
      compare_all("read behind commits");
      seg_b = model_q[b][0];
      seg_a = model_q[a][0];
      locked[a] = 1'b1;
      locked[b] = 1'b1;
      read_request(b, seg_b);
      take_beats(seg_b, 0, 3);
      read_request(a, seg_a);
      set_una(a, snd_nxt[a]);
      repeat (60) @(negedge clk);
      take_beats(seg_b, 3, seg_beats(int'(seg_b.len)));
      if (drop) pulse_done(1'b1);
      pulse_done(1'b0);
      if (!drop) begin
        take_beats(seg_a, 0, seg_beats(int'(seg_a.len)));
        pulse_done(1'b0);
      end
      repeat (4) @(negedge clk);
      if (rr_data_valid) fail("stream valid with no pinned segment");
      locked[a] = 1'b0;
      locked[b] = 1'b0;
      set_una(b, snd_nxt[b]);
      compare_all($sformatf("read behind a stream, %s", drop ? "dropped" : "streamed"));
    end
  endtask

  // Commit around a close of its session, then reopen
  task automatic commit_around_close();
    int s = 9;
    for (int offset = -4; offset <= 4; offset++) begin
      commit(s, 700, 1'b0);
      wait_room(4);
      fork
        begin
          if (offset > 0) repeat (offset) @(negedge clk);
          commit(s, 900, 1'b0);
        end
        begin
          if (offset < 0) repeat (-offset) @(negedge clk);
          close_session(s);
        end
      join
      compare_all($sformatf("commit at offset %0d from close", offset));
      open_session_now(s, pick_isn());
      wait_room(4);
      commit(s, 100, 1'b0);
      compare_all("reopen after close");
      retransmit(s, una[s], 0, 1'b0);
    end
  endtask

  // Close and reopen on consecutive cycles while the sequencer is busy, with a
  // commit at each cycle around them
  task automatic fast_reopen();
    int s = 12;
    int id;
    bit [31:0] isn;
    for (int offset = -2; offset <= 3; offset++) begin
      for (int busy_session = 20; busy_session < 24; busy_session++) begin
        wait_room(4);
        commit(busy_session, MAX_LEN, 1'b0);
        wait_room(4);
        commit(busy_session, MAX_LEN, 1'b0);
      end
      wait_room(4);
      compare_all("fast reopen setup");
      for (int busy_session = 20; busy_session < 24; busy_session++) begin
        set_una(busy_session, snd_nxt[busy_session]);
      end
      isn = pick_isn();
      id  = -1;
      for (int step = -2; step <= 3; step++) begin
        if (step == 0) begin
          model_open[s] = 1'b0;
          model_q[s].delete();
          buf_close_valid   = 1'b1;
          buf_close_session = SESSION_W'(s);
        end
        if (step == offset) start_commit(s, 600, id);
        if (step == 1) begin
          model_open[s] = 1'b1;
          snd_nxt[s] = isn;
          una[s] = isn;
          tcp_snd_una[s*SEQ_W+:SEQ_W] = isn;
          open_valid = 1'b1;
          open_session = SESSION_W'(s);
        end
        @(negedge clk);
        buf_close_valid = 1'b0;
        open_valid = 1'b0;
        cmt_valid = 1'b0;
      end
      send_payload(id, 600, 1'b0);
      compare_all($sformatf("fast reopen, commit at %0d", offset));
      retransmit(s, una[s], 0, 1'b0);
      set_una(s, snd_nxt[s]);
    end
  endtask

  // An ACK over two to four segments of one session, with a list return or a
  // lookup of that session issued at every cycle from the reclaim pulse until
  // the last splice is long done
  localparam SWEEP_SPAN = 64;
  int sweep_meets;
  int sweep_follows;
  bit sweep_on;
  bit splice_last;

  // count requests taken in a splice write cycle or the cycle after it
  always @(posedge clk) begin
    if (sweep_on && (buf_close_valid || (rr_req_valid && rr_req_ready))) begin
      if (dut.u_list.ev_splice) sweep_meets++;
      if (splice_last) sweep_follows++;
    end
    splice_last <= dut.u_list.ev_splice;
  end

  task automatic multi_splice_sweep();
    int s = 4;
    int lengths[2][4] = '{'{200, 200, 200, 200}, '{600, 200, 1000, 300}};
    sweep_meets   = 0;
    sweep_follows = 0;
    set_una(s, snd_nxt[s]);
    for (int shape = 0; shape < 2; shape++) begin
      for (int segs = 2; segs <= 4; segs++) begin
        for (int mode = 0; mode < 4; mode++) begin
          for (int offset = 0; offset <= SWEEP_SPAN; offset++) begin
            bit [31:0] point;
            int covered;
            for (int n = 0; n < segs; n++) begin
              wait_room(4);
              commit(s, lengths[shape][n], 1'b0);
            end
            compare_all("multi splice setup", 40);

            // modes: return after a full ACK, lookup after a full ACK, lookup
            // after an ACK on a segment boundary, lookup after an ACK inside a segment
            covered = (mode < 2) ? segs : 1 + (offset % (segs - 1));
            point   = model_q[s][covered-1].seq + 32'(model_q[s][covered-1].len);
            if (mode == 3) point = point + 32'(1 + offset % 100);
            sweep_on = 1'b1;
            fork
              set_una(s, point);
              begin
                repeat (offset) @(negedge clk);
                if (mode == 0) close_session(s);
                else retransmit(s, point, 0, 1'b0);
              end
            join
            sweep_on = 1'b0;
            compare_all($sformatf("%0d segments, mode %0d, offset %0d", segs, mode, offset), 80);

            if (mode == 0) open_session_now(s, pick_isn());
            else set_una(s, snd_nxt[s]);
          end
        end
      end
    end

    // the freed pages must come back clean to other sessions
    for (int n = 0; n < 8; n++) begin
      wait_room(4);
      commit(n + 16, MAX_LEN, 1'b0);
    end
    for (int n = 0; n < 8; n++) retransmit(n + 16, una[n+16], 0, 1'b0);
    compare_all("after the multi splice sweep");
    for (int n = 0; n < 8; n++) set_una(n + 16, snd_nxt[n+16]);

    checks++;
    if (sweep_meets == 0 || sweep_follows == 0) begin
      fail($sformatf("sweep met %0d splice writes and followed %0d", sweep_meets, sweep_follows));
    end
    $display("multi splice sweep: %0d requests in a splice write cycle, %0d in the cycle after",
             sweep_meets, sweep_follows);
  endtask

  // Fill the pool, check it, then free it
  task automatic exhaust_pool();
    int s = 0;
    int stalled = 0;
    int len;
    while (stalled < SESSIONS) begin
      len = 1 + int'(below(MAX_LEN));
      if (model_open[s] && model_pages(
              s
          ) + seg_pages(
              len
          ) <= CAP && int'(buf_free_pages) >= seg_pages(
              len
          )) begin
        wait_room(seg_pages(len));
        commit(s, len, 1'b0);
        stalled = 0;
      end else begin
        stalled++;
      end
      s = (s + 1) % SESSIONS;
      if (buf_free_pages == 0) break;
    end
    compare_all("pool nearly full");
    while (int'(buf_free_pages) > 0) begin
      for (s = 0; s < SESSIONS && buf_free_pages > 0; s++) begin
        if (model_open[s] && model_pages(s) < CAP) begin
          wait_room(1);
          commit(s, 1 + int'(below(PAGE_BYTES)), 1'b0);
        end
      end
    end
    compare_all("pool full");
    checks++;
    if (buf_free_pages != 0 || !buf_rsv_ready) fail("empty pool not reported");
    for (s = 0; s < SESSIONS; s++) retransmit(s, una[s], 1, 1'b0);
    for (s = 0; s < SESSIONS; s++) set_una(s, snd_nxt[s]);
    compare_all("pool drained", SETTLE * 20);
    checks++;
    if (int'(buf_free_pages) != PAGES) fail("pages lost after draining the pool");
  endtask

  // Fill the pool with whole-page segments on sessions 2 and up until only
  // this many pages are left
  task automatic fill_pool(input int left);
    int s = 2;
    int pages;
    while (int'(buf_free_pages) > left) begin
      pages = int'(buf_free_pages) - left;
      if (pages > 4) pages = 4;
      if (model_open[s] && model_pages(s) + pages <= CAP) begin
        wait_room(pages);
        commit(s, pages * PAGE_BYTES, 1'b0);
      end
      s = (s == SESSIONS - 1) ? 2 : s + 1;
    end
  endtask

  // A commit waiting in the slot behind a four-page reclaim, with the next
  // order started as early as the order path allows. The pool holds only the
  // reservation, so the reservation does not hold the next start back. Mode 0
  // closes the waiting commit's session in the next start cycle, and mode 1
  // frees a detached list once its pin drops at the given cycle.
  localparam ORDER_GAP = 4;
  localparam COMMIT_WAIT = 7;

  task automatic commit_slot_race();
    int first_id;
    int second_id;
    int start_step;
    int done_step;
    int done_last;
    int detach_session;
    int held = 0;
    for (int mode = 0; mode < 2; mode++) begin
      for (int ack_step = -3; ack_step <= 1; ack_step++) begin
        done_last = (mode == 0) ? 0 : 14;
        for (done_step = (mode == 0) ? 0 : 6; done_step <= done_last; done_step++) begin
          if (!model_open[1]) open_session_now(1, pick_isn());
          set_una(0, snd_nxt[0]);
          set_una(1, snd_nxt[1]);
          wait_room(4);
          commit(0, 4 * PAGE_BYTES, 1'b0);
          fill_pool(4);

          // a retransmission of a session that then closes under its pin
          if (mode == 1) begin
            detach_session = 2;
            for (int k = 3; k < SESSIONS; k++) begin
              if (model_pages(k) > model_pages(detach_session)) detach_session = k;
            end
            while (!rr_req_ready) @(negedge clk);
            rr_req_valid = 1'b1;
            rr_req_session = SESSION_W'(detach_session);
            rr_req_una = una[detach_session];
            @(negedge clk);
            rr_req_valid = 1'b0;
            while (!rr_desc_valid) @(negedge clk);
            checks++;
            if (!rr_desc_found) fail("slot race: no segment to pin");
            close_session(detach_session);
          end
          repeat (40) @(negedge clk);

          // one step per cycle, the first commit in step 0
          start_step = -1;
          for (int step = -4; step <= 40; step++) begin
            if (step == ack_step) begin
              una[0] = snd_nxt[0];
              tcp_snd_una[0+:SEQ_W] = snd_nxt[0];
              reclaim_valid = 1'b1;
              reclaim_session = '0;
            end
            if (step == 0) start_commit(1, 16, first_id);
            if (step == 1 || step == 2) begin
              bw_valid = 1'b1;
              bw_data  = payload[first_id][step-1];
              bw_last  = (step == 2);
            end
            if (start_step < 0 && step >= ORDER_GAP && buf_rsv_ready && buf_free_pages != 0) begin
              start_step = step;
              if (mode == 0) begin
                model_open[1] = 1'b0;
                model_q[1].delete();
                buf_close_valid   = 1'b1;
                buf_close_session = 5'd1;
              end
            end
            if (start_step >= 0 && step == start_step + COMMIT_WAIT) begin
              start_commit(0, 16, second_id);
            end
            if (start_step >= 0 && (step == start_step + COMMIT_WAIT + 1 ||
                                    step == start_step + COMMIT_WAIT + 2)) begin
              bw_valid = 1'b1;
              bw_data  = payload[second_id][step-start_step-COMMIT_WAIT-1];
              bw_last  = (step == start_step + COMMIT_WAIT + 2);
            end
            if (mode == 1 && step == done_step) rr_done = 1'b1;
            @(negedge clk);
            reclaim_valid   = 1'b0;
            cmt_valid       = 1'b0;
            bw_valid        = 1'b0;
            bw_last         = 1'b0;
            buf_close_valid = 1'b0;
            rr_done         = 1'b0;
          end
          writing_id = -1;
          checks++;
          if (start_step < 0) fail("slot race: second order never started");
          if (start_step > ORDER_GAP) held++;
          compare_all($sformatf(
                      "slot race mode %0d, ACK at %0d, pin drop at %0d, start at %0d",
                      mode,
                      ack_step,
                      done_step,
                      start_step
                      ), 80);

          if (mode == 1) open_session_now(detach_session, pick_isn());
        end
      end
    end
    $display("commit slot race: %0d of 50 second orders held back", held);
  endtask

  initial begin
    cycle = 0;
    next_id = 0;
    writing_id = -1;
    errors = 0;
    checks = 0;
    pause = 1'b0;
    stop = 1'b0;
    busy = 0;
    sweep_on = 1'b0;
    rst = 1'b1;
    cmt_valid = 1'b0;
    cmt_session = '0;
    cmt_seq = '0;
    cmt_len = '0;
    cmt_sum = '0;
    cmt_type = '0;
    bw_valid = 1'b0;
    bw_data = '0;
    bw_last = 1'b0;
    open_valid = 1'b0;
    open_session = '0;
    buf_close_valid = 1'b0;
    buf_close_session = '0;
    reclaim_valid = 1'b0;
    reclaim_session = '0;
    tcp_snd_una = '0;
    rr_req_valid = 1'b0;
    rr_req_session = '0;
    rr_req_una = '0;
    rr_data_ready = 1'b0;
    rr_done = 1'b0;
    repeat (5) @(negedge clk);
    rst = 1'b0;
    @(negedge clk);

    for (int s = 0; s < SESSIONS; s++) open_session_now(s, pick_isn());
    compare_all("after open");

    // random traffic on every session
    fork
      commit_process();
      reclaim_process();
      retransmit_process();
      connection_process();
    join_none
    for (int round = 0; round < RANDOM_OPS / CHECK_EVERY; round++) begin
      repeat (CHECK_EVERY * 8) @(negedge clk);
      quiesce();
      compare_all($sformatf("random round %0d", round));
      pause = 1'b0;
    end
    quiesce();
    stop = 1'b1;
    repeat (2000) @(negedge clk);
    compare_all("random traffic done");

    same_session_offsets();
    commit_around_close();
    fast_reopen();
    multi_splice_sweep();
    exhaust_pool();
    commit_slot_race();
    read_behind_stream();

    $display("rtx_buf: %0d checks, %0d errors, %0d segments, %0d cycles", checks, errors, next_id,
             cycle);
    if (errors == 0 && checks > 0) $display("PASS rtx_buf");
    else $display("FAIL rtx_buf");
    $finish;
  end

endmodule
