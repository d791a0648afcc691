// -----------------------------------------------------------------------------
// pav_intra_pred.sv
// Block sequencer, prediction and residual per 4x4 block
// -----------------------------------------------------------------------------

module pav_intra_pred
  import pav_pkg::*;
  import pav_intra_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          flush,
    input  logic                                          start,
    input  logic                                          hold,
    input  logic                                          avail_top,
    input  logic                                          avail_left,
    input  logic         [ ROW_COUNT_W-1:0]               rows_ready,
    input  logic         [     MB_SIZE-1:0][SAMPLE_W-1:0] top_luma,
    input  logic         [     MB_SIZE-1:0][SAMPLE_W-1:0] top_chroma,
    input  logic         [     MB_SIZE-1:0][SAMPLE_W-1:0] left_luma,
    input  logic         [ CHROMA_SIZE-1:0][SAMPLE_W-1:0] left_cb,
    input  logic         [ CHROMA_SIZE-1:0][SAMPLE_W-1:0] left_cr,
    input  logic         [    SAMPLE_W-1:0]               dc_luma,
    input  logic         [ BAND_BLOCKS-1:0][SAMPLE_W-1:0] dc_cb,
    input  logic         [ BAND_BLOCKS-1:0][SAMPLE_W-1:0] dc_cr,
    input  plane_terms_t                                  column_terms[       SETS],
    input  plane_terms_t                                  band_terms  [       SETS],
    input  plane_terms_t                                  sample_x    [       SETS],
    input  plane_terms_t                                  sample_y    [       SETS],
    output logic                                          store_read,
    output logic         [STORE_ADDR_W-1:0]               store_addr,
    input  logic         [       ROW_W-1:0]               store_rows  [STORE_BANKS],
    output logic                                          busy,
    output logic                                          out_valid,
    output block_tag_t                                    out_tag,
    output block_diffs_t                                  out_diffs
);

  localparam logic [1:0] LAST_COLUMN = 2'd3;
  localparam logic [1:0] LUMA_LAST_BAND = 2'(LUMA_BANDS - 1);
  localparam logic [1:0] CHROMA_LAST_BAND = 2'(CHROMA_BANDS - 1);
  localparam logic [ROW_COUNT_W-1:0] CHROMA_FIRST_ROW = ROW_COUNT_W'(unsigned'(MB_SIZE));
  localparam logic [ROW_COUNT_W-1:0] BAND_ROWS = ROW_COUNT_W'(unsigned'(4));
  localparam logic [STORE_ADDR_W-1:0] CHROMA_ADDR = STORE_ADDR_W'(unsigned'(LUMA_BANDS));

  // Lowest available mode above the given one
  function automatic logic [2:0] next_mode(input logic [MODES-1:0] usable,
                                           input logic [1:0] current);
    for (int m = 0; m < MODES; m++) begin
      if (usable[m] && (m > int'(current))) return {1'b1, 2'(m)};
    end
    return 3'b000;
  endfunction

  function automatic plane_set_e block_set(input logic is_chroma, input logic component);
    if (!is_chroma) return SET_LUMA;
    return component ? SET_CR : SET_CB;
  endfunction

  // Table of one set; constant indices keep every read inside the array
  function automatic plane_terms_t set_terms(input plane_terms_t luma, input plane_terms_t cb,
                                             input plane_terms_t cr, input plane_set_e set);
    case (set)
      SET_LUMA: return luma;
      SET_CB:   return cb;
      SET_CR:   return cr;
      default:  return luma;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencer: luma modes, then chroma modes, each over its bands and blocks
  // ---------------------------------------------------------------------------

  logic                   running;
  logic                   chroma;
  logic [            1:0] mode;
  logic [            1:0] band;
  logic [            1:0] column;
  logic [      MODES-1:0] luma_available;
  logic [      MODES-1:0] chroma_available;
  logic [      MODES-1:0] available;
  logic [            2:0] following;
  logic                   block_last;
  logic [ROW_COUNT_W-1:0] rows_needed;
  logic                   issue;
  logic [            1:0] luma_first;

  // Luma: vertical, horizontal, DC, plane. Chroma: DC, horizontal, vertical, plane.
  assign luma_available = {avail_top && avail_left, 1'b1, avail_left, avail_top};
  assign chroma_available = {avail_top && avail_left, avail_top, avail_left, 1'b1};
  assign available = chroma ? chroma_available : luma_available;
  assign following = next_mode(available, mode);
  assign luma_first = avail_top ? I16_VERTICAL : avail_left ? I16_HORIZONTAL : I16_DC;

  assign block_last = (band == (chroma ? CHROMA_LAST_BAND : LUMA_LAST_BAND)) &&
      (column == LAST_COLUMN);
  assign rows_needed = (chroma ? CHROMA_FIRST_ROW : '0) + ROW_COUNT_W'({band, 2'b00}) + BAND_ROWS;
  // The intra 4x4 search takes the store's read port first
  assign issue = running && !hold && (rows_ready >= rows_needed);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      running <= 1'b0;
      chroma  <= 1'b0;
      mode    <= '0;
      band    <= '0;
      column  <= '0;
    end else if (start) begin
      running <= 1'b1;
      chroma  <= 1'b0;
      mode    <= luma_first;
      band    <= '0;
      column  <= '0;
    end else if (issue) begin
      column <= column + 1'b1;
      if (column == LAST_COLUMN) band <= band + 1'b1;
      if (block_last) begin
        band <= '0;
        if (following[2]) begin
          mode <= following[1:0];
        end else if (!chroma) begin
          chroma <= 1'b1;
          mode   <= '0;
        end else begin
          running <= 1'b0;
        end
      end
    end
  end

  assign busy       = running;
  assign store_read = issue;
  assign store_addr = chroma ? CHROMA_ADDR + STORE_ADDR_W'(band) : STORE_ADDR_W'(band);

  // ---------------------------------------------------------------------------
  // Stage 1: store rows arrive, plane block origin
  // ---------------------------------------------------------------------------

  block_tag_t       tag0;
  plane_set_e       set0;
  logic       [1:0] origin0;
  plane_t           base0;

  assign tag0 = '{
          chroma: chroma,
          mode: mode,
          band: band,
          column: column,
          first: (band == '0) && (column == '0),
          last: block_last,
          final_block: block_last && chroma && !following[2]
      };
  assign set0 = block_set(chroma, column[1]);
  assign origin0 = chroma ? {1'b0, column[0]} : column;
  plane_terms_t column_set0;
  plane_terms_t band_set0;

  assign column_set0 = set_terms(
      column_terms[SET_LUMA], column_terms[SET_CB], column_terms[SET_CR], set0
  );
  assign band_set0 = set_terms(band_terms[SET_LUMA], band_terms[SET_CB], band_terms[SET_CR], set0);
  assign base0 = column_set0[origin0] + band_set0[band];

  logic       valid1;
  block_tag_t tag1;
  plane_t     base1;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid1 <= 1'b0;
    end else begin
      valid1 <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      tag1  <= tag0;
      base1 <= base0;
    end
  end

  // Source samples and the non-plane predictions of the block
  plane_set_e     set1;
  block_samples_t source1;
  block_samples_t simple1;
  plane_terms_t   row_base1;

  plane_terms_t   sample_y_set1;

  assign set1 = block_set(tag1.chroma, tag1.column[1]);
  assign sample_y_set1 = set_terms(sample_y[SET_LUMA], sample_y[SET_CB], sample_y[SET_CR], set1);

  always_comb begin
    for (int j = 0; j < 4; j++) begin
      row_base1[j] = base1 + sample_y_set1[j];
      for (int i = 0; i < 4; i++) begin
        int luma_x;
        int chroma_byte;
        int block_index;
        luma_x      = 4 * int'(tag1.column) + i;
        chroma_byte = 8 * int'(tag1.column[0]) + 2 * i + int'(tag1.column[1]);
        block_index = 2 * int'(tag1.band[0]) + int'(tag1.column[0]);
        if (!tag1.chroma) begin
          source1[4*j+i] = store_rows[j][8*luma_x+:SAMPLE_W];
          case (intra16_mode_e'(tag1.mode))
            I16_VERTICAL:   simple1[4*j+i] = top_luma[luma_x];
            I16_HORIZONTAL: simple1[4*j+i] = left_luma[4*int'(tag1.band)+j];
            I16_DC:         simple1[4*j+i] = dc_luma;
            I16_PLANE:      simple1[4*j+i] = dc_luma;
            default:        simple1[4*j+i] = dc_luma;
          endcase
        end else begin
          source1[4*j+i] = store_rows[j][8*chroma_byte+:SAMPLE_W];
          case (chroma_mode_e'(tag1.mode))
            CHROMA_DC: simple1[4*j+i] = tag1.column[1] ? dc_cr[block_index] : dc_cb[block_index];
            CHROMA_HORIZONTAL:
            simple1[4*j+i] = tag1.column[1] ? left_cr[4*int'(tag1.band[0])+j] :
                left_cb[4*int'(tag1.band[0])+j];
            CHROMA_VERTICAL: simple1[4*j+i] = top_chroma[chroma_byte];
            CHROMA_PLANE: simple1[4*j+i] = top_chroma[chroma_byte];
            default: simple1[4*j+i] = top_chroma[chroma_byte];
          endcase
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: prediction samples
  // ---------------------------------------------------------------------------

  logic           valid2;
  block_tag_t     tag2;
  block_samples_t source2;
  block_samples_t simple2;
  plane_terms_t   row_base2;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid2 <= 1'b0;
    end else begin
      valid2 <= valid1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid1) begin
      tag2      <= tag1;
      source2   <= source1;
      simple2   <= simple1;
      row_base2 <= row_base1;
    end
  end

  plane_set_e     set2;
  block_samples_t predicted2;

  plane_terms_t   sample_x_set2;

  assign set2 = block_set(tag2.chroma, tag2.column[1]);
  assign sample_x_set2 = set_terms(sample_x[SET_LUMA], sample_x[SET_CB], sample_x[SET_CR], set2);

  // Plane sample Clip1((a + b (x - x_c) + c (y - y_c) + 16) >> 5)
  always_comb begin
    for (int j = 0; j < 4; j++) begin
      for (int i = 0; i < 4; i++) begin
        plane_t value;
        plane_t shifted;
        value   = row_base2[j] + sample_x_set2[i];
        shifted = value >>> PLANE_SHIFT;
        if (tag2.mode != MODE_PLANE) predicted2[4*j+i] = simple2[4*j+i];
        else if (shifted < 0) predicted2[4*j+i] = '0;
        else if (shifted > 255) predicted2[4*j+i] = 8'd255;
        else predicted2[4*j+i] = unsigned'(shifted[SAMPLE_W-1:0]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: residual
  // ---------------------------------------------------------------------------

  logic           valid3;
  block_tag_t     tag3;
  block_samples_t source3;
  block_samples_t predicted3;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid3    <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid3    <= valid2;
      out_valid <= valid3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid2) begin
      tag3       <= tag2;
      source3    <= source2;
      predicted3 <= predicted2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid3) begin
      out_tag <= tag3;
      for (int k = 0; k < BLOCK_SAMPLES; k++) begin
        out_diffs[k] <= {1'b0, source3[k]} - {1'b0, predicted3[k]};
      end
    end
  end

endmodule
