// -----------------------------------------------------------------------------
// pav_tq_intra4.sv
// Intra 4x4 luma closed loop with the final neighbours
// -----------------------------------------------------------------------------

module pav_tq_intra4
  import pav_intra_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Macroblock, loaded before the first luma strip
    input logic                                        load,
    input logic [      pav_pkg::QP_W-1:0]              qp,
    input logic                                        clip_levels,
    input logic [pav_pkg::BLOCKS_4X4-1:0][MODE4_W-1:0] modes,
    input logic                                        avail_top,
    input logic                                        avail_left,
    input logic                                        avail_top_right,
    input logic [           SAMPLE_W-1:0]              top_luma       [16],
    input logic [           SAMPLE_W-1:0]              top_right_luma [ 4],
    input logic [           SAMPLE_W-1:0]              top_left_luma,
    input logic [           SAMPLE_W-1:0]              left_luma      [16],

    // Source rows of the strip
    input logic                      src_valid,
    input logic [               1:0] src_row,
    input logic [pav_pkg::ROW_W-1:0] src_data,

    // One strip of four blocks, left to right
    input  logic       strip_start,
    input  logic [1:0] strip_y,
    output logic       strip_done,
    output logic       busy,

    // Levels and reconstruction of each block
    output logic                                  levels_valid,
    output logic        [                    1:0] levels_x,
    output logic signed [pav_tq_pkg::LEVEL_W-1:0] levels      [pav_tq_pkg::BLOCK_SIZE],
    output logic                                  recon_valid,
    output logic        [                    1:0] recon_x,
    output logic        [           SAMPLE_W-1:0] recon       [pav_tq_pkg::BLOCK_SIZE]
);

  localparam int BLOCK_SIZE = pav_tq_pkg::BLOCK_SIZE;
  localparam int RES_W = pav_tq_pkg::RES_W;
  localparam int FORWARD_W = pav_tq_pkg::COEF_W;

  // Blocks whose top-right block inside the macroblock is coded before them,
  // by coding index
  localparam logic [15:0] INNER_TOP_RIGHT = 16'h5744;

  // ---------------------------------------------------------------------------
  // Block sequence
  // ---------------------------------------------------------------------------
  // Blocks run in raster order as the source strips arrive, with the
  // availability of the coding order. Every sample that the coding order
  // makes available lies in a block earlier in raster order, so the result is
  // the same.
  logic                     running;
  logic                     edge_go;
  logic                     edge_valid;
  logic [              1:0] block_x;
  logic [              1:0] block_y;
  logic                     res_valid;
  logic                     coef_valid;
  logic                     loop_done;
  logic [BLOCK_INDEX_W-1:0] coding_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running    <= 1'b0;
      edge_go    <= 1'b0;
      edge_valid <= 1'b0;
      res_valid  <= 1'b0;
      strip_done <= 1'b0;
      block_x    <= '0;
      block_y    <= '0;
    end else begin
      edge_go    <= strip_start || (loop_done && (block_x != 2'd3));
      edge_valid <= edge_go;
      res_valid  <= edge_valid;
      strip_done <= loop_done && (block_x == 2'd3);
      if (strip_start) begin
        running <= 1'b1;
        block_x <= '0;
        block_y <= strip_y;
      end else if (loop_done) begin
        block_x <= block_x + 1'b1;
        if (block_x == 2'd3) running <= 1'b0;
      end
    end
  end

  assign busy         = running || strip_done;
  assign coding_index = {block_y[1], block_x[1], block_y[0], block_x[0]};

  // ---------------------------------------------------------------------------
  // Source rows of the strip
  // ---------------------------------------------------------------------------
  logic [pav_pkg::ROW_W-1:0] src_rows[4];

  always_ff @(posedge clk) begin
    if (src_valid) begin
      src_rows[src_row] <= src_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Reconstructed neighbours inside the macroblock
  // ---------------------------------------------------------------------------
  // Bottom rows by block column, right columns by block row, and the sample
  // above-left of the next block in each block row
  logic [SAMPLE_W-1:0] bottom_row  [16];
  logic [SAMPLE_W-1:0] right_column[16];
  logic [SAMPLE_W-1:0] corner      [ 4];

  always_ff @(posedge clk) begin
    if (load) begin
      bottom_row   <= top_luma;
      right_column <= left_luma;
    end else if (loop_done) begin
      for (int x = 0; x < 4; x++) bottom_row[4*int'(block_x)+x] <= recon[12+x];
      for (int y = 0; y < 4; y++) right_column[4*int'(block_y)+y] <= recon[4*y+3];
      corner[block_y] <= bottom_row[4*int'(block_x)+3];
    end
  end

  // ---------------------------------------------------------------------------
  // Edge of the block, its filters and the DC value
  // ---------------------------------------------------------------------------
  logic                         block_left;
  logic                         block_top;
  logic                         block_top_right;
  edge_samples_t                edge_now;
  edge_samples_t                filter3_now;
  filter2_t                     filter2_now;
  logic          [SAMPLE_W-1:0] dc_now;
  logic          [         9:0] sum_top;
  logic          [         9:0] sum_left;

  assign block_left = (block_x != '0) || avail_left;
  assign block_top  = (block_y != '0) || avail_top;

  always_comb begin
    if (block_y == '0) block_top_right = (block_x == 2'd3) ? avail_top_right : avail_top;
    else if (block_x == 2'd3) block_top_right = 1'b0;
    else block_top_right = INNER_TOP_RIGHT[coding_index];
  end

  // Edge index 4 is the top-left sample, left sample y sits at 3 - y and top
  // sample x at 5 + x
  always_comb begin
    for (int y = 0; y < 4; y++) edge_now[3-y] = right_column[4*int'(block_y)+y];
    if (block_x != '0) edge_now[4] = corner[block_y];
    else if (block_y != '0) edge_now[4] = left_luma[{2'(block_y-2'd1), 2'd3}];
    else edge_now[4] = top_left_luma;
    for (int x = 0; x < 4; x++) begin
      edge_now[5+x] = bottom_row[4*int'(block_x)+x];
      if (!block_top_right) edge_now[9+x] = bottom_row[4*int'(block_x)+3];
      else if (block_x == 2'd3) edge_now[9+x] = top_right_luma[x];
      else edge_now[9+x] = bottom_row[{2'(block_x+2'd1), 2'(x)}];
    end
  end

  always_comb begin
    for (int k = 0; k < EDGE_SAMPLES; k++) begin
      logic [SAMPLE_W-1:0] previous;
      logic [SAMPLE_W-1:0] following;
      previous = (k == 0) ? edge_now[0] : edge_now[k-1];
      following = (k == EDGE_SAMPLES - 1) ? edge_now[EDGE_SAMPLES-1] : edge_now[k+1];
      filter3_now[k] = SAMPLE_W'((10'(previous) + {1'b0, edge_now[k], 1'b0} + 10'(following) +
                                  10'd2) >> 2);
    end
    for (int k = 0; k < FILTER2_SAMPLES; k++) begin
      filter2_now[k] = SAMPLE_W'((9'(edge_now[k]) + 9'(edge_now[k+1]) + 9'd1) >> 1);
    end
    sum_top  = 10'(edge_now[5]) + 10'(edge_now[6]) + 10'(edge_now[7]) + 10'(edge_now[8]);
    sum_left = 10'(edge_now[0]) + 10'(edge_now[1]) + 10'(edge_now[2]) + 10'(edge_now[3]);
    if (block_top && block_left) dc_now = SAMPLE_W'((11'(sum_top) + 11'(sum_left) + 11'd4) >> 3);
    else if (block_left) dc_now = SAMPLE_W'((sum_left + 10'd2) >> 2);
    else if (block_top) dc_now = SAMPLE_W'((sum_top + 10'd2) >> 2);
    else dc_now = DC_DEFAULT;
  end

  edge_samples_t                edge_samples;
  edge_samples_t                filter3;
  filter2_t                     filter2;
  logic          [SAMPLE_W-1:0] dc;
  logic          [ MODE4_W-1:0] mode;

  always_ff @(posedge clk) begin
    if (edge_go) begin
      edge_samples <= edge_now;
      filter3      <= filter3_now;
      filter2      <= filter2_now;
      dc           <= dc_now;
      mode         <= modes[4*int'(block_y)+int'(block_x)];
    end
  end

  // ---------------------------------------------------------------------------
  // Prediction and residual
  // ---------------------------------------------------------------------------
  block_samples_t             prediction_now;
  block_samples_t             prediction;
  logic signed    [RES_W-1:0] residual       [BLOCK_SIZE];

  assign prediction_now = predict4(mode, edge_samples, filter3, filter2, dc);

  always_ff @(posedge clk) begin
    if (edge_valid) begin
      prediction <= prediction_now;
      for (int y = 0; y < 4; y++) begin
        for (int x = 0; x < 4; x++) begin
          logic [SAMPLE_W-1:0] source;
          source = src_rows[y][8*(4*int'(block_x)+x)+:SAMPLE_W];
          residual[4*y+x] <= $signed({1'b0, source}) - $signed({1'b0, prediction_now[4*y+x]});
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Forward transform, quantization and reconstruction
  // ---------------------------------------------------------------------------
  // The tag of the forward transform is unused, one block is in flight
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           coef_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed    [FORWARD_W-1:0] coef               [BLOCK_SIZE];
  block_coefs_t                   coefs;
  block_levels_t                  block_levels;
  logic                           block_levels_valid;
  block_samples_t                 block_recon;

  pav_tq_fwd4x4 #(
      .TAG_W(1)
  ) u_fwd (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (res_valid),
      .in_tag     (1'b0),
      .in_residual(residual),
      .out_valid  (coef_valid),
      .out_tag    (coef_tag),
      .out_coef   (coef)
  );

  // |W| <= 9180 for any residual, so the coefficient fits the narrower field
  always_comb begin
    for (int k = 0; k < BLOCK_SIZE; k++) coefs[k] = unsigned'(TRANSFORM_W'(coef[k]));
  end

  pav_intra4_recon u_recon (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (1'b0),
      .setup        (load),
      .qp           (qp),
      .clip_levels  (clip_levels),
      .in_valid     (coef_valid),
      .in_coefs     (coefs),
      .in_prediction(prediction),
      .levels_valid (block_levels_valid),
      .levels       (block_levels),
      .out_valid    (loop_done),
      .out_samples  (block_recon)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign levels_valid = block_levels_valid;
  assign levels_x     = block_x;
  assign recon_valid  = loop_done;
  assign recon_x      = block_x;

  always_comb begin
    for (int k = 0; k < BLOCK_SIZE; k++) begin
      levels[k] = pav_tq_pkg::LEVEL_W'($signed(block_levels[k]));
      recon[k]  = block_recon[k];
    end
  end

endmodule
