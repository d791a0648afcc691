// -----------------------------------------------------------------------------
// pav_tq_pred_chroma.sv
// Intra chroma prediction of one 8x8 component
// -----------------------------------------------------------------------------

module pav_tq_pred_chroma
  import pav_tq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Neighbours and mode, held while the macroblock is predicted
    input  logic                setup_valid,
    input  logic [         1:0] setup_mode,
    input  logic                setup_avail_top,
    input  logic                setup_avail_left,
    input  logic [SAMPLE_W-1:0] setup_top       [8],
    input  logic [SAMPLE_W-1:0] setup_left      [8],
    input  logic [SAMPLE_W-1:0] setup_top_left,
    output logic                setup_done,

    // Block request, prediction two cycles later
    input  logic                block_valid,
    input  logic                block_x,
    input  logic                block_y,
    output logic [SAMPLE_W-1:0] block_pred [BLOCK_SIZE]
);

  localparam int DIFF_W = SAMPLE_W + 2;
  localparam int GRADIENT_W = DIFF_W + 4;
  localparam int SLOPE_W = 13;
  localparam int PLANE_W = 18;
  localparam int SUM_W = SAMPLE_W + 3;
  localparam int PLANE_BITS = 5;
  localparam int PLANE_GAIN = 34;

  typedef enum logic [1:0] {
    MODE_DC         = 2'd0,
    MODE_HORIZONTAL = 2'd1,
    MODE_VERTICAL   = 2'd2,
    MODE_PLANE      = 2'd3
  } chroma_mode_e;

  logic        [           3:0] setup_stage;
  logic signed [    DIFF_W-1:0] diff_top      [4];
  logic signed [    DIFF_W-1:0] diff_left     [4];
  logic        [     SUM_W-1:0] sum_top       [2];
  logic        [     SUM_W-1:0] sum_left      [2];
  logic signed [GRADIENT_W-1:0] gradient_top;
  logic signed [GRADIENT_W-1:0] gradient_left;
  logic        [  SAMPLE_W-1:0] dc_value      [4];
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

  // Differences and half sums
  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      sum_top[half]  <= SUM_W'(setup_top[4*half]) + SUM_W'(setup_top[4*half+1])
          + SUM_W'(setup_top[4*half+2]) + SUM_W'(setup_top[4*half+3]);
      sum_left[half] <= SUM_W'(setup_left[4*half]) + SUM_W'(setup_left[4*half+1])
          + SUM_W'(setup_left[4*half+2]) + SUM_W'(setup_left[4*half+3]);
    end
    for (int k = 0; k < 3; k++) begin
      diff_top[k]  <= $signed({2'b00, setup_top[4+k]}) - $signed({2'b00, setup_top[2-k]});
      diff_left[k] <= $signed({2'b00, setup_left[4+k]}) - $signed({2'b00, setup_left[2-k]});
    end
    diff_top[3]  <= $signed({2'b00, setup_top[7]}) - $signed({2'b00, setup_top_left});
    diff_left[3] <= $signed({2'b00, setup_left[7]}) - $signed({2'b00, setup_top_left});
  end

  // Gradients and DC values per 4x4 block
  always_ff @(posedge clk) begin
    gradient_top  <= GRADIENT_W'(diff_top[0]) + GRADIENT_W'(diff_top[1]) * GRADIENT_W'(2)
        + GRADIENT_W'(diff_top[2]) * GRADIENT_W'(3) + GRADIENT_W'(diff_top[3]) * GRADIENT_W'(4);
    gradient_left <= GRADIENT_W'(diff_left[0]) + GRADIENT_W'(diff_left[1]) * GRADIENT_W'(2)
        + GRADIENT_W'(diff_left[2]) * GRADIENT_W'(3) + GRADIENT_W'(diff_left[3]) * GRADIENT_W'(4);
    for (int block = 0; block < 4; block++) begin
      logic           column;
      logic           row;
      logic           use_both;
      logic           use_top;
      logic           use_left;
      logic [SUM_W:0] total;
      column = block[0];
      row    = block[1];
      use_both = 1'b0;
      use_top  = 1'b0;
      use_left = 1'b0;
      if (column == row) begin
        use_both = setup_avail_top && setup_avail_left;
        use_top  = setup_avail_top && !setup_avail_left;
        use_left = setup_avail_left && !setup_avail_top;
      end else if (column) begin
        use_top  = setup_avail_top;
        use_left = !setup_avail_top && setup_avail_left;
      end else begin
        use_left = setup_avail_left;
        use_top  = !setup_avail_left && setup_avail_top;
      end
      if (use_both) begin
        total = (SUM_W + 1)'(sum_top[column]) + (SUM_W + 1)'(sum_left[row]) + (SUM_W + 1)'(3'd4);
        dc_value[block] <= SAMPLE_W'(total >> 3);
      end else if (use_top) begin
        total = (SUM_W + 1)'(sum_top[column]) + unsigned'((SUM_W + 1)'(2));
        dc_value[block] <= SAMPLE_W'(total >> 2);
      end else if (use_left) begin
        total = (SUM_W + 1)'(sum_left[row]) + unsigned'((SUM_W + 1)'(2));
        dc_value[block] <= SAMPLE_W'(total >> 2);
      end else begin
        dc_value[block] <= SAMPLE_W'(128);
      end
    end
  end

  // Plane parameters, b = (34 H + 32) >> 6 and c = (34 V + 32) >> 6
  always_ff @(posedge clk) begin
    logic signed [GRADIENT_W+6:0] scaled_x;
    logic signed [GRADIENT_W+6:0] scaled_y;
    scaled_x     = (GRADIENT_W + 7)'(gradient_top) * (GRADIENT_W + 7)'(PLANE_GAIN)
        + (GRADIENT_W + 7)'(32);
    scaled_y     = (GRADIENT_W + 7)'(gradient_left) * (GRADIENT_W + 7)'(PLANE_GAIN)
        + (GRADIENT_W + 7)'(32);
    slope_x <= SLOPE_W'(scaled_x >>> 6);
    slope_y <= SLOPE_W'(scaled_y >>> 6);
    plane_origin <= signed'(PLANE_W'({setup_top[7], 4'b0})) +
        signed'(PLANE_W'({setup_left[7], 4'b0})) + PLANE_W'(16);
  end

  // ---------------------------------------------------------------------------
  // Block stage 1, block origin of the plane and edge samples
  // ---------------------------------------------------------------------------
  chroma_mode_e                mode;
  chroma_mode_e                block_mode;
  logic signed  [ PLANE_W-1:0] block_base;
  logic         [SAMPLE_W-1:0] block_top  [4];
  logic         [SAMPLE_W-1:0] block_left [4];
  logic         [SAMPLE_W-1:0] block_dc;

  assign mode = chroma_mode_e'(setup_mode);

  // Offsets x - 3 and y - 3 of block origins 0 and 4
  function automatic logic signed [PLANE_W-1:0] origin_term(input logic signed [SLOPE_W-1:0] slope,
                                                            input logic position);
    logic signed [PLANE_W-1:0] wide;
    wide = PLANE_W'(slope);
    return position ? wide : wide - (wide <<< 2);
  endfunction

  always_ff @(posedge clk) begin
    if (block_valid) begin
      block_mode <= mode;
      block_base <= plane_origin + origin_term(slope_x, block_x) + origin_term(slope_y, block_y);
      block_dc   <= dc_value[{block_y, block_x}];
      for (int k = 0; k < 4; k++) begin
        block_top[k]  <= setup_top[{block_x, 2'(k)}];
        block_left[k] <= setup_left[{block_y, 2'(k)}];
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
          MODE_DC:         block_pred[4*row+col] <= block_dc;
          default:         block_pred[4*row+col] <= sample;
        endcase
      end
    end
  end

endmodule
