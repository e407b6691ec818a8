// RTT estimator of the timer wheel
//
// We keep the start time of each session's timed segment and its SRTT x8 and
// RTTVAR x4 in regfiles. A sample request reads both, and the update of
// RFC 6298 section 2 runs over five stages of shifts and adds before the
// clamped RTO comes out. A second sample for a session already in the
// pipeline is dropped, because it would read stale estimator state.
`include "mtoe_defs.vh"

module mtoe_timers_rtt #(
    parameter SESSIONS  = `MTOE_SESSIONS,
    parameter SESSION_W = 5
) (
    input wire clk,
    input wire rst,

    input wire [`MTOE_TIME_W-1:0] now_us,
    input wire [`MTOE_TIME_W-1:0] cfg_rto_min,
    input wire [`MTOE_TIME_W-1:0] cfg_rto_max,

    // Timed segment start
    input wire                 start_valid,
    input wire [SESSION_W-1:0] start_session,

    // Sample at the current time
    input wire                 sample_valid,
    input wire [SESSION_W-1:0] sample_session,

    // Forget the estimate of a session
    input wire                 kill_valid,
    input wire [SESSION_W-1:0] kill_session,

    output wire                    rto_valid,
    output wire [   SESSION_W-1:0] rto_session,
    output wire [`MTOE_TIME_W-1:0] rto_value
);

  localparam TIME_W = `MTOE_TIME_W;
  localparam EST_W = 2 * TIME_W;
  localparam STAGES = 6;

  // Samples saturate at 2^28 - 1 us (about 268 s), which keeps SRTT x8 and
  // RTTVAR x4 inside 32 bits.
  localparam SAMPLE_W = 28;
  localparam SRTT_SHIFT = 3;
  localparam RTTVAR_SHIFT = 2;
  localparam FIRST_VAR_SHIFT = 1;

  reg [SESSIONS-1:0] has_sample_reg;

  // Stage registers
  reg [STAGES-1:0] valid_reg;
  reg [SESSION_W-1:0] session_reg[1:STAGES];
  reg first_reg[1:4];
  reg [SAMPLE_W-1:0] sample_reg[2:4];
  reg [TIME_W-1:0] srtt8_reg;
  reg [TIME_W-1:0] rttvar4_reg;
  reg [TIME_W:0] delta_reg;
  reg [TIME_W-1:0] srtt_part_reg;
  reg [TIME_W-1:0] var_part_reg;
  reg [TIME_W-1:0] abs_delta_reg;
  reg [TIME_W-1:0] srtt8_sum_reg;
  reg [TIME_W-1:0] var_part3_reg;
  reg [TIME_W-1:0] srtt8_new_reg;
  reg [TIME_W-1:0] rttvar4_new_reg;
  reg [TIME_W-1:0] rto_raw_reg;

  // Drop a sample whose session is already in flight
  reg in_flight;
  integer k;

  always @(*) begin
    in_flight = 1'b0;
    for (k = 1; k <= STAGES; k = k + 1) begin
      if (valid_reg[k-1] && (session_reg[k] == sample_session)) begin
        in_flight = 1'b1;
      end
    end
  end

  wire              issue = sample_valid && !in_flight;

  // Regfiles
  wire [TIME_W-1:0] start_time;
  wire [ EST_W-1:0] est_word;
  wire              est_write = valid_reg[4];

  mtoe_ram_1r1w #(
      .WIDTH (TIME_W),
      .DEPTH (SESSIONS),
      .ADDR_W(SESSION_W),
      .MACRO (`MTOE_MACRO_RF_32X46)
  ) u_start (
      .clk  (clk),
      .re   (issue),
      .raddr(sample_session),
      .rdata(start_time),
      .we   (start_valid),
      .waddr(start_session),
      .wdata(now_us)
  );

  mtoe_ram_1r1w #(
      .WIDTH (EST_W),
      .DEPTH (SESSIONS),
      .ADDR_W(SESSION_W),
      .MACRO (`MTOE_MACRO_RF_32X46)
  ) u_est (
      .clk  (clk),
      .re   (issue),
      .raddr(sample_session),
      .rdata(est_word),
      .we   (est_write),
      .waddr(session_reg[5]),
      .wdata({srtt8_new_reg, rttvar4_new_reg})
  );

  // Stage 1: elapsed time, saturated
  wire [TIME_W-1:0] elapsed = now_us - start_time;
  wire [SAMPLE_W-1:0] sample = (elapsed[TIME_W-1:SAMPLE_W] != {(TIME_W - SAMPLE_W) {1'b0}}) ?
      {SAMPLE_W{1'b1}} : elapsed[SAMPLE_W-1:0];
  wire [TIME_W-1:0] srtt8_in = est_word[EST_W-1:TIME_W];
  wire [TIME_W-1:0] rttvar4_in = est_word[TIME_W-1:0];
  wire [TIME_W-1:0] sample_wide = {{(TIME_W - SAMPLE_W) {1'b0}}, sample_reg[2]};

  // Stage 2: error against SRTT and the decayed terms
  wire [TIME_W:0] delta = {1'b0, sample_wide} - {1'b0, (srtt8_reg >> SRTT_SHIFT)};

  // Stage 3: magnitude and new SRTT
  wire [TIME_W-1:0] delta_neg = {TIME_W{1'b0}} - delta_reg[TIME_W-1:0];
  wire [TIME_W-1:0] sample3 = {{(TIME_W - SAMPLE_W) {1'b0}}, sample_reg[3]};

  // Stage 4: new RTTVAR, or the first-sample values
  wire [TIME_W-1:0] sample4 = {{(TIME_W - SAMPLE_W) {1'b0}}, sample_reg[4]};
  wire [TIME_W-1:0] srtt8_next = first_reg[4] ? (sample4 << SRTT_SHIFT) : srtt8_sum_reg;
  wire [TIME_W-1:0] rttvar4_next = first_reg[4] ? (sample4 << FIRST_VAR_SHIFT) :
      var_part3_reg + abs_delta_reg;

  // Stage 5: RTO = SRTT + max(G, 4 * RTTVAR) with G one tick
  wire [TIME_W-1:0] var_term = (rttvar4_new_reg == {TIME_W{1'b0}}) ?
      {{(TIME_W - 1) {1'b0}}, 1'b1} : rttvar4_new_reg;

  // Stage 6: clamp
  wire below = (rto_raw_reg < cfg_rto_min);
  wire above = (rto_raw_reg > cfg_rto_max);

  assign rto_valid   = valid_reg[5];
  assign rto_session = session_reg[6];
  assign rto_value   = below ? cfg_rto_min : (above ? cfg_rto_max : rto_raw_reg);

  // Pipeline
  integer i;
  integer j;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], issue};
      for (i = 1; i < STAGES; i = i + 1) begin
        if (kill_valid && (session_reg[i] == kill_session)) begin
          valid_reg[i] <= 1'b0;
        end
      end
      if (kill_valid && issue && (sample_session == kill_session)) begin
        valid_reg[0] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    session_reg[1] <= sample_session;
    first_reg[1]   <= !has_sample_reg[sample_session];
    for (j = 2; j <= STAGES; j = j + 1) begin
      session_reg[j] <= session_reg[j-1];
    end
    for (j = 2; j <= 4; j = j + 1) begin
      first_reg[j] <= first_reg[j-1];
    end

    sample_reg[2] <= sample;
    srtt8_reg <= srtt8_in;
    rttvar4_reg <= rttvar4_in;

    delta_reg <= delta;
    srtt_part_reg <= srtt8_reg - (srtt8_reg >> SRTT_SHIFT);
    var_part_reg <= rttvar4_reg - (rttvar4_reg >> RTTVAR_SHIFT);
    sample_reg[3] <= sample_reg[2];

    abs_delta_reg <= delta_reg[TIME_W] ? delta_neg : delta_reg[TIME_W-1:0];
    srtt8_sum_reg <= srtt_part_reg + sample3;
    var_part3_reg <= var_part_reg;
    sample_reg[4] <= sample_reg[3];

    srtt8_new_reg <= srtt8_next;
    rttvar4_new_reg <= rttvar4_next;

    rto_raw_reg <= (srtt8_new_reg >> SRTT_SHIFT) + var_term;
  end

  // Estimate present
  always @(posedge clk) begin
    if (rst) begin
      has_sample_reg <= {SESSIONS{1'b0}};
    end else begin
      if (est_write) begin
        has_sample_reg[session_reg[5]] <= 1'b1;
      end
      if (kill_valid) begin
        has_sample_reg[kill_session] <= 1'b0;
      end
    end
  end

endmodule
