// -----------------------------------------------------------------------------
// pav_intra4_recon.sv
// Intra 4x4 quantization and reconstruction of the chosen mode
// -----------------------------------------------------------------------------

module pav_intra4_recon
  import pav_pkg::*;
  import pav_intra_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      flush,
    input  logic                      setup,
    input  logic           [QP_W-1:0] qp,
    input  logic                      clip_levels,
    input  logic                      in_valid,
    input  block_coefs_t              in_coefs,
    input  block_samples_t            in_prediction,
    output logic                      levels_valid,
    output block_levels_t             levels,
    output logic                      out_valid,
    output block_samples_t            out_samples
);

  typedef logic signed [DEQUANT_W-1:0] scaled_t;
  typedef logic signed [INVERSE_W-1:0] inverse_t;

  localparam logic [LEVEL_MAG_W-1:0] LIMIT = LEVEL_MAG_W'(LEVEL_LIMIT);
  localparam int QBITS_BASE = 15;

  // ---------------------------------------------------------------------------
  // Macroblock constants
  // ---------------------------------------------------------------------------

  logic [QP_DIV_W-1:0]                   qp_div;
  logic [QP_MOD_W-1:0]                   qp_mod;
  logic [         2:0][MULTIPLIER_W-1:0] multipliers;
  logic [         2:0][     SCALE_W-1:0] scales;
  logic [OFFSET_W-1:0]                   offset;
  logic                                  clip_q;
  logic [QP_DIV_W-1:0]                   setup_div;

  // QP / 6 by comparison
  always_comb begin
    setup_div = '0;
    for (int d = 1; d <= 8; d++) begin
      if (qp >= unsigned'(QP_W'(6 * d))) setup_div = unsigned'(QP_DIV_W'(d));
    end
  end

  always_ff @(posedge clk) begin
    if (setup) begin
      qp_div <= setup_div;
      qp_mod <= QP_MOD_W'(qp - unsigned'(QP_W'(6 * int'(setup_div))));
      clip_q <= clip_levels;
    end
  end

  assign multipliers = quant_multipliers(qp_mod);
  assign scales      = level_scales(qp_mod);
  assign offset      = intra_offset(qp_div);

  // ---------------------------------------------------------------------------
  // Stage 1: quantization with the intra rounding offset and the level clip
  // ---------------------------------------------------------------------------

  logic           valid1;
  block_levels_t  levels1;
  block_samples_t prediction1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      prediction1 <= in_prediction;
      for (int k = 0; k < BLOCK_SAMPLES; k++) begin
        logic [MAGNITUDE_W-1:0] size;
        logic [  PRODUCT_W-1:0] product;
        logic [LEVEL_MAG_W-1:0] level;
        logic                   negative;
        negative = in_coefs[k][TRANSFORM_W-1];
        size = negative ? unsigned'(MAGNITUDE_W'(-$signed(in_coefs[k]))) :
            MAGNITUDE_W'(in_coefs[k]);
        product = PRODUCT_W'(size) * PRODUCT_W'(multipliers[position_class(k)]) +
            PRODUCT_W'(offset);
        level = LEVEL_MAG_W'((product >> QBITS_BASE) >> qp_div);
        if (clip_q && (level > LIMIT)) level = LIMIT;
        levels1[k] <= negative ? -LEVEL4_W'(level) : LEVEL4_W'(level);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: scaling, d = level * normAdjust << QP / 6
  // ---------------------------------------------------------------------------

  // The rounding term of clause 8.5.12.1 for QP below 24 never reaches the
  // result, because LevelScale4x4 is a multiple of 16 under flat weighting.
  logic                               valid2;
  scaled_t        [BLOCK_SAMPLES-1:0] scaled2;
  block_samples_t                     prediction2;

  always_ff @(posedge clk) begin
    if (valid1) begin
      prediction2 <= prediction1;
      for (int k = 0; k < BLOCK_SAMPLES; k++) begin
        scaled_t product;
        product = DEQUANT_W'($signed(levels1[k])) *
            DEQUANT_W'($signed({1'b0, scales[position_class(k)]}));
        scaled2[k] <= product <<< qp_div;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: inverse core transform
  // ---------------------------------------------------------------------------

  logic                               valid3;
  inverse_t       [BLOCK_SAMPLES-1:0] inverse3;
  block_samples_t                     prediction3;

  always_ff @(posedge clk) begin
    if (valid2) begin
      inverse_t [BLOCK_SAMPLES-1:0] rows;
      prediction3 <= prediction2;

      // Horizontal
      for (int j = 0; j < 4; j++) begin
        inverse_t d0;
        inverse_t d1;
        inverse_t d2;
        inverse_t d3;
        d0 = INVERSE_W'(scaled2[4*j]);
        d1 = INVERSE_W'(scaled2[4*j+1]);
        d2 = INVERSE_W'(scaled2[4*j+2]);
        d3 = INVERSE_W'(scaled2[4*j+3]);
        rows[4*j] = (d0 + d2) + (d1 + (d3 >>> 1));
        rows[4*j+1] = (d0 - d2) + ((d1 >>> 1) - d3);
        rows[4*j+2] = (d0 - d2) - ((d1 >>> 1) - d3);
        rows[4*j+3] = (d0 + d2) - (d1 + (d3 >>> 1));
      end

      // Vertical
      for (int i = 0; i < 4; i++) begin
        inverse_t f0;
        inverse_t f1;
        inverse_t f2;
        inverse_t f3;
        f0 = rows[i];
        f1 = rows[4+i];
        f2 = rows[8+i];
        f3 = rows[12+i];
        inverse3[i]    <= (f0 + f2) + (f1 + (f3 >>> 1));
        inverse3[4+i]  <= (f0 - f2) + ((f1 >>> 1) - f3);
        inverse3[8+i]  <= (f0 - f2) - ((f1 >>> 1) - f3);
        inverse3[12+i] <= (f0 + f2) - (f1 + (f3 >>> 1));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: rounding, prediction and clipping
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int k = 0; k < BLOCK_SAMPLES; k++) begin
      inverse_t residual;
      inverse_t sample;
      residual = (inverse3[k] + INVERSE_W'(32)) >>> 6;
      sample   = residual + signed'(INVERSE_W'(prediction3[k]));
      if (sample < 0) out_samples[k] = '0;
      else if (sample > INVERSE_W'(255)) out_samples[k] = 8'd255;
      else out_samples[k] = unsigned'(sample[SAMPLE_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid1 <= 1'b0;
      valid2 <= 1'b0;
      valid3 <= 1'b0;
    end else begin
      valid1 <= in_valid;
      valid2 <= valid1;
      valid3 <= valid2;
    end
  end

  assign levels_valid = valid1;
  assign levels       = levels1;
  assign out_valid    = valid3;

endmodule
