// -----------------------------------------------------------------------------
// pav_axi_rd_chk.sv
// Assertions for read slots and beat routing
// -----------------------------------------------------------------------------

module pav_axi_rd_chk
  import pav_pkg::*;
#(
    parameter  int DATA_W   = 128,
    localparam int CLIENT_W = $clog2(RD_CLIENTS),
    localparam int SLOTS    = MAX_READS_OUTSTANDING,
    localparam int SLOT_W   = $clog2(SLOTS)
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 abort,
    input logic                                 accept,
    input logic [RD_CLIENTS-1:0][   ADDR_W-1:0] request_addr,
    input logic [RD_CLIENTS-1:0]                beat_valid,
    input logic [    DATA_W-1:0]                beat_data,
    input logic                                 arvalid,
    input logic                                 arready,
    // IDs above the client range are flagged by the engine checker
    // verilator lint_off UNUSEDSIGNAL
    input logic [  AXI_ID_W-1:0]                rid,
    // verilator lint_on UNUSEDSIGNAL
    input logic [    DATA_W-1:0]                rdata,
    input logic                                 rlast,
    input logic                                 rvalid,
    input logic [    ADDR_W-1:0]                error_addr,
    input logic                                 grant_valid,
    input logic [  CLIENT_W-1:0]                grant_client,
    input logic                                 slot_free,
    input logic [    SLOT_W-1:0]                free_slot,
    input logic [     SLOTS-1:0]                slot_busy_q,
    input logic                                 r_valid_q
);

  // An abort drops every burst granted before it and the one granted with it
  typedef struct {
    logic [ADDR_W-1:0] addr;
    int unsigned       epoch;
    logic              dropped;
  } burst_t;

  logic                r_fire;
  logic [CLIENT_W-1:0] r_client;

  assign r_fire   = rvalid && accept;
  assign r_client = rid[CLIENT_W-1:0];

  // ---------------------------------------------------------------------------
  // Beats reach the client of their ID
  // ---------------------------------------------------------------------------

  beat_from_bus_a :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && beat_valid != '0 |->
      $past(r_fire) && beat_valid == (RD_CLIENTS'(1'b1) << $past(r_client)) &&
      beat_data == $past(rdata));

  grant_to_free_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |->
      slot_free && !slot_busy_q[free_slot]);

  // ---------------------------------------------------------------------------
  // Outstanding limit
  // ---------------------------------------------------------------------------

  // Bursts issued on AR and not yet ended by their last beat
  int unsigned issued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= 0;
    end else begin
      issued <= issued + ((arvalid && arready) ? 1 : 0) - ((r_fire && rlast) ? 1 : 0);
    end
  end

  outstanding_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n) issued <= unsigned'(SLOTS));

  // ---------------------------------------------------------------------------
  // Bursts of one ID in order
  // ---------------------------------------------------------------------------

  // Granted bursts per client, oldest first. The burst that a beat answers is
  // looked up at the bus edge and kept in registers for the routed beat one
  // cycle later, so that the assertions read sampled values.
  burst_t              bursts         [RD_CLIENTS][$];
  int unsigned         epoch;
  logic   [ADDR_W-1:0] expected_addr;
  logic                expected_drop;
  logic                expected_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int client = 0; client < RD_CLIENTS; client++) begin
        bursts[client].delete();
      end
      epoch          <= 0;
      expected_known <= 1'b0;
    end else begin
      expected_known <= r_fire && bursts[r_client].size() != 0;
      if (r_fire && bursts[r_client].size() != 0) begin
        expected_addr <= bursts[r_client][0].addr;
        expected_drop <= bursts[r_client][0].dropped || bursts[r_client][0].epoch != epoch || abort;
        if (rlast) begin
          void'(bursts[r_client].pop_front());
        end
      end
      if (grant_valid) begin
        bursts[grant_client].push_back('{addr: request_addr[grant_client], epoch: epoch,
                                         dropped: abort});
      end
      if (abort) begin
        epoch <= epoch + 1;
      end
    end
  end

  beat_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid_q |-> expected_known);

  beat_address_a :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid_q && expected_known |->
      error_addr == expected_addr);

  beat_delivered_a :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid_q && expected_known |->
      (expected_drop ? beat_valid == '0 : beat_valid != '0));

endmodule

bind pav_axi_rd pav_axi_rd_chk #(
    .DATA_W(DATA_W)
) u_rd_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .abort       (abort),
    .accept      (accept),
    .request_addr(request_addr),
    .beat_valid  (beat_valid),
    .beat_data   (beat_data),
    .arvalid     (arvalid),
    .arready     (arready),
    .rid         (rid),
    .rdata       (rdata),
    .rlast       (rlast),
    .rvalid      (rvalid),
    .error_addr  (error_addr),
    .grant_valid (grant_valid),
    .grant_client(grant_client),
    .slot_free   (slot_free),
    .free_slot   (free_slot),
    .slot_busy_q (slot_busy_q),
    .r_valid_q   (r_valid_q)
);
