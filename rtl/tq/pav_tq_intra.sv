// -----------------------------------------------------------------------------
// pav_tq_intra.sv
// Intra neighbours, line buffer and block predictors
// -----------------------------------------------------------------------------

module pav_tq_intra
  import pav_tq_pkg::*;
#(
    parameter int MAX_WIDTH = 1920
) (
    input logic clk,
    input logic line_clk,
    input logic rst_n,
    input logic abort,
    input logic frame_start,

    // Readers in other units
    pav_line_rd_if.buffer line,

    // Macroblock
    input logic                   [pav_pkg::MB_X_W-1:0] mb_x,
    input logic                                         last_in_row,
    input logic                                         avail_top,
    input logic                                         avail_left,
    input pav_pkg::intra16_mode_e                       intra16_mode,
    input pav_pkg::chroma_mode_e                        chroma_mode,

    // Top neighbours and line buffer writes
    input  logic own_line_req,
    input  logic own_line_right,
    output logic own_line_resp_valid,
    input  logic line_write,
    input  logic finish_step,

    // Reconstruction rows as they leave the unit
    input logic                               out_row_valid,
    input logic [pav_pkg::MB_ROW_INDEX_W-1:0] out_row,
    input logic [         pav_pkg::ROW_W-1:0] out_row_data,

    // Predictor setup and blocks
    input  logic                      setup_request,
    output logic                      setup_done,
    input  logic                      gen_active,
    input  logic       [         4:0] gen_count,
    output logic                      block_valid,
    output component_e                block_comp,
    output logic       [         1:0] block_x,
    output logic       [         1:0] block_y,
    output logic       [SAMPLE_W-1:0] block_pred   [BLOCK_SIZE],

    // Luma neighbours of the intra 4x4 loop
    output logic [SAMPLE_W-1:0] loop_top      [16],
    output logic [SAMPLE_W-1:0] loop_top_right[ 4],
    output logic [SAMPLE_W-1:0] loop_top_left,
    output logic [SAMPLE_W-1:0] loop_left     [16]
);

  localparam int ROW_W = pav_pkg::ROW_W;
  localparam int ROW_INDEX_W = pav_pkg::MB_ROW_INDEX_W;
  localparam int MB_ROWS = pav_pkg::MB_ROWS;
  localparam int PRED_BLOCKS = 24;
  localparam int LUMA_BLOCKS = 16;

  // ---------------------------------------------------------------------------
  // Neighbours
  // ---------------------------------------------------------------------------
  logic [   ROW_W-1:0] line_luma;
  logic [   ROW_W-1:0] line_chroma;
  logic [         7:0] line_luma_corner;
  logic [        15:0] line_chroma_corner;
  logic [SAMPLE_W-1:0] top_luma           [16];
  logic [SAMPLE_W-1:0] top_right_luma     [ 4];
  logic                right_read;
  logic [SAMPLE_W-1:0] top_cb             [ 8];
  logic [SAMPLE_W-1:0] top_cr             [ 8];
  logic [SAMPLE_W-1:0] corner_luma;
  logic [SAMPLE_W-1:0] corner_cb;
  logic [SAMPLE_W-1:0] corner_cr;
  logic [SAMPLE_W-1:0] left_luma          [16];
  logic [SAMPLE_W-1:0] left_cb            [ 8];
  logic [SAMPLE_W-1:0] left_cr            [ 8];
  logic [SAMPLE_W-1:0] right_luma         [16];
  logic [SAMPLE_W-1:0] right_cb           [ 8];
  logic [SAMPLE_W-1:0] right_cr           [ 8];
  logic [   ROW_W-1:0] bottom_luma;
  logic [   ROW_W-1:0] bottom_chroma;
  logic [   ROW_W-1:0] pending_luma;
  logic [   ROW_W-1:0] pending_chroma;
  logic                pending_valid;

  // The second read of an intra 4x4 macroblock returns the top-right samples
  always_ff @(posedge clk) begin
    if (own_line_req) begin
      right_read <= own_line_right;
    end
  end

  always_ff @(posedge clk) begin
    if (own_line_resp_valid && right_read) begin
      for (int k = 0; k < 4; k++) begin
        top_right_luma[k] <= line_luma[8*k+:8];
      end
    end else if (own_line_resp_valid) begin
      for (int k = 0; k < 16; k++) begin
        top_luma[k] <= line_luma[8*k+:8];
      end
      for (int k = 0; k < 8; k++) begin
        top_cb[k] <= line_chroma[16*k+:8];
        top_cr[k] <= line_chroma[16*k+8+:8];
      end
      corner_luma <= line_luma_corner;
      corner_cb   <= line_chroma_corner[7:0];
      corner_cr   <= line_chroma_corner[15:8];
    end
  end

  // Right column and bottom row of the reconstruction as it is written
  always_ff @(posedge clk) begin
    if (out_row_valid) begin
      if (out_row < unsigned'(ROW_INDEX_W'(16))) begin
        right_luma[out_row[3:0]] <= out_row_data[ROW_W-1-:8];
      end else begin
        right_cb[out_row[2:0]] <= out_row_data[ROW_W-9-:8];
        right_cr[out_row[2:0]] <= out_row_data[ROW_W-1-:8];
      end
      if (out_row == unsigned'(ROW_INDEX_W'(15))) begin
        bottom_luma <= out_row_data;
      end
      if (out_row == unsigned'(ROW_INDEX_W'(MB_ROWS - 1))) begin
        bottom_chroma <= out_row_data;
      end
    end
    if (line_write && finish_step) begin
      left_luma      <= right_luma;
      left_cb        <= right_cb;
      left_cr        <= right_cr;
      pending_luma   <= bottom_luma;
      pending_chroma <= bottom_chroma;
    end
  end

  // Line buffer writes, one macroblock late: the left neighbour's row in the
  // first cycle of ST_LINE_WRITE and, at the end of a row, this one's in the
  // second.
  logic                       line_wr_valid;
  logic [pav_pkg::MB_X_W-1:0] line_wr_mb_x;
  logic [          ROW_W-1:0] line_wr_luma;
  logic [          ROW_W-1:0] line_wr_chroma;

  always_comb begin
    line_wr_valid  = 1'b0;
    line_wr_mb_x   = mb_x;
    line_wr_luma   = bottom_luma;
    line_wr_chroma = bottom_chroma;
    if (line_write) begin
      if (!finish_step) begin
        line_wr_valid  = pending_valid;
        line_wr_mb_x   = mb_x - 1'b1;
        line_wr_luma   = pending_luma;
        line_wr_chroma = pending_chroma;
      end else begin
        line_wr_valid = last_in_row;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort || frame_start) begin
      pending_valid <= 1'b0;
    end else if (line_write && finish_step) begin
      pending_valid <= !last_in_row;
    end
  end

  pav_tq_line #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_line (
      .clk                 (line_clk),
      .rst_n               (rst_n),
      .line                (line),
      .own_req_valid       (own_line_req),
      .own_req_mb_x        (own_line_right ? mb_x + 1'b1 : mb_x),
      .own_resp_valid      (own_line_resp_valid),
      .resp_luma           (line_luma),
      .resp_chroma         (line_chroma),
      .resp_luma_top_left  (line_luma_corner),
      .resp_chroma_top_left(line_chroma_corner),
      .wr_valid            (line_wr_valid),
      .wr_mb_x             (line_wr_mb_x),
      .wr_luma             (line_wr_luma),
      .wr_chroma           (line_wr_chroma)
  );

  // ---------------------------------------------------------------------------
  // Intra predictors
  // ---------------------------------------------------------------------------
  logic                      pred_req_valid;
  component_e                pred_req_comp;
  logic       [         1:0] pred_req_x;
  logic       [         1:0] pred_req_y;
  logic       [         1:0] pred_out_valid;
  component_e                pred_out_comp  [         2];
  logic       [         1:0] pred_out_x     [         2];
  logic       [         1:0] pred_out_y     [         2];
  logic       [SAMPLE_W-1:0] pred_luma      [BLOCK_SIZE];
  logic       [SAMPLE_W-1:0] pred_cb        [BLOCK_SIZE];
  logic       [SAMPLE_W-1:0] pred_cr        [BLOCK_SIZE];
  // The three predictors share one setup latency, so the luma one paces all
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      cb_setup_done;
  logic                      cr_setup_done;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                      setup_started;
  logic                      setup_valid;

  assign setup_valid    = setup_request && !setup_started;
  assign pred_req_valid = gen_active && (gen_count < unsigned'(5'(PRED_BLOCKS)));

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      setup_started <= 1'b0;
    end else begin
      setup_started <= setup_request;
    end
  end

  always_comb begin
    if (gen_count < unsigned'(5'(LUMA_BLOCKS))) begin
      pred_req_comp = COMP_LUMA;
      pred_req_x    = gen_count[1:0];
      pred_req_y    = gen_count[3:2];
    end else begin
      pred_req_comp = gen_count[2] ? COMP_CR : COMP_CB;
      pred_req_x    = {1'b0, gen_count[0]};
      pred_req_y    = {1'b0, gen_count[1]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      pred_out_valid <= '0;
    end else begin
      pred_out_valid <= {pred_out_valid[0], pred_req_valid};
    end
  end

  always_ff @(posedge clk) begin
    pred_out_comp[0] <= pred_req_comp;
    pred_out_x[0]    <= pred_req_x;
    pred_out_y[0]    <= pred_req_y;
    pred_out_comp[1] <= pred_out_comp[0];
    pred_out_x[1]    <= pred_out_x[0];
    pred_out_y[1]    <= pred_out_y[0];
  end

  pav_tq_pred_luma u_pred_luma (
      .clk             (clk),
      .rst_n           (rst_n),
      .setup_valid     (setup_valid),
      .setup_mode      (intra16_mode),
      .setup_avail_top (avail_top),
      .setup_avail_left(avail_left),
      .setup_top       (top_luma),
      .setup_left      (left_luma),
      .setup_top_left  (corner_luma),
      .setup_done      (setup_done),
      .block_valid     (pred_req_valid && (pred_req_comp == COMP_LUMA)),
      .block_x         (pred_req_x),
      .block_y         (pred_req_y),
      .block_pred      (pred_luma)
  );

  pav_tq_pred_chroma u_pred_cb (
      .clk             (clk),
      .rst_n           (rst_n),
      .setup_valid     (setup_valid),
      .setup_mode      (chroma_mode),
      .setup_avail_top (avail_top),
      .setup_avail_left(avail_left),
      .setup_top       (top_cb),
      .setup_left      (left_cb),
      .setup_top_left  (corner_cb),
      .setup_done      (cb_setup_done),
      .block_valid     (pred_req_valid && (pred_req_comp == COMP_CB)),
      .block_x         (pred_req_x[0]),
      .block_y         (pred_req_y[0]),
      .block_pred      (pred_cb)
  );

  pav_tq_pred_chroma u_pred_cr (
      .clk             (clk),
      .rst_n           (rst_n),
      .setup_valid     (setup_valid),
      .setup_mode      (chroma_mode),
      .setup_avail_top (avail_top),
      .setup_avail_left(avail_left),
      .setup_top       (top_cr),
      .setup_left      (left_cr),
      .setup_top_left  (corner_cr),
      .setup_done      (cr_setup_done),
      .block_valid     (pred_req_valid && (pred_req_comp == COMP_CR)),
      .block_x         (pred_req_x[0]),
      .block_y         (pred_req_y[0]),
      .block_pred      (pred_cr)
  );

  always_comb begin
    case (pred_out_comp[1])
      COMP_CB: block_pred = pred_cb;
      COMP_CR: block_pred = pred_cr;
      default: block_pred = pred_luma;
    endcase
  end

  assign loop_top       = top_luma;
  assign loop_top_right = top_right_luma;
  assign loop_top_left  = corner_luma;
  assign loop_left      = left_luma;

  assign block_valid    = pred_out_valid[1];
  assign block_comp     = pred_out_comp[1];
  assign block_x        = pred_out_x[1];
  assign block_y        = pred_out_y[1];

endmodule
