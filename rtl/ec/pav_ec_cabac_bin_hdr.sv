// -----------------------------------------------------------------------------
// pav_ec_cabac_bin_hdr.sv
// CABAC macroblock header element descriptors
// -----------------------------------------------------------------------------

module pav_ec_cabac_bin_hdr
  import pav_pkg::*;
  import pav_ec_pkg::*;
  import pav_ec_cabac_bin_pkg::*;
(
    input  logic              [STEP_W-1:0] step,
    // Position, QP and coded flags are not part of the header syntax
    // verilator lint_off UNUSEDSIGNAL
    input  mb_syntax_t                     mb,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           p_slice,
    input  logic                           last_mb,
    input  logic                           previous_delta,
    input  logic                           avail_left,
    input  logic                           avail_top,
    // The coded_block_flags of the neighbours are read by the residual blocks
    // verilator lint_off UNUSEDSIGNAL
    input  nbr_t                           left,
    input  nbr_t                           top,
    // verilator lint_on UNUSEDSIGNAL
    output desc_t                          desc
);

  localparam int PART_W = 2;
  localparam int INTRA4_INDEX_W = 4;
  localparam int MVD_SUM_W = ABS_MVD_W + 1;
  localparam logic [MVD_W-1:0] MVD_PREFIX_MAX = 13'd9;
  localparam logic [QP_DELTA_W-1:0] QP_DELTA_ZERO = '0;

  // ---------------------------------------------------------------------------
  // Macroblock type
  // ---------------------------------------------------------------------------

  logic chroma_coded;

  assign chroma_coded = (mb.cbp_chroma != 2'd0);

  // mb_type bins, in I slices after a first bin with neighbour context
  logic       [CTX_INDEX_W-1:0] type_ctx;
  fixed_bin_t [ FIXED_BINS-1:0] type_bins;
  logic       [FIXED_COUNT_W-1:0] type_count;

  always_comb begin
    logic [CTX_INDEX_W-1:0] suffix_base;
    logic [CTX_INDEX_W-1:0] luma_ctx;
    logic [CTX_INDEX_W-1:0] chroma_ctx;
    logic [CTX_INDEX_W-1:0] chroma_two_ctx;
    logic [CTX_INDEX_W-1:0] mode_high_ctx;
    logic [CTX_INDEX_W-1:0] mode_low_ctx;
    int                     first;

    type_ctx = CTX_TYPE_I + CTX_INDEX_W'(avail_left && !left.intra4) +
               CTX_INDEX_W'(avail_top && !top.intra4);
    type_bins = '0;
    type_count = '0;

    // Intra bins after the prefix of a P slice or the first bin of an I slice
    if (p_slice) begin
      suffix_base    = CTX_TYPE_P_SUFFIX;
      luma_ctx       = CTX_TYPE_P_SUFFIX + 9'd1;
      chroma_ctx     = CTX_TYPE_P_SUFFIX + 9'd2;
      chroma_two_ctx = CTX_TYPE_P_SUFFIX + 9'd2;
      mode_high_ctx  = CTX_TYPE_P_SUFFIX + 9'd3;
      mode_low_ctx   = CTX_TYPE_P_SUFFIX + 9'd3;
      type_bins[0]   = decision(CTX_TYPE_P_PREFIX, 1'b1);
      type_bins[1]   = decision(suffix_base, !(mb.mb_type == MB_I_4X4));
      first          = 2;
    end else begin
      suffix_base    = CTX_TYPE_I;
      luma_ctx       = CTX_TYPE_I + 9'd3;
      chroma_ctx     = CTX_TYPE_I + 9'd4;
      chroma_two_ctx = CTX_TYPE_I + 9'd5;
      mode_high_ctx  = CTX_TYPE_I + 9'd6;
      mode_low_ctx   = CTX_TYPE_I + 9'd7;
      type_bins[0]   = decision(type_ctx, !(mb.mb_type == MB_I_4X4));
      first          = 1;
    end

    case (mb.mb_type)
      MB_P_16X16: begin
        type_bins[0] = decision(CTX_TYPE_P_PREFIX, 1'b0);
        type_bins[1] = decision(CTX_TYPE_P_PREFIX + 9'd1, 1'b0);
        type_bins[2] = decision(CTX_TYPE_P_PREFIX + 9'd2, 1'b0);
        type_count   = 4'd3;
      end
      MB_P_16X8: begin
        type_bins[0] = decision(CTX_TYPE_P_PREFIX, 1'b0);
        type_bins[1] = decision(CTX_TYPE_P_PREFIX + 9'd1, 1'b1);
        type_bins[2] = decision(CTX_TYPE_P_PREFIX + 9'd3, 1'b1);
        type_count   = 4'd3;
      end
      MB_P_8X16: begin
        type_bins[0] = decision(CTX_TYPE_P_PREFIX, 1'b0);
        type_bins[1] = decision(CTX_TYPE_P_PREFIX + 9'd1, 1'b1);
        type_bins[2] = decision(CTX_TYPE_P_PREFIX + 9'd3, 1'b0);
        type_count   = 4'd3;
      end
      MB_P_8X8: begin
        type_bins[0] = decision(CTX_TYPE_P_PREFIX, 1'b0);
        type_bins[1] = decision(CTX_TYPE_P_PREFIX + 9'd1, 1'b0);
        type_bins[2] = decision(CTX_TYPE_P_PREFIX + 9'd2, 1'b1);
        type_count   = 4'd3;
      end
      MB_I_4X4: begin
        type_count = unsigned'(FIXED_COUNT_W'(first));
      end
      MB_I_PCM: begin
        type_bins[first] = terminate(1'b1);
        type_count       = unsigned'(FIXED_COUNT_W'(first + 1));
      end
      MB_I_16X16: begin
        type_bins[first]   = terminate(1'b0);
        type_bins[first+1] = decision(luma_ctx, mb.cbp_luma != '0);
        type_bins[first+2] = decision(chroma_ctx, chroma_coded);
        if (chroma_coded) begin
          type_bins[first+3] = decision(chroma_two_ctx, mb.cbp_chroma == 2'd2);
          type_bins[first+4] = decision(mode_high_ctx, mb.intra16_mode[1]);
          type_bins[first+5] = decision(mode_low_ctx, mb.intra16_mode[0]);
          type_count         = unsigned'(FIXED_COUNT_W'(first + 6));
        end else begin
          type_bins[first+3] = decision(mode_high_ctx, mb.intra16_mode[1]);
          type_bins[first+4] = decision(mode_low_ctx, mb.intra16_mode[0]);
          type_count         = unsigned'(FIXED_COUNT_W'(first + 5));
        end
      end
      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Vector differences
  // ---------------------------------------------------------------------------

  logic [     PART_W-1:0] part;
  logic                   component_y;
  logic [ABS_MVD_W-1:0]   mvd_a;
  logic [ABS_MVD_W-1:0]   mvd_b;
  logic [MVD_SUM_W-1:0]   mvd_sum;
  logic [CTX_INDEX_W-1:0] mvd_base;
  logic [CTX_INDEX_W-1:0] mvd_first;
  logic signed [MVD_W-1:0] mvd_value;
  logic [MVD_W-1:0]       mvd_magnitude;

  assign part        = PART_W'((step - STEP_MVD) >> 1);
  assign component_y = step[0] ^ STEP_MVD[0];
  assign mvd_base    = component_y ? CTX_MVD_Y : CTX_MVD_X;
  assign mvd_value   = component_y ? mb.mvds[part].y : mb.mvds[part].x;
  assign mvd_magnitude = unsigned'(mvd_value[MVD_W-1] ? MVD_W'(-mvd_value) : MVD_W'(mvd_value));

  function automatic logic [ABS_MVD_W-1:0] own_mvd(input mvd_t value, input logic y);
    return y ? abs_mvd(value.y) : abs_mvd(value.x);
  endfunction

  // Partitions A and B of the partition, inside the macroblock or on its edge
  always_comb begin
    logic [ABS_MVD_W-1:0] left_value;
    logic [ABS_MVD_W-1:0] top_value;
    logic [1:0]           row;
    logic [1:0]           column;

    row    = 2'd0;
    column = 2'd0;
    mvd_a  = '0;
    mvd_b  = '0;
    case (mb.mb_type)
      MB_P_16X8: row = {part[0], 1'b0};
      MB_P_8X16: column = {part[0], 1'b0};
      MB_P_8X8: begin
        row    = {part[1], 1'b0};
        column = {part[0], 1'b0};
      end
      default: begin
      end
    endcase

    left_value = component_y ? left.mvd_y[row] : left.mvd_x[row];
    top_value  = component_y ? top.mvd_y[column] : top.mvd_x[column];

    if (column != 2'd0) begin
      mvd_a = own_mvd(mb.mvds[part-PART_W'(1'b1)], component_y);
    end else if (avail_left) begin
      mvd_a = left_value;
    end

    if (row != 2'd0) begin
      mvd_b = own_mvd(
          mb.mvds[(mb.mb_type == MB_P_8X8) ? part - PART_W'(2'd2) : part - PART_W'(1'b1)],
          component_y);
    end else if (avail_top) begin
      mvd_b = top_value;
    end
  end

  assign mvd_sum = MVD_SUM_W'(mvd_a) + MVD_SUM_W'(mvd_b);

  always_comb begin
    if (mvd_sum < unsigned'(MVD_SUM_W'(3))) begin
      mvd_first = mvd_base;
    end else if (mvd_sum <= unsigned'(MVD_SUM_W'(32))) begin
      mvd_first = mvd_base + 9'd1;
    end else begin
      mvd_first = mvd_base + 9'd2;
    end
  end

  // ---------------------------------------------------------------------------
  // Coded block pattern
  // ---------------------------------------------------------------------------

  fixed_bin_t [FIXED_BINS-1:0]    cbp_bins;
  logic       [FIXED_COUNT_W-1:0] cbp_count;

  always_comb begin
    logic [3:0] cbp;
    logic       left_row0;
    logic       left_row1;
    logic       top_col0;
    logic       top_col1;
    logic       left_chroma0;
    logic       left_chroma1;
    logic       top_chroma0;
    logic       top_chroma1;

    cbp       = mb.cbp_luma;
    left_row0 = avail_left && !left.pcm && !left.cbp_luma[0];
    left_row1 = avail_left && !left.pcm && !left.cbp_luma[1];
    top_col0  = avail_top && !top.pcm && !top.cbp_luma[0];
    top_col1  = avail_top && !top.pcm && !top.cbp_luma[1];

    left_chroma0 = avail_left && !left.skip && (left.pcm || (left.cbp_chroma != 2'd0));
    left_chroma1 = avail_left && !left.skip && (left.pcm || (left.cbp_chroma == 2'd2));
    top_chroma0  = avail_top && !top.skip && (top.pcm || (top.cbp_chroma != 2'd0));
    top_chroma1  = avail_top && !top.skip && (top.pcm || (top.cbp_chroma == 2'd2));

    cbp_bins    = '0;
    cbp_bins[0] = decision(CTX_CBP_LUMA + 9'(left_row0) + 9'({top_col0, 1'b0}), cbp[0]);
    cbp_bins[1] = decision(CTX_CBP_LUMA + 9'(!cbp[0]) + 9'({top_col1, 1'b0}), cbp[1]);
    cbp_bins[2] = decision(CTX_CBP_LUMA + 9'(left_row1) + 9'({!cbp[0], 1'b0}), cbp[2]);
    cbp_bins[3] = decision(CTX_CBP_LUMA + 9'(!cbp[2]) + 9'({!cbp[1], 1'b0}), cbp[3]);
    cbp_bins[4] =
        decision(CTX_CBP_CHROMA + 9'(left_chroma0) + 9'({top_chroma0, 1'b0}), chroma_coded);
    cbp_bins[5] = decision(CTX_CBP_CHROMA + 9'd4 + 9'(left_chroma1) + 9'({top_chroma1, 1'b0}),
                           mb.cbp_chroma == 2'd2);
    cbp_count   = chroma_coded ? 4'd6 : 4'd5;
  end

  // ---------------------------------------------------------------------------
  // Descriptor of the step
  // ---------------------------------------------------------------------------

  logic [INTRA4_INDEX_W-1:0] intra4;
  logic [             2:0] remaining;
  logic [      UNARY_W-1:0] delta_mapped;
  logic [CTX_INDEX_W-1:0]   chroma_first;

  assign intra4       = INTRA4_INDEX_W'(step - STEP_INTRA4);
  assign remaining    = mb.rem_intra4_modes[intra4];
  assign chroma_first = CTX_CHROMA_MODE + 9'(avail_left && left.chroma_nonzero) +
                        9'(avail_top && top.chroma_nonzero);

  // Table 9-3 mapping of mb_qp_delta
  always_comb begin
    if (!mb.qp_delta[QP_DELTA_W-1] && (mb.qp_delta != signed'(QP_DELTA_ZERO))) begin
      delta_mapped = UNARY_W'((unsigned'(mb.qp_delta) << 1) - 1'b1);
    end else begin
      delta_mapped = unsigned'(UNARY_W'(-(mb.qp_delta <<< 1)));
    end
  end

  always_comb begin
    desc = '0;
    if (step == STEP_SLICE_START) begin
      desc.pass      = 1'b1;
      desc.pass_kind = BIN_START;
    end else if (step == STEP_SKIP) begin
      desc.fixed_count = 4'd1;
      desc.fixed[0] = decision(CTX_SKIP + 9'(avail_left && !left.skip) + 9'(avail_top && !top.skip),
                               mb.mb_type == MB_P_SKIP);
    end else if (step == STEP_MB_TYPE) begin
      desc.fixed_count = type_count;
      desc.fixed       = type_bins;
    end else if (step == STEP_SUB_TYPE) begin
      desc.fixed_count = 4'd4;
      for (int index = 0; index < 4; index++) begin
        desc.fixed[index] = decision(CTX_SUB_TYPE, 1'b1);
      end
    end else if ((step >= STEP_INTRA4) && (step < STEP_CHROMA_MODE)) begin
      desc.fixed[0] = decision(CTX_PREV_MODE, mb.prev_intra4_flags[intra4]);
      desc.fixed[1] = decision(CTX_REM_MODE, remaining[0]);
      desc.fixed[2] = decision(CTX_REM_MODE, remaining[1]);
      desc.fixed[3] = decision(CTX_REM_MODE, remaining[2]);
      desc.fixed_count = mb.prev_intra4_flags[intra4] ? 4'd1 : 4'd4;
    end else if (step == STEP_CHROMA_MODE) begin
      desc.unary     = 1'b1;
      desc.ones      = UNARY_W'(mb.chroma_mode);
      desc.truncated = (mb.chroma_mode == CHROMA_PLANE);
      desc.unary_ctx = {{4{CTX_CHROMA_MODE + 9'd3}}, chroma_first};
    end else if ((step >= STEP_MVD) && (step < STEP_CBP)) begin
      desc.unary     = 1'b1;
      desc.ones      = (mvd_magnitude >= MVD_PREFIX_MAX) ? UNARY_W'(9) : UNARY_W'(mvd_magnitude);
      desc.truncated = (mvd_magnitude >= MVD_PREFIX_MAX);
      desc.unary_ctx = {
        mvd_base + 9'd6, mvd_base + 9'd5, mvd_base + 9'd4, mvd_base + 9'd3, mvd_first
      };
      desc.suffix       = (mvd_magnitude >= MVD_PREFIX_MAX);
      desc.suffix_k     = SUFFIX_K_W'(3);
      desc.suffix_value = SUFFIX_W'(mvd_magnitude - MVD_PREFIX_MAX);
      desc.sign         = (mvd_magnitude != '0);
      desc.sign_value   = mvd_value[MVD_W-1];
    end else if (step == STEP_CBP) begin
      desc.fixed_count = cbp_count;
      desc.fixed       = cbp_bins;
    end else if (step == STEP_QP_DELTA) begin
      desc.unary     = 1'b1;
      desc.ones      = delta_mapped;
      desc.unary_ctx = {
        {3{CTX_QP_DELTA + 9'd3}}, CTX_QP_DELTA + 9'd2, CTX_QP_DELTA + 9'(previous_delta)
      };
    end else if (step == STEP_END_OF_SLICE) begin
      desc.fixed_count = 4'd1;
      desc.fixed[0]    = terminate(last_mb);
    end else if (step == STEP_MB_END) begin
      desc.pass         = 1'b1;
      desc.pass_kind    = BIN_ELEMENT;
      desc.pass_element = make_element(ELEM_MB_END, '0, '0);
    end else if (step == STEP_SLICE_ALIGN) begin
      desc.pass         = 1'b1;
      desc.pass_kind    = BIN_ELEMENT;
      desc.pass_element = make_element(ELEM_ALIGN, '0, '0);
    end
  end

endmodule
