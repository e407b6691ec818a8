// Order payload staging, late-field overlay and running payload sum
//
// Beats 0 to 15 sit in byte-enabled flops and beats 16 to 127 in a 1R1W
// regfile. A late field for a flop beat is written into the flops at once,
// and a per-byte mask remembers it so the arriving payload beat does not
// overwrite it. If that beat was already summed, the change is folded into
// the sum with RFC 1624 arithmetic in the next cycle. Late fields for
// regfile beats wait in a few overlay entries until their beat arrives.
`include "mtoe_defs.vh"

module mtoe_tx_spec_stage (
    input wire clk,
    input wire rst,

    // Order being staged
    input wire                    order_start,
    input wire                    order_idle,
    input wire [`MTOE_BEAT_W-1:0] start_last,
    input wire [`MTOE_KEEP_W-1:0] start_mask,
    input wire [`MTOE_BEAT_W-1:0] order_last,
    input wire [`MTOE_KEEP_W-1:0] order_mask,

    // Payload beat to stage
    input wire                    pay_valid,
    input wire [`MTOE_BEAT_W-1:0] pay_index,
    input wire [`MTOE_DATA_W-1:0] pay_data,
    input wire                    pay_last,

    // Late field taken for this order
    input  wire                    late_valid,
    input  wire [`MTOE_BEAT_W-1:0] late_beat,
    input  wire [`MTOE_KEEP_W-1:0] late_mask,
    input  wire [`MTOE_DATA_W-1:0] late_data,
    output wire                    late_reject,

    // Frame engine reads
    input  wire                    rd_en,
    input  wire [`MTOE_BEAT_W-1:0] rd_beat,
    output wire [`MTOE_DATA_W-1:0] rd_data,

    // Payload sum
    output wire [`MTOE_CSUM_W-1:0] psum,
    output wire                    payload_ok,
    output wire                    late_fold,
    output wire                    fold_busy,

    // Replay of a committed order to the buffer
    input  wire                    replay_start,
    output wire                    replay_busy,
    output wire                    bw_valid,
    output wire [`MTOE_DATA_W-1:0] bw_data,
    output wire                    bw_last
);

  localparam DATA_W = `MTOE_DATA_W;
  localparam KEEP_W = `MTOE_KEEP_W;
  localparam BEAT_W = `MTOE_BEAT_W;
  localparam CSUM_W = `MTOE_CSUM_W;
  localparam FLOP_BEATS = `MTOE_FLOP_BEATS;
  localparam FLOP_W = 4;
  localparam BYTE_W = 8;
  localparam WORDS = DATA_W / CSUM_W;
  // One overlay entry per cycle from t to t+10, so every late field in the
  // guaranteed window finds room even if each one names a different beat.
  localparam OVERLAY = 11;

  // Byte mask to bit mask
  function [DATA_W-1:0] bit_mask;
    input [KEEP_W-1:0] bytes;
    integer i;
    begin
      for (i = 0; i < KEEP_W; i = i + 1) begin
        bit_mask[i*BYTE_W+:BYTE_W] = {BYTE_W{bytes[i]}};
      end
    end
  endfunction

  // Bytes of beat that lie inside the order
  function [KEEP_W-1:0] length_mask;
    input [BEAT_W-1:0] beat;
    input [BEAT_W-1:0] last;
    input [KEEP_W-1:0] final_mask;
    begin
      if (beat < last) begin
        length_mask = {KEEP_W{1'b1}};
      end else if (beat == last) begin
        length_mask = final_mask;
      end else begin
        length_mask = {KEEP_W{1'b0}};
      end
    end
  endfunction

  // Payload words are big-endian: byte 0 is the high byte of word 0
  function [CSUM_W-1:0] word_of;
    input [DATA_W-1:0] beat_data;
    input integer index;
    begin
      word_of = {beat_data[index*CSUM_W+:BYTE_W], beat_data[index*CSUM_W+BYTE_W+:BYTE_W]};
    end
  endfunction

  // Staging state
  reg [DATA_W-1:0] stage_reg[0:FLOP_BEATS-1];
  reg [KEEP_W-1:0] early_mask_reg[0:FLOP_BEATS-1];
  reg [BEAT_W:0] arrived_reg;

  reg [OVERLAY-1:0] overlay_valid_reg;
  reg [BEAT_W-1:0] overlay_beat_reg[0:OVERLAY-1];
  reg [KEEP_W-1:0] overlay_mask_reg[0:OVERLAY-1];
  reg [DATA_W-1:0] overlay_data_reg[0:OVERLAY-1];

  // Per-order state is cleared in every idle cycle rather than by the start
  // itself. A start comes only in an idle cycle, so the clears and the
  // length of the order never wait for the start-cycle table read.
  wire [BEAT_W:0] arrived = order_idle ? {(BEAT_W + 1) {1'b0}} : arrived_reg;

  // Late field classification
  wire [KEEP_W-1:0] start_bytes = late_mask & length_mask(late_beat, start_last, start_mask);
  wire [KEEP_W-1:0] fold_bytes = late_mask & length_mask(late_beat, order_last, order_mask);
  wire [KEEP_W-1:0] late_bytes = order_idle ? start_bytes : fold_bytes;
  wire field = late_valid && (late_bytes != {KEEP_W{1'b0}});
  wire field_low = (late_beat < FLOP_BEATS);
  wire field_arriving = field && pay_valid && (late_beat == pay_index);
  wire field_arrived = field && ({1'b0, late_beat} < arrived);
  // The fold decision reads the late inputs and flops only, never the
  // start-cycle table read, because the controller's go path uses it
  wire fold_hit = !order_idle && field_low && (fold_bytes != {KEEP_W{1'b0}}) &&
      ({1'b0, late_beat} < arrived_reg);
  wire field_fold = late_valid && fold_hit;
  wire field_hold = field && !field_low && !field_arrived && !field_arriving;
  wire [DATA_W-1:0] late_bits = bit_mask(late_bytes);
  wire [FLOP_W-1:0] late_slot = late_beat[FLOP_W-1:0];
  wire [FLOP_W-1:0] pay_slot = pay_index[FLOP_W-1:0];
  wire pay_low = (pay_index < FLOP_BEATS);

  // Overlay entry search; a new order sees an empty overlay
  wire [OVERLAY-1:0] overlay_live = order_idle ? {OVERLAY{1'b0}} : overlay_valid_reg;
  reg [OVERLAY-1:0] hold_match;
  reg [OVERLAY-1:0] hold_free;
  reg [OVERLAY-1:0] arrive_match;
  reg [KEEP_W-1:0] arrive_bytes;
  reg [DATA_W-1:0] arrive_data;
  integer entry;
  always @(*) begin
    arrive_bytes = {KEEP_W{1'b0}};
    arrive_data  = {DATA_W{1'b0}};
    for (entry = 0; entry < OVERLAY; entry = entry + 1) begin
      hold_match[entry]   = overlay_live[entry] && (overlay_beat_reg[entry] == late_beat);
      hold_free[entry]    = !overlay_live[entry];
      arrive_match[entry] = overlay_live[entry] && (overlay_beat_reg[entry] == pay_index);
      if (arrive_match[entry]) begin
        arrive_bytes = arrive_bytes | overlay_mask_reg[entry];
        arrive_data  = arrive_data | overlay_data_reg[entry];
      end
    end
  end

  // Lowest free entry
  wire [OVERLAY-1:0] free_first = hold_free & ~(hold_free - 1'b1);
  wire               hold_merge = (hold_match != {OVERLAY{1'b0}});
  wire               hold_room = hold_merge || (hold_free != {OVERLAY{1'b0}});

  // A field for a regfile beat that has already arrived is refused. Its old
  // bytes would need the regfile's only read port, and beat 16 cannot arrive
  // before t+16, so no field sent by t+10 is refused for this reason. The
  // overlay is empty in a start cycle, so the refusal uses the held length.
  assign late_reject = late_valid && !order_idle && (fold_bytes != {KEEP_W{1'b0}}) && !field_low &&
      (({1'b0, late_beat} < arrived_reg) || !hold_room);

  // Merge of the arriving beat. Only beat 0 can arrive in a start cycle.
  wire [KEEP_W-1:0] start_pay_bytes = length_mask({BEAT_W{1'b0}}, start_last, start_mask);
  wire [KEEP_W-1:0] held_pay_bytes = length_mask(pay_index, order_last, order_mask);
  wire [KEEP_W-1:0] pay_bytes = order_idle ? start_pay_bytes : held_pay_bytes;
  wire [DATA_W-1:0] pay_clean = pay_data & bit_mask(pay_bytes);
  wire [KEEP_W-1:0] early_low = order_idle ? {KEEP_W{1'b0}} : early_mask_reg[pay_slot];
  wire [KEEP_W-1:0] early_bytes = pay_low ? early_low : arrive_bytes;
  wire [DATA_W-1:0] early_data = pay_low ? stage_reg[pay_slot] : arrive_data;
  wire [DATA_W-1:0] early_bits = bit_mask(early_bytes);
  wire [DATA_W-1:0] pay_base = (early_data & early_bits) | (pay_clean & ~early_bits);
  // The merged beat is used only with pay_valid, so the field's own beat
  // match selects it without waiting for pay_valid
  wire same_beat = field && (late_beat == pay_index);
  wire [DATA_W-1:0] same_bits = same_beat ? late_bits : {DATA_W{1'b0}};
  wire [DATA_W-1:0] pay_merged = (late_data & same_bits) | (pay_base & ~same_bits);

  // Flop staging
  integer stage_beat;
  integer mask_beat;
  always @(posedge clk) begin
    for (stage_beat = 0; stage_beat < FLOP_BEATS; stage_beat = stage_beat + 1) begin
      if (pay_valid && pay_low && (pay_slot == stage_beat[FLOP_W-1:0])) begin
        stage_reg[stage_beat] <= pay_merged;
      end else if (field && field_low && (late_slot == stage_beat[FLOP_W-1:0])) begin
        stage_reg[stage_beat] <= (late_data & late_bits) | (stage_reg[stage_beat] & ~late_bits);
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (mask_beat = 0; mask_beat < FLOP_BEATS; mask_beat = mask_beat + 1) begin
        early_mask_reg[mask_beat] <= {KEEP_W{1'b0}};
      end
      arrived_reg <= {(BEAT_W + 1) {1'b0}};
    end else begin
      for (mask_beat = 0; mask_beat < FLOP_BEATS; mask_beat = mask_beat + 1) begin
        if (field && field_low && !field_arrived && (late_slot == mask_beat[FLOP_W-1:0])) begin
          early_mask_reg[mask_beat] <= (order_idle ? {KEEP_W{1'b0}} : early_mask_reg[mask_beat]) | late_bytes;
        end else if (order_idle) begin
          early_mask_reg[mask_beat] <= {KEEP_W{1'b0}};
        end
      end
      if (pay_valid) begin
        arrived_reg <= arrived + 1'b1;
      end else if (order_idle) begin
        arrived_reg <= {(BEAT_W + 1) {1'b0}};
      end
    end
  end

  // Overlay entries for regfile beats
  integer valid_entry;
  integer data_entry;
  always @(posedge clk) begin
    if (rst) begin
      overlay_valid_reg <= {OVERLAY{1'b0}};
    end else begin
      for (valid_entry = 0; valid_entry < OVERLAY; valid_entry = valid_entry + 1) begin
        if (order_idle || (pay_valid && !pay_low && arrive_match[valid_entry])) begin
          overlay_valid_reg[valid_entry] <= 1'b0;
        end
        if (field_hold && (hold_merge ? hold_match[valid_entry] : free_first[valid_entry])) begin
          overlay_valid_reg[valid_entry] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (data_entry = 0; data_entry < OVERLAY; data_entry = data_entry + 1) begin
      if (field_hold && hold_merge && hold_match[data_entry]) begin
        overlay_mask_reg[data_entry] <= overlay_mask_reg[data_entry] | late_bytes;
        overlay_data_reg[data_entry] <= (late_data & late_bits) | (overlay_data_reg[data_entry] & ~late_bits);
      end else if (field_hold && !hold_merge && free_first[data_entry]) begin
        overlay_beat_reg[data_entry] <= late_beat;
        overlay_mask_reg[data_entry] <= late_bytes;
        overlay_data_reg[data_entry] <= late_data & late_bits;
      end
    end
  end

  // Regfile for beats 16 and up
  wire              ram_we = pay_valid && !pay_low;
  wire              rd_low = (rd_beat < FLOP_BEATS);
  wire              rd_ram = rd_en && !rd_low;
  reg               replay_busy_reg;
  reg  [  BEAT_W:0] replay_index_reg;
  reg  [BEAT_W-1:0] replay_last_reg;
  wire              replay_low = (replay_index_reg < FLOP_BEATS);
  wire              replay_issue = replay_busy_reg && (replay_low || !rd_ram);
  wire              replay_ram = replay_issue && !replay_low;
  wire [DATA_W-1:0] ram_rdata;

  mtoe_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (`MTOE_MAX_ORDER_BYTES / KEEP_W),
      .ADDR_W(BEAT_W),
      .MACRO (`MTOE_MACRO_RF_128X64)
  ) u_ram (
      .clk  (clk),
      .re   (rd_ram || replay_ram),
      .raddr(rd_ram ? rd_beat : replay_index_reg[BEAT_W-1:0]),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(pay_index),
      .wdata(pay_merged)
  );

  // Frame engine read, with the flop view taken after this cycle's writes
  wire [FLOP_W-1:0] rd_slot = rd_beat[FLOP_W-1:0];
  wire rd_late = field && field_low && (late_slot == rd_slot);
  wire [DATA_W-1:0] rd_late_bits = rd_late ? late_bits : {DATA_W{1'b0}};
  wire [DATA_W-1:0] rd_view = (pay_valid && pay_low && (pay_slot == rd_slot)) ? pay_merged :
                              ((late_data & rd_late_bits) | (stage_reg[rd_slot] & ~rd_late_bits));

  reg [DATA_W-1:0] rd_flop_reg;
  reg rd_from_ram_reg;
  reg rd_bypass_reg;
  reg [DATA_W-1:0] rd_bypass_data_reg;

  always @(posedge clk) begin
    if (rd_en && rd_low) begin
      rd_flop_reg <= rd_view;
    end
    if (rd_ram) begin
      rd_bypass_data_reg <= pay_merged;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rd_from_ram_reg <= 1'b0;
      rd_bypass_reg   <= 1'b0;
    end else begin
      rd_from_ram_reg <= rd_ram;
      rd_bypass_reg   <= rd_ram && ram_we && (pay_index == rd_beat);
    end
  end

  assign rd_data = rd_from_ram_reg ? (rd_bypass_reg ? rd_bypass_data_reg : ram_rdata) : rd_flop_reg;

  // Carry-save reduction modulo 2^16 - 1
  //
  // We sum in carry-save form so that no carry ripples before the final
  // add. The carry out of bit 15 weighs 2^16, which is 1 modulo 2^16 - 1, so
  // each carry vector is rotated rather than widened. The pair is zero only
  // if every operand is, which keeps the +0 and -0 cases as a plain sum.
  function [2*CSUM_W-1:0] csa;
    input [CSUM_W-1:0] a;
    input [CSUM_W-1:0] b;
    input [CSUM_W-1:0] c;
    reg [CSUM_W-1:0] majority;
    begin
      majority = (a & b) | (a & c) | (b & c);
      csa = {majority[CSUM_W-2:0], majority[CSUM_W-1], a ^ b ^ c};
    end
  endfunction

  // Beat words, reduced to two in the cycle they are staged
  wire [2*CSUM_W-1:0] beat_first = csa(
      word_of(pay_merged, 0), word_of(pay_merged, 1), word_of(pay_merged, 2)
  );
  wire [2*CSUM_W-1:0] beat_pair = csa(
      beat_first[CSUM_W-1:0], beat_first[2*CSUM_W-1:CSUM_W], word_of(pay_merged, 3)
  );

  // Fold terms ~m and m' of each changed word, reduced to two
  wire [DATA_W-1:0] fold_old = stage_reg[late_slot];
  wire [DATA_W-1:0] fold_bits = bit_mask(fold_bytes);
  wire [DATA_W-1:0] fold_new = (late_data & fold_bits) | (fold_old & ~fold_bits);

  reg [CSUM_W-1:0] fold_term[0:2*WORDS-1];
  integer fold_word;
  always @(*) begin
    for (fold_word = 0; fold_word < WORDS; fold_word = fold_word + 1) begin
      if (|fold_bytes[fold_word*2+:2]) begin
        fold_term[2*fold_word]   = ~word_of(fold_old, fold_word);
        fold_term[2*fold_word+1] = word_of(fold_new, fold_word);
      end else begin
        fold_term[2*fold_word]   = {CSUM_W{1'b0}};
        fold_term[2*fold_word+1] = {CSUM_W{1'b0}};
      end
    end
  end

  wire [2*CSUM_W-1:0] fold_a = csa(fold_term[0], fold_term[1], fold_term[2]);
  wire [2*CSUM_W-1:0] fold_b = csa(fold_term[3], fold_term[4], fold_term[5]);
  wire [2*CSUM_W-1:0] fold_c = csa(
      fold_a[CSUM_W-1:0], fold_a[2*CSUM_W-1:CSUM_W], fold_b[CSUM_W-1:0]
  );
  wire [2*CSUM_W-1:0] fold_d = csa(fold_b[2*CSUM_W-1:CSUM_W], fold_term[6], fold_term[7]);
  wire [2*CSUM_W-1:0] fold_e = csa(
      fold_c[CSUM_W-1:0], fold_c[2*CSUM_W-1:CSUM_W], fold_d[CSUM_W-1:0]
  );
  wire [2*CSUM_W-1:0] fold_pair = csa(
      fold_e[CSUM_W-1:0], fold_e[2*CSUM_W-1:CSUM_W], fold_d[2*CSUM_W-1:CSUM_W]
  );

  // Reduced pairs, zero when there is nothing to add
  reg sum_last_reg;
  reg fold_valid_reg;
  reg [CSUM_W-1:0] beat_sum_reg;
  reg [CSUM_W-1:0] beat_carry_reg;
  reg [CSUM_W-1:0] fold_sum_reg;
  reg [CSUM_W-1:0] fold_carry_reg;

  always @(posedge clk) begin
    if (rst) begin
      sum_last_reg   <= 1'b0;
      fold_valid_reg <= 1'b0;
      beat_sum_reg   <= {CSUM_W{1'b0}};
      beat_carry_reg <= {CSUM_W{1'b0}};
      fold_sum_reg   <= {CSUM_W{1'b0}};
      fold_carry_reg <= {CSUM_W{1'b0}};
    end else begin
      sum_last_reg   <= pay_valid && pay_last;
      fold_valid_reg <= field_fold;
      beat_sum_reg   <= pay_valid ? beat_pair[CSUM_W-1:0] : {CSUM_W{1'b0}};
      beat_carry_reg <= pay_valid ? beat_pair[2*CSUM_W-1:CSUM_W] : {CSUM_W{1'b0}};
      fold_sum_reg   <= field_fold ? fold_pair[CSUM_W-1:0] : {CSUM_W{1'b0}};
      fold_carry_reg <= field_fold ? fold_pair[2*CSUM_W-1:CSUM_W] : {CSUM_W{1'b0}};
    end
  end

  // Accumulate: five operands to two, then one add with end-around carry
  reg [CSUM_W-1:0] psum_reg;
  reg payload_ok_reg;

  wire [2*CSUM_W-1:0] acc_a = csa(psum_reg, beat_sum_reg, beat_carry_reg);
  wire [2*CSUM_W-1:0] acc_b = csa(acc_a[CSUM_W-1:0], acc_a[2*CSUM_W-1:CSUM_W], fold_sum_reg);
  wire [2*CSUM_W-1:0] acc_pair = csa(acc_b[CSUM_W-1:0], acc_b[2*CSUM_W-1:CSUM_W], fold_carry_reg);
  wire [CSUM_W:0] acc_total = {1'b0, acc_pair[CSUM_W-1:0]} + {1'b0, acc_pair[2*CSUM_W-1:CSUM_W]};
  wire [CSUM_W-1:0] acc_total_inc = acc_pair[CSUM_W-1:0] + acc_pair[2*CSUM_W-1:CSUM_W] + 1'b1;
  wire [CSUM_W-1:0] psum_next = acc_total[CSUM_W] ? acc_total_inc : acc_total[CSUM_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      psum_reg       <= {CSUM_W{1'b0}};
      payload_ok_reg <= 1'b0;
    end else if (order_start) begin
      psum_reg       <= {CSUM_W{1'b0}};
      payload_ok_reg <= 1'b0;
    end else begin
      psum_reg <= psum_next;
      if (sum_last_reg) begin
        payload_ok_reg <= 1'b1;
      end
    end
  end

  assign psum       = psum_reg;
  assign payload_ok = payload_ok_reg;
  assign late_fold  = fold_hit;
  assign fold_busy  = fold_valid_reg;

  // Replay to the buffer
  reg               bw_valid_reg;
  reg               bw_last_reg;
  reg               bw_from_ram_reg;
  reg  [DATA_W-1:0] bw_flop_reg;

  wire              replay_final = (replay_index_reg == {1'b0, replay_last_reg});

  always @(posedge clk) begin
    if (replay_issue && replay_low) begin
      bw_flop_reg <= stage_reg[replay_index_reg[FLOP_W-1:0]];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      replay_busy_reg  <= 1'b0;
      replay_index_reg <= {(BEAT_W + 1) {1'b0}};
      replay_last_reg  <= {BEAT_W{1'b0}};
      bw_valid_reg     <= 1'b0;
      bw_last_reg      <= 1'b0;
      bw_from_ram_reg  <= 1'b0;
    end else begin
      bw_valid_reg    <= replay_issue;
      bw_last_reg     <= replay_issue && replay_final;
      bw_from_ram_reg <= replay_ram;
      if (replay_start) begin
        replay_busy_reg  <= 1'b1;
        replay_index_reg <= {(BEAT_W + 1) {1'b0}};
        replay_last_reg  <= order_last;
      end else if (replay_issue) begin
        replay_index_reg <= replay_index_reg + 1'b1;
        if (replay_final) begin
          replay_busy_reg <= 1'b0;
        end
      end
    end
  end

  assign replay_busy = replay_busy_reg;
  assign bw_valid    = bw_valid_reg;
  assign bw_data     = bw_from_ram_reg ? ram_rdata : bw_flop_reg;
  assign bw_last     = bw_last_reg;

endmodule
