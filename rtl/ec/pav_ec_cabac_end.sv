// -----------------------------------------------------------------------------
// pav_ec_cabac_end.sv
// CABAC slice end, cabac_zero_words and access unit mark
// -----------------------------------------------------------------------------

// The binarizer ends the slice data with the alignment of the trailing bits,
// after the flush that wrote the stop bit. The zero words are raw elements
// (00 00 03), because emulation prevention would add a second 0x03 to the
// last word of the NAL unit otherwise. The zero-length raw element flushes
// the packer, so the NAL byte count is complete once the byte path has
// drained.
module pav_ec_cabac_end
  import pav_pkg::*;
  import pav_ec_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    // Frame
    input  logic                         frame_start,
    input  logic      [    MB_INDEX_W:0] mb_count,
    // Bins taken by the arithmetic coder
    input  logic                         bin_taken,
    input  bin_kind_e                    bin_kind,
    // Slice data complete, byte path state
    input  logic                         start,
    input  logic                         path_idle,
    input  logic      [BYTE_COUNT_W-1:0] nal_bytes,
    // Elements into the job queue
    output logic                         out_valid,
    input  logic                         out_ready,
    output element_t                     out_element,
    output logic                         active,
    output logic                         done
);

  localparam int BIN_COUNT_W = 32;
  localparam int EXCESS_W = BIN_COUNT_W + 3;
  localparam logic [VALUE_W-1:0] ZERO_WORD = 32'h0000_0003;
  localparam logic [LENGTH_W-1:0] ZERO_WORD_LENGTH = 6'd24;
  localparam logic signed [EXCESS_W-1:0] WORD_BINS = 96;

  typedef enum logic [2:0] {
    END_IDLE  = 3'd0,
    END_FLUSH = 3'd1,
    END_DRAIN = 3'd2,
    END_COUNT = 3'd3,
    END_WORDS = 3'd4,
    END_MARK  = 3'd5
  } end_state_e;

  end_state_e                    state;
  logic        [BIN_COUNT_W-1:0] bin_count;
  logic signed [   EXCESS_W-1:0] excess;

  // ---------------------------------------------------------------------------
  // Bins of the slice data
  // ---------------------------------------------------------------------------

  // Engine starts and forwarded elements are not decoded bins
  always_ff @(posedge clk) begin
    if (!rst_n || frame_start) begin
      bin_count <= '0;
    end else if (bin_taken && (bin_kind inside {BIN_DECISION, BIN_BYPASS, BIN_TERMINATE})) begin
      bin_count <= bin_count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Zero word count
  // ---------------------------------------------------------------------------

  // 3 * B - 288 * PicSizeInMbs - 32 * N, one word per 96 or part of it
  logic signed [EXCESS_W-1:0] bin_term;
  logic signed [EXCESS_W-1:0] mb_term;
  logic signed [EXCESS_W-1:0] byte_term;

  assign bin_term  = $signed(EXCESS_W'(bin_count) + (EXCESS_W'(bin_count) << 1));
  assign mb_term   = $signed((EXCESS_W'(mb_count) << 8) + (EXCESS_W'(mb_count) << 5));
  assign byte_term = $signed(EXCESS_W'(nal_bytes) << 5);

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------

  always_comb begin
    case (state)
      END_FLUSH: out_element = make_element(ELEM_RAW, '0, '0);
      END_WORDS: out_element = make_element(ELEM_RAW, ZERO_WORD, ZERO_WORD_LENGTH);
      END_MARK:  out_element = make_element(ELEM_MARK, '0, '0);
      default:   out_element = make_element(ELEM_MARK, '0, '0);
    endcase
  end

  assign out_valid = (state inside {END_FLUSH, END_MARK}) || ((state == END_WORDS) && (excess > 0));
  assign active = (state != END_IDLE);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state  <= END_IDLE;
      excess <= '0;
      done   <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        END_IDLE: begin
          if (start) begin
            state <= END_FLUSH;
          end
        end
        END_FLUSH: begin
          if (out_ready) begin
            state <= END_DRAIN;
          end
        end
        END_DRAIN: begin
          if (path_idle) begin
            state <= END_COUNT;
          end
        end
        END_COUNT: begin
          excess <= bin_term - mb_term - byte_term;
          state  <= END_WORDS;
        end
        END_WORDS: begin
          if (excess <= 0) begin
            state <= END_MARK;
          end else if (out_ready) begin
            excess <= excess - WORD_BINS;
          end
        end
        END_MARK: begin
          if (out_ready) begin
            state <= END_IDLE;
            done  <= 1'b1;
          end
        end
        default: state <= END_IDLE;
      endcase
    end
  end

endmodule
