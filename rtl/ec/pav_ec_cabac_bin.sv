// -----------------------------------------------------------------------------
// pav_ec_cabac_bin.sv
// CABAC binarizer of the macroblock layer
// -----------------------------------------------------------------------------

// The sequencer turns each macroblock into element descriptors, one per cycle,
// and computes every context from the neighbour state as it goes. The emitter
// behind a two-entry queue turns descriptors into bins, one per cycle, so the
// slot is released and the next macroblock starts while bins still drain.
//
// A slice starts with an engine start and ends with its last end_of_slice_flag,
// the macroblock end mark and the alignment of the trailing bits. The
// cabac_zero_words and the access unit mark after them are left to the user
// of the coder, which knows the slice size.
//
// A macroblock that S3 flags for the I_PCM check is first sent as a trial:
// a trial start that carries its bound, then its bins marked as trial, with
// no neighbour, slice or QP delta state updated. At the verdict of the coder
// the queue is dropped and the macroblock is sequenced again from its start,
// as coded or as I_PCM with the samples of its PCM words.
module pav_ec_cabac_bin
  import pav_pkg::*;
  import pav_ec_pkg::*;
  import pav_ec_cabac_bin_pkg::*;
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
    // I_PCM check
    input  logic                                 verdict_valid,
    input  logic                                 verdict_pcm,
    output logic       [         MB_INDEX_W-1:0] trial_index,
    // Bins
    output logic                                 bin_valid,
    input  logic                                 bin_ready,
    output bin_t                                 bin,
    output logic                                 busy
);

  localparam int DESC_DEPTH = 2;
  localparam int DESC_COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam int WORD_FLAGS = 2 ** SYNTAX_WORD_INDEX_W;
  localparam int PCM_WORDS = 24;
  localparam logic [SYNTAX_WORD_INDEX_W-1:0] PCM_LAST_WORD = SYNTAX_WORD_INDEX_W'(PCM_WORDS - 1);
  localparam logic [1:0] PCM_LAST_PART = 2'd3;
  localparam logic [2:0] COUNT_MAX = 3'd4;

  typedef enum logic [2:0] {
    SEQ_IDLE   = 3'd0,
    SEQ_HEADER = 3'd1,
    SEQ_PCM    = 3'd2,
    SEQ_BLOCKS = 3'd3,
    SEQ_TRIAL  = 3'd4,  // trial start with the bound
    SEQ_WAIT   = 3'd5   // trial sent, verdict to come
  } seq_state_e;

  typedef enum logic [1:0] {
    PCM_ALIGN   = 2'd0,
    PCM_SAMPLES = 2'd1,
    PCM_START   = 2'd2
  } pcm_stage_e;

  seq_state_e                           state;
  pcm_stage_e                           pcm_stage;
  mb_syntax_t                           mb;
  logic       [       SYNTAX_WORDS-1:0] coded;
  logic       [         WORD_FLAGS-1:0] coded_flags;
  logic       [             STEP_W-1:0] step;
  logic       [              STEPS-1:0] steps_present;
  logic       [              STEPS-1:0] steps_present_q;
  logic       [       SYNTAX_WORDS-1:0] blocks_present;
  logic       [       SYNTAX_WORDS-1:0] blocks_present_q;
  logic                                 slice_first;
  logic                                 previous_delta;
  logic                                 trial;
  logic                                 pcm_recode;
  logic       [        PCM_COUNT_W-1:0] bound;
  logic                                 restart;
  mb_syntax_t                           start_hdr;
  logic       [SYNTAX_WORD_INDEX_W-1:0] pcm_base;

  // ---------------------------------------------------------------------------
  // Macroblock classification
  // ---------------------------------------------------------------------------

  logic       head_skip;
  logic       head_i16;
  logic       head_i4;
  logic       head_inter;
  logic [2:0] head_parts;
  logic       head_cbp_zero;
  logic       is_pcm;
  logic       is_i16;
  logic       is_intra;
  logic       delta_present;
  logic       avail_left;
  logic       avail_top;

  // A restart after an I_PCM verdict takes the entry as I_PCM
  always_comb begin
    start_hdr = head_hdr;
    if (restart && verdict_pcm) begin
      start_hdr.mb_type = MB_I_PCM;
    end
  end

  assign head_skip     = (start_hdr.mb_type == MB_P_SKIP);
  assign head_i16      = (start_hdr.mb_type == MB_I_16X16);
  assign head_i4       = (start_hdr.mb_type == MB_I_4X4);
  assign head_inter    = start_hdr.mb_type inside {MB_P_16X16, MB_P_16X8, MB_P_8X16, MB_P_8X8};
  assign head_cbp_zero = (start_hdr.cbp_luma == '0) && (start_hdr.cbp_chroma == '0);

  always_comb begin
    case (start_hdr.mb_type)
      MB_P_16X16: head_parts = 3'd1;
      MB_P_16X8, MB_P_8X16: head_parts = 3'd2;
      MB_P_8X8: head_parts = 3'd4;
      default: head_parts = 3'd0;
    endcase
  end

  // Steps and blocks present in the macroblock, fixed at its start
  always_comb begin
    steps_present                    = '0;
    steps_present[STEP_SLICE_START]  = slice_first;
    steps_present[STEP_SKIP]         = p_slice;
    steps_present[STEP_MB_TYPE]      = !head_skip;
    steps_present[STEP_SUB_TYPE]     = (start_hdr.mb_type == MB_P_8X8);
    for (int index = 0; index < BLOCKS_4X4; index++) begin
      steps_present[int'(STEP_INTRA4)+index] = head_i4;
    end
    steps_present[STEP_CHROMA_MODE] = head_i4 || head_i16;
    for (int index = 0; index < 8; index++) begin
      steps_present[int'(STEP_MVD)+index] = head_inter && ((index / 2) < int'(head_parts));
    end
    steps_present[STEP_CBP]          = head_i4 || head_inter;
    steps_present[STEP_QP_DELTA]     = head_i16 || ((head_i4 || head_inter) && !head_cbp_zero);
    steps_present[STEP_END_OF_SLICE] = 1'b1;
    steps_present[STEP_MB_END]       = 1'b1;
    steps_present[STEP_SLICE_ALIGN]  = start_hdr.pos.last_in_frame;
    steps_present[STEP_NONE]         = 1'b1;

    blocks_present                   = '0;
    if (head_i16 || head_i4 || head_inter) begin
      blocks_present[SYN_LUMA_DC] = head_i16;
      for (int index = 0; index < BLOCKS_4X4; index++) begin
        blocks_present[SYN_LUMA_AC0+index] = start_hdr.cbp_luma[index/4];
      end
      blocks_present[SYN_CB_DC] = (start_hdr.cbp_chroma != 2'd0);
      blocks_present[SYN_CR_DC] = (start_hdr.cbp_chroma != 2'd0);
      for (int index = 0; index < 4; index++) begin
        blocks_present[SYN_CB_AC0+index] = (start_hdr.cbp_chroma == 2'd2);
        blocks_present[SYN_CR_AC0+index] = (start_hdr.cbp_chroma == 2'd2);
      end
    end
  end

  assign is_pcm      = (mb.mb_type == MB_I_PCM);
  assign is_i16      = (mb.mb_type == MB_I_16X16);
  assign is_intra    = mb.mb_type inside {MB_I_16X16, MB_I_4X4, MB_I_PCM};
  assign avail_left  = (mb.pos.x != '0);
  assign avail_top   = (mb.pos.y != '0);
  assign coded_flags = WORD_FLAGS'(coded);

  // mb_qp_delta is present exactly when the step is
  assign delta_present = steps_present_q[STEP_QP_DELTA];

  // ---------------------------------------------------------------------------
  // Step order
  // ---------------------------------------------------------------------------

  logic [STEP_W-1:0] first_step;
  logic [STEP_W-1:0] next_step;
  logic [ STEPS-1:0] steps_after;

  assign steps_after = steps_present_q & ~((STEPS'('d2) << step) - STEPS'('d1));

  always_comb begin
    first_step = STEP_NONE;
    next_step  = STEP_NONE;
    for (int candidate = STEPS - 1; candidate >= 0; candidate--) begin
      if (steps_present[candidate]) begin
        first_step = STEP_W'(unsigned'(candidate));
      end
      if (steps_after[candidate]) begin
        next_step = STEP_W'(unsigned'(candidate));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Block order
  // ---------------------------------------------------------------------------

  logic [SYNTAX_WORD_INDEX_W-1:0] block;
  logic                           block_loaded;
  logic [       SYNTAX_WORDS-1:0] blocks_after;
  logic [SYNTAX_WORD_INDEX_W-1:0] first_block;
  logic                           first_block_valid;
  logic [SYNTAX_WORD_INDEX_W-1:0] next_block;
  logic                           next_block_valid;

  assign blocks_after = blocks_present_q & ~((SYNTAX_WORDS'('d2) << block) - SYNTAX_WORDS'('d1));

  always_comb begin
    first_block       = '0;
    first_block_valid = 1'b0;
    next_block        = '0;
    next_block_valid  = 1'b0;
    for (int candidate = SYNTAX_WORDS - 1; candidate >= 0; candidate--) begin
      if (blocks_present_q[candidate]) begin
        first_block       = SYNTAX_WORD_INDEX_W'(unsigned'(candidate));
        first_block_valid = 1'b1;
      end
      if (blocks_after[candidate]) begin
        next_block       = SYNTAX_WORD_INDEX_W'(unsigned'(candidate));
        next_block_valid = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbour state
  // ---------------------------------------------------------------------------

  nbr_t                             left;
  nbr_t                             top;
  logic [BLOCKS_4X4-1:0]            own_luma;
  logic [           1:0][3:0]       own_chroma_ac;
  logic                             block_update;
  logic                             block_coded;
  logic                             mb_end;

  pav_ec_cabac_bin_nbr #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_nbr (
      .clk          (clk),
      .rst_n        (rst_n),
      .mb_start     (mb_start),
      .restart      (restart),
      .start_x      (head_hdr.pos.x),
      .start_has_top(head_hdr.pos.y != '0),
      .block_valid  (block_update),
      .block        (block),
      .block_coded  (block_coded),
      .mb_end       (mb_end),
      .mb           (mb),
      .left         (left),
      .top          (top),
      .own_luma     (own_luma),
      .own_chroma_ac(own_chroma_ac)
  );

  // ---------------------------------------------------------------------------
  // Header and residual descriptors
  // ---------------------------------------------------------------------------

  desc_t                  header_desc;
  desc_t                  block_desc;
  logic                   level_phase;
  logic [POSITION_W-1:0]  level_position;
  logic [           2:0]  count_eq1;
  logic [           2:0]  count_gt1;
  logic [POSITION_W-1:0]  last_position;
  logic [POSITION_W-1:0]  next_position;
  logic                   next_valid;
  logic                   level_one;

  pav_ec_cabac_bin_hdr u_hdr (
      .step          (step),
      .mb            (mb),
      .p_slice       (p_slice),
      .last_mb       (mb.pos.last_in_frame),
      .previous_delta(previous_delta),
      .avail_left    (avail_left),
      .avail_top     (avail_top),
      .left          (left),
      .top           (top),
      .desc          (header_desc)
  );

  pav_ec_cabac_bin_res u_res (
      .block         (block),
      .intra16       (is_i16),
      .intra         (is_intra),
      .word_coded    (coded_flags[block]),
      .levels        (read_data),
      .avail_left    (avail_left),
      .avail_top     (avail_top),
      .left          (left),
      .top           (top),
      .own_luma      (own_luma),
      .own_chroma_ac (own_chroma_ac),
      .level_phase   (level_phase),
      .level_position(level_position),
      .count_eq1     (count_eq1),
      .count_gt1     (count_gt1),
      .desc          (block_desc),
      .block_coded   (block_coded),
      .last_position (last_position),
      .next_position (next_position),
      .next_valid    (next_valid),
      .level_one     (level_one)
  );

  // ---------------------------------------------------------------------------
  // PCM descriptors
  // ---------------------------------------------------------------------------

  logic [SYNTAX_WORD_INDEX_W-1:0] pcm_word;
  logic [                    1:0] pcm_part;
  desc_t                          pcm_desc;

  // A word S3 left unwritten holds 16 zero samples
  always_comb begin
    logic [VALUE_W-1:0] samples;
    samples = '0;
    if (coded_flags[pcm_word] || pcm_recode) begin
      samples = {
        read_data[4*int'(pcm_part)][7:0],
        read_data[4*int'(pcm_part)+1][7:0],
        read_data[4*int'(pcm_part)+2][7:0],
        read_data[4*int'(pcm_part)+3][7:0]
      };
    end
    pcm_desc      = '0;
    pcm_desc.pass = 1'b1;
    case (pcm_stage)
      PCM_ALIGN: begin
        pcm_desc.pass_kind    = BIN_ELEMENT;
        pcm_desc.pass_element = make_element(ELEM_ALIGN, '0, '0);
      end
      PCM_SAMPLES: begin
        pcm_desc.pass_kind    = BIN_ELEMENT;
        pcm_desc.pass_element = make_element(ELEM_BITS, samples, 6'd32);
      end
      default: pcm_desc.pass_kind = BIN_START;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Descriptor queue
  // ---------------------------------------------------------------------------

  logic                    push_valid;
  logic                    push;
  desc_t                   push_desc;
  logic                    desc_full;
  logic                    desc_empty;
  logic                    desc_pop;
  desc_t                   desc_head;
  // The queue level is not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [DESC_COUNT_W-1:0] desc_count;
  // verilator lint_on UNUSEDSIGNAL

  desc_t trial_desc;

  always_comb begin
    trial_desc              = '0;
    trial_desc.pass         = 1'b1;
    trial_desc.pass_kind    = BIN_TRIAL;
    trial_desc.pass_element = make_element(ELEM_BITS, VALUE_W'(bound), '0);
  end

  always_comb begin
    push_valid = 1'b0;
    push_desc  = header_desc;
    case (state)
      SEQ_TRIAL: begin
        push_valid = 1'b1;
        push_desc  = trial_desc;
      end
      SEQ_HEADER: push_valid = 1'b1;
      SEQ_PCM: begin
        push_valid = 1'b1;
        push_desc  = pcm_desc;
      end
      SEQ_BLOCKS: begin
        push_valid = block_loaded;
        push_desc  = block_desc;
      end
      default: begin
      end
    endcase
    push_desc.trial = trial;
  end

  assign push = push_valid && !desc_full;

  pav_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear || restart),
      .push     (push),
      .push_data(push_desc),
      .pop      (desc_pop),
      .pop_data (desc_head),
      .empty    (desc_empty),
      .full     (desc_full),
      .count    (desc_count)
  );

  logic emit_busy;

  pav_ec_cabac_bin_emit u_emit (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear || restart),
      .desc_empty(desc_empty),
      .desc      (desc_head),
      .desc_pop  (desc_pop),
      .bin_valid (bin_valid),
      .bin_ready (bin_ready),
      .bin       (bin),
      .busy      (emit_busy)
  );

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------

  logic start_mb;
  logic block_done;
  logic header_done;

  assign start_mb     = (state == SEQ_IDLE) && run && head_valid;
  assign mb_start     = start_mb && !release_slot;
  assign restart      = trial && verdict_valid;
  assign block_update = (state == SEQ_BLOCKS) && push && !level_phase && !restart;
  assign block_done   = level_phase ? !next_valid : !block_coded;
  assign header_done  = (state == SEQ_HEADER) && push && (next_step == STEP_NONE);
  assign mb_end       = header_done && !trial;
  assign trial_index  = mb.pos.index;
  assign pcm_base     = pcm_recode ? SYNTAX_WORD_INDEX_W'(SYN_PCM0) : '0;

  // Syntax buffer reads, the next word as the current one is used up
  always_comb begin
    read_sel  = 1'b0;
    read_word = block;
    case (state)
      SEQ_PCM: begin
        if (pcm_stage == PCM_ALIGN) begin
          read_sel  = 1'b1;
          read_word = '0;
        end else begin
          read_sel  = push && (pcm_stage == PCM_SAMPLES) && (pcm_part == PCM_LAST_PART) &&
                      (pcm_word != PCM_LAST_WORD);
          read_word = pcm_word + 1'b1;
        end
      end
      SEQ_BLOCKS: begin
        if (!block_loaded) begin
          read_sel = coded_flags[block];
        end else begin
          read_sel  = push && block_done && next_block_valid && coded_flags[next_block];
          read_word = next_block;
        end
      end
      default: begin
      end
    endcase

    // The samples of a rewind sit in the PCM words of the entry
    if (state == SEQ_PCM) begin
      read_word = read_word + pcm_base;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state            <= SEQ_IDLE;
      pcm_stage        <= PCM_ALIGN;
      step             <= STEP_NONE;
      steps_present_q  <= '0;
      blocks_present_q <= '0;
      block            <= '0;
      block_loaded     <= 1'b0;
      level_phase      <= 1'b0;
      level_position   <= '0;
      count_eq1        <= '0;
      count_gt1        <= '0;
      pcm_word         <= '0;
      pcm_part         <= '0;
      release_slot     <= 1'b0;
      slice_done       <= 1'b0;
      slice_first      <= 1'b0;
      previous_delta   <= 1'b0;
      trial            <= 1'b0;
      pcm_recode       <= 1'b0;
    end else if (restart) begin
      // Sequence the entry again from its start, the queue is dropped
      state            <= SEQ_HEADER;
      trial            <= 1'b0;
      pcm_recode       <= verdict_pcm;
      step             <= first_step;
      steps_present_q  <= steps_present;
      blocks_present_q <= blocks_present;
      block_loaded     <= 1'b0;
      level_phase      <= 1'b0;
      level_position   <= '0;
      count_eq1        <= '0;
      count_gt1        <= '0;
      pcm_stage        <= PCM_ALIGN;
      pcm_word         <= '0;
      pcm_part         <= '0;
    end else begin
      release_slot <= 1'b0;
      slice_done   <= 1'b0;
      if (frame_start) begin
        slice_first    <= 1'b1;
        previous_delta <= 1'b0;
      end
      case (state)
        SEQ_IDLE: begin
          if (mb_start) begin
            state            <= head_hdr.pcm_check ? SEQ_TRIAL : SEQ_HEADER;
            trial            <= head_hdr.pcm_check;
            pcm_recode       <= 1'b0;
            step             <= first_step;
            steps_present_q  <= steps_present;
            blocks_present_q <= blocks_present;
          end
        end
        SEQ_TRIAL: begin
          if (push) begin
            state <= SEQ_HEADER;
          end
        end
        SEQ_WAIT: begin
        end
        SEQ_HEADER: begin
          if (push) begin
            step <= next_step;
            if ((step == STEP_SLICE_START) && !trial) begin
              slice_first <= 1'b0;
            end
            if ((step == STEP_MB_TYPE) && is_pcm) begin
              state     <= SEQ_PCM;
              pcm_stage <= PCM_ALIGN;
              pcm_word  <= '0;
              pcm_part  <= '0;
            end else if ((step < STEP_END_OF_SLICE) && (next_step >= STEP_END_OF_SLICE) &&
                         first_block_valid) begin
              state        <= SEQ_BLOCKS;
              block        <= first_block;
              block_loaded <= 1'b0;
              level_phase  <= 1'b0;
            end else if ((next_step == STEP_NONE) && trial) begin
              state <= SEQ_WAIT;
            end else if (next_step == STEP_NONE) begin
              state          <= SEQ_IDLE;
              release_slot   <= 1'b1;
              slice_done     <= mb.pos.last_in_frame;
              previous_delta <= delta_present && (mb.qp_delta != '0);
            end
          end
        end
        SEQ_PCM: begin
          if (push) begin
            case (pcm_stage)
              PCM_ALIGN: pcm_stage <= PCM_SAMPLES;
              PCM_SAMPLES: begin
                pcm_part <= pcm_part + 1'b1;
                if (pcm_part == PCM_LAST_PART) begin
                  pcm_word <= pcm_word + 1'b1;
                  if (pcm_word == PCM_LAST_WORD) begin
                    pcm_stage <= PCM_START;
                  end
                end
              end
              default: state <= SEQ_HEADER;
            endcase
          end
        end
        SEQ_BLOCKS: begin
          if (!block_loaded) begin
            block_loaded <= 1'b1;
          end else if (push) begin
            if (level_phase) begin
              if (level_one) begin
                count_eq1 <= (count_eq1 == COUNT_MAX) ? COUNT_MAX : count_eq1 + 1'b1;
              end else begin
                count_gt1 <= (count_gt1 == COUNT_MAX) ? COUNT_MAX : count_gt1 + 1'b1;
              end
              level_position <= next_position;
            end else begin
              level_position <= last_position;
              count_eq1      <= '0;
              count_gt1      <= '0;
            end
            level_phase <= !block_done;
            if (block_done) begin
              if (next_block_valid) begin
                block <= next_block;
              end else begin
                state <= SEQ_HEADER;
              end
            end
          end
        end
        default: state <= SEQ_IDLE;
      endcase
    end
  end

  // Macroblock record, data only
  always_ff @(posedge clk) begin
    if (mb_start || restart) begin
      mb    <= start_hdr;
      coded <= head_coded;
    end
  end

  // Bound of the trial, data only
  always_ff @(posedge clk) begin
    if (mb_start) begin
      bound <= head_hdr.pcm_bound;
    end
  end

  assign busy = (state != SEQ_IDLE) || release_slot || emit_busy;

endmodule
