// Transmit header templates
//
// We keep each session's header parameters in one small register file per
// parameter register and, on a build request, read them back and write the
// SYN slot or the control slot of the template RAM. A slot holds the whole
// header with the dynamic fields and the payload length zero, the IP checksum
// for IP ID zero and the partial TCP checksum in their places. Frame reads
// always win the RAM port, and a build writes the slot in the cycles they
// leave free.
`include "mtoe_defs.vh"

module mtoe_tx_tmpl #(
    parameter SESSIONS  = `MTOE_SESSIONS,
    parameter SESSION_W = 5
) (
    input wire clk,
    input wire rst,

    input wire [`MTOE_MAC_W-1:0] cfg_mac_addr,

    // Session parameter writes
    input  wire                        prm_valid,
    output wire                        prm_ready,
    input  wire [       SESSION_W-1:0] prm_session,
    input  wire [`MTOE_PRM_ADDR_W-1:0] prm_addr,
    input  wire [                31:0] prm_data,
    input  wire [        SESSIONS-1:0] rst_unbuilt,

    // Build requests
    input  wire                 bld_valid,
    output wire                 bld_ready,
    input  wire [SESSION_W-1:0] bld_session,
    input  wire                 bld_full,
    input  wire                 bld_ts_ok,
    input  wire                 bld_ws_ok,
    output wire                 bld_done,

    // Template reads
    input  wire                               tr_en,
    input  wire [              SESSION_W-1:0] tr_session,
    input  wire [           `MTOE_SLOT_W-1:0] tr_slot,
    input  wire [      `MTOE_SLOT_WORD_W-1:0] tr_word,
    output wire [           `MTOE_DATA_W-1:0] tr_data,
    output wire [               SESSIONS-1:0] tr_vlan,
    output wire [               SESSIONS-1:0] tr_ts,
    output wire [SESSIONS*`MTOE_WSCALE_W-1:0] tr_shift,
    output wire [               SESSIONS-1:0] tr_syn_ws,
    output wire [               SESSIONS-1:0] tr_syn_ts
);

  // Register fields
  localparam VLAN_ON_BIT = 16;
  localparam TTL_W = 8;
  localparam DSCP_W = 6;
  localparam DSCP_LSB = 8;
  localparam WS_LSB = 16;
  localparam REQ_WS_BIT = 20;
  localparam REQ_TS_BIT = 21;

  // RAM layout per session: SYN slot at 0, control slot at 10
  localparam SLOT_ADDR_W = 6;
  localparam [SLOT_ADDR_W-1:0] CTRL_BASE = 6'd10;
  localparam PRM_INDEX_W = 3;
  localparam PRM_WORDS = 8;
  localparam [`MTOE_AXIL_ADDR_W-1:0] PRM_FIRST_BYTE = `MTOE_REG_PEER_MAC_LO - `MTOE_REG_SESSION;
  localparam [`MTOE_AXIL_ADDR_W-1:0] PRM_LAST_BYTE = `MTOE_REG_TCP_PARAMS - `MTOE_REG_SESSION;
  localparam [`MTOE_PRM_ADDR_W-1:0] PRM_FIRST = PRM_FIRST_BYTE[`MTOE_PRM_ADDR_W+1:2];
  localparam [`MTOE_PRM_ADDR_W-1:0] PRM_LAST = PRM_LAST_BYTE[`MTOE_PRM_ADDR_W+1:2];

  // Parameter word of each register
  localparam [PRM_INDEX_W-1:0] IDX_PEER_MAC_LO = 3'd0;
  localparam [PRM_INDEX_W-1:0] IDX_PEER_MAC_HI = 3'd1;
  localparam [PRM_INDEX_W-1:0] IDX_VLAN_TAG = 3'd2;
  localparam [PRM_INDEX_W-1:0] IDX_LOCAL_IP = 3'd3;
  localparam [PRM_INDEX_W-1:0] IDX_PEER_IP = 3'd4;
  localparam [PRM_INDEX_W-1:0] IDX_PORTS = 3'd5;
  localparam [PRM_INDEX_W-1:0] IDX_IP_PARAMS = 3'd6;
  localparam [PRM_INDEX_W-1:0] IDX_TCP_PARAMS = 3'd7;
  localparam ADDR_W = SESSION_W + SLOT_ADDR_W;
  localparam DEPTH = SESSIONS << SLOT_ADDR_W;
  localparam HDR_W = `MTOE_SLOT_WORDS * `MTOE_DATA_W;

  // Header constants
  localparam [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam [15:0] ETHERTYPE_VLAN = 16'h8100;
  localparam [7:0] IP_VER_IHL = 8'h45;
  localparam [15:0] IP_FLAGS_DF = 16'h4000;
  localparam [7:0] IP_PROTO_TCP = 8'd6;
  localparam [6:0] IP_HDR_BYTES = 7'd20;
  localparam [6:0] TCP_HDR_BYTES = 7'd20;
  localparam [6:0] OPT_MSS_BYTES = 7'd4;
  localparam [6:0] OPT_WS_BYTES = 7'd4;
  localparam [6:0] OPT_TS_BYTES = 7'd12;
  localparam [7:0] OPT_NOP = 8'd1;
  localparam [7:0] OPT_MSS = 8'd2;
  localparam [7:0] OPT_MSS_LEN = 8'd4;
  localparam [7:0] OPT_WS = 8'd3;
  localparam [7:0] OPT_WS_LEN = 8'd3;
  localparam [7:0] OPT_TS = 8'd8;
  localparam [7:0] OPT_TS_LEN = 8'd10;

  // Checksum terms, one IP and one TCP term per cycle
  localparam TERM_W = 4;
  localparam [TERM_W-1:0] TERM_LAST = 4'd14;
  localparam ACC_W = 20;

  // Build states
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_LOAD = 3'd1;
  localparam [ST_W-1:0] ST_SUM = 3'd2;
  localparam [ST_W-1:0] ST_FOLD = 3'd3;
  localparam [ST_W-1:0] ST_WRITE = 3'd4;
  localparam [ST_W-1:0] ST_DONE = 3'd5;
  localparam [ST_W-1:0] ST_LAST = 3'd6;

  localparam [`MTOE_SLOT_WORD_W-1:0] WORD_LAST = `MTOE_SLOT_WORDS - 1;

  // Big-endian byte order on the wire, byte 0 in the low lane
  function [15:0] be16;
    input [15:0] value;
    be16 = {value[7:0], value[15:8]};
  endfunction

  function [31:0] be32;
    input [31:0] value;
    be32 = {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

  function [47:0] be48;
    input [47:0] value;
    be48 = {value[7:0], value[15:8], value[23:16], value[31:24], value[39:32], value[47:40]};
  endfunction

  // Parameter writes
  wire prm_stored = (prm_addr >= PRM_FIRST) && (prm_addr <= PRM_LAST);
  wire [PRM_INDEX_W-1:0] prm_index = prm_addr[PRM_INDEX_W-1:0] - PRM_FIRST[PRM_INDEX_W-1:0];
  wire prm_held;
  wire prm_write;

  // Every parameter write is stored in the cycle it is taken, as in every
  // other unit on the parameter bus, so a reset never separates the copies.
  // A write to a session whose owed RST waits for a build is held, because
  // that build must read the old connection's parameters.
  assign prm_held  = rst_unbuilt[prm_session];
  assign prm_ready = !rst && !prm_held;
  assign prm_write = prm_valid && prm_ready && prm_stored;

  // Build state
  reg [ST_W-1:0] state_reg;
  reg [SESSION_W-1:0] session_reg;
  reg full_reg;
  reg ts_ok_reg;
  reg ws_ok_reg;
  reg [TERM_W-1:0] term_reg;
  reg [`MTOE_SLOT_WORD_W-1:0] word_reg;
  reg [ACC_W-1:0] ip_acc_reg;
  reg [ACC_W-1:0] tcp_acc_reg;
  reg [`MTOE_CSUM_W-1:0] ip_csum_reg;
  reg [`MTOE_CSUM_W-1:0] tcp_part_reg;
  reg done_reg;

  // Parameters of the session being built, read back from the register files
  reg [31:0] b_peer_mac_lo_reg;
  reg [15:0] b_peer_mac_hi_reg;
  reg [`MTOE_TCI_W-1:0] b_tci_reg;
  reg b_vlan_on_reg;
  reg [`MTOE_IP_W-1:0] b_local_ip_reg;
  reg [`MTOE_IP_W-1:0] b_peer_ip_reg;
  reg [31:0] b_ports_reg;
  reg [TTL_W-1:0] b_ttl_reg;
  reg [DSCP_W-1:0] b_dscp_reg;
  reg [`MTOE_MSS_W-1:0] b_mss_reg;
  reg [`MTOE_WSCALE_W-1:0] b_ws_reg;
  reg b_req_ws_reg;
  reg b_req_ts_reg;

  // Published options per session
  reg [SESSIONS-1:0] vlan_reg;
  reg [SESSIONS-1:0] ts_reg;
  reg [SESSIONS*`MTOE_WSCALE_W-1:0] shift_reg;
  reg [SESSIONS-1:0] syn_ws_reg;
  reg [SESSIONS-1:0] syn_ts_reg;

  assign bld_ready = (state_reg == ST_IDLE);
  assign bld_done  = done_reg;
  assign tr_vlan   = vlan_reg;
  assign tr_ts     = ts_reg;
  assign tr_shift  = shift_reg;
  assign tr_syn_ws = syn_ws_reg;
  assign tr_syn_ts = syn_ts_reg;

  // Slot shape
  wire syn_slot = !full_reg;
  wire opt_ts = syn_slot ? b_req_ts_reg && ts_ok_reg : ts_ok_reg;
  wire opt_ws = syn_slot && b_req_ws_reg && ws_ok_reg;
  wire [6:0] tcp_hdr_len = TCP_HDR_BYTES + (syn_slot ? OPT_MSS_BYTES : 7'd0) +
      (opt_ws ? OPT_WS_BYTES : 7'd0) + (opt_ts ? OPT_TS_BYTES : 7'd0);
  wire [15:0] tcp_len = {9'd0, tcp_hdr_len};
  wire [15:0] ip_total = tcp_len + {9'd0, IP_HDR_BYTES};
  wire [3:0] data_offset = tcp_hdr_len[5:2];
  wire [15:0] local_port = b_ports_reg[31:16];
  wire [15:0] peer_port = b_ports_reg[15:0];

  // Checksum terms
  reg [15:0] ip_term;
  reg [15:0] tcp_term;

  always @* begin
    ip_term  = 16'd0;
    tcp_term = 16'd0;
    case (term_reg)
      4'd0: begin
        ip_term  = {IP_VER_IHL, b_dscp_reg, 2'b00};
        tcp_term = b_local_ip_reg[31:16];
      end
      4'd1: begin
        ip_term  = ip_total;
        tcp_term = b_local_ip_reg[15:0];
      end
      4'd2: begin
        ip_term  = IP_FLAGS_DF;
        tcp_term = b_peer_ip_reg[31:16];
      end
      4'd3: begin
        ip_term  = {b_ttl_reg, IP_PROTO_TCP};
        tcp_term = b_peer_ip_reg[15:0];
      end
      4'd4: begin
        ip_term  = b_local_ip_reg[31:16];
        tcp_term = {8'd0, IP_PROTO_TCP};
      end
      4'd5: begin
        ip_term  = b_local_ip_reg[15:0];
        tcp_term = tcp_len;
      end
      4'd6: begin
        ip_term  = b_peer_ip_reg[31:16];
        tcp_term = local_port;
      end
      4'd7: begin
        ip_term  = b_peer_ip_reg[15:0];
        tcp_term = peer_port;
      end
      4'd8: tcp_term = {data_offset, 12'd0};
      4'd9: tcp_term = opt_ts ? {OPT_NOP, OPT_NOP} : 16'd0;
      4'd10: tcp_term = opt_ts ? {OPT_TS, OPT_TS_LEN} : 16'd0;
      4'd11: tcp_term = syn_slot ? {OPT_MSS, OPT_MSS_LEN} : 16'd0;
      4'd12: tcp_term = syn_slot ? b_mss_reg : 16'd0;
      4'd13: tcp_term = opt_ws ? {OPT_NOP, OPT_WS} : 16'd0;
      4'd14: tcp_term = opt_ws ? {OPT_WS_LEN, 4'd0, b_ws_reg} : 16'd0;
      default: ;
    endcase
  end

  // One's complement folds of the accumulators
  wire [ 16:0] ip_fold1 = {1'b0, ip_acc_reg[15:0]} + {13'd0, ip_acc_reg[ACC_W-1:16]};
  wire [ 15:0] ip_fold2 = ip_fold1[15:0] + {15'd0, ip_fold1[16]};
  wire [ 16:0] tcp_fold1 = {1'b0, tcp_acc_reg[15:0]} + {13'd0, tcp_acc_reg[ACC_W-1:16]};
  wire [ 15:0] tcp_fold2 = tcp_fold1[15:0] + {15'd0, tcp_fold1[16]};

  // Option bytes
  wire [ 95:0] ts_block = {64'd0, OPT_TS_LEN, OPT_TS, OPT_NOP, OPT_NOP};
  wire [ 31:0] mss_block = {be16(b_mss_reg), OPT_MSS_LEN, OPT_MSS};
  wire [ 31:0] ws_block = {4'd0, b_ws_reg, OPT_WS_LEN, OPT_WS, OPT_NOP};
  wire [ 63:0] syn_block = opt_ws ? {ws_block, mss_block} : {32'd0, mss_block};
  reg  [159:0] options;

  always @* begin
    if (opt_ts) begin
      options = syn_slot ? {syn_block, ts_block} : {64'd0, ts_block};
    end else begin
      options = syn_slot ? {96'd0, syn_block} : 160'd0;
    end
  end

  // Header from the ethertype on, then the MAC addresses and the tag
  wire [495:0] after_tag = {
    options,
    16'd0,
    be16(tcp_part_reg),
    16'd0,
    8'd0,
    {data_offset, 4'd0},
    64'd0,
    be16(peer_port),
    be16(local_port),
    be32(b_peer_ip_reg),
    be32(b_local_ip_reg),
    be16(ip_csum_reg),
    IP_PROTO_TCP,
    b_ttl_reg,
    be16(IP_FLAGS_DF),
    16'd0,
    be16(ip_total),
    {b_dscp_reg, 2'b00},
    IP_VER_IHL,
    be16(ETHERTYPE_IPV4)
  };
  wire [95:0] mac_pair = {be48(cfg_mac_addr), be48({b_peer_mac_hi_reg, b_peer_mac_lo_reg})};
  wire [31:0] vlan_tag = {be16(b_tci_reg), be16(ETHERTYPE_VLAN)};
  wire [HDR_W-1:0] header = b_vlan_on_reg ? {16'd0, after_tag, vlan_tag, mac_pair} :
      {48'd0, after_tag, mac_pair};
  reg [`MTOE_DATA_W-1:0] word_data;

  always @* begin
    word_data = header[0+:`MTOE_DATA_W];
    case (word_reg)
      4'd1: word_data = header[1*`MTOE_DATA_W+:`MTOE_DATA_W];
      4'd2: word_data = header[2*`MTOE_DATA_W+:`MTOE_DATA_W];
      4'd3: word_data = header[3*`MTOE_DATA_W+:`MTOE_DATA_W];
      4'd4: word_data = header[4*`MTOE_DATA_W+:`MTOE_DATA_W];
      4'd5: word_data = header[5*`MTOE_DATA_W+:`MTOE_DATA_W];
      4'd6: word_data = header[6*`MTOE_DATA_W+:`MTOE_DATA_W];
      4'd7: word_data = header[7*`MTOE_DATA_W+:`MTOE_DATA_W];
      4'd8: word_data = header[8*`MTOE_DATA_W+:`MTOE_DATA_W];
      4'd9: word_data = header[9*`MTOE_DATA_W+:`MTOE_DATA_W];
      default: ;
    endcase
  end

  // RAM port: frame reads, then the build
  wire load_now = (state_reg == ST_LOAD);
  wire write_now = (state_reg == ST_WRITE) && !tr_en;

  // Build sequencer
  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
      done_reg  <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (bld_valid) begin
            state_reg <= ST_LOAD;
          end
        end
        ST_LOAD: state_reg <= ST_LAST;
        ST_LAST: state_reg <= ST_SUM;
        ST_SUM: begin
          if (term_reg == TERM_LAST) begin
            state_reg <= ST_FOLD;
          end
        end
        ST_FOLD: state_reg <= ST_WRITE;
        ST_WRITE: begin
          if (write_now && word_reg == WORD_LAST) begin
            state_reg <= ST_DONE;
          end
        end
        ST_DONE: begin
          state_reg <= ST_IDLE;
          done_reg  <= 1'b1;
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // Request capture
  always @(posedge clk) begin
    if (state_reg == ST_IDLE && bld_valid) begin
      session_reg <= bld_session;
      full_reg    <= bld_full;
      ts_ok_reg   <= bld_ts_ok;
      ws_ok_reg   <= bld_ws_ok;
    end
  end

  // Parameter read-back, every register in one cycle
  wire [PRM_WORDS*32-1:0] prm_word;

  genvar word;
  generate
    for (word = 0; word < PRM_WORDS; word = word + 1) begin : g_prm
      localparam [PRM_INDEX_W-1:0] INDEX = word;

      mtoe_ram_1r1w #(
          .WIDTH (32),
          .DEPTH (SESSIONS),
          .ADDR_W(SESSION_W),
          .MACRO (`MTOE_MACRO_RF_32X46)
      ) u_prm_ram (
          .clk  (clk),
          .re   (load_now),
          .raddr(session_reg),
          .rdata(prm_word[word*32+:32]),
          .we   (prm_write && (prm_index == INDEX)),
          .waddr(prm_session),
          .wdata(prm_data)
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (state_reg == ST_LAST) begin
      b_peer_mac_lo_reg <= prm_word[IDX_PEER_MAC_LO*32+:32];
      b_peer_mac_hi_reg <= prm_word[IDX_PEER_MAC_HI*32+:16];
      b_tci_reg         <= prm_word[IDX_VLAN_TAG*32+:`MTOE_TCI_W];
      b_vlan_on_reg     <= prm_word[IDX_VLAN_TAG*32+VLAN_ON_BIT];
      b_local_ip_reg    <= prm_word[IDX_LOCAL_IP*32+:32];
      b_peer_ip_reg     <= prm_word[IDX_PEER_IP*32+:32];
      b_ports_reg       <= prm_word[IDX_PORTS*32+:32];
      b_ttl_reg         <= prm_word[IDX_IP_PARAMS*32+:TTL_W];
      b_dscp_reg        <= prm_word[IDX_IP_PARAMS*32+DSCP_LSB+:DSCP_W];
      b_mss_reg         <= prm_word[IDX_TCP_PARAMS*32+:`MTOE_MSS_W];
      b_ws_reg          <= prm_word[IDX_TCP_PARAMS*32+WS_LSB+:`MTOE_WSCALE_W];
      b_req_ws_reg      <= prm_word[IDX_TCP_PARAMS*32+REQ_WS_BIT];
      b_req_ts_reg      <= prm_word[IDX_TCP_PARAMS*32+REQ_TS_BIT];
    end
  end

  // Checksum accumulation
  always @(posedge clk) begin
    case (state_reg)
      ST_LAST: begin
        term_reg    <= {TERM_W{1'b0}};
        ip_acc_reg  <= {ACC_W{1'b0}};
        tcp_acc_reg <= {ACC_W{1'b0}};
      end
      ST_SUM: begin
        term_reg    <= term_reg + 1'b1;
        ip_acc_reg  <= ip_acc_reg + {{(ACC_W - 16) {1'b0}}, ip_term};
        tcp_acc_reg <= tcp_acc_reg + {{(ACC_W - 16) {1'b0}}, tcp_term};
      end
      ST_FOLD: begin
        ip_csum_reg  <= ~ip_fold2;
        tcp_part_reg <= tcp_fold2;
        word_reg     <= {`MTOE_SLOT_WORD_W{1'b0}};
      end
      ST_WRITE: begin
        if (write_now) begin
          word_reg <= word_reg + 1'b1;
        end
      end
      default: ;
    endcase
  end

  // Options published when the build ends
  integer s;
  always @(posedge clk) begin
    if (rst) begin
      vlan_reg   <= {SESSIONS{1'b0}};
      ts_reg     <= {SESSIONS{1'b0}};
      shift_reg  <= {SESSIONS * `MTOE_WSCALE_W{1'b0}};
      syn_ws_reg <= {SESSIONS{1'b0}};
      syn_ts_reg <= {SESSIONS{1'b0}};
    end else if (state_reg == ST_DONE) begin
      for (s = 0; s < SESSIONS; s = s + 1) begin
        if (session_reg == s[SESSION_W-1:0]) begin
          vlan_reg[s] <= b_vlan_on_reg;
          if (full_reg) begin
            ts_reg[s] <= ts_ok_reg;
            shift_reg[s*`MTOE_WSCALE_W+:`MTOE_WSCALE_W] <= ws_ok_reg ? b_ws_reg :
                {`MTOE_WSCALE_W{1'b0}};
          end else begin
            syn_ws_reg[s] <= opt_ws;
            syn_ts_reg[s] <= opt_ts;
          end
        end
      end
    end
  end

  // Template RAM
  wire [SLOT_ADDR_W-1:0] read_base = (tr_slot == `MTOE_SLOT_SYN) ? {SLOT_ADDR_W{1'b0}} : CTRL_BASE;
  wire [SLOT_ADDR_W-1:0] write_base = full_reg ? CTRL_BASE : {SLOT_ADDR_W{1'b0}};
  reg [ADDR_W-1:0] ram_addr;

  always @* begin
    if (tr_en) begin
      ram_addr = {tr_session, read_base + {2'd0, tr_word}};
    end else begin
      ram_addr = {session_reg, write_base + {2'd0, word_reg}};
    end
  end

  mtoe_ram_sp #(
      .WIDTH (`MTOE_DATA_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .MACRO (`MTOE_MACRO_RAM_2048X39)
  ) u_ram (
      .clk  (clk),
      .en   (tr_en || write_now),
      .we   (write_now),
      .addr (ram_addr),
      .wdata(word_data),
      .rdata(tr_data)
  );

endmodule
