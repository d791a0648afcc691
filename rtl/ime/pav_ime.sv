// -----------------------------------------------------------------------------
// pav_ime.sv
// Integer motion estimation, stage S1
// -----------------------------------------------------------------------------

module pav_ime
  import pav_pkg::*;
  import pav_ime_pkg::*;
#(
    parameter int SEARCH_RANGE_X = 64
) (
    input logic                   clk,
    input logic                   rst_n,
          pav_frame_if.unit       frame,
          pav_stage_if.unit       stage,
          pav_rc_if.s1            rc,
          pav_skip_if.ime         skip,
          pav_src_rd_if.reader    src,
          pav_win_rd_if.reader    win,
          pav_dec_rd_if.reader    dec,
          pav_ime_out_if.producer out
);

  localparam int REACH = WINDOW_REACH;
  localparam int CENTRE_LIMIT_X = SEARCH_RANGE_X - REACH;
  localparam int CENTRE_LIMIT_Y = RANGE_Y - REACH;
  localparam int LOAD_COUNT_W = $clog2(REGION_SIDE + 1);
  localparam int OUTSTANDING_W = 6;
  localparam int REFRESH_NEAR = 5;

  typedef enum logic [3:0] {
    S_IDLE,
    S_FRONT,
    S_SKIP_PASS,
    S_SKIP_EVAL,
    S_WIN_SELECT,
    S_WIN_PASS0,
    S_WIN_PASS1,
    S_COARSE_WAIT,
    S_FINISH,
    S_QUIESCE,
    S_OUTPUT,
    S_ABORT
  } state_e;

  typedef enum logic [1:0] {
    RESULT_NONE,
    RESULT_SKIP,
    RESULT_SEARCH
  } result_e;

  function automatic int_mv_t clamp_centre(input int value, input int limit);
    if (value < -limit) return int_mv_t'(-limit);
    if (value > limit) return int_mv_t'(limit);
    return int_mv_t'(value);
  endfunction

  function automatic logic [SAD_W-1:0] partition_sad(input quad_sads_t quads, input int part);
    logic [SAD_W-1:0] tl;
    logic [SAD_W-1:0] tr;
    logic [SAD_W-1:0] bl;
    logic [SAD_W-1:0] br;
    tl = SAD_W'(quads[QUAD_TL]);
    tr = SAD_W'(quads[QUAD_TR]);
    bl = SAD_W'(quads[QUAD_BL]);
    br = SAD_W'(quads[QUAD_BR]);
    case (part)
      PARTITION_16X16:         return tl + tr + bl + br;
      PARTITION_16X8_TOP:      return tl + tr;
      PARTITION_16X8_BOTTOM:   return bl + br;
      PARTITION_8X16_LEFT:     return tl + bl;
      PARTITION_8X16_RIGHT:    return tr + br;
      PARTITION_8X8_FIRST:     return tl;
      PARTITION_8X8_FIRST + 1: return tr;
      PARTITION_8X8_FIRST + 2: return bl;
      default:                 return br;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------

  state_e state;
  logic   clk_unit;
  logic   done_pulse;
  logic   clock_enable;
  logic   waiting;

  // The done pulse keeps the gate open for the edge that clears it
  assign clock_enable = ((state != S_IDLE) && !waiting) || stage.start || done_pulse;

  pav_clk_gate u_clk_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (clock_enable),
      .test_enable(1'b0),
      .clk_gated  (clk_unit)
  );

  // ---------------------------------------------------------------------------
  // Macroblock context
  // ---------------------------------------------------------------------------

  mb_pos_t                mb;
  logic                   slot;
  logic    [    QP_W-1:0] qp;
  logic    [LAMBDA_W-1:0] lambda;
  mv_t                    skip_vector;
  mv_t                    predictor;
  mv_t                    left_estimate;
  int_mv_t                centre_x;
  int_mv_t                centre_y;
  int_mv_t                centres_x       [         2];
  int_mv_t                centres_y       [         2];
  logic    [         1:0] window_number;
  logic                   coarse_finished;
  logic    [   SAD_W-1:0] skip_sads       [PARTITIONS];
  logic                   is_p_picture;
  logic                   restricted;
  int_mv_t                limit_x;

  assign is_p_picture = (frame.cfg.frame_type == FRAME_P);
  assign lambda       = lambda_sad(qp);

  // Top neighbours of the estimate, passed on for the predictor of S2
  motion_nbr_t top_neighbour;
  motion_nbr_t corner_neighbour;

  always_ff @(posedge clk_unit) begin
    if (state == S_FRONT && skip.resp_valid) begin
      top_neighbour    <= skip.top_neighbour;
      corner_neighbour <= skip.corner_neighbour;
    end
  end

  // ---------------------------------------------------------------------------
  // Submodules
  // ---------------------------------------------------------------------------

  localparam int FIFO_COUNT_W = $clog2(ROW_FIFO_DEPTH + 1);
  localparam bit [OUTSTANDING_W-1:0] FIFO_CREDITS = OUTSTANDING_W'(unsigned'(ROW_FIFO_DEPTH));
  localparam bit [4:0] SOURCE_ROWS = 5'(unsigned'(MB_SIZE));

  logic                          requests_stop;

  logic                          fifo_clear;
  logic                          refine_active;
  logic                          reference_valid;
  logic                          source_load;
  logic       [FIFO_COUNT_W-1:0] fifo_count;
  logic                          begin_window;
  logic                          begin_skip;
  logic                          refine_busy;
  logic                          pass0_done;
  logic                          pass1_done;
  logic       [             3:0] read_row;
  quad_sads_t [ WINDOW_SIDE-1:0] read_quads;
  quad_sads_t                    first_quads;
  logic       [       SAD_W-1:0] skip_partial;

  pav_ime_refine u_refine (
      .clk            (clk_unit),
      .rst_n          (rst_n),
      .clear          (fifo_clear),
      .source_load    (source_load),
      .source_row     (src.resp_data),
      .reference_valid(reference_valid),
      .reference_row  (win.resp_data[REGION_ROW_W-1:0]),
      .fifo_count     (fifo_count),
      .begin_window   (begin_window),
      .begin_skip     (begin_skip),
      .halt           (requests_stop),
      .busy           (refine_busy),
      .active         (refine_active),
      .pass0_done     (pass0_done),
      .pass1_done     (pass1_done),
      .read_row       (read_row),
      .read_quads     (read_quads),
      .first_quads    (first_quads),
      .skip_partial   (skip_partial)
  );

  logic                     select_clear;
  logic                     table_start;
  logic                     drain_start;
  logic    [           3:0] drain_first_row;
  logic    [           3:0] drain_rows;
  logic                     select_busy;
  logic                     drain_done;
  logic    [IME_COST_W-1:0] best_cost       [PARTITIONS];
  int_mv_t                  best_x          [PARTITIONS];
  int_mv_t                  best_y          [PARTITIONS];
  logic    [     SAD_W-1:0] best_sad        [PARTITIONS];

  pav_ime_select u_select (
      .clk            (clk_unit),
      .rst_n          (rst_n),
      .clear          (select_clear),
      .table_start    (table_start),
      .drain_start    (drain_start),
      .drain_first_row(drain_first_row),
      .drain_rows     (drain_rows),
      .centre_x       (centre_x),
      .centre_y       (centre_y),
      .predictor      (predictor),
      .lambda         (lambda),
      .restricted     (restricted),
      .limit_x        (limit_x),
      .read_row       (read_row),
      .read_quads     (read_quads),
      .busy           (select_busy),
      .drain_done     (drain_done),
      .best_cost      (best_cost),
      .best_x         (best_x),
      .best_y         (best_y),
      .best_sad       (best_sad)
  );

  logic    coarse_mb_start;
  logic    coarse_prepare;
  logic    coarse_start;
  logic    coarse_stop;
  logic    coarse_busy;
  logic    coarse_done;
  int_mv_t coarse_x;
  int_mv_t coarse_y;

  pav_ime_coarse #(
      .SEARCH_RANGE_X(SEARCH_RANGE_X)
  ) u_coarse (
      .clk        (clk_unit),
      .rst_n      (rst_n),
      .mb_start   (coarse_mb_start),
      .source_load(source_load),
      .source_row (src.resp_data),
      .prepare    (coarse_prepare),
      .predictor  (predictor),
      .lambda     (lambda),
      .restricted (restricted),
      .limit_x    (limit_x),
      .start      (coarse_start),
      .mb_x       (mb.x),
      .mb_y       (mb.y),
      .stop       (coarse_stop),
      .drop       (frame.abort),
      .dec        (dec),
      .busy       (coarse_busy),
      .done       (coarse_done),
      .best_x     (coarse_x),
      .best_y     (coarse_y)
  );

  // ---------------------------------------------------------------------------
  // Source and window reads
  // ---------------------------------------------------------------------------

  logic                            source_request_active;
  logic        [              4:0] source_issued;
  logic        [              4:0] source_received;
  logic                            reference_request_active;
  logic        [ LOAD_COUNT_W-1:0] reference_issued;
  logic        [ LOAD_COUNT_W-1:0] reference_total;
  logic signed [  WIN_COORD_W-1:0] region_x;
  logic signed [  WIN_COORD_W-1:0] region_y;
  logic        [OUTSTANDING_W-1:0] source_outstanding;
  logic        [OUTSTANDING_W-1:0] window_outstanding;
  logic                            source_loaded;
  logic                            source_begin;
  logic                            reference_begin;
  logic                            window_credit;

  // A row is requested only when the row FIFO will have room for it
  assign window_credit = (OUTSTANDING_W'(fifo_count) + window_outstanding) < FIFO_CREDITS;

  assign src.req_valid = source_request_active && !source_begin && (source_issued < SOURCE_ROWS);
  assign src.req_slot = mb.index[SRC_SLOT_W-1:0];
  assign src.req_row = source_issued;
  assign source_load = src.resp_valid;
  assign source_loaded = (source_received == SOURCE_ROWS);

  assign win.req_valid   = reference_request_active && !reference_begin &&
      (reference_issued < reference_total) && window_credit;
  assign win.req_chroma = 1'b0;
  assign win.req_x = region_x;
  assign win.req_y = region_y + signed'(WIN_COORD_W'(reference_issued));
  assign reference_valid = win.resp_valid;

  always_ff @(posedge clk_unit) begin
    if (!rst_n) begin
      source_request_active    <= 1'b0;
      source_issued            <= '0;
      source_received          <= '0;
      reference_request_active <= 1'b0;
      reference_issued         <= '0;
      source_outstanding       <= '0;
      window_outstanding       <= '0;
    end else begin
      if (source_begin) begin
        source_request_active <= 1'b1;
        source_issued         <= '0;
        source_received       <= '0;
      end else begin
        if (src.req_valid && src.req_ready) source_issued <= source_issued + 1'b1;
        if (src.resp_valid) source_received <= source_received + 1'b1;
        if (source_loaded || requests_stop) source_request_active <= 1'b0;
      end

      if (reference_begin) begin
        reference_request_active <= 1'b1;
        reference_issued         <= '0;
      end else begin
        if (win.req_valid && win.req_ready) reference_issued <= reference_issued + 1'b1;
        if (requests_stop) reference_request_active <= 1'b0;
      end

      // The window cache drops every read in flight at an abort, so requests
      // stop and the counts restart from zero there instead of waiting
      if (frame.abort) begin
        source_request_active    <= 1'b0;
        reference_request_active <= 1'b0;
        source_outstanding       <= '0;
        window_outstanding       <= '0;
      end else begin
        source_outstanding <= source_outstanding + OUTSTANDING_W'(src.req_valid && src.req_ready) -
            OUTSTANDING_W'(src.resp_valid);
        window_outstanding <= window_outstanding + OUTSTANDING_W'(win.req_valid && win.req_ready) -
            OUTSTANDING_W'(win.resp_valid);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  logic    qp_request;
  logic    skip_request;
  logic    qp_received;
  logic    skip_received;
  logic    skip_expected;
  logic    force_intra;
  logic    forced;
  result_e result_kind;
  logic    early_skip;
  logic    exit_now;
  logic    reads_idle;
  logic    ports_idle;
  int_mv_t next_x;
  int_mv_t next_y;
  logic    next_duplicate;
  logic    window_ahead;
  logic    window_early;
  logic    searched;
  logic    skip_ruled_out;

  assign exit_now = (best_cost[PARTITION_16X16] < IME_COST_W'(frame.cfg.coding.exit_threshold));
  assign reads_idle = (source_outstanding == '0) && (window_outstanding == '0) && !coarse_busy &&
      !coarse_stop;
  assign ports_idle = (source_outstanding == '0) && (window_outstanding == '0);

  // The rows of the first window are requested during the skip check, so that
  // their latency passes there, but only once the skip rows are requested and
  // an early skip is ruled out. An early-skip macroblock reads no window rows.
  assign window_early = (state == S_SKIP_PASS) && !window_ahead && searched &&
      (reference_issued == LOAD_COUNT_W'(unsigned'(SKIP_ROWS)));

  // The skip SAD only grows, so once its rows so far reach the threshold the
  // macroblock is searched and its coarse cost tables can be built
  assign skip_ruled_out = (state == S_SKIP_PASS) && !searched &&
      (restricted || (skip_partial >= frame.cfg.coding.skip_threshold));

  // Centre of the next window and whether an earlier window had it
  always_comb begin
    next_x         = '0;
    next_y         = '0;
    next_duplicate = 1'b0;
    case (window_number)
      2'd0: begin
        next_x = centres_x[0];
        next_y = centres_y[0];
      end
      2'd1: begin
        next_x         = centres_x[1];
        next_y         = centres_y[1];
        next_duplicate = (centres_x[1] == centres_x[0]) && (centres_y[1] == centres_y[0]);
      end
      default: begin
        next_x = clamp_centre(int'(coarse_x), CENTRE_LIMIT_X);
        next_y = clamp_centre(int'(coarse_y), CENTRE_LIMIT_Y);
        next_duplicate = ((next_x == centres_x[0]) && (next_y == centres_y[0])) ||
            ((next_x == centres_x[1]) && (next_y == centres_y[1]));
      end
    endcase
  end

  always_ff @(posedge clk_unit) begin
    if (!rst_n) begin
      state           <= S_IDLE;
      qp_request      <= 1'b0;
      skip_request    <= 1'b0;
      qp_received     <= 1'b0;
      skip_received   <= 1'b0;
      skip_expected   <= 1'b0;
      source_begin    <= 1'b0;
      reference_begin <= 1'b0;
      reference_total <= '0;
      requests_stop   <= 1'b0;
      fifo_clear      <= 1'b0;
      begin_window    <= 1'b0;
      begin_skip      <= 1'b0;
      table_start     <= 1'b0;
      drain_start     <= 1'b0;
      drain_first_row <= '0;
      drain_rows      <= '0;
      select_clear    <= 1'b0;
      coarse_mb_start <= 1'b0;
      coarse_prepare  <= 1'b0;
      coarse_start    <= 1'b0;
      coarse_stop     <= 1'b0;
      coarse_finished <= 1'b0;
      searched        <= 1'b0;
      done_pulse      <= 1'b0;
      window_number   <= '0;
      window_ahead    <= 1'b0;
      result_kind     <= RESULT_NONE;
    end else begin
      qp_request      <= 1'b0;
      skip_request    <= 1'b0;
      source_begin    <= 1'b0;
      reference_begin <= 1'b0;
      requests_stop   <= 1'b0;
      fifo_clear      <= 1'b0;
      begin_window    <= 1'b0;
      begin_skip      <= 1'b0;
      table_start     <= 1'b0;
      drain_start     <= 1'b0;
      select_clear    <= 1'b0;
      coarse_mb_start <= 1'b0;
      coarse_prepare  <= 1'b0;
      coarse_start    <= 1'b0;
      coarse_stop     <= 1'b0;
      done_pulse      <= 1'b0;
      if (coarse_done) coarse_finished <= 1'b1;

      if (frame.abort && (state != S_IDLE)) begin
        coarse_stop   <= 1'b1;
        requests_stop <= 1'b1;
        state         <= S_ABORT;
      end else begin
        case (state)
          S_IDLE: begin
            if (stage.start) begin
              qp_request      <= 1'b1;
              skip_request    <= is_p_picture;
              skip_expected   <= is_p_picture;
              source_begin    <= is_p_picture;
              qp_received     <= 1'b0;
              skip_received   <= 1'b0;
              fifo_clear      <= 1'b1;
              select_clear    <= 1'b1;
              coarse_mb_start <= 1'b1;
              coarse_finished <= 1'b0;
              searched        <= 1'b0;
              window_number   <= '0;
              window_ahead    <= 1'b0;
              result_kind     <= RESULT_NONE;
              state           <= S_FRONT;
            end
          end

          // Rate control and mode decision answer in either order
          S_FRONT: begin
            if (rc.mb_qp_valid) qp_received <= 1'b1;
            if (skip.resp_valid && skip_expected) begin
              skip_received   <= 1'b1;
              reference_begin <= 1'b1;
              reference_total <= LOAD_COUNT_W'(SKIP_ROWS);
            end
            if (qp_received && (skip_received || !skip_expected)) begin
              if (!is_p_picture || force_intra) begin
                requests_stop <= 1'b1;
                state         <= S_QUIESCE;
              end else begin
                begin_skip <= 1'b1;
                state      <= S_SKIP_PASS;
              end
            end
          end

          S_SKIP_PASS: begin
            if (skip_ruled_out) begin
              coarse_prepare <= 1'b1;
              searched       <= 1'b1;
            end
            if (window_early) begin
              window_ahead    <= 1'b1;
              reference_begin <= 1'b1;
              reference_total <= LOAD_COUNT_W'(REGION_SIDE);
            end
            if (pass0_done) state <= S_SKIP_EVAL;
          end

          // The rows of the first window may be in flight, so an early skip
          // drains them
          S_SKIP_EVAL: begin
            if (early_skip) begin
              result_kind   <= RESULT_SKIP;
              requests_stop <= 1'b1;
              state         <= S_QUIESCE;
            end else begin
              coarse_prepare <= !searched;
              coarse_start   <= 1'b1;
              state          <= S_WIN_SELECT;
            end
          end

          // The last drain of the previous window may still be running here
          S_WIN_SELECT: begin
            if (drain_done && exit_now) begin
              requests_stop <= 1'b1;
              state         <= S_FINISH;
            end else if (window_number == 2'd3) begin
              state <= S_FINISH;
            end else if ((window_number == 2'd2) && !coarse_finished) begin
              state <= S_COARSE_WAIT;
            end else if (next_duplicate) begin
              window_number <= window_number + 1'b1;
            end else begin
              reference_begin <= !(window_ahead && (window_number == 2'd0));
              reference_total <= LOAD_COUNT_W'(REGION_SIDE);
              begin_window    <= 1'b1;
              table_start     <= 1'b1;
              state           <= S_WIN_PASS0;
            end
          end

          S_COARSE_WAIT: begin
            if (drain_done && exit_now) begin
              requests_stop <= 1'b1;
              state         <= S_FINISH;
            end else if (coarse_finished) begin
              state <= S_WIN_SELECT;
            end
          end

          S_WIN_PASS0: begin
            if (drain_done && exit_now) begin
              requests_stop <= 1'b1;
              state         <= S_FINISH;
            end else if (pass0_done) begin
              drain_start     <= 1'b1;
              drain_first_row <= 4'd0;
              drain_rows      <= 4'(PASS_ROWS);
              state           <= S_WIN_PASS1;
            end
          end

          S_WIN_PASS1: begin
            if (pass1_done) begin
              drain_start     <= 1'b1;
              drain_first_row <= 4'(PASS_ROWS);
              drain_rows      <= 4'(WINDOW_SIDE - PASS_ROWS);
              window_number   <= window_number + 1'b1;
              state           <= S_WIN_SELECT;
            end
          end

          // Every drain and read has finished before the result is taken
          S_FINISH: begin
            result_kind <= RESULT_SEARCH;
            if (coarse_busy && !coarse_stop) begin
              coarse_stop <= 1'b1;
            end else if (reads_idle && !requests_stop && !select_busy && !drain_start &&
                         !refine_busy) begin
              state <= S_OUTPUT;
            end
          end

          // Reads issued for a macroblock that is not searched drain first. The
          // coarse search has not started, and its cost tables need no wait.
          S_QUIESCE: begin
            if (ports_idle && !requests_stop) state <= S_OUTPUT;
          end

          S_OUTPUT: begin
            done_pulse <= 1'b1;
            state      <= S_IDLE;
          end

          S_ABORT: begin
            if (reads_idle && !requests_stop && !refine_busy && !select_busy) state <= S_IDLE;
          end

          default: state <= S_IDLE;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Waits with the clock gate closed
  // ---------------------------------------------------------------------------

  // In these states the unit waits for answers and window rows. No
  // register changes in a cycle without a pulse, a handshake, a response,
  // work in a submodule or a state change, so such cycles get no edge.
  logic pulses;
  logic events;
  logic leaving;

  assign pulses = qp_request || skip_request || source_begin || reference_begin || requests_stop ||
      fifo_clear || begin_window || begin_skip || table_start || drain_start || select_clear ||
      coarse_mb_start || coarse_prepare || coarse_start || coarse_stop || done_pulse;

  assign events = frame.abort || rc.mb_qp_valid || skip.resp_valid || src.resp_valid ||
      win.resp_valid || (src.req_valid && src.req_ready) || (win.req_valid && win.req_ready) ||
      (source_request_active && source_loaded) || refine_active || select_busy || drain_done ||
      coarse_busy || coarse_done;

  always_comb begin
    case (state)
      S_FRONT:     leaving = qp_received && (skip_received || !skip_expected);
      S_SKIP_PASS: leaving = window_early || pass0_done || skip_ruled_out;
      S_WIN_PASS0: leaving = pass0_done;
      S_QUIESCE:   leaving = ports_idle && !requests_stop;
      default:     leaving = 1'b1;
    endcase
  end

  assign waiting = !pulses && !events && !leaving;

  // ---------------------------------------------------------------------------
  // Context registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_unit) begin
    if (state == S_IDLE && stage.start) begin
      mb   <= stage.mb;
      slot <= stage.slot;
    end
  end

  always_ff @(posedge clk_unit) begin
    if (!rst_n) begin
      qp          <= '0;
      force_intra <= 1'b0;
      forced      <= 1'b0;
    end else if (state == S_FRONT && rc.mb_qp_valid) begin
      qp          <= rc.mb_qp;
      force_intra <= rc.mb_force_intra;
      forced      <= rc.mb_forced;
    end
  end

  // Column refresh limit, 16 (c - x) - 23 whole samples, held at the range
  // from five columns on
  logic [MB_X_W-1:0] refresh_distance;

  assign refresh_distance = rc.refresh_column - mb.x;

  always_ff @(posedge clk_unit) begin
    if (!rst_n) begin
      restricted <= 1'b0;
      limit_x    <= '0;
    end else if (state == S_IDLE && stage.start) begin
      restricted <= 1'b0;
    end else if (state == S_FRONT && rc.mb_qp_valid) begin
      restricted <= rc.refresh_on && (mb.x < rc.refresh_column);
      if (refresh_distance > unsigned'(MB_X_W'(REFRESH_NEAR))) begin
        limit_x <= int_mv_t'(SEARCH_RANGE_X);
      end else begin
        limit_x <= int_mv_t'(clamp_centre(MB_SIZE * int'(refresh_distance) - 23, SEARCH_RANGE_X));
      end
    end
  end

  // Skip vector, predictor and the first two centres
  always_ff @(posedge clk_unit) begin
    if (state == S_FRONT && skip.resp_valid) begin
      skip_vector  <= skip.skip_vector;
      predictor    <= skip.estimated_predictor;
      centres_x[0] <= clamp_centre((int'(skip.estimated_predictor.x) + 2) >>> 2, CENTRE_LIMIT_X);
      centres_y[0] <= clamp_centre((int'(skip.estimated_predictor.y) + 2) >>> 2, CENTRE_LIMIT_Y);
      centres_x[1] <= '0;
      centres_y[1] <= '0;
    end
  end

  // Region of the next load
  always_ff @(posedge clk_unit) begin
    if (state == S_FRONT && skip.resp_valid) begin
      region_x <= WIN_COORD_W'(MB_SIZE * int'(mb.x) + ((int'(skip.skip_vector.x) + 2) >>> 2));
      region_y <= WIN_COORD_W'(MB_SIZE * int'(mb.y) + ((int'(skip.skip_vector.y) + 2) >>> 2));
    end else if (window_early) begin
      region_x <= WIN_COORD_W'(MB_SIZE * int'(mb.x) + int'(centres_x[0]) - REACH);
      region_y <= WIN_COORD_W'(MB_SIZE * int'(mb.y) + int'(centres_y[0]) - REACH);
    end else if (state == S_WIN_SELECT && !next_duplicate) begin
      region_x <= WIN_COORD_W'(MB_SIZE * int'(mb.x) + int'(next_x) - REACH);
      region_y <= WIN_COORD_W'(MB_SIZE * int'(mb.y) + int'(next_y) - REACH);
      centre_x <= next_x;
      centre_y <= next_y;
    end
  end

  // Skip SADs and the early-skip mark
  always_ff @(posedge clk_unit) begin
    if (!rst_n) begin
      early_skip <= 1'b0;
    end else if (state == S_SKIP_PASS && pass0_done) begin
      for (int part = 0; part < PARTITIONS; part++) begin
        skip_sads[part] <= partition_sad(first_quads, part);
      end
      early_skip <= !restricted && (partition_sad(
          first_quads, PARTITION_16X16
      ) < frame.cfg.coding.skip_threshold);
    end
  end

  // ---------------------------------------------------------------------------
  // Requests to rate control and mode decision
  // ---------------------------------------------------------------------------

  assign rc.mb_qp_req       = qp_request;
  assign rc.mb_qp_pos       = mb;
  assign skip.req_valid     = skip_request;
  assign skip.req_mb        = mb;
  assign skip.left_estimate = left_estimate;

  // ---------------------------------------------------------------------------
  // Hand-off entries and the left estimate
  // ---------------------------------------------------------------------------

  ime_result_t entries[2];
  ime_result_t result;

  always_comb begin
    result                     = '0;
    result.qp                  = qp;
    result.force_intra         = force_intra;
    result.forced              = forced;
    result.restricted          = restricted;
    result.limit_x             = unsigned'(limit_x);
    result.skip_vector         = skip_vector;
    result.estimated_predictor = predictor;
    result.top_neighbour       = top_neighbour;
    result.corner_neighbour    = corner_neighbour;
    case (result_kind)
      RESULT_SKIP: begin
        result.early_skip = 1'b1;
        for (int part = 0; part < PARTITIONS; part++) begin
          result.vectors[part] = skip_vector;
          result.sads[part]    = skip_sads[part];
        end
      end
      RESULT_SEARCH: begin
        for (int part = 0; part < PARTITIONS; part++) begin
          result.vectors[part].x = MV_W'(4 * int'(best_x[part]));
          result.vectors[part].y = MV_W'(4 * int'(best_y[part]));
          result.sads[part]      = best_sad[part];
        end
      end
      RESULT_NONE: begin
        result.skip_vector         = '0;
        result.estimated_predictor = '0;
        result.top_neighbour       = '0;
        result.corner_neighbour    = '0;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_unit) begin
    if (!rst_n) begin
      entries[0]    <= '0;
      entries[1]    <= '0;
      left_estimate <= '0;
    end else if (state == S_OUTPUT) begin
      entries[slot] <= result;
      left_estimate <= result.vectors[PARTITION_16X16];
    end
  end

  assign out.entry[0] = entries[0];
  assign out.entry[1] = entries[1];
  assign stage.done   = done_pulse;
  assign stage.busy   = (state != S_IDLE);

endmodule
