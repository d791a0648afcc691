// -----------------------------------------------------------------------------
// pav_fme_select.sv
// Candidate costs and the best vector of each partition
// -----------------------------------------------------------------------------

module pav_fme_select
  import pav_pkg::*;
  import pav_fme_pkg::*;
#(
    parameter int SEARCH_RANGE_X = 64
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     clear,
    input  mv_t  [  PARTITIONS-1:0]                  vectors,
    input  mv_t                                      predictor,
    input  logic [    LAMBDA_W-1:0]                  lambda,
    input  logic                                     sums_valid,
    input  logic [PART_INDEX_W-1:0]                  sums_part,
    input  logic [  CANDIDATES-1:0][PART_SATD_W-1:0] sums,
    output logic                                     best_valid,
    output logic                                     busy,
    output logic [PART_INDEX_W-1:0]                  best_part,
    output mv_t                                      best_vector,
    output logic [      COST_W-1:0]                  best_cost
);

  localparam int LIMIT_X = 4 * SEARCH_RANGE_X;
  localparam int LIMIT_Y = 4 * 32;

  typedef logic signed [DIFF_W-1:0] diff_t;

  function automatic logic [DIFF_W-1:0] magnitude(input diff_t value);
    return value[DIFF_W-1] ? $unsigned(-value) : $unsigned(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Rows of candidates, one per cycle
  // ---------------------------------------------------------------------------

  logic row_active;
  logic [OFFSET_W-1:0] row;
  logic [PART_INDEX_W-1:0] part;
  mv_t centre;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      row_active <= 1'b0;
      row        <= '0;
    end else if (sums_valid) begin
      row_active <= 1'b1;
      row        <= '0;
    end else if (row_active) begin
      row_active <= (row != unsigned'(OFFSET_W'(OFFSETS - 1)));
      row        <= row + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sums_valid) begin
      part   <= sums_part;
      centre <= part_vector(vectors, sums_part);
    end
  end

  // ---------------------------------------------------------------------------
  // Vector bits and range
  // ---------------------------------------------------------------------------

  logic bits_valid;
  logic bits_last;
  logic [OFFSET_W-1:0] bits_row;
  logic [PART_INDEX_W-1:0] bits_part;
  logic [OFFSETS-1:0] bits_in_range;
  logic [OFFSETS-1:0][VECTOR_BITS_W-1:0] bits;
  logic [OFFSETS-1:0][PART_SATD_W-1:0] bits_satd;
  diff_t candidate_y;
  diff_t length_y_diff;
  logic [VECTOR_BITS_W-2:0] length_y;
  logic in_range_y;

  // Sums of the current row, by comparison so that no index passes the end
  logic [OFFSETS-1:0][PART_SATD_W-1:0] row_sums;

  always_comb begin
    row_sums = '0;
    for (int line = 0; line < OFFSETS; line++) begin
      if (row == unsigned'(OFFSET_W'(line))) row_sums = sums[OFFSETS*line+:OFFSETS];
    end
  end

  assign candidate_y = DIFF_W'(centre.y) + signed'(DIFF_W'(row)) - DIFF_W'(REACH);
  assign length_y_diff = candidate_y - DIFF_W'(predictor.y);
  assign length_y = se_len(magnitude(length_y_diff));
  assign in_range_y = (candidate_y <= DIFF_W'(LIMIT_Y)) && (candidate_y >= -DIFF_W'(LIMIT_Y));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      bits_valid <= 1'b0;
    end else begin
      bits_valid <= row_active;
    end
  end

  always_ff @(posedge clk) begin
    if (row_active) begin
      bits_row  <= row;
      bits_part <= part;
      bits_last <= (row == unsigned'(OFFSET_W'(OFFSETS - 1)));
      for (int offset = 0; offset < OFFSETS; offset++) begin
        diff_t candidate_x;
        candidate_x = DIFF_W'(centre.x) + DIFF_W'(offset) - DIFF_W'(REACH);
        bits[offset] <= VECTOR_BITS_W'(length_y) + VECTOR_BITS_W'(se_len(
            magnitude(candidate_x - DIFF_W'(predictor.x))
        ));
        bits_in_range[offset] <= in_range_y && (candidate_x <= DIFF_W'(LIMIT_X)) &&
            (candidate_x >= -DIFF_W'(LIMIT_X));
        bits_satd[offset] <= row_sums[offset];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate costs
  // ---------------------------------------------------------------------------

  logic cost_valid;
  logic cost_last;
  logic [OFFSET_W-1:0] cost_row;
  logic [PART_INDEX_W-1:0] cost_part;
  logic [OFFSETS-1:0] cost_in_range;
  logic [OFFSETS-1:0][COST_W-1:0] costs;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cost_valid <= 1'b0;
    end else begin
      cost_valid <= bits_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (bits_valid) begin
      cost_row      <= bits_row;
      cost_part     <= bits_part;
      cost_last     <= bits_last;
      cost_in_range <= bits_in_range;
      for (int offset = 0; offset < OFFSETS; offset++) begin
        costs[offset] <= COST_W'(bits_satd[offset]) +
            COST_W'(VECTOR_COST_W'(lambda) * VECTOR_COST_W'(bits[offset]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lowest cost of a row, the first one on equal cost
  // ---------------------------------------------------------------------------

  logic row_best_valid;
  logic row_best_found;
  logic row_best_last;
  logic [OFFSET_W-1:0] row_best_row;
  logic [PART_INDEX_W-1:0] row_best_part;
  logic [OFFSET_W-1:0] row_best_offset;
  logic [COST_W-1:0] row_best_cost;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      row_best_valid <= 1'b0;
    end else begin
      row_best_valid <= cost_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cost_valid) begin
      logic row_found;
      logic [OFFSET_W-1:0] offset_best;
      logic [COST_W-1:0] cost_best;
      row_found   = 1'b0;
      offset_best = '0;
      cost_best   = '0;
      for (int offset = 0; offset < OFFSETS; offset++) begin
        if (cost_in_range[offset] && (!row_found || (costs[offset] < cost_best))) begin
          row_found   = 1'b1;
          offset_best = unsigned'(OFFSET_W'(offset));
          cost_best   = costs[offset];
        end
      end
      row_best_found  <= row_found;
      row_best_offset <= offset_best;
      row_best_cost   <= cost_best;
      row_best_row    <= cost_row;
      row_best_part   <= cost_part;
      row_best_last   <= cost_last;
    end
  end

  // ---------------------------------------------------------------------------
  // Lowest cost of the partition, earlier rows first
  // ---------------------------------------------------------------------------

  logic found;
  logic [OFFSET_W-1:0] best_row;
  logic [OFFSET_W-1:0] best_offset;
  logic take;

  assign take = row_best_found && (!found || (row_best_cost < best_cost));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      found      <= 1'b0;
      best_valid <= 1'b0;
    end else begin
      best_valid <= row_best_valid && row_best_last;
      if (row_best_valid) begin
        found <= !row_best_last && (found || row_best_found);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_best_valid && take) begin
      best_cost   <= row_best_cost;
      best_row    <= row_best_row;
      best_offset <= row_best_offset;
    end
    if (row_best_valid) begin
      best_part <= row_best_part;
    end
  end

  assign busy = row_active || bits_valid || cost_valid || row_best_valid || best_valid;

  assign best_vector.x = centre.x + signed'(MV_W'(best_offset)) - MV_W'(REACH);
  assign best_vector.y = centre.y + signed'(MV_W'(best_row)) - MV_W'(REACH);

endmodule
