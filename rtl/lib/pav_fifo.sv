// -----------------------------------------------------------------------------
// pav_fifo.sv
// Synchronous flip-flop FIFO
// -----------------------------------------------------------------------------

module pav_fifo #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic [  WIDTH-1:0] pop_data,
    output logic               empty,
    output logic               full,
    output logic [COUNT_W-1:0] count
);

  logic [WIDTH-1:0] storage[DEPTH];
  logic [INDEX_W-1:0] write_index;
  logic [INDEX_W-1:0] read_index;

  function automatic logic [INDEX_W-1:0] next_index(input logic [INDEX_W-1:0] index);
    if (index == unsigned'(INDEX_W'(DEPTH - 1))) return '0;
    return index + 1'b1;
  endfunction

  assign empty    = (count == '0);
  assign full     = (count == unsigned'(COUNT_W'(DEPTH)));

  // A depth that is not a power of two leaves index values without an entry,
  // and these read zero
  assign pop_data = (COUNT_W'(read_index) < unsigned'(COUNT_W'(DEPTH))) ? storage[read_index] : '0;

  // Pointers and level
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_index <= '0;
      read_index  <= '0;
      count       <= '0;
    end else begin
      if (push && !full) begin
        write_index <= next_index(write_index);
      end
      if (pop && !empty) begin
        read_index <= next_index(read_index);
      end
      count <= count + COUNT_W'(push && !full) - COUNT_W'(pop && !empty);
    end
  end

  // Storage, data only
  always_ff @(posedge clk) begin
    if (push && !full) begin
      storage[write_index] <= push_data;
    end
  end

endmodule
