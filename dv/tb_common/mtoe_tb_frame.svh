// Expected frames, retransmission buffer and setup shared by the transmit path tests

  typedef byte unsigned bytes_t[$];

  // Session parameters (testbench copy)
  logic [47:0] p_mac[SESSIONS];
  bit p_vlan[SESSIONS];
  logic [15:0] p_tci[SESSIONS];
  logic [31:0] p_lip[SESSIONS];
  logic [31:0] p_pip[SESSIONS];
  logic [15:0] p_lport[SESSIONS];
  logic [15:0] p_pport[SESSIONS];
  logic [7:0] p_ttl[SESSIONS];
  logic [5:0] p_dscp[SESSIONS];
  logic [15:0] p_mss[SESSIONS];
  logic [3:0] p_ws[SESSIONS];
  bit p_req_ws[SESSIONS];
  bit p_req_ts[SESSIONS];
  int p_len[SESSIONS][4];

  // One's complement helpers
  function automatic logic [15:0] fold(logic [31:0] acc);
    while (acc[31:16] != 0) acc = {16'd0, acc[15:0]} + {16'd0, acc[31:16]};
    return acc[15:0];
  endfunction

  function automatic logic [31:0] sum_bytes(input bytes_t b, input int from, input int n,
                                            input logic [31:0] acc);
    for (int i = 0; i < n; i += 2) begin
      acc += {b[from+i], (i + 1 < n) ? b[from+i+1] : 8'h00};
    end
    return acc;
  endfunction

  function automatic void put16(ref bytes_t b, input logic [15:0] v);
    b.push_back(v[15:8]);
    b.push_back(v[7:0]);
  endfunction

  function automatic void put32(ref bytes_t b, input logic [31:0] v);
    put16(b, v[31:16]);
    put16(b, v[15:0]);
  endfunction

  // Expected frame from the header fields
  function automatic bytes_t build_frame(
      int s, bit syn_slot, logic [7:0] flags, logic [31:0] seq, logic [31:0] ack, logic [15:0] win,
      logic [15:0] ip_id, bit has_ts, logic [31:0] tsval, logic [31:0] tsecr, input bytes_t pay);
    bytes_t f;
    bytes_t opt;
    int ip_at;
    int tcp_at;
    int tcp_len;
    logic [15:0] c;
    logic [31:0] acc;
    if (has_ts) begin
      opt.push_back(8'd1);
      opt.push_back(8'd1);
      opt.push_back(8'd8);
      opt.push_back(8'd10);
      put32(opt, tsval);
      put32(opt, tsecr);
    end
    if (syn_slot) begin
      opt.push_back(8'd2);
      opt.push_back(8'd4);
      put16(opt, p_mss[s]);
      if (p_req_ws[s]) begin
        opt.push_back(8'd1);
        opt.push_back(8'd3);
        opt.push_back(8'd3);
        opt.push_back({4'd0, p_ws[s]});
      end
    end
    for (int i = 5; i >= 0; i--) f.push_back(p_mac[s][i*8+:8]);
    for (int i = 5; i >= 0; i--) f.push_back(cfg_mac_addr[i*8+:8]);
    if (p_vlan[s]) begin
      put16(f, 16'h8100);
      put16(f, p_tci[s]);
    end
    put16(f, 16'h0800);
    ip_at   = f.size();
    tcp_len = 20 + opt.size() + pay.size();
    f.push_back(8'h45);
    f.push_back({p_dscp[s], 2'b00});
    put16(f, 16'(20 + tcp_len));
    put16(f, ip_id);
    put16(f, 16'h4000);
    f.push_back(p_ttl[s]);
    f.push_back(8'd6);
    put16(f, 16'd0);
    put32(f, p_lip[s]);
    put32(f, p_pip[s]);
    c = ~fold(sum_bytes(f, ip_at, 20, 0));
    f[ip_at+10] = c[15:8];
    f[ip_at+11] = c[7:0];
    tcp_at = f.size();
    put16(f, p_lport[s]);
    put16(f, p_pport[s]);
    put32(f, seq);
    put32(f, ack);
    f.push_back(8'((20 + opt.size()) / 4) << 4);
    f.push_back(flags);
    put16(f, win);
    put16(f, 16'd0);
    put16(f, 16'd0);
    foreach (opt[i]) f.push_back(opt[i]);
    foreach (pay[i]) f.push_back(pay[i]);
    acc = {16'd0, p_lip[s][31:16]} + p_lip[s][15:0] + p_pip[s][31:16] + p_pip[s][15:0] + 32'd6 +
        32'(tcp_len);
    c = ~fold(sum_bytes(f, tcp_at, tcp_len, acc));
    f[tcp_at+16] = c[15:8];
    f[tcp_at+17] = c[7:0];
    return f;
  endfunction

  function automatic logic [15:0] window_of(int s, bit syn_slot);
    logic [31:0] w = st_rcv_lim[s] - st_rcv_nxt[s];
    if (!syn_slot) w = w >> m_shift[s];
    return (w > 32'hFFFF) ? 16'hFFFF : w[15:0];
  endfunction

  function automatic logic [15:0] payload_sum(input bytes_t pay);
    return fold(sum_bytes(pay, 0, pay.size(), 0));
  endfunction

  // Retransmission buffer model: one stored segment per session
  bit b_valid[SESSIONS];
  logic [31:0] b_seq[SESSIONS];
  int b_type[SESSIONS];
  bytes_t b_pay[SESSIONS];
  int desc_wait = 0;
  int desc_sess = 0;
  bit stream_on = 0;
  int stream_sess = 0;
  int stream_idx = 0;
  bit back_on = 0;
  int back_sess = 0;

  // The streamed segment is the older pin, and a second read may be pinned
  // behind it. rr_done releases the older pin and rr_drop the newer.
  assign rr_req_ready = (desc_wait == 0) && !back_on;

  always_comb begin
    rr_data_valid = stream_on && (stream_idx * 8 < b_pay[stream_sess].size());
    for (int k = 0; k < 8; k++) begin
      automatic int i = stream_idx * 8 + k;
      rr_data[k*8+:8] = (stream_on && i < b_pay[stream_sess].size()) ? b_pay[stream_sess][i] :
          8'h00;
    end
  end

  always @(posedge clk) begin
    automatic bit front = stream_on;
    automatic bit back = back_on;
    automatic int front_sess = stream_sess;
    automatic int front_idx = stream_idx;
    automatic int held_sess = back_sess;
    if (rr_data_valid && rr_data_ready) front_idx = stream_idx + 1;
    if (rr_drop) begin
      if (!back) error("model buffer: rr_drop without a second pin");
      back = 0;
    end
    if (rr_done) begin
      if (!front) error("model buffer: rr_done without a pin");
      front = back;
      front_sess = held_sess;
      front_idx = 0;
      back = 0;
    end
    rr_desc_valid <= 1'b0;
    if (rr_req_valid && rr_req_ready) begin
      desc_wait <= 3;
      desc_sess <= int'(rr_req_session);
    end else if (desc_wait > 1) begin
      desc_wait <= desc_wait - 1;
    end else if (desc_wait == 1) begin
      desc_wait <= 0;
      rr_desc_valid <= 1'b1;
      rr_desc_found <= b_valid[desc_sess];
      rr_desc_seq <= b_seq[desc_sess];
      rr_desc_len <= `MTOE_LEN_W'(b_pay[desc_sess].size());
      rr_desc_sum <= payload_sum(b_pay[desc_sess]);
      rr_desc_type <= `MTOE_TYPE_W'(b_type[desc_sess]);
      if (b_valid[desc_sess] && !front) begin
        front = 1;
        front_sess = desc_sess;
        front_idx = 0;
      end else if (b_valid[desc_sess]) begin
        back = 1;
        held_sess = desc_sess;
      end
    end
    stream_on   <= front;
    stream_sess <= front_sess;
    stream_idx  <= front_idx;
    back_on     <= back;
    back_sess   <= held_sess;
  end

  // Stimulus helpers
  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  // prm_ready can depend on prm_session, so the handshake is taken from the
  // clock edge rather than read right after the fields change
  logic prm_handshake = 1'b0;

  always @(posedge clk) prm_handshake <= prm_valid && prm_ready;

  task automatic prm_write(int s, logic [11:0] offset, logic [31:0] value);
    @(negedge clk);
    prm_valid   = 1;
    prm_session = SESSION_W'(s);
    prm_addr    = `MTOE_PRM_ADDR_W'((offset - `MTOE_REG_SESSION) >> 2);
    prm_data    = value;
    @(negedge clk);
    while (!prm_handshake) @(negedge clk);
    prm_valid = 0;
  endtask

  task automatic build(int s, bit full, bit ts_ok, bit ws_ok);
    @(negedge clk);
    while (!bld_ready) @(negedge clk);
    bld_valid   = 1;
    bld_session = SESSION_W'(s);
    bld_full    = full;
    bld_ts_ok   = ts_ok;
    bld_ws_ok   = ws_ok;
    @(negedge clk);
    bld_valid = 0;
    while (!bld_done) @(negedge clk);
  endtask

  // Session setup
  task automatic open_connection(int s, logic [31:0] isn);
    build(s, 0, 1, 1);
    @(negedge clk);
    open_valid = 1;
    open_session = SESSION_W'(s);
    open_isn = isn;
    @(negedge clk);
    open_valid = 0;
  endtask

  task automatic configure(int s, int long_len);
    p_mac[s] = 48'h0A_1B_2C_3D_4E_00 + s;
    p_vlan[s] = (s % 2) == 1;
    p_tci[s] = 16'h2000 + 16'(s * 7);
    p_lip[s] = 32'hC0A8_0101 + s;
    p_pip[s] = 32'h0A00_0001 + (s << 8);
    p_lport[s] = 16'd40000 + 16'(s);
    p_pport[s] = 16'd9000 + 16'(s);
    p_ttl[s] = 8'd64 - 8'(s);
    p_dscp[s] = 6'(s * 9);
    p_mss[s] = 16'd1460 - 16'(s);
    p_ws[s] = 4'd7;
    p_req_ws[s] = s >= 2;
    p_req_ts[s] = s >= 2;
    p_len[s][0] = 1 + s;
    p_len[s][1] = 40 + 3 * s;
    p_len[s][2] = 64 + s;
    p_len[s][3] = long_len;
    prm_write(s, `MTOE_REG_PEER_MAC_LO, p_mac[s][31:0]);
    prm_write(s, `MTOE_REG_PEER_MAC_HI, {16'd0, p_mac[s][47:32]});
    prm_write(s, `MTOE_REG_VLAN_TAG, {15'd0, p_vlan[s], p_tci[s]});
    prm_write(s, `MTOE_REG_LOCAL_IP, p_lip[s]);
    prm_write(s, `MTOE_REG_PEER_IP, p_pip[s]);
    prm_write(s, `MTOE_REG_PORTS, {p_lport[s], p_pport[s]});
    prm_write(s, `MTOE_REG_IP_PARAMS, {18'd0, p_dscp[s], p_ttl[s]});
    prm_write(s, `MTOE_REG_TCP_PARAMS, {10'd0, p_req_ts[s], p_req_ws[s], p_ws[s], p_mss[s]});
    prm_write(s, `MTOE_REG_MSG_LEN01, {5'd0, 11'(p_len[s][1]), 5'd0, 11'(p_len[s][0])});
    prm_write(s, `MTOE_REG_MSG_LEN23, {5'd0, 11'(p_len[s][3]), 5'd0, 11'(p_len[s][2])});
  endtask
