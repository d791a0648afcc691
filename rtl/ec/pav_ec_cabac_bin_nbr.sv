// -----------------------------------------------------------------------------
// pav_ec_cabac_bin_nbr.sv
// CABAC neighbour state and context row
// -----------------------------------------------------------------------------

// The coded_block_flags of the current macroblock are kept until it ends. Then
// its right edge goes to flip-flops for the next macroblock and its bottom edge
// to the context row, one entry per macroblock column. A row entry holds either
// the vector differences of an inter macroblock or the flags of an intra one
// in the same bits, which keeps it at 64 bits, the width of one macro.
module pav_ec_cabac_bin_nbr
  import pav_pkg::*;
  import pav_ec_cabac_bin_pkg::*;
#(
    parameter int MAX_WIDTH = 1920
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // Macroblock start, the context row entry is read for the top neighbour
    input  logic                                      mb_start,
    input  logic                                      restart,
    // Narrow builds address the context row with the low column bits only
    // verilator lint_off UNUSEDSIGNAL
    input  logic            [           MB_X_W-1:0]   start_x,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                      start_has_top,
    // Coded flag of a residual block of the current macroblock
    input  logic                                      block_valid,
    input  logic            [SYNTAX_WORD_INDEX_W-1:0] block,
    input  logic                                      block_coded,
    // Macroblock end, with the fields that later macroblocks read
    input  logic                                      mb_end,
    // Only the fields that later macroblocks need are read
    // verilator lint_off UNUSEDSIGNAL
    input  mb_syntax_t                                mb,
    // verilator lint_on UNUSEDSIGNAL
    // Neighbours and the flags of the current macroblock
    output nbr_t                                      left,
    output nbr_t                                      top,
    output logic            [       BLOCKS_4X4-1:0]   own_luma,        // raster order
    output logic            [                  1:0][3:0] own_chroma_ac  // raster order
);

  localparam int COLUMNS = (MAX_WIDTH + MB_SIZE - 1) / MB_SIZE;
  localparam int ROW_ADDR_W = (COLUMNS > 1) ? $clog2(COLUMNS) : 1;
  localparam int MOTION_W = 8 * ABS_MVD_W;

  // Macroblock kinds of a row entry
  localparam logic [1:0] KIND_INTER = 2'd0;
  localparam logic [1:0] KIND_SKIP = 2'd1;
  localparam logic [1:0] KIND_PCM = 2'd2;
  localparam logic [1:0] KIND_INTRA = 2'd3;

  typedef struct packed {
    logic [1:0]          kind;
    logic [1:0]          cbp_luma;
    logic [1:0]          cbp_chroma;
    logic [3:0]          luma_coded;
    logic [1:0]          chroma_dc_coded;
    logic [1:0][1:0]     chroma_ac_coded;
    logic [MOTION_W-1:0] motion;  // mvd_x and mvd_y, or the intra flags
  } row_entry_t;

  localparam int ENTRY_W = $bits(row_entry_t);

  localparam logic [SYNTAX_WORD_INDEX_W-1:0] LUMA_AC0 = SYNTAX_WORD_INDEX_W'(SYN_LUMA_AC0);
  localparam logic [SYNTAX_WORD_INDEX_W-1:0] LUMA_AC15 = SYNTAX_WORD_INDEX_W'(SYN_LUMA_AC0 + 15);
  localparam logic [SYNTAX_WORD_INDEX_W-1:0] CB_DC = SYNTAX_WORD_INDEX_W'(SYN_CB_DC);
  localparam logic [SYNTAX_WORD_INDEX_W-1:0] CR_DC = SYNTAX_WORD_INDEX_W'(SYN_CR_DC);
  localparam logic [SYNTAX_WORD_INDEX_W-1:0] CB_AC0 = SYNTAX_WORD_INDEX_W'(SYN_CB_AC0);
  localparam logic [SYNTAX_WORD_INDEX_W-1:0] CR_AC0 = SYNTAX_WORD_INDEX_W'(SYN_CR_AC0);

  // ---------------------------------------------------------------------------
  // Flags of the current macroblock
  // ---------------------------------------------------------------------------

  logic       own_luma_dc;
  logic [1:0] own_chroma_dc;
  logic [3:0] luma_index;
  logic [3:0] luma_raster;
  logic [1:0] chroma_index;

  assign luma_index   = 4'(block - LUMA_AC0);
  assign luma_raster  = {luma_index[3], luma_index[1], luma_index[2], luma_index[0]};
  assign chroma_index = (block >= CR_AC0) ? 2'(block - CR_AC0) : 2'(block - CB_AC0);

  always_ff @(posedge clk) begin
    if (!rst_n || mb_start || restart) begin
      own_luma_dc   <= 1'b0;
      own_luma      <= '0;
      own_chroma_dc <= '0;
      own_chroma_ac <= '0;
    end else if (block_valid) begin
      if (block == unsigned'(SYNTAX_WORD_INDEX_W'(SYN_LUMA_DC))) begin
        own_luma_dc <= block_coded;
      end else if (block <= LUMA_AC15) begin
        own_luma[luma_raster] <= block_coded;
      end else if (block == CB_DC) begin
        own_chroma_dc[0] <= block_coded;
      end else if (block == CR_DC) begin
        own_chroma_dc[1] <= block_coded;
      end else if (block >= CR_AC0) begin
        own_chroma_ac[1][chroma_index] <= block_coded;
      end else begin
        own_chroma_ac[0][chroma_index] <= block_coded;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Edges of the finished macroblock
  // ---------------------------------------------------------------------------

  logic                      skip;
  logic                      pcm;
  logic                      intra;
  logic [3:0][ABS_MVD_W-1:0] right_mvd_x;
  logic [3:0][ABS_MVD_W-1:0] right_mvd_y;
  logic [3:0][ABS_MVD_W-1:0] bottom_mvd_x;
  logic [3:0][ABS_MVD_W-1:0] bottom_mvd_y;
  nbr_t                      right_edge;
  nbr_t                      bottom_edge;

  assign skip  = (mb.mb_type == MB_P_SKIP);
  assign pcm   = (mb.mb_type == MB_I_PCM);
  assign intra = mb.mb_type inside {MB_I_16X16, MB_I_4X4, MB_I_PCM};

  // Partition of a 4x4 block, from its column and row
  function automatic logic [1:0] partition(input mb_type_e mb_type, input int column, input int row);
    case (mb_type)
      MB_P_16X8: return unsigned'(2'(row / 2));
      MB_P_8X16: return unsigned'(2'(column / 2));
      MB_P_8X8:  return unsigned'(2'(2 * (row / 2) + column / 2));
      default:   return 2'd0;
    endcase
  endfunction

  // Absolute vector differences along the right column and the bottom row
  always_comb begin
    for (int index = 0; index < 4; index++) begin
      right_mvd_x[index]  = '0;
      right_mvd_y[index]  = '0;
      bottom_mvd_x[index] = '0;
      bottom_mvd_y[index] = '0;
      if (!skip && !intra) begin
        right_mvd_x[index]  = abs_mvd(mb.mvds[partition(mb.mb_type, 3, index)].x);
        right_mvd_y[index]  = abs_mvd(mb.mvds[partition(mb.mb_type, 3, index)].y);
        bottom_mvd_x[index] = abs_mvd(mb.mvds[partition(mb.mb_type, index, 3)].x);
        bottom_mvd_y[index] = abs_mvd(mb.mvds[partition(mb.mb_type, index, 3)].y);
      end
    end
  end

  always_comb begin
    logic coded_mb;
    coded_mb                       = !skip && !pcm;

    right_edge.skip                = skip;
    right_edge.pcm                 = pcm;
    right_edge.intra4              = (mb.mb_type == MB_I_4X4);
    right_edge.chroma_nonzero      = mb.mb_type inside {MB_I_16X16, MB_I_4X4} &&
                                     (mb.chroma_mode != CHROMA_DC);
    right_edge.cbp_luma            = coded_mb ? {mb.cbp_luma[3], mb.cbp_luma[1]} : 2'b00;
    right_edge.cbp_chroma          = coded_mb ? mb.cbp_chroma : 2'b00;
    right_edge.luma_dc_coded       = own_luma_dc;
    right_edge.luma_coded          = {own_luma[15], own_luma[11], own_luma[7], own_luma[3]};
    right_edge.chroma_dc_coded     = own_chroma_dc;
    right_edge.chroma_ac_coded[0]  = {own_chroma_ac[0][3], own_chroma_ac[0][1]};
    right_edge.chroma_ac_coded[1]  = {own_chroma_ac[1][3], own_chroma_ac[1][1]};
    right_edge.mvd_x               = right_mvd_x;
    right_edge.mvd_y               = right_mvd_y;

    bottom_edge                    = right_edge;
    bottom_edge.cbp_luma           = coded_mb ? {mb.cbp_luma[3], mb.cbp_luma[2]} : 2'b00;
    bottom_edge.luma_coded         = own_luma[15:12];
    bottom_edge.chroma_ac_coded[0] = own_chroma_ac[0][3:2];
    bottom_edge.chroma_ac_coded[1] = own_chroma_ac[1][3:2];
    bottom_edge.mvd_x              = bottom_mvd_x;
    bottom_edge.mvd_y              = bottom_mvd_y;
  end

  // ---------------------------------------------------------------------------
  // Left neighbour
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left <= '0;
    end else if (mb_end) begin
      left <= right_edge;
    end
  end

  // ---------------------------------------------------------------------------
  // Context row
  // ---------------------------------------------------------------------------

  row_entry_t row_write;
  row_entry_t row_read;

  always_comb begin
    row_write.cbp_luma        = bottom_edge.cbp_luma;
    row_write.cbp_chroma      = bottom_edge.cbp_chroma;
    row_write.luma_coded      = bottom_edge.luma_coded;
    row_write.chroma_dc_coded = bottom_edge.chroma_dc_coded;
    row_write.chroma_ac_coded = bottom_edge.chroma_ac_coded;
    if (bottom_edge.skip) begin
      row_write.kind   = KIND_SKIP;
      row_write.motion = '0;
    end else if (bottom_edge.pcm) begin
      row_write.kind   = KIND_PCM;
      row_write.motion = '0;
    end else if (intra) begin
      row_write.kind   = KIND_INTRA;
      row_write.motion = MOTION_W'({
        bottom_edge.intra4, bottom_edge.chroma_nonzero, bottom_edge.luma_dc_coded
      });
    end else begin
      row_write.kind   = KIND_INTER;
      row_write.motion = {bottom_edge.mvd_x, bottom_edge.mvd_y};
    end
  end

  // Read at the start of a macroblock below the first row, written at its end
  pav_ram_sp #(
      .WIDTH(ENTRY_W),
      .DEPTH(COLUMNS)
  ) u_row_ram (
      .clk  (clk),
      .sel  (mb_end || (mb_start && start_has_top)),
      .write(mb_end),
      .addr (mb_end ? mb.pos.x[ROW_ADDR_W-1:0] : start_x[ROW_ADDR_W-1:0]),
      .wdata(row_write),
      .wmask('1),
      .rdata(row_read)
  );

  always_comb begin
    logic top_intra;
    top_intra           = (row_read.kind == KIND_INTRA);
    top.skip            = (row_read.kind == KIND_SKIP);
    top.pcm             = (row_read.kind == KIND_PCM);
    top.intra4          = top_intra && row_read.motion[2];
    top.chroma_nonzero  = top_intra && row_read.motion[1];
    top.luma_dc_coded   = top_intra && row_read.motion[0];
    top.cbp_luma        = row_read.cbp_luma;
    top.cbp_chroma      = row_read.cbp_chroma;
    top.luma_coded      = row_read.luma_coded;
    top.chroma_dc_coded = row_read.chroma_dc_coded;
    top.chroma_ac_coded = row_read.chroma_ac_coded;
    {top.mvd_x, top.mvd_y} = top_intra ? '0 : row_read.motion;
  end

endmodule
