// -----------------------------------------------------------------------------
// pav_md.sv
// Mode decision unit of stages S1 and S3
// -----------------------------------------------------------------------------

module pav_md
  import pav_pkg::*;
  import pav_md_pkg::*;
#(
    parameter int MAX_WIDTH      = 1920,
    parameter int SEARCH_RANGE_X = 64
) (
    input logic                   clk,
    input logic                   rst_n,
          pav_frame_if.unit       frame,
          pav_stage_if.unit       stage,
          pav_skip_if.md          skip,
          pav_ime_out_if.consumer ime_out,
          pav_s2_out_if.consumer  s2_out,
          pav_decision_if.md      decision,
          pav_verdict_if.unit     verdict
);

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  logic clk_unit;
  logic gate_enable;
  logic skip_busy;
  logic decide_active;
  logic nbr_busy;

  assign gate_enable = skip_busy || decide_active || nbr_busy || skip.req_valid || stage.start ||
      frame.abort || decision.mc_taken || decision.tq_taken || decision.skip_sad_valid ||
      decision.length_valid || verdict.valid;

  pav_clk_gate u_clk_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (gate_enable),
      .test_enable(1'b0),
      .clk_gated  (clk_unit)
  );

  // ---------------------------------------------------------------------------
  // Neighbour line buffer
  // ---------------------------------------------------------------------------
  logic skip_nbr_req;
  logic [MB_X_W-1:0] skip_nbr_col;
  logic skip_nbr_resp;
  logic decide_nbr_req;
  logic [MB_X_W-1:0] decide_nbr_col;
  logic decide_nbr_resp;
  nbr_entry_t top;
  // The corner entries supply one vector each
  // verilator lint_off UNUSEDSIGNAL
  nbr_entry_t top_left;
  nbr_entry_t top_right;
  // verilator lint_on UNUSEDSIGNAL
  logic [2:0] read_mask;
  logic nbr_wr_valid;
  logic [MB_X_W-1:0] nbr_wr_col;
  nbr_entry_t nbr_wr_entry;

  pav_md_nbr #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_nbr (
      .clk        (clk_unit),
      .rst_n      (rst_n),
      .abort_frame(frame.abort),
      .width_mbs  (frame.cfg.width_mbs),
      .skip_req   (skip_nbr_req),
      .skip_col   (skip_nbr_col),
      .skip_resp  (skip_nbr_resp),
      .decide_req (decide_nbr_req),
      .decide_col (decide_nbr_col),
      .decide_resp(decide_nbr_resp),
      .top_left   (top_left),
      .top        (top),
      .top_right  (top_right),
      .read_mask  (read_mask),
      .wr_valid   (nbr_wr_valid),
      .wr_col     (nbr_wr_col),
      .wr_entry   (nbr_wr_entry),
      .busy       (nbr_busy)
  );

  // Vectors next to the macroblock below: bottom-left of the top and top-right
  // entries, bottom-right of the top-left entry
  mv_nbr_t top_left_vector;
  mv_nbr_t top_vector;
  mv_nbr_t top_right_vector;

  assign top_left_vector  = nbr_of(top_left.available, top_left.intra, top_left.bottom_right);
  assign top_vector       = nbr_of(top.available, top.intra, top.bottom_left);
  assign top_right_vector = nbr_of(top_right.available, top_right.intra, top_right.bottom_left);

  // ---------------------------------------------------------------------------
  // S1 skip service
  // ---------------------------------------------------------------------------
  // Only the column and the row of the request position are needed
  // verilator lint_off UNUSEDSIGNAL
  mb_pos_t skip_request;
  // verilator lint_on UNUSEDSIGNAL

  assign skip_request = skip.req_mb;

  pav_md_skip u_skip (
      .clk                (clk_unit),
      .rst_n              (rst_n),
      .abort_frame        (frame.abort),
      .req_valid          (skip.req_valid),
      .req_x              (skip_request.x),
      .req_first_row      (skip_request.y == '0),
      .left_estimate      (skip.left_estimate),
      .resp_valid         (skip.resp_valid),
      .skip_vector        (skip.skip_vector),
      .estimated_predictor(skip.estimated_predictor),
      .top_neighbour      (skip.top_neighbour),
      .corner_neighbour   (skip.corner_neighbour),
      .nbr_req            (skip_nbr_req),
      .nbr_col            (skip_nbr_col),
      .nbr_resp           (skip_nbr_resp),
      .top_left           (top_left_vector),
      .top                (top_vector),
      .top_right          (top_right_vector),
      .busy               (skip_busy)
  );

  // ---------------------------------------------------------------------------
  // S3 decision
  // ---------------------------------------------------------------------------
  logic               slot;

  // Vector differences of the partitions in coding order, and the flag of a
  // P_L0_16x16 decision at the exact skip vector. The decision record has no
  // fields for them yet, so only the testbench reads them.
  // verilator lint_off UNUSEDSIGNAL
  mvd_t         [3:0] mvds;
  logic               skip_allowed;
  mb_decision_t       decision_core;
  mb_decision_t       redecision_core;

  // Vector differences and the skip flag join the decision records here
  always_comb begin
    decision.decision                = decision_core;
    decision.decision.mvds           = mvds;
    decision.decision.skip_allowed   = skip_allowed;
    decision.redecision              = redecision_core;
    decision.redecision.mvds         = mvds;
    decision.redecision.skip_allowed = skip_allowed;
  end
  // verilator lint_on UNUSEDSIGNAL
  logic report_window;
  // Read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic verdict_wait;
  logic [MB_INDEX_W-1:0] current_index;
  logic [MB_X_W-1:0] current_x;
  // verilator lint_on UNUSEDSIGNAL

  // Quarter-sample limit 4 (16 (c - x) - 22) of the column refresh
  function automatic mv_component_t vector_limit(input logic [REFRESH_LIMIT_W-1:0] limit_x);
    return MV_W'(4 * (int'($signed(limit_x)) + 1));
  endfunction

  // The S1 entry of the macroblock is read once, at stage start, because S1
  // of the macroblock two ahead writes the same entry once S3 has started
  logic            entry_early_skip;
  logic            entry_force_intra;
  logic            entry_forced;
  logic [QP_W-1:0] entry_qp;
  logic            entry_restricted;
  mv_component_t   entry_vector_limit;

  always_ff @(posedge clk_unit) begin
    if (stage.start) begin
      entry_early_skip  <= ime_out.entry[stage.slot].early_skip;
      entry_force_intra <= ime_out.entry[stage.slot].force_intra;
      entry_forced      <= ime_out.entry[stage.slot].forced;
      entry_qp          <= ime_out.entry[stage.slot].qp;
      entry_restricted  <= ime_out.entry[stage.slot].restricted;
      entry_vector_limit <= vector_limit(ime_out.entry[stage.slot].limit_x);
    end
  end

  pav_md_decide u_decide (
      .clk                  (clk_unit),
      .rst_n                (rst_n),
      .abort_frame          (frame.abort),
      .p_picture            (frame.cfg.frame_type == FRAME_P),
      .skip_threshold       (frame.cfg.coding.skip_threshold),
      .skip_threshold_chroma(frame.cfg.coding.skip_threshold_chroma),
      .ipcm_limit           (frame.cfg.coding.ipcm_limit),
      .cabac                (frame.cfg.coding.entropy_mode == ENTROPY_CABAC),
      .stage_start          (stage.start),
      .stage_index          (stage.mb.index),
      .stage_x              (stage.mb.x),
      .stage_top_row        (stage.mb.y == '0),
      .stage_last_in_row    (stage.mb.last_in_row),
      .stage_slot           (stage.slot),
      .stage_done           (stage.done),
      .stage_busy           (stage.busy),
      .slot                 (slot),
      .early_skip           (entry_early_skip),
      .force_intra          (entry_force_intra),
      .forced               (entry_forced),
      .restricted           (entry_restricted),
      .vector_limit         (entry_vector_limit),
      .qp                   (entry_qp),
      .fme_entry            (s2_out.fme[slot]),
      .intra16_mode         (s2_out.intra[slot].intra16_mode),
      .intra16_cost         (s2_out.intra[slot].intra16_cost),
      .chroma_mode          (s2_out.intra[slot].chroma_mode),
      .intra4_modes         (s2_out.intra[slot].intra4_modes),
      .intra4_cost          (s2_out.intra[slot].intra4_cost),
      .nbr_req              (decide_nbr_req),
      .nbr_col              (decide_nbr_col),
      .nbr_resp             (decide_nbr_resp),
      .top_left             (top_left_vector),
      .top                  (top),
      .top_right            (top_right_vector),
      .wr_valid             (nbr_wr_valid),
      .wr_col               (nbr_wr_col),
      .wr_entry             (nbr_wr_entry),
      .valid                (decision.valid),
      .decision             (decision_core),
      .mvds                 (mvds),
      .skip_allowed         (skip_allowed),
      .mc_taken             (decision.mc_taken),
      .tq_taken             (decision.tq_taken),
      .length_valid         (decision.length_valid),
      .length_bits          (decision.length_bits),
      .skip_sad_valid       (decision.skip_sad_valid),
      .skip_sad_luma        (decision.skip_sad_luma),
      .skip_sad_cb          (decision.skip_sad_cb),
      .skip_sad_cr          (decision.skip_sad_cr),
      .redecide_valid       (decision.redecide_valid),
      .redecision           (redecision_core),
      .verdict_valid        (verdict.valid),
      .verdict_pcm          (verdict.pcm),
      .verdict_wait         (verdict_wait),
      .current_index        (current_index),
      .current_x            (current_x),
      .report_window        (report_window),
      .active               (decide_active)
  );

endmodule
