// -----------------------------------------------------------------------------
// pav_fme_pkg.sv
// Fractional search widths, partition geometry and tables
// -----------------------------------------------------------------------------

package pav_fme_pkg;
  import pav_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int POSITIONS = 9;  // integer positions around the integer vector, 3x3
  localparam int SIDE = 3;
  localparam int OFFSETS = 7;  // quarter-sample offsets -3..3 on each axis
  localparam int CANDIDATES = OFFSETS * OFFSETS;
  localparam int REACH = 3;
  localparam int GROUP = 4;  // coefficients interpolated per cycle

  localparam int RESIDUE_W = 9;  // source minus reference
  localparam int ROW_COEF_W = RESIDUE_W + 2;  // next the horizontal transform
  localparam int COEF_W = RESIDUE_W + 4;  // next both transforms
  localparam int HALF_W = COEF_W + 2;  // next the horizontal weights, which sum to 4
  localparam int FULL_W = COEF_W + 4;  // next both weights, which sum to 16
  localparam int MAGNITUDE_W = FULL_W - 1;  // at most 16 x 16 x 255
  localparam int GROUP_SATD_W = MAGNITUDE_W + 2;
  localparam int PART_SATD_W = 24;  // sixteen blocks, below 2^24
  localparam int VECTOR_BITS_W = 6;  // vector bits of one candidate
  localparam int LAMBDA_W = 12;
  localparam int VECTOR_COST_W = LAMBDA_W + VECTOR_BITS_W;
  localparam int DIFF_W = MV_W + 1;
  localparam int OFFSET_W = 3;  // offset index 0..6
  localparam int TYPE_W = 2;

  // Reference rows of one partition: the integer window plus one sample around
  localparam int BUFFER_ROWS = MB_SIZE + 2;
  localparam int BUFFER_SAMPLES = MB_SIZE + 2;
  localparam int BUFFER_ROW_W = 5;
  localparam int BLOCK_INDEX_W = 2;

  localparam int SOURCE_ROWS_W = 5;  // luma rows of the source macroblock held, 0 to 16

  // Signed element types, so that selects from packed arrays stay signed
  typedef logic signed [RESIDUE_W-1:0] residue_t;
  typedef logic signed [ROW_COEF_W-1:0] row_coef_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [HALF_W-1:0] half_t;
  typedef logic signed [FULL_W-1:0] full_t;

  // ---------------------------------------------------------------------------
  // Partitions
  // ---------------------------------------------------------------------------

  localparam logic [PART_INDEX_W-1:0] PART_FIRST = PART_INDEX_W'($unsigned(0));
  localparam logic [PART_INDEX_W-1:0] PART_LAST = PART_INDEX_W'($unsigned(PARTITIONS - 1));

  // Left edge within the macroblock, 0 or 8
  function automatic logic part_right(input logic [PART_INDEX_W-1:0] part);
    case (part)
      4'd4, 4'd6, 4'd8: return 1'b1;
      default:          return 1'b0;
    endcase
  endfunction

  // Top edge within the macroblock, 0 or 8
  function automatic logic part_lower(input logic [PART_INDEX_W-1:0] part);
    case (part)
      4'd2, 4'd7, 4'd8: return 1'b1;
      default:          return 1'b0;
    endcase
  endfunction

  function automatic logic part_wide(input logic [PART_INDEX_W-1:0] part);
    return part <= PART_INDEX_W'($unsigned(2));
  endfunction

  function automatic logic part_tall(input logic [PART_INDEX_W-1:0] part);
    return part == PART_INDEX_W'($unsigned(0)) || part == PART_INDEX_W'($unsigned(3)) ||
        part == PART_INDEX_W'($unsigned(4));
  endfunction

  function automatic logic [TYPE_W-1:0] part_type(input logic [PART_INDEX_W-1:0] part);
    case (part)
      4'd0:       return TYPE_W'(0);
      4'd1, 4'd2: return TYPE_W'(1);
      4'd3, 4'd4: return TYPE_W'(2);
      default:    return TYPE_W'(3);
    endcase
  endfunction

  // Last row of the partition's window, its rows plus one above and below
  function automatic logic [BUFFER_ROW_W-1:0] part_window_last(input logic [PART_INDEX_W-1:0] part);
    return part_tall(part) ? BUFFER_ROW_W'($unsigned(MB_SIZE + 1)) :
        BUFFER_ROW_W'($unsigned(MB_SIZE / 2 + 1));
  endfunction

  function automatic logic [BLOCK_INDEX_W-1:0] part_last_column(
      input logic [PART_INDEX_W-1:0] part);
    return part_wide(part) ? 2'd3 : 2'd1;
  endfunction

  function automatic logic [BLOCK_INDEX_W-1:0] part_last_block_row(
      input logic [PART_INDEX_W-1:0] part);
    return part_tall(part) ? 2'd3 : 2'd1;
  endfunction

  // Vector of a partition, zero past the last one
  function automatic mv_t part_vector(input mv_t [PARTITIONS-1:0] vectors,
                                      input logic [PART_INDEX_W-1:0] part);
    mv_t vector;
    vector = '0;
    for (int index = 0; index < PARTITIONS; index++) begin
      if (part == PART_INDEX_W'($unsigned(index))) vector = vectors[index];
    end
    return vector;
  endfunction

  // ---------------------------------------------------------------------------
  // Bilinear weights
  // ---------------------------------------------------------------------------

  // Offset index k stands for the quarter-sample offset k - 3. Its weights on
  // the integer positions -1, 0 and +1 are (3, 1, 0), (2, 2, 0), (1, 3, 0),
  // (0, 4, 0), (0, 3, 1), (0, 2, 2) and (0, 1, 3).
  function automatic half_t weigh_half(input coef_t previous, input coef_t centre,
                                       input coef_t next, input logic [OFFSET_W-1:0] offset);
    half_t low;
    half_t high;
    low  = half_t'(previous) + half_t'(centre);
    high = half_t'(centre) + half_t'(next);
    case (offset)
      3'd0:    return low + (half_t'(previous) <<< 1);
      3'd1:    return low <<< 1;
      3'd2:    return low + (half_t'(centre) <<< 1);
      3'd3:    return half_t'(centre) <<< 2;
      3'd4:    return high + (half_t'(centre) <<< 1);
      3'd5:    return high <<< 1;
      default: return high + (half_t'(next) <<< 1);
    endcase
  endfunction

  function automatic full_t weigh_full(input half_t previous, input half_t centre,
                                       input half_t next, input logic [OFFSET_W-1:0] offset);
    full_t low;
    full_t high;
    low  = full_t'(previous) + full_t'(centre);
    high = full_t'(centre) + full_t'(next);
    case (offset)
      3'd0:    return low + (full_t'(previous) <<< 1);
      3'd1:    return low <<< 1;
      3'd2:    return low + (full_t'(centre) <<< 1);
      3'd3:    return full_t'(centre) <<< 2;
      3'd4:    return high + (full_t'(centre) <<< 1);
      3'd5:    return high <<< 1;
      default: return high + (full_t'(next) <<< 1);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Vector bits and the S2 predictor
  // ---------------------------------------------------------------------------

  // se_len(v) from |v|: 1 for v = 0 and 2 * msb(|v|) + 3 otherwise
  function automatic logic [VECTOR_BITS_W-2:0] se_len(input logic [DIFF_W-1:0] magnitude);
    logic [VECTOR_BITS_W-2:0] length;
    length = (VECTOR_BITS_W - 1)'($unsigned(1));
    for (int bit_index = 0; bit_index < DIFF_W; bit_index++) begin
      if (magnitude[bit_index]) length = (VECTOR_BITS_W - 1)'($unsigned(2 * bit_index + 3));
    end
    return length;
  endfunction

  function automatic logic signed [MV_W-1:0] median(input logic signed [MV_W-1:0] a,
                                                    input logic signed [MV_W-1:0] b,
                                                    input logic signed [MV_W-1:0] c);
    logic signed [MV_W-1:0] low;
    logic signed [MV_W-1:0] high;
    low  = (a < b) ? a : b;
    high = (a < b) ? b : a;
    if (c <= low) return low;
    if (c >= high) return high;
    return c;
  endfunction

  // 16x16 predictor of clause 8.4.1.3, with C already replaced by D
  function automatic mv_t predict_16x16(input motion_nbr_t a, input motion_nbr_t b,
                                        input motion_nbr_t c);
    logic upper_ref0;
    logic corner_ref0;
    mv_t  upper;
    mv_t  corner;
    mv_t  result;
    upper_ref0  = b.ref0;
    corner_ref0 = c.ref0;
    upper       = b.mv;
    corner      = c.mv;
    if (!b.available && !c.available && a.available) begin
      upper_ref0  = a.ref0;
      corner_ref0 = a.ref0;
      upper       = a.mv;
      corner      = a.mv;
    end
    if (a.ref0 && !upper_ref0 && !corner_ref0) return a.mv;
    if (!a.ref0 && upper_ref0 && !corner_ref0) return upper;
    if (!a.ref0 && !upper_ref0 && corner_ref0) return corner;
    result.x = median(a.mv.x, upper.x, corner.x);
    result.y = median(a.mv.y, upper.y, corner.y);
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // lambda_SATD of the encoder specification, motion lambda tables
  // ---------------------------------------------------------------------------

  function automatic logic [LAMBDA_W-1:0] lambda_satd(input logic [QP_W-1:0] qp);
    case (qp)
      6'd0:    return LAMBDA_W'(7);
      6'd1:    return LAMBDA_W'(8);
      6'd2:    return LAMBDA_W'(9);
      6'd3:    return LAMBDA_W'(10);
      6'd4:    return LAMBDA_W'(12);
      6'd5:    return LAMBDA_W'(13);
      6'd6:    return LAMBDA_W'(15);
      6'd7:    return LAMBDA_W'(17);
      6'd8:    return LAMBDA_W'(19);
      6'd9:    return LAMBDA_W'(21);
      6'd10:   return LAMBDA_W'(23);
      6'd11:   return LAMBDA_W'(26);
      6'd12:   return LAMBDA_W'(29);
      6'd13:   return LAMBDA_W'(33);
      6'd14:   return LAMBDA_W'(37);
      6'd15:   return LAMBDA_W'(42);
      6'd16:   return LAMBDA_W'(47);
      6'd17:   return LAMBDA_W'(52);
      6'd18:   return LAMBDA_W'(59);
      6'd19:   return LAMBDA_W'(66);
      6'd20:   return LAMBDA_W'(74);
      6'd21:   return LAMBDA_W'(83);
      6'd22:   return LAMBDA_W'(93);
      6'd23:   return LAMBDA_W'(105);
      6'd24:   return LAMBDA_W'(118);
      6'd25:   return LAMBDA_W'(132);
      6'd26:   return LAMBDA_W'(148);
      6'd27:   return LAMBDA_W'(167);
      6'd28:   return LAMBDA_W'(187);
      6'd29:   return LAMBDA_W'(210);
      6'd30:   return LAMBDA_W'(236);
      6'd31:   return LAMBDA_W'(264);
      6'd32:   return LAMBDA_W'(297);
      6'd33:   return LAMBDA_W'(333);
      6'd34:   return LAMBDA_W'(374);
      6'd35:   return LAMBDA_W'(420);
      6'd36:   return LAMBDA_W'(471);
      6'd37:   return LAMBDA_W'(529);
      6'd38:   return LAMBDA_W'(593);
      6'd39:   return LAMBDA_W'(666);
      6'd40:   return LAMBDA_W'(748);
      6'd41:   return LAMBDA_W'(839);
      6'd42:   return LAMBDA_W'(942);
      6'd43:   return LAMBDA_W'(1057);
      6'd44:   return LAMBDA_W'(1187);
      6'd45:   return LAMBDA_W'(1332);
      6'd46:   return LAMBDA_W'(1495);
      6'd47:   return LAMBDA_W'(1679);
      6'd48:   return LAMBDA_W'(1884);
      6'd49:   return LAMBDA_W'(2115);
      6'd50:   return LAMBDA_W'(2374);
      default: return LAMBDA_W'(2665);
    endcase
  endfunction

endpackage
