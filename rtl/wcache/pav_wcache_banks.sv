// -----------------------------------------------------------------------------
// pav_wcache_banks.sv
// Window ring banks and their read arbitration
// -----------------------------------------------------------------------------

module pav_wcache_banks
  import pav_wcache_pkg::*;
#(
    parameter  int SEARCH_RANGE_X = 64,
    localparam int SLOTS          = (SEARCH_RANGE_X == 64) ? 20 : 16,
    localparam int LOCAL_SLOTS    = SLOTS / BANKS,
    localparam int LUMA_DEPTH     = LOCAL_SLOTS * LUMA_ROWS,
    localparam int CHROMA_DEPTH   = LOCAL_SLOTS * CHROMA_ROWS,
    localparam int DEC_DEPTH      = LOCAL_SLOTS * DEC_ROWS,
    localparam int LUMA_ADDR_W    = $clog2(LUMA_DEPTH),
    localparam int CHROMA_ADDR_W  = $clog2(CHROMA_DEPTH),
    localparam int DEC_ADDR_W     = $clog2(DEC_DEPTH),
    localparam int PORTS          = 3
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    // Fill writes
    input  logic                                                      luma_write,
    input  logic [       BANK_W-1:0]                                  luma_bank,
    input  logic [        BANKS-1:0]                                  luma_banks,
    input  logic [  LUMA_ADDR_W-1:0]                                  luma_addr,
    input  logic [       SLOT_W-1:0]                                  luma_data,
    input  logic [       SLOT_W-1:0]                                  luma_mask,
    input  logic                                                      chroma_write,
    input  logic [       BANK_W-1:0]                                  chroma_bank,
    input  logic [        BANKS-1:0]                                  chroma_banks,
    input  logic [CHROMA_ADDR_W-1:0]                                  chroma_addr,
    input  logic [       SLOT_W-1:0]                                  chroma_data,
    input  logic [       SLOT_W-1:0]                                  chroma_mask,
    input  logic                                                      dec_write,
    input  logic [       BANK_W-1:0]                                  dec_bank,
    input  logic [   DEC_ADDR_W-1:0]                                  dec_addr,
    input  logic [   DEC_SLOT_W-1:0]                                  dec_data,
    // Window ports: MC, FME, IME
    input  logic [        PORTS-1:0]                                  port_request,
    input  logic [        PORTS-1:0]                                  port_chroma,
    input  logic [        PORTS-1:0][     BANKS-1:0]                  port_need,
    input  logic [        PORTS-1:0][     BANKS-1:0][LUMA_ADDR_W-1:0] port_addr,
    output logic [        PORTS-1:0]                                  port_grant,
    output logic [        PORTS-1:0][     BANKS-1:0][     SLOT_W-1:0] port_rdata,
    // Decimated window port
    input  logic                                                      dec_request,
    input  logic [        BANKS-1:0]                                  dec_need,
    input  logic [        BANKS-1:0][DEC_ADDR_W-1:0]                  dec_read_addr,
    output logic                                                      dec_grant,
    output logic [        BANKS-1:0][DEC_SLOT_W-1:0]                  dec_rdata
);

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------

  logic [BANKS-1:0] luma_fill;
  logic [BANKS-1:0] chroma_fill;
  logic [BANKS-1:0] dec_fill;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_fill
    assign luma_fill[bank]   = luma_write && (luma_bank == BANK_W'($unsigned(bank)));
    assign chroma_fill[bank] = chroma_write && (chroma_bank == BANK_W'($unsigned(bank)));
    assign dec_fill[bank]    = dec_write && (dec_bank == BANK_W'($unsigned(bank)));
  end

  // The integer search is granted first. Motion compensation and the
  // fractional search take turns after it, and the one granted in first place
  // goes second the next time. Each of the two is checked in both places at
  // once and the turn register picks the result, so the turn stays off the
  // grant chain. A port is granted only when every bank it needs is free, and
  // the fill banks come one-hot from registers.
  localparam int MC = 0;
  localparam int FME = 1;
  localparam int IME = 2;

  logic             fme_first;
  logic [BANKS-1:0] ime_luma_taken;
  logic [BANKS-1:0] ime_chroma_taken;
  logic [BANKS-1:0] mc_luma_taken;
  logic [BANKS-1:0] mc_chroma_taken;
  logic [BANKS-1:0] fme_luma_taken;
  logic [BANKS-1:0] fme_chroma_taken;
  logic             ime_grant;
  logic             mc_grant_second;
  logic             mc_grant_third;
  logic             fme_grant_second;
  logic             fme_grant_third;

  function automatic logic grant_of(input logic request, input logic chroma,
                                     input logic [BANKS-1:0] need,
                                     input logic [BANKS-1:0] luma_busy,
                                     input logic [BANKS-1:0] chroma_busy);
    logic [BANKS-1:0] busy;
    busy = chroma ? chroma_busy : luma_busy;
    return request && ((need & busy) == '0);
  endfunction

  // Integer search
  assign ime_grant = grant_of(
      port_request[IME], port_chroma[IME], port_need[IME], luma_banks, chroma_banks
  );
  assign ime_luma_taken = luma_banks | ((ime_grant && !port_chroma[IME]) ? port_need[IME] : '0);
  assign ime_chroma_taken = chroma_banks | ((ime_grant && port_chroma[IME]) ? port_need[IME] : '0);

  // Second place
  assign mc_grant_second = grant_of(
      port_request[MC], port_chroma[MC], port_need[MC], ime_luma_taken, ime_chroma_taken
  );
  assign fme_grant_second = grant_of(
      port_request[FME], port_chroma[FME], port_need[FME], ime_luma_taken, ime_chroma_taken
  );

  // Third place, behind the other one in second place
  assign mc_luma_taken = ime_luma_taken |
      ((mc_grant_second && !port_chroma[MC]) ? port_need[MC] : '0);
  assign mc_chroma_taken = ime_chroma_taken |
      ((mc_grant_second && port_chroma[MC]) ? port_need[MC] : '0);
  assign fme_luma_taken = ime_luma_taken |
      ((fme_grant_second && !port_chroma[FME]) ? port_need[FME] : '0);
  assign fme_chroma_taken = ime_chroma_taken |
      ((fme_grant_second && port_chroma[FME]) ? port_need[FME] : '0);
  assign fme_grant_third = grant_of(
      port_request[FME], port_chroma[FME], port_need[FME], mc_luma_taken, mc_chroma_taken
  );
  assign mc_grant_third = grant_of(
      port_request[MC], port_chroma[MC], port_need[MC], fme_luma_taken, fme_chroma_taken
  );

  assign port_grant[IME] = ime_grant;
  assign port_grant[MC]  = fme_first ? mc_grant_third : mc_grant_second;
  assign port_grant[FME] = fme_first ? fme_grant_second : fme_grant_third;

  // Turn
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fme_first <= 1'b0;
    end else if (fme_first && fme_grant_second) begin
      fme_first <= 1'b0;
    end else if (!fme_first && mc_grant_second) begin
      fme_first <= 1'b1;
    end
  end

  assign dec_grant = dec_request && ((dec_need & dec_fill) == '0);

  // ---------------------------------------------------------------------------
  // Bank memories
  // ---------------------------------------------------------------------------

  logic [BANKS-1:0][    SLOT_W-1:0] luma_rdata;
  logic [BANKS-1:0][    SLOT_W-1:0] chroma_rdata;
  logic [BANKS-1:0][DEC_SLOT_W-1:0] dec_bank_rdata;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic                     luma_read;
    logic [  LUMA_ADDR_W-1:0] luma_read_addr;
    logic                     chroma_read;
    logic [CHROMA_ADDR_W-1:0] chroma_read_addr;

    // Granted reader of this bank, at most one per plane
    always_comb begin
      luma_read        = 1'b0;
      luma_read_addr   = '0;
      chroma_read      = 1'b0;
      chroma_read_addr = '0;
      for (int port = PORTS - 1; port >= 0; port--) begin
        if (port_grant[port] && port_need[port][bank]) begin
          if (port_chroma[port]) begin
            chroma_read      = 1'b1;
            chroma_read_addr = CHROMA_ADDR_W'(port_addr[port][bank]);
          end else begin
            luma_read      = 1'b1;
            luma_read_addr = port_addr[port][bank];
          end
        end
      end
    end

    pav_ram_sp #(
        .WIDTH(SLOT_W),
        .DEPTH(LUMA_DEPTH)
    ) u_luma (
        .clk  (clk),
        .sel  (luma_fill[bank] || luma_read),
        .write(luma_fill[bank]),
        .addr (luma_fill[bank] ? luma_addr : luma_read_addr),
        .wdata(luma_data),
        .wmask(luma_mask),
        .rdata(luma_rdata[bank])
    );

    pav_ram_sp #(
        .WIDTH(SLOT_W),
        .DEPTH(CHROMA_DEPTH)
    ) u_chroma (
        .clk  (clk),
        .sel  (chroma_fill[bank] || chroma_read),
        .write(chroma_fill[bank]),
        .addr (chroma_fill[bank] ? chroma_addr : chroma_read_addr),
        .wdata(chroma_data),
        .wmask(chroma_mask),
        .rdata(chroma_rdata[bank])
    );

    pav_ram_sp #(
        .WIDTH(DEC_SLOT_W),
        .DEPTH(DEC_DEPTH)
    ) u_dec (
        .clk  (clk),
        .sel  (dec_fill[bank] || (dec_grant && dec_need[bank])),
        .write(dec_fill[bank]),
        .addr (dec_fill[bank] ? dec_addr : dec_read_addr[bank]),
        .wdata(dec_data),
        .wmask('1),
        .rdata(dec_bank_rdata[bank])
    );
  end

  assign dec_rdata = dec_bank_rdata;

  // ---------------------------------------------------------------------------
  // Read data per port, by the plane of its last read
  // ---------------------------------------------------------------------------

  logic [PORTS-1:0] read_chroma;

  always_ff @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (port_grant[port]) begin
        read_chroma[port] <= port_chroma[port];
      end
    end
  end

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      port_rdata[port] = read_chroma[port] ? chroma_rdata : luma_rdata;
    end
  end

endmodule
