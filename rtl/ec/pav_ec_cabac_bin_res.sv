// -----------------------------------------------------------------------------
// pav_ec_cabac_bin_res.sv
// CABAC residual block element descriptors
// -----------------------------------------------------------------------------

// A block gives one descriptor with its coded_block_flag and significance
// map, then one descriptor per level in reverse scan order.
module pav_ec_cabac_bin_res
  import pav_pkg::*;
  import pav_ec_pkg::*;
  import pav_ec_cabac_bin_pkg::*;
(
    // Block on offer and its levels
    input  logic       [SYNTAX_WORD_INDEX_W-1:0]      block,
    input  logic                                      intra16,
    input  logic                                      intra,
    input  logic                                      word_coded,
    input  levels_t                                   levels,
    // Neighbours and the flags of the current macroblock
    input  logic                                      avail_left,
    input  logic                                      avail_top,
    // Header fields of the neighbours are not needed here
    // verilator lint_off UNUSEDSIGNAL
    input  nbr_t                                      left,
    input  nbr_t                                      top,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [         BLOCKS_4X4-1:0]      own_luma,
    input  logic       [                    1:0][3:0] own_chroma_ac,
    // Level walk
    input  logic                                      level_phase,
    input  logic       [         POSITION_W-1:0]      level_position,
    input  logic       [                    2:0]      count_eq1,
    input  logic       [                    2:0]      count_gt1,
    // Results
    output desc_t                                     desc,
    output logic                                      block_coded,
    output logic       [         POSITION_W-1:0]      last_position,
    output logic       [         POSITION_W-1:0]      next_position,
    output logic                                      next_valid,
    output logic                                      level_one
);

  localparam logic [SYNTAX_WORD_INDEX_W-1:0] LUMA_AC15 = SYNTAX_WORD_INDEX_W'(SYN_LUMA_AC0 + 15);
  localparam logic [SYNTAX_WORD_INDEX_W-1:0] CR_DC = SYNTAX_WORD_INDEX_W'(SYN_CR_DC);
  localparam logic [SYNTAX_WORD_INDEX_W-1:0] CB_AC0 = SYNTAX_WORD_INDEX_W'(SYN_CB_AC0);
  localparam logic [SYNTAX_WORD_INDEX_W-1:0] CR_AC0 = SYNTAX_WORD_INDEX_W'(SYN_CR_AC0);
  localparam int MAGNITUDE_W = LEVEL_W + 1;
  localparam logic [LEVEL_W-1:0] PREFIX_MAX = 16'd14;

  // ---------------------------------------------------------------------------
  // Category and coefficient list
  // ---------------------------------------------------------------------------

  block_cat_e                      category;
  logic       [POSITION_W-1:0]     map_end;
  logic [BLOCKS_4X4-1:0][LEVEL_W-1:0] list;
  logic       [BLOCKS_4X4-1:0]     mask;

  always_comb begin
    if (block == unsigned'(SYNTAX_WORD_INDEX_W'(SYN_LUMA_DC))) begin
      category = CAT_LUMA_DC;
    end else if (block <= LUMA_AC15) begin
      category = intra16 ? CAT_LUMA_AC : CAT_LUMA_4X4;
    end else if (block < CB_AC0) begin
      category = CAT_CHROMA_DC;
    end else begin
      category = CAT_CHROMA_AC;
    end
  end

  // AC blocks start at scan position 1
  always_comb begin
    case (category)
      CAT_LUMA_AC, CAT_CHROMA_AC: begin
        map_end = POSITION_W'(14);
        list    = {LEVEL_W'(0), levels[BLOCKS_4X4-1:1]};
      end
      CAT_CHROMA_DC: begin
        map_end = POSITION_W'(3);
        list    = {{(BLOCKS_4X4 - 4) {LEVEL_W'(0)}}, levels[3:0]};
      end
      default: begin
        map_end = POSITION_W'(15);
        list    = levels;
      end
    endcase
    for (int position = 0; position < BLOCKS_4X4; position++) begin
      mask[position] = word_coded && (list[position] != '0);
    end
  end

  assign block_coded = (mask != '0);

  always_comb begin
    last_position = '0;
    next_position = '0;
    next_valid    = 1'b0;
    for (int position = 0; position < BLOCKS_4X4; position++) begin
      if (mask[position]) begin
        last_position = unsigned'(POSITION_W'(position));
      end
      if (mask[position] && (position < int'(level_position))) begin
        next_position = unsigned'(POSITION_W'(position));
        next_valid    = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // coded_block_flag context
  // ---------------------------------------------------------------------------

  logic [CTX_INDEX_W-1:0] flag_ctx;

  // Outside the macroblock: unavailable counts as the current macroblock's
  // intra flag, I_PCM as coded
  function automatic logic outside(input logic available, input logic pcm, input logic flag,
                                   input logic intra_mb);
    if (!available) return intra_mb;
    return pcm || flag;
  endfunction

  always_comb begin
    logic [3:0] luma;
    logic [1:0] x;
    logic [1:0] y;
    logic [3:0] raster;
    logic       component;
    logic [1:0] chroma;
    logic       a;
    logic       b;

    luma      = 4'(block - unsigned'(SYNTAX_WORD_INDEX_W'(SYN_LUMA_AC0)));
    x         = {luma[2], luma[0]};
    y         = {luma[3], luma[1]};
    raster    = {y, x};
    component = (block == CR_DC) || (block >= CR_AC0);
    chroma    = (block >= CR_AC0) ? 2'(block - CR_AC0) : 2'(block - CB_AC0);

    case (category)
      CAT_LUMA_DC: begin
        a = outside(avail_left, left.pcm, left.luma_dc_coded, intra);
        b = outside(avail_top, top.pcm, top.luma_dc_coded, intra);
      end
      CAT_CHROMA_DC: begin
        a = outside(avail_left, left.pcm, left.chroma_dc_coded[component], intra);
        b = outside(avail_top, top.pcm, top.chroma_dc_coded[component], intra);
      end
      CAT_CHROMA_AC: begin
        a = chroma[0] ? own_chroma_ac[component][chroma-2'd1] :
            outside(avail_left, left.pcm, left.chroma_ac_coded[component][chroma[1]], intra);
        b = chroma[1] ? own_chroma_ac[component][chroma-2'd2] :
            outside(avail_top, top.pcm, top.chroma_ac_coded[component][chroma[0]], intra);
      end
      default: begin
        a = (x != 2'd0) ? own_luma[raster-4'd1] :
            outside(avail_left, left.pcm, left.luma_coded[y], intra);
        b = (y != 2'd0) ? own_luma[raster-4'd4] :
            outside(avail_top, top.pcm, top.luma_coded[x], intra);
      end
    endcase
    flag_ctx = CTX_CODED_FLAG + unsigned'(CTX_INDEX_W'(4 * int'(category))) + CTX_INDEX_W'(a) +
               CTX_INDEX_W'({b, 1'b0});
  end

  // ---------------------------------------------------------------------------
  // Context bases
  // ---------------------------------------------------------------------------

  logic [CTX_INDEX_W-1:0] map_offset;
  logic [CTX_INDEX_W-1:0] level_base;

  always_comb begin
    case (category)
      CAT_LUMA_DC: begin
        map_offset = 9'd0;
        level_base = CTX_LEVEL;
      end
      CAT_LUMA_AC: begin
        map_offset = 9'd15;
        level_base = CTX_LEVEL + 9'd10;
      end
      CAT_LUMA_4X4: begin
        map_offset = 9'd29;
        level_base = CTX_LEVEL + 9'd20;
      end
      CAT_CHROMA_DC: begin
        map_offset = 9'd44;
        level_base = CTX_LEVEL + 9'd30;
      end
      default: begin
        map_offset = 9'd47;
        level_base = CTX_LEVEL + 9'd39;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Level at the walk position
  // ---------------------------------------------------------------------------

  logic signed [    LEVEL_W-1:0] level;
  logic        [MAGNITUDE_W-1:0] magnitude;
  logic        [    LEVEL_W-1:0] level_minus1;
  logic        [CTX_INDEX_W-1:0] first_ctx;
  logic        [CTX_INDEX_W-1:0] later_ctx;
  logic        [            2:0] gt1_cap;

  assign level        = signed'(list[level_position]);
  assign magnitude    = unsigned'(level[LEVEL_W-1] ? -MAGNITUDE_W'(level) : MAGNITUDE_W'(level));
  assign level_minus1 = LEVEL_W'(magnitude - 1'b1);
  assign level_one    = (level_minus1 == '0);
  assign gt1_cap      = (category == CAT_CHROMA_DC) ? 3'd3 : 3'd4;

  always_comb begin
    if (count_gt1 != '0) begin
      first_ctx = level_base;
    end else if (count_eq1 >= 3'd3) begin
      first_ctx = level_base + 9'd4;
    end else begin
      first_ctx = level_base + 9'd1 + 9'(count_eq1);
    end
    later_ctx = level_base + 9'd5 + 9'((count_gt1 < gt1_cap) ? count_gt1 : gt1_cap);
  end

  // ---------------------------------------------------------------------------
  // Descriptor
  // ---------------------------------------------------------------------------

  always_comb begin
    desc = '0;
    if (level_phase) begin
      desc.unary        = 1'b1;
      desc.ones         = (level_minus1 >= PREFIX_MAX) ? UNARY_W'(14) : UNARY_W'(level_minus1);
      desc.truncated    = (level_minus1 >= PREFIX_MAX);
      desc.unary_ctx    = {{4{later_ctx}}, first_ctx};
      desc.suffix       = (level_minus1 >= PREFIX_MAX);
      desc.suffix_k     = '0;
      desc.suffix_value = SUFFIX_W'(level_minus1 - PREFIX_MAX);
      desc.sign         = 1'b1;
      desc.sign_value   = level[LEVEL_W-1];
    end else begin
      desc.fixed_count      = 4'd1;
      desc.fixed[0]         = decision(flag_ctx, block_coded);
      desc.map              = block_coded;
      desc.map_mask         = mask;
      desc.map_last         = last_position;
      desc.map_end          = map_end;
      desc.map_chroma_dc    = (category == CAT_CHROMA_DC);
      desc.significant_base = CTX_SIGNIFICANT + map_offset;
      desc.last_base        = CTX_LAST + map_offset;
    end
  end

endmodule
