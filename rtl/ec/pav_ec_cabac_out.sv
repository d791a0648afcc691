// -----------------------------------------------------------------------------
// pav_ec_cabac_out.sv
// CABAC write commands to 32-bit bit chunks
// -----------------------------------------------------------------------------

// Write commands wait in a short queue. The command at the head is cut into
// pieces of up to 32 bits, one per cycle, so a long outstanding run takes
// several cycles. A piece is laid into a 64-bit accumulator whenever its lower
// half is free, and a full upper half leaves as one ELEM_BITS chunk. An
// element or the end of a flush travels as a marker piece and first sends the
// bits held, as a shorter chunk.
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
  localparam int PIECE_LENGTH_W = $clog2(WORD_W + 1);
  localparam int TAIL_W = 9;
  localparam int TAIL_LENGTH_W = 4;
  localparam logic [FILL_W-1:0] CHUNK = FILL_W'(WORD_W);
  localparam logic [PIECE_LENGTH_W-1:0] PIECE_MAX = PIECE_LENGTH_W'(WORD_W);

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
    KIND_BITS    = 2'd0,
    KIND_ELEMENT = 2'd1,
    KIND_DRAIN   = 2'd2
  } piece_kind_e;

  logic                             current_valid;
  piece_kind_e                      current_kind;
  logic                             head_pending;
  logic                             head_bit;
  logic                             run_bit;
  logic        [ OUTSTANDING_W-1:0] run_left;
  logic        [        TAIL_W-1:0] tail;
  logic        [ TAIL_LENGTH_W-1:0] tail_length;
  logic                             flush;
  element_t                         element;

  // ---------------------------------------------------------------------------
  // Pieces of up to 32 bits
  // ---------------------------------------------------------------------------

  logic                             piece_valid;
  logic                             piece_load;
  logic                             is_bits;
  logic        [PIECE_LENGTH_W-1:0] head_length;
  logic        [PIECE_LENGTH_W-1:0] run_room;
  logic        [PIECE_LENGTH_W-1:0] run_take;
  logic                             whole;
  logic        [PIECE_LENGTH_W-1:0] cut_length;
  logic        [        WORD_W-1:0] cut_bits;
  logic                             current_done;

  assign is_bits     = current_valid && (current_kind == KIND_BITS);
  assign head_length = PIECE_LENGTH_W'(head_pending);
  assign run_room    = PIECE_MAX - head_length;

  // The whole rest fits when the run leaves room for the tail
  assign whole       = (run_left <= OUTSTANDING_W'(run_room - PIECE_LENGTH_W'(tail_length)));

  always_comb begin
    if (run_left < OUTSTANDING_W'(run_room)) begin
      run_take = PIECE_LENGTH_W'(run_left);
    end else begin
      run_take = run_room;
    end
  end

  always_comb begin
    cut_bits = {head_pending && head_bit, {(WORD_W - 1) {1'b0}}};
    cut_bits = cut_bits | ((run_bit ? ~({WORD_W{1'b1}} >> run_take) : '0) >> head_length);
    if (whole) begin
      cut_bits = cut_bits | ({tail, {(WORD_W - TAIL_W) {1'b0}}} >> (head_length + run_take));
    end
    cut_length = head_length + run_take + (whole ? PIECE_LENGTH_W'(tail_length) : '0);
  end

  // A bits command ends with its whole piece, a flush then becomes a drain
  always_comb begin
    current_done = 1'b0;
    if (current_valid && piece_load) begin
      current_done = (current_kind != KIND_BITS) || (whole && !flush);
    end
  end

  assign queue_pop = (!current_valid || current_done) && !queue_empty;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      current_valid <= 1'b0;
      current_kind  <= KIND_BITS;
      head_pending  <= 1'b0;
      run_left      <= '0;
      tail_length   <= '0;
      flush         <= 1'b0;
    end else if (queue_pop) begin
      current_valid <= 1'b1;
      current_kind  <= head_command.is_element ? KIND_ELEMENT : KIND_BITS;
      head_pending  <= head_command.head_emit;
      run_left      <= head_command.run_length;
      tail_length   <= head_command.tail_length;
      flush         <= head_command.flush;
    end else if (current_done) begin
      current_valid <= 1'b0;
    end else if (is_bits && piece_load) begin
      head_pending <= 1'b0;
      run_left     <= run_left - OUTSTANDING_W'(run_take);
      if (whole) begin
        current_kind <= KIND_DRAIN;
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

  // ---------------------------------------------------------------------------
  // Piece register
  // ---------------------------------------------------------------------------

  piece_kind_e                      piece_kind;
  logic        [        WORD_W-1:0] piece_bits;
  logic        [PIECE_LENGTH_W-1:0] piece_length;
  element_t                         piece_element;
  logic                             piece_taken;

  assign piece_load = !piece_valid || piece_taken;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      piece_valid  <= 1'b0;
      piece_kind   <= KIND_BITS;
      piece_length <= '0;
    end else if (piece_load) begin
      piece_valid  <= current_valid;
      piece_kind   <= current_kind;
      piece_length <= is_bits ? cut_length : '0;
    end
  end

  // Piece data
  always_ff @(posedge clk) begin
    if (piece_load) begin
      piece_bits    <= cut_bits;
      piece_element <= element;
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulator and chunks
  // ---------------------------------------------------------------------------

  logic [ ACC_W-1:0] acc;
  logic [FILL_W-1:0] fill;
  logic              slot_free;
  logic              full_word;
  logic              emit_word;
  logic              lay_in;
  logic              emit_partial;
  logic              emit_element;
  logic              marker;

  assign slot_free = !out_valid || out_ready;
  assign full_word = (fill >= CHUNK);
  assign emit_word = slot_free && full_word;
  assign marker    = piece_valid && (piece_kind != KIND_BITS);

  // A piece goes in while the lower half is free, so it always fits
  assign lay_in    = piece_valid && (piece_kind == KIND_BITS) && (fill <= CHUNK);

  // A partial chunk leaves from a register that was shifted into place in
  // the cycle before, while the accumulator stood still.
  logic [WORD_W-1:0] partial_value;
  logic              partial_ready;

  assign emit_partial = marker && slot_free && !full_word && (fill != '0) && partial_ready;
  assign emit_element = marker && (piece_kind == KIND_ELEMENT) && slot_free && (fill == '0);

  always_comb begin
    piece_taken = lay_in;
    if (marker) begin
      piece_taken = (fill == '0) && ((piece_kind == KIND_DRAIN) || slot_free);
    end
  end

  logic [ ACC_W-1:0] acc_laid;
  logic [FILL_W-1:0] fill_laid;

  // Bits beyond the fill are zero, which the laying in relies on
  assign acc_laid  = lay_in ? acc | ({piece_bits, {WORD_W{1'b0}}} >> fill) : acc;
  assign fill_laid = lay_in ? fill + FILL_W'(piece_length) : fill;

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
      partial_ready <= !emit_word && !emit_partial && !lay_in;
    end
  end

  // Partial chunk, data only
  always_ff @(posedge clk) begin
    partial_value <= acc[ACC_W-1-:WORD_W] >> (CHUNK - fill);
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------

  element_t emission;

  always_comb begin
    if (emit_word) begin
      emission = make_element(ELEM_BITS, acc[ACC_W-1-:WORD_W], LENGTH_W'(WORD_W));
    end else if (emit_partial) begin
      emission = make_element(ELEM_BITS, partial_value, LENGTH_W'(fill));
    end else begin
      emission = piece_element;
    end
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

  assign busy = current_valid || piece_valid || !queue_empty || out_valid;

endmodule
