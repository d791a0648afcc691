// -----------------------------------------------------------------------------
// pav_mode_rd_if.sv
// Final intra 4x4 modes of the row above
// -----------------------------------------------------------------------------

// Returns the final intra 4x4 modes of the bottom block row of the macroblock
// above column mb_x, left to right, or mode 2 (DC) for each block when that
// macroblock is not I_NxN. Responses return in request order.
interface pav_mode_rd_if;
  import pav_pkg::*;

  logic                   req_valid;
  logic                   req_ready;
  logic [MB_X_W-1:0]      req_mb_x;
  logic                   resp_valid;
  logic [       3:0][3:0] resp_modes;

  modport reader(
      output req_valid,
      input req_ready,
      output req_mb_x,
      input resp_valid,
      input resp_modes
  );
  modport buffer(
      input req_valid,
      output req_ready,
      input req_mb_x,
      output resp_valid,
      output resp_modes
  );
endinterface
