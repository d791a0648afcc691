// -----------------------------------------------------------------------------
// pav_rc.sv
// Rate control, frame and macroblock QP
// -----------------------------------------------------------------------------

module pav_rc
  import pav_rc_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          pav_frame_if.unit frame,
          pav_rc_if.rc      rc
);

  logic clk_unit;
  logic clock_enable;
  logic frame_busy;
  logic mb_busy;

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------

  assign clock_enable = frame_busy || mb_busy || rc.frame_qp_req || frame.frame_start ||
      frame.abort || rc.frame_bits_valid || rc.hdr_bits_valid || rc.mb_bits_valid || rc.mb_qp_req;

  pav_clk_gate u_clk_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (clock_enable),
      .test_enable(1'b0),
      .clk_gated  (clk_unit)
  );

  // ---------------------------------------------------------------------------
  // Frame model
  // ---------------------------------------------------------------------------

  logic                           rate_on;
  logic        [    TARGET_W-1:0] mb_target;
  logic        [   PRODUCT_W-1:0] target_total;
  logic        [RATE_TOTAL_W-1:0] rate_total;
  logic                           prepared;
  logic        [  COUNT_MB_W-1:0] mb_count;
  logic signed [     LIMIT_W-1:0] hard_limit;

  assign mb_count = COUNT_MB_W'(frame.cfg.width_mbs * frame.cfg.height_mbs);

  pav_rc_frame u_frame (
      .clk         (clk_unit),
      .rst_n       (rst_n),
      .qp_req      (rc.frame_qp_req),
      .req_type    (rc.frame_type),
      .req_coding  (rc.coding),
      .qp_valid    (rc.frame_qp_valid),
      .qp          (rc.frame_qp),
      .frame_start (frame.frame_start),
      .abort       (frame.abort),
      .mb_count    (mb_count),
      .bits_valid  (rc.frame_bits_valid),
      .bits        (rc.frame_bits),
      .skipped     (COUNT_MB_W'(rc.frame_skipped)),
      .filler_valid(rc.filler_valid),
      .filler_bytes(rc.filler_bytes),
      .rate_on     (rate_on),
      .mb_target   (mb_target),
      .target_total(target_total),
      .rate_total  (rate_total),
      .hard_limit  (hard_limit),
      .prepared    (prepared),
      .busy        (frame_busy)
  );

  // ---------------------------------------------------------------------------
  // Macroblock QP
  // ---------------------------------------------------------------------------

  pav_rc_mb u_mb (
      .clk           (clk_unit),
      .rst_n         (rst_n),
      .frame_start   (frame.frame_start),
      .abort_frame   (frame.abort),
      .cfg           (frame.cfg),
      .rate_on       (rate_on),
      .mb_target     (mb_target),
      .target_total  (target_total),
      .rate_total    (rate_total),
      .prepared      (prepared),
      .mb_count      (mb_count),
      .hard_limit    (hard_limit),
      .hdr_bits_valid(rc.hdr_bits_valid),
      .hdr_bits      (rc.hdr_bits),
      .bits_valid    (rc.mb_bits_valid),
      .bits          (rc.mb_bits),
      .qp_req        (rc.mb_qp_req),
      .qp_pos        (rc.mb_qp_pos),
      .qp_valid      (rc.mb_qp_valid),
      .qp            (rc.mb_qp),
      .force_intra   (rc.mb_force_intra),
      .forced        (rc.mb_forced),
      .refresh_on    (rc.refresh_on),
      .refresh_mb_x  (rc.refresh_column),
      .busy          (mb_busy)
  );

  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{frame.frame_active};
  // verilator lint_on UNUSEDSIGNAL

endmodule
