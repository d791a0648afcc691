// -----------------------------------------------------------------------------
// pav_clk_gate_prop.sv
// Proof properties of the clock gate wrapper
// -----------------------------------------------------------------------------

module pav_clk_gate_prop (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic test_enable,
    input logic clk_gated
);

  localparam int COUNT_W = 3;

  // Every solver step may change any input. A flip-flop on clk samples its
  // input as it was before the edge, as the units behind the gate do.
  logic               first = 1'b1;
  logic [COUNT_W-1:0] clock_edges = '0;
  logic [COUNT_W-1:0] open_edges = '0;
  logic [COUNT_W-1:0] reset_edges = '0;
  logic [COUNT_W-1:0] gated_edges = '0;
  logic [COUNT_W-1:0] gated_in_reset = '0;

  always_ff @(posedge clk) begin
    first       <= 1'b0;
    clock_edges <= clock_edges + 1'b1;
    if (!rst_n || enable || test_enable) begin
      open_edges <= open_edges + 1'b1;
    end
    if (!rst_n) begin
      reset_edges <= reset_edges + 1'b1;
    end
  end

  // The same edge seen behind the gate, with reset as the units sample it
  always_ff @(posedge clk_gated) begin
    gated_edges <= gated_edges + 1'b1;
    if (!rst_n) begin
      gated_in_reset <= gated_in_reset + 1'b1;
    end
  end

  // The latch starts transparent
  always_comb begin
    start_low_m :
    assume (!first || !clk);
  end

  always_comb begin
    // Every clock edge in reset reaches the units
    open_in_reset_a :
    assert (gated_in_reset == reset_edges);

    // An edge passes exactly when the gate was open before it
    edges_match_a :
    assert (gated_edges == open_edges);

    // No pulse outside the high phase of the clock
    high_phase_only_a :
    assert (clk || !clk_gated);
  end

endmodule

bind pav_clk_gate pav_clk_gate_prop u_prop (
    .clk        (clk),
    .rst_n      (rst_n),
    .enable     (enable),
    .test_enable(test_enable),
    .clk_gated  (clk_gated)
);
