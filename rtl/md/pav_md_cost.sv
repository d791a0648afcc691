// -----------------------------------------------------------------------------
// pav_md_cost.sv
// Lambda-weighted type costs and their minimum
// -----------------------------------------------------------------------------

module pav_md_cost
  import pav_pkg::*;
  import pav_md_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              abort_frame,
    input  logic                              start,
    input  logic                              p_picture,
    input  logic [      QP_W-1:0]             qp,
    input  logic [PART_TYPES-1:0][COST_W-1:0] type_costs,
    input  logic [    COST_W-1:0]             intra16_cost,
    input  logic [    COST_W-1:0]             intra4_cost,
    output logic                              done,
    output logic                              busy,
    output logic                              intra_wins,
    output logic                              intra4_wins,
    output logic [           1:0]             best_inter
);

  localparam int STAGES = 5;

  // Candidates in order: P_L0_16x16, 16x8, 8x16, P_8x8, I_16x16, then I_NxN.
  // The earlier candidate wins on equal cost at every comparison.
  logic [STAGES-1:0] step;
  logic [WEIGHTED_LAMBDA_W-1:0] lambda_1;
  logic [WEIGHTED_LAMBDA_W-1:0] lambda_3;
  logic [WEIGHTED_LAMBDA_W-1:0] lambda_5;
  logic [WEIGHTED_LAMBDA_W-1:0] lambda_7;
  logic [DECISION_COST_W-1:0] type_cost[MB_TYPES_INTER];
  logic [DECISION_COST_W-1:0] intra16_total;
  logic [DECISION_COST_W-1:0] intra4_total;
  logic [DECISION_COST_W-1:0] intra_cost;
  logic [DECISION_COST_W-1:0] pair_cost[2];
  logic [1:0] pair_best[2];
  logic [DECISION_COST_W-1:0] inter_cost;
  logic [1:0] inter_best;

  always_ff @(posedge clk) begin
    if (!rst_n || abort_frame) begin
      step <= '0;
      done <= 1'b0;
    end else begin
      step <= {step[STAGES-2:0], start};
      done <= step[STAGES-1];
    end
  end

  // Lambda multiples
  always_ff @(posedge clk) begin
    if (step[0]) begin
      lambda_1 <= WEIGHTED_LAMBDA_W'(lambda_satd(qp));
      lambda_3 <= (WEIGHTED_LAMBDA_W'(lambda_satd(qp)) << 1) + WEIGHTED_LAMBDA_W'(lambda_satd(qp));
      lambda_5 <= (WEIGHTED_LAMBDA_W'(lambda_satd(qp)) << 2) + WEIGHTED_LAMBDA_W'(lambda_satd(qp));
      lambda_7 <= (WEIGHTED_LAMBDA_W'(lambda_satd(qp)) << 3) - WEIGHTED_LAMBDA_W'(lambda_satd(qp));
    end
  end

  // Type costs
  always_ff @(posedge clk) begin
    if (step[1]) begin
      type_cost[0] <= DECISION_COST_W'(type_costs[0]) + DECISION_COST_W'(lambda_1);
      type_cost[1] <= DECISION_COST_W'(type_costs[1]) + DECISION_COST_W'(lambda_3);
      type_cost[2] <= DECISION_COST_W'(type_costs[2]) + DECISION_COST_W'(lambda_3);
      type_cost[3] <= DECISION_COST_W'(type_costs[3]) + DECISION_COST_W'(lambda_7);
      intra16_total <= (DECISION_COST_W'(intra16_cost) << 4) +
          DECISION_COST_W'(p_picture ? lambda_7 : lambda_5);
      intra4_total <= DECISION_COST_W'(intra4_cost) +
          DECISION_COST_W'(p_picture ? lambda_5 : lambda_1);
    end
  end

  // Minimum in three compare stages
  always_ff @(posedge clk) begin
    if (step[2]) begin
      pair_best[0] <= (type_cost[1] < type_cost[0]) ? 2'd1 : 2'd0;
      pair_cost[0] <= (type_cost[1] < type_cost[0]) ? type_cost[1] : type_cost[0];
      pair_best[1] <= (type_cost[3] < type_cost[2]) ? 2'd3 : 2'd2;
      pair_cost[1] <= (type_cost[3] < type_cost[2]) ? type_cost[3] : type_cost[2];
      intra4_wins  <= intra4_total < intra16_total;
      intra_cost   <= (intra4_total < intra16_total) ? intra4_total : intra16_total;
    end
    if (step[3]) begin
      inter_best <= (pair_cost[1] < pair_cost[0]) ? pair_best[1] : pair_best[0];
      inter_cost <= (pair_cost[1] < pair_cost[0]) ? pair_cost[1] : pair_cost[0];
    end
    if (step[4]) begin
      intra_wins <= intra_cost < inter_cost;
      best_inter <= inter_best;
    end
  end

  assign busy = (step != '0) || done;

endmodule
