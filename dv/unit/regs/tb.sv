// Register file and counter test over AXI4-Lite with random handshake timing
`include "mtoe_defs.vh"

module tb;

  localparam SESSIONS = 32;
  localparam SESSION_W = 5;
  localparam PAGES = 1000;
  localparam PAGE_W = 10;
  localparam CNT_W = `MTOE_PAGE_CNT_W;
  localparam int RANDOM_OPS = 3000;
  localparam longint WATCHDOG = 400_000;
  localparam int SEED = 7001;

  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  // Host side
  logic [11:0] awaddr = '0;
  logic awvalid = 1'b0;
  wire awready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic wvalid = 1'b0;
  wire wready;
  wire [1:0] bresp;
  wire bvalid;
  logic bready = 1'b0;
  logic [11:0] araddr = '0;
  logic arvalid = 1'b0;
  wire arready;
  wire [31:0] rdata;
  wire [1:0] rresp;
  wire rvalid;
  logic rready = 1'b0;

  wire [47:0] cfg_mac_addr;
  wire cfg_vlan_en;
  wire [11:0] cfg_vlan_vid;
  wire [15:0] cfg_tick_div;
  wire [15:0] cfg_ts_div;
  wire [31:0] cfg_rto_min;
  wire [31:0] cfg_rto_max;
  wire [31:0] cfg_rto_init;
  wire [31:0] cfg_delack;
  wire [31:0] cfg_keepalive;
  wire [31:0] cfg_time_wait;
  wire [7:0] cfg_retry_limit;
  wire [15:0] cfg_chack_limit;

  wire prm_valid;
  wire prm_ready;
  wire [SESSION_W-1:0] prm_session;
  wire [`MTOE_PRM_ADDR_W-1:0] prm_addr;
  wire [31:0] prm_data;

  wire cmd_valid;
  logic cmd_ready = 1'b0;
  wire [3:0] cmd_op;
  wire [SESSION_W-1:0] cmd_session;
  wire [31:0] cmd_data;
  logic cmd_done = 1'b0;
  logic [3:0] cmd_refuse = '0;
  logic rb_valid = 1'b0;
  logic [3:0] rb_state = '0;
  logic [31:0] rb_snd_una = '0;
  logic [31:0] rb_snd_nxt = '0;
  logic [31:0] rb_rcv_nxt = '0;
  logic [31:0] rb_snd_wnd = '0;
  logic [31:0] rb_ts_recent = '0;
  logic [31:0] rb_peer = '0;
  logic [CNT_W-1:0] rb_pages = '0;

  wire stat_rd_en;
  wire [11:0] stat_rd_addr;
  wire [31:0] stat_rd_data;
  logic [PAGE_W:0] buf_free_pages = 11'd1000;
  logic [31:0] exc_dropped = 32'd17;

  logic st_rx_valid = 1'b0;
  logic [4:0] st_rx_reason = '0;
  logic st_tcp_valid = 1'b0;
  logic [4:0] st_tcp_reason = '0;
  logic st_deliver_valid = 1'b0;
  logic txs_valid = 1'b0;
  logic [3:0] txs_kind = '0;
  logic m_result_valid = 1'b0;
  logic [2:0] m_result_code = '0;

  mtoe_regs #(
      .SESSIONS (SESSIONS),
      .SESSION_W(SESSION_W),
      .PAGES    (PAGES),
      .PAGE_W   (PAGE_W)
  ) u_dut (
      .clk            (clk),
      .rst            (rst),
      .s_axil_awaddr  (awaddr),
      .s_axil_awvalid (awvalid),
      .s_axil_awready (awready),
      .s_axil_wdata   (wdata),
      .s_axil_wstrb   (wstrb),
      .s_axil_wvalid  (wvalid),
      .s_axil_wready  (wready),
      .s_axil_bresp   (bresp),
      .s_axil_bvalid  (bvalid),
      .s_axil_bready  (bready),
      .s_axil_araddr  (araddr),
      .s_axil_arvalid (arvalid),
      .s_axil_arready (arready),
      .s_axil_rdata   (rdata),
      .s_axil_rresp   (rresp),
      .s_axil_rvalid  (rvalid),
      .s_axil_rready  (rready),
      .cfg_mac_addr   (cfg_mac_addr),
      .cfg_vlan_en    (cfg_vlan_en),
      .cfg_vlan_vid   (cfg_vlan_vid),
      .cfg_tick_div   (cfg_tick_div),
      .cfg_ts_div     (cfg_ts_div),
      .cfg_rto_min    (cfg_rto_min),
      .cfg_rto_max    (cfg_rto_max),
      .cfg_rto_init   (cfg_rto_init),
      .cfg_delack     (cfg_delack),
      .cfg_keepalive  (cfg_keepalive),
      .cfg_time_wait  (cfg_time_wait),
      .cfg_retry_limit(cfg_retry_limit),
      .cfg_chack_limit(cfg_chack_limit),
      .prm_valid      (prm_valid),
      .prm_ready      (prm_ready),
      .prm_session    (prm_session),
      .prm_addr       (prm_addr),
      .prm_data       (prm_data),
      .cmd_valid      (cmd_valid),
      .cmd_ready      (cmd_ready),
      .cmd_op         (cmd_op),
      .cmd_session    (cmd_session),
      .cmd_data       (cmd_data),
      .cmd_done       (cmd_done),
      .cmd_refuse     (cmd_refuse),
      .rb_valid       (rb_valid),
      .rb_state       (rb_state),
      .rb_snd_una     (rb_snd_una),
      .rb_snd_nxt     (rb_snd_nxt),
      .rb_rcv_nxt     (rb_rcv_nxt),
      .rb_snd_wnd     (rb_snd_wnd),
      .rb_ts_recent   (rb_ts_recent),
      .rb_peer        (rb_peer),
      .rb_pages       (rb_pages),
      .stat_rd_en     (stat_rd_en),
      .stat_rd_addr   (stat_rd_addr),
      .stat_rd_data   (stat_rd_data),
      .buf_free_pages (buf_free_pages),
      .exc_dropped    (exc_dropped)
  );

  mtoe_stats u_stats (
      .clk             (clk),
      .rst             (rst),
      .st_rx_valid     (st_rx_valid),
      .st_rx_reason    (st_rx_reason),
      .st_tcp_valid    (st_tcp_valid),
      .st_tcp_reason   (st_tcp_reason),
      .st_deliver_valid(st_deliver_valid),
      .txs_valid       (txs_valid),
      .txs_kind        (txs_kind),
      .m_result_valid  (m_result_valid),
      .m_result_code   (m_result_code),
      .stat_rd_en      (stat_rd_en),
      .stat_rd_addr    (stat_rd_addr),
      .stat_rd_data    (stat_rd_data)
  );

  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Cycle of the last write taken and of the last rise of bvalid
  longint take_cycle = 0;
  longint b_rise_cycle = 0;
  logic   bvalid_before = 1'b0;

  always @(posedge clk) begin
    if (awvalid && awready) take_cycle <= cycle;
    if (bvalid && !bvalid_before) b_rise_cycle <= cycle;
    bvalid_before <= bvalid;
  end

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

  // Register model
  typedef enum {
    RO,
    RW,
    WO
  } access_t;

  typedef struct {
    logic [11:0] addr;
    access_t access;
    logic [31:0] mask;
    logic [31:0] reset;
  } reg_t;

  reg_t regs[$];
  logic [31:0] model[logic [11:0]];

  function automatic void add(input logic [11:0] addr, input access_t access,
                              input logic [31:0] mask, input logic [31:0] reset);
    regs.push_back('{addr, access, mask, reset});
  endfunction

  function automatic int find(input logic [11:0] addr);
    foreach (regs[i]) if (regs[i].addr == addr) return i;
    return -1;
  endfunction

  function automatic void model_reset();
    foreach (regs[i]) model[regs[i].addr] = regs[i].reset;
  endfunction

  function automatic bit is_counter(input logic [11:0] addr);
    if (addr >= 12'h404 && addr <= 12'h45C) return 1;
    if (addr >= 12'h480 && addr <= 12'h490) return 1;
    if (addr >= 12'h4C0 && addr <= 12'h4EC) return 1;
    if (addr >= 12'h500 && addr <= 12'h518) return 1;
    return 0;
  endfunction

  function automatic bit mapped(input logic [11:0] addr);
    return (find(addr) >= 0 || is_counter(addr)) && addr[1:0] == 2'b00;
  endfunction

  // Handshake timing knobs
  int ready_odds = 2;
  int valid_gap = 3;

  // Write with AW and W raised at random times and B taken after a delay
  task automatic axi_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    int aw_delay;
    int w_delay;
    int t;
    aw_delay = $urandom % (valid_gap + 1);
    w_delay = $urandom % (valid_gap + 1);
    t = 0;
    while (1) begin
      bit taken;
      if (t >= aw_delay) begin
        awvalid = 1'b1;
        awaddr  = addr;
      end
      if (t >= w_delay) begin
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strb;
      end
      @(posedge clk);
      taken = awvalid && awready;
      if (taken) check(wvalid && wready, "AW taken without W");
      step();
      if (taken) break;
      if (++t > 1000) begin
        fail("write never taken");
        break;
      end
    end
    awvalid = 1'b0;
    wvalid = 1'b0;
    awaddr = $urandom;
    wdata = $urandom;
    t = 0;
    while (1) begin
      bready = ($urandom % ready_odds) == 0;
      @(posedge clk);
      if (bvalid && bready) begin
        resp = bresp;
        step();
        break;
      end
      step();
      t++;
      if (t > 1000) begin
        fail("no write response");
        break;
      end
    end
    bready = 1'b0;
  endtask

  // Read, checking the answer comes one or two cycles after AR
  task automatic axi_read(input logic [11:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    int t;
    longint taken;
    step($urandom % (valid_gap + 1));
    arvalid = 1'b1;
    araddr = addr;
    t = 0;
    while (1) begin
      @(posedge clk);
      if (arready) begin
        taken = cycle;
        step();
        break;
      end
      step();
      if (++t > 1000) begin
        fail("read never taken");
        break;
      end
    end
    arvalid = 1'b0;
    araddr = $urandom;
    t = 0;
    while (1) begin
      rready = ($urandom % ready_odds) == 0;
      @(posedge clk);
      if (rvalid && t == 0) begin
        check(cycle - taken <= 2, $sformatf(
              "read of %h answered after %0d cycles", addr, cycle - taken));
      end
      if (rvalid && rready) begin
        data = rdata;
        resp = rresp;
        step();
        break;
      end
      if (rvalid) t++;
      step();
      if (cycle - taken > 1000) begin
        fail("no read response");
        break;
      end
    end
    rready = 1'b0;
  endtask

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] value,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) result[b*8+:8] = strb[b] ? value[b*8+:8] : old_value[b*8+:8];
    return result;
  endfunction

  // Parameter bus monitor
  typedef struct {
    int session;
    int addr;
    logic [31:0] data;
  } prm_t;

  prm_t prm_seen[$];
  int prm_stalls = 0;

  always @(posedge clk) begin
    if (!rst && prm_valid && prm_ready) prm_seen.push_back('{prm_session, prm_addr, prm_data});
    if (!rst && prm_valid && !prm_ready) prm_stalls++;
  end

  // Parameter bus consumer: the template unit takes every write at once
  // unless it holds writes for an owed RST, so this model stalls at random,
  // as a queue of PRM_QUEUE entries with one drained once in prm_drain_odds
  // cycles, to exercise the hold in mtoe_regs
  localparam int PRM_QUEUE = 16;
  int prm_queue_count = 0;
  int prm_drain_odds = 1;
  bit prm_hold = 0;

  assign prm_ready = !prm_hold && prm_queue_count < PRM_QUEUE;

  always @(posedge clk) begin
    if (rst) begin
      prm_queue_count <= 0;
    end else begin
      prm_queue_count <= prm_queue_count + int'(prm_valid && prm_ready)
          - int'(prm_queue_count > 0 && ($urandom % prm_drain_odds) == 0);
    end
  end

  // Connection manager model: takes a command after a random delay and ends
  // it later with the refusal code the test asked for
  typedef struct {
    int op;
    int session;
    logic [31:0] data;
  } cmd_t;

  cmd_t cmd_seen[$];
  int cmd_finish_refuse = 0;
  int cmd_hold = 0;
  bit cmd_readback = 0;

  initial begin
    forever begin
      step();
      if (rst) begin
        cmd_ready = 1'b0;
        continue;
      end
      if (cmd_valid) begin
        step($urandom % 4);
        cmd_ready = 1'b1;
        @(posedge clk);
        cmd_seen.push_back('{cmd_op, cmd_session, cmd_data});
        step();
        cmd_ready = 1'b0;
        step(cmd_hold);
        cmd_done   = 1'b1;
        cmd_refuse = cmd_finish_refuse[3:0];
        rb_valid   = cmd_readback;
        step();
        cmd_done = 1'b0;
        rb_valid = 1'b0;
      end
    end
  end

  // Counter events and their model
  longint drop_count[24];
  longint kind_count[12];
  longint result_count[8];
  longint rx_frames;
  longint tx_frames;
  longint delivered;
  bit count_on = 0;

  // One cycle of chosen events while random traffic is off, -1 for none
  int shot_rx = -1;
  int shot_tcp = -1;
  int shot_kind = -1;
  int shot_result = -1;
  bit shot_deliver = 0;
  bit shot_pending = 0;

  initial begin
    forever begin
      step();
      st_rx_valid = 1'b0;
      st_tcp_valid = 1'b0;
      st_deliver_valid = 1'b0;
      txs_valid = 1'b0;
      m_result_valid = 1'b0;
      if (shot_pending && !count_on && !rst) begin
        st_rx_valid = shot_rx >= 0;
        st_rx_reason = 5'(shot_rx);
        st_tcp_valid = shot_tcp >= 0;
        st_tcp_reason = 5'(shot_tcp);
        txs_valid = shot_kind >= 0;
        txs_kind = 4'(shot_kind);
        m_result_valid = shot_result >= 0;
        m_result_code = 3'(shot_result);
        st_deliver_valid = shot_deliver;
        shot_pending = 0;
      end
      if (count_on && !rst) begin
        if ($urandom % 3 == 0) begin
          st_rx_valid  = 1'b1;
          st_rx_reason = $urandom % 16;
        end
        if ($urandom % 4 == 0) begin
          st_tcp_valid  = 1'b1;
          st_tcp_reason = ($urandom % 2) ? 5'(16 + $urandom % 8) : 5'($urandom % 16);
        end
        st_deliver_valid = $urandom % 5 == 0;
        if ($urandom % 3 == 0) begin
          txs_valid = 1'b1;
          txs_kind  = $urandom % 12;
        end
        if ($urandom % 6 == 0) begin
          m_result_valid = 1'b1;
          m_result_code  = $urandom % 7;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      foreach (drop_count[i]) drop_count[i] <= 0;
      foreach (kind_count[i]) kind_count[i] <= 0;
      foreach (result_count[i]) result_count[i] <= 0;
      rx_frames <= 0;
      tx_frames <= 0;
      delivered <= 0;
    end else begin
      if (st_rx_valid && st_rx_reason == 0) rx_frames <= rx_frames + 1;
      if (st_rx_valid && st_tcp_valid && st_rx_reason == st_tcp_reason && st_rx_reason != 0) begin
        drop_count[st_rx_reason] <= drop_count[st_rx_reason] + 2;
      end else begin
        if (st_rx_valid && st_rx_reason != 0)
          drop_count[st_rx_reason] <= drop_count[st_rx_reason] + 1;
        if (st_tcp_valid && st_tcp_reason != 0)
          drop_count[st_tcp_reason] <= drop_count[st_tcp_reason] + 1;
      end
      if (txs_valid) begin
        tx_frames <= tx_frames + 1;
        kind_count[txs_kind] <= kind_count[txs_kind] + 1;
      end
      if (m_result_valid) result_count[m_result_code] <= result_count[m_result_code] + 1;
      if (st_deliver_valid) delivered <= delivered + 1;
    end
  end

  // No ready while in reset
  always @(posedge clk) begin
    if (rst) begin
      checks++;
      if (awready || wready || arready) fail("ready during reset");
    end
  end

  initial begin
    #(WATCHDOG * 2);
    $display("FAIL watchdog after %0d cycles", cycle);
    $finish;
  end

  // Readback of one register against the model
  task automatic expect_reg(input logic [11:0] addr, input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    check(resp == OKAY, $sformatf("%s: read of %h gave %b", what, addr, resp));
    check(data === model[addr], $sformatf(
          "%s: %h reads %h, expected %h", what, addr, data, model[addr]));
  endtask

  function automatic bit is_param(input logic [11:0] addr);
    return addr >= 12'h104 && addr <= 12'h130 && addr[1:0] == 2'b00;
  endfunction

  // The parameter bus carries whole words, so a parameter write with a
  // strobe low is refused
  function automatic bit refused(input logic [11:0] addr, input logic [3:0] strb);
    return is_param(addr) && strb != 4'hF;
  endfunction

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb);
    logic [1:0] resp;
    int i;
    axi_write(addr, data, strb, resp);
    check(resp == (mapped(addr) && !refused(addr, strb) ? OKAY : SLVERR), $sformatf(
          "write %h strobes %b gave %b", addr, strb, resp));
    i = find(addr);
    if (i >= 0 && regs[i].access == RW && !refused(addr, strb)) begin
      model[addr] = merge(model[addr], data, strb) & regs[i].mask;
    end
  endtask

  task automatic check_cfg(input string what);
    checks++;
    if (cfg_mac_addr !== {model[12'h014][15:0], model[12'h010]}
        || cfg_vlan_vid !== model[12'h018][11:0] || cfg_vlan_en !== model[12'h018][16]
        || cfg_tick_div !== model[12'h020][15:0] || cfg_ts_div !== model[12'h024][15:0]
        || cfg_rto_min !== model[12'h028] || cfg_rto_max !== model[12'h02C]
        || cfg_rto_init !== model[12'h030] || cfg_delack !== model[12'h034]
        || cfg_keepalive !== model[12'h038] || cfg_time_wait !== model[12'h03C]
        || cfg_retry_limit !== model[12'h040][7:0] || cfg_chack_limit !== model[12'h044][15:0]) begin
      fail($sformatf("%s: configuration outputs differ from the registers", what));
    end
  endtask

  task automatic read_all(input string what);
    foreach (regs[i]) begin
      if (regs[i].access != WO) expect_reg(regs[i].addr, what);
    end
  endtask

  // Counter value as the model held it before a read was taken, and the
  // high halves a low-half read latches
  longint live_expect;
  longint rx_hold_expect;
  longint tx_hold_expect;

  // The 32-bit counters stick at all ones
  function automatic longint sat32(input longint count);
    return (count > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : count;
  endfunction

  function automatic longint counter_model(input logic [11:0] addr);
    if (addr >= 12'h404 && addr <= 12'h45C) return sat32(drop_count[addr[6:2]]);
    if (addr >= 12'h4C0 && addr <= 12'h4EC) return sat32(kind_count[addr[5:2]]);
    if (addr >= 12'h500 && addr <= 12'h518) return sat32(result_count[addr[4:2]]);
    case (addr)
      12'h480: return rx_frames & 32'hFFFF_FFFF;
      12'h484: return rx_hold_expect;
      12'h488: return tx_frames & 32'hFFFF_FFFF;
      12'h48C: return tx_hold_expect;
      12'h490: return sat32(delivered);
      default: return -1;
    endcase
  endfunction

  // Every 32-bit counter
  logic [11:0] narrow[$];

  initial begin
    for (int r = 1; r < 24; r++) narrow.push_back(12'h400 + 12'(4 * r));
    narrow.push_back(12'h490);
    for (int k = 0; k < 12; k++) narrow.push_back(12'h4C0 + 12'(4 * k));
    for (int c = 0; c < 7; c++) narrow.push_back(12'h500 + 12'(4 * c));
  end

  // Regfile word of a counter, laid out as in the counter section of the
  // architecture document
  function automatic int counter_word(input logic [11:0] addr);
    if (addr >= 12'h404 && addr <= 12'h45C) return int'(addr[6:2]);
    if (addr >= 12'h4C0 && addr <= 12'h4EC) return 32 + int'(addr[5:2]);
    if (addr >= 12'h500 && addr <= 12'h518) return 48 + int'(addr[4:2]);
    case (addr)
      12'h480, 12'h484: return 0;
      12'h488, 12'h48C: return 24;
      12'h490: return 25;
      default: return -1;
    endcase
  endfunction

  // Backdoor preset of a counter and of the model count behind it. The
  // counters must have been quiet for a sweep, so no delta or fold is
  // pending that would overwrite the word.
  task automatic preset_counter(input logic [11:0] addr, input longint value);
    int word;
    word = counter_word(addr);
`ifdef MTOE_USE_MACROS
    u_stats.u_ram.g_col[0].g_rf128.u_macro.mem[word] = 64'(value);
`else
    u_stats.u_ram.mem[word] = 64'(value);
`endif
    if (addr >= 12'h404 && addr <= 12'h45C) drop_count[addr[6:2]] = value;
    else if (addr >= 12'h4C0 && addr <= 12'h4EC) kind_count[addr[5:2]] = value;
    else if (addr >= 12'h500 && addr <= 12'h518) result_count[addr[4:2]] = value;
    else if (word == 0) rx_frames = value;
    else if (word == 24) tx_frames = value;
    else if (word == 25) delivered = value;
  endtask

  task automatic quiet();
    count_on = 0;
    step(200);
  endtask

  task automatic send_events(input int rx, input int tcp, input int kind, input int result,
                             input bit deliver);
    shot_rx = rx;
    shot_tcp = tcp;
    shot_kind = kind;
    shot_result = result;
    shot_deliver = deliver;
    shot_pending = 1;
    wait (!shot_pending);
    step(2);
  endtask

  // One event on every 32-bit counter, reasons from their own source
  task automatic one_event_each();
    for (int n = 0; n < 23; n++) begin
      send_events(n < 15 ? n + 1 : -1, n < 15 ? -1 : n + 1, n < 12 ? n : -1, n < 7 ? n : -1,
                  n == 0);
    end
  endtask

  always @(posedge clk) begin
    if (rst) begin
      rx_hold_expect <= 0;
      tx_hold_expect <= 0;
    end else if (arvalid && arready) begin
      live_expect <= counter_model(araddr);
      if (araddr == 12'h480) rx_hold_expect <= rx_frames >> 32;
      if (araddr == 12'h488) tx_hold_expect <= tx_frames >> 32;
    end
  end

  task automatic live_reads(input int count);
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [11:0] addr;
    for (int n = 0; n < count; n++) begin
      case ($urandom % 6)
        0: addr = 12'h404 + 12'(4 * ($urandom % 23));
        1: addr = 12'h4C0 + 12'(4 * ($urandom % 12));
        2: addr = 12'h500 + 12'(4 * ($urandom % 7));
        3: addr = ($urandom % 2) ? 12'h480 : 12'h484;
        4: addr = ($urandom % 2) ? 12'h488 : 12'h48C;
        default: addr = 12'h490;
      endcase
      axi_read(addr, data, resp);
      check(resp == OKAY && data == live_expect[31:0], $sformatf(
            "live read of counter %h gave %0d (%b), expected %0d", addr, data, resp, live_expect));
    end
  endtask

  task automatic expect_counter(input logic [11:0] addr, input longint value, input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    check(resp == OKAY, $sformatf("%s: counter %h gave %b", what, addr, resp));
    check(data == value[31:0], $sformatf(
          "%s: counter %h is %0d, expected %0d", what, addr, data, value));
  endtask

  task automatic expect_narrow(input string what);
    foreach (narrow[i]) expect_counter(narrow[i], counter_model(narrow[i]), what);
  endtask

  // Tests
  logic [31:0] data;
  logic [1:0] resp;
  logic [11:0] addr;
  logic [11:0] unmapped[15] = '{
      12'h008,
      12'h050,
      12'h0FC,
      12'h13C,
      12'h160,
      12'h200,
      12'h400,
      12'h460,
      12'h47C,
      12'h494,
      12'h4F0,
      12'h51C,
      12'h600,
      12'hFFC,
      12'h011
  };

  initial begin
    void'($urandom(SEED));

    // Map
    add(12'h000, RO, 32'hFFFF_FFFF, `MTOE_ID_VALUE);
    add(12'h004, RO, 32'hFFFF_FFFF, {16'(PAGES), 16'd32});
    add(12'h010, RW, 32'hFFFF_FFFF, 0);
    add(12'h014, RW, 32'h0000_FFFF, 0);
    add(12'h018, RW, 32'h0001_0FFF, 0);
    add(12'h020, RW, 32'h0000_FFFF, 333);
    add(12'h024, RW, 32'h0000_FFFF, 1000);
    add(12'h028, RW, 32'hFFFF_FFFF, 200_000);
    add(12'h02C, RW, 32'hFFFF_FFFF, 60_000_000);
    add(12'h030, RW, 32'hFFFF_FFFF, 1_000_000);
    add(12'h034, RW, 32'hFFFF_FFFF, 40_000);
    add(12'h038, RW, 32'hFFFF_FFFF, 7_200_000);
    add(12'h03C, RW, 32'hFFFF_FFFF, 60_000);
    add(12'h040, RW, 32'h0000_00FF, 8);
    add(12'h044, RW, 32'h0000_FFFF, 1_000);
    add(12'h048, RO, 32'hFFFF_FFFF, 1000);
    add(12'h04C, RO, 32'hFFFF_FFFF, 17);
    add(12'h100, RW, 32'h0000_001F, 0);
    for (int a = 12'h104; a <= 12'h130; a += 4) add(a[11:0], RW, 32'hFFFF_FFFF, 0);
    add(12'h134, WO, 32'h0, 0);
    add(12'h138, RO, 32'hFFFF_FFFF, 0);
    for (int a = 12'h140; a <= 12'h15C; a += 4) add(a[11:0], RO, 32'hFFFF_FFFF, 0);
    model_reset();

    // Requests are already waiting while reset is held, and must be taken
    // in the first cycle after it
    step(3);
    awvalid = 1'b1;
    awaddr  = 12'h034;
    wvalid  = 1'b1;
    wdata   = 32'd12345;
    wstrb   = 4'hF;
    arvalid = 1'b1;
    araddr  = 12'h000;
    step(4);
    rst = 1'b0;
    @(posedge clk);
    check(awready && wready && arready, "access not taken in the first cycle after reset");
    step();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b1;
    rready  = 1'b1;
    step(3);
    bready = 1'b0;
    rready = 1'b0;
    model[12'h034] = 32'd12345;
    expect_reg(12'h034, "first write");
    model[12'h034] = 40_000;
    write_reg(12'h034, 40_000, 4'hF);

    // Reset values
    read_all("reset");
    check_cfg("reset");

    // Random accesses to the configuration and session window
    for (int n = 0; n < RANDOM_OPS; n++) begin
      int i;
      logic [31:0] value;
      logic [3:0] strb;
      ready_odds = 1 + $urandom % 3;
      valid_gap = $urandom % 4;
      prm_drain_odds = 1 + $urandom % 16;
      i = $urandom % regs.size();
      value = $urandom;
      strb = $urandom;
      if (regs[i].access == WO) continue;
      if ($urandom % 2) begin
        write_reg(regs[i].addr, value, strb);
        if (refused(regs[i].addr, strb)) begin
          step(2);
          check(prm_seen.size() == 0, $sformatf(
                "parameter bus after refused write of %h, strobes %b", regs[i].addr, strb));
          prm_seen.delete();
        end else if (is_param(regs[i].addr)) begin
          step(2);
          checks++;
          if (prm_seen.size() != 1 || prm_seen[0].session != model[12'h100]
              || prm_seen[0].addr != (regs[i].addr - 12'h100) / 4
              || prm_seen[0].data !== model[regs[i].addr]) begin
            fail($sformatf("parameter bus after write of %h", regs[i].addr));
          end
          prm_seen.delete();
        end
      end else begin
        expect_reg(regs[i].addr, "random");
      end
      check_cfg("random");
    end
    check(prm_seen.size() == 0, "parameter bus pulse without a write");

    // A long burst of parameter writes against a consumer that stalls most
    // cycles: every write reaches the bus once, in order, before its B
    prm_drain_odds = 8;
    ready_odds = 1;
    valid_gap = 0;
    prm_stalls = 0;
    prm_seen.delete();
    begin
      prm_t sent[$];
      for (int n = 0; n < 400; n++) begin
        logic [11:0] target;
        logic [31:0] value;
        if (n % 50 == 0) write_reg(12'h100, 32'($urandom % SESSIONS), 4'hF);
        target = 12'h104 + 12'(4 * ($urandom % 12));
        value  = $urandom;
        write_reg(target, value, 4'hF);
        sent.push_back('{int'(model[12'h100]), int'((target - 12'h100) / 4), model[target]});
        check(prm_seen.size() == sent.size(), $sformatf(
              "burst write %0d answered before the parameter bus took it", n));
      end
      foreach (sent[k]) begin
        if (k >= prm_seen.size()) break;
        check(prm_seen[k] == sent[k], $sformatf(
              "burst write %0d: session %0d addr %0d data %h, expected %0d %0d %h",
              k,
              prm_seen[k].session,
              prm_seen[k].addr,
              prm_seen[k].data,
              sent[k].session,
              sent[k].addr,
              sent[k].data
              ));
      end
      check(prm_seen.size() == sent.size(), $sformatf(
            "%0d parameter writes on the bus, %0d sent", prm_seen.size(), sent.size()));
      check(prm_stalls > 1000, $sformatf("burst held the parameter bus only %0d cycles", prm_stalls
            ));
    end
    prm_seen.delete();
    read_all("after parameter burst");

    // A parameter write held by the template is lost with a reset, and
    // neither it nor its B survives
    prm_hold = 1;
    awvalid = 1'b1;
    awaddr = 12'h10C;
    wvalid = 1'b1;
    wdata = 32'h1234_5678;
    wstrb = 4'hF;
    bready = 1'b1;
    step();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    step(20);
    check(prm_valid && !bvalid, "parameter write not held while the template has no room");
    check(!awready, "write channel open while a parameter write is held");
    rst = 1'b1;
    step(2);
    check(!prm_valid && !bvalid, "held parameter write survives reset");
    rst = 1'b0;
    prm_hold = 0;
    bready = 1'b0;
    prm_seen.delete();
    model_reset();
    model[12'h048] = 1000;
    read_all("after reset with a held parameter write");
    check_cfg("after reset with a held parameter write");

    // A parameter write with any strobe low answers SLVERR in the next cycle
    // and changes neither the shadow nor any session's copy: session 2
    // writes IP_PARAMS, session 1 overwrites the shadow, and a byte 0 write
    // for session 2 must not send session 1's DSCP on the bus
    ready_odds = 1;
    valid_gap  = 0;
    write_reg(12'h100, 32'd2, 4'hF);
    write_reg(12'h11C, 32'h0000_3940, 4'hF);
    write_reg(12'h100, 32'd1, 4'hF);
    write_reg(12'h11C, 32'h0000_2A4D, 4'hF);
    write_reg(12'h100, 32'd2, 4'hF);
    prm_seen.delete();
    for (int a = 12'h104; a <= 12'h130; a += 4) begin
      for (int strb = 0; strb < 15; strb++) begin
        axi_write(a[11:0], 32'h0000_0063, strb[3:0], resp);
        check(resp == SLVERR, $sformatf("write of %h with strobes %b gave %b", a, strb, resp));
        check(b_rise_cycle == take_cycle + 1, $sformatf(
              "refused write of %h answered %0d cycles after it was taken",
              a,
              b_rise_cycle - take_cycle
              ));
      end
    end
    step(2);
    check(prm_seen.size() == 0, $sformatf(
          "%0d parameter bus writes after refused writes", prm_seen.size()));
    read_all("after refused parameter writes");
    write_reg(12'h11C, 32'h0000_3963, 4'hF);
    check(b_rise_cycle == take_cycle + 2, $sformatf(
          "parameter write answered %0d cycles after it was taken", b_rise_cycle - take_cycle));
    step(2);
    check(prm_seen.size() == 1 && prm_seen[0].session == 2 && prm_seen[0].data == 32'h0000_3963,
          "whole parameter write after refused ones");
    prm_seen.delete();

    // Unmapped addresses answer SLVERR and change nothing
    foreach (unmapped[k]) begin
      addr = unmapped[k];
      axi_read(addr, data, resp);
      check(resp == SLVERR, $sformatf("read of unmapped %h gave %b", addr, resp));
      axi_write(addr, 32'hFFFF_FFFF, 4'hF, resp);
      check(resp == SLVERR, $sformatf("write of unmapped %h gave %b", addr, resp));
    end
    read_all("after unmapped");

    // Commands: OPEN carries the ISN shadow, WINDOW the RCV_WND shadow
    ready_odds = 2;
    cmd_hold   = 20;
    write_reg(12'h100, 32'd9, 4'hF);
    write_reg(12'h130, 32'hCAFE_0001, 4'hF);
    write_reg(12'h124, 32'd65535, 4'hF);
    prm_seen.delete();
    write_reg(12'h134, `MTOE_CMD_OPEN, 4'h1);
    axi_read(12'h138, data, resp);
    check(data[0] == 1'b1 && data[1] == 1'b0 && data[11:8] == `MTOE_CMD_OPEN, $sformatf(
          "status while OPEN runs: %h", data));

    // A second command while busy is refused with BUSY and never reaches
    // the connection manager
    write_reg(12'h134, `MTOE_CMD_CLOSE, 4'h1);
    axi_read(12'h138, data, resp);
    check(data[0] == 1'b1 && data[7:4] == `MTOE_REFUSE_BUSY && data[11:8] == `MTOE_CMD_CLOSE,
          $sformatf("status after a busy write: %h", data));
    step(40);
    axi_read(12'h138, data, resp);
    check(data[1:0] == 2'b10 && data[7:4] == `MTOE_REFUSE_NONE && data[11:8] == `MTOE_CMD_OPEN,
          $sformatf("status after OPEN: %h", data));
    check(cmd_seen.size() == 1, $sformatf("%0d commands reached the manager", cmd_seen.size()));
    if (cmd_seen.size() > 0) begin
      check(
          cmd_seen[0].op == `MTOE_CMD_OPEN && cmd_seen[0].session == 9
            && cmd_seen[0].data == 32'hCAFE_0001,
          "OPEN command fields");
    end
    cmd_seen.delete();

    cmd_hold = 3;
    cmd_finish_refuse = `MTOE_REFUSE_STATE;
    write_reg(12'h134, `MTOE_CMD_WINDOW, 4'hF);
    step(20);
    axi_read(12'h138, data, resp);
    check(data[1:0] == 2'b10 && data[7:4] == `MTOE_REFUSE_STATE && data[11:8] == `MTOE_CMD_WINDOW,
          $sformatf("status after refused WINDOW: %h", data));
    check(cmd_seen.size() == 1 && cmd_seen[0].data == 32'd65535 && cmd_seen[0].session == 9,
          "WINDOW command fields");
    cmd_seen.delete();
    cmd_finish_refuse = 0;

    // A write without the low byte strobe starts nothing
    write_reg(12'h134, `MTOE_CMD_ABORT, 4'hE);
    step(20);
    check(cmd_seen.size() == 0, "COMMAND write without byte 0 started a command");

    // READBACK stores the snapshot given with the end of the command
    rb_state = `MTOE_ST_ESTABLISHED;
    rb_snd_una = $urandom;
    rb_snd_nxt = $urandom;
    rb_rcv_nxt = $urandom;
    rb_snd_wnd = $urandom;
    rb_ts_recent = $urandom;
    rb_peer = {10'd0, 1'b1, 1'b0, 4'd7, 16'd1460};
    rb_pages = 7'd42;
    cmd_readback = 1;
    write_reg(12'h134, `MTOE_CMD_READBACK, 4'h1);
    step(20);
    cmd_readback = 0;
    model[12'h140] = rb_state;
    model[12'h144] = rb_snd_una;
    model[12'h148] = rb_snd_nxt;
    model[12'h14C] = rb_rcv_nxt;
    model[12'h150] = rb_snd_wnd;
    model[12'h154] = rb_ts_recent;
    model[12'h158] = rb_peer;
    model[12'h15C] = rb_pages;
    rb_snd_una = 0;
    for (int a = 12'h140; a <= 12'h15C; a += 4) expect_reg(a[11:0], "readback");
    cmd_seen.delete();

    // Counters under traffic, read while they count
    count_on = 1;
    step(3000);
    count_on = 0;
    step(5);
    for (int r = 1; r < 24; r++) expect_counter(12'h400 + 12'(4 * r), drop_count[r], "drop");
    for (int k = 0; k < 12; k++) expect_counter(12'h4C0 + 12'(4 * k), kind_count[k], "kind");
    for (int c = 0; c < 7; c++) expect_counter(12'h500 + 12'(4 * c), result_count[c], "result");
    expect_counter(12'h490, delivered, "delivered");
    expect_counter(12'h480, rx_frames, "rx lo");
    expect_counter(12'h484, rx_frames >> 32, "rx hi");
    expect_counter(12'h488, tx_frames, "tx lo");
    expect_counter(12'h48C, tx_frames >> 32, "tx hi");

    // Reads taken while the counters count see every event before the take
    count_on = 1;
    live_reads(400);
    count_on = 0;
    step(5);

    // 64-bit latch: the high half read back is the one seen with the low
    // half, even after the counter has carried into it. The regfile word is
    // preset once the sweep has folded every pending count.
    step(200);
    u_stats.u_ram.g_col[0].g_rf128.u_macro.mem[0] = 64'h0000_0004_FFFF_FFF0;
    rx_frames = 64'h0000_0004_FFFF_FFF0;
    count_on = 1;
    fork
      begin
        axi_read(12'h480, data, resp);
      end
    join
    begin
      logic [31:0] lo;
      logic [31:0] hi;
      lo = data;
      step(2000);
      axi_read(12'h484, hi, resp);
      count_on = 0;
      step(5);
      check(rx_frames > 64'h0000_0005_0000_0000, "counter did not carry during the latch test");
      check(hi == ((lo >= 32'hFFFF_FFF0) ? 32'd4 : 32'd5), $sformatf(
            "latched high half %0d with low half %h", hi, lo));
      expect_counter(12'h480, rx_frames, "rx lo after carry");
      expect_counter(12'h484, rx_frames >> 32, "rx hi after carry");
    end

    // Saturation: every 32-bit counter preset two below all ones reaches
    // all ones with the next event and stays there with the ones after
    quiet();
    foreach (narrow[i]) preset_counter(narrow[i], 64'hFFFF_FFFE);
    expect_narrow("preset below the top");
    one_event_each();
    expect_narrow("one event to the top");
    quiet();
    expect_narrow("one event to the top, folded");
    one_event_each();
    expect_narrow("one event past the top");
    quiet();
    expect_narrow("one event past the top, folded");

    // Two events of one reason in one cycle, from the two sources
    preset_counter(12'h414, 64'hFFFF_FFFD);
    preset_counter(12'h444, 64'hFFFF_FFFE);
    send_events(5, 5, -1, -1, 0);
    send_events(17, 17, -1, -1, 0);
    expect_counter(12'h414, sat32(drop_count[5]), "two events to the top");
    expect_counter(12'h444, sat32(drop_count[17]), "two events past the top");
    send_events(5, 5, -1, -1, 0);
    quiet();
    expect_counter(12'h414, sat32(drop_count[5]), "two events past the top, folded");

    // 64-bit carry: the low half wraps into the high half, and the value is
    // the preset plus the events sent, also across the top of 64 bits
    preset_counter(12'h480, 64'h0000_0007_FFFF_FFFE);
    preset_counter(12'h488, 64'h0000_0123_FFFF_FFFF);
    for (int n = 0; n < 3; n++) begin
      send_events(0, -1, n, -1, 0);
      expect_counter(12'h480, rx_frames, "rx lo across a carry");
      expect_counter(12'h484, rx_frames >> 32, "rx hi across a carry");
      expect_counter(12'h488, tx_frames, "tx lo across a carry");
      expect_counter(12'h48C, tx_frames >> 32, "tx hi across a carry");
    end
    check(rx_frames == 64'h0000_0008_0000_0001 && tx_frames == 64'h0000_0124_0000_0002,
          "carry events not counted by the testbench");
    quiet();
    preset_counter(12'h480, 64'hFFFF_FFFF_FFFF_FFFF);
    preset_counter(12'h488, 64'hFFFF_FFFF_FFFF_FFFE);
    for (int n = 0; n < 3; n++) begin
      send_events(0, -1, n, -1, 0);
      expect_counter(12'h480, rx_frames, "rx lo across the top");
      expect_counter(12'h484, rx_frames >> 32, "rx hi across the top");
      expect_counter(12'h488, tx_frames, "tx lo across the top");
      expect_counter(12'h48C, tx_frames >> 32, "tx hi across the top");
    end

    // High-half hold: the high half latched by a low-half read is what the
    // next high-half reads return, though the counter carries in between,
    // a read of the other counter leaves it alone, and the next low-half
    // read latches afresh
    quiet();
    preset_counter(12'h480, 64'h0000_0002_FFFF_FFFF);
    preset_counter(12'h488, 64'h0000_0009_FFFF_FFFF);
    begin
      longint rx_seen;
      longint tx_seen;
      rx_seen = rx_frames;
      tx_seen = tx_frames;
      expect_counter(12'h480, rx_seen, "rx lo before the carry");
      expect_counter(12'h488, tx_seen, "tx lo before the carry");
      send_events(0, -1, 3, -1, 0);
      check(rx_frames >> 32 == (rx_seen >> 32) + 1 && tx_frames >> 32 == (tx_seen >> 32) + 1,
            "no carry between the low and high reads");
      expect_counter(12'h484, rx_seen >> 32, "rx hi latched before the carry");
      expect_counter(12'h48C, tx_seen >> 32, "tx hi latched before the carry");
      quiet();
      expect_counter(12'h484, rx_seen >> 32, "rx hi read again after the fold");
      expect_counter(12'h488, tx_frames, "tx lo after the carry");
      expect_counter(12'h484, rx_seen >> 32, "rx hi after a tx lo read");
      expect_counter(12'h48C, tx_frames >> 32, "tx hi latched again");
      expect_counter(12'h480, rx_frames, "rx lo after the carry");
      expect_counter(12'h484, rx_frames >> 32, "rx hi latched again");
    end

    // All of it under random traffic: 32-bit counters a few events below
    // the top and the frame counters a few below a carry, read at random
    quiet();
    foreach (narrow[i]) preset_counter(narrow[i], 64'hFFFF_FFFF - 64'($urandom % 48));
    preset_counter(12'h480, {32'($urandom), 32'hFFFF_FFFF - 32'($urandom % 40)});
    preset_counter(12'h488, {32'($urandom), 32'hFFFF_FFFF - 32'($urandom % 600)});
    begin
      longint rx_seen;
      longint tx_seen;
      int stuck;
      rx_seen  = rx_frames;
      tx_seen  = tx_frames;
      count_on = 1;
      live_reads(600);
      quiet();
      stuck = 0;
      foreach (narrow[i]) if (counter_model(narrow[i]) == 64'hFFFF_FFFF) stuck++;
      check(stuck >= 40 && rx_frames >> 32 != rx_seen >> 32 && tx_frames >> 32 != tx_seen >> 32,
            $sformatf(
            "random traffic saturated %0d counters and carried rx %0d tx %0d",
            stuck,
            rx_frames >> 32 != rx_seen >> 32,
            tx_frames >> 32 != tx_seen >> 32
            ));
      expect_narrow("after random traffic at the top");
      expect_counter(12'h480, rx_frames, "rx lo after random traffic");
      expect_counter(12'h484, rx_frames >> 32, "rx hi after random traffic");
      expect_counter(12'h488, tx_frames, "tx lo after random traffic");
      expect_counter(12'h48C, tx_frames >> 32, "tx hi after random traffic");
    end

    // Reset in the middle of traffic
    write_reg(12'h028, 32'd5, 4'hF);
    fork
      begin
        step(2);
        rst = 1'b1;
      end
      begin
        for (int n = 0; n < 4; n++) begin
          awvalid = 1'b1;
          awaddr  = 12'h02C;
          wvalid  = 1'b1;
          wdata   = 32'd77;
          wstrb   = 4'hF;
          step();
        end
      end
    join
    awvalid = 1'b0;
    wvalid  = 1'b0;
    step(3);
    check(!bvalid && !rvalid && !cmd_valid, "responses or a command survive reset");
    rst = 1'b0;
    model_reset();
    model[12'h048] = 1000;
    read_all("after mid-traffic reset");
    check_cfg("after mid-traffic reset");
    expect_narrow("after mid-traffic reset");
    expect_counter(12'h480, 0, "rx lo after mid-traffic reset");
    expect_counter(12'h484, 0, "rx hi after mid-traffic reset");
    expect_counter(12'h488, 0, "tx lo after mid-traffic reset");
    expect_counter(12'h48C, 0, "tx hi after mid-traffic reset");

    // Reads while the first sweep after a reset is still clearing the
    // regfile, which holds the counts from before the reset
    rst = 1'b1;
    step(2);
    rst = 1'b0;
    count_on = 1;
    live_reads(40);
    count_on = 0;

    step(10);
    if (errors == 0) begin
      $display("PASS regs: %0d checks", checks);
    end else begin
      $display("FAIL regs: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
