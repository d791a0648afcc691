// -----------------------------------------------------------------------------
// pav_tq_pkg.sv
// Transform and quantization widths, tables and helpers
// -----------------------------------------------------------------------------

package pav_tq_pkg;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int SAMPLE_W = 8;
  localparam int RES_W = 9;
  localparam int COEF_W = 16;
  localparam int DC_SUM_W = 18;
  localparam int LEVEL_W = 16;
  localparam int SCALED_W = 20;
  localparam int INV_W = 24;
  localparam int QP_W = 6;
  localparam int QP_DIV_W = 4;
  localparam int QP_MOD_W = 3;
  localparam int MF_W = 14;
  localparam int SCALE_W = 5;
  localparam int OFFSET_W = 25;
  localparam int BLOCK_SIZE = 16;

  // CAVLC length estimate
  localparam int COUNT_W = 5;  // total_coeff 0..16
  localparam int LEVEL_MAG_W = 12;  // level magnitude up to the CAVLC clip
  localparam int LEVEL_CODE_W = 13;  // levelCode up to 4125
  localparam int LEVEL_LEN_W = 5;
  localparam int BLOCK_BITS_W = 10;
  localparam int GROUP_BITS_W = 14;
  localparam int LENGTH_W = 16;
  localparam int LEVEL_LEN_SHORT_ESCAPE = 19;  // level_prefix 14 with a 4-bit suffix
  localparam int LEVEL_LEN_ESCAPE = 28;  // level_prefix 15 with a 12-bit suffix

  localparam int QP_MAX = 51;
  localparam int signed CAVLC_LEVEL_MAX = 2063;
  localparam int QBITS_BASE = 15;

  // ---------------------------------------------------------------------------
  // Quantizer modes
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    QMODE_4X4       = 2'd0,
    QMODE_LUMA_DC   = 2'd1,
    QMODE_CHROMA_DC = 2'd2
  } quant_mode_e;

  // Position class of a 4x4 coefficient (standard clause 8.5.9)
  typedef enum logic [1:0] {
    CLASS_A = 2'd0,
    CLASS_B = 2'd1,
    CLASS_C = 2'd2
  } coef_class_e;

  function automatic coef_class_e coef_class(input logic row_odd, input logic col_odd);
    if (!row_odd && !col_odd) return CLASS_A;
    if (row_odd && col_odd) return CLASS_B;
    return CLASS_C;
  endfunction

  // ---------------------------------------------------------------------------
  // Forward quantization multipliers
  // ---------------------------------------------------------------------------
  function automatic logic [MF_W-1:0] quant_mf(input logic [QP_MOD_W-1:0] qp_mod,
                                               input coef_class_e class_sel);
    logic [MF_W-1:0] mf;
    case (qp_mod)
      3'd0: mf = (class_sel == CLASS_A) ? 14'd13107 : (class_sel == CLASS_B) ? 14'd5243 : 14'd8066;
      3'd1: mf = (class_sel == CLASS_A) ? 14'd11916 : (class_sel == CLASS_B) ? 14'd4660 : 14'd7490;
      3'd2: mf = (class_sel == CLASS_A) ? 14'd10082 : (class_sel == CLASS_B) ? 14'd4194 : 14'd6554;
      3'd3: mf = (class_sel == CLASS_A) ? 14'd9362 : (class_sel == CLASS_B) ? 14'd3647 : 14'd5825;
      3'd4: mf = (class_sel == CLASS_A) ? 14'd8192 : (class_sel == CLASS_B) ? 14'd3355 : 14'd5243;
      default:
      mf = (class_sel == CLASS_A) ? 14'd7282 : (class_sel == CLASS_B) ? 14'd2893 : 14'd4559;
    endcase
    return mf;
  endfunction

  // ---------------------------------------------------------------------------
  // Inverse scaling factors, the standard's normAdjust4x4 (clause 8.5.9)
  // ---------------------------------------------------------------------------
  function automatic logic [SCALE_W-1:0] dequant_scale(input logic [QP_MOD_W-1:0] qp_mod,
                                                       input coef_class_e class_sel);
    logic [SCALE_W-1:0] scale;
    case (qp_mod)
      3'd0:    scale = (class_sel == CLASS_A) ? 5'd10 : (class_sel == CLASS_B) ? 5'd16 : 5'd13;
      3'd1:    scale = (class_sel == CLASS_A) ? 5'd11 : (class_sel == CLASS_B) ? 5'd18 : 5'd14;
      3'd2:    scale = (class_sel == CLASS_A) ? 5'd13 : (class_sel == CLASS_B) ? 5'd20 : 5'd16;
      3'd3:    scale = (class_sel == CLASS_A) ? 5'd14 : (class_sel == CLASS_B) ? 5'd23 : 5'd18;
      3'd4:    scale = (class_sel == CLASS_A) ? 5'd16 : (class_sel == CLASS_B) ? 5'd25 : 5'd20;
      default: scale = (class_sel == CLASS_A) ? 5'd18 : (class_sel == CLASS_B) ? 5'd29 : 5'd23;
    endcase
    return scale;
  endfunction

  // ---------------------------------------------------------------------------
  // Rounding offsets floor(2^qbits / 3) and floor(2^qbits / 6)
  // ---------------------------------------------------------------------------
  function automatic logic [OFFSET_W-1:0] quant_offset(input logic [QP_DIV_W-1:0] qp_div,
                                                       input logic intra);
    logic [OFFSET_W-1:0] offset;
    case (qp_div)
      4'd0:    offset = intra ? 25'd10922 : 25'd5461;
      4'd1:    offset = intra ? 25'd21845 : 25'd10922;
      4'd2:    offset = intra ? 25'd43690 : 25'd21845;
      4'd3:    offset = intra ? 25'd87381 : 25'd43690;
      4'd4:    offset = intra ? 25'd174762 : 25'd87381;
      4'd5:    offset = intra ? 25'd349525 : 25'd174762;
      4'd6:    offset = intra ? 25'd699050 : 25'd349525;
      4'd7:    offset = intra ? 25'd1398101 : 25'd699050;
      default: offset = intra ? 25'd2796202 : 25'd1398101;
    endcase
    return offset;
  endfunction

  // ---------------------------------------------------------------------------
  // Chroma QP, the standard's Table 8-15
  // ---------------------------------------------------------------------------
  function automatic logic [QP_W-1:0] chroma_qp(input logic [QP_W-1:0] qp,
                                                input logic signed [QP_W-1:0] offset);
    logic signed [QP_W+1:0] sum;
    logic        [QP_W-1:0] index;
    logic        [QP_W-1:0] qpc;
    sum = $signed({2'b00, qp}) + (QP_W + 2)'(offset);
    if (sum < 0) index = '0;
    else if (sum > (QP_W + 2)'(QP_MAX)) index = QP_W'(QP_MAX);
    else index = sum[QP_W-1:0];
    case (index)
      6'd30:   qpc = 6'd29;
      6'd31:   qpc = 6'd30;
      6'd32:   qpc = 6'd31;
      6'd33:   qpc = 6'd32;
      6'd34:   qpc = 6'd32;
      6'd35:   qpc = 6'd33;
      6'd36:   qpc = 6'd34;
      6'd37:   qpc = 6'd34;
      6'd38:   qpc = 6'd35;
      6'd39:   qpc = 6'd35;
      6'd40:   qpc = 6'd36;
      6'd41:   qpc = 6'd36;
      6'd42:   qpc = 6'd37;
      6'd43:   qpc = 6'd37;
      6'd44:   qpc = 6'd37;
      6'd45:   qpc = 6'd38;
      6'd46:   qpc = 6'd38;
      6'd47:   qpc = 6'd38;
      6'd48:   qpc = 6'd39;
      6'd49:   qpc = 6'd39;
      6'd50:   qpc = 6'd39;
      6'd51:   qpc = 6'd39;
      default: qpc = index;
    endcase
    return qpc;
  endfunction

  // ---------------------------------------------------------------------------
  // Zigzag scan, raster index of each scan position (frame scan)
  // ---------------------------------------------------------------------------
  function automatic int zigzag_raster(input int scan);
    case (scan)
      0:       return 0;
      1:       return 1;
      2:       return 4;
      3:       return 8;
      4:       return 5;
      5:       return 2;
      6:       return 3;
      7:       return 6;
      8:       return 9;
      9:       return 12;
      10:      return 13;
      11:      return 10;
      12:      return 7;
      13:      return 11;
      14:      return 14;
      default: return 15;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // QP split into floor(QP / 6) and QP % 6, valid for QP 0 to 51
  // ---------------------------------------------------------------------------
  localparam int DIV6_MUL = 43;
  localparam int DIV6_SHIFT = 8;

  function automatic logic [QP_DIV_W-1:0] qp_div6(input logic [QP_W-1:0] qp);
    logic [QP_W+DIV6_SHIFT-1:0] product;
    product = (QP_W + DIV6_SHIFT)'(qp) * unsigned'((QP_W + DIV6_SHIFT)'(DIV6_MUL));
    return QP_DIV_W'(product >> DIV6_SHIFT);
  endfunction

  function automatic logic [QP_MOD_W-1:0] qp_mod6(input logic [QP_W-1:0] qp);
    logic [QP_W-1:0] base;
    base = QP_W'(qp_div6(qp)) * unsigned'(QP_W'(6));
    return QP_MOD_W'(qp - base);
  endfunction

  // QP as floor(QP / 6) and QP % 6, split once per macroblock
  typedef struct packed {
    logic [QP_DIV_W-1:0] div;
    logic [QP_MOD_W-1:0] mod;
  } qp_split_t;

  function automatic qp_split_t qp_split(input logic [QP_W-1:0] qp);
    qp_split_t split;
    split.div = qp_div6(qp);
    split.mod = qp_mod6(qp);
    return split;
  endfunction

  // ---------------------------------------------------------------------------
  // Block tags through the datapath
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    COMP_LUMA = 2'd0,
    COMP_CB   = 2'd1,
    COMP_CR   = 2'd2
  } component_e;

  typedef enum logic [1:0] {
    ITEM_BLOCK     = 2'd0,
    ITEM_LUMA_DC   = 2'd1,
    ITEM_CHROMA_DC = 2'd2
  } item_kind_e;

  // collect_dc marks the first pass of a macroblock with DC transforms, which
  // only gathers the DC terms. ac_only blocks take their DC from the DC path.
  typedef struct packed {
    item_kind_e kind;
    component_e comp;
    logic [1:0] x;
    logic [1:0] y;
    logic       collect_dc;
    logic       ac_only;
  } block_tag_t;

  localparam int BLOCK_TAG_W = $bits(block_tag_t);

endpackage
