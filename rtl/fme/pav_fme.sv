// -----------------------------------------------------------------------------
// pav_fme.sv
// Fractional motion estimation, stage S2
// -----------------------------------------------------------------------------

module pav_fme
  import pav_pkg::*;
  import pav_fme_pkg::*;
#(
    parameter int SEARCH_RANGE_X = 64
) (
    input logic                      clk,
    input logic                      rst_n,
          pav_frame_if.unit          frame,
          pav_stage_if.unit          stage,
          pav_win_rd_if.reader       win,
          pav_src_rd_if.reader       src,
          pav_ime_out_if.consumer    ime_out,
          pav_s2_out_if.fme_producer out
);

  typedef enum logic [1:0] {
    S_IDLE = 2'd0,
    S_RUN  = 2'd1,
    S_DONE = 2'd2
  } state_e;

  state_e      state;
  logic        clk_unit;
  logic        clock_enable;

  // ---------------------------------------------------------------------------
  // Macroblock control
  // ---------------------------------------------------------------------------

  logic        start;
  logic        p_picture;
  logic        quiet;
  logic        search;
  logic        clear;
  logic        slot;
  mb_pos_t     mb;
  ime_result_t start_entry;
  ime_result_t entry;
  logic        result_valid;

  // Early-skip macroblocks and intra pictures finish without the unit clock
  assign start        = stage.start && !frame.abort;
  assign start_entry  = ime_out.entry[stage.slot];
  assign p_picture    = (frame.cfg.frame_type == FRAME_P);
  assign quiet        = !p_picture || start_entry.early_skip;
  assign search       = start && !quiet;
  assign clear        = search || frame.abort;
  assign entry        = ime_out.entry[slot];

  // During a search the gate closes while the fetch waits on the window port
  // and the pipeline behind it is empty
  logic fetch_active;
  logic datapath_busy;
  logic interp_busy;
  logic select_busy;
  logic working;

  assign working      = fetch_active || datapath_busy || interp_busy || select_busy;
  assign clock_enable = search || ((state == S_RUN) && (working || frame.abort)) ||
                        (state == S_DONE);

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------

  pav_clk_gate u_clk_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (clock_enable),
      .test_enable(1'b0),
      .clk_gated  (clk_unit)
  );

  always_ff @(posedge clk_unit) begin
    if (!rst_n || frame.abort) begin
      state <= S_IDLE;
    end else begin
      case (state)
        S_IDLE: begin
          if (search) state <= start_entry.force_intra ? S_DONE : S_RUN;
        end
        S_RUN: begin
          if (result_valid) state <= S_DONE;
        end
        S_DONE:  state <= S_IDLE;
        default: state <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_unit) begin
    if (!rst_n) begin
      slot <= 1'b0;
      mb   <= '0;
    end else if (search) begin
      slot <= stage.slot;
      mb   <= stage.mb;
    end
  end

  // ---------------------------------------------------------------------------
  // Macroblocks that are not searched
  // ---------------------------------------------------------------------------

  // These few flip-flops run on the free-running clock, so that a macroblock
  // that is not searched finishes with the unit's clock gate kept closed.

  logic pass_done;
  logic left_update;
  mv_t left_vector;
  mv_t best_vector;
  logic best_valid;
  logic [PART_INDEX_W-1:0] best_part;

  assign left_update = (state == S_RUN) && best_valid && (best_part == PART_FIRST);

  always_ff @(posedge clk) begin
    if (!rst_n || frame.abort) begin
      pass_done <= 1'b0;
    end else begin
      pass_done <= start && quiet;
    end
  end

  // 16x16 result of the macroblock, the left neighbour of the next one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_vector <= '0;
    end else if (start && p_picture && start_entry.early_skip) begin
      left_vector <= start_entry.skip_vector;
    end else if (search && start_entry.force_intra) begin
      left_vector <= '0;
    end else if (left_update) begin
      left_vector <= best_vector;
    end
  end

  assign stage.done = ((state == S_DONE) || pass_done) && !frame.abort;
  assign stage.busy = (state != S_IDLE) || pass_done;

  // ---------------------------------------------------------------------------
  // Predictor of S2 and lambda
  // ---------------------------------------------------------------------------

  mv_t                        predictor;
  logic        [LAMBDA_W-1:0] lambda;
  motion_nbr_t                left;

  assign left = '{
          available: (stage.mb.x != '0),
          ref0: (stage.mb.x != '0),
          mv: (stage.mb.x != '0) ? left_vector : '0
      };

  always_ff @(posedge clk_unit) begin
    if (search) begin
      predictor <= predict_16x16(left, start_entry.top_neighbour, start_entry.corner_neighbour);
      lambda    <= lambda_satd(start_entry.qp);
    end
  end

  // ---------------------------------------------------------------------------
  // Window and source reads
  // ---------------------------------------------------------------------------

  logic                              row_valid;
  logic     [ PART_INDEX_W-1:0]      row_part;
  logic     [              1:0]      row_index;
  logic                              row_first;
  logic                              row_last;
  residue_t [    POSITIONS-1:0][3:0] row_residues;
  logic     [SOURCE_ROWS_W-1:0]      source_rows;
  logic                              rows_finished;

  pav_fme_fetch u_fetch (
      .clk           (clk_unit),
      .rst_n         (rst_n),
      .clear         (clear),
      .run           (state == S_RUN),
      .mb_x          (mb.x),
      .mb_y          (mb.y),
      .source_slot   (mb.index[SRC_SLOT_W-1:0]),
      .vectors       (entry.vectors),
      .win_req_valid (win.req_valid),
      .win_req_ready (win.req_ready),
      .win_req_x     (win.req_x),
      .win_req_y     (win.req_y),
      .win_resp_valid(win.resp_valid),
      .win_resp_data (win.resp_data),
      .src_req_valid (src.req_valid),
      .src_req_ready (src.req_ready),
      .src_req_slot  (src.req_slot),
      .src_req_row   (src.req_row),
      .src_resp_valid(src.resp_valid),
      .src_resp_data (src.resp_data),
      .row_valid     (row_valid),
      .row_part      (row_part),
      .row_index     (row_index),
      .row_first     (row_first),
      .row_last      (row_last),
      .row_residues  (row_residues),
      .source_rows   (source_rows),
      .finished      (rows_finished),
      .active        (fetch_active)
  );

  assign win.req_chroma = 1'b0;

  // ---------------------------------------------------------------------------
  // Hadamard units
  // ---------------------------------------------------------------------------

  logic                                group_valid;
  logic  [PART_INDEX_W-1:0]            group_part;
  logic                                group_first;
  logic                                group_last;
  coef_t [   POSITIONS-1:0][GROUP-1:0] group_coefs;

  pav_fme_datapath u_datapath (
      .clk         (clk_unit),
      .rst_n       (rst_n),
      .clear       (clear),
      .row_valid   (row_valid),
      .row_part    (row_part),
      .row_index   (row_index),
      .row_first   (row_first),
      .row_last    (row_last),
      .row_residues(row_residues),
      .group_valid (group_valid),
      .group_part  (group_part),
      .group_first (group_first),
      .group_last  (group_last),
      .group_coefs (group_coefs),
      .busy        (datapath_busy)
  );

  // ---------------------------------------------------------------------------
  // Candidates
  // ---------------------------------------------------------------------------

  logic                                     sums_valid;
  logic [PART_INDEX_W-1:0]                  sums_part;
  logic [  CANDIDATES-1:0][PART_SATD_W-1:0] sums;

  pav_fme_interp u_interp (
      .clk        (clk_unit),
      .rst_n      (rst_n),
      .clear      (clear),
      .group_valid(group_valid),
      .group_part (group_part),
      .group_first(group_first),
      .group_last (group_last),
      .group_coefs(group_coefs),
      .sums_valid (sums_valid),
      .sums_part  (sums_part),
      .sums       (sums),
      .busy       (interp_busy)
  );

  logic [COST_W-1:0] best_cost;

  pav_fme_select #(
      .SEARCH_RANGE_X(SEARCH_RANGE_X)
  ) u_select (
      .clk        (clk_unit),
      .rst_n      (rst_n),
      .clear      (clear),
      .vectors    (entry.vectors),
      .predictor  (predictor),
      .lambda     (lambda),
      .sums_valid (sums_valid),
      .sums_part  (sums_part),
      .sums       (sums),
      .best_valid (best_valid),
      .busy       (select_busy),
      .best_part  (best_part),
      .best_vector(best_vector),
      .best_cost  (best_cost)
  );

  // ---------------------------------------------------------------------------
  // Partition results and type costs
  // ---------------------------------------------------------------------------

  mv_t  [PARTITIONS-1:0]             best_vectors;
  logic [PART_TYPES-1:0][COST_W-1:0] type_costs;
  logic [    TYPE_W-1:0]             best_type;

  assign best_type    = part_type(best_part);
  assign result_valid = best_valid && (best_part == PART_LAST);

  always_ff @(posedge clk_unit) begin
    if (!rst_n || clear) begin
      type_costs <= '0;
    end else if (best_valid) begin
      type_costs[best_type] <= type_costs[best_type] + best_cost;
    end
  end

  always_ff @(posedge clk_unit) begin
    if (best_valid) begin
      best_vectors[best_part] <= best_vector;
    end
  end

  // ---------------------------------------------------------------------------
  // Hand-off entries
  // ---------------------------------------------------------------------------

  fme_result_t results[2];
  fme_result_t search_result;
  fme_result_t intra_result;

  // A forced intra macroblock is not searched. Its inter costs are set to the
  // largest value so that mode decision, which has no forced-mode input yet,
  // never chooses an inter type for it.
  assign intra_result = '{vectors: '0, costs: '1};

  always_comb begin
    search_result.vectors = best_vectors;
    search_result.vectors[PARTITIONS-1] = best_vector;
    search_result.costs = type_costs;
    search_result.costs[best_type] = type_costs[best_type] + best_cost;
  end

  always_ff @(posedge clk_unit) begin
    if (!rst_n) begin
      results[0] <= '0;
      results[1] <= '0;
    end else if (search && start_entry.force_intra) begin
      results[stage.slot] <= intra_result;
    end else if ((state == S_RUN) && result_valid && !frame.abort) begin
      results[slot] <= search_result;
    end
  end

  assign out.fme[0] = results[0];
  assign out.fme[1] = results[1];

  // verilator lint_off UNUSEDSIGNAL
  // Of the frame only the type is used, and the SADs, the integer estimate and
  // the skip vector of a searched entry are not needed. The progress flags are
  // for the checker.
  logic unused;
  assign unused = ^{frame.cfg, frame.frame_start, frame.frame_active, entry, start_entry,
                    mb.first_in_row, mb.last_in_row, mb.last_in_frame,
                    mb.index[MB_INDEX_W-1:SRC_SLOT_W], source_rows, rows_finished};
  // verilator lint_on UNUSEDSIGNAL

endmodule
