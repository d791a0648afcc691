// -----------------------------------------------------------------------------
// pav_tq_seq.sv
// Macroblock sequencer of the transform unit
// -----------------------------------------------------------------------------

module pav_tq_seq
  import pav_tq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,

    // Stage handshake
    input  logic start,
    output logic idle,
    output logic done,
    output logic gate_request,

    // Decision and redecision from mode decision
    input  logic              decision_valid,
    input  pav_pkg::mb_type_e decision_type,
    input  logic              output_slot_free,
    input  logic              redecide_valid,
    input  pav_pkg::mb_type_e redecide_type,
    output logic              take_decision,
    output logic              take_redecision,

    // Macroblock
    input logic avail_top,
    input logic last_in_row,
    input logic is_intra16,
    input logic is_intra4,

    // Source rows
    output logic                               src_req_valid,
    input  logic                               src_req_ready,
    output logic [pav_pkg::MB_ROW_INDEX_W-1:0] src_req_row,
    input  logic                               src_resp_valid,
    output logic [                        4:0] resp_count,
    output logic                               sad_row_valid,

    // Line buffer and intra prediction
    output logic       own_line_req,
    output logic       own_line_right,
    input  logic       own_line_resp_valid,
    output logic       setup_request,
    input  logic       setup_done,
    output logic       gen_active,
    output logic [4:0] gen_count,
    output logic       line_write,
    output logic       finish_step,

    // Inter prediction rows
    input  logic                               pred_valid,
    input  logic [pav_pkg::MB_ROW_INDEX_W-1:0] pred_row,
    output logic                               pred_ready,
    output logic                               pred_copy,
    output logic [                        4:0] row_count,

    // Datapath
    output logic             issue_valid,
    output block_tag_t       issue_tag,
    input  logic             dp_idle,
    output logic             dc_start,
    input  logic             dc_done,
    input  logic             sad_done,
    output logic       [1:0] strip_y,

    // Intra 4x4 loop
    output logic loop_load,
    output logic loop_strip_start,
    input  logic loop_strip_done,

    // Reports and outputs
    output logic skip_report,
    output logic length_request,
    input  logic length_done,
    output logic pcm_active,
    input  logic outputs_quiet,
    output logic commit
);

  localparam int ROW_INDEX_W = pav_pkg::MB_ROW_INDEX_W;
  localparam int MB_ROWS = pav_pkg::MB_ROWS;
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

  state_e               state;
  phase_e               phase;
  logic   [        2:0] strip;
  logic   [        4:0] req_count;
  logic   [        1:0] issue_count;
  logic                 input_wait;
  logic                 src_fire;
  logic                 strip_responses_done;
  logic                 pcm_responses_done;
  logic                 loop_strip;
  logic                 sad_fetch;
  logic                 sad_request;
  logic   [MB_ROWS-1:0] pred_seen;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 skip_answer;
  logic                 loop_active;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Clock gate request
  // ---------------------------------------------------------------------------
  // The gate closes while the unit only waits on mode decision, motion
  // compensation or the source buffer. The skip and length reports and the
  // copied prediction rows are pulses, so the gate stays open for the edge
  // that clears them.
  always_comb begin
    case (state)
      ST_DECISION:    input_wait = !take_decision;
      ST_PRED_WAIT:   input_wait = !pred_valid && !src_fire && !src_resp_valid && outputs_quiet;
      ST_SKIP_REPORT: input_wait = !redecide_valid && !skip_report && dp_idle;
      ST_ANSWER:      input_wait = !redecide_valid && !length_done;
      default:        input_wait = 1'b0;
    endcase
  end

  assign gate_request = (state != ST_IDLE) && !input_wait;

  // ---------------------------------------------------------------------------
  // Source requests and block issue
  // ---------------------------------------------------------------------------
  assign src_fire = src_req_valid && src_req_ready;
  assign strip_responses_done = (resp_count == 5'd4) || ((resp_count == 5'd3) && src_resp_valid);
  assign pcm_responses_done = (resp_count == unsigned'(5'(MB_ROWS - 1))) && src_resp_valid;

  // Luma strips of an intra 4x4 macroblock go through the closed loop
  assign loop_strip = is_intra4 && (phase == PHASE_CODE) &&
      (strip < unsigned'(3'(FIRST_CHROMA_STRIP)));

  // A P_Skip candidate fetches its source rows in order while the prediction
  // arrives, each row once its prediction row is in, and measures the SADs
  // row by row.
  assign sad_fetch = (state == ST_PRED_WAIT) && (phase == PHASE_SAD);
  assign sad_request = |(pred_seen & (MB_ROWS'(1'b1) << req_count));
  assign sad_row_valid = sad_fetch && src_resp_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || take_decision) begin
      pred_seen <= '0;
    end else if (pred_valid && pred_ready) begin
      pred_seen <= pred_seen | (MB_ROWS'(1'b1) << pred_row);
    end
  end

  always_comb begin
    src_req_valid = 1'b0;
    src_req_row   = ROW_INDEX_W'({strip, req_count[1:0]});
    if (sad_fetch) begin
      src_req_valid = sad_request;
      src_req_row   = ROW_INDEX_W'(req_count);
    end else if (state == ST_STRIP_REQ) begin
      src_req_valid = 1'b1;
    end else if ((state == ST_PCM) && (req_count < unsigned'(5'(MB_ROWS)))) begin
      src_req_valid = 1'b1;
      src_req_row   = ROW_INDEX_W'(req_count);
    end
  end

  always_comb begin
    issue_valid          = (state == ST_STRIP_ISSUE);
    issue_tag            = '0;
    issue_tag.kind       = ITEM_BLOCK;
    issue_tag.collect_dc = (phase == PHASE_COLLECT);
    if (strip < unsigned'(3'(FIRST_CHROMA_STRIP))) begin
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
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      state       <= ST_IDLE;
      phase       <= PHASE_CODE;
      strip       <= '0;
      req_count   <= '0;
      resp_count  <= '0;
      issue_count <= '0;
      gen_count   <= '0;
      row_count   <= '0;
      finish_step <= 1'b0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_DECISION;
          end
        end

        ST_DECISION: begin
          if (decision_valid && output_slot_free) begin
            case (decision_type)
              pav_pkg::MB_I_PCM: begin
                state <= ST_PCM;
              end
              pav_pkg::MB_I_16X16, pav_pkg::MB_I_4X4: begin
                state <= avail_top ? ST_LINE_REQ : ST_PRED_SETUP;
              end
              default: begin
                state <= ST_PRED_WAIT;
                phase <= (decision_type == pav_pkg::MB_P_SKIP) ? PHASE_SAD : PHASE_COLLECT;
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
            state <= (is_intra4 && !last_in_row) ? ST_RIGHT_REQ : ST_PRED_SETUP;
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
          if (setup_done) begin
            state     <= ST_PRED_GEN;
            gen_count <= '0;
          end
        end

        ST_PRED_GEN: begin
          gen_count <= gen_count + 1'b1;
          if (gen_count == unsigned'(5'(PRED_BLOCKS + 1))) begin
            state <= ST_STRIP_REQ;
            phase <= PHASE_COLLECT;
            strip <= is_intra4 ? 3'(FIRST_CHROMA_STRIP) : '0;
          end
        end

        ST_PRED_WAIT: begin
          if (pred_valid) begin
            row_count <= row_count + 1'b1;
          end
          if (src_fire) begin
            req_count <= req_count + 1'b1;
          end
          if (src_resp_valid) begin
            resp_count <= resp_count + 1'b1;
          end
          if (phase == PHASE_SAD) begin
            if (pcm_responses_done) begin
              state <= ST_SKIP_REPORT;
            end
          end else if (pred_valid && (row_count == unsigned'(5'(MB_ROWS - 1)))) begin
            state <= ST_STRIP_REQ;
            strip <= 3'(FIRST_CHROMA_STRIP);
          end
        end

        ST_STRIP_REQ: begin
          if (src_resp_valid) begin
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
          if (src_resp_valid) begin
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
            if (strip == unsigned'(3'(STRIPS - 1))) begin
              state <= ST_DRAIN;
            end else begin
              state <= ST_STRIP_REQ;
              strip <= strip + 1'b1;
            end
          end
        end

        ST_DRAIN: begin
          if (dp_idle) begin
            state <= (phase == PHASE_COLLECT) ? ST_DC : ST_LENGTH;
          end
        end

        ST_DC: begin
          if (dc_done) begin
            state <= ST_STRIP_REQ;
            phase <= PHASE_CODE;
            strip <= '0;
          end
        end

        // The prediction rows of a P_Skip candidate went out as its
        // reconstruction on arrival, and coded rows overwrite them otherwise.
        ST_SKIP_REPORT: begin
          if (redecide_valid) begin
            if (redecide_type == pav_pkg::MB_P_SKIP) begin
              state <= ST_FINISH;
            end else begin
              state      <= ST_STRIP_REQ;
              phase      <= PHASE_COLLECT;
              strip      <= 3'(FIRST_CHROMA_STRIP);
              req_count  <= '0;
              resp_count <= '0;
            end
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
          if (redecide_valid) begin
            if (redecide_type == pav_pkg::MB_I_PCM) begin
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
          if (src_resp_valid) begin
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
  // Skip report
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      skip_report <= 1'b0;
    end else begin
      skip_report <= sad_done;
    end
  end

  // ---------------------------------------------------------------------------
  // State decodes
  // ---------------------------------------------------------------------------
  assign take_decision    = (state == ST_DECISION) && decision_valid && output_slot_free;
  assign take_redecision  = ((state == ST_SKIP_REPORT) || (state == ST_ANSWER)) && redecide_valid;

  assign idle             = (state == ST_IDLE);
  assign done             = (state == ST_LINE_WRITE) && finish_step;
  assign own_line_req     = (state == ST_LINE_REQ) || (state == ST_RIGHT_REQ);
  assign own_line_right   = (state == ST_RIGHT_REQ);
  assign setup_request    = (state == ST_PRED_SETUP);
  assign gen_active       = (state == ST_PRED_GEN);
  assign line_write       = (state == ST_LINE_WRITE);
  assign pred_ready       = (state == ST_PRED_WAIT);
  assign pred_copy        = sad_fetch && pred_valid;
  assign pcm_active       = (state == ST_PCM);
  assign skip_answer      = (state == ST_SKIP_REPORT);
  assign loop_active      = (state == ST_LOOP);
  assign strip_y          = strip[1:0];
  assign dc_start         = (state == ST_DRAIN) && dp_idle && (phase == PHASE_COLLECT);
  assign length_request   = (state == ST_DRAIN) && dp_idle && (phase == PHASE_CODE);
  assign commit           = (state == ST_FINISH) && outputs_quiet;
  assign loop_load        = (state == ST_DC) && dc_done && is_intra4;
  assign loop_strip_start = (state == ST_STRIP_WAIT) && strip_responses_done && loop_strip;

endmodule
