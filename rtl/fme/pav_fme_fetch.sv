// -----------------------------------------------------------------------------
// pav_fme_fetch.sv
// Source rows, partition windows and residue rows
// -----------------------------------------------------------------------------

module pav_fme_fetch
  import pav_pkg::*;
  import pav_fme_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  clear,
    input  logic                                  run,
    input  logic        [        MB_X_W-1:0]      mb_x,
    input  logic        [        MB_Y_W-1:0]      mb_y,
    input  logic        [    SRC_SLOT_W-1:0]      source_slot,
    input  mv_t         [    PARTITIONS-1:0]      vectors,
    // Window port
    output logic                                  win_req_valid,
    input  logic                                  win_req_ready,
    output logic signed [   WIN_COORD_W-1:0]      win_req_x,
    output logic signed [   WIN_COORD_W-1:0]      win_req_y,
    input  logic                                  win_resp_valid,
    input  logic        [    WIN_READ_W-1:0]      win_resp_data,
    // Source port
    output logic                                  src_req_valid,
    input  logic                                  src_req_ready,
    output logic        [    SRC_SLOT_W-1:0]      src_req_slot,
    output logic        [MB_ROW_INDEX_W-1:0]      src_req_row,
    input  logic                                  src_resp_valid,
    input  logic        [         ROW_W-1:0]      src_resp_data,
    // Residue rows of the nine integer positions
    output logic                                  row_valid,
    output logic        [  PART_INDEX_W-1:0]      row_part,
    output logic        [               1:0]      row_index,
    output logic                                  row_first,
    output logic                                  row_last,
    output residue_t    [     POSITIONS-1:0][3:0] row_residues,
    output logic        [ SOURCE_ROWS_W-1:0]      source_rows,
    output logic                                  finished,
    output logic                                  active
);

  localparam int COORD_W = WIN_COORD_W;
  localparam int BANK_ROWS_W = BUFFER_ROW_W;
  localparam logic [SOURCE_ROWS_W-1:0] SOURCE_ALL = SOURCE_ROWS_W'($unsigned(MB_SIZE));

  // ---------------------------------------------------------------------------
  // Source rows, read once per macroblock
  // ---------------------------------------------------------------------------

  logic [SOURCE_ROWS_W-1:0] source_requested;
  logic source_load;
  logic [MB_SIZE-1:0][7:0] source[MB_SIZE];

  assign source_load = run && (source_requested != SOURCE_ALL) && (!src_req_valid || src_req_ready);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      src_req_valid    <= 1'b0;
      source_requested <= '0;
      source_rows      <= '0;
    end else begin
      if (source_load) begin
        src_req_valid    <= 1'b1;
        source_requested <= source_requested + 1'b1;
      end else if (src_req_ready) begin
        src_req_valid <= 1'b0;
      end
      if (src_resp_valid) begin
        source_rows <= source_rows + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (source_load) begin
      src_req_slot <= source_slot;
      src_req_row  <= source_requested;
    end
  end

  always_ff @(posedge clk) begin
    if (src_resp_valid) begin
      source[source_rows[SOURCE_ROWS_W-2:0]] <= src_resp_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Window requests, one partition ahead of the residues
  // ---------------------------------------------------------------------------

  logic [PART_INDEX_W-1:0] request_part;
  logic [BUFFER_ROW_W-1:0] request_row;
  logic request_finished;
  logic request_load;
  logic request_ahead;
  logic signed [COORD_W-1:0] request_x;
  logic signed [COORD_W-1:0] request_y;
  mv_t request_vector;
  logic [PART_INDEX_W-1:0] issue_part;

  // A bank is refilled only after the residues of its last partition are out
  assign request_ahead = (request_part == issue_part) || (request_part == issue_part + 1'b1);
  assign request_load = run && !request_finished && request_ahead &&
      (!win_req_valid || win_req_ready);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      request_part     <= PART_FIRST;
      request_row      <= '0;
      request_finished <= 1'b0;
    end else if (request_load) begin
      if (request_row == part_window_last(request_part)) begin
        request_row      <= '0;
        request_part     <= request_part + 1'b1;
        request_finished <= (request_part == PART_LAST);
      end else begin
        request_row <= request_row + 1'b1;
      end
    end
  end

  // Integer vectors, so the sample offset is the vector over four
  assign request_vector = part_vector(vectors, request_part);
  assign request_x = $signed(
      COORD_W'({mb_x, 4'b0000}) + COORD_W'({part_right(
          request_part
      ), 3'b000}) + $unsigned(
          COORD_W'(request_vector.x >>> 2)
      ) - 1'b1
  );
  assign request_y = $signed(
      COORD_W'({mb_y, 4'b0000}) + COORD_W'({part_lower(
          request_part
      ), 3'b000}) + COORD_W'(request_row) + $unsigned(
          COORD_W'(request_vector.y >>> 2)
      ) - 1'b1
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      win_req_valid <= 1'b0;
    end else if (request_load) begin
      win_req_valid <= 1'b1;
    end else if (win_req_ready) begin
      win_req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (request_load) begin
      win_req_x <= request_x;
      win_req_y <= request_y;
    end
  end

  // ---------------------------------------------------------------------------
  // Window banks, alternating by partition
  // ---------------------------------------------------------------------------

  logic [PART_INDEX_W-1:0] fill_part;
  logic [BUFFER_ROW_W-1:0] fill_row;
  logic [1:0][BANK_ROWS_W-1:0] filled;
  logic [BUFFER_SAMPLES-1:0][7:0] bank_even[BUFFER_ROWS];
  logic [BUFFER_SAMPLES-1:0][7:0] bank_odd[BUFFER_ROWS];
  logic release_bank;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fill_part <= PART_FIRST;
      fill_row  <= '0;
    end else if (win_resp_valid) begin
      if (fill_row == part_window_last(fill_part)) begin
        fill_row  <= '0;
        fill_part <= fill_part + 1'b1;
      end else begin
        fill_row <= fill_row + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      filled <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (release_bank && (issue_part[0] == unsigned'(1'(bank)))) begin
          filled[bank] <= '0;
        end else if (win_resp_valid && (fill_part[0] == unsigned'(1'(bank)))) begin
          filled[bank] <= filled[bank] + 1'b1;
        end
      end
    end
  end

  // Two arrays, each small enough to stay in flip-flops
  always_ff @(posedge clk) begin
    if (win_resp_valid && !fill_part[0]) begin
      bank_even[fill_row] <= win_resp_data[BUFFER_SAMPLES*8-1:0];
    end
    if (win_resp_valid && fill_part[0]) begin
      bank_odd[fill_row] <= win_resp_data[BUFFER_SAMPLES*8-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Residue rows, four rows per block, blocks in raster order
  // ---------------------------------------------------------------------------

  logic [BLOCK_INDEX_W-1:0] block_x;
  logic [BLOCK_INDEX_W-1:0] block_y;
  logic [1:0] block_row;
  logic issue_finished;
  logic issue;
  logic block_end;
  logic part_end;
  logic [BUFFER_ROW_W-1:0] top_row;
  logic [SOURCE_ROWS_W-1:0] source_row;
  logic [3:0] source_column;
  logic [BUFFER_ROW_W-1:0] rows_needed;

  // Rows top_row to top_row + 2 of the bank hold the positions -1, 0 and +1
  assign top_row = BUFFER_ROW_W'({block_y, block_row});
  assign rows_needed = top_row + unsigned'(BUFFER_ROW_W'(3));
  assign source_row = SOURCE_ROWS_W'({part_lower(issue_part), 3'b000}) + SOURCE_ROWS_W'(top_row);
  assign source_column = {part_right(issue_part), 3'b000} + {block_x, 2'b00};

  assign issue = run && !issue_finished && (filled[issue_part[0]] >= rows_needed) &&
      (source_rows > source_row);
  assign block_end = (block_row == 2'd3);
  assign part_end = block_end && (block_x == part_last_column(
      issue_part
  )) && (block_y == part_last_block_row(
      issue_part
  ));
  assign release_bank = issue && part_end;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      issue_part     <= PART_FIRST;
      block_x        <= '0;
      block_y        <= '0;
      block_row      <= '0;
      issue_finished <= 1'b0;
    end else if (issue) begin
      block_row <= block_row + 1'b1;
      if (part_end) begin
        block_x        <= '0;
        block_y        <= '0;
        issue_part     <= issue_part + 1'b1;
        issue_finished <= (issue_part == PART_LAST);
      end else if (block_end && (block_x == part_last_column(issue_part))) begin
        block_x <= '0;
        block_y <= block_y + 1'b1;
      end else if (block_end) begin
        block_x <= block_x + 1'b1;
      end
    end
  end

  assign finished = issue_finished;

  // A fetch that waits on the window port changes nothing
  assign active = source_load || (src_req_valid && src_req_ready) || src_resp_valid ||
      request_load || (win_req_valid && win_req_ready) || win_resp_valid || issue || row_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      row_valid <= 1'b0;
    end else begin
      row_valid <= issue;
    end
  end

  // Three bank rows, then the six columns of the block and its neighbours
  logic [SIDE-1:0][BUFFER_SAMPLES-1:0][7:0] bank_rows;
  logic [SIDE-1:0][5:0][7:0] window_samples;
  logic [MB_SIZE-1:0][7:0] source_line;
  logic [3:0][7:0] source_samples;

  always_comb begin
    for (int vertical = 0; vertical < SIDE; vertical++) begin
      bank_rows[vertical] = issue_part[0] ? bank_odd[top_row+unsigned'(BUFFER_ROW_W'(vertical))] :
          bank_even[top_row+unsigned'(BUFFER_ROW_W'(vertical))];
      for (int column = 0; column < 6; column++) begin
        window_samples[vertical][column] =
            bank_rows[vertical][5'({block_x, 2'b00})+unsigned'(5'(column))];
      end
    end
    source_line = source[source_row[3:0]];
    for (int column = 0; column < 4; column++) begin
      source_samples[column] = source_line[source_column+unsigned'(4'(column))];
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      row_part  <= issue_part;
      row_index <= block_row;
      row_first <= (block_x == '0) && (block_y == '0);
      row_last  <= part_end;
      for (int vertical = 0; vertical < SIDE; vertical++) begin
        for (int horizontal = 0; horizontal < SIDE; horizontal++) begin
          for (int column = 0; column < 4; column++) begin
            row_residues[SIDE*vertical+horizontal][column] <= $signed({1'b0, source_samples[column]}
                ) - $signed({1'b0, window_samples[vertical][horizontal+column]});
          end
        end
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // The window port returns more samples than a partition row needs
  logic unused;
  assign unused = ^win_resp_data[WIN_READ_W-1:BUFFER_SAMPLES*8];
  // verilator lint_on UNUSEDSIGNAL

endmodule
