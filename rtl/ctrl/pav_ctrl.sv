// -----------------------------------------------------------------------------
// pav_ctrl.sv
// Registers, job control and pipeline control
// -----------------------------------------------------------------------------

module pav_ctrl #(
    parameter int MAX_WIDTH      = 1920,
    parameter int SEARCH_RANGE_X = 64,
    parameter int AXI_DATA_WIDTH = 128
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                [pav_pkg::APB_ADDR_W-1:0] paddr,
    input  logic                                          psel,
    input  logic                                          penable,
    input  logic                                          pwrite,
    input  logic                [pav_pkg::APB_DATA_W-1:0] pwdata,
    input  logic                [                    3:0] pstrb,
    input  logic                [                    2:0] pprot,
    output logic                [pav_pkg::APB_DATA_W-1:0] prdata,
    output logic                                          pready,
    output logic                                          pslverr,
    output logic                                          irq,
           pav_frame_if.ctrl                              frame,
           pav_progress_if.ctrl                           progress,
           pav_stage_if.ctrl                              stage_fetch,
           pav_stage_if.ctrl                              stage_ime,
           pav_stage_if.ctrl                              stage_fme,
           pav_stage_if.ctrl                              stage_intra,
           pav_stage_if.ctrl                              stage_md,
           pav_stage_if.ctrl                              stage_mc,
           pav_stage_if.ctrl                              stage_tq,
           pav_stage_if.ctrl                              stage_dbk,
           pav_stage_if.ctrl                              stage_ec,
           pav_err_if.ctrl                                err,
           pav_ring_if.regs                               ring,
           pav_rc_if.ctrl                                 rc
);
  import pav_pkg::*;

  localparam int JOB_COUNT_W = $clog2(JOB_DEPTH + 1);
  localparam int STATUS_COUNT_W = $clog2(STATUS_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------

  logic                         job_push;
  logic                         job_pop;
  job_t                         job_staged;
  job_t                         job_head;
  logic                         job_empty;
  logic                         job_full;
  logic    [   JOB_COUNT_W-1:0] job_count;

  logic                         status_push;
  logic                         status_pop;
  status_t                      status_record;
  status_t                      status_head;
  logic                         status_empty;
  logic                         status_full;
  logic    [STATUS_COUNT_W-1:0] status_count;
  logic    [STATUS_COUNT_W-1:0] status_reserved;

  pav_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (job_push),
      .push_data(job_staged),
      .pop      (job_pop),
      .pop_data (job_head),
      .empty    (job_empty),
      .full     (job_full),
      .count    (job_count)
  );

  pav_fifo #(
      .WIDTH($bits(status_t)),
      .DEPTH(STATUS_DEPTH)
  ) u_status_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (status_push),
      .push_data(status_record),
      .pop      (status_pop),
      .pop_data (status_head),
      .empty    (status_empty),
      .full     (status_full),
      .count    (status_count)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  logic       seq_busy;
  logic       enable;
  logic       error_capture;
  axi_error_t error_info;

  pav_ctrl_regs #(
      .MAX_WIDTH     (MAX_WIDTH),
      .SEARCH_RANGE_X(SEARCH_RANGE_X),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .job_full          (job_full),
      .job_empty         (job_empty),
      .job_count         (job_count),
      .job_push          (job_push),
      .job_staged        (job_staged),
      .status_empty      (status_empty),
      .status_count      (status_count),
      .status_head       (status_head),
      .status_pop        (status_pop),
      .seq_busy          (seq_busy),
      .frame_ended       (status_push),
      .frame_error       (status_record.axi_error),
      .error_capture     (error_capture),
      .error_info        (error_info),
      .enable            (enable),
      .ring_write_offset (ring.write_offset),
      .ring_stalled      (ring.stalled),
      .ring_base         (ring.base),
      .ring_size         (ring.size),
      .ring_read_offset  (ring.read_offset),
      .ring_reset_pointer(ring.reset_pointer)
  );

  // ---------------------------------------------------------------------------
  // Frame sequencing
  // ---------------------------------------------------------------------------

  logic frame_coded;
  logic ec_last_started;
  logic units_idle;
  logic pipe_frame_start;
  logic pipe_abort;
  logic pipe_running;

  // A unit may still be dropping its work when the AXI manager is idle after
  // an abort, so the frame also waits for every unit to go idle before it ends
  assign units_idle = !(stage_fetch.busy || stage_ime.busy || stage_fme.busy || stage_intra.busy ||
                        stage_md.busy || stage_mc.busy || stage_tq.busy || stage_dbk.busy ||
                        stage_ec.busy);

  pav_ctrl_seq u_seq (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .enable                 (enable),
      .job_empty              (job_empty),
      .job_head               (job_head),
      .job_pop                (job_pop),
      .status_count           (status_count),
      .status_push            (status_push),
      .status_record          (status_record),
      .status_reserved        (status_reserved),
      .ring_frame_start_offset(ring.frame_start_offset),
      .ring_stalled           (ring.stalled),
      .ring_frame_done        (ring.frame_done),
      .ring_frame_bytes       (ring.frame_bytes),
      .frame_coded            (frame_coded),
      .ec_last_started        (ec_last_started),
      .units_idle             (units_idle),
      .pipe_frame_start       (pipe_frame_start),
      .pipe_abort             (pipe_abort),
      .pipe_running           (pipe_running),
      .busy                   (seq_busy),
      .error_capture          (error_capture),
      .error_info             (error_info),
      .frame                  (frame),
      .rc                     (rc),
      .err                    (err)
  );

  // ---------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------

  pav_ctrl_pipe u_pipe (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (pipe_frame_start),
      .abort          (pipe_abort),
      .running        (pipe_running),
      .width_mbs      (frame.cfg.width_mbs),
      .height_mbs     (frame.cfg.height_mbs),
      .stage_fetch    (stage_fetch),
      .stage_ime      (stage_ime),
      .stage_fme      (stage_fme),
      .stage_intra    (stage_intra),
      .stage_md       (stage_md),
      .stage_mc       (stage_mc),
      .stage_tq       (stage_tq),
      .stage_dbk      (stage_dbk),
      .stage_ec       (stage_ec),
      .progress       (progress),
      .frame_coded    (frame_coded),
      .ec_last_started(ec_last_started)
  );

  // verilator lint_off UNUSEDSIGNAL
  // The protection type is ignored, and the status queue never fills past its reservations
  logic unused;
  assign unused = ^{pprot, status_full};
  // verilator lint_on UNUSEDSIGNAL

endmodule
