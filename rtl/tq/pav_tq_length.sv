// -----------------------------------------------------------------------------
// pav_tq_length.sv
// Macroblock length for the I_PCM check, CAVLC or CABAC
// -----------------------------------------------------------------------------

// Under CABAC the length is the bound of the encoder specification: 6 per
// context-coded bin, 1 per bypass bin and per terminate bin of value 0, 10 for
// the end_of_slice_flag of the last macroblock.

module pav_tq_length
  import pav_tq_pkg::*;
#(
    parameter int MAX_WIDTH = 1920
) (
    input logic clk,
    input logic rst_n,

    // Macroblock start, the neighbour counts of the row above are read
    input logic                       mb_start,
    input logic [pav_pkg::MB_X_W-1:0] mb_x,
    input logic                       avail_left,
    input logic                       avail_top,
    input logic                       luma_ac_only,

    // Level words of the datapath
    input logic                                    word_valid,
    input logic [pav_pkg::SYNTAX_WORD_INDEX_W-1:0] word_index,
    input logic [      pav_pkg::SYNTAX_WORD_W-1:0] word_data,

    // Header fields, stable from request to done
    input  logic                                             request,
    input  logic                                             cabac,
    input  logic                                             last_mb,
    input  logic                                             p_slice,
    input  logic                   [pav_pkg::MB_INDEX_W-1:0] skip_run,
    input  pav_pkg::mb_type_e                                mb_type,
    input  pav_pkg::intra16_mode_e                           intra16_mode,
    input  pav_pkg::chroma_mode_e                            chroma_mode,
    input  logic                   [                    3:0] cbp_luma,
    input  logic                   [                    1:0] cbp_chroma,
    input  logic                                             qp_delta_present,
    input  logic signed            [pav_pkg::QP_DELTA_W-1:0] qp_delta,
    input  pav_pkg::mvd_t          [                    3:0] mvds,
    input  logic                   [                    6:0] intra4_mode_bits,
    input  logic                                             skip_allowed,
    output logic                                             done,
    output logic                   [           LENGTH_W-1:0] length,

    // Macroblock end, the final counts become neighbours
    input logic mb_end,
    input logic mb_pcm
);

  localparam int WORD_INDEX_W = pav_pkg::SYNTAX_WORD_INDEX_W;
  localparam int UE_LEN_W = 6;
  localparam int GROUPS = 7;
  localparam int GROUP_LUMA_DC = 0;
  localparam int GROUP_QUADRANT0 = 1;
  localparam int GROUP_CHROMA_DC = 5;
  localparam int GROUP_CHROMA_AC = 6;
  localparam int P_INTRA_OFFSET = 5;
  localparam int CABAC_BLOCK_W = 12;
  localparam int CONTEXT_BITS = 6;
  localparam int FLUSH_BITS = 10;
  localparam int MVD_PREFIX_MAX = 9;  // uCoff of mvd
  localparam int QP_DELTA_MAP_W = 7;  // mapped mb_qp_delta up to 52
  localparam int CABAC_HEADER_W = 11;  // 6 x 134 context-coded bins, or 8 x 75 for the vectors
  localparam int CONTEXT_BINS_W = 8;  // up to 134 context-coded bins
  localparam int VECTOR_BITS_W = 10;  // up to 8 x 75 for the vectors

  // ---------------------------------------------------------------------------
  // Exp-Golomb lengths, clause 9.1
  // ---------------------------------------------------------------------------
  function automatic logic [UE_LEN_W-1:0] ue_length(input logic [15:0] value);
    logic [16:0] code;
    logic [ 4:0] top;
    code = {1'b0, value} + 17'd1;
    top  = '0;
    for (int bit_index = 0; bit_index < 17; bit_index++) begin
      if (code[bit_index]) begin
        top = unsigned'(5'(bit_index));
      end
    end
    return UE_LEN_W'({top, 1'b1});
  endfunction

  function automatic logic [UE_LEN_W-1:0] se_length(input logic signed [15:0] value);
    logic [15:0] code;
    if (value > 0) begin
      code = 16'({value, 1'b0} - 17'd1);
    end else begin
      code = 16'({-value, 1'b0});
    end
    return ue_length(code);
  endfunction

  // ---------------------------------------------------------------------------
  // Residual blocks
  // ---------------------------------------------------------------------------
  logic                    block_valid;
  logic [WORD_INDEX_W-1:0] block_word;
  logic [     COUNT_W-1:0] block_total;
  logic [             1:0] block_trailing;
  logic [BLOCK_BITS_W-1:0] block_bits;
  logic                    blocks_busy;

  pav_tq_block_bits u_block_bits (
      .clk              (clk),
      .rst_n            (rst_n),
      .luma_ac_only     (luma_ac_only),
      .in_valid         (word_valid),
      .in_word          (word_index),
      .in_levels        (word_data),
      .out_valid        (block_valid),
      .out_word         (block_word),
      .out_total_coeff  (block_total),
      .out_trailing_ones(block_trailing),
      .out_bits         (block_bits),
      .busy             (blocks_busy)
  );

  logic                     cabac_block_valid;
  logic [ WORD_INDEX_W-1:0] cabac_block_word;
  logic [CABAC_BLOCK_W-1:0] cabac_block_bits;
  logic                     cabac_blocks_busy;

  pav_tq_cabac_bits #(
      .BOUND_W(CABAC_BLOCK_W)
  ) u_cabac_bits (
      .clk         (clk),
      .rst_n       (rst_n),
      .luma_ac_only(luma_ac_only),
      .in_valid    (word_valid),
      .in_word     (word_index),
      .in_levels   (word_data),
      .out_valid   (cabac_block_valid),
      .out_word    (cabac_block_word),
      .out_bits    (cabac_block_bits),
      .busy        (cabac_blocks_busy)
  );

  // ---------------------------------------------------------------------------
  // nC and neighbour counts
  // ---------------------------------------------------------------------------
  pav_ec_pkg::nc_class_e nc_class;

  pav_ec_nc #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_nc (
      .clk          (clk),
      .rst_n        (rst_n),
      .mb_start     (mb_start),
      .start_x      (mb_x),
      .start_has_top(avail_top),
      .mb_x         (mb_x),
      .avail_left   (avail_left),
      .avail_top    (avail_top),
      .pcm          (mb_pcm),
      .block        (block_word),
      .nc_class     (nc_class),
      .count_valid  (block_valid),
      .count        (block_total),
      .mb_end       (mb_end)
  );

  logic                                     token_valid;
  logic                  [WORD_INDEX_W-1:0] token_word;
  pav_ec_pkg::nc_class_e                    token_class;
  logic                  [     COUNT_W-1:0] token_total;
  logic                  [             1:0] token_trailing;
  logic                  [BLOCK_BITS_W-1:0] token_bits;

  always_ff @(posedge clk) begin
    token_word     <= block_word;
    token_class    <= nc_class;
    token_total    <= block_total;
    token_trailing <= block_trailing;
    token_bits     <= block_bits;
  end

  logic [15:0] unused_token_code;
  logic [ 4:0] token_length;

  pav_ec_coeff_token_tab u_coeff_token (
      .table_sel    (token_class),
      .total_coeff  (token_total),
      .trailing_ones(token_trailing),
      .code         (unused_token_code),
      .length       (token_length)
  );

  // ---------------------------------------------------------------------------
  // Bits per group of blocks that coded_block_pattern switches together
  // ---------------------------------------------------------------------------
  function automatic logic [2:0] word_group(input logic [WORD_INDEX_W-1:0] word);
    logic [1:0] quadrant;
    quadrant = 2'((word - unsigned'(WORD_INDEX_W'(pav_pkg::SYN_LUMA_AC0))) >> 2);
    if (word == unsigned'(WORD_INDEX_W'(pav_pkg::SYN_LUMA_DC))) begin
      return 3'(GROUP_LUMA_DC);
    end else if (word < unsigned'(WORD_INDEX_W'(pav_pkg::SYN_CB_DC))) begin
      return unsigned'(3'(GROUP_QUADRANT0)) + 3'(quadrant);
    end else if (word < unsigned'(WORD_INDEX_W'(pav_pkg::SYN_CB_AC0))) begin
      return 3'(GROUP_CHROMA_DC);
    end
    return 3'(GROUP_CHROMA_AC);
  endfunction

  logic [GROUP_BITS_W-1:0] group_bits      [GROUPS];
  logic [GROUP_BITS_W-1:0] cabac_group_bits[GROUPS];
  logic [             2:0] token_group;
  logic [             2:0] cabac_group;

  assign token_group = word_group(token_word);
  assign cabac_group = word_group(cabac_block_word);

  always_ff @(posedge clk) begin
    if (!rst_n || mb_start) begin
      group_bits <= '{default: '0};
    end else if (token_valid) begin
      group_bits[token_group] <= group_bits[token_group] + GROUP_BITS_W'(token_bits) +
          GROUP_BITS_W'(token_length);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || mb_start) begin
      cabac_group_bits <= '{default: '0};
    end else if (cabac_block_valid) begin
      cabac_group_bits[cabac_group] <= cabac_group_bits[cabac_group] +
          GROUP_BITS_W'(cabac_block_bits);
    end
  end

  // ---------------------------------------------------------------------------
  // Header elements and the sum, once every block has landed
  // ---------------------------------------------------------------------------
  logic pending;
  logic sum_go;
  logic sum_valid;

  assign sum_go = pending && !blocks_busy && !token_valid && !cabac_blocks_busy;

  logic        intra16;
  logic [ 5:0] cbp_pattern;
  logic [ 5:0] cbp_code;
  logic [15:0] type_value;
  logic [ 2:0] partitions;

  assign intra16     = (mb_type == pav_pkg::MB_I_16X16);
  assign cbp_pattern = {cbp_chroma, cbp_luma};

  pav_ec_cbp_tab u_cbp (
      .intra   (mb_type == pav_pkg::MB_I_4X4),
      .pattern (cbp_pattern),
      .code_num(cbp_code)
  );

  always_comb begin
    type_value = '0;
    partitions = '0;
    case (mb_type)
      pav_pkg::MB_P_16X16: begin
        partitions = 3'd1;
      end
      pav_pkg::MB_P_16X8: begin
        type_value = 16'd1;
        partitions = 3'd2;
      end
      pav_pkg::MB_P_8X16: begin
        type_value = 16'd2;
        partitions = 3'd2;
      end
      pav_pkg::MB_P_8X8: begin
        type_value = 16'd3;
        partitions = 3'd4;
      end
      pav_pkg::MB_I_16X16: begin
        type_value = 16'd1 + 16'(intra16_mode) + 16'({cbp_chroma, 2'b00}) +
            ((cbp_luma != '0) ? 16'd12 : 16'd0);
      end
      default: ;
    endcase
    if (!mb_type_inter(mb_type) && p_slice) begin
      type_value = type_value + unsigned'(16'(P_INTRA_OFFSET));
    end
  end

  function automatic logic mb_type_inter(input pav_pkg::mb_type_e kind);
    return (kind == pav_pkg::MB_P_16X16) || (kind == pav_pkg::MB_P_16X8) ||
        (kind == pav_pkg::MB_P_8X16) || (kind == pav_pkg::MB_P_8X8);
  endfunction

  // ---------------------------------------------------------------------------
  // CABAC header bins
  // ---------------------------------------------------------------------------
  function automatic logic [LENGTH_W-1:0] mvd_bound(input logic signed [pav_pkg::MVD_W-1:0] mvd);
    logic [pav_pkg::MVD_W-1:0] magnitude;
    logic [  pav_pkg::MVD_W:0] suffix_code;
    logic [               3:0] top;
    logic [      LENGTH_W-1:0] bound;
    magnitude = unsigned'(mvd[pav_pkg::MVD_W-1] ? pav_pkg::MVD_W'(-mvd) : pav_pkg::MVD_W'(mvd));
    if (magnitude < unsigned'(pav_pkg::MVD_W'(MVD_PREFIX_MAX))) begin
      bound = unsigned'(LENGTH_W'(CONTEXT_BITS)) * (LENGTH_W'(magnitude) + 1'b1);
    end else begin
      // EG3 suffix of magnitude - 9 has 2 * floor(log2(magnitude - 1)) - 2 bins
      suffix_code = (pav_pkg::MVD_W + 1)'(magnitude) - 1'b1;
      top = '0;
      for (int bit_index = 0; bit_index <= pav_pkg::MVD_W; bit_index++) begin
        if (suffix_code[bit_index]) begin
          top = unsigned'(4'(bit_index));
        end
      end
      bound = unsigned'(LENGTH_W'(CONTEXT_BITS * MVD_PREFIX_MAX)) + LENGTH_W'({top, 1'b0}) -
          LENGTH_W'(2'd2);
    end
    if (magnitude != '0) begin
      bound = bound + 1'b1;
    end
    return bound;
  endfunction

  logic [LENGTH_W-1:0] cabac_type_bins;

  // mb_skip_flag, mb_type and sub_mb_type in context-coded bins, the terminate
  // bin of an I_16x16 type counted apart
  always_comb begin
    cabac_type_bins = '0;
    if (mb_type_inter(mb_type)) begin
      cabac_type_bins = (mb_type == pav_pkg::MB_P_8X8) ? LENGTH_W'(3'd7) : LENGTH_W'(2'd3);
    end else if (intra16) begin
      cabac_type_bins = (cbp_chroma != '0) ? LENGTH_W'(3'd6) : LENGTH_W'(3'd5);
    end else begin
      cabac_type_bins = LENGTH_W'(1);
    end
    if (p_slice && !mb_type_inter(mb_type)) begin
      cabac_type_bins = cabac_type_bins + 1'b1;
    end
    if (p_slice) begin
      cabac_type_bins = cabac_type_bins + 1'b1;
    end
  end

  // Header bins a cycle ahead of the sum, as the fields hold from the request
  logic [CONTEXT_BINS_W-1:0] cabac_context_bins;
  logic [ VECTOR_BITS_W-1:0] cabac_vector_bits;

  always_ff @(posedge clk) begin
    logic [LENGTH_W-1:0] vector_bits;
    logic [LENGTH_W-1:0] context_bins;
    logic [QP_DELTA_MAP_W-1:0] delta_code;
    vector_bits = '0;
    for (int part = 0; part < 4; part++) begin
      if (unsigned'(3'(part)) < partitions) begin
        vector_bits = vector_bits + mvd_bound(mvds[part].x) + mvd_bound(mvds[part].y);
      end
    end

    // One bin per bit of the intra 4x4 modes, as under CAVLC
    context_bins = cabac_type_bins;
    if (mb_type == pav_pkg::MB_I_4X4) begin
      context_bins = context_bins + LENGTH_W'(intra4_mode_bits);
    end
    if (intra16 || (mb_type == pav_pkg::MB_I_4X4)) begin
      context_bins = context_bins +
          ((chroma_mode == pav_pkg::chroma_mode_e'(0)) ? LENGTH_W'(1'b1) :
           (chroma_mode == pav_pkg::chroma_mode_e'(1)) ? LENGTH_W'(2'd2) : LENGTH_W'(2'd3));
    end
    if (!intra16) begin
      context_bins = context_bins + ((cbp_chroma == '0) ? LENGTH_W'(3'd5) : LENGTH_W'(3'd6));
    end
    delta_code = qp_delta[pav_pkg::QP_DELTA_W-1] ? QP_DELTA_MAP_W'(-{qp_delta, 1'b0}) :
        (qp_delta == '0) ? '0 : QP_DELTA_MAP_W'({qp_delta, 1'b0} - 1'b1);
    if (qp_delta_present) begin
      context_bins = context_bins + LENGTH_W'(delta_code) + 1'b1;
    end

    cabac_context_bins <= CONTEXT_BINS_W'(context_bins);
    cabac_vector_bits  <= VECTOR_BITS_W'(vector_bits);
  end

  // CAVLC header fields and the selects of the sum the same way, which keeps
  // the ports and the coded flags off the sum. Exp-Golomb lengths are held as
  // prefix lengths, since a code is twice its prefix plus one bit long.
  logic [         2:0] type_prefix;
  logic [         3:0] skip_prefix;
  logic [         6:0] mode_length;
  logic [         2:0] cbp_prefix;
  logic [         3:0] mvd_x_prefix   [4];
  logic [         3:0] mvd_y_prefix   [4];
  logic [         2:0] qp_delta_prefix;
  logic                skip_sent;
  logic                qp_delta_sent;
  logic [  GROUPS-1:0] group_sent;
  logic                cabac_select;

  always_ff @(posedge clk) begin
    type_prefix <= 3'(ue_length(type_value) >> 1);
    skip_prefix <= 4'(ue_length(16'(skip_run)) >> 1);
    mode_length <= intra4_mode_bits;
    cbp_prefix  <= 3'(ue_length(16'(cbp_code)) >> 1);
    for (int part = 0; part < 4; part++) begin
      mvd_x_prefix[part] <= 4'(se_length(16'(mvds[part].x)) >> 1);
      mvd_y_prefix[part] <= 4'(se_length(16'(mvds[part].y)) >> 1);
    end
    qp_delta_prefix <= 3'(se_length(16'(qp_delta)) >> 1);
    skip_sent       <= p_slice;
    qp_delta_sent   <= qp_delta_present;
    cabac_select    <= cabac;

    group_sent[GROUP_LUMA_DC] <= intra16;
    for (int quadrant = 0; quadrant < 4; quadrant++) begin
      group_sent[GROUP_QUADRANT0+quadrant] <= cbp_luma[quadrant];
    end
    group_sent[GROUP_CHROMA_DC] <= (cbp_chroma != '0);
    group_sent[GROUP_CHROMA_AC] <= (cbp_chroma == 2'd2);
  end

  logic [LENGTH_W-1:0] residual_sum;
  logic [LENGTH_W-1:0] header_sum;
  logic                zero_length;

  always_ff @(posedge clk) begin
    logic [LENGTH_W-1:0] residual;
    logic [LENGTH_W-1:0] header;
    logic [CABAC_HEADER_W-1:0] cabac_header;
    residual = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (group_sent[group]) begin
        residual = residual +
            LENGTH_W'(cabac_select ? cabac_group_bits[group] : group_bits[group]);
      end
    end

    header = LENGTH_W'({type_prefix, 1'b1});
    if (skip_sent) begin
      header = header + LENGTH_W'({skip_prefix, 1'b1});
    end
    if (mb_type == pav_pkg::MB_I_4X4) begin
      header = header + LENGTH_W'(mode_length);
    end
    if (intra16 || (mb_type == pav_pkg::MB_I_4X4)) begin
      header = header + LENGTH_W'(ue_length(16'(chroma_mode)));
    end
    if (!intra16) begin
      header = header + LENGTH_W'({cbp_prefix, 1'b1});
    end
    if (mb_type == pav_pkg::MB_P_8X8) begin
      // Four sub_mb_type ue(0)
      header = header + unsigned'(LENGTH_W'(4));
    end
    for (int part = 0; part < 4; part++) begin
      if (unsigned'(3'(part)) < partitions) begin
        header = header + LENGTH_W'({mvd_x_prefix[part], 1'b1}) +
            LENGTH_W'({mvd_y_prefix[part], 1'b1});
      end
    end
    if (qp_delta_sent) begin
      header = header + LENGTH_W'({qp_delta_prefix, 1'b1});
    end

    // Context-coded bins, then the bypass and terminate bins
    cabac_header = CABAC_HEADER_W'(
        unsigned'(LENGTH_W'(CONTEXT_BITS)) * LENGTH_W'(cabac_context_bins) +
        LENGTH_W'(cabac_vector_bits) + (intra16 ? LENGTH_W'(1'b1) : '0) +
        (last_mb ? unsigned'(LENGTH_W'(FLUSH_BITS)) : LENGTH_W'(1'b1)));

    residual_sum <= residual;
    header_sum   <= cabac_select ? LENGTH_W'(cabac_header) : header;
    zero_length  <= (mb_type == pav_pkg::MB_P_16X16) && skip_allowed && (cbp_pattern == '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_valid <= 1'b0;
      pending     <= 1'b0;
      sum_valid   <= 1'b0;
      done        <= 1'b0;
    end else begin
      token_valid <= block_valid;
      sum_valid   <= sum_go;
      done        <= sum_valid;
      if (request) begin
        pending <= 1'b1;
      end else if (sum_go) begin
        pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      length <= zero_length ? '0 : residual_sum + header_sum;
    end
  end

endmodule
