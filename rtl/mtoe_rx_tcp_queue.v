// Session-engine request queue: one bundle of up to SLOTS items per event, one item out per cycle
//
// Bundles wait in a small FIFO, the items of the head bundle leave lowest slot
// first, and a bundle that finds the FIFO full is dropped. m_valid and m_item
// come straight from flops, because the engine's clock tree leaves no room for
// the read mux and the slot pick after the clock edge. We work out the next
// cycle's head bundle and pending slots instead, taking the input bundle when
// it becomes the head, and load the item they select.
`include "mtoe_defs.vh"

module mtoe_rx_tcp_queue #(
    parameter SLOTS   = 3,
    parameter ITEM_W  = 32,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input wire clk,
    input wire rst,

    input wire [       SLOTS-1:0] s_slot_valid,
    input wire [SLOTS*ITEM_W-1:0] s_items,

    output wire               m_valid,
    output wire [ ITEM_W-1:0] m_item,
    output wire [COUNT_W-1:0] count,
    output wire               full
);

  localparam ENTRY_W = SLOTS + SLOTS * ITEM_W;
  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [PTR_W-1:0] LAST_PTR = DEPTH[PTR_W-1:0] - 1'b1;

  reg [ENTRY_W-1:0] mem_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [SLOTS-1:0] pending_reg;
  reg m_valid_reg;
  reg [ITEM_W-1:0] m_item_reg;

  // Push and pop
  wire s_ready = (count_reg != DEPTH[COUNT_W-1:0]);
  wire push = (s_slot_valid != {SLOTS{1'b0}}) && s_ready;
  wire [SLOTS-1:0] pick = pending_reg & (~pending_reg + 1'b1);
  wire pop = m_valid_reg && (pending_reg == pick);
  wire [PTR_W-1:0] wr_ptr_inc = (wr_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
  wire [PTR_W-1:0] rd_ptr_inc = (rd_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
  wire [PTR_W-1:0] rd_ptr_next = pop ? rd_ptr_inc : rd_ptr_reg;

  // Head bundle of the next cycle
  wire head_load = pop || !m_valid_reg;
  wire head_from_input = (count_reg == {{(COUNT_W - 1) {1'b0}}, pop});
  wire [ENTRY_W-1:0] stored_head = mem_reg[rd_ptr_next];
  wire [SLOTS-1:0] input_valid = s_ready ? s_slot_valid : {SLOTS{1'b0}};
  wire [SLOTS-1:0] head_valid_next = head_from_input ? input_valid : stored_head[ENTRY_W-1-:SLOTS];
  wire [SLOTS*ITEM_W-1:0] head_items_next = head_from_input ? s_items :
      stored_head[SLOTS*ITEM_W-1:0];
  wire [SLOTS-1:0] pending_next = head_load ? head_valid_next : (pending_reg & ~pick);
  wire [SLOTS-1:0] pick_next = pending_next & (~pending_next + 1'b1);
  reg [ITEM_W-1:0] m_item_next;

  integer i;

  // Lowest pending item of the next cycle
  always @* begin
    m_item_next = {ITEM_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (pick_next[i]) begin
        m_item_next = head_items_next[i*ITEM_W+:ITEM_W];
      end
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push) begin
      mem_reg[wr_ptr_reg] <= {s_slot_valid, s_items};
    end
  end

  // Pointers, pending slots and output
  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg  <= {PTR_W{1'b0}};
      rd_ptr_reg  <= {PTR_W{1'b0}};
      count_reg   <= {COUNT_W{1'b0}};
      pending_reg <= {SLOTS{1'b0}};
      m_valid_reg <= 1'b0;
      m_item_reg  <= {ITEM_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_inc;
      end
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !push) begin
        count_reg <= count_reg - 1'b1;
      end
      rd_ptr_reg  <= rd_ptr_next;
      pending_reg <= pending_next;
      m_valid_reg <= (pending_next != {SLOTS{1'b0}});
      m_item_reg  <= m_item_next;
    end
  end

  assign m_valid = m_valid_reg;
  assign m_item  = m_item_reg;
  assign count   = count_reg;
  assign full    = !s_ready;

endmodule
