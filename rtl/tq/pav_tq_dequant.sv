// -----------------------------------------------------------------------------
// pav_tq_dequant.sv
// Inverse scaling for 4x4 blocks and DC terms, three stages
// -----------------------------------------------------------------------------

module pav_tq_dequant
  import pav_tq_pkg::*;
#(
    parameter int TAG_W = 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  logic        [   TAG_W-1:0] in_tag,
    input  quant_mode_e                in_mode,
    input  qp_split_t                  in_qp,
    input  logic signed [SCALED_W-1:0] in_level [BLOCK_SIZE],
    output logic                       out_valid,
    output logic        [   TAG_W-1:0] out_tag,
    output logic signed [SCALED_W-1:0] out_coef [BLOCK_SIZE]
);

  localparam int PRODUCT_W = SCALED_W + SCALE_W + 1;
  localparam int MAX_SHIFT = 8;
  localparam int SHIFTED_W = PRODUCT_W + MAX_SHIFT;
  localparam int LUMA_DC_BIAS = 2;
  localparam int LUMA_DC_BITS = 2;
  localparam int CHROMA_DC_BITS = 1;

  logic                        select_valid;
  logic        [    TAG_W-1:0] select_tag;
  quant_mode_e                 select_mode;
  logic        [ QP_DIV_W-1:0] select_qp_div;
  logic signed [ SCALED_W-1:0] select_level  [BLOCK_SIZE];
  logic        [  SCALE_W-1:0] select_scale  [BLOCK_SIZE];

  logic                        mul_valid;
  logic        [    TAG_W-1:0] mul_tag;
  quant_mode_e                 mul_mode;
  logic        [ QP_DIV_W-1:0] mul_qp_div;
  logic signed [PRODUCT_W-1:0] mul_product   [BLOCK_SIZE];

  // ---------------------------------------------------------------------------
  // Scaling factor selection
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int index = 0; index < BLOCK_SIZE; index++) begin
        if (in_mode == QMODE_4X4) begin
          select_scale[index] <= dequant_scale(in_qp.mod, coef_class(index[2], index[0]));
        end else begin
          select_scale[index] <= dequant_scale(in_qp.mod, CLASS_A);
        end
      end
      select_level  <= in_level;
      select_tag    <= in_tag;
      select_mode   <= in_mode;
      select_qp_div <= in_qp.div;
    end
  end

  // ---------------------------------------------------------------------------
  // Multiply
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (select_valid) begin
      for (int index = 0; index < BLOCK_SIZE; index++) begin
        mul_product[index] <= PRODUCT_W'(select_level[index]) *
            PRODUCT_W'($signed({1'b0, select_scale[index]}));
      end
      mul_tag    <= select_tag;
      mul_mode   <= select_mode;
      mul_qp_div <= select_qp_div;
    end
  end

  // ---------------------------------------------------------------------------
  // Shift by QP / 6, with the DC rounding rules
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (mul_valid) begin
      for (int index = 0; index < BLOCK_SIZE; index++) begin
        logic signed [SHIFTED_W-1:0] shifted;
        shifted = SHIFTED_W'(mul_product[index]) <<< mul_qp_div;
        case (mul_mode)
          QMODE_LUMA_DC:
          out_coef[index] <= SCALED_W'((shifted + SHIFTED_W'(LUMA_DC_BIAS)) >>> LUMA_DC_BITS);
          QMODE_CHROMA_DC: out_coef[index] <= SCALED_W'(shifted >>> CHROMA_DC_BITS);
          default: out_coef[index] <= SCALED_W'(shifted);
        endcase
      end
      out_tag <= mul_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_valid <= 1'b0;
      mul_valid    <= 1'b0;
      out_valid    <= 1'b0;
    end else begin
      select_valid <= in_valid;
      mul_valid    <= select_valid;
      out_valid    <= mul_valid;
    end
  end

endmodule
