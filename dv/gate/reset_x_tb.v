// Gate-level reset check: every control output known after reset from X
`timescale 1ns / 1ps
`include "mtoe_defs.vh"

module reset_x_tb;

  parameter SESSIONS = `MTOE_SESSIONS;
  parameter SESSION_W = 5;
  parameter RESET_CYCLES = 4;
  parameter CHECK_CYCLES = 200;

  reg clk = 1'b0;
  reg rst = 1'b1;

  wire s_mac_rx_tready;
  wire [`MTOE_DATA_W-1:0] m_mac_tx_tdata;
  wire [`MTOE_KEEP_W-1:0] m_mac_tx_tkeep;
  wire m_mac_tx_tvalid;
  wire m_mac_tx_tlast;
  wire m_mac_tx_tuser;
  wire s_start_ready;
  wire s_order_tready;
  wire m_result_valid;
  wire [SESSION_W-1:0] m_result_session;
  wire [`MTOE_RESULT_W-1:0] m_result_code;
  wire [`MTOE_SEQ_W-1:0] m_result_seq;
  wire [SESSIONS*`MTOE_TYPES-1:0] order_ready;
  wire [`MTOE_DATA_W-1:0] m_strat_tdata;
  wire [`MTOE_KEEP_W-1:0] m_strat_tkeep;
  wire m_strat_tvalid;
  wire m_strat_tlast;
  wire [SESSION_W-1:0] m_strat_tdest;
  wire m_strat_tuser;
  wire s_axil_awready;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire [`MTOE_AXIL_DATA_W-1:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  wire [`MTOE_EXC_W-1:0] m_exc_tdata;
  wire m_exc_tvalid;

  // Every input but the clock and reset is held at zero, so an unknown
  // output can only come from state that reset failed to clear.
  mtoe_top dut (
      .clk             (clk),
      .rst             (rst),
      .s_mac_rx_tdata  ({`MTOE_DATA_W{1'b0}}),
      .s_mac_rx_tkeep  ({`MTOE_KEEP_W{1'b0}}),
      .s_mac_rx_tvalid (1'b0),
      .s_mac_rx_tready (s_mac_rx_tready),
      .s_mac_rx_tlast  (1'b0),
      .s_mac_rx_tuser  (1'b0),
      .m_mac_tx_tdata  (m_mac_tx_tdata),
      .m_mac_tx_tkeep  (m_mac_tx_tkeep),
      .m_mac_tx_tvalid (m_mac_tx_tvalid),
      .m_mac_tx_tready (1'b0),
      .m_mac_tx_tlast  (m_mac_tx_tlast),
      .m_mac_tx_tuser  (m_mac_tx_tuser),
      .s_start_valid   (1'b0),
      .s_start_ready   (s_start_ready),
      .s_start_session ({SESSION_W{1'b0}}),
      .s_start_type    ({`MTOE_TYPE_W{1'b0}}),
      .s_order_tdata   ({`MTOE_DATA_W{1'b0}}),
      .s_order_tkeep   ({`MTOE_KEEP_W{1'b0}}),
      .s_order_tvalid  (1'b0),
      .s_order_tready  (s_order_tready),
      .s_order_tlast   (1'b0),
      .s_late_valid    (1'b0),
      .s_late_beat     ({`MTOE_BEAT_W{1'b0}}),
      .s_late_mask     ({`MTOE_KEEP_W{1'b0}}),
      .s_late_data     ({`MTOE_DATA_W{1'b0}}),
      .order_commit    (1'b0),
      .order_abort     (1'b0),
      .m_result_valid  (m_result_valid),
      .m_result_session(m_result_session),
      .m_result_code   (m_result_code),
      .m_result_seq    (m_result_seq),
      .order_ready     (order_ready),
      .m_strat_tdata   (m_strat_tdata),
      .m_strat_tkeep   (m_strat_tkeep),
      .m_strat_tvalid  (m_strat_tvalid),
      .m_strat_tlast   (m_strat_tlast),
      .m_strat_tdest   (m_strat_tdest),
      .m_strat_tuser   (m_strat_tuser),
      .s_axil_awaddr   ({`MTOE_AXIL_ADDR_W{1'b0}}),
      .s_axil_awvalid  (1'b0),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    ({`MTOE_AXIL_DATA_W{1'b0}}),
      .s_axil_wstrb    ({(`MTOE_AXIL_DATA_W / 8) {1'b0}}),
      .s_axil_wvalid   (1'b0),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (1'b0),
      .s_axil_araddr   ({`MTOE_AXIL_ADDR_W{1'b0}}),
      .s_axil_arvalid  (1'b0),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (1'b0),
      .m_exc_tdata     (m_exc_tdata),
      .m_exc_tvalid    (m_exc_tvalid),
      .m_exc_tready    (1'b0)
  );

  wire [15:0] handshakes = {
    s_mac_rx_tready,
    m_mac_tx_tvalid,
    m_mac_tx_tlast,
    m_mac_tx_tuser,
    s_start_ready,
    s_order_tready,
    m_result_valid,
    m_strat_tvalid,
    m_strat_tlast,
    m_strat_tuser,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_exc_tvalid
  };

  always #1.5 clk = ~clk;

  integer cycle;
  integer errors;

  // Sample before each rising edge, from the second reset cycle on
  initial begin
    errors = 0;
    for (cycle = 0; cycle < RESET_CYCLES + CHECK_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #2.5;
      if (cycle == RESET_CYCLES - 1) rst = 1'b0;
      if (^handshakes === 1'bx || ^order_ready === 1'bx) begin
        if (errors < 10)
          $display(
              "cycle %0d rst %b: unknown control output handshakes=%b order_ready=%b",
              cycle,
              rst,
              handshakes,
              order_ready
          );
        errors = errors + 1;
      end
    end
    if (errors == 0) $display("PASS: control outputs known from the second reset cycle on");
    else $display("FAIL: %0d cycles with an unknown control output", errors);
    $finish;
  end

endmodule
