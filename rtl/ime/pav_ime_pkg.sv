// -----------------------------------------------------------------------------
// pav_ime_pkg.sv
// Integer search widths, lambda table and vector cost
// -----------------------------------------------------------------------------

package pav_ime_pkg;
  import pav_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths and sizes
  // ---------------------------------------------------------------------------

  localparam int PIXEL_W = 8;
  localparam int QUARTER_SUM_W = 10;  // four absolute differences
  localparam int ROW_QUARTERS = 4;
  localparam int SAD8_W = 14;  // 8x8 SAD
  localparam int LAMBDA_W = 7;
  localparam int BITS_LEN_W = 5;  // se(v) code length
  localparam int MV_COST_W = 12;  // lambda times the bits of both components
  localparam int IME_COST_W = 17;  // SAD plus vector cost
  localparam int INT_MV_W = 8;  // integer vector component, -64..64

  localparam int WINDOW_SIDE = 9;  // refinement candidates per row and column
  localparam int WINDOW_REACH = 4;
  localparam int REGION_SIDE = MB_SIZE + WINDOW_SIDE - 1;  // 24 reference rows and columns
  localparam int REGION_ROW_W = REGION_SIDE * PIXEL_W;
  localparam int PASS_ROWS = 5;  // candidate rows accumulated per pass
  localparam int SKIP_ROWS = MB_SIZE;  // reference rows of the skip check
  localparam int ROW_FIFO_DEPTH = 16;  // rows in flight, past the contended window latency
  localparam int QUADRANTS = 4;

  localparam int RANGE_Y = 32;
  localparam int COARSE_ROWS = 2 * (RANGE_Y / 4) + 1;  // 17 candidate rows
  localparam int DEC_BLOCK = 4;  // decimated source block side

  localparam logic [IME_COST_W-1:0] COST_MAX = '1;

  typedef logic signed [INT_MV_W-1:0] int_mv_t;
  typedef logic [QUADRANTS-1:0][SAD8_W-1:0] quad_sads_t;

  // Partition index, as in the hand-off record
  localparam int PARTITION_16X16 = 0;
  localparam int PARTITION_16X8_TOP = 1;
  localparam int PARTITION_16X8_BOTTOM = 2;
  localparam int PARTITION_8X16_LEFT = 3;
  localparam int PARTITION_8X16_RIGHT = 4;
  localparam int PARTITION_8X8_FIRST = 5;

  // Quadrant index
  localparam int QUAD_TL = 0;
  localparam int QUAD_TR = 1;
  localparam int QUAD_BL = 2;
  localparam int QUAD_BR = 3;

  // ---------------------------------------------------------------------------
  // Lambda for SAD costs, QP 0..51
  // ---------------------------------------------------------------------------

  function automatic logic [LAMBDA_W-1:0] lambda_sad(input logic [QP_W-1:0] qp);
    logic [LAMBDA_W-1:0] value;
    case (qp)
      6'd0, 6'd1, 6'd2, 6'd3, 6'd4, 6'd5, 6'd6: value = 7'd0;
      6'd7, 6'd8, 6'd9, 6'd10, 6'd11, 6'd12, 6'd13, 6'd14, 6'd15, 6'd16: value = 7'd1;
      6'd17, 6'd18, 6'd19, 6'd20: value = 7'd2;
      6'd21, 6'd22, 6'd23: value = 7'd3;
      6'd24, 6'd25: value = 7'd4;
      6'd26, 6'd27: value = 7'd5;
      6'd28: value = 7'd6;
      6'd29, 6'd30: value = 7'd7;
      6'd31: value = 7'd8;
      6'd32: value = 7'd9;
      6'd33: value = 7'd10;
      6'd34: value = 7'd12;
      6'd35: value = 7'd13;
      6'd36: value = 7'd15;
      6'd37: value = 7'd17;
      6'd38: value = 7'd19;
      6'd39: value = 7'd21;
      6'd40: value = 7'd23;
      6'd41: value = 7'd26;
      6'd42: value = 7'd29;
      6'd43: value = 7'd33;
      6'd44: value = 7'd37;
      6'd45: value = 7'd42;
      6'd46: value = 7'd47;
      6'd47: value = 7'd52;
      6'd48: value = 7'd59;
      6'd49: value = 7'd66;
      6'd50: value = 7'd74;
      default: value = 7'd83;
    endcase
    return value;
  endfunction

  function automatic logic [PIXEL_W-1:0] absolute_difference(input logic [PIXEL_W-1:0] first,
                                                             input logic [PIXEL_W-1:0] second);
    return (first > second) ? first - second : second - first;
  endfunction

  // ---------------------------------------------------------------------------
  // Vector cost
  // ---------------------------------------------------------------------------

  // Length of the se(v) code of a vector difference component
  function automatic logic [BITS_LEN_W-1:0] se_length(input logic signed [MVD_W-1:0] value);
    logic [MVD_W:0] code_plus_one;
    logic [BITS_LEN_W-2:0] msb;
    if (value > 0) begin
      code_plus_one = {value, 1'b0};
    end else begin
      code_plus_one = {(-value), 1'b1};
    end
    msb = '0;
    for (int bit_index = 0; bit_index <= MVD_W; bit_index++) begin
      if (code_plus_one[bit_index]) msb = (BITS_LEN_W - 1)'(unsigned'(bit_index));
    end
    return {msb, 1'b1};
  endfunction

endpackage
