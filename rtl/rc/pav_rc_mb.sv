// -----------------------------------------------------------------------------
// pav_rc_mb.sv
// Macroblock QP, frame bit limit and the refresh column
// -----------------------------------------------------------------------------

module pav_rc_mb
  import pav_pkg::*;
  import pav_rc_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           frame_start,
    input  logic                           abort_frame,
    // verilator lint_off UNUSEDSIGNAL
    input  frame_cfg_t                     cfg,
    // verilator lint_on UNUSEDSIGNAL
    // Picture values of the frame model
    input  logic                           rate_on,
    input  logic        [    TARGET_W-1:0] mb_target,
    input  logic        [   PRODUCT_W-1:0] target_total,
    input  logic        [RATE_TOTAL_W-1:0] rate_total,
    input  logic                           prepared,
    input  logic        [  COUNT_MB_W-1:0] mb_count,
    input  logic signed [     LIMIT_W-1:0] hard_limit,
    // Bits ahead of the slice data
    input  logic                           hdr_bits_valid,
    input  logic        [      BITS_W-1:0] hdr_bits,
    // Bits after each macroblock
    input  logic                           bits_valid,
    input  logic        [      BITS_W-1:0] bits,
    // Request of S1
    input  logic                           qp_req,
    // verilator lint_off UNUSEDSIGNAL
    input  mb_pos_t                        qp_pos,
    // verilator lint_on UNUSEDSIGNAL
    output logic                           qp_valid,
    output logic        [        QP_W-1:0] qp,
    output logic                           force_intra,
    output logic                           forced,
    output logic                           refresh_on,
    output logic        [      MB_X_W-1:0] refresh_mb_x,
    output logic                           busy
);

  typedef enum logic [2:0] {
    M_IDLE    = 3'd0,
    M_WAIT    = 3'd1,
    M_PRODUCT = 3'd2,
    M_SUM     = 3'd3,
    M_DEVIATE = 3'd4,
    M_CLIP    = 3'd5
  } mb_state_e;

  localparam int HALF_W = 12;
  localparam int PARTIAL_W = BITS_W + HALF_W;
  localparam int HIGH_W = RATE_TOTAL_W - HALF_W;
  localparam int DEV_W = PRODUCT_W + 11;
  localparam int BITS_DEPTH = MB_DELAY;

  mb_state_e              state;

  // ---------------------------------------------------------------------------
  // Bits of the macroblocks D ahead
  // ---------------------------------------------------------------------------

  logic                   bits_pop;
  logic      [BITS_W-1:0] bits_head;
  logic                   bits_empty;
  // verilator lint_off UNUSEDSIGNAL
  logic                   bits_full;
  logic      [       3:0] bits_count;
  // verilator lint_on UNUSEDSIGNAL

  pav_fifo #(
      .WIDTH(BITS_W),
      .DEPTH(BITS_DEPTH)
  ) u_bits (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (frame_start || abort_frame),
      .push     (bits_valid && rate_on),
      .push_data(bits),
      .pop      (bits_pop),
      .pop_data (bits_head),
      .empty    (bits_empty),
      .full     (bits_full),
      .count    (bits_count)
  );

  // ---------------------------------------------------------------------------
  // Refresh column
  // ---------------------------------------------------------------------------

  logic [MB_X_W-1:0] column;
  logic [MB_X_W-1:0] column_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      column      <= '0;
      column_next <= '0;
    end else if (frame_start) begin
      if (cfg.frame_type != FRAME_P) begin
        column_next <= '0;
      end else begin
        column <= column_next;
        column_next <= ((MB_X_W + 1)'(column_next) + 1'b1 == cfg.width_mbs) ? '0 :
            column_next + 1'b1;
      end
    end
  end

  assign refresh_on   = (cfg.frame_type == FRAME_P) && cfg.coding.refresh_enable;
  assign refresh_mb_x = column;

  // ---------------------------------------------------------------------------
  // Request
  // ---------------------------------------------------------------------------

  logic [    MB_X_W-1:0] pos_x;
  logic [    MB_Y_W-1:0] pos_y;
  logic [MB_INDEX_W-1:0] pos_index;
  logic                  delayed;
  logic                  in_column;
  logic                  limit_ready;
  logic                  lifted;
  logic                  counted;

  assign delayed   = (pos_index >= unsigned'(MB_INDEX_W'(MB_DELAY)));
  assign in_column = (pos_x == column);

  always_ff @(posedge clk) begin
    if (state == M_IDLE && qp_req) begin
      pos_x     <= qp_pos.x;
      pos_y     <= qp_pos.y;
      pos_index <= qp_pos.index;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort_frame) begin
      state <= M_IDLE;
    end else begin
      case (state)
        M_IDLE: begin
          if (qp_req) begin
            state <= M_WAIT;
          end
        end
        M_WAIT: begin
          if (!rate_on) begin
            state <= M_CLIP;
          end else if (counted) begin
            state <= M_PRODUCT;
          end
        end
        M_PRODUCT: state <= M_SUM;
        M_SUM:     state <= M_DEVIATE;
        M_DEVIATE: state <= M_CLIP;
        M_CLIP:    state <= M_IDLE;
        default:   state <= M_IDLE;
      endcase
    end
  end

  // Macroblock 0 waits for Hd, and from D on S(n) is needed as well
  assign counted  = limit_ready && (!delayed || (prepared && !bits_empty));
  assign bits_pop = (state == M_WAIT) && rate_on && delayed && counted;

  // ---------------------------------------------------------------------------
  // Deviation from the picture target
  // ---------------------------------------------------------------------------

  logic        [    PARTIAL_W-1:0] partial_low;
  logic        [BITS_W+HIGH_W-1:0] partial_high;
  logic        [    PRODUCT_W-1:0] spent_total;
  logic        [    PRODUCT_W-1:0] target_spent;
  logic signed [        DEV_W-1:0] deviation;
  logic signed [        DEV_W-1:0] scale;

  assign scale = $signed(DEV_W'(target_total));
  logic signed [2:0] delta;

  // F times N in two parts
  always_ff @(posedge clk) begin
    if (bits_pop) begin
      partial_low <= PARTIAL_W'(bits_head) * PARTIAL_W'(rate_total[HALF_W-1:0]);
      partial_high <= (BITS_W + HIGH_W)'(bits_head) *
          (BITS_W + HIGH_W)'(rate_total[RATE_TOTAL_W-1:HALF_W]);
    end
    if (state == M_PRODUCT) begin
      spent_total <= PRODUCT_W'(partial_low) + (PRODUCT_W'(partial_high) << HALF_W);
    end
    if (state == M_SUM) begin
      deviation <= $signed(DEV_W'(spent_total)) - $signed(DEV_W'(target_spent));
    end
  end

  // Target of the macroblocks counted so far, Tf (n - D + 1)
  always_ff @(posedge clk) begin
    if (!rst_n || frame_start) begin
      target_spent <= '0;
    end else if (bits_pop) begin
      target_spent <= target_spent + PRODUCT_W'(mb_target);
    end
  end

  always_ff @(posedge clk) begin
    if (state == M_WAIT) begin
      delta <= '0;
    end else if (state == M_DEVIATE && delayed) begin
      if ((deviation <<< 2) >= scale) begin
        delta <= 3'sd2;
      end else if ((deviation <<< 3) >= scale) begin
        delta <= 3'sd1;
      end else if ((deviation <<< 2) <= -scale) begin
        delta <= -3'sd2;
      end else if ((deviation <<< 3) <= -scale) begin
        delta <= -3'sd1;
      end else begin
        delta <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frame bit limit
  // ---------------------------------------------------------------------------

  logic limit_forced;
  logic limit_lifted;
  logic limit_busy;

  pav_rc_limit u_limit (
      .clk           (clk),
      .rst_n         (rst_n),
      .frame_start   (frame_start),
      .abort_frame   (abort_frame),
      .cfg           (cfg),
      .mb_count      (mb_count),
      .column        (column),
      .hard_limit    (hard_limit),
      .hdr_bits_valid(hdr_bits_valid),
      .hdr_bits      (hdr_bits),
      .ready         (limit_ready),
      .start         ((state == M_WAIT) && rate_on && counted),
      .pos_x         (pos_x),
      .pos_y         (pos_y),
      .pos_index     (pos_index),
      .spent         (delayed ? bits_head : '0),
      .forced        (limit_forced),
      .lifted        (limit_lifted),
      .busy          (limit_busy)
  );

  // ---------------------------------------------------------------------------
  // Bound, QP range and the answer
  // ---------------------------------------------------------------------------

  logic signed [     3:0] bound;
  logic signed [     3:0] bounded;
  logic signed [QP_W+1:0] raised;

  assign bound = $signed({1'b0, cfg.coding.mb_qp_bound[2:0]});

  always_comb begin
    bounded = 4'(delta);
    if (bounded > bound) begin
      bounded = bound;
    end else if (bounded < -bound) begin
      bounded = -bound;
    end
  end

  assign raised = $signed({2'b00, cfg.frame_qp}) + (QP_W + 2)'(bounded);

  always_ff @(posedge clk) begin
    if (state == M_CLIP) begin
      if (!rate_on) begin
        qp <= cfg.frame_qp;
      end else if (limit_lifted && !limit_forced) begin
        qp <= QP_W'(QP_LIFTED);
      end else if (raised < $signed({2'b00, cfg.coding.qp_min})) begin
        qp <= cfg.coding.qp_min;
      end else if (raised > $signed({2'b00, cfg.coding.qp_max})) begin
        qp <= cfg.coding.qp_max;
      end else begin
        qp <= unsigned'(QP_W'(raised));
      end
      force_intra <= (cfg.frame_type == FRAME_P) && cfg.coding.refresh_enable && in_column;
      forced <= rate_on && limit_forced;
      lifted <= rate_on && limit_lifted && !limit_forced;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort_frame) begin
      qp_valid <= 1'b0;
    end else begin
      qp_valid <= (state == M_CLIP);
    end
  end

  assign busy = (state != M_IDLE) || qp_valid || limit_busy;

endmodule
