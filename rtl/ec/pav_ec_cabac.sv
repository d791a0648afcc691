// -----------------------------------------------------------------------------
// pav_ec_cabac.sv
// CABAC arithmetic coder with context store
// -----------------------------------------------------------------------------

// Bins pass four registers: stage 1 reads and updates the context, stage 2
// updates the interval, stage 3 resolves outstanding bits, and the output
// stage lays the writes into chunks. Stages 1 to 3 move together whenever
// the command queue of the output stage has room.
module pav_ec_cabac
  import pav_pkg::*;
  import pav_ec_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    input  logic                           init_start,
    input  logic     [           QP_W-1:0] slice_qp,
    input  logic     [CTX_INIT_TYPE_W-1:0] init_type,
    output logic                           init_done,
    input  logic                           bin_valid,
    output logic                           bin_ready,
    input  bin_t                           bin,
    output logic                           out_valid,
    input  logic                           out_ready,
    output element_t                       out_element,
    input  logic     [    PCM_COUNT_W-1:0] limit,
    output logic                           verdict_valid,
    output logic                           verdict_pcm,
    output logic                           busy
);

  // A slice of the largest frame has fewer bits than this count can hold
  localparam int OUTSTANDING_W = 26;

  logic clk_gated;
  logic clk_enable;
  logic advance;
  logic init_busy;

  // ---------------------------------------------------------------------------
  // Stage 1
  // ---------------------------------------------------------------------------

  logic bin_valid_s1;
  bin_t bin_s1;
  logic lps_s1;
  logic [3:0][7:0] range_lps_s1;

  assign bin_ready = init_done && advance;

  always_ff @(posedge clk_gated) begin
    if (!rst_n || clear) begin
      bin_valid_s1 <= 1'b0;
    end else if (advance) begin
      bin_valid_s1 <= bin_valid && bin_ready;
    end
  end

  // Bin data
  always_ff @(posedge clk_gated) begin
    if (advance) begin
      bin_s1 <= bin;
    end
  end

  pav_ec_cabac_ctx u_ctx (
      .clk       (clk_gated),
      .rst_n     (rst_n),
      .clear     (clear),
      .init_start(init_start),
      .slice_qp  (slice_qp),
      .init_type (init_type),
      .init_busy (init_busy),
      .init_done (init_done),
      .update    (advance && bin_valid_s1 && (bin_s1.kind == BIN_DECISION)),
      .trial     (bin_s1.trial),
      .trial_over(advance && bin_valid_s1 && !bin_s1.trial),
      .ctx_index (bin_s1.ctx_index),
      .bin_value (bin_s1.value),
      .lps       (lps_s1),
      .range_lps (range_lps_s1)
  );

  // ---------------------------------------------------------------------------
  // Stages 2 and 3
  // ---------------------------------------------------------------------------

  logic                         cmd_push;
  logic                         cmd_is_element;
  element_t                     cmd_element;
  logic                         cmd_head_emit;
  logic                         cmd_head_bit;
  logic     [OUTSTANDING_W-1:0] cmd_run_length;
  logic     [              8:0] cmd_tail;
  logic     [              3:0] cmd_tail_length;
  logic                         cmd_flush;
  logic                         cmd_full;
  logic                         arith_busy;
  logic                         out_busy;

  assign advance = !cmd_full;

  pav_ec_cabac_arith #(
      .OUTSTANDING_W(OUTSTANDING_W)
  ) u_arith (
      .clk            (clk_gated),
      .rst_n          (rst_n),
      .clear          (clear),
      .advance        (advance),
      .count_restart  (init_start),
      .in_valid       (bin_valid_s1),
      .in_trial       (bin_s1.trial),
      .in_kind        (bin_s1.kind),
      .in_value       (bin_s1.value),
      .in_lps         (lps_s1),
      .in_range_lps   (range_lps_s1),
      .in_element     (bin_s1.element),
      .cmd_push       (cmd_push),
      .cmd_is_element (cmd_is_element),
      .cmd_element    (cmd_element),
      .cmd_head_emit  (cmd_head_emit),
      .cmd_head_bit   (cmd_head_bit),
      .cmd_run_length (cmd_run_length),
      .cmd_tail       (cmd_tail),
      .cmd_tail_length(cmd_tail_length),
      .cmd_flush      (cmd_flush),
      .limit          (limit),
      .verdict_valid  (verdict_valid),
      .verdict_pcm    (verdict_pcm),
      .busy           (arith_busy)
  );

  // ---------------------------------------------------------------------------
  // Output stage
  // ---------------------------------------------------------------------------

  pav_ec_cabac_out #(
      .OUTSTANDING_W(OUTSTANDING_W)
  ) u_out (
      .clk            (clk_gated),
      .rst_n          (rst_n),
      .clear          (clear),
      .cmd_push       (cmd_push),
      .cmd_is_element (cmd_is_element),
      .cmd_element    (cmd_element),
      .cmd_head_emit  (cmd_head_emit),
      .cmd_head_bit   (cmd_head_bit),
      .cmd_run_length (cmd_run_length),
      .cmd_tail       (cmd_tail),
      .cmd_tail_length(cmd_tail_length),
      .cmd_flush      (cmd_flush),
      .cmd_full       (cmd_full),
      .out_valid      (out_valid),
      .out_ready      (out_ready),
      .out_element    (out_element),
      .busy           (out_busy)
  );

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------

  // Outstanding bits and a partial chunk wait for later bins with the clock
  // stopped, so they do not count as work.
  assign busy       = init_busy || bin_valid_s1 || arith_busy || out_busy;
  assign clk_enable = busy || bin_valid || init_start || clear;

  pav_clk_gate u_clk_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (clk_enable),
      .test_enable(1'b0),
      .clk_gated  (clk_gated)
  );

endmodule
