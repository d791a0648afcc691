// -----------------------------------------------------------------------------
// pav_ctrl_formal.sv
// Registers unit with free interface inputs for proofs
// -----------------------------------------------------------------------------

// Interface signals that other units drive come from ports, so the proof
// takes them as free in every cycle
module pav_ctrl_formal #(
    parameter int MAX_WIDTH      = 352,
    parameter int SEARCH_RANGE_X = 32,
    parameter int AXI_DATA_WIDTH = 64
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic       [pav_pkg::APB_ADDR_W-1:0] paddr,
    input  logic                                 psel,
    input  logic                                 penable,
    input  logic                                 pwrite,
    input  logic       [pav_pkg::APB_DATA_W-1:0] pwdata,
    input  logic       [                    3:0] pstrb,
    input  logic       [                    2:0] pprot,
    output logic       [pav_pkg::APB_DATA_W-1:0] prdata,
    output logic                                 pready,
    output logic                                 pslverr,
    output logic                                 irq,
    // Other units
    input  logic       [                    8:0] stage_done,
    input  logic       [                    8:0] stage_busy,
    input  logic                                 error,
    input  pav_pkg::axi_error_t                  error_info,
    input  logic                                 reads_idle,
    input  logic                                 writes_idle,
    input  logic       [    pav_pkg::ADDR_W-1:0] ring_write_offset,
    input  logic                                 ring_stalled,
    input  logic                                 ring_frame_done,
    input  logic       [    pav_pkg::ADDR_W-1:0] ring_frame_start_offset,
    input  logic       [pav_pkg::BYTE_COUNT_W-1:0] ring_frame_bytes,
    input  logic                                 frame_qp_valid,
    input  logic       [      pav_pkg::QP_W-1:0] frame_qp
);

  pav_frame_if frame ();
  pav_progress_if progress ();
  pav_stage_if stage_fetch ();
  pav_stage_if stage_ime ();
  pav_stage_if stage_fme ();
  pav_stage_if stage_intra ();
  pav_stage_if stage_md ();
  pav_stage_if stage_mc ();
  pav_stage_if stage_tq ();
  pav_stage_if stage_dbk ();
  pav_stage_if stage_ec ();
  pav_err_if err ();
  pav_ring_if ring ();
  pav_rc_if rc ();

  assign stage_fetch.done        = stage_done[0];
  assign stage_ime.done          = stage_done[1];
  assign stage_fme.done          = stage_done[2];
  assign stage_intra.done        = stage_done[3];
  assign stage_md.done           = stage_done[4];
  assign stage_mc.done           = stage_done[5];
  assign stage_tq.done           = stage_done[6];
  assign stage_dbk.done          = stage_done[7];
  assign stage_ec.done           = stage_done[8];
  assign stage_fetch.busy        = stage_busy[0];
  assign stage_ime.busy          = stage_busy[1];
  assign stage_fme.busy          = stage_busy[2];
  assign stage_intra.busy        = stage_busy[3];
  assign stage_md.busy           = stage_busy[4];
  assign stage_mc.busy           = stage_busy[5];
  assign stage_tq.busy           = stage_busy[6];
  assign stage_dbk.busy          = stage_busy[7];
  assign stage_ec.busy           = stage_busy[8];
  assign err.error               = error;
  assign err.info                = error_info;
  assign err.reads_idle          = reads_idle;
  assign err.writes_idle         = writes_idle;
  assign ring.write_offset       = ring_write_offset;
  assign ring.stalled            = ring_stalled;
  assign ring.frame_done         = ring_frame_done;
  assign ring.frame_start_offset = ring_frame_start_offset;
  assign ring.frame_bytes        = ring_frame_bytes;
  assign rc.frame_qp_valid       = frame_qp_valid;
  assign rc.frame_qp             = frame_qp;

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
      .frame      (frame),
      .progress   (progress),
      .stage_fetch(stage_fetch),
      .stage_ime  (stage_ime),
      .stage_fme  (stage_fme),
      .stage_intra(stage_intra),
      .stage_md   (stage_md),
      .stage_mc   (stage_mc),
      .stage_tq   (stage_tq),
      .stage_dbk  (stage_dbk),
      .stage_ec   (stage_ec),
      .err        (err),
      .ring       (ring),
      .rc         (rc)
  );

endmodule
