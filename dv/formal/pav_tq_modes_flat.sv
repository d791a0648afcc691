// -----------------------------------------------------------------------------
// pav_tq_modes_flat.sv
// Intra 4x4 mode buffer with flat ports for proofs
// -----------------------------------------------------------------------------

// The line buffer clock is the unit clock here. The gate only drops edges in
// which the buffer neither reads nor writes.
module pav_tq_modes_flat #(
    parameter int MAX_WIDTH = 1920
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     req_valid,
    output logic                                     req_ready,
    input  logic [         pav_pkg::MB_X_W-1:0]      req_mb_x,
    output logic                                     resp_valid,
    output logic [                         3:0][3:0] resp_modes,
    input  logic                                     mb_start,
    input  logic [         pav_pkg::MB_X_W-1:0]      mb_x,
    input  logic                                     avail_top,
    input  logic                                     avail_left,
    input  logic [     pav_pkg::BLOCKS_4X4-1:0][3:0] modes,
    output logic [     pav_pkg::BLOCKS_4X4-1:0]      prev_flags,
    output logic [     pav_pkg::BLOCKS_4X4-1:0][2:0] rem_modes,
    output logic [                         6:0]      mode_bits,
    input  logic                                     mb_end,
    input  logic                                     mb_intra4,
    input  logic                                     pcm_verdict
);

  pav_mode_rd_if top_modes ();

  assign top_modes.req_valid = req_valid;
  assign top_modes.req_mb_x  = req_mb_x;
  assign req_ready           = top_modes.req_ready;
  assign resp_valid          = top_modes.resp_valid;
  assign resp_modes          = top_modes.resp_modes;

  pav_tq_modes #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_modes (
      .clk       (clk),
      .line_clk  (clk),
      .rst_n     (rst_n),
      .top_modes (top_modes),
      .mb_start  (mb_start),
      .mb_x      (mb_x),
      .avail_top (avail_top),
      .avail_left(avail_left),
      .modes     (modes),
      .prev_flags(prev_flags),
      .rem_modes (rem_modes),
      .mode_bits (mode_bits),
      .mb_end     (mb_end),
      .mb_intra4  (mb_intra4),
      .pcm_verdict(pcm_verdict)
  );

endmodule
