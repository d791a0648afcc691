// -----------------------------------------------------------------------------
// pav_fifo_prop.sv
// Proof properties of the generic FIFO
// -----------------------------------------------------------------------------

module pav_fifo_prop #(
    parameter  int WIDTH   = 4,
    parameter  int DEPTH   = 4,
    localparam int INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               push,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop,
    input logic [  WIDTH-1:0] pop_data,
    input logic               empty,
    input logic               full,
    input logic [COUNT_W-1:0] count,
    input logic [INDEX_W-1:0] write_index,
    input logic [INDEX_W-1:0] read_index,
    input logic [  WIDTH-1:0] storage    [DEPTH]
);

  logic               pushed;
  logic               popped;
  logic               started = 1'b0;
  logic [COUNT_W-1:0] past_count;
  logic               past_pushed;
  logic               past_popped;
  logic               past_restart;

  assign pushed = push && !full;
  assign popped = pop && !empty;

  // Reset in the first cycle
  reset_first_m :
  assume property (@(posedge clk) started || !rst_n);

  always_ff @(posedge clk) begin
    started      <= 1'b1;
    past_count   <= count;
    past_pushed  <= pushed;
    past_popped  <= popped;
    past_restart <= !rst_n || clear;
  end

  // ---------------------------------------------------------------------------
  // Watched entry
  // ---------------------------------------------------------------------------

  // One accepted push, chosen by the solver, is followed to its pop. ahead
  // counts the entries still in front of it.
  (* anyseq *) logic watch;

  logic               armed = 1'b0;
  logic               delivered = 1'b0;
  logic [  WIDTH-1:0] watched_data;
  logic [COUNT_W-1:0] ahead;
  logic               watched_pop;

  assign watched_pop = armed && !delivered && popped && (ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      armed     <= 1'b0;
      delivered <= 1'b0;
      ahead     <= '0;
    end else if (!armed && pushed && watch) begin
      armed        <= 1'b1;
      watched_data <= push_data;
      ahead        <= count - COUNT_W'(popped);
    end else if (armed && popped) begin
      if (ahead == '0) begin
        delivered <= 1'b1;
      end else begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  // Slot of the watched entry in the storage
  logic [COUNT_W:0] slot_sum;
  logic [INDEX_W-1:0] slot;

  assign slot_sum = (COUNT_W + 1)'(read_index) + (COUNT_W + 1)'(ahead);
  assign slot     = (slot_sum >= (COUNT_W + 1)'(DEPTH)) ? INDEX_W'(slot_sum - (COUNT_W + 1)'(DEPTH))
                                                        : INDEX_W'(slot_sum);

  // ---------------------------------------------------------------------------
  // Level
  // ---------------------------------------------------------------------------

  level_bound_a :
  assert property (@(posedge clk) !started || count <= COUNT_W'(DEPTH));

  flags_a :
  assert property (@(posedge clk) !started || (empty == (count == '0) && full == (count == COUNT_W'(DEPTH))));

  level_step_a :
  assert property (@(posedge clk) !started || past_restart ||
      count == past_count + COUNT_W'(past_pushed) - COUNT_W'(past_popped));

  restart_empty_a :
  assert property (@(posedge clk) !started || !past_restart || count == '0);

  // ---------------------------------------------------------------------------
  // Order, nothing lost or duplicated
  // ---------------------------------------------------------------------------

  // The watched entry leaves exactly after the entries pushed before it, and
  // with the data it was pushed with
  watched_in_order_a :
  assert property (@(posedge clk) !watched_pop || pop_data == watched_data);

  watched_held_a :
  assert property (@(posedge clk) !armed || delivered || ahead < count);

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------

  pointers_a :
  assert property (@(posedge clk) !started ||
      (COUNT_W + 1)'(write_index) == ((COUNT_W + 1)'(read_index) + (COUNT_W + 1)'(count)) ||
      (COUNT_W + 1)'(write_index) + (COUNT_W + 1)'(DEPTH) ==
      (COUNT_W + 1)'(read_index) + (COUNT_W + 1)'(count));

  index_range_a :
  assert property (@(posedge clk) !started ||
      (write_index < INDEX_W'(DEPTH - 1) || write_index == INDEX_W'(DEPTH - 1)) &&
      (read_index < INDEX_W'(DEPTH - 1) || read_index == INDEX_W'(DEPTH - 1)));

  watched_stored_a :
  assert property (@(posedge clk) !armed || delivered || storage[slot] == watched_data);

endmodule

bind pav_fifo pav_fifo_prop #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_prop (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .push       (push),
    .push_data  (push_data),
    .pop        (pop),
    .pop_data   (pop_data),
    .empty      (empty),
    .full       (full),
    .count      (count),
    .write_index(write_index),
    .read_index (read_index),
    .storage    (storage)
);
