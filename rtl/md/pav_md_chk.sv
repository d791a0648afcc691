// -----------------------------------------------------------------------------
// pav_md_chk.sv
// Assertions of mode decision, bound into pav_md
// -----------------------------------------------------------------------------

module pav_md_chk
  import pav_pkg::*;
  import pav_md_pkg::*;
#(
    parameter int SEARCH_RANGE_X = 64
) (
    input logic                clk,
    input logic                rst_n,
    input logic                abort_frame,
    input logic                skip_req,
    input logic                skip_resp,
    input mv_t                 skip_vector,
    input mv_t                 estimated_predictor,
    input logic                stage_start,
    input logic                stage_done,
    input logic                stage_busy,
    input logic                valid,
    input mb_decision_t        decision,
    input logic                mc_taken,
    input logic                tq_taken,
    input logic                skip_sad_valid,
    input logic                length_valid,
    input logic         [15:0] length_bits,
    input logic                skip_allowed,
    input logic                report_window,
    input logic                redecide_valid,
    input mb_type_e            redecision_type,
    input logic                nbr_resp,
    input logic         [ 2:0] read_mask,
    input logic         [ 2:0] read_available,
    input logic                restricted,
    input mv_component_t       vector_limit,
    input logic                redecision_check,
    input logic                wr_valid,
    input logic [MB_X_W-1:0]   wr_col,
    input logic [MB_X_W-1:0]   current_x,
    input logic                verdict_valid,
    input logic [MB_INDEX_W-1:0] verdict_index,
    input logic                verdict_pending,
    input logic [MB_INDEX_W-1:0] current_index,
    input logic                cabac
);

  localparam int LIMIT_X = 4 * SEARCH_RANGE_X;
  localparam int LIMIT_Y = 4 * VERTICAL_RANGE;

  function automatic logic in_range(input mv_t mv);
    return (int'(mv.x) >= -LIMIT_X) && (int'(mv.x) <= LIMIT_X) &&
        (int'(mv.y) >= -LIMIT_Y) && (int'(mv.y) <= LIMIT_Y);
  endfunction

  // ---------------------------------------------------------------------------
  // Tracking
  // ---------------------------------------------------------------------------
  logic skip_outstanding;
  logic mc_seen;
  logic tq_seen;
  logic decided;
  logic sad_pending;
  logic length_pending;
  logic valid_before;
  logic awaiting_verdict;

  // From the flag of a macroblock to its verdict
  always_ff @(posedge clk) begin
    if (!rst_n || abort_frame) begin
      awaiting_verdict <= 1'b0;
    end else if (redecide_valid && redecision_check) begin
      awaiting_verdict <= 1'b1;
    end else if (verdict_valid) begin
      awaiting_verdict <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort_frame) begin
      skip_outstanding <= 1'b0;
      mc_seen          <= 1'b0;
      tq_seen          <= 1'b0;
      decided          <= 1'b0;
      sad_pending      <= 1'b0;
      length_pending   <= 1'b0;
      valid_before     <= 1'b0;
    end else begin
      valid_before <= valid;
      if (skip_req) skip_outstanding <= 1'b1;
      else if (skip_resp) skip_outstanding <= 1'b0;
      if (stage_start) begin
        decided <= 1'b0;
        mc_seen <= 1'b0;
        tq_seen <= 1'b0;
      end else begin
        if (valid && !valid_before) decided <= 1'b1;
        if (mc_taken) mc_seen <= 1'b1;
        if (tq_taken) tq_seen <= 1'b1;
      end
      if (skip_sad_valid) sad_pending <= 1'b1;
      else if (redecide_valid) sad_pending <= 1'b0;
      if (length_valid) length_pending <= 1'b1;
      else if (redecide_valid) length_pending <= 1'b0;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || abort_frame);

  // ---------------------------------------------------------------------------
  // S1 skip service
  // ---------------------------------------------------------------------------
  a_skip_one_request :
  assert property (skip_req |-> !skip_outstanding || skip_resp);
  a_skip_answer_requested :
  assert property (skip_resp |-> skip_outstanding);
  a_skip_answer_pulse :
  assert property (skip_resp |=> !skip_resp);
  a_skip_vector_range :
  assert property (skip_resp |-> in_range(skip_vector));
  a_skip_predictor_range :
  assert property (skip_resp |-> in_range(estimated_predictor));

  // ---------------------------------------------------------------------------
  // Stage
  // ---------------------------------------------------------------------------
  a_start_idle :
  assert property (stage_start |-> !stage_busy);
  a_done_pulse :
  assert property (stage_done |=> !stage_done);
  a_done_decided :
  assert property (stage_done |-> decided && !valid && !stage_busy);

  // ---------------------------------------------------------------------------
  // Decision exchange
  // ---------------------------------------------------------------------------
  a_one_decision :
  assert property (valid && !valid_before |-> !decided);
  a_valid_held :
  assert property (valid && !((mc_seen || mc_taken) && (tq_seen || tq_taken)) |=> valid && $stable(
      decision
  ));
  a_valid_released :
  assert property (valid && (mc_seen || mc_taken) && (tq_seen || tq_taken) |=> !valid);
  a_mc_taken_once :
  assert property (mc_taken |-> valid && !mc_seen);
  a_tq_taken_once :
  assert property (tq_taken |-> valid && !tq_seen);
  a_vectors_range :
  assert property (valid && !decision.intra |-> in_range(
      decision.vectors[0]
  ) && in_range(
      decision.vectors[1]
  ) && in_range(
      decision.vectors[2]
  ) && in_range(
      decision.vectors[3]
  ));
  a_intra_no_vectors :
  assert property (valid && decision.intra |-> decision.vectors == '0);
  a_redecide_reported :
  assert property (redecide_valid |-> sad_pending || length_pending);
  a_redecide_pulse :
  assert property (redecide_valid |=> !redecide_valid);
  a_redecide_after_sad :
  assert property (redecide_valid && sad_pending |->
      redecision_type inside {MB_P_SKIP, MB_P_16X16});
  a_redecide_after_length :
  assert property (redecide_valid && length_pending |-> redecision_type != MB_P_SKIP || skip_allowed);
  a_forced_intra16_type :
  assert property (valid && decision.forced_intra16 |-> decision.mb_type == MB_I_16X16);
  a_forced_never_pcm :
  assert property (redecide_valid && decision.forced_intra16 |-> redecision_type == MB_I_16X16);

  a_report_expected :
  assert property (skip_sad_valid || length_valid |-> report_window);
  a_report_pulse :
  assert property (skip_sad_valid || length_valid |=> !skip_sad_valid && !length_valid);
  a_check_cabac_only :
  assert property (redecide_valid && redecision_check |-> cabac && redecision_type != MB_I_PCM);
  a_cabac_never_pcm :
  assert property (redecide_valid && cabac |-> redecision_type != MB_I_PCM);

  // ---------------------------------------------------------------------------
  // CABAC I_PCM verdict: nothing that depends on it is released before it
  // ---------------------------------------------------------------------------
  a_verdict_expected :
  assert property (verdict_valid |-> awaiting_verdict && (verdict_index == current_index));
  a_verdict_pending :
  assert property (verdict_valid |-> verdict_pending);
  a_verdict_done :
  assert property (awaiting_verdict |-> !stage_done);
  a_verdict_next_decision :
  assert property (awaiting_verdict |-> !(valid && !valid_before));
  a_verdict_own_entry :
  assert property (awaiting_verdict && wr_valid |-> wr_col != current_x);

  a_zero_length_skip :
  assert property (length_valid && length_bits == '0 |-> skip_allowed);

  // ---------------------------------------------------------------------------
  // Line buffer: every entry read was written for the row above
  // ---------------------------------------------------------------------------
  a_top_written :
  assert property (nbr_resp |-> (read_mask & ~read_available) == '0);

  // ---------------------------------------------------------------------------
  // Column refresh: no vector left of the refresh column passes its limit
  // ---------------------------------------------------------------------------
  function automatic logic within_refresh(input mv_t [3:0] vectors);
    for (int quadrant = 0; quadrant < 4; quadrant++) begin
      if (vectors[quadrant].x > vector_limit) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_refresh_limit :
  assert property (valid && restricted && !decision.intra |-> within_refresh(decision.vectors));

endmodule

bind pav_md pav_md_chk #(
    .SEARCH_RANGE_X(SEARCH_RANGE_X)
) u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .abort_frame        (frame.abort),
    .skip_req           (skip.req_valid),
    .skip_resp          (skip.resp_valid),
    .skip_vector        (skip.skip_vector),
    .estimated_predictor(skip.estimated_predictor),
    .stage_start        (stage.start),
    .stage_done         (stage.done),
    .stage_busy         (stage.busy),
    .valid              (decision.valid),
    .decision           (decision.decision),
    .mc_taken           (decision.mc_taken),
    .tq_taken           (decision.tq_taken),
    .skip_sad_valid     (decision.skip_sad_valid),
    .length_valid       (decision.length_valid),
    .length_bits        (decision.length_bits),
    .skip_allowed       (skip_allowed),
    .report_window      (report_window),
    .redecide_valid     (decision.redecide_valid),
    .redecision_type    (decision.redecision.mb_type),
    .nbr_resp           (skip_nbr_resp || decide_nbr_resp),
    .read_mask          (read_mask),
    .read_available     ({top_right.available, top.available, top_left.available}),
    .restricted         (entry_restricted),
    .vector_limit       (entry_vector_limit),
    .redecision_check   (decision.redecision.pcm_check),
    .wr_valid           (nbr_wr_valid),
    .wr_col             (nbr_wr_col),
    .current_x          (current_x),
    .verdict_valid      (verdict.valid),
    .verdict_index      (verdict.index),
    .verdict_pending    (verdict.pending),
    .current_index      (current_index),
    .cabac              (frame.cfg.coding.entropy_mode == ENTROPY_CABAC)
);
