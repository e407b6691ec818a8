// Host register file on AXI4-Lite
//
// A write is taken when its address and data are both valid, and is answered
// on B in the next cycle. A read of a local register is answered in the next
// cycle, a read of a counter one cycle later because it goes through the
// registered read port of mtoe_stats. Session parameter writes are kept in
// one shadow per register and broadcast on prm_*, where they wait for
// prm_ready before B is answered. The parameter bus carries whole words, so a
// parameter write with any byte strobe low is refused with SLVERR. A COMMAND
// write starts a handshake to mtoe_conn_mgr that runs until cmd_done.
`include "mtoe_defs.vh"

module mtoe_regs #(
    parameter SESSIONS  = `MTOE_SESSIONS,
    parameter SESSION_W = 5,
    parameter PAGES     = `MTOE_PAGES,
    parameter PAGE_W    = 10
) (
    input wire clk,
    input wire rst,

    // AXI4-Lite slave
    input  wire [  `MTOE_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                           s_axil_awvalid,
    output wire                           s_axil_awready,
    input  wire [  `MTOE_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [`MTOE_AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  wire                           s_axil_wvalid,
    output wire                           s_axil_wready,
    output wire [                    1:0] s_axil_bresp,
    output wire                           s_axil_bvalid,
    input  wire                           s_axil_bready,
    input  wire [  `MTOE_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire                           s_axil_arvalid,
    output wire                           s_axil_arready,
    output wire [  `MTOE_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                    1:0] s_axil_rresp,
    output wire                           s_axil_rvalid,
    input  wire                           s_axil_rready,

    // Global configuration
    output wire [ `MTOE_MAC_W-1:0] cfg_mac_addr,
    output wire                    cfg_vlan_en,
    output wire [ `MTOE_VID_W-1:0] cfg_vlan_vid,
    output wire [            15:0] cfg_tick_div,
    output wire [            15:0] cfg_ts_div,
    output wire [`MTOE_TIME_W-1:0] cfg_rto_min,
    output wire [`MTOE_TIME_W-1:0] cfg_rto_max,
    output wire [`MTOE_TIME_W-1:0] cfg_rto_init,
    output wire [`MTOE_TIME_W-1:0] cfg_delack,
    output wire [`MTOE_TIME_W-1:0] cfg_keepalive,
    output wire [`MTOE_TIME_W-1:0] cfg_time_wait,
    output wire [             7:0] cfg_retry_limit,
    output wire [            15:0] cfg_chack_limit,

    // Session parameter bus
    output wire                        prm_valid,
    input  wire                        prm_ready,
    output wire [       SESSION_W-1:0] prm_session,
    output wire [`MTOE_PRM_ADDR_W-1:0] prm_addr,
    output wire [                31:0] prm_data,

    // Commands
    output wire                        cmd_valid,
    input  wire                        cmd_ready,
    output wire [     `MTOE_CMD_W-1:0] cmd_op,
    output wire [       SESSION_W-1:0] cmd_session,
    output wire [                31:0] cmd_data,
    input  wire                        cmd_done,
    input  wire [  `MTOE_REFUSE_W-1:0] cmd_refuse,
    input  wire                        rb_valid,
    input  wire [   `MTOE_STATE_W-1:0] rb_state,
    input  wire [     `MTOE_SEQ_W-1:0] rb_snd_una,
    input  wire [     `MTOE_SEQ_W-1:0] rb_snd_nxt,
    input  wire [     `MTOE_SEQ_W-1:0] rb_rcv_nxt,
    input  wire [     `MTOE_SEQ_W-1:0] rb_snd_wnd,
    input  wire [      `MTOE_TS_W-1:0] rb_ts_recent,
    input  wire [                31:0] rb_peer,
    input  wire [`MTOE_PAGE_CNT_W-1:0] rb_pages,

    // Counter read port
    output wire                         stat_rd_en,
    output wire [`MTOE_AXIL_ADDR_W-1:0] stat_rd_addr,
    input  wire [`MTOE_AXIL_DATA_W-1:0] stat_rd_data,

    // Status inputs
    input wire [PAGE_W:0] buf_free_pages,
    input wire [    31:0] exc_dropped
);

  localparam ADDR_W = `MTOE_AXIL_ADDR_W;
  localparam DATA_W = `MTOE_AXIL_DATA_W;
  localparam STRB_W = DATA_W / 8;
  localparam PRM_W = `MTOE_PRM_ADDR_W;
  localparam CNT_W = `MTOE_PAGE_CNT_W;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // Register offsets
  localparam [ADDR_W-1:0] A_ID = `MTOE_REG_ID;
  localparam [ADDR_W-1:0] A_CAPS = `MTOE_REG_CAPS;
  localparam [ADDR_W-1:0] A_MAC_LO = `MTOE_REG_MAC_LO;
  localparam [ADDR_W-1:0] A_MAC_HI = `MTOE_REG_MAC_HI;
  localparam [ADDR_W-1:0] A_VLAN = `MTOE_REG_VLAN;
  localparam [ADDR_W-1:0] A_TICK = `MTOE_REG_TICK;
  localparam [ADDR_W-1:0] A_TS_DIV = `MTOE_REG_TS_DIV;
  localparam [ADDR_W-1:0] A_RTO_MIN = `MTOE_REG_RTO_MIN;
  localparam [ADDR_W-1:0] A_RTO_MAX = `MTOE_REG_RTO_MAX;
  localparam [ADDR_W-1:0] A_RTO_INIT = `MTOE_REG_RTO_INIT;
  localparam [ADDR_W-1:0] A_DELACK = `MTOE_REG_DELACK;
  localparam [ADDR_W-1:0] A_KEEPALIVE = `MTOE_REG_KEEPALIVE;
  localparam [ADDR_W-1:0] A_TIME_WAIT = `MTOE_REG_TIME_WAIT;
  localparam [ADDR_W-1:0] A_RETRY = `MTOE_REG_RETRY;
  localparam [ADDR_W-1:0] A_CHACK = `MTOE_REG_CHACK;
  localparam [ADDR_W-1:0] A_FREE_PAGES = `MTOE_REG_FREE_PAGES;
  localparam [ADDR_W-1:0] A_EXC_DROPPED = `MTOE_REG_EXC_DROPPED;
  localparam [ADDR_W-1:0] A_SESSION = `MTOE_REG_SESSION;
  localparam [ADDR_W-1:0] A_PRM_FIRST = `MTOE_REG_PEER_MAC_LO;
  localparam [ADDR_W-1:0] A_PRM_LAST = `MTOE_REG_ISN;
  localparam [ADDR_W-1:0] A_RCV_WND = `MTOE_REG_RCV_WND;
  localparam [ADDR_W-1:0] A_ISN = `MTOE_REG_ISN;
  localparam [ADDR_W-1:0] A_COMMAND = `MTOE_REG_COMMAND;
  localparam [ADDR_W-1:0] A_CMD_STATUS = `MTOE_REG_CMD_STATUS;
  localparam [ADDR_W-1:0] A_RB_STATE = `MTOE_REG_RB_STATE;
  localparam [ADDR_W-1:0] A_RB_SND_UNA = `MTOE_REG_RB_SND_UNA;
  localparam [ADDR_W-1:0] A_RB_SND_NXT = `MTOE_REG_RB_SND_NXT;
  localparam [ADDR_W-1:0] A_RB_RCV_NXT = `MTOE_REG_RB_RCV_NXT;
  localparam [ADDR_W-1:0] A_RB_SND_WND = `MTOE_REG_RB_SND_WND;
  localparam [ADDR_W-1:0] A_RB_TS_RECENT = `MTOE_REG_RB_TS_RECENT;
  localparam [ADDR_W-1:0] A_RB_PEER = `MTOE_REG_RB_PEER;
  localparam [ADDR_W-1:0] A_RB_PAGES = `MTOE_REG_RB_PAGES;
  localparam [ADDR_W-1:0] A_DROP_BASE = `MTOE_REG_DROP_BASE;
  localparam [ADDR_W-1:0] A_RX_LO = `MTOE_REG_RX_FRAMES_LO;
  localparam [ADDR_W-1:0] A_RX_HI = `MTOE_REG_RX_FRAMES_HI;
  localparam [ADDR_W-1:0] A_TX_LO = `MTOE_REG_TX_FRAMES_LO;
  localparam [ADDR_W-1:0] A_TX_HI = `MTOE_REG_TX_FRAMES_HI;
  localparam [ADDR_W-1:0] A_DELIVERED = `MTOE_REG_RX_DELIVERED;
  localparam [ADDR_W-1:0] A_KIND_BASE = `MTOE_REG_TX_KIND_BASE;
  localparam [ADDR_W-1:0] A_RESULT_BASE = `MTOE_REG_RESULT_BASE;

  // Mapped counter ranges
  localparam [ADDR_W-1:0] A_DROP_FIRST = A_DROP_BASE + 4;
  localparam [ADDR_W-1:0] A_DROP_LAST = A_DROP_BASE + 4 * (`MTOE_REASONS - 1);
  localparam [ADDR_W-1:0] A_KIND_LAST = A_KIND_BASE + 4 * (`MTOE_STX_KINDS - 1);
  localparam [ADDR_W-1:0] A_RESULT_LAST = A_RESULT_BASE + 4 * `MTOE_RES_LENGTH;

  // Reset values
  localparam [15:0] TICK_RESET = 16'd333;
  localparam [15:0] TS_DIV_RESET = 16'd1000;
  localparam [31:0] RTO_MIN_RESET = 32'd200_000;
  localparam [31:0] RTO_MAX_RESET = 32'd60_000_000;
  localparam [31:0] RTO_INIT_RESET = 32'd1_000_000;
  localparam [31:0] DELACK_RESET = 32'd40_000;
  localparam [31:0] KEEPALIVE_RESET = 32'd7_200_000;
  localparam [31:0] TIME_WAIT_RESET = 32'd60_000;
  localparam [7:0] RETRY_RESET = 8'd8;
  localparam [15:0] CHACK_RESET = 16'd1_000;

  // Field positions
  localparam VLAN_EN_BIT = 16;
  localparam MAC_HI_W = `MTOE_MAC_W - DATA_W;
  localparam STATUS_DONE_BIT = 1;
  localparam STATUS_REFUSE_LSB = 4;
  localparam STATUS_OP_LSB = 8;
  localparam [31:0] PRM_FIRST = {{(32 - PRM_W) {1'b0}}, A_PRM_FIRST[PRM_W+1:2]};
  localparam [31:0] PRM_LAST = {{(32 - PRM_W) {1'b0}}, A_PRM_LAST[PRM_W+1:2]};

  // Byte-strobe merge
  function [DATA_W-1:0] merge;
    input [DATA_W-1:0] old_value;
    input [DATA_W-1:0] new_value;
    input [STRB_W-1:0] strobe;
    integer b;
    begin
      for (b = 0; b < STRB_W; b = b + 1) begin
        merge[b*8+:8] = strobe[b] ? new_value[b*8+:8] : old_value[b*8+:8];
      end
    end
  endfunction

  function [15:0] merge16;
    input [15:0] old_value;
    input [15:0] new_value;
    input [1:0] strobe;
    begin
      merge16[15:8] = strobe[1] ? new_value[15:8] : old_value[15:8];
      merge16[7:0]  = strobe[0] ? new_value[7:0] : old_value[7:0];
    end
  endfunction

  // Address classes
  function is_counter;
    input [ADDR_W-1:0] addr;
    begin
      is_counter = (addr[1:0] == 2'b00) && (((addr >= A_DROP_FIRST) && (addr <= A_DROP_LAST))
          || (addr == A_RX_LO) || (addr == A_RX_HI) || (addr == A_TX_LO)
          || (addr == A_TX_HI) || (addr == A_DELIVERED)
          || ((addr >= A_KIND_BASE) && (addr <= A_KIND_LAST))
          || ((addr >= A_RESULT_BASE) && (addr <= A_RESULT_LAST)));
    end
  endfunction

  function is_param;
    input [ADDR_W-1:0] addr;
    begin
      is_param = (addr[1:0] == 2'b00) && (addr >= A_PRM_FIRST) && (addr <= A_PRM_LAST);
    end
  endfunction

  function is_local;
    input [ADDR_W-1:0] addr;
    begin
      case (addr)
        A_ID, A_CAPS, A_MAC_LO, A_MAC_HI, A_VLAN, A_TICK, A_TS_DIV, A_RTO_MIN, A_RTO_MAX,
        A_RTO_INIT, A_DELACK, A_KEEPALIVE, A_TIME_WAIT, A_RETRY, A_CHACK, A_FREE_PAGES,
        A_EXC_DROPPED, A_SESSION, A_COMMAND, A_CMD_STATUS, A_RB_STATE, A_RB_SND_UNA,
        A_RB_SND_NXT, A_RB_RCV_NXT, A_RB_SND_WND, A_RB_TS_RECENT, A_RB_PEER, A_RB_PAGES:
        is_local = 1'b1;
        default: is_local = 1'b0;
      endcase
    end
  endfunction

  // Global configuration registers
  reg [DATA_W-1:0] mac_lo_reg;
  reg [MAC_HI_W-1:0] mac_hi_reg;
  reg vlan_en_reg;
  reg [`MTOE_VID_W-1:0] vlan_vid_reg;
  reg [15:0] tick_reg;
  reg [15:0] ts_div_reg;
  reg [`MTOE_TIME_W-1:0] rto_min_reg;
  reg [`MTOE_TIME_W-1:0] rto_max_reg;
  reg [`MTOE_TIME_W-1:0] rto_init_reg;
  reg [`MTOE_TIME_W-1:0] delack_reg;
  reg [`MTOE_TIME_W-1:0] keepalive_reg;
  reg [`MTOE_TIME_W-1:0] time_wait_reg;
  reg [7:0] retry_reg;
  reg [15:0] chack_reg;

  // Session window
  reg [SESSION_W-1:0] session_reg;
  reg [DATA_W-1:0] param_reg[PRM_FIRST:PRM_LAST];
  reg prm_valid_reg;
  reg [PRM_W-1:0] prm_addr_reg;
  reg [DATA_W-1:0] prm_data_reg;
  reg [SESSION_W-1:0] prm_session_reg;

  // Command handshake and status
  reg cmd_valid_reg;
  reg [`MTOE_CMD_W-1:0] cmd_op_reg;
  reg [SESSION_W-1:0] cmd_session_reg;
  reg [31:0] cmd_data_reg;
  reg busy_reg;
  reg done_reg;
  reg [`MTOE_REFUSE_W-1:0] refuse_reg;
  reg [`MTOE_CMD_W-1:0] last_op_reg;

  // Readback snapshot
  reg [`MTOE_STATE_W-1:0] rb_state_reg;
  reg [`MTOE_SEQ_W-1:0] rb_snd_una_reg;
  reg [`MTOE_SEQ_W-1:0] rb_snd_nxt_reg;
  reg [`MTOE_SEQ_W-1:0] rb_rcv_nxt_reg;
  reg [`MTOE_SEQ_W-1:0] rb_snd_wnd_reg;
  reg [`MTOE_TS_W-1:0] rb_ts_recent_reg;
  reg [31:0] rb_peer_reg;
  reg [CNT_W-1:0] rb_pages_reg;

  // AXI response state
  reg bvalid_reg;
  reg [1:0] bresp_reg;
  reg rvalid_reg;
  reg [1:0] rresp_reg;
  reg [DATA_W-1:0] rdata_reg;
  reg stat_wait_reg;

  // Write channel
  wire write_take = !rst && s_axil_awvalid && s_axil_wvalid && !bvalid_reg && !prm_valid_reg;
  wire prm_take = prm_valid_reg && prm_ready;
  wire write_local = is_local(s_axil_awaddr);
  wire write_param = is_param(s_axil_awaddr);
  wire write_mapped = write_local || write_param || is_counter(s_axil_awaddr);
  wire write_whole = &s_axil_wstrb;
  wire write_store = write_param && write_whole;
  wire write_okay = write_mapped && !write_param;
  wire [PRM_W-1:0] write_index = s_axil_awaddr[PRM_W+1:2];

  assign s_axil_awready = write_take;
  assign s_axil_wready  = write_take;
  assign s_axil_bvalid  = bvalid_reg;
  assign s_axil_bresp   = bresp_reg;

  always @(posedge clk) begin
    if (rst) begin
      bvalid_reg <= 1'b0;
      bresp_reg  <= RESP_OKAY;
    end else if (write_take && !write_store) begin
      bvalid_reg <= 1'b1;
      bresp_reg  <= write_okay ? RESP_OKAY : RESP_SLVERR;
    end else if (prm_take) begin
      bvalid_reg <= 1'b1;
      bresp_reg  <= RESP_OKAY;
    end else if (s_axil_bready) begin
      bvalid_reg <= 1'b0;
    end
  end

  // Configuration writes
  wire [DATA_W-1:0] cfg_write = s_axil_wdata;
  wire [STRB_W-1:0] cfg_strobe = s_axil_wstrb;
  wire [DATA_W-1:0] mac_hi_word = {{(DATA_W - MAC_HI_W) {1'b0}}, mac_hi_reg};
  wire [DATA_W-1:0] vlan_word = {
    {(DATA_W - VLAN_EN_BIT - 1) {1'b0}},
    vlan_en_reg,
    {(VLAN_EN_BIT - `MTOE_VID_W) {1'b0}},
    vlan_vid_reg
  };
  wire [`MTOE_VID_W-1:0] vid_next = {
    cfg_strobe[1] ? cfg_write[`MTOE_VID_W-1:8] : vlan_vid_reg[`MTOE_VID_W-1:8],
    cfg_strobe[0] ? cfg_write[7:0] : vlan_vid_reg[7:0]
  };

  always @(posedge clk) begin
    if (rst) begin
      mac_lo_reg <= {DATA_W{1'b0}};
      mac_hi_reg <= {MAC_HI_W{1'b0}};
      vlan_en_reg <= 1'b0;
      vlan_vid_reg <= {`MTOE_VID_W{1'b0}};
      tick_reg <= TICK_RESET;
      ts_div_reg <= TS_DIV_RESET;
      rto_min_reg <= RTO_MIN_RESET;
      rto_max_reg <= RTO_MAX_RESET;
      rto_init_reg <= RTO_INIT_RESET;
      delack_reg <= DELACK_RESET;
      keepalive_reg <= KEEPALIVE_RESET;
      time_wait_reg <= TIME_WAIT_RESET;
      retry_reg <= RETRY_RESET;
      chack_reg <= CHACK_RESET;
      session_reg <= {SESSION_W{1'b0}};
    end else if (write_take) begin
      case (s_axil_awaddr)
        A_MAC_LO: mac_lo_reg <= merge(mac_lo_reg, cfg_write, cfg_strobe);
        A_MAC_HI: mac_hi_reg <= merge16(mac_hi_reg, cfg_write[15:0], cfg_strobe[1:0]);
        A_VLAN: begin
          vlan_vid_reg <= vid_next;
          if (cfg_strobe[VLAN_EN_BIT/8]) begin
            vlan_en_reg <= cfg_write[VLAN_EN_BIT];
          end
        end
        A_TICK: tick_reg <= merge16(tick_reg, cfg_write[15:0], cfg_strobe[1:0]);
        A_TS_DIV: ts_div_reg <= merge16(ts_div_reg, cfg_write[15:0], cfg_strobe[1:0]);
        A_RTO_MIN: rto_min_reg <= merge(rto_min_reg, cfg_write, cfg_strobe);
        A_RTO_MAX: rto_max_reg <= merge(rto_max_reg, cfg_write, cfg_strobe);
        A_RTO_INIT: rto_init_reg <= merge(rto_init_reg, cfg_write, cfg_strobe);
        A_DELACK: delack_reg <= merge(delack_reg, cfg_write, cfg_strobe);
        A_KEEPALIVE: keepalive_reg <= merge(keepalive_reg, cfg_write, cfg_strobe);
        A_TIME_WAIT: time_wait_reg <= merge(time_wait_reg, cfg_write, cfg_strobe);
        A_RETRY: begin
          if (cfg_strobe[0]) begin
            retry_reg <= cfg_write[7:0];
          end
        end
        A_CHACK: chack_reg <= merge16(chack_reg, cfg_write[15:0], cfg_strobe[1:0]);
        A_SESSION: begin
          if (cfg_strobe[0]) begin
            session_reg <= cfg_write[SESSION_W-1:0];
          end
        end
        default: ;
      endcase
    end
  end

  assign cfg_mac_addr    = {mac_hi_reg, mac_lo_reg};
  assign cfg_vlan_en     = vlan_en_reg;
  assign cfg_vlan_vid    = vlan_vid_reg;
  assign cfg_tick_div    = tick_reg;
  assign cfg_ts_div      = ts_div_reg;
  assign cfg_rto_min     = rto_min_reg;
  assign cfg_rto_max     = rto_max_reg;
  assign cfg_rto_init    = rto_init_reg;
  assign cfg_delack      = delack_reg;
  assign cfg_keepalive   = keepalive_reg;
  assign cfg_time_wait   = time_wait_reg;
  assign cfg_retry_limit = retry_reg;
  assign cfg_chack_limit = chack_reg;

  // Parameter shadows and broadcast
  genvar prm;
  generate
    for (prm = PRM_FIRST; prm <= PRM_LAST; prm = prm + 1) begin : g_param
      always @(posedge clk) begin
        if (rst) begin
          param_reg[prm] <= {DATA_W{1'b0}};
        end else if (write_take && write_store && (write_index == prm[PRM_W-1:0])) begin
          param_reg[prm] <= s_axil_wdata;
        end
      end
    end
  endgenerate

  // A parameter write holds B and the write channel until every unit has
  // stored it. The template unit holds it while a build must still read the
  // old parameters for an owed RST.
  always @(posedge clk) begin
    if (rst) begin
      prm_valid_reg <= 1'b0;
      prm_addr_reg <= {PRM_W{1'b0}};
      prm_data_reg <= {DATA_W{1'b0}};
      prm_session_reg <= {SESSION_W{1'b0}};
    end else if (write_take && write_store) begin
      prm_valid_reg <= 1'b1;
      prm_addr_reg <= write_index;
      prm_data_reg <= s_axil_wdata;
      prm_session_reg <= session_reg;
    end else if (prm_ready) begin
      prm_valid_reg <= 1'b0;
    end
  end

  assign prm_valid   = prm_valid_reg;
  assign prm_session = prm_session_reg;
  assign prm_addr    = prm_addr_reg;
  assign prm_data    = prm_data_reg;

  // Command start and status
  wire [`MTOE_CMD_W-1:0] write_op = s_axil_wdata[`MTOE_CMD_W-1:0];
  wire command_write = write_take && (s_axil_awaddr == A_COMMAND) && s_axil_wstrb[0];
  wire command_busy = busy_reg && !cmd_done;

  always @(posedge clk) begin
    if (rst) begin
      cmd_valid_reg <= 1'b0;
      cmd_op_reg <= `MTOE_CMD_NONE;
      cmd_session_reg <= {SESSION_W{1'b0}};
      cmd_data_reg <= 32'd0;
      busy_reg <= 1'b0;
      done_reg <= 1'b0;
      refuse_reg <= `MTOE_REFUSE_NONE;
      last_op_reg <= `MTOE_CMD_NONE;
    end else begin
      if (cmd_valid_reg && cmd_ready) begin
        cmd_valid_reg <= 1'b0;
      end
      if (cmd_done) begin
        busy_reg <= 1'b0;
        done_reg <= 1'b1;
        refuse_reg <= cmd_refuse;
        last_op_reg <= cmd_op_reg;
      end

      // A write that finds a command in progress is refused here and never
      // reaches the connection manager, so the status shows the refusal until
      // the running command ends and replaces it.
      if (command_write && command_busy) begin
        done_reg <= 1'b1;
        refuse_reg <= `MTOE_REFUSE_BUSY;
        last_op_reg <= write_op;
      end else if (command_write) begin
        cmd_valid_reg <= 1'b1;
        cmd_op_reg <= write_op;
        cmd_session_reg <= session_reg;
        busy_reg <= 1'b1;
        done_reg <= 1'b0;
        refuse_reg <= `MTOE_REFUSE_NONE;
        last_op_reg <= write_op;
        case (write_op)
          `MTOE_CMD_OPEN: cmd_data_reg <= param_reg[A_ISN[PRM_W+1:2]];
          `MTOE_CMD_WINDOW: cmd_data_reg <= param_reg[A_RCV_WND[PRM_W+1:2]];
          default: cmd_data_reg <= 32'd0;
        endcase
      end
    end
  end

  assign cmd_valid   = cmd_valid_reg;
  assign cmd_op      = cmd_op_reg;
  assign cmd_session = cmd_session_reg;
  assign cmd_data    = cmd_data_reg;

  // Readback snapshot
  always @(posedge clk) begin
    if (rst) begin
      rb_state_reg <= `MTOE_ST_CLOSED;
      rb_snd_una_reg <= {`MTOE_SEQ_W{1'b0}};
      rb_snd_nxt_reg <= {`MTOE_SEQ_W{1'b0}};
      rb_rcv_nxt_reg <= {`MTOE_SEQ_W{1'b0}};
      rb_snd_wnd_reg <= {`MTOE_SEQ_W{1'b0}};
      rb_ts_recent_reg <= {`MTOE_TS_W{1'b0}};
      rb_peer_reg <= 32'd0;
      rb_pages_reg <= {CNT_W{1'b0}};
    end else if (rb_valid) begin
      rb_state_reg <= rb_state;
      rb_snd_una_reg <= rb_snd_una;
      rb_snd_nxt_reg <= rb_snd_nxt;
      rb_rcv_nxt_reg <= rb_rcv_nxt;
      rb_snd_wnd_reg <= rb_snd_wnd;
      rb_ts_recent_reg <= rb_ts_recent;
      rb_peer_reg <= rb_peer;
      rb_pages_reg <= rb_pages;
    end
  end

  // Read channel
  wire read_take = !rst && s_axil_arvalid && !rvalid_reg && !stat_wait_reg;
  wire read_counter = is_counter(s_axil_araddr);
  wire read_mapped = read_counter || is_local(s_axil_araddr) || is_param(s_axil_araddr);
  wire [PRM_W-1:0] read_index = s_axil_araddr[PRM_W+1:2];
  wire [31:0] caps_word = {PAGES[15:0], SESSIONS[15:0]};
  wire [31:0] status_word = {
    {(DATA_W - STATUS_OP_LSB - `MTOE_CMD_W) {1'b0}},
    last_op_reg,
    refuse_reg,
    {(STATUS_REFUSE_LSB - STATUS_DONE_BIT - 1) {1'b0}},
    done_reg,
    busy_reg
  };

  reg [DATA_W-1:0] read_word;

  always @(*) begin
    read_word = {DATA_W{1'b0}};
    if (is_param(s_axil_araddr)) begin
      read_word = param_reg[read_index];
    end
    case (s_axil_araddr)
      A_ID: read_word = `MTOE_ID_VALUE;
      A_CAPS: read_word = caps_word;
      A_MAC_LO: read_word = mac_lo_reg;
      A_MAC_HI: read_word = mac_hi_word;
      A_VLAN: read_word = vlan_word;
      A_TICK: read_word = {16'd0, tick_reg};
      A_TS_DIV: read_word = {16'd0, ts_div_reg};
      A_RTO_MIN: read_word = rto_min_reg;
      A_RTO_MAX: read_word = rto_max_reg;
      A_RTO_INIT: read_word = rto_init_reg;
      A_DELACK: read_word = delack_reg;
      A_KEEPALIVE: read_word = keepalive_reg;
      A_TIME_WAIT: read_word = time_wait_reg;
      A_RETRY: read_word = {24'd0, retry_reg};
      A_CHACK: read_word = {16'd0, chack_reg};
      A_FREE_PAGES: read_word = {{(DATA_W - PAGE_W - 1) {1'b0}}, buf_free_pages};
      A_EXC_DROPPED: read_word = exc_dropped;
      A_SESSION: read_word = {{(DATA_W - SESSION_W) {1'b0}}, session_reg};
      A_CMD_STATUS: read_word = status_word;
      A_RB_STATE: read_word = {{(DATA_W - `MTOE_STATE_W) {1'b0}}, rb_state_reg};
      A_RB_SND_UNA: read_word = rb_snd_una_reg;
      A_RB_SND_NXT: read_word = rb_snd_nxt_reg;
      A_RB_RCV_NXT: read_word = rb_rcv_nxt_reg;
      A_RB_SND_WND: read_word = rb_snd_wnd_reg;
      A_RB_TS_RECENT: read_word = rb_ts_recent_reg;
      A_RB_PEER: read_word = rb_peer_reg;
      A_RB_PAGES: read_word = {{(DATA_W - CNT_W) {1'b0}}, rb_pages_reg};
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      rvalid_reg <= 1'b0;
      rresp_reg <= RESP_OKAY;
      rdata_reg <= {DATA_W{1'b0}};
      stat_wait_reg <= 1'b0;
    end else begin
      if (s_axil_rready && rvalid_reg) begin
        rvalid_reg <= 1'b0;
      end
      if (stat_wait_reg) begin
        stat_wait_reg <= 1'b0;
        rvalid_reg <= 1'b1;
        rresp_reg <= RESP_OKAY;
        rdata_reg <= stat_rd_data;
      end
      if (read_take && read_counter) begin
        stat_wait_reg <= 1'b1;
      end else if (read_take) begin
        rvalid_reg <= 1'b1;
        rresp_reg  <= read_mapped ? RESP_OKAY : RESP_SLVERR;
        rdata_reg  <= read_word;
      end
    end
  end

  assign s_axil_arready = read_take;
  assign s_axil_rvalid  = rvalid_reg;
  assign s_axil_rresp   = rresp_reg;
  assign s_axil_rdata   = rdata_reg;
  assign stat_rd_en     = read_take && read_counter;
  assign stat_rd_addr   = s_axil_araddr;

endmodule
