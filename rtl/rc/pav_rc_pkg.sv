// -----------------------------------------------------------------------------
// pav_rc_pkg.sv
// Rate control widths and constants
// -----------------------------------------------------------------------------

package pav_rc_pkg;

  /* verilator lint_off UNUSEDPARAM */

  // Bit rate, CPB size and frame rate fields
  localparam int RATE_W = 32;
  localparam int FPS_W = 8;

  // Buffer level and targets, all in bits times the frame rate
  localparam int BUFFER_W = 52;
  localparam int TARGET_W = 35;
  localparam int COUNT_MB_W = 15;
  localparam int PRODUCT_W = TARGET_W + COUNT_MB_W;
  localparam int RATE_TOTAL_W = FPS_W + COUNT_MB_W;

  // One-second history of picture sizes
  localparam int HISTORY_DEPTH = 256;
  localparam int HISTORY_ADDR_W = 8;
  localparam int HISTORY_SUM_W = 40;

  // Macroblock QP delay
  localparam int MB_DELAY = 8;

  // Frame QP steps, X = 64 F b against multiples of the target. 102, 72 and
  // 40 are taken as 2 x 51, 8 x 9 and 8 x 5.
  localparam int STEP_UP3 = 102;
  localparam int STEP_UP2 = 81;
  localparam int STEP_UP1 = 72;
  localparam int STEP_DOWN3 = 40;
  localparam int STEP_DOWN2 = 51;
  localparam int STEP_DOWN1 = 57;

  // Frame bit limit: reserves a(k), bound Rmax and the widths of the budget.
  // The budget is kept doubled, so the reserves enter three times.
  localparam int RESERVE_SKIP = 8;
  localparam int RESERVE_INTRA = 96;
  localparam int RESERVE_LAST = 8;
  localparam int RMAX_FLOOR = 3200;
  localparam int QP_LIFTED = 51;
  localparam int RMAX_W = 16;
  localparam int LIMIT_W = BUFFER_W + 4;
  localparam int RESERVE_W = 24;
  localparam int DEMAND_W = 34;
  localparam int DEMAND_SCALED_W = DEMAND_W + FPS_W;

  // Smallest filler, one byte of payload in a filler data NAL unit
  localparam int FILLER_MIN_BITS = 56;

  /* verilator lint_on UNUSEDPARAM */

endpackage
