// -----------------------------------------------------------------------------
// pav_tq_words.sv
// Coefficient words in scan order and coded flags
// -----------------------------------------------------------------------------

module pav_tq_words
  import pav_tq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flags_clear,

    // Quantizer output
    input logic                      level_valid,
    // Blocks that only gather DC terms never reach the quantizer
    /* verilator lint_off UNUSEDSIGNAL */
    input block_tag_t                level_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic signed [LEVEL_W-1:0] level      [BLOCK_SIZE],

    // Coefficient words
    output logic                                    word_valid,
    output logic [pav_pkg::SYNTAX_WORD_INDEX_W-1:0] word_index,
    output logic [      pav_pkg::SYNTAX_WORD_W-1:0] word_data,
    output logic                                    busy,

    // Macroblock results
    output logic [           BLOCK_SIZE-1:0] luma_nonzero,
    output logic                             luma_dc_nonzero,
    output logic                             chroma_dc_nonzero,
    output logic                             chroma_ac_nonzero,
    output logic [pav_pkg::SYNTAX_WORDS-1:0] coded_words
);

  localparam int WORD_INDEX_W = pav_pkg::SYNTAX_WORD_INDEX_W;
  localparam int CODED_INDEX_W = $clog2(pav_pkg::SYNTAX_WORDS);

  function automatic logic [WORD_INDEX_W-1:0] block_word(input component_e comp,
                                                         input logic [1:0] x, input logic [1:0] y);
    case (comp)
      COMP_CB: return unsigned'(WORD_INDEX_W'(pav_pkg::SYN_CB_AC0)) + WORD_INDEX_W'({y[0], x[0]});
      COMP_CR: return unsigned'(WORD_INDEX_W'(pav_pkg::SYN_CR_AC0)) + WORD_INDEX_W'({y[0], x[0]});
      // Coding order of the 4x4 luma blocks
      default:
      return unsigned'(WORD_INDEX_W'(pav_pkg::SYN_LUMA_AC0)) +
          WORD_INDEX_W'({y[1], x[1], y[0], x[0]});
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Coefficient words and coded flags
  // ---------------------------------------------------------------------------
  localparam int CHROMA_LANES = 4;

  logic                              cr_word_pending;
  logic [  CHROMA_LANES*LEVEL_W-1:0] cr_word;
  logic [            BLOCK_SIZE-1:0] level_nonzero;
  logic [pav_pkg::SYNTAX_WORD_W-1:0] scan_word;
  logic                              block_coded;

  always_comb begin
    for (int index = 0; index < BLOCK_SIZE; index++) begin
      level_nonzero[index] = (level[index] != '0);
    end
    for (int scan = 0; scan < BLOCK_SIZE; scan++) begin
      scan_word[LEVEL_W*scan+:LEVEL_W] = unsigned'(level[zigzag_raster(scan)]);
    end
    if (level_tag.ac_only) begin
      scan_word[LEVEL_W-1:0] = '0;
    end
    block_coded = |(level_nonzero &{{(BLOCK_SIZE - 1) {1'b1}}, !level_tag.ac_only});
  end

  always_ff @(posedge clk) begin
    logic [pav_pkg::SYNTAX_WORD_W-1:0] cb_word;
    logic [  CHROMA_LANES*LEVEL_W-1:0] cr_next;
    cb_word = '0;
    for (int index = 0; index < CHROMA_LANES; index++) begin
      cb_word[LEVEL_W*index+:LEVEL_W] = unsigned'(level[index]);
      cr_next[LEVEL_W*index+:LEVEL_W] = unsigned'(level[CHROMA_LANES+index]);
    end
    word_data <= scan_word;
    cr_word   <= cr_next;
    if (level_valid) begin
      case (level_tag.kind)
        ITEM_LUMA_DC: begin
          word_index <= WORD_INDEX_W'(pav_pkg::SYN_LUMA_DC);
        end
        ITEM_CHROMA_DC: begin
          word_index <= WORD_INDEX_W'(pav_pkg::SYN_CB_DC);
          word_data  <= cb_word;
        end
        default: begin
          word_index <= block_word(level_tag.comp, level_tag.x, level_tag.y);
        end
      endcase
    end else begin
      word_index <= WORD_INDEX_W'(pav_pkg::SYN_CR_DC);
      word_data  <= pav_pkg::SYNTAX_WORD_W'(cr_word);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid        <= 1'b0;
      cr_word_pending   <= 1'b0;
      luma_nonzero      <= '0;
      luma_dc_nonzero   <= 1'b0;
      chroma_dc_nonzero <= 1'b0;
      chroma_ac_nonzero <= 1'b0;
      coded_words       <= '0;
    end else begin
      word_valid      <= level_valid || cr_word_pending;
      cr_word_pending <= level_valid && (level_tag.kind == ITEM_CHROMA_DC);
      if (flags_clear) begin
        luma_nonzero      <= '0;
        luma_dc_nonzero   <= 1'b0;
        chroma_dc_nonzero <= 1'b0;
        chroma_ac_nonzero <= 1'b0;
        coded_words       <= '0;
      end else if (level_valid) begin
        case (level_tag.kind)
          ITEM_LUMA_DC: begin
            luma_dc_nonzero <= |level_nonzero;
            coded_words[pav_pkg::SYN_LUMA_DC] <= |level_nonzero;
          end
          ITEM_CHROMA_DC: begin
            chroma_dc_nonzero <= |level_nonzero[2*CHROMA_LANES-1:0];
            coded_words[pav_pkg::SYN_CB_DC] <= |level_nonzero[CHROMA_LANES-1:0];
            coded_words[pav_pkg::SYN_CR_DC] <= |level_nonzero[2*CHROMA_LANES-1:CHROMA_LANES];
          end
          default: begin
            coded_words[CODED_INDEX_W'(block_word(level_tag.comp, level_tag.x, level_tag.y))] <=
                block_coded;
            if (level_tag.comp == COMP_LUMA) begin
              luma_nonzero[{level_tag.y, level_tag.x}] <= block_coded;
            end else if (block_coded) begin
              chroma_ac_nonzero <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  assign busy = word_valid || cr_word_pending;

endmodule
