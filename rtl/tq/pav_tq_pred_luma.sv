// -----------------------------------------------------------------------------
// pav_tq_pred_luma.sv
// Intra 16x16 prediction, one 4x4 block per cycle
// -----------------------------------------------------------------------------

module pav_tq_pred_luma
  import pav_tq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Neighbours and mode, held while the macroblock is predicted
    input  logic                setup_valid,
    input  logic [         1:0] setup_mode,
    input  logic                setup_avail_top,
    input  logic                setup_avail_left,
    input  logic [SAMPLE_W-1:0] setup_top       [16],
    input  logic [SAMPLE_W-1:0] setup_left      [16],
    input  logic [SAMPLE_W-1:0] setup_top_left,
    output logic                setup_done,

    // Block request, prediction two cycles later
    input  logic                block_valid,
    input  logic [         1:0] block_x,
    input  logic [         1:0] block_y,
    output logic [SAMPLE_W-1:0] block_pred [BLOCK_SIZE]
);

  localparam int DIFF_W = SAMPLE_W + 2;
  localparam int PARTIAL_W = DIFF_W + 5;
  localparam int GRADIENT_W = PARTIAL_W + 2;
  localparam int SLOPE_W = 12;
  localparam int PLANE_W = 18;
  localparam int SUM_W = SAMPLE_W + 5;
  localparam int PLANE_BITS = 5;

  typedef enum logic [1:0] {
    MODE_VERTICAL   = 2'd0,
    MODE_HORIZONTAL = 2'd1,
    MODE_DC         = 2'd2,
    MODE_PLANE      = 2'd3
  } intra16_mode_e;

  logic        [           3:0] setup_stage;
  logic signed [    DIFF_W-1:0] diff_top      [8];
  logic signed [    DIFF_W-1:0] diff_left     [8];
  logic        [     SUM_W-1:0] sum_top;
  logic        [     SUM_W-1:0] sum_left;
  logic signed [ PARTIAL_W-1:0] partial_top   [4];
  logic signed [ PARTIAL_W-1:0] partial_left  [4];
  logic signed [GRADIENT_W-1:0] gradient_top;
  logic signed [GRADIENT_W-1:0] gradient_left;
  logic        [  SAMPLE_W-1:0] dc_value;
  logic signed [   SLOPE_W-1:0] slope_x;
  logic signed [   SLOPE_W-1:0] slope_y;
  logic signed [   PLANE_W-1:0] plane_origin;

  // ---------------------------------------------------------------------------
  // Setup pipeline
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_stage <= '0;
    end else begin
      setup_stage <= {setup_stage[2:0], setup_valid};
    end
  end

  assign setup_done = setup_stage[3];

  // Differences and sums
  always_ff @(posedge clk) begin
    logic [SUM_W-1:0] top_total;
    logic [SUM_W-1:0] left_total;
    top_total  = '0;
    left_total = '0;
    for (int k = 0; k < 16; k++) begin
      top_total  = top_total + SUM_W'(setup_top[k]);
      left_total = left_total + SUM_W'(setup_left[k]);
    end
    sum_top  <= top_total;
    sum_left <= left_total;
    for (int k = 0; k < 7; k++) begin
      diff_top[k]  <= $signed({2'b00, setup_top[8+k]}) - $signed({2'b00, setup_top[6-k]});
      diff_left[k] <= $signed({2'b00, setup_left[8+k]}) - $signed({2'b00, setup_left[6-k]});
    end
    diff_top[7]  <= $signed({2'b00, setup_top[15]}) - $signed({2'b00, setup_top_left});
    diff_left[7] <= $signed({2'b00, setup_left[15]}) - $signed({2'b00, setup_top_left});
  end

  // Weighted pairs, weights 1 to 8
  always_ff @(posedge clk) begin
    for (int pair = 0; pair < 4; pair++) begin
      partial_top[pair] <= PARTIAL_W'(diff_top[2*pair]) * PARTIAL_W'(2 * pair + 1)
          + PARTIAL_W'(diff_top[2*pair+1]) * PARTIAL_W'(2 * pair + 2);
      partial_left[pair] <= PARTIAL_W'(diff_left[2*pair]) * PARTIAL_W'(2 * pair + 1)
          + PARTIAL_W'(diff_left[2*pair+1]) * PARTIAL_W'(2 * pair + 2);
    end
  end

  // Gradients and DC value
  always_ff @(posedge clk) begin
    gradient_top  <= GRADIENT_W'(partial_top[0]) + GRADIENT_W'(partial_top[1])
        + GRADIENT_W'(partial_top[2]) + GRADIENT_W'(partial_top[3]);
    gradient_left <= GRADIENT_W'(partial_left[0]) + GRADIENT_W'(partial_left[1])
        + GRADIENT_W'(partial_left[2]) + GRADIENT_W'(partial_left[3]);
    if (setup_avail_top && setup_avail_left) begin
      dc_value <= SAMPLE_W'((sum_top + sum_left + unsigned'(SUM_W'(16))) >> 5);
    end else if (setup_avail_left) begin
      dc_value <= SAMPLE_W'((sum_left + unsigned'(SUM_W'(8))) >> 4);
    end else if (setup_avail_top) begin
      dc_value <= SAMPLE_W'((sum_top + unsigned'(SUM_W'(8))) >> 4);
    end else begin
      dc_value <= SAMPLE_W'(128);
    end
  end

  // Plane parameters, b = (5 H + 32) >> 6 and c = (5 V + 32) >> 6
  always_ff @(posedge clk) begin
    logic signed [GRADIENT_W+3:0] scaled_x;
    logic signed [GRADIENT_W+3:0] scaled_y;
    scaled_x = (GRADIENT_W + 4)'(gradient_top) * (GRADIENT_W + 4)'(5) + (GRADIENT_W + 4)'(32);
    scaled_y = (GRADIENT_W + 4)'(gradient_left) * (GRADIENT_W + 4)'(5) + (GRADIENT_W + 4)'(32);
    slope_x <= SLOPE_W'(scaled_x >>> 6);
    slope_y <= SLOPE_W'(scaled_y >>> 6);
    plane_origin <= $signed(
        {6'b0, setup_top[15], 4'b0}
    ) + $signed(
        {6'b0, setup_left[15], 4'b0}
    ) + PLANE_W'(16);
  end

  // ---------------------------------------------------------------------------
  // Block stage 1, block origin of the plane and edge samples
  // ---------------------------------------------------------------------------
  intra16_mode_e                mode;
  intra16_mode_e                block_mode;
  logic signed   [ PLANE_W-1:0] block_base;
  logic          [SAMPLE_W-1:0] block_top  [4];
  logic          [SAMPLE_W-1:0] block_left [4];

  assign mode = intra16_mode_e'(setup_mode);

  // Offsets x - 7 and y - 7 of block origins 0, 4, 8 and 12
  function automatic logic signed [PLANE_W-1:0] origin_term(input logic signed [SLOPE_W-1:0] slope,
                                                            input logic [1:0] position);
    logic signed [PLANE_W-1:0] wide;
    wide = PLANE_W'(slope);
    case (position)
      2'd0:    return wide - (wide <<< 3);
      2'd1:    return wide - (wide <<< 2);
      2'd2:    return wide;
      default: return wide + (wide <<< 2);
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (block_valid) begin
      block_mode <= mode;
      block_base <= plane_origin + origin_term(slope_x, block_x) + origin_term(slope_y, block_y);
      for (int k = 0; k < 4; k++) begin
        block_top[k]  <= setup_top[4*int'(block_x)+k];
        block_left[k] <= setup_left[4*int'(block_y)+k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Block stage 2, samples
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int row = 0; row < 4; row++) begin
      for (int col = 0; col < 4; col++) begin
        logic signed [ PLANE_W-1:0] plane;
        logic signed [ PLANE_W-1:0] scaled;
        logic        [SAMPLE_W-1:0] sample;
        plane  = block_base + PLANE_W'(slope_x) * PLANE_W'(col) + PLANE_W'(slope_y) * PLANE_W'(row);
        scaled = plane >>> PLANE_BITS;
        if (scaled < 0) begin
          sample = '0;
        end else if (scaled > PLANE_W'(255)) begin
          sample = '1;
        end else begin
          sample = unsigned'(SAMPLE_W'(scaled));
        end
        case (block_mode)
          MODE_VERTICAL:   block_pred[4*row+col] <= block_top[col];
          MODE_HORIZONTAL: block_pred[4*row+col] <= block_left[row];
          MODE_DC:         block_pred[4*row+col] <= dc_value;
          default:         block_pred[4*row+col] <= sample;
        endcase
      end
    end
  end

endmodule
