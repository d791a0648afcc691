// -----------------------------------------------------------------------------
// pav_top.sv
// Purchase-AVC encoder top level
// -----------------------------------------------------------------------------

module pav_top #(
    parameter int MAX_WIDTH      = 1920,
    parameter int SEARCH_RANGE_X = 64,
    parameter int AXI_DATA_WIDTH = 128
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // APB4 registers
    input  logic [                11:0] paddr,
    input  logic                        psel,
    input  logic                        penable,
    input  logic                        pwrite,
    input  logic [                31:0] pwdata,
    input  logic [                 3:0] pstrb,
    input  logic [                 2:0] pprot,
    output logic [                31:0] prdata,
    output logic                        pready,
    output logic                        pslverr,
    output logic                        irq,
    // AXI4 write address
    output logic [                 3:0] m_axi_awid,
    output logic [                31:0] m_axi_awaddr,
    output logic [                 7:0] m_axi_awlen,
    output logic [                 2:0] m_axi_awsize,
    output logic [                 1:0] m_axi_awburst,
    output logic                        m_axi_awlock,
    output logic [                 3:0] m_axi_awcache,
    output logic [                 2:0] m_axi_awprot,
    output logic                        m_axi_awvalid,
    input  logic                        m_axi_awready,
    // AXI4 write data
    output logic [  AXI_DATA_WIDTH-1:0] m_axi_wdata,
    output logic [AXI_DATA_WIDTH/8-1:0] m_axi_wstrb,
    output logic                        m_axi_wlast,
    output logic                        m_axi_wvalid,
    input  logic                        m_axi_wready,
    // AXI4 write response
    input  logic [                 3:0] m_axi_bid,
    input  logic [                 1:0] m_axi_bresp,
    input  logic                        m_axi_bvalid,
    output logic                        m_axi_bready,
    // AXI4 read address
    output logic [                 3:0] m_axi_arid,
    output logic [                31:0] m_axi_araddr,
    output logic [                 7:0] m_axi_arlen,
    output logic [                 2:0] m_axi_arsize,
    output logic [                 1:0] m_axi_arburst,
    output logic                        m_axi_arlock,
    output logic [                 3:0] m_axi_arcache,
    output logic [                 2:0] m_axi_arprot,
    output logic                        m_axi_arvalid,
    input  logic                        m_axi_arready,
    // AXI4 read data
    input  logic [                 3:0] m_axi_rid,
    input  logic [  AXI_DATA_WIDTH-1:0] m_axi_rdata,
    input  logic [                 1:0] m_axi_rresp,
    input  logic                        m_axi_rlast,
    input  logic                        m_axi_rvalid,
    output logic                        m_axi_rready
);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------

  localparam int MIN_WIDTH = 352;
  localparam int MAX_WIDTH_LIMIT = 2048;

  if (MAX_WIDTH < MIN_WIDTH || MAX_WIDTH > MAX_WIDTH_LIMIT) begin : g_bad_max_width
    $error("MAX_WIDTH must be 352 to 2048");
  end
  if (SEARCH_RANGE_X != 32 && SEARCH_RANGE_X != 64) begin : g_bad_search_range
    $error("SEARCH_RANGE_X must be 32 or 64");
  end
  if (AXI_DATA_WIDTH != 64 && AXI_DATA_WIDTH != 128) begin : g_bad_data_width
    $error("AXI_DATA_WIDTH must be 64 or 128");
  end

  // ---------------------------------------------------------------------------
  // Unit interfaces
  // ---------------------------------------------------------------------------

  pav_frame_if u_frame_if ();
  pav_progress_if u_progress_if ();
  pav_err_if u_err_if ();
  pav_ring_if u_ring_if ();
  pav_rc_if u_rc_if ();

  pav_stage_if u_stage_fetch ();
  pav_stage_if u_stage_ime ();
  pav_stage_if u_stage_fme ();
  pav_stage_if u_stage_intra ();
  pav_stage_if u_stage_md ();
  pav_stage_if u_stage_mc ();
  pav_stage_if u_stage_tq ();
  pav_stage_if u_stage_dbk ();
  pav_stage_if u_stage_ec ();

  pav_axi_rd_if #(.DATA_W(AXI_DATA_WIDTH)) u_rd_win_luma ();
  pav_axi_rd_if #(.DATA_W(AXI_DATA_WIDTH)) u_rd_win_chroma ();
  pav_axi_rd_if #(.DATA_W(AXI_DATA_WIDTH)) u_rd_src_luma ();
  pav_axi_rd_if #(.DATA_W(AXI_DATA_WIDTH)) u_rd_src_chroma ();
  pav_axi_wr_if #(.DATA_W(AXI_DATA_WIDTH)) u_wr_recon ();
  pav_axi_wr_if #(.DATA_W(AXI_DATA_WIDTH)) u_wr_bitstream ();

  pav_win_rd_if u_win_ime ();
  pav_win_rd_if u_win_fme ();
  pav_win_rd_if u_win_mc ();
  pav_dec_rd_if u_dec_ime ();
  pav_src_rd_if u_src_ime ();
  pav_src_rd_if u_src_fme ();
  pav_src_rd_if u_src_intra ();
  pav_src_rd_if u_src_tq ();

  pav_skip_if u_skip_if ();
  pav_ime_out_if u_ime_out_if ();
  pav_s2_out_if u_s2_out_if ();
  pav_line_rd_if u_line_if ();
  pav_mode_rd_if u_mode_if ();
  pav_decision_if u_decision_if ();
  pav_pred_if u_pred_if ();
  pav_recon_if u_recon_if ();
  pav_syntax_if u_syntax_if ();
  pav_verdict_if u_verdict_if ();

  // ---------------------------------------------------------------------------
  // Registers and job control
  // ---------------------------------------------------------------------------

  pav_ctrl #(
      .MAX_WIDTH     (MAX_WIDTH),
      .SEARCH_RANGE_X(SEARCH_RANGE_X),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) u_ctrl (
      .clk        (clk),
      .rst_n      (rst_n),
      .paddr      (paddr),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .irq        (irq),
      .frame      (u_frame_if.ctrl),
      .progress   (u_progress_if.ctrl),
      .stage_fetch(u_stage_fetch.ctrl),
      .stage_ime  (u_stage_ime.ctrl),
      .stage_fme  (u_stage_fme.ctrl),
      .stage_intra(u_stage_intra.ctrl),
      .stage_md   (u_stage_md.ctrl),
      .stage_mc   (u_stage_mc.ctrl),
      .stage_tq   (u_stage_tq.ctrl),
      .stage_dbk  (u_stage_dbk.ctrl),
      .stage_ec   (u_stage_ec.ctrl),
      .err        (u_err_if.ctrl),
      .ring       (u_ring_if.regs),
      .rc         (u_rc_if.ctrl)
  );

  // ---------------------------------------------------------------------------
  // AXI engine
  // ---------------------------------------------------------------------------

  pav_axi #(
      .DATA_W(AXI_DATA_WIDTH)
  ) u_axi (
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
      .frame        (u_frame_if.unit),
      .rd_win_luma  (u_rd_win_luma.engine),
      .rd_win_chroma(u_rd_win_chroma.engine),
      .rd_src_luma  (u_rd_src_luma.engine),
      .rd_src_chroma(u_rd_src_chroma.engine),
      .wr_recon     (u_wr_recon.engine),
      .wr_bitstream (u_wr_bitstream.engine),
      .err          (u_err_if.engine)
  );

  // ---------------------------------------------------------------------------
  // S1: source fetch, search window and integer search
  // ---------------------------------------------------------------------------

  pav_wcache #(
      .MAX_WIDTH     (MAX_WIDTH),
      .SEARCH_RANGE_X(SEARCH_RANGE_X),
      .DATA_W        (AXI_DATA_WIDTH)
  ) u_wcache (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame        (u_frame_if.unit),
      .progress     (u_progress_if.unit),
      .stage        (u_stage_fetch.unit),
      .rd_win_luma  (u_rd_win_luma.client),
      .rd_win_chroma(u_rd_win_chroma.client),
      .rd_src_luma  (u_rd_src_luma.client),
      .rd_src_chroma(u_rd_src_chroma.client),
      .win_ime      (u_win_ime.cache),
      .win_fme      (u_win_fme.cache),
      .win_mc       (u_win_mc.cache),
      .dec_ime      (u_dec_ime.cache),
      .src_ime      (u_src_ime.buffer),
      .src_fme      (u_src_fme.buffer),
      .src_intra    (u_src_intra.buffer),
      .src_tq       (u_src_tq.buffer)
  );

  pav_ime #(
      .SEARCH_RANGE_X(SEARCH_RANGE_X)
  ) u_ime (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(u_frame_if.unit),
      .stage(u_stage_ime.unit),
      .win  (u_win_ime.reader),
      .dec  (u_dec_ime.reader),
      .src  (u_src_ime.reader),
      .skip (u_skip_if.ime),
      .rc   (u_rc_if.s1),
      .out  (u_ime_out_if.producer)
  );

  // ---------------------------------------------------------------------------
  // S2: fractional search and intra search
  // ---------------------------------------------------------------------------

  pav_fme #(
      .SEARCH_RANGE_X(SEARCH_RANGE_X)
  ) u_fme (
      .clk    (clk),
      .rst_n  (rst_n),
      .frame  (u_frame_if.unit),
      .stage  (u_stage_fme.unit),
      .win    (u_win_fme.reader),
      .src    (u_src_fme.reader),
      .ime_out(u_ime_out_if.consumer),
      .out    (u_s2_out_if.fme_producer)
  );

  pav_intra u_intra (
      .clk      (clk),
      .rst_n    (rst_n),
      .frame    (u_frame_if.unit),
      .stage    (u_stage_intra.unit),
      .src      (u_src_intra.reader),
      .line     (u_line_if.reader),
      .top_modes(u_mode_if.reader),
      .ime_out  (u_ime_out_if.consumer),
      .out      (u_s2_out_if.intra_producer)
  );

  // ---------------------------------------------------------------------------
  // S3: decision, motion compensation, transform and reconstruction
  // ---------------------------------------------------------------------------

  pav_md #(
      .MAX_WIDTH     (MAX_WIDTH),
      .SEARCH_RANGE_X(SEARCH_RANGE_X)
  ) u_md (
      .clk     (clk),
      .rst_n   (rst_n),
      .frame   (u_frame_if.unit),
      .stage   (u_stage_md.unit),
      .skip    (u_skip_if.md),
      .ime_out (u_ime_out_if.consumer),
      .s2_out  (u_s2_out_if.consumer),
      .decision(u_decision_if.md),
      .verdict (u_verdict_if.unit)
  );

  pav_mc #(
      .SEARCH_RANGE_X(SEARCH_RANGE_X)
  ) u_mc (
      .clk     (clk),
      .rst_n   (rst_n),
      .frame   (u_frame_if.unit),
      .stage   (u_stage_mc.unit),
      .win     (u_win_mc.reader),
      .decision(u_decision_if.mc),
      .pred    (u_pred_if.mc)
  );

  pav_tq #(
      .MAX_WIDTH     (MAX_WIDTH),
      .SEARCH_RANGE_X(SEARCH_RANGE_X)
  ) u_tq (
      .clk      (clk),
      .rst_n    (rst_n),
      .frame    (u_frame_if.unit),
      .stage    (u_stage_tq.unit),
      .src      (u_src_tq.reader),
      .decision (u_decision_if.tq),
      .pred     (u_pred_if.tq),
      .line     (u_line_if.buffer),
      .top_modes(u_mode_if.buffer),
      .recon    (u_recon_if.tq),
      .syntax   (u_syntax_if.s3),
      .verdict  (u_verdict_if.unit)
  );

  // ---------------------------------------------------------------------------
  // S4: deblocking and entropy coding
  // ---------------------------------------------------------------------------

  pav_dbk #(
      .MAX_WIDTH(MAX_WIDTH),
      .DATA_W   (AXI_DATA_WIDTH)
  ) u_dbk (
      .clk    (clk),
      .rst_n  (rst_n),
      .frame  (u_frame_if.unit),
      .stage  (u_stage_dbk.unit),
      .recon  (u_recon_if.dbk),
      .verdict(u_verdict_if.unit),
      .wr     (u_wr_recon.client)
  );

  pav_ec #(
      .MAX_WIDTH(MAX_WIDTH),
      .DATA_W   (AXI_DATA_WIDTH)
  ) u_ec (
      .clk    (clk),
      .rst_n  (rst_n),
      .frame  (u_frame_if.unit),
      .stage  (u_stage_ec.unit),
      .syntax (u_syntax_if.ec),
      .verdict(u_verdict_if.ec),
      .wr     (u_wr_bitstream.client),
      .ring   (u_ring_if.writer),
      .rc     (u_rc_if.ec)
  );

  // ---------------------------------------------------------------------------
  // Rate control
  // ---------------------------------------------------------------------------

  pav_rc u_rc (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(u_frame_if.unit),
      .rc   (u_rc_if.rc)
  );

endmodule
