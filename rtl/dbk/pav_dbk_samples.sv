// -----------------------------------------------------------------------------
// pav_dbk_samples.sv
// Working samples of the macroblock and its edge neighbours
// -----------------------------------------------------------------------------

// Luma: the macroblock (16x16), the four bottom rows of the macroblock above
// (top) and the four right columns of the left macroblock (left). Chroma is
// held as interleaved CbCr bytes: 8 rows of 16 bytes, two top rows and the
// four right bytes of each left row (Cb6, Cr6, Cb7, Cr7).
module pav_dbk_samples
  import pav_pkg::*;
  import pav_dbk_pkg::*;
(
    input  logic                                    clk,
    // Macroblock rows from the input buffer, luma 0..15 then chroma 16..23
    input  logic                                    load_valid,
    input  logic [MB_ROW_INDEX_W-1:0]               load_row,
    input  logic [         ROW_W-1:0]               load_data,
    // Top rows from the line buffer, luma 0..3 then chroma 4..5
    input  logic                                    top_valid,
    input  logic [   LINE_WORD_W-1:0]               top_row,
    input  logic [         ROW_W-1:0]               top_data,
    // Right columns become the next macroblock's left columns
    input  logic                                    capture,
    // Filter line select
    input  op_t                                     select_op,
    output logic [     TAP_COUNT-1:0][SAMPLE_W-1:0] select_taps,
    // Filter write-back
    input  logic                                    wb_valid,
    input  op_t                                     wb_op,
    input  logic [     TAP_COUNT-1:0][SAMPLE_W-1:0] wb_taps,
    input  logic [     TAP_COUNT-1:0]               wb_write,
    // Output rows: luma 0..15, chroma 16..23, top luma 24..27, top chroma 28..29
    input  logic [     OUT_ROW_W-1:0]               out_row,
    output logic [         ROW_W-1:0]               out_data,
    output logic [        LEFT_W-1:0]               out_left,
    // Line buffer rows: luma 12..15 then chroma 6..7
    input  logic [   LINE_WORD_W-1:0]               line_row,
    output logic [         ROW_W-1:0]               line_data,
    output logic [        LEFT_W-1:0]               line_left
);

  localparam int CHROMA_ROWS = 8;
  localparam int TOP_ROWS = 4;
  localparam int TOP_CHROMA_ROWS = 2;
  localparam int TAP_INDEX_W = $clog2(TAP_COUNT);

  typedef logic [SAMPLE_W-1:0] sample_t;

  localparam logic [OUT_ROW_W-1:0] ROW_CHROMA = OUT_ROW_W'(READ_CHROMA_ROW0);
  localparam logic [OUT_ROW_W-1:0] ROW_TOP = OUT_ROW_W'(READ_TOP_ROW0);
  localparam logic [OUT_ROW_W-1:0] ROW_TOP_CHROMA = OUT_ROW_W'(READ_TOP_CHROMA0);
  localparam logic [LINE_WORD_W-1:0] WORD_CHROMA = LINE_WORD_W'(LINE_LUMA_ROWS);

  sample_t luma_core  [        MB_SIZE][   MB_SIZE];
  sample_t luma_top   [       TOP_ROWS][   MB_SIZE];
  sample_t luma_left  [        MB_SIZE][LEFT_BYTES];
  sample_t chroma_core[    CHROMA_ROWS][ ROW_BYTES];
  sample_t chroma_top [TOP_CHROMA_ROWS][ ROW_BYTES];
  sample_t chroma_left[    CHROMA_ROWS][LEFT_BYTES];

  // Tap index of extended position pos for an edge, -1 when outside the taps
  function automatic int luma_tap(input int pos, input logic [1:0] edge_index);
    int tap;
    tap = pos - 4 * int'(edge_index);
    return (tap >= 0 && tap < TAP_COUNT) ? tap : -1;
  endfunction

  // Index of a tap that luma_tap or chroma_tap found, which is never negative
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [TAP_INDEX_W-1:0] tap_index(input int tap);
    return TAP_INDEX_W'(unsigned'(tap));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Chroma lines sit in taps 2..5 (p1, p0, q0, q1)
  function automatic int chroma_tap(input int pos, input logic edge_index);
    int tap;
    tap = pos - 4 * int'(edge_index);
    return (tap >= 0 && tap < 4) ? tap + 2 : -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Line select
  // ---------------------------------------------------------------------------
  sample_t luma_row_ext  [  LUMA_EXT_LEN];
  sample_t luma_col_ext  [  LUMA_EXT_LEN];
  sample_t chroma_row_ext[CHROMA_EXT_LEN];
  sample_t chroma_col_ext[CHROMA_EXT_LEN];

  always_comb begin
    for (int pos = 0; pos < LUMA_EXT_LEN; pos++) begin
      if (pos < EXT) begin
        luma_row_ext[pos] = luma_left[select_op.line][pos];
        luma_col_ext[pos] = luma_top[pos][select_op.line];
      end else begin
        luma_row_ext[pos] = luma_core[select_op.line][pos-EXT];
        luma_col_ext[pos] = luma_core[pos-EXT][select_op.line];
      end
    end
    for (int pos = 0; pos < CHROMA_EXT_LEN; pos++) begin
      if (pos < EXT_C) begin
        chroma_row_ext[pos] = chroma_left[select_op.line[2:0]][2*pos+int'(select_op.component)];
        chroma_col_ext[pos] = chroma_top[pos][{select_op.line[2:0], select_op.component}];
      end else begin
        chroma_row_ext[pos] =
            chroma_core[select_op.line[2:0]][2*(pos-EXT_C)+int'(select_op.component)];
        chroma_col_ext[pos] = chroma_core[pos-EXT_C][{select_op.line[2:0], select_op.component}];
      end
    end
  end

  always_comb begin
    select_taps = '0;
    case (select_op.kind)
      OP_LUMA_V: begin
        for (int tap = 0; tap < TAP_COUNT; tap++) begin
          select_taps[tap] = luma_row_ext[4*int'(select_op.edge_index)+tap];
        end
      end
      OP_LUMA_H: begin
        for (int tap = 0; tap < TAP_COUNT; tap++) begin
          select_taps[tap] = luma_col_ext[4*int'(select_op.edge_index)+tap];
        end
      end
      OP_CHROMA_V: begin
        for (int tap = 0; tap < 4; tap++) begin
          select_taps[tap+2] = chroma_row_ext[4*int'(select_op.edge_index[0])+tap];
        end
      end
      OP_CHROMA_H: begin
        for (int tap = 0; tap < 4; tap++) begin
          select_taps[tap+2] = chroma_col_ext[4*int'(select_op.edge_index[0])+tap];
        end
      end
      default: select_taps = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  logic wb_luma_v;
  logic wb_luma_h;
  logic wb_chroma_v;
  logic wb_chroma_h;

  assign wb_luma_v   = wb_valid && (wb_op.kind == OP_LUMA_V);
  assign wb_luma_h   = wb_valid && (wb_op.kind == OP_LUMA_H);
  assign wb_chroma_v = wb_valid && (wb_op.kind == OP_CHROMA_V);
  assign wb_chroma_h = wb_valid && (wb_op.kind == OP_CHROMA_H);

  always_ff @(posedge clk) begin
    int tap;

    // Luma macroblock
    for (int row = 0; row < MB_SIZE; row++) begin
      for (int col = 0; col < MB_SIZE; col++) begin
        if (load_valid && (int'(load_row) == row)) begin
          luma_core[row][col] <= load_data[col*SAMPLE_W+:SAMPLE_W];
        end else if (wb_luma_v && (int'(wb_op.line) == row)) begin
          tap = luma_tap(col + EXT, wb_op.edge_index);
          if (tap >= 0 && wb_write[tap_index(tap)]) luma_core[row][col] <= wb_taps[tap_index(tap)];
        end else if (wb_luma_h && (int'(wb_op.line) == col)) begin
          tap = luma_tap(row + EXT, wb_op.edge_index);
          if (tap >= 0 && wb_write[tap_index(tap)]) luma_core[row][col] <= wb_taps[tap_index(tap)];
        end
      end
    end

    // Luma top rows, written by the top edge only
    for (int row = 0; row < TOP_ROWS; row++) begin
      for (int col = 0; col < MB_SIZE; col++) begin
        if (top_valid && (int'(top_row) == row)) begin
          luma_top[row][col] <= top_data[col*SAMPLE_W+:SAMPLE_W];
        end else if (wb_luma_h && (int'(wb_op.line) == col)) begin
          tap = luma_tap(row, wb_op.edge_index);
          if (tap >= 0 && wb_write[tap_index(tap)]) luma_top[row][col] <= wb_taps[tap_index(tap)];
        end
      end
    end

    // Luma left columns, written by the left edge only
    for (int row = 0; row < MB_SIZE; row++) begin
      for (int col = 0; col < LEFT_BYTES; col++) begin
        if (capture) begin
          luma_left[row][col] <= luma_core[row][MB_SIZE-LEFT_BYTES+col];
        end else if (wb_luma_v && (int'(wb_op.line) == row)) begin
          tap = luma_tap(col, wb_op.edge_index);
          if (tap >= 0 && wb_write[tap_index(tap)]) luma_left[row][col] <= wb_taps[tap_index(tap)];
        end
      end
    end

    // Chroma macroblock, byte 2 * column + component
    for (int row = 0; row < CHROMA_ROWS; row++) begin
      for (int byte_index = 0; byte_index < ROW_BYTES; byte_index++) begin
        if (load_valid && (int'(load_row) == READ_CHROMA_ROW0 + row)) begin
          chroma_core[row][byte_index] <= load_data[byte_index*SAMPLE_W+:SAMPLE_W];
        end else if (wb_chroma_v && (int'(wb_op.line[2:0]) == row) &&
                     (int'(wb_op.component) == byte_index % 2)) begin
          tap = chroma_tap(byte_index / 2 + EXT_C, wb_op.edge_index[0]);
          if (tap >= 0 && wb_write[tap_index(tap)])
            chroma_core[row][byte_index] <= wb_taps[tap_index(tap)];
        end else if (wb_chroma_h && (int'({wb_op.line[2:0], wb_op.component}) == byte_index)) begin
          tap = chroma_tap(row + EXT_C, wb_op.edge_index[0]);
          if (tap >= 0 && wb_write[tap_index(tap)])
            chroma_core[row][byte_index] <= wb_taps[tap_index(tap)];
        end
      end
    end

    // Chroma top rows
    for (int row = 0; row < TOP_CHROMA_ROWS; row++) begin
      for (int byte_index = 0; byte_index < ROW_BYTES; byte_index++) begin
        if (top_valid && (int'(top_row) == LINE_LUMA_ROWS + row)) begin
          chroma_top[row][byte_index] <= top_data[byte_index*SAMPLE_W+:SAMPLE_W];
        end else if (wb_chroma_h && (int'({wb_op.line[2:0], wb_op.component}) == byte_index)) begin
          tap = chroma_tap(row, wb_op.edge_index[0]);
          if (tap >= 0 && wb_write[tap_index(tap)])
            chroma_top[row][byte_index] <= wb_taps[tap_index(tap)];
        end
      end
    end

    // Chroma left bytes
    for (int row = 0; row < CHROMA_ROWS; row++) begin
      for (int byte_index = 0; byte_index < LEFT_BYTES; byte_index++) begin
        if (capture) begin
          chroma_left[row][byte_index] <= chroma_core[row][ROW_BYTES-LEFT_BYTES+byte_index];
        end else if (wb_chroma_v && (int'(wb_op.line[2:0]) == row) &&
                     (int'(wb_op.component) == byte_index % 2)) begin
          tap = chroma_tap(byte_index / 2, wb_op.edge_index[0]);
          if (tap >= 0 && wb_write[tap_index(tap)])
            chroma_left[row][byte_index] <= wb_taps[tap_index(tap)];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output and line buffer rows
  // ---------------------------------------------------------------------------
  always_comb begin
    out_data = '0;
    out_left = '0;
    for (int byte_index = 0; byte_index < ROW_BYTES; byte_index++) begin
      if (out_row < ROW_CHROMA) begin
        out_data[byte_index*SAMPLE_W+:SAMPLE_W] = luma_core[out_row[3:0]][byte_index];
      end else if (out_row < ROW_TOP) begin
        out_data[byte_index*SAMPLE_W+:SAMPLE_W] = chroma_core[out_row[2:0]][byte_index];
      end else if (out_row < ROW_TOP_CHROMA) begin
        out_data[byte_index*SAMPLE_W+:SAMPLE_W] = luma_top[out_row[1:0]][byte_index];
      end else begin
        out_data[byte_index*SAMPLE_W+:SAMPLE_W] = chroma_top[out_row[0]][byte_index];
      end
    end
    for (int byte_index = 0; byte_index < LEFT_BYTES; byte_index++) begin
      if (out_row < ROW_CHROMA) begin
        out_left[byte_index*SAMPLE_W+:SAMPLE_W] = luma_left[out_row[3:0]][byte_index];
      end else begin
        out_left[byte_index*SAMPLE_W+:SAMPLE_W] = chroma_left[out_row[2:0]][byte_index];
      end
    end
  end

  always_comb begin
    line_data = '0;
    line_left = '0;
    for (int byte_index = 0; byte_index < ROW_BYTES; byte_index++) begin
      if (line_row < WORD_CHROMA) begin
        line_data[byte_index*SAMPLE_W+:SAMPLE_W] =
            luma_core[MB_SIZE-LINE_LUMA_ROWS+int'(line_row[1:0])][byte_index];
      end else begin
        line_data[byte_index*SAMPLE_W+:SAMPLE_W] =
            chroma_core[CHROMA_ROWS-LINE_CHROMA_ROWS+int'(line_row[0])][byte_index];
      end
    end
    for (int byte_index = 0; byte_index < LEFT_BYTES; byte_index++) begin
      if (line_row < WORD_CHROMA) begin
        line_left[byte_index*SAMPLE_W+:SAMPLE_W] =
            luma_left[MB_SIZE-LINE_LUMA_ROWS+int'(line_row[1:0])][byte_index];
      end else begin
        line_left[byte_index*SAMPLE_W+:SAMPLE_W] =
            chroma_left[CHROMA_ROWS-LINE_CHROMA_ROWS+int'(line_row[0])][byte_index];
      end
    end
  end

endmodule
