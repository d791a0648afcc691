// -----------------------------------------------------------------------------
// pav_mc_luma.sv
// Six-tap luma interpolation of one prediction row
// -----------------------------------------------------------------------------

// Input rows start two samples left of and two lines above the integer
// position. A row marked produce completes the output line three rows above
// it. The two halves share the pipeline but not their phases.
module pav_mc_luma
  import pav_pkg::*;
  import pav_mc_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     clear,
    input  logic                                     in_valid,
    input  logic                                     in_produce,
    input  phase_t [HALVES-1:0]                      in_phase,
    input  logic   [HALVES-1:0][HALF_IN*PIXEL_W-1:0] in_samples,
    output logic                                     out_valid,
    output logic   [ ROW_W-1:0]                      out_data
);

  typedef logic signed [TAP_PAIR_W-1:0] tap_pair_t;
  typedef logic signed [CENTRE_W-1:0] centre_t;
  typedef logic [PAIR_W-1:0] pair_t;

  localparam int ROW_ABOVE = LUMA_MARGIN;  // window row of the output line
  localparam int ROW_BELOW = LUMA_MARGIN + 1;

  // Sum bits below the rounding bit, which no result reads
  localparam int TAP_LOW_W = 4;
  localparam int CENTRE_LOW_W = 9;

  typedef logic signed [TAP_W-TAP_LOW_W-1:0] tap_high_t;
  typedef logic signed [CENTRE_W-CENTRE_LOW_W-1:0] centre_high_t;

  // ---------------------------------------------------------------------------
  // Arithmetic
  // ---------------------------------------------------------------------------

  // outer + 20 inner - 5 middle
  function automatic tap_t tap_sum(input pair_t outer, input pair_t middle, input pair_t inner);
    tap_t wide_outer;
    tap_t wide_middle;
    tap_t wide_inner;
    wide_outer  = tap_t'(outer);
    wide_middle = tap_t'(middle);
    wide_inner  = tap_t'(inner);
    return wide_outer + (wide_inner <<< 4) + (wide_inner <<< 2) - (wide_middle <<< 2) - wide_middle;
  endfunction

  function automatic centre_t centre_sum(input tap_pair_t outer, input tap_pair_t middle,
                                         input tap_pair_t inner);
    centre_t wide_outer;
    centre_t wide_middle;
    centre_t wide_inner;
    wide_outer  = centre_t'(outer);
    wide_middle = centre_t'(middle);
    wide_inner  = centre_t'(inner);
    return wide_outer + (wide_inner <<< 4) + (wide_inner <<< 2) - (wide_middle <<< 2) - wide_middle;
  endfunction

  function automatic pixel_t clip_pixel(input centre_t value);
    if (value < 0) return '0;
    if (value > centre_t'(255)) return '1;
    return pixel_t'(value);
  endfunction

  // Half samples b and h: (x + 16) >> 5, centre j: (x + 512) >> 10. The
  // registers hold x >> 4 and x >> 9 only, and (high + 1) >> 1 gives the same
  // result, because the dropped bits never carry into the rounding bit.
  function automatic pixel_t round_tap(input tap_high_t high);
    return clip_pixel((centre_t'(high) + centre_t'(1)) >>> 1);
  endfunction

  function automatic pixel_t round_centre(input centre_high_t high);
    return clip_pixel((centre_t'(high) + centre_t'(1)) >>> 1);
  endfunction

  function automatic pixel_t average(input pixel_t first, input pixel_t second);
    logic [PIXEL_W:0] sum;
    sum = {1'b0, first} + {1'b0, second} + 1'b1;
    return PIXEL_W'(sum >> 1);
  endfunction

  function automatic pixel_t sample_at(input logic [HALF_IN*PIXEL_W-1:0] row, input int index);
    return row[index*PIXEL_W+:PIXEL_W];
  endfunction

  // Six-tap sum of the input row centred between columns col and col + 1
  function automatic tap_t row_tap(input logic [HALF_IN*PIXEL_W-1:0] row, input int col);
    pair_t outer;
    pair_t middle;
    pair_t inner;
    outer  = pair_t'(sample_at(row, col)) + pair_t'(sample_at(row, col + 5));
    middle = pair_t'(sample_at(row, col + 1)) + pair_t'(sample_at(row, col + 4));
    inner  = pair_t'(sample_at(row, col + 2)) + pair_t'(sample_at(row, col + 3));
    return tap_sum(outer, middle, inner);
  endfunction

  // ---------------------------------------------------------------------------
  // Horizontal six-tap into the vertical window, newest row last
  // ---------------------------------------------------------------------------

  logic   w_valid;
  phase_t w_phase [HALVES];
  tap_t   w_tap   [HALVES] [TAPS][     HALF_COLS];
  pixel_t w_full  [HALVES] [TAPS][LUMA_FULL_COLS];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      w_valid <= 1'b0;
    end else begin
      w_valid <= in_valid && in_produce;
    end
  end

  always_ff @(posedge clk) begin
    for (int half = 0; half < HALVES; half++) begin
      w_phase[half] <= in_phase[half];
    end
    if (in_valid) begin
      for (int half = 0; half < HALVES; half++) begin
        for (int row = 0; row < TAPS - 1; row++) begin
          w_tap[half][row]  <= w_tap[half][row+1];
          w_full[half][row] <= w_full[half][row+1];
        end
        for (int col = 0; col < HALF_COLS; col++) begin
          w_tap[half][TAPS-1][col] <= row_tap(in_samples[half], col);
        end
        for (int col = 0; col < LUMA_FULL_COLS; col++) begin
          w_full[half][TAPS-1][col] <= sample_at(in_samples[half], col + LUMA_MARGIN);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Vertical six-tap sums
  // ---------------------------------------------------------------------------

  logic         s_valid;
  phase_t       s_phase    [HALVES];
  tap_high_t    s_vertical [HALVES] [LUMA_FULL_COLS];
  centre_high_t s_centre   [HALVES] [     HALF_COLS];
  tap_high_t    s_tap_rows [HALVES] [             2] [     HALF_COLS];
  pixel_t       s_full_rows[HALVES] [             2] [LUMA_FULL_COLS];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s_valid <= 1'b0;
    end else begin
      s_valid <= w_valid;
    end
  end

  always_ff @(posedge clk) begin
    s_phase <= w_phase;
    for (int half = 0; half < HALVES; half++) begin
      for (int col = 0; col < LUMA_FULL_COLS; col++) begin
        pair_t outer;
        pair_t middle;
        pair_t inner;
        outer  = pair_t'(w_full[half][0][col]) + pair_t'(w_full[half][5][col]);
        middle = pair_t'(w_full[half][1][col]) + pair_t'(w_full[half][4][col]);
        inner  = pair_t'(w_full[half][2][col]) + pair_t'(w_full[half][3][col]);
        s_vertical[half][col] <= tap_high_t'(tap_sum(outer, middle, inner) >>> TAP_LOW_W);
      end
      for (int col = 0; col < HALF_COLS; col++) begin
        tap_pair_t outer;
        tap_pair_t middle;
        tap_pair_t inner;
        outer  = tap_pair_t'(w_tap[half][0][col]) + tap_pair_t'(w_tap[half][5][col]);
        middle = tap_pair_t'(w_tap[half][1][col]) + tap_pair_t'(w_tap[half][4][col]);
        inner  = tap_pair_t'(w_tap[half][2][col]) + tap_pair_t'(w_tap[half][3][col]);
        s_centre[half][col] <= centre_high_t'(centre_sum(outer, middle, inner) >>> CENTRE_LOW_W);
        s_tap_rows[half][0][col] <= tap_high_t'(w_tap[half][ROW_ABOVE][col] >>> TAP_LOW_W);
        s_tap_rows[half][1][col] <= tap_high_t'(w_tap[half][ROW_BELOW][col] >>> TAP_LOW_W);
      end
      s_full_rows[half][0] <= w_full[half][ROW_ABOVE];
      s_full_rows[half][1] <= w_full[half][ROW_BELOW];
    end
  end

  // ---------------------------------------------------------------------------
  // Rounding, clipping and quarter positions, clause 8.4.2.2.1
  // ---------------------------------------------------------------------------

  // The two samples averaged for each phase. Rows use the line below at
  // phase y = 3 and columns the next one at phase x = 3; integer and half
  // positions average a sample with itself.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int half = 0; half < HALVES; half++) begin
      logic [1:0] phase_x;
      logic [1:0] phase_y;
      logic       right;
      logic       below;
      phase_x = s_phase[half].x[1:0];
      phase_y = s_phase[half].y[1:0];
      right   = (phase_x == 2'd3);
      below   = (phase_y == 2'd3);
      for (int col = 0; col < HALF_COLS; col++) begin
        pixel_t full;
        pixel_t b;
        pixel_t h;
        pixel_t j;
        pixel_t first;
        pixel_t second;
        full = s_full_rows[half][below][col+int'(right)];
        b    = round_tap(s_tap_rows[half][below][col]);
        h    = round_tap(s_vertical[half][col+int'(right)]);
        j    = round_centre(s_centre[half][col]);
        if (phase_x == 2'd0) begin
          first  = (phase_y == 2'd2) ? h : full;
          second = (phase_y == 2'd0) ? full : h;
        end else if (phase_y == 2'd0) begin
          first  = (phase_x == 2'd2) ? b : full;
          second = b;
        end else if (phase_x == 2'd2) begin
          first  = (phase_y == 2'd2) ? j : b;
          second = j;
        end else if (phase_y == 2'd2) begin
          first  = h;
          second = j;
        end else begin
          first  = b;
          second = h;
        end
        out_data[(half*HALF_COLS+col)*PIXEL_W+:PIXEL_W] <= average(first, second);
      end
    end
  end

endmodule
