// -----------------------------------------------------------------------------
// pav_tq.sv
// Transform, quantization and reconstruction unit of stage S3
// -----------------------------------------------------------------------------

module pav_tq
  import pav_tq_pkg::*;
#(
    parameter int MAX_WIDTH = 1920
) (
    input logic                 clk,
    input logic                 rst_n,
          pav_frame_if.unit     frame,
          pav_stage_if.unit     stage,
          pav_src_rd_if.reader  src,
          pav_decision_if.tq    decision,
          pav_pred_if.tq        pred,
          pav_line_rd_if.buffer line,
          pav_mode_rd_if.buffer top_modes,
          pav_recon_if.tq       recon,
          pav_syntax_if.s3      syntax
);

  localparam int ROW_W = pav_pkg::ROW_W;
  localparam int ROW_INDEX_W = pav_pkg::MB_ROW_INDEX_W;
  localparam int MB_ROWS = pav_pkg::MB_ROWS;
  localparam int WORD_W = pav_pkg::SYNTAX_WORD_W;
  localparam int WORD_INDEX_W = pav_pkg::SYNTAX_WORD_INDEX_W;
  localparam int STRIPS = 6;
  localparam int FIRST_CHROMA_STRIP = 4;
  localparam int PRED_BLOCKS = 24;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_DECISION,
    ST_LINE_REQ,
    ST_LINE_WAIT,
    ST_RIGHT_REQ,
    ST_RIGHT_WAIT,
    ST_PRED_SETUP,
    ST_PRED_GEN,
    ST_PRED_WAIT,
    ST_STRIP_REQ,
    ST_STRIP_WAIT,
    ST_STRIP_ISSUE,
    ST_LOOP,
    ST_DRAIN,
    ST_DC,
    ST_SKIP_REPORT,
    ST_COPY,
    ST_LENGTH,
    ST_ANSWER,
    ST_PCM,
    ST_FINISH,
    ST_LINE_WRITE
  } state_e;

  typedef enum logic [1:0] {
    PHASE_SAD,
    PHASE_COLLECT,
    PHASE_CODE
  } phase_e;

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  state_e state;
  logic   clk_gated;
  logic   gate_enable;
  logic   input_wait;
  logic   take_decision;
  logic   skip_report;
  logic   length_done;

  // The gate closes while the unit only waits on mode decision or motion
  // compensation. The skip and length reports are pulses, so the gate stays
  // open for the edge that clears them.
  always_comb begin
    case (state)
      ST_DECISION:    input_wait = !take_decision;
      ST_PRED_WAIT:   input_wait = !pred.valid;
      ST_SKIP_REPORT: input_wait = !decision.redecide_valid && !skip_report;
      ST_ANSWER:      input_wait = !decision.redecide_valid && !length_done;
      default:        input_wait = 1'b0;
    endcase
  end

  assign gate_enable = ((state != ST_IDLE) && !input_wait) || stage.start || frame.frame_start ||
      frame.abort;

  pav_clk_gate u_clk_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (gate_enable),
      .test_enable(1'b0),
      .clk_gated  (clk_gated)
  );

  // ---------------------------------------------------------------------------
  // Macroblock registers
  // ---------------------------------------------------------------------------
  pav_pkg::mb_pos_t                  mb;
  logic                              recon_slot;
  pav_pkg::mb_decision_t             decided;
  pav_pkg::mb_type_e                 dec_type;
  pav_pkg::intra16_mode_e            dec_intra16_mode;
  pav_pkg::chroma_mode_e             dec_chroma_mode;
  logic                   [QP_W-1:0] qp_luma;
  logic                   [QP_W-1:0] qp_chroma;
  qp_split_t                         qp_luma_split;
  qp_split_t                         qp_chroma_split;
  logic                              avail_top;
  logic                              avail_left;
  logic                              is_intra16;
  logic                              is_intra4;
  logic                              is_intra;
  logic                              clip_levels;
  logic signed            [QP_W-1:0] chroma_offset;

  assign is_intra16    = (dec_type == pav_pkg::MB_I_16X16);
  assign is_intra4     = (dec_type == pav_pkg::MB_I_4X4);
  assign is_intra      = is_intra16 || is_intra4 || (dec_type == pav_pkg::MB_I_PCM);
  assign avail_top     = (mb.y != '0);
  assign avail_left    = !mb.first_in_row;
  assign clip_levels   = (frame.cfg.coding.entropy_mode == pav_pkg::ENTROPY_CAVLC);
  assign chroma_offset = QP_W'($signed(frame.cfg.coding.chroma_qp_offset));

  // ---------------------------------------------------------------------------
  // Sequencer state
  // ---------------------------------------------------------------------------
  phase_e                   phase;
  logic   [            2:0] strip;
  logic   [            2:0] last_strip;
  logic   [            4:0] req_count;
  logic   [            4:0] resp_count;
  logic   [            1:0] issue_count;
  logic   [            4:0] gen_count;
  logic   [            4:0] row_count;
  logic                     finish_step;
  logic                     luma_setup_done;
  logic                     dp_idle;
  logic                     dc_start;
  logic                     dc_done;
  logic                     flags_clear;
  logic                     src_fire;
  logic   [ROW_INDEX_W-1:0] src_row_request;
  logic                     strip_responses_done;
  logic                     pcm_responses_done;
  logic                     loop_strip;
  logic                     loop_strip_done;

  logic                     outputs_quiet;
  logic   [           15:0] length_bits;
  logic                     own_line_req;
  logic                     own_line_resp_valid;

  assign src_fire = src.req_valid && src.req_ready;
  assign strip_responses_done = (resp_count == 5'd4) || ((resp_count == 5'd3) && src.resp_valid);
  assign pcm_responses_done = (resp_count == 5'(MB_ROWS - 1)) && src.resp_valid;

  // Luma strips of an intra 4x4 macroblock go through the closed loop
  assign loop_strip = is_intra4 && (phase == PHASE_CODE) && (strip < 3'(FIRST_CHROMA_STRIP));

  always_comb begin
    src.req_valid   = 1'b0;
    src_row_request = ROW_INDEX_W'({strip, req_count[1:0]});
    if (state == ST_STRIP_REQ) begin
      src.req_valid = 1'b1;
    end else if ((state == ST_PCM) && (req_count < 5'(MB_ROWS))) begin
      src.req_valid   = 1'b1;
      src_row_request = ROW_INDEX_W'(req_count);
    end
  end

  assign src.req_slot = mb.index[pav_pkg::SRC_SLOT_W-1:0];
  assign src.req_row  = src_row_request;

  // Block issued in ST_STRIP_ISSUE
  block_tag_t issue_tag;
  logic       issue_valid;

  always_comb begin
    issue_valid          = (state == ST_STRIP_ISSUE);
    issue_tag            = '0;
    issue_tag.kind       = (phase == PHASE_SAD) ? ITEM_SAD : ITEM_BLOCK;
    issue_tag.collect_dc = (phase == PHASE_COLLECT);
    if (strip < 3'(FIRST_CHROMA_STRIP)) begin
      issue_tag.comp = COMP_LUMA;
      issue_tag.x    = issue_count;
      issue_tag.y    = strip[1:0];
    end else begin
      issue_tag.comp = issue_count[1] ? COMP_CR : COMP_CB;
      issue_tag.x    = {1'b0, issue_count[0]};
      issue_tag.y    = {1'b0, strip[0]};
    end
    issue_tag.ac_only = (phase == PHASE_CODE) && ((issue_tag.comp != COMP_LUMA) || is_intra16);
  end

  // ---------------------------------------------------------------------------
  // Main state machine
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_gated) begin
    if (!rst_n || frame.abort) begin
      state       <= ST_IDLE;
      phase       <= PHASE_CODE;
      strip       <= '0;
      last_strip  <= '0;
      req_count   <= '0;
      resp_count  <= '0;
      issue_count <= '0;
      gen_count   <= '0;
      row_count   <= '0;
      finish_step <= 1'b0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (stage.start) begin
            state <= ST_DECISION;
          end
        end

        ST_DECISION: begin
          if (decision.valid && (syntax.free_slots != '0)) begin
            case (decision.decision.mb_type)
              pav_pkg::MB_I_PCM: begin
                state <= ST_PCM;
              end
              pav_pkg::MB_I_16X16, pav_pkg::MB_I_4X4: begin
                state <= (mb.y != '0) ? ST_LINE_REQ : ST_PRED_SETUP;
              end
              default: begin
                state <= ST_PRED_WAIT;
              end
            endcase
            req_count  <= '0;
            resp_count <= '0;
            row_count  <= '0;
          end
        end

        ST_LINE_REQ: begin
          state <= ST_LINE_WAIT;
        end

        ST_LINE_WAIT: begin
          if (own_line_resp_valid) begin
            state <= (is_intra4 && !mb.last_in_row) ? ST_RIGHT_REQ : ST_PRED_SETUP;
          end
        end

        ST_RIGHT_REQ: begin
          state <= ST_RIGHT_WAIT;
        end

        ST_RIGHT_WAIT: begin
          if (own_line_resp_valid) begin
            state <= ST_PRED_SETUP;
          end
        end

        ST_PRED_SETUP: begin
          if (luma_setup_done) begin
            state     <= ST_PRED_GEN;
            gen_count <= '0;
          end
        end

        ST_PRED_GEN: begin
          gen_count <= gen_count + 1'b1;
          if (gen_count == 5'(PRED_BLOCKS + 1)) begin
            state      <= ST_STRIP_REQ;
            phase      <= PHASE_COLLECT;
            strip      <= is_intra4 ? 3'(FIRST_CHROMA_STRIP) : '0;
            last_strip <= 3'(STRIPS - 1);
          end
        end

        ST_PRED_WAIT: begin
          if (pred.valid) begin
            row_count <= row_count + 1'b1;
            if (row_count == 5'(MB_ROWS - 1)) begin
              state      <= ST_STRIP_REQ;
              last_strip <= 3'(STRIPS - 1);
              if (dec_type == pav_pkg::MB_P_SKIP) begin
                phase <= PHASE_SAD;
                strip <= '0;
              end else begin
                phase <= PHASE_COLLECT;
                strip <= 3'(FIRST_CHROMA_STRIP);
              end
            end
          end
        end

        ST_STRIP_REQ: begin
          if (src.resp_valid) begin
            resp_count <= resp_count + 1'b1;
          end
          if (src_fire) begin
            req_count <= req_count + 1'b1;
            if (req_count == 5'd3) begin
              state <= ST_STRIP_WAIT;
            end
          end
        end

        ST_STRIP_WAIT: begin
          if (src.resp_valid) begin
            resp_count <= resp_count + 1'b1;
          end
          if (strip_responses_done) begin
            state       <= loop_strip ? ST_LOOP : ST_STRIP_ISSUE;
            issue_count <= '0;
            req_count   <= '0;
            resp_count  <= '0;
          end
        end

        ST_LOOP: begin
          if (loop_strip_done) begin
            state <= ST_STRIP_REQ;
            strip <= strip + 1'b1;
          end
        end

        ST_STRIP_ISSUE: begin
          issue_count <= issue_count + 1'b1;
          if (issue_count == 2'd3) begin
            if (strip == last_strip) begin
              state <= ST_DRAIN;
            end else begin
              state <= ST_STRIP_REQ;
              strip <= strip + 1'b1;
            end
          end
        end

        ST_DRAIN: begin
          if (dp_idle) begin
            case (phase)
              PHASE_SAD:     state <= ST_SKIP_REPORT;
              PHASE_COLLECT: state <= ST_DC;
              default:       state <= ST_LENGTH;
            endcase
          end
        end

        ST_DC: begin
          if (dc_done) begin
            state <= ST_STRIP_REQ;
            phase <= PHASE_CODE;
            strip <= '0;
          end
        end

        ST_SKIP_REPORT: begin
          if (decision.redecide_valid) begin
            if (decision.redecision.mb_type == pav_pkg::MB_P_SKIP) begin
              state     <= ST_COPY;
              row_count <= '0;
            end else begin
              state <= ST_STRIP_REQ;
              phase <= PHASE_COLLECT;
              strip <= 3'(FIRST_CHROMA_STRIP);
            end
          end
        end

        ST_COPY: begin
          row_count <= row_count + 1'b1;
          if (row_count == 5'(MB_ROWS - 1)) begin
            state <= ST_FINISH;
          end
        end

        ST_LENGTH: begin
          if (length_done) begin
            state <= ST_ANSWER;
          end
        end

        // The coded rows and words stay in the buffers and are overwritten by
        // the samples, because neither entry commits before its header.
        ST_ANSWER: begin
          if (decision.redecide_valid) begin
            if (decision.redecision.mb_type == pav_pkg::MB_I_PCM) begin
              state      <= ST_PCM;
              req_count  <= '0;
              resp_count <= '0;
            end else begin
              state <= ST_FINISH;
            end
          end
        end

        ST_PCM: begin
          if (src_fire) begin
            req_count <= req_count + 1'b1;
          end
          if (src.resp_valid) begin
            resp_count <= resp_count + 1'b1;
          end
          if (pcm_responses_done) begin
            state <= ST_FINISH;
          end
        end

        ST_FINISH: begin
          if (outputs_quiet) begin
            state       <= ST_LINE_WRITE;
            finish_step <= 1'b0;
          end
        end

        default: begin
          finish_step <= 1'b1;
          if (finish_step) begin
            state <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Decision capture and QP
  // ---------------------------------------------------------------------------
  logic take_redecision;

  assign take_decision = (state == ST_DECISION) && decision.valid && (syntax.free_slots != '0);
  assign take_redecision   = ((state == ST_SKIP_REPORT) || (state == ST_ANSWER)) &&
      decision.redecide_valid;
  assign decision.tq_taken = take_decision;
  assign flags_clear = take_decision;

  always_ff @(posedge clk_gated) begin
    if (stage.start && (state == ST_IDLE)) begin
      mb         <= stage.mb;
      recon_slot <= stage.slot;
    end
    if (take_decision) begin
      decided <= decision.decision;
    end else if (take_redecision) begin
      decided <= decision.redecision;
    end
  end

  assign dec_type         = decided.mb_type;
  assign dec_intra16_mode = decided.intra16_mode;
  assign dec_chroma_mode  = decided.chroma_mode;
  assign qp_luma          = decided.qp;

  // Both QP forms follow the decision register, one and two cycles later. At
  // least three cycles pass between a decision and the first block.
  always_ff @(posedge clk_gated) begin
    qp_chroma       <= chroma_qp(qp_luma, chroma_offset);
    qp_luma_split   <= qp_split(qp_luma);
    qp_chroma_split <= qp_split(qp_chroma);
  end

  // ---------------------------------------------------------------------------
  // Skip SADs
  // ---------------------------------------------------------------------------
  logic [pav_pkg::SAD_W-1:0] sad_luma;
  logic [pav_pkg::SAD_W-1:0] sad_cb;
  logic [pav_pkg::SAD_W-1:0] sad_cr;

  always_ff @(posedge clk_gated) begin
    if (!rst_n || frame.abort) begin
      skip_report <= 1'b0;
    end else begin
      skip_report <= (state == ST_DRAIN) && dp_idle && (phase == PHASE_SAD);
    end
  end

  assign decision.skip_sad_valid = skip_report;
  assign decision.skip_sad_luma  = sad_luma;
  assign decision.skip_sad_cb    = sad_cb;
  assign decision.skip_sad_cr    = sad_cr;
  assign decision.length_valid   = length_done;
  assign decision.length_bits    = length_bits;

  assign dc_start = (state == ST_DRAIN) && dp_idle && (phase == PHASE_COLLECT);

  // ---------------------------------------------------------------------------
  // Intra neighbours and predictors
  // ---------------------------------------------------------------------------
  logic                         out_row_valid;
  logic       [ROW_INDEX_W-1:0] out_row;
  logic       [      ROW_W-1:0] out_row_data;
  logic                         pred_block_valid;
  component_e                   pred_block_comp;
  logic       [            1:0] pred_block_x;
  logic       [            1:0] pred_block_y;
  logic       [   SAMPLE_W-1:0] pred_block       [BLOCK_SIZE];

  assign own_line_req = (state == ST_LINE_REQ) || (state == ST_RIGHT_REQ);

  // Intra 4x4 loop
  logic        [           SAMPLE_W-1:0]      loop_top          [        16];
  logic        [           SAMPLE_W-1:0]      loop_top_right    [         4];
  logic        [           SAMPLE_W-1:0]      loop_top_left;
  logic        [           SAMPLE_W-1:0]      loop_left         [        16];
  logic                                       loop_levels_valid;
  logic        [                    1:0]      loop_levels_x;
  logic signed [            LEVEL_W-1:0]      loop_levels       [BLOCK_SIZE];
  logic                                       loop_recon_valid;
  logic        [                    1:0]      loop_recon_x;
  logic        [           SAMPLE_W-1:0]      loop_recon        [BLOCK_SIZE];
  // Busy is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       loop_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  block_tag_t                                 loop_level_tag;
  logic        [pav_pkg::BLOCKS_4X4-1:0]      prev_flags;
  logic        [pav_pkg::BLOCKS_4X4-1:0][2:0] rem_modes;
  logic        [                    6:0]      mode_bits;

  pav_tq_intra #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_intra (
      .clk                (clk_gated),
      .line_clk           (clk),
      .rst_n              (rst_n),
      .abort              (frame.abort),
      .frame_start        (frame.frame_start),
      .line               (line),
      .mb_x               (mb.x),
      .last_in_row        (mb.last_in_row),
      .avail_top          (avail_top),
      .avail_left         (avail_left),
      .intra16_mode       (dec_intra16_mode),
      .chroma_mode        (dec_chroma_mode),
      .own_line_req       (own_line_req),
      .own_line_right     (state == ST_RIGHT_REQ),
      .own_line_resp_valid(own_line_resp_valid),
      .line_write         (state == ST_LINE_WRITE),
      .finish_step        (finish_step),
      .out_row_valid      (out_row_valid),
      .out_row            (out_row),
      .out_row_data       (out_row_data),
      .setup_request      (state == ST_PRED_SETUP),
      .setup_done         (luma_setup_done),
      .gen_active         (state == ST_PRED_GEN),
      .gen_count          (gen_count),
      .block_valid        (pred_block_valid),
      .block_comp         (pred_block_comp),
      .block_x            (pred_block_x),
      .block_y            (pred_block_y),
      .block_pred         (pred_block),
      .loop_top           (loop_top),
      .loop_top_right     (loop_top_right),
      .loop_top_left      (loop_top_left),
      .loop_left          (loop_left)
  );

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  logic                             dp_word_valid;
  logic [         WORD_INDEX_W-1:0] dp_word_index;
  logic [               WORD_W-1:0] dp_word_data;
  logic                             dp_row_valid;
  logic [          ROW_INDEX_W-1:0] dp_row_index;
  logic [                ROW_W-1:0] dp_row_data;
  logic [           BLOCK_SIZE-1:0] luma_nonzero;
  logic                             luma_dc_nonzero;
  logic                             chroma_dc_nonzero;
  logic                             chroma_ac_nonzero;
  logic [pav_pkg::SYNTAX_WORDS-1:0] dp_coded_words;
  logic [                ROW_W-1:0] copy_row_data;
  logic                             dp_rst_n;

  assign dp_rst_n = rst_n && !frame.abort;

  pav_tq_datapath u_datapath (
      .clk              (clk_gated),
      .rst_n            (dp_rst_n),
      .mb_intra         (is_intra),
      .mb_clip          (clip_levels),
      .qp_luma          (qp_luma_split),
      .qp_chroma        (qp_chroma_split),
      .luma_dc_enable   (is_intra16),
      .flags_clear      (flags_clear),
      .src_valid        (src.resp_valid && (state != ST_PCM)),
      .src_row          (resp_count[1:0]),
      .src_data         (src.resp_data),
      .pred_row_valid   ((state == ST_PRED_WAIT) && pred.valid),
      .pred_row         (pred.row),
      .pred_row_data    (pred.data),
      .pred_block_valid (pred_block_valid),
      .pred_block_comp  (pred_block_comp),
      .pred_block_x     (pred_block_x),
      .pred_block_y     (pred_block_y),
      .pred_block_data  (pred_block),
      .loop_level_valid (loop_levels_valid),
      .loop_level_tag   (loop_level_tag),
      .loop_level       (loop_levels),
      .loop_recon_valid (loop_recon_valid),
      .loop_recon_x     (loop_recon_x),
      .loop_recon_y     (strip[1:0]),
      .loop_recon       (loop_recon),
      .copy_row         (row_count),
      .copy_row_data    (copy_row_data),
      .issue_valid      (issue_valid),
      .issue_tag        (issue_tag),
      .idle             (dp_idle),
      .dc_start         (dc_start),
      .dc_done          (dc_done),
      .word_valid       (dp_word_valid),
      .word_index       (dp_word_index),
      .word_data        (dp_word_data),
      .row_valid        (dp_row_valid),
      .row_index        (dp_row_index),
      .row_data         (dp_row_data),
      .luma_nonzero     (luma_nonzero),
      .luma_dc_nonzero  (luma_dc_nonzero),
      .chroma_dc_nonzero(chroma_dc_nonzero),
      .chroma_ac_nonzero(chroma_ac_nonzero),
      .coded_words      (dp_coded_words),
      .sad_luma         (sad_luma),
      .sad_cb           (sad_cb),
      .sad_cr           (sad_cr)
  );

  assign pred.ready = (state == ST_PRED_WAIT);

  // ---------------------------------------------------------------------------
  // I_PCM samples, output rows and records
  // ---------------------------------------------------------------------------
  logic                                  commit;
  logic        [                    3:0] cbp_luma;
  logic        [                    1:0] cbp_chroma;
  logic                                  qp_delta_present;
  logic signed [pav_pkg::QP_DELTA_W-1:0] qp_delta;

  pav_tq_record u_record (
      .clk              (clk_gated),
      .rst_n            (rst_n),
      .abort            (frame.abort),
      .frame_start      (frame.frame_start),
      .frame_qp         (frame.cfg.frame_qp),
      .mb               (mb),
      .recon_slot       (recon_slot),
      .decided          (decided),
      .is_intra16       (is_intra16),
      .is_intra         (is_intra),
      .prev_flags       (prev_flags),
      .rem_modes        (rem_modes),
      .pcm_active       (state == ST_PCM),
      .src_resp_valid   (src.resp_valid),
      .src_resp_data    (src.resp_data),
      .resp_count       (resp_count),
      .copy_active      (state == ST_COPY),
      .row_count        (row_count),
      .copy_row_data    (copy_row_data),
      .dp_row_valid     (dp_row_valid),
      .dp_row_index     (dp_row_index),
      .dp_row_data      (dp_row_data),
      .dp_word_valid    (dp_word_valid),
      .dp_word_index    (dp_word_index),
      .dp_word_data     (dp_word_data),
      .dp_coded_words   (dp_coded_words),
      .luma_nonzero     (luma_nonzero),
      .luma_dc_nonzero  (luma_dc_nonzero),
      .chroma_dc_nonzero(chroma_dc_nonzero),
      .chroma_ac_nonzero(chroma_ac_nonzero),
      .out_row_valid    (out_row_valid),
      .out_row          (out_row),
      .out_row_data     (out_row_data),
      .cbp_luma         (cbp_luma),
      .cbp_chroma       (cbp_chroma),
      .qp_delta_present (qp_delta_present),
      .qp_delta         (qp_delta),
      .quiet            (outputs_quiet),
      .commit           (commit),
      .syntax           (syntax),
      .recon            (recon)
  );

  // ---------------------------------------------------------------------------
  // Intra 4x4 luma loop and modes
  // ---------------------------------------------------------------------------
  pav_tq_intra4 u_loop (
      .clk            (clk_gated),
      .rst_n          (dp_rst_n),
      .load           ((state == ST_DC) && dc_done && is_intra4),
      .qp             (qp_luma),
      .clip_levels    (clip_levels),
      .modes          (decided.intra4_modes),
      .avail_top      (avail_top),
      .avail_left     (avail_left),
      .avail_top_right(avail_top && !mb.last_in_row),
      .top_luma       (loop_top),
      .top_right_luma (loop_top_right),
      .top_left_luma  (loop_top_left),
      .left_luma      (loop_left),
      .src_valid      (src.resp_valid && (state != ST_PCM)),
      .src_row        (resp_count[1:0]),
      .src_data       (src.resp_data),
      .strip_start    ((state == ST_STRIP_WAIT) && strip_responses_done && loop_strip),
      .strip_y        (strip[1:0]),
      .strip_done     (loop_strip_done),
      .busy           (loop_busy),
      .levels_valid   (loop_levels_valid),
      .levels_x       (loop_levels_x),
      .levels         (loop_levels),
      .recon_valid    (loop_recon_valid),
      .recon_x        (loop_recon_x),
      .recon          (loop_recon)
  );

  always_comb begin
    loop_level_tag      = '0;
    loop_level_tag.kind = ITEM_BLOCK;
    loop_level_tag.comp = COMP_LUMA;
    loop_level_tag.x    = loop_levels_x;
    loop_level_tag.y    = strip[1:0];
  end

  pav_tq_modes #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_modes (
      .clk       (clk_gated),
      .line_clk  (clk),
      .rst_n     (rst_n),
      .top_modes (top_modes),
      .mb_start  (take_decision),
      .mb_x      (mb.x),
      .avail_top (avail_top),
      .avail_left(avail_left),
      .modes     (decided.intra4_modes),
      .prev_flags(prev_flags),
      .rem_modes (rem_modes),
      .mode_bits (mode_bits),
      .mb_end    (commit),
      .mb_intra4 (is_intra4)
  );

  // ---------------------------------------------------------------------------
  // Length estimate
  // ---------------------------------------------------------------------------
  logic                           length_request;
  logic                           p_slice;
  logic [pav_pkg::MB_INDEX_W-1:0] skip_run;

  assign commit         = (state == ST_FINISH) && outputs_quiet;
  assign length_request = (state == ST_DRAIN) && dp_idle && (phase == PHASE_CODE);
  assign p_slice        = (frame.cfg.frame_type == pav_pkg::FRAME_P);

  // Skipped macroblocks ahead of this one in the slice
  always_ff @(posedge clk_gated) begin
    if (!rst_n || frame.abort || frame.frame_start) begin
      skip_run <= '0;
    end else if (commit) begin
      skip_run <= (dec_type == pav_pkg::MB_P_SKIP) ? skip_run + 1'b1 : '0;
    end
  end

  pav_tq_length #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_length (
      .clk             (clk_gated),
      .rst_n           (dp_rst_n),
      .mb_start        (take_decision),
      .mb_x            (mb.x),
      .avail_left      (avail_left),
      .avail_top       (avail_top),
      .luma_ac_only    (is_intra16),
      .word_valid      (dp_word_valid),
      .word_index      (dp_word_index),
      .word_data       (dp_word_data),
      .request         (length_request),
      .cabac           (!clip_levels),
      .last_mb         (mb.last_in_frame),
      .p_slice         (p_slice),
      .skip_run        (skip_run),
      .mb_type         (dec_type),
      .intra16_mode    (dec_intra16_mode),
      .chroma_mode     (dec_chroma_mode),
      .cbp_luma        (cbp_luma),
      .cbp_chroma      (cbp_chroma),
      .qp_delta_present(qp_delta_present),
      .qp_delta        (qp_delta),
      .mvds            (decided.mvds),
      .intra4_mode_bits(mode_bits),
      .skip_allowed    (decided.skip_allowed),
      .done            (length_done),
      .length          (length_bits),
      .mb_end          (commit),
      .mb_pcm          (dec_type == pav_pkg::MB_I_PCM)
  );

  assign stage.done = (state == ST_LINE_WRITE) && finish_step;
  assign stage.busy = (state != ST_IDLE);

endmodule
