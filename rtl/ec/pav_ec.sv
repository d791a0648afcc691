// -----------------------------------------------------------------------------
// pav_ec.sv
// Entropy coder with headers and bitstream ring writer
// -----------------------------------------------------------------------------

// Every element of a frame, from the parameter sets to the filler data, goes
// through one walk job queue, so the bitstream order is the order of the jobs.
// The job source is the header program, then the slice data, then the header
// program again for filler data, and last the frame end marker. The slice data
// come from the macroblock sequencer under CAVLC, and from the arithmetic
// coder followed by the slice end under CABAC. Each of the two paths has a
// clock gate of its own, which stays closed in frames of the other mode.
module pav_ec
  import pav_pkg::*;
  import pav_ec_pkg::*;
#(
    parameter int MAX_WIDTH = 1920,
    parameter int DATA_W    = 128
) (
    input logic                clk,
    input logic                rst_n,
          pav_frame_if.unit    frame,
          pav_stage_if.unit    stage,
          pav_syntax_if.ec     syntax,
          pav_verdict_if.ec    verdict,
          pav_axi_wr_if.client wr,
          pav_ring_if.writer   ring,
          pav_rc_if.ec         rc
);

  localparam int RECORD_DEPTH = 4;
  localparam int LEVEL_DEPTH = 2 * BLOCKS_4X4;
  // Start code, NAL header and trailing byte of a filler data NAL unit
  localparam logic [BYTE_COUNT_W-1:0] FILLER_OVERHEAD = 6;

  logic clk_gated;
  logic clk_enable;
  logic clk_cavlc;
  logic cavlc_enable;
  logic clk_cabac;
  logic cabac_enable;

  // ---------------------------------------------------------------------------
  // Frame control
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    FRAME_IDLE        = 3'd0,
    FRAME_HEADERS     = 3'd1,
    FRAME_MACROBLOCKS = 3'd2,
    FRAME_AU_SIZE     = 3'd3,
    FRAME_FILLER_WAIT = 3'd4,
    FRAME_FILLER      = 3'd5,
    FRAME_END         = 3'd6,
    FRAME_DRAIN       = 3'd7
  } frame_state_e;

  frame_state_e                    state;
  frame_cfg_t                      cfg;
  logic                            clear;
  logic                            hdr_done;
  logic                            slice_done;
  logic                            au_valid;
  logic         [BYTE_COUNT_W-1:0] au_bytes;
  logic                            frame_done;
  logic                            start_headers;
  logic                            start_filler;
  logic         [BYTE_COUNT_W-1:0] filler_payload;
  logic                            end_ready;
  logic                            au_seen;
  logic                            cabac;
  logic                            next_cabac;
  logic                            coder_init;

  assign clear      = frame.abort;
  assign cabac      = (cfg.coding.entropy_mode == ENTROPY_CABAC);
  assign next_cabac = (frame.cfg.coding.entropy_mode == ENTROPY_CABAC);

  always_ff @(posedge clk_gated) begin
    if (!rst_n) begin
      state               <= FRAME_IDLE;
      start_headers       <= 1'b0;
      start_filler        <= 1'b0;
      filler_payload      <= '0;
      rc.frame_bits_valid <= 1'b0;
      rc.frame_bits       <= '0;
    end else begin
      start_headers       <= 1'b0;
      start_filler        <= 1'b0;
      rc.frame_bits_valid <= 1'b0;
      if (frame.abort) begin
        // The writer's frame end can meet the abort of an error on the last
        // response, and it comes only once
        if (frame_done) begin
          state <= FRAME_IDLE;
        end else if (state != FRAME_IDLE) begin
          state <= FRAME_DRAIN;
        end
      end else if (frame.frame_start) begin
        state         <= FRAME_HEADERS;
        start_headers <= 1'b1;
      end else begin
        case (state)
          FRAME_HEADERS: begin
            if (hdr_done) begin
              state <= FRAME_MACROBLOCKS;
            end
          end
          FRAME_MACROBLOCKS: begin
            if (slice_done) begin
              state <= FRAME_AU_SIZE;
            end
          end
          FRAME_AU_SIZE: begin
            if (au_valid || au_seen) begin
              rc.frame_bits_valid <= 1'b1;
              rc.frame_bits       <= au_bytes << 3;
              state               <= (cfg.coding.rc_mode == RC_CBR) ? FRAME_FILLER_WAIT : FRAME_END;
            end
          end
          FRAME_FILLER_WAIT: begin
            if (rc.filler_valid) begin
              if (rc.filler_bytes > FILLER_OVERHEAD) begin
                state          <= FRAME_FILLER;
                start_filler   <= 1'b1;
                filler_payload <= rc.filler_bytes - FILLER_OVERHEAD;
              end else begin
                state <= FRAME_END;
              end
            end
          end
          FRAME_FILLER: begin
            if (hdr_done) begin
              state <= FRAME_END;
            end
          end
          FRAME_END: begin
            if (end_ready) begin
              state <= FRAME_DRAIN;
            end
          end
          FRAME_DRAIN: begin
            if (frame_done) begin
              state <= FRAME_IDLE;
            end
          end
          FRAME_IDLE: begin
          end
          default: state <= FRAME_IDLE;
        endcase
      end
    end
  end

  // P_Skip macroblocks of the frame, for the QP step of rate control
  always_ff @(posedge clk_gated) begin
    if (!rst_n || frame.frame_start) begin
      rc.frame_skipped <= '0;
    end else if (syntax.hdr_valid && syntax.hdr.mb_type == MB_P_SKIP) begin
      rc.frame_skipped <= rc.frame_skipped + 1'b1;
    end
  end

  // The access unit size can arrive before the slice end is seen
  always_ff @(posedge clk_gated) begin
    if (!rst_n || frame.frame_start || frame.abort) begin
      au_seen <= 1'b0;
    end else if (au_valid) begin
      au_seen <= 1'b1;
    end
  end

  // Frame configuration, data only
  always_ff @(posedge clk_gated) begin
    if (frame.frame_start) begin
      cfg <= frame.cfg;
    end
  end

  // The contexts are initialized while the headers go out
  always_ff @(posedge clk_gated) begin
    if (!rst_n) begin
      coder_init <= 1'b0;
    end else begin
      coder_init <= frame.frame_start && next_cabac && !frame.abort;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage handshake
  // ---------------------------------------------------------------------------

  // A started macroblock is done once its bit count has left the packer, so
  // rate control holds bits(k) when control sees k done.
  logic                  start_token;
  logic                  in_flight;
  logic                  mb_start;
  // Index of the started macroblock, read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic [MB_INDEX_W-1:0] stage_index;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_gated) begin
    if (stage.start) begin
      stage_index <= stage.mb.index;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (!rst_n || frame.abort) begin
      start_token <= 1'b0;
      in_flight   <= 1'b0;
    end else begin
      if (stage.start) begin
        start_token <= 1'b1;
        in_flight   <= 1'b1;
      end else begin
        if (mb_start) begin
          start_token <= 1'b0;
        end
        if (rc.mb_bits_valid) begin
          in_flight <= 1'b0;
        end
      end
    end
  end

  assign stage.done = rc.mb_bits_valid && in_flight;
  assign stage.busy = in_flight;

  // ---------------------------------------------------------------------------
  // Syntax buffer and macroblock sequencer
  // ---------------------------------------------------------------------------

  logic                                 head_valid;
  mb_syntax_t                           head_hdr;
  logic       [       SYNTAX_WORDS-1:0] head_coded;
  logic                                 release_slot;
  logic                                 read_sel;
  logic       [SYNTAX_WORD_INDEX_W-1:0] read_word;
  levels_t                              read_data;
  logic                                 seq_release_slot;
  logic                                 seq_read_sel;
  logic       [SYNTAX_WORD_INDEX_W-1:0] seq_read_word;
  logic                                 seq_mb_start;
  logic                                 seq_slice_done;
  logic                                 bin_release_slot;
  logic                                 bin_read_sel;
  logic       [SYNTAX_WORD_INDEX_W-1:0] bin_read_word;
  logic                                 bin_mb_start;
  logic                                 bin_slice_done;
  logic                                 mbseq_busy;
  logic                                 mb_job_valid;
  logic                                 mb_job_ready;
  walk_job_t                            mb_job;
  levels_t                              mb_job_levels;

  pav_ec_synbuf u_synbuf (
      .clk         (clk_gated),
      .rst_n       (rst_n),
      .clear       (clear),
      .free_slots  (syntax.free_slots),
      .coef_valid  (syntax.coef_valid),
      .coef_slot   (syntax.coef_slot),
      .coef_word   (syntax.coef_word),
      .coef_data   (syntax.coef_data),
      .hdr_valid   (syntax.hdr_valid),
      .hdr_slot    (syntax.hdr_slot),
      .hdr         (syntax.hdr),
      .coded_words (syntax.coded_words),
      .head_valid  (head_valid),
      .head_hdr    (head_hdr),
      .head_coded  (head_coded),
      .release_slot(release_slot),
      .read_sel    (read_sel),
      .read_word   (read_word),
      .read_data   (read_data)
  );

  assign release_slot = cabac ? bin_release_slot : seq_release_slot;
  assign read_sel     = cabac ? bin_read_sel : seq_read_sel;
  assign read_word    = cabac ? bin_read_word : seq_read_word;
  assign mb_start     = cabac ? bin_mb_start : seq_mb_start;

  pav_ec_mbseq #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_mbseq (
      .clk         (clk_cavlc),
      .rst_n       (rst_n),
      .clear       (clear),
      .frame_start (frame.frame_start),
      .p_slice     (cfg.frame_type == FRAME_P),
      .run         ((state == FRAME_MACROBLOCKS) && start_token && !cabac),
      .mb_start    (seq_mb_start),
      .slice_done  (seq_slice_done),
      .head_valid  (head_valid),
      .head_hdr    (head_hdr),
      .head_coded  (head_coded),
      .release_slot(seq_release_slot),
      .read_sel    (seq_read_sel),
      .read_word   (seq_read_word),
      .read_data   (read_data),
      .job_valid   (mb_job_valid),
      .job_ready   (mb_job_ready),
      .job         (mb_job),
      .job_levels  (mb_job_levels),
      .busy        (mbseq_busy)
  );

  // ---------------------------------------------------------------------------
  // Binarizer and arithmetic coder
  // ---------------------------------------------------------------------------

  logic                           bin_valid;
  logic                           bin_ready;
  bin_t                           bin;
  logic                           binarizer_busy;
  logic                           coder_init_done;
  logic                           coder_valid;
  logic                           coder_ready;
  element_t                       coder_element;
  logic                           coder_busy;
  logic     [CTX_INIT_TYPE_W-1:0] init_type;
  logic     [    PCM_COUNT_W-1:0] pcm_limit;
  logic                           verdict_valid;
  logic                           verdict_pcm;
  logic     [     MB_INDEX_W-1:0] trial_index;

  // The limit under CABAC is capped by the specification
  assign pcm_limit = (cfg.coding.ipcm_limit < PCM_LIMIT_CAP) ? cfg.coding.ipcm_limit :
                                                               PCM_LIMIT_CAP;

  // cabac_init_idc 0 in P slices
  assign init_type = (cfg.frame_type == FRAME_P) ? CTX_INIT_TYPE_W'(1'b1) : CTX_INIT_TYPE_W'(1'b0);

  pav_ec_cabac_bin #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_binarizer (
      .clk          (clk_cabac),
      .rst_n        (rst_n),
      .clear        (clear),
      .frame_start  (frame.frame_start),
      .p_slice      (cfg.frame_type == FRAME_P),
      .run          ((state == FRAME_MACROBLOCKS) && start_token && cabac),
      .mb_start     (bin_mb_start),
      .slice_done   (bin_slice_done),
      .head_valid   (head_valid),
      .head_hdr     (head_hdr),
      .head_coded   (head_coded),
      .release_slot (bin_release_slot),
      .read_sel     (bin_read_sel),
      .read_word    (bin_read_word),
      .read_data    (read_data),
      .verdict_valid(verdict_valid),
      .verdict_pcm  (verdict_pcm),
      .trial_index  (trial_index),
      .bin_valid    (bin_valid),
      .bin_ready    (bin_ready),
      .bin          (bin),
      .busy         (binarizer_busy)
  );

  pav_ec_cabac u_coder (
      .clk          (clk_cabac),
      .rst_n        (rst_n),
      .clear        (clear),
      .init_start   (coder_init),
      .slice_qp     (cfg.frame_qp),
      .init_type    (init_type),
      .init_done    (coder_init_done),
      .bin_valid    (bin_valid),
      .bin_ready    (bin_ready),
      .bin          (bin),
      .out_valid    (coder_valid),
      .out_ready    (coder_ready),
      .out_element  (coder_element),
      .limit        (pcm_limit),
      .verdict_valid(verdict_valid),
      .verdict_pcm  (verdict_pcm),
      .busy         (coder_busy)
  );

  // ---------------------------------------------------------------------------
  // Verdicts
  // ---------------------------------------------------------------------------

  // Flagged entries committed and not yet decided, at most the buffer's
  localparam int FLAGGED_W = $clog2(SYNTAX_SLOTS + 1);

  logic [FLAGGED_W-1:0] flagged;
  logic                 flag_commit;

  assign flag_commit = syntax.hdr_valid && syntax.hdr.pcm_check;

  always_ff @(posedge clk_gated) begin
    if (!rst_n || frame.abort) begin
      flagged <= '0;
    end else if (flag_commit && !verdict_valid) begin
      flagged <= flagged + 1'b1;
    end else if (verdict_valid && !flag_commit) begin
      flagged <= flagged - 1'b1;
    end
  end

  assign verdict.pending = (flagged != '0);
  assign verdict.valid   = verdict_valid;
  assign verdict.index   = trial_index;
  assign verdict.pcm     = verdict_pcm;

  // ---------------------------------------------------------------------------
  // Slice end state
  // ---------------------------------------------------------------------------

  logic                        tail_valid;
  logic                        tail_ready;
  element_t                    tail_element;
  logic                        tail_active;
  logic                        tail_done;
  logic                        slice_coded;
  logic                        path_idle;
  logic     [BYTE_COUNT_W-1:0] nal_bytes;
  logic     [    MB_INDEX_W:0] mb_count;

  // The last macroblock's bins may still be in the binarizer and the coder at
  // the binarizer's slice end
  always_ff @(posedge clk_gated) begin
    if (!rst_n || frame.abort || frame.frame_start) begin
      slice_coded <= 1'b0;
    end else if (bin_slice_done) begin
      slice_coded <= 1'b1;
    end else if (tail_active) begin
      slice_coded <= 1'b0;
    end
  end

  // PicSizeInMbs, data only
  always_ff @(posedge clk_gated) begin
    if (coder_init) begin
      mb_count <= (MB_INDEX_W + 1)'(cfg.width_mbs) * (MB_INDEX_W + 1)'(cfg.height_mbs);
    end
  end

  assign slice_done = cabac ? tail_done : seq_slice_done;

  // ---------------------------------------------------------------------------
  // Header program
  // ---------------------------------------------------------------------------

  logic     hdr_valid;
  logic     hdr_ready;
  element_t hdr_element;

  pav_ec_hdr u_hdr (
      .clk          (clk_gated),
      .rst_n        (rst_n),
      .clear        (clear),
      .start_headers(start_headers),
      .start_filler (start_filler),
      .filler_bytes (filler_payload),
      .cfg          (cfg),
      .done         (hdr_done),
      .out_valid    (hdr_valid),
      .out_ready    (hdr_ready),
      .out_element  (hdr_element)
  );

  // ---------------------------------------------------------------------------
  // Job source selection
  // ---------------------------------------------------------------------------

  logic      job_valid;
  logic      job_ready;
  walk_job_t job;

  always_comb begin
    job         = '0;
    job.element = hdr_element;
    job_valid   = hdr_valid;
    if ((state == FRAME_MACROBLOCKS) && !cabac) begin
      job       = mb_job;
      job_valid = mb_job_valid;
    end else if ((state == FRAME_MACROBLOCKS) && tail_active) begin
      job.element = tail_element;
      job_valid   = tail_valid;
    end else if (state == FRAME_MACROBLOCKS) begin
      job.element = coder_element;
      job_valid   = coder_valid;
    end else if (state == FRAME_END) begin
      job.element = make_element(ELEM_END, '0, '0);
      job_valid   = 1'b1;
    end
  end

  assign mb_job_ready = job_ready && (state == FRAME_MACROBLOCKS) && !cabac;
  assign coder_ready  = job_ready && (state == FRAME_MACROBLOCKS) && cabac && !tail_active;
  assign tail_ready   = job_ready && (state == FRAME_MACROBLOCKS) && cabac && tail_active;
  assign hdr_ready    = job_ready && (state inside {FRAME_HEADERS, FRAME_FILLER});
  assign end_ready    = job_ready && (state == FRAME_END);

  // ---------------------------------------------------------------------------
  // Residual walk and element emitter
  // ---------------------------------------------------------------------------

  logic         record_push;
  record_t      record_push_data;
  logic         record_full;
  logic         record_pop;
  record_t      record_head;
  logic         record_empty;
  logic         level_push;
  level_entry_t level_push_data;
  logic         level_full;
  logic         level_pop;
  level_entry_t level_head;
  logic         level_empty;
  logic         walk_busy;
  logic         emit_busy;
  logic         element_valid;
  logic         element_ready;
  element_t     element;

  pav_ec_walk u_walk (
      .clk        (clk_gated),
      .rst_n      (rst_n),
      .clear      (clear),
      .job_valid  (job_valid && (state != FRAME_DRAIN) && (state != FRAME_IDLE)),
      .job_ready  (job_ready),
      .job        (job),
      .job_levels (mb_job_levels),
      .record_push(record_push),
      .record_data(record_push_data),
      .record_full(record_full),
      .level_push (level_push),
      .level_data (level_push_data),
      .level_full (level_full),
      .busy       (walk_busy)
  );

  // Queue levels are not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(RECORD_DEPTH+1)-1:0] record_count;
  logic [ $clog2(LEVEL_DEPTH+1)-1:0] level_count;
  // verilator lint_on UNUSEDSIGNAL

  pav_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(RECORD_DEPTH)
  ) u_record_fifo (
      .clk      (clk_gated),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (record_push),
      .push_data(record_push_data),
      .pop      (record_pop),
      .pop_data (record_head),
      .empty    (record_empty),
      .full     (record_full),
      .count    (record_count)
  );

  pav_fifo #(
      .WIDTH($bits(level_entry_t)),
      .DEPTH(LEVEL_DEPTH)
  ) u_level_fifo (
      .clk      (clk_gated),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (level_push),
      .push_data(level_push_data),
      .pop      (level_pop),
      .pop_data (level_head),
      .empty    (level_empty),
      .full     (level_full),
      .count    (level_count)
  );
  pav_ec_emit u_emit (
      .clk         (clk_gated),
      .rst_n       (rst_n),
      .clear       (clear),
      .record_empty(record_empty),
      .record_data (record_head),
      .record_pop  (record_pop),
      .level_empty (level_empty),
      .level_data  (level_head),
      .level_pop   (level_pop),
      .out_valid   (element_valid),
      .out_ready   (element_ready),
      .out_element (element),
      .busy        (emit_busy)
  );

  // ---------------------------------------------------------------------------
  // Bit packer and emulation prevention
  // ---------------------------------------------------------------------------

  logic   word_valid;
  logic   word_ready;
  word_t  word;
  logic   pack_busy;
  logic   group_valid;
  logic   group_ready;
  group_t group;
  logic   epb_busy;

  pav_ec_pack u_pack (
      .clk          (clk_gated),
      .rst_n        (rst_n),
      .clear        (clear),
      .in_valid     (element_valid),
      .in_ready     (element_ready),
      .in_element   (element),
      .out_valid    (word_valid),
      .out_ready    (word_ready),
      .out_word     (word),
      .mb_bits_valid(rc.mb_bits_valid),
      .mb_bits      (rc.mb_bits),
      .busy         (pack_busy)
  );

  pav_ec_hdr_bits u_hdr_bits (
      .clk           (clk_gated),
      .rst_n         (rst_n),
      .clear         (clear),
      .frame_start   (frame.frame_start),
      .taken         (element_valid && element_ready),
      .element       (element),
      .hdr_bits_valid(rc.hdr_bits_valid),
      .hdr_bits      (rc.hdr_bits)
  );

  pav_ec_epb u_epb (
      .clk      (clk_gated),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (word_valid),
      .in_ready (word_ready),
      .in_word  (word),
      .out_valid(group_valid),
      .out_ready(group_ready),
      .out_group(group),
      .nal_bytes(nal_bytes),
      .busy     (epb_busy)
  );

  // ---------------------------------------------------------------------------
  // Slice end under CABAC
  // ---------------------------------------------------------------------------

  assign path_idle = !walk_busy && !emit_busy && !pack_busy && !epb_busy;

  pav_ec_cabac_end u_cabac_end (
      .clk        (clk_gated),
      .rst_n      (rst_n),
      .clear      (clear),
      .frame_start(frame.frame_start),
      .mb_count   (mb_count),
      .bin_taken  (bin_valid && bin_ready && !bin.trial),
      .bin_kind   (bin.kind),
      .start      (slice_coded && !tail_active && !binarizer_busy && !coder_busy && !coder_valid),
      .path_idle  (path_idle),
      .nal_bytes  (nal_bytes),
      .out_valid  (tail_valid),
      .out_ready  (tail_ready),
      .out_element(tail_element),
      .active     (tail_active),
      .done       (tail_done)
  );

  // ---------------------------------------------------------------------------
  // Ring writer
  // ---------------------------------------------------------------------------

  logic bsw_busy;

  pav_ec_bsw #(
      .DATA_W(DATA_W)
  ) u_bsw (
      .clk               (clk_gated),
      .rst_n             (rst_n),
      .in_valid          (group_valid),
      .in_ready          (group_ready),
      .in_group          (group),
      .frame_start       (frame.frame_start),
      .frame_abort       (frame.abort),
      .engine_idle       (wr.idle),
      .ring_base         (ring.base),
      .ring_size         (ring.size),
      .read_offset       (ring.read_offset),
      .reset_pointer     (ring.reset_pointer),
      .write_offset      (ring.write_offset),
      .stalled           (ring.stalled),
      .frame_done        (frame_done),
      .frame_start_offset(ring.frame_start_offset),
      .frame_bytes       (ring.frame_bytes),
      .au_valid          (au_valid),
      .au_bytes          (au_bytes),
      .aw_valid          (wr.aw_valid),
      .aw_ready          (wr.aw_ready),
      .aw_addr           (wr.aw_addr),
      .aw_len            (wr.aw_len),
      .w_valid           (wr.w_valid),
      .w_ready           (wr.w_ready),
      .w_data            (wr.w_data),
      .w_strb            (wr.w_strb),
      .w_last            (wr.w_last),
      .b_valid           (wr.b_valid),
      .busy              (bsw_busy)
  );

  assign ring.frame_done = frame_done;

  // ---------------------------------------------------------------------------
  // Clock enable
  // ---------------------------------------------------------------------------

  // Between macroblocks the unit waits for S3 with its clock stopped. A header
  // commit, a coefficient write or a write response opens the gate again.
  logic work;
  logic cavlc_work;
  logic cabac_work;

  assign cavlc_work = mbseq_busy || ((state == FRAME_MACROBLOCKS) && start_token && !cabac);
  assign cabac_work = binarizer_busy || coder_busy || coder_valid || coder_init ||
                      ((state == FRAME_MACROBLOCKS) && start_token && cabac);

  // Registered pulses towards other units keep the gate open for the edge
  // that clears them.
  assign work = ((state != FRAME_IDLE) && (state != FRAME_MACROBLOCKS)) ||
                ((state == FRAME_MACROBLOCKS) && start_token) || cavlc_work || cabac_work ||
                slice_coded || tail_active || tail_done || walk_busy || emit_busy || pack_busy ||
                epb_busy || bsw_busy || start_headers || start_filler || rc.mb_bits_valid ||
                rc.hdr_bits_valid || rc.frame_bits_valid || frame_done;

  assign clk_enable = work || frame.frame_start || frame.abort || stage.start ||
                      syntax.coef_valid || syntax.hdr_valid || ring.reset_pointer || wr.b_valid ||
                      rc.filler_valid;

  pav_clk_gate u_clk_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (clk_enable),
      .test_enable(1'b0),
      .clk_gated  (clk_gated)
  );

  // Path gates, opened by the frame start of their own mode only
  assign cavlc_enable = cavlc_work || (frame.frame_start && !next_cabac) ||
                        (frame.abort && mbseq_busy);
  assign cabac_enable = cabac_work || (frame.frame_start && next_cabac) || (frame.abort && cabac);

  pav_clk_gate u_cavlc_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (cavlc_enable),
      .test_enable(1'b0),
      .clk_gated  (clk_cavlc)
  );

  pav_clk_gate u_cabac_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (cabac_enable),
      .test_enable(1'b0),
      .clk_gated  (clk_cabac)
  );

endmodule
