// -----------------------------------------------------------------------------
// pav_wcache_tb.sv
// Search window cache testbench with pipeline driver
// -----------------------------------------------------------------------------

module pav_wcache_tb;
  import pav_pkg::*;
  import pav_axi_mem_pkg::*;
  import pav_wcache_tb_pkg::*;
  import pav_win_profile_pkg::*;

  parameter int SEARCH_RANGE_X = 64;
  parameter int DATA_W = 128;

  localparam int REACH_IME = SEARCH_RANGE_X / 16;
  localparam int REACH_MC = SEARCH_RANGE_X / 16 + 1;
  localparam int WIN_PORTS = 3;
  localparam int PORT_MC = 0;
  localparam int PORT_FME = 1;
  localparam int PORT_IME = 2;
  localparam int SRC_PORTS = 4;
  localparam int CYCLE_LIMIT = 4_000_000;
  localparam int STALL_LIMIT = 40_000;
  localparam int MEM = 0;

  // ---------------------------------------------------------------------------
  // Clock, reset and interfaces
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic drop = 1'b0;
  always #5 clk = ~clk;

  pav_frame_if frame_if ();
  pav_progress_if progress_if ();
  pav_stage_if stage_if ();
  pav_axi_rd_if #(.DATA_W(DATA_W)) rd_win_luma ();
  pav_axi_rd_if #(.DATA_W(DATA_W)) rd_win_chroma ();
  pav_axi_rd_if #(.DATA_W(DATA_W)) rd_src_luma ();
  pav_axi_rd_if #(.DATA_W(DATA_W)) rd_src_chroma ();
  pav_win_rd_if win_if[WIN_PORTS] ();
  pav_dec_rd_if dec_if ();
  pav_src_rd_if src_if[SRC_PORTS] ();

  pav_wcache #(
      .MAX_WIDTH     (1920),
      .SEARCH_RANGE_X(SEARCH_RANGE_X),
      .DATA_W        (DATA_W)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame        (frame_if.unit),
      .progress     (progress_if.unit),
      .stage        (stage_if.unit),
      .rd_win_luma  (rd_win_luma.client),
      .rd_win_chroma(rd_win_chroma.client),
      .rd_src_luma  (rd_src_luma.client),
      .rd_src_chroma(rd_src_chroma.client),
      .win_ime      (win_if[PORT_IME].cache),
      .win_fme      (win_if[PORT_FME].cache),
      .win_mc       (win_if[PORT_MC].cache),
      .dec_ime      (dec_if.cache),
      .src_ime      (src_if[0].buffer),
      .src_fme      (src_if[1].buffer),
      .src_intra    (src_if[2].buffer),
      .src_tq       (src_if[3].buffer)
  );

  // ---------------------------------------------------------------------------
  // Read arbiter and memory
  // ---------------------------------------------------------------------------

  logic [       3:0] arid;
  logic [      31:0] araddr;
  logic [       7:0] arlen;
  logic [       2:0] arsize;
  logic [       1:0] arburst;
  logic              arlock;
  logic [       3:0] arcache;
  logic [       2:0] arprot;
  logic              arvalid;
  logic              arready;
  logic [       3:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [       1:0] rresp;
  logic              rlast;
  logic              rvalid;
  logic              rready;
  logic              awready;
  logic              wready;
  logic [       3:0] bid;
  logic [       1:0] bresp;
  logic              bvalid;

  pav_wcache_tb_arb #(
      .DATA_W(DATA_W)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .drop       (drop),
      .client0    (rd_win_luma.engine),
      .client1    (rd_win_chroma.engine),
      .client2    (rd_src_luma.engine),
      .client3    (rd_src_chroma.engine),
      .arid       (arid),
      .araddr     (araddr),
      .arlen      (arlen),
      .arsize     (arsize),
      .arburst    (arburst),
      .arlock     (arlock),
      .arcache    (arcache),
      .arprot     (arprot),
      .arvalid_out(arvalid),
      .arready    (arready),
      .rid        (rid),
      .rdata      (rdata),
      .rresp      (rresp),
      .rlast      (rlast),
      .rvalid     (rvalid),
      .rready     (rready)
  );

  pav_axi_mem_bfm #(
      .DATA_WIDTH(DATA_W),
      .INSTANCE  (MEM)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   ('0),
      .awaddr ('0),
      .awlen  ('0),
      .awsize (3'($clog2(DATA_W / 8))),
      .awburst(2'b01),
      .awlock (1'b0),
      .awcache(4'b0011),
      .awprot (3'b000),
      .awvalid(1'b0),
      .awready(awready),
      .wdata  ('0),
      .wstrb  ('0),
      .wlast  (1'b0),
      .wvalid (1'b0),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (rst_n),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arlock (arlock),
      .arcache(arcache),
      .arprot (arprot),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  // ---------------------------------------------------------------------------
  // Pipeline state driven by the testbench
  // ---------------------------------------------------------------------------

  pav_wcache_picture pic;
  int                fetched;
  int                s1_done;
  int                s2_done;
  int                s3_done;
  int                total_mbs;
  int                errors;
  int                checks;
  longint            cycle;
  bit                inter;
  bit                quick;
  int                s3_delay;
  bit                lower_rows_first;
  bit                stop_by_reset;
  bit                full_rate;

  assign progress_if.fetched = (MB_INDEX_W + 1)'(fetched);
  assign progress_if.s1_done = (MB_INDEX_W + 1)'(s1_done);
  assign progress_if.s2_done = (MB_INDEX_W + 1)'(s2_done);
  assign progress_if.s3_done = (MB_INDEX_W + 1)'(s3_done);
  assign progress_if.s4_done = (MB_INDEX_W + 1)'(s3_done);

  // Nothing is offered or accepted while the unit is in reset
  always @(negedge clk) begin
    if (!rst_n && (rd_win_luma.ar_valid || rd_win_chroma.ar_valid || rd_src_luma.ar_valid ||
                   rd_src_chroma.ar_valid || stage_if.done || stage_if.busy ||
                   win_if[0].req_ready || win_if[1].req_ready || win_if[2].req_ready ||
                   win_if[0].resp_valid || win_if[1].resp_valid || win_if[2].resp_valid ||
                   dec_if.req_ready || dec_if.resp_valid ||
                   src_if[0].req_ready || src_if[1].req_ready || src_if[2].req_ready ||
                   src_if[3].req_ready || src_if[0].resp_valid || src_if[1].resp_valid ||
                   src_if[2].resp_valid || src_if[3].resp_valid)) begin
      errors++;
      $display("%0d: handshake signal active in reset", cycle);
    end
  end

  // Every read stays inside an allocated picture, so every response is OKAY
  always @(posedge clk) begin
    if (rst_n && rvalid && rready && rresp != 2'b00) begin
      errors++;
      $display("%0d: read response %0d for ID %0d", cycle, rresp, rid);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(CYCLE_LIMIT)) begin
      $display("FAIL pav_wcache_tb watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Response checking in request order
  // ---------------------------------------------------------------------------

  logic  [WIN_READ_W-1:0] win_expected[WIN_PORTS] [$];
  logic  [DEC_READ_W-1:0] dec_expected[        $];
  logic  [     ROW_W-1:0] src_expected[SRC_PORTS] [$];
  string                  src_tag     [SRC_PORTS] [$];

  function automatic logic [WIN_READ_W-1:0] expect_window(bit chroma, int x, int y);
    logic [WIN_READ_W-1:0] data;
    for (int i = 0; i < WIN_READ_BYTES; i++) begin
      data[i*8+:8] = chroma ? pic.reference_chroma(x + i, y) : pic.reference_luma(x + i, y);
    end
    return data;
  endfunction

  function automatic logic [DEC_READ_W-1:0] expect_decimated(int x, int y);
    logic [DEC_READ_W-1:0] data;
    for (int i = 0; i < DEC_READ_BYTES; i++) data[i*8+:8] = pic.reference_decimated(x + i, y);
    return data;
  endfunction

  int src_mb[SRC_PORTS];

  function automatic logic [ROW_W-1:0] expect_source(int port, int row);
    logic [ROW_W-1:0] data;
    int               mb;
    mb = src_mb[port];
    for (int i = 0; i < ROW_BYTES; i++) begin
      data[i*8+:8] = pic.source_sample(mb % pic.width_mbs, mb / pic.width_mbs, row, i);
    end
    return data;
  endfunction

  function automatic void compare(string port, logic [255:0] got, logic [255:0] want, int bytes);
    checks++;
    for (int i = 0; i < bytes; i++) begin
      if (got[i*8+:8] !== want[i*8+:8]) begin
        errors++;
        if (errors < 10) begin
          $display("%0d: %s byte %0d got %02x expected %02x", cycle, port, i, got[i*8+:8],
                   want[i*8+:8]);
        end
        return;
      end
    end
  endfunction

  for (genvar port = 0; port < WIN_PORTS; port++) begin : g_win_check
    always @(posedge clk) begin
      if (rst_n && !drop) begin
        if (win_if[port].req_valid && win_if[port].req_ready) begin
          win_expected[port].push_back(
              expect_window(
              win_if[port].req_chroma, int'(win_if[port].req_x), int'(win_if[port].req_y)));
        end
        if (win_if[port].resp_valid) begin
          if (win_expected[port].size() == 0) begin
            errors++;
            $display("%0d: window port %0d response without request", cycle, port);
          end else begin
            compare($sformatf("window port %0d", port), win_if[port].resp_data,
                    win_expected[port].pop_front(), WIN_READ_BYTES);
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !drop) begin
      if (dec_if.req_valid && dec_if.req_ready) begin
        dec_expected.push_back(expect_decimated(int'(dec_if.req_x), int'(dec_if.req_y)));
      end
      if (dec_if.resp_valid) begin
        if (dec_expected.size() == 0) begin
          errors++;
          $display("%0d: decimated port response without request", cycle);
        end else begin
          compare("decimated port", 256'(dec_if.resp_data), 256'(dec_expected.pop_front()),
                  DEC_READ_BYTES);
        end
      end
    end
  end

  for (genvar port = 0; port < SRC_PORTS; port++) begin : g_src_check
    always @(posedge clk) begin
      if (rst_n && !drop) begin
        if (src_if[port].req_valid && src_if[port].req_ready) begin
          if (int'(src_if[port].req_slot) != src_mb[port] % 8) begin
            errors++;
            $display("%0d: source port %0d slot %0d for macroblock %0d", cycle, port,
                     src_if[port].req_slot, src_mb[port]);
          end
          src_expected[port].push_back(expect_source(port, int'(src_if[port].req_row)));
          src_tag[port].push_back(
              $sformatf(
              "source port %0d macroblock %0d row %0d", port, src_mb[port], src_if[port].req_row));
        end
        if (src_if[port].resp_valid) begin
          if (src_expected[port].size() == 0) begin
            errors++;
            $display("%0d: source port %0d response without request", cycle, port);
          end else begin
            compare(src_tag[port].pop_front(), 256'(src_if[port].resp_data),
                    256'(src_expected[port].pop_front()), ROW_BYTES);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Coverage of edges and stalls
  // ---------------------------------------------------------------------------

  int edge_reads[4];
  int stall_cycles[4];
  int ring_full_cycles;
  int band_waits;

  initial begin
    foreach (edge_reads[i]) edge_reads[i] = 0;
    foreach (stall_cycles[i]) stall_cycles[i] = 0;
    ring_full_cycles = 0;
    band_waits       = 0;
  end

  for (genvar port = 0; port < WIN_PORTS; port++) begin : g_cover
    always @(posedge clk) begin
      if (win_if[port].req_valid && win_if[port].req_ready && pic != null) begin
        if (int'(win_if[port].req_x) < -16) edge_reads[0]++;
        if (int'(win_if[port].req_x) > pic.coded_width + 16) edge_reads[1]++;
        if (int'(win_if[port].req_y) < -16) edge_reads[2]++;
        if (int'(win_if[port].req_y) > pic.coded_height + 16) edge_reads[3]++;
      end
      if (u_dut.g_port[port].u_port.mapped_valid && !u_dut.g_port[port].u_port.map_q.ok) begin
        stall_cycles[port]++;
      end
      if (u_dut.g_port[port].u_port.mapped_valid &&
          !u_dut.g_port[port].u_port.mapped_place.placed &&
          !u_dut.g_port[port].u_port.mapped_place.next) begin
        band_waits++;
      end
    end
  end

  always @(posedge clk) begin
    if (u_dut.u_dec_port.mapped_valid && !u_dut.u_dec_port.map_q.ok) stall_cycles[3]++;
    if (u_dut.u_fill.run && !u_dut.u_fill.alloc_done &&
        u_dut.u_fill.resident == u_dut.u_fill.limit) begin
      ring_full_cycles++;
    end
  end

  // ---------------------------------------------------------------------------
  // Read latency and refusals
  // ---------------------------------------------------------------------------

  // Probes: MC, FME and IME window ports, decimated port, IME source port.
  // Latency counts the edges from the request handshake to the edge that
  // samples the response. A read is a fill wait when its port had a request
  // waiting for an unfilled slot or band between the two edges, and only the
  // other reads count towards the latency of the port itself.
  localparam int PROBES = 5;
  localparam int PROBE_DEC = 3;
  localparam int PROBE_SRC = 4;
  localparam int LATENCY_BINS = 256;

  bit     measure;
  longint probe_accepted [PROBES] [           $];
  int     probe_mark     [PROBES] [           $];
  int     fill_marks     [PROBES];
  int     latency_bins   [PROBES] [LATENCY_BINS];
  int     latency_reads  [PROBES];
  int     fill_wait_reads[PROBES];
  int     offered_cycles [PROBES];
  int     refused_cycles [PROBES];

  initial begin
    measure = 1'b0;
    foreach (fill_marks[probe]) begin
      fill_marks[probe]      = 0;
      latency_reads[probe]   = 0;
      fill_wait_reads[probe] = 0;
      offered_cycles[probe]  = 0;
      refused_cycles[probe]  = 0;
      foreach (latency_bins[probe][bin]) latency_bins[probe][bin] = 0;
    end
  end

  function automatic void probe_request(int probe, bit offered, bit ready);
    if (!measure || !offered) return;
    offered_cycles[probe]++;
    if (!ready) refused_cycles[probe]++;
    if (ready) begin
      probe_accepted[probe].push_back(cycle);
      probe_mark[probe].push_back(fill_marks[probe]);
    end
  endfunction

  function automatic void probe_response(int probe, bit valid);
    int latency;
    if (!valid || probe_accepted[probe].size() == 0) return;
    latency = int'(cycle - probe_accepted[probe].pop_front());
    if (probe_mark[probe].pop_front() != fill_marks[probe]) begin
      fill_wait_reads[probe]++;
    end else begin
      latency_reads[probe]++;
      latency_bins[probe][(latency<LATENCY_BINS)?latency : LATENCY_BINS-1]++;
    end
  endfunction

  function automatic int latency_percentile(int probe, int percent);
    int seen;
    seen = 0;
    for (int bin = 0; bin < LATENCY_BINS; bin++) begin
      seen += latency_bins[probe][bin];
      if (100 * seen >= percent * latency_reads[probe]) return bin;
    end
    return LATENCY_BINS - 1;
  endfunction

  function automatic int latency_least(int probe);
    int least;
    least = 0;
    while (least < LATENCY_BINS - 1 && latency_bins[probe][least] == 0) least++;
    return least;
  endfunction

  function automatic void probe_report(string name, int probe);
    $display(
        "latency %s: %0d reads, %0d cycles least, %0d median, %0d at 90%%, %0d at 99%%, %0d most; %0d fill waits; refused %0d of %0d request cycles",
        name, latency_reads[probe], latency_least(probe), latency_percentile(probe, 50),
        latency_percentile(probe, 90), latency_percentile(probe, 99), latency_percentile(probe, 100
        ), fill_wait_reads[probe], refused_cycles[probe], offered_cycles[probe]);
  endfunction

  // The integer search testbench draws its port latencies from the profile,
  // so a port that is slower than the profile fails here
  function automatic void check_profile(string name, int probe, int port);
    int percentile[4];
    percentile[0] = latency_least(probe);
    percentile[1] = latency_percentile(probe, 50);
    percentile[2] = latency_percentile(probe, 90);
    percentile[3] = latency_percentile(probe, 99);
    for (int k = 0; k < 4; k++) begin
      if (percentile[k] > PROFILE_LATENCY[port][k]) begin
        errors++;
        $display("%s latency %0d over the profile of %0d cycles", name, percentile[k],
                 PROFILE_LATENCY[port][k]);
      end
    end
    if (100 * refused_cycles[probe] > PROFILE_REFUSED[port] * offered_cycles[probe]) begin
      errors++;
      $display("%s refused %0d of %0d request cycles, over the profile of %0d%%", name,
               refused_cycles[probe], offered_cycles[probe], PROFILE_REFUSED[port]);
    end
  endfunction

  for (genvar port = 0; port < WIN_PORTS; port++) begin : g_probe
    always @(posedge clk) begin
      if (rst_n) begin
        if (u_dut.g_port[port].u_port.mapped_valid && !u_dut.g_port[port].u_port.map_q.ok) begin
          fill_marks[port]++;
        end
        probe_response(port, win_if[port].resp_valid);
        probe_request(port, win_if[port].req_valid, win_if[port].req_ready);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_dec_port.mapped_valid && !u_dut.u_dec_port.map_q.ok) fill_marks[PROBE_DEC]++;
      probe_response(PROBE_DEC, dec_if.resp_valid);
      probe_request(PROBE_DEC, dec_if.req_valid, dec_if.req_ready);
      probe_response(PROBE_SRC, src_if[0].resp_valid);
      probe_request(PROBE_SRC, src_if[0].req_valid, src_if[0].req_ready);
    end
  end

  // ---------------------------------------------------------------------------
  // Readers
  // ---------------------------------------------------------------------------

  logic                      win_req_valid [WIN_PORTS];
  logic                      win_req_chroma[WIN_PORTS];
  logic [   WIN_COORD_W-1:0] win_req_x     [WIN_PORTS];
  logic [   WIN_COORD_W-1:0] win_req_y     [WIN_PORTS];
  logic                      win_req_ready [WIN_PORTS];
  logic                      dec_req_valid;
  logic [   WIN_COORD_W-1:0] dec_req_x;
  logic [   WIN_COORD_W-1:0] dec_req_y;
  logic                      src_req_valid [SRC_PORTS];
  logic [    SRC_SLOT_W-1:0] src_req_slot  [SRC_PORTS];
  logic [MB_ROW_INDEX_W-1:0] src_req_row   [SRC_PORTS];
  logic                      src_req_ready [SRC_PORTS];

  for (genvar port = 0; port < WIN_PORTS; port++) begin : g_win_drive
    assign win_if[port].req_valid  = win_req_valid[port];
    assign win_if[port].req_chroma = win_req_chroma[port];
    assign win_if[port].req_x      = win_req_x[port];
    assign win_if[port].req_y      = win_req_y[port];
    assign win_req_ready[port]     = win_if[port].req_ready;
  end

  // Driven through variables like the window ports, so that back-to-back
  // reads keep the request valid between them
  assign dec_if.req_valid = dec_req_valid;
  assign dec_if.req_x     = dec_req_x;
  assign dec_if.req_y     = dec_req_y;

  for (genvar port = 0; port < SRC_PORTS; port++) begin : g_src_drive
    assign src_if[port].req_valid = src_req_valid[port];
    assign src_if[port].req_slot  = src_req_slot[port];
    assign src_if[port].req_row   = src_req_row[port];
    assign src_req_ready[port]    = src_if[port].req_ready;
  end

  initial begin
    for (int port = 0; port < WIN_PORTS; port++) win_req_valid[port] = 1'b0;
    for (int port = 0; port < SRC_PORTS; port++) src_req_valid[port] = 1'b0;
    dec_req_valid = 1'b0;
  end

  task automatic idle_gap();
    if (!full_rate && $urandom_range(3) == 0) repeat ($urandom_range(3)) @(posedge clk);
  endtask

  // Reads per macroblock of each reader at full rate: IME skip check and three
  // refinement windows, coarse rows by segments, FME rows of the nine
  // partitions, MC rows of four 8x8 partitions
  localparam int FULL_IME_READS = 16 + 3 * 24;
  localparam int FULL_DEC_READS = (SEARCH_RANGE_X == 64) ? 20 * 3 : 20 * 2;
  localparam int FULL_FME_READS = 16 + 2 * 8 + 2 * 16 + 4 * 8;
  localparam int FULL_MC_LUMA_READS = 4 * 13;
  localparam int FULL_MC_CHROMA_READS = 4 * 5;

  // The monitor queues a request at its handshake edge, so look one edge later
  task automatic wait_empty(int port);
    @(posedge clk);
    while (win_expected[port].size() != 0) @(posedge clk);
  endtask

  task automatic win_read(int port, bit chroma, int x, int y);
    win_req_valid[port]  <= 1'b1;
    win_req_chroma[port] <= chroma;
    win_req_x[port]      <= WIN_COORD_W'(x);
    win_req_y[port]      <= WIN_COORD_W'(y);
    forever begin
      @(posedge clk);
      if (win_req_ready[port]) break;
    end
    win_req_valid[port] <= 1'b0;
  endtask

  // The request stays valid after its handshake, and the caller drops it
  // before any gap. Dropping it here was seen to lose the next request of a
  // back-to-back pair in the simulator.
  task automatic dec_read(int x, int y);
    dec_req_valid <= 1'b1;
    dec_req_x     <= WIN_COORD_W'(x);
    dec_req_y     <= WIN_COORD_W'(y);
    forever begin
      @(posedge clk);
      if (dec_if.req_ready) break;
    end
  endtask

  task automatic src_read(int port, int mb, int row);
    src_req_valid[port] <= 1'b1;
    src_req_slot[port]  <= SRC_SLOT_W'(mb % 8);
    src_req_row[port]   <= MB_ROW_INDEX_W'(row);
    forever begin
      @(posedge clk);
      if (src_req_ready[port]) break;
    end
    src_req_valid[port] <= 1'b0;
  endtask

  // Start of a read inside the reach, far past an edge where the reach
  // crosses it
  function automatic int pick(int low, int high, int limit_low, int limit_high);
    int value;
    value = low + int'($urandom_range(high - low));
    if (low <= limit_low && $urandom_range(3) == 0) value = low - int'($urandom_range(3000));
    if (high >= limit_high && $urandom_range(3) == 0) value = high + int'($urandom_range(3000));
    return value;
  endfunction

  task automatic window_reads(int port, int mb, int reach, int luma_reads, int chroma_reads);
    int column;
    int row;
    int x;
    int y;
    column = mb % pic.width_mbs;
    row    = mb / pic.width_mbs;
    for (int i = 0; i < luma_reads + chroma_reads; i++) begin
      bit chroma;
      chroma = (i >= luma_reads);
      x = pick(
          16 * (column - reach),
          16 * (column + reach + 1) - WIN_READ_BYTES,
          0,
          pic.coded_width - WIN_READ_BYTES
      );
      if (chroma) begin
        y = pick(8 * row - 18, 8 * row + 25, 0, pic.coded_height / 2 - 1);
      end else begin
        y = pick(16 * row - 36, 16 * row + 51, 0, pic.coded_height - 1);
      end
      win_read(port, chroma, x, y);
      idle_gap();
    end
    wait_empty(port);
  endtask

  task automatic decimated_reads(int mb, int count);
    int column;
    int row;
    column = mb % pic.width_mbs;
    row    = mb / pic.width_mbs;
    for (int i = 0; i < count; i++) begin
      dec_read(pick(
               4 * (column - REACH_IME),
               4 * (column + REACH_IME + 1) - DEC_READ_BYTES,
               0,
               pic.coded_width / 4 - DEC_READ_BYTES
               ), pick(4 * row - 9, 4 * row + 12, 0, pic.coded_height / 4 - 1));
      if (!full_rate && $urandom_range(3) == 0) begin
        dec_req_valid <= 1'b0;
        repeat (1 + $urandom_range(2)) @(posedge clk);
      end
    end
    dec_req_valid <= 1'b0;
    @(posedge clk);
    while (dec_expected.size() != 0) @(posedge clk);
  endtask

  task automatic source_reads(int port, int mb, int count);
    src_mb[port] = mb;
    for (int i = 0; i < count; i++) begin
      src_read(port, mb, $urandom_range(MB_ROWS - 1));
      idle_gap();
    end
    @(posedge clk);
    while (src_expected[port].size() != 0) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Pipeline stages
  // ---------------------------------------------------------------------------

  task automatic fetch_stage();
    for (int mb = 0; mb < total_mbs; mb++) begin
      stage_if.start    <= 1'b1;
      stage_if.mb       <= '0;
      stage_if.mb.index <= MB_INDEX_W'(mb);
      stage_if.slot     <= mb[0];
      @(posedge clk);
      stage_if.start <= 1'b0;
      forever begin
        @(posedge clk);
        if (stage_if.done) break;
      end
      fetched <= mb + 1;
    end
  endtask

  function automatic bit top_right_done(int mb);
    int column;
    int row;
    column = mb % pic.width_mbs;
    row    = mb / pic.width_mbs;
    if (row == 0) return 1'b1;
    return s3_done > (row - 1) * pic.width_mbs +
                     ((column + 2 < pic.width_mbs) ? column + 2 : pic.width_mbs - 1);
  endfunction

  task automatic stage_s1();
    for (int mb = 0; mb < total_mbs; mb++) begin
      while (!(fetched > mb && s2_done >= mb - 1 && top_right_done(mb))) @(posedge clk);
      // At a row start, read rows below the band of the row above from a
      // column whose group of the row above may still be in the ring
      if (inter && lower_rows_first && mb % pic.width_mbs == 0 && mb >= pic.width_mbs) begin
        win_read(PORT_IME, 1'b0, 2 * MB_SIZE, (mb / pic.width_mbs) * MB_SIZE + 44);
        wait_empty(PORT_IME);
      end
      fork
        if (inter)
          window_reads(PORT_IME, mb, REACH_IME, full_rate ? FULL_IME_READS : quick ? 1 : 6, 0);
        if (inter) decimated_reads(mb, full_rate ? FULL_DEC_READS : quick ? 1 : 4);
        source_reads(0, mb, full_rate ? MB_SIZE : quick ? 1 : 4);
      join
      idle_gap();
      s1_done <= mb + 1;
      @(posedge clk);
    end
  endtask

  task automatic stage_s2();
    for (int mb = 0; mb < total_mbs; mb++) begin
      while (!(s1_done > mb && s3_done >= mb - 1)) @(posedge clk);
      fork
        if (inter)
          window_reads(PORT_FME, mb, REACH_MC, full_rate ? FULL_FME_READS : quick ? 1 : 4, 0);
        source_reads(1, mb, full_rate ? MB_SIZE : quick ? 0 : 2);
        source_reads(2, mb, full_rate ? MB_SIZE : quick ? 0 : 2);
      join
      idle_gap();
      s2_done <= mb + 1;
      @(posedge clk);
    end
  endtask

  task automatic stage_s3();
    for (int mb = 0; mb < total_mbs; mb++) begin
      while (!(s2_done > mb)) @(posedge clk);
      fork
        if (inter) begin
          window_reads(PORT_MC, mb, REACH_MC, full_rate ? FULL_MC_LUMA_READS : quick ? 1 : 3,
                       full_rate ? FULL_MC_CHROMA_READS : quick ? 1 : 3);
        end
        source_reads(3, mb, full_rate ? MB_SIZE : quick ? 1 : 3);
      join
      idle_gap();
      if (s3_delay > 0) repeat (s3_delay + $urandom_range(s3_delay)) @(posedge clk);
      s3_done <= mb + 1;
      @(posedge clk);
    end
  endtask

  // No progress for too long is a deadlock
  task automatic stall_watch();
    int last;
    int still;
    last  = -1;
    still = 0;
    forever begin
      @(posedge clk);
      if (s3_done + s2_done + s1_done + fetched != last) begin
        last  = s3_done + s2_done + s1_done + fetched;
        still = 0;
      end else if (++still > STALL_LIMIT) begin
        $display("FAIL pav_wcache_tb stalled: fetched %0d s1 %0d s2 %0d s3 %0d of %0d", fetched,
                 s1_done, s2_done, s3_done, total_mbs);
        $display(
            "ring: tail row %0d group %0d slot group %0d, groups %0d to %0d, luma issued %0d, chroma issued %0d, luma filled %b, chroma filled %b, release pending %b, hold %b",
            u_dut.tail.row, u_dut.tail.group, u_dut.tail.slot_group, u_dut.tail_count,
            u_dut.alloc_count, u_dut.win_luma_issue_count, u_dut.win_chroma_issue_count,
            u_dut.luma_filled, u_dut.chroma_filled, u_dut.u_fill.release_pending, u_dut.read_hold);
        $display(
            "ports: request %b grant %b need %p, expected %0d %0d %0d, FME mapped %b ok %b y_band %0d col %0d last %0d, clamped %b, tail line %0d",
            u_dut.port_request, u_dut.port_grant, u_dut.port_need, win_expected[0].size(),
            win_expected[1].size(), win_expected[2].size(), u_dut.g_port[1].u_port.mapped_valid,
            u_dut.g_port[1].u_port.map_q.ok, u_dut.g_port[1].u_port.mapped.y_band,
            u_dut.g_port[1].u_port.mapped.col_first, u_dut.g_port[1].u_port.mapped.col_last,
            u_dut.g_port[1].u_port.clamped_valid, u_dut.tail_line);
        $fatal(1);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------

  int frame_number;

  function automatic bit memory_idle();
    return pav_axi_mem_idle(MEM) != 0;
  endfunction

  task automatic load_picture(int width, int height);
    longint base;
    base = 64'h1000_0000 * longint'(frame_number) + 64'h1000_0000;
    pic  = new(width, height, base);
    pic.randomize_content();
    void'(pav_axi_mem_allocate(
        MEM,
        $sformatf(
            "src_luma%0d", frame_number
        ),
        pic.src_luma_base,
        longint'(pic.src_luma.size())
    ));
    void'(pav_axi_mem_allocate(
        MEM,
        $sformatf(
            "src_chroma%0d", frame_number
        ),
        pic.src_chroma_base,
        longint'(pic.src_chroma.size())
    ));
    void'(pav_axi_mem_allocate(
        MEM,
        $sformatf(
            "ref_luma%0d", frame_number
        ),
        pic.ref_luma_base,
        longint'(pic.ref_luma.size())
    ));
    void'(pav_axi_mem_allocate(
        MEM,
        $sformatf(
            "ref_chroma%0d", frame_number
        ),
        pic.ref_chroma_base,
        longint'(pic.ref_chroma.size())
    ));
    foreach (pic.src_luma[i])
      pav_axi_mem_write8(MEM, pic.src_luma_base + longint'(i), int'(pic.src_luma[i]));
    foreach (pic.src_chroma[i]) begin
      pav_axi_mem_write8(MEM, pic.src_chroma_base + longint'(i), int'(pic.src_chroma[i]));
    end
    foreach (pic.ref_luma[i])
      pav_axi_mem_write8(MEM, pic.ref_luma_base + longint'(i), int'(pic.ref_luma[i]));
    foreach (pic.ref_chroma[i]) begin
      pav_axi_mem_write8(MEM, pic.ref_chroma_base + longint'(i), int'(pic.ref_chroma[i]));
    end
  endtask

  task automatic start_frame(bit is_inter);
    frame_if.cfg                    <= '0;
    frame_if.cfg.coding.width       <= PIC_DIM_W'(pic.width);
    frame_if.cfg.coding.height      <= PIC_DIM_W'(pic.height);
    frame_if.cfg.buffers.src_luma   <= ADDR_W'(pic.src_luma_base);
    frame_if.cfg.buffers.src_chroma <= ADDR_W'(pic.src_chroma_base);
    frame_if.cfg.buffers.src_stride <= STRIDE_W'(pic.src_stride);
    frame_if.cfg.buffers.ref_luma   <= ADDR_W'(pic.ref_luma_base);
    frame_if.cfg.buffers.ref_chroma <= ADDR_W'(pic.ref_chroma_base);
    frame_if.cfg.buffers.pic_stride <= STRIDE_W'(pic.pic_stride);
    frame_if.cfg.frame_type         <= is_inter ? FRAME_P : FRAME_IDR;
    frame_if.cfg.width_mbs          <= (MB_X_W + 1)'(pic.width_mbs);
    frame_if.cfg.height_mbs         <= (MB_Y_W + 1)'(pic.height_mbs);
    frame_if.frame_start            <= 1'b1;
    frame_if.frame_active           <= 1'b1;
    fetched                         <= 0;
    s1_done                         <= 0;
    s2_done                         <= 0;
    s3_done                         <= 0;
    @(posedge clk);
    frame_if.frame_start <= 1'b0;
    inter     = is_inter;
    total_mbs = pic.width_mbs * pic.height_mbs;
  endtask

  task automatic run_frame(string name, int width, int height, bit is_inter, int abort_at);
    longint start_cycle;
    longint window_bytes;
    longint window_bursts;
    int     frame_errors;
    longint interior_start;
    longint interior_end;

    frame_errors   = errors;
    interior_start = 0;
    interior_end   = 0;
    load_picture(width, height);
    pav_axi_mem_clear_stats(MEM);
    start_frame(is_inter);
    start_cycle = cycle;

    fork
      begin
        fork
          fetch_stage();
          stage_s1();
          stage_s2();
          stage_s3();
        join
      end
      begin
        stall_watch();
      end
      begin
        // Rows whose band lies wholly inside the picture
        while (s3_done < 3 * pic.width_mbs) @(posedge clk);
        interior_start = cycle;
        while (s3_done < 6 * pic.width_mbs) @(posedge clk);
        interior_end = cycle;
        wait (0);
      end
      begin
        if (abort_at >= 0) begin
          while (s3_done < abort_at) @(posedge clk);
        end else begin
          wait (0);
        end
      end
    join_any
    disable fork;

    if (abort_at >= 0 && stop_by_reset) begin
      // Reset in mid-frame, with the memory model reset alongside
      rst_n <= 1'b0;
      for (int port = 0; port < WIN_PORTS; port++) win_req_valid[port] <= 1'b0;
      for (int port = 0; port < SRC_PORTS; port++) src_req_valid[port] <= 1'b0;
      dec_req_valid  <= 1'b0;
      stage_if.start <= 1'b0;
      repeat (16) @(posedge clk);
      for (int port = 0; port < WIN_PORTS; port++) win_expected[port].delete();
      for (int port = 0; port < SRC_PORTS; port++) src_expected[port].delete();
      for (int port = 0; port < SRC_PORTS; port++) src_tag[port].delete();
      dec_expected.delete();
      rst_n <= 1'b1;
      repeat (2) @(posedge clk);
    end else if (abort_at >= 0) begin
      // Abort, drain the bursts already issued and drop their data
      frame_if.abort <= 1'b1;
      drop           <= 1'b1;
      for (int port = 0; port < WIN_PORTS; port++) win_req_valid[port] <= 1'b0;
      for (int port = 0; port < SRC_PORTS; port++) src_req_valid[port] <= 1'b0;
      dec_req_valid  <= 1'b0;
      stage_if.start <= 1'b0;
      @(posedge clk);
      frame_if.abort <= 1'b0;
      repeat (4) @(posedge clk);
      while (!memory_idle() || u_arb.outstanding != 0 || arvalid) begin
        @(posedge clk);
      end
      repeat (4) @(posedge clk);
      drop <= 1'b0;
      for (int port = 0; port < WIN_PORTS; port++) win_expected[port].delete();
      for (int port = 0; port < SRC_PORTS; port++) src_expected[port].delete();
      for (int port = 0; port < SRC_PORTS; port++) src_tag[port].delete();
      dec_expected.delete();
      @(posedge clk);
    end

    frame_if.frame_active <= 1'b0;
    window_bytes = pav_axi_mem_stat(MEM, "read_bytes", 0) + pav_axi_mem_stat(MEM, "read_bytes", 1);
    window_bursts = pav_axi_mem_stat(MEM, "read_bursts", 0) +
        pav_axi_mem_stat(MEM, "read_bursts", 1);
    $display(
        "frame %0d %s %0dx%0d %s: %0d macroblocks in %0d cycles, %0d checks, reference %0d bytes in %0d bursts (%0.1f bytes per macroblock)",
        frame_number, name, width, height, is_inter ? "P" : "I", total_mbs, cycle - start_cycle,
        checks, window_bytes, window_bursts, real'(window_bytes) / real'(total_mbs));
    if (pic.height_mbs >= 9 && interior_end > interior_start) begin
      $display("frame %0d rows 3 to 5: %0.1f cycles per macroblock", frame_number,
               real'(interior_end - interior_start) / real'(3 * pic.width_mbs));
    end
    if (abort_at < 0 && s3_done != total_mbs) begin
      errors++;
      $display("%s did not complete", name);
    end
    if (!is_inter && window_bursts != 0) begin
      errors++;
      $display("%s read the reference in an I picture", name);
    end
    if (errors != frame_errors) $display("%s: %0d errors", name, errors - frame_errors);

    // The unit gates its clock once its work is done
    if (abort_at < 0) begin
      repeat (20) @(posedge clk);
      if (u_dut.enable !== 1'b0) begin
        errors++;
        $display("%s: clock enable still high when idle", name);
      end
    end
    frame_number++;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  initial begin
    int seed;
    int wide;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    errors                = 0;
    checks                = 0;
    cycle                 = 0;
    frame_number          = 0;
    quick                 = 1'b0;
    full_rate             = 1'b0;
    s3_delay              = 0;
    frame_if.cfg          = '0;
    frame_if.frame_start  = 1'b0;
    frame_if.frame_active = 1'b0;
    frame_if.abort        = 1'b0;
    stage_if.start        = 1'b0;
    stage_if.mb           = '0;
    stage_if.slot         = 1'b0;
    fetched               = 0;
    s1_done               = 0;
    s2_done               = 0;
    s3_done               = 0;

    pav_axi_mem_set_seed(MEM, seed);
    pav_axi_mem_set_latency(MEM, 0, 60, 0, 0);
    pav_axi_mem_set_backpressure(MEM, 20, 0, 0, 20, 0);

    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Random latency and back-pressure, narrow and odd sizes
    run_frame("odd size", 200, 120, 1'b1, -1);
    run_frame("narrow", 48, 40, 1'b1, -1);
    run_frame("one macroblock", 16, 16, 1'b1, -1);
    run_frame("intra", 90, 34, 1'b0, -1);
    run_frame("aborted", 352, 96, 1'b1, 30);
    run_frame("after abort", 352, 96, 1'b1, -1);
    stop_by_reset = 1'b1;
    run_frame("reset", 352, 96, 1'b1, 40);
    stop_by_reset = 1'b0;
    run_frame("after reset", 200, 64, 1'b1, -1);
    run_frame("wide rows", 646, 50, 1'b1, -1);

    // Fast memory and a slow S3, so the ring waits for releases
    pav_axi_mem_set_latency(MEM, 0, 4, 0, 0);
    s3_delay = 60;
    run_frame("slow release", 400, 80, 1'b1, -1);
    lower_rows_first = 1'b1;
    run_frame("slow release narrow", 128, 160, 1'b1, -1);
    lower_rows_first = 1'b0;
    s3_delay = 0;

    // Every reader at full rate, for the read latency under bank contention
    full_rate = 1'b1;
    measure = 1'b1;
    run_frame("contention", 640, 144, 1'b1, -1);
    measure   = 1'b0;
    full_rate = 1'b0;
    probe_report("MC", PORT_MC);
    probe_report("FME", PORT_FME);
    probe_report("IME", PORT_IME);
    probe_report("decimated", PROBE_DEC);
    probe_report("IME source", PROBE_SRC);
    check_profile("IME", PORT_IME, PROFILE_WINDOW);
    check_profile("decimated", PROBE_DEC, PROFILE_DEC);
    check_profile("IME source", PROBE_SRC, PROFILE_SOURCE);

    // Fill rate at 60-cycle latency with light readers
    pav_axi_mem_set_latency(MEM, 60, 60, 0, 0);
    pav_axi_mem_set_backpressure(MEM, 0, 0, 0, 0, 0);
    quick = 1'b1;
    wide  = (DATA_W == 64) ? 1280 : 1920;
    run_frame("rate", wide, 144, 1'b1, -1);

    $display("window reads past the left %0d, right %0d, top %0d, bottom %0d edge", edge_reads[0],
             edge_reads[1], edge_reads[2], edge_reads[3]);
    $display("cycles stalled on unfilled slots: MC %0d, FME %0d, IME %0d, decimated %0d",
             stall_cycles[0], stall_cycles[1], stall_cycles[2], stall_cycles[3]);
    $display("cycles with the ring full and waiting for S3: %0d", ring_full_cycles);
    $display("cycles waiting for a column of the next row: %0d", band_waits);
    if (band_waits == 0 || ring_full_cycles == 0 || edge_reads[0] == 0 || edge_reads[1] == 0 || edge_reads[2] == 0 || edge_reads[3] == 0 ||
        stall_cycles[0] + stall_cycles[1] + stall_cycles[2] + stall_cycles[3] == 0) begin
      errors++;
      $display("edge reads or unfilled-slot stalls were not exercised");
    end
    if (errors == 0 && checks > 0) begin
      $display("PASS pav_wcache_tb");
      $finish;
    end else begin
      $display("FAIL pav_wcache_tb %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
  end

endmodule
