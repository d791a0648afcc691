// -----------------------------------------------------------------------------
// pav_fme_select_miter.sv
// Candidate selection against its mutant copy, same inputs
// -----------------------------------------------------------------------------

module pav_fme_select_miter
  import pav_pkg::*;
  import pav_fme_pkg::*;
(
    input logic clk,

    // Inputs of both copies
    input logic                                     rst_n,
    input logic                                     clear,
    input mv_t  [  PARTITIONS-1:0]                  vectors,
    input mv_t                                      predictor,
    input logic [    LAMBDA_W-1:0]                  lambda,
    input logic                                     sums_valid,
    input logic [PART_INDEX_W-1:0]                  sums_part,
    input logic [  CANDIDATES-1:0][PART_SATD_W-1:0] sums
);

  // ---------------------------------------------------------------------------
  // Both copies
  // ---------------------------------------------------------------------------
  logic                    best_valid_a;
  logic                    best_valid_b;
  logic                    busy_a;
  logic                    busy_b;
  logic [PART_INDEX_W-1:0] best_part_a;
  logic [PART_INDEX_W-1:0] best_part_b;
  mv_t                     best_vector_a;
  mv_t                     best_vector_b;
  logic [      COST_W-1:0] best_cost_a;
  logic [      COST_W-1:0] best_cost_b;

  pav_fme_select u_design (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .vectors    (vectors),
      .predictor  (predictor),
      .lambda     (lambda),
      .sums_valid (sums_valid),
      .sums_part  (sums_part),
      .sums       (sums),
      .best_valid (best_valid_a),
      .busy       (busy_a),
      .best_part  (best_part_a),
      .best_vector(best_vector_a),
      .best_cost  (best_cost_a)
  );

  pav_fme_select_mutant u_mutant (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .vectors    (vectors),
      .predictor  (predictor),
      .lambda     (lambda),
      .sums_valid (sums_valid),
      .sums_part  (sums_part),
      .sums       (sums),
      .best_valid (best_valid_b),
      .busy       (busy_b),
      .best_part  (best_part_b),
      .best_vector(best_vector_b),
      .best_cost  (best_cost_b)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Every register of the copies, reset or not
  logic same;

  always_comb begin
    same = 1'b1;
    same = same && (u_design.best_cost       == u_mutant.best_cost);
    same = same && (u_design.best_offset     == u_mutant.best_offset);
    same = same && (u_design.best_part       == u_mutant.best_part);
    same = same && (u_design.best_row        == u_mutant.best_row);
    same = same && (u_design.best_valid      == u_mutant.best_valid);
    same = same && (u_design.bits            == u_mutant.bits);
    same = same && (u_design.bits_in_range   == u_mutant.bits_in_range);
    same = same && (u_design.bits_last       == u_mutant.bits_last);
    same = same && (u_design.bits_part       == u_mutant.bits_part);
    same = same && (u_design.bits_row        == u_mutant.bits_row);
    same = same && (u_design.bits_satd       == u_mutant.bits_satd);
    same = same && (u_design.bits_valid      == u_mutant.bits_valid);
    same = same && (u_design.centre          == u_mutant.centre);
    same = same && (u_design.cost_in_range   == u_mutant.cost_in_range);
    same = same && (u_design.cost_last       == u_mutant.cost_last);
    same = same && (u_design.cost_part       == u_mutant.cost_part);
    same = same && (u_design.cost_row        == u_mutant.cost_row);
    same = same && (u_design.cost_valid      == u_mutant.cost_valid);
    same = same && (u_design.costs           == u_mutant.costs);
    same = same && (u_design.found           == u_mutant.found);
    same = same && (u_design.part            == u_mutant.part);
    same = same && (u_design.row             == u_mutant.row);
    same = same && (u_design.row_active      == u_mutant.row_active);
    same = same && (u_design.row_best_cost   == u_mutant.row_best_cost);
    same = same && (u_design.row_best_found  == u_mutant.row_best_found);
    same = same && (u_design.row_best_last   == u_mutant.row_best_last);
    same = same && (u_design.row_best_offset == u_mutant.row_best_offset);
    same = same && (u_design.row_best_part   == u_mutant.row_best_part);
    same = same && (u_design.row_best_row    == u_mutant.row_best_row);
    same = same && (u_design.row_best_valid  == u_mutant.row_best_valid);
  end

  // Both copies power up in one state, with the row counter in its range,
  // and are reset in the first cycle. A power-up row 7 while active would only
  // load the mutant's x into sums that the reset leaves unread.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (same);
      assume (!u_design.row_active || (u_design.row < 3'(OFFSETS)));
    end
  end

  // ---------------------------------------------------------------------------
  // Equal state and outputs
  // ---------------------------------------------------------------------------

  // The row counter passes 6 only on leaving its last row, which is the
  // invariant that keeps the mutant's eighth row select from being read
  always_comb begin
    if (started) begin
      assert (!u_design.row_active || (u_design.row < 3'(OFFSETS)));
      assert (same);
      assert (best_valid_a == best_valid_b);
      assert (busy_a == busy_b);
      assert (best_part_a == best_part_b);
      assert (best_vector_a == best_vector_b);
      assert (best_cost_a == best_cost_b);
    end
  end

endmodule
