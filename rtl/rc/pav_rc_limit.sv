// -----------------------------------------------------------------------------
// pav_rc_limit.sv
// Frame bit limit, QP lift and forced macroblocks
// -----------------------------------------------------------------------------

module pav_rc_limit
  import pav_pkg::*;
  import pav_rc_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         frame_start,
    input  logic                         abort_frame,
    // verilator lint_off UNUSEDSIGNAL
    input  frame_cfg_t                   cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [COUNT_MB_W-1:0] mb_count,
    input  logic        [    MB_X_W-1:0] column,
    // Hl of the picture, in bits times F
    input  logic signed [   LIMIT_W-1:0] hard_limit,
    // Hd from the entropy coder
    input  logic                         hdr_bits_valid,
    input  logic        [    BITS_W-1:0] hdr_bits,
    output logic                         ready,
    // Macroblock, taken with S(n) at start
    input  logic                         start,
    input  logic        [    MB_X_W-1:0] pos_x,
    input  logic        [    MB_Y_W-1:0] pos_y,
    input  logic        [MB_INDEX_W-1:0] pos_index,
    input  logic        [    BITS_W-1:0] spent,
    // From the fourth cycle after start
    output logic                         forced,
    output logic                         lifted,
    output logic                         busy
);

  localparam int EARLY_W = 3;
  localparam int AREA_W = COUNT_MB_W;
  localparam int RESERVE_EARLY_W = RMAX_W + 2 + EARLY_W;
  localparam int SCALED_RMAX_W = RMAX_W + 2 + FPS_W;
  localparam int SCALED_HEADER_W = BITS_W + FPS_W;

  // ---------------------------------------------------------------------------
  // Picture constants
  // ---------------------------------------------------------------------------

  logic              idr;
  logic              refresh;
  logic [RMAX_W-1:0] rmax;
  logic [RMAX_W+1:0] rmax_triple;

  assign idr = (cfg.frame_type != FRAME_P);
  assign refresh = cfg.coding.refresh_enable;
  assign rmax = (cfg.coding.ipcm_limit > unsigned'(RMAX_W'(RMAX_FLOOR))) ? cfg.coding.ipcm_limit :
      RMAX_W'(RMAX_FLOOR);
  assign rmax_triple = (RMAX_W + 2)'(rmax) + {1'b0, rmax, 1'b0};

  // ---------------------------------------------------------------------------
  // Limits once Hd is known
  // ---------------------------------------------------------------------------

  // The budget is below F 3/2 Rmax, doubled, when F (2 S + 3 reserve) exceeds
  // 2 Hl - 2 F Hd - 3 F Rmax. The lift compares with 3 F D Rmax instead, and
  // its limit is even, so half of it is kept.
  logic        [                2:0] phase;
  logic        [         BITS_W-1:0] header;
  logic        [SCALED_HEADER_W-1:0] header_scaled;
  logic        [  SCALED_RMAX_W-1:0] rmax_scaled;
  logic signed [        LIMIT_W-1:0] force_limit;
  logic signed [        LIMIT_W-1:0] lift_half;
  logic signed [        LIMIT_W-1:0] header_left;
  logic signed [        LIMIT_W-1:0] budget;

  assign header_left = hard_limit - $signed(LIMIT_W'(header_scaled));
  assign budget      = header_left <<< 1;

  always_ff @(posedge clk) begin
    if (!rst_n || frame_start || abort_frame) begin
      phase <= '0;
      ready <= 1'b0;
    end else begin
      phase <= {phase[1:0], hdr_bits_valid};
      if (phase[2]) begin
        ready <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_bits_valid) begin
      header <= hdr_bits;
    end
    if (phase[0]) begin
      header_scaled <= SCALED_HEADER_W'(header) * SCALED_HEADER_W'(cfg.coding.rc_frame_rate);
      rmax_scaled   <= SCALED_RMAX_W'(rmax_triple) * SCALED_RMAX_W'(cfg.coding.rc_frame_rate);
    end
    if (phase[1]) begin
      force_limit <= budget - $signed(LIMIT_W'(rmax_scaled));
      lift_half   <= header_left - $signed(LIMIT_W'({rmax_scaled, 2'b00}));
    end
  end

  // ---------------------------------------------------------------------------
  // Reserve of the macroblocks not yet counted
  // ---------------------------------------------------------------------------

  logic [   MB_X_W:0] columns_intra;
  logic [   MB_Y_W:0] rows_below;
  logic [   MB_X_W:0] row_intra;
  logic [ AREA_W-1:0] area_intra;
  logic [EARLY_W-1:0] early;

  assign columns_intra = (MB_X_W + 1)'(column) + 1'b1;
  assign rows_below = cfg.height_mbs - (MB_Y_W + 1)'(pos_y) - 1'b1;
  assign row_intra = (pos_x <= column) ? (columns_intra - (MB_X_W + 1)'(pos_x)) : '0;
  assign early = (pos_index >= unsigned'(MB_INDEX_W'(MB_DELAY - 1))) ? EARLY_W'(MB_DELAY - 1) :
      EARLY_W'(pos_index);

  // Stage 1: remaining macroblocks and those with the intra reserve
  logic [         BITS_W-1:0] spent_held;
  logic [     COUNT_MB_W-1:0] remaining;
  logic [     COUNT_MB_W-1:0] remaining_intra;
  logic [RESERVE_EARLY_W-1:0] reserve_early;

  assign area_intra = AREA_W'(rows_below) * AREA_W'(columns_intra);

  always_ff @(posedge clk) begin
    if (start) begin
      spent_held    <= spent;
      remaining     <= mb_count - COUNT_MB_W'(pos_index);
      reserve_early <= RESERVE_EARLY_W'(rmax_triple) * RESERVE_EARLY_W'(early);
      if (idr) begin
        remaining_intra <= mb_count - COUNT_MB_W'(pos_index);
      end else if (refresh) begin
        remaining_intra <= COUNT_MB_W'(area_intra) + COUNT_MB_W'(row_intra);
      end else begin
        remaining_intra <= '0;
      end
    end
  end

  // Stage 2: three times the reserve, with 88 bits more per intra reserve
  logic [RESERVE_W-1:0] reserve;

  always_ff @(posedge clk) begin
    reserve <= RESERVE_W'(remaining) * unsigned'(RESERVE_W'(3 * RESERVE_SKIP)) +
        RESERVE_W'(remaining_intra) * unsigned'(RESERVE_W'(3 * (RESERVE_INTRA - RESERVE_SKIP))) +
        unsigned'(RESERVE_W'(3 * RESERVE_LAST)) + RESERVE_W'(reserve_early);
  end

  // Stage 3: demand 2 S + 3 reserve, then times F
  logic [       DEMAND_W-1:0] demand;
  logic [DEMAND_SCALED_W-1:0] demand_scaled;

  always_ff @(posedge clk) begin
    demand        <= {1'b0, spent_held, 1'b0} + DEMAND_W'(reserve);
    demand_scaled <= DEMAND_SCALED_W'(demand) * DEMAND_SCALED_W'(cfg.coding.rc_frame_rate);
  end

  assign forced = $signed(LIMIT_W'(demand_scaled)) > force_limit;
  assign lifted = $signed((LIMIT_W + 1)'(demand_scaled)) > $signed({lift_half, 1'b0});
  assign busy   = (phase != '0);

endmodule
