// -----------------------------------------------------------------------------
// pav_ec_pack.sv
// Bit packer from codes to 32-bit words
// -----------------------------------------------------------------------------

// Up to 31 bits wait in the accumulator, first bit at the top. A raw element
// first flushes the whole bytes held, so raw words never mix with coded bytes.
module pav_ec_pack
  import pav_pkg::*;
  import pav_ec_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    // Elements
    input  logic                  in_valid,
    output logic                  in_ready,
    input  element_t              in_element,
    // Words
    output logic                  out_valid,
    input  logic                  out_ready,
    output word_t                 out_word,
    // Bits per macroblock
    output logic                  mb_bits_valid,
    output logic     [BITS_W-1:0] mb_bits,
    output logic                  busy
);

  localparam int ACC_W = 2 * WORD_W;
  localparam int FILL_W = 6;
  localparam int SHIFT_W = 7;
  localparam logic [SHIFT_W-1:0] ACC_SHIFT = SHIFT_W'(ACC_W);
  localparam logic [FILL_W:0] WORD_FILL = (FILL_W + 1)'(WORD_W);
  localparam logic [LENGTH_W-1:0] VALUE_LENGTH = LENGTH_W'(VALUE_W);
  localparam logic [LENGTH_W-1:0] WORD_LENGTH = LENGTH_W'(WORD_W);

  logic [ ACC_W-1:0] accumulator;
  logic [FILL_W-1:0] fill;
  logic [BITS_W-1:0] bit_count;
  logic              advance;

  assign advance = !out_valid || out_ready;

  // ---------------------------------------------------------------------------
  // Code placement
  // ---------------------------------------------------------------------------

  logic [         2:0] align_pad;
  logic [LENGTH_W-1:0] length;
  logic [ VALUE_W-1:0] value;
  logic [ VALUE_W-1:0] value_mask;
  logic [ SHIFT_W-1:0] shift;
  logic [   ACC_W-1:0] placed;
  logic [   ACC_W-1:0] merged;
  logic [    FILL_W:0] fill_sum;

  // Bits to the next byte boundary
  assign align_pad = 3'd0 - fill[2:0];

  always_comb begin
    if (in_element.kind == ELEM_ALIGN) begin
      length = LENGTH_W'(align_pad);
      value  = in_element.value[0] ? '1 : '0;
    end else begin
      length = in_element.length;
      value  = in_element.value;
    end
    value_mask = (length >= VALUE_LENGTH) ? '1 : ~(VALUE_W'('1) << length);
    shift      = ACC_SHIFT - SHIFT_W'(fill) - SHIFT_W'(length);
    placed     = ACC_W'(value & value_mask) << shift;
    merged     = accumulator | placed;
    fill_sum   = (FILL_W + 1)'(fill) + (FILL_W + 1)'(length);
  end

  // ---------------------------------------------------------------------------
  // Element handling
  // ---------------------------------------------------------------------------

  logic  coded;
  logic  raw_flush;
  logic  word_valid;
  word_t word;

  assign coded     = in_element.kind inside {ELEM_BITS, ELEM_ALIGN};
  assign raw_flush = (in_element.kind == ELEM_RAW) && (fill != '0);
  assign in_ready  = advance && !raw_flush;

  always_comb begin
    word_valid = 1'b0;
    word       = '0;
    word.data  = accumulator[ACC_W-1-:WORD_W];
    if (in_valid && advance) begin
      case (in_element.kind)
        ELEM_BITS, ELEM_ALIGN: begin
          word_valid = (fill_sum >= WORD_FILL);
          word.data  = merged[ACC_W-1-:WORD_W];
          word.bytes = 3'(WORD_BYTES);
        end
        ELEM_RAW: begin
          word_valid = 1'b1;
          if (raw_flush) begin
            word.bytes = 3'(fill >> 3);
          end else begin
            word.data  = in_element.value << (WORD_LENGTH - in_element.length);
            word.bytes = 3'(in_element.length >> 3);
            word.raw   = 1'b1;
          end
        end
        ELEM_MARK, ELEM_END: begin
          word_valid = 1'b1;
          word.bytes = 3'(fill >> 3);
          word.mark  = (in_element.kind == ELEM_MARK);
          word.last  = (in_element.kind == ELEM_END);
        end
        ELEM_UE, ELEM_SE, ELEM_MB_END: begin
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      accumulator <= '0;
      fill        <= '0;
    end else if (in_valid && advance) begin
      if (coded) begin
        if (fill_sum >= WORD_FILL) begin
          accumulator <= merged << WORD_W;
          fill        <= FILL_W'(fill_sum - WORD_FILL);
        end else begin
          accumulator <= merged;
          fill        <= FILL_W'(fill_sum);
        end
      end else if (in_element.kind inside {ELEM_RAW, ELEM_MARK, ELEM_END}) begin
        accumulator <= '0;
        fill        <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
    end else if (advance) begin
      out_valid <= word_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && word_valid) begin
      out_word <= word;
    end
  end

  // ---------------------------------------------------------------------------
  // Bit count
  // ---------------------------------------------------------------------------

  // A macroblock end of the CABAC coder carries the bits that the count takes
  // beyond those written
  logic signed [VALUE_W-2:0] count_offset;

  assign count_offset = $signed(in_element.value[VALUE_W-1:1]);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      bit_count     <= '0;
      mb_bits_valid <= 1'b0;
      mb_bits       <= '0;
    end else begin
      mb_bits_valid <= 1'b0;
      if (in_valid && in_ready) begin
        if (coded) begin
          bit_count <= bit_count + BITS_W'(length);
        end else if (in_element.kind == ELEM_MB_END) begin
          mb_bits_valid <= !in_element.value[0];
          mb_bits       <= bit_count + $unsigned(BITS_W'(count_offset));
          if (in_element.value[0]) begin
            bit_count <= '0;
          end
        end
      end
    end
  end

  assign busy = out_valid;

endmodule
