// -----------------------------------------------------------------------------
// pav_fme_median_miter.sv
// Predictor median against its mutant copy
// -----------------------------------------------------------------------------

module pav_fme_median_miter
  import pav_pkg::*;
(
    input logic signed [MV_W-1:0] a,
    input logic signed [MV_W-1:0] b,
    input logic signed [MV_W-1:0] c
);

  logic signed [MV_W-1:0] median_a;
  logic signed [MV_W-1:0] median_b;

  assign median_a = pav_fme_pkg::median(a, b, c);
  assign median_b = pav_fme_pkg_mutant::median(a, b, c);

  // Every caller takes the function result alone
  always_comb begin
    assert (median_a == median_b);
  end

endmodule
