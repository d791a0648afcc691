// -----------------------------------------------------------------------------
// pav_ime_tb.sv
// Integer motion estimation testbench against the reference
// -----------------------------------------------------------------------------

module pav_ime_tb
  import pav_pkg::*;
  import pav_win_profile_pkg::*;
#(
    parameter int SEARCH_RANGE_X = 64
);

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int MB_TIMEOUT = 5000;
  localparam int WIDTH_MBS = 8;
  localparam int HEIGHT_MBS = 5;
  localparam int RANGE_Y = 32;
  localparam int CYCLE_LIMIT = 320;
  localparam int STALLED_EXITS_MIN = 20;
  localparam int RESTRICTED_MIN = 40;

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------

  import "DPI-C" function void ime_pictures(
    input int seed,
    input int width_mbs,
    input int height_mbs,
    input int pattern,
    input int motion_x,
    input int motion_y
  );
  import "DPI-C" function int ime_ref_sample(
    input int x,
    input int y
  );
  import "DPI-C" function int ime_dec_sample(
    input int x,
    input int y
  );
  import "DPI-C" function int ime_src_sample(
    input int mb_x,
    input int mb_y,
    input int x,
    input int y
  );
  import "DPI-C" function void ime_expect(
    input int mb_x,
    input int mb_y,
    input int qp,
    input int p_picture,
    input int force_intra,
    input int sx,
    input int sy,
    input int px,
    input int py,
    input int range_x,
    input int skip_threshold,
    input int exit_threshold
  );
  import "DPI-C" function void ime_model_expect(
    input int mb_x,
    input int mb_y,
    input int qp,
    input int sx,
    input int sy,
    input int px,
    input int py,
    input int range_x,
    input int skip_threshold,
    input int exit_threshold,
    input int refresh_column
  );
  import "DPI-C" function int ime_expected_early_skip();
  import "DPI-C" function int ime_expected_x(input int part);
  import "DPI-C" function int ime_expected_y(input int part);
  import "DPI-C" function int ime_expected_sad(input int part);
  import "DPI-C" function int ime_expected_windows();
  import "DPI-C" function int ime_expected_coarse_x();
  import "DPI-C" function int ime_expected_coarse_y();

  // ---------------------------------------------------------------------------
  // Clock, reset and buses
  // ---------------------------------------------------------------------------

  logic   clk;
  logic   rst_n;
  longint cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Clock enable of the unit, counted over a chosen stretch
  always @(posedge clk) begin
    if (count_enable) begin
      counted_cycles <= counted_cycles + 1;
      if (u_dut.clock_enable) enable_cycles <= enable_cycles + 1;
    end
  end

  pav_frame_if frame_bus ();
  pav_stage_if stage_bus ();
  pav_rc_if rc_bus ();
  pav_skip_if skip_bus ();
  pav_src_rd_if src_bus ();
  pav_win_rd_if win_bus ();
  pav_dec_rd_if dec_bus ();
  pav_ime_out_if out_bus ();

  // Refresh column of the picture, -1 without column refresh
  assign rc_bus.refresh_on     = (test_refresh_column >= 0);
  assign rc_bus.refresh_column = MB_X_W'((test_refresh_column >= 0) ? test_refresh_column : 0);

  pav_ime #(
      .SEARCH_RANGE_X(SEARCH_RANGE_X)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame_bus.unit),
      .stage(stage_bus.unit),
      .rc   (rc_bus.s1),
      .skip (skip_bus.ime),
      .src  (src_bus.reader),
      .win  (win_bus.reader),
      .dec  (dec_bus.reader),
      .out  (out_bus.producer)
  );

  // ---------------------------------------------------------------------------
  // Test controls
  // ---------------------------------------------------------------------------

  int          stall_percent;
  int          latency_max;
  bit          contended;
  int          dec_stretches;
  int          test_qp;
  int          test_force_intra;
  int          test_refresh_column;
  int          restricted_count;
  int          restricted_limited;
  mv_t         test_skip_vector;
  mv_t         test_predictor;
  motion_nbr_t test_top;
  motion_nbr_t test_corner;
  mv_t         seen_left_estimate;
  logic        seen_skip_request;
  int          failures;

  // Top neighbour as mode decision returns it, vector zero unless inter
  function automatic motion_nbr_t random_neighbour();
    motion_nbr_t neighbour;
    neighbour           = '0;
    neighbour.available = 1'($urandom_range(0, 3) != 0);
    neighbour.ref0      = neighbour.available && 1'($urandom_range(0, 3) != 0);
    if (neighbour.ref0) begin
      neighbour.mv.x = MV_W'(int'($urandom_range(0, 512)) - 256);
      neighbour.mv.y = MV_W'(int'($urandom_range(0, 256)) - 128);
    end
    return neighbour;
  endfunction

  // The model answers one cycle after the due cycle, so a contended latency
  // of n edges is due n - 1 cycles after the request. Contended latencies
  // are drawn uniformly between neighbouring measured percentiles.
  function automatic int random_latency(int port);
    int draw;
    int low;
    if (contended) begin
      draw = int'($urandom_range(0, 99));
      low  = (draw < 50) ? 0 : (draw < 90) ? 1 : 2;
      return int'($urandom_range(PROFILE_LATENCY[port][low+1], PROFILE_LATENCY[port][low])) - 1;
    end
    return 1 + int'($urandom_range(0, latency_max - 1));
  endfunction

  function automatic logic ready_draw(int port);
    return int'($urandom_range(0, 99)) >= (contended ? PROFILE_REFUSED[port] : stall_percent);
  endfunction

  // ---------------------------------------------------------------------------
  // Window, decimated window and source models
  // ---------------------------------------------------------------------------

  typedef struct {
    int     x;
    int     y;
    longint due;
  } read_t;

  mb_pos_t current_mb;

  bit    dropping;
  read_t win_queue[$];
  read_t dec_queue[$];
  read_t src_queue[$];
  longint win_last_due;
  longint dec_last_due;
  longint src_last_due;

  // Decimated port stretches
  logic dec_open;
  int dec_stretch_left;
  int dec_refused_cycles;

  function automatic longint schedule(input int port, ref longint last_due);
    longint due;
    due = cycle + longint'(random_latency(port));
    if (due <= last_due) due = last_due + 1;
    last_due = due;
    return due;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      win_bus.req_ready  <= 1'b0;
      win_bus.resp_valid <= 1'b0;
      dec_bus.req_ready  <= 1'b0;
      dec_bus.resp_valid <= 1'b0;
      src_bus.req_ready  <= 1'b0;
      src_bus.resp_valid <= 1'b0;
      win_queue.delete();
      dec_queue.delete();
      src_queue.delete();
      dropping = 1'b0;
      win_last_due = 0;
      dec_last_due = 0;
      src_last_due = 0;
      dec_open = 1'b0;
      dec_stretch_left = 0;
      dec_refused_cycles = 0;
    end else begin
      win_bus.req_ready <= ready_draw(PROFILE_WINDOW);

      // Decimated port: long refusals with short openings, or per-cycle draws
      if (dec_stretches != 0) begin
        if (dec_stretch_left > 0) begin
          dec_stretch_left--;
        end else begin
          dec_open = !dec_open;
          dec_stretch_left = dec_open ? int'($urandom_range(0, 5)) : int'($urandom_range(20, 120));
        end
      end else begin
        dec_open = ready_draw(PROFILE_DEC);
      end
      dec_refused_cycles = dec_open ? 0 : dec_refused_cycles + 1;
      dec_bus.req_ready <= dec_open;
      src_bus.req_ready <= ready_draw(PROFILE_SOURCE);

      if (win_bus.req_valid && win_bus.req_ready) begin
        win_queue.push_back('{int'(win_bus.req_x), int'(win_bus.req_y),
                            schedule(PROFILE_WINDOW, win_last_due)});
      end
      if (dec_bus.req_valid && dec_bus.req_ready) begin
        dec_queue.push_back('{int'(dec_bus.req_x), int'(dec_bus.req_y),
                            schedule(PROFILE_DEC, dec_last_due)});
      end
      if (src_bus.req_valid && src_bus.req_ready) begin
        src_queue.push_back('{int'(src_bus.req_slot), int'(src_bus.req_row),
                            schedule(PROFILE_SOURCE, src_last_due)});
      end

      win_bus.resp_valid <= 1'b0;
      if (win_queue.size() > 0 && win_queue[0].due <= cycle) begin
        read_t request;
        request = win_queue.pop_front();
        for (int i = 0; i < WIN_READ_BYTES; i++) begin
          win_bus.resp_data[8*i+:8] <= 8'(ime_ref_sample(request.x + i, request.y));
        end
        win_bus.resp_valid <= 1'b1;
      end

      dec_bus.resp_valid <= 1'b0;
      if (dec_queue.size() > 0 && dec_queue[0].due <= cycle) begin
        read_t request;
        request = dec_queue.pop_front();
        for (int i = 0; i < DEC_READ_BYTES; i++) begin
          dec_bus.resp_data[8*i+:8] <= 8'(ime_dec_sample(request.x + i, request.y));
        end
        dec_bus.resp_valid <= 1'b1;
      end

      src_bus.resp_valid <= 1'b0;
      if (src_queue.size() > 0 && src_queue[0].due <= cycle) begin
        read_t request;
        request = src_queue.pop_front();
        if (request.x != int'(current_mb.index) % SRC_SLOTS) begin
          $display("FAIL ime source slot %0d for macroblock %0d", request.x, current_mb.index);
          failures++;
        end
        for (int i = 0; i < MB_SIZE; i++) begin
          src_bus.resp_data[8*i+:8] <=
              8'(ime_src_sample(int'(current_mb.x), int'(current_mb.y), i, request.y));
        end
        src_bus.resp_valid <= 1'b1;
      end

      // No read may follow an abort, because the window cache would hold it
      if (dropping && ((win_bus.req_valid && win_bus.req_ready) ||
                       (dec_bus.req_valid && dec_bus.req_ready) ||
                       (src_bus.req_valid && src_bus.req_ready))) begin
        $display("FAIL ime read request after an abort");
        failures++;
      end
      if (frame_bus.abort) begin
        dropping = 1'b1;
      end else if (!stage_bus.busy) begin
        dropping = 1'b0;
      end

      // The window cache drops every read in flight at an abort
      if (frame_bus.abort) begin
        win_queue.delete();
        dec_queue.delete();
        src_queue.delete();
        win_bus.resp_valid <= 1'b0;
        dec_bus.resp_valid <= 1'b0;
        src_bus.resp_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rate control and mode decision responders
  // ---------------------------------------------------------------------------

  int qp_countdown;
  int skip_countdown;

  always @(posedge clk) begin
    if (!rst_n) begin
      rc_bus.mb_qp_valid           <= 1'b0;
      rc_bus.mb_qp                 <= '0;
      rc_bus.mb_force_intra        <= 1'b0;
      skip_bus.resp_valid          <= 1'b0;
      skip_bus.skip_vector         <= '0;
      skip_bus.estimated_predictor <= '0;
      skip_bus.top_neighbour       <= '0;
      skip_bus.corner_neighbour    <= '0;
      qp_countdown                 <= -1;
      skip_countdown               <= -1;
      seen_skip_request            <= 1'b0;
    end else begin
      rc_bus.mb_qp_valid  <= 1'b0;
      skip_bus.resp_valid <= 1'b0;
      if (rc_bus.mb_qp_req) qp_countdown <= int'($urandom_range(0, 3));
      else if (qp_countdown > 0) qp_countdown <= qp_countdown - 1;
      else if (qp_countdown == 0) begin
        qp_countdown          <= -1;
        rc_bus.mb_qp_valid    <= 1'b1;
        rc_bus.mb_qp          <= QP_W'(test_qp);
        rc_bus.mb_force_intra <= test_force_intra[0];
      end
      if (stage_bus.start) seen_skip_request <= 1'b0;
      if (skip_bus.req_valid) begin
        skip_countdown     <= int'($urandom_range(0, 3));
        seen_left_estimate <= skip_bus.left_estimate;
        seen_skip_request  <= 1'b1;
      end else if (skip_countdown > 0) skip_countdown <= skip_countdown - 1;
      else if (skip_countdown == 0) begin
        skip_countdown               <= -1;
        skip_bus.resp_valid          <= 1'b1;
        skip_bus.skip_vector         <= test_skip_vector;
        skip_bus.estimated_predictor <= test_predictor;
        skip_bus.top_neighbour       <= test_top;
        skip_bus.corner_neighbour    <= test_corner;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Macroblock runs
  // ---------------------------------------------------------------------------

  int   worst_cycles;
  int   worst_cycles_stalled;
  int   macroblocks;
  int   early_skips;
  int   early_exits;
  int   stalled_exits;
  int   coarse_checks;
  int   skip_cycles;
  int   worst_skip_cycles;
  int   worst_cycles_typical;
  int   worst_cycles_contended;
  int   enable_cycles;
  int   counted_cycles;
  logic count_enable;
  int   static_start;
  int   static_count;
  mv_t  expected_left;
  logic expected_left_valid;

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic int random_component(input int limit);
    return int'($urandom_range(0, 2 * limit)) - limit;
  endfunction

  task automatic run_mb(input int mb_x, input int mb_y, input int p_picture, input int force_intra,
                        input int skip_threshold, input int exit_threshold, input int px,
                        input int py, input int sx, input int sy, input int qp);
    longint      start_cycle;
    int          slot;
    int          elapsed;
    ime_result_t entry;
    string       where;
    bit          restricted;

    test_qp                             = qp;
    test_force_intra                    = force_intra;
    test_predictor.x                    = MV_W'(px);
    test_predictor.y                    = MV_W'(py);
    test_skip_vector.x                  = MV_W'(sx);
    test_skip_vector.y                  = MV_W'(sy);
    test_top                            = random_neighbour();
    test_corner                         = random_neighbour();
    frame_bus.cfg.frame_type            = (p_picture != 0) ? FRAME_P : FRAME_IDR;
    frame_bus.cfg.coding.skip_threshold = SAD_W'(skip_threshold);
    frame_bus.cfg.coding.exit_threshold = SAD_W'(exit_threshold);

    current_mb.x                        = MB_X_W'(mb_x);
    current_mb.y                        = MB_Y_W'(mb_y);
    current_mb.index                    = MB_INDEX_W'(mb_y * WIDTH_MBS + mb_x);
    current_mb.first_in_row             = (mb_x == 0);
    current_mb.last_in_row              = (mb_x == WIDTH_MBS - 1);
    current_mb.last_in_frame            = (mb_x == WIDTH_MBS - 1) && (mb_y == HEIGHT_MBS - 1);
    slot                                = int'(current_mb.index) % 2;

    ime_expect(mb_x, mb_y, qp, p_picture, force_intra, sx, sy, px, py, SEARCH_RANGE_X,
               skip_threshold, exit_threshold);
    restricted = (p_picture != 0) && (mb_x < test_refresh_column);
    if (restricted) begin
      ime_model_expect(mb_x, mb_y, qp, sx, sy, px, py, SEARCH_RANGE_X, skip_threshold,
                       exit_threshold, test_refresh_column);
    end

    @(posedge clk);
    stage_bus.start <= 1'b1;
    stage_bus.mb    <= current_mb;
    stage_bus.slot  <= slot[0];
    start_cycle = cycle;
    @(posedge clk);
    stage_bus.start <= 1'b0;
    elapsed = 0;
    while (!stage_bus.done) begin
      @(posedge clk);
      elapsed++;
      if (elapsed > MB_TIMEOUT) begin
        $display("FAIL ime macroblock (%0d,%0d) did not finish", mb_x, mb_y);
        $fatal(1);
      end
    end
    elapsed = int'(cycle - start_cycle);
    if (contended) begin
      if (elapsed > worst_cycles_contended) worst_cycles_contended = elapsed;
    end else if (dec_stretches == 0) begin
      if (stall_percent == 0 && elapsed > worst_cycles) worst_cycles = elapsed;
      if (stall_percent > 10 && elapsed > worst_cycles_stalled) worst_cycles_stalled = elapsed;
      if (stall_percent == 10 && elapsed > worst_cycles_typical) worst_cycles_typical = elapsed;
    end
    // Exit before the third centre with the coarse search held by the decimated port
    if (p_picture != 0 && force_intra == 0 && ime_expected_early_skip() == 0 &&
        ime_expected_windows() < 3 && !u_dut.coarse_finished && dec_refused_cycles >= 8)
      stalled_exits++;
    @(posedge clk);
    entry = out_bus.entry[slot];
    macroblocks++;
    where =
        $sformatf("mb (%0d,%0d) qp %0d s (%0d,%0d) p (%0d,%0d)", mb_x, mb_y, qp, sx, sy, px, py);

    if (int'(entry.early_skip) != ime_expected_early_skip()) begin
      $display("FAIL ime early_skip %0d expected %0d at %s", entry.early_skip,
               ime_expected_early_skip(), where);
      failures++;
    end
    if (entry.early_skip) begin
      early_skips++;
      skip_cycles += elapsed;
      if (elapsed > worst_skip_cycles) worst_skip_cycles = elapsed;
    end

    // Column refresh: the hand-off carries the limit, and the model's results
    // are checked below
    if (entry.restricted != restricted) begin
      $display("FAIL ime restricted %0d expected %0d at %s", entry.restricted, restricted, where);
      failures++;
    end
    if (restricted) begin
      restricted_count++;
      if (int'(entry.limit_x) < SEARCH_RANGE_X) restricted_limited++;
    end

    // Coarse best, whenever the coarse search ran to its end
    if (p_picture != 0 && force_intra == 0 && !restricted && !entry.early_skip &&
        u_dut.coarse_finished) begin
      coarse_checks++;
      if (int'(u_dut.coarse_x) != ime_expected_coarse_x() ||
          int'(u_dut.coarse_y) != ime_expected_coarse_y()) begin
        $display("FAIL ime coarse best (%0d,%0d) expected (%0d,%0d) at %s", int'(u_dut.coarse_x),
                 int'(u_dut.coarse_y), ime_expected_coarse_x(), ime_expected_coarse_y(), where);
        failures++;
      end
    end
    if (p_picture != 0 && force_intra == 0 && !entry.early_skip && ime_expected_windows() < 3)
      early_exits++;
    if (int'(entry.qp) != qp) begin
      $display("FAIL ime qp %0d expected %0d at %s", entry.qp, qp, where);
      failures++;
    end
    for (int part = 0; part < PARTITIONS; part++) begin
      if (int'(entry.vectors[part].x) != ime_expected_x(
              part
          ) || int'(entry.vectors[part].y) != ime_expected_y(
              part
          ) || int'(entry.sads[part]) != ime_expected_sad(
              part
          )) begin
        $display("FAIL ime partition %0d got (%0d,%0d) sad %0d expected (%0d,%0d) sad %0d at %s",
                 part, int'(entry.vectors[part].x), int'(entry.vectors[part].y), entry.sads[part],
                 ime_expected_x(part), ime_expected_y(part), ime_expected_sad(part), where);
        failures++;
      end
      if (int'(entry.vectors[part].x) > 4 * SEARCH_RANGE_X ||
          int'(entry.vectors[part].x) < -4 * SEARCH_RANGE_X ||
          int'(entry.vectors[part].y) > 4 * RANGE_Y || int'(entry.vectors[part].y) < -4 * RANGE_Y) begin
        $display("FAIL ime partition %0d vector out of range at %s", part, where);
        failures++;
      end
    end

    // Top neighbours passed on for the predictor of S2
    if (p_picture != 0 && force_intra == 0 &&
        (entry.top_neighbour != test_top || entry.corner_neighbour != test_corner)) begin
      $display("FAIL ime top neighbours not passed on at %s", where);
      failures++;
    end

    // Left estimate presented with the skip request
    if (seen_skip_request && mb_x > 0 && expected_left_valid && seen_left_estimate != expected_left) begin
      $display("FAIL ime left estimate (%0d,%0d) expected (%0d,%0d) at %s",
               int'(seen_left_estimate.x), int'(seen_left_estimate.y), int'(expected_left.x),
               int'(expected_left.y), where);
      failures++;
    end
    expected_left.x     = MV_W'(ime_expected_x(0));
    expected_left.y     = MV_W'(ime_expected_y(0));
    expected_left_valid = 1'b1;
  endtask

  // Vectors of a test, in quarter samples
  task automatic run_picture(input int pattern, input int seed, input int motion_x,
                             input int motion_y, input int skip_threshold, input int exit_mode,
                             input int p_picture, input int vector_mode);
    ime_pictures(seed, WIDTH_MBS, HEIGHT_MBS, pattern, motion_x, motion_y);
    expected_left_valid = 1'b0;
    for (int mb_y = 0; mb_y < HEIGHT_MBS; mb_y++) begin
      for (int mb_x = 0; mb_x < WIDTH_MBS; mb_x++) begin
        int px;
        int py;
        int sx;
        int sy;
        int qp;
        int force_intra;
        int exit_threshold;
        int exit_draw;
        int limit_x;
        int limit_y;
        limit_x = 4 * SEARCH_RANGE_X;
        limit_y = 4 * RANGE_Y;
        qp = int'($urandom_range(0, 51));
        force_intra = (int'($urandom_range(0, 15)) == 0) ? 1 : 0;
        if (test_refresh_column >= 0) force_intra = (mb_x == test_refresh_column) ? 1 : 0;
        unique case (exit_mode)
          0: exit_threshold = 0;
          1: exit_threshold = int'($urandom_range(0, 4000));
          // Mostly exits after the first or second window, with full searches between
          default: begin
            exit_draw = int'($urandom_range(0, 3));
            unique case (exit_draw)
              0: exit_threshold = 0;
              1: exit_threshold = int'($urandom_range(0, 20000));
              default: exit_threshold = 65535;
            endcase
          end
        endcase
        unique case (vector_mode)
          0: begin
            px = random_component(limit_x);
            py = random_component(limit_y);
          end
          3: begin
            px = 0;
            py = 0;
          end
          1: begin
            px = 4 * motion_x + random_component(6);
            py = 4 * motion_y + random_component(6);
          end
          default: begin
            px = ($urandom_range(0, 1) != 0) ? limit_x : -limit_x;
            py = ($urandom_range(0, 1) != 0) ? limit_y : -limit_y;
            if ($urandom_range(0, 2) == 0) px = random_component(limit_x);
          end
        endcase
        if (px > limit_x) px = limit_x;
        if (px < -limit_x) px = -limit_x;
        if (py > limit_y) py = limit_y;
        if (py < -limit_y) py = -limit_y;
        if ($urandom_range(0, 2) == 0) begin
          sx = 0;
          sy = 0;
        end else begin
          sx = px;
          sy = py;
        end
        run_mb(mb_x, mb_y, p_picture, force_intra, skip_threshold, exit_threshold, px, py, sx, sy,
               qp);
      end
    end
  endtask

  // Abort in the middle of a macroblock, then a clean one
  task automatic run_abort(input int seed);
    int delay;
    ime_pictures(seed, WIDTH_MBS, HEIGHT_MBS, 0, 8, 4);
    for (int trial = 0; trial < 12; trial++) begin
      delay = int'($urandom_range(2, 200));
      test_qp = 30;
      test_force_intra = 0;
      test_predictor = '0;
      test_skip_vector = '0;
      frame_bus.cfg.frame_type = FRAME_P;
      frame_bus.cfg.coding.skip_threshold = '0;
      frame_bus.cfg.coding.exit_threshold = '0;
      current_mb.x = MB_X_W'(trial % WIDTH_MBS);
      current_mb.y = MB_Y_W'(1);
      current_mb.index = MB_INDEX_W'(WIDTH_MBS + trial % WIDTH_MBS);
      @(posedge clk);
      stage_bus.start <= 1'b1;
      stage_bus.mb    <= current_mb;
      stage_bus.slot  <= current_mb.index[0];
      @(posedge clk);
      stage_bus.start <= 1'b0;
      wait_cycles(delay);
      frame_bus.abort <= 1'b1;
      @(posedge clk);
      frame_bus.abort <= 1'b0;
      for (int wait_count = 0; stage_bus.busy; wait_count++) begin
        @(posedge clk);
        if (wait_count > MB_TIMEOUT) begin
          $display("FAIL ime abort did not return to idle");
          $fatal(1);
        end
      end
      wait_cycles(int'($urandom_range(0, 3)));
      expected_left_valid = 1'b0;
      run_mb(trial % WIDTH_MBS, 2, 1, 0, 0, 0, 4 * 8, 4 * 4, 0, 0, 30);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    cycle                  = 0;
    failures               = 0;
    worst_cycles           = 0;
    worst_cycles_stalled   = 0;
    macroblocks            = 0;
    early_skips            = 0;
    early_exits            = 0;
    stalled_exits          = 0;
    coarse_checks          = 0;
    skip_cycles            = 0;
    worst_skip_cycles      = 0;
    worst_cycles_typical   = 0;
    worst_cycles_contended = 0;
    contended              = 1'b0;
    enable_cycles          = 0;
    counted_cycles         = 0;
    static_start           = 0;
    static_count           = 0;
    count_enable           = 1'b0;
    stall_percent          = 0;
    test_refresh_column    = -1;
    restricted_count       = 0;
    restricted_limited     = 0;
    latency_max            = 2;
    dec_stretches          = 0;
    frame_bus.cfg          = '0;
    frame_bus.frame_start  = 1'b0;
    frame_bus.frame_active = 1'b1;
    frame_bus.abort        = 1'b0;
    stage_bus.start        = 1'b0;
    stage_bus.mb           = '0;
    stage_bus.slot         = 1'b0;
    rst_n                  = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(2);

    // Random blocks, no stalls: cycle budget
    run_picture(0, 1, 12, -6, 0, 0, 1, 1);
    run_picture(0, 2, -40, 20, 0, 0, 1, 0);
    // Window cache profile under bank contention: cycle budget
    contended = 1'b1;
    run_picture(0, 16, 12, -6, 0, 0, 1, 1);
    run_picture(0, 17, -40, 20, 0, 0, 1, 0);
    run_picture(0, 18, 5, 3, 0, 1, 1, 1);
    contended = 1'b0;
    // Window stalls and long latency
    stall_percent = 30;
    latency_max = 12;
    run_picture(0, 3, 30, 10, 0, 0, 1, 1);
    // Moderate latency
    stall_percent = 10;
    latency_max   = 4;
    run_picture(0, 13, -20, 12, 0, 0, 1, 1);
    // Early skip on a static scene, with the clock enable counted
    stall_percent = 10;
    latency_max   = 4;
    count_enable  = 1'b1;
    static_start  = macroblocks;
    run_picture(3, 4, 0, 0, 900, 0, 1, 3);
    static_count  = macroblocks - static_start;
    count_enable  = 1'b0;
    // Early exit, with long latency
    stall_percent = 30;
    latency_max   = 12;
    run_picture(0, 5, 5, 3, 0, 1, 1, 1);
    // Early exit while the coarse search waits on a stalled decimated port
    stall_percent = 0;
    latency_max   = 2;
    dec_stretches = 1;
    run_picture(0, 14, -24, 8, 0, 2, 1, 0);
    run_picture(0, 15, 36, -14, 0, 2, 1, 1);
    dec_stretches = 0;
    // Ties on flat pictures
    stall_percent = 0;
    latency_max   = 2;
    run_picture(1, 6, 0, 0, 0, 0, 1, 0);
    run_picture(1, 7, 0, 0, 0, 0, 1, 2);
    // Vectors at the range limits
    run_picture(2, 8, SEARCH_RANGE_X, RANGE_Y, 0, 0, 1, 2);
    run_picture(2, 9, -SEARCH_RANGE_X, -RANGE_Y, 0, 0, 1, 2);
    run_picture(2, 10, SEARCH_RANGE_X - 2, -RANGE_Y + 1, 0, 0, 1, 1);
    // Column refresh: motion to the right, so that the limit of the macroblocks
    // left of the column decides, with early skip and early exit on and off
    test_refresh_column = 3;
    run_picture(0, 19, 20, 2, 0, 0, 1, 1);
    run_picture(3, 20, 6, 0, 900, 0, 1, 3);
    test_refresh_column = WIDTH_MBS - 1;
    run_picture(0, 21, 28, -4, 0, 2, 1, 1);
    run_picture(2, 22, SEARCH_RANGE_X, 0, 0, 1, 1, 2);
    test_refresh_column = 1;
    run_picture(0, 23, 9, 5, 400, 2, 1, 0);
    test_refresh_column = -1;
    // Intra picture
    run_picture(0, 11, 0, 0, 0, 0, 0, 0);
    // Abort
    stall_percent = 20;
    latency_max   = 6;
    run_abort(12);

    if (restricted_limited < RESTRICTED_MIN) begin
      $display("FAIL ime %0d macroblocks with a refresh limit inside the range, %0d needed",
               restricted_limited, RESTRICTED_MIN);
      failures++;
    end
    if (stalled_exits < STALLED_EXITS_MIN) begin
      $display("FAIL ime %0d early exits with a stalled coarse search, %0d needed", stalled_exits,
               STALLED_EXITS_MIN);
      failures++;
    end
    if (worst_cycles > CYCLE_LIMIT) begin
      $display("FAIL ime worst case %0d cycles over %0d", worst_cycles, CYCLE_LIMIT);
      failures++;
    end
    if (worst_cycles_contended > CYCLE_LIMIT) begin
      $display("FAIL ime worst case %0d cycles over %0d with the contended window cache",
               worst_cycles_contended, CYCLE_LIMIT);
      failures++;
    end
    $display("ime: %0d macroblocks, %0d early skip, %0d early exit, %0d coarse checks",
             macroblocks, early_skips, early_exits, coarse_checks);
    $display("ime: %0d macroblocks left of the refresh column, %0d with the limit inside the range",
             restricted_count, restricted_limited);
    $display("ime: %0d early exits with the coarse search held by a stalled decimated port",
             stalled_exits);
    $display(
        "ime: worst %0d cycles at latency 1-2, %0d at 1-4 with 10%% stalls, %0d at 1-12 with 30%% stalls",
        worst_cycles, worst_cycles_typical, worst_cycles_stalled);
    $display("ime: worst %0d cycles with the window cache profile under bank contention",
             worst_cycles_contended);
    $display("ime: static scene, %0d macroblocks, clock enable %0d cycles in all", static_count,
             enable_cycles);
    $display("ime: early-skip macroblocks take %0d cycles on average, %0d at most",
             (early_skips > 0) ? skip_cycles / early_skips : 0, worst_skip_cycles);
    if (failures != 0) begin
      $display("FAIL ime_r%0d %0d mismatches", SEARCH_RANGE_X, failures);
      $fatal(1);
    end
    $display("PASS ime_r%0d", SEARCH_RANGE_X);
    $finish;
  end

  initial begin
    wait_cycles(WATCHDOG_CYCLES);
    $display("FAIL ime_r%0d watchdog", SEARCH_RANGE_X);
    $fatal(1);
  end

endmodule
