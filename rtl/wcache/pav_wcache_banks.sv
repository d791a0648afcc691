// -----------------------------------------------------------------------------
// pav_wcache_banks.sv
// Window ring banks with fixed-priority arbitration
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
    // Window ports in priority order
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
  logic [BANKS-1:0] luma_taken  [PORTS+1];
  logic [BANKS-1:0] chroma_taken[PORTS+1];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_fill
    assign luma_fill[bank]   = luma_write && (luma_bank == BANK_W'($unsigned(bank)));
    assign chroma_fill[bank] = chroma_write && (chroma_bank == BANK_W'($unsigned(bank)));
    assign dec_fill[bank]    = dec_write && (dec_bank == BANK_W'($unsigned(bank)));
  end

  // A port is granted only when every bank it needs is free. The fill banks
  // come one-hot from registers, equal to the decoded ones.
  always_comb begin
    luma_taken[0]   = luma_banks;
    chroma_taken[0] = chroma_banks;
    for (int port = 0; port < PORTS; port++) begin
      logic [BANKS-1:0] taken;
      taken = port_chroma[port] ? chroma_taken[port] : luma_taken[port];
      port_grant[port] = port_request[port] && ((port_need[port] & taken) == '0);
      luma_taken[port+1] = luma_taken[port];
      chroma_taken[port+1] = chroma_taken[port];
      if (port_grant[port]) begin
        if (port_chroma[port]) chroma_taken[port+1] = chroma_taken[port] | port_need[port];
        else luma_taken[port+1] = luma_taken[port] | port_need[port];
      end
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

    // Highest-priority granted reader of this bank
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
