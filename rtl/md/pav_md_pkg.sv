// -----------------------------------------------------------------------------
// pav_md_pkg.sv
// Mode decision types, lambda table and vector prediction
// -----------------------------------------------------------------------------

package pav_md_pkg;
  import pav_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int LAMBDA_W = 12;
  localparam int WEIGHTED_LAMBDA_W = LAMBDA_W + 3;
  // Sixteen times a SATD plus up to seven lambdas, summed over partitions
  localparam int DECISION_COST_W = COST_W + 5;
  localparam int MB_TYPES_INTER = 4;
  localparam int PART_COUNT_W = 3;
  localparam int VERTICAL_RANGE = 32;

  typedef logic signed [MV_W-1:0] mv_component_t;

  // ---------------------------------------------------------------------------
  // Neighbour line buffer entry, per macroblock column
  // ---------------------------------------------------------------------------

  // Partitions are 8x8 or larger, so the bottom 4x4 row holds the vectors of
  // the two lower quadrants only.
  typedef struct packed {
    logic available;
    logic intra;
    mv_t  bottom_left;
    mv_t  bottom_right;
  } nbr_entry_t;

  localparam int NBR_ENTRY_W = $bits(nbr_entry_t);

  // Final macroblock as its right neighbour sees it
  typedef struct packed {
    logic      intra;
    mv_t [3:0] quadrants;  // 8x8 quadrants in raster order
  } mb_final_t;

  // ---------------------------------------------------------------------------
  // Vector prediction, the H.264 standard clause 8.4.1.3
  // ---------------------------------------------------------------------------

  // Neighbouring partition; an intra or missing one carries a zero vector
  typedef struct packed {
    logic available;
    logic ref0;
    mv_t  mv;
  } mv_nbr_t;

  typedef enum logic [1:0] {
    SHAPE_SQUARE = 2'd0,
    SHAPE_16X8   = 2'd1,
    SHAPE_8X16   = 2'd2
  } pred_shape_e;

  function automatic mv_nbr_t nbr_none();
    return '{available: 1'b0, ref0: 1'b0, mv: '0};
  endfunction

  function automatic mv_nbr_t nbr_of(input logic available, input logic intra, input mv_t mv);
    mv_nbr_t result;
    result.available = available;
    result.ref0      = available && !intra;
    result.mv        = result.ref0 ? mv : '0;
    return result;
  endfunction

  function automatic logic signed [MV_W-1:0] median3(input logic signed [MV_W-1:0] a,
                                                     input logic signed [MV_W-1:0] b,
                                                     input logic signed [MV_W-1:0] c);
    logic a_lt_b;
    logic a_lt_c;
    logic b_lt_c;
    a_lt_b = a < b;
    a_lt_c = a < c;
    b_lt_c = b < c;
    if (a_lt_b) begin
      if (b_lt_c) return b;
      return a_lt_c ? c : a;
    end
    if (a_lt_c) return a;
    return b_lt_c ? c : b;
  endfunction

  // c is already replaced by d where c is not available
  function automatic mv_t predict_mv(input mv_nbr_t a, input mv_nbr_t b, input mv_nbr_t c,
                                     input pred_shape_e shape, input logic second);
    logic b_ref0;
    logic c_ref0;
    mv_t  b_mv;
    mv_t  c_mv;
    mv_t  result;

    // Directional prediction of 16x8 and 8x16
    if (shape == SHAPE_16X8 && !second && b.ref0) return b.mv;
    if (shape == SHAPE_16X8 && second && a.ref0) return a.mv;
    if (shape == SHAPE_8X16 && !second && a.ref0) return a.mv;
    if (shape == SHAPE_8X16 && second && c.ref0) return c.mv;

    // B and C take A's place when both are missing
    b_ref0 = b.ref0;
    b_mv   = b.mv;
    c_ref0 = c.ref0;
    c_mv   = c.mv;
    if (!b.available && !c.available && a.available) begin
      b_ref0 = a.ref0;
      b_mv   = a.mv;
      c_ref0 = a.ref0;
      c_mv   = a.mv;
    end

    // One matching reference index, else the median
    if (a.ref0 && !b_ref0 && !c_ref0) return a.mv;
    if (!a.ref0 && b_ref0 && !c_ref0) return b_mv;
    if (!a.ref0 && !b_ref0 && c_ref0) return c_mv;
    result.x = median3(a.mv.x, b_mv.x, c_mv.x);
    result.y = median3(a.mv.y, b_mv.y, c_mv.y);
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
