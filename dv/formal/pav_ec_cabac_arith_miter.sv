// -----------------------------------------------------------------------------
// pav_ec_cabac_arith_miter.sv
// CABAC interval and resolution stages against a mutant copy
// -----------------------------------------------------------------------------

module pav_ec_cabac_arith_miter
  import pav_ec_pkg::*;
(
    input logic clk,

    // Inputs of both copies
    input logic                             rst_n,
    input logic                             clear,
    input logic                             advance,
    input logic                             count_restart,
    input logic                             in_valid,
    input logic                             in_trial,
    input bin_kind_e                        in_kind,
    input logic                             in_value,
    input logic                             in_lps,
    input logic      [            3:0][7:0] in_range_lps,
    input element_t                         in_element,
    input logic      [PCM_COUNT_W-1:0]      limit
);

  localparam int OUTSTANDING_W = 26;

  // ---------------------------------------------------------------------------
  // Both copies
  // ---------------------------------------------------------------------------

  logic                     push_a;
  logic                     push_b;
  logic                     is_element_a;
  logic                     is_element_b;
  element_t                 element_a;
  element_t                 element_b;
  logic                     head_emit_a;
  logic                     head_emit_b;
  logic                     head_bit_a;
  logic                     head_bit_b;
  logic [OUTSTANDING_W-1:0] run_length_a;
  logic [OUTSTANDING_W-1:0] run_length_b;
  logic [              8:0] tail_a;
  logic [              8:0] tail_b;
  logic [              3:0] tail_length_a;
  logic [              3:0] tail_length_b;
  logic                     flush_a;
  logic                     flush_b;
  logic                     verdict_valid_a;
  logic                     verdict_valid_b;
  logic                     verdict_pcm_a;
  logic                     verdict_pcm_b;
  logic                     busy_a;
  logic                     busy_b;

  pav_ec_cabac_arith #(
      .OUTSTANDING_W(OUTSTANDING_W)
  ) u_design (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .advance        (advance),
      .count_restart  (count_restart),
      .in_valid       (in_valid),
      .in_trial       (in_trial),
      .in_kind        (in_kind),
      .in_value       (in_value),
      .in_lps         (in_lps),
      .in_range_lps   (in_range_lps),
      .in_element     (in_element),
      .cmd_push       (push_a),
      .cmd_is_element (is_element_a),
      .cmd_element    (element_a),
      .cmd_head_emit  (head_emit_a),
      .cmd_head_bit   (head_bit_a),
      .cmd_run_length (run_length_a),
      .cmd_tail       (tail_a),
      .cmd_tail_length(tail_length_a),
      .cmd_flush      (flush_a),
      .limit          (limit),
      .verdict_valid  (verdict_valid_a),
      .verdict_pcm    (verdict_pcm_a),
      .busy           (busy_a)
  );

  pav_ec_cabac_arith_mutant #(
      .OUTSTANDING_W(OUTSTANDING_W)
  ) u_mutant (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .advance        (advance),
      .count_restart  (count_restart),
      .in_valid       (in_valid),
      .in_trial       (in_trial),
      .in_kind        (in_kind),
      .in_value       (in_value),
      .in_lps         (in_lps),
      .in_range_lps   (in_range_lps),
      .in_element     (in_element),
      .cmd_push       (push_b),
      .cmd_is_element (is_element_b),
      .cmd_element    (element_b),
      .cmd_head_emit  (head_emit_b),
      .cmd_head_bit   (head_bit_b),
      .cmd_run_length (run_length_b),
      .cmd_tail       (tail_b),
      .cmd_tail_length(tail_length_b),
      .cmd_flush      (flush_b),
      .limit          (limit),
      .verdict_valid  (verdict_valid_b),
      .verdict_pcm    (verdict_pcm_b),
      .busy           (busy_b)
  );

  // ---------------------------------------------------------------------------
  // Bin order
  // ---------------------------------------------------------------------------

  // After a reset or a clear the binarizer sends a BIN_START outside any trial
  // ahead of every decision, bypass or terminate bin outside a trial. Trial
  // bins of any kind may come first. A flagged first macroblock of a slice
  // sends its BIN_START as a trial bin, which leaves low alone, and sends it
  // again outside the trial at its restart.
  logic started = 1'b0;
  logic start_taken = 1'b0;
  logic start_done = 1'b0;
  logic coding_bin;
  logic interval_coding;
  logic resolve_coding;

  assign coding_bin      = !in_trial && (in_kind inside {BIN_DECISION, BIN_BYPASS, BIN_TERMINATE});
  assign interval_coding = u_design.interval_valid && !u_design.interval_trial &&
                           (u_design.interval_kind inside {BIN_DECISION, BIN_BYPASS, BIN_TERMINATE});
  assign resolve_coding  = u_design.resolve_valid && !u_design.resolve_is_element &&
                           !u_design.resolve_start;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n || clear) begin
      start_taken <= 1'b0;
      start_done  <= 1'b0;
    end else begin
      if (advance && in_valid && !in_trial && (in_kind == BIN_START)) begin
        start_taken <= 1'b1;
      end
      if (advance && u_design.interval_valid && !u_design.interval_trial &&
          (u_design.interval_kind == BIN_START)) begin
        start_done <= 1'b1;
      end
    end
  end

  // Inputs as the binarizer sends them. A trial start always comes marked as a
  // trial bin, which the coder checker asserts (a_trial_start_marked).
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (in_kind inside {BIN_DECISION, BIN_BYPASS, BIN_TERMINATE, BIN_START, BIN_ELEMENT,
                            BIN_TRIAL});
    if (in_kind == BIN_TRIAL) begin
      assume (in_trial);
    end
    if (!start_taken) begin
      assume (!(advance && in_valid && coding_bin));
    end
  end

  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------

  always_comb begin
    if (started) begin
      assert (u_design.interval_valid == u_mutant.interval_valid);
      assert (u_design.interval_trial == u_mutant.interval_trial);
      assert (u_design.interval_kind == u_mutant.interval_kind);
      // Data registers hold a value only under their valid flag
      if (u_design.interval_valid) begin
        assert (u_design.interval_kind inside {BIN_DECISION, BIN_BYPASS, BIN_TERMINATE, BIN_START,
                                               BIN_ELEMENT, BIN_TRIAL});
        if (u_design.interval_kind == BIN_TRIAL) begin
          assert (u_design.interval_trial);
        end
        assert (u_design.interval_value == u_mutant.interval_value);
        assert (u_design.interval_lps == u_mutant.interval_lps);
        assert (u_design.interval_range_lps == u_mutant.interval_range_lps);
        assert (u_design.interval_element == u_mutant.interval_element);
      end
      assert (u_design.range == u_mutant.range);
      assert (u_design.trial_range == u_mutant.trial_range);
      assert (u_design.trial_open == u_mutant.trial_open);
      assert (u_design.trial_end == u_mutant.trial_end);
      assert (u_design.trial_shifts == u_mutant.trial_shifts);
      assert (u_design.trial_bound == u_mutant.trial_bound);
      assert (u_design.resolve_valid == u_mutant.resolve_valid);
      if (u_design.resolve_valid) begin
        assert (u_design.resolve_start == u_mutant.resolve_start);
        assert (u_design.resolve_is_element == u_mutant.resolve_is_element);
        assert (u_design.resolve_carry == u_mutant.resolve_carry);
        assert (u_design.resolve_length == u_mutant.resolve_length);
        assert (u_design.resolve_flush == u_mutant.resolve_flush);
      end
      if (u_design.resolve_valid && u_design.resolve_is_element) begin
        assert (u_design.resolve_element == u_mutant.resolve_element);
      end
      assert (u_design.head == u_mutant.head);
      assert (u_design.outstanding == u_mutant.outstanding);
      assert (u_design.first == u_mutant.first);
      assert (u_design.closed_offset == u_mutant.closed_offset);
      assert (u_design.flushed == u_mutant.flushed);
      if (resolve_coding) begin
        assert (u_design.resolve_bits == u_mutant.resolve_bits);
      end
      if (!start_taken) begin
        assert (!interval_coding);
      end
      if (start_taken && !start_done) begin
        assert (u_design.interval_valid && !u_design.interval_trial &&
                (u_design.interval_kind == BIN_START));
      end
      if (!start_done) begin
        assert (!resolve_coding);
      end else begin
        assert (u_design.low == u_mutant.low);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write commands and I_PCM verdict as the coder sees them
  // ---------------------------------------------------------------------------

  always_comb begin
    if (started) begin
      assert (push_a == push_b);
      assert (busy_a == busy_b);
      assert (verdict_valid_a == verdict_valid_b);
      assert (verdict_pcm_a == verdict_pcm_b);
      if (push_a) begin
        assert (is_element_a == is_element_b);
        if (is_element_a) begin
          assert (element_a == element_b);
        end else begin
          assert (head_emit_a == head_emit_b);
          assert (head_bit_a == head_bit_b);
          assert (run_length_a == run_length_b);
          assert (tail_a == tail_b);
          assert (tail_length_a == tail_length_b);
          assert (flush_a == flush_b);
        end
      end
    end
  end

endmodule
