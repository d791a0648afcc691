// -----------------------------------------------------------------------------
// pav_ec_cabac_bin_pkg.sv
// CABAC binarizer contexts and element descriptors
// -----------------------------------------------------------------------------

package pav_ec_cabac_bin_pkg;
  import pav_pkg::*;
  import pav_ec_pkg::*;

  // The package is read by builds that do not instantiate the binarizer
  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int FIXED_BINS = 8;  // mb_type of an I_16x16 macroblock in a P slice
  localparam int FIXED_COUNT_W = 4;
  localparam int UNARY_W = 6;  // mb_qp_delta maps to at most 52 ones
  localparam int UNARY_CTXS = 5;  // bins 0 to 3, then every later bin
  localparam int SUFFIX_W = 16;
  localparam int SUFFIX_K_W = 5;
  localparam int POSITION_W = 4;
  localparam int ABS_MVD_W = 6;
  localparam logic [ABS_MVD_W-1:0] ABS_MVD_MAX = 6'd33;  // sums above 32 all select one context

  // ---------------------------------------------------------------------------
  // ctxIdxOffset and ctxBlockCatOffset
  // ---------------------------------------------------------------------------

  localparam logic [CTX_INDEX_W-1:0] CTX_TYPE_I = 9'd3;
  localparam logic [CTX_INDEX_W-1:0] CTX_SKIP = 9'd11;
  localparam logic [CTX_INDEX_W-1:0] CTX_TYPE_P_PREFIX = 9'd14;
  localparam logic [CTX_INDEX_W-1:0] CTX_TYPE_P_SUFFIX = 9'd17;
  localparam logic [CTX_INDEX_W-1:0] CTX_SUB_TYPE = 9'd21;
  localparam logic [CTX_INDEX_W-1:0] CTX_MVD_X = 9'd40;
  localparam logic [CTX_INDEX_W-1:0] CTX_MVD_Y = 9'd47;
  localparam logic [CTX_INDEX_W-1:0] CTX_QP_DELTA = 9'd60;
  localparam logic [CTX_INDEX_W-1:0] CTX_CHROMA_MODE = 9'd64;
  localparam logic [CTX_INDEX_W-1:0] CTX_PREV_MODE = 9'd68;
  localparam logic [CTX_INDEX_W-1:0] CTX_REM_MODE = 9'd69;
  localparam logic [CTX_INDEX_W-1:0] CTX_CBP_LUMA = 9'd73;
  localparam logic [CTX_INDEX_W-1:0] CTX_CBP_CHROMA = 9'd77;
  localparam logic [CTX_INDEX_W-1:0] CTX_CODED_FLAG = 9'd85;
  localparam logic [CTX_INDEX_W-1:0] CTX_SIGNIFICANT = 9'd105;
  localparam logic [CTX_INDEX_W-1:0] CTX_LAST = 9'd166;
  localparam logic [CTX_INDEX_W-1:0] CTX_LEVEL = 9'd227;

  // Residual block categories, ctxBlockCat
  typedef enum logic [2:0] {
    CAT_LUMA_DC   = 3'd0,
    CAT_LUMA_AC   = 3'd1,
    CAT_LUMA_4X4  = 3'd2,
    CAT_CHROMA_DC = 3'd3,
    CAT_CHROMA_AC = 3'd4
  } block_cat_e;

  // ---------------------------------------------------------------------------
  // Macroblock steps, one descriptor each
  // ---------------------------------------------------------------------------

  localparam int STEP_W = 6;
  localparam int STEPS = 35;
  localparam logic [STEP_W-1:0] STEP_SLICE_START = 6'd0;
  localparam logic [STEP_W-1:0] STEP_SKIP = 6'd1;
  localparam logic [STEP_W-1:0] STEP_MB_TYPE = 6'd2;
  localparam logic [STEP_W-1:0] STEP_SUB_TYPE = 6'd3;
  localparam logic [STEP_W-1:0] STEP_INTRA4 = 6'd4;  // sixteen steps in coding order
  localparam logic [STEP_W-1:0] STEP_CHROMA_MODE = 6'd20;
  localparam logic [STEP_W-1:0] STEP_MVD = 6'd21;  // eight steps, x then y per partition
  localparam logic [STEP_W-1:0] STEP_CBP = 6'd29;
  localparam logic [STEP_W-1:0] STEP_QP_DELTA = 6'd30;
  localparam logic [STEP_W-1:0] STEP_END_OF_SLICE = 6'd31;  // residual blocks come first
  localparam logic [STEP_W-1:0] STEP_MB_END = 6'd32;
  localparam logic [STEP_W-1:0] STEP_SLICE_ALIGN = 6'd33;
  localparam logic [STEP_W-1:0] STEP_NONE = 6'd34;

  // ---------------------------------------------------------------------------
  // Element descriptors
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                   terminate;
    logic                   value;
    logic [CTX_INDEX_W-1:0] ctx_index;
  } fixed_bin_t;

  // Bins of one element in this order: a list of fixed bins, a unary prefix
  // with a context per bin, an Exp-Golomb suffix in bypass, a sign in bypass,
  // a significance map, and one element or engine start for the coder
  typedef struct packed {
    logic [FIXED_COUNT_W-1:0]                  fixed_count;
    fixed_bin_t [FIXED_BINS-1:0]               fixed;
    logic                                      unary;
    logic [UNARY_W-1:0]                        ones;
    logic                                      truncated;   // no closing zero
    logic [UNARY_CTXS-1:0][CTX_INDEX_W-1:0]    unary_ctx;
    logic                                      suffix;      // follows a unary prefix only
    logic [SUFFIX_K_W-1:0]                     suffix_k;
    logic [SUFFIX_W-1:0]                       suffix_value;
    logic                                      sign;
    logic                                      sign_value;
    logic                                      map;
    logic [BLOCKS_4X4-1:0]                     map_mask;
    logic [POSITION_W-1:0]                     map_last;
    logic [POSITION_W-1:0]                     map_end;     // numDecodAbsLevel - 1
    logic                                      map_chroma_dc;
    logic [CTX_INDEX_W-1:0]                    significant_base;
    logic [CTX_INDEX_W-1:0]                    last_base;
    logic                                      pass;
    bin_kind_e                                 pass_kind;
    element_t                                  pass_element;
    logic                                      trial;
  } desc_t;

  // ---------------------------------------------------------------------------
  // Neighbour state, the edge a macroblock shares with the one to its right or below
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                            skip;
    logic                            pcm;
    logic                            intra4;
    logic                            chroma_nonzero;   // intra, not I_PCM, chroma mode not DC
    logic [1:0]                      cbp_luma;         // 8x8 blocks along the edge
    logic [1:0]                      cbp_chroma;
    logic                            luma_dc_coded;
    logic [3:0]                      luma_coded;       // 4x4 blocks along the edge
    logic [1:0]                      chroma_dc_coded;
    logic [1:0][1:0]                 chroma_ac_coded;  // per component, blocks along the edge
    logic [3:0][ABS_MVD_W-1:0]       mvd_x;
    logic [3:0][ABS_MVD_W-1:0]       mvd_y;
  } nbr_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic logic [ABS_MVD_W-1:0] abs_mvd(input logic signed [MVD_W-1:0] value);
    logic [MVD_W-1:0] magnitude;
    magnitude = unsigned'(value[MVD_W-1] ? MVD_W'(-value) : MVD_W'(value));
    if (magnitude >= MVD_W'(ABS_MVD_MAX)) return ABS_MVD_MAX;
    return ABS_MVD_W'(magnitude);
  endfunction

  function automatic fixed_bin_t decision(input logic [CTX_INDEX_W-1:0] ctx_index,
                                          input logic value);
    fixed_bin_t result;
    result.terminate = 1'b0;
    result.value     = value;
    result.ctx_index = ctx_index;
    return result;
  endfunction

  function automatic fixed_bin_t terminate(input logic value);
    fixed_bin_t result;
    result.terminate = 1'b1;
    result.value     = value;
    result.ctx_index = CTX_TERMINATE;
    return result;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
