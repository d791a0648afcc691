// -----------------------------------------------------------------------------
// pav_rc_frame.sv
// CPB model, frame QP, filler and size history
// -----------------------------------------------------------------------------

module pav_rc_frame
  import pav_pkg::*;
  import pav_rc_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // Frame QP request of job control
    input  logic                         qp_req,
    input  frame_type_e                  req_type,
    // verilator lint_off UNUSEDSIGNAL
    input  coding_cfg_t                  req_coding,
    // verilator lint_on UNUSEDSIGNAL
    output logic                         qp_valid,
    output logic        [      QP_W-1:0] qp,
    // Frame start and the picture's macroblock count
    input  logic                         frame_start,
    input  logic        [COUNT_MB_W-1:0] mb_count,
    // Access unit size and filler
    input  logic                         bits_valid,
    input  logic        [    BITS_W-1:0] bits,
    output logic                         filler_valid,
    output logic        [BYTE_COUNT_W-1:0] filler_bytes,
    // Picture values of the macroblock rules
    output logic                         rate_on,
    output logic        [  TARGET_W-1:0] mb_target,
    output logic        [ PRODUCT_W-1:0] target_total,
    output logic        [ PRODUCT_W-1:0] rate_total,
    output logic                         prepared,
    output logic                         busy
);

  typedef enum logic [3:0] {
    F_IDLE       = 4'd0,
    F_CHECK      = 4'd1,
    F_CPB        = 4'd2,
    F_TARGET     = 4'd3,
    F_ANSWER     = 4'd4,
    F_PREP_TOTAL = 4'd5,
    F_PREP_RATE  = 4'd6,
    F_BITS       = 4'd7,
    F_DIVIDE     = 4'd8,
    F_FILLER     = 4'd9,
    F_FILL_BITS  = 4'd10,
    F_LEVEL      = 4'd11,
    F_SCALE      = 4'd12,
    F_STEP       = 4'd13,
    F_HIST_READ  = 4'd14,
    F_HIST_WRITE = 4'd15
  } frame_state_e;

  frame_state_e state;

  // ---------------------------------------------------------------------------
  // Configuration of the last picture and of the current one
  // ---------------------------------------------------------------------------

  logic                     last_valid;
  rc_mode_e                 last_mode;
  logic        [ FPS_W-1:0] last_fps;
  logic        [       3:0] last_bound;
  logic        [RATE_W-1:0] last_bitrate;
  logic        [RATE_W-1:0] last_cpb;

  frame_type_e              pic_type;
  rc_mode_e                 pic_mode;
  logic        [ FPS_W-1:0] pic_fps;
  logic        [RATE_W-1:0] pic_bitrate;
  logic        [RATE_W-1:0] pic_cpb;
  logic        [  QP_W-1:0] pic_qp_i;
  logic        [  QP_W-1:0] pic_qp_p;
  logic        [  QP_W-1:0] pic_qp_min;
  logic        [  QP_W-1:0] pic_qp_max;
  logic        [       3:0] pic_bound;
  logic                     config_changed;
  logic                     pic_idr;
  logic                     pic_cbr;
  logic                     request;
  logic                     request_held;

  assign config_changed = !last_valid || (pic_mode != last_mode) || (pic_fps != last_fps) ||
      (pic_bound != last_bound) || (pic_bitrate != last_bitrate) ||
      (pic_cpb != last_cpb);
  assign pic_idr = (pic_type != FRAME_P);
  assign pic_cbr = (pic_mode == RC_CBR);

  // A request that meets the end of the previous picture's update waits
  assign request = qp_req || request_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_held <= 1'b0;
    end else if (state == F_IDLE) begin
      request_held <= 1'b0;
    end else if (qp_req) begin
      request_held <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state == F_IDLE && request) begin
      pic_type         <= req_type;
      pic_mode         <= req_coding.rc_mode;
      pic_fps          <= req_coding.rc_frame_rate;
      pic_bitrate      <= req_coding.rc_bitrate;
      pic_cpb          <= req_coding.rc_cpb_size;
      pic_qp_i         <= req_coding.qp_i;
      pic_qp_p         <= req_coding.qp_p;
      pic_qp_min       <= req_coding.qp_min;
      pic_qp_max       <= req_coding.qp_max;
      pic_bound        <= req_coding.mb_qp_bound;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid   <= 1'b0;
      last_mode    <= RC_FIXED_QP;
      last_fps     <= '0;
      last_bound   <= '0;
      last_bitrate <= '0;
      last_cpb     <= '0;
    end else if (state == F_CHECK) begin
      last_valid   <= 1'b1;
      last_mode    <= pic_mode;
      last_fps     <= pic_fps;
      last_bound   <= pic_bound;
      last_bitrate <= pic_bitrate;
      last_cpb     <= pic_cpb;
    end
  end

  // ---------------------------------------------------------------------------
  // Shared multiplier and the filler divider
  // ---------------------------------------------------------------------------

  logic                  mul_start;
  logic [  TARGET_W-1:0] mul_a;
  logic [COUNT_MB_W-1:0] mul_b;
  logic                  mul_busy;
  logic                  mul_done;
  logic [ PRODUCT_W-1:0] mul_product;

  pav_rc_mul #(
      .A_W(TARGET_W),
      .B_W(COUNT_MB_W)
  ) u_mul (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (mul_start),
      .multiplicand(mul_a),
      .multiplier  (mul_b),
      .busy        (mul_busy),
      .done        (mul_done),
      .product     (mul_product)
  );

  localparam int DIV_N_W = RATE_W + 1;

  logic               div_start;
  logic [DIV_N_W-1:0] div_numerator;
  logic               div_busy;
  logic               div_done;
  logic [DIV_N_W-1:0] div_quotient;

  pav_rc_div #(
      .N_W(DIV_N_W),
      .D_W(FPS_W)
  ) u_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (div_start),
      .numerator  (div_numerator),
      .denominator(pic_fps),
      .busy       (div_busy),
      .done       (div_done),
      .quotient   (div_quotient)
  );

  // ---------------------------------------------------------------------------
  // Rate state
  // ---------------------------------------------------------------------------

  logic signed [      BUFFER_W-1:0] level;
  logic        [         QP_W-1:0] qp_state;
  logic        [ HISTORY_ADDR_W:0] history_count;
  logic        [HISTORY_ADDR_W-1:0] history_write;
  logic        [ HISTORY_SUM_W-1:0] history_sum;
  logic        [     TARGET_W-1:0] target;
  logic                            history_full;

  assign history_full = pic_cbr && (history_count == (HISTORY_ADDR_W + 1)'(pic_fps) - 1'b1);

  // ---------------------------------------------------------------------------
  // Target and frame QP
  // ---------------------------------------------------------------------------

  localparam int WIDE_W = BUFFER_W + 2;

  logic signed [WIDE_W-1:0] bitrate_wide;
  logic signed [WIDE_W-1:0] half_cpb;
  logic signed [WIDE_W-1:0] excess;
  logic signed [WIDE_W-1:0] target_raw;
  logic signed [WIDE_W-1:0] target_low;
  logic signed [WIDE_W-1:0] target_high;
  logic        [TARGET_W-1:0] target_next;
  logic signed [  QP_W+1:0] idr_qp;
  logic        [    QP_W-1:0] answer_qp;

  // The product is F B in this state
  assign bitrate_wide = $signed(WIDE_W'(pic_bitrate));
  assign half_cpb     = $signed(WIDE_W'(mul_product >> 1));
  assign excess       = $signed(WIDE_W'(level)) - half_cpb;
  assign target_raw   = bitrate_wide - (excess >>> 3);
  assign target_low   = $signed(WIDE_W'(pic_bitrate >> 2));
  assign target_high  = $signed(WIDE_W'({pic_bitrate, 1'b0}));

  always_comb begin
    if (target_raw < target_low) begin
      target_next = TARGET_W'(target_low);
    end else if (target_raw > target_high) begin
      target_next = TARGET_W'(target_high);
    end else begin
      target_next = TARGET_W'(target_raw);
    end
  end

  assign idr_qp = $signed({2'b00, qp_state}) - 2;

  always_comb begin
    if (pic_mode == RC_FIXED_QP) begin
      answer_qp = pic_idr ? pic_qp_i : pic_qp_p;
    end else if (!pic_idr) begin
      answer_qp = qp_state;
    end else if (idr_qp < $signed({2'b00, pic_qp_min})) begin
      answer_qp = pic_qp_min;
    end else if (idr_qp > $signed({2'b00, pic_qp_max})) begin
      answer_qp = pic_qp_max;
    end else begin
      answer_qp = QP_W'(idr_qp);
    end
  end

  // ---------------------------------------------------------------------------
  // Filler
  // ---------------------------------------------------------------------------

  localparam int SHORT_W = HISTORY_SUM_W + 2;

  logic        [    BITS_W-1:0] size;
  logic        [    BITS_W-1:0] filler;
  logic signed [BUFFER_W+1:0] credit;
  logic signed [   SHORT_W-1:0] level_short;
  logic signed [   SHORT_W-1:0] window_short;
  logic signed [   SHORT_W-1:0] shortfall;
  logic        [   SHORT_W-1:0] rounded;
  logic        [    BITS_W-1:0] filler_next;

  // Bits still owed to the decoder buffer, positive only when the divider runs
  assign credit = $signed((BUFFER_W + 2)'(pic_bitrate)) - $signed((BUFFER_W + 2)'(level));
  assign div_numerator = DIV_N_W'(credit) + DIV_N_W'(pic_fps) - 1'b1;

  assign level_short  = (credit > 0) ?
      $signed(SHORT_W'(div_quotient)) - $signed(SHORT_W'(size)) : '0;
  assign window_short = $signed(SHORT_W'(pic_bitrate)) - $signed(SHORT_W'(pic_bitrate >> 5)) -
      $signed(SHORT_W'(history_sum)) - $signed(SHORT_W'(size));

  always_comb begin
    shortfall = (level_short > 0) ? level_short : '0;
    if (history_full && window_short > shortfall) begin
      shortfall = window_short;
    end
    rounded     = (SHORT_W'(shortfall) + SHORT_W'(7)) & ~SHORT_W'(7);
    filler_next = BITS_W'(rounded);
    if (rounded != '0 && rounded < SHORT_W'(FILLER_MIN_BITS)) begin
      filler_next = BITS_W'(FILLER_MIN_BITS);
    end
  end

  // ---------------------------------------------------------------------------
  // Frame QP step
  // ---------------------------------------------------------------------------

  localparam int SCALE_W = PRODUCT_W + 7;

  logic [SCALE_W-1:0] scaled;
  logic [SCALE_W-1:0] limit_up3;
  logic [SCALE_W-1:0] limit_up2;
  logic [SCALE_W-1:0] limit_up1;
  logic [SCALE_W-1:0] limit_down3;
  logic [SCALE_W-1:0] limit_down2;
  logic [SCALE_W-1:0] limit_down1;
  logic [PRODUCT_W-1:0] size_product;
  logic signed [QP_W+2:0] stepped;
  logic signed [2:0] step;

  always_comb begin
    step = '0;
    if (scaled >= limit_up3) begin
      step = 3'sd3;
    end else if (scaled >= limit_up2) begin
      step = 3'sd2;
    end else if (scaled >= limit_up1) begin
      step = 3'sd1;
    end else if (scaled <= limit_down3) begin
      step = -3'sd3;
    end else if (scaled <= limit_down2) begin
      step = -3'sd2;
    end else if (scaled <= limit_down1) begin
      step = -3'sd1;
    end
  end

  assign stepped = $signed({3'b000, qp_state}) + (QP_W + 3)'(step);

  // ---------------------------------------------------------------------------
  // Size history
  // ---------------------------------------------------------------------------

  logic                      history_sel;
  logic                      history_we;
  logic [HISTORY_ADDR_W-1:0] history_addr;
  logic [        BITS_W-1:0] history_rdata;
  logic [        BITS_W-1:0] history_entry;

  assign history_entry = size + filler;
  assign history_sel   = (state == F_HIST_READ) || (state == F_HIST_WRITE);
  assign history_we    = (state == F_HIST_WRITE);
  assign history_addr  = (state == F_HIST_READ) ?
      history_write - HISTORY_ADDR_W'(history_count) : history_write;

  pav_ram_sp #(
      .WIDTH(BITS_W),
      .DEPTH(HISTORY_DEPTH)
  ) u_history (
      .clk  (clk),
      .sel  (history_sel),
      .write(history_we),
      .addr (history_addr),
      .wdata(history_entry),
      .wmask('1),
      .rdata(history_rdata)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  logic evict;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= F_IDLE;
      level         <= '0;
      qp_state      <= '0;
      history_count <= '0;
      history_write <= '0;
      history_sum   <= '0;
      target        <= '0;
      mul_start     <= 1'b0;
      div_start     <= 1'b0;
      qp_valid      <= 1'b0;
      filler_valid  <= 1'b0;
      prepared      <= 1'b0;
      evict         <= 1'b0;
    end else begin
      mul_start    <= 1'b0;
      div_start    <= 1'b0;
      qp_valid     <= 1'b0;
      filler_valid <= 1'b0;
      case (state)
        F_IDLE: begin
          if (request) begin
            state <= F_CHECK;
          end else if (frame_start) begin
            prepared <= 1'b0;
            if (rate_on) begin
              mul_start <= 1'b1;
              state     <= F_PREP_TOTAL;
            end
          end else if (bits_valid && rate_on) begin
            mul_start <= 1'b1;
            state     <= F_BITS;
          end
        end

        // Request: state reset on a new rate configuration, then the target
        F_CHECK: begin
          if (config_changed) begin
            level         <= '0;
            qp_state      <= pic_qp_p;
            history_count <= '0;
            history_sum   <= '0;
          end
          if (pic_mode == RC_FIXED_QP) begin
            state <= F_ANSWER;
          end else begin
            mul_start <= 1'b1;
            state     <= F_CPB;
          end
        end
        F_CPB: begin
          if (mul_done) begin
            state <= F_TARGET;
          end
        end
        F_TARGET: begin
          target <= target_next;
          state  <= F_ANSWER;
        end
        F_ANSWER: begin
          qp_valid <= 1'b1;
          state    <= F_IDLE;
        end

        // Frame start: totals of the macroblock rule
        F_PREP_TOTAL: begin
          if (mul_done) begin
            mul_start <= 1'b1;
            state     <= F_PREP_RATE;
          end
        end
        F_PREP_RATE: begin
          if (mul_done) begin
            prepared <= 1'b1;
            state    <= F_IDLE;
          end
        end

        // Picture end: filler, buffer level, QP step and history
        F_BITS: begin
          if (mul_done) begin
            if (pic_cbr) begin
              div_start <= (credit > 0);
              state     <= F_DIVIDE;
            end else begin
              state <= F_LEVEL;
            end
          end
        end
        F_DIVIDE: begin
          if (!div_busy && !div_start) begin
            state <= F_FILLER;
          end
        end
        F_FILLER: begin
          filler_valid <= 1'b1;
          mul_start    <= 1'b1;
          state        <= F_FILL_BITS;
        end
        F_FILL_BITS: begin
          if (mul_done) begin
            state <= F_LEVEL;
          end
        end
        F_LEVEL: begin
          if (pic_cbr) begin
            level <= level + BUFFER_W'(mul_product) + BUFFER_W'(size_product) - BUFFER_W'(pic_bitrate);
          end else if (level + BUFFER_W'(size_product) > BUFFER_W'(pic_bitrate)) begin
            level <= level + BUFFER_W'(size_product) - BUFFER_W'(pic_bitrate);
          end else begin
            level <= '0;
          end
          state <= F_SCALE;
        end
        F_SCALE: begin
          state <= F_STEP;
        end
        F_STEP: begin
          if (!pic_idr) begin
            if (stepped < $signed({3'b000, pic_qp_min})) begin
              qp_state <= pic_qp_min;
            end else if (stepped > $signed({3'b000, pic_qp_max})) begin
              qp_state <= pic_qp_max;
            end else begin
              qp_state <= QP_W'(stepped);
            end
          end
          evict <= history_full && (pic_fps != FPS_W'(1));
          if (!pic_cbr || pic_fps == FPS_W'(1)) begin
            state <= F_IDLE;
          end else if (history_full) begin
            state <= F_HIST_READ;
          end else begin
            state <= F_HIST_WRITE;
          end
        end
        F_HIST_READ: begin
          state <= F_HIST_WRITE;
        end
        F_HIST_WRITE: begin
          history_write <= history_write + 1'b1;
          if (evict) begin
            history_sum <= history_sum + HISTORY_SUM_W'(history_entry) -
                HISTORY_SUM_W'(history_rdata);
          end else begin
            history_sum   <= history_sum + HISTORY_SUM_W'(history_entry);
            history_count <= history_count + 1'b1;
          end
          state <= F_IDLE;
        end
        default: state <= F_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Multiplier operands and picture values
  // ---------------------------------------------------------------------------

  logic [TARGET_W-1:0] frame_target;

  assign frame_target = pic_idr ? (target << 2) : target;

  always_ff @(posedge clk) begin
    case (state)
      F_IDLE: begin
        if (request) begin
          mul_a <= '0;
          mul_b <= '0;
        end else if (frame_start) begin
          mul_a <= frame_target;
          mul_b <= mb_count;
        end else if (bits_valid) begin
          mul_a <= TARGET_W'(bits);
          mul_b <= COUNT_MB_W'(pic_fps);
        end
      end
      F_CHECK: begin
        mul_a <= TARGET_W'(pic_cpb);
        mul_b <= COUNT_MB_W'(pic_fps);
      end
      F_PREP_TOTAL: begin
        if (mul_done) begin
          target_total <= mul_product;
          mul_a        <= TARGET_W'(mb_count);
          mul_b        <= COUNT_MB_W'(pic_fps);
        end
      end
      F_PREP_RATE: begin
        if (mul_done) begin
          rate_total <= mul_product;
        end
      end
      F_FILLER: begin
        mul_a <= TARGET_W'(filler_next);
        mul_b <= COUNT_MB_W'(pic_fps);
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (state == F_IDLE && bits_valid) begin
      size <= bits;
    end
    if (state == F_BITS && mul_done) begin
      size_product <= mul_product;
    end
    if (state == F_FILLER) begin
      filler       <= filler_next;
      filler_bytes <= BYTE_COUNT_W'(filler_next >> 3);
    end
    if (state == F_BITS) begin
      filler <= '0;
    end
  end

  // Six multiples of the target, a cycle ahead of the comparison
  always_ff @(posedge clk) begin
    if (state == F_SCALE) begin
      scaled      <= SCALE_W'(size_product) << 6;
      limit_up3   <= SCALE_W'(target) * SCALE_W'(STEP_UP3);
      limit_up2   <= SCALE_W'(target) * SCALE_W'(STEP_UP2);
      limit_up1   <= SCALE_W'(target) * SCALE_W'(STEP_UP1);
      limit_down3 <= SCALE_W'(target) * SCALE_W'(STEP_DOWN3);
      limit_down2 <= SCALE_W'(target) * SCALE_W'(STEP_DOWN2);
      limit_down1 <= SCALE_W'(target) * SCALE_W'(STEP_DOWN1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate_on <= 1'b0;
    end else if (state == F_ANSWER) begin
      rate_on <= (pic_mode != RC_FIXED_QP);
    end
  end

  always_ff @(posedge clk) begin
    if (state == F_ANSWER) begin
      qp <= answer_qp;
    end
  end

  assign mb_target = frame_target;
  // Pulses are cleared on the unit clock, so they keep the gate open
  assign busy = (state != F_IDLE) || request_held || mul_start || mul_busy || mul_done ||
      div_start || div_busy || div_done || qp_valid || filler_valid;

endmodule
