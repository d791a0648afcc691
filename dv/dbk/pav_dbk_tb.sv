// -----------------------------------------------------------------------------
// pav_dbk_tb.sv
// Self-checking testbench of the deblocking unit
// -----------------------------------------------------------------------------

module pav_dbk_tb;
  import pav_pkg::*;
  import pav_axi_mem_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  parameter int DATA_W = 128;
  parameter bit ENGINE = 1'b0;  // the AXI engine and memory model in place of the acceptor

  localparam int MAX_WIDTH = 160;
  localparam int MAX_MBS_X = 10;
  localparam int MAX_MBS_Y = 4;
  localparam int MAX_MBS = MAX_MBS_X * MAX_MBS_Y;
  localparam int LUMA_MAX = MAX_MBS * 256;
  localparam int CHROMA_MAX = MAX_MBS * 64;
  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int BUDGET = 300;
  localparam int MEM = 0;
  localparam int STATE_OUT_WAIT = 3;
  localparam int WATCHDOG = 400000;
  localparam int MERGE_BEATS = 8;
  localparam int RANDOM_CASES = 10;
  localparam logic [31:0] REC_BASE = 32'h1000_0000;

  import "DPI-C" function void dbk_ref_picture(
    input int width_mbs,
    input int height_mbs,
    inout byte unsigned luma[LUMA_MAX],
    inout byte unsigned cb[CHROMA_MAX],
    inout byte unsigned cr[CHROMA_MAX],
    input int flags[MAX_MBS],
    input int qp[MAX_MBS],
    input int nonzero[MAX_MBS],
    input int vectors[MAX_MBS*32],
    input int chroma_qp_offset,
    input int disable_idc,
    input int alpha_offset_div2,
    input int beta_offset_div2
  );

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG)) begin
      $display("FAIL pav_dbk_tb watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  pav_frame_if frame ();
  pav_stage_if stage ();
  pav_recon_if recon ();
  pav_verdict_if verdict ();
  pav_axi_wr_if #(.DATA_W(DATA_W)) wr ();

  pav_dbk #(
      .MAX_WIDTH(MAX_WIDTH),
      .DATA_W   (DATA_W)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame),
      .stage(stage),
      .recon  (recon),
      .verdict(verdict),
      .wr     (wr)
  );

  int errors;

  task automatic fail(input string message);
    errors++;
    $display("ERROR %s (cycle %0d)", message, cycle);
    if (errors > 20) begin
      $display("FAIL pav_dbk_tb too many errors");
      $fatal(1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Write acceptor standing in for the AXI engine
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [31:0] addr;
    int          beats;
  } burst_t;

  typedef struct {
    logic [DATA_W-1:0]   data;
    logic [DATA_W/8-1:0] strb;
    logic                last;
  } beat_t;

  burst_t       bursts          [$];
  beat_t        beats           [$];
  longint       responses       [$];
  byte unsigned memory          [int unsigned];
  int           write_count     [int unsigned];
  int           ready_percent;
  logic         frame_writes_ok;

  if (!ENGINE) begin : g_acceptor
    // Every testbench signal is driven and sampled at the falling edge, away
    // from the unit's gated clock edge. Readies are chosen first, then the
    // transfers of the coming rising edge are recorded.
    always @(negedge clk) begin
      if (!rst_n) begin
        bursts.delete();
        beats.delete();
        responses.delete();
        wr.aw_ready = 1'b0;
        wr.w_ready  = 1'b0;
        wr.b_valid  = 1'b0;
        wr.b_resp   = AXI_RESP_OKAY;
        wr.idle     = 1'b1;
      end else begin
        if (frame.abort) begin
          bursts.delete();
          beats.delete();
        end

        // Whole bursts go to memory
        while (bursts.size() > 0 && beats.size() >= bursts[0].beats) begin
          burst_t burst;
          burst = bursts.pop_front();
          for (int index = 0; index < burst.beats; index++) begin
            beat_t beat;
            beat = beats.pop_front();
            if (beat.strb != '1) fail("partial strobes");
            if (beat.last != (index == burst.beats - 1)) fail("w_last out of place");
            for (int lane = 0; lane < BEAT_BYTES; lane++) begin
              int unsigned address;
              address = burst.addr + index * BEAT_BYTES + lane;
              memory[address] = beat.data[lane*8+:8];
              if (write_count.exists(address)) write_count[address]++;
              else write_count[address] = 1;
            end
          end
          responses.push_back(cycle + longint'($urandom_range(30, 1)));
        end

        wr.b_valid = 1'b0;
        if (responses.size() > 0 && responses[0] <= cycle) begin
          void'(responses.pop_front());
          wr.b_valid = 1'b1;
        end
        wr.idle     = (bursts.size() == 0) && (beats.size() == 0) && (responses.size() == 0);
        wr.aw_ready = (bursts.size() < 4) && ($urandom_range(99) < ready_percent);
        wr.w_ready  = (beats.size() < MERGE_BEATS) && ($urandom_range(99) < ready_percent);

        if (wr.aw_valid && wr.aw_ready) begin
          burst_t burst;
          burst.addr  = wr.aw_addr;
          burst.beats = int'(wr.aw_len) + 1;
          if (burst.beats != 32 / BEAT_BYTES && burst.beats != 16 / BEAT_BYTES) begin
            fail($sformatf("burst of %0d beats", burst.beats));
          end
          if (burst.addr % 16 != 0) fail($sformatf("burst address %h not aligned", burst.addr));
          if ((burst.addr % 64) + burst.beats * BEAT_BYTES > 64) begin
            fail($sformatf("burst at %h crosses 64 bytes", burst.addr));
          end
          bursts.push_back(burst);
        end
        if (wr.w_valid && wr.w_ready) begin
          beat_t beat;
          beat.data = wr.w_data;
          beat.strb = wr.w_strb;
          beat.last = wr.w_last;
          beats.push_back(beat);
        end
      end
    end
  end else begin : g_engine
    logic [AXI_ID_W-1:0] m_axi_awid;
    logic [ADDR_W-1:0] m_axi_awaddr;
    logic [AXI_LEN_W-1:0] m_axi_awlen;
    logic [2:0] m_axi_awsize;
    logic [1:0] m_axi_awburst;
    logic m_axi_awlock;
    logic [3:0] m_axi_awcache;
    logic [2:0] m_axi_awprot;
    logic m_axi_awvalid;
    logic m_axi_awready;
    logic [DATA_W-1:0] m_axi_wdata;
    logic [DATA_W/8-1:0] m_axi_wstrb;
    logic m_axi_wlast;
    logic m_axi_wvalid;
    logic m_axi_wready;
    logic [AXI_ID_W-1:0] m_axi_bid;
    logic [1:0] m_axi_bresp;
    logic m_axi_bvalid;
    logic m_axi_bready;
    logic [AXI_ID_W-1:0] m_axi_arid;
    logic [ADDR_W-1:0] m_axi_araddr;
    logic [AXI_LEN_W-1:0] m_axi_arlen;
    logic [2:0] m_axi_arsize;
    logic [1:0] m_axi_arburst;
    logic m_axi_arlock;
    logic [3:0] m_axi_arcache;
    logic [2:0] m_axi_arprot;
    logic m_axi_arvalid;
    logic m_axi_arready;
    logic [AXI_ID_W-1:0] m_axi_rid;
    logic [DATA_W-1:0] m_axi_rdata;
    logic [1:0] m_axi_rresp;
    logic m_axi_rlast;
    logic m_axi_rvalid;
    logic m_axi_rready;

    pav_axi_rd_if #(.DATA_W(DATA_W)) rd_if[RD_CLIENTS] ();
    pav_axi_wr_if #(.DATA_W(DATA_W)) bitstream ();
    pav_err_if err ();

    // Only the reconstruction client is active
    for (genvar client = 0; client < RD_CLIENTS; client++) begin : g_idle_read
      assign rd_if[client].ar_valid = 1'b0;
      assign rd_if[client].ar_addr  = '0;
      assign rd_if[client].ar_len   = '0;
    end
    assign bitstream.aw_valid = 1'b0;
    assign bitstream.aw_addr  = '0;
    assign bitstream.aw_len   = '0;
    assign bitstream.w_valid  = 1'b0;
    assign bitstream.w_data   = '0;
    assign bitstream.w_strb   = '0;
    assign bitstream.w_last   = 1'b0;
    assign err.clear          = frame.frame_start;

    always @(negedge clk) begin
      if (rst_n && err.error) fail($sformatf("AXI error at %h", err.info.addr));
    end

    pav_axi #(
        .DATA_W(DATA_W)
    ) u_engine (
        .clk          (clk),
        .rst_n        (rst_n),
        .m_axi_awid   (m_axi_awid),
        .m_axi_awaddr (m_axi_awaddr),
        .m_axi_awlen  (m_axi_awlen),
        .m_axi_awsize (m_axi_awsize),
        .m_axi_awburst(m_axi_awburst),
        .m_axi_awlock (m_axi_awlock),
        .m_axi_awcache(m_axi_awcache),
        .m_axi_awprot (m_axi_awprot),
        .m_axi_awvalid(m_axi_awvalid),
        .m_axi_awready(m_axi_awready),
        .m_axi_wdata  (m_axi_wdata),
        .m_axi_wstrb  (m_axi_wstrb),
        .m_axi_wlast  (m_axi_wlast),
        .m_axi_wvalid (m_axi_wvalid),
        .m_axi_wready (m_axi_wready),
        .m_axi_bid    (m_axi_bid),
        .m_axi_bresp  (m_axi_bresp),
        .m_axi_bvalid (m_axi_bvalid),
        .m_axi_bready (m_axi_bready),
        .m_axi_arid   (m_axi_arid),
        .m_axi_araddr (m_axi_araddr),
        .m_axi_arlen  (m_axi_arlen),
        .m_axi_arsize (m_axi_arsize),
        .m_axi_arburst(m_axi_arburst),
        .m_axi_arlock (m_axi_arlock),
        .m_axi_arcache(m_axi_arcache),
        .m_axi_arprot (m_axi_arprot),
        .m_axi_arvalid(m_axi_arvalid),
        .m_axi_arready(m_axi_arready),
        .m_axi_rid    (m_axi_rid),
        .m_axi_rdata  (m_axi_rdata),
        .m_axi_rresp  (m_axi_rresp),
        .m_axi_rlast  (m_axi_rlast),
        .m_axi_rvalid (m_axi_rvalid),
        .m_axi_rready (m_axi_rready),
        .frame        (frame),
        .rd_win_luma  (rd_if[RD_WIN_LUMA]),
        .rd_win_chroma(rd_if[RD_WIN_CHROMA]),
        .rd_src_luma  (rd_if[RD_SRC_LUMA]),
        .rd_src_chroma(rd_if[RD_SRC_CHROMA]),
        .wr_recon     (wr),
        .wr_bitstream (bitstream),
        .err          (err)
    );

    pav_axi_mem_bfm #(
        .DATA_WIDTH(DATA_W),
        .ADDR_WIDTH(ADDR_W),
        .ID_WIDTH  (AXI_ID_W),
        .INSTANCE  (MEM)
    ) u_mem (
        .clk    (clk),
        .rst_n  (rst_n),
        .awid   (m_axi_awid),
        .awaddr (m_axi_awaddr),
        .awlen  (m_axi_awlen),
        .awsize (m_axi_awsize),
        .awburst(m_axi_awburst),
        .awlock (m_axi_awlock),
        .awcache(m_axi_awcache),
        .awprot (m_axi_awprot),
        .awvalid(m_axi_awvalid),
        .awready(m_axi_awready),
        .wdata  (m_axi_wdata),
        .wstrb  (m_axi_wstrb),
        .wlast  (m_axi_wlast),
        .wvalid (m_axi_wvalid),
        .wready (m_axi_wready),
        .bid    (m_axi_bid),
        .bresp  (m_axi_bresp),
        .bvalid (m_axi_bvalid),
        .bready (m_axi_bready),
        .arid   (m_axi_arid),
        .araddr (m_axi_araddr),
        .arlen  (m_axi_arlen),
        .arsize (m_axi_arsize),
        .arburst(m_axi_arburst),
        .arlock (m_axi_arlock),
        .arcache(m_axi_arcache),
        .arprot (m_axi_arprot),
        .arvalid(m_axi_arvalid),
        .arready(m_axi_arready),
        .rid    (m_axi_rid),
        .rdata  (m_axi_rdata),
        .rresp  (m_axi_rresp),
        .rlast  (m_axi_rlast),
        .rvalid (m_axi_rvalid),
        .rready (m_axi_rready)
    );
  end

  // ---------------------------------------------------------------------------
  // Picture and side information
  // ---------------------------------------------------------------------------
  typedef struct {
    int width_mbs;
    int height_mbs;
    int idc;
    int alpha;
    int beta;
    int chroma_offset;
    int qp_low;
    int qp_high;
    int pcm_percent;
    int intra_percent;
    int texture;
    int abort_mb;
  } case_t;

  byte unsigned        luma       [  LUMA_MAX];
  byte unsigned        cb         [CHROMA_MAX];
  byte unsigned        cr         [CHROMA_MAX];
  byte unsigned        luma_ref   [  LUMA_MAX];
  byte unsigned        cb_ref     [CHROMA_MAX];
  byte unsigned        cr_ref     [CHROMA_MAX];
  int                  mb_flags   [   MAX_MBS];
  // CABAC I_PCM check: the flagged entry carries the coded type, and the
  // verdict may turn it into I_PCM, which the reference sees as the final type
  bit                  mb_check   [   MAX_MBS];
  bit                  mb_verdict [   MAX_MBS];
  int                  mb_coded   [   MAX_MBS];
  int                  verdicts_pcm;
  int                  verdicts_normal;
  int                  mb_qp      [   MAX_MBS];
  int                  mb_nonzero [   MAX_MBS];
  int                  mb_vectors [MAX_MBS*32];
  logic         [15:0] stride;
  logic         [31:0] rec_luma;
  logic         [31:0] rec_chroma;

  function automatic int clip_sample(input int value);
    return value < 0 ? 0 : (value > 255 ? 255 : value);
  endfunction

  function automatic int signed_range(input int limit);
    return int'($urandom_range(2 * limit)) - limit;
  endfunction

  // Smooth blocks with small steps, so most edges pass the alpha and beta
  // tests; some macroblocks are noisy so that some lines are left alone
  task automatic make_picture(input case_t tc);
    int luma_width;
    int chroma_width;
    luma_width   = 16 * tc.width_mbs;
    chroma_width = 8 * tc.width_mbs;
    for (int mb = 0; mb < tc.width_mbs * tc.height_mbs; mb++) begin
      int mb_x;
      int mb_y;
      int base;
      int noise;
      int base_mv_x;
      int base_mv_y;
      mb_x  = mb % tc.width_mbs;
      mb_y  = mb / tc.width_mbs;
      base  = 40 + $urandom_range(170);
      noise = ($urandom_range(99) < tc.texture) ? 40 : 2;
      for (int block = 0; block < 16; block++) begin
        int block_base;
        block_base = base + signed_range(14);
        for (int row = 0; row < 4; row++) begin
          for (int col = 0; col < 4; col++) begin
            int x;
            int y;
            x = 16 * mb_x + 4 * (block % 4) + col;
            y = 16 * mb_y + 4 * (block / 4) + row;
            luma[y*luma_width+x] = byte'(clip_sample(block_base + signed_range(noise)));
          end
        end
      end
      for (int row = 0; row < 8; row++) begin
        for (int col = 0; col < 8; col++) begin
          int x;
          int y;
          x = 8 * mb_x + col;
          y = 8 * mb_y + row;
          cb[y*chroma_width+x] =
              byte'(clip_sample(base / 2 + 40 + 8 * (col / 4) + signed_range(noise)));
          cr[y*chroma_width+x] =
              byte'(clip_sample(base / 3 + 60 - 8 * (row / 4) + signed_range(noise)));
        end
      end

      // Side information
      mb_flags[mb] = 0;
      if ($urandom_range(99) < tc.pcm_percent) mb_flags[mb] = 3;
      else if ($urandom_range(99) < tc.intra_percent) mb_flags[mb] = 1;
      mb_coded[mb]   = mb_flags[mb];
      mb_check[mb]   = (mb_flags[mb] != 3) && ($urandom_range(99) < tc.pcm_percent);
      mb_verdict[mb] = mb_check[mb] && ($urandom_range(1) == 0);
      if (mb_verdict[mb]) mb_flags[mb] = 3;
      mb_qp[mb]      = tc.qp_low + $urandom_range(tc.qp_high - tc.qp_low);
      mb_nonzero[mb] = ($urandom_range(3) == 0) ? 0 : $urandom_range(32'hffff);
      base_mv_x      = signed_range(40);
      base_mv_y      = signed_range(40);
      for (int block = 0; block < 16; block++) begin
        int spread;
        spread = ($urandom_range(2) == 0) ? 0 : 5;
        mb_vectors[(mb*16+block)*2] = base_mv_x + signed_range(spread);
        mb_vectors[(mb*16+block)*2+1] = base_mv_y + signed_range(spread);
      end
      // Extreme vectors now and then
      if ($urandom_range(9) == 0) begin
        mb_vectors[mb*32] = ($urandom_range(1) == 0) ? 2047 : -2048;
      end
    end
    luma_ref = luma;
    cb_ref   = cb;
    cr_ref   = cr;
    dbk_ref_picture(tc.width_mbs, tc.height_mbs, luma_ref, cb_ref, cr_ref, mb_flags, mb_qp,
                    mb_nonzero, mb_vectors, tc.chroma_offset, tc.idc, tc.alpha, tc.beta);
  endtask

  // ---------------------------------------------------------------------------
  // Stage and hand-off drivers
  // ---------------------------------------------------------------------------
  int     done_count;
  int     entries_written;
  bit     aborting;
  longint start_cycle;
  int     worst_cycles;
  int     worst_last_cycles;
  int     frame_worst;
  int     worst_full_rate;
  int     worst_own;
  int     wait_cycles;
  int     frame_last_mb;

  task automatic write_entry(input case_t tc, input int mb);
    int mb_x;
    int mb_y;
    int luma_width;
    int chroma_width;
    dbk_info_t info;
    mb_x         = mb % tc.width_mbs;
    mb_y         = mb / tc.width_mbs;
    luma_width   = 16 * tc.width_mbs;
    chroma_width = 8 * tc.width_mbs;
    for (int row = 0; row < MB_ROWS; row++) begin
      logic [ROW_W-1:0] data;
      while ($urandom_range(3) == 0) @(negedge clk);
      if (aborting) return;
      for (int col = 0; col < 16; col++) begin
        if (row < 16) begin
          data[col*8+:8] = luma[(16*mb_y+row)*luma_width+16*mb_x+col];
        end else if (col % 2 == 0) begin
          data[col*8+:8] = cb[(8*mb_y+row-16)*chroma_width+8*mb_x+col/2];
        end else begin
          data[col*8+:8] = cr[(8*mb_y+row-16)*chroma_width+8*mb_x+col/2];
        end
      end
      recon.row_valid = 1'b1;
      recon.slot      = mb[0];
      recon.row       = MB_ROW_INDEX_W'(row);
      recon.data      = data;
      @(negedge clk);
      recon.row_valid = 1'b0;
      recon.slot      = 1'bx;
      recon.row       = 'x;
      recon.data      = 'x;
    end
    info           = '0;
    info.pos.x     = MB_X_W'(mb_x);
    info.pos.y     = MB_Y_W'(mb_y);
    info.pos.index = MB_INDEX_W'(mb);
    info.intra     = mb_coded[mb][0];
    info.pcm       = mb_coded[mb][1];
    info.pcm_check = mb_check[mb];
    info.qp        = QP_W'(mb_qp[mb]);
    info.nonzero   = 16'(mb_nonzero[mb]);
    for (int block = 0; block < 16; block++) begin
      info.vectors[block].x = MV_W'(mb_vectors[(mb*16+block)*2]);
      info.vectors[block].y = MV_W'(mb_vectors[(mb*16+block)*2+1]);
    end
    recon.info_valid = 1'b1;
    recon.slot       = mb[0];
    recon.info       = info;
    @(negedge clk);
    recon.info_valid = 1'b0;
    recon.info       = 'x;

    // The verdict comes before deblocking may start the macroblock
    if (mb_check[mb] && !aborting) begin
      repeat ($urandom_range(6)) @(negedge clk);
      verdict.valid = 1'b1;
      verdict.index = MB_INDEX_W'(mb);
      verdict.pcm   = mb_verdict[mb];
      @(negedge clk);
      verdict.valid = 1'b0;
      if (mb_verdict[mb]) verdicts_pcm++;
      else verdicts_normal++;
    end
  endtask

  task automatic producer(input case_t tc);
    for (int mb = 0; mb < tc.width_mbs * tc.height_mbs; mb++) begin
      // Entry of mb is free once mb - 2 is done
      while (done_count < mb - 1 && !aborting) @(negedge clk);
      if (aborting) return;
      write_entry(tc, mb);
      if (aborting) return;
      entries_written = mb + 1;
    end
  endtask

  task automatic starter(input case_t tc);
    int count;
    count = tc.width_mbs * tc.height_mbs;
    for (int mb = 0; mb < count; mb++) begin
      mb_pos_t pos;
      while ((entries_written <= mb || done_count < mb) && !aborting) @(negedge clk);
      if (aborting) return;
      repeat ($urandom_range(2)) @(negedge clk);
      pos               = '0;
      pos.x             = MB_X_W'(mb % tc.width_mbs);
      pos.y             = MB_Y_W'(mb / tc.width_mbs);
      pos.index         = MB_INDEX_W'(mb);
      pos.first_in_row  = (mb % tc.width_mbs) == 0;
      pos.last_in_row   = (mb % tc.width_mbs) == tc.width_mbs - 1;
      pos.last_in_frame = mb == count - 1;
      stage.start       = 1'b1;
      stage.mb          = pos;
      stage.slot        = mb[0];
      start_cycle       = cycle + 1;
      @(negedge clk);
      stage.start = 1'b0;
      stage.mb    = 'x;
      stage.slot  = 1'bx;
      if (mb == tc.abort_mb) begin
        repeat ($urandom_range(250, 1)) @(negedge clk);
        frame.abort = 1'b1;
        aborting = 1'b1;
        @(negedge clk);
        frame.abort = 1'b0;
        return;
      end
      while (done_count <= mb) @(negedge clk);
    end
  endtask

  // Cycles per macroblock, and the part of them spent waiting for the
  // writer to drain the output buffer under back-pressure
  always @(negedge clk) begin
    if (stage.start) wait_cycles = 0;
    else if (int'(dut.state) == STATE_OUT_WAIT) wait_cycles++;
    if (!rst_n || frame.frame_start) begin
      done_count = 0;
    end else if (stage.done) begin
      int cycles;
      if (aborting) fail("done after abort");
      cycles = int'(cycle - start_cycle);
      if (done_count == frame_last_mb) begin
        if (cycles > worst_last_cycles) worst_last_cycles = cycles;
        if (!wr.idle) fail("last done before the writes are answered");
      end else begin
        if (ready_percent == 100 && cycles > worst_full_rate) worst_full_rate = cycles;
        if (cycles > worst_cycles) worst_cycles = cycles;
        if (cycles - wait_cycles > worst_own) worst_own = cycles - wait_cycles;
      end
      if (cycles > frame_worst) frame_worst = cycles;
      done_count++;
    end
  end

  // ---------------------------------------------------------------------------
  // Written picture
  // ---------------------------------------------------------------------------
  localparam int FILL = 'ha5;

  // Writes counted by the acceptor, or read back from the memory model
  task automatic check_sample(input int unsigned address, input byte unsigned expected,
                              input string plane, input int x, input int y, inout int mismatches);
    int count;
    int value;
    if (ENGINE) begin
      count = 1;
      value = pav_axi_mem_read8(MEM, longint'(address));
    end else begin
      count = write_count.exists(address) ? write_count[address] : 0;
      value = count > 0 ? int'(memory[address]) : -1;
      write_count.delete(address);
    end
    if (count != 1) begin
      if (mismatches++ < 5) fail($sformatf("%s (%0d,%0d) written %0d times", plane, x, y, count));
    end else if (value != int'(expected)) begin
      if (mismatches++ < 5) begin
        fail($sformatf("%s (%0d,%0d) %0d, model %0d", plane, x, y, value, expected));
      end
    end
  endtask

  // Nothing written beside the picture: left-over counts, or stride padding
  // that lost its fill value
  task automatic check_outside(input int luma_width, input int luma_rows, input int chroma_rows);
    longint luma_row;
    longint chroma_row;
    if (!ENGINE) begin
      if (write_count.size() != 0) begin
        fail($sformatf("%0d bytes written outside the picture", write_count.size()));
      end
      return;
    end
    for (int y = 0; y < luma_rows; y++) begin
      luma_row   = longint'(rec_luma) + longint'(y) * longint'(stride);
      chroma_row = longint'(rec_chroma) + longint'(y) * longint'(stride);
      for (int x = luma_width; x < int'(stride); x++) begin
        if (pav_axi_mem_read8(MEM, luma_row + longint'(x)) != FILL) begin
          fail($sformatf("luma padding (%0d,%0d) written", x, y));
          return;
        end
        if (y < chroma_rows && pav_axi_mem_read8(MEM, chroma_row + longint'(x)) != FILL) begin
          fail($sformatf("chroma padding (%0d,%0d) written", x, y));
          return;
        end
      end
    end
  endtask

  task automatic prepare_memory(input int number, input int rows);
    longint luma_size;
    longint chroma_size;
    string  luma_name;
    string  chroma_name;
    if (!ENGINE) begin
      memory.delete();
      write_count.delete();
      return;
    end
    luma_size   = longint'(stride) * longint'(rows);
    chroma_size = luma_size / 2;
    luma_name   = $sformatf("rec_luma_%0d", number);
    chroma_name = $sformatf("rec_chroma_%0d", number);
    void'(pav_axi_mem_allocate(MEM, luma_name, longint'(rec_luma), luma_size));
    void'(pav_axi_mem_allocate(MEM, chroma_name, longint'(rec_chroma), chroma_size));
    pav_axi_mem_fill(MEM, longint'(rec_luma), luma_size, FILL);
    pav_axi_mem_fill(MEM, longint'(rec_chroma), chroma_size, FILL);
    pav_axi_mem_set_latency(MEM, 0, 20, 0, 30);
    pav_axi_mem_set_backpressure(MEM, 0, 100 - ready_percent, 100 - ready_percent, 0, 20);
  endtask

  // ---------------------------------------------------------------------------
  // One frame
  // ---------------------------------------------------------------------------
  task automatic run_frame(input int number, input case_t tc);
    frame_cfg_t cfg;
    int         count;
    int         luma_width;
    int         chroma_width;
    int         mismatches;
    count        = tc.width_mbs * tc.height_mbs;
    luma_width   = 16 * tc.width_mbs;
    chroma_width = 8 * tc.width_mbs;
    stride       = 16'(64 * ((luma_width + 63) / 64 + $urandom_range(1)));
    rec_luma     = REC_BASE + 32'(number) * 32'h0002_0000;
    rec_chroma   = rec_luma + 32'h0001_0000;
    make_picture(tc);

    cfg                          = '0;
    cfg.coding.width             = PIC_DIM_W'(luma_width);
    cfg.coding.height            = PIC_DIM_W'(16 * tc.height_mbs);
    cfg.coding.deblock_idc       = 2'(tc.idc);
    cfg.coding.alpha_offset_div2 = DBK_OFFSET_W'(tc.alpha);
    cfg.coding.beta_offset_div2  = DBK_OFFSET_W'(tc.beta);
    cfg.coding.chroma_qp_offset  = CQP_OFFSET_W'(tc.chroma_offset);
    cfg.buffers.rec_luma         = rec_luma;
    cfg.buffers.rec_chroma       = rec_chroma;
    cfg.buffers.pic_stride       = stride;
    cfg.width_mbs                = (MB_X_W + 1)'(tc.width_mbs);
    cfg.height_mbs               = (MB_Y_W + 1)'(tc.height_mbs);

    entries_written              = 0;
    aborting                     = 1'b0;
    frame_last_mb                = count - 1;
    frame_worst                  = 0;
    // Full rate for a few frames, a slow memory for one, random otherwise
    if (number < 3 || number == 12) ready_percent = 100;
    else if (number == 11) ready_percent = 15;
    else ready_percent = 40 + $urandom_range(60);
    prepare_memory(number, 16 * tc.height_mbs);
    @(negedge clk);
    frame.cfg          = cfg;
    frame.frame_start  = 1'b1;
    frame.frame_active = 1'b1;
    @(negedge clk);
    frame.frame_start = 1'b0;

    fork
      producer(tc);
      starter(tc);
    join

    if (tc.abort_mb >= 0) begin
      // Nothing more may happen for the frame
      repeat (400) @(negedge clk);
      if (stage.busy) fail("busy after abort");
      if (wr.aw_valid || wr.w_valid) fail("writes after abort");
      frame.frame_active = 1'b0;
      aborting = 1'b0;
      $display("frame %0d: %0dx%0d aborted at macroblock %0d", number, tc.width_mbs, tc.height_mbs,
               tc.abort_mb);
      return;
    end

    @(negedge clk);
    frame.frame_active = 1'b0;

    // Every sample of the coded picture exactly once, nothing else
    mismatches = 0;
    for (int y = 0; y < 16 * tc.height_mbs; y++) begin
      for (int x = 0; x < luma_width; x++) begin
        check_sample(rec_luma + y * stride + x, luma_ref[y*luma_width+x], "luma", x, y, mismatches);
      end
    end
    for (int y = 0; y < 8 * tc.height_mbs; y++) begin
      for (int x = 0; x < chroma_width; x++) begin
        check_sample(rec_chroma + y * stride + 2 * x, cb_ref[y*chroma_width+x], "Cb", x, y,
                     mismatches);
        check_sample(rec_chroma + y * stride + 2 * x + 1, cr_ref[y*chroma_width+x], "Cr", x, y,
                     mismatches);
      end
    end
    check_outside(luma_width, 16 * tc.height_mbs, 8 * tc.height_mbs);
    $display(
        "frame %0d: %0dx%0d idc %0d offsets %0d %0d chroma %0d, worst %0d cycles, %0d mismatches",
        number, tc.width_mbs, tc.height_mbs, tc.idc, tc.alpha, tc.beta, tc.chroma_offset,
        frame_worst, mismatches);
  endtask

  // ---------------------------------------------------------------------------
  // Filter path coverage
  // ---------------------------------------------------------------------------
  int cover_bs[5];
  int cover_strong_p;
  int cover_strong_q;
  int cover_weak_bs4;
  int cover_normal_ap;
  int cover_normal_plain;
  int cover_chroma;
  int cover_unfiltered;
  int cover_single;
  int cover_output_wait;
  int gate_cycles;
  int all_cycles;

  always @(negedge clk) begin
    if (rst_n) begin
      if (dut.u_filter.s1_valid) begin
        cover_bs[dut.u_filter.s1_bs]++;
        if (dut.u_filter.s1_chroma && dut.u_filter.s1_bs != 0) cover_chroma++;
      end
      if (dut.u_filter.s3_valid) begin
        if (dut.u_filter.s3_filter && dut.u_filter.s3_strong_bs) begin
          if (dut.u_filter.s3_ap && dut.u_filter.s3_strong) cover_strong_p++;
          else cover_weak_bs4++;
          if (dut.u_filter.s3_aq && dut.u_filter.s3_strong) cover_strong_q++;
        end
        if (dut.u_filter.s3_filter && !dut.u_filter.s3_strong_bs) begin
          if (dut.u_filter.s3_ap) cover_normal_ap++;
          else cover_normal_plain++;
        end
        if (!dut.u_filter.s3_filter) cover_unfiltered++;
      end
      all_cycles++;
      if (dut.u_clk_gate.enable) gate_cycles++;
      if (wr.aw_valid && wr.aw_ready && int'(wr.aw_len) + 1 == 16 / BEAT_BYTES) cover_single++;
      if (stage.done && wait_cycles > 1) cover_output_wait++;
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  case_t cases[$];
  int    only;

  function automatic case_t make_case(input int w, input int h, input int idc, input int alpha,
                                      input int beta, input int chroma, input int qp_low,
                                      input int qp_high, input int pcm, input int intra,
                                      input int texture, input int abort_mb);
    case_t tc;
    tc.width_mbs     = w;
    tc.height_mbs    = h;
    tc.idc           = idc;
    tc.alpha         = alpha;
    tc.beta          = beta;
    tc.chroma_offset = chroma;
    tc.qp_low        = qp_low;
    tc.qp_high       = qp_high;
    tc.pcm_percent   = pcm;
    tc.intra_percent = intra;
    tc.texture       = texture;
    tc.abort_mb      = abort_mb;
    return tc;
  endfunction

  initial begin
    errors             = 0;
    cycle              = 0;
    worst_cycles       = 0;
    worst_full_rate    = 0;
    worst_own          = 0;
    wait_cycles        = 0;
    worst_last_cycles  = 0;
    frame_last_mb      = 0;
    ready_percent      = 70;
    rst_n              = 1'b0;
    frame.cfg          = '0;
    frame.frame_start  = 1'b0;
    frame.frame_active = 1'b0;
    frame.abort        = 1'b0;
    stage.start        = 1'b0;
    stage.mb           = '0;
    stage.slot         = 1'b0;
    recon.row_valid    = 1'b0;
    recon.info_valid   = 1'b0;
    recon.slot         = 1'b0;
    recon.row          = '0;
    recon.data         = '0;
    recon.info         = '0;
    verdict.valid      = 1'b0;
    verdict.pending    = 1'b0;
    verdict.index      = '0;
    verdict.pcm        = 1'b0;
    verdicts_pcm       = 0;
    verdicts_normal    = 0;
    repeat (20) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // w, h, idc, alpha, beta, chroma offset, qp range, pcm %, intra %, texture %, abort
    cases.push_back(make_case(1, 1, 0, 0, 0, 0, 20, 51, 10, 30, 10, -1));
    cases.push_back(make_case(2, 2, 0, 6, 6, 3, 20, 51, 10, 30, 10, -1));
    cases.push_back(make_case(3, 2, 0, -6, -6, -4, 26, 51, 10, 30, 10, -1));
    cases.push_back(make_case(1, 3, 2, 3, -2, 12, 16, 51, 15, 30, 10, -1));
    cases.push_back(make_case(4, 3, 1, 0, 0, 0, 20, 51, 10, 30, 10, -1));
    cases.push_back(make_case(5, 2, 0, 6, -6, -12, 0, 51, 25, 30, 20, -1));
    cases.push_back(make_case(6, 4, 0, 2, 4, 5, 24, 51, 10, 20, 10, -1));
    cases.push_back(make_case(3, 3, 2, -6, 6, 0, 30, 51, 10, 60, 0, -1));
    cases.push_back(make_case(4, 3, 0, 0, 0, 0, 20, 51, 10, 30, 10, 5));
    cases.push_back(make_case(4, 3, 0, 6, 6, 0, 36, 51, 5, 50, 0, -1));
    cases.push_back(make_case(2, 1, 0, 6, 6, 6, 40, 51, 30, 80, 0, -1));
    cases.push_back(make_case(5, 4, 0, 6, 6, -6, 30, 51, 0, 5, 5, -1));
    cases.push_back(make_case(10, 2, 0, 1, 1, 0, 24, 51, 10, 30, 10, -1));
    for (int index = 0; index < RANDOM_CASES; index++) begin
      case_t tc;
      tc.width_mbs     = $urandom_range(MAX_MBS_X, 1);
      tc.height_mbs    = $urandom_range(MAX_MBS_Y, 1);
      tc.idc           = $urandom_range(2);
      tc.alpha         = signed_range(6);
      tc.beta          = signed_range(6);
      tc.chroma_offset = signed_range(12);
      tc.qp_low        = $urandom_range(40);
      tc.qp_high       = tc.qp_low + $urandom_range(51 - tc.qp_low);
      tc.pcm_percent   = $urandom_range(30);
      tc.intra_percent = $urandom_range(60);
      tc.texture       = $urandom_range(30);
      tc.abort_mb      = -1;
      if ($urandom_range(5) == 0) tc.abort_mb = $urandom_range(tc.width_mbs * tc.height_mbs - 1);
      cases.push_back(tc);
    end

    // A single case can be picked for debugging
    if ($value$plusargs("only=%d", only)) begin
      run_frame(only, cases[only]);
    end else begin
      foreach (cases[index]) begin
        run_frame(index, cases[index]);
      end
    end

    // Filter paths reached
    for (int bs = 0; bs < 5; bs++) begin
      if (cover_bs[bs] == 0) fail($sformatf("bS %0d never seen", bs));
    end
    if (cover_strong_p == 0 || cover_strong_q == 0) fail("strong filter never applied");
    if (cover_weak_bs4 == 0) fail("bS 4 weak branch never applied");
    if (cover_normal_ap == 0 || cover_normal_plain == 0) fail("normal filter branch missing");
    if (cover_chroma == 0) fail("chroma never filtered");
    if (cover_unfiltered == 0) fail("every line filtered");
    if (cover_single == 0) fail("no right edge burst of one macroblock");
    if (cover_output_wait == 0) fail("output interlock never waited");
    if (verdicts_pcm == 0 || verdicts_normal == 0) fail("no flagged entry with both verdicts");
    $display("flagged entries: verdict I_PCM %0d, normal %0d", verdicts_pcm, verdicts_normal);
    $display("single bursts %0d, output waits %0d, clock enabled %0d of %0d cycles", cover_single,
             cover_output_wait, gate_cycles, all_cycles);
    $display(
        "coverage: bS %0d %0d %0d %0d %0d, strong %0d/%0d, bS4 weak %0d, normal %0d/%0d, unfiltered %0d",
        cover_bs[0], cover_bs[1], cover_bs[2], cover_bs[3], cover_bs[4], cover_strong_p,
        cover_strong_q, cover_weak_bs4, cover_normal_ap, cover_normal_plain, cover_unfiltered);
    $display("cycles per macroblock: worst %0d at full write rate, %0d under back-pressure",
             worst_full_rate, worst_cycles);
    $display("  %0d without output waits (budget %0d), last of frame with flush %0d", worst_own,
             BUDGET, worst_last_cycles);
    if (worst_full_rate > BUDGET || worst_own > BUDGET) fail("cycles per macroblock over budget");

    if (ENGINE) begin
      int    model_errors;
      string first_error;
      model_errors = pav_axi_mem_error_count(MEM);
      if (model_errors != 0) begin
        first_error = pav_axi_mem_error(MEM, 0);
        fail($sformatf("%0d memory model errors, first: %s", model_errors, first_error));
      end
    end

    if (errors != 0) begin
      $display("FAIL pav_dbk_tb %0d errors", errors);
      $fatal(1);
    end
    $display("PASS pav_dbk_tb");
    $finish;
  end

endmodule
