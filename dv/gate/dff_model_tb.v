// Shipped DFFHQx4 against our model, in chains of flops on one clock
`timescale 1ns / 10ps
module dff_model_tb;
  localparam STAGES = 4;
  localparam EDGES = 100000;

  reg clk;
  reg d;
  integer seed;
  integer edge_count;
  integer errors;

  // Two shift registers fed by the same D
  // Stages are joined by scalar nets, because Icarus shows a same-edge
  // race between flops only when Q drives D directly, not through a
  // vector bit.
  wire shipped_q0, shipped_q1, shipped_q2, shipped_q3;
  wire model_q0, model_q1, model_q2, model_q3;
  wire [STAGES-1:0] shipped_q = {shipped_q3, shipped_q2, shipped_q1, shipped_q0};
  wire [STAGES-1:0] model_q = {model_q3, model_q2, model_q1, model_q0};

  DFFHQx4_ASAP7_75t_R u_shipped0 (
      .Q  (shipped_q0),
      .D  (d),
      .CLK(clk)
  );
  DFFHQx4_ASAP7_75t_R u_shipped1 (
      .Q  (shipped_q1),
      .D  (shipped_q0),
      .CLK(clk)
  );
  DFFHQx4_ASAP7_75t_R u_shipped2 (
      .Q  (shipped_q2),
      .D  (shipped_q1),
      .CLK(clk)
  );
  DFFHQx4_ASAP7_75t_R u_shipped3 (
      .Q  (shipped_q3),
      .D  (shipped_q2),
      .CLK(clk)
  );

  dff_model u_model0 (
      .Q  (model_q0),
      .D  (d),
      .CLK(clk)
  );
  dff_model u_model1 (
      .Q  (model_q1),
      .D  (model_q0),
      .CLK(clk)
  );
  dff_model u_model2 (
      .Q  (model_q2),
      .D  (model_q1),
      .CLK(clk)
  );
  dff_model u_model3 (
      .Q  (model_q3),
      .D  (model_q2),
      .CLK(clk)
  );

  initial begin
    seed = 1;
    errors = 0;
    clk = 0;
    d = $random(seed);

    // D changes in the low phase, away from both clock edges
    for (edge_count = 1; edge_count <= EDGES; edge_count = edge_count + 1) begin
      #3 clk = 1;
      #1;

      // Stage k holds a known value from edge k + 1 on
      if (shipped_q !== model_q || (edge_count >= STAGES && ^{shipped_q, model_q} === 1'bx)) begin
        errors = errors + 1;
        if (errors <= 10)
          $display("edge %0d: shipped Q %b, model Q %b", edge_count, shipped_q, model_q);
      end

      #4 clk = 0;
      #2 d = $random(seed);
    end

    if (errors == 0) $display("PASS dff model: %0d edges, %0d stages", EDGES, STAGES);
    else $display("FAIL dff model: %0d of %0d edges differ", errors, EDGES);
    $finish;
  end
endmodule
