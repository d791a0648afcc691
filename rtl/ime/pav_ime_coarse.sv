// -----------------------------------------------------------------------------
// pav_ime_coarse.sv
// Decimated coarse search over the full range
// -----------------------------------------------------------------------------

module pav_ime_coarse
  import pav_pkg::*;
  import pav_ime_pkg::*;
#(
    parameter int SEARCH_RANGE_X = 64
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               mb_start,
    input  logic                               source_load,
    input  logic                [   ROW_W-1:0] source_row,
    input  logic                               prepare,
    input  mv_t                                predictor,
    input  logic                [LAMBDA_W-1:0] lambda,
    input  logic                               restricted,
    input  int_mv_t                            limit_x,
    input  logic                               start,
    input  logic                [  MB_X_W-1:0] mb_x,
    input  logic                [  MB_Y_W-1:0] mb_y,
    input  logic                               stop,
    input  logic                               drop,
           pav_dec_rd_if.reader                dec,
    output logic                               busy,
    output logic                               done,
    output int_mv_t                            best_x,
    output int_mv_t                            best_y
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int REACH_X = SEARCH_RANGE_X / 4;
  localparam int REACH_Y = RANGE_Y / 4;
  localparam int COLUMNS = 2 * REACH_X + 1;
  localparam int ROW_SAMPLES = COLUMNS + DEC_BLOCK - 1;
  localparam int SEGMENTS = (ROW_SAMPLES + DEC_READ_BYTES - 1) / DEC_READ_BYTES;
  localparam int WINDOW_ROWS = COARSE_ROWS + DEC_BLOCK - 1;
  // At the smaller range two source rows go into each step, which keeps the
  // rate at eight or more candidates per cycle
  localparam int ROWS_PER_STEP = (COLUMNS <= 17) ? 2 : 1;
  localparam int STEPS_PER_ROW = DEC_BLOCK / ROWS_PER_STEP;
  localparam int STEPS = COARSE_ROWS * STEPS_PER_ROW;
  // Rows held ahead of the steps. Four would hold the rows of one step, and
  // the rest cover the decimated port latency under bank contention.
  localparam int SLOTS = 2 * DEC_BLOCK;
  localparam int SLOT_W = $clog2(SLOTS);

  localparam int ROW_INDEX_W = $clog2(WINDOW_ROWS + 1);
  localparam int SEG_INDEX_W = (SEGMENTS > 1) ? $clog2(SEGMENTS) : 1;
  localparam int STEP_W = $clog2(STEPS + 1);
  localparam int COLUMN_W = $clog2(COLUMNS + 1);
  localparam int VROW_W = $clog2(COARSE_ROWS + 1);
  localparam int OUTSTANDING_W = 6;

  localparam int DEC_SUM_W = 11;  // up to eight absolute differences
  localparam int DEC_SAD_W = 12;  // sixteen absolute differences
  localparam int GROUP_SUM_W = 12;  // sixteen source samples

  localparam bit [GROUP_SUM_W-1:0] DEC_ROUNDING = GROUP_SUM_W'(unsigned'(8));
  localparam bit [COLUMN_W-1:0] LAST_COLUMN = COLUMN_W'(unsigned'(COLUMNS - 1));
  localparam bit [1:0] LAST_J = 2'(unsigned'(STEPS_PER_ROW - 1));

  localparam int LEVEL1 = (COLUMNS + 1) / 2;
  localparam int LEVEL2 = (LEVEL1 + 1) / 2;
  localparam int LEVEL3 = (LEVEL2 + 1) / 2;
  localparam int LEVEL4 = (LEVEL3 + 1) / 2;

  typedef struct packed {
    logic [IME_COST_W-1:0] cost;
    logic [COLUMN_W-1:0]   index;
  } entry_t;

  // The earlier candidate is on the left and keeps its place on equal cost
  function automatic entry_t pick(input entry_t left, input entry_t right);
    return (right.cost < left.cost) ? right : left;
  endfunction

  // ---------------------------------------------------------------------------
  // Decimated source
  // ---------------------------------------------------------------------------

  logic [    PIXEL_W-1:0] decimated_source[DEC_BLOCK] [DEC_BLOCK];  // [row][column]
  logic [GROUP_SUM_W-1:0] group_sums      [DEC_BLOCK];
  logic [            3:0] source_count;

  always_ff @(posedge clk) begin
    if (!rst_n || mb_start) begin
      source_count <= '0;
    end else if (source_load) begin
      source_count <= source_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (source_load) begin
      for (int column = 0; column < DEC_BLOCK; column++) begin
        logic [GROUP_SUM_W-1:0] row_sum;
        logic [GROUP_SUM_W-1:0] total;
        row_sum = '0;
        for (int sample = 0; sample < DEC_BLOCK; sample ++) begin
          row_sum = row_sum + GROUP_SUM_W'(source_row[(DEC_BLOCK*column+sample)*PIXEL_W+:PIXEL_W]);
        end
        total = ((source_count[1:0] == 2'd0) ? '0 : group_sums[column]) + row_sum;
        group_sums[column] <= total;
        if (source_count[1:0] == 2'd3) begin
          decimated_source[source_count[3:2]][column] <= PIXEL_W'((total + DEC_ROUNDING) >> 4);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Vector cost tables, one entry of each per cycle
  // ---------------------------------------------------------------------------

  logic        [ MV_COST_W-1:0] cost_x          [    COLUMNS];
  logic        [ MV_COST_W-1:0] cost_y          [COARSE_ROWS];
  logic        [  COLUMN_W-1:0] table_index;
  logic                         table_busy;
  logic                         table_ready;
  mv_t                          table_predictor;
  logic        [  LAMBDA_W-1:0] table_lambda;
  logic                         diff_valid;
  logic        [  COLUMN_W-1:0] diff_index;
  logic signed [     MVD_W-1:0] diff_x;
  logic signed [     MVD_W-1:0] diff_y;
  logic                         length_valid;
  logic        [  COLUMN_W-1:0] length_index;
  logic        [BITS_LEN_W-1:0] length_x;
  logic        [BITS_LEN_W-1:0] length_y;

  always_ff @(posedge clk) begin
    if (!rst_n || mb_start) begin
      table_busy   <= 1'b0;
      table_ready  <= 1'b0;
      table_index  <= '0;
      diff_valid   <= 1'b0;
      length_valid <= 1'b0;
    end else begin
      if (prepare) begin
        table_busy  <= 1'b1;
        table_ready <= 1'b0;
        table_index <= '0;
      end else if (table_busy) begin
        table_index <= table_index + 1'b1;
        if (table_index == LAST_COLUMN) table_busy <= 1'b0;
      end
      diff_valid   <= table_busy;
      length_valid <= diff_valid;
      if (length_valid && length_index == LAST_COLUMN) table_ready <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (prepare) begin
      table_predictor <= predictor;
      table_lambda    <= lambda;
    end
  end

  // Columns that the column refresh leaves out
  logic [COLUMNS-1:0] column_blocked;

  always_ff @(posedge clk) begin
    if (prepare) begin
      for (int column = 0; column < COLUMNS; column++) begin
        column_blocked[column] <= restricted && (DEC_BLOCK * (column - REACH_X) > int'(limit_x));
      end
    end
  end

  // Difference, code length and cost each take a cycle
  always_ff @(posedge clk) begin
    if (table_busy) begin
      diff_x     <= MVD_W'(16 * (int'(table_index) - REACH_X) - int'(table_predictor.x));
      diff_y     <= MVD_W'(16 * (int'(table_index) - REACH_Y) - int'(table_predictor.y));
      diff_index <= table_index;
    end
    if (diff_valid) begin
      length_x     <= se_length(diff_x);
      length_y     <= se_length(diff_y);
      length_index <= diff_index;
    end
    if (length_valid) begin
      cost_x[length_index] <= MV_COST_W'(table_lambda) * MV_COST_W'(length_x);
      if (int'(length_index) < COARSE_ROWS) begin
        cost_y[int'(length_index)] <= MV_COST_W'(table_lambda) * MV_COST_W'(length_y);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window reads
  // ---------------------------------------------------------------------------

  logic                            running;
  logic        [  ROW_INDEX_W-1:0] request_row;
  logic        [  SEG_INDEX_W-1:0] request_segment;
  logic        [  ROW_INDEX_W-1:0] response_row;
  logic        [  SEG_INDEX_W-1:0] response_segment;
  logic        [  ROW_INDEX_W-1:0] rows_complete;
  logic        [       STEP_W-1:0] steps_done;
  logic        [OUTSTANDING_W-1:0] outstanding;
  logic signed [  WIN_COORD_W-1:0] base_x;
  logic signed [  WIN_COORD_W-1:0] base_y;
  logic                            request_fire;
  logic                            request_allowed;

  // Row w reuses the slot of row w - SLOTS, whose last use is step (w - SLOTS, 0)
  assign request_allowed = running && (int'(request_row) < WINDOW_ROWS) &&
      (STEPS_PER_ROW * int'(request_row) <= int'(steps_done) + SLOTS * STEPS_PER_ROW - 1);
  assign dec.req_valid = request_allowed;
  assign dec.req_x = base_x + WIN_COORD_W'(DEC_READ_BYTES * int'(request_segment));
  assign dec.req_y = base_y + signed'(WIN_COORD_W'(request_row));
  assign request_fire = dec.req_valid && dec.req_ready;

  always_ff @(posedge clk) begin
    if (start) begin
      base_x <= WIN_COORD_W'(DEC_BLOCK * int'(mb_x) - REACH_X);
      base_y <= WIN_COORD_W'(DEC_BLOCK * int'(mb_y) - REACH_Y);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_row      <= '0;
      request_segment  <= '0;
      response_row     <= '0;
      response_segment <= '0;
      rows_complete    <= '0;
      outstanding      <= '0;
    end else begin
      if (start) begin
        request_row      <= '0;
        request_segment  <= '0;
        response_row     <= '0;
        response_segment <= '0;
        rows_complete    <= '0;
      end else begin
        if (request_fire) begin
          if (int'(request_segment) == SEGMENTS - 1) begin
            request_segment <= '0;
            request_row     <= request_row + 1'b1;
          end else begin
            request_segment <= request_segment + 1'b1;
          end
        end
        if (dec.resp_valid) begin
          if (int'(response_segment) == SEGMENTS - 1) begin
            response_segment <= '0;
            response_row     <= response_row + 1'b1;
            rows_complete    <= rows_complete + 1'b1;
          end else begin
            response_segment <= response_segment + 1'b1;
          end
        end
      end
      // Reads in flight are lost at an abort
      if (drop) begin
        outstanding <= '0;
      end else begin
        outstanding <= outstanding + OUTSTANDING_W'(request_fire) - OUTSTANDING_W'(dec.resp_valid);
      end
    end
  end

  // Row slots
  logic [SEGMENTS*DEC_READ_W-1:0] row_slots[SLOTS];

  always_ff @(posedge clk) begin
    if (dec.resp_valid && running) begin
      row_slots[response_row[SLOT_W-1:0]][int'(response_segment)*DEC_READ_W+:DEC_READ_W] <= dec.resp_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Steps: decimated source rows against window rows
  // ---------------------------------------------------------------------------

  logic [   VROW_W-1:0] step_v;
  logic [          1:0] step_j;
  logic                 step_fire;
  logic [ROW_INDEX_W:0] step_row;

  assign step_row = (ROW_INDEX_W + 1)'(step_v) +
      (ROW_INDEX_W + 1)'(unsigned'(ROWS_PER_STEP * int'(step_j)));
  assign step_fire = running && table_ready && (int'(step_v) < COARSE_ROWS) &&
      (int'(rows_complete) >= int'(step_row) + ROWS_PER_STEP);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running    <= 1'b0;
      step_v     <= '0;
      step_j     <= '0;
      steps_done <= '0;
    end else if (drop) begin
      running <= 1'b0;
    end else if (start) begin
      running    <= 1'b1;
      step_v     <= '0;
      step_j     <= '0;
      steps_done <= '0;
    end else if (stop) begin
      running <= 1'b0;
    end else if (step_fire) begin
      steps_done <= steps_done + 1'b1;
      step_j     <= step_j + 1'b1;
      if (step_j == LAST_J) begin
        step_j <= '0;
        step_v <= step_v + 1'b1;
      end
      if ((int'(step_v) == COARSE_ROWS - 1) && (step_j == LAST_J)) running <= 1'b0;
    end
  end

  // Stage 1: four or eight absolute differences per candidate
  logic [DEC_SUM_W-1:0] s1_sums  [COLUMNS];
  logic                 s1_valid;
  logic [          1:0] s1_j;
  logic [   VROW_W-1:0] s1_v;

  always_ff @(posedge clk) begin
    if (step_fire) begin
      for (int column = 0; column < COLUMNS; column++) begin
        logic [DEC_SUM_W-1:0] sum;
        sum = '0;
        for (int r = 0; r < ROWS_PER_STEP; r++) begin
          for (int i = 0; i < DEC_BLOCK; i++) begin
            logic [PIXEL_W-1:0] window_sample;
            logic [PIXEL_W-1:0] source_sample;
            logic [ SLOT_W-1:0] slot;
            logic [        1:0] source_index;
            slot          = step_row[SLOT_W-1:0] + SLOT_W'(unsigned'(r));
            source_index  = 2'(unsigned'(ROWS_PER_STEP * int'(step_j) + r));
            window_sample = row_slots[slot][(column+i)*PIXEL_W+:PIXEL_W];
            source_sample = decimated_source[source_index][i];
            sum           = sum + DEC_SUM_W'(absolute_difference(window_sample, source_sample));
          end
        end
        s1_sums[column] <= sum;
      end
      s1_j <= step_j;
      s1_v <= step_v;
    end
  end

  // Stage 2: accumulate the four rows of a candidate
  logic [DEC_SAD_W-1:0] s2_sads  [COLUMNS];
  logic                 s2_valid;
  logic [   VROW_W-1:0] s2_v;

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      for (int column = 0; column < COLUMNS; column++) begin
        s2_sads[column] <= ((s1_j == 2'd0) ? '0 : s2_sads[column]) + DEC_SAD_W'(s1_sums[column]);
      end
      s2_v <= s1_v;
    end
  end

  // Stage 3: costs
  entry_t                 s3_costs  [COLUMNS];
  logic                   s3_valid;
  logic   [   VROW_W-1:0] s3_v;
  logic   [MV_COST_W-1:0] s2_cost_y;

  // Row cost by comparison, so that no index passes the table
  always_comb begin
    s2_cost_y = '0;
    for (int row = 0; row < COARSE_ROWS; row++) begin
      if (s2_v == unsigned'(VROW_W'(row))) s2_cost_y = cost_y[row];
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      for (int column = 0; column < COLUMNS; column++) begin
        s3_costs[column].cost <= (IME_COST_W'({s2_sads[column], 4'b0000}) +
            IME_COST_W'(cost_x[column]) + IME_COST_W'(s2_cost_y)) |
            {IME_COST_W{column_blocked[column]}};
        s3_costs[column].index <= COLUMN_W'(unsigned'(column));
      end
      s3_v <= s2_v;
    end
  end

  // Stage 4: two tree levels
  entry_t              s4_level [LEVEL2];
  logic                s4_valid;
  logic   [VROW_W-1:0] s4_v;

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      entry_t level1[LEVEL1];
      for (int i = 0; i < LEVEL1; i++) begin
        level1[i] = (2 * i + 1 < COLUMNS) ? pick(s3_costs[2*i], s3_costs[2*i+1]) : s3_costs[2*i];
      end
      for (int i = 0; i < LEVEL2; i++) begin
        s4_level[i] <= (2 * i + 1 < LEVEL1) ? pick(level1[2*i], level1[2*i+1]) : level1[2*i];
      end
      s4_v <= s3_v;
    end
  end

  // Stage 5: two tree levels
  entry_t              s5_level [LEVEL4];
  logic                s5_valid;
  logic   [VROW_W-1:0] s5_v;

  always_ff @(posedge clk) begin
    if (s4_valid) begin
      entry_t level3[LEVEL3];
      for (int i = 0; i < LEVEL3; i++) begin
        level3[i] = (2 * i + 1 < LEVEL2) ? pick(s4_level[2*i], s4_level[2*i+1]) : s4_level[2*i];
      end
      for (int i = 0; i < LEVEL4; i++) begin
        s5_level[i] <= (2 * i + 1 < LEVEL3) ? pick(level3[2*i], level3[2*i+1]) : level3[2*i];
      end
      s5_v <= s4_v;
    end
  end

  // Stage 6: row winner
  entry_t              s6_winner;
  logic                s6_valid;
  logic   [VROW_W-1:0] s6_v;

  always_ff @(posedge clk) begin
    if (s5_valid) begin
      entry_t winner;
      winner = s5_level[0];
      for (int i = 1; i < LEVEL4; i++) winner = pick(winner, s5_level[i]);
      s6_winner <= winner;
      s6_v      <= s5_v;
    end
  end

  // Stage 7: against the running best
  logic [IME_COST_W-1:0] best_cost;

  always_ff @(posedge clk) begin
    if (start) begin
      best_cost <= COST_MAX;
      best_x    <= '0;
      best_y    <= '0;
    end else if (s6_valid && (s6_winner.cost < best_cost)) begin
      best_cost <= s6_winner.cost;
      best_x    <= int_mv_t'(DEC_BLOCK * (int'(s6_winner.index) - REACH_X));
      best_y    <= int_mv_t'(DEC_BLOCK * (int'(s6_v) - REACH_Y));
    end
  end

  // ---------------------------------------------------------------------------
  // Valid chain and completion
  // ---------------------------------------------------------------------------

  logic s6_last;

  always_ff @(posedge clk) begin
    if (!rst_n || start || stop) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
      s5_valid <= 1'b0;
      s6_valid <= 1'b0;
      done     <= 1'b0;
    end else begin
      s1_valid <= step_fire;
      s2_valid <= s1_valid && (s1_j == LAST_J);
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
      s5_valid <= s4_valid;
      s6_valid <= s5_valid;
      done     <= s6_valid && s6_last;
    end
  end

  assign s6_last = (int'(s6_v) == COARSE_ROWS - 1);
  assign busy = running || table_busy || diff_valid || length_valid || s1_valid || s2_valid ||
      s3_valid || s4_valid || s5_valid || s6_valid || (outstanding != '0);

endmodule
