// -----------------------------------------------------------------------------
// pav_tq_quant.sv
// Forward quantizer for one 4x4 block, four stages
// -----------------------------------------------------------------------------

module pav_tq_quant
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
    input  logic                       in_intra,
    input  logic                       in_clip,
    input  logic                       in_zero,
    input  logic signed [DC_SUM_W-1:0] in_coef  [BLOCK_SIZE],
    output logic                       out_valid,
    output logic        [   TAG_W-1:0] out_tag,
    output logic signed [ LEVEL_W-1:0] out_level[BLOCK_SIZE]
);

  localparam int MAG_W = DC_SUM_W - 1;
  localparam int PRODUCT_W = MAG_W + MF_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int SHIFT_W = 5;
  localparam int ROUND_W = OFFSET_W + 2;

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [SHIFT_W-1:0] shift;
    logic               clip;
  } control_t;

  logic                      is_dc;
  logic     [   ROUND_W-1:0] in_offset;
  logic                      abs_valid;
  control_t                  abs_control;
  logic     [   ROUND_W-1:0] abs_offset;
  logic     [     MAG_W-1:0] abs_magnitude[BLOCK_SIZE];
  logic     [BLOCK_SIZE-1:0] abs_negative;
  logic     [      MF_W-1:0] abs_mf       [BLOCK_SIZE];

  logic                      mul_valid;
  control_t                  mul_control;
  logic     [   ROUND_W-1:0] mul_offset;
  logic     [ PRODUCT_W-1:0] mul_product  [BLOCK_SIZE];
  logic     [BLOCK_SIZE-1:0] mul_negative;

  logic                      add_valid;
  control_t                  add_control;
  logic     [     SUM_W-1:0] add_sum      [BLOCK_SIZE];
  logic     [BLOCK_SIZE-1:0] add_negative;

  control_t                  in_control;
  logic     [  QP_DIV_W-1:0] qp_div;
  logic     [  QP_MOD_W-1:0] qp_mod;
  logic     [  OFFSET_W-1:0] offset;

  // ---------------------------------------------------------------------------
  // Block control
  // ---------------------------------------------------------------------------
  assign qp_div = in_qp.div;
  assign qp_mod = in_qp.mod;
  assign offset = quant_offset(qp_div, in_intra);

  assign is_dc  = (in_mode != QMODE_4X4);

  // The luma DC Hadamard output is not halved, so its shift is two bits longer
  // and its offset is four times f.
  always_comb begin
    in_control.tag  = in_tag;
    in_control.clip = in_clip;
    case (in_mode)
      QMODE_LUMA_DC: begin
        in_control.shift = unsigned'(SHIFT_W'(QBITS_BASE + 2)) + SHIFT_W'(qp_div);
        in_offset        = {offset, 2'b00};
      end
      QMODE_CHROMA_DC: begin
        in_control.shift = unsigned'(SHIFT_W'(QBITS_BASE + 1)) + SHIFT_W'(qp_div);
        in_offset        = {1'b0, offset, 1'b0};
      end
      default: begin
        in_control.shift = unsigned'(SHIFT_W'(QBITS_BASE)) + SHIFT_W'(qp_div);
        in_offset        = {2'b00, offset};
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Magnitude and multiplier selection
  // ---------------------------------------------------------------------------
  // A forced intra macroblock is quantized with a multiplier of 0. Every
  // rounding offset is below 2^qbits, so every level comes out 0, and the
  // select stays off the coefficient path.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int index = 0; index < BLOCK_SIZE; index++) begin
        logic            negative;
        logic [MF_W-1:0] factor;
        negative = in_coef[index][DC_SUM_W-1];
        factor   = quant_mf(qp_mod, is_dc ? CLASS_A : coef_class(index[2], index[0]));
        abs_negative[index]  <= negative;
        abs_magnitude[index] <= unsigned'(MAG_W'(negative ? -in_coef[index] : in_coef[index]));
        abs_mf[index]        <= in_zero ? '0 : factor;
      end
      abs_control <= in_control;
      abs_offset  <= in_offset;
    end
  end

  // ---------------------------------------------------------------------------
  // Multiply
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (abs_valid) begin
      for (int index = 0; index < BLOCK_SIZE; index++) begin
        mul_product[index] <= PRODUCT_W'(abs_magnitude[index]) * PRODUCT_W'(abs_mf[index]);
      end
      mul_negative <= abs_negative;
      mul_control  <= abs_control;
      mul_offset   <= abs_offset;
    end
  end

  // ---------------------------------------------------------------------------
  // Rounding offset
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (mul_valid) begin
      for (int index = 0; index < BLOCK_SIZE; index++) begin
        add_sum[index] <= SUM_W'(mul_product[index]) + SUM_W'(mul_offset);
      end
      add_negative <= mul_negative;
      add_control  <= mul_control;
    end
  end

  // ---------------------------------------------------------------------------
  // Shift, clip and sign
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (add_valid) begin
      for (int index = 0; index < BLOCK_SIZE; index++) begin
        logic [  SUM_W-1:0] shifted;
        logic [LEVEL_W-1:0] magnitude;
        shifted = add_sum[index] >> add_control.shift;
        if (add_control.clip && (shifted > SUM_W'(unsigned'(CAVLC_LEVEL_MAX)))) begin
          magnitude = LEVEL_W'(CAVLC_LEVEL_MAX);
        end else begin
          magnitude = LEVEL_W'(shifted);
        end
        out_level[index] <= add_negative[index] ? -$signed(magnitude) : $signed(magnitude);
      end
      out_tag <= add_control.tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abs_valid <= 1'b0;
      mul_valid <= 1'b0;
      add_valid <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      abs_valid <= in_valid;
      mul_valid <= abs_valid;
      add_valid <= mul_valid;
      out_valid <= add_valid;
    end
  end

endmodule
