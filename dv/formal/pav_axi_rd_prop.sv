// -----------------------------------------------------------------------------
// pav_axi_rd_prop.sv
// Proof properties of the read beat routing
// -----------------------------------------------------------------------------

module pav_axi_rd_prop
  import pav_pkg::*;
#(
    parameter  int DATA_W   = 16,
    localparam int CLIENT_W = $clog2(RD_CLIENTS),
    localparam int SLOTS    = MAX_READS_OUTSTANDING,
    localparam int SLOT_W   = $clog2(SLOTS)
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 abort,
    input logic                                 accept,
    input logic [RD_CLIENTS-1:0]                request_valid,
    input logic [RD_CLIENTS-1:0][   ADDR_W-1:0] request_addr,
    input logic [RD_CLIENTS-1:0]                beat_valid,
    input logic [    DATA_W-1:0]                beat_data,
    input logic [  AXI_ID_W-1:0]                arid,
    input logic                                 arvalid,
    input logic                                 arready,
    input logic [  AXI_ID_W-1:0]                rid,
    input logic [    DATA_W-1:0]                rdata,
    input logic                                 rlast,
    input logic                                 rvalid,
    input logic [    ADDR_W-1:0]                error_addr,
    input logic                                 grant_valid,
    input logic [  CLIENT_W-1:0]                grant_client,
    input logic                                 slot_free,
    input logic [    SLOT_W-1:0]                free_slot,
    input logic [     SLOTS-1:0]                slot_busy_q
);

  localparam int COUNT_W = SLOT_W + 2;

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Subordinate
  // ---------------------------------------------------------------------------

  // Bursts issued on AR and not yet ended by RLAST, per ID
  logic [RD_CLIENTS-1:0][COUNT_W-1:0] issued;
  logic                               ar_fire;
  logic                               r_fire;
  logic [  CLIENT_W-1:0]              r_client;

  assign ar_fire  = arvalid && arready;
  assign r_fire   = rvalid && accept;
  assign r_client = rid[CLIENT_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
    end else begin
      for (int client = 0; client < RD_CLIENTS; client++) begin
        issued[client] <= issued[client] +
            COUNT_W'(ar_fire && (arid == AXI_ID_W'(client))) -
            COUNT_W'(r_fire && rlast && (r_client == CLIENT_W'(client)));
      end
    end
  end

  reset_first_m :
  assume property (@(posedge clk) started || !rst_n);

  // The engine takes every beat outside reset
  accept_m :
  assume property (@(posedge clk) accept == rst_n);

  // A beat answers a burst of its ID that was issued and has not ended
  beat_owed_m :
  assume property (@(posedge clk) !rst_n || !rvalid ||
      (rid < AXI_ID_W'(RD_CLIENTS) && issued[r_client] != '0));

  // ---------------------------------------------------------------------------
  // Beats reach the client of their ID
  // ---------------------------------------------------------------------------

  logic                past_fire = 1'b0;
  logic [CLIENT_W-1:0] past_client;
  logic [  DATA_W-1:0] past_data;
  logic                rlast_q;

  always_ff @(posedge clk) begin
    rlast_q     <= rlast;
    past_fire   <= rst_n && r_fire;
    past_client <= r_client;
    past_data   <= rdata;
  end

  beat_from_bus_a :
  assert property (@(posedge clk) !rst_n || beat_valid == '0 ||
      (past_fire && beat_valid == (RD_CLIENTS'(1) << past_client) && beat_data == past_data));

`ifdef PAV_FORMAL_ORDER

  // ---------------------------------------------------------------------------
  // Watched burst
  // ---------------------------------------------------------------------------

  // One granted request, chosen by the solver, is followed until its last
  // beat. ahead counts the bursts of its client granted before it and not yet
  // ended.
  (* anyseq *) logic watch;

  logic [RD_CLIENTS-1:0][COUNT_W-1:0] granted;
  logic                               armed = 1'b0;
  logic                               ended;
  logic                               dropped;
  logic [  CLIENT_W-1:0]              watched_client;
  logic [    ADDR_W-1:0]              watched_addr;
  logic [   COUNT_W-1:0]              ahead;
  logic                               burst_end;
  logic                               watched_beat;

  assign burst_end    = past_fire && rst_n && rlast_q;
  assign watched_beat = armed && !ended && past_fire && (past_client == watched_client) &&
                        (ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted <= '0;
    end else begin
      for (int client = 0; client < RD_CLIENTS; client++) begin
        granted[client] <= granted[client] +
            COUNT_W'(grant_valid && (grant_client == CLIENT_W'(client))) -
            COUNT_W'(burst_end && (past_client == CLIENT_W'(client)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed   <= 1'b0;
      ended   <= 1'b0;
      dropped <= 1'b0;
      ahead   <= '0;
    end else if (!armed) begin
      if (grant_valid && watch) begin
        armed          <= 1'b1;
        dropped        <= abort;
        watched_client <= grant_client;
        watched_addr   <= request_addr[grant_client];
        ahead          <= granted[grant_client] -
            COUNT_W'(burst_end && (past_client == grant_client));
      end
    end else begin
      if (abort) begin
        dropped <= 1'b1;
      end
      if (burst_end && (past_client == watched_client)) begin
        if (ahead == '0) begin
          ended <= 1'b1;
        end else begin
          ahead <= ahead - 1'b1;
        end
      end
    end
  end

  // Beats of the watched burst come after those of earlier bursts of its ID,
  // carry its address to the error report, and reach the client unless an
  // abort dropped the burst
  watched_addr_a :
  assert property (@(posedge clk) !watched_beat || error_addr == watched_addr);

  watched_delivered_a :
  assert property (@(posedge clk) !watched_beat || dropped ||
      beat_valid[watched_client]);

  watched_dropped_a :
  assert property (@(posedge clk) !watched_beat || !dropped || beat_valid == '0);

`endif

  // ---------------------------------------------------------------------------
  // Outstanding limit
  // ---------------------------------------------------------------------------

  logic [COUNT_W-1:0] issued_total;

  always_comb begin
    issued_total = '0;
    for (int client = 0; client < RD_CLIENTS; client++) begin
      issued_total = issued_total + issued[client];
    end
  end

  outstanding_limit_a :
  assert property (@(posedge clk) !rst_n || issued_total <= COUNT_W'(SLOTS));

  grant_to_free_slot_a :
  assert property (@(posedge clk) !rst_n || !grant_valid || (slot_free && !slot_busy_q[free_slot]));

endmodule

bind pav_axi_rd pav_axi_rd_prop #(
    .DATA_W(DATA_W)
) u_prop (
    .clk          (clk),
    .rst_n        (rst_n),
    .abort        (abort),
    .accept       (accept),
    .request_valid(request_valid),
    .request_addr (request_addr),
    .beat_valid   (beat_valid),
    .beat_data    (beat_data),
    .arid         (arid),
    .arvalid      (arvalid),
    .arready      (arready),
    .rid          (rid),
    .rdata        (rdata),
    .rlast        (rlast),
    .rvalid       (rvalid),
    .error_addr   (error_addr),
    .grant_valid  (grant_valid),
    .grant_client (grant_client),
    .slot_free    (slot_free),
    .free_slot    (free_slot),
    .slot_busy_q  (slot_busy_q)
);
