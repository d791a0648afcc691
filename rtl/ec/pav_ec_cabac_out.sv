// -----------------------------------------------------------------------------
// pav_ec_cabac_out.sv
// CABAC write commands to 32-bit bit chunks
// -----------------------------------------------------------------------------

// Write commands wait in a short queue. The command at the head is laid into
// a 64-bit accumulator as far as it fits, so a long outstanding run takes
// several cycles, and a full upper half leaves as one ELEM_BITS chunk. An
// element or the end of a flush first sends the bits held, as a shorter chunk.
module pav_ec_cabac_out
  import pav_ec_pkg::*;
#(
    parameter int OUTSTANDING_W = 26
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    // Write commands
    input  logic                         cmd_push,
    input  logic                         cmd_is_element,
    input  element_t                     cmd_element,
    input  logic                         cmd_head_emit,
    input  logic                         cmd_head_bit,
    input  logic     [OUTSTANDING_W-1:0] cmd_run_length,
    input  logic     [              8:0] cmd_tail,
    input  logic     [              3:0] cmd_tail_length,
    input  logic                         cmd_flush,
    output logic                         cmd_full,
    // Chunks and elements
    output logic                         out_valid,
    input  logic                         out_ready,
    output element_t                     out_element,
    output logic                         busy
);

  localparam int QUEUE_DEPTH = 4;
  localparam int ACC_W = 2 * WORD_W;
  localparam int FILL_W = $clog2(ACC_W + 1);
  localparam int TAIL_W = 9;
  localparam int TAIL_LENGTH_W = 4;
  localparam logic [FILL_W-1:0] CHUNK = FILL_W'(WORD_W);
  localparam logic [FILL_W-1:0] ACC_BITS = FILL_W'(ACC_W);

  // ---------------------------------------------------------------------------
  // Command queue
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                     is_element;
    element_t                 element;
    logic                     head_emit;
    logic                     head_bit;
    logic [OUTSTANDING_W-1:0] run_length;
    logic [TAIL_W-1:0]        tail;
    logic [TAIL_LENGTH_W-1:0] tail_length;
    logic                     flush;
  } command_t;

  command_t                             push_command;
  command_t                             head_command;
  logic                                 queue_empty;
  logic                                 queue_pop;
  // The level is not needed
  // verilator lint_off UNUSEDSIGNAL
  logic     [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    push_command.is_element  = cmd_is_element;
    push_command.element     = cmd_element;
    push_command.head_emit   = cmd_head_emit;
    push_command.head_bit    = cmd_head_bit;
    push_command.run_length  = cmd_run_length;
    push_command.tail        = cmd_tail;
    push_command.tail_length = cmd_tail_length;
    push_command.flush       = cmd_flush;
  end

  pav_fifo #(
      .WIDTH($bits(command_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (cmd_push),
      .push_data(push_command),
      .pop      (queue_pop),
      .pop_data (head_command),
      .empty    (queue_empty),
      .full     (cmd_full),
      .count    (queue_count)
  );

  // ---------------------------------------------------------------------------
  // Current command
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    CURRENT_BITS    = 2'd0,
    CURRENT_ELEMENT = 2'd1,
    CURRENT_DRAIN   = 2'd2
  } current_kind_e;

  logic                              current_valid;
  current_kind_e                     current_kind;
  logic                              head_pending;
  logic                              head_bit;
  logic                              run_bit;
  logic          [OUTSTANDING_W-1:0] run_left;
  logic          [       TAIL_W-1:0] tail;
  logic          [TAIL_LENGTH_W-1:0] tail_length;
  logic                              flush;
  element_t                          element;

  // ---------------------------------------------------------------------------
  // Chunk out of the upper half
  // ---------------------------------------------------------------------------

  // The laying in works on the fill before this cycle's chunk leaves, so that
  // out_ready only steers the last shift.
  logic          [        ACC_W-1:0] acc;
  logic          [       FILL_W-1:0] fill;
  logic                              slot_free;
  logic                              full_word;
  logic                              emit_word;

  assign slot_free = !out_valid || out_ready;
  assign full_word = (fill >= CHUNK);
  assign emit_word = slot_free && full_word;

  // ---------------------------------------------------------------------------
  // Laying in head, run and tail
  // ---------------------------------------------------------------------------

  logic              is_bits;
  logic [FILL_W-1:0] room;
  logic              head_take;
  logic [FILL_W-1:0] room_after_head;
  logic              head_clear;
  logic [FILL_W-1:0] run_take;
  logic              run_finish;
  logic              tail_take;
  logic [FILL_W-1:0] piece_length;
  logic [ ACC_W-1:0] run_field;
  logic [ ACC_W-1:0] tail_field;
  logic [ ACC_W-1:0] piece;
  logic              bits_done;

  assign is_bits         = current_valid && (current_kind == CURRENT_BITS);
  assign room            = ACC_BITS - fill;
  assign head_take       = is_bits && head_pending && (room != '0);
  assign room_after_head = room - FILL_W'(head_take);
  assign head_clear      = !head_pending || head_take;

  always_comb begin
    run_take = '0;
    if (is_bits && head_clear) begin
      if (run_left < OUTSTANDING_W'(room_after_head)) begin
        run_take = FILL_W'(run_left);
      end else begin
        run_take = room_after_head;
      end
    end
  end

  assign run_finish = is_bits && head_clear && (run_left == OUTSTANDING_W'(run_take));
  assign tail_take = run_finish && (FILL_W'(tail_length) <= room_after_head - run_take);
  assign bits_done = tail_take;

  assign piece_length = FILL_W'(head_take) + run_take + (tail_take ? FILL_W'(tail_length) : '0);

  always_comb begin
    run_field = run_bit ? ~({ACC_W{1'b1}} >> run_take) : '0;
    tail_field = {tail, {(ACC_W - TAIL_W) {1'b0}}} >> (FILL_W'(head_take) + run_take);
    piece      = ({head_take && head_bit, {(ACC_W - 1) {1'b0}}}) |
                 (run_field >> FILL_W'(head_take)) | (tail_take ? tail_field : '0);
  end

  // ---------------------------------------------------------------------------
  // Elements and drains
  // ---------------------------------------------------------------------------

  logic                  emit_partial;
  logic                  emit_element;
  logic                  current_done;
  element_t              emission;

  // A partial chunk leaves from a register that was shifted into place in
  // the cycle before, while the accumulator stood still.
  logic     [WORD_W-1:0] partial_value;
  logic                  partial_ready;

  assign emit_partial = current_valid && (current_kind != CURRENT_BITS) && slot_free &&
                        !full_word && (fill != '0) && partial_ready;
  assign emit_element = current_valid && (current_kind == CURRENT_ELEMENT) && slot_free &&
                        (fill == '0);

  always_comb begin
    current_done = 1'b0;
    if (current_valid) begin
      case (current_kind)
        CURRENT_BITS:    current_done = bits_done && !flush;
        CURRENT_ELEMENT: current_done = emit_element;
        CURRENT_DRAIN:   current_done = (fill == '0);
        default:         current_done = 1'b1;
      endcase
    end
  end

  assign queue_pop = (!current_valid || current_done) && !queue_empty;

  always_comb begin
    if (emit_word) begin
      emission = make_element(ELEM_BITS, acc[ACC_W-1-:WORD_W], LENGTH_W'(WORD_W));
    end else if (emit_partial) begin
      emission = make_element(ELEM_BITS, acc[ACC_W-1-:WORD_W] >> (CHUNK - fill), LENGTH_W'(fill));
    end else begin
      emission = element;
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      current_valid <= 1'b0;
      current_kind  <= CURRENT_BITS;
      head_pending  <= 1'b0;
      run_left      <= '0;
      tail_length   <= '0;
      flush         <= 1'b0;
    end else if (queue_pop) begin
      current_valid <= 1'b1;
      current_kind  <= head_command.is_element ? CURRENT_ELEMENT : CURRENT_BITS;
      head_pending  <= head_command.head_emit;
      run_left      <= head_command.run_length;
      tail_length   <= head_command.tail_length;
      flush         <= head_command.flush;
    end else if (current_done) begin
      current_valid <= 1'b0;
    end else if (is_bits) begin
      if (head_take) begin
        head_pending <= 1'b0;
      end
      run_left <= run_left - OUTSTANDING_W'(run_take);
      if (bits_done) begin
        current_kind <= CURRENT_DRAIN;
      end
    end
  end

  // Command data
  always_ff @(posedge clk) begin
    if (queue_pop) begin
      head_bit <= head_command.head_bit;
      run_bit  <= !head_command.head_bit;
      tail     <= head_command.tail;
      element  <= head_command.element;
    end
  end

  logic [ ACC_W-1:0] acc_laid;
  logic [FILL_W-1:0] fill_laid;

  // Bits beyond the fill are zero, which the laying in relies on
  assign acc_laid  = acc | (piece >> fill);
  assign fill_laid = fill + piece_length;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      acc  <= '0;
      fill <= '0;
    end else if (emit_partial) begin
      acc  <= '0;
      fill <= '0;
    end else if (emit_word) begin
      acc  <= acc_laid << WORD_W;
      fill <= fill_laid - CHUNK;
    end else begin
      acc  <= acc_laid;
      fill <= fill_laid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      partial_ready <= 1'b0;
    end else begin
      partial_ready <= !emit_word && !emit_partial && (piece_length == '0);
    end
  end

  // Partial chunk, data only
  always_ff @(posedge clk) begin
    partial_value <= acc[ACC_W-1-:WORD_W] >> (CHUNK - fill);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
    end else if (slot_free) begin
      out_valid <= emit_word || emit_partial || emit_element;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_free && (emit_word || emit_partial || emit_element)) begin
      out_element <= emission;
    end
  end

  assign busy = current_valid || !queue_empty || out_valid;

endmodule
