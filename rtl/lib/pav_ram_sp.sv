// -----------------------------------------------------------------------------
// pav_ram_sp.sv
// Single-port RAM wrapper with macro mapping
// -----------------------------------------------------------------------------

// Arrays over MACRO_MIN_BITS map to single-port SRAM macros tiled by width
// and depth. Smaller arrays are flip-flops. Read data follows one cycle after
// a selected read and holds until the next one.
module pav_ram_sp #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              sel,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic [ WIDTH-1:0] wmask,
    output logic [ WIDTH-1:0] rdata
);

  localparam int MACRO_MIN_BITS = 4096;

  // Macro tile shape
  localparam int TILE_W = (WIDTH <= 16 && DEPTH > 2048) ? 16 : (WIDTH <= 32) ? 32 : 64;
  localparam int TILE_D = (TILE_W == 16) ? 4096 :
                          (DEPTH <= 256) ? 256 :
                          (DEPTH <= 512) ? 512 :
                          (DEPTH <= 1024 || TILE_W == 32) ? 1024 : 2048;
  localparam int COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam int ROWS = (DEPTH + TILE_D - 1) / TILE_D;
  localparam int TILE_ADDR_W = $clog2(TILE_D);
  localparam int ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (WIDTH * DEPTH > MACRO_MIN_BITS) begin : g_macro
    logic [COLS*TILE_W-1:0] wdata_wide;
    logic [COLS*TILE_W-1:0] wmask_wide;
    logic [COLS*TILE_W-1:0] rdata_row [2**ROW_SEL_W];
    logic [ROW_SEL_W-1:0] row_sel;
    logic [ROW_SEL_W-1:0] row_sel_q;
    // Bits above the row select are zero by construction
    // verilator lint_off UNUSEDSIGNAL
    logic [ADDR_W+TILE_ADDR_W-1:0] addr_wide;
    // verilator lint_on UNUSEDSIGNAL

    assign addr_wide  = (ADDR_W + TILE_ADDR_W)'(addr);

    assign wdata_wide = {{(COLS * TILE_W - WIDTH) {1'b0}}, wdata};
    assign wmask_wide = {{(COLS * TILE_W - WIDTH) {1'b0}}, wmask};

    if (ROWS > 1) begin : g_rows
      assign row_sel = ROW_SEL_W'(addr_wide >> TILE_ADDR_W);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        pav_ram_sp_macro #(
            .WIDTH(TILE_W),
            .DEPTH(TILE_D)
        ) u_macro (
            .clk  (clk),
            .sel  (sel && (row_sel == unsigned'(ROW_SEL_W'(row)))),
            .write(write),
            .addr (addr_wide[TILE_ADDR_W-1:0]),
            .wdata(wdata_wide[col*TILE_W+:TILE_W]),
            .wmask(wmask_wide[col*TILE_W+:TILE_W]),
            .rdata(rdata_row[row][col*TILE_W+:TILE_W])
        );
      end
    end

    // Rows past the last tile read as zero
    for (genvar row = ROWS; row < 2 ** ROW_SEL_W; row++) begin : g_unused_row
      assign rdata_row[row] = '0;
    end

    // Row of the last read
    always_ff @(posedge clk) begin
      if (sel && !write) begin
        row_sel_q <= row_sel;
      end
    end

    assign rdata = rdata_row[row_sel_q][WIDTH-1:0];
  end else begin : g_flops
    logic [WIDTH-1:0] storage    [DEPTH];
    logic [WIDTH-1:0] stored;
    logic             addr_valid;

    // Addresses past the depth read as zero, as rows past the last tile do,
    // and writes there are dropped
    assign addr_valid = (ADDR_W + 1)'(addr) < unsigned'((ADDR_W + 1)'(DEPTH));
    assign stored     = addr_valid ? storage[addr] : '0;

    always_ff @(posedge clk) begin
      if (sel && write && addr_valid) begin
        storage[addr] <= (stored & ~wmask) | (wdata & wmask);
      end
    end

    always_ff @(posedge clk) begin
      if (sel && !write) begin
        rdata <= stored;
      end
    end
  end

endmodule
