// -----------------------------------------------------------------------------
// pav_ec_cabac_bin_tb.sv
// CABAC binarizer against the reference model
// -----------------------------------------------------------------------------

// Random frames go through the syntax buffer into the binarizer, and every
// bin is compared with the model's binarization. The testbench works on the
// falling clock edge, so a handshake seen there completes at the next rising
// edge.
module pav_ec_cabac_bin_tb;
  import pav_pkg::*;
  import pav_ec_pkg::*;

  parameter int MAX_WIDTH = 1920;

  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int RANDOM_FRAMES = 40;

  import "DPI-C" function void cb_seed(int seed);
  import "DPI-C" function int cb_gen_frame(
    int width_mbs,
    int height_mbs,
    int p_slice,
    int style
  );
  import "DPI-C" function int cb_mb_field(
    int mb,
    int field
  );
  import "DPI-C" function int cb_mb_level(
    int mb,
    int word,
    int pos
  );
  import "DPI-C" function int cb_expected_count();
  import "DPI-C" function int cb_stat(int index);
  import "DPI-C" function int cb_expected(
    int index,
    int field
  );

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL ec_cabac_bin watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  logic                                 clear;
  logic                                 frame_start;
  logic                                 p_slice;
  logic                                 run;
  logic                                 mb_start;
  logic                                 slice_done;
  logic       [                    1:0] free_slots;
  logic                                 coef_valid;
  logic       [      SYNTAX_SLOT_W-1:0] coef_slot;
  logic       [SYNTAX_WORD_INDEX_W-1:0] coef_word;
  logic       [      SYNTAX_WORD_W-1:0] coef_data;
  logic                                 hdr_valid;
  logic       [      SYNTAX_SLOT_W-1:0] hdr_slot;
  mb_syntax_t                           hdr;
  logic       [       SYNTAX_WORDS-1:0] coded_words;
  logic                                 head_valid;
  mb_syntax_t                           head_hdr;
  logic       [       SYNTAX_WORDS-1:0] head_coded;
  logic                                 release_slot;
  logic                                 read_sel;
  logic       [SYNTAX_WORD_INDEX_W-1:0] read_word;
  levels_t                              read_data;
  logic                                 verdict_valid;
  logic                                 verdict_pcm;
  logic       [         MB_INDEX_W-1:0] trial_index;
  logic                                 bin_valid;
  logic                                 bin_ready;
  bin_t                                 bin;
  logic                                 busy;

  pav_ec_synbuf u_synbuf (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .free_slots  (free_slots),
      .coef_valid  (coef_valid),
      .coef_slot   (coef_slot),
      .coef_word   (coef_word),
      .coef_data   (coef_data),
      .hdr_valid   (hdr_valid),
      .hdr_slot    (hdr_slot),
      .hdr         (hdr),
      .coded_words (coded_words),
      .head_valid  (head_valid),
      .head_hdr    (head_hdr),
      .head_coded  (head_coded),
      .release_slot(release_slot),
      .read_sel    (read_sel),
      .read_word   (read_word),
      .read_data   (read_data)
  );

  pav_ec_cabac_bin #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .frame_start (frame_start),
      .p_slice     (p_slice),
      .run         (run),
      .mb_start    (mb_start),
      .slice_done  (slice_done),
      .head_valid  (head_valid),
      .head_hdr    (head_hdr),
      .head_coded  (head_coded),
      .release_slot(release_slot),
      .read_sel    (read_sel),
      .read_word   (read_word),
      .read_data   (read_data),
      .verdict_valid(verdict_valid),
      .verdict_pcm (verdict_pcm),
      .trial_index (trial_index),
      .bin_valid   (bin_valid),
      .bin_ready   (bin_ready),
      .bin         (bin),
      .busy        (busy)
  );

  // No macroblock is flagged for the I_PCM check here
  assign verdict_valid = 1'b0;
  assign verdict_pcm   = 1'b0;

  // ---------------------------------------------------------------------------
  // Bin comparison
  // ---------------------------------------------------------------------------

  int  expected_index;
  int  expected_total;
  int  stall_percent;
  int  run_percent;
  int  bins_checked;
  bit  slice_seen;
  int  abort_at;
  int  aborts;
  bit  abort_request;
  bit  aborted;

  function automatic string kind_name(input int kind);
    case (kind)
      0: return "decision";
      1: return "bypass";
      2: return "terminate";
      3: return "start";
      4: return "element";
      default: return "unknown";
    endcase
  endfunction

  // The offer seen here is taken at the next rising edge when ready is set now
  always @(negedge clk) begin
    logic ready_next;
    if (!rst_n) begin
      bin_ready <= 1'b0;
      run       <= 1'b0;
    end else begin
      ready_next = ($urandom_range(0, 99) >= stall_percent);
      if (bin_valid && aborted) begin
        errors++;
        if (errors < 10) $display("ERROR bin offered after the frame was aborted");
      end
      if (bin_valid && ready_next && !aborted) begin
        if ((abort_at >= 0) && (expected_index >= abort_at)) begin
          abort_request = 1'b1;
        end
        if (expected_index >= expected_total) begin
          errors++;
          if (errors < 10) $display("ERROR bin past the end of the frame, kind %0d", bin.kind);
        end else begin
          int  kind;
          int  ctx;
          int  value;
          bit  bad;
          kind  = cb_expected(expected_index, 0);
          ctx   = cb_expected(expected_index, 1);
          value = cb_expected(expected_index, 2);
          bad   = (int'(bin.kind) != kind);
          if (!bad && (kind <= 2)) begin
            bad = (int'(bin.ctx_index) != ctx) || (int'(bin.value) != value);
          end
          if (!bad && (kind == 4)) begin
            bad = (int'(bin.element.kind) != cb_expected(expected_index, 3)) ||
                  (bin.element.value != VALUE_W'(cb_expected(expected_index, 4))) ||
                  (int'(bin.element.length) != cb_expected(expected_index, 5));
          end
          if (bad) begin
            errors++;
            if (errors < 10) begin
              $display("ERROR bin %0d: seen %s ctx %0d value %0d element %0d/%h, expected %s ctx %0d value %0d element %0d/%h",
                       expected_index, kind_name(int'(bin.kind)), bin.ctx_index, bin.value,
                       bin.element.kind, bin.element.value, kind_name(kind), ctx, value,
                       cb_expected(expected_index, 3), cb_expected(expected_index, 4));
            end
          end
          bins_checked++;
        end
        expected_index++;
      end
      if (slice_done) begin
        slice_seen <= 1'b1;
      end
      bin_ready <= ready_next;
      run       <= ($urandom_range(0, 99) < run_percent);
    end
  end

  // ---------------------------------------------------------------------------
  // S3 side
  // ---------------------------------------------------------------------------

  int s3_slot;
  int s3_gap_max;

  task automatic write_mb(input int index, input int width_mbs, input int total);
    mb_syntax_t record;
    logic [SYNTAX_WORDS-1:0] coded;
    while ((free_slots == 0) && !abort_request) @(negedge clk);
    repeat ($urandom_range(0, s3_gap_max)) @(negedge clk);
    if (abort_request) return;
    coded = SYNTAX_WORDS'(cb_mb_field(index, 6));
    for (int word = 0; word < SYNTAX_WORDS; word++) begin
      if (coded[word] && !abort_request) begin
        logic [SYNTAX_WORD_W-1:0] data;
        for (int pos = 0; pos < BLOCKS_4X4; pos++) begin
          data[LEVEL_W*pos+:LEVEL_W] = LEVEL_W'(cb_mb_level(index, word, pos));
        end
        coef_valid = 1'b1;
        coef_slot  = SYNTAX_SLOT_W'(s3_slot);
        coef_word  = SYNTAX_WORD_INDEX_W'(word);
        coef_data  = data;
        @(negedge clk);
      end
    end
    coef_valid                = 1'b0;
    if (abort_request) return;

    record                    = '0;
    record.pos.x              = MB_X_W'(index % width_mbs);
    record.pos.y              = MB_Y_W'(index / width_mbs);
    record.pos.index          = MB_INDEX_W'(index);
    record.pos.first_in_row   = (index % width_mbs == 0);
    record.pos.last_in_row    = (index % width_mbs == width_mbs - 1);
    record.pos.last_in_frame  = (index == total - 1);
    record.mb_type            = mb_type_e'(cb_mb_field(index, 0));
    record.intra16_mode       = intra16_mode_e'(cb_mb_field(index, 1));
    record.chroma_mode        = chroma_mode_e'(cb_mb_field(index, 2));
    record.cbp_luma           = 4'(cb_mb_field(index, 3));
    record.cbp_chroma         = 2'(cb_mb_field(index, 4));
    record.qp_delta           = QP_DELTA_W'(cb_mb_field(index, 5));
    record.qp_delta_present   = (record.mb_type == MB_I_16X16) ||
                                ((record.mb_type inside {MB_P_16X16, MB_P_16X8, MB_P_8X16,
                                                         MB_P_8X8, MB_I_4X4}) &&
                                 ((record.cbp_luma != '0) || (record.cbp_chroma != '0)));
    record.luma_dc_coded      = coded[SYN_LUMA_DC];
    record.prev_intra4_flags  = 16'(cb_mb_field(index, 7));
    for (int k = 0; k < BLOCKS_4X4; k++) begin
      record.rem_intra4_modes[k] = 3'(cb_mb_field(index, 8 + k));
    end
    for (int part = 0; part < 4; part++) begin
      record.mvds[part].x = MVD_W'(cb_mb_field(index, 24 + 2 * part));
      record.mvds[part].y = MVD_W'(cb_mb_field(index, 25 + 2 * part));
    end
    hdr_valid   = 1'b1;
    hdr_slot    = SYNTAX_SLOT_W'(s3_slot);
    hdr         = record;
    coded_words = coded;
    @(negedge clk);
    hdr_valid = 1'b0;
    s3_slot   = (s3_slot + 1) % SYNTAX_SLOTS;
  endtask

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------

  longint measured_cycles;
  longint measured_bins;
  longint measured_mbs;

  task automatic run_frame(input int width_mbs, input int height_mbs, input bit p,
                           input int style, input bit measure, input int abort_after = -1);
    int     total;
    int     start_cycle;
    total          = cb_gen_frame(width_mbs, height_mbs, int'(p), style);
    expected_total = cb_expected_count();
    expected_index = 0;
    slice_seen     = 1'b0;
    abort_at       = abort_after;
    abort_request  = 1'b0;
    aborted        = 1'b0;
    p_slice        = p;
    frame_start    = 1'b1;
    @(negedge clk);
    frame_start = 1'b0;
    start_cycle = cycle;
    for (int index = 0; index < total; index++) begin
      write_mb(index, width_mbs, total);
    end

    // An abort clears the unit and its syntax buffer in mid-frame
    if (abort_after >= 0) begin
      while (!abort_request && (!slice_seen || busy || (expected_index < expected_total))) begin
        @(negedge clk);
      end
      if (abort_request) aborts++;
      clear = 1'b1;
      @(negedge clk);
      clear   = 1'b0;
      aborted = 1'b1;
      s3_slot = 0;
      repeat (2) @(negedge clk);
      if (busy) begin
        errors++;
        $display("ERROR binarizer busy after the abort of bin %0d", expected_index);
      end
      aborted = 1'b0;
      return;
    end

    while (!slice_seen || busy || (expected_index < expected_total)) @(negedge clk);
    if (measure) begin
      measured_cycles += longint'(cycle - start_cycle);
      measured_bins += longint'(expected_total);
      measured_mbs += longint'(total);
    end
    repeat (3) @(negedge clk);
    if (expected_index != expected_total) begin
      errors++;
      $display("ERROR frame %0dx%0d ended after %0d of %0d bins", width_mbs, height_mbs,
               expected_index, expected_total);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  initial begin
    int widths[5] = '{1, 2, 3, 5, 11};
    int frames;
    errors          = 0;
    cycle           = 0;
    bins_checked    = 0;
    measured_cycles = 0;
    measured_bins   = 0;
    measured_mbs    = 0;
    s3_slot         = 0;
    s3_gap_max      = 3;
    abort_at        = -1;
    aborts          = 0;
    abort_request   = 1'b0;
    aborted         = 1'b0;
    stall_percent   = 30;
    run_percent     = 90;
    clear           = 1'b0;
    frame_start     = 1'b0;
    p_slice         = 1'b0;
    coef_valid      = 1'b0;
    hdr_valid       = 1'b0;
    coef_slot       = '0;
    coef_word       = '0;
    coef_data       = '0;
    hdr_slot        = '0;
    hdr             = '0;
    coded_words     = '0;
    cb_seed(1);
    rst_n = 1'b0;
    repeat (16) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // An I frame, then P frames of every style at several widths
    frames = 0;
    for (int frame = 0; frame < RANDOM_FRAMES; frame++) begin
      int width_mbs;
      int height_mbs;
      int style;
      bit p;
      width_mbs     = widths[frame % 5];
      height_mbs    = $urandom_range(1, 4);
      style         = frame % 5;
      p             = (frame % 4) != 0;
      stall_percent = (frame % 3 == 0) ? 0 : $urandom_range(10, 70);
      run_percent   = (frame % 3 == 0) ? 100 : $urandom_range(50, 100);
      s3_gap_max    = (frame % 3 == 0) ? 0 : 6;
      run_frame(width_mbs, height_mbs, p, style, 1'b0);
      frames++;
    end

    // The widest row of the default build
    stall_percent = 20;
    run_percent   = 100;
    s3_gap_max    = 0;
    run_frame((MAX_WIDTH + MB_SIZE - 1) / MB_SIZE, 2, 1'b0, 0, 1'b0);
    run_frame((MAX_WIDTH + MB_SIZE - 1) / MB_SIZE, 2, 1'b1, 3, 1'b0);
    frames += 2;

    // Aborts in mid-frame, each followed by a whole frame
    for (int frame = 0; frame < 6; frame++) begin
      stall_percent = 30;
      s3_gap_max    = 2;
      run_frame(5, 3, frame % 2 == 1, frame % 5, 1'b0, $urandom_range(1, 3000));
      run_frame(3, 2, 1'b1, 2, 1'b0);
      frames += 2;
    end

    // Bin rate without stalls, every style in I and P frames
    stall_percent = 0;
    for (int style = 0; style < 5; style++) begin
      run_frame(11, 3, 1'b0, style, 1'b1);
      run_frame(11, 3, 1'b1, style, 1'b1);
      frames += 2;
    end

    $display("ec_cabac_bin: %0d frames, %0d bins checked, %0d aborts", frames, bins_checked,
             aborts);
    $display("ec_cabac_bin: macroblocks P_Skip %0d, P_L0_16x16 %0d, P_L0_L0_16x8 %0d, P_L0_L0_8x16 %0d, P_8x8 %0d, I_16x16 %0d, I_NxN %0d, I_PCM %0d",
             cb_stat(0), cb_stat(1), cb_stat(2), cb_stat(3), cb_stat(4), cb_stat(5), cb_stat(6),
             cb_stat(7));
    $display("ec_cabac_bin: %0d skips after a skip, %0d I_PCM inside a slice, %0d below an I_PCM, %0d levels of 16384 and more, %0d vector differences of 9 and more, %0d chroma AC patterns",
             cb_stat(8), cb_stat(9), cb_stat(10), cb_stat(11), cb_stat(12), cb_stat(13));
    // Every corner the test is named for must have been reached
    for (int index = 0; index < 14; index++) begin
      if (cb_stat(index) == 0) begin
        errors++;
        $display("ERROR stimulus corner %0d never reached", index);
      end
    end
    if (aborts == 0) begin
      errors++;
      $display("ERROR no abort in mid-frame");
    end
    $display("ec_cabac_bin: %0d cycles for %0d bins and elements of %0d macroblocks without stalls, %0.1f cycles per macroblock above one per bin",
             measured_cycles, measured_bins, measured_mbs,
             real'(measured_cycles - measured_bins) / real'(measured_mbs));
    if (errors == 0) begin
      $display("PASS ec_cabac_bin");
    end else begin
      $display("FAIL ec_cabac_bin with %0d errors", errors);
    end
    $finish;
  end

endmodule
