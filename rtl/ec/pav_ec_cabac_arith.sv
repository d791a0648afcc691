// -----------------------------------------------------------------------------
// pav_ec_cabac_arith.sv
// CABAC arithmetic coder and outstanding bit resolution
// -----------------------------------------------------------------------------

// The interval stage keeps codIRange and the nine bits of codILow below the
// carry. Each bin renormalizes in one step: the carry out of the low sum and
// the bits shifted out go to the resolution stage, which writes them in
// clause 9.3.4.2 order. The resolution stage holds the outstanding bits as a
// count behind a head bit, and passes on each write as head, run and tail.
//
// Trial bins of a flagged macroblock move a shadow codIRange only and count
// its shifts. They never reach the resolution stage, so codILow, the
// outstanding run and the first-bit state keep their values from before the
// trial. The verdict comes as soon as it is certain.
module pav_ec_cabac_arith
  import pav_ec_pkg::*;
#(
    parameter int OUTSTANDING_W = 26
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               clear,
    input  logic                               advance,
    input  logic                               count_restart,
    // Bin from stage 1
    input  logic                               in_valid,
    input  logic                               in_trial,
    input  bin_kind_e                          in_kind,
    input  logic                               in_value,
    input  logic                               in_lps,
    input  logic      [              3:0][7:0] in_range_lps,
    input  element_t                           in_element,
    // Write command
    output logic                               cmd_push,
    output logic                               cmd_is_element,
    output element_t                           cmd_element,
    output logic                               cmd_head_emit,
    output logic                               cmd_head_bit,
    output logic      [OUTSTANDING_W-1:0]      cmd_run_length,
    output logic      [              8:0]      cmd_tail,
    output logic      [              3:0]      cmd_tail_length,
    output logic                               cmd_flush,
    // I_PCM check of a flagged macroblock
    input  logic      [  PCM_COUNT_W-1:0]      limit,
    output logic                               verdict_valid,
    output logic                               verdict_pcm,
    output logic                               busy
);

  localparam int RANGE_W = 9;
  localparam int LOW_W = 9;
  localparam int BITS_W = 9;  // bits shifted out by one bin, first bit at the top
  localparam int SHIFT_W = 4;
  localparam logic [RANGE_W-1:0] RANGE_START = 9'd510;
  localparam logic [RANGE_W-1:0] RANGE_TERMINATE = 9'd2;

  // ---------------------------------------------------------------------------
  // Stage 2 register
  // ---------------------------------------------------------------------------

  logic                 interval_valid;
  logic                 interval_trial;
  bin_kind_e            interval_kind;
  logic                 interval_value;
  logic                 interval_lps;
  logic      [3:0][7:0] interval_range_lps;
  element_t             interval_element;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      interval_valid <= 1'b0;
      interval_trial <= 1'b0;
      interval_kind  <= BIN_START;
    end else if (advance) begin
      interval_valid <= in_valid;
      interval_trial <= in_trial;
      interval_kind  <= in_kind;
    end
  end

  // Bin data
  always_ff @(posedge clk) begin
    if (advance) begin
      interval_value     <= in_value;
      interval_lps       <= in_lps;
      interval_range_lps <= in_range_lps;
      interval_element   <= in_element;
    end
  end

  // ---------------------------------------------------------------------------
  // Interval update and renormalization, clauses 9.3.4.2 to 9.3.4.5
  // ---------------------------------------------------------------------------

  logic [RANGE_W-1:0] range;
  logic [RANGE_W-1:0] trial_range;
  logic [RANGE_W-1:0] range_now;
  logic [  LOW_W-1:0] low;
  logic [RANGE_W-1:0] range_lps;
  logic [RANGE_W-1:0] range_mps;
  logic               take_lps;
  logic [    LOW_W:0] low_sum;
  logic [RANGE_W-1:0] range_kept;
  logic [SHIFT_W-1:0] shift;
  logic [  LOW_W+1:0] bypass_sum;

  assign range_now = interval_trial ? trial_range : range;

  // A terminate bin is a decision with codIRangeLPS 2, its value taking the LPS
  assign range_lps  = (interval_kind == BIN_TERMINATE) ? RANGE_TERMINATE :
                                                          RANGE_W'(interval_range_lps[range_now[7:6]]);
  assign range_mps = range_now - range_lps;
  assign take_lps = (interval_kind == BIN_TERMINATE) ? interval_value : interval_lps;
  assign low_sum = {1'b0, low} + (take_lps ? {1'b0, range_mps} : '0);
  assign range_kept = take_lps ? range_lps : range_mps;
  assign bypass_sum = {1'b0, low, 1'b0} + (interval_value ? (LOW_W + 2)'(range_now) : '0);

  // Leading zeros of the kept range, one shift per zero
  always_comb begin
    shift = '0;
    for (int bit_index = 0; bit_index < RANGE_W; bit_index++) begin
      if (range_kept[bit_index]) begin
        shift = SHIFT_W'(unsigned'(RANGE_W - 1 - bit_index));
      end
    end
  end

  logic               carry;
  logic [ BITS_W-1:0] shifted_bits;
  logic [SHIFT_W-1:0] shifted_length;
  logic               flush;
  logic [RANGE_W-1:0] range_next;
  logic [  LOW_W-1:0] low_next;

  always_comb begin
    carry          = low_sum[LOW_W];
    shifted_bits   = low_sum[LOW_W-1:0];
    shifted_length = shift;
    flush          = 1'b0;
    range_next     = range_kept << shift;
    low_next       = low_sum[LOW_W-1:0] << shift;
    case (interval_kind)
      BIN_DECISION: begin
      end
      BIN_BYPASS: begin
        carry          = bypass_sum[LOW_W+1];
        shifted_bits   = {bypass_sum[LOW_W], {(BITS_W - 1) {1'b0}}};
        shifted_length = SHIFT_W'(1);
        range_next     = range_now;
        low_next       = bypass_sum[LOW_W-1:0];
      end
      BIN_TERMINATE: begin
        // Clause 9.3.4.5: seven shifts, the bit at 9 and two bits, the last
        // of them 1. Here that is every low bit but the last, then a 1.
        if (interval_value) begin
          shifted_bits   = {low_sum[LOW_W-1:1], 1'b1};
          shifted_length = SHIFT_W'(BITS_W);
          flush          = 1'b1;
          range_next     = RANGE_START;
          low_next       = '0;
        end
      end
      BIN_START: begin
        carry          = 1'b0;
        shifted_length = '0;
        range_next     = RANGE_START;
        low_next       = '0;
      end
      BIN_ELEMENT, BIN_TRIAL: begin
        carry          = 1'b0;
        shifted_length = '0;
        range_next     = range_now;
        low_next       = low;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      range <= RANGE_START;
      low   <= '0;
    end else if (advance && interval_valid) begin
      if (!interval_trial) begin
        range <= range_next;
        low   <= low_next;
      end
    end
  end

  // A trial starts from the range of the bins before it
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      trial_range <= RANGE_START;
    end else if (advance && interval_valid && interval_trial) begin
      trial_range <= (interval_kind == BIN_TRIAL) ? range : range_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Trial count and verdict
  // ---------------------------------------------------------------------------

  // The count takes seven shifts for a flush, and the bound ten bits for a
  // terminate bin of value 1. The bound left is taken as 0 once the
  // macroblock end of the trial has passed, even if the bound from S3 is not
  // used up.
  localparam logic [PCM_COUNT_W-1:0] BOUND_DECISION = 16'd6;
  localparam logic [PCM_COUNT_W-1:0] BOUND_FLUSH = 16'd10;
  localparam logic [PCM_COUNT_W-1:0] SHIFTS_FLUSH = 16'd7;

  logic                   trial_open;
  logic                   trial_end;
  logic [PCM_COUNT_W-1:0] trial_shifts;
  logic [PCM_COUNT_W-1:0] trial_bound;
  logic [PCM_COUNT_W-1:0] bin_shifts;
  logic [PCM_COUNT_W-1:0] bin_bound;
  logic [  PCM_COUNT_W:0] trial_reach;
  logic                   counted;

  always_comb begin
    bin_shifts = PCM_COUNT_W'(shifted_length);
    bin_bound  = '0;
    case (interval_kind)
      BIN_DECISION: bin_bound = BOUND_DECISION;
      BIN_BYPASS: bin_bound = PCM_COUNT_W'(1);
      BIN_TERMINATE: begin
        if (interval_value) begin
          bin_shifts = SHIFTS_FLUSH;
          bin_bound  = BOUND_FLUSH;
        end else begin
          bin_bound = PCM_COUNT_W'(1);
        end
      end
      default: bin_shifts = '0;
    endcase
  end

  assign counted = advance && interval_valid && interval_trial && trial_open;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      trial_open   <= 1'b0;
      trial_end    <= 1'b0;
      trial_shifts <= '0;
      trial_bound  <= '0;
    end else if (advance && interval_valid && interval_trial && (interval_kind == BIN_TRIAL)) begin
      trial_open   <= 1'b1;
      trial_end    <= 1'b0;
      trial_shifts <= '0;
      trial_bound  <= interval_element.value[PCM_COUNT_W-1:0];
    end else begin
      if (verdict_valid) begin
        trial_open <= 1'b0;
      end
      if (counted) begin
        trial_shifts <= trial_shifts + bin_shifts;
        trial_bound  <= (trial_bound > bin_bound) ? trial_bound - bin_bound : '0;
        if ((interval_kind == BIN_ELEMENT) && (interval_element.kind == ELEM_MB_END)) begin
          trial_end <= 1'b1;
        end
      end
    end
  end

  assign trial_reach = (PCM_COUNT_W + 1)'(trial_shifts) + (PCM_COUNT_W + 1)'(trial_bound);
  assign verdict_pcm = (trial_shifts > limit);
  assign verdict_valid = trial_open && (verdict_pcm || trial_end ||
                                        (trial_reach <= (PCM_COUNT_W + 1)'(limit)));

  // ---------------------------------------------------------------------------
  // Stage 3 register
  // ---------------------------------------------------------------------------

  logic                   resolve_valid;
  logic                   resolve_start;
  logic                   resolve_is_element;
  logic                   resolve_carry;
  logic     [ BITS_W-1:0] resolve_bits;
  logic     [SHIFT_W-1:0] resolve_length;
  logic                   resolve_flush;
  element_t               resolve_element;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      resolve_valid      <= 1'b0;
      resolve_start      <= 1'b0;
      resolve_is_element <= 1'b0;
      resolve_carry      <= 1'b0;
      resolve_length     <= '0;
      resolve_flush      <= 1'b0;
    end else if (advance) begin
      resolve_valid      <= interval_valid && !interval_trial;
      resolve_start      <= (interval_kind == BIN_START);
      resolve_is_element <= (interval_kind == BIN_ELEMENT);
      resolve_carry      <= carry;
      resolve_length     <= shifted_length;
      resolve_flush      <= flush;
    end
  end

  // Bits and element, data only
  always_ff @(posedge clk) begin
    if (advance) begin
      resolve_bits    <= shifted_bits;
      resolve_element <= interval_element;
    end
  end

  // ---------------------------------------------------------------------------
  // Outstanding bit resolution, PutBit of clause 9.3.4.2
  // ---------------------------------------------------------------------------

  // The pending head is the bit that PutBit writes next, ahead of the
  // outstanding run. It is 1 only while a carry is held, and then no run
  // follows it. first marks the head of a fresh engine, which is not written.
  logic                     head;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic                     first;

  logic [       BITS_W-1:0] length_mask;
  logic [       BITS_W-1:0] zeros;
  logic [      SHIFT_W-1:0] last_zero;
  logic                     write;
  logic [      SHIFT_W-1:0] tail_length;

  assign length_mask = ~({BITS_W{1'b1}} >> resolve_length);
  assign zeros       = ~resolve_bits & length_mask;

  // Position of the last zero bit, counted from 1 at the top; 0 for none
  always_comb begin
    last_zero = '0;
    for (int bit_index = BITS_W - 1; bit_index >= 0; bit_index--) begin
      if (zeros[bit_index]) begin
        last_zero = SHIFT_W'(unsigned'(BITS_W - bit_index));
      end
    end
  end

  // A write takes every bit up to the last zero, which becomes the new head.
  // Without a zero, a carry or a held carry writes all but the last bit,
  // which is held as the new head of value 1.
  assign write = resolve_flush || (last_zero != '0) || resolve_carry ||
                 (head && (resolve_length != '0));

  always_comb begin
    if (resolve_flush) begin
      tail_length = resolve_length;
    end else if (last_zero != '0) begin
      tail_length = last_zero - 1'b1;
    end else begin
      tail_length = resolve_length - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head        <= 1'b0;
      outstanding <= '0;
      first       <= 1'b1;
    end else if (advance && resolve_valid) begin
      if (resolve_start || resolve_flush) begin
        head        <= 1'b0;
        outstanding <= '0;
        first       <= 1'b1;
      end else if (!resolve_is_element) begin
        if (write) begin
          first <= 1'b0;
          if (last_zero != '0) begin
            head        <= 1'b0;
            outstanding <= OUTSTANDING_W'(resolve_length - last_zero);
          end else begin
            head        <= 1'b1;
            outstanding <= '0;
          end
        end else begin
          outstanding <= outstanding + OUTSTANDING_W'(resolve_length);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bit count offset, section 9.2 of the encoder specification
  // ---------------------------------------------------------------------------

  // The packer counts written bits, rate control counts shifts. A macroblock
  // end carries the difference, which is the held head and outstanding run of
  // the open engine plus what the closed engines left. A flush writes nine
  // bits for its seven shifts and releases the held bits, so it leaves -2.
  // An engine start after a flush adds the three bits of the flush end that
  // the count takes for I_PCM.
  localparam int OFFSET_W = OUTSTANDING_W + 2;
  localparam logic signed [OFFSET_W-1:0] FLUSH_OFFSET = -2;
  localparam logic signed [OFFSET_W-1:0] PCM_FLUSH_BITS = 3;

  logic signed [OFFSET_W-1:0] closed_offset;
  logic signed [OFFSET_W-1:0] mark_offset;
  logic                       flushed;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || count_restart) begin
      closed_offset <= '0;
      flushed       <= 1'b0;
    end else if (advance && resolve_valid) begin
      if (resolve_flush) begin
        closed_offset <= closed_offset + FLUSH_OFFSET;
        flushed       <= 1'b1;
      end else if (resolve_start) begin
        if (flushed) begin
          closed_offset <= closed_offset + PCM_FLUSH_BITS;
        end
        flushed <= 1'b0;
      end
    end
  end

  assign mark_offset = closed_offset + $signed(OFFSET_W'(outstanding)) + $signed(OFFSET_W'(!first));

  // ---------------------------------------------------------------------------
  // Write command
  // ---------------------------------------------------------------------------

  // A macroblock end keeps its restart flag in bit 0
  always_comb begin
    cmd_element = resolve_element;
    if (resolve_element.kind == ELEM_MB_END) begin
      cmd_element.value = {(VALUE_W - 1)'(mark_offset), resolve_element.value[0]};
    end
  end

  assign cmd_push = advance && resolve_valid && !resolve_start && (resolve_is_element || write);
  assign cmd_is_element = resolve_is_element;
  assign cmd_head_emit = resolve_carry || !first;
  assign cmd_head_bit = resolve_carry || head;
  assign cmd_run_length = outstanding;
  assign cmd_tail = resolve_bits & ~({BITS_W{1'b1}} >> tail_length);
  assign cmd_tail_length = tail_length;
  assign cmd_flush = resolve_flush;

  assign busy = interval_valid || resolve_valid || trial_open;

endmodule
