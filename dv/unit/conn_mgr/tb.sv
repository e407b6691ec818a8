// Connection manager and exception stream test with models of the units around them
`include "mtoe_defs.vh"

module tb;

  localparam SESSIONS = 32;
  localparam SESSION_W = 5;
  localparam CNT_W = `MTOE_PAGE_CNT_W;
  localparam longint WATCHDOG = 200_000;
  localparam int SEED = 4242;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic cmd_valid = 1'b0;
  wire cmd_ready;
  logic [3:0] cmd_op = '0;
  logic [SESSION_W-1:0] cmd_session = '0;
  logic [31:0] cmd_data = '0;
  wire cmd_done;
  wire [3:0] cmd_refuse;
  wire rb_valid;
  wire [CNT_W-1:0] rb_pages;
  logic [SESSIONS*CNT_W-1:0] buf_pages_used = '0;
  wire lk_cmd_valid;
  wire lk_cmd_insert;
  wire [SESSION_W-1:0] lk_cmd_session;
  logic lk_cmd_done = 1'b0;
  logic [3:0] lk_cmd_refuse = '0;
  wire bld_valid;
  logic bld_ready = 1'b0;
  wire [SESSION_W-1:0] bld_session;
  wire bld_full;
  wire bld_ts_ok;
  wire bld_ws_ok;
  logic bld_done = 1'b0;
  wire [SESSIONS-1:0] tmpl_ready;
  wire [SESSIONS-1:0] conn_closing;
  wire open_valid;
  wire [SESSION_W-1:0] open_session;
  wire [31:0] open_isn;
  wire hev_valid;
  logic hev_ready = 1'b0;
  wire [2:0] hev_op;
  wire [SESSION_W-1:0] hev_session;
  wire [31:0] hev_data;
  logic hev_done = 1'b0;
  logic [3:0] hev_refuse = '0;
  logic est_valid = 1'b0;
  logic [SESSION_W-1:0] est_session = '0;
  logic est_ts_ok = 1'b0;
  logic est_ws_ok = 1'b0;
  logic synrcv_valid = 1'b0;
  logic [SESSION_W-1:0] synrcv_session = '0;
  logic synrcv_ts_ok = 1'b0;
  logic synrcv_ws_ok = 1'b0;
  logic [SESSIONS-1:0] frame_busy_test = '0;
  logic [SESSIONS-1:0] rst_frame = '0;
  wire [SESSIONS-1:0] frame_busy = frame_busy_test | rst_frame;
  logic [SESSIONS-1:0] rst_owed = '0;
  logic [SESSIONS-1:0] rst_held = '0;
  wire [SESSIONS-1:0] rst_unbuilt;
  wire [SESSIONS-1:0] tmpl_building;
  wire [SESSIONS-1:0] synack_ready;
  logic [SESSIONS*4-1:0] tcp_state = '0;
  logic spec_busy = 1'b0;
  logic [SESSION_W-1:0] spec_busy_session = '0;
  wire exc_conn_valid;
  wire [63:0] exc_conn_data;

  logic exc_tcp_valid = 1'b0;
  logic [63:0] exc_tcp_data = '0;
  logic exc_spec_valid = 1'b0;
  logic [63:0] exc_spec_data = '0;
  wire [63:0] m_exc_tdata;
  wire m_exc_tvalid;
  logic m_exc_tready = 1'b1;
  wire [31:0] exc_dropped;

  mtoe_conn_mgr #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_dut (
      .clk              (clk),
      .rst              (rst),
      .cmd_valid        (cmd_valid),
      .cmd_ready        (cmd_ready),
      .cmd_op           (cmd_op),
      .cmd_session      (cmd_session),
      .cmd_data         (cmd_data),
      .cmd_done         (cmd_done),
      .cmd_refuse       (cmd_refuse),
      .rb_valid         (rb_valid),
      .rb_pages         (rb_pages),
      .buf_pages_used   (buf_pages_used),
      .lk_cmd_valid     (lk_cmd_valid),
      .lk_cmd_insert    (lk_cmd_insert),
      .lk_cmd_session   (lk_cmd_session),
      .lk_cmd_done      (lk_cmd_done),
      .lk_cmd_refuse    (lk_cmd_refuse),
      .bld_valid        (bld_valid),
      .bld_ready        (bld_ready),
      .bld_session      (bld_session),
      .bld_full         (bld_full),
      .bld_ts_ok        (bld_ts_ok),
      .bld_ws_ok        (bld_ws_ok),
      .bld_done         (bld_done),
      .tmpl_ready       (tmpl_ready),
      .conn_closing     (conn_closing),
      .open_valid       (open_valid),
      .open_session     (open_session),
      .open_isn         (open_isn),
      .hev_valid        (hev_valid),
      .hev_ready        (hev_ready),
      .hev_op           (hev_op),
      .hev_session      (hev_session),
      .hev_data         (hev_data),
      .hev_done         (hev_done),
      .hev_refuse       (hev_refuse),
      .est_valid        (est_valid),
      .est_session      (est_session),
      .est_ts_ok        (est_ts_ok),
      .est_ws_ok        (est_ws_ok),
      .synrcv_valid     (synrcv_valid),
      .synrcv_session   (synrcv_session),
      .synrcv_ts_ok     (synrcv_ts_ok),
      .synrcv_ws_ok     (synrcv_ws_ok),
      .frame_busy       (frame_busy),
      .rst_owed         (rst_owed),
      .rst_unbuilt      (rst_unbuilt),
      .tmpl_building    (tmpl_building),
      .synack_ready     (synack_ready),
      .tcp_state        (tcp_state),
      .spec_busy        (spec_busy),
      .spec_busy_session(spec_busy_session),
      .exc_conn_valid   (exc_conn_valid),
      .exc_conn_data    (exc_conn_data)
  );

  mtoe_exc u_exc (
      .clk           (clk),
      .rst           (rst),
      .exc_tcp_valid (exc_tcp_valid),
      .exc_tcp_data  (exc_tcp_data),
      .exc_spec_valid(exc_spec_valid),
      .exc_spec_data (exc_spec_data),
      .exc_conn_valid(exc_conn_valid),
      .exc_conn_data (exc_conn_data),
      .m_exc_tdata   (m_exc_tdata),
      .m_exc_tvalid  (m_exc_tvalid),
      .m_exc_tready  (m_exc_tready),
      .exc_dropped   (exc_dropped)
  );

  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) fail(what);
  endtask

  // Stimulus is driven on the falling edge with blocking assignments
  task automatic step(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  // Trace of the requests the manager makes, in order
  typedef struct {
    longint cycle;
    string what;
    int session;
    logic [31:0] data;
  } trace_t;

  trace_t trace[$];

  function automatic void log(input string what, input int session, input logic [31:0] data);
    trace.push_back('{cycle, what, session, data});
  endfunction

  // Lookup model: answers after a few cycles, DUPLICATE for odd sessions
  // when asked to
  bit lookup_refuse = 0;

  always @(posedge clk)
    if (!rst && lk_cmd_valid)
      log(lk_cmd_insert ? "insert" : "delete", lk_cmd_session, 0);

  initial begin
    forever begin
      step();
      if (!rst && lk_cmd_valid) begin
        step(2 + $urandom % 3);
        lk_cmd_done   = 1'b1;
        lk_cmd_refuse = lookup_refuse ? `MTOE_REFUSE_DUPLICATE : `MTOE_REFUSE_NONE;
        step();
        lk_cmd_done = 1'b0;
      end
    end
  end

  // Template model: one build at a time, ready after a delay, done later
  int builds_open = 0;

  always @(posedge clk) begin
    if (!rst && bld_valid && bld_ready) begin
      log(bld_full ? "build full" : "build syn", bld_session, {30'd0, bld_ts_ok, bld_ws_ok});
    end
  end

  initial begin
    forever begin
      step();
      if (!rst && bld_valid) begin
        step($urandom % 3);
        bld_ready = 1'b1;
        step();
        bld_ready = 1'b0;
        builds_open++;
        check(builds_open == 1, "two builds at once");
        step(10 + $urandom % 20);
        bld_done = 1'b1;
        step();
        bld_done = 1'b0;
        builds_open--;
      end
    end
  end

  always @(posedge clk) if (!rst && open_valid) log("open", open_session, open_isn);

  // Session engine model
  int engine_refuse = 0;

  always @(posedge clk)
    if (!rst && hev_valid && hev_ready)
      log($sformatf("hev %0d", hev_op), hev_session, hev_data);

  initial begin
    forever begin
      step();
      if (!rst && hev_valid) begin
        step($urandom % 3);
        hev_ready = 1'b1;
        step();
        hev_ready = 1'b0;
        step(1 + $urandom % 5);
        hev_done   = 1'b1;
        hev_refuse = engine_refuse[3:0];
        step();
        hev_done = 1'b0;
      end
    end
  end

  // Arbiter model: an owed RST is granted once the frame of its session
  // has ended, no build of the session is requested or running unless the
  // control slot is built, and the test no longer holds it back. It reads its
  // slot for RST_CYCLES and is owed until its frame ends. The trace records
  // the slot it read from as synack_ready and tmpl_ready.
  localparam int RST_CYCLES = 12;

  initial begin
    forever begin
      step();
      for (int s = 0; s < SESSIONS; s++) begin
        if (!rst && rst_owed[s] && !rst_held[s] && !rst_frame[s] && !frame_busy_test[s] &&
            (tmpl_ready[s] || !tmpl_building[s])) begin
          log("rst", s, {30'd0, synack_ready[s], tmpl_ready[s]});
          rst_frame[s] = 1'b1;
          fork
            automatic int fs = s;
            begin
              step(RST_CYCLES);
              rst_frame[fs] = 1'b0;
              rst_owed[fs]  = 1'b0;
            end
          join_none
        end
      end
    end
  end

  // Command driver
  logic [3:0] last_refuse;
  longint done_cycle;
  bit saw_rb;
  logic [CNT_W-1:0] saw_pages;

  always @(posedge clk) begin
    if (!rst && cmd_done) begin
      last_refuse <= cmd_refuse;
      done_cycle <= cycle;
      saw_rb <= rb_valid;
      saw_pages <= rb_pages;
    end
  end

  task automatic command(input int op, input int s, input logic [31:0] data,
                         input int expect_refuse, input string what);
    longint start;
    cmd_valid = 1'b1;
    cmd_op = op[3:0];
    cmd_session = s[SESSION_W-1:0];
    cmd_data = data;
    @(posedge clk);
    while (!cmd_ready) @(posedge clk);
    start = cycle;
    step();
    cmd_valid = 1'b0;
    while (done_cycle < start) begin
      step();
      if (cycle - start > 2000) begin
        fail($sformatf("%s: command never ended", what));
        return;
      end
    end
    check(last_refuse == expect_refuse[3:0], $sformatf(
          "%s: refusal %0d, expected %0d", what, last_refuse, expect_refuse));
  endtask

  function automatic void set_state(input int s, input int state);
    tcp_state[s*4+:4] = state[3:0];
  endfunction

  // The handshake settles with the agreed options
  task automatic handshake_settles(input int s, input bit ts_ok, input bit ws_ok);
    set_state(s, `MTOE_ST_ESTABLISHED);
    est_valid   = 1'b1;
    est_session = s[SESSION_W-1:0];
    est_ts_ok   = ts_ok;
    est_ws_ok   = ws_ok;
    step();
    est_valid = 1'b0;
  endtask

  // A crossed SYN puts the session in SYN-RECEIVED under a frame of its
  // own, and the session closes before the SYN-ACK rebuild can start
  task automatic syn_received_closed(input int s, input bit ts_ok, input bit ws_ok);
    frame_busy_test[s] = 1'b1;
    set_state(s, `MTOE_ST_SYN_RECEIVED);
    synrcv_valid   = 1'b1;
    synrcv_session = s[SESSION_W-1:0];
    synrcv_ts_ok   = ts_ok;
    synrcv_ws_ok   = ws_ok;
    step();
    synrcv_valid = 1'b0;
    step(5);
    set_state(s, `MTOE_ST_CLOSED);
  endtask

  // A command while the session's frame ends 20 cycles in
  task automatic command_frame_ends(input int op, input int s, input logic [31:0] data,
                                    input string what);
    fork
      command(op, s, data, `MTOE_REFUSE_NONE, what);
      begin
        step(20);
        frame_busy_test[s] = 1'b0;
      end
    join
    step(100);
  endtask

  // Expect the trace to hold exactly these steps, in order
  task automatic expect_trace(input string steps[$], input int s, input string what);
    check(trace.size() == steps.size(), $sformatf(
          "%s: %0d steps, expected %0d", what, trace.size(), steps.size()));
    foreach (steps[i]) begin
      if (i < trace.size()) begin
        check(trace[i].what == steps[i] && trace[i].session == s, $sformatf(
              "%s: step %0d is %s on %0d, expected %s on %0d",
              what,
              i,
              trace[i].what,
              trace[i].session,
              steps[i],
              s
              ));
      end
    end
  endtask

  // Exception scoreboard: the records of each source come out in order,
  // and every record that does not come out is counted as dropped
  // When nothing is dropped, a record never passes one raised by a higher
  // source in the same or an earlier cycle
  logic [63:0] sent_q[3][$];
  longint sent_cycle[3][$];
  int out_count = 0;
  int sent_count = 0;
  bit priority_check = 0;

  always @(posedge clk) begin
    if (rst) begin
      foreach (sent_q[i]) begin
        sent_q[i].delete();
        sent_cycle[i].delete();
      end
    end else begin
      if (exc_tcp_valid) begin
        sent_q[0].push_back(exc_tcp_data);
        sent_cycle[0].push_back(cycle);
      end
      if (exc_spec_valid) begin
        sent_q[1].push_back(exc_spec_data);
        sent_cycle[1].push_back(cycle);
      end
      if (exc_conn_valid) begin
        sent_q[2].push_back(exc_conn_data);
        sent_cycle[2].push_back(cycle);
      end
      sent_count <= sent_count + int'(exc_tcp_valid) + int'(exc_spec_valid) + int'(exc_conn_valid);
      if (m_exc_tvalid && m_exc_tready) begin
        int src;
        bit found;
        out_count <= out_count + 1;
        src   = (m_exc_tdata[63:56] == `MTOE_EXC_CMD_REFUSED) ? 2 : int'(m_exc_tdata[32]);
        found = 0;
        while (sent_q[src].size() > 0 && !found) begin
          if (sent_q[src][0] == m_exc_tdata) begin
            found = 1;
            if (priority_check) begin
              for (int higher = 0; higher < src; higher++) begin
                checks++;
                if (sent_cycle[higher].size() > 0 && sent_cycle[higher][0] <= sent_cycle[src][0]) begin
                  fail($sformatf(
                       "exception %h passed %h of a higher source", m_exc_tdata, sent_q[higher][0]
                       ));
                end
              end
            end
          end
          void'(sent_q[src].pop_front());
          void'(sent_cycle[src].pop_front());
        end
        checks++;
        if (!found) fail($sformatf("exception %h out of order or never sent", m_exc_tdata));
      end
    end
  end

  initial begin
    #(WATCHDOG * 2);
    $display("FAIL watchdog after %0d cycles", cycle);
    $finish;
  end

  localparam int EXC_CAPACITY = 138;
  int stall_base = 0;

  logic [63:0] refused_record;
  bit refused_seen;

  always @(posedge clk) begin
    if (!rst && exc_conn_valid) begin
      refused_record <= exc_conn_data;
      refused_seen   <= 1'b1;
    end
  end

  initial begin
    void'($urandom(SEED));
    done_cycle = -1;
    step(4);
    rst = 1'b0;
    step(2);

    // OPEN without a lookup entry, then unknown opcode
    refused_seen = 0;
    command(`MTOE_CMD_OPEN, 3, 32'h1234, `MTOE_REFUSE_NO_KEY, "open without key");
    check(trace.size() == 0, "refused OPEN made requests");
    step(3);
    check(refused_seen && refused_record[63:56] == `MTOE_EXC_CMD_REFUSED
          && refused_record[55:48] == 3 && refused_record[47:32] == {8'd0, 4'd3, 4'd3} &&
              refused_record[31:0] == 32'h1234,
          $sformatf("refusal record %h", refused_record));
    command(4'd12, 3, 0, `MTOE_REFUSE_OPCODE, "unknown opcode");
    command(`MTOE_CMD_NONE, 3, 0, `MTOE_REFUSE_OPCODE, "opcode none");

    // INSERT then OPEN runs build, open broadcast and OPEN event in order
    command(`MTOE_CMD_INSERT, 3, 0, `MTOE_REFUSE_NONE, "insert");
    expect_trace('{"insert"}, 3, "insert");
    trace.delete();
    lookup_refuse = 1;
    command(`MTOE_CMD_INSERT, 4, 0, `MTOE_REFUSE_DUPLICATE, "insert refused");
    lookup_refuse = 0;
    trace.delete();
    set_state(3, `MTOE_ST_SYN_SENT);
    command(`MTOE_CMD_OPEN, 3, 32'hABCD, `MTOE_REFUSE_STATE, "open not closed");
    set_state(3, `MTOE_ST_CLOSED);
    command(`MTOE_CMD_OPEN, 4, 32'hABCD, `MTOE_REFUSE_NO_KEY, "open after refused insert");
    trace.delete();
    command(`MTOE_CMD_OPEN, 3, 32'hABCD, `MTOE_REFUSE_NONE, "open");
    expect_trace('{"build syn", "open", "hev 1"}, 3, "open");
    check(trace.size() == 3 && trace[1].data == 32'hABCD && trace[2].data == 32'hABCD,
          "ISN on the open broadcast and the event");
    check(!tmpl_ready[3], "tmpl_ready set before the handshake");
    trace.delete();

    // The handshake settles: full build with the agreed options
    handshake_settles(3, 1'b1, 1'b0);
    step(60);
    expect_trace('{"build full"}, 3, "settle");
    check(trace.size() == 1 && trace[0].data == 32'd2, "options of the full build");
    check(tmpl_ready[3], "tmpl_ready after the full build");
    trace.delete();

    // Simultaneous open: the SYN slot is rebuilt with the options of the
    // peer's SYN before synack_ready rises, and OPEN clears it again
    command(`MTOE_CMD_INSERT, 6, 0, `MTOE_REFUSE_NONE, "insert for simultaneous open");
    command(`MTOE_CMD_OPEN, 6, 32'h600, `MTOE_REFUSE_NONE, "open for simultaneous open");
    check(!synack_ready[6], "synack_ready before the peer's SYN");
    trace.delete();
    set_state(6, `MTOE_ST_SYN_RECEIVED);
    synrcv_valid   = 1'b1;
    synrcv_session = 6;
    synrcv_ts_ok   = 1'b0;
    synrcv_ws_ok   = 1'b1;
    step();
    synrcv_valid = 1'b0;
    check(!synack_ready[6], "synack_ready before the rebuild");
    step(60);
    expect_trace('{"build syn"}, 6, "SYN-ACK rebuild");
    check(trace.size() == 1 && trace[0].data == 32'd1, "options of the SYN-ACK rebuild");
    check(synack_ready[6], "synack_ready after the rebuild");
    check(!tmpl_ready[6], "tmpl_ready in SYN-RECEIVED");
    trace.delete();
    handshake_settles(6, 1'b0, 1'b1);
    step(60);
    expect_trace('{"build full"}, 6, "settle after simultaneous open");
    check(tmpl_ready[6], "tmpl_ready after simultaneous open");
    set_state(6, `MTOE_ST_CLOSED);
    command(`MTOE_CMD_OPEN, 6, 32'h700, `MTOE_REFUSE_NONE, "reopen");
    check(!synack_ready[6] && !tmpl_ready[6], "OPEN clears synack_ready and tmpl_ready");
    trace.delete();

    // The peer's SYN arrives while our SYN retransmission is still being
    // sent: the rebuild waits for the frame to end
    frame_busy_test[6] = 1'b1;
    set_state(6, `MTOE_ST_SYN_RECEIVED);
    synrcv_valid   = 1'b1;
    synrcv_session = 6;
    synrcv_ts_ok   = 1'b1;
    synrcv_ws_ok   = 1'b0;
    step();
    synrcv_valid = 1'b0;
    step(40);
    check(trace.size() == 0, "SYN slot rebuilt under a frame of the session");
    frame_busy_test[6] = 1'b0;
    step(60);
    expect_trace('{"build syn"}, 6, "SYN-ACK rebuild after the frame");
    check(synack_ready[6], "synack_ready after the delayed rebuild");
    trace.delete();

    // BUILD after an ABORT in SYN-RECEIVED: synack_ready falls before the
    // SYN-slot build is requested
    set_state(6, `MTOE_ST_CLOSED);
    command(`MTOE_CMD_BUILD, 6, 0, `MTOE_REFUSE_NONE, "BUILD after SYN-RECEIVED");
    expect_trace('{"build syn"}, 6, "BUILD after SYN-RECEIVED");
    check(!synack_ready[6], "BUILD clears synack_ready");
    trace.delete();

    // ABORT in SYN-RECEIVED before the SYN-ACK rebuild could start, then
    // OPEN at once. The old connection's rebuild must not follow the new
    // SYN-slot build, or the new SYN carries the old peer's options.
    syn_received_closed(6, 1'b0, 1'b0);
    command_frame_ends(`MTOE_CMD_OPEN, 6, 32'h800, "OPEN after an early ABORT");
    begin
      int syn_builds;
      int after_open;
      syn_builds = 0;
      after_open = 0;
      foreach (trace[i]) begin
        if (trace[i].what == "open") after_open = 1;
        if (trace[i].what == "build syn") begin
          syn_builds++;
          check(after_open == 0, "old SYN-ACK rebuild after the new OPEN");
          check(trace[i].data == 32'd3, "OPEN build without the host's options");
        end
      end
      check(syn_builds == 1, $sformatf("%0d SYN-slot builds for one OPEN", syn_builds));
    end
    check(!synack_ready[6], "synack_ready after OPEN with an old rebuild pending");
    trace.delete();


    // ABORT in SYN-RECEIVED before the SYN-ACK rebuild, then OPEN at once.
    // The close drops the rebuild, the owed RST leaves from the SYN slot
    // that OPEN built, and only then does the new OPEN rewrite the slot.
    syn_received_closed(6, 1'b1, 1'b0);
    rst_owed[6] = 1'b1;
    trace.delete();
    command_frame_ends(`MTOE_CMD_OPEN, 6, 32'h900, "OPEN with a RST owed");
    expect_trace('{"rst", "build syn", "open", "hev 1"}, 6, "OPEN with a RST owed");
    check(trace.size() == 4 && trace[0].data == 32'd0 && trace[1].data == 32'd3,
          "OPEN with a RST owed: slot of the RST and options of the build");
    check(!rst_owed[6] && !synack_ready[6], "OPEN with a RST owed: flags after OPEN");
    trace.delete();

    // A MAC stall holds the frame of the session when the session closes
    // from SYN-RECEIVED with the rebuild still waiting. The rebuild never
    // runs, rst_unbuilt stays low, so a parameter write would be taken at
    // once, and the RST leaves from the SYN slot when the frame ends.
    syn_received_closed(7, 1'b1, 1'b0);
    rst_owed[7] = 1'b1;
    repeat (200) begin
      check(rst_unbuilt == '0 && tmpl_building == '0, "rst_unbuilt with the rebuild dropped");
      step();
    end
    check(trace.size() == 0, "RST or rebuild under the frame of the session");
    frame_busy_test[7] = 1'b0;
    step(RST_CYCLES + 60);
    check(!rst_owed[7] && !synack_ready[7], "RST after the dropped rebuild");
    expect_trace('{"rst"}, 7, "rebuild dropped at the close");
    check(trace.size() == 1 && trace[0].data == 32'd0, "RST after the dropped rebuild: slot");
    trace.delete();

    // A rebuild already running at the close is waited for. rst_unbuilt is
    // high exactly while it runs, and the RST then leaves from the rebuilt
    // slot with the agreed options.
    set_state(7, `MTOE_ST_SYN_RECEIVED);
    synrcv_valid   = 1'b1;
    synrcv_session = 7;
    synrcv_ts_ok   = 1'b1;
    synrcv_ws_ok   = 1'b0;
    step();
    synrcv_valid = 1'b0;
    while (!bld_valid) step();
    set_state(7, `MTOE_ST_CLOSED);
    rst_owed[7] = 1'b1;
    step();
    while (!synack_ready[7]) begin
      check(rst_unbuilt == (32'd1 << 7), "rst_unbuilt low while the rebuild runs");
      foreach (trace[i]) check(trace[i].what != "rst", "RST granted while its slot was rebuilt");
      step();
    end
    check(rst_unbuilt == '0, "rst_unbuilt after the rebuild");
    step(RST_CYCLES + 4);
    check(!rst_owed[7], "RST after a running rebuild not sent");
    expect_trace('{"build syn", "rst"}, 7, "rebuild running at the close");
    check(trace.size() == 2 && trace[0].data == 32'd2 && trace[1].data == 32'd2,
          "rebuild running at the close: options and the slot of the RST");
    trace.delete();

    // The same with BUILD, whose build must also be the last one of the slot
    syn_received_closed(6, 1'b0, 1'b1);
    rst_owed[6] = 1'b1;
    command_frame_ends(`MTOE_CMD_BUILD, 6, 0, "BUILD with a RST owed");
    expect_trace('{"rst", "build syn"}, 6, "BUILD with a RST owed");
    check(trace.size() == 2 && trace[0].data == 32'd0 && trace[1].data == 32'd3,
          "BUILD with a RST owed: slot of the RST and options of the build");
    check(!synack_ready[6], "BUILD with a RST owed: synack_ready after BUILD");
    trace.delete();

    // A peer RST in SYN-RECEIVED before the rebuild owes nothing, and BUILD
    // cancels the rebuild
    syn_received_closed(6, 1'b1, 1'b1);
    command_frame_ends(`MTOE_CMD_BUILD, 6, 0, "BUILD with a rebuild pending");
    expect_trace('{"build syn"}, 6, "BUILD with a rebuild pending");
    check(!synack_ready[6], "BUILD with a rebuild pending: synack_ready after BUILD");
    trace.delete();

    // Handshakes of many sessions settling back to back are all built, one
    // at a time, while a BUILD command shares the port
    for (int s = 10; s < 20; s++) begin
      set_state(s, `MTOE_ST_ESTABLISHED);
      est_valid   = 1'b1;
      est_session = s[SESSION_W-1:0];
      est_ts_ok   = s[0];
      est_ws_ok   = s[1];
      step();
    end
    est_valid = 1'b0;
    command(`MTOE_CMD_BUILD, 25, 0, `MTOE_REFUSE_NONE, "build during settles");
    step(600);
    for (int s = 10; s < 20; s++) begin
      check(tmpl_ready[s], $sformatf("session %0d never built", s));
      set_state(s, `MTOE_ST_CLOSED);
    end
    begin
      int full_builds;
      full_builds = 0;
      foreach (trace[i]) begin
        if (trace[i].what == "build full") begin
          full_builds++;
          check(trace[i].data == {30'd0, trace[i].session[0], trace[i].session[1]}, $sformatf(
                "options of session %0d", trace[i].session));
        end
      end
      check(full_builds == 10, $sformatf("%0d full builds", full_builds));
    end
    trace.delete();

    // A RST owed from the control slot is held back by traffic for a long
    // time. OPEN waits for it without touching the slot.
    command(`MTOE_CMD_INSERT, 12, 0, `MTOE_REFUSE_NONE, "insert with a RST owed");
    trace.delete();
    rst_held[12] = 1'b1;
    rst_owed[12] = 1'b1;
    begin
      longint open_start;
      open_start = cycle;
      fork
        command(`MTOE_CMD_OPEN, 12, 32'hC00, `MTOE_REFUSE_NONE, "OPEN behind a held RST");
        begin
          step(400);
          check(trace.size() == 0, "OPEN behind a held RST: slot rebuilt before the RST");
          check(!rst_unbuilt[12], "rst_unbuilt with the control slot built");
          rst_held[12] = 1'b0;
        end
      join
      check(done_cycle - open_start > 400, "OPEN behind a held RST ended before the RST");
    end
    expect_trace('{"rst", "build syn", "open", "hev 1"}, 12, "OPEN behind a held RST");
    check(trace.size() == 4 && trace[0].data == 32'd1, "OPEN behind a held RST: RST slot");
    trace.delete();


    // A RST owed in SYN-SENT and still waiting when the session closed from
    // there leaves from the SYN slot in CLOSED, and OPEN waits for it too
    command(`MTOE_CMD_INSERT, 21, 0, `MTOE_REFUSE_NONE, "insert with a RST owed in SYN-SENT");
    trace.delete();
    rst_held[21] = 1'b1;
    rst_owed[21] = 1'b1;
    fork
      command(`MTOE_CMD_OPEN, 21, 32'hD00, `MTOE_REFUSE_NONE, "OPEN with a RST owed in SYN-SENT");
      begin
        step(100);
        check(trace.size() == 0, "OPEN with a RST owed in SYN-SENT: slot rebuilt before the RST");
        rst_held[21] = 1'b0;
      end
    join
    expect_trace('{"rst", "build syn", "open", "hev 1"}, 21, "OPEN with a RST owed in SYN-SENT");
    check(trace.size() == 4 && trace[0].data == 32'd0,
          "OPEN with a RST owed in SYN-SENT: RST slot");
    trace.delete();

    // ABORT in ESTABLISHED while the control-slot build waits for the port.
    // The close drops the build, and the RST leaves from the SYN slot at
    // once, also while another session's build runs.
    fork
      command(`MTOE_CMD_BUILD, 25, 0, `MTOE_REFUSE_NONE, "BUILD beside an early ABORT");
      begin
        while (!(bld_valid && bld_session == 25)) step();
        step();
        handshake_settles(22, 1'b1, 1'b1);
        step(2);
        set_state(22, `MTOE_ST_CLOSED);
        rst_owed[22] = 1'b1;
        repeat (RST_CYCLES + 4) begin
          check(!rst_unbuilt[22], "rst_unbuilt with the control-slot build dropped");
          step();
        end
        check(!rst_owed[22], "RST with the control-slot build dropped not sent");
      end
    join
    step(60);
    begin
      int rsts;
      rsts = 0;
      foreach (trace[i]) begin
        check(!(trace[i].what == "build full"), "control slot built after the close");
        if (trace[i].what == "rst") begin
          rsts++;
          check(trace[i].session == 22 && trace[i].data == 32'd0, "RST after an early ABORT: slot");
        end
      end
      check(rsts == 1, $sformatf("%0d RSTs after an early ABORT", rsts));
    end
    check(!tmpl_ready[22], "tmpl_ready after an early ABORT");
    trace.delete();

    // ABORT in ESTABLISHED while the control-slot build runs. The RST waits
    // for it and leaves from the control slot.
    handshake_settles(23, 1'b1, 1'b0);
    while (!bld_valid) step();
    set_state(23, `MTOE_ST_CLOSED);
    rst_owed[23] = 1'b1;
    step();
    while (!tmpl_ready[23]) begin
      check(rst_unbuilt == (32'd1 << 23), "rst_unbuilt low while the control slot is built");
      step();
    end
    step(RST_CYCLES + 4);
    expect_trace('{"build full", "rst"}, 23, "ABORT during the control-slot build");
    check(trace.size() == 2 && trace[1].data == 32'd1, "RST after the control-slot build: slot");
    check(!rst_owed[23] && rst_unbuilt == '0, "RST after the control-slot build not sent");
    trace.delete();

    // DELETE keeps the lookup entry until the closed connection's RST has
    // left, so a SYN on its 4-tuple from another session cannot overtake it
    command(`MTOE_CMD_INSERT, 24, 0, `MTOE_REFUSE_NONE, "insert before DELETE with a RST owed");
    trace.delete();
    rst_held[24] = 1'b1;
    rst_owed[24] = 1'b1;
    begin
      longint rst_end;
      fork
        command(`MTOE_CMD_DELETE, 24, 0, `MTOE_REFUSE_NONE, "DELETE with a RST owed");
        begin
          step(300);
          check(trace.size() == 0, "DELETE with a RST owed: entry removed before the RST");
          rst_held[24] = 1'b0;
          while (rst_owed[24]) step();
          rst_end = cycle;
        end
      join
      check(done_cycle > rst_end, "DELETE with a RST owed ended before the RST");
    end
    expect_trace('{"rst", "delete"}, 24, "DELETE with a RST owed");
    command(`MTOE_CMD_OPEN, 24, 0, `MTOE_REFUSE_NO_KEY, "OPEN after DELETE with a RST owed");

    // DELETE of a session that is not CLOSED is refused without a lookup
    // request
    trace.delete();
    set_state(24, `MTOE_ST_ESTABLISHED);
    command(`MTOE_CMD_DELETE, 24, 0, `MTOE_REFUSE_STATE, "DELETE not closed");
    check(trace.size() == 0, "DELETE not closed reached the lookup");
    set_state(24, `MTOE_ST_CLOSED);
    trace.delete();

    set_state(25, `MTOE_ST_SYN_SENT);
    command(`MTOE_CMD_BUILD, 25, 0, `MTOE_REFUSE_STATE, "build not closed");
    set_state(25, `MTOE_ST_CLOSED);

    // CLOSE waits for the order in flight on its session only
    spec_busy = 1'b1;
    spec_busy_session = 3;
    fork
      command(`MTOE_CMD_CLOSE, 3, 0, `MTOE_REFUSE_NONE, "close");
      begin
        step(4);
        check(conn_closing[3], "conn_closing not set");
        step(30);
        check(trace.size() == 0, "CLOSE sent while an order was in flight");
        spec_busy_session = 7;
        step(20);
        spec_busy = 1'b0;
      end
    join
    expect_trace('{"hev 2"}, 3, "close");
    trace.delete();
    check(conn_closing[3], "conn_closing cleared early");
    set_state(3, `MTOE_ST_CLOSED);
    step(2);
    check(!conn_closing[3], "conn_closing kept after CLOSED");

    // A CLOSE refused by the engine releases conn_closing
    set_state(11, `MTOE_ST_SYN_SENT);
    engine_refuse = `MTOE_REFUSE_STATE;
    command(`MTOE_CMD_CLOSE, 11, 0, `MTOE_REFUSE_STATE, "close refused");
    engine_refuse = 0;
    step(2);
    check(!conn_closing[11], "conn_closing kept after a refused CLOSE");
    set_state(11, `MTOE_ST_CLOSED);
    trace.delete();

    // READBACK ends with the snapshot and the page count
    buf_pages_used[5*CNT_W+:CNT_W] = 7'd33;
    command(`MTOE_CMD_READBACK, 5, 0, `MTOE_REFUSE_NONE, "readback");
    check(saw_rb && saw_pages == 7'd33, "rb_valid or rb_pages with the end of READBACK");
    trace.delete();

    // Engine refusals end the command and raise the exception
    engine_refuse = `MTOE_REFUSE_STATE;
    refused_seen  = 0;
    command(`MTOE_CMD_WINDOW, 6, 32'd9000, `MTOE_REFUSE_STATE, "window refused");
    step(3);
    check(
        refused_seen && refused_record[47:32] == {8'd0, 4'd7, 4'd1}
          && refused_record[31:0] == 32'd9000,
        "record of an engine refusal");
    engine_refuse = 0;
    command(`MTOE_CMD_ABORT, 6, 0, `MTOE_REFUSE_NONE, "abort");
    expect_trace('{"hev 5", "hev 3"}, 6, "window and abort");
    trace.delete();

    // DELETE goes to the lookup, and then OPEN has no key again
    command(`MTOE_CMD_DELETE, 3, 0, `MTOE_REFUSE_NONE, "delete");
    command(`MTOE_CMD_OPEN, 3, 0, `MTOE_REFUSE_NO_KEY, "open after delete");
    trace.delete();

    // Exception stream: sparse records are never dropped
    priority_check = 1;
    for (int n = 0; n < 2000; n++) begin
      exc_tcp_valid  = ($urandom % 4) == 0;
      exc_tcp_data   = {8'd1, 8'(n), 15'd0, 1'b0, 32'(n)};
      exc_spec_valid = ($urandom % 4) == 0;
      exc_spec_data  = {8'd4, 8'(n), 15'd0, 1'b1, 32'(n)};
      m_exc_tready   = ($urandom % 4) != 0;
      step();
    end
    exc_tcp_valid  = 1'b0;
    exc_spec_valid = 1'b0;
    m_exc_tready   = 1'b1;
    step(40);
    check(exc_dropped == 0, $sformatf("%0d records dropped with the stream flowing", exc_dropped));
    check(out_count == sent_count, $sformatf("%0d records out of %0d", out_count, sent_count));
    priority_check = 0;

    // Host stalls: the stream fills, later records are dropped and counted.
    // Exactly EXC_CAPACITY records wait for the host.
    m_exc_tready = 1'b0;
    stall_base = out_count;
    for (int n = 0; n < 200; n++) begin
      exc_tcp_valid  = ($urandom % 2) == 0;
      exc_tcp_data   = {8'd1, 8'(n), 15'd0, 1'b0, 32'(n + 5000)};
      exc_spec_valid = ($urandom % 2) == 0;
      exc_spec_data  = {8'd4, 8'(n), 15'd0, 1'b1, 32'(n + 5000)};
      step();
    end
    exc_tcp_valid  = 1'b0;
    exc_spec_valid = 1'b0;
    m_exc_tready   = 1'b1;
    step(EXC_CAPACITY + 20);
    check(exc_dropped > 0, "nothing dropped while the host stalled");
    check(out_count + exc_dropped == sent_count, $sformatf(
          "%0d out and %0d dropped of %0d", out_count, exc_dropped, sent_count));
    check(out_count - stall_base == EXC_CAPACITY, $sformatf(
          "%0d records kept through the stall, expected %0d", out_count - stall_base, EXC_CAPACITY
          ));

    // A reset empties the queue: records held by a stalled host never come out
    m_exc_tready = 1'b0;
    for (int n = 0; n < 60; n++) begin
      exc_tcp_valid  = 1'b1;
      exc_tcp_data   = {8'd1, 8'(n), 15'd0, 1'b0, 32'(n + 9000)};
      exc_spec_valid = n % 3 == 0;
      exc_spec_data  = {8'd4, 8'(n), 15'd0, 1'b1, 32'(n + 9000)};
      step();
    end
    exc_tcp_valid = 1'b0;
    exc_spec_valid = 1'b0;
    stall_base = out_count;
    rst = 1'b1;
    step(2);
    rst = 1'b0;
    m_exc_tready = 1'b1;
    step(40);
    check(out_count == stall_base && exc_dropped == 0, $sformatf(
          "%0d records out and %0d dropped after a reset", out_count - stall_base, exc_dropped));

    // Reset in the middle of an OPEN, with templates ready and a close
    // pending; a command in the first cycle after reset is taken
    command(`MTOE_CMD_INSERT, 8, 0, `MTOE_REFUSE_NONE, "insert before reset");
    set_state(9, `MTOE_ST_ESTABLISHED);
    command(`MTOE_CMD_CLOSE, 9, 0, `MTOE_REFUSE_NONE, "close before reset");
    cmd_valid = 1'b1;
    cmd_op = `MTOE_CMD_OPEN;
    cmd_session = 8;
    step();
    cmd_valid = 1'b0;
    step(3);
    rst = 1'b1;
    step(2);
    check(!cmd_ready && !bld_valid && !hev_valid && !m_exc_tvalid, "requests during reset");
    step(40);
    check(tmpl_ready == '0 && conn_closing == '0, "session flags survive reset");
    set_state(9, `MTOE_ST_CLOSED);
    trace.delete();
    rst = 1'b0;
    @(posedge clk);
    check(cmd_ready, "not ready in the first cycle after reset");
    step();
    command(`MTOE_CMD_OPEN, 8, 0, `MTOE_REFUSE_NO_KEY, "lookup entries forgotten by reset");
    command(`MTOE_CMD_INSERT, 8, 0, `MTOE_REFUSE_NONE, "insert after reset");
    command(`MTOE_CMD_OPEN, 8, 32'h55, `MTOE_REFUSE_NONE, "open after reset");
    expect_trace('{"insert", "build syn", "open", "hev 1"}, 8, "after reset");

    // A reset of exactly one cycle with session 8 ESTABLISHED and built. The
    // published state shows CLOSED from the first cycle after it.
    handshake_settles(8, 1'b1, 1'b1);
    step(60);
    check(tmpl_ready[8], "tmpl_ready before the one-cycle reset");
    trace.delete();
    rst = 1'b1;
    step();
    rst = 1'b0;
    set_state(8, `MTOE_ST_CLOSED);
    step();
    check(tmpl_ready == '0 && conn_closing == '0, "session flags after a one-cycle reset");
    step(20);
    check(trace.size() == 0, "requests after a one-cycle reset");
    command(`MTOE_CMD_INSERT, 8, 0, `MTOE_REFUSE_NONE, "insert after a one-cycle reset");
    command(`MTOE_CMD_OPEN, 8, 32'h66, `MTOE_REFUSE_NONE, "open after a one-cycle reset");
    expect_trace('{"insert", "build syn", "open", "hev 1"}, 8, "after a one-cycle reset");

    step(10);
    if (errors == 0) begin
      $display("PASS conn_mgr: %0d checks", checks);
    end else begin
      $display("FAIL conn_mgr: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
