// -----------------------------------------------------------------------------
// pav_ec_cabac_bin_emit.sv
// CABAC element descriptors to one bin per cycle
// -----------------------------------------------------------------------------

module pav_ec_cabac_bin_emit
  import pav_ec_pkg::*;
  import pav_ec_cabac_bin_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  clear,
    // Descriptor queue head
    input  logic  desc_empty,
    input  desc_t desc,
    output logic  desc_pop,
    // Bins
    output logic  bin_valid,
    input  logic  bin_ready,
    output bin_t  bin,
    output logic  busy
);

  typedef enum logic [2:0] {
    PHASE_FIXED   = 3'd0,
    PHASE_UNARY   = 3'd1,
    PHASE_EG_ONES = 3'd2,
    PHASE_EG_BITS = 3'd3,
    PHASE_SIGN    = 3'd4,
    PHASE_SIG     = 3'd5,
    PHASE_LAST    = 3'd6,
    PHASE_PASS    = 3'd7
  } phase_e;

  localparam int PHASES = 8;
  localparam int EG_W = SUFFIX_W + 1;
  localparam int EG_BITS_W = 2 ** SUFFIX_K_W;
  localparam int FIXED_INDEX_W = $clog2(FIXED_BINS);
  localparam logic [UNARY_W-1:0] UNARY_LAST = UNARY_W'(UNARY_CTXS - 1);

  phase_e                  phase;
  logic                    fresh;  // the head descriptor has not started
  logic   [   UNARY_W-1:0] index;
  logic   [      EG_W-1:0] eg_value;
  logic   [SUFFIX_K_W-1:0] eg_k;

  // ---------------------------------------------------------------------------
  // Phases of the head descriptor
  // ---------------------------------------------------------------------------

  logic   [    PHASES-1:0] present;
  phase_e                  first_phase;
  phase_e                  current;
  phase_e                  following;
  logic                    following_valid;

  // The Exp-Golomb bits and the last flags are entered from their own phase
  always_comb begin
    present                = '0;
    present[PHASE_FIXED]   = (desc.fixed_count != '0);
    present[PHASE_UNARY]   = desc.unary;
    present[PHASE_EG_ONES] = desc.suffix;
    present[PHASE_SIGN]    = desc.sign;
    present[PHASE_SIG]     = desc.map;
    present[PHASE_PASS]    = desc.pass;
  end

  always_comb begin
    first_phase = PHASE_PASS;
    for (int candidate = PHASES - 1; candidate >= 0; candidate--) begin
      if (present[candidate] && (candidate != int'(PHASE_EG_ONES))) begin
        first_phase = phase_e'(candidate);
      end
    end
  end

  assign current = fresh ? first_phase : phase;

  always_comb begin
    following       = PHASE_PASS;
    following_valid = 1'b0;
    for (int candidate = PHASES - 1; candidate >= 0; candidate--) begin
      if (present[candidate] && (candidate > int'(current))) begin
        following       = phase_e'(candidate);
        following_valid = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bin of the current step
  // ---------------------------------------------------------------------------

  logic                          take;
  logic                          phase_end;
  logic                          bit_value;
  logic                          bit_terminate;
  logic                          bit_bypass;
  logic [       CTX_INDEX_W-1:0] bit_ctx;
  logic [        POSITION_W-1:0] position;
  logic [        POSITION_W-1:0] position_next;
  logic [       CTX_INDEX_W-1:0] map_increment;
  logic                          eg_one;
  logic [              EG_W-1:0] eg_step;
  logic [$clog2(UNARY_CTXS)-1:0] unary_select;
  logic [     FIXED_INDEX_W-1:0] fixed_index;
  logic [         EG_BITS_W-1:0] eg_bits;

  assign take          = !desc_empty && (!bin_valid || bin_ready);
  assign position      = POSITION_W'(index);
  assign position_next = position + 1'b1;
  assign fixed_index   = FIXED_INDEX_W'(index);
  assign eg_bits       = EG_BITS_W'(eg_value);
  assign eg_step       = EG_W'(1'b1) << eg_k;
  assign eg_one        = (eg_value >= eg_step);
  assign unary_select  = (index >= UNARY_LAST) ? 3'(UNARY_LAST) : 3'(index);

  always_comb begin
    if (desc.map_chroma_dc && (position > 4'd2)) begin
      map_increment = CTX_INDEX_W'(2);
    end else begin
      map_increment = CTX_INDEX_W'(position);
    end
  end

  always_comb begin
    bit_value     = 1'b0;
    bit_terminate = 1'b0;
    bit_bypass    = 1'b0;
    bit_ctx       = '0;
    phase_end     = 1'b1;
    case (current)
      PHASE_FIXED: begin
        bit_value     = desc.fixed[fixed_index].value;
        bit_terminate = desc.fixed[fixed_index].terminate;
        bit_ctx       = desc.fixed[fixed_index].ctx_index;
        phase_end     = (FIXED_COUNT_W'(fixed_index) == desc.fixed_count - 1'b1);
      end
      PHASE_UNARY: begin
        bit_value = (index < desc.ones);
        bit_ctx   = desc.unary_ctx[unary_select];
        phase_end = desc.truncated ? (index == desc.ones - 1'b1) : (index == desc.ones);
      end
      PHASE_EG_ONES: begin
        bit_value  = eg_one;
        bit_bypass = 1'b1;
        phase_end  = !eg_one && (eg_k == '0);
      end
      PHASE_EG_BITS: begin
        bit_value  = eg_bits[eg_k-1'b1];
        bit_bypass = 1'b1;
        phase_end  = (eg_k == unsigned'(SUFFIX_K_W'(1)));
      end
      PHASE_SIGN: begin
        bit_value  = desc.sign_value;
        bit_bypass = 1'b1;
      end
      PHASE_SIG: begin
        bit_value = desc.map_mask[position];
        bit_ctx   = desc.significant_base + map_increment;
        phase_end = !desc.map_mask[position] && (position_next == desc.map_end);
      end
      PHASE_LAST: begin
        bit_value = (position == desc.map_last);
        bit_ctx   = desc.last_base + map_increment;
        phase_end = (position == desc.map_last) || (position_next == desc.map_end);
      end
      PHASE_PASS: begin
      end
      default: begin
      end
    endcase
  end

  assign desc_pop = take && phase_end && !following_valid;

  // ---------------------------------------------------------------------------
  // Step state
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      phase    <= PHASE_FIXED;
      fresh    <= 1'b1;
      index    <= '0;
      eg_value <= '0;
      eg_k     <= '0;
    end else if (take) begin
      if (phase_end) begin
        phase <= following;
        fresh <= !following_valid;
        index <= '0;
        if (following == PHASE_EG_ONES) begin
          eg_value <= EG_W'(desc.suffix_value);
          eg_k     <= desc.suffix_k;
        end
      end else begin
        fresh <= 1'b0;
        phase <= current;
        case (current)
          PHASE_EG_ONES: begin
            if (eg_one) begin
              eg_value <= eg_value - eg_step;
              eg_k     <= eg_k + 1'b1;
            end else begin
              phase <= PHASE_EG_BITS;
            end
          end
          PHASE_EG_BITS: eg_k <= eg_k - 1'b1;
          PHASE_SIG: begin
            if (desc.map_mask[position]) begin
              phase <= PHASE_LAST;
            end else begin
              index <= index + 1'b1;
            end
          end
          PHASE_LAST: begin
            phase <= PHASE_SIG;
            index <= index + 1'b1;
          end
          default: index <= index + 1'b1;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      bin_valid <= 1'b0;
      bin       <= '0;
    end else if (take) begin
      bin_valid <= 1'b1;
      bin.trial <= desc.trial;
      if (current == PHASE_PASS) begin
        bin.kind      <= desc.pass_kind;
        bin.value     <= 1'b0;
        bin.ctx_index <= '0;
        bin.element   <= desc.pass_element;
      end else begin
        bin.kind      <= bit_bypass ? BIN_BYPASS : (bit_terminate ? BIN_TERMINATE : BIN_DECISION);
        bin.value     <= bit_value;
        bin.ctx_index <= bit_bypass ? '0 : bit_ctx;
        bin.element   <= '0;
      end
    end else if (bin_ready) begin
      bin_valid <= 1'b0;
    end
  end

  assign busy = bin_valid || !desc_empty;

endmodule
