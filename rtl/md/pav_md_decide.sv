// -----------------------------------------------------------------------------
// pav_md_decide.sv
// S3 macroblock decision, predictors and re-decision
// -----------------------------------------------------------------------------

// Exchange with motion compensation and the transform, per macroblock:
//
//  1. After stage start, valid rises with the decision and stays high, the
//     decision unchanged, until mc_taken and tq_taken have both been seen.
//     Each consumer pulses its taken once, while valid is high.
//  2. A P_Skip decision is a candidate at the exact skip vector. The
//     transform pulses skip_sad_valid with the three SADs of the real
//     prediction, and mode decision answers with one redecide_valid pulse:
//     P_Skip, which settles the macroblock, or P_L0_16x16 at the same vector.
//  3. For every other decision, and after a P_L0_16x16 answer of step 2, the
//     transform pulses length_valid once with the macroblock's CAVLC length
//     or CABAC bound. A P_L0_16x16 decision at the exact skip vector
//     (skip_allowed) whose coded_block_pattern is 0 is reported with length
//     0. Mode decision answers with one redecide_valid pulse, which settles
//     the macroblock: P_Skip for length 0, and for a macroblock that is not
//     forced and is over the limit, I_PCM under CAVLC or the unchanged
//     decision with pcm_check under CABAC. Otherwise the decision is
//     unchanged.
//  4. The redecision stays on its port until the next one. Reports may come
//     before valid has fallen. Stage done follows the settled decision and
//     the two line buffer writes, once valid has fallen.
//  5. A macroblock with pcm_check also waits for the entropy coder's verdict
//     before its last-column entry and stage done. An I_PCM verdict makes it
//     intra without vectors for every later predictor.
module pav_md_decide
  import pav_pkg::*;
  import pav_md_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       abort_frame,
    input  logic                       p_picture,
    input  logic          [ SAD_W-1:0] skip_threshold,
    input  logic          [ SAD_W-1:0] skip_threshold_chroma,
    input  logic          [      15:0] ipcm_limit,
    input  logic                       cabac,
    // Stage
    input  logic                       stage_start,
    input  logic          [MB_INDEX_W-1:0] stage_index,
    input  logic          [MB_X_W-1:0] stage_x,
    input  logic                       stage_top_row,
    input  logic                       stage_last_in_row,
    input  logic                       stage_slot,
    output logic                       stage_done,
    output logic                       stage_busy,
    // Hand-off entries of the current slot
    output logic                       slot,
    input  logic                       early_skip,
    input  logic                       force_intra,  // refresh column of rate control
    input  logic                       forced,       // frame bit limit: P_Skip in a P picture
    input  logic                       restricted,   // left of the refresh column
    input  mv_component_t              vector_limit,
    input  logic          [  QP_W-1:0] qp,
    input  fme_result_t                fme_entry,
    input  intra16_mode_e              intra16_mode,
    input  logic          [COST_W-1:0] intra16_cost,
    input  chroma_mode_e               chroma_mode,
    input  logic          [BLOCKS_4X4-1:0][3:0] intra4_modes,
    input  logic          [COST_W-1:0] intra4_cost,
    // Line buffer
    output logic                       nbr_req,
    output logic          [MB_X_W-1:0] nbr_col,
    input  logic                       nbr_resp,
    input  mv_nbr_t                    top_left,
    input  nbr_entry_t                 top,
    input  mv_nbr_t                    top_right,
    output logic                       wr_valid,
    output logic          [MB_X_W-1:0] wr_col,
    output nbr_entry_t                 wr_entry,
    // Decision exchange
    output logic                       valid,
    output mb_decision_t               decision,
    output mvd_t          [       3:0] mvds,
    output logic                       skip_allowed,
    input  logic                       mc_taken,
    input  logic                       tq_taken,
    input  logic                       length_valid,
    input  logic          [      15:0] length_bits,
    input  logic                       skip_sad_valid,
    input  logic          [ SAD_W-1:0] skip_sad_luma,
    input  logic          [ SAD_W-1:0] skip_sad_cb,
    input  logic          [ SAD_W-1:0] skip_sad_cr,
    output logic                       redecide_valid,
    output mb_decision_t               redecision,
    // CABAC I_PCM verdicts
    input  logic                       verdict_valid,
    input  logic                       verdict_pcm,
    output logic                       verdict_wait,
    output logic          [MB_INDEX_W-1:0] current_index,
    output logic          [MB_X_W-1:0] current_x,
    output logic                       report_window,
    output logic                       active
);

  typedef enum logic [3:0] {
    S_IDLE,
    S_GATHER,
    S_SKIP_VECTOR,
    S_CHOOSE,
    S_PARTITION,
    S_PREDICT,
    S_DIFFERENCE,
    S_REPORT,
    S_ANSWER_SAD,
    S_ANSWER_LENGTH,
    S_SETTLE,
    S_WRITE_LEFT,
    S_VERDICT,
    S_WRITE_LAST
  } state_e;

  typedef enum logic [3:0] {
    SRC_NONE,
    SRC_LEFT_Q1,
    SRC_LEFT_Q3,
    SRC_TOP_Q2,
    SRC_TOP_Q3,
    SRC_TOP_RIGHT_Q2,
    SRC_TOP_LEFT_Q3,
    SRC_CURRENT_Q0,
    SRC_CURRENT_Q1,
    SRC_CURRENT_Q2
  } nbr_source_e;

  localparam int SOURCES = 10;

  state_e state;
  logic [MB_INDEX_W-1:0] mb_index;
  logic [MB_X_W-1:0] mb_x;
  logic last_in_row;
  logic top_ready;
  logic cost_ready;

  // ---------------------------------------------------------------------------
  // Costs
  // ---------------------------------------------------------------------------
  logic cost_done;
  logic cost_busy;
  logic intra_wins;
  logic intra4_wins;
  logic [1:0] best_inter;

  pav_md_cost u_cost (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort_frame (abort_frame),
      .start       (stage_start && (state == S_IDLE)),
      .p_picture   (p_picture),
      .qp          (qp),
      .type_costs  (fme_entry.costs),
      .intra16_cost(intra16_cost),
      .intra4_cost (intra4_cost),
      .done        (cost_done),
      .busy        (cost_busy),
      .intra_wins  (intra_wins),
      .intra4_wins (intra4_wins),
      .best_inter  (best_inter)
  );

  // ---------------------------------------------------------------------------
  // Neighbours
  // ---------------------------------------------------------------------------
  mb_final_t left_final;
  mb_final_t current_final;
  mv_nbr_t above_left;
  nbr_entry_t above;
  mv_nbr_t above_right;
  mv_t [3:0] quadrants;
  mv_nbr_t sources[SOURCES];
  logic left_available;

  assign left_available = (mb_x != '0);

  always_ff @(posedge clk) begin
    if (state == S_IDLE && stage_start) begin
      above_left  <= '0;
      above       <= '0;
      above_right <= '0;
    end else if (state == S_GATHER && nbr_resp) begin
      above_left  <= top_left;
      above       <= top;
      above_right <= top_right;
    end
  end

  always_comb begin
    sources[SRC_NONE]         = nbr_none();
    sources[SRC_LEFT_Q1]      = nbr_of(left_available, left_final.intra, left_final.quadrants[1]);
    sources[SRC_LEFT_Q3]      = nbr_of(left_available, left_final.intra, left_final.quadrants[3]);
    sources[SRC_TOP_Q2]       = nbr_of(above.available, above.intra, above.bottom_left);
    sources[SRC_TOP_Q3]       = nbr_of(above.available, above.intra, above.bottom_right);
    sources[SRC_TOP_RIGHT_Q2] = above_right;
    sources[SRC_TOP_LEFT_Q3]  = above_left;
    sources[SRC_CURRENT_Q0]   = nbr_of(1'b1, 1'b0, quadrants[0]);
    sources[SRC_CURRENT_Q1]   = nbr_of(1'b1, 1'b0, quadrants[1]);
    sources[SRC_CURRENT_Q2]   = nbr_of(1'b1, 1'b0, quadrants[2]);
  end

  // ---------------------------------------------------------------------------
  // Exact skip vector, the H.264 standard clause 8.4.1.1
  // ---------------------------------------------------------------------------
  mv_nbr_t square_c;
  mv_t square_predictor;
  logic skip_zero;
  mv_t skip_vector;

  assign square_c = sources[SRC_TOP_RIGHT_Q2].available ? sources[SRC_TOP_RIGHT_Q2] :
      sources[SRC_TOP_LEFT_Q3];

  always_ff @(posedge clk) begin
    if (state == S_SKIP_VECTOR) begin
      square_predictor <= predict_mv(
          sources[SRC_LEFT_Q1], sources[SRC_TOP_Q2], square_c, SHAPE_SQUARE, 1'b0
      );
      skip_zero <= !sources[SRC_LEFT_Q1].available || !sources[SRC_TOP_Q2].available ||
          (sources[SRC_LEFT_Q1].ref0 && (sources[SRC_LEFT_Q1].mv == '0)) ||
          (sources[SRC_TOP_Q2].ref0 && (sources[SRC_TOP_Q2].mv == '0));
    end
  end

  assign skip_vector = skip_zero ? '0 : square_predictor;

  // A forced macroblock left of the refresh column whose skip vector reads
  // unrefreshed samples falls back to forced intra
  logic skip_over_limit;

  assign skip_over_limit = restricted && (skip_vector.x > vector_limit);

  // ---------------------------------------------------------------------------
  // Type and partition vectors
  // ---------------------------------------------------------------------------
  mb_type_e mb_type;
  mv_t [3:0] part_vectors;
  logic [PART_COUNT_W-1:0] part_count;
  logic [1:0] part_index;
  logic forced_intra16;
  logic forced_intra16_choice;

  // Forced macroblocks that must be intra, the others are P_Skip
  assign forced_intra16_choice = forced && (!p_picture || force_intra || skip_over_limit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mb_type        <= MB_I_16X16;
      part_count     <= '0;
      forced_intra16 <= 1'b0;
    end else if (state == S_CHOOSE) begin
      part_vectors   <= '0;
      forced_intra16 <= forced_intra16_choice;
      if (forced_intra16_choice) begin
        mb_type    <= MB_I_16X16;
        part_count <= '0;
      end else if (!p_picture || force_intra) begin
        mb_type    <= intra4_wins ? MB_I_4X4 : MB_I_16X16;
        part_count <= '0;
      end else if (early_skip || forced) begin
        mb_type         <= MB_P_SKIP;
        part_count      <= PART_COUNT_W'(1);
        part_vectors[0] <= skip_vector;
      end else if (intra_wins) begin
        mb_type    <= intra4_wins ? MB_I_4X4 : MB_I_16X16;
        part_count <= '0;
      end else begin
        case (best_inter)
          2'd0: begin
            mb_type         <= MB_P_16X16;
            part_count      <= PART_COUNT_W'(1);
            part_vectors[0] <= fme_entry.vectors[0];
          end
          2'd1: begin
            mb_type         <= MB_P_16X8;
            part_count      <= PART_COUNT_W'(2);
            part_vectors[0] <= fme_entry.vectors[1];
            part_vectors[1] <= fme_entry.vectors[2];
          end
          2'd2: begin
            mb_type         <= MB_P_8X16;
            part_count      <= PART_COUNT_W'(2);
            part_vectors[0] <= fme_entry.vectors[3];
            part_vectors[1] <= fme_entry.vectors[4];
          end
          default: begin
            mb_type    <= MB_P_8X8;
            part_count <= PART_COUNT_W'(4);
            for (int part = 0; part < 4; part++) begin
              part_vectors[part] <= fme_entry.vectors[5+part];
            end
          end
        endcase
      end
    end
  end

  // Quadrant vectors, raster order
  always_comb begin
    case (mb_type)
      MB_P_16X8: quadrants = {part_vectors[1], part_vectors[1], part_vectors[0], part_vectors[0]};
      MB_P_8X16: quadrants = {part_vectors[1], part_vectors[0], part_vectors[1], part_vectors[0]};
      MB_P_8X8:  quadrants = part_vectors;
      default:   quadrants = {part_vectors[0], part_vectors[0], part_vectors[0], part_vectors[0]};
    endcase
  end

  // ---------------------------------------------------------------------------
  // Partition predictors, the H.264 standard clause 8.4.1.3
  // ---------------------------------------------------------------------------
  nbr_source_e source_a;
  nbr_source_e source_b;
  nbr_source_e source_c;
  nbr_source_e source_d;
  pred_shape_e shape;
  logic second;
  mv_nbr_t partition_c;
  mv_t [3:0] predictors;

  // Neighbours A, B, C and D of each partition in coding order
  always_comb begin
    source_a = SRC_LEFT_Q1;
    source_b = SRC_TOP_Q2;
    source_c = SRC_TOP_RIGHT_Q2;
    source_d = SRC_TOP_LEFT_Q3;
    shape    = SHAPE_SQUARE;
    second   = part_index[0];
    case (mb_type)
      MB_P_16X8: begin
        shape = SHAPE_16X8;
        if (part_index[0]) begin
          source_a = SRC_LEFT_Q3;
          source_b = SRC_CURRENT_Q0;
          source_c = SRC_NONE;
          source_d = SRC_LEFT_Q1;
        end
      end
      MB_P_8X16: begin
        shape = SHAPE_8X16;
        if (part_index[0]) begin
          source_a = SRC_CURRENT_Q0;
          source_b = SRC_TOP_Q3;
          source_c = SRC_TOP_RIGHT_Q2;
          source_d = SRC_TOP_Q2;
        end else begin
          source_c = SRC_TOP_Q3;
        end
      end
      MB_P_8X8: begin
        case (part_index)
          2'd0: begin
            source_c = SRC_TOP_Q3;
          end
          2'd1: begin
            source_a = SRC_CURRENT_Q0;
            source_b = SRC_TOP_Q3;
            source_c = SRC_TOP_RIGHT_Q2;
            source_d = SRC_TOP_Q2;
          end
          2'd2: begin
            source_a = SRC_LEFT_Q3;
            source_b = SRC_CURRENT_Q0;
            source_c = SRC_CURRENT_Q1;
            source_d = SRC_LEFT_Q1;
          end
          default: begin
            source_a = SRC_CURRENT_Q2;
            source_b = SRC_CURRENT_Q1;
            source_c = SRC_NONE;
            source_d = SRC_CURRENT_Q0;
          end
        endcase
      end
      default: ;
    endcase
    partition_c = sources[source_c].available ? sources[source_c] : sources[source_d];
  end

  // Neighbours registered ahead of the predictor for timing
  mv_nbr_t selected_a;
  mv_nbr_t selected_b;
  mv_nbr_t selected_c;
  pred_shape_e selected_shape;
  logic selected_second;
  logic [1:0] selected_index;
  logic selected_valid;

  always_ff @(posedge clk) begin
    selected_a      <= sources[source_a];
    selected_b      <= sources[source_b];
    selected_c      <= partition_c;
    selected_shape  <= shape;
    selected_second <= second;
    selected_index  <= part_index;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort_frame) begin
      selected_valid <= 1'b0;
    end else begin
      selected_valid <= (state == S_PARTITION);
    end
  end

  always_ff @(posedge clk) begin
    if (state == S_CHOOSE) begin
      predictors <= '0;
    end else if (selected_valid) begin
      predictors[selected_index] <=
          predict_mv(selected_a, selected_b, selected_c, selected_shape, selected_second);
    end
  end

  always_ff @(posedge clk) begin
    if (state == S_DIFFERENCE) begin
      for (int part = 0; part < 4; part++) begin
        if (part < int'(part_count)) begin
          mvds[part].x <= MVD_W'(part_vectors[part].x) - MVD_W'(predictors[part].x);
          mvds[part].y <= MVD_W'(part_vectors[part].y) - MVD_W'(predictors[part].y);
        end else begin
          mvds[part] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  logic mc_seen;
  logic tq_seen;
  logic expect_sad;
  logic sad_pass;
  logic over_limit;
  logic zero_length;
  logic both_taken;
  logic flagged;
  logic verdict_seen;
  logic verdict_seen_pcm;
  logic [15:0] limit;
  mb_decision_t formed;

  // The limit under CABAC is capped, which bounds the bytes the entropy coder
  // holds back for a flagged macroblock
  assign limit = (cabac && (ipcm_limit > unsigned'(16'(IPCM_LIMIT_CABAC_CAP)))) ?
      16'(IPCM_LIMIT_CABAC_CAP) : ipcm_limit;

  assign both_taken = (mc_seen || mc_taken) && (tq_seen || tq_taken);

  always_ff @(posedge clk) begin
    if (!rst_n || abort_frame) begin
      state          <= S_IDLE;
      top_ready      <= 1'b0;
      cost_ready     <= 1'b0;
      part_index     <= '0;
      nbr_req        <= 1'b0;
      wr_valid       <= 1'b0;
      valid          <= 1'b0;
      mc_seen        <= 1'b0;
      tq_seen        <= 1'b0;
      expect_sad     <= 1'b0;
      redecide_valid <= 1'b0;
      stage_done     <= 1'b0;
    end else begin
      nbr_req        <= 1'b0;
      wr_valid       <= 1'b0;
      redecide_valid <= 1'b0;
      stage_done     <= 1'b0;
      if (cost_done) begin
        cost_ready <= 1'b1;
      end

      // Presented until both consumers took it
      if (valid) begin
        if (mc_taken) mc_seen <= 1'b1;
        if (tq_taken) tq_seen <= 1'b1;
        if (both_taken) valid <= 1'b0;
      end

      case (state)
        S_IDLE: begin
          if (stage_start) begin
            nbr_req    <= p_picture && !stage_top_row;
            top_ready  <= !p_picture || stage_top_row;
            cost_ready <= 1'b0;
            state      <= S_GATHER;
          end
        end
        S_GATHER: begin
          if (nbr_resp) begin
            top_ready <= 1'b1;
          end
          if (top_ready && cost_ready) begin
            state <= S_SKIP_VECTOR;
          end
        end
        S_SKIP_VECTOR: begin
          state <= S_CHOOSE;
        end
        S_CHOOSE: begin
          part_index <= '0;
          state      <= S_PARTITION;
        end
        S_PARTITION: begin
          part_index <= part_index + 2'd1;
          if ({1'b0, part_index} + 1'b1 >= part_count) begin
            state <= S_PREDICT;
          end
        end
        S_PREDICT: begin
          state <= S_DIFFERENCE;
        end
        S_DIFFERENCE: begin
          valid      <= 1'b1;
          mc_seen    <= 1'b0;
          tq_seen    <= 1'b0;
          expect_sad <= (mb_type == MB_P_SKIP);
          state      <= S_REPORT;
        end
        S_REPORT: begin
          if (expect_sad && skip_sad_valid) begin
            state <= S_ANSWER_SAD;
          end else if (!expect_sad && length_valid) begin
            state <= S_ANSWER_LENGTH;
          end
        end
        S_ANSWER_SAD: begin
          redecide_valid <= 1'b1;
          expect_sad     <= 1'b0;
          state          <= sad_pass ? S_SETTLE : S_REPORT;
        end
        S_ANSWER_LENGTH: begin
          redecide_valid <= 1'b1;
          state          <= S_SETTLE;
        end
        S_SETTLE: begin
          if (!valid) begin
            state <= S_WRITE_LEFT;
          end
        end
        S_WRITE_LEFT: begin
          wr_valid <= p_picture && left_available;
          state    <= flagged ? S_VERDICT : S_WRITE_LAST;
        end
        S_VERDICT: begin
          if (verdict_seen) begin
            state <= S_WRITE_LAST;
          end
        end
        S_WRITE_LAST: begin
          wr_valid   <= p_picture && last_in_row;
          stage_done <= 1'b1;
          state      <= S_IDLE;
        end
        default: begin
          state <= S_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == S_IDLE && stage_start) begin
      mb_index    <= stage_index;
      mb_x        <= stage_x;
      last_in_row <= stage_last_in_row;
      slot        <= stage_slot;
    end
  end

  assign nbr_col = mb_x;

  // ---------------------------------------------------------------------------
  // Decision and redecision
  // ---------------------------------------------------------------------------
  always_comb begin
    formed                = '0;
    formed.mb_type        = mb_type;
    formed.intra16_mode   = intra16_mode;
    formed.chroma_mode    = chroma_mode;
    formed.qp             = qp;
    formed.intra          = (mb_type == MB_I_16X16) || (mb_type == MB_I_4X4);
    formed.forced_intra16 = forced_intra16;
    if (mb_type == MB_I_4X4) begin
      formed.intra4_modes = intra4_modes;
    end
    if (!formed.intra) begin
      formed.vectors = quadrants;
    end
  end

  always_ff @(posedge clk) begin
    if (state == S_REPORT && skip_sad_valid) begin
      sad_pass <= forced || ((skip_sad_luma < skip_threshold) &&
          (skip_sad_cb < skip_threshold_chroma) && (skip_sad_cr < skip_threshold_chroma));
    end
    if (state == S_REPORT && length_valid) begin
      over_limit  <= !forced_intra16 && (length_bits > limit);
      zero_length <= length_bits == '0;
    end
  end

  // The candidate is the decision as settled so far
  mb_decision_t candidate;

  // Records are reset, because fields that no decision sets would else hold a
  // power-up value
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decision      <= '0;
      candidate     <= '0;
      redecision    <= '0;
      skip_allowed  <= 1'b0;
      current_final <= '0;
    end else if (state == S_DIFFERENCE) begin
      decision <= formed;
      candidate <= formed;
      skip_allowed            <= (mb_type == MB_P_SKIP || mb_type == MB_P_16X16) &&
          (part_vectors[0] == skip_vector);
      current_final.intra <= formed.intra;
      current_final.quadrants <= formed.vectors;
    end else if (state == S_ANSWER_SAD) begin
      redecision         <= candidate;
      redecision.mb_type <= sad_pass ? MB_P_SKIP : MB_P_16X16;
      candidate.mb_type  <= sad_pass ? MB_P_SKIP : MB_P_16X16;
    end else if (state == S_ANSWER_LENGTH) begin
      redecision <= candidate;
      if (zero_length) begin
        redecision.mb_type <= MB_P_SKIP;
      end
      if (over_limit && cabac) begin
        redecision.pcm_check <= 1'b1;
        redecision.pcm_bound <= length_bits;
      end else if (over_limit) begin
        redecision.mb_type   <= MB_I_PCM;
        redecision.vectors   <= '0;
        redecision.intra     <= 1'b1;
        current_final        <= '{intra: 1'b1, quadrants: '0};
      end
    end else if (state == S_VERDICT && verdict_seen && verdict_seen_pcm) begin
      current_final <= '{intra: 1'b1, quadrants: '0};
    end
  end

  // ---------------------------------------------------------------------------
  // CABAC I_PCM verdict
  // ---------------------------------------------------------------------------
  // The verdict can arrive before the sequence reaches S_VERDICT, because the
  // entropy coder starts the macroblock once the transform has committed it.
  always_ff @(posedge clk) begin
    if (!rst_n || abort_frame) begin
      flagged          <= 1'b0;
      verdict_seen     <= 1'b0;
      verdict_seen_pcm <= 1'b0;
    end else begin
      if (state == S_ANSWER_LENGTH) begin
        flagged <= over_limit && cabac;
      end else if (state == S_WRITE_LAST) begin
        flagged <= 1'b0;
      end
      if (verdict_valid) begin
        verdict_seen     <= 1'b1;
        verdict_seen_pcm <= verdict_pcm;
      end else if (state == S_VERDICT) begin
        verdict_seen <= 1'b0;
      end
    end
  end

  assign verdict_wait  = (state == S_VERDICT) && !verdict_seen;
  assign current_index = mb_index;
  assign current_x     = mb_x;

  // ---------------------------------------------------------------------------
  // Line buffer writes, one macroblock late
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_col   <= '0;
      wr_entry <= '0;
    end else if (state == S_WRITE_LEFT) begin
      wr_col <= mb_x - 1'b1;
      wr_entry <= '{
          available: 1'b1,
          intra: left_final.intra,
          bottom_left: left_final.quadrants[2],
          bottom_right: left_final.quadrants[3]
      };
    end else if (state == S_WRITE_LAST) begin
      wr_col <= mb_x;
      wr_entry <= '{
          available: 1'b1,
          intra: current_final.intra,
          bottom_left: current_final.quadrants[2],
          bottom_right: current_final.quadrants[3]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (state == S_WRITE_LAST) begin
      left_final <= current_final;
    end
  end

  assign stage_busy = (state != S_IDLE);
  assign report_window = (state == S_REPORT);

  // Waiting on the consumers needs no clock
  assign active = !((state == S_IDLE) || (state == S_REPORT) || (state == S_SETTLE && valid) ||
      verdict_wait) ||
      redecide_valid || stage_done || wr_valid || nbr_req || cost_busy;

endmodule
