// -----------------------------------------------------------------------------
// pav_fme_mon.sv
// Candidate costs of the fractional search, for the testbench
// -----------------------------------------------------------------------------

module pav_fme_mon
  import pav_pkg::*;
  import pav_fme_pkg::*;
(
    input logic                                     clk,
    input logic                                     cost_valid,
    input logic [PART_INDEX_W-1:0]                  cost_part,
    input logic [    OFFSET_W-1:0]                  cost_row,
    input logic [     OFFSETS-1:0]                  cost_in_range,
    input logic [     OFFSETS-1:0][     COST_W-1:0] costs,
    input logic [  CANDIDATES-1:0][PART_SATD_W-1:0] sums
);

  import "DPI-C" function void fme_tb_candidate_row(
    input int part,
    input int row,
    input int satd [7],
    input int cost [7],
    input int valid[7]
  );

  always @(posedge clk) begin
    int satd [OFFSETS];
    int cost [OFFSETS];
    int valid[OFFSETS];
    if (cost_valid) begin
      for (int offset = 0; offset < OFFSETS; offset++) begin
        satd[offset]  = int'(sums[OFFSETS*int'(cost_row)+offset]);
        cost[offset]  = int'(costs[offset]);
        valid[offset] = int'(cost_in_range[offset]);
      end
      fme_tb_candidate_row(int'(cost_part), int'(cost_row), satd, cost, valid);
    end
  end

endmodule

bind pav_fme_select pav_fme_mon u_pav_fme_mon (
    .clk          (clk),
    .cost_valid   (cost_valid),
    .cost_part    (cost_part),
    .cost_row     (cost_row),
    .cost_in_range(cost_in_range),
    .costs        (costs),
    .sums         (sums)
);
