// -----------------------------------------------------------------------------
// pav_tq_tb.sv
// Self-checking testbench of the transform unit
// -----------------------------------------------------------------------------

module pav_tq_tb;
  import pav_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int MAX_WIDTH = 352;
  localparam int SEARCH_RANGE_X = 32;
  localparam int PIC_MBS_X = 5;
  localparam int PIC_MBS_Y = 4;
  localparam int OFFSETS = 25;
  localparam int FAST_PICTURES = 4;
  localparam int SLOW_PICTURES = 2 * OFFSETS;
  localparam int PICTURES = SLOW_PICTURES + FAST_PICTURES;
  localparam int MB_TIMEOUT = 3000;
  localparam int SAMPLES = 384;
  localparam int LUMA_SAMPLES = 256;
  localparam int CHROMA_SAMPLES = 64;
  localparam int WORDS = SYNTAX_WORDS;
  localparam int ALL_WORDS = 1 << SYNTAX_WORD_INDEX_W;
  localparam int PCM_WORDS = 24;
  localparam int BUDGET = 340;

  typedef enum int {
    KIND_INTER   = 0,
    KIND_INTRA16 = 1,
    KIND_PCM     = 2,
    KIND_SKIP    = 3,
    KIND_INTRA4  = 4,
    KIND_FORCED  = 5
  } kind_e;

  localparam int KINDS = 6;

  // ---------------------------------------------------------------------------
  // Reference model kernels
  // ---------------------------------------------------------------------------
  import "DPI-C" function void tq_ref_intra_pred(
    input int intra16_mode,
    input int chroma_mode,
    input int avail_top,
    input int avail_left,
    input byte unsigned neighbours[67],
    output byte unsigned prediction[SAMPLES]
  );

  import "DPI-C" function void tq_ref_picture_start();

  import "DPI-C" function int tq_ref_length(
    input int kind,
    input int mb_type,
    input int p_slice,
    input int skip_run,
    input int skip_allowed,
    input int mb_x,
    input int mb_y,
    input int intra16_mode,
    input int chroma_mode,
    input int qp_delta_present,
    input int qp_delta,
    input int mvds[8],
    input int modes[16],
    input int levels[WORDS*16]
  );

  import "DPI-C" function int tq_ref_cabac_length(
    input int kind,
    input int mb_type,
    input int p_slice,
    input int last,
    input int skip_allowed,
    input int mb_x,
    input int mb_y,
    input int intra16_mode,
    input int chroma_mode,
    input int qp_delta,
    input int mvds[8],
    input int modes[16],
    input int levels[WORDS*16]
  );

  import "DPI-C" function void tq_ref_commit(
    input int kind,
    input int mb_x,
    input int mb_y,
    input int modes[16],
    input int levels[WORDS*16]
  );

  import "DPI-C" function void tq_ref_intra4_luma(
    input int qp,
    input int clip,
    input int modes[16],
    input int avail_top,
    input int avail_left,
    input int avail_top_right,
    input byte unsigned neighbours[37],
    input byte unsigned source[SAMPLES],
    inout byte unsigned recon[SAMPLES],
    inout int levels[WORDS*16]
  );

  import "DPI-C" function int tq_ref_intra4_syntax(
    input int mb_x,
    input int mb_y,
    input int modes[16],
    output int flags[16],
    output int remaining[16]
  );

  import "DPI-C" function void tq_ref_mb(
    input int kind,
    input int qp,
    input int chroma_offset,
    input int clip,
    input byte unsigned source[SAMPLES],
    input byte unsigned prediction[SAMPLES],
    output byte unsigned recon[SAMPLES],
    output int levels[WORDS*16]
  );

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  pav_frame_if frame ();
  pav_stage_if stage ();
  pav_src_rd_if src ();
  pav_decision_if decision ();
  pav_pred_if pred ();
  pav_line_rd_if line ();
  pav_recon_if recon ();
  pav_syntax_if syntax ();
  pav_mode_rd_if top_modes ();
  pav_verdict_if verdict ();

  pav_tq #(
      .MAX_WIDTH     (MAX_WIDTH),
      .SEARCH_RANGE_X(SEARCH_RANGE_X)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .frame   (frame),
      .stage   (stage),
      .src     (src),
      .decision(decision),
      .pred    (pred),
      .line    (line),
      .top_modes(top_modes),
      .recon   (recon),
      .syntax  (syntax),
      .verdict (verdict)
  );

  int errors;
  int checks;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("  mismatch at cycle %0d: %s", cycle, what);
  endtask

  // ---------------------------------------------------------------------------
  // Source buffer, responses in order after a random latency
  // ---------------------------------------------------------------------------
  logic   [ROW_W-1:0] src_mem   [SRC_SLOTS] [MB_ROWS];
  bit                 fast_mode;
  longint             src_due   [        $];
  logic   [ROW_W-1:0] src_data  [        $];

  always @(posedge clk) begin
    if (!rst_n || frame.abort) begin
      src.req_ready  <= 1'b0;
      src.resp_valid <= 1'b0;
      src_due.delete();
      src_data.delete();
    end else begin
      if (src.req_valid && src.req_ready) begin
        longint due;
        due = cycle + (fast_mode ? 64'd1 : 64'($urandom_range(1, 4)));
        if (src_due.size() > 0 && src_due[$] >= due) due = src_due[$] + 1;
        src_due.push_back(due);
        src_data.push_back(src_mem[int'(src.req_slot)][int'(src.req_row)]);
      end
      src.req_ready <= fast_mode ? 1'b1 : ($urandom_range(0, 3) != 0);
      if (src_due.size() > 0 && src_due[0] <= cycle + 1) begin
        src.resp_valid <= 1'b1;
        src.resp_data  <= src_data[0];
        void'(src_due.pop_front());
        void'(src_data.pop_front());
      end else begin
        src.resp_valid <= 1'b0;
        src.resp_data  <= 'x;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Motion compensation, rows in random order
  // ---------------------------------------------------------------------------
  logic [ROW_W-1:0] mc_rows [MB_ROWS];
  int               mc_order[      $];
  bit               mc_go;

  always @(posedge clk) begin
    if (!rst_n || frame.abort) begin
      pred.valid <= 1'b0;
      mc_order.delete();
    end else begin
      if (pred.valid && pred.ready) begin
        void'(mc_order.pop_front());
      end
      if (mc_go) begin
        mc_order.delete();
        for (int row = 0; row < MB_ROWS; row++) mc_order.push_back(row);
        if (!fast_mode) mc_order.shuffle();
      end
      if (!(pred.valid && !pred.ready)) begin
        if ((mc_order.size() > 0) && !mc_go && (fast_mode || $urandom_range(0, 2) != 0)) begin
          pred.valid <= 1'b1;
          pred.row   <= MB_ROW_INDEX_W'(mc_order[0]);
          pred.data  <= mc_rows[mc_order[0]];
          pred.last  <= (mc_order.size() == 1);
        end else begin
          pred.valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Syntax buffer space, sometimes full
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (fast_mode) syntax.free_slots <= 2'd3;
    else syntax.free_slots <= 2'($urandom_range(0, 3));
  end

  // ---------------------------------------------------------------------------
  // Output capture
  // ---------------------------------------------------------------------------
  logic       [        ROW_W-1:0] got_rows        [MB_ROWS];
  int                             got_row_count   [MB_ROWS];
  logic       [SYNTAX_WORD_W-1:0] got_words       [ALL_WORDS];
  int                             got_word_count  [ALL_WORDS];
  // Vector differences belong to mode decision
  /* verilator lint_off UNUSEDSIGNAL */
  mb_syntax_t                     got_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [             26:0] got_coded;
  int                             got_hdr_count;
  dbk_info_t                      got_info;
  int                             got_info_count;
  int                             got_length_count;
  int                             got_length;
  logic                           got_slot;
  logic       [SYNTAX_SLOT_W-1:0] got_syntax_slot;
  logic       [SYNTAX_SLOT_W-1:0] got_hdr_slot;

  task automatic clear_capture();
    for (int row = 0; row < MB_ROWS; row++) got_row_count[row] = 0;
    for (int word = 0; word < ALL_WORDS; word++) got_word_count[word] = 0;
    got_hdr_count  = 0;
    got_info_count = 0;
    got_length_count = 0;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (recon.row_valid) begin
        got_rows[recon.row] <= recon.data;
        got_row_count[recon.row] <= got_row_count[recon.row] + 1;
        got_slot <= recon.slot;
      end
      if (syntax.coef_valid) begin
        got_words[syntax.coef_word] <= syntax.coef_data;
        got_word_count[syntax.coef_word] <= got_word_count[syntax.coef_word] + 1;
        got_syntax_slot <= syntax.coef_slot;
      end
      if (syntax.hdr_valid) begin
        got_hdr       <= syntax.hdr;
        got_coded     <= syntax.coded_words;
        got_hdr_slot  <= syntax.hdr_slot;
        got_hdr_count <= got_hdr_count + 1;
      end
      if (decision.length_valid) begin
        got_length       <= int'(decision.length_bits);
        got_length_count <= got_length_count + 1;
      end
      if (recon.info_valid) begin
        got_info       <= recon.info;
        got_info_count <= got_info_count + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Intra line buffer reader of another unit, checked between macroblocks
  // ---------------------------------------------------------------------------
  // Line buffer and modes are only checked against the models outside the
  // wait for a verdict, because the models follow the verdict
  bit               verdict_window;
  logic [ROW_W-1:0] line_luma_model    [PIC_MBS_X];
  logic [ROW_W-1:0] line_chroma_model  [PIC_MBS_X];
  bit               line_known         [PIC_MBS_X];
  int               line_row           [PIC_MBS_X];
  bit               line_check_q;
  int               line_x_q;
  int               line_reads_checked;

  always @(posedge clk) begin
    if (!rst_n) begin
      line.req_valid <= 1'b0;
      line_check_q   <= 1'b0;
    end else begin
      line_check_q <= 1'b0;
      if (line.req_valid && line.req_ready) begin
        line_check_q <= !stage.busy && !stage.start && line_known[int'(line.req_mb_x)] &&
            !verdict_window;
        line_x_q     <= int'(line.req_mb_x);
      end
      if (line_check_q) begin
        line_reads_checked <= line_reads_checked + 1;
        if (!line.resp_valid) fail("line buffer response missing");
        if (line.resp_luma !== line_luma_model[line_x_q])
          fail($sformatf("line buffer luma of column %0d", line_x_q));
        if (line.resp_chroma !== line_chroma_model[line_x_q])
          fail($sformatf("line buffer chroma of column %0d", line_x_q));
        if (line_x_q > 0 && line_known[line_x_q-1] && line_row[line_x_q-1] == line_row[line_x_q]) begin
          if (line.resp_luma_top_left !== line_luma_model[line_x_q-1][ROW_W-1-:8])
            fail($sformatf("line buffer luma corner of column %0d", line_x_q));
          if (line.resp_chroma_top_left !== line_chroma_model[line_x_q-1][ROW_W-1-:16])
            fail($sformatf("line buffer chroma corner of column %0d", line_x_q));
        end
      end
      if (!(line.req_valid && !line.req_ready)) begin
        line.req_valid <= ($urandom_range(0, 3) == 0);
        line.req_mb_x  <= MB_X_W'($urandom_range(0, PIC_MBS_X - 1));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Top-row modes reader of the intra search, checked between macroblocks
  // ---------------------------------------------------------------------------
  logic [3:0][3:0] modes_model[PIC_MBS_X];
  bit              modes_known[PIC_MBS_X];
  bit              modes_check_q;
  int              modes_x_q;
  int              modes_reads_checked;

  always @(posedge clk) begin
    if (!rst_n) begin
      top_modes.req_valid <= 1'b0;
      modes_check_q       <= 1'b0;
    end else begin
      modes_check_q <= 1'b0;
      if (top_modes.req_valid && top_modes.req_ready) begin
        modes_check_q <= !stage.busy && !stage.start && modes_known[int'(top_modes.req_mb_x)] &&
            !verdict_window;
        modes_x_q     <= int'(top_modes.req_mb_x);
      end
      if (modes_check_q) begin
        modes_reads_checked <= modes_reads_checked + 1;
        if (!top_modes.resp_valid) fail("top-row modes response missing");
        if (top_modes.resp_modes !== modes_model[modes_x_q])
          fail($sformatf("top-row modes of column %0d", modes_x_q));
      end
      if (!(top_modes.req_valid && !top_modes.req_ready)) begin
        top_modes.req_valid <= ($urandom_range(0, 3) == 0);
        top_modes.req_mb_x  <= MB_X_W'($urandom_range(0, PIC_MBS_X - 1));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Expected picture, reconstruction from the model
  // ---------------------------------------------------------------------------
  byte unsigned pic_luma[PIC_MBS_Y*16][PIC_MBS_X*16];
  byte unsigned pic_cb  [ PIC_MBS_Y*8][ PIC_MBS_X*8];
  byte unsigned pic_cr  [ PIC_MBS_Y*8][ PIC_MBS_X*8];

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  function automatic byte unsigned noisy(input int value, input int spread);
    int result;
    result = value + $urandom_range(0, 2 * spread) - spread;
    if (result < 0) result = 0;
    if (result > 255) result = 255;
    return byte'(result);
  endfunction

  task automatic make_source(output byte unsigned samples[SAMPLES], input int pattern);
    int base;
    int slope_x;
    int slope_y;
    base    = $urandom_range(0, 255);
    slope_x = $urandom_range(0, 8) - 4;
    slope_y = $urandom_range(0, 8) - 4;
    for (int k = 0; k < SAMPLES; k++) begin
      int x;
      int y;
      if (k < LUMA_SAMPLES) begin
        x = k % 16;
        y = k / 16;
      end else begin
        x = (k % 64) % 8;
        y = (k % 64) / 8;
      end
      unique case (pattern)
        0: samples[k] = byte'($urandom_range(0, 255));
        1: samples[k] = noisy(base + slope_x * x + slope_y * y, 3);
        2: samples[k] = ($urandom_range(0, 1) == 1) ? 8'd255 : 8'd0;
        default: samples[k] = byte'(base);
      endcase
    end
  endtask

  task automatic make_inter_prediction(input byte unsigned source[SAMPLES],
                                       output byte unsigned samples[SAMPLES], input int pattern);
    for (int k = 0; k < SAMPLES; k++) begin
      unique case (pattern)
        0: samples[k] = byte'($urandom_range(0, 255));
        1: samples[k] = noisy(int'(source[k]), 6);
        2: samples[k] = 8'd255 - source[k];
        default: samples[k] = source[k];
      endcase
    end
  endtask

  // Rows of the buffers: luma rows then interleaved CbCr rows
  function automatic logic [ROW_W-1:0] pack_row(input byte unsigned samples[SAMPLES],
                                                input int row);
    logic [ROW_W-1:0] data;
    for (int k = 0; k < 16; k++) begin
      if (row < 16) begin
        data[8*k+:8] = samples[16*row+k];
      end else begin
        data[8*k+:8] = samples[LUMA_SAMPLES+(k%2)*CHROMA_SAMPLES+8*(row-16)+k/2];
      end
    end
    return data;
  endfunction

  function automatic bit word_nonzero(input int levels[WORDS*16], input int word);
    for (int k = 0; k < 16; k++) begin
      if (levels[16*word+k] != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int coding_index(input int x, input int y);
    return 8 * (y / 2) + 4 * (x / 2) + 2 * (y % 2) + (x % 2);
  endfunction

  // ---------------------------------------------------------------------------
  // One macroblock
  // ---------------------------------------------------------------------------
  int qp_pred;
  int skip_run;
  bit p_slice;
  int lengths_checked;
  int cabac_lengths_checked;
  int cabac_length_max;
  int cabac_verdicts_normal;
  int cabac_verdicts_pcm;
  int cabac_row_end_flagged;
  int cabac_flagged_intra4;
  int cabac_flagged_rejected;
  int cabac_last_checked;
  int cabac_intra4_checked;
  int length_zero_seen;
  int recodes;
  int recodes_qp0;
  int max_recode;
  int mb_index;
  int max_cycles         [KINDS];
  int mb_count           [KINDS];
  int qp_seen_intra4     [2] [52];
  int modes4_seen        [9];
  int top_right_missing  [2];
  int pred_flag_seen     [2];
  int qp_seen_intra      [2] [52];
  int qp_seen_inter      [2] [52];
  int modes_seen         [4] [ 4] [4];
  int aborts;
  int resets;
  bit interrupt_by_reset;
  int clipped_levels;
  int large_levels;
  int kind_qp_counter    [KINDS] [ 2];
  int forced_seen        [2];
  int forced_would_code;

  task automatic run_mb(input int mb_x, input int mb_y, input kind_e kind_in, input int qp,
                        input int chroma_offset, input bit cavlc, input int abort_after);
    byte unsigned       source         [ SAMPLES];
    byte unsigned       prediction     [ SAMPLES];
    byte unsigned       expected       [ SAMPLES];
    byte unsigned       neighbours     [      67];
    int                 levels         [WORDS*16];
    kind_e              kind;
    int                 intra16_mode;
    int                 chroma_mode;
    bit                 avail_top;
    bit                 avail_left;
    mb_decision_t       decided;
    longint             start_cycle;
    logic         [2:0] slot;
    int                 waited;
    int                 cbp_luma;
    int                 cbp_chroma;
    bit                 delta_present;
    int                 qp_final;
    int                 expected_delta;
    int                 mvds           [       8];
    int                 parts;
    int                 expected_length;
    int                 limit;
    bit                 recoded;
    bit                 coded;
    kind_e              coded_kind;
    kind_e              final_kind;
    int                 modes4         [      16];
    byte unsigned       luma_edge      [      37];
    bit                 avail_top_right;
    bit                 forced;
    bit                 skip_rejected;
    int                 limit_used;
    bit                 flagged;
    bit                 verdict_pcm;
    int                 qp_pred_before;

    // A forced macroblock is intra 16x16 apart from its levels and QP
    forced     = (kind_in == KIND_FORCED);
    skip_rejected = 1'b0;
    flagged    = 1'b0;
    verdict_pcm = 1'b0;
    qp_pred_before = qp_pred;
    kind       = forced ? KIND_INTRA16 : kind_in;
    recoded    = 1'b0;
    coded      = 1'b0;
    avail_top  = (mb_y > 0);
    avail_left = (mb_x > 0);
    avail_top_right = avail_top && (mb_x < PIC_MBS_X - 1);
    slot       = 3'(mb_index % SRC_SLOTS);
    for (int k = 0; k < 16; k++) modes4[k] = 2;

    // Source and prediction
    make_source(source, $urandom_range(0, 3));
    for (int row = 0; row < MB_ROWS; row++) src_mem[slot][row] = pack_row(source, row);

    intra16_mode = 2;
    chroma_mode  = 0;
    if (kind == KIND_INTRA16 || kind == KIND_INTRA4) begin
      if (kind == KIND_INTRA16) begin
        do
        intra16_mode = $urandom_range(0, 3);
        while ((intra16_mode == 0 && !avail_top) || (intra16_mode == 1 && !avail_left) ||
               (intra16_mode == 3 && !(avail_top && avail_left)));
      end else begin
        choose_modes4(avail_top, avail_left, avail_top_right, modes4);
      end
      do
      chroma_mode = $urandom_range(0, 3);
      while ((chroma_mode == 2 && !avail_top) || (chroma_mode == 1 && !avail_left) ||
             (chroma_mode == 3 && !(avail_top && avail_left)));
      if (kind == KIND_INTRA16) modes_seen[intra16_mode][chroma_mode][{avail_top, avail_left}]++;
      for (int k = 0; k < 67; k++) neighbours[k] = byte'($urandom_range(0, 255));
      if (avail_top) begin
        for (int k = 0; k < 16; k++) neighbours[k] = pic_luma[16*mb_y-1][16*mb_x+k];
        for (int k = 0; k < 8; k++) neighbours[16+k] = pic_cb[8*mb_y-1][8*mb_x+k];
        for (int k = 0; k < 8; k++) neighbours[24+k] = pic_cr[8*mb_y-1][8*mb_x+k];
      end
      if (avail_left) begin
        for (int k = 0; k < 16; k++) neighbours[32+k] = pic_luma[16*mb_y+k][16*mb_x-1];
        for (int k = 0; k < 8; k++) neighbours[48+k] = pic_cb[8*mb_y+k][8*mb_x-1];
        for (int k = 0; k < 8; k++) neighbours[56+k] = pic_cr[8*mb_y+k][8*mb_x-1];
      end
      if (avail_top && avail_left) begin
        neighbours[64] = pic_luma[16*mb_y-1][16*mb_x-1];
        neighbours[65] = pic_cb[8*mb_y-1][8*mb_x-1];
        neighbours[66] = pic_cr[8*mb_y-1][8*mb_x-1];
      end
      tq_ref_intra_pred(intra16_mode, chroma_mode, int'(avail_top), int'(avail_left), neighbours,
                        prediction);
      for (int k = 0; k < 37; k++) luma_edge[k] = byte'($urandom_range(0, 255));
      for (int k = 0; k < 16; k++) begin
        if (avail_top) luma_edge[k] = neighbours[k];
        if (avail_left) luma_edge[20+k] = neighbours[32+k];
      end
      for (int k = 0; k < 4; k++) begin
        if (avail_top_right) luma_edge[16+k] = pic_luma[16*mb_y-1][16*mb_x+16+k];
      end
      if (avail_top && avail_left) luma_edge[36] = neighbours[64];
    end else begin
      make_inter_prediction(source, prediction, $urandom_range(0, 3));
    end
    for (int row = 0; row < MB_ROWS; row++) mc_rows[row] = pack_row(prediction, row);

    // Decision
    decided              = '0;
    decided.qp           = QP_W'(qp);
    decided.intra16_mode = intra16_mode_e'(intra16_mode);
    decided.chroma_mode  = chroma_mode_e'(chroma_mode);
    for (int k = 0; k < 16; k++) decided.intra4_modes[k] = 4'(modes4[k]);
    for (int quadrant = 0; quadrant < 4; quadrant++) begin
      decided.vectors[quadrant].x = MV_W'($urandom_range(0, 255) - 128);
      decided.vectors[quadrant].y = MV_W'($urandom_range(0, 255) - 128);
    end
    unique case (kind)
      KIND_INTRA16: decided.mb_type = MB_I_16X16;
      KIND_INTRA4:  decided.mb_type = MB_I_4X4;
      KIND_PCM:     decided.mb_type = MB_I_PCM;
      KIND_SKIP:    decided.mb_type = MB_P_SKIP;
      default:      decided.mb_type = mb_type_e'($urandom_range(int'(MB_P_16X16), int'(MB_P_8X8)));
    endcase
    decided.intra = (kind == KIND_INTRA16) || (kind == KIND_INTRA4) || (kind == KIND_PCM);
    decided.forced_intra16 = forced;
    unique case (decided.mb_type)
      MB_P_16X16, MB_P_SKIP: parts = 1;
      MB_P_8X8:              parts = 4;
      MB_P_16X8, MB_P_8X16:  parts = 2;
      default:               parts = 0;
    endcase
    for (int k = 0; k < 8; k++) begin
      mvds[k] = 0;
      if (k < 2 * parts) begin
        mvds[k] = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 8191) - 4096 :
            $urandom_range(0, 16) - 8;
      end
      decided.mvds[k/2].x = (k % 2 == 0) ? MVD_W'(mvds[k]) : decided.mvds[k/2].x;
      decided.mvds[k/2].y = (k % 2 == 1) ? MVD_W'(mvds[k]) : decided.mvds[k/2].y;
    end
    decided.skip_allowed = (kind == KIND_SKIP) ||
        ((decided.mb_type == MB_P_16X16) && ($urandom_range(0, 1) == 1));

    // Start
    clear_capture();
    @(posedge clk);
    stage.start <= 1'b1;
    stage.mb.x <= MB_X_W'(mb_x);
    stage.mb.y <= MB_Y_W'(mb_y);
    stage.mb.index <= MB_INDEX_W'(mb_index);
    stage.mb.first_in_row <= (mb_x == 0);
    stage.mb.last_in_row <= (mb_x == PIC_MBS_X - 1);
    stage.mb.last_in_frame <= (mb_x == PIC_MBS_X - 1) && (mb_y == PIC_MBS_Y - 1);
    stage.slot <= mb_index[0];
    start_cycle = cycle + 1;
    @(posedge clk);
    stage.start <= 1'b0;
    if (!fast_mode) repeat ($urandom_range(0, 5)) @(posedge clk);
    decision.valid    <= 1'b1;
    decision.decision <= decided;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!decision.tq_taken && waited < MB_TIMEOUT);
    decision.valid <= 1'b0;
    if (kind == KIND_INTER || kind == KIND_SKIP) begin
      if (!fast_mode) repeat ($urandom_range(0, 6)) @(posedge clk);
      mc_go <= 1'b1;
      @(posedge clk);
      mc_go <= 1'b0;
    end

    // Abort or reset in mid-macroblock, nothing of it is checked
    if (abort_after >= 0) begin
      repeat (abort_after) @(posedge clk);
      if (interrupt_by_reset) begin
        rst_n <= 1'b0;
        repeat (4) @(posedge clk);
        checks++;
        if (pred.ready || recon.row_valid || syntax.coef_valid || src.req_valid || stage.done)
          fail("outputs active in reset");
        rst_n <= 1'b1;
        resets++;
      end else begin
        frame.abort <= 1'b1;
        @(posedge clk);
        frame.abort <= 1'b0;
        aborts++;
      end
      @(posedge clk);
      checks++;
      if (stage.busy) fail("busy after abort or reset");
      mb_index++;
      return;
    end

    // Skip check and re-decision
    if (kind == KIND_SKIP) begin
      int sad[3];
      waited = 0;
      while (!decision.skip_sad_valid && waited < MB_TIMEOUT) begin
        @(posedge clk);
        waited++;
      end
      sad = '{0, 0, 0};
      for (int k = 0; k < SAMPLES; k++) begin
        int difference;
        difference = int'(source[k]) - int'(prediction[k]);
        if (difference < 0) difference = -difference;
        sad[(k<LUMA_SAMPLES)?0 : (k<LUMA_SAMPLES+CHROMA_SAMPLES)?1 : 2] += difference;
      end
      checks++;
      if (int'(decision.skip_sad_luma) != sad[0] || int'(decision.skip_sad_cb) != sad[1]
          || int'(decision.skip_sad_cr) != sad[2]) begin
        fail($sformatf(
             "skip SADs %0d %0d %0d, expected %0d %0d %0d",
             decision.skip_sad_luma,
             decision.skip_sad_cb,
             decision.skip_sad_cr,
             sad[0],
             sad[1],
             sad[2]
             ));
      end
      skip_rejected = ($urandom_range(0, 1) == 0);
      if (skip_rejected) begin
        kind = KIND_INTER;
        decided.mb_type = MB_P_16X16;
      end
      @(posedge clk);
      decision.redecide_valid <= 1'b1;
      decision.redecision     <= decided;
      @(posedge clk);
      decision.redecide_valid <= 1'b0;
    end

    // Expected results
    if (forced) begin
      tq_ref_mb(int'(KIND_INTRA16), qp, chroma_offset, int'(cavlc), source, prediction, expected,
                levels);
      for (int k = 0; k < WORDS * 16; k++) begin
        if (levels[k] != 0) begin
          forced_would_code++;
          break;
        end
      end
      forced_seen[cavlc]++;
    end
    tq_ref_mb(int'(forced ? KIND_FORCED : kind), qp, chroma_offset, int'(cavlc), source, prediction,
              expected, levels);
    if (kind == KIND_INTRA4) begin
      tq_ref_intra4_luma(qp, int'(cavlc), modes4, int'(avail_top), int'(avail_left),
                         int'(avail_top_right), luma_edge, source, expected, levels);
    end
    if (kind == KIND_INTRA16 || kind == KIND_INTER || kind == KIND_INTRA4) begin
      for (int k = 0; k < WORDS * 16; k++) begin
        if (cavlc && (levels[k] == 2063 || levels[k] == -2063)) clipped_levels++;
        if (!cavlc && (levels[k] > 2063 || levels[k] < -2063)) large_levels++;
      end
    end

    // Length and re-decision
    coded_kind = kind;
    final_kind = kind;
    if (kind == KIND_INTRA16 || kind == KIND_INTER || kind == KIND_INTRA4) begin
      int delta;
      int cbp_any;
      coded = 1'b1;
      waited = 0;
      while (!decision.length_valid && waited < MB_TIMEOUT) begin
        @(posedge clk);
        waited++;
      end
      cbp_any = 0;
      for (int word = SYN_LUMA_AC0; word < WORDS; word++) cbp_any |= int'(word_nonzero(levels, word));
      delta = forced ? 0 : qp - qp_pred;
      if (delta > 25) delta -= 52;
      if (delta < -26) delta += 52;
      if (cavlc) begin
        expected_length = tq_ref_length(
            int'(kind), int'(decided.mb_type), int'(p_slice), skip_run,
            int'(decided.skip_allowed), mb_x, mb_y, intra16_mode, chroma_mode,
            int'(kind == KIND_INTRA16 || cbp_any != 0), delta, mvds, modes4, levels);
      end else begin
        expected_length = tq_ref_cabac_length(
            int'(kind), int'(decided.mb_type), int'(p_slice),
            int'((mb_x == PIC_MBS_X - 1) && (mb_y == PIC_MBS_Y - 1)), int'(decided.skip_allowed),
            mb_x, mb_y, intra16_mode, chroma_mode,
            (kind == KIND_INTRA16 || cbp_any != 0) ? delta : 0, mvds, modes4, levels);
        if (expected_length > cabac_length_max) cabac_length_max = expected_length;
        cabac_lengths_checked++;
        if ((mb_x == PIC_MBS_X - 1) && (mb_y == PIC_MBS_Y - 1)) cabac_last_checked++;
        if (kind == KIND_INTRA4) cabac_intra4_checked++;
      end
      limit = ($urandom_range(0, 4) == 0) ? $urandom_range(1, expected_length + 40) :
          (!cavlc && $urandom_range(0, 3) == 0) ? $urandom_range(IPCM_LIMIT_CABAC_CAP + 1, 9000) :
          IPCM_LIMIT_RESET;
      limit_used = (!cavlc && limit > IPCM_LIMIT_CABAC_CAP) ? IPCM_LIMIT_CABAC_CAP : limit;
      begin
        checks++;
        lengths_checked++;
        if (int'(decision.length_bits) != expected_length)
          fail($sformatf(
               "mb %0d kind %0d type %0d qp %0d length %0d expected %0d",
               mb_index,
               kind,
               decided.mb_type,
               qp,
               decision.length_bits,
               expected_length
               ));
      end
      @(posedge clk);
      if (expected_length == 0) begin
        decided.mb_type = MB_P_SKIP;
        final_kind = KIND_SKIP;
        length_zero_seen++;
      end else if (!forced && expected_length > limit_used && !cavlc) begin
        // Flagged: coded as decided, the verdict comes after the commit
        decided.pcm_check = 1'b1;
        decided.pcm_bound = 16'(expected_length);
        flagged           = 1'b1;
        verdict_pcm       = ($urandom_range(0, 1) == 0);
        verdict_window    = 1'b1;
        final_kind        = verdict_pcm ? KIND_PCM : kind;
        if (verdict_pcm) cabac_verdicts_pcm++;
        else cabac_verdicts_normal++;
        if (mb_x == PIC_MBS_X - 1) cabac_row_end_flagged++;
      end else if (!forced && expected_length > limit_used) begin
        decided.mb_type = MB_I_PCM;
        decided.vectors = '0;
        decided.intra   = 1'b1;
        recoded         = 1'b1;
        kind            = KIND_PCM;
        final_kind      = KIND_PCM;
        recodes++;
        if (qp == 0 && limit == IPCM_LIMIT_RESET) recodes_qp0++;
      end
      decision.redecide_valid <= 1'b1;
      decision.redecision     <= decided;
      @(posedge clk);
      decision.redecide_valid <= 1'b0;
      tq_ref_commit(int'(final_kind), mb_x, mb_y, modes4, levels);
      if (recoded) begin
        tq_ref_mb(int'(KIND_PCM), qp, chroma_offset, int'(cavlc), source, prediction, expected, levels);
      end
    end else begin
      tq_ref_commit(int'(kind), mb_x, mb_y, modes4, levels);
    end
    skip_run = (decided.mb_type == MB_P_SKIP) ? skip_run + 1 : 0;

    // Completion
    waited = 0;
    while (!stage.done && waited < MB_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (!stage.done) begin
      $display("FAIL tq watchdog: macroblock %0d did not finish", mb_index);
      $fatal(1);
    end
    if (fast_mode) begin
      if (int'(cycle - start_cycle) > max_cycles[coded_kind])
        max_cycles[coded_kind] = int'(cycle - start_cycle);
      if (recoded && int'(cycle - start_cycle) > max_recode)
        max_recode = int'(cycle - start_cycle);
    end
    mb_count[forced ? KIND_FORCED : kind]++;
    if (coded_kind == KIND_INTRA16 && !forced) qp_seen_intra[cavlc][qp]++;
    if (coded_kind == KIND_INTER) qp_seen_inter[cavlc][qp]++;
    if (coded_kind == KIND_INTRA4) qp_seen_intra4[cavlc][qp]++;
    @(posedge clk);

    // Reconstruction
    for (int row = 0; row < MB_ROWS; row++) begin
      logic [ROW_W-1:0] want;
      want = pack_row(expected, row);
      checks++;
      // A P_Skip candidate writes its prediction rows on arrival, and a
      // rejected one writes its coded rows over them
      if (got_row_count[row] != 1 + int'(recoded) + int'(skip_rejected)) begin
        fail($sformatf("mb %0d row %0d written %0d times", mb_index, row, got_row_count[row]));
      end else if (got_rows[row] !== want) begin
        fail($sformatf(
             "mb %0d kind %0d/%0d qp %0d row %0d: %h expected %h",
             mb_index,
             kind_in,
             kind,
             qp,
             row,
             got_rows[row],
             want
             ));
      end
    end
    if (got_slot !== mb_index[0]) fail("reconstruction slot");

    // Levels
    for (int word = 0; word < WORDS; word++) begin
      bit written;
      int times;
      unique case (kind)
        KIND_INTRA16: written = 1'b1;
        KIND_INTER, KIND_INTRA4: written = (word != SYN_LUMA_DC);
        KIND_PCM:     written = (word < 24);
        default:      written = 1'b0;
      endcase
      // A re-coded macroblock first writes the words of its coded form
      times = int'(written);
      if (recoded) times += int'((coded_kind == KIND_INTRA16) || (word != SYN_LUMA_DC));
      checks++;
      if (got_word_count[word] != times) begin
        fail($sformatf("mb %0d word %0d written %0d times", mb_index, word, got_word_count[word]));
      end else if (written) begin
        for (int k = 0; k < 16; k++) begin
          if (int'($signed(got_words[word][16*k+:16])) != levels[16*word+k]) begin
            fail($sformatf(
                 "mb %0d kind %0d qp %0d offset %0d cavlc %0d word %0d position %0d: %0d expected %0d",
                 mb_index,
                 kind,
                 qp,
                 chroma_offset,
                 cavlc,
                 word,
                 k,
                 $signed(
                     got_words[word][16*k+:16]
                 ),
                 levels[16*word+k]
                 ));
          end
        end
      end
      if (got_coded[word] !== ((kind == KIND_PCM) ? written : word_nonzero(levels, word)))
        fail($sformatf("mb %0d coded flag of word %0d", mb_index, word));
    end

    // PCM samples of the reconstruction under CABAC, for every coded macroblock
    // that is not forced
    for (int word = WORDS; word < ALL_WORDS; word++) begin
      bit written;
      int pcm;
      pcm = word - SYN_PCM0;
      written = !cavlc && !forced && (pcm >= 0) && (pcm < PCM_WORDS) &&
          (kind == KIND_INTRA16 || kind == KIND_INTER || kind == KIND_INTRA4);
      checks++;
      if (got_word_count[word] != int'(written)) begin
        fail($sformatf("mb %0d word %0d written %0d times", mb_index, word, got_word_count[word]));
      end else if (written) begin
        for (int k = 0; k < 16; k++) begin
          int sample;
          if (pcm < 16) sample = 16 * pcm + k;
          else if (pcm < 20) sample = LUMA_SAMPLES + 16 * (pcm - 16) + k;
          else sample = LUMA_SAMPLES + CHROMA_SAMPLES + 16 * (pcm - 20) + k;
          if (got_words[word][16*k+:16] !== {8'h00, expected[sample]}) begin
            fail($sformatf("mb %0d PCM word %0d sample %0d: %0d expected %0d", mb_index, pcm, k,
                           got_words[word][16*k+:16], expected[sample]));
          end
        end
      end
    end
    if (flagged) begin
      if (kind == KIND_INTRA4) cabac_flagged_intra4++;
      if (skip_rejected) cabac_flagged_rejected++;
    end

    // Header and side information
    cbp_luma   = 0;
    cbp_chroma = 0;
    if (kind == KIND_INTRA16 || kind == KIND_INTER || kind == KIND_INTRA4) begin
      for (int block = 0; block < 16; block++) begin
        if (word_nonzero(levels, SYN_LUMA_AC0 + block))
          cbp_luma |= (kind == KIND_INTRA16) ? 15 : (1 << (block / 4));
      end
      for (int word = SYN_CB_AC0; word < WORDS; word++) begin
        if (word_nonzero(levels, word)) cbp_chroma = 2;
      end
      if (cbp_chroma == 0 && (word_nonzero(levels, SYN_CB_DC) || word_nonzero(levels, SYN_CR_DC)))
        cbp_chroma = 1;
    end
    delta_present = (kind == KIND_INTRA16) ||
        ((kind == KIND_INTER || kind == KIND_INTRA4) && (cbp_luma != 0 || cbp_chroma != 0));
    qp_final = (delta_present && !forced) ? qp : qp_pred;
    expected_delta = qp_final - qp_pred;
    if (expected_delta > 25) expected_delta -= 52;
    if (expected_delta < -26) expected_delta += 52;
    qp_pred = qp_final;

    checks++;
    if (got_hdr_count != 1 || got_info_count != 1) begin
      fail($sformatf(
           "mb %0d header %0d and side information %0d writes",
           mb_index,
           got_hdr_count,
           got_info_count
           ));
    end else begin
      if (got_hdr.mb_type !== decided.mb_type) fail($sformatf("mb %0d type", mb_index));
      if (int'(got_hdr.cbp_luma) != cbp_luma)
        fail($sformatf("mb %0d cbp luma %0d expected %0d", mb_index, got_hdr.cbp_luma, cbp_luma));
      if (int'(got_hdr.cbp_chroma) != cbp_chroma)
        fail($sformatf(
             "mb %0d cbp chroma %0d expected %0d", mb_index, got_hdr.cbp_chroma, cbp_chroma));
      if (got_hdr.qp_delta_present !== delta_present)
        fail($sformatf("mb %0d delta present", mb_index));
      if (int'(got_hdr.qp_delta) != expected_delta)
        fail($sformatf(
             "mb %0d qp delta %0d expected %0d", mb_index, got_hdr.qp_delta, expected_delta));
      if (int'(got_hdr.qp) != qp_final || int'(got_info.qp) != qp_final)
        fail($sformatf("mb %0d qp", mb_index));
      if (got_hdr.pos.x !== MB_X_W'(mb_x) || got_info.pos.y !== MB_Y_W'(mb_y)) fail("position");
      if (kind == KIND_INTRA16) begin
        if (got_hdr.intra16_mode !== decided.intra16_mode || got_hdr.chroma_mode !== decided.chroma_mode)
          fail("intra modes");
        if (got_hdr.luma_dc_coded !== word_nonzero(levels, SYN_LUMA_DC)) fail("luma DC coded flag");
      end
      if (kind == KIND_INTRA4) begin
        int flags[16];
        int remaining[16];
        void'(tq_ref_intra4_syntax(mb_x, mb_y, modes4, flags, remaining));
        if (got_hdr.chroma_mode !== decided.chroma_mode) fail("intra 4x4 chroma mode");
        for (int index = 0; index < 16; index++) begin
          pred_flag_seen[flags[index]]++;
          if (int'(got_hdr.prev_intra4_flags[index]) != flags[index] ||
              (flags[index] == 0 && int'(got_hdr.rem_intra4_modes[index]) != remaining[index]))
            fail($sformatf("mb %0d prediction mode syntax of block %0d", mb_index, index));
        end
      end else if (got_hdr.prev_intra4_flags !== '0 || got_hdr.rem_intra4_modes !== '0) begin
        fail($sformatf("mb %0d prediction mode syntax of a macroblock not I_NxN", mb_index));
      end
      if (got_info.intra !== (kind == KIND_INTRA16 || kind == KIND_INTRA4 || kind == KIND_PCM))
        fail("side information intra");
      if (got_info.pcm !== (kind == KIND_PCM)) fail("side information pcm");
      for (int block = 0; block < 16; block++) begin
        bit want_nonzero;
        want_nonzero = (kind == KIND_INTRA16 || kind == KIND_INTER || kind == KIND_INTRA4) &&
            word_nonzero(levels, SYN_LUMA_AC0 + coding_index(block % 4, block / 4));
        if (got_info.nonzero[block] !== want_nonzero)
          fail($sformatf("mb %0d nonzero flag %0d", mb_index, block));
        if (kind == KIND_INTER || kind == KIND_SKIP) begin
          if (got_info.vectors[block] !== decided.vectors[2*(block/8)+(block%4)/2])
            fail($sformatf("mb %0d vector of block %0d", mb_index, block));
        end
      end
      if (got_hdr_slot !== got_syntax_slot && kind != KIND_SKIP) fail("syntax slot");
      for (int part = 0; part < 4; part++) begin
        if (got_hdr.mvds[part] !== (decided.intra ? '0 : decided.mvds[part]))
          fail($sformatf("mb %0d vector difference %0d", mb_index, part));
      end
      if (got_length_count != int'(coded))
        fail($sformatf("mb %0d length reported %0d times", mb_index, got_length_count));
      if (got_hdr.pcm_check !== flagged || got_info.pcm_check !== flagged ||
          int'(got_hdr.pcm_bound) != (flagged ? expected_length : 0))
        fail($sformatf("mb %0d I_PCM check flag or bound", mb_index));
    end

    // The entropy coder's verdict, some cycles after the commit. An I_PCM
    // verdict gives the macroblock QP_Y,PRED and the modes of an I_PCM
    // neighbour.
    if (flagged) begin
      repeat ($urandom_range(0, 12)) @(posedge clk);
      verdict.valid <= 1'b1;
      verdict.index <= MB_INDEX_W'(mb_index);
      verdict.pcm   <= verdict_pcm;
      @(posedge clk);
      verdict.valid <= 1'b0;
      repeat (2) @(posedge clk);
      if (verdict_pcm) qp_pred = qp_pred_before;
    end

    // Expected picture and line buffer model
    for (int k = 0; k < LUMA_SAMPLES; k++) pic_luma[16*mb_y+k/16][16*mb_x+k%16] = expected[k];
    for (int k = 0; k < CHROMA_SAMPLES; k++) begin
      pic_cb[8*mb_y+k/8][8*mb_x+k%8] = expected[LUMA_SAMPLES+k];
      pic_cr[8*mb_y+k/8][8*mb_x+k%8] = expected[LUMA_SAMPLES+CHROMA_SAMPLES+k];
    end
    for (int k = 0; k < 4; k++) modes_model[mb_x][k] = 4'((final_kind == KIND_INTRA4) ? modes4[12+k] : 2);
    modes_known[mb_x] = 1'b1;
    verdict_window    = 1'b0;
    if (mb_x > 0) update_line_model(mb_x - 1, mb_y);
    if (mb_x == PIC_MBS_X - 1) update_line_model(mb_x, mb_y);
    mb_index++;
  endtask

  // Random intra 4x4 modes valid for the samples available to each block
  task automatic choose_modes4(input bit avail_top, input bit avail_left, input bit avail_top_right,
                               output int modes[16]);
    for (int raster = 0; raster < 16; raster++) begin
      int x;
      int y;
      bit top;
      bit left;
      bit corner;
      bit right;
      int mode;
      x      = raster % 4;
      y      = raster / 4;
      top    = (y > 0) || avail_top;
      left   = (x > 0) || avail_left;
      corner = top && left && ((x > 0 && y > 0) || (x == 0 && y > 0 && avail_left) ||
                               (y == 0 && x > 0 && avail_top) || (avail_top && avail_left));
      right  = (y == 0) ? ((x == 3) ? avail_top_right : avail_top) :
          ((x < 3) && (coding_index(x + 1, y - 1) < coding_index(x, y)));
      do
      mode = $urandom_range(0, 8);
      while (((mode == 0 || mode == 3 || mode == 7) && !top) || ((mode == 1 || mode == 8) && !left) ||
             ((mode == 4 || mode == 5 || mode == 6) && !corner));
      modes[raster] = mode;
      modes4_seen[mode]++;
      if ((mode == 3 || mode == 7) && top) top_right_missing[int'(right)]++;
    end
  endtask

  task automatic update_line_model(input int mb_x, input int mb_y);
    for (int k = 0; k < 16; k++) begin
      line_luma_model[mb_x][8*k+:8] = pic_luma[16*mb_y+15][16*mb_x+k];
    end
    for (int k = 0; k < 8; k++) begin
      line_chroma_model[mb_x][16*k+:8]   = pic_cb[8*mb_y+7][8*mb_x+k];
      line_chroma_model[mb_x][16*k+8+:8] = pic_cr[8*mb_y+7][8*mb_x+k];
    end
    line_known[mb_x] = 1'b1;
    line_row[mb_x]   = mb_y;
  endtask

  // ---------------------------------------------------------------------------
  // Pictures
  // ---------------------------------------------------------------------------
  task automatic run_picture(input int picture, input int abort_mb);
    int chroma_offset;
    bit cavlc;
    bit intra_picture;
    int frame_qp;
    frame_qp = $urandom_range(0, 51);
    chroma_offset = (picture < SLOW_PICTURES) ? (picture % OFFSETS) - 12 :
        $urandom_range(0, 24) - 12;
    cavlc = (picture % 2 == 0);
    intra_picture = (picture % 3 == 0);
    fast_mode = (picture >= SLOW_PICTURES) && (abort_mb < 0);
    for (int x = 0; x < PIC_MBS_X; x++) begin
      line_known[x]  = 1'b0;
      modes_known[x] = 1'b0;
    end
    p_slice  = !intra_picture || fast_mode || (abort_mb >= 0);
    skip_run = 0;
    tq_ref_picture_start();

    @(posedge clk);
    frame.cfg                         <= '0;
    frame.cfg.coding.entropy_mode     <= cavlc ? ENTROPY_CAVLC : ENTROPY_CABAC;
    frame.cfg.coding.chroma_qp_offset <= CQP_OFFSET_W'(chroma_offset);
    frame.cfg.frame_qp                <= QP_W'(frame_qp);
    frame.cfg.frame_type              <= p_slice ? FRAME_P : FRAME_IDR;
    frame.cfg.width_mbs               <= (MB_X_W + 1)'(PIC_MBS_X);
    frame.cfg.height_mbs              <= (MB_Y_W + 1)'(PIC_MBS_Y);
    frame.frame_start                 <= 1'b1;
    @(posedge clk);
    frame.frame_start <= 1'b0;
    qp_pred = frame_qp;

    for (int mb_y = 0; mb_y < PIC_MBS_Y; mb_y++) begin
      for (int mb_x = 0; mb_x < PIC_MBS_X; mb_x++) begin
        kind_e kind;
        int    qp;
        int    draw;
        int    position;
        position = mb_y * PIC_MBS_X + mb_x;
        draw     = $urandom_range(0, 99);
        if (fast_mode || abort_mb >= 0)
          kind = (draw < 35) ? KIND_INTRA16 : (draw < 70) ? KIND_INTRA4 : KIND_INTER;
        else if (intra_picture)
          kind = (draw < 42) ? KIND_INTRA16 : (draw < 84) ? KIND_INTRA4 : (draw < 92) ? KIND_PCM :
              KIND_FORCED;
        else if (draw < 5) kind = KIND_FORCED;
        else if (draw < 14) kind = KIND_INTRA16;
        else if (draw < 28) kind = KIND_INTRA4;
        else if (draw < 75) kind = KIND_INTER;
        else if (draw < 92) kind = KIND_SKIP;
        else kind = KIND_PCM;
        // Under CABAC only the entropy coder turns a macroblock into I_PCM
        if (!cavlc && kind == KIND_PCM) kind = KIND_INTRA4;
        if (fast_mode) begin
          qp = $urandom_range(0, 3);
        end else begin
          qp = (kind_qp_counter[kind][cavlc] * 11 + kind_qp_counter[kind][cavlc] / 52) % 52;
          kind_qp_counter[kind][cavlc]++;
        end
        if (position == abort_mb) begin
          run_mb(mb_x, mb_y, kind, qp, chroma_offset, cavlc, $urandom_range(0, 150));
          return;
        end
        run_mb(mb_x, mb_y, kind, qp, chroma_offset, cavlc, -1);
        if (!fast_mode) repeat ($urandom_range(0, 8)) @(posedge clk);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int qp_missing;
    errors             = 0;
    checks             = 0;
    cycle              = 0;
    mb_index           = 0;
    line_reads_checked = 0;
    modes_reads_checked = 0;
    modes4_seen        = '{default: 0};
    top_right_missing  = '{0, 0};
    pred_flag_seen     = '{0, 0};
    qp_seen_intra4     = '{default: 0};
    aborts             = 0;
    resets             = 0;
    interrupt_by_reset = 1'b0;
    clipped_levels     = 0;
    large_levels       = 0;
    forced_seen        = '{0, 0};
    forced_would_code  = 0;
    lengths_checked    = 0;
    cabac_lengths_checked = 0;
    cabac_length_max   = 0;
    cabac_verdicts_normal = 0;
    cabac_verdicts_pcm = 0;
    cabac_row_end_flagged = 0;
    cabac_flagged_intra4 = 0;
    cabac_flagged_rejected = 0;
    verdict_window     = 1'b0;
    cabac_last_checked = 0;
    cabac_intra4_checked = 0;
    length_zero_seen   = 0;
    recodes            = 0;
    recodes_qp0        = 0;
    max_recode         = 0;
    kind_qp_counter    = '{default: 0};
    for (int a = 0; a < 4; a++)
    for (int b = 0; b < 4; b++) for (int c = 0; c < 4; c++) modes_seen[a][b][c] = 0;
    max_cycles              = '{default: 0};
    mb_count                = '{default: 0};
    fast_mode               = 1'b0;
    mc_go                   = 1'b0;
    rst_n                   = 1'b0;
    stage.start             = 1'b0;
    stage.mb                = '0;
    stage.slot              = 1'b0;
    frame.cfg               = '0;
    frame.frame_start       = 1'b0;
    frame.frame_active      = 1'b0;
    frame.abort             = 1'b0;
    decision.valid          = 1'b0;
    decision.decision       = '0;
    decision.redecide_valid = 1'b0;
    decision.redecision     = '0;
    verdict.valid           = 1'b0;
    verdict.pending         = 1'b0;
    verdict.index           = '0;
    verdict.pcm             = 1'b0;
    qp_seen_intra           = '{default: 0};
    qp_seen_inter           = '{default: 0};
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int picture = 0; picture < PICTURES; picture++) begin
      if (picture == OFFSETS / 2 || picture == OFFSETS) begin
        interrupt_by_reset = (picture == OFFSETS);
        run_picture(picture, $urandom_range(1, PIC_MBS_X * PIC_MBS_Y - 1));
      end
      run_picture(picture, -1);
    end

    qp_missing = 0;
    // Every QP for intra 16x16 and inter under both entropy modes
    for (int mode = 0; mode < 2; mode++) begin
      for (int q = 0; q < 52; q++) begin
        if (qp_seen_intra[mode][q] == 0) qp_missing++;
        if (qp_seen_intra4[mode][q] == 0) qp_missing++;
        if (qp_seen_inter[mode][q] == 0) qp_missing++;
        if (qp_seen_intra[mode][q] == 0 || qp_seen_inter[mode][q] == 0 ||
            qp_seen_intra4[mode][q] == 0)
          $display(
              "  CAVLC %0d QP %0d: intra 16x16 %0d, inter %0d, intra 4x4 %0d",
              mode,
              q,
              qp_seen_intra[mode][q],
              qp_seen_inter[mode][q],
              qp_seen_intra4[mode][q]
          );
      end
    end
    // Every mode valid for each neighbour availability
    for (int avail = 0; avail < 4; avail++) begin
      for (int mode = 0; mode < 4; mode++) begin
        int luma_uses;
        int chroma_uses;
        bit top;
        bit left;
        top = avail[1];
        left = avail[0];
        luma_uses = 0;
        chroma_uses = 0;
        for (int other = 0; other < 4; other++) begin
          luma_uses += modes_seen[mode][other][avail];
          chroma_uses += modes_seen[other][mode][avail];
        end
        if (luma_uses == 0 && !((mode == 0 && !top) || (mode == 1 && !left) || (mode == 3 && !(top && left))))
          fail($sformatf("intra 16x16 mode %0d never used with top %0d left %0d", mode, top, left));
        if (chroma_uses == 0 && !((mode == 2 && !top) || (mode == 1 && !left) || (mode == 3 && !(top && left))))
          fail($sformatf("chroma mode %0d never used with top %0d left %0d", mode, top, left));
      end
    end
    for (int mode = 0; mode < 9; mode++) begin
      if (modes4_seen[mode] == 0) fail($sformatf("intra 4x4 mode %0d never used", mode));
    end
    if (top_right_missing[0] == 0 || top_right_missing[1] == 0)
      fail("intra 4x4 modes 3 and 7 not used both with and without top-right samples");
    if (pred_flag_seen[0] == 0 || pred_flag_seen[1] == 0)
      fail("intra 4x4 mode not seen both equal to and apart from its prediction");
    if (modes_reads_checked == 0) fail("no top-row modes read checked");
    if (clipped_levels == 0) fail("no level reached the CAVLC clip");
    if (large_levels == 0) fail("no level beyond the CAVLC clip under CABAC");
    if (aborts == 0) fail("no abort");
    if (length_zero_seen == 0) fail("no P_L0_16x16 of length 0");
    if (recodes == 0) fail("no macroblock re-coded as I_PCM");
    if (recodes_qp0 == 0) fail("no macroblock at QP 0 over the I_PCM limit");
    if (cabac_lengths_checked == 0) fail("no CABAC length bound checked");
    if (cabac_verdicts_normal == 0 || cabac_verdicts_pcm == 0 || cabac_row_end_flagged == 0 ||
        cabac_flagged_intra4 == 0)
      fail("no CABAC flagged macroblock with a normal or an I_PCM verdict, at a row end or intra 4x4");
    if (cabac_last_checked == 0) fail("no CABAC bound of a last macroblock checked");
    if (cabac_intra4_checked == 0) fail("no CABAC bound of an intra 4x4 macroblock checked");
    if (resets == 0) fail("no reset in mid-macroblock");
    if (forced_seen[0] == 0 || forced_seen[1] == 0)
      fail("no forced intra macroblock under both entropy modes");
    if (forced_would_code == 0) fail("no forced intra macroblock with levels to drop");
    $display("  macroblocks: inter %0d, intra 16x16 %0d, intra 4x4 %0d, I_PCM %0d, P_Skip %0d, forced intra %0d; %0d checks",
             mb_count[KIND_INTER], mb_count[KIND_INTRA16], mb_count[KIND_INTRA4], mb_count[KIND_PCM],
             mb_count[KIND_SKIP], mb_count[KIND_FORCED], checks);
    $display("  forced intra under CAVLC %0d, CABAC %0d, with levels to drop %0d", forced_seen[1],
             forced_seen[0], forced_would_code);
    $display("  intra 4x4 modes %p, modes 3 and 7 without and with top-right %p, top-row modes reads %0d",
             modes4_seen, top_right_missing, modes_reads_checked);
    $display("  line buffer reads checked: %0d, QPs never used: %0d, aborts: %0d, resets: %0d",
             line_reads_checked, qp_missing, aborts, resets);
    $display("  levels at the CAVLC clip: %0d, beyond it under CABAC: %0d", clipped_levels,
             large_levels);
    $display("  lengths checked: %0d, length 0: %0d, re-coded as I_PCM: %0d (%0d at QP 0)",
             lengths_checked, length_zero_seen, recodes, recodes_qp0);
    $display("  CABAC bounds checked: %0d (last macroblock %0d, intra 4x4 %0d), largest %0d",
             cabac_lengths_checked, cabac_last_checked, cabac_intra4_checked, cabac_length_max);
    $display("  CABAC flagged: verdict normal %0d, I_PCM %0d, at a row end %0d, intra 4x4 %0d, rejected P_Skip %0d",
             cabac_verdicts_normal, cabac_verdicts_pcm, cabac_row_end_flagged,
             cabac_flagged_intra4, cabac_flagged_rejected);
    $display("  cycles per macroblock, worst case: intra 16x16 %0d, intra 4x4 %0d, inter %0d, I_PCM re-coding %0d (budget %0d)",
             max_cycles[KIND_INTRA16], max_cycles[KIND_INTRA4], max_cycles[KIND_INTER], max_recode,
             BUDGET);
    if (max_cycles[KIND_INTRA16] > BUDGET || max_cycles[KIND_INTER] > BUDGET ||
        max_cycles[KIND_INTRA4] > BUDGET)
      fail("cycle budget exceeded");
    if (qp_missing != 0) fail("QP coverage");
    if (errors == 0) begin
      $display("PASS tq");
      $finish;
    end else begin
      $display("FAIL tq %0d mismatches", errors);
      $fatal(1);
    end
  end

  // Global watchdog
  initial begin
    #50ms;
    $display("FAIL tq global watchdog");
    $fatal(1);
  end

endmodule
