// -----------------------------------------------------------------------------
// pav_intra_pkg.sv
// Intra search widths, block tags and source store layout
// -----------------------------------------------------------------------------

package pav_intra_pkg;
  import pav_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int SAMPLE_W = 8;
  localparam int DIFF_W = 9;  // source minus prediction
  localparam int HALF_W = 11;  // after the horizontal butterflies
  localparam int COEF_W = 13;  // Hadamard coefficient, |c| <= 4080
  localparam int PAIR_W = 13;  // two absolute coefficients
  localparam int QUAD_W = 15;  // eight absolute coefficients
  localparam int SATD_W = 16;  // one 4x4 block, at most 65280
  localparam int SUM_W = 12;  // sum of sixteen samples
  localparam int STEP_W = 12;  // running difference sum of the plane gradients
  localparam int GRAD_W = 15;  // plane gradient H or V, |H| <= 9180
  localparam int SLOPE_W = 12;  // plane slope b or c, |b| <= 1355
  localparam int PLANE_W = 17;  // plane sample before the shift

  localparam int BLOCK_SAMPLES = 16;
  localparam int LUMA_BANDS = 4;
  localparam int CHROMA_BANDS = 2;
  localparam int BAND_BLOCKS = 4;
  localparam int CHROMA_SIZE = 8;
  localparam int PLANE_SHIFT = 5;
  localparam int MODES = 4;

  // Sequential neighbour sums, one luma sample per step
  localparam int SETUP_STEPS = MB_SIZE;
  localparam int SETUP_STEP_W = 5;
  localparam int LUMA_GRAD_STEPS = 8;
  localparam int CHROMA_GRAD_STEPS = 4;

  localparam logic [SAMPLE_W-1:0] DC_DEFAULT = 8'd128;

  // ---------------------------------------------------------------------------
  // Source store: four banks by row modulo 4, chroma bands after luma
  // ---------------------------------------------------------------------------

  localparam int STORE_BANKS = 4;
  localparam int STORE_DEPTH = LUMA_BANDS + CHROMA_BANDS;
  localparam int STORE_ADDR_W = 3;
  localparam int ROW_COUNT_W = 5;  // 0..24 rows received

  // ---------------------------------------------------------------------------
  // Prediction sets for the plane and DC tables
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    SET_LUMA = 2'd0,
    SET_CB   = 2'd1,
    SET_CR   = 2'd2
  } plane_set_e;

  localparam int SETS = 3;

  localparam logic [1:0] MODE_PLANE = 2'd3;  // plane is mode 3 for luma and chroma

  // ---------------------------------------------------------------------------
  // Block tag, carried along the scoring pipeline
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic       chroma;
    logic [1:0] mode;
    logic [1:0] band;
    logic [1:0] column;       // luma block column, or {component, block column} for chroma
    logic       first;        // first block of the mode
    logic       last;         // last block of the mode
    logic       final_block;  // last block of the macroblock
  } block_tag_t;

  typedef logic [MB_SIZE-1:0][SAMPLE_W-1:0] row_samples_t;
  typedef logic [BLOCK_SAMPLES-1:0][SAMPLE_W-1:0] block_samples_t;
  typedef logic [BLOCK_SAMPLES-1:0][DIFF_W-1:0] block_diffs_t;  // two's complement

  typedef logic signed [PLANE_W-1:0] plane_t;
  typedef plane_t [BAND_BLOCKS-1:0] plane_terms_t;

  // ---------------------------------------------------------------------------
  // Intra 4x4 search
  // ---------------------------------------------------------------------------

  localparam int MODES4 = 9;
  localparam int MODE4_W = 4;
  localparam int EDGE_SAMPLES = 13;  // L3 to L0, top-left, T0 to T7
  localparam int FILTER2_SAMPLES = 10;
  localparam int BLOCK_INDEX_W = 4;
  localparam int STEP4_W = 5;
  localparam int TRANSFORM_W = 15;  // forward core coefficient, |W| <= 9180
  localparam int MAGNITUDE_W = 14;
  localparam int MULTIPLIER_W = 14;
  localparam int PRODUCT_W = 27;
  localparam int OFFSET_W = 22;
  localparam int LEVEL_MAG_W = 12;
  localparam int LEVEL4_W = 13;
  localparam int SCALE_W = 5;
  localparam int DEQUANT_W = 18;  // |d| < 2^16 for any residual
  localparam int INVERSE_W = 22;
  localparam int J4_W = 21;  // 16 * 65280 + 4 * 2665
  localparam int LAMBDA4_W = 12;
  localparam int QP_DIV_W = 4;
  localparam int QP_MOD_W = 3;
  localparam int LEVEL_LIMIT = 2063;

  localparam logic [MODE4_W-1:0] MODE4_DC = 4'd2;

  typedef logic [EDGE_SAMPLES-1:0][SAMPLE_W-1:0] edge_samples_t;
  typedef logic [FILTER2_SAMPLES-1:0][SAMPLE_W-1:0] filter2_t;
  typedef logic [BLOCK_SAMPLES-1:0][TRANSFORM_W-1:0] block_coefs_t;
  typedef logic [BLOCK_SAMPLES-1:0][LEVEL4_W-1:0] block_levels_t;
  typedef logic [3:0][MODE4_W-1:0] edge_modes_t;

  // Prediction of clause 8.3.1.2 from the edge, its 3-tap and 2-tap filters
  // and the DC value. Edge index 4 is the top-left sample, so left sample y is
  // at 3 - y and top sample x at 5 + x.
  function automatic block_samples_t predict4(
      input logic [MODE4_W-1:0] mode, input edge_samples_t edge_samples,
      input edge_samples_t filter3, input filter2_t filter2, input logic [SAMPLE_W-1:0] dc);
    block_samples_t prediction;
    for (int y = 0; y < 4; y++) begin
      for (int x = 0; x < 4; x++) begin
        int k;
        int z;
        k = 4 * y + x;
        case (mode)
          4'd0: prediction[k] = edge_samples[5+x];
          4'd1: prediction[k] = edge_samples[3-y];
          4'd2: prediction[k] = dc;
          4'd3: prediction[k] = filter3[6+x+y];
          4'd4: prediction[k] = filter3[4+x-y];
          4'd5: begin
            z = 2 * x - y;
            if (z >= 0 && z % 2 == 0) prediction[k] = filter2[4+x-y/2];
            else if (z >= 0) prediction[k] = filter3[4+x-y/2];
            else if (z == -1) prediction[k] = filter3[4];
            else prediction[k] = filter3[5-y];
          end
          4'd6: begin
            z = 2 * y - x;
            if (z >= 0 && z % 2 == 0) prediction[k] = filter2[3-y+x/2];
            else if (z >= 0) prediction[k] = filter3[4-y+x/2];
            else if (z == -1) prediction[k] = filter3[4];
            else prediction[k] = filter3[3+x];
          end
          4'd7: begin
            if (y % 2 == 0) prediction[k] = filter2[5+x+y/2];
            else prediction[k] = filter3[6+x+y/2];
          end
          default: begin
            z = x + 2 * y;
            if (z > 5) prediction[k] = edge_samples[0];
            else if (z == 5) prediction[k] = filter3[0];
            else if (z % 2 == 0) prediction[k] = filter2[2-y-x/2];
            else prediction[k] = filter3[2-y-x/2];
          end
        endcase
      end
    end
    return prediction;
  endfunction

  // Position class of a raster position: a (both even), b (both odd), c
  function automatic logic [1:0] position_class(input int k);
    if ((k % 2 == 0) && ((k / 4) % 2 == 0)) return 2'd0;
    if ((k % 2 == 1) && ((k / 4) % 2 == 1)) return 2'd1;
    return 2'd2;
  endfunction

  // Quantization multipliers M of the encoder specification, by QP % 6
  function automatic logic [2:0][MULTIPLIER_W-1:0] quant_multipliers(
      input logic [QP_MOD_W-1:0] qp_mod);
    case (qp_mod)
      3'd0:    return {14'd8066, 14'd5243, 14'd13107};
      3'd1:    return {14'd7490, 14'd4660, 14'd11916};
      3'd2:    return {14'd6554, 14'd4194, 14'd10082};
      3'd3:    return {14'd5825, 14'd3647, 14'd9362};
      3'd4:    return {14'd5243, 14'd3355, 14'd8192};
      default: return {14'd4559, 14'd2893, 14'd7282};
    endcase
  endfunction

  // normAdjust4x4 of clause 8.5.9, by QP % 6
  function automatic logic [2:0][SCALE_W-1:0] level_scales(input logic [QP_MOD_W-1:0] qp_mod);
    case (qp_mod)
      3'd0:    return {5'd13, 5'd16, 5'd10};
      3'd1:    return {5'd14, 5'd18, 5'd11};
      3'd2:    return {5'd16, 5'd20, 5'd13};
      3'd3:    return {5'd18, 5'd23, 5'd14};
      3'd4:    return {5'd20, 5'd25, 5'd16};
      default: return {5'd23, 5'd29, 5'd18};
    endcase
  endfunction

  // Intra rounding offset floor(2^qbits / 3), qbits = 15 + QP / 6
  function automatic logic [OFFSET_W-1:0] intra_offset(input logic [QP_DIV_W-1:0] qp_div);
    case (qp_div)
      4'd0:    return 22'd10922;
      4'd1:    return 22'd21845;
      4'd2:    return 22'd43690;
      4'd3:    return 22'd87381;
      4'd4:    return 22'd174762;
      4'd5:    return 22'd349525;
      4'd6:    return 22'd699050;
      4'd7:    return 22'd1398101;
      default: return 22'd2796202;
    endcase
  endfunction

  // lambda_SATD of the encoder specification, motion lambda tables
  function automatic logic [LAMBDA4_W-1:0] lambda4(input logic [QP_W-1:0] qp);
    case (qp)
      6'd0:    return 12'd7;
      6'd1:    return 12'd8;
      6'd2:    return 12'd9;
      6'd3:    return 12'd10;
      6'd4:    return 12'd12;
      6'd5:    return 12'd13;
      6'd6:    return 12'd15;
      6'd7:    return 12'd17;
      6'd8:    return 12'd19;
      6'd9:    return 12'd21;
      6'd10:   return 12'd23;
      6'd11:   return 12'd26;
      6'd12:   return 12'd29;
      6'd13:   return 12'd33;
      6'd14:   return 12'd37;
      6'd15:   return 12'd42;
      6'd16:   return 12'd47;
      6'd17:   return 12'd52;
      6'd18:   return 12'd59;
      6'd19:   return 12'd66;
      6'd20:   return 12'd74;
      6'd21:   return 12'd83;
      6'd22:   return 12'd93;
      6'd23:   return 12'd105;
      6'd24:   return 12'd118;
      6'd25:   return 12'd132;
      6'd26:   return 12'd148;
      6'd27:   return 12'd167;
      6'd28:   return 12'd187;
      6'd29:   return 12'd210;
      6'd30:   return 12'd236;
      6'd31:   return 12'd264;
      6'd32:   return 12'd297;
      6'd33:   return 12'd333;
      6'd34:   return 12'd374;
      6'd35:   return 12'd420;
      6'd36:   return 12'd471;
      6'd37:   return 12'd529;
      6'd38:   return 12'd593;
      6'd39:   return 12'd666;
      6'd40:   return 12'd748;
      6'd41:   return 12'd839;
      6'd42:   return 12'd942;
      6'd43:   return 12'd1057;
      6'd44:   return 12'd1187;
      6'd45:   return 12'd1332;
      6'd46:   return 12'd1495;
      6'd47:   return 12'd1679;
      6'd48:   return 12'd1884;
      6'd49:   return 12'd2115;
      6'd50:   return 12'd2374;
      6'd51:   return 12'd2665;
      default: return 12'd2665;
    endcase
  endfunction

endpackage
