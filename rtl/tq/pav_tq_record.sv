// -----------------------------------------------------------------------------
// pav_tq_record.sv
// I_PCM samples, output rows, header record and side information
// -----------------------------------------------------------------------------

module pav_tq_record
  import pav_tq_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            abort,
    input logic            frame_start,
    input logic [QP_W-1:0] frame_qp,
    input logic            cabac,

    // Macroblock
    input pav_pkg::mb_pos_t      mb,
    input logic                  recon_slot,
    // The intra 4x4 modes and the skip flag of a decision are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input pav_pkg::mb_decision_t decided,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  is_intra16,
    input logic                  is_intra,

    // Intra 4x4 prediction modes in coding order
    input logic [pav_pkg::BLOCKS_4X4-1:0]      prev_flags,
    input logic [pav_pkg::BLOCKS_4X4-1:0][2:0] rem_modes,

    // Source rows of an I_PCM macroblock, and the I_PCM verdict on the last
    // committed one under CABAC
    input logic                      pcm_verdict,
    input logic                      pcm_active,
    input logic                      src_resp_valid,
    input logic [pav_pkg::ROW_W-1:0] src_resp_data,
    input logic [               4:0] resp_count,

    // Prediction rows of a P_Skip macroblock
    input logic                      copy_active,
    input logic [               4:0] row_count,
    input logic [pav_pkg::ROW_W-1:0] copy_row_data,

    // Datapath results
    input logic                                    dp_row_valid,
    input logic [     pav_pkg::MB_ROW_INDEX_W-1:0] dp_row_index,
    input logic [              pav_pkg::ROW_W-1:0] dp_row_data,
    input logic                                    dp_word_valid,
    input logic [pav_pkg::SYNTAX_WORD_INDEX_W-1:0] dp_word_index,
    input logic [      pav_pkg::SYNTAX_WORD_W-1:0] dp_word_data,
    input logic [       pav_pkg::SYNTAX_WORDS-1:0] dp_coded_words,
    input logic [                  BLOCK_SIZE-1:0] luma_nonzero,
    input logic                                    luma_dc_nonzero,
    input logic                                    chroma_dc_nonzero,
    input logic                                    chroma_ac_nonzero,

    // Rows as they leave the unit
    output logic                               out_row_valid,
    output logic [pav_pkg::MB_ROW_INDEX_W-1:0] out_row,
    output logic [         pav_pkg::ROW_W-1:0] out_row_data,

    // Header fields for the length estimate
    output logic        [                    3:0] cbp_luma,
    output logic        [                    1:0] cbp_chroma,
    output logic                                  qp_delta_present,
    output logic signed [pav_pkg::QP_DELTA_W-1:0] qp_delta,

    // Completion
    output logic quiet,
    input  logic commit,

    pav_syntax_if.s3 syntax,
    pav_recon_if.tq  recon
);

  localparam int ROW_W = pav_pkg::ROW_W;
  localparam int ROW_INDEX_W = pav_pkg::MB_ROW_INDEX_W;
  localparam int WORD_W = pav_pkg::SYNTAX_WORD_W;
  localparam int WORD_INDEX_W = pav_pkg::SYNTAX_WORD_INDEX_W;
  localparam int SLOT_W = pav_pkg::SYNTAX_SLOT_W;
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(pav_pkg::SYNTAX_SLOTS - 1);
  localparam int QP_RANGE = 52;
  localparam int signed DELTA_MAX = 25;
  localparam int signed DELTA_MIN = -26;

  // ---------------------------------------------------------------------------
  // I_PCM samples
  // ---------------------------------------------------------------------------
  // The samples are the rows as they leave the unit: the source of an I_PCM
  // macroblock under CAVLC, the reconstruction of every macroblock that is not
  // forced under CABAC, where the header tells the entropy coder whether a
  // verdict may need them. Luma rows become words 0 to 15 above the base.
  // Chroma rows are interleaved, so two rows make one Cb word (16 to 19) and
  // one Cr word (20 to 23). The words hold samples, which are widened to
  // 16-bit lanes on the way out.
  localparam int PCM_ENTRY_W = WORD_INDEX_W + ROW_W;
  localparam int PCM_DEPTH = 4;

  logic                    pcm_resp;
  logic                    pcm_rows;
  logic                    coded_rows;
  logic                    capture_rows;
  logic                    pcm_row_valid;
  logic [WORD_INDEX_W-1:0] pcm_base;
  logic [       ROW_W-1:0] pcm_chroma_even;
  logic [       ROW_W-1:0] pcm_cb_word;
  logic [       ROW_W-1:0] pcm_cr_word;
  logic [WORD_INDEX_W-1:0] pcm_cr_index;
  logic                    pcm_cr_pending;
  logic                    pcm_push;
  logic [ PCM_ENTRY_W-1:0] pcm_push_entry;
  logic                    pcm_pop;
  logic [ PCM_ENTRY_W-1:0] pcm_head;
  logic                    pcm_empty;
  // The level is unused, and full is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    pcm_full;
  logic [             2:0] pcm_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      WORD_W-1:0] pcm_word_data;
  logic                    pcm_word_valid;
  logic [ ROW_INDEX_W-1:0] chroma_pair;

  assign pcm_resp      = pcm_active && src_resp_valid;
  assign capture_rows  = cabac && !decided.forced_intra16;
  assign pcm_base      = cabac ? WORD_INDEX_W'(pav_pkg::SYN_PCM0) : '0;
  assign pcm_row_valid = out_row_valid && (pcm_rows || (capture_rows && coded_rows));
  assign chroma_pair   = (out_row - unsigned'(ROW_INDEX_W'(16))) >> 1;

  // Prediction rows of a P_Skip candidate arrive in any order and are never
  // the final rows of a flagged macroblock, so only coded rows are captured
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      pcm_rows   <= 1'b0;
      coded_rows <= 1'b0;
    end else begin
      pcm_rows   <= pcm_resp;
      coded_rows <= dp_row_valid && !pcm_resp && !copy_active;
    end
  end

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      pcm_cb_word[8*k+:8]     = pcm_chroma_even[16*k+:8];
      pcm_cb_word[8*(k+8)+:8] = out_row_data[16*k+:8];
    end
  end

  // A Cr word never meets a row that pushes a word, because the row after an
  // odd chroma row is an even one
  always_ff @(posedge clk) begin
    if (pcm_row_valid && (out_row >= unsigned'(ROW_INDEX_W'(16))) && !out_row[0]) begin
      pcm_chroma_even <= out_row_data;
    end
    if (pcm_row_valid && (out_row >= unsigned'(ROW_INDEX_W'(16))) && out_row[0]) begin
      pcm_cr_index <= pcm_base + unsigned'(WORD_INDEX_W'(20)) + WORD_INDEX_W'(chroma_pair);
      for (int k = 0; k < 8; k++) begin
        pcm_cr_word[8*k+:8]     <= pcm_chroma_even[16*k+8+:8];
        pcm_cr_word[8*(k+8)+:8] <= out_row_data[16*k+8+:8];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      pcm_cr_pending <= 1'b0;
    end else begin
      pcm_cr_pending <= pcm_row_valid && (out_row >= unsigned'(ROW_INDEX_W'(16))) && out_row[0];
    end
  end

  always_comb begin
    pcm_push       = 1'b0;
    pcm_push_entry = '0;
    if (pcm_cr_pending) begin
      pcm_push       = 1'b1;
      pcm_push_entry = {pcm_cr_index, pcm_cr_word};
    end else if (pcm_row_valid && (out_row < unsigned'(ROW_INDEX_W'(16)))) begin
      pcm_push       = 1'b1;
      pcm_push_entry = {pcm_base + WORD_INDEX_W'(out_row), out_row_data};
    end else if (pcm_row_valid && out_row[0]) begin
      pcm_push       = 1'b1;
      pcm_push_entry = {pcm_base + unsigned'(WORD_INDEX_W'(16)) + WORD_INDEX_W'(chroma_pair), pcm_cb_word};
    end
  end

  // Coefficient words of the datapath take the write port first
  assign pcm_pop        = !pcm_empty && !dp_word_valid;
  assign pcm_word_valid = pcm_pop;

  pav_fifo #(
      .WIDTH(PCM_ENTRY_W),
      .DEPTH(PCM_DEPTH)
  ) u_pcm_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abort),
      .push     (pcm_push),
      .push_data(pcm_push_entry),
      .pop      (pcm_pop),
      .pop_data (pcm_head),
      .empty    (pcm_empty),
      .full     (pcm_full),
      .count    (pcm_count)
  );

  always_comb begin
    for (int k = 0; k < 16; k++) begin
      pcm_word_data[16*k+:16] = {8'h00, pcm_head[8*k+:8]};
    end
  end

  // ---------------------------------------------------------------------------
  // Reconstruction rows
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      out_row_valid <= 1'b0;
    end else begin
      out_row_valid <= dp_row_valid || copy_active || pcm_resp;
    end
  end

  always_ff @(posedge clk) begin
    if (pcm_resp) begin
      out_row      <= ROW_INDEX_W'(resp_count);
      out_row_data <= src_resp_data;
    end else if (copy_active) begin
      out_row      <= ROW_INDEX_W'(row_count);
      out_row_data <= copy_row_data;
    end else begin
      out_row      <= dp_row_index;
      out_row_data <= dp_row_data;
    end
  end

  assign quiet           = !out_row_valid && !pcm_cr_pending && pcm_empty;

  assign recon.row_valid = out_row_valid;
  assign recon.slot      = recon_slot;
  assign recon.row       = out_row;
  assign recon.data      = out_row_data;

  // ---------------------------------------------------------------------------
  // Header, side information and completion
  // ---------------------------------------------------------------------------
  logic                [               QP_W-1:0] qp_pred;
  logic                [               QP_W-1:0] qp_final;
  logic signed         [pav_pkg::QP_DELTA_W-1:0] qp_difference;
  logic                [             SLOT_W-1:0] syntax_slot;
  pav_pkg::mb_syntax_t                           header;
  pav_pkg::dbk_info_t                            info;
  logic                [                    3:0] quadrant_coded;

  // Raster 4x4 blocks of each 8x8 quadrant
  localparam logic [BLOCK_SIZE-1:0] QUADRANT_MASK[4] = '{16'h0033, 16'h00CC, 16'h3300, 16'hCC00};

  always_comb begin
    for (int quadrant = 0; quadrant < 4; quadrant++) begin
      quadrant_coded[quadrant] = |(luma_nonzero & QUADRANT_MASK[quadrant]);
    end
  end

  always_comb begin
    if (is_intra16) begin
      cbp_luma = (luma_nonzero != '0) ? 4'hF : 4'h0;
    end else begin
      cbp_luma = quadrant_coded;
    end
    cbp_chroma = chroma_ac_nonzero ? 2'd2 : chroma_dc_nonzero ? 2'd1 : 2'd0;

    qp_delta_present = (decided.mb_type != pav_pkg::MB_P_SKIP) && (decided.mb_type != pav_pkg::MB_I_PCM)
        && (is_intra16 || (cbp_luma != '0) || (cbp_chroma != '0));
    qp_final = (qp_delta_present && !decided.forced_intra16) ? decided.qp : qp_pred;
    qp_difference = $signed({1'b0, decided.qp}) - $signed({1'b0, qp_pred});
    if (qp_difference > pav_pkg::QP_DELTA_W'(DELTA_MAX)) begin
      qp_delta = qp_difference - pav_pkg::QP_DELTA_W'(QP_RANGE);
    end else if (qp_difference < pav_pkg::QP_DELTA_W'(DELTA_MIN)) begin
      qp_delta = qp_difference + pav_pkg::QP_DELTA_W'(QP_RANGE);
    end else begin
      qp_delta = qp_difference;
    end
    // A forced intra macroblock keeps QP_Y,PRED and codes mb_qp_delta 0. The
    // flag clears the delta after the wrap, off the path to the length report.
    if (!qp_delta_present || decided.forced_intra16) begin
      qp_delta = '0;
    end

    header                  = '0;
    header.pos              = mb;
    header.mb_type          = decided.mb_type;
    header.intra16_mode     = decided.intra16_mode;
    header.chroma_mode      = decided.chroma_mode;
    header.cbp_luma         = (decided.mb_type == pav_pkg::MB_I_PCM) ? 4'h0 : cbp_luma;
    header.cbp_chroma       = (decided.mb_type == pav_pkg::MB_I_PCM) ? 2'd0 : cbp_chroma;
    header.luma_dc_coded    = is_intra16 && luma_dc_nonzero;
    header.qp_delta         = qp_delta;
    header.qp_delta_present = qp_delta_present;
    header.qp               = qp_final;
    header.pcm_check        = decided.pcm_check;
    header.pcm_bound        = decided.pcm_check ? decided.pcm_bound : '0;
    if (decided.mb_type == pav_pkg::MB_I_4X4) begin
      header.prev_intra4_flags = prev_flags;
      header.rem_intra4_modes  = rem_modes;
    end
    if (!is_intra) begin
      header.mvds = decided.mvds;
    end

    info           = '0;
    info.pos       = mb;
    info.intra     = is_intra;
    info.pcm       = (decided.mb_type == pav_pkg::MB_I_PCM);
    info.pcm_check = decided.pcm_check;
    info.qp        = qp_final;
    info.nonzero   = (decided.mb_type == pav_pkg::MB_I_PCM) ? '0 : luma_nonzero;
    if (!is_intra) begin
      for (int block = 0; block < BLOCK_SIZE; block++) begin
        info.vectors[block] = decided.vectors[{block[3], block[1]}];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------
  // An I_PCM verdict on the last committed macroblock gives it QP_Y,PRED, which
  // the next macroblock then predicts from
  logic [QP_W-1:0] qp_pcm;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qp_pred     <= '0;
      qp_pcm      <= '0;
      syntax_slot <= '0;
    end else if (abort) begin
      syntax_slot <= '0;
    end else if (frame_start) begin
      qp_pred <= frame_qp;
      qp_pcm  <= frame_qp;
    end else if (commit) begin
      qp_pred     <= qp_final;
      qp_pcm      <= qp_pred;
      syntax_slot <= (syntax_slot == LAST_SLOT) ? '0 : syntax_slot + 1'b1;
    end else if (pcm_verdict) begin
      qp_pred <= qp_pcm;
    end
  end

  assign syntax.coef_valid = dp_word_valid || pcm_word_valid;
  assign syntax.coef_slot = syntax_slot;
  assign syntax.coef_word = pcm_word_valid ? pcm_head[PCM_ENTRY_W-1-:WORD_INDEX_W] : dp_word_index;
  assign syntax.coef_data = pcm_word_valid ? pcm_word_data : dp_word_data;
  assign syntax.hdr_valid = commit;
  assign syntax.hdr_slot = syntax_slot;
  assign syntax.hdr = header;
  assign syntax.coded_words = (decided.mb_type == pav_pkg::MB_I_PCM) ? 27'h0FF_FFFF : dp_coded_words;

  assign recon.info_valid = commit;
  assign recon.info = info;

endmodule
