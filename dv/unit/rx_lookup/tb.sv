// Session lookup unit test against a table model
`include "mtoe_defs.vh"

module tb;

  localparam int SESSIONS = `MTOE_SESSIONS;
  localparam int SESSION_W = 5;
  localparam int CYCLES = 200000;
  localparam int WATCHDOG = CYCLES + 1000;
  localparam int SEED = 11;
  localparam logic [5:0] PRM_LOCAL_IP = 6'(((`MTOE_REG_LOCAL_IP) - (`MTOE_REG_SESSION)) >> 2);
  localparam logic [5:0] PRM_PEER_IP = 6'(((`MTOE_REG_PEER_IP) - (`MTOE_REG_SESSION)) >> 2);
  localparam logic [5:0] PRM_PORTS = 6'(((`MTOE_REG_PORTS) - (`MTOE_REG_SESSION)) >> 2);

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic prm_valid = 1'b0;
  logic [SESSION_W-1:0] prm_session = '0;
  logic [`MTOE_PRM_ADDR_W-1:0] prm_addr = '0;
  logic [31:0] prm_data = '0;
  logic lk_cmd_valid = 1'b0;
  logic lk_cmd_insert = 1'b0;
  logic [SESSION_W-1:0] lk_cmd_session = '0;
  logic lk_cmd_done;
  logic [`MTOE_REFUSE_W-1:0] lk_cmd_refuse;
  logic [SESSIONS*`MTOE_STATE_W-1:0] tcp_state = '0;
  logic lk_req_valid = 1'b0;
  logic [`MTOE_IP_W-1:0] lk_req_peer_ip = '0;
  logic [`MTOE_IP_W-1:0] lk_req_local_ip = '0;
  logic [`MTOE_PORT_W-1:0] lk_req_peer_port = '0;
  logic [`MTOE_PORT_W-1:0] lk_req_local_port = '0;
  logic lk_res_valid;
  logic lk_res_hit;
  logic [SESSION_W-1:0] lk_res_session;

  mtoe_rx_lookup #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .prm_valid        (prm_valid),
      .prm_session      (prm_session),
      .prm_addr         (prm_addr),
      .prm_data         (prm_data),
      .lk_cmd_valid     (lk_cmd_valid),
      .lk_cmd_insert    (lk_cmd_insert),
      .lk_cmd_session   (lk_cmd_session),
      .lk_cmd_done      (lk_cmd_done),
      .lk_cmd_refuse    (lk_cmd_refuse),
      .tcp_state        (tcp_state),
      .lk_req_valid     (lk_req_valid),
      .lk_req_peer_ip   (lk_req_peer_ip),
      .lk_req_local_ip  (lk_req_local_ip),
      .lk_req_peer_port (lk_req_peer_port),
      .lk_req_local_port(lk_req_local_port),
      .lk_res_valid     (lk_res_valid),
      .lk_res_hit       (lk_res_hit),
      .lk_res_session   (lk_res_session)
  );

  // Small value pools so that keys collide often
  logic [31:0] ip_pool[4] = '{
      32'h0A000001,
      32'h0A000002,
      32'hC0A80107,
      32'h0A000001 ^ 32'h80000000
  };
  logic [15:0] port_pool[4] = '{16'd5001, 16'd40000, 16'd40001, 16'd443};

  // Model
  typedef logic [95:0] key_t;
  key_t model_key[SESSIONS];
  bit model_valid[SESSIONS];
  logic [31:0] staged_local_ip;
  logic [31:0] staged_peer_ip;
  logic [31:0] staged_ports;

  function automatic key_t staged_key();
    return {staged_peer_ip, staged_local_ip, staged_ports[15:0], staged_ports[31:16]};
  endfunction

  int errors = 0;
  int checks = 0;
  int cycle = 0;
  int hits = 0;
  int refusals[8];
  bit finished = 1'b0;

  task automatic expect_eq(string what, longint got, longint want);
    checks++;
    if (got != want) begin
      errors++;
      if (errors <= 20)
        $display("ERROR cycle %0d: %s got 0x%0h want 0x%0h", cycle, what, got, want);
    end
  endtask

  // Expected answers for the next cycle
  bit res_due = 1'b0;
  bit res_hit;
  int res_session;
  bit done_due = 1'b0;
  int done_refuse;

  // Directed steps queued by the stimulus, checked like random ones
  bit force_same_cycle = 1'b0;

  always @(posedge clk) begin
    key_t request;
    int   match_count;
    int   refuse;
    int   s;
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog");
      $display("FAIL");
      $finish;
    end
    if (rst) begin
      for (int i = 0; i < SESSIONS; i++) model_valid[i] = 1'b0;
      staged_local_ip = '0;
      staged_peer_ip = '0;
      staged_ports = '0;
      res_due = 1'b0;
      done_due = 1'b0;
    end else begin
      // Answers from last cycle
      expect_eq("lk_res_valid", lk_res_valid, res_due);
      if (res_due) begin
        expect_eq("lk_res_hit", lk_res_hit, res_hit);
        if (res_hit) expect_eq("lk_res_session", lk_res_session, res_session);
      end
      expect_eq("lk_cmd_done", lk_cmd_done, done_due);
      if (done_due) expect_eq("lk_cmd_refuse", lk_cmd_refuse, done_refuse);

      // Lookup against the table as it stands before this cycle's command
      res_due = lk_req_valid;
      if (lk_req_valid) begin
        request = {lk_req_peer_ip, lk_req_local_ip, lk_req_peer_port, lk_req_local_port};
        match_count = 0;
        res_hit = 1'b0;
        for (int i = 0; i < SESSIONS; i++) begin
          if (model_valid[i] && model_key[i] == request) begin
            match_count++;
            res_hit = 1'b1;
            res_session = i;
          end
        end
        if (match_count > 1) begin
          errors++;
          $display("ERROR model holds a duplicate key");
        end
        if (res_hit) hits++;
      end

      // Command
      done_due = lk_cmd_valid;
      if (lk_cmd_valid) begin
        s = lk_cmd_session;
        refuse = `MTOE_REFUSE_NONE;
        if (lk_cmd_insert) begin
          for (int i = 0; i < SESSIONS; i++)
          if (model_valid[i] && model_key[i] == staged_key()) refuse = `MTOE_REFUSE_DUPLICATE;
          if (refuse == `MTOE_REFUSE_NONE && model_valid[s]) refuse = `MTOE_REFUSE_STATE;
          if (refuse == `MTOE_REFUSE_NONE) begin
            model_valid[s] = 1'b1;
            model_key[s]   = staged_key();
          end
        end else begin
          if (tcp_state[s*`MTOE_STATE_W+:`MTOE_STATE_W] != `MTOE_ST_CLOSED)
            refuse = `MTOE_REFUSE_STATE;
          else model_valid[s] = 1'b0;
        end
        done_refuse = refuse;
        refusals[refuse]++;
      end

      // Parameter write lands after this cycle's command
      if (prm_valid) begin
        if (prm_addr == PRM_LOCAL_IP) staged_local_ip = prm_data;
        if (prm_addr == PRM_PEER_IP) staged_peer_ip = prm_data;
        if (prm_addr == PRM_PORTS) staged_ports = prm_data;
      end
    end
  end

  task automatic stage_key(logic [31:0] peer_ip, logic [31:0] local_ip, logic [15:0] peer_port,
                           logic [15:0] local_port);
    @(negedge clk);
    prm_valid = 1'b1;
    prm_addr  = PRM_PEER_IP;
    prm_data  = peer_ip;
    @(negedge clk);
    prm_addr = PRM_LOCAL_IP;
    prm_data = local_ip;
    @(negedge clk);
    prm_addr = PRM_PORTS;
    prm_data = {local_port, peer_port};
    @(negedge clk);
    prm_valid = 1'b0;
  endtask

  task automatic command(bit insert, int session);
    lk_cmd_valid   = 1'b1;
    lk_cmd_insert  = insert;
    lk_cmd_session = SESSION_W'(session);
  endtask

  task automatic lookup(logic [31:0] peer_ip, logic [31:0] local_ip, logic [15:0] peer_port,
                        logic [15:0] local_port);
    lk_req_valid = 1'b1;
    lk_req_peer_ip = peer_ip;
    lk_req_local_ip = local_ip;
    lk_req_peer_port = peer_port;
    lk_req_local_port = local_port;
  endtask

  task automatic idle();
    @(negedge clk);
    lk_cmd_valid = 1'b0;
    lk_req_valid = 1'b0;
    prm_valid = 1'b0;
  endtask

  initial begin
    void'($urandom(SEED));
    repeat (4) @(negedge clk);
    rst = 1'b0;

    // Insert with a lookup of the same key in the same cycle: old table, miss
    stage_key(32'h0A000002, 32'h0A000001, 16'd5001, 16'd40000);
    command(1'b1, 3);
    lookup(32'h0A000002, 32'h0A000001, 16'd5001, 16'd40000);
    idle();
    lookup(32'h0A000002, 32'h0A000001, 16'd5001, 16'd40000);
    idle();
    idle();

    // Same key for another session is a duplicate, and session 3 is taken
    command(1'b1, 4);
    idle();
    stage_key(32'h0A000002, 32'h0A000001, 16'd5002, 16'd40000);
    command(1'b1, 3);
    idle();
    idle();

    // Delete refused while not CLOSED, then a lookup in the delete cycle hits
    tcp_state[3*`MTOE_STATE_W+:`MTOE_STATE_W] = `MTOE_ST_ESTABLISHED;
    command(1'b0, 3);
    idle();
    tcp_state[3*`MTOE_STATE_W+:`MTOE_STATE_W] = `MTOE_ST_CLOSED;
    command(1'b0, 3);
    lookup(32'h0A000002, 32'h0A000001, 16'd5001, 16'd40000);
    idle();
    lookup(32'h0A000002, 32'h0A000001, 16'd5001, 16'd40000);
    idle();
    idle();

    // Random traffic, with a reset in the middle
    for (int c = 0; c < CYCLES; c++) begin
      @(negedge clk);
      // A one-cycle reset under a request and a command, which the
      // requesters' flops still hold in the reset cycle
      if (c == CYCLES / 4) begin
        rst = 1'b1;
        lk_cmd_valid = 1'b1;
        lk_req_valid = 1'b1;
        @(negedge clk);
        rst = 1'b0;
        lk_cmd_valid = 1'b0;
        lk_req_valid = 1'b0;
        @(negedge clk);
      end
      if (c == CYCLES / 2) begin
        rst = 1'b1;
        lk_cmd_valid = 1'b0;
        lk_req_valid = 1'b0;
        prm_valid = 1'b0;
        repeat (2) @(negedge clk);
        rst = 1'b0;
      end
      if (c % 64 == 0) begin
        for (int i = 0; i < SESSIONS; i++)
        tcp_state[i*`MTOE_STATE_W+:`MTOE_STATE_W] = ($urandom % 3 == 0) ?
              `MTOE_STATE_W'($urandom % 10) : `MTOE_ST_CLOSED;
      end
      prm_valid   = ($urandom % 3 == 0);
      prm_session = SESSION_W'($urandom);
      case ($urandom % 4)
        0: prm_addr = PRM_LOCAL_IP;
        1: prm_addr = PRM_PEER_IP;
        2: prm_addr = PRM_PORTS;
        default: prm_addr = `MTOE_PRM_ADDR_W'($urandom);
      endcase
      prm_data = (prm_addr == PRM_PORTS) ? {port_pool[$urandom%4], port_pool[$urandom%4]} :
          ip_pool[$urandom%4];
      lk_cmd_valid = ($urandom % 4 == 0);
      lk_cmd_insert = ($urandom % 3 != 0);
      lk_cmd_session = SESSION_W'($urandom);
      lk_req_valid = ($urandom % 2 == 0);
      lk_req_peer_ip = ip_pool[$urandom%4];
      lk_req_local_ip = ip_pool[$urandom%4];
      lk_req_peer_port = port_pool[$urandom%4];
      lk_req_local_port = port_pool[$urandom%4];
    end
    idle();
    idle();
    @(negedge clk);
    $display("%0d checks, %0d hits, refused: none %0d state %0d duplicate %0d, %0d errors", checks,
             hits, refusals[0], refusals[1], refusals[2], errors);
    if (errors == 0 && hits > 1000 && refusals[1] > 100 && refusals[2] > 100 && refusals[0] > 100)
      $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
