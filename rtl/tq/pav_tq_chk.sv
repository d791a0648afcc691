// -----------------------------------------------------------------------------
// pav_tq_chk.sv
// Assertions of the transform unit, bound into pav_tq
// -----------------------------------------------------------------------------

module pav_tq_chk #(
    parameter int SEARCH_RANGE_X = 64
) (
    input logic       clk,
    input logic       rst_n,
    input logic       abort,
    input logic       idle,
    input logic       stage_start,
    input logic       stage_done,
    input logic       src_req_valid,
    input logic       src_req_ready,
    input logic [4:0] src_req_row,
    input logic [2:0] src_req_slot,
    input logic       pred_ready,
    input logic       pred_valid,
    input logic       pred_last,
    input logic       pred_final_row,
    input logic       recon_row_valid,
    input logic       recon_info_valid,
    input logic       coef_valid,
    input logic       hdr_valid,
    input logic       dp_word_valid,
    input logic       pcm_word_valid,
    input logic       tq_taken,
    input logic       decision_valid,
    input logic       loop_levels,
    input logic       quant_levels,
    input logic       loop_recon,
    input logic       inverse_done,
    input logic       loop_strip,
    input logic       loop_busy,
    input logic       issue_any,
    input logic       modes_req,
    input logic       modes_ready,
    input logic       modes_resp,
    input logic       take_redecision,
    input logic       skip_answer,
    input logic       redecided_inter,
    input logic       answer_kind_ok,
    input logic       length_valid,
    input logic       length_zero,
    input logic       zero_allowed,
    input logic       own_line_req,
    input logic       line_wr_valid,
    input logic       strip_landing,
    input logic       strip_emitting,
    input logic       block_to_quant,
    input logic       dc_to_quant,
    input logic       block_to_dequant,
    input logic       dc_to_dequant,
    input logic [5:0] inflight,
    input logic       issue_valid,
    input logic [1:0] retired,
    input logic       qp_settled,
    input logic       forced_intra16,
    input logic       header_bare,

    // Decision vectors
    input logic               decision_intra,
    input pav_pkg::mv_t [3:0] decision_vectors,

    // Intra 4x4 loop, one block at a time
    input logic       loop_block,
    input logic [3:0] loop_mode,
    input logic       loop_left,
    input logic       loop_top,
    input logic       loop_top_right,

    // CABAC I_PCM check
    input logic                               cabac,
    input logic                               hdr_check,
    input pav_pkg::mb_type_e                  hdr_type,
    input logic                               pcm_push,
    input logic                               pcm_full,
    input logic                               pcm_cr_pending,
    input logic                               pcm_row_push,
    input logic                               verdict_valid,
    input logic [pav_pkg::MB_INDEX_W-1:0]     verdict_index,
    input logic [pav_pkg::MB_INDEX_W-1:0]     mb_index
);

  localparam int LIMIT_X = 4 * SEARCH_RANGE_X;
  localparam int LIMIT_Y = 4 * 32;

  function automatic logic in_range(input pav_pkg::mv_t mv);
    return (int'(mv.x) >= -LIMIT_X) && (int'(mv.x) <= LIMIT_X) &&
        (int'(mv.y) >= -LIMIT_Y) && (int'(mv.y) <= LIMIT_Y);
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  // An abort drops requests in flight
  default disable iff (!rst_n || abort);

  // verilog_format: off

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_src_held: assert property (
    src_req_valid && !src_req_ready |=> src_req_valid && $stable(src_req_row) && $stable(src_req_slot)
  );

  a_pred_last:     assert property (pred_valid && pred_ready |-> (pred_last == pred_final_row));
  a_start_idle:    assert property (stage_start |-> idle);
  a_done_pulse:    assert property (stage_done |=> !stage_done);
  a_taken_valid:   assert property (tq_taken |-> decision_valid);
  a_redecide_kind: assert property (take_redecision && skip_answer |-> redecided_inter);
  a_answer_kind:   assert property (take_redecision && !skip_answer |-> answer_kind_ok);
  a_length_pulse:  assert property (length_valid |=> !length_valid);
  a_length_zero:   assert property (length_valid && length_zero |-> zero_allowed);

  // A forced intra macroblock codes no level and no QP change
  a_forced_bare:   assert property (hdr_valid && forced_intra16 |-> header_bare);

  // Inter vectors stay in the configured search range
  a_vector_range:  assert property (tq_taken && !decision_intra |->
    in_range(decision_vectors[0]) && in_range(decision_vectors[1]) &&
    in_range(decision_vectors[2]) && in_range(decision_vectors[3]));

  a_modes_answer:  assert property (modes_req && modes_ready |=> modes_resp);
  a_modes_asked:   assert property (modes_resp |-> $past(modes_req && modes_ready));

  // ---------------------------------------------------------------------------
  // Outputs only for a macroblock in progress
  // ---------------------------------------------------------------------------
  a_pred_ready_busy:  assert property (pred_ready |-> !idle);
  a_rows_busy:        assert property (recon_row_valid |-> !idle);
  a_words_busy:       assert property (coef_valid |-> !idle);
  a_header_last:      assert property (hdr_valid |-> !coef_valid && !recon_row_valid);
  a_info_with_header: assert property (recon_info_valid == hdr_valid);
  a_word_sources:     assert property (!(dp_word_valid && pcm_word_valid));

  // ---------------------------------------------------------------------------
  // CABAC I_PCM check
  // ---------------------------------------------------------------------------
  a_pcm_room:         assert property (pcm_push |-> !pcm_full);
  a_pcm_cr_alone:     assert property (pcm_cr_pending |-> !pcm_row_push);
  a_check_cabac:      assert property (hdr_valid && hdr_check |-> cabac);
  a_cabac_never_pcm:  assert property (hdr_valid && cabac |-> hdr_type != pav_pkg::MB_I_PCM);
  a_verdict_idle:     assert property (verdict_valid |-> idle && (verdict_index == mb_index));

  // ---------------------------------------------------------------------------
  // Datapath invariants
  // ---------------------------------------------------------------------------
  a_line_port:        assert property (!(own_line_req && line_wr_valid));
  a_strip_spacing:    assert property (!(strip_landing && strip_emitting));
  a_dc_quant_alone:   assert property (!(block_to_quant && dc_to_quant));
  a_dc_dequant_alone: assert property (!(block_to_dequant && dc_to_dequant));
  a_inflight_bound:   assert property (6'(retired) <= inflight + 6'(issue_valid));
  a_idle_empty:       assert property (stage_done |-> (inflight == '0));
  a_qp_settled:       assert property (issue_valid |-> qp_settled);

  // The intra 4x4 loop shares the coefficient words and the row assembly
  a_loop_words:       assert property (!(loop_levels && quant_levels));
  a_loop_rows:        assert property (!(loop_recon && inverse_done));
  a_loop_alone:       assert property (loop_strip |-> !issue_any);
  a_loop_busy:        assert property (loop_strip |-> loop_busy);
  a_loop_start_idle:  assert property (stage_start |-> !loop_busy);

  // ---------------------------------------------------------------------------
  // Intra 4x4 loop cover points
  // ---------------------------------------------------------------------------
  c_loop_vertical:            cover property (loop_block && (loop_mode == 4'd0));
  c_loop_horizontal:          cover property (loop_block && (loop_mode == 4'd1));
  c_loop_dc:                  cover property (loop_block && (loop_mode == 4'd2));
  c_loop_down_left:           cover property (loop_block && (loop_mode == 4'd3));
  c_loop_down_right:          cover property (loop_block && (loop_mode == 4'd4));
  c_loop_vertical_right:      cover property (loop_block && (loop_mode == 4'd5));
  c_loop_horizontal_down:     cover property (loop_block && (loop_mode == 4'd6));
  c_loop_vertical_left:       cover property (loop_block && (loop_mode == 4'd7));
  c_loop_horizontal_up:       cover property (loop_block && (loop_mode == 4'd8));
  c_loop_no_left:             cover property (loop_block && !loop_left);
  c_loop_no_top:              cover property (loop_block && !loop_top);
  c_loop_left_only:           cover property (loop_block && loop_left && !loop_top);
  c_loop_down_left_no_tr:     cover property (loop_block && (loop_mode == 4'd3) && !loop_top_right);
  c_loop_down_left_tr:        cover property (loop_block && (loop_mode == 4'd3) && loop_top_right);
  c_loop_vertical_left_no_tr: cover property (loop_block && (loop_mode == 4'd7) && !loop_top_right);
  c_loop_vertical_left_tr:    cover property (loop_block && (loop_mode == 4'd7) && loop_top_right);

  // verilog_format: on

endmodule

// verilog_format: off
bind pav_tq pav_tq_chk #(
  .SEARCH_RANGE_X(SEARCH_RANGE_X)
) u_chk (
  .clk             (clk),
  .rst_n           (rst_n),
  .abort           (frame.abort),
  .idle            (idle),
  .stage_start     (stage.start),
  .stage_done      (stage.done),
  .src_req_valid   (src.req_valid),
  .src_req_ready   (src.req_ready),
  .src_req_row     (src.req_row),
  .src_req_slot    (src.req_slot),
  .pred_ready      (pred.ready),
  .pred_valid      (pred.valid),
  .pred_last       (pred.last),
  .pred_final_row  (row_count == unsigned'(5'(MB_ROWS - 1))),
  .recon_row_valid (recon.row_valid),
  .recon_info_valid(recon.info_valid),
  .coef_valid      (syntax.coef_valid),
  .hdr_valid       (syntax.hdr_valid),
  .dp_word_valid   (dp_word_valid),
  .pcm_word_valid  (u_record.pcm_word_valid),
  .tq_taken        (decision.tq_taken),
  .decision_valid  (decision.valid),
  .loop_levels     (loop_levels_valid),
  .quant_levels    (u_datapath.level_valid),
  .loop_recon      (loop_recon_valid),
  .inverse_done    (u_datapath.inverse_valid),
  .loop_strip      (u_seq.loop_active),
  .loop_busy       (loop_busy),
  .issue_any       (u_datapath.issue_valid),
  .modes_req       (top_modes.req_valid),
  .modes_ready     (top_modes.req_ready),
  .modes_resp      (top_modes.resp_valid),
  .take_redecision (take_redecision),
  .skip_answer     (u_seq.skip_answer),
  .redecided_inter ((decision.redecision.mb_type == pav_pkg::MB_P_SKIP)
                    || (decision.redecision.mb_type == pav_pkg::MB_P_16X16)),
  .answer_kind_ok  ((decision.redecision.mb_type == dec_type)
                    || (decision.redecision.mb_type == pav_pkg::MB_I_PCM)
                    || ((decision.redecision.mb_type == pav_pkg::MB_P_SKIP) && (length_bits == '0))),
  .length_valid    (decision.length_valid),
  .length_zero     (decision.length_bits == '0),
  .zero_allowed    ((dec_type == pav_pkg::MB_P_16X16) && decided.skip_allowed),
  .own_line_req    (own_line_req),
  .line_wr_valid   (u_intra.line_wr_valid),
  .strip_landing   (u_datapath.recon_valid),
  .strip_emitting  (u_datapath.emit_active),
  .block_to_quant  (u_datapath.block_to_quant),
  .dc_to_quant     (u_datapath.luma_dc_to_quant || u_datapath.chroma_dc_pending),
  .block_to_dequant(u_datapath.block_to_dequant),
  .dc_to_dequant   (u_datapath.luma_dc_to_dequant || u_datapath.chroma_scale_pending),
  .inflight        (u_datapath.inflight),
  .issue_valid     (u_datapath.issue_valid),
  .retired         (u_datapath.retired),
  .qp_settled      ((qp_chroma == pav_tq_pkg::chroma_qp(qp_luma, chroma_offset))
                    && (qp_luma_split == pav_tq_pkg::qp_split(qp_luma))
                    && (qp_chroma_split == pav_tq_pkg::qp_split(qp_chroma))),
  .forced_intra16  (decided.forced_intra16),
  .header_bare     ((syntax.hdr.cbp_luma == '0) && (syntax.hdr.cbp_chroma == '0)
                    && !syntax.hdr.luma_dc_coded && syntax.hdr.qp_delta_present
                    && (syntax.hdr.qp_delta == '0) && (syntax.coded_words == '0)),
  .decision_intra  (decision.decision.intra),
  .decision_vectors(decision.decision.vectors),
  .loop_block      (u_loop.edge_valid),
  .loop_mode       (u_loop.mode),
  .loop_left       (u_loop.block_left),
  .loop_top        (u_loop.block_top),
  .loop_top_right  (u_loop.block_top_right),
  .cabac           (!clip_levels),
  .hdr_check       (syntax.hdr.pcm_check),
  .hdr_type        (syntax.hdr.mb_type),
  .pcm_push        (u_record.pcm_push),
  .pcm_full        (u_record.pcm_full),
  .pcm_cr_pending  (u_record.pcm_cr_pending),
  .pcm_row_push    (u_record.pcm_row_valid && ((u_record.out_row < 5'd16) || u_record.out_row[0])),
  .verdict_valid   (verdict.valid),
  .verdict_index   (verdict.index),
  .mb_index        (mb.index)
);
// verilog_format: on
