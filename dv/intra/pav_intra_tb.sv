// -----------------------------------------------------------------------------
// pav_intra_tb.sv
// Intra search testbench against the reference model
// -----------------------------------------------------------------------------

module pav_intra_tb
  import pav_pkg::*;
;

  localparam int MAX_W = 6;
  localparam int MAX_H = 5;
  localparam int REFRESH_PICTURES = 12;
  localparam int MAX_MBS = MAX_W * MAX_H;
  localparam int MB_TIMEOUT = 4000;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int BUDGET_CYCLES = 340;
  localparam int RESET_CYCLES = 8;
  localparam int NEIGHBOURS = 67;
  localparam int STYLES = 15;
  localparam int INTRA4_RESULTS = 17;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  import "DPI-C" function void intra_ref(
    input byte unsigned source[MB_BYTES],
    input byte unsigned neighbours[NEIGHBOURS],
    input int avail_top,
    input int avail_left,
    output int result[4]
  );

  import "DPI-C" function void intra4_ref(
    input byte unsigned source[256],
    input byte unsigned top[21],
    input byte unsigned left[16],
    input int modes[8],
    input int avail_top,
    input int avail_left,
    input int avail_top_right,
    input int refresh_column,
    input int qp,
    input int cavlc,
    output int result[INTRA4_RESULTS]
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
  initial cycle = 0;

  pav_frame_if frame_bus ();
  pav_stage_if stage_bus ();
  pav_src_rd_if src_bus ();
  pav_line_rd_if line_bus ();
  pav_mode_rd_if mode_bus ();
  pav_ime_out_if ime_bus ();
  pav_s2_out_if s2_bus ();

  pav_intra dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .frame    (frame_bus.unit),
      .stage    (stage_bus.unit),
      .src      (src_bus.reader),
      .line     (line_bus.reader),
      .top_modes(mode_bus.reader),
      .ime_out  (ime_bus.consumer),
      .out      (s2_bus.intra_producer)
  );

  // ---------------------------------------------------------------------------
  // Picture content
  // ---------------------------------------------------------------------------

  // Source buffer rows as fetched: 16 luma rows, then 8 interleaved CbCr rows
  byte unsigned source      [MAX_MBS] [        MB_ROWS] [ROW_BYTES];
  // Unfiltered bottom rows of the macroblock row above, per macroblock row
  byte unsigned line_luma   [  MAX_H] [MAX_W*ROW_BYTES];
  byte unsigned line_chroma [  MAX_H] [MAX_W*ROW_BYTES];
  bit           skipped     [MAX_MBS];
  bit           refresh_mb  [MAX_MBS];  // refresh column of a P picture
  bit           refresh_test;
  int           refresh_blocks;
  int           refresh_changed;
  // Final intra 4x4 modes of the bottom block row above, per macroblock row
  int           line_modes  [  MAX_H] [          MAX_W] [        4];
  // Expected S2 modes, raster order, for the left neighbour of the next one
  int           result_modes[MAX_MBS] [             16];
  int           mb_qp       [MAX_MBS];

  int           width_mbs;
  int           height_mbs;
  int           current_mb;
  int           current_x;
  int           current_y;

  function automatic byte unsigned clip_sample(input int value);
    if (value < 0) return 8'd0;
    if (value > 255) return 8'd255;
    return 8'(value);
  endfunction

  // One macroblock in a random style: noise, flat, ramps, stripes, extremes
  task automatic fill_macroblock(input int index);
    int style;
    int base;
    int step_x;
    int step_y;
    int noise;
    int value;
    byte unsigned column_values[ROW_BYTES];
    byte unsigned row_values[MB_ROWS];
    style = $urandom_range(0, STYLES - 1);
    // Continuations need the macroblock above or to the left
    if (style == 9 && index < width_mbs) style = 0;
    if (style == 10 && index % width_mbs == 0) style = 1;
    base   = $urandom_range(0, 255);
    step_x = $urandom_range(0, 24) - 12;
    step_y = $urandom_range(0, 24) - 12;
    noise  = $urandom_range(0, 3) == 0 ? $urandom_range(0, 8) : 0;
    foreach (column_values[k]) column_values[k] = 8'($urandom_range(0, 255));
    foreach (row_values[k]) row_values[k] = 8'($urandom_range(0, 255));
    value = 0;
    for (int row = 0; row < MB_ROWS; row++) begin
      for (int x = 0; x < ROW_BYTES; x++) begin
        int y;
        y = row < MB_SIZE ? row : 2 * (row - MB_SIZE);
        case (style)
          0: value = int'($urandom_range(0, 255));
          1: value = base;
          2: value = base + step_x * x;
          3: value = base + step_y * y;
          4: value = base + step_x * x + step_y * y;
          5: value = int'(column_values[x]);
          6: value = int'(row_values[row]);
          7: value = ((x + row) % 2) * 255;
          8: value = ($urandom_range(0, 1) == 1) ? 255 : 0;
          9: value = int'(source[index-width_mbs][row<MB_SIZE?MB_SIZE-1 : MB_ROWS-1][x]);
          11: value = base + step_x * ((x + y) % 8);
          12: value = base + step_y * ((x - y + 16) % 8);
          13: value = ((x + 2 * y) % 4 < 2) ? base : 255 - base;
          14: value = ((2 * x + y) % 4 < 2) ? base : 255 - base;
          10: value = int'(source[index-1][row][row<MB_SIZE?ROW_BYTES-1 : ROW_BYTES-2+x%2]);
          default: value = base;
        endcase
        if (noise != 0) value += $urandom_range(0, 2 * noise) - noise;
        source[index][row][x] = clip_sample(value);
      end
    end
  endtask

  // Line rows close to the source above, or unrelated, by picture
  task automatic fill_picture(input int line_noise, input bit line_random);
    for (int index = 0; index < width_mbs * height_mbs; index++) fill_macroblock(index);
    // Top macroblocks are I_NxN with random modes or another type (DC)
    for (int r = 0; r < height_mbs; r++) begin
      for (int c = 0; c < width_mbs; c++) begin
        bit intra4;
        intra4 = $urandom_range(0, 1) == 1;
        for (int k = 0; k < 4; k++) line_modes[r][c][k] = intra4 ? $urandom_range(0, 8) : 2;
      end
    end
    for (int r = 1; r < height_mbs; r++) begin
      for (int c = 0; c < width_mbs; c++) begin
        for (int x = 0; x < ROW_BYTES; x++) begin
          int above;
          above = (r - 1) * width_mbs + c;
          if (line_random) begin
            line_luma[r][ROW_BYTES*c+x]   = 8'($urandom_range(0, 255));
            line_chroma[r][ROW_BYTES*c+x] = 8'($urandom_range(0, 255));
          end else begin
            line_luma[r][ROW_BYTES*c+x] = clip_sample(
                int'(source[above][MB_SIZE-1][x]) + $urandom_range(0, 2 * line_noise) - line_noise);
            line_chroma[r][ROW_BYTES*c+x] = clip_sample(
                int'(source[above][MB_ROWS-1][x]) + $urandom_range(0, 2 * line_noise) - line_noise);
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Port timing
  // ---------------------------------------------------------------------------

  int stall_percent;
  int latency_max;
  int line_extra;
  int errors;

  function automatic bit ready_now();
    return int'($urandom_range(0, 99)) >= stall_percent;
  endfunction

  function automatic int latency_now();
    return 1 + int'($urandom_range(0, latency_max - 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Source buffer port
  // ---------------------------------------------------------------------------

  typedef struct {
    longint due;
    int     mb;
    int     row;
  } read_t;

  read_t  src_queue     [$];
  longint src_last_due;
  int     current_reads;
  int     left_reads;
  int     abort_reads_dropped;

  initial begin
    src_bus.req_ready  = 1'b0;
    src_bus.resp_valid = 1'b0;
    src_bus.resp_data  = '0;
  end

  always @(posedge clk) begin
    logic [ROW_W-1:0] data;
    bit               answer;
    answer = 1'b0;
    data   = '0;

    // The window cache drops every source read in flight at an abort
    if (frame_bus.abort) begin
      src_queue.delete();
      src_last_due = cycle;
    end else if (src_bus.req_valid && src_bus.req_ready) begin
      read_t request;
      int    left_index;
      left_index = current_mb - 1;
      if (int'(src_bus.req_slot) == current_mb % SRC_SLOTS) begin
        request.mb = current_mb;
        current_reads++;
      end else if (current_mb > 0 && int'(src_bus.req_slot) == left_index % SRC_SLOTS) begin
        request.mb = left_index;
        left_reads++;
      end else begin
        $display("FAIL intra: read of slot %0d during macroblock %0d", src_bus.req_slot,
                 current_mb);
        errors++;
        request.mb = current_mb;
      end
      request.row = int'(src_bus.req_row);
      request.due = cycle + longint'(latency_now());
      if (request.due < src_last_due) request.due = src_last_due;
      src_last_due = request.due;
      src_queue.push_back(request);
    end

    if (!frame_bus.abort && src_queue.size() != 0 && src_queue[0].due <= cycle) begin
      read_t head;
      head = src_queue.pop_front();
      for (int x = 0; x < ROW_BYTES; x++) data[8*x+:8] = source[head.mb][head.row][x];
      answer = 1'b1;
    end

    src_bus.resp_valid <= answer;
    src_bus.resp_data  <= answer ? data : ROW_W'({4{$urandom()}});
    src_bus.req_ready  <= ready_now();
  end

  // ---------------------------------------------------------------------------
  // Line buffer port
  // ---------------------------------------------------------------------------

  read_t  line_queue    [$];
  longint line_last_due;
  int     line_reads;

  initial begin
    line_bus.req_ready            = 1'b0;
    line_bus.resp_valid           = 1'b0;
    line_bus.resp_luma            = '0;
    line_bus.resp_chroma          = '0;
    line_bus.resp_luma_top_left   = '0;
    line_bus.resp_chroma_top_left = '0;
  end

  always @(posedge clk) begin
    logic [ROW_W-1:0] luma;
    logic [ROW_W-1:0] chroma;
    logic [      7:0] luma_corner;
    logic [     15:0] chroma_corner;
    bit               answer;
    answer        = 1'b0;
    luma          = ROW_W'({4{$urandom()}});
    chroma        = ROW_W'({4{$urandom()}});
    luma_corner   = 8'($urandom());
    chroma_corner = 16'($urandom());

    if (line_bus.req_valid && line_bus.req_ready) begin
      read_t request;
      request.mb  = int'(line_bus.req_mb_x);
      request.row = current_y;
      request.due = cycle + longint'(latency_now() + line_extra);
      if (request.due < line_last_due) request.due = line_last_due;
      line_last_due = request.due;
      line_queue.push_back(request);
      line_reads++;
      if (current_y == 0 || (int'(line_bus.req_mb_x) != current_x &&
                             int'(line_bus.req_mb_x) != current_x + 1) ||
          int'(line_bus.req_mb_x) >= width_mbs) begin
        $display("FAIL intra: line read of column %0d in macroblock (%0d, %0d)", line_bus.req_mb_x,
                 current_y, current_x);
        errors++;
      end
    end

    if (line_queue.size() != 0 && line_queue[0].due <= cycle) begin
      read_t head;
      int    c;
      int    r;
      head = line_queue.pop_front();
      c    = head.mb;
      r    = head.row;
      if (r > 0 && r < MAX_H && c < MAX_W) begin
        for (int x = 0; x < ROW_BYTES; x++) begin
          luma[8*x+:8]   = line_luma[r][ROW_BYTES*c+x];
          chroma[8*x+:8] = line_chroma[r][ROW_BYTES*c+x];
        end
        if (c > 0) begin
          luma_corner   = line_luma[r][ROW_BYTES*c-1];
          chroma_corner = {line_chroma[r][ROW_BYTES*c-1], line_chroma[r][ROW_BYTES*c-2]};
        end
      end
      answer = 1'b1;
    end

    line_bus.resp_valid           <= answer;
    line_bus.resp_luma            <= luma;
    line_bus.resp_chroma          <= chroma;
    line_bus.resp_luma_top_left   <= luma_corner;
    line_bus.resp_chroma_top_left <= chroma_corner;
    line_bus.req_ready            <= ready_now();
  end

  // ---------------------------------------------------------------------------
  // Top-row modes port
  // ---------------------------------------------------------------------------

  read_t  mode_queue    [$];
  longint mode_last_due;
  int     mode_reads;

  initial begin
    mode_bus.req_ready  = 1'b0;
    mode_bus.resp_valid = 1'b0;
    mode_bus.resp_modes = '0;
  end

  always @(posedge clk) begin
    logic [3:0][3:0] modes;
    bit              answer;
    answer = 1'b0;
    modes  = 16'($urandom());

    if (mode_bus.req_valid && mode_bus.req_ready) begin
      read_t request;
      request.mb  = int'(mode_bus.req_mb_x);
      request.row = current_y;
      request.due = cycle + longint'(latency_now() + line_extra);
      if (request.due < mode_last_due) request.due = mode_last_due;
      mode_last_due = request.due;
      mode_queue.push_back(request);
      mode_reads++;
      if (current_y == 0 || int'(mode_bus.req_mb_x) != current_x) begin
        $display("FAIL intra: mode read of column %0d in macroblock (%0d, %0d)", mode_bus.req_mb_x,
                 current_y, current_x);
        errors++;
      end
    end

    if (mode_queue.size() != 0 && mode_queue[0].due <= cycle) begin
      read_t head;
      head = mode_queue.pop_front();
      if (head.row > 0 && head.row < MAX_H && head.mb < MAX_W) begin
        for (int k = 0; k < 4; k++) modes[k] = 4'(line_modes[head.row-1][head.mb][k]);
      end
      answer = 1'b1;
    end

    mode_bus.resp_valid <= answer;
    mode_bus.resp_modes <= modes;
    mode_bus.req_ready  <= ready_now();
  end

  // ---------------------------------------------------------------------------
  // Clock gate and done monitor
  // ---------------------------------------------------------------------------

  longint enabled_cycles;
  int     idle_run;
  int     done_count;
  bit     expect_done;

  initial begin
    enabled_cycles = 0;
    idle_run       = 0;
    done_count     = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_clk_gate.enable) enabled_cycles++;
      if (stage_bus.done) begin
        done_count++;
        if (!expect_done) begin
          $display("FAIL intra: done without a macroblock at cycle %0d", cycle);
          errors++;
        end
      end
      // With no work and no event for two cycles the gate must be closed
      if (stage_bus.busy || stage_bus.start || stage_bus.done || frame_bus.frame_start ||
          frame_bus.abort) begin
        idle_run = 0;
      end else begin
        idle_run++;
        if (idle_run > 2 && dut.u_clk_gate.enable) begin
          $display("FAIL intra: clock enabled while idle at cycle %0d", cycle);
          errors++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Intra 4x4 cases reached, from the expected modes
  // ---------------------------------------------------------------------------

  localparam int PRED_CASES = 3;  // flag, rem below predMode, rem above it
  localparam int AVAIL_CASES = 7;

  const int coding_index[16] = '{0, 1, 4, 5, 2, 3, 6, 7, 8, 9, 12, 13, 10, 11, 14, 15};
  int intra4_hits[9];
  int pred_hits[PRED_CASES];
  int avail_hits[AVAIL_CASES];

  function automatic void count_intra4(input int index, input int c, input int r,
                                       input int neighbour_modes[8]);
    for (int block_y = 0; block_y < 4; block_y++) begin
      for (int block_x = 0; block_x < 4; block_x++) begin
        int raster;
        int mode;
        int predicted;
        int mode_a;
        int mode_b;
        bit top_right;
        raster = 4 * block_y + block_x;
        mode   = result_modes[index][raster];
        mode_a = block_x > 0 ? result_modes[index][raster-1] : neighbour_modes[block_y];
        mode_b = block_y > 0 ? result_modes[index][raster-4] : neighbour_modes[4+block_x];
        if ((block_x == 0 && c == 0) || (block_y == 0 && r == 0)) predicted = 2;
        else predicted = mode_a < mode_b ? mode_a : mode_b;
        intra4_hits[mode]++;
        if (mode == predicted) pred_hits[0]++;
        else if (mode < predicted) pred_hits[1]++;
        else pred_hits[2]++;

        // No neighbour, no left, no top, all four, top right missing inside the
        // macroblock, at the right picture edge, and taken from the next column
        if (block_x == 0 && c == 0 && block_y == 0 && r == 0) avail_hits[0]++;
        else if (block_x == 0 && c == 0) avail_hits[1]++;
        else if (block_y == 0 && r == 0) avail_hits[2]++;
        if (block_y == 0) top_right = block_x < 3 ? r > 0 : r > 0 && c + 1 < width_mbs;
        else if (block_x == 3) top_right = 0;
        else top_right = coding_index[raster-3] < coding_index[raster];
        if (block_y > 0 && !top_right) avail_hits[4]++;
        if (raster == 3 && r > 0 && !top_right) avail_hits[5]++;
        if (raster == 3 && top_right) avail_hits[6]++;
        if ((block_x > 0 || c > 0) && (block_y > 0 || r > 0) && top_right) avail_hits[3]++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Expected results
  // ---------------------------------------------------------------------------

  function automatic intra_result_t expected_result(input int index, input int c, input int r,
                                                    input bit skip);
    intra_result_t expected;
    byte unsigned  samples     [      MB_BYTES];
    byte unsigned  neighbours  [    NEIGHBOURS];
    int            result      [             4];
    byte unsigned  luma        [           256];
    byte unsigned  top         [            21];
    byte unsigned  left        [            16];
    int            modes       [             8];
    int            result4     [INTRA4_RESULTS];
    bit            right_avail;
    expected.intra4_modes = '{default: 4'd2};
    expected.intra4_cost  = '0;
    foreach (result_modes[index][k]) result_modes[index][k] = 2;
    if (skip) begin
      expected.intra16_mode = I16_DC;
      expected.intra16_cost = '0;
      expected.chroma_mode  = CHROMA_DC;
      expected.chroma_cost  = '0;
      return expected;
    end

    for (int y = 0; y < MB_SIZE; y++) begin
      for (int x = 0; x < MB_SIZE; x++) samples[MB_SIZE*y+x] = source[index][y][x];
    end
    for (int y = 0; y < 8; y++) begin
      for (int x = 0; x < 8; x++) begin
        samples[256+8*y+x] = source[index][MB_SIZE+y][2*x];
        samples[320+8*y+x] = source[index][MB_SIZE+y][2*x+1];
      end
    end

    foreach (neighbours[k]) neighbours[k] = 8'd0;
    if (r > 0) begin
      for (int x = 0; x < MB_SIZE; x++) neighbours[x] = line_luma[r][ROW_BYTES*c+x];
      for (int x = 0; x < 8; x++) begin
        neighbours[16+x] = line_chroma[r][ROW_BYTES*c+2*x];
        neighbours[24+x] = line_chroma[r][ROW_BYTES*c+2*x+1];
      end
    end
    if (c > 0) begin
      for (int y = 0; y < MB_SIZE; y++) neighbours[32+y] = source[index-1][y][MB_SIZE-1];
      for (int y = 0; y < 8; y++) begin
        neighbours[48+y] = source[index-1][MB_SIZE+y][14];
        neighbours[56+y] = source[index-1][MB_SIZE+y][15];
      end
    end
    if (r > 0 && c > 0) begin
      neighbours[64] = line_luma[r][ROW_BYTES*c-1];
      neighbours[65] = line_chroma[r][ROW_BYTES*c-2];
      neighbours[66] = line_chroma[r][ROW_BYTES*c-1];
    end

    intra_ref(samples, neighbours, r > 0 ? 1 : 0, c > 0 ? 1 : 0, result);

    // Intra 4x4: top row with the top-right samples, left source column
    right_avail = r > 0 && c + 1 < width_mbs;
    foreach (luma[k]) luma[k] = samples[k];
    foreach (top[k]) top[k] = 8'd0;
    if (r > 0) begin
      for (int x = 0; x < MB_SIZE; x++) top[1+x] = line_luma[r][ROW_BYTES*c+x];
      if (c > 0) top[0] = line_luma[r][ROW_BYTES*c-1];
    end
    if (right_avail) begin
      for (int x = 0; x < 4; x++) top[17+x] = line_luma[r][ROW_BYTES*(c+1)+x];
    end
    for (int y = 0; y < MB_SIZE; y++) left[y] = neighbours[32+y];
    for (int k = 0; k < 4; k++) begin
      modes[k]   = c > 0 ? result_modes[index-1][4*k+3] : 2;
      modes[4+k] = r > 0 ? line_modes[r-1][c][k] : 2;
    end
    intra4_ref(luma, top, left, modes, r > 0 ? 1 : 0, c > 0 ? 1 : 0, right_avail ? 1 : 0,
               refresh_mb[index] ? 1 : 0, mb_qp[index],
               frame_bus.cfg.coding.entropy_mode == ENTROPY_CAVLC ? 1 : 0, result4);

    // Refresh column: count the blocks 5 (raster index 3) whose mode the rule
    // changed
    if (refresh_mb[index] && right_avail) begin
      int unlimited[INTRA4_RESULTS];
      refresh_blocks++;
      intra4_ref(luma, top, left, modes, r > 0 ? 1 : 0, c > 0 ? 1 : 0, 1, 0, mb_qp[index],
                 frame_bus.cfg.coding.entropy_mode == ENTROPY_CAVLC ? 1 : 0, unlimited);
      if (unlimited[3] != result4[3]) refresh_changed++;
    end
    for (int k = 0; k < 16; k++) begin
      expected.intra4_modes[k] = 4'(result4[k]);
      result_modes[index][k]   = result4[k];
    end
    expected.intra4_cost = COST_W'(result4[16]);
    count_intra4(index, c, r, modes);
    expected.intra16_mode = intra16_mode_e'(result[0]);
    expected.intra16_cost = COST_W'(result[1]);
    expected.chroma_mode  = chroma_mode_e'(result[2]);
    expected.chroma_cost  = COST_W'(result[3]);
    return expected;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage and frame driving
  // ---------------------------------------------------------------------------

  int max_cycles;
  int mode_hits[4];
  int chroma_hits[4];
  int searched_count;
  int skipped_count;

  initial begin
    frame_bus.cfg          = '0;
    frame_bus.frame_start  = 1'b0;
    frame_bus.frame_active = 1'b0;
    frame_bus.abort        = 1'b0;
    stage_bus.start        = 1'b0;
    stage_bus.mb           = '0;
    stage_bus.slot         = 1'b0;
    ime_bus.entry[0]       = '0;
    ime_bus.entry[1]       = '0;
    expect_done            = 1'b0;
    refresh_test           = 1'b0;
  end

  task automatic begin_frame(input frame_type_e frame_type);
    frame_cfg_t cfg;
    cfg                     = frame_bus.cfg;
    cfg.frame_type          = frame_type;
    cfg.coding.entropy_mode = entropy_mode_e'($urandom_range(0, 1));
    cfg.width_mbs           = (MB_X_W + 1)'(width_mbs);
    cfg.height_mbs          = (MB_Y_W + 1)'(height_mbs);
    @(posedge clk);
    frame_bus.cfg          <= cfg;
    frame_bus.frame_start  <= 1'b1;
    frame_bus.frame_active <= 1'b1;
    @(posedge clk);
    frame_bus.frame_start <= 1'b0;
  endtask

  // Starts one macroblock and returns the cycles from start to done
  task automatic run_macroblock(input int index, input bit early_skip, output int cycles);
    ime_result_t   entry;
    intra_result_t expected;
    intra_result_t other_before;
    longint        started;
    int            slot;
    slot = index % 2;
    current_mb = index;
    current_x = index % width_mbs;
    current_y = index / width_mbs;
    current_reads = 0;
    left_reads = 0;
    line_reads = 0;
    mode_reads = 0;

    entry = ime_result_t'({
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    });
    entry.early_skip = early_skip;
    refresh_mb[index] = refresh_test && (frame_bus.cfg.frame_type == FRAME_P) &&
        ($urandom_range(0, 1) == 0);
    entry.force_intra = refresh_mb[index];
    case ($urandom_range(
        0, 5
    ))
      0:       entry.qp = '0;
      1:       entry.qp = QP_W'(51);
      default: entry.qp = QP_W'($urandom_range(0, 51));
    endcase
    mb_qp[index] = int'(entry.qp);
    repeat ($urandom_range(0, 4)) @(posedge clk);
    ime_bus.entry[slot] <= entry;
    @(posedge clk);
    other_before = s2_bus.intra[1-slot];
    stage_bus.start            <= 1'b1;
    stage_bus.slot             <= 1'(slot);
    stage_bus.mb.x             <= MB_X_W'(current_x);
    stage_bus.mb.y             <= MB_Y_W'(current_y);
    stage_bus.mb.index         <= MB_INDEX_W'(index);
    stage_bus.mb.first_in_row  <= (current_x == 0);
    stage_bus.mb.last_in_row   <= (current_x == width_mbs - 1);
    stage_bus.mb.last_in_frame <= (index == width_mbs * height_mbs - 1);
    expect_done                <= 1'b1;
    @(posedge clk);
    started = cycle;
    stage_bus.start <= 1'b0;
    while (!stage_bus.done) begin
      @(posedge clk);
      if (cycle - started > longint'(MB_TIMEOUT)) begin
        $display("FAIL intra watchdog: macroblock %0d did not finish", index);
        $fatal(1);
      end
    end
    cycles = int'(cycle - started) + 1;
    expect_done <= 1'b0;
    @(posedge clk);

    skipped[index] = frame_bus.cfg.frame_type == FRAME_P && early_skip;
    expected = expected_result(index, current_x, current_y, skipped[index]);
    if (s2_bus.intra[slot] !== expected) begin
      $display(
          "FAIL intra: macroblock %0d (%0d, %0d) got %0d/%0d %0d/%0d, expected %0d/%0d %0d/%0d",
          index, current_y, current_x, s2_bus.intra[slot].intra16_mode,
          s2_bus.intra[slot].intra16_cost, s2_bus.intra[slot].chroma_mode,
          s2_bus.intra[slot].chroma_cost, expected.intra16_mode, expected.intra16_cost,
          expected.chroma_mode, expected.chroma_cost);
      $display("  intra 4x4 got %h/%0d, expected %h/%0d (QP %0d)", s2_bus.intra[slot].intra4_modes,
               s2_bus.intra[slot].intra4_cost, expected.intra4_modes, expected.intra4_cost,
               mb_qp[index]);
      errors++;
    end
    if (s2_bus.intra[1-slot] !== other_before) begin
      $display("FAIL intra: macroblock %0d changed the other entry", index);
      errors++;
    end

    // Reads: none for a skipped macroblock, the left column only when not held
    begin
      bit expect_left;
      int expect_line;
      expect_left = !skipped[index] && current_x > 0 && skipped[index-1];
      expect_line = (skipped[index] || current_y == 0) ? 0 : (current_x + 1 < width_mbs) ? 2 : 1;
      if (current_reads != (skipped[index] ? 0 : MB_ROWS) ||
          left_reads != (expect_left ? MB_ROWS : 0) || line_reads != expect_line ||
          mode_reads != ((skipped[index] || current_y == 0) ? 0 : 1)) begin
        $display(
            "FAIL intra: macroblock %0d read %0d rows, %0d left rows, %0d line entries, %0d mode entries",
            index, current_reads, left_reads, line_reads, mode_reads);
        errors++;
      end
    end

    if (skipped[index]) begin
      skipped_count++;
    end else begin
      searched_count++;
      mode_hits[expected.intra16_mode]++;
      chroma_hits[expected.chroma_mode]++;
    end
  endtask

  task automatic run_picture(input int width, input int height, input frame_type_e frame_type,
                             input int skip_percent);
    int cycles;
    width_mbs  = width;
    height_mbs = height;
    if (refresh_test) fill_diagonal($urandom_range(3, 11));
    else fill_picture($urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 30), $urandom_range(0, 4) == 0);
    begin_frame(frame_type);
    for (int index = 0; index < width * height; index++) begin
      bit early_skip;
      early_skip = int'($urandom_range(0, 99)) < skip_percent;
      run_macroblock(index, early_skip, cycles);
      if (!skipped[index] && cycles > max_cycles) max_cycles = cycles;
    end
  endtask

  // Stripes along the anti-diagonal, which diagonal down left predicts
  task automatic fill_diagonal(input int step);
    for (int index = 0; index < width_mbs * height_mbs; index++) begin
      for (int row = 0; row < MB_ROWS; row++) begin
        for (int x = 0; x < ROW_BYTES; x++) begin
          source[index][row][x] = 8'(step * (MB_SIZE * (index % width_mbs + index / width_mbs) +
                                             x + row));
        end
      end
    end
    for (int r = 0; r < height_mbs; r++) begin
      for (int x = 0; x < width_mbs * ROW_BYTES; x++) begin
        line_luma[r][x]   = 8'(step * (x + MB_SIZE * r - 1));
        line_chroma[r][x] = 8'(step * (x + MB_SIZE * r - 1));
      end
      for (int c = 0; c < width_mbs; c++) begin
        for (int k = 0; k < 4; k++) line_modes[r][c][k] = 2;
      end
    end
  endtask

  // Flat picture at one level, line rows included
  task automatic fill_flat(input int level);
    for (int index = 0; index < width_mbs * height_mbs; index++) begin
      for (int row = 0; row < MB_ROWS; row++) begin
        for (int x = 0; x < ROW_BYTES; x++) source[index][row][x] = 8'(level);
      end
    end
    for (int r = 0; r < height_mbs; r++) begin
      for (int x = 0; x < width_mbs * ROW_BYTES; x++) begin
        line_luma[r][x]   = 8'(level);
        line_chroma[r][x] = 8'(level);
      end
      for (int c = 0; c < width_mbs; c++) begin
        for (int k = 0; k < 4; k++) line_modes[r][c][k] = 2;
      end
    end
  endtask

  // Reset between pictures. The DC value left from a flat picture at 200
  // predicts a flat macroblock at 255 better than its own neighbours at 0, so
  // a pass started by reset alone would change it. Slow top reads let such a
  // pass finish before the real one starts.
  task automatic run_reset(input frame_type_e frame_type);
    int cycles;
    width_mbs  = 2;
    height_mbs = 2;
    fill_flat(200);
    begin_frame(frame_type);
    for (int index = 0; index < 4; index++) run_macroblock(index, 1'b0, cycles);
    frame_bus.frame_active <= 1'b0;
    rst_n <= 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    width_mbs  = 1;
    height_mbs = 2;
    fill_flat(255);
    for (int x = 0; x < ROW_BYTES; x++) begin
      line_luma[1][x]   = 8'd0;
      line_chroma[1][x] = 8'd0;
    end
    line_extra = 20;
    begin_frame(frame_type);
    run_macroblock(1, 1'b0, cycles);
    line_extra = 0;
  endtask

  // Abort in the middle of a macroblock: no done, back to idle, nothing left over
  task automatic run_abort(input int width, input int height, input int stop_after,
                           input int delay_max, input bit source_in_flight);
    longint started;
    int     delay;
    width_mbs  = width;
    height_mbs = height;
    fill_picture(4, 1'b0);
    begin_frame(FRAME_IDR);
    for (int index = 0; index < width * height; index++) begin
      int cycles;
      if (index == stop_after) begin
        current_mb = index;
        current_x  = index % width_mbs;
        current_y  = index / width_mbs;
        ime_bus.entry[index%2].early_skip <= 1'b0;
        @(posedge clk);
        stage_bus.start    <= 1'b1;
        stage_bus.slot     <= 1'(index % 2);
        stage_bus.mb.x     <= MB_X_W'(current_x);
        stage_bus.mb.y     <= MB_Y_W'(current_y);
        stage_bus.mb.index <= MB_INDEX_W'(index);
        @(posedge clk);
        stage_bus.start <= 1'b0;
        delay = $urandom_range(0, delay_max);
        repeat (delay) @(posedge clk);

        // Hold the abort until a source read is waiting for its answer
        if (source_in_flight) begin
          started = cycle;
          while (src_queue.size() == 0) begin
            @(posedge clk);
            if (cycle - started > longint'(MB_TIMEOUT)) begin
              $display("FAIL intra watchdog: no source read in flight");
              $fatal(1);
            end
          end
          abort_reads_dropped += src_queue.size();
        end
        if (delay > 0 && !stage_bus.busy) begin
          $display("FAIL intra: macroblock %0d finished before the abort", index);
          errors++;
        end
        frame_bus.abort <= 1'b1;
        @(posedge clk);
        frame_bus.abort <= 1'b0;
        started = cycle;
        while (stage_bus.busy) begin
          @(posedge clk);
          if (cycle - started > longint'(MB_TIMEOUT)) begin
            $display("FAIL intra watchdog: no return to idle after abort");
            $fatal(1);
          end
        end
        repeat (20) @(posedge clk);
        if (src_queue.size() != 0 || line_queue.size() != 0 || mode_queue.size() != 0) begin
          $display("FAIL intra: reads left in flight after abort");
          errors++;
        end
        frame_bus.frame_active <= 1'b0;
        return;
      end
      run_macroblock(index, 1'b0, cycles);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  initial begin
    int budget_max;
    int budget_ports;
    errors         = 0;
    max_cycles     = 0;
    searched_count = 0;
    skipped_count  = 0;
    foreach (mode_hits[k]) mode_hits[k] = 0;
    foreach (chroma_hits[k]) chroma_hits[k] = 0;
    src_last_due  = 0;
    abort_reads_dropped = 0;
    line_last_due = 0;
    mode_last_due = 0;
    foreach (intra4_hits[k]) intra4_hits[k] = 0;
    foreach (pred_hits[k]) pred_hits[k] = 0;
    foreach (avail_hits[k]) avail_hits[k] = 0;
    stall_percent = 0;
    latency_max   = 1;
    line_extra    = 0;
    current_mb    = 0;
    rst_n         = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Ideal ports: the worst case against the stage budget
    stall_percent = 0;
    latency_max   = 1;
    run_picture(3, 3, FRAME_IDR, 0);
    run_picture(4, 2, FRAME_P, 30);
    budget_max = max_cycles;

    // Ports as in the top level: the source buffer copy answers in 2 cycles
    // and stalls for its own writes, the line buffer for S3
    max_cycles    = 0;
    stall_percent = 10;
    latency_max   = 2;
    run_picture(4, 3, FRAME_P, 30);
    run_picture(3, 3, FRAME_IDR, 0);
    budget_ports = max_cycles;
    if (budget_max > BUDGET_CYCLES || budget_ports > BUDGET_CYCLES) begin
      $display("FAIL intra: %0d and %0d cycles per macroblock, budget %0d", budget_max,
               budget_ports, BUDGET_CYCLES);
      errors++;
    end
    max_cycles = 0;

    // Stalls and latency on both ports, every picture edge and width
    stall_percent = 30;
    latency_max = 8;
    run_picture(1, 1, FRAME_IDR, 0);
    run_picture(1, 3, FRAME_P, 40);
    run_picture(2, 2, FRAME_I, 50);
    run_picture(2, 3, FRAME_P, 30);
    run_abort(4, 3, 6, 110, 1'b0);
    run_picture(5, 4, FRAME_P, 50);
    run_picture(6, 5, FRAME_IDR, 0);
    stall_percent = 60;
    latency_max   = 20;
    run_picture(3, 2, FRAME_P, 20);
    run_abort(3, 2, 0, 40, 1'b0);

    // Refresh-column macroblocks, whose block 5 leaves out modes 3 and 7
    stall_percent   = 10;
    latency_max     = 2;
    refresh_blocks  = 0;
    refresh_changed = 0;
    refresh_test    = 1'b1;
    for (int picture = 0; picture < REFRESH_PICTURES; picture++) begin
      run_picture($urandom_range(2, MAX_W), $urandom_range(2, MAX_H), FRAME_P, 10);
    end
    refresh_test = 1'b0;
    $display("intra: %0d refresh-column blocks 5 below an unrefreshed macroblock, %0d changed",
             refresh_blocks, refresh_changed);
    if (refresh_changed == 0) begin
      $display("FAIL intra: the refresh-column rule never changed a block 5 mode");
      errors++;
    end

    // Abort with source reads in flight, which the window cache drops
    stall_percent = 0;
    latency_max   = 20;
    run_abort(3, 2, 0, 4, 1'b1);
    stall_percent = 30;
    latency_max   = 12;
    run_abort(4, 3, 5, 30, 1'b1);
    if (abort_reads_dropped == 0) begin
      $display("FAIL intra: no abort with a source read in flight");
      errors++;
    end
    stall_percent = 0;
    latency_max   = 1;
    run_reset(FRAME_IDR);
    stall_percent = 60;
    latency_max   = 20;
    run_picture(4, 3, FRAME_P, 60);

    // Rows far apart, so the chroma rows arrive after the last 4x4 block
    stall_percent = 92;
    latency_max   = 4;
    run_picture(2, 2, FRAME_I, 0);
    stall_percent = 10;
    latency_max   = 4;
    for (int picture = 0; picture < 6; picture++) begin
      run_picture($urandom_range(1, MAX_W), $urandom_range(1, MAX_H),
                  picture % 3 == 0 ? FRAME_IDR : FRAME_P, $urandom_range(0, 70));
    end

    $display(
        "intra: %0d searched, %0d skipped, worst %0d cycles with ideal ports, %0d at 1 to 2 cycles and 10%% stalls, %0d with heavy stalls",
        searched_count, skipped_count, budget_max, budget_ports, max_cycles);
    $display("intra: %0d source reads dropped at aborts", abort_reads_dropped);
    $display("intra: 16x16 modes %0d %0d %0d %0d, chroma modes %0d %0d %0d %0d, gate on %0d cycles",
             mode_hits[0], mode_hits[1], mode_hits[2], mode_hits[3], chroma_hits[0],
             chroma_hits[1], chroma_hits[2], chroma_hits[3], enabled_cycles);
    $display("intra: 4x4 modes %p, predMode cases %p, availability cases %p", intra4_hits,
             pred_hits, avail_hits);
    for (int k = 0; k < 4; k++) begin
      if (mode_hits[k] == 0 || chroma_hits[k] == 0) begin
        $display("FAIL intra: mode %0d never chosen", k);
        errors++;
      end
    end
    foreach (intra4_hits[k]) begin
      if (intra4_hits[k] == 0) begin
        $display("FAIL intra: 4x4 mode %0d never chosen", k);
        errors++;
      end
    end
    foreach (pred_hits[k]) begin
      if (pred_hits[k] == 0) begin
        $display("FAIL intra: predMode case %0d never reached", k);
        errors++;
      end
    end
    foreach (avail_hits[k]) begin
      if (avail_hits[k] == 0) begin
        $display("FAIL intra: availability case %0d never reached", k);
        errors++;
      end
    end
    if (errors == 0) begin
      $display("PASS intra");
      $finish;
    end else begin
      $display("FAIL intra %0d mismatches", errors);
      $fatal(1);
    end
  end

  // Global watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL intra global watchdog");
    $fatal(1);
  end

endmodule
