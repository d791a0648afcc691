// -----------------------------------------------------------------------------
// pav_md_tb.sv
// Self-checking testbench of mode decision
// -----------------------------------------------------------------------------

module pav_md_tb;
  import pav_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  parameter int MAX_WIDTH = 1920;
  parameter int SEARCH_RANGE_X = 64;

  localparam int MAX_MBS_X = 8;
  localparam int MAX_MBS_Y = 5;
  localparam int MAX_MBS = MAX_MBS_X * MAX_MBS_Y;
  localparam int FRAMES = 40;
  localparam int REFRESH_FRAMES = 16;
  localparam int ABORT_PERIOD = 7;
  localparam int WAIT_LIMIT = 200;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int LIMIT_X = 4 * SEARCH_RANGE_X;
  localparam int LIMIT_Y = 128;
  localparam int TYPES = 8;
  localparam int SEQUENCES = 4;
  localparam int RATE_SEQUENCES = 2;
  localparam int SEQUENCE_FRAMES = 3;

  // Fields of a model macroblock record
  localparam int RECORD_FIELDS = 107;
  localparam int REC_TYPE = 0;
  localparam int REC_EARLY_SKIP = 1;
  localparam int REC_SKIP_X = 2;
  localparam int REC_SKIP_Y = 3;
  localparam int REC_QP = 4;
  localparam int REC_BITS = 5;
  localparam int REC_INTRA16_MODE = 6;
  localparam int REC_INTRA16_SATD = 7;
  localparam int REC_CHROMA_MODE = 8;
  localparam int REC_INTEGER_X = 9;
  localparam int REC_INTEGER_Y = 18;
  localparam int REC_FRACTIONAL_X = 27;
  localparam int REC_FRACTIONAL_Y = 36;
  localparam int REC_FRACTIONAL_COST = 45;
  localparam int REC_FINAL_X = 54;
  localparam int REC_FINAL_Y = 70;
  localparam int REC_P_PICTURE = 86;
  localparam int REC_INTRA4_COST = 87;
  localparam int REC_INTRA4_MODES = 88;
  localparam int REC_REFRESH = 104;
  localparam int REC_FORCED = 105;
  localparam int REC_REFRESH_COLUMN = 106;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  import "DPI-C" function void md_model_frame(
    input int width_mbs,
    input int height_mbs
  );

  import "DPI-C" function void md_model_skip(
    input  int mb_x,
    input  int mb_y,
    input  int left_x,
    input  int left_y,
    output int skip_x,
    output int skip_y,
    output int predictor_x,
    output int predictor_y
  );

  import "DPI-C" function void md_model_top_neighbours(
    input  int mb_x,
    input  int mb_y,
    output int fields[8]
  );

  import "DPI-C" function void md_model_decide(
    input int mb_x,
    input int mb_y,
    input int p_picture,
    input int early_skip,
    input int force_intra,
    input int forced,
    input int refresh_column,
    output int forced_intra16,
    input int qp,
    input int fractional_x[9],
    input int fractional_y[9],
    input int type_costs[4],
    input int intra16_satd,
    input int intra4_cost,
    output int mb_type,
    output int quadrant_x[4],
    output int quadrant_y[4],
    output int mvd_x[4],
    output int mvd_y[4],
    output int predictor_x,
    output int predictor_y,
    output int skip_x,
    output int skip_y
  );

  import "DPI-C" function void md_model_commit(
    input int mb_x,
    input int mb_y,
    input int intra,
    input int quadrant_x[4],
    input int quadrant_y[4]
  );

  import "DPI-C" function void md_picture_encode(
    input int seed,
    input int width,
    input int height,
    input int frames,
    input int search_range_x,
    input int qp_i,
    input int qp_p,
    input int skip_threshold,
    input int skip_threshold_chroma,
    input int ipcm_limit,
    input int tight_rate
  );

  import "DPI-C" function void md_picture_mb(
    input  int frame,
    input  int index,
    output int record[RECORD_FIELDS]
  );

  import "DPI-C" function void md_picture_skip_sads(
    input int frame,
    input int mb_x,
    input int mb_y,
    input int vector_x,
    input int vector_y,
    output int sads[3]
  );

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  pav_frame_if frame ();
  pav_stage_if stage ();
  pav_skip_if skip ();
  pav_ime_out_if ime_out ();
  pav_s2_out_if s2_out ();
  pav_decision_if decision ();
  pav_verdict_if verdict ();

  pav_md #(
      .MAX_WIDTH     (MAX_WIDTH),
      .SEARCH_RANGE_X(SEARCH_RANGE_X)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .frame   (frame),
      .stage   (stage),
      .skip    (skip),
      .ime_out (ime_out),
      .s2_out  (s2_out),
      .decision(decision),
      .verdict (verdict)
  );

  int gate_cycles;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (dut.u_clk_gate.enable) gate_cycles <= gate_cycles + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL pav_md watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Frame state shared by the S1 and S3 drivers
  // ---------------------------------------------------------------------------
  int          width_mbs;
  int          height_mbs;
  int          mb_count;
  bit          p_picture;
  int          s1_done;
  int          s3_done;
  bit          aborted;
  int          abort_mb;
  int          errors;
  ime_result_t ime_results       [MAX_MBS];
  int          type_count        [  TYPES];
  int          sad_fallbacks;
  int          pcm_fallbacks;
  bit          cabac_mode;
  int          limit_used;
  int          flagged_normal;
  int          flagged_pcm;
  int          row_end_pcm;
  int          early_verdicts;
  int          skip_answers;
  int          zero_skips;
  bit          picture_mode;
  bit          refresh_mode;
  int          refresh_columns   [MAX_MBS];
  int          refresh_fallbacks;
  int          refresh_skips;
  int          model_frame;
  int          model_macroblocks;
  int          model_type_count  [  TYPES];
  int          model_early_skips;
  int          records           [MAX_MBS] [RECORD_FIELDS];
  int          aborts;
  int          early_aborts;
  int          forced_skips;
  int          forced_intra16s;
  int          forced_over_limit;
  int          model_forced_skips;
  int          model_forced_intra16s;
  int          model_refresh_intra;

  function automatic void fail(input string what);
    errors++;
    $display("ERROR %s (cycle %0d)", what, cycle);
    if (errors > 10) begin
      $display("FAIL pav_md %0d errors", errors);
      $fatal(1);
    end
  endfunction

  function automatic mb_pos_t position(input int index);
    mb_pos_t pos;
    pos.x             = MB_X_W'(index % width_mbs);
    pos.y             = MB_Y_W'(index / width_mbs);
    pos.index         = MB_INDEX_W'(index);
    pos.first_in_row  = (index % width_mbs) == 0;
    pos.last_in_row   = (index % width_mbs) == width_mbs - 1;
    pos.last_in_frame = index == mb_count - 1;
    return pos;
  endfunction

  // Random vector in range, often at a limit
  function automatic mv_t random_vector(input bit integer_only);
    mv_t vector;
    int  pick;
    pick = $urandom_range(0, 11);
    vector.x = MV_W'($signed($urandom_range(0, 2 * LIMIT_X)) - LIMIT_X);
    vector.y = MV_W'($signed($urandom_range(0, 2 * LIMIT_Y)) - LIMIT_Y);
    if (pick == 0) vector.x = MV_W'(LIMIT_X);
    if (pick == 1) vector.x = MV_W'(-LIMIT_X);
    if (pick == 2) vector.y = MV_W'(LIMIT_Y);
    if (pick == 3) vector.y = MV_W'(-LIMIT_Y);
    if (pick == 4 || pick == 5) vector = '0;
    if (pick == 6 || pick == 7) begin
      vector.x = MV_W'($signed($urandom_range(0, 16)) - 8);
      vector.y = MV_W'($signed($urandom_range(0, 16)) - 8);
    end
    if (integer_only) begin
      vector.x = vector.x & ~MV_W'(3);
      vector.y = vector.y & ~MV_W'(3);
    end
    return vector;
  endfunction

  // ---------------------------------------------------------------------------
  // S1: skip requests and integer results
  // ---------------------------------------------------------------------------
  task automatic run_s1();
    for (int m = 0; m < mb_count; m++) begin
      int          row;
      int          column;
      int          needed;
      int          waited;
      int          skip_x;
      int          skip_y;
      int          predictor_x;
      int          predictor_y;
      mv_t         left;
      ime_result_t result;
      int          neighbour_fields[8];

      row = m / width_mbs;
      column = m % width_mbs;
      needed = (row == 0) ? 0 : (row - 1) * width_mbs + ((column + 2 < width_mbs) ? column + 3 :
                                                          width_mbs);
      while (!aborted && (s3_done < needed || s3_done + 3 < m)) @(negedge clk);
      repeat ($urandom_range(0, 3)) @(negedge clk);
      if (aborted) return;

      result             = '0;
      refresh_columns[m] = -1;
      result.qp          = picture_mode ? QP_W'(records[m][REC_QP]) : QP_W'($urandom_range(0, 51));
      left               = (column > 0) ? ime_results[m-1].vectors[0] : random_vector(1'b1);

      if (p_picture) begin
        skip.req_valid     = 1'b1;
        skip.req_mb        = position(m);
        skip.left_estimate = left;
        @(negedge clk);
        skip.req_valid = 1'b0;
        waited         = 0;
        while (!skip.resp_valid && !aborted && waited < WAIT_LIMIT) begin
          @(negedge clk);
          waited++;
        end
        if (aborted) return;
        if (waited >= WAIT_LIMIT) fail($sformatf("no skip answer for macroblock %0d", m));

        md_model_skip(column, row, int'(left.x), int'(left.y), skip_x, skip_y, predictor_x,
                      predictor_y);
        skip_answers++;
        if (int'(skip.skip_vector.x) != skip_x || int'(skip.skip_vector.y) != skip_y ||
            int'(skip.estimated_predictor.x) != predictor_x ||
            int'(skip.estimated_predictor.y) != predictor_y) begin
          fail($sformatf(
               "skip answer %0d: got (%0d,%0d) p (%0d,%0d), expected (%0d,%0d) p (%0d,%0d)",
               m,
               int'(skip.skip_vector.x),
               int'(skip.skip_vector.y),
               int'(skip.estimated_predictor.x),
               int'(skip.estimated_predictor.y),
               skip_x,
               skip_y,
               predictor_x,
               predictor_y
               ));
        end
        md_model_top_neighbours(column, row, neighbour_fields);
        if (neighbour_fields[0] != int'(skip.top_neighbour.available) ||
            neighbour_fields[1] != int'(skip.top_neighbour.ref0) ||
            neighbour_fields[2] != int'(skip.top_neighbour.mv.x) ||
            neighbour_fields[3] != int'(skip.top_neighbour.mv.y) ||
            neighbour_fields[4] != int'(skip.corner_neighbour.available) ||
            neighbour_fields[5] != int'(skip.corner_neighbour.ref0) ||
            neighbour_fields[6] != int'(skip.corner_neighbour.mv.x) ||
            neighbour_fields[7] != int'(skip.corner_neighbour.mv.y)) begin
          fail($sformatf("top neighbours of skip answer %0d differ from the model", m));
        end
        // A refresh-column macroblock is not searched, and the model records no
        // skip vector for it
        if (picture_mode && records[m][REC_REFRESH] == 0 &&
            (int'(skip.skip_vector.x) != records[m][REC_SKIP_X] ||
             int'(skip.skip_vector.y) != records[m][REC_SKIP_Y])) begin
          fail($sformatf("skip vector %0d differs from the coded picture", m));
        end
        result.skip_vector = skip.skip_vector;
        result.estimated_predictor = skip.estimated_predictor;

        // Early skip or a searched result
        result.early_skip = picture_mode ?
            records[m][REC_EARLY_SKIP] != 0 : ($urandom_range(0, 9) < 3);
        result.force_intra = picture_mode ? records[m][REC_REFRESH] != 0 :
            ($urandom_range(0, 9) == 0);
        if (result.force_intra) result.early_skip = 1'b0;

        // Column refresh of a coded picture: restricted left of its column
        if (picture_mode && p_picture && column < records[m][REC_REFRESH_COLUMN]) begin
          refresh_columns[m] = records[m][REC_REFRESH_COLUMN];
          result.restricted  = 1'b1;
          result.limit_x     = REFRESH_LIMIT_W'(
              (16 * (refresh_columns[m] - column) - 23 < SEARCH_RANGE_X) ?
              16 * (refresh_columns[m] - column) - 23 : SEARCH_RANGE_X);
          result.early_skip  = 1'b0;
        end

        // Column refresh: a refresh column up to six to the right, forced
        // macroblocks by rate control, never early-skip
        if (refresh_mode) begin
          refresh_columns[m] = column + $urandom_range(1, 6);
          result.restricted = 1'b1;
          result.limit_x     = REFRESH_LIMIT_W'(
              (16 * (refresh_columns[m] - column) - 23 < SEARCH_RANGE_X) ?
              16 * (refresh_columns[m] - column) - 23 : SEARCH_RANGE_X);
          result.forced = ($urandom_range(0, 1) == 0);
          result.early_skip = 1'b0;
          result.force_intra = 1'b0;
        end
        for (int part = 0; part < PARTITIONS; part++) begin
          result.vectors[part] = result.early_skip ? skip.skip_vector : random_vector(1'b1);
          result.sads[part]    = SAD_W'($urandom());
          if (picture_mode) begin
            result.vectors[part].x = MV_W'(records[m][REC_INTEGER_X+part]);
            result.vectors[part].y = MV_W'(records[m][REC_INTEGER_Y+part]);
          end
        end
      end
      result.forced  = picture_mode ? records[m][REC_FORCED] != 0 : ($urandom_range(0, 9) == 0);
      ime_results[m] = result;
      s1_done        = m + 1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // S3: decision, consumers and transform reports
  // ---------------------------------------------------------------------------
  task automatic run_s3();
    for (int n = 0; n < mb_count; n++) begin
      int            row;
      int            column;
      int            waited;
      int            lambda;
      int            fractional_x  [9];
      int            fractional_y  [9];
      int            type_costs    [4];
      int            intra16_satd;
      int            intra4_cost;
      int            expected_type;
      int            quadrant_x    [4];
      int            quadrant_y    [4];
      int            mvd_x         [4];
      int            mvd_y         [4];
      int            predictor_x;
      int            predictor_y;
      int            skip_x;
      int            skip_y;
      int            mc_delay;
      int            tq_delay;
      bit            expect_sad;
      bit            skip_allowed;
      bit            report_sent;
      bit            settled;
      bit            sad_pass;
      int            report_at;
      int            sad_luma;
      int            sad_cb;
      int            sad_cr;
      int            length;
      bit            final_intra;
      int            settled_type;
      int            forced_intra16;
      int            base;
      bit            flagged;
      bit            verdict_sent;
      bit            verdict_pcm;
      int            verdict_at;
      fme_result_t   fme;
      intra_result_t intra;
      mb_decision_t  seen;

      row    = n / width_mbs;
      column = n % width_mbs;
      while (s1_done <= n && !aborted) @(negedge clk);
      repeat ($urandom_range(0, 4)) @(negedge clk);

      // S2 results with costs close together and some exact ties
      lambda = lambda_of(int'(ime_results[n].qp));
      base = ($urandom_range(0, 3) == 0) ? $urandom_range(40000, 1 << (COST_W - 1)) :
          $urandom_range(40000, 700000);
      for (int part = 0; part < PARTITIONS; part++) begin
        fme.vectors[part]  = random_vector(1'b0);
        fractional_x[part] = int'(fme.vectors[part].x);
        fractional_y[part] = int'(fme.vectors[part].y);
      end
      for (int kind = 0; kind < PART_TYPES; kind++) begin
        type_costs[kind] = base + $urandom_range(0, 12000);
      end
      intra16_satd = (base + $urandom_range(0, 12000)) / 16;
      intra4_cost  = base + $urandom_range(0, 12000);
      case ($urandom_range(
          0, 8
      ))
        0: type_costs[1] = type_costs[0] - 2 * lambda;
        1: type_costs[3] = type_costs[2] - 4 * lambda;
        2: intra16_satd = (type_costs[0] - 6 * lambda) / 16;
        3: type_costs[2] = type_costs[1];
        4: intra4_cost = 16 * intra16_satd + (p_picture ? 2 : 4) * lambda;
        5: intra4_cost = type_costs[0] - 4 * lambda;
        6: intra4_cost = 16 * intra16_satd + (p_picture ? 2 : 4) * lambda - 1;
        default: ;
      endcase
      if (intra4_cost < 0) intra4_cost = 0;
      intra              = '0;
      intra.intra16_mode = intra16_mode_e'($urandom_range(0, 3));
      intra.chroma_mode  = chroma_mode_e'($urandom_range(0, 3));
      intra.chroma_cost  = COST_W'($urandom());
      for (int block = 0; block < BLOCKS_4X4; block++) begin
        intra.intra4_modes[block] = 4'($urandom_range(0, 8));
      end

      // Left of the refresh column the search keeps every vector at its limit
      if (ime_results[n].restricted) begin
        for (int part = 0; part < PARTITIONS; part++) begin
          if (fractional_x[part] > 4 * (int'($signed(ime_results[n].limit_x)) + 1)) begin
            fractional_x[part]  = 4 * (int'($signed(ime_results[n].limit_x)) + 1);
            fme.vectors[part].x = MV_W'(fractional_x[part]);
          end
        end
      end

      // Or the results of the coded picture
      if (picture_mode) begin
        for (int part = 0; part < PARTITIONS; part++) begin
          fractional_x[part] = records[n][REC_FRACTIONAL_X+part];
          fractional_y[part] = records[n][REC_FRACTIONAL_Y+part];
          fme.vectors[part]  = {MV_W'(fractional_x[part]), MV_W'(fractional_y[part])};
        end
        type_costs[0] = records[n][REC_FRACTIONAL_COST];
        type_costs[1] = records[n][REC_FRACTIONAL_COST+1] + records[n][REC_FRACTIONAL_COST+2];
        type_costs[2] = records[n][REC_FRACTIONAL_COST+3] + records[n][REC_FRACTIONAL_COST+4];
        type_costs[3] = records[n][REC_FRACTIONAL_COST+5] + records[n][REC_FRACTIONAL_COST+6] +
            records[n][REC_FRACTIONAL_COST+7] + records[n][REC_FRACTIONAL_COST+8];
        intra16_satd = records[n][REC_INTRA16_SATD];
        intra.intra16_mode = intra16_mode_e'(records[n][REC_INTRA16_MODE]);
        intra.chroma_mode = chroma_mode_e'(records[n][REC_CHROMA_MODE]);
        intra4_cost = records[n][REC_INTRA4_COST];
        for (int block = 0; block < BLOCKS_4X4; block++) begin
          intra.intra4_modes[block] = 4'(records[n][REC_INTRA4_MODES+block]);
        end
        for (int kind = 0; kind < PART_TYPES; kind++) begin
          if (type_costs[kind] >= (1 << COST_W)) begin
            fail($sformatf("macroblock %0d cost %0d exceeds the hand-off field", n, type_costs[kind]
                 ));
          end
        end
      end
      for (int kind = 0; kind < PART_TYPES; kind++) begin
        fme.costs[kind] = COST_W'(type_costs[kind]);
      end
      intra.intra16_cost = COST_W'(intra16_satd);
      intra.intra4_cost  = COST_W'(intra4_cost);
      ime_out.entry[n%2] = ime_results[n];
      s2_out.fme[n%2]    = fme;
      s2_out.intra[n%2]  = intra;

      md_model_decide(column, row, int'(p_picture), int'(ime_results[n].early_skip),
                      int'(ime_results[n].force_intra), int'(ime_results[n].forced),
                      refresh_columns[n], forced_intra16, int'(ime_results[n].qp),
                      fractional_x, fractional_y, type_costs, intra16_satd, intra4_cost,
                      expected_type, quadrant_x, quadrant_y, mvd_x, mvd_y, predictor_x, predictor_y,
                      skip_x, skip_y);

      stage.start = 1'b1;
      stage.mb    = position(n);
      stage.slot  = n[0];
      @(negedge clk);
      stage.start                   = 1'b0;

      // S1 of n + 2 may overwrite the entry once S3 has started
      ime_out.entry[n%2].early_skip  = !ime_results[n].early_skip;
      ime_out.entry[n%2].force_intra = !ime_results[n].force_intra;
      ime_out.entry[n%2].forced      = !ime_results[n].forced;
      ime_out.entry[n%2].qp          = ime_results[n].qp ^ QP_W'(1);

      waited                        = 0;
      while (!decision.valid && waited < WAIT_LIMIT) begin
        @(negedge clk);
        waited++;
      end
      if (waited >= WAIT_LIMIT) begin
        fail($sformatf("no decision for macroblock %0d", n));
        return;
      end

      // Frame abort while the decision is presented
      if (n == abort_mb) begin
        frame.abort = 1'b1;
        aborted     = 1'b1;
        aborts++;
        @(negedge clk);
        frame.abort = 1'b0;
        repeat (20) begin
          @(negedge clk);
          if (decision.valid || stage.done || stage.busy || skip.resp_valid ||
              decision.redecide_valid) begin
            fail("activity after frame abort");
          end
        end
        return;
      end

      // First decision
      seen = decision.decision;
      if (refresh_columns[n] >= 0 && ime_results[n].forced) begin
        if (expected_type == int'(MB_I_16X16)) refresh_fallbacks++;
        if (expected_type == int'(MB_P_SKIP)) refresh_skips++;
      end
      if (int'(seen.mb_type) != expected_type) begin
        fail($sformatf("macroblock %0d type %0d, expected %0d", n, int'(seen.mb_type), expected_type
             ));
      end
      for (int quadrant = 0; quadrant < 4; quadrant++) begin
        if (int'(seen.vectors[quadrant].x) != quadrant_x[quadrant] ||
            int'(seen.vectors[quadrant].y) != quadrant_y[quadrant]) begin
          fail($sformatf(
               "macroblock %0d quadrant %0d vector (%0d,%0d), expected (%0d,%0d)",
               n,
               quadrant,
               int'(seen.vectors[quadrant].x),
               int'(seen.vectors[quadrant].y),
               quadrant_x[quadrant],
               quadrant_y[quadrant]
               ));
        end
        if (int'(seen.mvds[quadrant].x) != mvd_x[quadrant] ||
            int'(seen.mvds[quadrant].y) != mvd_y[quadrant]) begin
          fail($sformatf(
               "macroblock %0d partition %0d difference (%0d,%0d), expected (%0d,%0d)",
               n,
               quadrant,
               int'(seen.mvds[quadrant].x),
               int'(seen.mvds[quadrant].y),
               mvd_x[quadrant],
               mvd_y[quadrant]
               ));
        end
      end
      if (seen.qp != ime_results[n].qp || seen.intra != (expected_type == int'(MB_I_16X16) ||
                                                         expected_type == int'(MB_I_4X4)) ||
          seen.intra16_mode != intra.intra16_mode || seen.chroma_mode != intra.chroma_mode) begin
        fail($sformatf("macroblock %0d QP, intra flag or modes", n));
      end
      if (seen.intra4_modes != ((expected_type == int'(MB_I_4X4)) ? intra.intra4_modes : '0)) begin
        fail($sformatf("macroblock %0d intra 4x4 modes", n));
      end
      if (int'(seen.forced_intra16) != forced_intra16) begin
        fail($sformatf("macroblock %0d forced intra 16x16 flag %0d, expected %0d", n,
                       seen.forced_intra16, forced_intra16));
      end
      if (ime_results[n].forced && forced_intra16 == 0) forced_skips++;
      if (forced_intra16 != 0) forced_intra16s++;

      // Consumers and reports, the length possibly ahead of MC
      mc_delay = $urandom_range(0, 6);
      tq_delay = $urandom_range(0, 6);
      expect_sad = (seen.mb_type == MB_P_SKIP);
      settled_type = int'(seen.mb_type);
      skip_allowed      = (expected_type == int'(MB_P_SKIP) ||
                           expected_type == int'(MB_P_16X16)) && quadrant_x[0] == skip_x &&
          quadrant_y[0] == skip_y;
      report_at = expect_sad ? ((mc_delay > tq_delay) ? mc_delay : tq_delay) +
          $urandom_range(1, 8) : tq_delay + $urandom_range(1, 8);
      report_sent = 1'b0;
      settled = 1'b0;
      flagged = 1'b0;
      verdict_sent = 1'b0;
      verdict_pcm = 1'b0;
      verdict_at = 0;
      if (dut.skip_allowed != skip_allowed) begin
        fail($sformatf(
             "macroblock %0d skip_allowed %0d, expected %0d", n, dut.skip_allowed, skip_allowed));
      end
      for (int step = 0; !settled || step <= mc_delay || step <= tq_delay ||
           (flagged && !verdict_sent); step++) begin
        if (step > WAIT_LIMIT) begin
          fail($sformatf("macroblock %0d never settled", n));
          break;
        end

        // The entropy coder's verdict on a flagged macroblock, sometimes before
        // mode decision waits for it
        verdict.valid = 1'b0;
        if (flagged && !verdict_sent && stage.done) begin
          fail($sformatf("macroblock %0d done before its verdict", n));
        end
        if (flagged && !verdict_sent && step >= verdict_at) begin
          verdict_sent  = 1'b1;
          verdict_pcm   = ($urandom_range(0, 1) == 0);
          verdict.valid = 1'b1;
          verdict.index = MB_INDEX_W'(n);
          verdict.pcm   = verdict_pcm;
          verdict.pending = 1'b1;
          if (verdict_pcm) flagged_pcm++;
          else flagged_normal++;
          if (!dut.verdict_wait) early_verdicts++;
        end else begin
          verdict.pending = flagged && !verdict_sent;
        end

        // Answer to an earlier report
        if (decision.redecide_valid) begin
          if (!report_sent) fail($sformatf("macroblock %0d answer without report", n));
          if (expect_sad) begin
            settled_type = sad_pass ? int'(MB_P_SKIP) : int'(MB_P_16X16);
            check_redecision(n, settled_type, seen, 1'b0, 0);
            expect_sad  = 1'b0;
            report_sent = 1'b0;
            report_at   = step + $urandom_range(1, 8);
            if (sad_pass) begin
              settled = 1'b1;
            end else begin
              sad_fallbacks++;
            end
          end else begin
            if (forced_intra16 != 0 && length > limit_used) begin
              forced_over_limit++;
            end else if (length > limit_used && cabac_mode) begin
              flagged    = 1'b1;
              verdict_at = step + $urandom_range(0, 1) * $urandom_range(1, 40);
            end else if (length > limit_used) begin
              settled_type = int'(MB_I_PCM);
              pcm_fallbacks++;
            end else if (length == 0) begin
              settled_type = int'(MB_P_SKIP);
              zero_skips++;
            end
            check_redecision(n, settled_type, seen, flagged, length);
            settled = 1'b1;
          end
        end

        // Consumers take the decision once
        decision.mc_taken = (step == mc_delay);
        decision.tq_taken = (step == tq_delay);
        if ((decision.mc_taken || decision.tq_taken) && !decision.valid) begin
          fail($sformatf("macroblock %0d decision withdrawn before taken", n));
        end

        // Skip SADs of the real prediction, or the CAVLC length
        decision.skip_sad_valid = 1'b0;
        decision.length_valid   = 1'b0;
        if (!settled && !report_sent && step >= report_at) begin
          report_sent = 1'b1;
          if (expect_sad) begin
            sad_luma = int'(frame.cfg.coding.skip_threshold) - 1 - $urandom_range(0, 30);
            sad_cb   = int'(frame.cfg.coding.skip_threshold_chroma) - 1 - $urandom_range(0, 15);
            sad_cr   = int'(frame.cfg.coding.skip_threshold_chroma) - 1 - $urandom_range(0, 15);
            case ($urandom_range(
                0, 5
            ))
              0: sad_luma = int'(frame.cfg.coding.skip_threshold);
              1: sad_cb = int'(frame.cfg.coding.skip_threshold_chroma);
              2: sad_cr = int'(frame.cfg.coding.skip_threshold_chroma) + $urandom_range(0, 9);
              3: sad_luma = sad_luma + $urandom_range(0, 60);
              default: ;
            endcase
            if (picture_mode) begin
              int sads[3];
              md_picture_skip_sads(model_frame, column, row, skip_x, skip_y, sads);
              sad_luma = sads[0];
              sad_cb   = sads[1];
              sad_cr   = sads[2];
            end
            if (sad_luma < 0) sad_luma = 0;
            if (sad_cb < 0) sad_cb = 0;
            if (sad_cr < 0) sad_cr = 0;
            sad_pass = ime_results[n].forced ||
                ((sad_luma < int'(frame.cfg.coding.skip_threshold)) &&
                 (sad_cb < int'(frame.cfg.coding.skip_threshold_chroma)) &&
                 (sad_cr < int'(frame.cfg.coding.skip_threshold_chroma)));
            decision.skip_sad_luma = SAD_W'(sad_luma);
            decision.skip_sad_cb = SAD_W'(sad_cb);
            decision.skip_sad_cr = SAD_W'(sad_cr);
            decision.skip_sad_valid = 1'b1;
          end else begin
            case ($urandom_range(
                0, 4
            ))
              0: length = skip_allowed ? 0 : 1;
              1: length = limit_used;
              2: length = limit_used + 1;
              default: length = $urandom_range(1, 4000);
            endcase
            if (picture_mode) length = records[n][REC_BITS];
            decision.length_bits  = 16'(length);
            decision.length_valid = 1'b1;
          end
        end
        @(negedge clk);
      end
      decision.mc_taken       = 1'b0;
      decision.tq_taken       = 1'b0;
      decision.skip_sad_valid = 1'b0;
      decision.length_valid   = 1'b0;
      verdict.valid           = 1'b0;
      verdict.pending         = 1'b0;
      waited                  = 0;
      while (!stage.done && waited < WAIT_LIMIT) begin
        @(negedge clk);
        waited++;
      end
      if (waited >= WAIT_LIMIT) fail($sformatf("no stage done for macroblock %0d", n));

      // An I_PCM verdict makes the macroblock I_PCM for every later predictor
      if (flagged && verdict_pcm) begin
        settled_type = int'(MB_I_PCM);
        if (column == width_mbs - 1 && row < height_mbs - 1 && p_picture) row_end_pcm++;
      end
      final_intra = (settled_type == int'(MB_I_16X16)) || (settled_type == int'(MB_I_4X4)) ||
          (settled_type == int'(MB_I_PCM));
      if (picture_mode) begin
        if (settled_type != records[n][REC_TYPE]) begin
          fail($sformatf(
               "macroblock %0d of the coded picture settled as %0d, model %0d",
               n,
               settled_type,
               records[n][REC_TYPE]
               ));
        end
        for (int quadrant = 0; quadrant < 4; quadrant++) begin
          int block;
          block = 8 * (quadrant / 2) + 2 * (quadrant % 2);
          if ((final_intra ? 0 : quadrant_x[quadrant]) != records[n][REC_FINAL_X+block] ||
              (final_intra ? 0 : quadrant_y[quadrant]) != records[n][REC_FINAL_Y+block]) begin
            fail($sformatf("macroblock %0d of the coded picture, quadrant %0d vector", n, quadrant
                 ));
          end
        end
        if ((records[n][REC_FORCED] != 0 && settled_type == int'(MB_I_16X16)) !=
            (forced_intra16 != 0)) begin
          fail($sformatf("macroblock %0d of the coded picture, forced intra 16x16 flag", n));
        end
        if (records[n][REC_FORCED] != 0 && settled_type == int'(MB_P_SKIP)) model_forced_skips++;
        if (records[n][REC_FORCED] != 0 && settled_type == int'(MB_I_16X16)) model_forced_intra16s++;
        if (records[n][REC_REFRESH] != 0) model_refresh_intra++;
        model_macroblocks++;
        model_type_count[settled_type]++;
        if (ime_results[n].early_skip) model_early_skips++;
      end
      md_model_commit(column, row, int'(final_intra), quadrant_x, quadrant_y);
      type_count[settled_type]++;
      s3_done = n + 1;
    end
  endtask

  task automatic check_redecision(input int n, input int settled_type, input mb_decision_t seen,
                                  input bit check, input int bound);
    mb_decision_t expected;
    expected           = seen;
    expected.mb_type   = mb_type_e'(settled_type);
    expected.pcm_check = check;
    expected.pcm_bound = check ? 16'(bound) : '0;
    if (settled_type == int'(MB_I_PCM)) begin
      expected.vectors = '0;
      expected.intra   = 1'b1;
    end
    if (decision.redecision != expected) begin
      fail($sformatf(
           "macroblock %0d redecision type %0d, expected %0d",
           n,
           int'(decision.redecision.mb_type),
           settled_type
           ));
    end
  endtask

  function automatic int lambda_of(input int qp);
    int table_values[52] = '{
        7,
        8,
        9,
        10,
        12,
        13,
        15,
        17,
        19,
        21,
        23,
        26,
        29,
        33,
        37,
        42,
        47,
        52,
        59,
        66,
        74,
        83,
        93,
        105,
        118,
        132,
        148,
        167,
        187,
        210,
        236,
        264,
        297,
        333,
        374,
        420,
        471,
        529,
        593,
        666,
        748,
        839,
        942,
        1057,
        1187,
        1332,
        1495,
        1679,
        1884,
        2115,
        2374,
        2665
    };
    return table_values[qp];
  endfunction

  // ---------------------------------------------------------------------------
  // One frame through S1 and S3
  // ---------------------------------------------------------------------------
  task automatic run_frame(input int threshold, input int threshold_chroma, input int limit);
    aborted                                = 1'b0;
    s1_done                                = 0;
    s3_done                                = 0;
    frame.cfg                              = '0;
    frame.cfg.frame_type                   = p_picture ? FRAME_P : FRAME_IDR;
    frame.cfg.width_mbs                    = (MB_X_W + 1)'(width_mbs);
    frame.cfg.height_mbs                   = (MB_Y_W + 1)'(height_mbs);
    frame.cfg.coding.width                 = PIC_DIM_W'(16 * width_mbs);
    frame.cfg.coding.height                = PIC_DIM_W'(16 * height_mbs);
    frame.cfg.coding.skip_threshold        = SAD_W'(threshold);
    frame.cfg.coding.skip_threshold_chroma = SAD_W'(threshold_chroma);
    frame.cfg.coding.ipcm_limit            = 16'(limit);
    frame.cfg.coding.entropy_mode          = cabac_mode ? ENTROPY_CABAC : ENTROPY_CAVLC;
    limit_used = (cabac_mode && limit > IPCM_LIMIT_CABAC_CAP) ? IPCM_LIMIT_CABAC_CAP : limit;
    frame.frame_start                      = 1'b1;
    frame.frame_active                     = 1'b1;
    @(negedge clk);
    frame.frame_start = 1'b0;
    md_model_frame(width_mbs, height_mbs);

    fork
      run_s1();
      run_s3();
    join
    frame.frame_active = 1'b0;
    repeat ($urandom_range(1, 5)) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Abort while the cost pipeline runs
  // ---------------------------------------------------------------------------
  // The sequencer takes nine cycles from the abort pulse to the next frame
  // start (drain, end, idle, decide, rate control request) and the pipeline
  // control two more to issue a stage, so the next macroblock starts twelve
  // cycles after the abort at the earliest.
  localparam int ABORT_TO_FRAME = 9;
  localparam int FRAME_TO_START = 3;

  // The only macroblock of a P picture, in slot 0
  task automatic start_single(input int inter_cost, input int intra16_satd, input int intra4_cost,
                              output int expected);
    int            fractional_x[9];
    int            fractional_y[9];
    int            type_costs  [4];
    int            quadrant_x  [4];
    int            quadrant_y  [4];
    int            mvd_x       [4];
    int            mvd_y       [4];
    int            predictor_x;
    int            predictor_y;
    int            skip_x;
    int            skip_y;
    int            forced_intra16;
    fme_result_t   fme;
    intra_result_t intra;

    fme = '0;
    for (int part = 0; part < 9; part++) begin
      fractional_x[part] = 0;
      fractional_y[part] = 0;
    end
    for (int kind = 0; kind < PART_TYPES; kind++) begin
      type_costs[kind] = inter_cost;
      fme.costs[kind]  = COST_W'(type_costs[kind]);
    end
    intra              = '0;
    intra.intra16_cost = COST_W'(intra16_satd);
    intra.intra4_cost  = COST_W'(intra4_cost);
    ime_results[0]     = '0;
    ime_results[0].qp  = QP_W'(28);
    ime_out.entry[0]   = ime_results[0];
    s2_out.fme[0]      = fme;
    s2_out.intra[0]    = intra;
    md_model_decide(0, 0, 1, 0, 0, 0, -1, forced_intra16, 28, fractional_x, fractional_y, type_costs,
                    intra16_satd,
                    intra4_cost, expected, quadrant_x, quadrant_y, mvd_x, mvd_y, predictor_x,
                    predictor_y, skip_x, skip_y);

    stage.start = 1'b1;
    stage.mb    = position(0);
    stage.slot  = 1'b0;
    @(negedge clk);
    stage.start = 1'b0;
  endtask

  task automatic pulse_frame_start();
    frame.cfg                   = '0;
    frame.cfg.frame_type        = FRAME_P;
    frame.cfg.width_mbs         = (MB_X_W + 1)'(1);
    frame.cfg.height_mbs        = (MB_Y_W + 1)'(1);
    frame.cfg.coding.width      = PIC_DIM_W'(16);
    frame.cfg.coding.height     = PIC_DIM_W'(16);
    frame.cfg.coding.ipcm_limit = 16'(3200);
    frame.frame_start           = 1'b1;
    frame.frame_active          = 1'b1;
    @(negedge clk);
    frame.frame_start = 1'b0;
    md_model_frame(1, 1);
  endtask

  // The aborted macroblock favours P_L0_16x16 and the next one I_16x16, so a
  // cost result left over from the abort would change the type of the next
  // one. The intra choice of a P picture is taken last in the cost pipeline,
  // which makes it the result most exposed to a stale done.
  task automatic run_early_abort(input int delay);
    int waited;
    int stale_type;
    int expected;

    width_mbs  = 1;
    height_mbs = 1;
    mb_count   = 1;
    p_picture  = 1'b1;
    pulse_frame_start();
    start_single(1000, 40000, 700000, stale_type);
    repeat (delay - 1) @(negedge clk);
    frame.abort = 1'b1;
    @(negedge clk);
    frame.abort = 1'b0;

    repeat (ABORT_TO_FRAME - 1) @(negedge clk);
    pulse_frame_start();
    repeat (FRAME_TO_START - 1) @(negedge clk);
    start_single(700000, 100, 700000, expected);
    if (expected == stale_type) fail("early abort case does not separate the two types");

    waited = 0;
    while (!decision.valid && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= WAIT_LIMIT) begin
      fail($sformatf("no decision after an abort %0d cycles into the costs", delay));
    end else if (int'(decision.decision.mb_type) != expected) begin
      fail($sformatf(
           "abort %0d cycles into the costs: next type %0d, expected %0d",
           delay,
           int'(decision.decision.mb_type),
           expected
           ));
    end

    // Leave the unit idle for the next case
    frame.abort = 1'b1;
    @(negedge clk);
    frame.abort = 1'b0;
    repeat (20) @(negedge clk);
    frame.frame_active = 1'b0;
    early_aborts++;
  endtask

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------
  initial begin
    rst_n                   = 1'b0;
    cycle                   = 0;
    errors                  = 0;
    refresh_mode            = 1'b0;
    refresh_fallbacks       = 0;
    refresh_skips           = 0;
    frame.cfg               = '0;
    frame.frame_start       = 1'b0;
    frame.frame_active      = 1'b0;
    frame.abort             = 1'b0;
    stage.start             = 1'b0;
    stage.mb                = '0;
    stage.slot              = 1'b0;
    skip.req_valid          = 1'b0;
    skip.req_mb             = '0;
    skip.left_estimate      = '0;
    decision.mc_taken       = 1'b0;
    decision.tq_taken       = 1'b0;
    decision.length_valid   = 1'b0;
    decision.length_bits    = '0;
    decision.skip_sad_valid = 1'b0;
    decision.skip_sad_luma  = '0;
    decision.skip_sad_cb    = '0;
    decision.skip_sad_cr    = '0;
    verdict.valid           = 1'b0;
    verdict.pending         = 1'b0;
    verdict.index           = '0;
    verdict.pcm             = 1'b0;
    ime_out.entry[0]        = '0;
    ime_out.entry[1]        = '0;
    s2_out.fme[0]           = '0;
    s2_out.fme[1]           = '0;
    s2_out.intra[0]         = '0;
    s2_out.intra[1]         = '0;
    repeat (20) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    for (int picture = 0; picture < FRAMES; picture++) begin
      // Size, type and thresholds
      width_mbs  = (picture < 3) ? 1 + picture : $urandom_range(1, MAX_MBS_X);
      height_mbs = (picture < 3) ? 3 - picture : $urandom_range(1, MAX_MBS_Y);
      if (picture == 3) width_mbs = MAX_MBS_X;
      mb_count = width_mbs * height_mbs;
      p_picture = (picture % 5 != 0) && !aborted;
      abort_mb = (picture % ABORT_PERIOD == ABORT_PERIOD - 1) ? $urandom_range(0, mb_count - 1) :
          -1;
      // Every third picture under CABAC, some with a limit above the cap
      cabac_mode = (picture % 3 == 1);
      run_frame($urandom_range(1, 1000), $urandom_range(20, 300),
                (cabac_mode && picture % 2 == 0) ? $urandom_range(3201, 9000) :
                $urandom_range(200, 3200));
    end
    cabac_mode = 1'b0;

    // Column refresh, with macroblocks forced by rate control
    refresh_mode = 1'b1;
    for (int picture = 0; picture < REFRESH_FRAMES; picture++) begin
      width_mbs  = $urandom_range(2, MAX_MBS_X);
      height_mbs = $urandom_range(1, MAX_MBS_Y);
      mb_count   = width_mbs * height_mbs;
      p_picture  = 1'b1;
      abort_mb   = -1;
      run_frame($urandom_range(1, 1000), $urandom_range(20, 300), $urandom_range(200, 3200));
    end
    refresh_mode = 1'b0;
    if (refresh_fallbacks == 0 || refresh_skips == 0) begin
      fail($sformatf(
           "column refresh: %0d forced intra fallbacks and %0d forced skips, both needed",
           refresh_fallbacks,
           refresh_skips
           ));
    end
    $display("column refresh: %0d forced intra fallbacks, %0d forced skips", refresh_fallbacks,
             refresh_skips);

    // Pictures coded by the model
    picture_mode = 1'b1;
    // The last ones under CBR with a tight CPB, where rate control forces
    // macroblocks
    for (int coded = 0; coded < SEQUENCES + RATE_SEQUENCES; coded++) begin
      int width;
      int height;
      int threshold;
      int threshold_chroma;
      int limit;
      int record[RECORD_FIELDS];

      width            = 2 * $urandom_range(8, 8 * MAX_MBS_X);
      height           = 2 * $urandom_range(8, 8 * MAX_MBS_Y);
      threshold        = $urandom_range(200, 1500);
      threshold_chroma = $urandom_range(60, 300);
      limit            = $urandom_range(300, 3200);
      md_picture_encode($urandom(), width, height, SEQUENCE_FRAMES, SEARCH_RANGE_X, $urandom_range(
                        12, 44), $urandom_range(12, 44), threshold, threshold_chroma, limit,
                        int'(coded >= SEQUENCES));
      width_mbs  = (width + 15) / 16;
      height_mbs = (height + 15) / 16;
      mb_count   = width_mbs * height_mbs;
      for (model_frame = 0; model_frame < SEQUENCE_FRAMES; model_frame++) begin
        for (int m = 0; m < mb_count; m++) begin
          md_picture_mb(model_frame, m, record);
          records[m] = record;
        end
        p_picture = records[0][REC_P_PICTURE] != 0;
        abort_mb  = -1;
        run_frame(threshold, threshold_chroma, limit);
      end
    end

    // Aborts one to five cycles after a start, inside the cost pipeline
    picture_mode = 1'b0;
    for (int delay = 1; delay <= 5; delay++) begin
      run_early_abort(delay);
    end

    // The clock gate closes once the unit is idle
    repeat (5) @(negedge clk);
    if (dut.u_clk_gate.enable) fail("clock gate open while idle");
    $display("clock enable in %0d of %0d cycles, %0d macroblocks of coded pictures", gate_cycles,
             cycle, model_macroblocks);

    // Every final type and fallback must have occurred
    for (int kind = 0; kind < TYPES; kind++) begin
      if (type_count[kind] == 0) begin
        fail($sformatf("macroblock type %0d never settled", kind));
      end
    end
    if (model_type_count[int'(MB_I_4X4)] == 0) fail("no I_NxN macroblock in the coded pictures");
    if (sad_fallbacks == 0 || pcm_fallbacks == 0 || zero_skips == 0 || aborts == 0 ||
        early_aborts == 0) begin
      fail("a fallback or an abort never occurred");
    end
    if (flagged_normal == 0 || flagged_pcm == 0 || row_end_pcm == 0 || early_verdicts == 0) begin
      fail("no CABAC flagged macroblock with a normal, an I_PCM, an early or a row-end verdict");
    end
    $display("CABAC flagged: verdict normal %0d, I_PCM %0d (%0d at a row end), %0d early",
             flagged_normal, flagged_pcm, row_end_pcm, early_verdicts);
    if (forced_skips == 0 || forced_intra16s == 0 || forced_over_limit == 0) begin
      fail("no forced P_Skip, forced intra 16x16, or forced intra 16x16 over the I_PCM limit");
    end
    if (model_forced_skips == 0 || model_forced_intra16s == 0 || model_refresh_intra == 0) begin
      fail("the coded pictures hold no forced P_Skip, forced intra 16x16 or refresh column");
    end
    $display("forced: P_Skip %0d, intra 16x16 %0d (%0d over the I_PCM limit); coded pictures: P_Skip %0d, intra 16x16 %0d, refresh column %0d",
             forced_skips, forced_intra16s, forced_over_limit, model_forced_skips,
             model_forced_intra16s, model_refresh_intra);
    $display(
        "types %0d %0d %0d %0d %0d %0d %0d %0d, skip answers %0d, fallbacks %0d %0d %0d, aborts %0d %0d",
        type_count[0], type_count[1], type_count[2], type_count[3], type_count[4], type_count[5],
        type_count[6], type_count[7], skip_answers, sad_fallbacks, pcm_fallbacks, zero_skips,
        aborts, early_aborts);
    $display("coded pictures: types %0d %0d %0d %0d %0d %0d %0d %0d, early skips %0d",
             model_type_count[0], model_type_count[1], model_type_count[2], model_type_count[3],
             model_type_count[4], model_type_count[5], model_type_count[6], model_type_count[7],
             model_early_skips);
    if (errors != 0) begin
      $display("FAIL pav_md %0d errors", errors);
      $fatal(1);
    end
    $display("PASS pav_md");
    $finish;
  end

endmodule
