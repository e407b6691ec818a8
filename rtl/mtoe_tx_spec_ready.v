// Message lengths and order readiness per session and message type
//
// We keep the four message lengths of every session from the parameter bus
// as length minus one, with a flag for a length that cannot be started, so a
// start reads its last beat and tkeep without an add. Every cycle each type
// is judged on its own length against the session's page cap, the pool and
// the peer's window, and order_ready is registered one cycle behind its
// inputs. wnd_blocked is judged from those registered bits one cycle later.
`include "mtoe_defs.vh"

module mtoe_tx_spec_ready #(
    parameter SESSIONS  = `MTOE_SESSIONS,
    parameter SESSION_W = 5,
    parameter PAGE_W    = 10
) (
    input wire clk,
    input wire rst,

    // Session parameter writes
    input wire                        prm_valid,
    input wire [       SESSION_W-1:0] prm_session,
    input wire [`MTOE_PRM_ADDR_W-1:0] prm_addr,
    // Only the two length fields of MSG_LEN01 and MSG_LEN23 are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                31:0] prm_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Published state
    input wire [   SESSIONS*`MTOE_STATE_W-1:0] tcp_state,
    input wire [     SESSIONS*`MTOE_SEQ_W-1:0] tcp_snd_lim,
    input wire [     SESSIONS*`MTOE_SEQ_W-1:0] frame_snd_nxt,
    input wire [                 SESSIONS-1:0] tmpl_ready,
    input wire [                 SESSIONS-1:0] conn_closing,
    input wire [SESSIONS*`MTOE_PAGE_CNT_W-1:0] buf_pages_used,
    input wire [                     PAGE_W:0] buf_free_pages,

    // Lookup for the order being started
    input  wire [   SESSION_W-1:0] look_session,
    input  wire [`MTOE_TYPE_W-1:0] look_type,
    output wire                    look_ok,
    output wire [ `MTOE_LEN_W-1:0] look_len,
    output wire [`MTOE_BEAT_W-1:0] look_last,
    output wire [`MTOE_KEEP_W-1:0] look_keep,
    output wire                    look_fits,
    output wire [ `MTOE_SEQ_W-1:0] look_snd_nxt,

    output wire [SESSIONS*`MTOE_TYPES-1:0] order_ready,
    output wire [            SESSIONS-1:0] wnd_blocked
);

  localparam TYPES = `MTOE_TYPES;
  localparam TYPE_W = `MTOE_TYPE_W;
  localparam LEN_W = `MTOE_LEN_W;
  localparam SEQ_W = `MTOE_SEQ_W;
  localparam CNT_W = `MTOE_PAGE_CNT_W;
  localparam KEEP_W = `MTOE_KEEP_W;
  localparam BEAT_W = `MTOE_BEAT_W;
  localparam ENTRIES = SESSIONS * TYPES;
  localparam BYTE_SHIFT = 3;
  localparam PAGE_SHIFT = 8;
  localparam HIGH_LSB = 16;
  localparam [`MTOE_AXIL_ADDR_W-1:0] OFFSET_LEN01 = `MTOE_REG_MSG_LEN01 - `MTOE_REG_SESSION;
  localparam [`MTOE_AXIL_ADDR_W-1:0] OFFSET_LEN23 = `MTOE_REG_MSG_LEN23 - `MTOE_REG_SESSION;
  localparam [`MTOE_PRM_ADDR_W-1:0] ADDR_LEN01 = OFFSET_LEN01[`MTOE_PRM_ADDR_W+1:2];
  localparam [`MTOE_PRM_ADDR_W-1:0] ADDR_LEN23 = OFFSET_LEN23[`MTOE_PRM_ADDR_W+1:2];
  localparam [LEN_W-1:0] MAX_LEN = `MTOE_MAX_ORDER_BYTES;
  localparam [CNT_W:0] PAGE_CAP = `MTOE_SESSION_PAGE_CAP;
  localparam [BEAT_W-1:0] FIT_BEATS = `MTOE_FIT_BEATS;

  // Table entry: bit LEN_W-1 is set when the type cannot be started, the
  // bits below hold length minus one
  localparam OFF = LEN_W - 1;

  function [LEN_W-1:0] entry_of;
    input [LEN_W-1:0] length;
    begin
      if ((length != {LEN_W{1'b0}}) && (length <= MAX_LEN)) begin
        entry_of = length - 1'b1;
      end else begin
        entry_of = {LEN_W{1'b1}};
      end
    end
  endfunction

  // Length table
  reg [LEN_W-1:0] entry_reg[0:ENTRIES-1];

  wire prm_hit = prm_valid && ({1'b0, prm_session} < SESSIONS);
  wire prm_low_pair = (prm_addr == ADDR_LEN01);
  wire prm_high_pair = (prm_addr == ADDR_LEN23);
  wire prm_write = prm_hit && (prm_low_pair || prm_high_pair);

  integer entry;
  always @(posedge clk) begin
    if (rst) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        entry_reg[entry] <= {LEN_W{1'b1}};
      end
    end else if (prm_write) begin
      entry_reg[{prm_session, prm_high_pair, 1'b0}] <= entry_of(prm_data[LEN_W-1:0]);
      entry_reg[{prm_session, prm_high_pair, 1'b1}] <= entry_of(prm_data[HIGH_LSB+:LEN_W]);
    end
  end

  // Longest startable type of the session written one cycle earlier
  reg                 update_reg;
  reg [SESSION_W-1:0] update_session_reg;

  always @(posedge clk) begin
    if (rst) begin
      update_reg         <= 1'b0;
      update_session_reg <= {SESSION_W{1'b0}};
    end else begin
      update_reg         <= prm_write;
      update_session_reg <= prm_session;
    end
  end

  // A flagged entry is all ones, so as an unsigned value it never wins
  // against a startable one, and any_reg records whether one exists
  wire [LEN_W-1:0] update_entry0 = entry_reg[{update_session_reg, 2'd0}];
  wire [LEN_W-1:0] update_entry1 = entry_reg[{update_session_reg, 2'd1}];
  wire [LEN_W-1:0] update_entry2 = entry_reg[{update_session_reg, 2'd2}];
  wire [LEN_W-1:0] update_entry3 = entry_reg[{update_session_reg, 2'd3}];
  wire [LEN_W-1:0] key0 = {1'b0, update_entry0[OFF] ? {OFF{1'b0}} : update_entry0[OFF-1:0]};
  wire [LEN_W-1:0] key1 = {1'b0, update_entry1[OFF] ? {OFF{1'b0}} : update_entry1[OFF-1:0]};
  wire [LEN_W-1:0] key2 = {1'b0, update_entry2[OFF] ? {OFF{1'b0}} : update_entry2[OFF-1:0]};
  wire [LEN_W-1:0] key3 = {1'b0, update_entry3[OFF] ? {OFF{1'b0}} : update_entry3[OFF-1:0]};
  wire low_pick = (key1 > key0) || update_entry0[OFF];
  wire high_pick = (key3 > key2) || update_entry2[OFF];
  wire [LEN_W-1:0] low_key = low_pick ? key1 : key0;
  wire [LEN_W-1:0] high_key = high_pick ? key3 : key2;
  wire low_any = !update_entry0[OFF] || !update_entry1[OFF];
  wire high_any = !update_entry2[OFF] || !update_entry3[OFF];
  wire pick_high = high_any && (!low_any || (high_key > low_key));
  wire [TYPE_W-1:0] longest_next = pick_high ? {1'b1, high_pick} : {1'b0, low_pick};

  reg [TYPE_W-1:0] longest_reg[0:SESSIONS-1];
  reg [SESSIONS-1:0] any_reg;

  integer session;
  always @(posedge clk) begin
    if (rst) begin
      for (session = 0; session < SESSIONS; session = session + 1) begin
        longest_reg[session] <= {TYPE_W{1'b0}};
      end
      any_reg <= {SESSIONS{1'b0}};
    end else if (update_reg) begin
      longest_reg[update_session_reg] <= longest_next;
      any_reg[update_session_reg]     <= low_any || high_any;
    end
  end

  // Types whose entry changes with this write. The ready bits of the next
  // cycle were judged on the old entries while a start then reads the new
  // ones, so we hold those bits low for that cycle.
  wire [LEN_W-1:0] written_low = entry_reg[{prm_session, prm_high_pair, 1'b0}];
  wire [LEN_W-1:0] written_high = entry_reg[{prm_session, prm_high_pair, 1'b1}];
  wire change_low = prm_write && (entry_of(prm_data[LEN_W-1:0]) != written_low);
  wire change_high = prm_write && (entry_of(prm_data[HIGH_LSB+:LEN_W]) != written_high);

  // Page counts that still fit in the pool, by page count minus one. The
  // largest message needs four pages, so only counts 1 to 4 are judged.
  localparam FITS = 4;

  wire [FITS-1:0] pool_fit;

  genvar k;
  generate
    for (k = 0; k < FITS; k = k + 1) begin : g_pool
      localparam [PAGE_W:0] POOL_LESS = k;
      assign pool_fit[k] = (buf_free_pages > POOL_LESS);
    end
  endgenerate

  // Readiness per session and type
  reg [ ENTRIES-1:0] order_ready_reg;
  reg [SESSIONS-1:0] longest_base_reg;
  reg [SESSIONS-1:0] wnd_blocked_reg;

  genvar s;
  genvar t;
  generate
    for (s = 0; s < SESSIONS; s = s + 1) begin : g_session
      wire [`MTOE_STATE_W-1:0] state = tcp_state[s*`MTOE_STATE_W+:`MTOE_STATE_W];
      wire [SEQ_W-1:0] limit = tcp_snd_lim[s*SEQ_W+:SEQ_W];
      wire [SEQ_W-1:0] snd_nxt = frame_snd_nxt[s*SEQ_W+:SEQ_W];
      wire [CNT_W-1:0] used = buf_pages_used[s*CNT_W+:CNT_W];
      wire state_ok = (state == `MTOE_ST_ESTABLISHED) || (state == `MTOE_ST_CLOSE_WAIT);
      wire other_ok = state_ok && tmpl_ready[s] && !conn_closing[s];

      // Page counts that fit under the cap and in the pool
      wire [FITS-1:0] page_fit;
      for (k = 0; k < FITS; k = k + 1) begin : g_fit
        localparam [CNT_W:0] CAP_LEFT = PAGE_CAP - k;
        assign page_fit[k] = pool_fit[k] && ({1'b0, used} < CAP_LEFT);
      end

      // Window room. SND.NXT + len is within the limit when room - len is
      // not negative modulo 2^32. The subtract of len only borrows out of
      // the low bits, so bit 31 of room - len flips exactly when that borrow
      // runs through zeros up to it. The low compare does not wait for the
      // high bits of the room.
      wire [SEQ_W-1:0] room = limit - snd_nxt;
      wire room_high_zero = (room[SEQ_W-2:LEN_W] == {(SEQ_W - 1 - LEN_W) {1'b0}});

      wire [TYPES-1:0] type_ok;
      wire [TYPES-1:0] type_window_ok;
      wire [TYPES-1:0] type_changed;

      for (t = 0; t < TYPES; t = t + 1) begin : g_type
        localparam [SESSION_W-1:0] ID = s;
        localparam [TYPE_W-1:0] INDEX = t;
        wire [LEN_W-1:0] type_entry = entry_reg[s*TYPES+t];
        wire change = INDEX[0] ? change_high : change_low;
        assign type_changed[t] = change && (prm_session == ID) && (prm_high_pair == INDEX[1]);
        // Bits 9:8 of length minus one are the page count minus one
        assign type_ok[t] = !type_entry[OFF] && page_fit[type_entry[OFF-1:PAGE_SHIFT]];
        // room < len is room <= len - 1
        wire borrow = (room[LEN_W-1:0] <= {1'b0, type_entry[OFF-1:0]});
        assign type_window_ok[t] = !(room[SEQ_W-1] ^ (borrow && room_high_zero));
      end

      // wnd_blocked from the registered bits, one cycle after order_ready
      wire [TYPE_W-1:0] longest = longest_reg[s];
      wire [ TYPES-1:0] ready_row = order_ready_reg[s*TYPES+:TYPES];

      always @(posedge clk) begin
        if (rst) begin
          order_ready_reg[s*TYPES+:TYPES] <= {TYPES{1'b0}};
          longest_base_reg[s]             <= 1'b0;
          wnd_blocked_reg[s]              <= 1'b0;
        end else begin
          order_ready_reg[s*TYPES+:TYPES] <= {TYPES{other_ok}} & type_ok & type_window_ok &
              ~type_changed;
          longest_base_reg[s] <= other_ok && any_reg[s] && type_ok[longest];
          wnd_blocked_reg[s] <= longest_base_reg[s] && !ready_row[longest];
        end
      end
    end
  endgenerate

  assign order_ready = order_ready_reg;
  assign wnd_blocked = wnd_blocked_reg;

  // Start lookup: one entry and its ready bit, then decode without an add
  wire look_in_range = ({1'b0, look_session} < SESSIONS);
  wire [OFF-1:0] look_entry = entry_reg[{look_session, look_type}][OFF-1:0];
  wire [BEAT_W-1:0] look_last_beat = look_entry[OFF-1:BYTE_SHIFT];
  wire [BYTE_SHIFT-1:0] look_last_byte = look_entry[BYTE_SHIFT-1:0];

  assign look_ok = look_in_range && order_ready_reg[{look_session, look_type}];
  assign look_len = {1'b0, look_entry} + 1'b1;
  assign look_last = look_last_beat;
  assign look_keep = {KEEP_W{1'b1}} >> (KEEP_W - 1 - look_last_byte);
  assign look_fits = (look_last_beat < FIT_BEATS);
  assign look_snd_nxt = frame_snd_nxt[look_session*SEQ_W+:SEQ_W];

endmodule
