// -----------------------------------------------------------------------------
// pav_rc_frame.sv
// CPB model, picture target, frame QP and filler
// -----------------------------------------------------------------------------

module pav_rc_frame
  import pav_pkg::*;
  import pav_rc_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Frame QP request of job control
    input  logic                           qp_req,
    input  frame_type_e                    req_type,
    // verilator lint_off UNUSEDSIGNAL
    input  coding_cfg_t                    req_coding,
    // verilator lint_on UNUSEDSIGNAL
    output logic                           qp_valid,
    output logic        [        QP_W-1:0] qp,
    // Frame start, abort and the picture's macroblock count
    input  logic                           frame_start,
    input  logic                           abort,
    input  logic        [  COUNT_MB_W-1:0] mb_count,
    // Access unit size, skipped macroblocks and filler
    input  logic                           bits_valid,
    input  logic        [      BITS_W-1:0] bits,
    input  logic        [  COUNT_MB_W-1:0] skipped,
    output logic                           filler_valid,
    output logic        [BYTE_COUNT_W-1:0] filler_bytes,
    // Picture values of the macroblock rules
    output logic                           rate_on,
    output logic        [    TARGET_W-1:0] mb_target,
    output logic        [   PRODUCT_W-1:0] target_total,
    output logic        [RATE_TOTAL_W-1:0] rate_total,
    output logic signed [     LIMIT_W-1:0] hard_limit,
    output logic                           prepared,
    output logic                           busy
);

  typedef enum logic [4:0] {
    F_IDLE       = 5'd0,
    F_CHECK      = 5'd1,
    F_CPB        = 5'd2,
    F_ERROR      = 5'd3,
    F_BASE       = 5'd4,
    F_CAP        = 5'd5,
    F_TARGET     = 5'd6,
    F_RAISE      = 5'd7,
    F_ANSWER     = 5'd8,
    F_PREP_TOTAL = 5'd9,
    F_PREP_RATE  = 5'd10,
    F_BITS       = 5'd11,
    F_CREDIT     = 5'd12,
    F_SHORT      = 5'd13,
    F_ROOM       = 5'd14,
    F_FILLER     = 5'd15,
    F_FILL_BITS  = 5'd16,
    F_LEVEL      = 5'd17,
    F_SCALE      = 5'd18,
    F_STEP       = 5'd19,
    F_HISTORY    = 5'd20,
    F_FINE       = 5'd21
  } frame_state_e;

  localparam int WIDE_W = BUFFER_W + 2;
  localparam int DIV_N_W = BUFFER_W - 10;
  localparam int RAISE_MAX = 9;
  localparam int SQUEEZE_W = 6;
  localparam int FINE_W = 3;
  localparam int FINE_LAST = 5;
  localparam int ROOM_W = TARGET_W + 1;
  localparam int FILLER_W = BITS_W - 3;

  frame_state_e              state;

  // ---------------------------------------------------------------------------
  // Configuration of the last picture and of the current one
  // ---------------------------------------------------------------------------

  logic                      last_valid;
  rc_mode_e                  last_mode;
  logic         [ FPS_W-1:0] last_fps;
  logic         [       3:0] last_bound;
  logic         [RATE_W-1:0] last_bitrate;
  logic         [RATE_W-1:0] last_cpb;

  frame_type_e               pic_type;
  rc_mode_e                  pic_mode;
  logic         [ FPS_W-1:0] pic_fps;
  logic         [RATE_W-1:0] pic_bitrate;
  logic         [RATE_W-1:0] pic_cpb;
  logic         [  QP_W-1:0] pic_qp_i;
  logic         [  QP_W-1:0] pic_qp_p;
  logic         [  QP_W-1:0] pic_qp_min;
  logic         [  QP_W-1:0] pic_qp_max;
  logic         [       3:0] pic_bound;
  logic                      config_changed;
  logic                      pic_idr;
  logic                      pic_cbr;
  logic                      request;
  logic                      request_held;

  assign config_changed = !last_valid || (pic_mode != last_mode) || (pic_fps != last_fps) ||
      (pic_bound != last_bound) || (pic_bitrate != last_bitrate) || (pic_cpb != last_cpb);
  assign pic_idr = (pic_type != FRAME_P);
  assign pic_cbr = (pic_mode == RC_CBR);

  logic restore;
  logic restore_pending;
  logic aborted;
  logic take_request;

  // A request that meets the end of the previous picture's update waits
  assign request      = qp_req || request_held;
  assign take_request = (state == F_IDLE) && request && !restore_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_held <= 1'b0;
    end else if (state == F_IDLE && !restore_pending) begin
      request_held <= 1'b0;
    end else if (qp_req) begin
      request_held <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take_request) begin
      pic_type    <= req_type;
      pic_mode    <= req_coding.rc_mode;
      pic_fps     <= req_coding.rc_frame_rate;
      pic_bitrate <= req_coding.rc_bitrate;
      pic_cpb     <= req_coding.rc_cpb_size;
      pic_qp_i    <= req_coding.qp_i;
      pic_qp_p    <= req_coding.qp_p;
      pic_qp_min  <= req_coding.qp_min;
      pic_qp_max  <= req_coding.qp_max;
      pic_bound   <= req_coding.mb_qp_bound;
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
  // Shared multiplier and divider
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

  logic signed [     BUFFER_W-1:0] level;
  logic        [         QP_W-1:0] qp_state;
  logic        [     TARGET_W-1:0] target;
  logic        [    PRODUCT_W-1:0] cpb_scaled;
  logic                            history_clear;
  logic                            history_save;
  logic                            history_push;
  logic                            history_full;
  logic                            history_busy;
  logic        [HISTORY_SUM_W-1:0] history_sum;
  logic        [       BITS_W-1:0] size;
  logic        [       BITS_W-1:0] filler;
  logic        [     FILLER_W-1:0] filler_count;
  logic                            window_on;

  // Filler is a whole number of bytes
  assign filler       = {filler_count, 3'b000};
  assign filler_bytes = BYTE_COUNT_W'(filler_count);

  pav_rc_history u_history (
      .clk  (clk),
      .rst_n(rst_n),
      .clear  (history_clear),
      .save   (history_save),
      .restore(restore),
      .limit(pic_fps - 1'b1),
      .push (history_push),
      .entry(size + filler),
      .full (history_full),
      .sum  (history_sum),
      .busy (history_busy)
  );

  assign history_clear = (state == F_CHECK) && config_changed;
  assign history_save  = (state == F_IDLE) && frame_start;
  assign history_push  = (state == F_HISTORY) && pic_cbr;
  assign window_on     = pic_cbr && history_full;

  // ---------------------------------------------------------------------------
  // Target
  // ---------------------------------------------------------------------------

  logic signed [  WIDE_W-1:0] bitrate_wide;
  logic signed [  WIDE_W-1:0] error_next;
  logic signed [  WIDE_W-1:0] error;
  logic signed [  WIDE_W-1:0] error_limit;
  logic signed [  WIDE_W-1:0] error_held;
  logic signed [  WIDE_W-1:0] vbr_target;
  logic signed [  WIDE_W-1:0] vbr_low;
  logic signed [  WIDE_W-1:0] vbr_high;
  logic signed [  WIDE_W-1:0] window_top;
  logic signed [  WIDE_W-1:0] window_room;
  logic        [TARGET_W-1:0] natural;
  logic        [TARGET_W-1:0] floor_target;
  logic        [TARGET_W-1:0] target_next;
  logic        [TARGET_W-1:0] base;
  logic        [TARGET_W-1:0] capped;

  // The product is F B in this state
  assign bitrate_wide = $signed(WIDE_W'(pic_bitrate));
  assign error_next = ($signed(WIDE_W'(level)) - $signed(WIDE_W'(mul_product >> 1))) >>> 3;
  assign error_limit = $signed(WIDE_W'(pic_bitrate >> 6));
  assign floor_target = TARGET_W'(pic_bitrate >> 4);
  assign vbr_low = $signed(WIDE_W'(pic_bitrate >> 2));
  assign vbr_high = $signed(WIDE_W'({pic_bitrate, 1'b0}));
  assign window_top = bitrate_wide + $signed(WIDE_W'(pic_bitrate >> 5));
  assign window_room = window_top - $signed(WIDE_W'(history_sum));

  always_comb begin
    if (error > error_limit) begin
      error_held = error_limit;
    end else if (error < -error_limit) begin
      error_held = -error_limit;
    end else begin
      error_held = error;
    end
    vbr_target = bitrate_wide - error;
    if (vbr_target < vbr_low) begin
      vbr_target = vbr_low;
    end else if (vbr_target > vbr_high) begin
      vbr_target = vbr_high;
    end
  end

  // CBR target: the natural value, capped by the window, never below R / 16
  always_comb begin
    target_next = natural;
    if (window_on && capped < target_next) begin
      target_next = capped;
    end
    if (target_next < floor_target) begin
      target_next = floor_target;
    end
    if (!pic_cbr) begin
      target_next = base;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame QP
  // ---------------------------------------------------------------------------

  logic        [   ROOM_W-1:0] raise_room;
  logic        [          3:0] raise;
  logic        [   FINE_W-1:0] fine;
  logic        [SQUEEZE_W-1:0] squeeze;
  logic        [   FINE_W-1:0] factor_index;
  logic        [          6:0] fine_factor;
  logic                        fine_met;
  logic signed [     QP_W+2:0] rate_qp;
  logic        [     QP_W-1:0] answer_qp;

  // 64 times 2^(m/6), rounded, for m = 1 to 5. The operand is loaded a cycle
  // ahead of the multiplication, so it takes the next m.
  assign factor_index = (state == F_FINE) ? fine + 1'b1 : FINE_W'(1);

  always_comb begin
    case (factor_index)
      3'd1:    fine_factor = 7'd72;
      3'd2:    fine_factor = 7'd81;
      3'd3:    fine_factor = 7'd91;
      3'd4:    fine_factor = 7'd102;
      default: fine_factor = 7'd114;
    endcase
  end

  // The product is Tf 2^(j - 1) times the factor in this state
  assign fine_met = (mul_product >= PRODUCT_W'({natural, 6'b000000}));

  assign rate_qp = $signed(
      {3'b000, qp_state}
  ) - (pic_idr ? (QP_W + 3)'(2) : (QP_W + 3)'(0)) + $signed(
      (QP_W + 3)'(squeeze)
  );

  always_comb begin
    if (pic_mode == RC_FIXED_QP) begin
      answer_qp = pic_idr ? pic_qp_i : pic_qp_p;
    end else if (!pic_idr && !pic_cbr) begin
      answer_qp = qp_state;
    end else if (rate_qp < $signed({3'b000, pic_qp_min})) begin
      answer_qp = pic_qp_min;
    end else if (rate_qp > $signed({3'b000, pic_qp_max})) begin
      answer_qp = pic_qp_max;
    end else begin
      answer_qp = unsigned'(QP_W'(rate_qp));
    end
  end

  // ---------------------------------------------------------------------------
  // Filler
  // ---------------------------------------------------------------------------

  localparam int SHORT_W = HISTORY_SUM_W + 2;

  logic signed [   WIDE_W-1:0] credit;
  logic signed [   WIDE_W-1:0] room;
  logic signed [  SHORT_W-1:0] level_short;
  logic signed [  SHORT_W-1:0] window_short;
  logic signed [  SHORT_W-1:0] shortfall;
  logic        [  SHORT_W-1:0] rounded;
  logic        [ FILLER_W-1:0] filler_raw;
  logic        [ FILLER_W-1:0] filler_wanted;
  logic        [  DIV_N_W-1:0] filler_cap;
  logic        [   BITS_W-1:0] filler_next;
  logic                        credit_divided;
  logic                        credit_positive;
  logic                        room_positive;
  logic                        room_divided;
  logic        [PRODUCT_W-1:0] size_product;

  // Bits still owed to the decoder buffer, and the room left in it
  assign credit = bitrate_wide - $signed(WIDE_W'(level));
  assign room = $signed(
      WIDE_W'(cpb_scaled)
  ) - $signed(
      WIDE_W'(level)
  ) + bitrate_wide - $signed(
      WIDE_W'(size_product)
  );

  always_comb begin
    if (state == F_ROOM) begin
      div_numerator = unsigned'(DIV_N_W'(room));
    end else begin
      div_numerator = unsigned'(DIV_N_W'(credit)) + DIV_N_W'(pic_fps) - 1'b1;
    end
  end

  assign level_short = credit_divided ? $signed(
      SHORT_W'(div_quotient)
  ) - $signed(
      SHORT_W'(size)
  ) : SHORT_W'(0);
  assign window_short = $signed(
      SHORT_W'(pic_bitrate)
  ) - $signed(
      SHORT_W'(pic_bitrate >> 5)
  ) - $signed(
      SHORT_W'(history_sum)
  ) - $signed(
      SHORT_W'(size)
  );

  always_comb begin
    shortfall = (level_short > 0) ? level_short : SHORT_W'(0);
    if (history_full && window_short > shortfall) begin
      shortfall = window_short;
    end
    rounded       = unsigned'((SHORT_W'(shortfall) + SHORT_W'(7)) & ~SHORT_W'(7));
    filler_wanted = FILLER_W'(rounded >> 3);
    if (rounded != '0 && rounded < unsigned'(SHORT_W'(FILLER_MIN_BITS))) begin
      filler_wanted = FILLER_W'(FILLER_MIN_BITS / 8);
    end
  end

  // The signs are taken a cycle ahead of their states, whose operands are
  // settled by then, to keep the wide subtractions off the divider start
  always_ff @(posedge clk) begin
    credit_positive <= (credit > 0);
    room_positive   <= (room > 0);
  end

  // Filler never empties the decoder buffer
  assign filler_cap = room_divided ? (div_quotient & ~DIV_N_W'(3'd7)) : '0;

  always_comb begin
    filler_next = {filler_raw, 3'b000};
    if (DIV_N_W'(filler_next) > filler_cap) begin
      filler_next = BITS_W'(filler_cap);
    end
    if (filler_next < unsigned'(BITS_W'(FILLER_MIN_BITS))) begin
      filler_next = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame QP step
  // ---------------------------------------------------------------------------

  localparam int X_W = PRODUCT_W + 6;

  // X against 102, 81, 72, 40, 51 and 57 times the target, from five multiples
  logic [     X_W-1:0] scaled;
  logic [TARGET_W+5:0] target_51;
  logic [TARGET_W+6:0] target_81;
  logic [TARGET_W+5:0] target_57;
  logic [TARGET_W+3:0] target_9;
  logic [TARGET_W+2:0] target_5;
  logic [     X_W-1:0] limit_up3;
  logic [     X_W-1:0] limit_up2;
  logic [     X_W-1:0] limit_up1;
  logic [     X_W-1:0] limit_down3;
  logic [     X_W-1:0] limit_down2;
  logic [     X_W-1:0] limit_down1;

  assign scaled      = {size_product, 6'b000000};
  assign limit_up3   = X_W'({target_51, 1'b0});
  assign limit_up2   = X_W'(target_81);
  assign limit_up1   = X_W'({target_9, 3'b000});
  assign limit_down3 = X_W'({target_5, 3'b000});
  assign limit_down2 = X_W'(target_51);
  assign limit_down1 = X_W'(target_57);

  logic        [COUNT_MB_W-1:0] skip_count;
  logic                         mostly_skipped;
  logic signed [      QP_W+2:0] stepped;
  logic signed [           2:0] step;

  assign mostly_skipped = ({skip_count, 1'b0} > {1'b0, mb_count});

  always_comb begin
    step = '0;
    if (scaled >= limit_up3) begin
      step = 3'sd3;
    end else if (scaled >= limit_up2) begin
      step = 3'sd2;
    end else if (scaled >= limit_up1) begin
      step = 3'sd1;
    end else if (mostly_skipped) begin
      step = '0;
    end else if (scaled <= limit_down3) begin
      step = -3'sd3;
    end else if (scaled <= limit_down2) begin
      step = -3'sd2;
    end else if (scaled <= limit_down1) begin
      step = -3'sd1;
    end
  end

  assign stepped = $signed({3'b000, qp_state}) + (QP_W + 3)'(step);

  // A size that meets the frame start preparation waits for the idle state
  logic size_held;
  logic size_valid;

  // The size of an aborted picture is dropped
  assign size_valid = (bits_valid || size_held) && !aborted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      size_held <= 1'b0;
    end else if (restore_pending || (state == F_IDLE && !request && !frame_start)) begin
      size_held <= 1'b0;
    end else if (bits_valid && !aborted) begin
      size_held <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------

  logic signed [BUFFER_W-1:0] saved_level;
  logic        [    QP_W-1:0] saved_qp;

  // An aborted picture leaves the rate state as it was at its frame start. An
  // update already running for it finishes first and is then taken back.
  assign restore = (state == F_IDLE) && restore_pending && !history_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aborted         <= 1'b0;
      restore_pending <= 1'b0;
    end else begin
      if (abort) begin
        aborted         <= 1'b1;
        restore_pending <= 1'b1;
      end else if (restore) begin
        restore_pending <= 1'b0;
      end
      if (frame_start) begin
        aborted <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      saved_level <= '0;
      saved_qp    <= '0;
    end else if (history_save) begin
      saved_level <= level;
      saved_qp    <= qp_state;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= F_IDLE;
      level        <= '0;
      qp_state     <= '0;
      mul_start    <= 1'b0;
      div_start    <= 1'b0;
      qp_valid     <= 1'b0;
      filler_valid <= 1'b0;
      prepared     <= 1'b0;
    end else begin
      mul_start    <= 1'b0;
      div_start    <= 1'b0;
      qp_valid     <= 1'b0;
      filler_valid <= 1'b0;
      case (state)
        F_IDLE: begin
          if (restore_pending) begin
            if (restore) begin
              level    <= saved_level;
              qp_state <= saved_qp;
            end
          end else if (request) begin
            state <= F_CHECK;
          end else if (frame_start) begin
            prepared <= 1'b0;
            if (rate_on) begin
              mul_start <= 1'b1;
              state     <= F_PREP_TOTAL;
            end
          end else if (size_valid && rate_on) begin
            mul_start <= 1'b1;
            state     <= F_BITS;
          end
        end

        // Request: state reset on a new rate configuration, then the target
        F_CHECK: begin
          if (config_changed) begin
            level    <= '0;
            qp_state <= pic_qp_p;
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
            state <= F_ERROR;
          end
        end
        F_ERROR: begin
          state <= F_BASE;
        end
        F_BASE: begin
          if (window_on && window_room > 0) begin
            mul_start <= 1'b1;
            state     <= F_CAP;
          end else begin
            state <= F_TARGET;
          end
        end
        F_CAP: begin
          if (mul_done) begin
            state <= F_TARGET;
          end
        end
        F_TARGET: begin
          state <= F_RAISE;
        end
        F_RAISE: begin
          if (pic_cbr && raise != '0 && raise_room >= ROOM_W'(natural)) begin
            mul_start <= 1'b1;
            state     <= F_FINE;
          end else if (!pic_cbr || raise_room >= ROOM_W'(natural) || raise == unsigned'(4'(RAISE_MAX))) begin
            state <= F_ANSWER;
          end
        end
        F_FINE: begin
          if (mul_done) begin
            if (fine_met || fine == unsigned'(FINE_W'(FINE_LAST))) begin
              state <= F_ANSWER;
            end else begin
              mul_start <= 1'b1;
            end
          end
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
              div_start <= credit_positive;
              state     <= F_CREDIT;
            end else begin
              state <= F_LEVEL;
            end
          end
        end
        F_CREDIT: begin
          if (!div_busy && !div_start) begin
            state <= F_SHORT;
          end
        end
        F_SHORT: begin
          div_start <= room_positive;
          state     <= F_ROOM;
        end
        F_ROOM: begin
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
            level <= level + signed'(BUFFER_W'(mul_product)) + signed'(BUFFER_W'(size_product)) -
                signed'(BUFFER_W'(pic_bitrate));
          end else if (unsigned'(level) + BUFFER_W'(size_product) > BUFFER_W'(pic_bitrate)) begin
            level <= level + signed'(BUFFER_W'(size_product)) - signed'(BUFFER_W'(pic_bitrate));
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
              qp_state <= unsigned'(QP_W'(stepped));
            end
          end
          state <= F_HISTORY;
        end
        F_HISTORY: begin
          state <= F_IDLE;
        end
        default: state <= F_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Operands and intermediate values
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    case (state)
      F_IDLE: begin
        if (restore_pending) begin
          mul_a <= '0;
          mul_b <= '0;
        end else if (request) begin
          mul_a <= '0;
          mul_b <= '0;
        end else if (frame_start) begin
          mul_a <= target;
          mul_b <= mb_count;
        end else if (size_valid) begin
          mul_a <= TARGET_W'(size_held ? size : bits);
          mul_b <= COUNT_MB_W'(pic_fps);
        end
      end
      F_CHECK: begin
        mul_a <= TARGET_W'(pic_cpb);
        mul_b <= COUNT_MB_W'(pic_fps);
      end
      F_BASE: begin
        mul_a <= unsigned'(TARGET_W'(window_room));
        mul_b <= COUNT_MB_W'(pic_fps);
      end
      F_PREP_TOTAL: begin
        if (mul_done) begin
          mul_a <= TARGET_W'(mb_count);
          mul_b <= COUNT_MB_W'(pic_fps);
        end
      end
      F_FILLER: begin
        mul_a <= TARGET_W'(filler_next);
        mul_b <= COUNT_MB_W'(pic_fps);
      end
      F_RAISE: begin
        mul_a <= TARGET_W'(raise_room >> 1);
        mul_b <= COUNT_MB_W'(fine_factor);
      end
      F_FINE: begin
        mul_b <= COUNT_MB_W'(fine_factor);
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (state == F_CPB && mul_done) begin
      cpb_scaled <= mul_product;
      error      <= error_next;
    end
    if (state == F_ERROR) begin
      hard_limit <= $signed(
          LIMIT_W'(cpb_scaled)
      ) - LIMIT_W'(level) + $signed(
          LIMIT_W'(pic_bitrate)
      );
      base <= unsigned'(TARGET_W'(pic_idr ? (vbr_target <<< 2) : vbr_target));
      natural <= unsigned'(TARGET_W'(pic_idr ? ((bitrate_wide - error_held) <<< 2) : (bitrate_wide - error_held)));
    end
    if (state == F_BASE) begin
      capped <= '0;
    end
    if (state == F_CAP && mul_done) begin
      capped <= TARGET_W'(mul_product);
    end
    if (state == F_CHECK) begin
      raise <= '0;
    end
    if (state == F_TARGET) begin
      target     <= target_next;
      raise_room <= ROOM_W'(target_next);
      raise      <= '0;
    end
    if (state == F_RAISE && pic_cbr && raise_room < ROOM_W'(natural) &&
        raise != unsigned'(4'(RAISE_MAX))) begin
      raise_room <= raise_room << 1;
      raise      <= raise + 1'b1;
    end

    // Squeeze raise: 6 QP per halving of the target, refined in sixths
    if (state == F_CHECK) begin
      squeeze <= '0;
    end
    if (state == F_RAISE && !(pic_cbr && raise != '0 && raise_room >= ROOM_W'(natural))) begin
      squeeze <= SQUEEZE_W'(6 * raise);
    end
    if (state == F_RAISE) begin
      fine <= FINE_W'(1);
    end
    if (state == F_FINE && mul_done) begin
      if (fine_met) begin
        squeeze <= unsigned'(SQUEEZE_W'(6 * (int'(raise) - 1))) + SQUEEZE_W'(fine);
      end else if (fine == unsigned'(FINE_W'(FINE_LAST))) begin
        squeeze <= SQUEEZE_W'(6 * raise);
      end else begin
        fine <= fine + 1'b1;
      end
    end
    if (state == F_PREP_TOTAL && mul_done) begin
      target_total <= mul_product;
    end
    if (state == F_PREP_RATE && mul_done) begin
      rate_total <= RATE_TOTAL_W'(mul_product);
    end
  end

  always_ff @(posedge clk) begin
    if (bits_valid) begin
      size         <= bits;
      skip_count   <= skipped;
      filler_count <= '0;
    end
    if (state == F_BITS && mul_done) begin
      size_product <= mul_product;
    end
    if (state == F_CREDIT) begin
      credit_divided <= div_done || (credit_divided && !div_start);
    end
    if (state == F_BITS) begin
      credit_divided <= 1'b0;
      room_divided   <= 1'b0;
    end
    if (state == F_SHORT) begin
      filler_raw <= filler_wanted;
    end
    if (state == F_ROOM && div_done) begin
      room_divided <= 1'b1;
    end
    if (state == F_FILLER) begin
      filler_count <= filler_next[BITS_W-1:3];
    end
  end

  // Multiples of the target, a cycle ahead of the comparison
  always_ff @(posedge clk) begin
    if (state == F_SCALE) begin
      target_51 <= (TARGET_W + 6)'(target) * unsigned'((TARGET_W + 6)'(STEP_DOWN2));
      target_81 <= (TARGET_W + 7)'(target) * unsigned'((TARGET_W + 7)'(STEP_UP2));
      target_57 <= (TARGET_W + 6)'(target) * unsigned'((TARGET_W + 6)'(STEP_DOWN1));
      target_9  <= (TARGET_W + 4)'(target) * unsigned'((TARGET_W + 4)'(STEP_UP1 / 8));
      target_5  <= (TARGET_W + 3)'(target) * unsigned'((TARGET_W + 3)'(STEP_DOWN3 / 8));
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

  assign mb_target = target;

  // Pulses are cleared on the unit clock, so they keep the gate open
  assign busy = (state != F_IDLE) || request_held || mul_start || mul_busy || mul_done ||
      div_start || div_busy || div_done || qp_valid || filler_valid || history_busy || size_held ||
      restore_pending;

endmodule
