// Exception stream to the host
//
// Records raised in one cycle enter an eight-entry arrival queue together,
// session engine first, then the controller, then the connection manager, so
// the stream keeps arrival order exactly. One record per cycle moves on into
// a 128-entry queue held in a register-file macro. We read its head ahead into
// the RAM's output register and move it from there into a flop that drives
// the stream, so a stalled beat never changes. A source never waits, and a
// record that finds no room in the arrival queue is dropped and counted.
`include "mtoe_defs.vh"

module mtoe_exc (
    input wire clk,
    input wire rst,

    input wire                   exc_tcp_valid,
    input wire [`MTOE_EXC_W-1:0] exc_tcp_data,
    input wire                   exc_spec_valid,
    input wire [`MTOE_EXC_W-1:0] exc_spec_data,
    input wire                   exc_conn_valid,
    input wire [`MTOE_EXC_W-1:0] exc_conn_data,

    output wire [`MTOE_EXC_W-1:0] m_exc_tdata,
    output wire                   m_exc_tvalid,
    input  wire                   m_exc_tready,

    output wire [31:0] exc_dropped
);

  localparam SOURCES = 3;
  localparam ARRIVE_DEPTH = 8;
  localparam ARRIVE_PTR_W = 3;
  localparam ARRIVE_COUNT_W = 4;
  localparam QUEUE_DEPTH = 128;
  localparam QUEUE_ADDR_W = 7;
  localparam QUEUE_COUNT_W = 8;
  localparam DROP_W = 32;

  wire [            SOURCES-1:0] src_valid;
  wire [SOURCES*`MTOE_EXC_W-1:0] src_data;
  wire [            SOURCES-1:0] src_ready;

  assign src_valid = {exc_conn_valid, exc_spec_valid, exc_tcp_valid};
  assign src_data  = {exc_conn_data, exc_spec_data, exc_tcp_data};

  // Arrival queue
  reg [`MTOE_EXC_W-1:0] arrive_reg[0:ARRIVE_DEPTH-1];
  reg [ARRIVE_PTR_W-1:0] arrive_wr_ptr_reg;
  reg [ARRIVE_PTR_W-1:0] arrive_rd_ptr_reg;
  reg [ARRIVE_COUNT_W-1:0] arrive_count_reg;
  reg [QUEUE_COUNT_W-1:0] queue_count_reg;

  wire queue_room = (queue_count_reg != QUEUE_DEPTH[QUEUE_COUNT_W-1:0]);
  wire merge = (arrive_count_reg != {ARRIVE_COUNT_W{1'b0}}) && queue_room;
  wire [`MTOE_EXC_W-1:0] merge_data = arrive_reg[arrive_rd_ptr_reg];

  // Free entries count the one leaving in this cycle
  wire [ARRIVE_COUNT_W-1:0] arrive_free = ARRIVE_DEPTH[ARRIVE_COUNT_W-1:0] - arrive_count_reg
      + {{(ARRIVE_COUNT_W - 1) {1'b0}}, merge};

  // Each record takes the slot after those of the higher sources
  wire [1:0] rank_spec = {1'b0, src_valid[0]};
  wire [1:0] rank_conn = {1'b0, src_valid[0]} + {1'b0, src_valid[1]};

  assign src_ready[0] = (arrive_free != {ARRIVE_COUNT_W{1'b0}});
  assign src_ready[1] = ({{(ARRIVE_COUNT_W - 2) {1'b0}}, rank_spec} < arrive_free);
  assign src_ready[2] = ({{(ARRIVE_COUNT_W - 2) {1'b0}}, rank_conn} < arrive_free);

  wire [SOURCES-1:0] accept = src_valid & src_ready;
  wire [1:0] accept_count = {1'b0, accept[0]} + {1'b0, accept[1]} + {1'b0, accept[2]};

  genvar slot;
  generate
    for (slot = 0; slot < ARRIVE_DEPTH; slot = slot + 1) begin : g_arrive
      wire [ARRIVE_PTR_W-1:0] offset = slot[ARRIVE_PTR_W-1:0] - arrive_wr_ptr_reg;

      always @(posedge clk) begin
        if (accept[0] && (offset == {ARRIVE_PTR_W{1'b0}})) begin
          arrive_reg[slot] <= src_data[0+:`MTOE_EXC_W];
        end else if (accept[1] && (offset == {{(ARRIVE_PTR_W - 2) {1'b0}}, rank_spec})) begin
          arrive_reg[slot] <= src_data[`MTOE_EXC_W+:`MTOE_EXC_W];
        end else if (accept[2] && (offset == {{(ARRIVE_PTR_W - 2) {1'b0}}, rank_conn})) begin
          arrive_reg[slot] <= src_data[2*`MTOE_EXC_W+:`MTOE_EXC_W];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      arrive_wr_ptr_reg <= {ARRIVE_PTR_W{1'b0}};
      arrive_rd_ptr_reg <= {ARRIVE_PTR_W{1'b0}};
      arrive_count_reg  <= {ARRIVE_COUNT_W{1'b0}};
    end else begin
      arrive_wr_ptr_reg <= arrive_wr_ptr_reg + {{(ARRIVE_PTR_W - 2) {1'b0}}, accept_count};
      if (merge) begin
        arrive_rd_ptr_reg <= arrive_rd_ptr_reg + 1'b1;
      end
      arrive_count_reg <= arrive_count_reg + {{(ARRIVE_COUNT_W - 2) {1'b0}}, accept_count}
          - {{(ARRIVE_COUNT_W - 1) {1'b0}}, merge};
    end
  end

  // Stream queue
  reg [QUEUE_ADDR_W-1:0] write_ptr_reg;
  reg [QUEUE_ADDR_W-1:0] read_ptr_reg;
  reg prefetch_valid_reg;
  reg out_valid_reg;
  reg [`MTOE_EXC_W-1:0] out_data_reg;

  wire out_pop = out_valid_reg && m_exc_tready;
  wire out_load = prefetch_valid_reg && (!out_valid_reg || out_pop);
  wire queue_read = (queue_count_reg != {QUEUE_COUNT_W{1'b0}}) && (!prefetch_valid_reg || out_load);
  wire [`MTOE_EXC_W-1:0] queue_rdata;

  mtoe_ram_1r1w #(
      .WIDTH (`MTOE_EXC_W),
      .DEPTH (QUEUE_DEPTH),
      .ADDR_W(QUEUE_ADDR_W),
      .MACRO (`MTOE_MACRO_RF_128X64)
  ) u_queue (
      .clk  (clk),
      .re   (queue_read),
      .raddr(read_ptr_reg),
      .rdata(queue_rdata),
      .we   (merge),
      .waddr(write_ptr_reg),
      .wdata(merge_data)
  );

  always @(posedge clk) begin
    if (rst) begin
      write_ptr_reg <= {QUEUE_ADDR_W{1'b0}};
      read_ptr_reg <= {QUEUE_ADDR_W{1'b0}};
      queue_count_reg <= {QUEUE_COUNT_W{1'b0}};
    end else begin
      if (merge) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (queue_read) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      if (merge && !queue_read) begin
        queue_count_reg <= queue_count_reg + 1'b1;
      end else if (queue_read && !merge) begin
        queue_count_reg <= queue_count_reg - 1'b1;
      end
    end
  end

  // Read-ahead and output beat
  always @(posedge clk) begin
    if (rst) begin
      prefetch_valid_reg <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      if (queue_read) begin
        prefetch_valid_reg <= 1'b1;
      end else if (out_load) begin
        prefetch_valid_reg <= 1'b0;
      end
      if (out_load) begin
        out_valid_reg <= 1'b1;
      end else if (out_pop) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      out_data_reg <= queue_rdata;
    end
  end

  assign m_exc_tvalid = out_valid_reg;
  assign m_exc_tdata  = out_data_reg;

  // Dropped records
  reg [DROP_W-1:0] dropped_reg;
  wire [SOURCES-1:0] drop = src_valid & ~src_ready;
  wire [1:0] drop_step = {1'b0, drop[0]} + {1'b0, drop[1]} + {1'b0, drop[2]};
  wire [DROP_W:0] drop_sum = {1'b0, dropped_reg} + {{(DROP_W - 1) {1'b0}}, drop_step};

  always @(posedge clk) begin
    if (rst) begin
      dropped_reg <= {DROP_W{1'b0}};
    end else if (drop != {SOURCES{1'b0}}) begin
      dropped_reg <= drop_sum[DROP_W] ? {DROP_W{1'b1}} : drop_sum[DROP_W-1:0];
    end
  end

  assign exc_dropped = dropped_reg;

endmodule
