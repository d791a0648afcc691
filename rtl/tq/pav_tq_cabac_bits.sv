// -----------------------------------------------------------------------------
// pav_tq_cabac_bits.sv
// CABAC length bound of one residual block
// -----------------------------------------------------------------------------

// A context-coded bin counts 6 and a bypass bin 1. The block holds its
// coded_block_flag, the significance map up to the last level, and per level
// the prefix of coeff_abs_level_minus1, its Exp-Golomb suffix and the sign.
module pav_tq_cabac_bits
  import pav_tq_pkg::*;
#(
    parameter int BOUND_W = 12
) (
    input logic clk,
    input logic rst_n,

    // Luma 4x4 words hold AC levels only (intra 16x16)
    input logic luma_ac_only,

    // Level words in scan order
    input logic                                    in_valid,
    input logic [pav_pkg::SYNTAX_WORD_INDEX_W-1:0] in_word,
    input logic [      pav_pkg::SYNTAX_WORD_W-1:0] in_levels,

    // Block results in input order
    output logic                                    out_valid,
    output logic [pav_pkg::SYNTAX_WORD_INDEX_W-1:0] out_word,
    output logic [                     BOUND_W-1:0] out_bits,
    output logic                                    busy
);

  localparam int WORD_INDEX_W = pav_pkg::SYNTAX_WORD_INDEX_W;
  localparam int POS_W = 4;
  localparam int WEIGHT_W = 7;
  localparam int SUM_W = 11;
  localparam int CONTEXT_BITS = 6;
  localparam int PREFIX_MAX = 14;  // uCoff of coeff_abs_level_minus1
  localparam int CHROMA_DC_LAST = 3;

  // ---------------------------------------------------------------------------
  // Level weight: prefix bins, sign and suffix
  // ---------------------------------------------------------------------------
  function automatic logic [WEIGHT_W-1:0] level_weight(input logic signed [LEVEL_W-1:0] level);
    logic [LEVEL_W-1:0] magnitude;
    logic [LEVEL_W-1:0] suffix_code;
    logic [WEIGHT_W-1:0] weight;
    logic [3:0] top;
    magnitude = unsigned'(level[LEVEL_W-1] ? LEVEL_W'(-level) : LEVEL_W'(level));
    if (magnitude <= unsigned'(LEVEL_W'(PREFIX_MAX))) begin
      // magnitude - 1 ones and a zero, then the sign
      weight = unsigned'(WEIGHT_W'(CONTEXT_BITS)) * WEIGHT_W'(magnitude) + 1'b1;
    end else begin
      // EG0 suffix of magnitude - 15 has 2 * floor(log2(magnitude - 14)) + 1 bins
      suffix_code = magnitude - unsigned'(LEVEL_W'(PREFIX_MAX));
      top = '0;
      for (int bit_index = 0; bit_index < LEVEL_W; bit_index++) begin
        if (suffix_code[bit_index]) begin
          top = unsigned'(4'(bit_index));
        end
      end
      weight = unsigned'(WEIGHT_W'(CONTEXT_BITS * PREFIX_MAX)) + WEIGHT_W'({top, 1'b1}) + 1'b1;
    end
    return weight;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage A, weights and flags per position
  // ---------------------------------------------------------------------------
  logic                    a_valid;
  logic [WORD_INDEX_W-1:0] a_word;
  logic                    a_ac;
  logic                    a_chroma_dc;
  logic [  BLOCK_SIZE-1:0] a_nonzero;
  logic [    WEIGHT_W-1:0] a_weight    [BLOCK_SIZE];

  always_ff @(posedge clk) begin
    for (int pos = 0; pos < BLOCK_SIZE; pos++) begin
      logic signed [LEVEL_W-1:0] level;
      level = $signed(in_levels[LEVEL_W*pos+:LEVEL_W]);
      a_nonzero[pos] <= (level != '0);
      a_weight[pos]  <= (level != '0) ? level_weight(level) : '0;
    end
    a_word <= in_word;
    a_chroma_dc <= (in_word == unsigned'(WORD_INDEX_W'(pav_pkg::SYN_CB_DC))) ||
        (in_word == unsigned'(WORD_INDEX_W'(pav_pkg::SYN_CR_DC)));
    a_ac <= (in_word >= unsigned'(WORD_INDEX_W'(pav_pkg::SYN_CB_AC0))) ||
        (luma_ac_only && (in_word >= unsigned'(WORD_INDEX_W'(pav_pkg::SYN_LUMA_AC0))) &&
         (in_word < unsigned'(WORD_INDEX_W'(pav_pkg::SYN_CB_DC))));
  end

  // ---------------------------------------------------------------------------
  // Stage B, level sum and significance map bins
  // ---------------------------------------------------------------------------
  logic                    b_valid;
  logic [WORD_INDEX_W-1:0] b_word;
  logic [       SUM_W-1:0] b_levels;
  logic [         POS_W:0] b_map;

  always_ff @(posedge clk) begin
    logic [SUM_W-1:0] sum;
    logic [POS_W-1:0] highest;
    logic [POS_W-1:0] final_pos;
    logic [POS_W-1:0] first_pos;
    logic             coded;
    logic [  POS_W:0] significant;
    logic [  POS_W:0] last;
    sum       = '0;
    highest   = '0;
    coded     = 1'b0;
    last      = '0;
    final_pos = unsigned'(a_chroma_dc ? POS_W'(CHROMA_DC_LAST) : POS_W'(BLOCK_SIZE - 1));
    first_pos = a_ac ? POS_W'(1) : '0;
    for (int pos = 0; pos < BLOCK_SIZE; pos++) begin
      sum = sum + SUM_W'(a_weight[pos]);
      if (a_nonzero[pos]) begin
        highest = unsigned'(POS_W'(pos));
        coded   = 1'b1;
        // last_significant_coeff_flag follows every level but one at the final position
        if (unsigned'(POS_W'(pos)) != final_pos) begin
          last = last + 1'b1;
        end
      end
    end
    // significant_coeff_flag up to the last level, never at the final position
    if (!coded) begin
      significant = '0;
    end else if (highest == final_pos) begin
      significant = (POS_W + 1)'(final_pos) - (POS_W + 1)'(first_pos);
    end else begin
      significant = (POS_W + 1)'(highest) - (POS_W + 1)'(first_pos) + 1'b1;
    end
    b_levels <= sum;
    b_map    <= significant + last;
    b_word   <= a_word;
  end

  // ---------------------------------------------------------------------------
  // Stage C, block bound with coded_block_flag
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    out_bits <= BOUND_W'(b_levels) + unsigned'(BOUND_W'(CONTEXT_BITS)) * (BOUND_W'(b_map) + 1'b1);
    out_word <= b_word;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid   <= 1'b0;
      b_valid   <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      a_valid   <= in_valid;
      b_valid   <= a_valid;
      out_valid <= b_valid;
    end
  end

  assign busy = a_valid || b_valid || out_valid;

endmodule
