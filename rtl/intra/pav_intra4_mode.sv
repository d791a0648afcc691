// -----------------------------------------------------------------------------
// pav_intra4_mode.sv
// Intra 4x4 mode pipeline, one mode per cycle
// -----------------------------------------------------------------------------

module pav_intra4_mode
  import pav_intra_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          flush,
    input  logic                          in_valid,
    input  logic           [ MODE4_W-1:0] in_mode,
    input  logic                          in_usable,
    input  edge_samples_t                 edge_samples,
    input  edge_samples_t                 filter3,
    input  filter2_t                      filter2,
    input  logic           [SAMPLE_W-1:0] dc,
    input  block_samples_t                source,
    output logic                          out_valid,
    output logic           [ MODE4_W-1:0] out_mode,
    output logic                          out_usable,
    output logic           [  SATD_W-1:0] out_satd,
    output block_coefs_t                  out_coefs
);

  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [TRANSFORM_W-1:0] wide_t;

  function automatic logic [COEF_W-2:0] magnitude(input coef_t value);
    logic [COEF_W-2:0] negated;
    negated = unsigned'((COEF_W - 1)'(-value));
    return value[COEF_W-1] ? negated : unsigned'(value[COEF_W-2:0]);
  endfunction

  // ---------------------------------------------------------------------------
  // Stage A: prediction and residual
  // ---------------------------------------------------------------------------

  logic                         valid_a;
  logic           [MODE4_W-1:0] mode_a;
  logic                         usable_a;
  block_diffs_t                 diffs_a;
  block_samples_t               prediction;

  assign prediction = predict4(in_mode, edge_samples, filter3, filter2, dc);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      mode_a   <= in_mode;
      usable_a <= in_usable;
      for (int k = 0; k < BLOCK_SAMPLES; k++) begin
        diffs_a[k] <= {1'b0, source[k]} - {1'b0, prediction[k]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B: Hadamard transform and forward core transform
  // ---------------------------------------------------------------------------

  logic                             valid_b;
  logic         [      MODE4_W-1:0] mode_b;
  logic                             usable_b;
  coef_t        [BLOCK_SAMPLES-1:0] hadamard_b;
  block_coefs_t                     coefs_b;

  always_ff @(posedge clk) begin
    if (valid_a) begin
      coef_t [BLOCK_SAMPLES-1:0] rows_h;
      wide_t [BLOCK_SAMPLES-1:0] rows_c;
      mode_b   <= mode_a;
      usable_b <= usable_a;

      // Rows
      for (int j = 0; j < 4; j++) begin
        wide_t x0;
        wide_t x1;
        wide_t x2;
        wide_t x3;
        x0 = TRANSFORM_W'($signed(diffs_a[4*j]));
        x1 = TRANSFORM_W'($signed(diffs_a[4*j+1]));
        x2 = TRANSFORM_W'($signed(diffs_a[4*j+2]));
        x3 = TRANSFORM_W'($signed(diffs_a[4*j+3]));
        rows_h[4*j] = COEF_W'((x0 + x1) + (x2 + x3));
        rows_h[4*j+1] = COEF_W'((x0 + x1) - (x2 + x3));
        rows_h[4*j+2] = COEF_W'((x0 - x1) - (x2 - x3));
        rows_h[4*j+3] = COEF_W'((x0 - x1) + (x2 - x3));
        rows_c[4*j] = (x0 + x3) + (x1 + x2);
        rows_c[4*j+1] = ((x0 - x3) <<< 1) + (x1 - x2);
        rows_c[4*j+2] = (x0 + x3) - (x1 + x2);
        rows_c[4*j+3] = (x0 - x3) - ((x1 - x2) <<< 1);
      end

      // Columns
      for (int i = 0; i < 4; i++) begin
        coef_t h0;
        coef_t h1;
        coef_t h2;
        coef_t h3;
        wide_t c0;
        wide_t c1;
        wide_t c2;
        wide_t c3;
        h0 = rows_h[i];
        h1 = rows_h[4+i];
        h2 = rows_h[8+i];
        h3 = rows_h[12+i];
        hadamard_b[i]    <= (h0 + h1) + (h2 + h3);
        hadamard_b[4+i]  <= (h0 + h1) - (h2 + h3);
        hadamard_b[8+i]  <= (h0 - h1) - (h2 - h3);
        hadamard_b[12+i] <= (h0 - h1) + (h2 - h3);
        c0 = rows_c[i];
        c1 = rows_c[4+i];
        c2 = rows_c[8+i];
        c3 = rows_c[12+i];
        coefs_b[i]    <= unsigned'((c0 + c3) + (c1 + c2));
        coefs_b[4+i]  <= unsigned'(((c0 - c3) <<< 1) + (c1 - c2));
        coefs_b[8+i]  <= unsigned'((c0 + c3) - (c1 + c2));
        coefs_b[12+i] <= unsigned'((c0 - c3) - ((c1 - c2) <<< 1));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage C: SATD
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (valid_b) begin
      logic [SATD_W-1:0] sum;
      sum = '0;
      for (int k = 0; k < BLOCK_SAMPLES; k++) sum += SATD_W'(magnitude(hadamard_b[k]));
      out_satd   <= sum;
      out_mode   <= mode_b;
      out_usable <= usable_b;
      out_coefs  <= coefs_b;
    end
  end

  // ---------------------------------------------------------------------------
  // Valid chain
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_a   <= 1'b0;
      valid_b   <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_a   <= in_valid;
      valid_b   <= valid_a;
      out_valid <= valid_b;
    end
  end

endmodule
