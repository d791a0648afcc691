// -----------------------------------------------------------------------------
// pav_tq_datapath.sv
// Residual, transforms, quantization and reconstruction of 4x4 blocks
// -----------------------------------------------------------------------------

module pav_tq_datapath
  import pav_tq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Macroblock settings, stable through the macroblock
    input logic      mb_intra,
    input logic      mb_clip,
    input logic      mb_zero_levels,
    input qp_split_t qp_luma,
    input qp_split_t qp_chroma,
    input logic      luma_dc_enable,
    input logic      flags_clear,

    // Source strip, four rows of the macroblock
    input logic                      src_valid,
    input logic [               1:0] src_row,
    input logic [pav_pkg::ROW_W-1:0] src_data,

    // Source rows of a P_Skip candidate, in order
    input logic                               sad_row_valid,
    input logic [pav_pkg::MB_ROW_INDEX_W-1:0] sad_row,

    // Prediction buffer writes
    input logic                                     pred_row_valid,
    input logic       [pav_pkg::MB_ROW_INDEX_W-1:0] pred_row,
    input logic       [         pav_pkg::ROW_W-1:0] pred_row_data,
    input logic                                     pred_block_valid,
    input component_e                               pred_block_comp,
    input logic       [                        1:0] pred_block_x,
    input logic       [                        1:0] pred_block_y,
    input logic       [               SAMPLE_W-1:0] pred_block_data [BLOCK_SIZE],

    // Intra 4x4 luma blocks of the closed loop
    input logic                       loop_level_valid,
    input block_tag_t                 loop_level_tag,
    input logic signed [ LEVEL_W-1:0] loop_level      [BLOCK_SIZE],
    input logic                       loop_recon_valid,
    input logic        [         1:0] loop_recon_x,
    input logic        [         1:0] loop_recon_y,
    input logic        [SAMPLE_W-1:0] loop_recon      [BLOCK_SIZE],

    // Block issue
    input  logic       issue_valid,
    input  block_tag_t issue_tag,
    output logic       idle,

    // DC transforms
    input  logic dc_start,
    output logic dc_done,

    // Coefficient words
    output logic                                    word_valid,
    output logic [pav_pkg::SYNTAX_WORD_INDEX_W-1:0] word_index,
    output logic [      pav_pkg::SYNTAX_WORD_W-1:0] word_data,

    // Reconstruction rows
    output logic                               row_valid,
    output logic [pav_pkg::MB_ROW_INDEX_W-1:0] row_index,
    output logic [         pav_pkg::ROW_W-1:0] row_data,

    // Macroblock results
    output logic [           BLOCK_SIZE-1:0] luma_nonzero,
    output logic                             luma_dc_nonzero,
    output logic                             chroma_dc_nonzero,
    output logic                             chroma_ac_nonzero,
    output logic [pav_pkg::SYNTAX_WORDS-1:0] coded_words,
    output logic [       pav_pkg::SAD_W-1:0] sad_luma,
    output logic [       pav_pkg::SAD_W-1:0] sad_cb,
    output logic [       pav_pkg::SAD_W-1:0] sad_cr,
    output logic                             sad_done
);

  localparam int ROW_W = pav_pkg::ROW_W;
  localparam int MB_ROWS = pav_pkg::MB_ROWS;
  localparam int SAD_W = pav_pkg::SAD_W;
  localparam int HAD4_W = COEF_W + 4;
  localparam int HAD2_W = COEF_W + 2;
  localparam int INFLIGHT_W = 6;
  localparam int CHROMA_LANES = 4;

  // ---------------------------------------------------------------------------
  // Sample addressing
  // ---------------------------------------------------------------------------
  // Luma rows hold 16 samples. Chroma rows hold Cb and Cr interleaved, Cb in
  // the even bytes.
  function automatic int sample_byte(input component_e comp, input logic [1:0] x, input int col);
    if (comp == COMP_LUMA) return 4 * int'(x) + col;
    return 2 * (4 * int'(x[0]) + col) + ((comp == COMP_CR) ? 1 : 0);
  endfunction

  function automatic int sample_row(input component_e comp, input logic [1:0] y, input int row);
    if (comp == COMP_LUMA) return 4 * int'(y) + row;
    return 16 + 4 * int'(y[0]) + row;
  endfunction

  // ---------------------------------------------------------------------------
  // Source strip and prediction buffer
  // ---------------------------------------------------------------------------
  logic [ROW_W-1:0] src_strip[4];
  logic [ROW_W-1:0] pred_rows[MB_ROWS];

  always_ff @(posedge clk) begin
    if (src_valid) begin
      src_strip[src_row] <= src_data;
    end
  end

  always_ff @(posedge clk) begin
    if (pred_row_valid) begin
      pred_rows[pred_row] <= pred_row_data;
    end else if (pred_block_valid) begin
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 4; col++) begin
          pred_rows[sample_row(pred_block_comp, pred_block_y, row)][
              8*sample_byte(pred_block_comp, pred_block_x, col)+:8] <= pred_block_data[4*row+col];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Residual
  // ---------------------------------------------------------------------------
  logic                    res_valid;
  block_tag_t              res_tag;
  logic signed [RES_W-1:0] res_value [BLOCK_SIZE];

  always_ff @(posedge clk) begin
    for (int row = 0; row < 4; row++) begin
      for (int col = 0; col < 4; col++) begin
        logic [SAMPLE_W-1:0] source;
        logic [SAMPLE_W-1:0] prediction;
        source = src_strip[row][8*sample_byte(issue_tag.comp, issue_tag.x, col)+:8];
        prediction = pred_rows[sample_row(issue_tag.comp, issue_tag.y, row)][
            8*sample_byte(issue_tag.comp, issue_tag.x, col)+:8];
        res_value[4*row+col] <= $signed({1'b0, source}) - $signed({1'b0, prediction});
      end
    end
    res_tag <= issue_tag;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
    end else begin
      res_valid <= issue_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // SAD of source rows
  // ---------------------------------------------------------------------------
  // Each row is measured as it arrives against its prediction row, which is
  // already in. Chroma rows hold Cb in the even bytes and Cr in the odd ones.
  localparam int HALF_ROW = pav_pkg::ROW_W / (2 * SAMPLE_W);
  localparam int ROW_SAD_W = SAMPLE_W + 3;
  localparam int LAST_ROW = MB_ROWS - 1;

  logic                 sad_diff_valid;
  logic                 sad_diff_chroma;
  logic                 sad_diff_last;
  logic [ SAMPLE_W-1:0] sad_diff        [2*HALF_ROW];
  logic [ROW_SAD_W-1:0] sad_even;
  logic [ROW_SAD_W-1:0] sad_odd;

  always_ff @(posedge clk) begin
    if (sad_row_valid) begin
      for (int index = 0; index < 2 * HALF_ROW; index++) begin
        logic [SAMPLE_W-1:0] source;
        logic [SAMPLE_W-1:0] prediction;
        source = src_data[8*index+:8];
        if (sad_row[4]) begin
          prediction = pred_rows[16+int'(sad_row[2:0])][8*index+:8];
        end else begin
          prediction = pred_rows[int'(sad_row[3:0])][8*index+:8];
        end
        sad_diff[index] <= (source > prediction) ? source - prediction : prediction - source;
      end
      sad_diff_chroma <= sad_row[4];
      sad_diff_last   <= (sad_row == unsigned'(pav_pkg::MB_ROW_INDEX_W'(LAST_ROW)));
    end
  end

  always_comb begin
    sad_even = '0;
    sad_odd  = '0;
    for (int index = 0; index < HALF_ROW; index++) begin
      sad_even = sad_even + ROW_SAD_W'(sad_diff[2*index]);
      sad_odd  = sad_odd + ROW_SAD_W'(sad_diff[2*index+1]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sad_diff_valid <= 1'b0;
      sad_luma       <= '0;
      sad_cb         <= '0;
      sad_cr         <= '0;
    end else begin
      sad_diff_valid <= sad_row_valid;
      if (flags_clear) begin
        sad_luma <= '0;
        sad_cb   <= '0;
        sad_cr   <= '0;
      end else if (sad_diff_valid && sad_diff_chroma) begin
        sad_cb <= sad_cb + SAD_W'(sad_even);
        sad_cr <= sad_cr + SAD_W'(sad_odd);
      end else if (sad_diff_valid) begin
        sad_luma <= sad_luma + SAD_W'(sad_even) + SAD_W'(sad_odd);
      end
    end
  end

  // The three SADs are final at the edge that adds the last row
  assign sad_done = sad_diff_valid && sad_diff_last;

  // ---------------------------------------------------------------------------
  // Forward transform and DC collection
  // ---------------------------------------------------------------------------
  logic                          fwd_valid;
  logic        [BLOCK_TAG_W-1:0] fwd_tag_bits;
  block_tag_t                    fwd_tag;
  logic signed [     COEF_W-1:0] fwd_coef     [  BLOCK_SIZE];
  logic signed [     COEF_W-1:0] dc_luma      [  BLOCK_SIZE];
  logic signed [     COEF_W-1:0] dc_cb        [CHROMA_LANES];
  logic signed [     COEF_W-1:0] dc_cr        [CHROMA_LANES];

  pav_tq_fwd4x4 #(
      .TAG_W(BLOCK_TAG_W)
  ) u_fwd (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (res_valid && (res_tag.kind == ITEM_BLOCK)),
      .in_tag     (res_tag),
      .in_residual(res_value),
      .out_valid  (fwd_valid),
      .out_tag    (fwd_tag_bits),
      .out_coef   (fwd_coef)
  );

  assign fwd_tag = block_tag_t'(fwd_tag_bits);

  always_ff @(posedge clk) begin
    if (fwd_valid && fwd_tag.collect_dc) begin
      case (fwd_tag.comp)
        COMP_CB: dc_cb[{fwd_tag.y[0], fwd_tag.x[0]}] <= fwd_coef[0];
        COMP_CR: dc_cr[{fwd_tag.y[0], fwd_tag.x[0]}] <= fwd_coef[0];
        default: dc_luma[{fwd_tag.y, fwd_tag.x}] <= fwd_coef[0];
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // DC Hadamards, shared by the forward and inverse directions
  // ---------------------------------------------------------------------------
  logic                     had4_in_valid;
  logic                     had4_in_inverse;
  logic signed [COEF_W-1:0] had4_in           [  BLOCK_SIZE];
  logic                     had4_out_valid;
  logic signed [HAD4_W-1:0] had4_out          [  BLOCK_SIZE];
  logic        [       1:0] had4_inverse_pipe;

  logic                     had2_in_valid;
  logic                     had2_in_inverse;
  logic signed [COEF_W-1:0] had2_cb_in        [CHROMA_LANES];
  logic signed [COEF_W-1:0] had2_cr_in        [CHROMA_LANES];
  logic                     had2_out_valid;
  // Both chroma Hadamards run in lockstep, so the Cb valid stands for both
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     had2_cr_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [HAD2_W-1:0] had2_cb_out       [CHROMA_LANES];
  logic signed [HAD2_W-1:0] had2_cr_out       [CHROMA_LANES];
  logic                     had2_inverse_pipe;

  pav_tq_hadamard4 #(
      .IN_W(COEF_W)
  ) u_had4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (had4_in_valid),
      .in_value (had4_in),
      .out_valid(had4_out_valid),
      .out_value(had4_out)
  );

  pav_tq_hadamard2 #(
      .IN_W(COEF_W)
  ) u_had2_cb (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (had2_in_valid),
      .in_value (had2_cb_in),
      .out_valid(had2_out_valid),
      .out_value(had2_cb_out)
  );

  pav_tq_hadamard2 #(
      .IN_W(COEF_W)
  ) u_had2_cr (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (had2_in_valid),
      .in_value (had2_cr_in),
      .out_valid(had2_cr_out_valid),
      .out_value(had2_cr_out)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      had4_inverse_pipe <= '0;
      had2_inverse_pipe <= 1'b0;
    end else begin
      had4_inverse_pipe <= {had4_inverse_pipe[0], had4_in_inverse};
      had2_inverse_pipe <= had2_in_inverse;
    end
  end

  // ---------------------------------------------------------------------------
  // Quantizer input
  // ---------------------------------------------------------------------------
  logic                       quant_in_valid;
  block_tag_t                 quant_in_tag;
  quant_mode_e                quant_in_mode;
  qp_split_t                  quant_in_qp;
  logic signed [DC_SUM_W-1:0] quant_in_coef      [BLOCK_SIZE];
  logic                       chroma_dc_pending;
  logic                       block_to_quant;
  logic                       luma_dc_to_quant;
  logic                       chroma_dc_to_quant;

  assign block_to_quant     = fwd_valid && !fwd_tag.collect_dc;
  assign luma_dc_to_quant   = had4_out_valid && !had4_inverse_pipe[1];
  assign chroma_dc_to_quant = chroma_dc_pending && !block_to_quant && !luma_dc_to_quant;

  always_comb begin
    quant_in_valid = block_to_quant || luma_dc_to_quant || chroma_dc_to_quant;
    quant_in_tag   = fwd_tag;
    quant_in_mode  = QMODE_4X4;
    quant_in_qp    = (fwd_tag.comp == COMP_LUMA) ? qp_luma : qp_chroma;
    for (int index = 0; index < BLOCK_SIZE; index++) begin
      quant_in_coef[index] = DC_SUM_W'(fwd_coef[index]);
    end
    if (luma_dc_to_quant) begin
      quant_in_tag      = '0;
      quant_in_tag.kind = ITEM_LUMA_DC;
      quant_in_mode     = QMODE_LUMA_DC;
      quant_in_qp       = qp_luma;
      for (int index = 0; index < BLOCK_SIZE; index++) begin
        quant_in_coef[index] = DC_SUM_W'(had4_out[index]);
      end
    end else if (chroma_dc_to_quant) begin
      quant_in_tag      = '0;
      quant_in_tag.kind = ITEM_CHROMA_DC;
      quant_in_mode     = QMODE_CHROMA_DC;
      quant_in_qp       = qp_chroma;
      for (int index = 0; index < BLOCK_SIZE; index++) begin
        quant_in_coef[index] = '0;
      end
      for (int index = 0; index < CHROMA_LANES; index++) begin
        quant_in_coef[index]              = had2_cb_out[index];
        quant_in_coef[CHROMA_LANES+index] = had2_cr_out[index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chroma_dc_pending <= 1'b0;
    end else if (had2_out_valid && !had2_inverse_pipe) begin
      chroma_dc_pending <= 1'b1;
    end else if (chroma_dc_to_quant) begin
      chroma_dc_pending <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Quantizer
  // ---------------------------------------------------------------------------
  logic                          level_valid;
  logic        [BLOCK_TAG_W-1:0] level_tag_bits;
  block_tag_t                    level_tag;
  logic signed [    LEVEL_W-1:0] level          [BLOCK_SIZE];

  pav_tq_quant #(
      .TAG_W(BLOCK_TAG_W)
  ) u_quant (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (quant_in_valid),
      .in_tag   (quant_in_tag),
      .in_mode  (quant_in_mode),
      .in_qp    (quant_in_qp),
      .in_intra (mb_intra),
      .in_clip  (mb_clip),
      .in_zero  (mb_zero_levels),
      .in_coef  (quant_in_coef),
      .out_valid(level_valid),
      .out_tag  (level_tag_bits),
      .out_level(level)
  );

  assign level_tag = block_tag_t'(level_tag_bits);

  // Hadamard inputs, forward at dc_start and inverse on returning DC levels
  always_comb begin
    had4_in_valid   = 1'b0;
    had4_in_inverse = 1'b0;
    for (int index = 0; index < BLOCK_SIZE; index++) begin
      had4_in[index] = dc_luma[index];
    end
    if (level_valid && (level_tag.kind == ITEM_LUMA_DC)) begin
      had4_in_valid   = 1'b1;
      had4_in_inverse = 1'b1;
      for (int index = 0; index < BLOCK_SIZE; index++) begin
        had4_in[index] = level[index];
      end
    end else if (dc_start && luma_dc_enable) begin
      had4_in_valid = 1'b1;
    end
  end

  always_comb begin
    had2_in_valid   = 1'b0;
    had2_in_inverse = 1'b0;
    for (int index = 0; index < CHROMA_LANES; index++) begin
      had2_cb_in[index] = dc_cb[index];
      had2_cr_in[index] = dc_cr[index];
    end
    if (level_valid && (level_tag.kind == ITEM_CHROMA_DC)) begin
      had2_in_valid   = 1'b1;
      had2_in_inverse = 1'b1;
      for (int index = 0; index < CHROMA_LANES; index++) begin
        had2_cb_in[index] = level[index];
        had2_cr_in[index] = level[CHROMA_LANES+index];
      end
    end else if (dc_start) begin
      had2_in_valid = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Coefficient words and coded flags
  // ---------------------------------------------------------------------------
  logic                      words_busy;

  logic                      words_valid;
  block_tag_t                words_tag;
  logic signed [LEVEL_W-1:0] words_level [BLOCK_SIZE];

  // The closed loop and the quantizer never deliver in the same cycle
  assign words_valid = level_valid || loop_level_valid;
  assign words_tag   = loop_level_valid ? loop_level_tag : level_tag;
  assign words_level = loop_level_valid ? loop_level : level;

  pav_tq_words u_words (
      .clk              (clk),
      .rst_n            (rst_n),
      .flags_clear      (flags_clear),
      .level_valid      (words_valid),
      .level_tag        (words_tag),
      .level            (words_level),
      .word_valid       (word_valid),
      .word_index       (word_index),
      .word_data        (word_data),
      .busy             (words_busy),
      .luma_nonzero     (luma_nonzero),
      .luma_dc_nonzero  (luma_dc_nonzero),
      .chroma_dc_nonzero(chroma_dc_nonzero),
      .chroma_ac_nonzero(chroma_ac_nonzero),
      .coded_words      (coded_words)
  );

  // ---------------------------------------------------------------------------
  // Inverse scaling input
  // ---------------------------------------------------------------------------
  logic                       dequant_in_valid;
  block_tag_t                 dequant_in_tag;
  quant_mode_e                dequant_in_mode;
  qp_split_t                  dequant_in_qp;
  logic signed [SCALED_W-1:0] dequant_in_level     [BLOCK_SIZE];
  logic                       chroma_scale_pending;
  logic                       block_to_dequant;
  logic                       luma_dc_to_dequant;
  logic                       chroma_dc_to_dequant;

  assign block_to_dequant     = level_valid && (level_tag.kind == ITEM_BLOCK);
  assign luma_dc_to_dequant   = had4_out_valid && had4_inverse_pipe[1];
  assign chroma_dc_to_dequant = chroma_scale_pending && !block_to_dequant && !luma_dc_to_dequant;

  always_comb begin
    dequant_in_valid = block_to_dequant || luma_dc_to_dequant || chroma_dc_to_dequant;
    dequant_in_tag   = level_tag;
    dequant_in_mode  = QMODE_4X4;
    dequant_in_qp    = (level_tag.comp == COMP_LUMA) ? qp_luma : qp_chroma;
    for (int index = 0; index < BLOCK_SIZE; index++) begin
      dequant_in_level[index] = SCALED_W'(level[index]);
    end
    if (luma_dc_to_dequant) begin
      dequant_in_tag      = '0;
      dequant_in_tag.kind = ITEM_LUMA_DC;
      dequant_in_mode     = QMODE_LUMA_DC;
      dequant_in_qp       = qp_luma;
      for (int index = 0; index < BLOCK_SIZE; index++) begin
        dequant_in_level[index] = had4_out[index];
      end
    end else if (chroma_dc_to_dequant) begin
      dequant_in_tag      = '0;
      dequant_in_tag.kind = ITEM_CHROMA_DC;
      dequant_in_mode     = QMODE_CHROMA_DC;
      dequant_in_qp       = qp_chroma;
      for (int index = 0; index < BLOCK_SIZE; index++) begin
        dequant_in_level[index] = '0;
      end
      for (int index = 0; index < CHROMA_LANES; index++) begin
        dequant_in_level[index]              = SCALED_W'(had2_cb_out[index]);
        dequant_in_level[CHROMA_LANES+index] = SCALED_W'(had2_cr_out[index]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chroma_scale_pending <= 1'b0;
    end else if (had2_out_valid && had2_inverse_pipe) begin
      chroma_scale_pending <= 1'b1;
    end else if (chroma_dc_to_dequant) begin
      chroma_scale_pending <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Inverse scaling
  // ---------------------------------------------------------------------------
  logic                          scaled_valid;
  logic        [BLOCK_TAG_W-1:0] scaled_tag_bits;
  // collect_dc blocks stop at the forward transform and never come back here
  /* verilator lint_off UNUSEDSIGNAL */
  block_tag_t                    scaled_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [   SCALED_W-1:0] scaled          [  BLOCK_SIZE];
  logic signed [   SCALED_W-1:0] dc_scaled_luma  [  BLOCK_SIZE];
  logic signed [   SCALED_W-1:0] dc_scaled_cb    [CHROMA_LANES];
  logic signed [   SCALED_W-1:0] dc_scaled_cr    [CHROMA_LANES];

  pav_tq_dequant #(
      .TAG_W(BLOCK_TAG_W)
  ) u_dequant (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dequant_in_valid),
      .in_tag   (dequant_in_tag),
      .in_mode  (dequant_in_mode),
      .in_qp    (dequant_in_qp),
      .in_level (dequant_in_level),
      .out_valid(scaled_valid),
      .out_tag  (scaled_tag_bits),
      .out_coef (scaled)
  );

  assign scaled_tag = block_tag_t'(scaled_tag_bits);

  always_ff @(posedge clk) begin
    if (scaled_valid && (scaled_tag.kind == ITEM_LUMA_DC)) begin
      dc_scaled_luma <= scaled;
    end
    if (scaled_valid && (scaled_tag.kind == ITEM_CHROMA_DC)) begin
      for (int index = 0; index < CHROMA_LANES; index++) begin
        dc_scaled_cb[index] <= scaled[index];
        dc_scaled_cr[index] <= scaled[CHROMA_LANES+index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dc_done <= 1'b0;
    end else begin
      dc_done <= scaled_valid && (scaled_tag.kind == ITEM_CHROMA_DC);
    end
  end

  // ---------------------------------------------------------------------------
  // Inverse transform, with the DC term of ac_only blocks from the DC path
  // ---------------------------------------------------------------------------
  logic signed [SCALED_W-1:0] inverse_in[BLOCK_SIZE];
  localparam int POSITION_W = $bits(component_e) + 4;

  typedef struct packed {
    component_e comp;
    logic [1:0] x;
    logic [1:0] y;
  } position_t;

  logic                         inverse_valid;
  logic        [POSITION_W-1:0] inverse_tag_bits;
  position_t                    inverse_tag;
  logic signed [     INV_W-1:0] inverse_residual [BLOCK_SIZE];

  always_comb begin
    inverse_in = scaled;
    if (scaled_tag.ac_only) begin
      case (scaled_tag.comp)
        COMP_CB: inverse_in[0] = dc_scaled_cb[{scaled_tag.y[0], scaled_tag.x[0]}];
        COMP_CR: inverse_in[0] = dc_scaled_cr[{scaled_tag.y[0], scaled_tag.x[0]}];
        default: inverse_in[0] = dc_scaled_luma[{scaled_tag.y, scaled_tag.x}];
      endcase
    end
  end

  pav_tq_inv4x4 #(
      .TAG_W(POSITION_W)
  ) u_inv (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (scaled_valid && (scaled_tag.kind == ITEM_BLOCK)),
      .in_tag      ({scaled_tag.comp, scaled_tag.x, scaled_tag.y}),
      .in_coef     (inverse_in),
      .out_valid   (inverse_valid),
      .out_tag     (inverse_tag_bits),
      .out_residual(inverse_residual)
  );

  assign inverse_tag = position_t'(inverse_tag_bits);

  // ---------------------------------------------------------------------------
  // Reconstruction
  // ---------------------------------------------------------------------------
  logic                      recon_valid;
  logic                      recon_loop;
  component_e                recon_comp;
  logic       [         1:0] recon_x;
  logic       [         1:0] recon_y;
  logic       [SAMPLE_W-1:0] recon       [BLOCK_SIZE];

  always_ff @(posedge clk) begin
    for (int row = 0; row < 4; row++) begin
      for (int col = 0; col < 4; col++) begin
        logic [SAMPLE_W-1:0] prediction;
        logic signed [INV_W:0] sum;
        prediction = pred_rows[sample_row(inverse_tag.comp, inverse_tag.y, row)][
            8*sample_byte(inverse_tag.comp, inverse_tag.x, col)+:8];
        sum = $signed({{(INV_W + 1 - SAMPLE_W) {1'b0}}, prediction}) +
            (INV_W + 1)'(inverse_residual[4*row+col]);
        if (loop_recon_valid) begin
          recon[4*row+col] <= loop_recon[4*row+col];
        end else if (sum < 0) begin
          recon[4*row+col] <= '0;
        end else if (sum > (INV_W + 1)'(255)) begin
          recon[4*row+col] <= '1;
        end else begin
          recon[4*row+col] <= unsigned'(SAMPLE_W'(sum));
        end
      end
    end
    recon_comp <= loop_recon_valid ? COMP_LUMA : inverse_tag.comp;
    recon_x    <= loop_recon_valid ? loop_recon_x : inverse_tag.x;
    recon_y    <= loop_recon_valid ? loop_recon_y : inverse_tag.y;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recon_valid <= 1'b0;
      recon_loop  <= 1'b0;
    end else begin
      recon_valid <= inverse_valid || loop_recon_valid;
      recon_loop  <= loop_recon_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Row assembly, four blocks per strip
  // ---------------------------------------------------------------------------
  logic [                  ROW_W-1:0] strip        [4];
  logic [                        1:0] strip_blocks;
  logic                               emit_active;
  logic [                        1:0] emit_index;
  logic [pav_pkg::MB_ROW_INDEX_W-1:0] emit_base;
  logic                               strip_full;

  assign strip_full = recon_valid && (strip_blocks == 2'd3);

  always_ff @(posedge clk) begin
    if (recon_valid) begin
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 4; col++) begin
          strip[row][8*sample_byte(recon_comp, recon_x, col)+:8] <= recon[4*row+col];
        end
      end
    end
    if (strip_full) begin
      emit_base <= unsigned'(pav_pkg::MB_ROW_INDEX_W'(sample_row(recon_comp, recon_y, 0)));
    end
    if (emit_active) begin
      row_data  <= strip[emit_index];
      row_index <= emit_base + pav_pkg::MB_ROW_INDEX_W'(emit_index);
    end
  end

  // Rows leave over the four cycles after the last block of a strip lands,
  // so the next strip must not reach this stage before then.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strip_blocks <= '0;
      emit_active  <= 1'b0;
      emit_index   <= '0;
      row_valid    <= 1'b0;
    end else begin
      if (recon_valid) begin
        strip_blocks <= strip_blocks + 1'b1;
      end
      if (strip_full) begin
        emit_active <= 1'b1;
        emit_index  <= '0;
      end else if (emit_active) begin
        emit_active <= (emit_index != 2'd3);
        emit_index  <= emit_index + 1'b1;
      end
      row_valid <= emit_active;
    end
  end

  // ---------------------------------------------------------------------------
  // Blocks in flight
  // ---------------------------------------------------------------------------
  logic [INFLIGHT_W-1:0] inflight;
  logic [           1:0] retired;

  assign retired = 2'(fwd_valid && fwd_tag.collect_dc) + 2'(recon_valid && !recon_loop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight <= '0;
    end else begin
      inflight <= inflight + INFLIGHT_W'(issue_valid) - INFLIGHT_W'(retired);
    end
  end

  assign idle = (inflight == '0) && !emit_active && !row_valid && !words_busy && !sad_diff_valid;

endmodule
