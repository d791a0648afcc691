// -----------------------------------------------------------------------------
// pav_dbk_edge.sv
// Edge parameters of a filter line: blocks, bS inputs, indices
// -----------------------------------------------------------------------------

// disable_deblocking_filter_idc 2 leaves slice boundaries unfiltered. With one
// slice per picture there are none, so idc 2 filters exactly as idc 0.
module pav_dbk_edge
  import pav_pkg::*;
  import pav_dbk_pkg::*;
(
    input  logic                                        clk,
    input  dbk_info_t                                   cur_info,
    input  edge_info_t                                  left_info,
    input  edge_info_t                                  top_info,
    input  logic       [             1:0]               deblock_idc,
    input  logic       [CQP_OFFSET_W-1:0]               chroma_qp_offset,
    input  logic       [DBK_OFFSET_W-1:0]               alpha_offset,
    input  logic       [DBK_OFFSET_W-1:0]               beta_offset,
    input  logic                                        first_column,
    input  logic                                        first_row,
    input  op_t                                         select_op,
    input  logic       [   TAP_COUNT-1:0][SAMPLE_W-1:0] select_taps,
    output filter_in_t                                  select_line
);

  localparam int CLASSES = 3;

  // ---------------------------------------------------------------------------
  // Edge QP, clause 8.7.2.2
  // ---------------------------------------------------------------------------
  logic        [   QP_W-1:0] cur_qp;
  logic        [   QP_W-1:0] luma_qp_q       [CLASSES];
  logic        [   QP_W-1:0] chroma_qp_q     [CLASSES];
  logic        [   QP_W-1:0] luma_avg_q      [CLASSES];
  logic        [   QP_W-1:0] chroma_avg_q    [CLASSES];
  logic        [INDEX_W-1:0] index_a_q       [      2] [CLASSES];
  logic        [INDEX_W-1:0] index_b_q       [      2] [CLASSES];
  logic signed [     QP_W:0] chroma_offset;
  logic signed [     QP_W:0] filter_offset_a;
  logic signed [     QP_W:0] filter_offset_b;

  assign cur_qp          = cur_info.pcm ? '0 : cur_info.qp;
  assign chroma_offset   = (QP_W + 1)'($signed(chroma_qp_offset));
  assign filter_offset_a = (QP_W + 1)'($signed(alpha_offset)) <<< 1;
  assign filter_offset_b = (QP_W + 1)'($signed(beta_offset)) <<< 1;

  function automatic logic [QP_W-1:0] average(input logic [QP_W-1:0] a, input logic [QP_W-1:0] b);
    return QP_W'(({1'b0, a} + {1'b0, b} + 1'b1) >> 1);
  endfunction

  // Three registered steps from the macroblock's side data, settled long
  // before the first filter line
  always_ff @(posedge clk) begin
    luma_qp_q[EDGE_INTERNAL]   <= cur_qp;
    luma_qp_q[EDGE_LEFT]       <= left_info.qp;
    luma_qp_q[EDGE_TOP]        <= top_info.qp;
    chroma_qp_q[EDGE_INTERNAL] <= chroma_qp_of(clip_index(cur_qp, chroma_offset));
    chroma_qp_q[EDGE_LEFT]     <= chroma_qp_of(clip_index(left_info.qp, chroma_offset));
    chroma_qp_q[EDGE_TOP]      <= chroma_qp_of(clip_index(top_info.qp, chroma_offset));
    for (int edge_class = 0; edge_class < CLASSES; edge_class++) begin
      luma_avg_q[edge_class]   <= average(luma_qp_q[edge_class], luma_qp_q[EDGE_INTERNAL]);
      chroma_avg_q[edge_class] <= average(chroma_qp_q[edge_class], chroma_qp_q[EDGE_INTERNAL]);
      index_a_q[0][edge_class] <= clip_index(luma_avg_q[edge_class], filter_offset_a);
      index_b_q[0][edge_class] <= clip_index(luma_avg_q[edge_class], filter_offset_b);
      index_a_q[1][edge_class] <= clip_index(chroma_avg_q[edge_class], filter_offset_a);
      index_b_q[1][edge_class] <= clip_index(chroma_avg_q[edge_class], filter_offset_b);
    end
  end

  // ---------------------------------------------------------------------------
  // Blocks on either side of the line, clause 8.7.2.1
  // ---------------------------------------------------------------------------
  logic              sel_chroma;
  logic              sel_vertical;
  logic              sel_mb_edge;
  logic        [1:0] sel_segment;
  logic        [1:0] sel_luma_edge;
  logic        [3:0] q_block;
  logic        [3:0] p_block;
  logic              p_intra;
  logic              p_coded;
  mv_t               p_mv;
  edge_class_e       sel_class;

  // Chroma line k takes the bS of luma line 2k, chroma edge 1 is luma edge 2
  assign sel_chroma    = select_op.kind inside {OP_CHROMA_V, OP_CHROMA_H};
  assign sel_vertical  = select_op.kind inside {OP_LUMA_V, OP_CHROMA_V};
  assign sel_luma_edge = sel_chroma ? {select_op.edge_index[0], 1'b0} : select_op.edge_index;
  assign sel_mb_edge   = sel_luma_edge == 2'd0;
  assign sel_segment   = sel_chroma ? select_op.line[2:1] : select_op.line[3:2];
  assign q_block       = sel_vertical ? {sel_segment, sel_luma_edge} : {sel_luma_edge, sel_segment};
  assign p_block       = sel_vertical ? q_block - 4'd1 : q_block - 4'd4;
  assign sel_class     = !sel_mb_edge ? EDGE_INTERNAL : (sel_vertical ? EDGE_LEFT : EDGE_TOP);

  always_comb begin
    if (!sel_mb_edge) begin
      p_intra = cur_info.intra || cur_info.pcm;
      p_coded = cur_info.nonzero[p_block];
      p_mv    = cur_info.vectors[p_block];
    end else if (sel_vertical) begin
      p_intra = left_info.intra;
      p_coded = left_info.nonzero[sel_segment];
      p_mv    = left_info.vectors[sel_segment];
    end else begin
      p_intra = top_info.intra;
      p_coded = top_info.nonzero[sel_segment];
      p_mv    = top_info.vectors[sel_segment];
    end
  end

  // Picture edges are never filtered
  always_comb begin
    select_line = '0;
    select_line.chroma = sel_chroma;
    select_line.enable  = (deblock_idc != 2'd1) &&
                          !(sel_mb_edge && (sel_vertical ? first_column : first_row));
    select_line.mb_edge = sel_mb_edge;
    select_line.intra = p_intra || cur_info.intra || cur_info.pcm;
    select_line.coded = p_coded || cur_info.nonzero[q_block];
    select_line.p_mv = p_mv;
    select_line.q_mv = cur_info.vectors[q_block];
    select_line.index_a = index_a_q[sel_chroma][sel_class];
    select_line.index_b = index_b_q[sel_chroma][sel_class];
    select_line.taps = select_taps;
  end

  // Position and chroma component are not needed here
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{cur_info.pos, cur_info.pcm_check, select_op.component};
  // verilator lint_on UNUSEDSIGNAL

endmodule
