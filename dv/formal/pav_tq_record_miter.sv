// -----------------------------------------------------------------------------
// pav_tq_record_miter.sv
// Record path against its mutant copy, same inputs
// -----------------------------------------------------------------------------

module pav_tq_record_miter
  import pav_tq_pkg::*;
(
    input logic clk,

    // Inputs of both copies
    input logic                                          rst_n,
    input logic                                          abort,
    input logic                                          frame_start,
    input logic                 [              QP_W-1:0] frame_qp,
    input logic                                          cabac,
    input logic                                          pcm_verdict,
    input pav_pkg::mb_pos_t                              mb,
    input logic                                          recon_slot,
    input pav_pkg::mb_decision_t                         decided,
    input logic                                          is_intra16,
    input logic                                          is_intra,
    input logic [pav_pkg::BLOCKS_4X4-1:0]                prev_flags,
    input logic [pav_pkg::BLOCKS_4X4-1:0][2:0]           rem_modes,
    input logic                                          pcm_active,
    input logic                                          src_resp_valid,
    input logic                 [    pav_pkg::ROW_W-1:0] src_resp_data,
    input logic                 [                   4:0] resp_count,
    input logic                                          copy_active,
    input logic                 [                   4:0] row_count,
    input logic                 [    pav_pkg::ROW_W-1:0] copy_row_data,
    input logic                                          dp_row_valid,
    input logic [pav_pkg::MB_ROW_INDEX_W-1:0]            dp_row_index,
    input logic                 [    pav_pkg::ROW_W-1:0] dp_row_data,
    input logic                                          dp_word_valid,
    input logic [pav_pkg::SYNTAX_WORD_INDEX_W-1:0]       dp_word_index,
    input logic [pav_pkg::SYNTAX_WORD_W-1:0]             dp_word_data,
    input logic [pav_pkg::SYNTAX_WORDS-1:0]              dp_coded_words,
    input logic                 [        BLOCK_SIZE-1:0] luma_nonzero,
    input logic                                          luma_dc_nonzero,
    input logic                                          chroma_dc_nonzero,
    input logic                                          chroma_ac_nonzero,
    input logic                                          commit,
    input logic                 [                   1:0] free_slots,

    // The length estimate samples the header fields while a macroblock runs
    input logic length_sample
);

  // ---------------------------------------------------------------------------
  // Both copies
  // ---------------------------------------------------------------------------
  pav_syntax_if syntax_a ();
  pav_syntax_if syntax_b ();
  pav_recon_if recon_a ();
  pav_recon_if recon_b ();

  assign syntax_a.free_slots = free_slots;
  assign syntax_b.free_slots = free_slots;

  logic                                  row_valid_a;
  logic                                  row_valid_b;
  logic        [pav_pkg::MB_ROW_INDEX_W-1:0] row_a;
  logic        [pav_pkg::MB_ROW_INDEX_W-1:0] row_b;
  logic        [pav_pkg::ROW_W-1:0]          row_data_a;
  logic        [pav_pkg::ROW_W-1:0]          row_data_b;
  logic        [                    3:0] cbp_luma_a;
  logic        [                    3:0] cbp_luma_b;
  logic        [                    1:0] cbp_chroma_a;
  logic        [                    1:0] cbp_chroma_b;
  logic                                  delta_present_a;
  logic                                  delta_present_b;
  logic signed [pav_pkg::QP_DELTA_W-1:0] delta_a;
  logic signed [pav_pkg::QP_DELTA_W-1:0] delta_b;
  logic                                  quiet_a;
  logic                                  quiet_b;

  pav_tq_record u_design (
      .clk              (clk),
      .rst_n            (rst_n),
      .abort            (abort),
      .frame_start      (frame_start),
      .frame_qp         (frame_qp),
      .cabac            (cabac),
      .mb               (mb),
      .recon_slot       (recon_slot),
      .decided          (decided),
      .is_intra16       (is_intra16),
      .is_intra         (is_intra),
      .prev_flags       (prev_flags),
      .rem_modes        (rem_modes),
      .pcm_verdict      (pcm_verdict),
      .pcm_active       (pcm_active),
      .src_resp_valid   (src_resp_valid),
      .src_resp_data    (src_resp_data),
      .resp_count       (resp_count),
      .copy_active      (copy_active),
      .row_count        (row_count),
      .copy_row_data    (copy_row_data),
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
      .out_row_valid    (row_valid_a),
      .out_row          (row_a),
      .out_row_data     (row_data_a),
      .cbp_luma         (cbp_luma_a),
      .cbp_chroma       (cbp_chroma_a),
      .qp_delta_present (delta_present_a),
      .qp_delta         (delta_a),
      .quiet            (quiet_a),
      .commit           (commit),
      .syntax           (syntax_a),
      .recon            (recon_a)
  );

  pav_tq_record_mutant u_mutant (
      .clk              (clk),
      .rst_n            (rst_n),
      .abort            (abort),
      .frame_start      (frame_start),
      .frame_qp         (frame_qp),
      .cabac            (cabac),
      .mb               (mb),
      .recon_slot       (recon_slot),
      .decided          (decided),
      .is_intra16       (is_intra16),
      .is_intra         (is_intra),
      .prev_flags       (prev_flags),
      .rem_modes        (rem_modes),
      .pcm_verdict      (pcm_verdict),
      .pcm_active       (pcm_active),
      .src_resp_valid   (src_resp_valid),
      .src_resp_data    (src_resp_data),
      .resp_count       (resp_count),
      .copy_active      (copy_active),
      .row_count        (row_count),
      .copy_row_data    (copy_row_data),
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
      .out_row_valid    (row_valid_b),
      .out_row          (row_b),
      .out_row_data     (row_data_b),
      .cbp_luma         (cbp_luma_b),
      .cbp_chroma       (cbp_chroma_b),
      .qp_delta_present (delta_present_b),
      .qp_delta         (delta_b),
      .quiet            (quiet_b),
      .commit           (commit),
      .syntax           (syntax_b),
      .recon            (recon_b)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The pipeline starts no macroblock between a reset and the first frame
  // start (one without an abort in the same cycle), so no record is committed,
  // no length is sampled and no verdict arrives there. An I_PCM macroblock
  // takes its 24 source rows in order. Both copies power up alike in the
  // registers that no reset clears.
  logic       started = 1'b0;
  logic       frame_seen = 1'b0;
  logic [4:0] pcm_rows = '0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      frame_seen <= 1'b0;
    end else if (frame_start && !abort) begin
      frame_seen <= 1'b1;
    end
    if (!rst_n || abort || !pcm_active) begin
      pcm_rows <= '0;
    end else if (src_resp_valid) begin
      pcm_rows <= pcm_rows + 1'b1;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (!frame_seen) begin
      assume (!commit);
      assume (!length_sample);
      assume (!pcm_verdict);
    end
    if (pcm_active) begin
      assume (pcm_rows < 5'(pav_pkg::MB_ROWS));
      assume (!src_resp_valid || (resp_count == pcm_rows));
    end
  end

  // ---------------------------------------------------------------------------
  // Induction invariants, state that both copies share once it matters
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started) begin
      if (frame_seen) begin
        assert (u_design.qp_pred == u_mutant.qp_pred);
      end
      if (frame_seen) begin
        assert (u_design.qp_pcm == u_mutant.qp_pcm);
      end
      assert (u_design.syntax_slot == u_mutant.syntax_slot);
      assert (u_design.out_row_valid == u_mutant.out_row_valid);
      assert (u_design.out_row == u_mutant.out_row);
      assert (u_design.out_row_data == u_mutant.out_row_data);
      assert (u_design.pcm_rows == u_mutant.pcm_rows);
      assert (u_design.coded_rows == u_mutant.coded_rows);
      assert (u_design.pcm_cr_pending == u_mutant.pcm_cr_pending);
      assert (u_design.pcm_cr_index == u_mutant.pcm_cr_index);
      assert (u_design.pcm_cr_word == u_mutant.pcm_cr_word);
      assert (u_design.pcm_chroma_even == u_mutant.pcm_chroma_even);
      assert (u_design.u_pcm_words.count == u_mutant.u_pcm_words.count);
      assert (u_design.u_pcm_words.read_index == u_mutant.u_pcm_words.read_index);
      assert (u_design.u_pcm_words.write_index == u_mutant.u_pcm_words.write_index);
      for (int entry = 0; entry < 4; entry++) begin
        assert (u_design.u_pcm_words.storage[entry] == u_mutant.u_pcm_words.storage[entry]);
      end
    end else begin
      assume (u_design.out_row_valid == u_mutant.out_row_valid);
      assume (u_design.pcm_rows == u_mutant.pcm_rows);
      assume (u_design.coded_rows == u_mutant.coded_rows);
      assume (u_design.pcm_cr_pending == u_mutant.pcm_cr_pending);
      assume (u_design.u_pcm_words.count == u_mutant.u_pcm_words.count);
      assume (u_design.u_pcm_words.read_index == u_mutant.u_pcm_words.read_index);
      assume (u_design.u_pcm_words.write_index == u_mutant.u_pcm_words.write_index);
      assume (u_design.out_row == u_mutant.out_row);
      assume (u_design.out_row_data == u_mutant.out_row_data);
      assume (u_design.pcm_cr_index == u_mutant.pcm_cr_index);
      assume (u_design.pcm_cr_word == u_mutant.pcm_cr_word);
      assume (u_design.pcm_chroma_even == u_mutant.pcm_chroma_even);
      for (int entry = 0; entry < 4; entry++) begin
        assume (u_design.u_pcm_words.storage[entry] == u_mutant.u_pcm_words.storage[entry]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs as the other units see them
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started && rst_n) begin
      assert (syntax_a.coef_valid == syntax_b.coef_valid);
      assert (syntax_a.hdr_valid == syntax_b.hdr_valid);
      assert (recon_a.row_valid == recon_b.row_valid);
      assert (recon_a.info_valid == recon_b.info_valid);
      assert (quiet_a == quiet_b);
      if (syntax_a.coef_valid) begin
        assert (syntax_a.coef_slot == syntax_b.coef_slot);
        assert (syntax_a.coef_word == syntax_b.coef_word);
        assert (syntax_a.coef_data == syntax_b.coef_data);
      end
      if (syntax_a.hdr_valid) begin
        assert (syntax_a.hdr_slot == syntax_b.hdr_slot);
        assert (syntax_a.hdr == syntax_b.hdr);
        assert (syntax_a.coded_words == syntax_b.coded_words);
      end
      if (recon_a.row_valid) begin
        assert (recon_a.slot == recon_b.slot);
        assert (recon_a.row == recon_b.row);
        assert (recon_a.data == recon_b.data);
      end
      if (recon_a.info_valid) begin
        assert (recon_a.info == recon_b.info);
      end
      if (length_sample) begin
        assert (cbp_luma_a == cbp_luma_b);
        assert (cbp_chroma_a == cbp_chroma_b);
        assert (delta_present_a == delta_present_b);
        assert (delta_a == delta_b);
      end
    end
  end

endmodule
