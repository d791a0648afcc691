// -----------------------------------------------------------------------------
// pav_ec_mbseq.sv
// Macroblock layer sequencing into walk jobs
// -----------------------------------------------------------------------------

// Header elements and residual blocks of one macroblock go out as walk jobs in
// syntax order. Absent header steps and uncoded blocks are passed over without
// a cycle. mb_skip_run counts the P_Skip macroblocks ahead of the next coded
// one, and a slice that ends with skipped macroblocks ends with their run.
module pav_ec_mbseq
  import pav_pkg::*;
  import pav_ec_pkg::*;
#(
    parameter int MAX_WIDTH = 1920
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 clear,
    // Frame
    input  logic                                 frame_start,
    input  logic                                 p_slice,
    input  logic                                 run,
    output logic                                 mb_start,
    output logic                                 slice_done,
    // Syntax buffer
    input  logic                                 head_valid,
    input  mb_syntax_t                           head_hdr,
    input  logic       [       SYNTAX_WORDS-1:0] head_coded,
    output logic                                 release_slot,
    output logic                                 read_sel,
    output logic       [SYNTAX_WORD_INDEX_W-1:0] read_word,
    input  levels_t                              read_data,
    // Walk jobs
    output logic                                 job_valid,
    input  logic                                 job_ready,
    output walk_job_t                            job,
    output levels_t                              job_levels,
    output logic                                 busy
);

  localparam int STEP_W = 6;
  localparam int STEPS = 35;
  localparam int SKIP_RUN_W = MB_INDEX_W + 1;
  localparam int PCM_WORDS = 24;
  localparam int PCM_PARTS = 4;  // four samples per element
  localparam logic [SYNTAX_WORD_INDEX_W-1:0] PCM_LAST_WORD = SYNTAX_WORD_INDEX_W'(PCM_WORDS - 1);
  localparam logic [1:0] PCM_LAST_PART = 2'(PCM_PARTS - 1);
  localparam int MVD_PART_W = 2;
  localparam int INTRA4_INDEX_W = $clog2(BLOCKS_4X4);
  localparam int WORD_FLAGS = 2 ** SYNTAX_WORD_INDEX_W;

  // Syntax buffer words
  localparam logic [SYNTAX_WORD_INDEX_W-1:0] WORD_LUMA_DC = SYNTAX_WORD_INDEX_W'(SYN_LUMA_DC);
  localparam logic [SYNTAX_WORD_INDEX_W-1:0] WORD_CB_DC = SYNTAX_WORD_INDEX_W'(SYN_CB_DC);
  localparam logic [SYNTAX_WORD_INDEX_W-1:0] WORD_CR_DC = SYNTAX_WORD_INDEX_W'(SYN_CR_DC);
  localparam logic [SYNTAX_WORD_INDEX_W-1:0] WORD_CB_AC0 = SYNTAX_WORD_INDEX_W'(SYN_CB_AC0);

  // Header steps
  localparam logic [STEP_W-1:0] STEP_SKIP_RUN = 0;
  localparam logic [STEP_W-1:0] STEP_MB_TYPE = 1;
  localparam logic [STEP_W-1:0] STEP_PCM_ALIGN = 2;
  localparam logic [STEP_W-1:0] STEP_INTRA4 = 3;  // sixteen steps
  localparam logic [STEP_W-1:0] STEP_CHROMA_MODE = 19;
  localparam logic [STEP_W-1:0] STEP_SUB_TYPE = 20;  // four steps
  localparam logic [STEP_W-1:0] STEP_MVD = 24;  // eight steps, x then y per partition
  localparam logic [STEP_W-1:0] STEP_CBP = 32;
  localparam logic [STEP_W-1:0] STEP_QP_DELTA = 33;
  localparam logic [STEP_W-1:0] STEP_NONE = 34;

  typedef enum logic [2:0] {
    SEQ_IDLE   = 3'd0,
    SEQ_HEADER = 3'd1,
    SEQ_PCM    = 3'd2,
    SEQ_BLOCKS = 3'd3,
    SEQ_END    = 3'd4
  } seq_state_e;

  typedef enum logic [2:0] {
    END_SKIP_RUN = 3'd0,
    END_MARK     = 3'd1,
    END_STOP     = 3'd2,
    END_ALIGN    = 3'd3,
    END_AU       = 3'd4,
    END_DONE     = 3'd5
  } end_step_e;

  seq_state_e                           state;
  end_step_e                            end_step;
  // QP and the presence flags of the record are not needed for the syntax
  // verilator lint_off UNUSEDSIGNAL
  mb_syntax_t                           mb;
  // verilator lint_on UNUSEDSIGNAL
  logic       [       SYNTAX_WORDS-1:0] coded;
  logic       [              STEPS-1:0] steps_present;
  logic       [       SYNTAX_WORDS-1:0] blocks_present;
  logic       [             STEP_W-1:0] step;
  logic       [SYNTAX_WORD_INDEX_W-1:0] block;
  logic       [         SKIP_RUN_W-1:0] skip_run;
  logic       [         WORD_FLAGS-1:0] coded_flags;

  // ---------------------------------------------------------------------------
  // Macroblock classification
  // ---------------------------------------------------------------------------

  logic                                 head_skip;
  logic                                 head_pcm;
  logic                                 head_i16;
  logic                                 head_i4;
  logic                                 head_inter;
  logic       [                    2:0] head_parts;
  logic                                 head_cbp_zero;
  logic                                 is_pcm;
  logic                                 is_i16;
  logic                                 is_i4;
  logic                                 is_intra;

  assign head_skip     = (head_hdr.mb_type == MB_P_SKIP);
  assign head_pcm      = (head_hdr.mb_type == MB_I_PCM);
  assign head_i16      = (head_hdr.mb_type == MB_I_16X16);
  assign head_i4       = (head_hdr.mb_type == MB_I_4X4);
  assign head_inter    = head_hdr.mb_type inside {MB_P_16X16, MB_P_16X8, MB_P_8X16, MB_P_8X8};
  assign head_cbp_zero = (head_hdr.cbp_luma == '0) && (head_hdr.cbp_chroma == '0);

  always_comb begin
    case (head_hdr.mb_type)
      MB_P_16X16: head_parts = 3'd1;
      MB_P_16X8, MB_P_8X16: head_parts = 3'd2;
      MB_P_8X8: head_parts = 3'd4;
      MB_P_SKIP, MB_I_16X16, MB_I_4X4, MB_I_PCM: head_parts = 3'd0;
      default: head_parts = 3'd0;
    endcase
  end

  // Steps and blocks present in the macroblock, fixed at its start
  always_comb begin
    steps_present                 = '0;
    steps_present[STEP_SKIP_RUN]  = p_slice && !head_skip;
    steps_present[STEP_MB_TYPE]   = !head_skip;
    steps_present[STEP_PCM_ALIGN] = head_pcm;
    for (int index = 0; index < BLOCKS_4X4; index++) begin
      steps_present[int'(STEP_INTRA4)+index] = head_i4;
    end
    steps_present[STEP_CHROMA_MODE] = head_i4 || head_i16;
    for (int index = 0; index < 4; index++) begin
      steps_present[int'(STEP_SUB_TYPE)+index] = (head_hdr.mb_type == MB_P_8X8);
    end
    for (int index = 0; index < 8; index++) begin
      steps_present[int'(STEP_MVD)+index] = head_inter && ((index / 2) < int'(head_parts));
    end
    steps_present[STEP_CBP]      = head_i4 || head_inter;
    steps_present[STEP_QP_DELTA] = head_i16 || ((head_i4 || head_inter) && !head_cbp_zero);
    steps_present[STEP_NONE]     = 1'b1;

    blocks_present               = '0;
    if (head_i16 || head_i4 || head_inter) begin
      blocks_present[SYN_LUMA_DC] = head_i16;
      for (int index = 0; index < BLOCKS_4X4; index++) begin
        blocks_present[SYN_LUMA_AC0+index] = head_hdr.cbp_luma[index/4];
      end
      blocks_present[SYN_CB_DC] = (head_hdr.cbp_chroma != 2'd0);
      blocks_present[SYN_CR_DC] = (head_hdr.cbp_chroma != 2'd0);
      for (int index = 0; index < 4; index++) begin
        blocks_present[SYN_CB_AC0+index] = (head_hdr.cbp_chroma == 2'd2);
        blocks_present[SYN_CR_AC0+index] = (head_hdr.cbp_chroma == 2'd2);
      end
    end
  end

  assign is_pcm   = (mb.mb_type == MB_I_PCM);
  assign is_i16   = (mb.mb_type == MB_I_16X16);
  assign is_i4    = (mb.mb_type == MB_I_4X4);
  assign is_intra = is_pcm || is_i16 || is_i4;

  // ---------------------------------------------------------------------------
  // Header step elements
  // ---------------------------------------------------------------------------

  logic [5:0] cbp_code;
  logic [5:0] mb_type_code;
  logic [STEP_W-1:0] next_step;
  element_t step_element;

  pav_ec_cbp_tab u_cbp_tab (
      .intra   (is_intra),
      .pattern ({mb.cbp_chroma, mb.cbp_luma}),
      .code_num(cbp_code)
  );

  always_comb begin
    case (mb.mb_type)
      MB_P_16X8: mb_type_code = 6'd1;
      MB_P_8X16: mb_type_code = 6'd2;
      MB_P_8X8: mb_type_code = 6'd3;
      MB_I_4X4: mb_type_code = 6'd0;
      MB_I_PCM: mb_type_code = 6'd25;
      MB_I_16X16:
      mb_type_code = 6'd1 + 6'(mb.intra16_mode) + (6'(mb.cbp_chroma) << 2) +
                                 ((mb.cbp_luma != '0) ? 6'd12 : 6'd0);
      MB_P_SKIP, MB_P_16X16: mb_type_code = 6'd0;
      default: mb_type_code = 6'd0;
    endcase
    if (p_slice && is_intra) begin
      mb_type_code = mb_type_code + 6'd5;
    end
  end

  always_comb begin
    logic [MVD_PART_W-1:0] part;
    logic [INTRA4_INDEX_W-1:0] intra4;
    step_element = make_element(ELEM_UE, '0, '0);
    part         = MVD_PART_W'((step - STEP_MVD) >> 1);
    intra4       = INTRA4_INDEX_W'(step - STEP_INTRA4);
    if (step == STEP_SKIP_RUN) begin
      step_element = make_element(ELEM_UE, VALUE_W'(skip_run), '0);
    end else if (step == STEP_MB_TYPE) begin
      step_element = make_element(ELEM_UE, VALUE_W'(mb_type_code), '0);
    end else if (step == STEP_PCM_ALIGN) begin
      step_element = make_element(ELEM_ALIGN, '0, '0);
    end else if ((step >= STEP_INTRA4) && (step < STEP_CHROMA_MODE)) begin
      if (mb.prev_intra4_flags[intra4]) begin
        step_element = make_element(ELEM_BITS, 'd1, 6'd1);
      end else begin
        step_element = make_element(ELEM_BITS, VALUE_W'(mb.rem_intra4_modes[intra4]), 6'd4);
      end
    end else if (step == STEP_CHROMA_MODE) begin
      step_element = make_element(ELEM_UE, VALUE_W'(mb.chroma_mode), '0);
    end else if ((step >= STEP_MVD) && (step < STEP_CBP)) begin
      if (step[0]) begin
        step_element = make_element(
            ELEM_SE, {{(VALUE_W - MVD_W) {mb.mvds[part].y[MVD_W-1]}}, mb.mvds[part].y}, '0);
      end else begin
        step_element = make_element(
            ELEM_SE, {{(VALUE_W - MVD_W) {mb.mvds[part].x[MVD_W-1]}}, mb.mvds[part].x}, '0);
      end
    end else if (step == STEP_CBP) begin
      step_element = make_element(ELEM_UE, VALUE_W'(cbp_code), '0);
    end else if (step == STEP_QP_DELTA) begin
      step_element = make_element(
          ELEM_SE, {{(VALUE_W - QP_DELTA_W) {mb.qp_delta[QP_DELTA_W-1]}}, mb.qp_delta}, '0);
    end
  end

  // Next present step after the current one
  logic [STEPS-1:0] steps_present_q;
  logic [STEPS-1:0] steps_mask;

  assign steps_mask = steps_present_q & ~((STEPS'('d2) << step) - STEPS'('d1));

  always_comb begin
    next_step = STEP_NONE;
    for (int candidate = STEPS - 1; candidate >= 0; candidate--) begin
      if (steps_mask[candidate]) begin
        next_step = STEP_W'(unsigned'(candidate));
      end
    end
  end

  logic [STEP_W-1:0] first_step;

  always_comb begin
    first_step = STEP_NONE;
    for (int candidate = STEPS - 1; candidate >= 0; candidate--) begin
      if (steps_present[candidate]) begin
        first_step = STEP_W'(unsigned'(candidate));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Blocks
  // ---------------------------------------------------------------------------

  logic [       SYNTAX_WORDS-1:0] blocks_present_q;
  logic [       SYNTAX_WORDS-1:0] blocks_after;
  logic [SYNTAX_WORD_INDEX_W-1:0] next_block;
  logic                           next_block_valid;
  logic [SYNTAX_WORD_INDEX_W-1:0] first_block;
  logic                           first_block_valid;

  assign blocks_after = blocks_present_q & ~((SYNTAX_WORDS'('d2) << block) - SYNTAX_WORDS'('d1));

  always_comb begin
    next_block        = '0;
    next_block_valid  = 1'b0;
    first_block       = '0;
    first_block_valid = 1'b0;
    for (int candidate = SYNTAX_WORDS - 1; candidate >= 0; candidate--) begin
      if (blocks_after[candidate]) begin
        next_block       = SYNTAX_WORD_INDEX_W'(unsigned'(candidate));
        next_block_valid = 1'b1;
      end
      if (blocks_present_q[candidate]) begin
        first_block       = SYNTAX_WORD_INDEX_W'(unsigned'(candidate));
        first_block_valid = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Block kind and neighbour counts
  // ---------------------------------------------------------------------------

  logic        block_loaded;
  block_kind_e block_kind;
  nc_class_e   nc_class;
  logic        count_valid;

  always_comb begin
    if ((block == WORD_CB_DC) || (block == WORD_CR_DC)) begin
      block_kind = BLOCK_CHROMA_DC;
    end else if ((block >= WORD_CB_AC0) || (is_i16 && (block != WORD_LUMA_DC))) begin
      block_kind = BLOCK_AC;
    end else begin
      block_kind = BLOCK_4X4;
    end
  end

  // total_coeff of the block on offer
  logic [COUNT_W-1:0] block_count;
  logic               block_zero;

  // Indices past the last word read as uncoded
  assign coded_flags = WORD_FLAGS'(coded);
  assign block_zero  = !coded_flags[block];

  always_comb begin
    logic [BLOCKS_4X4-1:0] range;
    case (block_kind)
      BLOCK_AC:        range = 16'hfffe;
      BLOCK_CHROMA_DC: range = 16'h000f;
      BLOCK_4X4:       range = 16'hffff;
      default:         range = 16'hffff;
    endcase
    block_count = '0;
    for (int position = 0; position < BLOCKS_4X4; position++) begin
      block_count = block_count +
                    COUNT_W'(range[position] && !block_zero && (read_data[position] != '0));
    end
  end

  assign count_valid = (state == SEQ_BLOCKS) && block_loaded && job_ready;

  pav_ec_nc #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_nc (
      .clk          (clk),
      .rst_n        (rst_n),
      .mb_start     (mb_start),
      .start_x      (head_hdr.pos.x),
      .start_has_top(head_hdr.pos.y != '0),
      .mb_x         (mb.pos.x),
      .avail_left   (mb.pos.x != '0),
      .avail_top    (mb.pos.y != '0),
      .pcm          (is_pcm),
      .block        (block),
      .nc_class     (nc_class),
      .count_valid  (count_valid),
      .count        (block_count),
      .mb_end       ((state == SEQ_END) && (end_step == END_DONE))
  );

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------

  logic                               start_mb;
  logic     [SYNTAX_WORD_INDEX_W-1:0] pcm_word;
  logic     [                    1:0] pcm_part;
  logic                               pcm_loaded;
  logic                               last_mb;
  element_t                           end_element;
  logic                               end_present;

  assign start_mb = (state == SEQ_IDLE) && run && head_valid;
  assign mb_start = start_mb && !release_slot;
  assign last_mb  = mb.pos.last_in_frame;

  always_comb begin
    case (end_step)
      END_SKIP_RUN: end_element = make_element(ELEM_UE, VALUE_W'(skip_run), '0);
      END_MARK:     end_element = make_element(ELEM_MB_END, '0, '0);
      END_STOP:     end_element = make_element(ELEM_BITS, 'd1, 6'd1);
      END_ALIGN:    end_element = make_element(ELEM_ALIGN, '0, '0);
      END_AU:       end_element = make_element(ELEM_MARK, '0, '0);
      END_DONE:     end_element = make_element(ELEM_MARK, '0, '0);
      default:      end_element = make_element(ELEM_MARK, '0, '0);
    endcase
    end_present = (end_step != END_DONE) &&
                  ((end_step != END_SKIP_RUN) || (last_mb && p_slice && (skip_run != '0)));
  end

  // Job offer
  always_comb begin
    job        = '0;
    job_valid  = 1'b0;
    job_levels = read_data;
    read_sel   = 1'b0;
    read_word  = '0;
    case (state)
      SEQ_HEADER: begin
        job_valid   = (step != STEP_NONE);
        job.element = step_element;
      end
      SEQ_PCM: begin
        // A word S3 left unwritten holds 16 zero samples
        job_valid = pcm_loaded;
        job.element = make_element(
          ELEM_BITS,
          coded_flags[pcm_word] ? {
            read_data[4*int'(pcm_part)][7:0],
            read_data[4*int'(pcm_part)+1][7:0],
            read_data[4*int'(pcm_part)+2][7:0],
            read_data[4*int'(pcm_part)+3][7:0]
          } : '0,
          6'd32
        );
        read_sel  = !pcm_loaded || (job_ready && (pcm_part == PCM_LAST_PART) &&
                                    (pcm_word != PCM_LAST_WORD));
        read_word = pcm_loaded ? pcm_word + 1'b1 : pcm_word;
      end
      SEQ_BLOCKS: begin
        job_valid = block_loaded;
        job.is_block = 1'b1;
        job.block_kind = block_kind;
        job.nc_class = nc_class;
        job.zero = block_zero;
        // The next block's word is read as this one is taken
        read_sel       = block_loaded ? (job_ready && next_block_valid && coded_flags[next_block]) :
                                        coded_flags[block];
        read_word = block_loaded ? next_block : block;
      end
      SEQ_END: begin
        job_valid   = end_present;
        job.element = end_element;
      end
      SEQ_IDLE: begin
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state            <= SEQ_IDLE;
      end_step         <= END_SKIP_RUN;
      step             <= '0;
      block            <= '0;
      skip_run         <= '0;
      steps_present_q  <= '0;
      blocks_present_q <= '0;
      pcm_word         <= '0;
      pcm_part         <= '0;
      pcm_loaded       <= 1'b0;
      block_loaded     <= 1'b0;
      release_slot     <= 1'b0;
      slice_done       <= 1'b0;
    end else begin
      release_slot <= 1'b0;
      slice_done   <= 1'b0;
      if (frame_start) begin
        skip_run <= '0;
      end
      case (state)
        SEQ_IDLE: begin
          if (start_mb && !release_slot) begin
            state            <= SEQ_HEADER;
            step             <= first_step;
            steps_present_q  <= steps_present;
            blocks_present_q <= blocks_present;
            if (head_skip) begin
              skip_run <= skip_run + 1'b1;
            end
          end
        end
        SEQ_HEADER: begin
          if ((step == STEP_NONE) || job_ready) begin
            if (next_step == STEP_NONE || step == STEP_NONE) begin
              step <= STEP_NONE;
              if (is_pcm) begin
                state      <= SEQ_PCM;
                pcm_word   <= '0;
                pcm_part   <= '0;
                pcm_loaded <= 1'b0;
              end else if (first_block_valid) begin
                state        <= SEQ_BLOCKS;
                block        <= first_block;
                block_loaded <= 1'b0;
              end else begin
                state    <= SEQ_END;
                end_step <= END_SKIP_RUN;
              end
            end else begin
              step <= next_step;
            end
            if ((step == STEP_SKIP_RUN) && job_ready) begin
              skip_run <= '0;
            end
          end
        end
        SEQ_PCM: begin
          if (!pcm_loaded) begin
            pcm_loaded <= 1'b1;
          end else if (job_ready) begin
            pcm_part <= pcm_part + 1'b1;
            if (pcm_part == PCM_LAST_PART) begin
              pcm_word <= pcm_word + 1'b1;
              if (pcm_word == PCM_LAST_WORD) begin
                state    <= SEQ_END;
                end_step <= END_SKIP_RUN;
              end
            end
          end
        end
        SEQ_BLOCKS: begin
          if (!block_loaded) begin
            block_loaded <= 1'b1;
          end else if (job_ready) begin
            if (next_block_valid) begin
              block <= next_block;
            end else begin
              state    <= SEQ_END;
              end_step <= END_SKIP_RUN;
            end
          end
        end
        SEQ_END: begin
          if (!end_present || job_ready) begin
            case (end_step)
              END_SKIP_RUN: end_step <= END_MARK;
              END_MARK: begin
                if (last_mb) begin
                  end_step <= END_STOP;
                end else begin
                  end_step <= END_DONE;
                end
              end
              END_STOP:     end_step <= END_ALIGN;
              END_ALIGN:    end_step <= END_AU;
              END_AU:       end_step <= END_DONE;
              END_DONE: begin
                state        <= SEQ_IDLE;
                release_slot <= 1'b1;
                slice_done   <= last_mb;
              end
              default:      end_step <= END_DONE;
            endcase
          end
        end
        default: state <= SEQ_IDLE;
      endcase
    end
  end

  // Macroblock header, data only
  always_ff @(posedge clk) begin
    if (start_mb && !release_slot) begin
      mb    <= head_hdr;
      coded <= head_coded;
    end
  end

  assign busy = (state != SEQ_IDLE) || release_slot;

endmodule
