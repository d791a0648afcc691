// -----------------------------------------------------------------------------
// pav_ime_refine.sv
// Refinement array, 45 row SADs per cycle over a 9x9 window
// -----------------------------------------------------------------------------

module pav_ime_refine
  import pav_pkg::*;
  import pav_ime_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      clear,
    input  logic                                      source_load,
    input  logic       [                   ROW_W-1:0] source_row,
    input  logic                                      reference_valid,
    input  logic       [            REGION_ROW_W-1:0] reference_row,
    output logic       [$clog2(ROW_FIFO_DEPTH+1)-1:0] fifo_count,
    input  logic                                      begin_window,
    input  logic                                      begin_skip,
    input  logic                                      halt,
    output logic                                      busy,
    output logic                                      active,
    output logic                                      pass0_done,
    output logic                                      pass1_done,
    input  logic       [                         3:0] read_row,
    output quad_sads_t [             WINDOW_SIDE-1:0] read_quads,
    output quad_sads_t                                first_quads,
    output logic       [                   SAD_W-1:0] skip_partial
);

  localparam int ROW_COUNT_W = $clog2(MB_SIZE);
  localparam int LOADED_W = $clog2(REGION_SIDE + 1);
  localparam int PASS1_BASE = PASS_ROWS;  // row s + 5 + k sits at position 5 + k
  localparam int STREAM_BASE = REGION_SIDE - PASS_ROWS;
  localparam int SKIP_BASE = REGION_SIDE - 1;
  localparam int PASS_INDEX_W = $clog2(PASS_ROWS);

  localparam bit [ROW_COUNT_W-1:0] LAST_ROW = ROW_COUNT_W'(unsigned'(MB_SIZE - 1));
  localparam bit [LOADED_W-1:0] SKIP_PREFILL = LOADED_W'(unsigned'(1));
  localparam bit [LOADED_W-1:0] WINDOW_PREFILL = LOADED_W'(unsigned'(PASS_ROWS));
  localparam bit [LOADED_W-1:0] SKIP_TOTAL = LOADED_W'(unsigned'(SKIP_ROWS));
  localparam bit [LOADED_W-1:0] WINDOW_TOTAL = LOADED_W'(unsigned'(REGION_SIDE));

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_STREAM,
    PHASE_FILL,
    PHASE_ROTATE
  } phase_e;

  // ---------------------------------------------------------------------------
  // Row FIFO from the window port
  // ---------------------------------------------------------------------------

  logic                    pull;
  logic                    fifo_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    fifo_full;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  logic [REGION_ROW_W-1:0] fifo_row;

  pav_fifo #(
      .WIDTH(REGION_ROW_W),
      .DEPTH(ROW_FIFO_DEPTH)
  ) u_row_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (reference_valid),
      .push_data(reference_row),
      .pop      (pull),
      .pop_data (fifo_row),
      .empty    (fifo_empty),
      .full     (fifo_full),
      .count    (fifo_count)
  );

  // ---------------------------------------------------------------------------
  // Pass sequencing
  // ---------------------------------------------------------------------------

  // Pass 0 runs in step with the rows arriving: step s reads rows s..s+4 from
  // the bottom five positions while row s+5 shifts in. Pass 1 rotates the full
  // region so that rows s+5..s+8 pass positions 5..8. Every step also waits
  // for its source row.
  phase_e                   phase;
  logic                     skip_mode;
  logic   [   LOADED_W-1:0] loaded;
  logic   [ROW_COUNT_W-1:0] step_row;
  logic   [   LOADED_W-1:0] prefill;
  logic   [   LOADED_W-1:0] total;
  logic   [   LOADED_W-1:0] needed;
  logic                     step;
  logic                     rotate;
  logic                     source_ready;

  assign prefill = skip_mode ? SKIP_PREFILL : WINDOW_PREFILL;
  assign total   = skip_mode ? SKIP_TOTAL : WINDOW_TOTAL;
  assign needed  = LOADED_W'(step_row) + prefill;

  always_comb begin
    step   = 1'b0;
    pull   = 1'b0;
    rotate = 1'b0;
    case (phase)
      PHASE_IDLE: ;
      PHASE_STREAM: begin
        if (loaded < needed) begin
          pull = !fifo_empty;
        end else begin
          step = source_ready && ((loaded == total) || !fifo_empty);
          pull = step && (loaded < total);
        end
      end
      PHASE_FILL: begin
        pull = !fifo_empty && (loaded < total);
      end
      PHASE_ROTATE: begin
        step   = source_ready;
        rotate = source_ready;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase     <= PHASE_IDLE;
      skip_mode <= 1'b0;
      loaded    <= '0;
      step_row  <= '0;
    end else if (halt) begin
      phase <= PHASE_IDLE;
    end else if (begin_window || begin_skip) begin
      phase     <= PHASE_STREAM;
      skip_mode <= begin_skip;
      loaded    <= '0;
      step_row  <= '0;
    end else begin
      if (pull) loaded <= loaded + 1'b1;
      if (step) step_row <= step_row + 1'b1;
      case (phase)
        PHASE_IDLE: ;
        PHASE_STREAM: begin
          if (step && step_row == LAST_ROW) begin
            phase <= skip_mode ? PHASE_IDLE : PHASE_FILL;
          end
        end
        PHASE_FILL: begin
          if (loaded == total) phase <= PHASE_ROTATE;
        end
        PHASE_ROTATE: begin
          if (step_row == LAST_ROW) phase <= PHASE_IDLE;
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Sample buffers
  // ---------------------------------------------------------------------------

  logic [REGION_ROW_W-1:0] reference_rows[REGION_SIDE];
  logic [       ROW_W-1:0] source_rows   [    MB_SIZE];

  always_ff @(posedge clk) begin
    if (pull || rotate) begin
      for (int position = 0; position < REGION_SIDE - 1; position++) begin
        reference_rows[position] <= reference_rows[position+1];
      end
      reference_rows[REGION_SIDE-1] <= pull ? fifo_row : reference_rows[0];
    end
  end

  // Source rows by index, and the row of the next step held in a register so
  // that the skip check can start before the whole macroblock has arrived
  logic [ROW_COUNT_W:0] source_count;
  logic [ROW_COUNT_W:0] source_count_next;
  logic [ROW_COUNT_W-1:0] next_row;
  logic [ROW_W-1:0] current_source;

  assign source_count_next = source_count + (ROW_COUNT_W + 1)'(source_load);
  assign next_row = (begin_window || begin_skip) ? '0 : (step ? step_row + 1'b1 : step_row);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      source_count <= '0;
      source_ready <= 1'b0;
    end else begin
      source_count <= source_count_next;
      source_ready <= (source_count_next > (ROW_COUNT_W + 1)'(next_row));
    end
  end

  // Rows are written and selected with constant indices so that the row
  // select stays ahead of the current_source register in synthesis
  logic [ROW_W-1:0] next_source;

  always_comb begin
    next_source = '0;
    for (int row = 0; row < MB_SIZE; row++) begin
      if (next_row == ROW_COUNT_W'(unsigned'(row))) next_source = source_rows[row];
    end
    if (source_load && (source_count[ROW_COUNT_W-1:0] == next_row)) next_source = source_row;
  end

  always_ff @(posedge clk) begin
    for (int row = 0; row < MB_SIZE; row++) begin
      if (source_load && (source_count[ROW_COUNT_W-1:0] == ROW_COUNT_W'(unsigned'(row)))) begin
        source_rows[row] <= source_row;
      end
    end
    current_source <= next_source;
  end

  // ---------------------------------------------------------------------------
  // Row SAD units
  // ---------------------------------------------------------------------------

  logic [ROW_QUARTERS-1:0][QUARTER_SUM_W-1:0] quarter_sums[PASS_ROWS][WINDOW_SIDE];

  for (genvar k = 0; k < PASS_ROWS; k++) begin : g_row
    localparam int SKIP_POSITION = (SKIP_BASE + k < REGION_SIDE) ? SKIP_BASE + k : SKIP_BASE;
    logic [REGION_ROW_W-1:0] unit_reference;

    always_comb begin
      if (phase == PHASE_ROTATE) begin
        unit_reference = reference_rows[PASS1_BASE+k];
      end else if (skip_mode) begin
        unit_reference = reference_rows[SKIP_POSITION];
      end else begin
        unit_reference = reference_rows[STREAM_BASE+k];
      end
    end

    for (genvar dx = 0; dx < WINDOW_SIDE; dx++) begin : g_column
      pav_ime_rowsad u_rowsad (
          .source_row   (current_source),
          .reference_row(unit_reference[dx*PIXEL_W+:ROW_W]),
          .quarter_sums (quarter_sums[k][dx])
      );
    end
  end

  // Quarter-row sums, registered ahead of accumulation
  logic [ROW_QUARTERS-1:0][QUARTER_SUM_W-1:0] stage_quarters[PASS_ROWS][WINDOW_SIDE];
  logic                                       stage_valid;
  logic                                       stage_second;
  logic [ ROW_COUNT_W-1:0]                    stage_row;

  always_ff @(posedge clk) begin
    if (step) begin
      stage_quarters <= quarter_sums;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid  <= 1'b0;
      stage_second <= 1'b0;
      stage_row    <= '0;
    end else begin
      stage_valid  <= step;
      stage_second <= rotate;
      stage_row    <= step_row;
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulators, four quadrants per candidate
  // ---------------------------------------------------------------------------

  quad_sads_t accumulators  [WINDOW_SIDE][WINDOW_SIDE];
  logic       bottom_half;
  logic       first_of_half;

  assign bottom_half   = stage_row[ROW_COUNT_W-1];
  assign first_of_half = (stage_row[ROW_COUNT_W-2:0] == '0);

  // Every accumulator is addressed by constants, so the array stays flip-flops.
  // Rows below PASS_ROWS take pass 0 and the others pass 1, each from the row
  // SAD unit of its offset within the pass.
  always_ff @(posedge clk) begin
    if (stage_valid) begin
      for (int row = 0; row < WINDOW_SIDE; row++) begin
        for (int dx = 0; dx < WINDOW_SIDE; dx++) begin
          for (int quad = 0; quad < 4; quad++) begin
            logic [PASS_INDEX_W-1:0] k;
            logic row_active;
            logic quad_active;
            logic [SAD8_W-1:0] sum;
            k = unsigned'(PASS_INDEX_W'((row >= PASS_ROWS) ? row - PASS_ROWS : row));
            row_active = (stage_second == (row >= PASS_ROWS));
            quad_active = bottom_half ? (quad == QUAD_BL || quad == QUAD_BR) :
                (quad == QUAD_TL || quad == QUAD_TR);
            if (row_active) begin
              if (quad == QUAD_TL || quad == QUAD_BL) begin
                sum = SAD8_W'(stage_quarters[k][dx][0]) + SAD8_W'(stage_quarters[k][dx][1]);
              end else begin
                sum = SAD8_W'(stage_quarters[k][dx][2]) + SAD8_W'(stage_quarters[k][dx][3]);
              end
              if (quad_active) begin
                accumulators[row][dx][quad] <= first_of_half ? sum :
                    accumulators[row][dx][quad] + sum;
              end
            end
          end
        end
      end
    end
  end

  logic last_row;

  assign last_row = stage_valid && (stage_row == LAST_ROW);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass0_done <= 1'b0;
      pass1_done <= 1'b0;
    end else begin
      pass0_done <= last_row && !stage_second;
      pass1_done <= last_row && stage_second;
    end
  end

  // Skip SAD of the rows summed so far. The bottom quadrants hold the last
  // macroblock's sums until their first row is added.
  logic top_summed;
  logic bottom_summed;

  always_ff @(posedge clk) begin
    if (!rst_n || begin_window || begin_skip) begin
      top_summed    <= 1'b0;
      bottom_summed <= 1'b0;
    end else if (stage_valid) begin
      if (bottom_half) bottom_summed <= 1'b1;
      else top_summed <= 1'b1;
    end
  end

  assign skip_partial = (top_summed ? SAD_W'(accumulators[0][0][QUAD_TL]) +
      SAD_W'(accumulators[0][0][QUAD_TR]) : '0) + (bottom_summed ?
      SAD_W'(accumulators[0][0][QUAD_BL]) + SAD_W'(accumulators[0][0][QUAD_BR]) : '0);

  assign busy        = (phase != PHASE_IDLE) || stage_valid;

  // A stream that waits on rows changes nothing
  assign active      = pull || step || stage_valid || pass0_done || pass1_done ||
      (phase == PHASE_FILL) || (phase == PHASE_ROTATE);
  assign first_quads = accumulators[0][0];

  always_comb begin
    read_quads = '0;
    for (int row = 0; row < WINDOW_SIDE; row++) begin
      if (read_row == 4'(unsigned'(row))) begin
        for (int dx = 0; dx < WINDOW_SIDE; dx++) read_quads[dx] = accumulators[row][dx];
      end
    end
  end

endmodule
