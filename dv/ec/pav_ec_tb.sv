// -----------------------------------------------------------------------------
// pav_ec_tb.sv
// Entropy coder testbench against the reference model
// -----------------------------------------------------------------------------

// The testbench works on the falling clock edge: it reads settled outputs and
// drives inputs that hold through the next rising edge, so a handshake seen at
// a falling edge completes at the rising edge after it.
module pav_ec_tb;
  import pav_pkg::*;

  parameter int MAX_WIDTH = 1920;
  parameter int AXI_DATA_WIDTH = 128;

  localparam int BEAT_BYTES = AXI_DATA_WIDTH / 8;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int SMALL_RING = 256;
  localparam int LARGE_RING = 4096;
  localparam logic [ADDR_W-1:0] RING_BASE = 32'h4000_1000;
`ifdef PAV_EC_ENGINE
  localparam string TEST_NAME = $sformatf("ec_w%0d_engine", AXI_DATA_WIDTH);
`else
  localparam string TEST_NAME = $sformatf("ec_w%0d", AXI_DATA_WIDTH);
`endif

  // ---------------------------------------------------------------------------
  // Reference model over DPI
  // ---------------------------------------------------------------------------

  import "DPI-C" function int ec_gen_frame(
    int seed,
    int width,
    int height,
    int frame_type,
    int frame_num,
    int idr_pic_id,
    int qp,
    int send_ps,
    int deblock_idc,
    int alpha,
    int beta,
    int cqp_offset,
    int style,
    int entropy
  );
  import "DPI-C" function int ec_au_size();
  import "DPI-C" function int ec_zero_words();
  import "DPI-C" function int ec_header_bits();
  import "DPI-C" function void ec_add_filler(int total);
  import "DPI-C" function int ec_expected_size();
  import "DPI-C" function int ec_expected_byte(int index);
  import "DPI-C" function int ec_expected_mb_bits(int mb);
  import "DPI-C" function int ec_mb_field(
    int mb,
    int field
  );
  import "DPI-C" function int ec_mb_level(
    int mb,
    int word,
    int pos
  );
  import "DPI-C" function void ec_check_config(
    int mode,
    int percent,
    int limit
  );
  import "DPI-C" function int ec_check_limit();
  import "DPI-C" function int ec_mb_check(
    int mb,
    int field
  );
  import "DPI-C" function int ec_mb_pcm(
    int mb,
    int word,
    int pos
  );

  // I_PCM check modes of the reference
  localparam int CHECK_NONE = 0;
  localparam int CHECK_CHANCE = 1;
  localparam int CHECK_AT_LIMIT = 2;
  localparam int CHECK_OVER = 3;
  localparam int PCM_WORDS = 24;
  localparam int BOUND_MAX = 65535;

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
      $display("FAIL %s watchdog at cycle %0d", TEST_NAME, cycle);
      $fatal(1);
    end
  end

  pav_frame_if frame_if ();
  pav_syntax_if syntax_if ();
  pav_verdict_if verdict_if ();
  pav_rc_if rc_if ();
  pav_ring_if ring_if ();
  pav_axi_wr_if #(.DATA_W(AXI_DATA_WIDTH)) axi_if ();
  logic clk_enable;

  pav_stage_if stage_if ();

  pav_ec #(
      .MAX_WIDTH(MAX_WIDTH),
      .DATA_W   (AXI_DATA_WIDTH)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .frame (frame_if.unit),
      .stage (stage_if.unit),
      .syntax(syntax_if.ec),
      .verdict(verdict_if.ec),
      .wr    (axi_if.client),
      .ring  (ring_if.writer),
      .rc    (rc_if.ec)
  );

  assign clk_enable = u_dut.clk_enable;

  // ---------------------------------------------------------------------------
  // Stage control: macroblock k starts once S3 committed it and k - 1 is done
  // ---------------------------------------------------------------------------

  int committed;
  // Entropy mode of the frames run_frame codes, and CABAC results seen
  logic cabac_frames = 1'b0;
  int cabac_frames_done = 0;
  int zero_words_seen = 0;
  int cabac_counts_checked = 0;
  int ec_next;
  int ec_width_mbs;
  int ec_total;
  logic ec_in_flight;
  logic stage_enable;
  int stage_started;
  longint stage_cycles = 0;
  int stage_count = 0;

  always @(negedge clk) begin
    if (!rst_n || !stage_enable) begin
      stage_if.start <= 1'b0;
      ec_next        <= 0;
      ec_in_flight   <= 1'b0;
    end else begin
      logic start;
      start = !ec_in_flight && (ec_next < committed) && ($urandom_range(0, 3) != 0);
      stage_if.start <= start;
      if (start) begin
        mb_pos_t pos;
        pos               = '0;
        pos.x             = MB_X_W'(ec_next % ec_width_mbs);
        pos.y             = MB_Y_W'(ec_next / ec_width_mbs);
        pos.index         = MB_INDEX_W'(ec_next);
        pos.last_in_frame = (ec_next == ec_total - 1);
        stage_if.mb   <= pos;
        stage_if.slot <= ec_next[0];
        ec_in_flight  <= 1'b1;
        stage_started <= cycle;
      end
      if (stage_if.done) begin
        if (!ec_in_flight) error("stage done without a start");
        stage_cycles += longint'(cycle - stage_started);
        stage_count++;
        ec_in_flight <= 1'b0;
        ec_next      <= ec_next + 1;
      end
    end
  end

  // Nothing is offered while the unit is in reset
  localparam int RESET_CYCLES = 16;
  int reset_edges;

  always @(negedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    if (!rst_n && reset_edges >= 1) begin
      if (axi_if.aw_valid || axi_if.w_valid || ring_if.frame_done || stage_if.done ||
          rc_if.mb_bits_valid || rc_if.frame_bits_valid) begin
        error("output active during reset");
      end
    end
  end

  function automatic void error(input string text);
    errors++;
    if (errors < 20) begin
      $display("ERROR cycle %0d: %s", cycle, text);
    end
  endfunction

`ifdef PAV_EC_ENGINE
  // ---------------------------------------------------------------------------
  // AXI engine and memory model
  // ---------------------------------------------------------------------------

  localparam int MEM = 0;

  logic [        AXI_ID_W-1:0] m_axi_awid;
  logic [          ADDR_W-1:0] m_axi_awaddr;
  logic [       AXI_LEN_W-1:0] m_axi_awlen;
  logic [                 2:0] m_axi_awsize;
  logic [                 1:0] m_axi_awburst;
  logic                        m_axi_awlock;
  logic [                 3:0] m_axi_awcache;
  logic [                 2:0] m_axi_awprot;
  logic                        m_axi_awvalid;
  logic                        m_axi_awready;
  logic [  AXI_DATA_WIDTH-1:0] m_axi_wdata;
  logic [AXI_DATA_WIDTH/8-1:0] m_axi_wstrb;
  logic                        m_axi_wlast;
  logic                        m_axi_wvalid;
  logic                        m_axi_wready;
  logic [        AXI_ID_W-1:0] m_axi_bid;
  logic [                 1:0] m_axi_bresp;
  logic                        m_axi_bvalid;
  logic                        m_axi_bready;
  logic [        AXI_ID_W-1:0] m_axi_arid;
  logic [          ADDR_W-1:0] m_axi_araddr;
  logic [       AXI_LEN_W-1:0] m_axi_arlen;
  logic [                 2:0] m_axi_arsize;
  logic [                 1:0] m_axi_arburst;
  logic                        m_axi_arlock;
  logic [                 3:0] m_axi_arcache;
  logic [                 2:0] m_axi_arprot;
  logic                        m_axi_arvalid;
  logic                        m_axi_arready;
  logic [        AXI_ID_W-1:0] m_axi_rid;
  logic [  AXI_DATA_WIDTH-1:0] m_axi_rdata;
  logic [                 1:0] m_axi_rresp;
  logic                        m_axi_rlast;
  logic                        m_axi_rvalid;
  logic                        m_axi_rready;

  pav_axi_rd_if #(.DATA_W(AXI_DATA_WIDTH)) rd_if[RD_CLIENTS] ();
  pav_axi_wr_if #(.DATA_W(AXI_DATA_WIDTH)) recon_if ();
  pav_err_if err_if ();

  for (genvar client = 0; client < RD_CLIENTS; client++) begin : g_rd_idle
    assign rd_if[client].ar_valid = 1'b0;
    assign rd_if[client].ar_addr  = '0;
    assign rd_if[client].ar_len   = '0;
  end
  assign recon_if.aw_valid = 1'b0;
  assign recon_if.aw_addr  = '0;
  assign recon_if.aw_len   = '0;
  assign recon_if.w_valid  = 1'b0;
  assign recon_if.w_data   = '0;
  assign recon_if.w_strb   = '0;
  assign recon_if.w_last   = 1'b0;
  assign err_if.clear      = 1'b0;

  pav_axi #(
      .DATA_W(AXI_DATA_WIDTH)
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
      .frame        (frame_if.unit),
      .rd_win_luma  (rd_if[RD_WIN_LUMA].engine),
      .rd_win_chroma(rd_if[RD_WIN_CHROMA].engine),
      .rd_src_luma  (rd_if[RD_SRC_LUMA].engine),
      .rd_src_chroma(rd_if[RD_SRC_CHROMA].engine),
      .wr_recon     (recon_if.engine),
      .wr_bitstream (axi_if.engine),
      .err          (err_if.engine)
  );

  pav_axi_mem_bfm #(
      .DATA_WIDTH(AXI_DATA_WIDTH),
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

  int ring_size;
  int aw_ready_percent;
  int w_ready_percent;
  int b_latency_max;

  initial begin
    pav_axi_mem_pkg::pav_axi_mem_set_seed(MEM, 5);
    pav_axi_mem_pkg::pav_axi_mem_set_latency(MEM, 0, 8, 0, 30);
    pav_axi_mem_pkg::pav_axi_mem_set_backpressure(MEM, 0, 30, 30, 0, 20);
    void'(pav_axi_mem_pkg::pav_axi_mem_allocate(
        MEM, "ring", longint'(RING_BASE), longint'(LARGE_RING)
    ));
  end

  function automatic byte unsigned ring_byte(input int offset);
    return byte'(pav_axi_mem_pkg::pav_axi_mem_read8(MEM, longint'(RING_BASE) + longint'(offset)));
  endfunction
