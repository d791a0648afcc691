// -----------------------------------------------------------------------------
// pav_intra.sv
// Intra 16x16, chroma and 4x4 search, stage S2
// -----------------------------------------------------------------------------

module pav_intra
  import pav_pkg::*;
  import pav_intra_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
          pav_frame_if.unit            frame,
          pav_stage_if.unit            stage,
          pav_src_rd_if.reader         src,
          pav_line_rd_if.reader        line,
          pav_mode_rd_if.reader        top_modes,
          pav_ime_out_if.consumer      ime_out,
          pav_s2_out_if.intra_producer out
);

  localparam logic [MB_ROW_INDEX_W-1:0] LAST_ROW = MB_ROW_INDEX_W'(MB_ROWS - 1);
  localparam int OUTSTANDING_W = 6;
  localparam logic [BLOCKS_4X4-1:0][3:0] INTRA4_MODES = '{default: MODE4_DC};
  localparam logic [MB_ROW_INDEX_W-1:0] CHROMA_FIRST_ROW = MB_ROW_INDEX_W'(unsigned'(MB_SIZE));
  localparam logic [STORE_ADDR_W-1:0] CHROMA_ADDR = STORE_ADDR_W'(unsigned'(LUMA_BANDS));

  // Entry of a macroblock that was not searched (early skip)
  localparam intra_result_t NOT_SEARCHED = '{
      intra16_mode: I16_DC,
      intra16_cost: '0,
      chroma_mode: CHROMA_DC,
      chroma_cost: '0,
      intra4_modes: INTRA4_MODES,
      intra4_cost: '0
  };

  typedef enum logic [2:0] {
    S_IDLE,
    S_LOAD,
    S_SETUP,
    S_SCORE,
    S_ABORT
  } state_e;

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------

  state_e state;
  logic   clk_unit;
  logic   done_pulse;
  logic   clock_enable;

  // Frame events open the gate for the edge that clears the held left column
  assign clock_enable = (state != S_IDLE) || stage.start || done_pulse || frame.frame_start ||
      frame.abort;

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

  logic [    MB_X_W-1:0] mb_x;
  logic [MB_INDEX_W-1:0] mb_index;
  logic                  slot;
  logic                  avail_top;
  logic                  avail_left;
  logic                  avail_top_right;
  logic                  top_right_unrefreshed;
  logic [      QP_W-1:0] mb_qp;
  logic                  early_skip;
  logic                  left_held;
  logic                  held_valid;
  logic [MB_INDEX_W-1:0] held_index;
  logic [MB_INDEX_W-1:0] left_index;
  logic                  accept;

  // The entry of an I picture may be left over from an earlier P picture
  assign early_skip = (frame.cfg.frame_type == FRAME_P) && ime_out.entry[stage.slot].early_skip;
  assign left_index = stage.mb.index - 1'b1;
  assign left_held  = held_valid && (held_index == left_index);
  assign accept     = stage.start && !frame.abort && (state == S_IDLE);

  // ---------------------------------------------------------------------------
  // Source reads: left macroblock column when not held, then the macroblock
  // ---------------------------------------------------------------------------

  // An early-skip macroblock is not read in its own turn, so the next one reads
  // that slot again for its left column. The source buffer must therefore keep
  // slot n - 1 until the intra search has finished macroblock n.

  logic                      issue_active;
  logic                      issue_left;
  logic [MB_ROW_INDEX_W-1:0] issue_row;
  logic                      resp_left;
  logic [MB_ROW_INDEX_W-1:0] resp_row;
  logic [   ROW_COUNT_W-1:0] rows_ready;
  logic [ OUTSTANDING_W-1:0] source_outstanding;
  logic                      src_handshake;

  assign src.req_valid = issue_active;
  assign src.req_slot  = issue_left ? mb_index[SRC_SLOT_W-1:0] - 1'b1 : mb_index[SRC_SLOT_W-1:0];
  assign src.req_row   = issue_row;
  assign src_handshake = src.req_valid && src.req_ready;

  // The window cache drops every source read in flight at an abort, so the
  // count restarts from zero there instead of waiting for answers
  always_ff @(posedge clk_unit) begin
    if (!rst_n || frame.abort) begin
      source_outstanding <= '0;
    end else begin
      source_outstanding <= source_outstanding + OUTSTANDING_W'(src_handshake) -
          OUTSTANDING_W'(src.resp_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Line buffer read
  // ---------------------------------------------------------------------------

  // The entry of column mb_x, then that of mb_x + 1 for the top-right samples
  logic       line_pending;
  logic       right_pending;
  logic [1:0] line_outstanding;
  logic [1:0] line_answers;
  logic [1:0] line_expected;
  logic       modes_pending;
  logic       modes_outstanding;
  logic       top_ready;

  assign line.req_valid = line_pending || right_pending;
  assign line.req_mb_x = line_pending ? mb_x : mb_x + 1'b1;
  assign line_expected = 2'(avail_top) + 2'(avail_top_right);
  assign top_ready = (line_answers == line_expected) && !modes_outstanding && !modes_pending;

  assign top_modes.req_valid = modes_pending;
  assign top_modes.req_mb_x = mb_x;

  // ---------------------------------------------------------------------------
  // Neighbour samples
  // ---------------------------------------------------------------------------

  logic        [    MB_SIZE-1:0][SAMPLE_W-1:0] top_luma;
  logic        [            3:0][SAMPLE_W-1:0] top_right_luma;
  edge_modes_t                                 top_edge_modes;
  edge_modes_t                                 left_edge_modes;
  logic        [    MB_SIZE-1:0][SAMPLE_W-1:0] top_chroma;
  logic        [   SAMPLE_W-1:0]               top_left_luma;
  logic        [   SAMPLE_W-1:0]               top_left_cb;
  logic        [   SAMPLE_W-1:0]               top_left_cr;
  logic        [    MB_SIZE-1:0][SAMPLE_W-1:0] left_luma;
  logic        [CHROMA_SIZE-1:0][SAMPLE_W-1:0] left_cb;
  logic        [CHROMA_SIZE-1:0][SAMPLE_W-1:0] left_cr;
  logic        [    MB_SIZE-1:0][SAMPLE_W-1:0] next_left_luma;
  logic        [CHROMA_SIZE-1:0][SAMPLE_W-1:0] next_left_cb;
  logic        [CHROMA_SIZE-1:0][SAMPLE_W-1:0] next_left_cr;
  logic        [   SAMPLE_W-1:0]               row_last;
  logic        [   SAMPLE_W-1:0]               row_last_cb;
  logic        [   SAMPLE_W-1:0]               row_last_cr;
  logic        [            2:0]               chroma_row;

  assign row_last    = src.resp_data[ROW_W-1-:SAMPLE_W];
  assign row_last_cb = src.resp_data[ROW_W-1-SAMPLE_W-:SAMPLE_W];
  assign row_last_cr = src.resp_data[ROW_W-1-:SAMPLE_W];
  assign chroma_row  = 3'(resp_row - CHROMA_FIRST_ROW);

  always_ff @(posedge clk_unit) begin
    if (line.resp_valid && (line_answers != '0)) begin
      top_right_luma <= line.resp_luma[4*SAMPLE_W-1:0];
    end
    if (top_modes.resp_valid) top_edge_modes <= top_modes.resp_modes;
  end

  always_ff @(posedge clk_unit) begin
    if (line.resp_valid && (line_answers == '0)) begin
      top_luma      <= row_samples_t'(line.resp_luma);
      top_chroma    <= row_samples_t'(line.resp_chroma);
      top_left_luma <= line.resp_luma_top_left;
      top_left_cb   <= line.resp_chroma_top_left[SAMPLE_W-1:0];
      top_left_cr   <= line.resp_chroma_top_left[2*SAMPLE_W-1:SAMPLE_W];
    end
  end

  // Right column of every row: the left neighbour of this or the next macroblock
  always_ff @(posedge clk_unit) begin
    if (accept && left_held) begin
      left_luma <= next_left_luma;
      left_cb   <= next_left_cb;
      left_cr   <= next_left_cr;
    end else if (src.resp_valid && resp_left) begin
      if (resp_row < CHROMA_FIRST_ROW) begin
        left_luma[resp_row[3:0]] <= row_last;
      end else begin
        left_cb[chroma_row] <= row_last_cb;
        left_cr[chroma_row] <= row_last_cr;
      end
    end
  end

  always_ff @(posedge clk_unit) begin
    if (src.resp_valid && !resp_left) begin
      if (resp_row < CHROMA_FIRST_ROW) begin
        next_left_luma[resp_row[3:0]] <= row_last;
      end else begin
        next_left_cb[chroma_row] <= row_last_cb;
        next_left_cr[chroma_row] <= row_last_cr;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Source store, four banks by row modulo 4
  // ---------------------------------------------------------------------------

  logic                    store_read;
  logic [STORE_ADDR_W-1:0] store_addr;
  logic                    pred_read;
  logic [STORE_ADDR_W-1:0] pred_addr;
  logic                    intra4_read;
  logic [             1:0] intra4_band;
  logic [       ROW_W-1:0] store_rows  [STORE_BANKS];
  logic [STORE_ADDR_W-1:0] write_addr;

  assign write_addr = resp_row[4] ? CHROMA_ADDR + STORE_ADDR_W'(resp_row[2]) :
      STORE_ADDR_W'(resp_row[3:2]);

  assign store_read = pred_read || intra4_read;
  assign store_addr = intra4_read ? STORE_ADDR_W'(intra4_band) : pred_addr;

  for (genvar bank = 0; bank < STORE_BANKS; bank++) begin : g_store
    pav_ram_tp #(
        .WIDTH(ROW_W),
        .DEPTH(STORE_DEPTH)
    ) u_store (
        .clk    (clk_unit),
        .wr_sel (src.resp_valid && !resp_left && (resp_row[1:0] == 2'(unsigned'(bank)))),
        .wr_addr(write_addr),
        .wr_data(src.resp_data),
        .wr_mask({ROW_W{1'b1}}),
        .rd_sel (store_read),
        .rd_addr(store_addr),
        .rd_data(store_rows[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Neighbour terms, prediction, SATD and mode choice
  // ---------------------------------------------------------------------------

  logic                                          params_start;
  logic                                          params_ready;
  logic                                          pred_start;
  logic                                          pred_busy;
  logic                                          score_clear;
  logic          [   SAMPLE_W-1:0]               dc_luma;
  logic          [BAND_BLOCKS-1:0][SAMPLE_W-1:0] dc_cb;
  logic          [BAND_BLOCKS-1:0][SAMPLE_W-1:0] dc_cr;
  plane_terms_t                                  column_terms   [SETS];
  plane_terms_t                                  band_terms     [SETS];
  plane_terms_t                                  sample_x       [SETS];
  plane_terms_t                                  sample_y       [SETS];
  logic                                          diff_valid;
  block_tag_t                                    diff_tag;
  block_diffs_t                                  diffs;
  logic                                          satd_valid;
  block_tag_t                                    satd_tag;
  logic          [     SATD_W-1:0]               satd;
  logic                                          score_finished;
  intra16_mode_e                                 luma_mode;
  logic          [     COST_W-1:0]               luma_cost;
  chroma_mode_e                                  chroma_mode;
  logic          [     COST_W-1:0]               chroma_cost;

  pav_intra_params u_params (
      .clk          (clk_unit),
      .rst_n        (rst_n),
      .flush        (frame.abort),
      .start        (params_start),
      .avail_top    (avail_top),
      .avail_left   (avail_left),
      .top_luma     (top_luma),
      .top_chroma   (top_chroma),
      .top_left_luma(top_left_luma),
      .top_left_cb  (top_left_cb),
      .top_left_cr  (top_left_cr),
      .left_luma    (left_luma),
      .left_cb      (left_cb),
      .left_cr      (left_cr),
      .ready        (params_ready),
      .dc_luma      (dc_luma),
      .dc_cb        (dc_cb),
      .dc_cr        (dc_cr),
      .column_terms (column_terms),
      .band_terms   (band_terms),
      .sample_x     (sample_x),
      .sample_y     (sample_y)
  );

  pav_intra_pred u_pred (
      .clk         (clk_unit),
      .rst_n       (rst_n),
      .flush       (frame.abort),
      .start       (pred_start),
      .hold        (intra4_read),
      .avail_top   (avail_top),
      .avail_left  (avail_left),
      .rows_ready  (rows_ready),
      .top_luma    (top_luma),
      .top_chroma  (top_chroma),
      .left_luma   (left_luma),
      .left_cb     (left_cb),
      .left_cr     (left_cr),
      .dc_luma     (dc_luma),
      .dc_cb       (dc_cb),
      .dc_cr       (dc_cr),
      .column_terms(column_terms),
      .band_terms  (band_terms),
      .sample_x    (sample_x),
      .sample_y    (sample_y),
      .store_read  (pred_read),
      .store_addr  (pred_addr),
      .store_rows  (store_rows),
      .busy        (pred_busy),
      .out_valid   (diff_valid),
      .out_tag     (diff_tag),
      .out_diffs   (diffs)
  );

  pav_intra_satd u_satd (
      .clk      (clk_unit),
      .rst_n    (rst_n),
      .flush    (frame.abort),
      .in_valid (diff_valid),
      .in_tag   (diff_tag),
      .in_diffs (diffs),
      .out_valid(satd_valid),
      .out_tag  (satd_tag),
      .out_satd (satd)
  );

  pav_intra_score u_score (
      .clk        (clk_unit),
      .rst_n      (rst_n),
      .flush      (frame.abort),
      .clear      (score_clear),
      .in_valid   (satd_valid),
      .in_tag     (satd_tag),
      .in_satd    (satd),
      .finished   (score_finished),
      .luma_mode  (luma_mode),
      .luma_cost  (luma_cost),
      .chroma_mode(chroma_mode),
      .chroma_cost(chroma_cost)
  );

  // ---------------------------------------------------------------------------
  // Intra 4x4 search
  // ---------------------------------------------------------------------------

  logic                               intra4_busy;
  logic                               intra4_finished;
  logic [BLOCKS_4X4-1:0][MODE4_W-1:0] intra4_modes;
  logic [    COST_W-1:0]              intra4_cost;

  pav_intra4 u_intra4 (
      .clk            (clk_unit),
      .rst_n          (rst_n),
      .flush          (frame.abort),
      .start          (params_start),
      .qp             (mb_qp),
      .clip_levels    (frame.cfg.coding.entropy_mode == ENTROPY_CAVLC),
      .avail_top      (avail_top),
      .avail_left     (avail_left),
      .avail_top_right(avail_top_right),
      .unrefreshed    (top_right_unrefreshed),
      .top_luma       (top_luma),
      .top_right_luma (top_right_luma),
      .top_left_luma  (top_left_luma),
      .left_luma      (left_luma),
      .left_modes     (left_edge_modes),
      .top_modes      (top_edge_modes),
      .rows_ready     (rows_ready),
      .store_read     (intra4_read),
      .store_band     (intra4_band),
      .store_rows     (store_rows),
      .busy           (intra4_busy),
      .finished       (intra4_finished),
      .modes          (intra4_modes),
      .cost           (intra4_cost)
  );

  // ---------------------------------------------------------------------------
  // Hand-off entries
  // ---------------------------------------------------------------------------

  intra_result_t entries        [2];
  intra_result_t searched;
  logic          write_searched;
  logic          write_skipped;

  assign searched = '{
          intra16_mode: luma_mode,
          intra16_cost: luma_cost,
          chroma_mode: chroma_mode,
          chroma_cost: chroma_cost,
          intra4_modes: intra4_modes,
          intra4_cost: intra4_cost
      };

  assign write_searched = (state == S_SCORE) && score_finished && intra4_finished && !frame.abort;
  assign write_skipped = accept && early_skip;

  // Entries are reset to the entry of a macroblock not searched, because the
  // intra 4x4 fields that no search sets would else hold a power-up value
  always_ff @(posedge clk_unit) begin
    if (!rst_n) begin
      entries <= '{NOT_SEARCHED, NOT_SEARCHED};
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (write_skipped && (stage.slot == 1'(unsigned'(k)))) entries[k] <= NOT_SEARCHED;
        if (write_searched && (slot == 1'(unsigned'(k)))) entries[k] <= searched;
      end
    end
  end

  // Right block column of the last macroblock, DC after an early skip
  always_ff @(posedge clk_unit) begin
    if (write_skipped) begin
      left_edge_modes <= '{default: MODE4_DC};
    end else if (write_searched) begin
      for (int k = 0; k < 4; k++) left_edge_modes[k] <= intra4_modes[4*k+3];
    end
  end

  assign out.intra[0] = entries[0];
  assign out.intra[1] = entries[1];

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  assign stage.done   = done_pulse;
  assign stage.busy   = (state != S_IDLE);

  always_ff @(posedge clk_unit) begin
    if (!rst_n) begin
      state             <= S_IDLE;
      done_pulse        <= 1'b0;
      held_valid        <= 1'b0;
      held_index        <= '0;
      issue_active      <= 1'b0;
      issue_left        <= 1'b0;
      issue_row         <= '0;
      resp_left         <= 1'b0;
      resp_row          <= '0;
      rows_ready        <= '0;
      line_pending      <= 1'b0;
      right_pending     <= 1'b0;
      line_outstanding  <= '0;
      line_answers      <= '0;
      modes_pending     <= 1'b0;
      modes_outstanding <= 1'b0;
      params_start      <= 1'b0;
      pred_start        <= 1'b0;
      score_clear       <= 1'b0;
      mb_x              <= '0;
      mb_index          <= '0;
      slot              <= 1'b0;
      avail_top         <= 1'b0;
      avail_left        <= 1'b0;
      avail_top_right   <= 1'b0;
      top_right_unrefreshed <= 1'b0;
      mb_qp             <= '0;
    end else begin
      done_pulse   <= 1'b0;
      params_start <= 1'b0;
      pred_start   <= 1'b0;
      score_clear  <= 1'b0;

      // Line and mode reads in flight are always answered, also after an abort
      if (src_handshake) begin
        issue_row <= (issue_row == LAST_ROW) ? '0 : issue_row + 1'b1;
        if (issue_row == LAST_ROW) begin
          issue_left <= 1'b0;
          if (!issue_left) issue_active <= 1'b0;
        end
      end
      if (src.resp_valid) begin
        resp_row <= (resp_row == LAST_ROW) ? '0 : resp_row + 1'b1;
        if (resp_row == LAST_ROW) resp_left <= 1'b0;
        if (!resp_left) rows_ready <= rows_ready + 1'b1;
      end
      if (line.req_valid && line.req_ready) begin
        if (line_pending) line_pending <= 1'b0;
        else right_pending <= 1'b0;
      end
      line_outstanding <= line_outstanding + 2'(line.req_valid && line.req_ready) -
          2'(line.resp_valid);
      if (line.resp_valid) line_answers <= line_answers + 1'b1;
      if (top_modes.req_valid && top_modes.req_ready) begin
        modes_pending     <= 1'b0;
        modes_outstanding <= 1'b1;
      end
      if (top_modes.resp_valid) modes_outstanding <= 1'b0;

      if (frame.frame_start) held_valid <= 1'b0;

      if (frame.abort) begin
        held_valid <= 1'b0;
        issue_active <= 1'b0;
        line_pending <= 1'b0;
        right_pending <= 1'b0;
        modes_pending <= 1'b0;
        if (state != S_IDLE) state <= S_ABORT;
      end else begin
        case (state)
          S_IDLE: begin
            if (accept && early_skip) begin
              done_pulse <= 1'b1;
            end else if (accept) begin
              mb_x            <= stage.mb.x;
              mb_index        <= stage.mb.index;
              slot            <= stage.slot;
              avail_top       <= (stage.mb.y != '0);
              avail_left      <= (stage.mb.x != '0);
              avail_top_right <= (stage.mb.y != '0) && !stage.mb.last_in_row;
              top_right_unrefreshed <= (frame.cfg.frame_type == FRAME_P) &&
                  ime_out.entry[stage.slot].force_intra && (stage.mb.y != '0) &&
                  !stage.mb.last_in_row;
              mb_qp           <= ime_out.entry[stage.slot].qp;
              issue_active    <= 1'b1;
              issue_left      <= (stage.mb.x != '0) && !left_held;
              issue_row       <= '0;
              resp_left       <= (stage.mb.x != '0) && !left_held;
              resp_row        <= '0;
              rows_ready      <= '0;
              line_pending    <= (stage.mb.y != '0);
              right_pending   <= (stage.mb.y != '0) && !stage.mb.last_in_row;
              line_answers    <= '0;
              modes_pending   <= (stage.mb.y != '0);
              score_clear     <= 1'b1;
              state           <= S_LOAD;
            end
          end

          // Top row and left column first, for the DC and plane terms
          S_LOAD: begin
            if (top_ready && !resp_left) begin
              params_start <= 1'b1;
              state        <= S_SETUP;
            end
          end

          S_SETUP: begin
            if (params_ready) begin
              pred_start <= 1'b1;
              state      <= S_SCORE;
            end
          end

          S_SCORE: begin
            if (score_finished && intra4_finished) begin
              done_pulse <= 1'b1;
              held_valid <= 1'b1;
              held_index <= mb_index;
              state      <= S_IDLE;
            end
          end

          S_ABORT: begin
            if ((source_outstanding == '0) && (line_outstanding == '0) && !modes_outstanding &&
                !src_handshake) begin
              state <= S_IDLE;
            end
          end

          default: state <= S_IDLE;
        endcase
      end
    end
  end

endmodule
