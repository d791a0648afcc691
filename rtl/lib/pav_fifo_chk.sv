// -----------------------------------------------------------------------------
// pav_fifo_chk.sv
// Assertions for the generic FIFO
// -----------------------------------------------------------------------------

module pav_fifo_chk #(
    parameter  int WIDTH   = 8,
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

  logic pushed;
  logic popped;

  assign pushed = push && !full;
  assign popped = pop && !empty;

  // ---------------------------------------------------------------------------
  // Level
  // ---------------------------------------------------------------------------

  // Constant where DEPTH + 1 is a power of two
  // verilator lint_off CMPCONST
  level_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(unsigned'(DEPTH)));
  // verilator lint_on CMPCONST

  flags_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      empty == (count == '0) && full == (count == COUNT_W'(unsigned'(DEPTH))));

  level_step_a :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !clear |=>
      count == $past(count) + COUNT_W'($past(pushed)) - COUNT_W'($past(popped)));

  restart_empty_a :
  assert property (@(posedge clk) !rst_n || clear |=> count == '0);

  // ---------------------------------------------------------------------------
  // Order, nothing lost or duplicated
  // ---------------------------------------------------------------------------

  // Reference queue of the accepted entries. Its size and head are copied
  // into registers, because assertions must read sampled values and the
  // queue changes in the active region.
  logic [WIDTH-1:0] expected      [$];
  logic [WIDTH-1:0] expected_head;
  logic [WIDTH-1:0] expected_image[DEPTH];
  int               expected_size;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      expected.delete();
    end else begin
      if (popped && expected.size() != 0) begin
        void'(expected.pop_front());
      end
      if (pushed) begin
        expected.push_back(push_data);
      end
    end
    expected_size <= expected.size();
    expected_head <= (expected.size() != 0) ? expected[0] : '0;
    for (int position = 0; position < DEPTH; position++) begin
      expected_image[position] <= (position < expected.size()) ? expected[position] : '0;
    end
  end

  level_matches_a :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !clear |=>
      int'(count) == expected_size);

  in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !clear && popped |->
      expected_size != 0 && pop_data == expected_head);

  // ---------------------------------------------------------------------------
  // Pointers and storage
  // ---------------------------------------------------------------------------

  index_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(write_index) < DEPTH && int'(read_index) < DEPTH);

  pointers_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(write_index) == int'(read_index) + int'(count) ||
      int'(write_index) + DEPTH == int'(read_index) + int'(count));

  // Every waiting entry sits in its slot, counted from the read index
  logic stored_match;

  always_comb begin
    stored_match = 1'b1;
    for (int position = 0; position < DEPTH; position++) begin
      int slot;
      slot = int'(read_index) + position;
      if (slot >= DEPTH) slot = slot - DEPTH;
      if (position < expected_size && slot < DEPTH && storage[slot] != expected_image[position]) begin
        stored_match = 1'b0;
      end
    end
  end

  stored_a :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !clear |=> stored_match);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------

  c_push_when_full :
  cover property (@(posedge clk) rst_n && !clear && push && full);

  c_push_pop_when_full :
  cover property (@(posedge clk) rst_n && !clear && push && pop && full);

  c_clear_when_filled :
  cover property (@(posedge clk) rst_n && clear && !empty);

endmodule

bind pav_fifo pav_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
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
