// -----------------------------------------------------------------------------
// pav_tq.sv
// Transform, quantization and reconstruction unit of stage S3
// -----------------------------------------------------------------------------

module pav_tq
  import pav_tq_pkg::*;
#(
    parameter int MAX_WIDTH      = 1920,
    // Read by the bound checker only
    parameter int SEARCH_RANGE_X = 64
) (
    input logic                 clk,
    input logic                 rst_n,
          pav_frame_if.unit     frame,
          pav_stage_if.unit     stage,
          pav_src_rd_if.reader  src,
          pav_decision_if.tq    decision,
          pav_pred_if.tq        pred,
          pav_line_rd_if.buffer line,
          pav_mode_rd_if.buffer top_modes,
          pav_recon_if.tq       recon,
          pav_syntax_if.s3      syntax,
          pav_verdict_if.unit   verdict
);

  localparam int ROW_W = pav_pkg::ROW_W;
  localparam int ROW_INDEX_W = pav_pkg::MB_ROW_INDEX_W;
  localparam int MB_ROWS = pav_pkg::MB_ROWS;
  localparam int WORD_W = pav_pkg::SYNTAX_WORD_W;
  localparam int WORD_INDEX_W = pav_pkg::SYNTAX_WORD_INDEX_W;

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  logic clk_gated;
  logic gate_enable;
  logic gate_request;

  assign gate_enable = gate_request || stage.start || frame.frame_start || frame.abort ||
      verdict.valid;

  pav_clk_gate u_clk_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (gate_enable),
      .test_enable(1'b0),
      .clk_gated  (clk_gated)
  );

  // ---------------------------------------------------------------------------
  // Macroblock registers
  // ---------------------------------------------------------------------------
  pav_pkg::mb_pos_t                  mb;
  logic                              recon_slot;
  pav_pkg::mb_decision_t             decided;
  pav_pkg::mb_type_e                 dec_type;
  pav_pkg::intra16_mode_e            dec_intra16_mode;
  pav_pkg::chroma_mode_e             dec_chroma_mode;
  logic                              pcm_verdict;
  logic                   [QP_W-1:0] qp_luma;
  logic                   [QP_W-1:0] qp_chroma;
  qp_split_t                         qp_luma_split;
  qp_split_t                         qp_chroma_split;
  logic                              avail_top;
  logic                              avail_left;
  logic                              is_intra16;
  logic                              is_intra4;
  logic                              is_intra;
  logic                              clip_levels;
  logic signed            [QP_W-1:0] chroma_offset;

  assign is_intra16    = (dec_type == pav_pkg::MB_I_16X16);
  assign is_intra4     = (dec_type == pav_pkg::MB_I_4X4);
  assign is_intra      = is_intra16 || is_intra4 || (dec_type == pav_pkg::MB_I_PCM);
  assign avail_top     = (mb.y != '0);
  assign avail_left    = !mb.first_in_row;
  assign clip_levels   = (frame.cfg.coding.entropy_mode == pav_pkg::ENTROPY_CAVLC);
  assign pcm_verdict   = verdict.valid && verdict.pcm;
  assign chroma_offset = QP_W'($signed(frame.cfg.coding.chroma_qp_offset));

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  logic                         idle;
  logic                         take_decision;
  logic                         take_redecision;
  logic       [            4:0] resp_count;
  logic                         own_line_req;
  logic                         own_line_right;
  logic                         own_line_resp_valid;
  logic                         luma_setup_request;
  logic                         luma_setup_done;
  logic                         gen_active;
  logic       [            4:0] gen_count;
  logic                         line_write;
  logic                         finish_step;
  logic       [            4:0] row_count;
  logic                         issue_valid;
  block_tag_t                   issue_tag;
  logic                         dp_idle;
  logic                         dc_start;
  logic                         dc_done;
  logic       [            1:0] strip_y;
  logic                         loop_load;
  logic                         loop_strip_start;
  logic                         loop_strip_done;
  logic                         skip_report;
  logic                         length_request;
  logic                         length_done;
  logic                         pcm_active;
  logic                         pred_copy;
  logic                         sad_row_valid;
  logic                         sad_done;
  logic                         outputs_quiet;
  logic                         commit;
  logic       [ROW_INDEX_W-1:0] src_row_request;

  pav_tq_seq u_seq (
      .clk                (clk_gated),
      .rst_n              (rst_n),
      .abort              (frame.abort),
      .start              (stage.start),
      .idle               (idle),
      .done               (stage.done),
      .gate_request       (gate_request),
      .decision_valid     (decision.valid),
      .decision_type      (decision.decision.mb_type),
      .output_slot_free   (syntax.free_slots != '0),
      .redecide_valid     (decision.redecide_valid),
      .redecide_type      (decision.redecision.mb_type),
      .take_decision      (take_decision),
      .take_redecision    (take_redecision),
      .avail_top          (avail_top),
      .last_in_row        (mb.last_in_row),
      .is_intra16         (is_intra16),
      .is_intra4          (is_intra4),
      .src_req_valid      (src.req_valid),
      .src_req_ready      (src.req_ready),
      .src_req_row        (src_row_request),
      .src_resp_valid     (src.resp_valid),
      .resp_count         (resp_count),
      .sad_row_valid      (sad_row_valid),
      .own_line_req       (own_line_req),
      .own_line_right     (own_line_right),
      .own_line_resp_valid(own_line_resp_valid),
      .setup_request      (luma_setup_request),
      .setup_done         (luma_setup_done),
      .gen_active         (gen_active),
      .gen_count          (gen_count),
      .line_write         (line_write),
      .finish_step        (finish_step),
      .pred_valid         (pred.valid),
      .pred_row           (pred.row),
      .pred_ready         (pred.ready),
      .pred_copy          (pred_copy),
      .row_count          (row_count),
      .issue_valid        (issue_valid),
      .issue_tag          (issue_tag),
      .dp_idle            (dp_idle),
      .dc_start           (dc_start),
      .dc_done            (dc_done),
      .sad_done           (sad_done),
      .strip_y            (strip_y),
      .loop_load          (loop_load),
      .loop_strip_start   (loop_strip_start),
      .loop_strip_done    (loop_strip_done),
      .skip_report        (skip_report),
      .length_request     (length_request),
      .length_done        (length_done),
      .pcm_active         (pcm_active),
      .outputs_quiet      (outputs_quiet),
      .commit             (commit)
  );

  assign src.req_slot = mb.index[pav_pkg::SRC_SLOT_W-1:0];
  assign src.req_row = src_row_request;
  assign stage.busy = !idle;

  // ---------------------------------------------------------------------------
  // Decision capture and QP
  // ---------------------------------------------------------------------------
  assign decision.tq_taken = take_decision;

  always_ff @(posedge clk_gated) begin
    if (stage.start && idle) begin
      mb         <= stage.mb;
      recon_slot <= stage.slot;
    end
    if (take_decision) begin
      decided <= decision.decision;
    end else if (take_redecision) begin
      decided <= decision.redecision;
    end
  end

  assign dec_type         = decided.mb_type;
  assign dec_intra16_mode = decided.intra16_mode;
  assign dec_chroma_mode  = decided.chroma_mode;
  assign qp_luma          = decided.qp;

  // Both QP forms follow the decision register, one and two cycles later. At
  // least three cycles pass between a decision and the first block.
  always_ff @(posedge clk_gated) begin
    qp_chroma       <= chroma_qp(qp_luma, chroma_offset);
    qp_luma_split   <= qp_split(qp_luma);
    qp_chroma_split <= qp_split(qp_chroma);
  end

  // ---------------------------------------------------------------------------
  // Skip SADs and length
  // ---------------------------------------------------------------------------
  logic [pav_pkg::SAD_W-1:0] sad_luma;
  logic [pav_pkg::SAD_W-1:0] sad_cb;
  logic [pav_pkg::SAD_W-1:0] sad_cr;
  logic [              15:0] length_bits;

  assign decision.skip_sad_valid = skip_report;
  assign decision.skip_sad_luma  = sad_luma;
  assign decision.skip_sad_cb    = sad_cb;
  assign decision.skip_sad_cr    = sad_cr;
  assign decision.length_valid   = length_done;
  assign decision.length_bits    = length_bits;

  // ---------------------------------------------------------------------------
  // Intra neighbours and predictors
  // ---------------------------------------------------------------------------
  logic                                       out_row_valid;
  logic        [        ROW_INDEX_W-1:0]      out_row;
  logic        [              ROW_W-1:0]      out_row_data;
  logic                                       pred_block_valid;
  component_e                                 pred_block_comp;
  logic        [                    1:0]      pred_block_x;
  logic        [                    1:0]      pred_block_y;
  logic        [           SAMPLE_W-1:0]      pred_block        [BLOCK_SIZE];

  // Intra 4x4 loop
  logic        [           SAMPLE_W-1:0]      loop_top          [        16];
  logic        [           SAMPLE_W-1:0]      loop_top_right    [         4];
  logic        [           SAMPLE_W-1:0]      loop_top_left;
  logic        [           SAMPLE_W-1:0]      loop_left         [        16];
  logic                                       loop_levels_valid;
  logic        [                    1:0]      loop_levels_x;
  logic signed [            LEVEL_W-1:0]      loop_levels       [BLOCK_SIZE];
  logic                                       loop_recon_valid;
  logic        [                    1:0]      loop_recon_x;
  logic        [           SAMPLE_W-1:0]      loop_recon        [BLOCK_SIZE];
  // Busy is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       loop_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  block_tag_t                                 loop_level_tag;
  logic        [pav_pkg::BLOCKS_4X4-1:0]      prev_flags;
  logic        [pav_pkg::BLOCKS_4X4-1:0][2:0] rem_modes;
  logic        [                    6:0]      mode_bits;

  pav_tq_intra #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_intra (
      .clk                (clk_gated),
      .line_clk           (clk),
      .rst_n              (rst_n),
      .abort              (frame.abort),
      .frame_start        (frame.frame_start),
      .line               (line),
      .mb_x               (mb.x),
      .last_in_row        (mb.last_in_row),
      .avail_top          (avail_top),
      .avail_left         (avail_left),
      .intra16_mode       (dec_intra16_mode),
      .chroma_mode        (dec_chroma_mode),
      .own_line_req       (own_line_req),
      .own_line_right     (own_line_right),
      .own_line_resp_valid(own_line_resp_valid),
      .line_write         (line_write),
      .finish_step        (finish_step),
      .out_row_valid      (out_row_valid),
      .out_row            (out_row),
      .out_row_data       (out_row_data),
      .setup_request      (luma_setup_request),
      .setup_done         (luma_setup_done),
      .gen_active         (gen_active),
      .gen_count          (gen_count),
      .block_valid        (pred_block_valid),
      .block_comp         (pred_block_comp),
      .block_x            (pred_block_x),
      .block_y            (pred_block_y),
      .block_pred         (pred_block),
      .loop_top           (loop_top),
      .loop_top_right     (loop_top_right),
      .loop_top_left      (loop_top_left),
      .loop_left          (loop_left)
  );

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  logic                             dp_word_valid;
  logic [         WORD_INDEX_W-1:0] dp_word_index;
  logic [               WORD_W-1:0] dp_word_data;
  logic                             dp_row_valid;
  logic [          ROW_INDEX_W-1:0] dp_row_index;
  logic [                ROW_W-1:0] dp_row_data;
  logic [           BLOCK_SIZE-1:0] luma_nonzero;
  logic                             luma_dc_nonzero;
  logic                             chroma_dc_nonzero;
  logic                             chroma_ac_nonzero;
  logic [pav_pkg::SYNTAX_WORDS-1:0] dp_coded_words;
  logic                             dp_rst_n;

  assign dp_rst_n = rst_n && !frame.abort;

  pav_tq_datapath u_datapath (
      .clk              (clk_gated),
      .rst_n            (dp_rst_n),
      .mb_intra         (is_intra),
      .mb_clip          (clip_levels),
      .mb_zero_levels   (decided.forced_intra16),
      .qp_luma          (qp_luma_split),
      .qp_chroma        (qp_chroma_split),
      .luma_dc_enable   (is_intra16),
      .flags_clear      (take_decision),
      .src_valid        (src.resp_valid && !pcm_active),
      .src_row          (resp_count[1:0]),
      .src_data         (src.resp_data),
      .sad_row_valid    (sad_row_valid),
      .sad_row          (resp_count),
      .pred_row_valid   (pred.ready && pred.valid),
      .pred_row         (pred.row),
      .pred_row_data    (pred.data),
      .pred_block_valid (pred_block_valid),
      .pred_block_comp  (pred_block_comp),
      .pred_block_x     (pred_block_x),
      .pred_block_y     (pred_block_y),
      .pred_block_data  (pred_block),
      .loop_level_valid (loop_levels_valid),
      .loop_level_tag   (loop_level_tag),
      .loop_level       (loop_levels),
      .loop_recon_valid (loop_recon_valid),
      .loop_recon_x     (loop_recon_x),
      .loop_recon_y     (strip_y),
      .loop_recon       (loop_recon),
      .issue_valid      (issue_valid),
      .issue_tag        (issue_tag),
      .idle             (dp_idle),
      .dc_start         (dc_start),
      .dc_done          (dc_done),
      .word_valid       (dp_word_valid),
      .word_index       (dp_word_index),
      .word_data        (dp_word_data),
      .row_valid        (dp_row_valid),
      .row_index        (dp_row_index),
      .row_data         (dp_row_data),
      .luma_nonzero     (luma_nonzero),
      .luma_dc_nonzero  (luma_dc_nonzero),
      .chroma_dc_nonzero(chroma_dc_nonzero),
      .chroma_ac_nonzero(chroma_ac_nonzero),
      .coded_words      (dp_coded_words),
      .sad_luma         (sad_luma),
      .sad_cb           (sad_cb),
      .sad_cr           (sad_cr),
      .sad_done         (sad_done)
  );

  // ---------------------------------------------------------------------------
  // I_PCM samples, output rows and records
  // ---------------------------------------------------------------------------
  logic        [                    3:0] cbp_luma;
  logic        [                    1:0] cbp_chroma;
  logic                                  qp_delta_present;
  logic signed [pav_pkg::QP_DELTA_W-1:0] qp_delta;

  pav_tq_record u_record (
      .clk              (clk_gated),
      .rst_n            (rst_n),
      .abort            (frame.abort),
      .frame_start      (frame.frame_start),
      .frame_qp         (frame.cfg.frame_qp),
      .cabac            (!clip_levels),
      .mb               (mb),
      .recon_slot       (recon_slot),
      .decided          (decided),
      .is_intra16       (is_intra16),
      .is_intra         (is_intra),
      .prev_flags       (prev_flags),
      .rem_modes        (rem_modes),
      .pcm_verdict      (pcm_verdict),
      .pcm_active       (pcm_active),
      .src_resp_valid   (src.resp_valid),
      .src_resp_data    (src.resp_data),
      .resp_count       (resp_count),
      .copy_active      (pred_copy),
      .row_count        (pred.row),
      .copy_row_data    (pred.data),
      .dp_row_valid     (dp_row_valid),
      .dp_row_index     (dp_row_index),
      .dp_row_data      (dp_row_data),
      .dp_word_valid    (dp_word_valid),
      .dp_word_index    (dp_word_index),
      .dp_word_data     (dp_word_data),
      .dp_coded_words   (dp_coded_words),
      .luma_nonzero     (luma_nonzero),
      .luma_dc_nonzero  (luma_dc_nonzero),
      .chroma_dc_nonzero(chroma_dc_nonzero),
      .chroma_ac_nonzero(chroma_ac_nonzero),
      .out_row_valid    (out_row_valid),
      .out_row          (out_row),
      .out_row_data     (out_row_data),
      .cbp_luma         (cbp_luma),
      .cbp_chroma       (cbp_chroma),
      .qp_delta_present (qp_delta_present),
      .qp_delta         (qp_delta),
      .quiet            (outputs_quiet),
      .commit           (commit),
      .syntax           (syntax),
      .recon            (recon)
  );

  // ---------------------------------------------------------------------------
  // Intra 4x4 luma loop and modes
  // ---------------------------------------------------------------------------
  pav_tq_intra4 u_loop (
      .clk            (clk_gated),
      .rst_n          (dp_rst_n),
      .load           (loop_load),
      .qp             (qp_luma),
      .clip_levels    (clip_levels),
      .modes          (decided.intra4_modes),
      .avail_top      (avail_top),
      .avail_left     (avail_left),
      .avail_top_right(avail_top && !mb.last_in_row),
      .top_luma       (loop_top),
      .top_right_luma (loop_top_right),
      .top_left_luma  (loop_top_left),
      .left_luma      (loop_left),
      .src_valid      (src.resp_valid && !pcm_active),
      .src_row        (resp_count[1:0]),
      .src_data       (src.resp_data),
      .strip_start    (loop_strip_start),
      .strip_y        (strip_y),
      .strip_done     (loop_strip_done),
      .busy           (loop_busy),
      .levels_valid   (loop_levels_valid),
      .levels_x       (loop_levels_x),
      .levels         (loop_levels),
      .recon_valid    (loop_recon_valid),
      .recon_x        (loop_recon_x),
      .recon          (loop_recon)
  );

  always_comb begin
    loop_level_tag      = '0;
    loop_level_tag.kind = ITEM_BLOCK;
    loop_level_tag.comp = COMP_LUMA;
    loop_level_tag.x    = loop_levels_x;
    loop_level_tag.y    = strip_y;
  end

  pav_tq_modes #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_modes (
      .clk        (clk_gated),
      .line_clk   (clk),
      .rst_n      (rst_n),
      .top_modes  (top_modes),
      .mb_start   (take_decision),
      .mb_x       (mb.x),
      .avail_top  (avail_top),
      .avail_left (avail_left),
      .modes      (decided.intra4_modes),
      .prev_flags (prev_flags),
      .rem_modes  (rem_modes),
      .mode_bits  (mode_bits),
      .mb_end     (commit),
      .mb_intra4  (is_intra4),
      .pcm_verdict(pcm_verdict)
  );

  // ---------------------------------------------------------------------------
  // Length estimate
  // ---------------------------------------------------------------------------
  logic                           p_slice;
  logic [pav_pkg::MB_INDEX_W-1:0] skip_run;

  assign p_slice = (frame.cfg.frame_type == pav_pkg::FRAME_P);

  // Skipped macroblocks ahead of this one in the slice
  always_ff @(posedge clk_gated) begin
    if (!rst_n || frame.abort || frame.frame_start) begin
      skip_run <= '0;
    end else if (commit) begin
      skip_run <= (dec_type == pav_pkg::MB_P_SKIP) ? skip_run + 1'b1 : '0;
    end
  end

  pav_tq_length #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_length (
      .clk             (clk_gated),
      .rst_n           (dp_rst_n),
      .mb_start        (take_decision),
      .mb_x            (mb.x),
      .avail_left      (avail_left),
      .avail_top       (avail_top),
      .luma_ac_only    (is_intra16),
      .word_valid      (dp_word_valid),
      .word_index      (dp_word_index),
      .word_data       (dp_word_data),
      .request         (length_request),
      .cabac           (!clip_levels),
      .last_mb         (mb.last_in_frame),
      .p_slice         (p_slice),
      .skip_run        (skip_run),
      .mb_type         (dec_type),
      .intra16_mode    (dec_intra16_mode),
      .chroma_mode     (dec_chroma_mode),
      .cbp_luma        (cbp_luma),
      .cbp_chroma      (cbp_chroma),
      .qp_delta_present(qp_delta_present),
      .qp_delta        (qp_delta),
      .mvds            (decided.mvds),
      .intra4_mode_bits(mode_bits),
      .skip_allowed    (decided.skip_allowed),
      .done            (length_done),
      .length          (length_bits),
      .mb_end          (commit),
      .mb_pcm          (dec_type == pav_pkg::MB_I_PCM)
  );

endmodule
