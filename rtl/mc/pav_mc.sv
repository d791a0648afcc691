// -----------------------------------------------------------------------------
// pav_mc.sv
// Motion compensation unit top
// -----------------------------------------------------------------------------

module pav_mc
  import pav_pkg::*;
  import pav_mc_pkg::*;
#(
    parameter int SEARCH_RANGE_X = 64
) (
    input logic                clk,
    input logic                rst_n,
          pav_frame_if.unit    frame,
          pav_stage_if.unit    stage,
          pav_win_rd_if.reader win,
          pav_decision_if.mc   decision,
          pav_pred_if.mc       pred
);

  typedef logic signed [WIN_COORD_W-1:0] coord_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_DECISION,
    ST_RUN
  } state_e;

  localparam coord_t LUMA_REACH = coord_t'(LUMA_MARGIN);
  localparam logic [MB_ROW_INDEX_W-1:0] ROW_FIRST = MB_ROW_INDEX_W'(CHROMA_FIRST_ROW);
  localparam logic [MB_ROW_INDEX_W-1:0] ROW_WRAP = MB_ROW_INDEX_W'(MB_ROWS - 1);
  localparam logic [MB_ROW_INDEX_W-1:0] ROW_LAST = MB_ROW_INDEX_W'(LUMA_LAST_ROW);
  localparam logic [ROW_COUNT_W-1:0] LUMA_PRIME = ROW_COUNT_W'(LUMA_PRIME_ROWS);
  localparam logic [ROW_COUNT_W-1:0] CHROMA_PRIME = ROW_COUNT_W'(CHROMA_PRIME_ROWS);
  localparam logic [OUT_COUNT_W-1:0] OUT_LIMIT = OUT_COUNT_W'(OUT_DEPTH);

  state_e state;
  logic   clock_enable;
  logic   clk_unit;
  logic   abort;
  logic   take;
  logic   take_inter;
  logic   finish;
  logic   done_pulse;

  assign abort = frame.abort;

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------

  // The done pulse keeps the gate open for the edge that clears it
  assign clock_enable = (state != ST_IDLE) || stage.start || done_pulse || abort;

  pav_clk_gate u_clk_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (clock_enable),
      .test_enable(1'b0),
      .clk_gated  (clk_unit)
  );

  // ---------------------------------------------------------------------------
  // Macroblock control
  // ---------------------------------------------------------------------------

  logic [MB_X_W-1:0] mb_x;
  logic [MB_Y_W-1:0] mb_y;
  mv_t  [       3:0] vectors;
  logic              decided_inter;
  logic              decided_tall;
  logic              decided_split;

  always_comb begin
    decided_inter = 1'b1;
    decided_tall  = 1'b0;
    decided_split = 1'b0;
    case (decision.decision.mb_type)
      MB_P_SKIP, MB_P_16X16: decided_tall = 1'b1;
      MB_P_16X8: ;
      MB_P_8X16: begin
        decided_tall  = 1'b1;
        decided_split = 1'b1;
      end
      MB_P_8X8: decided_split = 1'b1;
      MB_I_16X16, MB_I_4X4, MB_I_PCM: decided_inter = 1'b0;
      default: decided_inter = 1'b0;
    endcase
  end

  assign take              = (state == ST_DECISION) && decision.valid;
  assign take_inter        = take && decided_inter;
  assign decision.mc_taken = take;

  always_ff @(posedge clk_unit) begin
    if (!rst_n || abort) begin
      state      <= ST_IDLE;
      done_pulse <= 1'b0;
    end else begin
      done_pulse <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (stage.start) state <= ST_DECISION;
        end
        ST_DECISION: begin
          if (take && !decided_inter) begin
            state      <= ST_IDLE;
            done_pulse <= 1'b1;
          end else if (take) begin
            state <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (finish) begin
            state      <= ST_IDLE;
            done_pulse <= 1'b1;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_unit) begin
    if (stage.start) begin
      mb_x <= stage.mb.x;
      mb_y <= stage.mb.y;
    end
    if (take) begin
      vectors <= decision.decision.vectors;
    end
  end

  assign stage.done = done_pulse;
  assign stage.busy = (state != ST_IDLE);

  // ---------------------------------------------------------------------------
  // Window reads
  // ---------------------------------------------------------------------------

  // Responses cannot be held back, so the filters never stall. A read that
  // completes an output row is issued only when the row has a place in the
  // output FIFO, counted from the issue until the row is written there.
  logic                     req_active;
  logic                     req_chroma;
  logic                     req_bottom;
  logic   [ROW_COUNT_W-1:0] req_row;
  logic                     req_side;
  logic                     req_split;
  logic                     req_produce;
  logic                     req_load;
  logic                     out_room;
  logic   [OUT_COUNT_W-1:0] pending;
  logic   [OUT_COUNT_W-1:0] out_count;
  logic                     out_push;
  logic                     feed;
  mv_t                      req_vector;
  coord_t                   next_x;
  coord_t                   next_y;

  pav_mc_seq u_req_seq (
      .clk        (clk_unit),
      .rst_n      (rst_n),
      .clear      (abort),
      .start      (take_inter),
      .start_tall (decided_tall),
      .start_split(decided_split),
      .advance    (req_load),
      .active     (req_active),
      .chroma     (req_chroma),
      .bottom     (req_bottom),
      .row        (req_row),
      .side       (req_side),
      .split      (req_split)
  );

  // Partition origin plus the integer part of its vector
  always_comb begin
    coord_t origin_x;
    coord_t row_y;
    req_vector = vectors[{req_bottom, req_side}];
    origin_x   = coord_t'({mb_x, 4'b0}) + coord_t'({req_side, 3'b0});
    row_y      = coord_t'(req_row);
    if (req_chroma) begin
      next_x = origin_x + ((coord_t'(req_vector.x) >>> 3) <<< 1);
      next_y = coord_t'({mb_y, 3'b0}) + coord_t'({req_bottom, 2'b0}) +
          (coord_t'(req_vector.y) >>> 3) + row_y;
    end else begin
      next_x = origin_x + (coord_t'(req_vector.x) >>> 2) - LUMA_REACH;
      next_y = coord_t'({mb_y, 4'b0}) + coord_t'({req_bottom, 3'b0}) +
          (coord_t'(req_vector.y) >>> 2) - LUMA_REACH + row_y;
    end
  end

  assign req_produce = (req_chroma ? (req_row >= CHROMA_PRIME) : (req_row >= LUMA_PRIME)) &&
      (!req_split || req_side);
  assign out_room = (pending + out_count) < OUT_LIMIT;
  assign req_load = req_active && (!req_produce || out_room) && (!win.req_valid || win.req_ready);

  always_ff @(posedge clk_unit) begin
    if (!rst_n || abort) begin
      win.req_valid <= 1'b0;
      pending       <= '0;
    end else begin
      if (req_load) begin
        win.req_valid <= 1'b1;
      end else if (win.req_ready) begin
        win.req_valid <= 1'b0;
      end
      pending <= pending + OUT_COUNT_W'(req_load && req_produce) - OUT_COUNT_W'(out_push);
    end
  end

  always_ff @(posedge clk_unit) begin
    if (req_load) begin
      win.req_chroma <= req_chroma;
      win.req_x      <= next_x;
      win.req_y      <= next_y;
    end
  end

  // ---------------------------------------------------------------------------
  // Filter rows
  // ---------------------------------------------------------------------------

  // Responses replay the read order. The left read of a split row waits in
  // the hold register for the right one.
  logic                              feed_active;
  logic                              feed_chroma;
  logic                              feed_bottom;
  logic        [    ROW_COUNT_W-1:0] feed_row;
  logic                              feed_side;
  logic                              feed_split;
  logic                              feed_hold;
  logic        [HALF_IN*PIXEL_W-1:0] hold;
  logic        [HALF_IN*PIXEL_W-1:0] resp_left;
  logic        [HALF_IN*PIXEL_W-1:0] resp_right;
  logic                              row_valid;
  filter_row_t                       row_q;
  mv_t                               left_vector;
  mv_t                               right_vector;

  pav_mc_seq u_feed_seq (
      .clk        (clk_unit),
      .rst_n      (rst_n),
      .clear      (abort),
      .start      (take_inter),
      .start_tall (decided_tall),
      .start_split(decided_split),
      .advance    (feed),
      .active     (feed_active),
      .chroma     (feed_chroma),
      .bottom     (feed_bottom),
      .row        (feed_row),
      .side       (feed_side),
      .split      (feed_split)
  );

  assign feed         = win.resp_valid;
  assign feed_hold    = feed_split && !feed_side;
  assign resp_left    = win.resp_data[HALF_IN*PIXEL_W-1:0];
  assign resp_right   = win.resp_data[RIGHT_OFFSET*PIXEL_W+:HALF_IN*PIXEL_W];
  assign left_vector  = vectors[{feed_bottom, 1'b0}];
  assign right_vector = vectors[{feed_bottom, feed_split}];

  always_ff @(posedge clk_unit) begin
    if (!rst_n || abort) begin
      row_valid <= 1'b0;
    end else begin
      row_valid <= feed && !feed_hold;
    end
  end

  always_ff @(posedge clk_unit) begin
    if (feed && feed_hold) begin
      hold <= resp_left;
    end
    row_q.chroma     <= feed_chroma;
    row_q.produce    <= feed_chroma ? (feed_row >= CHROMA_PRIME) : (feed_row >= LUMA_PRIME);
    row_q.phase[0].x <= left_vector.x[2:0];
    row_q.phase[0].y <= left_vector.y[2:0];
    row_q.phase[1].x <= right_vector.x[2:0];
    row_q.phase[1].y <= right_vector.y[2:0];
    if (feed_split) begin
      row_q.samples[0] <= hold;
      row_q.samples[1] <= resp_left;
    end else begin
      row_q.samples[0] <= resp_left;
      row_q.samples[1] <= resp_right;
    end
  end

  // ---------------------------------------------------------------------------
  // Interpolation
  // ---------------------------------------------------------------------------

  // Chroma is read first and its pipeline is no longer than the luma one, so
  // a chroma row never reaches the output in the same cycle as a luma row.
  logic             luma_valid;
  logic [ROW_W-1:0] luma_data;
  logic             chroma_valid;
  logic [ROW_W-1:0] chroma_data;

  pav_mc_luma u_luma (
      .clk       (clk_unit),
      .rst_n     (rst_n),
      .clear     (abort),
      .in_valid  (row_valid && !row_q.chroma),
      .in_produce(row_q.produce),
      .in_phase  (row_q.phase),
      .in_samples(row_q.samples),
      .out_valid (luma_valid),
      .out_data  (luma_data)
  );

  pav_mc_chroma u_chroma (
      .clk       (clk_unit),
      .rst_n     (rst_n),
      .clear     (abort),
      .in_valid  (row_valid && row_q.chroma),
      .in_produce(row_q.produce),
      .in_phase  (row_q.phase),
      .in_samples(row_q.samples),
      .out_valid (chroma_valid),
      .out_data  (chroma_data)
  );

  // ---------------------------------------------------------------------------
  // Prediction rows
  // ---------------------------------------------------------------------------

  // Rows leave in the order CbCr 16 to 23, then luma 0 to 15
  logic [MB_ROW_INDEX_W-1:0] out_row;
  logic [MB_ROW_INDEX_W-1:0] pred_row;
  logic [         ROW_W-1:0] pred_data;
  logic                      out_empty;
  logic                      out_full;
  logic                      pred_pop;

  assign out_push = luma_valid || chroma_valid;

  always_ff @(posedge clk_unit) begin
    if (!rst_n || abort || take) begin
      out_row <= ROW_FIRST;
    end else if (out_push) begin
      out_row <= (out_row == ROW_WRAP) ? '0 : out_row + 1'b1;
    end
  end

  pav_fifo #(
      .WIDTH(MB_ROW_INDEX_W + ROW_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk_unit),
      .rst_n    (rst_n),
      .clear    (abort),
      .push     (out_push),
      .push_data({out_row, luma_valid ? luma_data : chroma_data}),
      .pop      (pred_pop),
      .pop_data ({pred_row, pred_data}),
      .empty    (out_empty),
      .full     (out_full),
      .count    (out_count)
  );

  assign pred.valid = !out_empty;
  assign pred.row   = pred_row;
  assign pred.data  = pred_data;
  assign pred.last  = (pred_row == ROW_LAST);
  assign pred_pop   = pred.valid && pred.ready;
  assign finish     = pred_pop && pred.last;

  // Configuration is not needed, only the frame events
  logic unused;
  assign unused = ^{frame.cfg, frame.frame_start, frame.frame_active, stage.mb.index,
                    stage.mb.first_in_row, stage.mb.last_in_row, stage.mb.last_in_frame, stage.slot,
                    decision.decision.mvds, decision.decision.skip_allowed, decision.decision.intra16_mode,
                    decision.decision.chroma_mode, decision.decision.intra4_modes,
                    decision.decision.qp, decision.decision.intra,
                    win.resp_data[WIN_READ_W-1:RIGHT_OFFSET*PIXEL_W+HALF_IN*PIXEL_W]};

endmodule