`else
  // ---------------------------------------------------------------------------
  // Write acceptor and ring memory
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [ADDR_W-1:0] addr;
    int                beats;
  } aw_t;

  typedef struct {
    logic [AXI_DATA_WIDTH-1:0]   data;
    logic [AXI_DATA_WIDTH/8-1:0] strb;
    logic                        last;
  } w_t;

  aw_t        aw_queue         [         $];
  w_t         w_queue          [         $];
  int         b_due            [         $];
  logic [7:0] ring_mem         [LARGE_RING];
  int         ring_size;
  int         aw_ready_percent;
  int         w_ready_percent;
  int         b_latency_max;

  always @(negedge clk) begin
    if (!rst_n) begin
      axi_if.aw_ready <= 1'b0;
      axi_if.w_ready  <= 1'b0;
      axi_if.b_valid  <= 1'b0;
      axi_if.b_resp   <= AXI_RESP_OKAY;
      axi_if.idle     <= 1'b1;
      aw_queue.delete();
      w_queue.delete();
      b_due.delete();
    end else begin
      logic aw_ready;
      logic w_ready;
      aw_ready = ($urandom_range(0, 99) < aw_ready_percent);
      w_ready  = ($urandom_range(0, 99) < w_ready_percent);
      axi_if.aw_ready <= aw_ready;
      axi_if.w_ready  <= w_ready;
      if (axi_if.aw_valid && aw_ready) begin
        aw_queue.push_back('{axi_if.aw_addr, int'(axi_if.aw_len) + 1});
      end
      if (axi_if.w_valid && w_ready) begin
        w_queue.push_back('{axi_if.w_data, axi_if.w_strb, axi_if.w_last});
      end

      // A burst is written once its address and all beats are here
      if (aw_queue.size() > 0 && w_queue.size() >= aw_queue[0].beats) begin
        aw_t burst;
        burst = aw_queue.pop_front();
        if (burst.addr % BEAT_BYTES != 0) error($sformatf("unaligned burst %h", burst.addr));
        if ((burst.addr % BURST_BOUNDARY_BYTES) + burst.beats * BEAT_BYTES > BURST_BOUNDARY_BYTES)
          error($sformatf("burst %h of %0d beats crosses 64 bytes", burst.addr, burst.beats));
        if (burst.addr < RING_BASE || burst.addr + burst.beats * BEAT_BYTES > RING_BASE + ring_size)
          error($sformatf("burst %h outside the ring", burst.addr));
        for (int beat = 0; beat < burst.beats; beat++) begin
          w_t w;
          w = w_queue.pop_front();
          if (w.last != (beat == burst.beats - 1)) error("w_last misplaced");
          for (int lane = 0; lane < BEAT_BYTES; lane++) begin
            if (w.strb[lane]) begin
              ring_mem[int'(burst.addr-RING_BASE)+beat*BEAT_BYTES+lane] = w.data[8*lane+:8];
            end
          end
        end
        b_due.push_back(cycle + $urandom_range(1, b_latency_max));
      end

      axi_if.b_valid <= 1'b0;
      if (b_due.size() > 0 && b_due[0] <= cycle) begin
        void'(b_due.pop_front());
        axi_if.b_valid <= 1'b1;
      end
      axi_if.idle <= (aw_queue.size() == 0) && (w_queue.size() == 0) && (b_due.size() == 0);
    end
  end

  // Like the engine, an abort drops every burst not yet complete in the buffer,
  // including a beat handed over in the abort cycle.
  always @(posedge clk) begin
    if (rst_n && frame_if.abort) begin
      aw_queue.delete();
      w_queue.delete();
    end
  end

  function automatic byte unsigned ring_byte(input int offset);
    return ring_mem[offset];
  endfunction
`endif

  // ---------------------------------------------------------------------------
  // Software reader
  // ---------------------------------------------------------------------------

  byte unsigned expected_stream[$];
  int           read_offset;
  int           reader_pause;
  int           pause_percent;
  int           pause_max;
  int           stall_cycles;
  int           enable_cycles;
  int           gated_in_frame;
  int           other_path_cycles = 0;
  int           cabac_path_cycles = 0;
  int           cavlc_path_cycles = 0;
  int           bytes_checked;
  logic         reader_restart;

  always @(negedge clk) begin
    if (!rst_n || reader_restart) begin
      read_offset    <= 0;
      reader_pause   <= 0;
      reader_restart <= 1'b0;
    end else begin
      if (ring_if.stalled) stall_cycles++;
      if (clk_enable) enable_cycles++;
      if (!clk_enable && frame_if.frame_active) gated_in_frame++;
      // Path gates within a frame, after its start cycle
      if (frame_if.frame_active && !frame_if.frame_start) begin
        if (u_dut.cabac ? u_dut.cavlc_enable : u_dut.cabac_enable) other_path_cycles++;
        if (u_dut.cabac && u_dut.cabac_enable) cabac_path_cycles++;
        if (!u_dut.cabac && u_dut.cavlc_enable) cavlc_path_cycles++;
      end
      if (reader_pause > 0) begin
        reader_pause <= reader_pause - 1;
      end else if ($urandom_range(0, 99) < pause_percent) begin
        reader_pause <= $urandom_range(1, pause_max);
      end else begin
        int offset;
        offset = read_offset;
        for (int k = 0; k < 8 && offset != int'(ring_if.write_offset); k++) begin
          if (expected_stream.size() == 0) begin
            error($sformatf("unexpected byte %h at ring offset %0d", ring_byte(offset), offset));
          end else begin
            byte unsigned want;
            want = expected_stream.pop_front();
            if (ring_byte(offset) != want) begin
              error($sformatf(
                    "byte %0d: ring offset %0d holds %h, expected %h",
                    bytes_checked,
                    offset,
                    ring_byte(
                        offset
                    ),
                    want
                    ));
            end
          end
          bytes_checked++;
          offset = (offset + 1) % ring_size;
        end
        read_offset <= offset;
      end
    end
  end

  assign ring_if.read_offset = ADDR_W'(read_offset);
  assign ring_if.base        = RING_BASE;
  assign ring_if.size        = ADDR_W'(ring_size);

  // ---------------------------------------------------------------------------
  // Rate control responder and bit counts
  // ---------------------------------------------------------------------------

  int   mb_count;
  int   mb_bits_seen;
  logic header_seen;
  int   header_checks = 0;
  int   filler_total;
  logic cbr;

  always @(negedge clk) begin
    if (!rst_n) begin
      rc_if.filler_valid <= 1'b0;
      rc_if.filler_bytes <= '0;
    end else begin
      rc_if.filler_valid <= 1'b0;
      if (rc_if.mb_bits_valid) begin
        if (mb_bits_seen >= mb_count) begin
          error("more bit counts than macroblocks");
        end else if (int'(rc_if.mb_bits) != ec_expected_mb_bits(mb_bits_seen)) begin
          error($sformatf(
                "bits(%0d) %0d, expected %0d",
                mb_bits_seen,
                rc_if.mb_bits,
                ec_expected_mb_bits(
                    mb_bits_seen
                )
                ));
        end
        if (cabac_frames) cabac_counts_checked++;
        mb_bits_seen++;
      end
      if (rc_if.hdr_bits_valid) begin
        if (header_seen) begin
          error("second Hd in a frame");
        end else if (int'(rc_if.hdr_bits) != ec_header_bits()) begin
          error($sformatf("Hd %0d, expected %0d", rc_if.hdr_bits, ec_header_bits()));
        end
        header_seen = 1'b1;
        header_checks++;
      end
      if (rc_if.frame_bits_valid) begin
        if (!header_seen) begin
          error("no Hd before the frame size");
        end
        header_seen = 1'b0;
        if (int'(rc_if.frame_bits) != 8 * ec_au_size()) begin
          error($sformatf("frame bits %0d, expected %0d", rc_if.frame_bits, 8 * ec_au_size()));
        end
        if (cbr) begin
          int first;
          first = ec_expected_size();
          if (filler_total > 0) begin
            ec_add_filler(filler_total);
            for (int k = first; k < ec_expected_size(); k++) begin
              expected_stream.push_back(byte'(ec_expected_byte(k)));
            end
          end
          rc_if.filler_valid <= 1'b1;
          rc_if.filler_bytes <= BYTE_COUNT_W'(filler_total);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // S3 and frame control
  // ---------------------------------------------------------------------------

  int s3_slot;
  int prevention_seen  [4];
  int frame_cycles;
  int s3_gap_max;
  int s3_pause_percent;
  int stream_offset;
  int frames_done;

  // ---------------------------------------------------------------------------
  // Verdicts of the I_PCM check
  // ---------------------------------------------------------------------------

  int flagged_written;
  int verdicts_seen;
  int verdicts_pcm;
  int verdicts_normal;
  int verdicts_early;
  int verdicts_total;
  int verdicts_pcm_frame;
  int at_limit_fits;
  int over_limit_rewound;
  int zero_words_before;
  int last_flagged;
  int rewound_after_i4;
  int rewound_after_skip;
  int stall_while_pending;
  int abort_while_pending;
  int reset_while_pending;

  always @(negedge clk) begin
    if (rst_n && verdict_if.valid) begin
      if (ec_mb_check(int'(verdict_if.index), 0) == 0) begin
        error($sformatf("verdict for macroblock %0d, which is not flagged", verdict_if.index));
      end else if (int'(verdict_if.pcm) != ec_mb_check(int'(verdict_if.index), 2)) begin
        error($sformatf("macroblock %0d: verdict I_PCM %0d, model %0d (count %0d, limit %0d)",
                        verdict_if.index, verdict_if.pcm, ec_mb_check(int'(verdict_if.index), 2),
                        ec_mb_check(int'(verdict_if.index), 3), ec_check_limit()));
      end
      if (!verdict_if.pending) error("verdict without a pending flagged macroblock");
      verdicts_seen++;
      verdicts_total++;
      if (verdict_if.pcm) verdicts_pcm_frame++;
      if (!verdict_if.pcm && ec_mb_check(int'(verdict_if.index), 3) == ec_check_limit())
        at_limit_fits++;
      if (verdict_if.pcm && ec_mb_check(int'(verdict_if.index), 3) == ec_check_limit() + 1)
        over_limit_rewound++;
      if (verdict_if.pcm) verdicts_pcm++;
      else verdicts_normal++;
      if (int'(verdict_if.index) == ec_total - 1) last_flagged++;
      if (verdict_if.pcm && (int'(verdict_if.index) % ec_width_mbs != 0)) begin
        if (ec_mb_field(int'(verdict_if.index) - 1, 0) == 6) rewound_after_i4++;
        if (ec_mb_field(int'(verdict_if.index) - 1, 0) == 0) rewound_after_skip++;
      end
      if (!verdict_if.pcm && (u_dut.u_coder.u_arith.trial_bound != 0)) verdicts_early++;
    end
  end

  always @(negedge clk) begin
    if (rst_n && ring_if.stalled && verdict_if.pending) stall_while_pending++;
    if (rst_n && frame_if.abort && verdict_if.pending) abort_while_pending++;
  end

  task automatic write_mb(input int index, input int width_mbs, input int total);
    mb_syntax_t record;
    logic [SYNTAX_WORDS-1:0] coded;
    while (syntax_if.free_slots == 0) @(negedge clk);
    repeat ($urandom_range(0, s3_gap_max)) @(negedge clk);
    if ($urandom_range(0, 99) < s3_pause_percent) repeat (60) @(negedge clk);
    coded = SYNTAX_WORDS'(ec_mb_field(index, 6));
    for (int word = 0; word < SYNTAX_WORDS; word++) begin
      if (coded[word]) begin
        logic [SYNTAX_WORD_W-1:0] data;
        for (int pos = 0; pos < BLOCKS_4X4; pos++) begin
          data[LEVEL_W*pos+:LEVEL_W] = LEVEL_W'(ec_mb_level(index, word, pos));
        end
        syntax_if.coef_valid = 1'b1;
        syntax_if.coef_slot  = SYNTAX_SLOT_W'(s3_slot);
        syntax_if.coef_word  = SYNTAX_WORD_INDEX_W'(word);
        syntax_if.coef_data  = data;
        @(negedge clk);
      end
    end
    // A flagged macroblock carries the samples of a rewind
    if (ec_mb_check(index, 0) != 0) begin
      for (int word = 0; word < PCM_WORDS; word++) begin
        logic [SYNTAX_WORD_W-1:0] data;
        for (int pos = 0; pos < BLOCKS_4X4; pos++) begin
          data[LEVEL_W*pos+:LEVEL_W] = LEVEL_W'(ec_mb_pcm(index, word, pos));
        end
        syntax_if.coef_valid = 1'b1;
        syntax_if.coef_slot  = SYNTAX_SLOT_W'(s3_slot);
        syntax_if.coef_word  = SYNTAX_WORD_INDEX_W'(SYN_PCM0 + word);
        syntax_if.coef_data  = data;
        @(negedge clk);
      end
    end
    syntax_if.coef_valid = 1'b0;

    record = '0;
    record.pos.x = MB_X_W'(index % width_mbs);
    record.pos.y = MB_Y_W'(index / width_mbs);
    record.pos.index = MB_INDEX_W'(index);
    record.pos.first_in_row = (index % width_mbs == 0);
    record.pos.last_in_row = (index % width_mbs == width_mbs - 1);
    record.pos.last_in_frame = (index == total - 1);
    record.mb_type = mb_type_e'(ec_mb_field(index, 0));
    record.intra16_mode = intra16_mode_e'(ec_mb_field(index, 1));
    record.chroma_mode = chroma_mode_e'(ec_mb_field(index, 2));
    record.cbp_luma = 4'(ec_mb_field(index, 3));
    record.cbp_chroma = 2'(ec_mb_field(index, 4));
    record.qp_delta = QP_DELTA_W'(ec_mb_field(index, 5));
    record.qp_delta_present  = (record.mb_type == MB_I_16X16) ||
                               ((record.mb_type inside {MB_P_16X16, MB_P_16X8, MB_P_8X16, MB_P_8X8,
                                                        MB_I_4X4}) &&
                                ((record.cbp_luma != '0) || (record.cbp_chroma != '0)));
    record.prev_intra4_flags = 16'(ec_mb_field(index, 7));
    for (int k = 0; k < BLOCKS_4X4; k++) begin
      record.rem_intra4_modes[k] = 3'(ec_mb_field(index, 8 + k));
    end
    for (int part = 0; part < 4; part++) begin
      record.mvds[part].x = MVD_W'(ec_mb_field(index, 24 + 2 * part));
      record.mvds[part].y = MVD_W'(ec_mb_field(index, 25 + 2 * part));
    end
    if (ec_mb_check(index, 0) != 0) begin
      record.pcm_check = 1'b1;
      record.pcm_bound = 16'((ec_mb_check(index, 1) > BOUND_MAX) ? BOUND_MAX : ec_mb_check(index, 1));
      flagged_written++;
    end
    syntax_if.hdr_valid   = 1'b1;
    syntax_if.hdr_slot    = SYNTAX_SLOT_W'(s3_slot);
    syntax_if.hdr         = record;
    syntax_if.coded_words = coded;
    @(negedge clk);
    syntax_if.hdr_valid = 1'b0;
    committed++;
    s3_slot = (s3_slot + 1) % SYNTAX_SLOTS;
  endtask

  task automatic run_frame(input int seed, input int width, input int height,
                           input frame_type_e frame_type, input int frame_num, input int idr_pic_id,
                           input int qp, input logic send_ps, input int deblock_idc,
                           input int alpha, input int beta, input int cqp_offset, input int style,
                           input logic cbr_mode, input int filler, input int abort_after = -1,
                           input int reset_after = -1, input int check_mode = CHECK_NONE,
                           input int check_percent = 0, input int check_limit = 3200);
    frame_cfg_t cfg;
    int         total;
    int         width_mbs;
    int         start_expected;
    int         au_bytes;

    ec_check_config(check_mode, check_percent, check_limit);
    total = ec_gen_frame(
        seed,
        width,
        height,
        int'(frame_type),
        frame_num,
        idr_pic_id,
        qp,
        int'(send_ps),
        deblock_idc,
        alpha,
        beta,
        cqp_offset,
        style,
        int'(cabac_frames)
    );
    width_mbs = (width + 15) / 16;
    au_bytes = ec_expected_size();
    for (int k = 0; k < au_bytes; k++) expected_stream.push_back(byte'(ec_expected_byte(k)));
    for (int k = 0; k + 3 < au_bytes; k++) begin
      if (ec_expected_byte(
              k
          ) == 0 && ec_expected_byte(
              k + 1
          ) == 0 && ec_expected_byte(
              k + 2
          ) == 3 && ec_expected_byte(
              k + 3
          ) <= 3) begin
        prevention_seen[ec_expected_byte(k+3)]++;
      end
    end
    mb_count                     = total;
    mb_bits_seen                 = 0;
    header_seen                  = 1'b0;
    cbr                          = cbr_mode;
    filler_total                 = filler;

    cfg                          = '0;
    cfg.coding.width             = PIC_DIM_W'(width);
    cfg.coding.height            = PIC_DIM_W'(height);
    cfg.coding.entropy_mode      = cabac_frames ? ENTROPY_CABAC : ENTROPY_CAVLC;
    cfg.coding.deblock_idc       = 2'(deblock_idc);
    cfg.coding.alpha_offset_div2 = DBK_OFFSET_W'(alpha);
    cfg.coding.beta_offset_div2  = DBK_OFFSET_W'(beta);
    cfg.coding.chroma_qp_offset  = CQP_OFFSET_W'(cqp_offset);
    cfg.coding.rc_mode           = cbr_mode ? RC_CBR : RC_FIXED_QP;
    cfg.coding.ipcm_limit        = 16'(ec_check_limit());
    cfg.frame_type               = frame_type;
    cfg.frame_num                = FRAME_NUM_W'(frame_num);
    cfg.idr_pic_id               = IDR_ID_W'(idr_pic_id);
    cfg.frame_qp                 = QP_W'(qp);
    cfg.send_parameter_sets      = send_ps;
    cfg.width_mbs                = (MB_X_W + 1)'(width_mbs);
    cfg.height_mbs               = (MB_Y_W + 1)'((height + 15) / 16);

    frame_if.cfg                 = cfg;
    frame_cycles                 = cycle;
    flagged_written              = 0;
    verdicts_seen                = 0;
    verdicts_pcm_frame           = 0;
    committed                    = 0;
    ec_width_mbs                 = width_mbs;
    ec_total                     = total;
    frame_if.frame_start         = 1'b1;
    frame_if.frame_active        = 1'b1;
    @(negedge clk);
    frame_if.frame_start = 1'b0;
    stage_enable         = 1'b1;

    for (int index = 0; index < total; index++) begin
      if (index == abort_after || index == reset_after) break;
      write_mb(index, width_mbs, total);
    end

    // A reset in mid-frame drops the frame and returns the ring pointers to zero
    if (reset_after >= 0) begin
      repeat ($urandom_range(0, 40)) @(negedge clk);
      if (verdict_if.pending) reset_while_pending++;
      rst_n                 = 1'b0;
      stage_enable          = 1'b0;
      frame_if.frame_active = 1'b0;
      repeat (RESET_CYCLES) @(negedge clk);
      expected_stream.delete();
      reader_restart = 1'b1;
      stream_offset  = 0;
      rst_n          = 1'b1;
      @(negedge clk);
      frames_done++;
      $display("frame %0d: reset after %0d macroblocks", frames_done, reset_after);
      return;
    end

    // An abort drops the rest of the frame, the ring keeps what was written
    if (abort_after >= 0) begin
      repeat ($urandom_range(0, 40)) @(negedge clk);
      frame_if.abort = 1'b1;
      stage_enable   = 1'b0;
      @(negedge clk);
      frame_if.abort = 1'b0;
    end

    while (!ring_if.frame_done) @(negedge clk);
    frame_if.frame_active = 1'b0;
    if (abort_after < 0 && ec_next != total) begin
      error($sformatf("%0d of %0d macroblocks done", ec_next, total));
    end
    stage_enable = 1'b0;
    if (abort_after >= 0) begin
      int consumed;
      int keep;
      consumed = au_bytes - expected_stream.size();
      keep     = int'(ring_if.frame_bytes) - consumed;
      if (keep < 0 || keep > expected_stream.size()) begin
        error($sformatf("aborted frame wrote %0d bytes of %0d", ring_if.frame_bytes, au_bytes));
      end else begin
        while (expected_stream.size() > keep) void'(expected_stream.pop_back());
      end
      stream_offset += int'(ring_if.frame_bytes);
      frames_done++;
      $display("frame %0d: aborted after %0d macroblocks, %0d of %0d bytes written", frames_done,
               abort_after, ring_if.frame_bytes, au_bytes);
      return;
    end
    if (int'(ring_if.frame_start_offset) != stream_offset % ring_size) begin
      error($sformatf(
            "frame start offset %0d, expected %0d",
            ring_if.frame_start_offset,
            stream_offset % ring_size
            ));
    end
    if (int'(ring_if.frame_bytes) != ec_expected_size()) begin
      error($sformatf("frame bytes %0d, expected %0d", ring_if.frame_bytes, ec_expected_size()));
    end
    if (mb_bits_seen != total)
      error($sformatf("%0d bit counts for %0d macroblocks", mb_bits_seen, total));
    if (verdicts_seen != flagged_written)
      error($sformatf("%0d verdicts for %0d flagged macroblocks", verdicts_seen, flagged_written));
    stream_offset += ec_expected_size();
    frames_done++;
    if (cabac_frames) begin
      cabac_frames_done++;
      zero_words_seen += ec_zero_words();
    end
    frame_cycles = cycle - frame_cycles;
    $display("frame %0d: %0dx%0d type %0d style %0d, %0d bytes, %0d cycles per macroblock",
             frames_done, width, height, frame_type, style, ec_expected_size(),
             frame_cycles / total);
  endtask

  task automatic drain_reader();
    int limit;
    limit = cycle + 200_000;
    while ((expected_stream.size() != 0 || read_offset != int'(ring_if.write_offset)) &&
           cycle < limit) begin
      @(negedge clk);
    end
    if (expected_stream.size() != 0)
      error($sformatf("%0d bytes never read", expected_stream.size()));
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  initial begin
    errors                = 0;
    cycle                 = 0;
    rst_n                 = 1'b0;
    s3_slot               = 0;
    stream_offset         = 0;
    frames_done           = 0;
    stall_cycles          = 0;
    bytes_checked         = 0;
    reader_restart        = 1'b0;
    ring_size             = SMALL_RING;
    aw_ready_percent      = 70;
    w_ready_percent       = 80;
    b_latency_max         = 30;
    pause_percent         = 2;
    pause_max             = 400;
    s3_gap_max            = 4;
    s3_pause_percent      = 0;
    gated_in_frame        = 0;
    frame_if.frame_start  = 1'b0;
    frame_if.frame_active = 1'b0;
    frame_if.abort        = 1'b0;
    frame_if.cfg          = '0;
    syntax_if.coef_valid  = 1'b0;
    syntax_if.hdr_valid   = 1'b0;
    ring_if.reset_pointer = 1'b0;
    repeat (20) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // Small ring with a slow reader: wraps and ring-full stalls
    run_frame(11, 48, 32, FRAME_IDR, 0, 0, 26, 1'b1, 0, 0, 0, 0, 0, 1'b0, 0);
    run_frame(12, 48, 32, FRAME_P, 1, 0, 28, 1'b0, 0, 0, 0, 0, 0, 1'b0, 0);
    run_frame(13, 48, 32, FRAME_P, 2, 0, 30, 1'b0, 0, 0, 0, 0, 3, 1'b0, 0);
    run_frame(14, 50, 34, FRAME_IDR, 0, 1, 20, 1'b1, 0, -3, 4, -7, 0, 1'b0, 0);
    run_frame(15, 50, 34, FRAME_P, 1, 1, 51, 1'b0, 1, 0, 0, -7, 0, 1'b0, 0);
    run_frame(16, 64, 48, FRAME_IDR, 0, 65535, 0, 1'b1, 2, 6, -6, 12, 1, 1'b0, 0);
    run_frame(17, 32, 32, FRAME_IDR, 0, 2, 10, 1'b1, 0, 0, 0, 0, 2, 1'b0, 0);
    run_frame(18, 64, 48, FRAME_P, 1, 2, 30, 1'b0, 0, 0, 0, 0, 3, 1'b1, 40);
    run_frame(19, 64, 48, FRAME_P, 2, 2, 30, 1'b0, 0, 0, 0, 0, 0, 1'b1, 0);
    run_frame(20, 80, 16, FRAME_P, 3, 2, 30, 1'b0, 0, 0, 0, 0, 1, 1'b0, 0);
    drain_reader();

    // CABAC I_PCM check with the small ring and a slow reader
    cabac_frames = 1'b1;
    run_frame(21, 64, 32, FRAME_IDR, 0, 9, 10, 1'b1, 0, 0, 0, 0, 1, 1'b0, 0, -1, -1, CHECK_CHANCE,
              100, 700);
    run_frame(22, 64, 32, FRAME_P, 1, 9, 10, 1'b0, 0, 0, 0, 0, 1, 1'b0, 0, -1, -1, CHECK_CHANCE,
              100, 500);
    cabac_frames = 1'b0;
    drain_reader();

    // Aborted frames, each followed by an IDR picture
    run_frame(30, 64, 48, FRAME_P, 4, 2, 30, 1'b0, 0, 0, 0, 0, 0, 1'b0, 0, 5);
    drain_reader();
    run_frame(31, 64, 48, FRAME_IDR, 0, 3, 30, 1'b1, 0, 0, 0, 0, 0, 1'b0, 0);
    run_frame(32, 64, 48, FRAME_P, 1, 3, 30, 1'b0, 0, 0, 0, 0, 2, 1'b0, 0, 1);
    drain_reader();
    run_frame(33, 64, 48, FRAME_IDR, 0, 4, 30, 1'b1, 0, 0, 0, 0, 0, 1'b0, 0);
    drain_reader();
    run_frame(34, 64, 48, FRAME_P, 1, 4, 20, 1'b0, 0, 0, 0, 0, 2, 1'b0, 0, 10);
    drain_reader();
    run_frame(35, 64, 48, FRAME_IDR, 0, 5, 30, 1'b1, 0, 0, 0, 0, 0, 1'b0, 0);
    drain_reader();

    // Reset in mid-frame, then an IDR picture from ring offset zero
    run_frame(36, 64, 48, FRAME_P, 1, 5, 30, 1'b0, 0, 0, 0, 0, 2, 1'b0, 0, -1, 7);
    run_frame(37, 64, 48, FRAME_IDR, 0, 0, 30, 1'b1, 0, 0, 0, 0, 0, 1'b0, 0);
    drain_reader();
    if (stall_cycles == 0) error("the small ring never stalled");

    // Larger ring after a pointer reset, fast reader and a stalling bus
    ring_if.reset_pointer = 1'b1;
    @(negedge clk);
    ring_if.reset_pointer = 1'b0;
    ring_size             = LARGE_RING;
    reader_restart        = 1'b1;
    s3_pause_percent      = 10;
    stream_offset         = 0;
    pause_percent         = 0;
    aw_ready_percent      = 30;
    w_ready_percent       = 40;
    @(negedge clk);
    for (int frame = 0; frame < 6; frame++) begin
      run_frame(100 + frame, 96, 64, (frame == 0) ? FRAME_IDR : FRAME_P, frame, 3, 24 + frame,
                frame == 0, 0, 0, 0, 0, frame % 4, 1'b0, 0);
    end
    run_frame(120, 96, 64, FRAME_P, 6, 3, 24, 1'b0, 0, 0, 0, 0, 2, 1'b0, 0, 20);
    drain_reader();
    run_frame(121, 96, 64, FRAME_IDR, 0, 4, 24, 1'b1, 0, 0, 0, 0, 1, 1'b0, 0);
    drain_reader();

    // CABAC: every style, levels past the CAVLC clip, cabac_zero_words, I_PCM
    // samples, an abort and a switch back to CAVLC
    cabac_frames = 1'b1;
    for (int frame = 0; frame < 6; frame++) begin
      run_frame(300 + frame, 96, 64, (frame == 0) ? FRAME_IDR : FRAME_P, frame, 5, 20 + 3 * frame,
                frame == 0, 0, 0, 0, 0, frame, 1'b0, 0);
    end
    run_frame(306, 64, 48, FRAME_IDR, 0, 6, 0, 1'b1, 0, 0, 0, 0, 2, 1'b0, 0);
    run_frame(307, 64, 48, FRAME_P, 1, 6, 51, 1'b0, 1, 0, 0, 3, 5, 1'b1, 30);
    run_frame(308, 64, 48, FRAME_P, 2, 6, 30, 1'b0, 0, 0, 0, 0, 0, 1'b0, 0, 7);
    drain_reader();
    run_frame(309, 50, 34, FRAME_IDR, 0, 7, 30, 1'b1, 0, 0, 0, 0, 4, 1'b0, 0);

    // CABAC I_PCM check: a flagged macroblock at the limit and one over it,
    // flagged runs with rewinds and early verdicts in I and P pictures, QP 0
    // with rewinds and cabac_zero_words, and an abort and a reset with
    // flagged macroblocks in the coder
    for (int frame = 0; frame < 4; frame++) begin
      run_frame(400 + frame, 64, 48, (frame % 2 == 0) ? FRAME_IDR : FRAME_P, frame % 2, 8,
                20 + frame, frame % 2 == 0, 0, 0, 0, 0, frame % 2, 1'b0, 0, -1, -1,
                (frame < 2) ? CHECK_AT_LIMIT : CHECK_OVER, 0, 0);
    end
    for (int frame = 0; frame < 6; frame++) begin
      run_frame(410 + frame, 96, 64, (frame == 0) ? FRAME_IDR : FRAME_P, frame, 9,
                16 + 2 * frame, frame == 0, 0, 0, 0, 0, frame % 2, 1'b0, 0, -1, -1, CHECK_CHANCE,
                (frame < 3) ? 100 : 60, 300 + 150 * frame);
    end
    zero_words_before = zero_words_seen;
    run_frame(420, 64, 48, FRAME_IDR, 0, 10, 0, 1'b1, 0, 0, 0, 0, 4, 1'b0, 0, -1, -1,
              CHECK_CHANCE, 100, 800);
    if (zero_words_seen == zero_words_before) error("no cabac_zero_word in the QP 0 check frame");
    if (verdicts_pcm_frame == 0) error("no rewind in the QP 0 check frame");
    run_frame(421, 64, 48, FRAME_P, 1, 10, 12, 1'b0, 0, 0, 0, 0, 1, 1'b0, 0, 6, -1,
              CHECK_CHANCE, 100, 200);
    drain_reader();
    run_frame(422, 64, 48, FRAME_IDR, 0, 11, 12, 1'b1, 0, 0, 0, 0, 1, 1'b0, 0, -1, 5,
              CHECK_CHANCE, 100, 200);
    run_frame(423, 64, 48, FRAME_IDR, 0, 0, 12, 1'b1, 0, 0, 0, 0, 1, 1'b0, 0, -1, -1,
              CHECK_CHANCE, 100, 400);
    drain_reader();
    $display("I_PCM check: %0d verdicts, %0d I_PCM, %0d normal of which %0d early",
             verdicts_total, verdicts_pcm, verdicts_normal, verdicts_early);
    $display("  last macroblock flagged %0d, rewinds after I_NxN %0d and P_Skip %0d",
             last_flagged, rewound_after_i4, rewound_after_skip);
    $display("  ring stalls with a verdict open %0d cycles, abort %0d and reset %0d with one open",
             stall_while_pending, abort_while_pending, reset_while_pending);
    if (verdicts_pcm == 0 || verdicts_normal == 0 || verdicts_early == 0)
      error("a kind of verdict was not seen");
    if (last_flagged == 0) error("no flagged last macroblock");
    if (rewound_after_i4 == 0 || rewound_after_skip == 0)
      error("no rewind after an I_NxN or a P_Skip neighbour");
    if (stall_while_pending == 0) error("the ring never stalled with a verdict open");
    if (abort_while_pending == 0 || reset_while_pending == 0)
      error("no abort or reset with a verdict open");
    if (at_limit_fits == 0 || over_limit_rewound == 0)
      error("no flagged macroblock at the limit or one over it");
    cabac_frames = 1'b0;
    run_frame(310, 50, 34, FRAME_IDR, 0, 8, 30, 1'b1, 0, 0, 0, 0, 0, 1'b0, 0);
    drain_reader();
    if (zero_words_seen == 0) error("no cabac_zero_word");
    if (cabac_counts_checked == 0) error("no CABAC bit count was checked");
    if (other_path_cycles != 0)
      error($sformatf("%0d cycles with the other entropy path's clock enabled", other_path_cycles));
    if (cabac_path_cycles == 0 || cavlc_path_cycles == 0) error("an entropy path never clocked");

    // Random picture sizes, types and content on fixed seeds
    for (int frame = 0; frame < 8; frame++) begin
      int width;
      int height;
      width  = 2 * $urandom_range(8, MAX_WIDTH < 320 ? MAX_WIDTH / 2 : 160);
      height = 2 * $urandom_range(8, 64);
      run_frame(200 + frame, width, height, (frame % 4 == 0) ? FRAME_IDR : FRAME_P, frame % 4, 6,
                $urandom_range(0, 51), frame % 4 == 0, $urandom_range(0, 2), 0, 0, $urandom_range(
                0, 24) - 12, $urandom_range(0, 3), 1'b0, 0);
    end
    drain_reader();

    repeat (50) @(negedge clk);
    if (clk_enable) error("clock enable high while idle");
    if (gated_in_frame == 0) error("the clock never stopped within a frame");
    for (int value = 0; value < 4; value++) begin
      if (prevention_seen[value] == 0)
        error($sformatf("no emulation prevention before %0d", value));
    end
    $display("%0d CABAC bit counts compared with the model's", cabac_counts_checked);
    $display("%0d CABAC frames, %0d cabac_zero_words; path clocks enabled: CAVLC %0d, CABAC %0d, other mode %0d cycles",
             cabac_frames_done, zero_words_seen, cavlc_path_cycles, cabac_path_cycles,
             other_path_cycles);
    $display("emulation prevention before 00, 01, 02, 03: %0d %0d %0d %0d", prevention_seen[0],
             prevention_seen[1], prevention_seen[2], prevention_seen[3]);
    $display("%0d ring stall cycles, clock enabled in %0d of %0d cycles, %0d gated in frames",
             stall_cycles, enable_cycles, cycle, gated_in_frame);
    $display("%0d macroblocks, %0d cycles from start to done on average", stage_count,
             stage_cycles / longint'(stage_count));
    if (header_checks == 0) error("no Hd checked");
    if (errors == 0) begin
      $display("%0d frames, %0d bytes checked in %0d cycles, %0d Hd checked", frames_done,
               bytes_checked, cycle, header_checks);
      $display("PASS %s", TEST_NAME);
      $finish;
    end else begin
      $display("FAIL %s %0d errors", TEST_NAME, errors);
      $fatal(1);
    end
  end

endmodule
