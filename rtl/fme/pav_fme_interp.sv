// -----------------------------------------------------------------------------
// pav_fme_interp.sv
// Bilinear candidates from transformed residues, SATD sums
// -----------------------------------------------------------------------------

module pav_fme_interp
  import pav_pkg::*;
  import pav_fme_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      clear,
    input  logic                                      group_valid,
    input  logic  [PART_INDEX_W-1:0]                  group_part,
    input  logic                                      group_first,
    input  logic                                      group_last,
    input  coef_t [   POSITIONS-1:0][      GROUP-1:0] group_coefs,
    output logic                                      sums_valid,
    output logic                                      busy,
    output logic  [PART_INDEX_W-1:0]                  sums_part,
    output logic  [  CANDIDATES-1:0][PART_SATD_W-1:0] sums
);

  typedef struct packed {
    logic [PART_INDEX_W-1:0] part;
    logic                    first;
    logic                    last;
  } tag_t;

  // ---------------------------------------------------------------------------
  // Horizontal weights, per row of positions
  // ---------------------------------------------------------------------------

  logic half_valid;
  tag_t half_tag;
  half_t [SIDE-1:0][OFFSETS-1:0][GROUP-1:0] half;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      half_valid <= 1'b0;
    end else begin
      half_valid <= group_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (group_valid) begin
      half_tag <= '{part: group_part, first: group_first, last: group_last};
      for (int vertical = 0; vertical < SIDE; vertical++) begin
        for (int offset = 0; offset < OFFSETS; offset++) begin
          for (int coef = 0; coef < GROUP; coef++) begin
            half[vertical][offset][coef] <= weigh_half(
                group_coefs[SIDE*vertical][coef],
                group_coefs[SIDE*vertical+1][coef],
                group_coefs[SIDE*vertical+2][coef],
                unsigned'(OFFSET_W'(offset))
            );
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Vertical weights, magnitudes and the sum of a group
  // ---------------------------------------------------------------------------

  logic full_valid;
  tag_t full_tag;
  logic [CANDIDATES-1:0][GROUP_SATD_W-1:0] group_satd;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      full_valid <= 1'b0;
    end else begin
      full_valid <= half_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (half_valid) begin
      full_tag <= half_tag;
      for (int row = 0; row < OFFSETS; row++) begin
        for (int offset = 0; offset < OFFSETS; offset++) begin
          logic [GROUP_SATD_W-1:0] total;
          total = '0;
          for (int coef = 0; coef < GROUP; coef++) begin
            full_t value;
            value = weigh_full(
              half[0][offset][coef],
              half[1][offset][coef],
              half[2][offset][coef],
              unsigned'(OFFSET_W'(row))
            );
            total = total + GROUP_SATD_W'($unsigned(value[FULL_W-1] ? -value : value));
          end
          group_satd[OFFSETS*row+offset] <= total;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sums over the partition
  // ---------------------------------------------------------------------------

  logic [CANDIDATES-1:0][PART_SATD_W-1:0] totals;

  always_ff @(posedge clk) begin
    if (full_valid) begin
      for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
        totals[candidate] <= (full_tag.first ? '0 : totals[candidate]) +
            PART_SATD_W'(group_satd[candidate]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      sums_valid <= 1'b0;
    end else begin
      sums_valid <= full_valid && full_tag.last;
    end
  end

  assign busy = half_valid || full_valid || sums_valid;

  // The sums stay until the next partition ends, sixteen cycles at the least
  always_ff @(posedge clk) begin
    if (full_valid && full_tag.last) begin
      sums_part <= full_tag.part;
      for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
        sums[candidate] <= totals[candidate] + PART_SATD_W'(group_satd[candidate]);
      end
    end
  end

endmodule
