// -----------------------------------------------------------------------------
// pav_tq_block_bits.sv
// CAVLC residual block length after coeff_token
// -----------------------------------------------------------------------------

module pav_tq_block_bits
  import pav_tq_pkg::*;
(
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
    output logic [                     COUNT_W-1:0] out_total_coeff,
    output logic [                             1:0] out_trailing_ones,
    output logic [                BLOCK_BITS_W-1:0] out_bits,
    output logic                                    busy
);

  localparam int WORD_INDEX_W = pav_pkg::SYNTAX_WORD_INDEX_W;
  localparam int POS_W = 4;
  localparam int SUFFIX_W = 3;
  localparam int CHAIN_STAGES = 4;
  localparam int CHAIN_WIDTH = BLOCK_SIZE / CHAIN_STAGES;
  localparam logic [LEVEL_MAG_W-1:0] MAG_LIMIT = LEVEL_MAG_W'(CAVLC_LEVEL_MAX);

  // ---------------------------------------------------------------------------
  // Level length and suffixLength, clause 9.2.2.1
  // ---------------------------------------------------------------------------
  function automatic logic [LEVEL_LEN_W-1:0] level_length(input logic [SUFFIX_W-1:0] suffix,
                                                          input logic [LEVEL_CODE_W-1:0] code);
    logic [LEVEL_CODE_W-1:0] prefix;
    if (suffix == '0) begin
      if (code < unsigned'(LEVEL_CODE_W'(14))) return LEVEL_LEN_W'(code) + 1'b1;
      if (code < unsigned'(LEVEL_CODE_W'(30))) return LEVEL_LEN_W'(LEVEL_LEN_SHORT_ESCAPE);
      return LEVEL_LEN_W'(LEVEL_LEN_ESCAPE);
    end
    prefix = code >> suffix;
    if (prefix < LEVEL_CODE_W'(4'd15)) return LEVEL_LEN_W'(prefix) + LEVEL_LEN_W'(suffix) + 1'b1;
    return LEVEL_LEN_W'(LEVEL_LEN_ESCAPE);
  endfunction

  function automatic logic [SUFFIX_W-1:0] next_suffix(input logic [SUFFIX_W-1:0] suffix,
                                                      input logic [LEVEL_MAG_W-1:0] magnitude);
    logic [SUFFIX_W-1:0] result;
    logic [   LEVEL_MAG_W-1:0] threshold;
    result    = (suffix == '0) ? SUFFIX_W'(1) : suffix;
    threshold = LEVEL_MAG_W'(2'd3) << (result - 1'b1);
    if ((magnitude > threshold) && (result < unsigned'(SUFFIX_W'(6)))) begin
      result = result + 1'b1;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage A, magnitudes and flags
  // ---------------------------------------------------------------------------
  logic                    a_valid;
  logic [WORD_INDEX_W-1:0] a_word;
  logic                    a_start;
  logic                    a_chroma_dc;
  logic [  BLOCK_SIZE-1:0] a_nonzero;
  logic [  BLOCK_SIZE-1:0] a_one;
  logic [  BLOCK_SIZE-1:0] a_negative;
  logic [ LEVEL_MAG_W-1:0] a_magnitude [BLOCK_SIZE];

  always_ff @(posedge clk) begin
    for (int pos = 0; pos < BLOCK_SIZE; pos++) begin
      logic signed [LEVEL_W-1:0] level;
      logic        [LEVEL_W-1:0] magnitude;
      level = $signed(in_levels[LEVEL_W*pos+:LEVEL_W]);
      magnitude = unsigned'(level[LEVEL_W-1] ? LEVEL_W'(-level) : LEVEL_W'(level));
      a_nonzero[pos] <= (level != '0);
      a_one[pos] <= (magnitude == unsigned'(LEVEL_W'(1)));
      a_negative[pos] <= level[LEVEL_W-1];
      a_magnitude[pos] <= (magnitude > LEVEL_W'(MAG_LIMIT)) ? MAG_LIMIT : LEVEL_MAG_W'(magnitude);
    end
    a_word <= in_word;
    a_chroma_dc <= (in_word == unsigned'(WORD_INDEX_W'(pav_pkg::SYN_CB_DC))) ||
        (in_word == unsigned'(WORD_INDEX_W'(pav_pkg::SYN_CR_DC)));
    if (in_word >= unsigned'(WORD_INDEX_W'(pav_pkg::SYN_CB_AC0))) begin
      a_start <= 1'b1;
    end else if (in_word >= unsigned'(WORD_INDEX_W'(pav_pkg::SYN_LUMA_AC0))) begin
      a_start <= luma_ac_only && (in_word < unsigned'(WORD_INDEX_W'(pav_pkg::SYN_CB_DC)));
    end else begin
      a_start <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B, counts above each position and zero runs below it
  // ---------------------------------------------------------------------------
  logic                    b_valid;
  logic [WORD_INDEX_W-1:0] b_word;
  logic                    b_start;
  logic                    b_chroma_dc;
  logic [  BLOCK_SIZE-1:0] b_nonzero;
  logic [  BLOCK_SIZE-1:0] b_one;
  logic [  BLOCK_SIZE-1:0] b_negative;
  logic [ LEVEL_MAG_W-1:0] b_magnitude   [BLOCK_SIZE];
  logic [     COUNT_W-1:0] b_above       [BLOCK_SIZE];
  logic [  BLOCK_SIZE-1:0] b_large_above;
  logic [       POS_W-1:0] b_run         [BLOCK_SIZE];
  logic [     COUNT_W-1:0] b_total;
  logic [       POS_W-1:0] b_highest;

  always_ff @(posedge clk) begin
    logic [COUNT_W-1:0] count;
    logic               seen_large;
    count = '0;
    seen_large = 1'b0;
    b_highest <= '0;
    for (int pos = BLOCK_SIZE - 1; pos >= 0; pos--) begin
      b_above[pos] <= count;
      b_large_above[pos] <= seen_large;
      count = count + COUNT_W'(a_nonzero[pos]);
      seen_large = seen_large || (a_nonzero[pos] && !a_one[pos]);
    end
    for (int pos = 0; pos < BLOCK_SIZE; pos++) begin
      if (a_nonzero[pos]) begin
        b_highest <= unsigned'(POS_W'(pos));
      end
    end
    for (int pos = 0; pos < BLOCK_SIZE; pos++) begin
      logic [POS_W-1:0] lower;
      lower = a_start ? POS_W'(1'b1) : POS_W'(1'b0);
      for (int below = 0; below < pos; below++) begin
        if (a_nonzero[below]) begin
          lower = unsigned'(POS_W'(below + 1));
        end
      end
      b_run[pos] <= unsigned'(POS_W'(pos)) - lower;
    end
    b_total     <= count;
    b_word      <= a_word;
    b_start     <= a_start;
    b_chroma_dc <= a_chroma_dc;
    b_nonzero   <= a_nonzero;
    b_one       <= a_one;
    b_negative  <= a_negative;
    b_magnitude <= a_magnitude;
  end

  // ---------------------------------------------------------------------------
  // Stage C, trailing ones, level codes, total_zeros and run_before
  // ---------------------------------------------------------------------------
  logic [BLOCK_SIZE-1:0] trailing;
  logic [           1:0] trailing_count;
  logic [BLOCK_SIZE-1:0] lowest;
  logic [     POS_W-1:0] zeros_left     [BLOCK_SIZE];
  logic [           3:0] run_length     [BLOCK_SIZE];
  logic [     POS_W-1:0] total_zeros;
  logic [           3:0] zeros_length;
  logic [   COUNT_W-1:0] max_coeff;

  always_comb begin
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int pos = 0; pos < BLOCK_SIZE; pos++) begin
      trailing[pos] = b_nonzero[pos] && b_one[pos] && !b_large_above[pos] &&
          (b_above[pos] < unsigned'(COUNT_W'(3)));
      count = count + COUNT_W'(trailing[pos]);
      lowest[pos] = (b_above[pos] + 1'b1 == b_total);
      zeros_left[pos] = unsigned'(POS_W'(pos)) - POS_W'(b_start) -
          POS_W'(b_total - b_above[pos] - 1'b1);
    end
    trailing_count = 2'(count);
    total_zeros    = b_highest + 1'b1 - POS_W'(b_start) - POS_W'(b_total);
    if (b_chroma_dc) begin
      max_coeff = COUNT_W'(4);
    end else begin
      max_coeff = unsigned'(COUNT_W'(BLOCK_SIZE)) - COUNT_W'(b_start);
    end
  end

  for (genvar pos = 0; pos < BLOCK_SIZE; pos++) begin : g_run
    logic [10:0] unused_code;
    logic [ 3:0] length;
    pav_ec_run_before_tab u_run_before (
        .zeros_left((zeros_left[pos] > unsigned'(POS_W'(7))) ? 3'd7 : 3'(zeros_left[pos])),
        .run_before(b_run[pos]),
        .code      (unused_code),
        .length    (length)
    );
    assign run_length[pos] = (b_nonzero[pos] && !lowest[pos] && (zeros_left[pos] != '0)) ?
        length : '0;
  end

  logic [8:0] unused_zeros_code;
  logic [3:0] zeros_table_length;

  pav_ec_total_zeros_tab u_total_zeros (
      .chroma_dc  (b_chroma_dc),
      .total_coeff(4'(b_total)),
      .total_zeros(total_zeros),
      .code       (unused_zeros_code),
      .length     (zeros_table_length)
  );

  assign zeros_length = ((b_total != '0) && (b_total < max_coeff)) ? zeros_table_length : '0;

  logic                    c_valid;
  logic [WORD_INDEX_W-1:0] c_word;
  logic [     COUNT_W-1:0] c_total;
  logic [             1:0] c_trailing;
  logic [  BLOCK_SIZE-1:0] c_level;
  logic [LEVEL_CODE_W-1:0] c_code     [BLOCK_SIZE];
  logic [ LEVEL_MAG_W-1:0] c_magnitude[BLOCK_SIZE];
  logic [             3:0] c_run      [BLOCK_SIZE];
  logic [             3:0] c_zeros;
  logic [    SUFFIX_W-1:0] c_suffix;

  always_ff @(posedge clk) begin
    for (int pos = 0; pos < BLOCK_SIZE; pos++) begin
      logic [LEVEL_CODE_W-1:0] code;
      logic                    first;
      first = b_nonzero[pos] && !trailing[pos] && (b_above[pos] == COUNT_W'(trailing_count));
      code  = {b_magnitude[pos], 1'b0} + LEVEL_CODE_W'(b_negative[pos]) - LEVEL_CODE_W'(2'd2);
      if (first && (trailing_count != 2'd3)) begin
        code = code - LEVEL_CODE_W'(2'd2);
      end
      c_level[pos] <= b_nonzero[pos] && !trailing[pos];
      c_code[pos]  <= code;
      c_run[pos]   <= run_length[pos];
    end
    c_magnitude <= b_magnitude;
    c_word      <= b_word;
    c_total     <= b_total;
    c_trailing  <= trailing_count;
    c_zeros     <= zeros_length;
    c_suffix    <= ((b_total > COUNT_W'(4'd10)) && (trailing_count != 2'd3)) ? SUFFIX_W'(1) : '0;
  end

  // ---------------------------------------------------------------------------
  // Stages D to G, levels from the highest position down, four per stage
  // ---------------------------------------------------------------------------
  logic [BLOCK_BITS_W-1:0] base_bits;

  always_comb begin
    base_bits = BLOCK_BITS_W'(c_trailing) + BLOCK_BITS_W'(c_zeros);
    for (int pos = 0; pos < BLOCK_SIZE; pos++) begin
      base_bits = base_bits + BLOCK_BITS_W'(c_run[pos]);
    end
  end

  logic [CHAIN_STAGES-1:0] chain_valid;
  logic [WORD_INDEX_W-1:0] chain_word     [CHAIN_STAGES];
  logic [     COUNT_W-1:0] chain_total    [CHAIN_STAGES];
  logic [             1:0] chain_trailing [CHAIN_STAGES];
  logic [    SUFFIX_W-1:0] chain_suffix   [CHAIN_STAGES];
  logic [BLOCK_BITS_W-1:0] chain_bits     [CHAIN_STAGES];
  logic [  BLOCK_SIZE-1:0] chain_level    [CHAIN_STAGES];
  logic [LEVEL_CODE_W-1:0] chain_code     [CHAIN_STAGES] [BLOCK_SIZE];
  logic [ LEVEL_MAG_W-1:0] chain_magnitude[CHAIN_STAGES] [BLOCK_SIZE];

  always_ff @(posedge clk) begin
    for (int step = 0; step < CHAIN_STAGES; step++) begin
      logic [    SUFFIX_W-1:0] suffix;
      logic [BLOCK_BITS_W-1:0] bits;
      logic [  BLOCK_SIZE-1:0] level;
      logic [LEVEL_CODE_W-1:0] code     [BLOCK_SIZE];
      logic [ LEVEL_MAG_W-1:0] magnitude[BLOCK_SIZE];
      if (step == 0) begin
        suffix    = c_suffix;
        bits      = base_bits;
        level     = c_level;
        code      = c_code;
        magnitude = c_magnitude;
        chain_word[step]     <= c_word;
        chain_total[step]    <= c_total;
        chain_trailing[step] <= c_trailing;
      end else begin
        suffix    = chain_suffix[step-1];
        bits      = chain_bits[step-1];
        level     = chain_level[step-1];
        code      = chain_code[step-1];
        magnitude = chain_magnitude[step-1];
        chain_word[step]     <= chain_word[step-1];
        chain_total[step]    <= chain_total[step-1];
        chain_trailing[step] <= chain_trailing[step-1];
      end
      for (int lane = 0; lane < CHAIN_WIDTH; lane++) begin
        if (level[BLOCK_SIZE-1-CHAIN_WIDTH*step-lane]) begin
          bits = bits +
              BLOCK_BITS_W'(level_length(suffix, code[BLOCK_SIZE-1-CHAIN_WIDTH*step-lane]));
          suffix = next_suffix(suffix, magnitude[BLOCK_SIZE-1-CHAIN_WIDTH*step-lane]);
        end
      end
      chain_suffix[step]    <= suffix;
      chain_bits[step]      <= bits;
      chain_level[step]     <= level;
      chain_code[step]      <= code;
      chain_magnitude[step] <= magnitude;
    end
  end

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid     <= 1'b0;
      b_valid     <= 1'b0;
      c_valid     <= 1'b0;
      chain_valid <= '0;
    end else begin
      a_valid     <= in_valid;
      b_valid     <= a_valid;
      c_valid     <= b_valid;
      chain_valid <= {chain_valid[CHAIN_STAGES-2:0], c_valid};
    end
  end

  assign out_valid         = chain_valid[CHAIN_STAGES-1];
  assign out_word          = chain_word[CHAIN_STAGES-1];
  assign out_total_coeff   = chain_total[CHAIN_STAGES-1];
  assign out_trailing_ones = chain_trailing[CHAIN_STAGES-1];
  assign out_bits          = chain_bits[CHAIN_STAGES-1];
  assign busy              = a_valid || b_valid || c_valid || (chain_valid != '0);

endmodule
