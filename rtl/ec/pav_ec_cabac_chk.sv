// -----------------------------------------------------------------------------
// pav_ec_cabac_chk.sv
// CABAC coder handshake and invariant assertions
// -----------------------------------------------------------------------------

module pav_ec_cabac_chk
  import pav_pkg::*;
  import pav_ec_pkg::*;
#(
    parameter int OUTSTANDING_W = 26
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         clear,
    // Ports
    input logic                         init_start,
    input logic     [         QP_W-1:0] slice_qp,
    input logic                         init_done,
    input logic                         bin_valid,
    input logic                         bin_ready,
    input bin_t                         bin,
    input logic                         out_valid,
    input logic                         out_ready,
    input element_t                     out_element,
    input logic                         busy,
    // Stage 1 and the context store
    input logic                         init_busy,
    input logic                         store_update,
    // Interval and resolution stages
    input logic     [              8:0] range,
    input logic                         resolve_valid,
    input logic                         resolve_start,
    input logic                         resolve_carry,
    input logic     [              3:0] resolve_length,
    input logic                         head,
    input logic                         first,
    input logic     [OUTSTANDING_W-1:0] outstanding,
    input logic                         arith_busy,
    input logic                         flushed,
    // I_PCM check
    input logic                         interval_valid,
    input logic                         interval_trial,
    input logic                         advance,
    input logic     [              8:0] low,
    input logic                         trial_open,
    input logic                         trial_end,
    input logic     [  PCM_COUNT_W-1:0] trial_bound,
    input logic                         verdict_valid,
    input logic                         verdict_pcm,
    // Output stage
    input logic                         cmd_push,
    input logic                         cmd_full,
    input logic                         emit_partial,
    input logic     [              6:0] fill,
    input logic                         run_split
);

  localparam logic [QP_W-1:0] QP_MAX = QP_W'(51);
  localparam logic [CTX_INDEX_W-1:0] CTX_LIMIT = CTX_INDEX_W'(CTX_COUNT);
  localparam logic [LENGTH_W-1:0] CODE_LENGTH_MAX = LENGTH_W'(33);
  localparam logic [OUTSTANDING_W-1:0] LONG_RUN = OUTSTANDING_W'(64);
  localparam logic [8:0] RANGE_HALF = 9'd256;
  localparam logic [OUTSTANDING_W-1:0] OUTSTANDING_LIMIT = {OUTSTANDING_W{1'b1}} - 64;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || clear);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  // A trial bin is withdrawn when the verdict comes first
  a_bin_hold :
  assert property (bin_valid && !bin_ready && !bin.trial |=> bin_valid && $stable(bin));

  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_element));

  a_bins_after_init :
  assert property (bin_ready |-> init_done);

  a_context_index :
  assert property (bin_valid && bin_ready && (bin.kind == BIN_DECISION) |->
                   (bin.ctx_index < CTX_LIMIT) && (bin.ctx_index != CTX_TERMINATE));

  a_bin_kind :
  assert property (bin_valid |-> bin.kind inside {BIN_DECISION, BIN_BYPASS, BIN_TERMINATE,
                                                  BIN_START, BIN_ELEMENT, BIN_TRIAL});

  a_trial_start_marked :
  assert property (bin_valid && (bin.kind == BIN_TRIAL) |-> bin.trial);

  a_slice_qp :
  assert property (init_start |-> slice_qp <= QP_MAX);

  // The store takes either the initialization or decision bins, never both
  a_init_without_bins :
  assert property (init_busy |-> !store_update);

  a_busy_while_init :
  assert property (init_busy |-> busy);

  // ---------------------------------------------------------------------------
  // Coder invariants
  // ---------------------------------------------------------------------------

  a_range_normalized :
  assert property (range >= RANGE_HALF);

  // A carry never reaches a written bit, the hidden first bit or a held carry
  a_carry_target :
  assert property (resolve_valid && resolve_carry |-> !head && !first);

  a_carry_shifts :
  assert property (resolve_valid && resolve_carry |-> resolve_length != '0);

  a_held_carry_alone :
  assert property (head |-> outstanding == '0);

  a_outstanding_limit :
  assert property (outstanding < OUTSTANDING_LIMIT);

  // An engine start follows a flush, so no bit is dropped
  a_start_after_flush :
  assert property (resolve_valid && resolve_start |-> (outstanding == '0) && !head);

  // The bit count offset restarts with the contexts, never under a bin
  a_count_restart_idle :
  assert property (init_start |-> !arith_busy);

  // ---------------------------------------------------------------------------
  // I_PCM check
  // ---------------------------------------------------------------------------

  // The checkpoint: a trial bin leaves the coder state as it found it
  a_trial_keeps_state :
  assert property (advance && interval_valid && interval_trial |=> $stable(range) && $stable(low));

  a_trial_silent :
  assert property (advance && interval_valid && interval_trial |=> !resolve_valid);

  // No bin that follows a flagged macroblock's trial is coded before its verdict
  a_real_after_verdict :
  assert property (interval_valid && !interval_trial |-> !trial_open);

  a_verdict_in_trial :
  assert property (verdict_valid |-> trial_open);

  a_one_verdict :
  assert property (verdict_valid |=> !verdict_valid);

  // A trial that runs to its end uses up the bound from S3 exactly
  a_bound_used_up :
  assert property (trial_open && trial_end |-> trial_bound == '0);

  // ---------------------------------------------------------------------------
  // Output stage
  // ---------------------------------------------------------------------------

  a_queue_overflow :
  assert property (cmd_push |-> !cmd_full);

  a_partial_chunk :
  assert property (emit_partial |-> (fill != '0) && (fill < 7'd32));

  a_chunk_length :
  assert property (out_valid && (out_element.kind == ELEM_BITS) |->
                   (out_element.length != '0) && (out_element.length <= CODE_LENGTH_MAX));

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------

  c_long_outstanding_run :
  cover property (outstanding > LONG_RUN);

  c_carry :
  cover property (resolve_valid && resolve_carry);

  c_run_split :
  cover property (run_split);

  c_queue_full :
  cover property (cmd_full);

  c_partial_chunk :
  cover property (emit_partial);

  c_restart_after_flush :
  cover property (resolve_valid && resolve_start && flushed);

  c_verdict_pcm :
  cover property (verdict_valid && verdict_pcm);

  // A normal verdict before the last bin, and one that needs every bin
  c_verdict_early_normal :
  cover property (verdict_valid && !verdict_pcm && (trial_bound != '0));

  c_verdict_last_bin :
  cover property (verdict_valid && !verdict_pcm && (trial_bound == '0));

endmodule

bind pav_ec_cabac pav_ec_cabac_chk #(
    .OUTSTANDING_W(OUTSTANDING_W)
) u_pav_ec_cabac_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .init_start    (init_start),
    .slice_qp      (slice_qp),
    .init_done     (init_done),
    .bin_valid     (bin_valid),
    .bin_ready     (bin_ready),
    .bin           (bin),
    .out_valid     (out_valid),
    .out_ready     (out_ready),
    .out_element   (out_element),
    .busy          (busy),
    .init_busy     (init_busy),
    .store_update  (u_ctx.update),
    .range         (u_arith.range),
    .resolve_valid (u_arith.resolve_valid),
    .resolve_start (u_arith.resolve_start),
    .resolve_carry (u_arith.resolve_carry),
    .resolve_length(u_arith.resolve_length),
    .head          (u_arith.head),
    .first         (u_arith.first),
    .outstanding   (u_arith.outstanding),
    .arith_busy    (u_arith.busy),
    .flushed       (u_arith.flushed),
    .interval_valid(u_arith.interval_valid),
    .interval_trial(u_arith.interval_trial),
    .advance       (advance),
    .low           (u_arith.low),
    .trial_open    (u_arith.trial_open),
    .trial_end     (u_arith.trial_end),
    .trial_bound   (u_arith.trial_bound),
    .verdict_valid (verdict_valid),
    .verdict_pcm   (verdict_pcm),
    .cmd_push      (cmd_push),
    .cmd_full      (cmd_full),
    .emit_partial  (u_out.emit_partial),
    .fill          (u_out.fill),
    .run_split     (u_out.is_bits && u_out.piece_load && !u_out.whole)
);
