// Statistics counters in a 1R1W regfile
//
// Count events land in small per-counter deltas in flops, and a sweep folds
// each nonzero delta into its regfile word with a read-modify-write, one word
// a cycle. A host read borrows the read port for a cycle and returns the word
// plus its delta. The 32-bit counters saturate and the two 64-bit frame
// counters wrap, with the high half latched when the low half is read.
`include "mtoe_defs.vh"

module mtoe_stats (
    input wire clk,
    input wire rst,

    input wire                      st_rx_valid,
    input wire [`MTOE_REASON_W-1:0] st_rx_reason,
    input wire                      st_tcp_valid,
    input wire [`MTOE_REASON_W-1:0] st_tcp_reason,
    input wire                      st_deliver_valid,

    input wire                   txs_valid,
    input wire [`MTOE_STX_W-1:0] txs_kind,

    input wire                      m_result_valid,
    input wire [`MTOE_RESULT_W-1:0] m_result_code,

    input  wire                         stat_rd_en,
    input  wire [`MTOE_AXIL_ADDR_W-1:0] stat_rd_addr,
    output wire [`MTOE_AXIL_DATA_W-1:0] stat_rd_data
);

  localparam COUNT_W = `MTOE_AXIL_DATA_W;
  localparam WIDE_W = 2 * COUNT_W;
  localparam ADDR_W = `MTOE_AXIL_ADDR_W;
  localparam INDEX_W = 6;
  localparam SLOTS = 1 << INDEX_W;
  localparam REASONS = `MTOE_REASONS;
  localparam KINDS = `MTOE_STX_KINDS;
  localparam RESULTS = 1 << `MTOE_RESULT_W;

  // Delta widths. The sweep comes back to a counter within 96 cycles (64
  // slots, and at most one host read in three cycles), and a drop reason can
  // take one event from each source in a cycle.
  localparam DELTA_W = 8;
  localparam SINGLE_W = 7;

  // Regfile slots. A drop reason is its own slot, and reason 0 from the
  // parser is a frame that passed, so slot 0 is the receive frame count.
  localparam SLOT_TX = 24;
  localparam SLOT_DELIVERED = 25;
  localparam SLOT_KIND = 32;
  localparam SLOT_RESULT = 48;
  localparam [INDEX_W-1:0] INDEX_RX = 0;
  localparam [INDEX_W-1:0] INDEX_TX = SLOT_TX;
  localparam [INDEX_W-1:0] INDEX_DELIVERED = SLOT_DELIVERED;
  localparam [INDEX_W-1:0] INDEX_KIND = SLOT_KIND;
  localparam [INDEX_W-1:0] INDEX_RESULT = SLOT_RESULT;

  // Address groups: the drop block is 128 bytes, kinds 64, results 32
  localparam DROP_SHIFT = 7;
  localparam KIND_SHIFT = 6;
  localparam RESULT_SHIFT = 5;
  localparam [ADDR_W-1:0] DROP_BASE = `MTOE_REG_DROP_BASE;
  localparam [ADDR_W-1:0] KIND_BASE = `MTOE_REG_TX_KIND_BASE;
  localparam [ADDR_W-1:0] RESULT_BASE = `MTOE_REG_RESULT_BASE;
  localparam [ADDR_W-1:0] RX_LO = `MTOE_REG_RX_FRAMES_LO;
  localparam [ADDR_W-1:0] RX_HI = `MTOE_REG_RX_FRAMES_HI;
  localparam [ADDR_W-1:0] TX_LO = `MTOE_REG_TX_FRAMES_LO;
  localparam [ADDR_W-1:0] TX_HI = `MTOE_REG_TX_FRAMES_HI;
  localparam [ADDR_W-1:0] DELIVERED = `MTOE_REG_RX_DELIVERED;

  // Read sources
  localparam [1:0] OUT_SUM = 2'd0;
  localparam [1:0] OUT_RX_HI = 2'd1;
  localparam [1:0] OUT_TX_HI = 2'd2;
  localparam [1:0] OUT_NONE = 2'd3;

  // Events per slot, zero to two
  reg [1:0] event_add[0:SLOTS-1];
  integer i;

  always @* begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      event_add[i] = 2'd0;
    end
    for (i = 0; i < REASONS; i = i + 1) begin
      event_add[i] = {1'b0, st_rx_valid && (st_rx_reason == i[`MTOE_REASON_W-1:0])} +
          {1'b0, st_tcp_valid && (st_tcp_reason == i[`MTOE_REASON_W-1:0]) && (i != 0)};
    end
    for (i = 0; i < KINDS; i = i + 1) begin
      event_add[SLOT_KIND+i] = {1'b0, txs_valid && (txs_kind == i[`MTOE_STX_W-1:0])};
    end
    for (i = 0; i < RESULTS; i = i + 1) begin
      event_add[SLOT_RESULT+i] = {1'b0, m_result_valid && (m_result_code == i[`MTOE_RESULT_W-1:0])};
    end
    event_add[INDEX_TX]        = {1'b0, txs_valid};
    event_add[INDEX_DELIVERED] = {1'b0, st_deliver_valid};
  end

  // Host read decode
  wire in_drop = (stat_rd_addr[ADDR_W-1:DROP_SHIFT] == DROP_BASE[ADDR_W-1:DROP_SHIFT]);
  wire in_kind = (stat_rd_addr[ADDR_W-1:KIND_SHIFT] == KIND_BASE[ADDR_W-1:KIND_SHIFT]);
  wire in_result = (stat_rd_addr[ADDR_W-1:RESULT_SHIFT] == RESULT_BASE[ADDR_W-1:RESULT_SHIFT]);

  reg [INDEX_W-1:0] host_index;
  reg host_slot;
  reg [1:0] host_out;

  always @* begin
    host_index = {INDEX_W{1'b0}};
    host_slot  = 1'b0;
    host_out   = OUT_NONE;
    if (in_drop && (stat_rd_addr[DROP_SHIFT-1:2] < REASONS) &&
        (stat_rd_addr[DROP_SHIFT-1:2] != 0)) begin
      host_index = {{(INDEX_W - DROP_SHIFT + 2) {1'b0}}, stat_rd_addr[DROP_SHIFT-1:2]};
      host_slot  = 1'b1;
    end
    if (in_kind && (stat_rd_addr[KIND_SHIFT-1:2] < KINDS)) begin
      host_index = INDEX_KIND | {{(INDEX_W - KIND_SHIFT + 2) {1'b0}}, stat_rd_addr[KIND_SHIFT-1:2]};
      host_slot = 1'b1;
    end
    if (in_result) begin
      host_index = INDEX_RESULT |
          {{(INDEX_W - RESULT_SHIFT + 2) {1'b0}}, stat_rd_addr[RESULT_SHIFT-1:2]};
      host_slot = 1'b1;
    end
    case (stat_rd_addr)
      RX_LO: begin
        host_index = INDEX_RX;
        host_slot  = 1'b1;
      end
      TX_LO: begin
        host_index = INDEX_TX;
        host_slot  = 1'b1;
      end
      DELIVERED: begin
        host_index = INDEX_DELIVERED;
        host_slot  = 1'b1;
      end
      RX_HI:   host_out = OUT_RX_HI;
      TX_HI:   host_out = OUT_TX_HI;
      default: ;
    endcase
    if (host_slot) begin
      host_out = OUT_SUM;
    end
  end

  // Slot pick: a host read, else the sweep
  reg [INDEX_W-1:0] sweep_reg;
  reg init_reg;
  wire [DELTA_W*SLOTS-1:0] delta_flat;
  wire [SLOTS-1:0] delta_busy;

  wire host_issue = stat_rd_en && host_slot;
  wire sweep_issue = !host_issue && (init_reg || delta_busy[sweep_reg]);
  wire issue = host_issue || sweep_issue;
  wire [INDEX_W-1:0] issue_index = host_issue ? host_index : sweep_reg;
  wire [DELTA_W-1:0] issue_amount = delta_flat[issue_index*DELTA_W+:DELTA_W];

  always @(posedge clk) begin
    if (rst) begin
      sweep_reg <= {INDEX_W{1'b0}};
      init_reg  <= 1'b1;
    end else if (!host_issue) begin
      sweep_reg <= sweep_reg + 1'b1;
      if (sweep_reg == SLOTS[INDEX_W-1:0] - 1'b1) begin
        init_reg <= 1'b0;
      end
    end
  end

  // Per-counter deltas, cleared by the sweep that folds them
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_delta
      localparam USED = (slot < REASONS) || (slot == SLOT_TX) || (slot == SLOT_DELIVERED) ||
          ((slot >= SLOT_KIND) && (slot < SLOT_KIND + KINDS)) ||
          ((slot >= SLOT_RESULT) && (slot < SLOT_RESULT + RESULTS));
      localparam WIDTH = ((slot > 0) && (slot < REASONS)) ? DELTA_W : SINGLE_W;
      localparam [INDEX_W-1:0] SLOT_INDEX = slot;
      if (USED) begin : g_used
        reg  [WIDTH-1:0] delta_reg;
        wire             drain = sweep_issue && (sweep_reg == SLOT_INDEX);

        always @(posedge clk) begin
          if (rst) begin
            delta_reg <= {WIDTH{1'b0}};
          end else begin
            delta_reg <= (drain ? {WIDTH{1'b0}} : delta_reg) +
                {{(WIDTH - 2) {1'b0}}, event_add[slot]};
          end
        end

        assign delta_flat[slot*DELTA_W+:DELTA_W] = {{(DELTA_W - WIDTH) {1'b0}}, delta_reg};
        assign delta_busy[slot] = (delta_reg != {WIDTH{1'b0}});
      end else begin : g_unused
        assign delta_flat[slot*DELTA_W+:DELTA_W] = {DELTA_W{1'b0}};
        assign delta_busy[slot] = 1'b0;
      end
    end
  endgenerate

  // Update stage
  reg upd_valid_reg;
  reg upd_write_reg;
  reg upd_fresh_reg;
  reg upd_forward_reg;
  reg [INDEX_W-1:0] upd_index_reg;
  reg [DELTA_W-1:0] upd_amount_reg;
  reg [1:0] out_sel_reg;
  reg [WIDE_W-1:0] last_value_reg;
  reg [COUNT_W-1:0] rx_hi_hold_reg;
  reg [COUNT_W-1:0] tx_hi_hold_reg;

  wire [WIDE_W-1:0] ram_rdata;
  wire upd_we = upd_valid_reg && upd_write_reg;
  reg [WIDE_W-1:0] upd_value;

  // An entry the first sweep has not reached yet still holds whatever the
  // regfile powered up with, so it is read as zero.
  wire issue_fresh = init_reg && (issue_index >= sweep_reg);

  always @(posedge clk) begin
    if (rst) begin
      upd_valid_reg <= 1'b0;
      upd_write_reg <= 1'b0;
      out_sel_reg   <= OUT_NONE;
    end else begin
      upd_valid_reg <= issue;
      upd_write_reg <= sweep_issue;
      out_sel_reg   <= stat_rd_en ? host_out : OUT_NONE;
    end
    upd_fresh_reg   <= issue_fresh;
    upd_forward_reg <= upd_we && (upd_index_reg == issue_index);
    upd_index_reg   <= issue_index;
    upd_amount_reg  <= issue_amount;
    last_value_reg  <= upd_value;
  end

  // The regfile returns the old word when it is read in the cycle it is
  // written, so that write is taken from the copy instead.
  wire [WIDE_W-1:0] upd_base = upd_fresh_reg ? {WIDE_W{1'b0}} :
      upd_forward_reg ? last_value_reg : ram_rdata;
  wire upd_wide = (upd_index_reg == INDEX_RX) || (upd_index_reg == INDEX_TX);
  wire [WIDE_W-1:0] wide_sum = upd_base + {{(WIDE_W - DELTA_W) {1'b0}}, upd_amount_reg};
  wire [COUNT_W:0] narrow_sum = {1'b0, upd_base[COUNT_W-1:0]} +
      {{(COUNT_W + 1 - DELTA_W) {1'b0}}, upd_amount_reg};

  always @* begin
    if (upd_wide) begin
      upd_value = wide_sum;
    end else if (narrow_sum[COUNT_W]) begin
      upd_value = {{COUNT_W{1'b0}}, {COUNT_W{1'b1}}};
    end else begin
      upd_value = {{COUNT_W{1'b0}}, narrow_sum[COUNT_W-1:0]};
    end
  end

  mtoe_ram_1r1w #(
      .WIDTH (WIDE_W),
      .DEPTH (SLOTS),
      .ADDR_W(INDEX_W),
      .MACRO (`MTOE_MACRO_RF_128X64)
  ) u_ram (
      .clk  (clk),
      .re   (issue),
      .raddr(issue_index),
      .rdata(ram_rdata),
      .we   (upd_we),
      .waddr(upd_index_reg),
      .wdata(upd_value)
  );

  // High-half holds
  wire host_done = upd_valid_reg && !upd_write_reg;

  always @(posedge clk) begin
    if (rst) begin
      rx_hi_hold_reg <= {COUNT_W{1'b0}};
      tx_hi_hold_reg <= {COUNT_W{1'b0}};
    end else if (host_done) begin
      if (upd_index_reg == INDEX_RX) begin
        rx_hi_hold_reg <= upd_value[WIDE_W-1:COUNT_W];
      end
      if (upd_index_reg == INDEX_TX) begin
        tx_hi_hold_reg <= upd_value[WIDE_W-1:COUNT_W];
      end
    end
  end

  // Read data, valid in the cycle after stat_rd_en
  reg [COUNT_W-1:0] read_word;

  always @* begin
    case (out_sel_reg)
      OUT_SUM:   read_word = upd_value[COUNT_W-1:0];
      OUT_RX_HI: read_word = rx_hi_hold_reg;
      OUT_TX_HI: read_word = tx_hi_hold_reg;
      default:   read_word = {COUNT_W{1'b0}};
    endcase
  end

  assign stat_rd_data = read_word;

endmodule
