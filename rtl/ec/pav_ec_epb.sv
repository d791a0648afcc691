// -----------------------------------------------------------------------------
// pav_ec_epb.sv
// Emulation prevention over four bytes per cycle
// -----------------------------------------------------------------------------

// A 0x03 byte goes in front of any byte 0x00..0x03 that follows two zero
// bytes of the same NAL unit. Four input bytes can need two insertions.
module pav_ec_epb
  import pav_pkg::*;
  import pav_ec_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    // Words
    input  logic                      in_valid,
    output logic                      in_ready,
    input  word_t                     in_word,
    // Byte groups
    output logic                      out_valid,
    input  logic                      out_ready,
    output group_t                    out_group,
    // Bytes of the NAL unit after its start code, insertions included
    output logic   [BYTE_COUNT_W-1:0] nal_bytes,
    output logic                      busy
);

  localparam int ZERO_COUNT_W = 2;
  localparam logic [7:0] PREVENTION_BYTE = 8'h03;

  logic [ZERO_COUNT_W-1:0] zero_count;
  logic                    advance;

  assign advance  = !out_valid || out_ready;
  assign in_ready = advance;

  // ---------------------------------------------------------------------------
  // Insertion points
  // ---------------------------------------------------------------------------

  logic   [  WORD_BYTES-1:0][7:0] in_bytes;
  logic   [  WORD_BYTES-1:0]      insert;
  logic   [ZERO_COUNT_W-1:0]      zeros_after;
  logic   [ZERO_COUNT_W-1:0]      zeros_before;
  group_t                         group;
  logic   [             2:0]      out_pos;

  always_comb begin
    for (int byte_index = 0; byte_index < WORD_BYTES; byte_index++) begin
      in_bytes[byte_index] = in_word.data[WORD_W-1-8*byte_index-:8];
    end

    zeros_before = zero_count;
    insert       = '0;
    for (int byte_index = 0; byte_index < WORD_BYTES; byte_index++) begin
      if (byte_index < int'(in_word.bytes)) begin
        if (!in_word.raw && (zeros_before == ZERO_COUNT_W'('d2)) && (in_bytes[byte_index] <= 8'h03)) begin
          insert[byte_index] = 1'b1;
          zeros_before       = '0;
        end
        if (in_bytes[byte_index] == 8'h00) begin
          zeros_before = (zeros_before == ZERO_COUNT_W'('d2)) ? zeros_before : zeros_before + 1'b1;
        end else begin
          zeros_before = '0;
        end
      end
    end
    zeros_after = in_word.raw ? '0 : zeros_before;

    // Compaction into the output group
    group       = '0;
    group.mark  = in_word.mark;
    group.last  = in_word.last;
    out_pos     = '0;
    for (int byte_index = 0; byte_index < WORD_BYTES; byte_index++) begin
      if (byte_index < int'(in_word.bytes)) begin
        if (insert[byte_index]) begin
          group.data[GROUP_BYTES*8-1-8*int'(out_pos)-:8] = PREVENTION_BYTE;
          out_pos = out_pos + 3'd1;
        end
        group.data[GROUP_BYTES*8-1-8*int'(out_pos)-:8] = in_bytes[byte_index];
        out_pos = out_pos + 3'd1;
      end
    end
    group.bytes = out_pos;
  end

  // ---------------------------------------------------------------------------
  // State and output register
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      zero_count <= '0;
      out_valid  <= 1'b0;
    end else if (advance) begin
      out_valid <= in_valid;
      if (in_valid) begin
        zero_count <= zeros_after;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance && in_valid) begin
      out_group <= group;
    end
  end

  // ---------------------------------------------------------------------------
  // NAL unit size
  // ---------------------------------------------------------------------------

  // A raw word with bytes is a start code or a cabac_zero_word, and the slice
  // size is read before the zero words
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      nal_bytes <= '0;
    end else if (advance && in_valid) begin
      if (in_word.raw && (in_word.bytes != '0)) begin
        nal_bytes <= '0;
      end else if (!in_word.raw) begin
        nal_bytes <= nal_bytes + BYTE_COUNT_W'(group.bytes);
      end
    end
  end

  assign busy = out_valid;

endmodule
