// -----------------------------------------------------------------------------
// pav_mc_tb.sv
// Motion compensation testbench against the reference model
// -----------------------------------------------------------------------------

// verilator lint_off BLKSEQ
// Testbench processes update their own bookkeeping at once
module pav_mc_tb
  import pav_pkg::*;
#(
    parameter int SEARCH_RANGE_X = 64
);

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int MB_TIMEOUT = 3000;
  localparam int RANGE_X = SEARCH_RANGE_X;
  localparam int RANGE_Y = 32;
  localparam int LIMIT_X = 4 * RANGE_X;
  localparam int LIMIT_Y = 4 * RANGE_Y;
  localparam int PORT_LATENCY = 6;  // window port pipeline of the cache
  localparam int WORST_LIMIT = 100;  // cycles from decision to done, nominal timing
  localparam int WORST_LIMIT_SLOW = 130;  // with a few stall cycles per read

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  import "DPI-C" function void mc_picture(
    input int seed,
    input int width_mbs,
    input int height_mbs,
    input int pattern
  );
  import "DPI-C" function int mc_luma_byte(
    input int x,
    input int y
  );
  import "DPI-C" function int mc_chroma_byte(
    input int x,
    input int y
  );
  import "DPI-C" function void mc_expect(
    input int mb_x,
    input int mb_y,
    input int vx0,
    input int vy0,
    input int vx1,
    input int vy1,
    input int vx2,
    input int vy2,
    input int vx3,
    input int vy3
  );
  import "DPI-C" function int mc_expected_byte(
    input int row,
    input int byte_index
  );

  // ---------------------------------------------------------------------------
  // Clock, reset and buses
  // ---------------------------------------------------------------------------

  logic   clk;
  logic   rst_n;
  longint cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  pav_frame_if frame_bus ();
  pav_stage_if stage_bus ();
  pav_win_rd_if win_bus ();
  pav_decision_if decision_bus ();
  pav_pred_if pred_bus ();

  pav_mc #(
      .SEARCH_RANGE_X(SEARCH_RANGE_X)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .frame   (frame_bus.unit),
      .stage   (stage_bus.unit),
      .win     (win_bus.reader),
      .decision(decision_bus.mc),
      .pred    (pred_bus.mc)
  );

  // ---------------------------------------------------------------------------
  // Test controls
  // ---------------------------------------------------------------------------

  int stall_percent;
  int latency_min;
  int latency_max;
  int ready_percent;
  int failures;
  int aborts_sending;
  int aborts_reading;
  int aborts_waiting;
  int width_mbs;
  int height_mbs;

  function automatic logic draw(input int percent);
    return int'($urandom_range(0, 99)) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Window port model
  // ---------------------------------------------------------------------------

  // Responses come back in order after a random latency. An abort drops the
  // reads in flight, as the cache's ports do.
  typedef struct {
    logic   chroma;
    int     x;
    int     y;
    longint due;
  } read_t;

  read_t  win_queue    [$];
  longint win_last_due;
  int     reads_total;

  always @(posedge clk) begin
    logic                  ready_next;
    logic                  resp_next;
    logic [WIN_READ_W-1:0] data_next;
    ready_next = 1'b0;
    resp_next  = 1'b0;
    data_next  = '0;
    if (!rst_n || frame_bus.abort) begin
      win_queue.delete();
      win_last_due = 0;
    end else begin
      ready_next = !draw(stall_percent);
      if (win_bus.req_valid && win_bus.req_ready) begin
        read_t  request;
        longint due;
        due = cycle + longint'($urandom_range(unsigned'(latency_min), unsigned'(latency_max)));
        if (due <= win_last_due) due = win_last_due + 1;
        win_last_due = due;
        request = '{win_bus.req_chroma, int'(win_bus.req_x), int'(win_bus.req_y), due};
        win_queue.push_back(request);
        reads_total++;
      end
      if (win_queue.size() > 0 && win_queue[0].due <= cycle) begin
        read_t request;
        request   = win_queue.pop_front();
        resp_next = 1'b1;
        for (int i = 0; i < WIN_READ_BYTES; i++) begin
          data_next[8*i+:8] = request.chroma ?
              8'(unsigned'(mc_chroma_byte(request.x + i, request.y))) :
              8'(unsigned'(mc_luma_byte(request.x + i, request.y)));
        end
      end
    end
    win_bus.req_ready  <= ready_next;
    win_bus.resp_valid <= resp_next;
    win_bus.resp_data  <= data_next;
  end

  // ---------------------------------------------------------------------------
  // Prediction consumer and checks
  // ---------------------------------------------------------------------------

  logic [MB_ROWS-1:0] rows_seen;
  int                 rows_received;
  logic               last_seen;
  logic               expect_rows;

  always @(posedge clk) begin
    pred_bus.ready <= rst_n && draw(ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && !frame_bus.abort && pred_bus.valid && pred_bus.ready) begin
      int row;
      row = int'(pred_bus.row);
      if (!expect_rows) begin
        $display("FAIL mc row %0d sent for a macroblock without prediction", row);
        failures++;
      end else if (row >= MB_ROWS || rows_seen[row]) begin
        $display("FAIL mc row %0d out of range or repeated", row);
        failures++;
      end else begin
        for (int i = 0; i < ROW_BYTES; i++) begin
          int got;
          int want;
          got  = int'(pred_bus.data[8*i+:8]);
          want = mc_expected_byte(row, i);
          if (got != want) begin
            if (failures < 20) begin
              $display("FAIL mc row %0d byte %0d got %0d expected %0d", row, i, got, want);
            end
            failures++;
          end
        end
        rows_seen[row] = 1'b1;
        rows_received++;
        if (pred_bus.last != (rows_received == MB_ROWS)) begin
          $display("FAIL mc last flag %0b on row %0d (%0d rows)", pred_bus.last, row,
                   rows_received);
          failures++;
        end
        if (pred_bus.last) last_seen = 1'b1;
      end
    end
  end

  // Taken pulses per macroblock
  int taken_count;
  always @(posedge clk) begin
    if (rst_n && decision_bus.mc_taken) taken_count++;
  end

  // ---------------------------------------------------------------------------
  // Clock gate activity
  // ---------------------------------------------------------------------------

  longint enabled_cycles;
  always @(posedge clk) begin
    if (rst_n && u_dut.clock_enable) enabled_cycles++;
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $display("FAIL pav_mc_tb watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Macroblock driver
  // ---------------------------------------------------------------------------

  typedef struct {
    mb_type_e  mb_type;
    mv_t [3:0] vectors;
  } test_decision_t;

  // Longest decision to done of an inter macroblock per timing class:
  // nominal port, a few stalls, stress
  typedef enum logic [1:0] {
    TIMING_NOMINAL,
    TIMING_SLOW,
    TIMING_STRESS
  } timing_e;

  timing_e timing_class;
  int      worst_cycles [3];
  int      mb_count;

  function automatic logic is_inter(input mb_type_e mb_type);
    return mb_type inside {MB_P_SKIP, MB_P_16X16, MB_P_16X8, MB_P_8X16, MB_P_8X8};
  endfunction

  // Vector of each partition copied into its quadrants
  function automatic test_decision_t make_decision(input mb_type_e mb_type, input mv_t v0,
                                                   input mv_t v1, input mv_t v2, input mv_t v3);
    test_decision_t result;
    result.mb_type = mb_type;
    if (mb_type == MB_P_16X8) result.vectors = {v2, v2, v0, v0};
    else if (mb_type == MB_P_8X16) result.vectors = {v1, v0, v1, v0};
    else if (mb_type == MB_P_8X8) result.vectors = {v3, v2, v1, v0};
    else result.vectors = {v0, v0, v0, v0};
    return result;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // Vectors are formed in int arithmetic and narrowed here
  function automatic mv_t vector_of(input int x, input int y);
    mv_t result;
    result.x = MV_W'(x);
    result.y = MV_W'(y);
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic mv_t random_vector();
    return vector_of(
        int'($urandom_range(
            0, 2 * LIMIT_X
        )) - LIMIT_X,
        int'($urandom_range(
            0, 2 * LIMIT_Y)) - LIMIT_Y
    );
  endfunction

  function automatic mb_type_e random_type(input logic allow_intra);
    logic [2:0] pick;
    pick = 3'($urandom_range(0, allow_intra ? 7 : 4));
    return mb_type_e'({1'b0, pick});
  endfunction

  task automatic drive_start(input int mb_x, input int mb_y);
    mb_pos_t position;
    position               = '0;
    position.x             = MB_X_W'(unsigned'(mb_x));
    position.y             = MB_Y_W'(unsigned'(mb_y));
    position.index         = MB_INDEX_W'(unsigned'(mb_y * width_mbs + mb_x));
    position.first_in_row  = (mb_x == 0);
    position.last_in_row   = (mb_x == width_mbs - 1);
    position.last_in_frame = position.last_in_row && (mb_y == height_mbs - 1);
    stage_bus.mb    <= position;
    stage_bus.slot  <= position.index[0];
    stage_bus.start <= 1'b1;
    @(posedge clk);
    stage_bus.start <= 1'b0;
  endtask

  // Presents the decision after a random delay and holds it until taken
  task automatic drive_decision(input test_decision_t test);
    mb_decision_t decision;
    repeat ($urandom_range(0, 4)) @(posedge clk);
    decision         = '0;
    decision.mb_type = test.mb_type;
    decision.vectors = test.vectors;
    decision.intra   = !is_inter(test.mb_type);
    decision.qp      = QP_W'(26);
    decision_bus.decision <= decision;
    decision_bus.valid    <= 1'b1;
    do @(posedge clk); while (!decision_bus.mc_taken);
    decision_bus.valid <= 1'b0;
  endtask

  task automatic run_mb(input int mb_x, input int mb_y, input test_decision_t test);
    longint taken_cycle;
    int     taken_before;
    int     elapsed;
    logic   inter;
    inter = is_inter(test.mb_type);
    if (inter) begin
      mc_expect(mb_x, mb_y, int'(test.vectors[0].x), int'(test.vectors[0].y),
                int'(test.vectors[1].x), int'(test.vectors[1].y), int'(test.vectors[2].x),
                int'(test.vectors[2].y), int'(test.vectors[3].x), int'(test.vectors[3].y));
    end
    rows_seen     = '0;
    rows_received = 0;
    last_seen     = 1'b0;
    expect_rows   = inter;
    taken_before  = taken_count;
    drive_start(mb_x, mb_y);
    drive_decision(test);
    taken_cycle = cycle - 1;
    fork
      begin
        while (!stage_bus.done) @(posedge clk);
      end
      begin
        repeat (MB_TIMEOUT) @(posedge clk);
        $display("FAIL mc macroblock (%0d, %0d) type %0d never finished", mb_x, mb_y, test.mb_type);
        $fatal(1);
      end
    join_any
    disable fork;
    elapsed = int'(cycle - taken_cycle);
    @(posedge clk);
    if (inter && (rows_received != MB_ROWS || !last_seen)) begin
      $display("FAIL mc macroblock (%0d, %0d) type %0d gave %0d rows", mb_x, mb_y, test.mb_type,
               rows_received);
      failures++;
    end
    if (!inter && rows_received != 0) begin
      $display("FAIL mc intra macroblock gave %0d rows", rows_received);
      failures++;
    end
    if (taken_count != taken_before + 1) begin
      $display("FAIL mc decision taken %0d times", taken_count - taken_before);
      failures++;
    end
    if (stage_bus.done || stage_bus.busy) begin
      $display("FAIL mc done longer than one cycle or busy after done");
      failures++;
    end
    if (inter && elapsed > worst_cycles[timing_class]) worst_cycles[timing_class] = elapsed;
    mb_count++;
    expect_rows = 1'b0;
  endtask

  // Starts a macroblock and aborts the frame after the given number of cycles
  task automatic run_abort(input int mb_x, input int mb_y, input test_decision_t test,
                           input int delay);
    if (is_inter(test.mb_type)) begin
      mc_expect(mb_x, mb_y, int'(test.vectors[0].x), int'(test.vectors[0].y),
                int'(test.vectors[1].x), int'(test.vectors[1].y), int'(test.vectors[2].x),
                int'(test.vectors[2].y), int'(test.vectors[3].x), int'(test.vectors[3].y));
    end
    rows_seen     = '0;
    rows_received = 0;
    expect_rows   = is_inter(test.mb_type);
    drive_start(mb_x, mb_y);
    fork
      drive_decision(test);
    join_none
    repeat (delay) @(posedge clk);
    disable fork;
    if (rows_received > 0) aborts_sending++;
    else if (win_queue.size() > 0) aborts_reading++;
    else if (stage_bus.busy) aborts_waiting++;
    frame_bus.abort    <= 1'b1;
    decision_bus.valid <= 1'b0;
    @(posedge clk);
    frame_bus.abort <= 1'b0;
    expect_rows = 1'b0;
    repeat (30) begin
      @(posedge clk);
      if (stage_bus.done || stage_bus.busy || pred_bus.valid || win_bus.req_valid) begin
        $display("FAIL mc activity after abort (done %0b busy %0b pred %0b read %0b)",
                 stage_bus.done, stage_bus.busy, pred_bus.valid, win_bus.req_valid);
        failures++;
        break;
      end
    end
    if (u_dut.clock_enable) begin
      $display("FAIL mc clock enabled while idle after abort");
      failures++;
    end
  endtask

  task automatic new_picture(input int seed, input int width, input int height, input int pattern);
    width_mbs  = width;
    height_mbs = height;
    mc_picture(seed, width, height, pattern);
  endtask

  function automatic int random_mb(input int count);
    return int'($urandom_range(0, unsigned'(count - 1)));
  endfunction

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  // Every quarter and eighth phase: partition k of the sweep takes phase
  // k mod 64, eighth x in bits 2:0 and eighth y in bits 5:3
  task automatic sweep_phases(input mb_type_e mb_type, input int partitions, input int count);
    int phase;
    phase = 0;
    for (int mb = 0; mb < count; mb++) begin
      mv_t v[4];
      for (int part = 0; part < 4; part++) begin
        int ix;
        int iy;
        ix = int'($urandom_range(0, 2 * RANGE_X - 2)) - RANGE_X + 1;
        iy = int'($urandom_range(0, 2 * RANGE_Y - 2)) - RANGE_Y + 1;
        v[part] = vector_of(8 * (ix / 2) + (phase % 8), 8 * (iy / 2) + (phase / 8) % 8);
        if (part < partitions) phase++;
      end
      run_mb(random_mb(width_mbs), random_mb(height_mbs), make_decision(
             mb_type, v[0], v[1], v[2], v[3]));
    end
  endtask

  // Vectors at and near the range limits, from macroblocks on every edge
  task automatic far_edges();
    int xs[4];
    int ys[4];
    xs = '{-LIMIT_X, -LIMIT_X + 1, LIMIT_X - 3, LIMIT_X};
    ys = '{-LIMIT_Y, -LIMIT_Y + 3, LIMIT_Y - 1, LIMIT_Y};
    for (int corner = 0; corner < 9; corner++) begin
      int mb_x;
      int mb_y;
      mb_x = (corner % 3 == 0) ? 0 : (corner % 3 == 1) ? width_mbs - 1 : random_mb(width_mbs);
      mb_y = (corner / 3 == 0) ? 0 : (corner / 3 == 1) ? height_mbs - 1 : random_mb(height_mbs);
      for (int k = 0; k < 6; k++) begin
        mv_t v[4];
        for (int part = 0; part < 4; part++) begin
          v[part] = vector_of(xs[$urandom_range(0, 3)], ys[$urandom_range(0, 3)]);
        end
        run_mb(mb_x, mb_y, make_decision(random_type(1'b0), v[0], v[1], v[2], v[3]));
      end
    end
  endtask

  task automatic random_mbs(input int count);
    for (int mb = 0; mb < count; mb++) begin
      run_mb(random_mb(width_mbs), random_mb(height_mbs), make_decision(
             random_type(1'b1), random_vector(), random_vector(), random_vector(), random_vector()
             ));
    end
  endtask

  // Four 8x8 partitions, every one at a fractional position in both directions
  task automatic worst_case(input int count);
    for (int mb = 0; mb < count; mb++) begin
      mv_t v[4];
      for (int part = 0; part < 4; part++) begin
        v[part] = vector_of(
            4 * (int'($urandom_range(
                0, 2 * RANGE_X - 2
            )) - RANGE_X + 1) + int'($urandom_range(
                1, 3
            )),
            4 * (int'($urandom_range(
                0, 2 * RANGE_Y - 2
            )) - RANGE_Y + 1) + int'($urandom_range(
                1, 3))
        );
      end
      run_mb(random_mb(width_mbs), random_mb(height_mbs), make_decision(
             MB_P_8X8, v[0], v[1], v[2], v[3]));
    end
  endtask

  task automatic set_timing(input timing_e timing, input int stall, input int low, input int high,
                            input int ready);
    timing_class  = timing;
    stall_percent = stall;
    latency_min   = low;
    latency_max   = high;
    ready_percent = ready;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    failures       = 0;
    worst_cycles   = '{0, 0, 0};
    mb_count       = 0;
    taken_count    = 0;
    enabled_cycles = 0;
    reads_total    = 0;
    expect_rows    = 1'b0;
    set_timing(TIMING_NOMINAL, 0, PORT_LATENCY, PORT_LATENCY, 100);

    rst_n                       = 1'b0;
    frame_bus.cfg               = '0;
    frame_bus.frame_start       = 1'b0;
    frame_bus.frame_active      = 1'b0;
    frame_bus.abort             = 1'b0;
    stage_bus.start             = 1'b0;
    stage_bus.mb                = '0;
    stage_bus.slot              = 1'b0;
    decision_bus.valid          = 1'b0;
    decision_bus.decision       = '0;
    decision_bus.length_valid   = 1'b0;
    decision_bus.length_bits    = '0;
    decision_bus.skip_sad_valid = 1'b0;
    decision_bus.skip_sad_luma  = '0;
    decision_bus.skip_sad_cb    = '0;
    decision_bus.skip_sad_cr    = '0;
    decision_bus.redecide_valid = 1'b0;
    decision_bus.redecision     = '0;
    pred_bus.ready              = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    frame_bus.frame_active <= 1'b1;
    repeat (4) @(posedge clk);

    if (u_dut.clock_enable) begin
      $display("FAIL mc clock enabled while idle after reset");
      failures++;
    end

    // Phases of every partition type, nominal port timing
    new_picture(1, 11, 9, 0);
    sweep_phases(MB_P_16X16, 1, 64);
    sweep_phases(MB_P_SKIP, 1, 64);
    sweep_phases(MB_P_16X8, 2, 32);
    sweep_phases(MB_P_8X16, 2, 32);
    sweep_phases(MB_P_8X8, 4, 16);

    // Clipping of the half samples
    new_picture(2, 5, 4, 1);
    sweep_phases(MB_P_8X8, 4, 16);
    sweep_phases(MB_P_16X16, 1, 16);

    // Worst case without stalls
    new_picture(3, 22, 18, 2);
    worst_case(40);

    // Far off every edge, several picture sizes
    new_picture(4, 1, 1, 0);
    far_edges();
    new_picture(5, 3, 2, 1);
    far_edges();
    new_picture(6, 120, 68, 0);
    far_edges();

    // Random decisions with window stalls, latency and back-pressure
    new_picture(7, 22, 18, 0);
    set_timing(TIMING_STRESS, 30, 1, 20, 100);
    random_mbs(100);
    set_timing(TIMING_STRESS, 10, 3, 9, 50);
    random_mbs(100);
    set_timing(TIMING_STRESS, 60, 1, 30, 20);
    random_mbs(60);
    worst_case(20);
    new_picture(8, 9, 7, 2);
    set_timing(TIMING_STRESS, 20, 2, 12, 70);
    far_edges();
    sweep_phases(MB_P_8X8, 4, 16);

    // Abort at random points, each followed by clean macroblocks
    new_picture(9, 11, 9, 0);
    for (int k = 0; k < 24; k++) begin
      test_decision_t test;
      logic           allow_intra;
      mb_type_e       kind;
      int             delay;
      allow_intra = (k % 4 == 3);
      delay = int'($urandom_range(0, (k % 4 == 1) ? 6 : 110));
      kind = random_type(allow_intra);
      test =
          make_decision(kind, random_vector(), random_vector(), random_vector(), random_vector());
      set_timing(TIMING_STRESS, (k % 3) * 20, 1, 1 + (k % 4) * 6, 100 - (k % 2) * 50);
      run_abort(random_mb(width_mbs), random_mb(height_mbs), test, delay);
      random_mbs(2);
    end

    // Nominal timing again after the stress, then a few stall cycles per read
    set_timing(TIMING_NOMINAL, 0, PORT_LATENCY, PORT_LATENCY, 100);
    worst_case(20);
    set_timing(TIMING_SLOW, 10, PORT_LATENCY, PORT_LATENCY + 3, 100);
    worst_case(40);

    repeat (5) @(posedge clk);
    if (u_dut.clock_enable) begin
      $display("FAIL mc clock enabled while idle");
      failures++;
    end
    if (worst_cycles[TIMING_NOMINAL] > WORST_LIMIT ||
        worst_cycles[TIMING_SLOW] > WORST_LIMIT_SLOW) begin
      $display("FAIL mc worst case %0d and %0d cycles over %0d and %0d",
               worst_cycles[TIMING_NOMINAL], worst_cycles[TIMING_SLOW], WORST_LIMIT,
               WORST_LIMIT_SLOW);
      failures++;
    end

    $display("mc: %0d macroblocks, %0d window reads, clock enabled %0d of %0d cycles", mb_count,
             reads_total, enabled_cycles, cycle);
    $display("mc: worst decision to done %0d cycles nominal, %0d with few stalls, %0d stressed",
             worst_cycles[TIMING_NOMINAL], worst_cycles[TIMING_SLOW], worst_cycles[TIMING_STRESS]);
    $display("mc: aborts while sending rows %0d, with reads in flight %0d, before them %0d",
             aborts_sending, aborts_reading, aborts_waiting);
    if (failures == 0) begin
      $display("PASS pav_mc_tb");
      $finish;
    end else begin
      $display("FAIL pav_mc_tb %0d mismatches", failures);
      $fatal(1);
    end
  end

endmodule
