// -----------------------------------------------------------------------------
// pav_ec_hdr_bits.sv
// Access unit bits ahead of the slice data
// -----------------------------------------------------------------------------

module pav_ec_hdr_bits
  import pav_pkg::*;
  import pav_ec_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    input  logic                  frame_start,
    // Elements taken by the bit packer
    input  logic                  taken,
    input  element_t              element,
    // Header bits with emulation prevention
    output logic                  hdr_bits_valid,
    output logic     [BITS_W-1:0] hdr_bits
);

  // Seven bits of an unfinished byte and a code of up to 33 bits
  localparam int SPAN_W = 40;
  localparam int SPAN_BYTES = SPAN_W / 8;
  localparam int SPAN_COUNT_W = 6;
  localparam int ZERO_COUNT_W = 2;
  localparam logic [VALUE_W-1:0] NO_MASK = '1;

  logic                    armed;
  logic [             7:0] partial;
  logic [             2:0] partial_count;
  logic [ZERO_COUNT_W-1:0] zero_count;
  logic [      BITS_W-1:0] bit_count;
  logic [      BITS_W-1:0] prevented;

  // ---------------------------------------------------------------------------
  // Byte assembly
  // ---------------------------------------------------------------------------

  logic                    coded;
  logic                    alignment_ones;
  logic [             2:0] align_pad;
  logic [    LENGTH_W-1:0] length;
  logic [     VALUE_W-1:0] value;
  logic [      SPAN_W-1:0] span;
  logic [SPAN_COUNT_W-1:0] span_count;
  logic [             2:0] whole_bytes;
  logic [             7:0] partial_next;
  logic [ZERO_COUNT_W-1:0] zeros;
  logic [             2:0] inserted;
  logic [             7:0] span_byte;

  // The alignment ones of a CABAC slice are not header bits
  assign alignment_ones = (element.kind == ELEM_ALIGN) && element.value[0];
  assign coded = (element.kind == ELEM_BITS) || ((element.kind == ELEM_ALIGN) && !alignment_ones);

  // Bits to the next byte boundary
  assign align_pad = 3'd0 - partial_count;

  always_comb begin
    if (element.kind == ELEM_ALIGN) begin
      length = LENGTH_W'(align_pad);
      value  = '0;
    end else begin
      length = element.length;
      value  = element.value;
      if (length < unsigned'(LENGTH_W'(VALUE_W))) begin
        value = element.value & ~(NO_MASK << length);
      end
    end
    span = {partial, {(SPAN_W - 8) {1'b0}}};
    span = span | (SPAN_W'(value) << (unsigned'(SPAN_COUNT_W'(SPAN_W)) - SPAN_COUNT_W'(partial_count) - length));
    span_count = SPAN_COUNT_W'(partial_count) + length;
    whole_bytes = 3'(span_count >> 3);
  end

  // Emulation prevention over the whole bytes
  always_comb begin
    zeros        = zero_count;
    inserted     = '0;
    partial_next = '0;
    for (int byte_index = 0; byte_index < SPAN_BYTES; byte_index++) begin
      span_byte = span[SPAN_W-1-8*byte_index-:8];
      if (byte_index < int'(whole_bytes)) begin
        if ((zeros == unsigned'(ZERO_COUNT_W'(2))) && (span_byte <= 8'h03)) begin
          inserted = inserted + 1'b1;
          zeros    = '0;
        end
        if (span_byte == 8'h00) begin
          zeros = (zeros == unsigned'(ZERO_COUNT_W'(2))) ? zeros : zeros + 1'b1;
        end else begin
          zeros = '0;
        end
      end else if (byte_index == int'(whole_bytes)) begin
        partial_next = span_byte;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counts from frame start to the slice data mark
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      armed          <= 1'b0;
      partial        <= '0;
      partial_count  <= '0;
      zero_count     <= '0;
      bit_count      <= '0;
      prevented      <= '0;
      hdr_bits_valid <= 1'b0;
    end else begin
      hdr_bits_valid <= 1'b0;
      if (frame_start) begin
        armed         <= 1'b1;
        partial       <= '0;
        partial_count <= '0;
        zero_count    <= '0;
        bit_count     <= '0;
        prevented     <= '0;
      end else if (armed && taken) begin
        if (coded) begin
          partial       <= partial_next;
          partial_count <= span_count[2:0];
          zero_count    <= zeros;
          bit_count     <= bit_count + BITS_W'(length);
          prevented     <= prevented + BITS_W'(inserted);
        end else if (alignment_ones) begin
          partial       <= '0;
          partial_count <= '0;
        end else if (element.kind == ELEM_RAW) begin
          zero_count <= '0;
          bit_count  <= bit_count + BITS_W'(element.length);
        end else if ((element.kind == ELEM_MB_END) && element.value[0]) begin
          armed          <= 1'b0;
          hdr_bits_valid <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (armed && taken && (element.kind == ELEM_MB_END) && element.value[0]) begin
      hdr_bits <= bit_count + {prevented[BITS_W-4:0], 3'b000};
    end
  end

endmodule
