// -----------------------------------------------------------------------------
// pav_intra4.sv
// Intra 4x4 search with its closed reconstruction loop
// -----------------------------------------------------------------------------

module pav_intra4
  import pav_pkg::*;
  import pav_intra_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        flush,
    input  logic                                        start,
    input  logic        [       QP_W-1:0]               qp,
    input  logic                                        clip_levels,
    input  logic                                        avail_top,
    input  logic                                        avail_left,
    input  logic                                        avail_top_right,
    input  logic                                        unrefreshed,
    input  logic        [    MB_SIZE-1:0][SAMPLE_W-1:0] top_luma,
    input  logic        [            3:0][SAMPLE_W-1:0] top_right_luma,
    input  logic        [   SAMPLE_W-1:0]               top_left_luma,
    input  logic        [    MB_SIZE-1:0][SAMPLE_W-1:0] left_luma,
    input  edge_modes_t                                 left_modes,
    input  edge_modes_t                                 top_modes,
    input  logic        [ROW_COUNT_W-1:0]               rows_ready,
    output logic                                        store_read,
    output logic        [            1:0]               store_band,
    input  logic        [      ROW_W-1:0]               store_rows     [STORE_BANKS],
    output logic                                        busy,
    output logic                                        finished,
    output logic        [ BLOCKS_4X4-1:0][ MODE4_W-1:0] modes,
    output logic        [     COST_W-1:0]               cost
);

  localparam logic [STEP4_W-1:0] STEP_FETCH = 5'd0;
  localparam logic [STEP4_W-1:0] STEP_EDGE = 5'd1;
  localparam logic [STEP4_W-1:0] STEP_FIRST_MODE = 5'd2;
  localparam logic [STEP4_W-1:0] STEP_LAST_MODE = 5'd10;
  localparam logic [STEP4_W-1:0] STEP_QUANT = 5'd14;
  localparam logic [STEP4_W-1:0] STEP_WRITE = 5'd17;
  localparam logic [BLOCK_INDEX_W-1:0] LAST_BLOCK = 4'd15;

  // Blocks inside the macroblock whose top-right block is coded before them
  localparam logic [BLOCKS_4X4-1:0] INNER_TOP_RIGHT = 16'h5744;

  // ---------------------------------------------------------------------------
  // Block sequencer
  // ---------------------------------------------------------------------------

  logic                     running;
  logic [      STEP4_W-1:0] step;
  logic [BLOCK_INDEX_W-1:0] block;
  // Only the row bits of the next block are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BLOCK_INDEX_W-1:0] next_block;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [              1:0] block_x;
  logic [              1:0] block_y;
  logic [              1:0] fetch_y;
  logic                     fetch_step;
  logic                     fetch_now;
  logic                     issue;
  logic [      MODE4_W-1:0] issue_mode;

  // Coding order of clause 6.4.3: the index bits interleave y and x
  assign block_x = {block[2], block[0]};
  assign block_y = {block[3], block[1]};
  assign next_block = block + 1'b1;
  assign fetch_y = (step == STEP_WRITE) ? {next_block[3], next_block[1]} : block_y;

  // The next block's source is read while the last one is written back
  assign fetch_step  = running && ((step == STEP_FETCH) ||
                                   ((step == STEP_WRITE) && (block != LAST_BLOCK)));
  assign fetch_now = fetch_step && (rows_ready >= ROW_COUNT_W'({fetch_y, 2'b00} + 3'd4));
  assign issue = running && (step >= STEP_FIRST_MODE) && (step <= STEP_LAST_MODE);
  assign issue_mode = MODE4_W'(step - STEP_FIRST_MODE);

  assign store_read = fetch_now;
  assign store_band = fetch_y;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      running  <= 1'b0;
      finished <= 1'b0;
      step     <= STEP_FETCH;
      block    <= '0;
    end else if (start) begin
      running  <= 1'b1;
      finished <= 1'b0;
      step     <= STEP_FETCH;
      block    <= '0;
    end else if (running) begin
      if (step == STEP_WRITE) begin
        block <= block + 1'b1;
        if (block == LAST_BLOCK) begin
          running  <= 1'b0;
          finished <= 1'b1;
          step     <= STEP_FETCH;
        end else begin
          step <= fetch_now ? STEP_EDGE : STEP_FETCH;
        end
      end else if (step == STEP_FETCH) begin
        if (fetch_now) step <= STEP_EDGE;
      end else begin
        step <= step + 1'b1;
      end
    end
  end

  assign busy = running;

  // ---------------------------------------------------------------------------
  // Reconstructed neighbours inside the macroblock
  // ---------------------------------------------------------------------------

  // Bottom rows by block column, right columns by block row, and the sample
  // above-left of the next block in each block row
  logic           [MB_SIZE-1:0][SAMPLE_W-1:0] bottom_row;
  logic           [MB_SIZE-1:0][SAMPLE_W-1:0] right_column;
  logic           [        3:0][SAMPLE_W-1:0] corner;
  logic                                       recon_valid;
  block_samples_t                             recon;

  always_ff @(posedge clk) begin
    if (start) begin
      bottom_row   <= top_luma;
      right_column <= left_luma;
    end else if (recon_valid) begin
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
  logic                         block_top_left;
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
    else block_top_right = INNER_TOP_RIGHT[block];
    if (block_x == '0 && block_y == '0) block_top_left = avail_top && avail_left;
    else if (block_x == '0) block_top_left = avail_left;
    else if (block_y == '0) block_top_left = avail_top;
    else block_top_left = 1'b1;
  end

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

  // predIntra4x4PredMode of clause 8.3.1.1
  logic [MODE4_W-1:0] mode_a_now;
  logic [MODE4_W-1:0] mode_b_now;
  logic [MODE4_W-1:0] predicted_now;

  assign mode_a_now = (block_x != '0) ? modes[{block_y, 2'(block_x-2'd1)}] : left_modes[block_y];
  assign mode_b_now = (block_y != '0) ? modes[{2'(block_y-2'd1), block_x}] : top_modes[block_x];
  assign predicted_now = (!block_left || !block_top) ? MODE4_DC :
      (mode_a_now < mode_b_now) ? mode_a_now : mode_b_now;

  edge_samples_t                 edge_samples;
  edge_samples_t                 filter3;
  filter2_t                      filter2;
  logic           [SAMPLE_W-1:0] dc;
  logic                          usable_top;
  logic                          usable_diagonal;
  logic                          usable_left;
  logic                          usable_all;
  logic           [ MODE4_W-1:0] predicted;
  block_samples_t                source;

  always_ff @(posedge clk) begin
    if (running && (step == STEP_EDGE)) begin
      edge_samples <= edge_now;
      filter3      <= filter3_now;
      filter2      <= filter2_now;
      dc           <= dc_now;
      usable_top   <= block_top;
      // Block 5 of a refresh-column macroblock keeps off the unrefreshed
      // macroblock above and to the right
      usable_diagonal <= block_top && !(unrefreshed && (block_y == '0) && (block_x == 2'd3));
      usable_left  <= block_left;
      usable_all   <= block_top && block_left && block_top_left;
      predicted    <= predicted_now;
      for (int j = 0; j < 4; j++) begin
        for (int i = 0; i < 4; i++) begin
          source[4*j+i] <= store_rows[j][8*(4*int'(block_x)+i)+:SAMPLE_W];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Mode pipeline and choice
  // ---------------------------------------------------------------------------

  logic                       issue_usable;
  logic                       scored_valid;
  logic         [MODE4_W-1:0] scored_mode;
  logic                       scored_usable;
  logic         [ SATD_W-1:0] scored_satd;
  block_coefs_t               scored_coefs;

  // Vertical, diagonal down left and vertical left need the top samples,
  // horizontal and horizontal up the left ones, the other three all three
  always_comb begin
    case (issue_mode)
      4'd0:             issue_usable = usable_top;
      4'd3, 4'd7:       issue_usable = usable_diagonal;
      4'd1, 4'd8:       issue_usable = usable_left;
      4'd2:             issue_usable = 1'b1;
      default:          issue_usable = usable_all;
    endcase
  end

  pav_intra4_mode u_mode (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .in_valid    (issue),
      .in_mode     (issue_mode),
      .in_usable   (issue_usable),
      .edge_samples(edge_samples),
      .filter3     (filter3),
      .filter2     (filter2),
      .dc          (dc),
      .source      (source),
      .out_valid   (scored_valid),
      .out_mode    (scored_mode),
      .out_usable  (scored_usable),
      .out_satd    (scored_satd),
      .out_coefs   (scored_coefs)
  );

  logic         [LAMBDA4_W-1:0] lambda;
  logic         [     J4_W-1:0] scored_cost;
  logic                         scored_better;
  logic                         best_found;
  logic         [     J4_W-1:0] best_cost;
  logic         [  MODE4_W-1:0] best_mode;
  block_coefs_t                 best_coefs;

  always_ff @(posedge clk) begin
    if (start) lambda <= lambda4(qp);
  end

  // J4 = 16 SATD + lambda (1 bit for predMode, else 4)
  assign scored_cost = J4_W'({scored_satd, 4'b0}) +
      ((scored_mode == predicted) ? J4_W'(lambda) : J4_W'({lambda, 2'b00}));

  // Modes arrive in ascending order, so a strictly lower cost keeps the lowest
  // mode number on equal cost.
  assign scored_better = scored_valid && scored_usable && (!best_found || (scored_cost < best_cost));

  always_ff @(posedge clk) begin
    if (!rst_n || flush || (running && (step == STEP_EDGE))) begin
      best_found <= 1'b0;
    end else if (scored_better) begin
      best_found <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (scored_better) begin
      best_cost  <= scored_cost;
      best_mode  <= scored_mode;
      best_coefs <= scored_coefs;
    end
  end

  // ---------------------------------------------------------------------------
  // Reconstruction of the chosen mode
  // ---------------------------------------------------------------------------

  logic          quant_step;

  // The search keeps no levels, only the reconstruction
  /* verilator lint_off UNUSEDSIGNAL */
  logic          levels_unused_valid;
  block_levels_t levels_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign quant_step = running && (step == STEP_QUANT);

  pav_intra4_recon u_recon (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .setup        (start),
      .qp           (qp),
      .clip_levels  (clip_levels),
      .in_valid     (quant_step),
      .in_coefs     (best_coefs),
      .in_prediction(predict4(best_mode, edge_samples, filter3, filter2, dc)),
      .levels_valid (levels_unused_valid),
      .levels       (levels_unused),
      .out_valid    (recon_valid),
      .out_samples  (recon)
  );

  // ---------------------------------------------------------------------------
  // Modes and J_I4
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (start) begin
      modes <= '{default: MODE4_DC};
      cost  <= '0;
    end else if (quant_step) begin
      modes[4*int'(block_y)+int'(block_x)] <= best_mode;
      cost                     <= cost + COST_W'(best_cost);
    end
  end

endmodule
