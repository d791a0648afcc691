// -----------------------------------------------------------------------------
// pav_tq_modes.sv
// Final intra 4x4 modes, their line buffer and syntax
// -----------------------------------------------------------------------------

module pav_tq_modes #(
    parameter int MAX_WIDTH = 1920
) (
    input logic clk,
    input logic line_clk,
    input logic rst_n,

    // Readers of the row above in other units
    pav_mode_rd_if.buffer top_modes,

    // Macroblock
    input logic                                mb_start,
    input logic [    pav_pkg::MB_X_W-1:0]      mb_x,
    input logic                                avail_top,
    input logic                                avail_left,
    input logic [pav_pkg::BLOCKS_4X4-1:0][3:0] modes,

    // Syntax in coding order and its length
    output logic [pav_pkg::BLOCKS_4X4-1:0]      prev_flags,
    output logic [pav_pkg::BLOCKS_4X4-1:0][2:0] rem_modes,
    output logic [                    6:0]      mode_bits,

    // Final type at commit, and an I_PCM verdict on the committed macroblock
    input logic mb_end,
    input logic mb_intra4,
    input logic pcm_verdict
);

  localparam int BLOCKS = pav_pkg::BLOCKS_4X4;
  localparam int DEPTH = (MAX_WIDTH + 15) / 16;
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int ENTRY_W = 16;
  localparam logic [3:0] MODE_DC = 4'd2;
  localparam logic [ENTRY_W-1:0] ENTRY_DC = {4{MODE_DC}};

  // ---------------------------------------------------------------------------
  // Line buffer, writes first, then the transform, then other readers
  // ---------------------------------------------------------------------------
  logic [        ENTRY_W-1:0] bottom_modes;
  logic                       own_write;
  logic [        ENTRY_W-1:0] write_modes;
  logic                       own_req;
  logic                       own_read_q;
  logic                       reader_read_q;
  logic                       ram_sel;
  logic [         ADDR_W-1:0] ram_addr;
  logic [        ENTRY_W-1:0] ram_rdata;
  logic [        ENTRY_W-1:0] above;

  // Column bits above the buffer depth are unused in narrow builds
  /* verilator lint_off UNUSEDSIGNAL */
  logic [pav_pkg::MB_X_W-1:0] reader_mb_x;
  logic [pav_pkg::MB_X_W-1:0] own_mb_x;
  /* verilator lint_on UNUSEDSIGNAL */

  assign reader_mb_x = top_modes.req_mb_x;
  assign own_mb_x    = mb_x;
  assign own_req     = mb_start && avail_top;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      bottom_modes[4*k+:4] = mb_intra4 ? modes[12+k] : MODE_DC;
    end
  end

  // An I_PCM verdict rewrites the entry of the macroblock in place, which is
  // still the current one, with the modes of a non-I_NxN neighbour
  assign own_write           = mb_end || pcm_verdict;
  assign write_modes         = pcm_verdict ? ENTRY_DC : bottom_modes;
  assign top_modes.req_ready = !own_write && !own_req;
  assign ram_sel             = own_write || own_req || top_modes.req_valid;

  always_comb begin
    if (own_write || own_req) ram_addr = ADDR_W'(own_mb_x);
    else ram_addr = ADDR_W'(reader_mb_x);
  end

  pav_ram_sp #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (line_clk),
      .sel  (ram_sel),
      .write(own_write),
      .addr (ram_addr),
      .wdata(write_modes),
      .wmask('1),
      .rdata(ram_rdata)
  );

  always_ff @(posedge line_clk) begin
    if (!rst_n) begin
      own_read_q    <= 1'b0;
      reader_read_q <= 1'b0;
    end else begin
      own_read_q    <= own_req && !own_write;
      reader_read_q <= top_modes.req_valid && top_modes.req_ready;
    end
  end

  always_ff @(posedge line_clk) begin
    if (own_read_q) above <= ram_rdata;
  end

  assign top_modes.resp_valid = reader_read_q;

  always_comb begin
    for (int k = 0; k < 4; k++) top_modes.resp_modes[k] = ram_rdata[4*k+:4];
  end

  // ---------------------------------------------------------------------------
  // Right column of the macroblock to the left
  // ---------------------------------------------------------------------------
  logic [3:0][3:0] left_modes;

  always_ff @(posedge clk) begin
    if (mb_end) begin
      for (int k = 0; k < 4; k++) left_modes[k] <= mb_intra4 ? modes[4*k+3] : MODE_DC;
    end else if (pcm_verdict) begin
      for (int k = 0; k < 4; k++) left_modes[k] <= MODE_DC;
    end
  end

  // ---------------------------------------------------------------------------
  // predIntra4x4PredMode and the coded syntax, clause 8.3.1.1
  // ---------------------------------------------------------------------------
  always_comb begin
    logic [6:0] total;
    total = 7'(BLOCKS);
    for (int index = 0; index < BLOCKS; index++) begin
      int         x;
      int         y;
      logic [3:0] mode;
      logic [3:0] mode_a;
      logic [3:0] mode_b;
      logic [3:0] predicted;
      x = 2 * int'(index[2]) + int'(index[0]);
      y = 2 * int'(index[3]) + int'(index[1]);
      mode = modes[4*y+x];
      mode_a = (x > 0) ? modes[4*y+x-1] : left_modes[y];
      mode_b = (y > 0) ? modes[4*(y-1)+x] : above[4*x+:4];
      if (((x == 0) && !avail_left) || ((y == 0) && !avail_top)) predicted = MODE_DC;
      else predicted = (mode_a < mode_b) ? mode_a : mode_b;
      prev_flags[index] = (mode == predicted);
      rem_modes[index]  = (mode < predicted) ? mode[2:0] : 3'(mode - 4'd1);
      if (mode != predicted) total = total + 7'd3;
    end
    mode_bits = total;
  end

endmodule
