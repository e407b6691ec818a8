// Shipped DFFHQx4 against the project's model, in chains of flops on one clock
`timescale 1ns / 10ps
module dff_model_tb;
  localparam STAGES = 4;
  localparam EDGES = 100000;

  reg clk;
  reg d;
  wire [STAGES-1:0] shipped_q;
  wire [STAGES-1:0] model_q;
  integer seed;
  integer edge_count;
  integer errors;

  // Two shift registers fed by the same D
  wire [STAGES-1:0] shipped_d = {shipped_q[STAGES-2:0], d};
  wire [STAGES-1:0] model_d = {model_q[STAGES-2:0], d};

  genvar i;
  generate
    for (i = 0; i < STAGES; i = i + 1) begin : g_stage
      DFFHQx4_ASAP7_75t_R u_shipped (
          .Q  (shipped_q[i]),
          .D  (shipped_d[i]),
          .CLK(clk)
      );
      dff_model u_model (
          .Q  (model_q[i]),
          .D  (model_d[i]),
          .CLK(clk)
      );
    end
  endgenerate

  initial begin
    seed = 1;
    errors = 0;
    clk = 0;
    d = $random(seed);

    for (edge_count = 1; edge_count <= EDGES; edge_count = edge_count + 1) begin
      #5 clk = 1;
      #1;

      // Stage k holds a known value from edge k + 1 on
      if (shipped_q !== model_q ||
          (edge_count >= STAGES && ^{shipped_q, model_q} === 1'bx)) begin
        errors = errors + 1;
        if (errors <= 10)
          $display("edge %0d: shipped Q %b, model Q %b", edge_count, shipped_q, model_q);
      end

      #4 clk = 0;
      d = $random(seed);
    end

    if (errors == 0) $display("PASS dff model: %0d edges, %0d stages", EDGES, STAGES);
    else $display("FAIL dff model: %0d of %0d edges differ", errors, EDGES);
    $finish;
  end
endmodule
