// -----------------------------------------------------------------------------
// pav_clk_gate_chk.sv
// Assertions for the clock gate wrapper
// -----------------------------------------------------------------------------

module pav_clk_gate_chk (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic test_enable,
    input logic clk_gated
);

  // Rising edges of the gated clock, read one cycle later in the sampled
  // values of the next clock edge. The count starts at zero, because the
  // gated clock has no reset of its own.
  // verilator lint_off PROCASSINIT
  int unsigned gated_edges = 0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk_gated) begin
    gated_edges <= gated_edges + 1;
  end

  // ---------------------------------------------------------------------------
  // Open in reset, closed without enable
  // ---------------------------------------------------------------------------

  open_in_reset_a :
  assert property (@(posedge clk) !rst_n |=> gated_edges == $past(gated_edges) + 1);

  open_when_enabled_a :
  assert property (@(posedge clk) enable || test_enable |=> gated_edges == $past(gated_edges) + 1);

  closed_when_idle_a :
  assert property (@(posedge clk) rst_n && !enable && !test_enable |=>
      gated_edges == $past(gated_edges));

  // The gated clock is low at the end of every low phase of the clock. A pulse
  // inside the low phase would add an edge that the counts above see.
  high_phase_only_a :
  assert property (@(posedge clk) !clk_gated);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------

  c_reset_with_gate_closed :
  cover property (@(posedge clk) !rst_n && !enable && !test_enable);

endmodule

bind pav_clk_gate pav_clk_gate_chk u_clk_gate_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .enable     (enable),
    .test_enable(test_enable),
    .clk_gated  (clk_gated)
);
