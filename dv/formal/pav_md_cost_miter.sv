// -----------------------------------------------------------------------------
// pav_md_cost_miter.sv
// Mode decision costs against their mutant copy
// -----------------------------------------------------------------------------

// Each copy of the costs drives its own model of the decision sequence, as far
// as the sequence uses them. The sequence starts the costs with a stage start
// in S_IDLE, which also clears cost_ready, sets cost_ready on a cost done,
// leaves S_GATHER only with cost_ready, reads the cost outputs only in
// S_CHOOSE two cycles later, and returns to S_IDLE after any number of cycles
// or on an abort or reset. The free inputs top_ready and finish take the
// place of the neighbour answers and of the later states.
module pav_md_cost_miter
  import pav_pkg::*;
  import pav_md_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              abort_frame,
    input logic                              stage_start,
    input logic                              p_picture,
    input logic [      QP_W-1:0]             qp,
    input logic [PART_TYPES-1:0][COST_W-1:0] type_costs,
    input logic [    COST_W-1:0]             intra16_cost,
    input logic [    COST_W-1:0]             intra4_cost,
    input logic                              top_ready,
    input logic                              finish
);

  localparam int RESET_MIN_CYCLES = 16;
  localparam int ABORT_GAP = 11;

  typedef enum logic [2:0] {
    PHASE_IDLE,
    PHASE_GATHER,
    PHASE_SKIP_VECTOR,
    PHASE_CHOOSE,
    PHASE_LATER
  } phase_e;

  // ---------------------------------------------------------------------------
  // Both copies
  // ---------------------------------------------------------------------------

  phase_e       phase_a;
  phase_e       phase_b;
  logic         ready_a;
  logic         ready_b;
  logic         done_a;
  logic         done_b;
  logic         busy_a;
  logic         busy_b;
  logic         intra_wins_a;
  logic         intra_wins_b;
  logic         intra4_wins_a;
  logic         intra4_wins_b;
  logic   [1:0] best_inter_a;
  logic   [1:0] best_inter_b;

  pav_md_cost u_design (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort_frame (abort_frame),
      .start       (stage_start && (phase_a == PHASE_IDLE)),
      .p_picture   (p_picture),
      .qp          (qp),
      .type_costs  (type_costs),
      .intra16_cost(intra16_cost),
      .intra4_cost (intra4_cost),
      .done        (done_a),
      .busy        (busy_a),
      .intra_wins  (intra_wins_a),
      .intra4_wins (intra4_wins_a),
      .best_inter  (best_inter_a)
  );

  pav_md_cost_mutant u_mutant (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort_frame (abort_frame),
      .start       (stage_start && (phase_b == PHASE_IDLE)),
      .p_picture   (p_picture),
      .qp          (qp),
      .type_costs  (type_costs),
      .intra16_cost(intra16_cost),
      .intra4_cost (intra4_cost),
      .done        (done_b),
      .busy        (busy_b),
      .intra_wins  (intra_wins_b),
      .intra4_wins (intra4_wins_b),
      .best_inter  (best_inter_b)
  );

  // ---------------------------------------------------------------------------
  // Decision sequence of each copy
  // ---------------------------------------------------------------------------

  function automatic phase_e next_phase(input phase_e phase, input logic ready);
    case (phase)
      PHASE_IDLE:        return stage_start ? PHASE_GATHER : PHASE_IDLE;
      PHASE_GATHER:      return (top_ready && ready) ? PHASE_SKIP_VECTOR : PHASE_GATHER;
      PHASE_SKIP_VECTOR: return PHASE_CHOOSE;
      PHASE_CHOOSE:      return PHASE_LATER;
      default:           return finish ? PHASE_IDLE : PHASE_LATER;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || abort_frame) begin
      phase_a <= PHASE_IDLE;
      phase_b <= PHASE_IDLE;
      ready_a <= 1'b0;
      ready_b <= 1'b0;
    end else begin
      phase_a <= next_phase(phase_a, ready_a);
      phase_b <= next_phase(phase_b, ready_b);
      ready_a <= (phase_a == PHASE_IDLE && stage_start) ? 1'b0 : (ready_a || done_a);
      ready_b <= (phase_b == PHASE_IDLE && stage_start) ? 1'b0 : (ready_b || done_b);
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  logic       started = 1'b0;
  logic [4:0] reset_cycles = '0;
  logic [3:0] quiet = '0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (rst_n) begin
      reset_cycles <= '0;
    end else if (reset_cycles != 5'(RESET_MIN_CYCLES)) begin
      reset_cycles <= reset_cycles + 1'b1;
    end
    if (!rst_n) begin
      quiet <= '0;
    end else if (abort_frame) begin
      quiet <= 4'(ABORT_GAP);
    end else if (quiet != '0) begin
      quiet <= quiet - 1'b1;
    end
  end

  // Every register of the costs
  logic same;

  always_comb begin
    same = 1'b1;
    same = same && (u_design.step == u_mutant.step);
    same = same && (u_design.done == u_mutant.done);
    same = same && (u_design.lambda_1 == u_mutant.lambda_1);
    same = same && (u_design.lambda_3 == u_mutant.lambda_3);
    same = same && (u_design.lambda_5 == u_mutant.lambda_5);
    same = same && (u_design.lambda_7 == u_mutant.lambda_7);
    for (int index = 0; index < MB_TYPES_INTER; index++) begin
      same = same && (u_design.type_cost[index] == u_mutant.type_cost[index]);
    end
    same = same && (u_design.intra16_total == u_mutant.intra16_total);
    same = same && (u_design.intra4_total == u_mutant.intra4_total);
    same = same && (u_design.intra_cost == u_mutant.intra_cost);
    for (int index = 0; index < 2; index++) begin
      same = same && (u_design.pair_cost[index] == u_mutant.pair_cost[index]);
      same = same && (u_design.pair_best[index] == u_mutant.pair_best[index]);
    end
    same = same && (u_design.inter_cost == u_mutant.inter_cost);
    same = same && (u_design.inter_best == u_mutant.inter_best);
    same = same && (u_design.intra_wins == u_mutant.intra_wins);
    same = same && (u_design.intra4_wins == u_mutant.intra4_wins);
    same = same && (u_design.best_inter == u_mutant.best_inter);
  end

  // Stage registers of the design's current macroblock, equal in the copy
  logic same_lambdas;
  logic same_sums;
  logic same_pairs;
  logic same_inter;
  logic same_outputs;

  always_comb begin
    same_lambdas = (u_design.lambda_1 == u_mutant.lambda_1) &&
        (u_design.lambda_3 == u_mutant.lambda_3) && (u_design.lambda_5 == u_mutant.lambda_5) &&
        (u_design.lambda_7 == u_mutant.lambda_7);
    same_sums = (u_design.intra16_total == u_mutant.intra16_total) &&
        (u_design.intra4_total == u_mutant.intra4_total);
    for (int index = 0; index < MB_TYPES_INTER; index++) begin
      same_sums = same_sums && (u_design.type_cost[index] == u_mutant.type_cost[index]);
    end
    same_pairs = (u_design.intra_cost == u_mutant.intra_cost) &&
        (u_design.intra4_wins == u_mutant.intra4_wins);
    for (int index = 0; index < 2; index++) begin
      same_pairs = same_pairs && (u_design.pair_cost[index] == u_mutant.pair_cost[index]) &&
          (u_design.pair_best[index] == u_mutant.pair_best[index]);
    end
    same_inter = (u_design.inter_cost == u_mutant.inter_cost) &&
        (u_design.inter_best == u_mutant.inter_best) &&
        (u_design.intra_cost == u_mutant.intra_cost) &&
        (u_design.intra4_wins == u_mutant.intra4_wins);
    same_outputs = (intra_wins_a == intra_wins_b) && (intra4_wins_a == intra4_wins_b) &&
        (best_inter_a == best_inter_b);
  end

  // A reset of RESET_MIN_CYCLES or more first and at every later reset, no
  // stage start in reset after its first cycle, none in the cycle of an abort
  // or the ABORT_GAP cycles after it, and one power-up state
  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (same);
      assume (phase_a == phase_b);
      assume (ready_a == ready_b);
    end
    if (reset_cycles != '0 && reset_cycles != 5'(RESET_MIN_CYCLES)) begin
      assume (!rst_n);
    end
    if (started && !rst_n) begin
      assume (!stage_start);
    end
    if (rst_n && (abort_frame || quiet != '0)) begin
      assume (!stage_start);
    end
  end

  // ---------------------------------------------------------------------------
  // Equal use of the costs
  // ---------------------------------------------------------------------------

  always_comb begin
    if (started) begin
      assert (phase_a == phase_b);
      assert (phase_a == PHASE_IDLE || ready_a == ready_b);
      assert (phase_a != PHASE_CHOOSE || intra_wins_a == intra_wins_b);
      assert (phase_a != PHASE_CHOOSE || intra4_wins_a == intra4_wins_b);
      assert (phase_a != PHASE_CHOOSE || best_inter_a == best_inter_b);
      assert (!busy_a || busy_b);

      // Induction helpers: the copy's pipeline drains within the quiet time
      // and the reset, outside S_IDLE only the current macroblock is in the
      // cost pipeline of either copy, and each stage of that macroblock reads
      // equal registers
      assert (!rst_n || quiet != '0 || (u_design.step == u_mutant.step && done_a == done_b));
      assert (!rst_n || quiet == '0 || (u_design.step == '0 && !done_a));
      assert (!rst_n || quiet == '0 || quiet > 4'd5 || (u_mutant.step == '0 && !done_b));
      assert (rst_n || reset_cycles < 5'd7 || (u_mutant.step == '0 && !done_b));
      assert (rst_n || reset_cycles == '0 || (u_design.step == '0 && !done_a));
      assert (phase_a == PHASE_IDLE || (u_design.step == u_mutant.step && done_a == done_b));
      assert (phase_a == PHASE_IDLE || !ready_a || same_outputs);
      assert (!u_design.step[1] || same_lambdas);
      assert (!u_design.step[2] || same_sums);
      assert (!u_design.step[3] || same_pairs);
      assert (!u_design.step[4] || same_inter);
      assert (!done_a || same_outputs);
    end
  end

endmodule
