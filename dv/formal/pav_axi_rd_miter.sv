// -----------------------------------------------------------------------------
// pav_axi_rd_miter.sv
// Read engine against its mutant copy, same inputs
// -----------------------------------------------------------------------------

module pav_axi_rd_miter
  import pav_pkg::*;
#(
    parameter  int DATA_W   = 128,
    localparam int CLIENT_W = $clog2(RD_CLIENTS),
    localparam int SLOTS    = MAX_READS_OUTSTANDING,
    localparam int AR_DEPTH = 2
) (
    input logic clk,

    // Inputs of both copies
    input logic                                 rst_n,
    input logic                                 abort,
    input logic                                 accept,
    input logic [RD_CLIENTS-1:0]                request_valid,
    input logic [RD_CLIENTS-1:0][   ADDR_W-1:0] request_addr,
    input logic [RD_CLIENTS-1:0][AXI_LEN_W-1:0] request_len,
    input logic                                 arready,
    input logic [  AXI_ID_W-1:0]                rid,
    input logic [    DATA_W-1:0]                rdata,
    input logic [           1:0]                rresp,
    input logic                                 rlast,
    input logic                                 rvalid
);

  // ---------------------------------------------------------------------------
  // Both copies
  // ---------------------------------------------------------------------------

  logic      [RD_CLIENTS-1:0] request_ready_a;
  logic      [RD_CLIENTS-1:0] request_ready_b;
  logic      [RD_CLIENTS-1:0] beat_valid_a;
  logic      [RD_CLIENTS-1:0] beat_valid_b;
  logic      [    DATA_W-1:0] beat_data_a;
  logic      [    DATA_W-1:0] beat_data_b;
  logic                       beat_last_a;
  logic                       beat_last_b;
  axi_resp_e                  beat_resp_a;
  axi_resp_e                  beat_resp_b;
  logic      [  AXI_ID_W-1:0] arid_a;
  logic      [  AXI_ID_W-1:0] arid_b;
  logic      [    ADDR_W-1:0] araddr_a;
  logic      [    ADDR_W-1:0] araddr_b;
  logic      [ AXI_LEN_W-1:0] arlen_a;
  logic      [ AXI_LEN_W-1:0] arlen_b;
  logic                       arvalid_a;
  logic                       arvalid_b;
  logic                       error_valid_a;
  logic                       error_valid_b;
  logic      [    ADDR_W-1:0] error_addr_a;
  logic      [    ADDR_W-1:0] error_addr_b;
  logic      [  AXI_ID_W-1:0] error_id_a;
  logic      [  AXI_ID_W-1:0] error_id_b;
  axi_resp_e                  error_resp_a;
  axi_resp_e                  error_resp_b;
  logic                       idle_a;
  logic                       idle_b;
  logic                       busy_a;
  logic                       busy_b;

  pav_axi_rd #(
      .DATA_W(DATA_W)
  ) u_design (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .accept       (accept),
      .request_valid(request_valid),
      .request_ready(request_ready_a),
      .request_addr (request_addr),
      .request_len  (request_len),
      .beat_valid   (beat_valid_a),
      .beat_data    (beat_data_a),
      .beat_last    (beat_last_a),
      .beat_resp    (beat_resp_a),
      .arid         (arid_a),
      .araddr       (araddr_a),
      .arlen        (arlen_a),
      .arvalid      (arvalid_a),
      .arready      (arready),
      .rid          (rid),
      .rdata        (rdata),
      .rresp        (rresp),
      .rlast        (rlast),
      .rvalid       (rvalid),
      .error_valid  (error_valid_a),
      .error_addr   (error_addr_a),
      .error_id     (error_id_a),
      .error_resp   (error_resp_a),
      .idle         (idle_a),
      .busy         (busy_a)
  );

  pav_axi_rd_mutant #(
      .DATA_W(DATA_W)
  ) u_mutant (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .accept       (accept),
      .request_valid(request_valid),
      .request_ready(request_ready_b),
      .request_addr (request_addr),
      .request_len  (request_len),
      .beat_valid   (beat_valid_b),
      .beat_data    (beat_data_b),
      .beat_last    (beat_last_b),
      .beat_resp    (beat_resp_b),
      .arid         (arid_b),
      .araddr       (araddr_b),
      .arlen        (arlen_b),
      .arvalid      (arvalid_b),
      .arready      (arready),
      .rid          (rid),
      .rdata        (rdata),
      .rresp        (rresp),
      .rlast        (rlast),
      .rvalid       (rvalid),
      .error_valid  (error_valid_b),
      .error_addr   (error_addr_b),
      .error_id     (error_id_b),
      .error_resp   (error_resp_b),
      .idle         (idle_b),
      .busy         (busy_b)
  );

  // ---------------------------------------------------------------------------
  // State of both copies but the read data register
  // ---------------------------------------------------------------------------

  logic [RD_CLIENTS-1:0] order_same;

  for (genvar client = 0; client < RD_CLIENTS; client++) begin : g_order
    always_comb begin
      order_same[client] =
          (u_design.g_order[client].u_order_fifo.write_index ==
           u_mutant.g_order[client].u_order_fifo.write_index) &&
          (u_design.g_order[client].u_order_fifo.read_index ==
           u_mutant.g_order[client].u_order_fifo.read_index) &&
          (u_design.g_order[client].u_order_fifo.count ==
           u_mutant.g_order[client].u_order_fifo.count);
      for (int entry = 0; entry < SLOTS; entry++) begin
        order_same[client] = order_same[client] &&
            (u_design.g_order[client].u_order_fifo.storage[entry] ==
             u_mutant.g_order[client].u_order_fifo.storage[entry]);
      end
    end
  end

  logic same;

  always_comb begin
    same = (&order_same);
    same = same && (u_design.u_arb.first_q == u_mutant.u_arb.first_q);
    same = same && (u_design.u_ar_fifo.write_index == u_mutant.u_ar_fifo.write_index);
    same = same && (u_design.u_ar_fifo.read_index == u_mutant.u_ar_fifo.read_index);
    same = same && (u_design.u_ar_fifo.count == u_mutant.u_ar_fifo.count);
    for (int entry = 0; entry < AR_DEPTH; entry++) begin
      same = same && (u_design.u_ar_fifo.storage[entry] == u_mutant.u_ar_fifo.storage[entry]);
    end
    same = same && (u_design.r_valid_q == u_mutant.r_valid_q);
    same = same && (u_design.r_client_q == u_mutant.r_client_q);
    same = same && (u_design.r_last_q == u_mutant.r_last_q);
    same = same && (u_design.r_resp_q == u_mutant.r_resp_q);
    same = same && (u_design.slot_busy_q == u_mutant.slot_busy_q);
    same = same && (u_design.slot_discard_q == u_mutant.slot_discard_q);
    same = same && (u_design.slot_addr_q == u_mutant.slot_addr_q);
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  // Reset in the first cycle, from one power-up state but for r_data_q, which
  // powers up free in each copy
  logic started = 1'b0;
  logic taken = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    taken   <= rst_n && rvalid && accept;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (same);
    end
  end

  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------

  always_comb begin
    assert (same);
    if (started) begin
      assert (u_design.r_valid_q == taken);
    end
    if (taken) begin
      assert (u_design.r_data_q == u_mutant.r_data_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  // Read data is compared in the cycle after a taken beat, the only cycle in
  // which a beat can be delivered
  always_comb begin
    assert (request_ready_a == request_ready_b);
    assert (beat_valid_a == beat_valid_b);
    assert (beat_last_a == beat_last_b);
    assert (beat_resp_a == beat_resp_b);
    assert (arid_a == arid_b);
    assert (araddr_a == araddr_b);
    assert (arlen_a == arlen_b);
    assert (arvalid_a == arvalid_b);
    assert (error_valid_a == error_valid_b);
    assert (error_addr_a == error_addr_b);
    assert (error_id_a == error_id_b);
    assert (error_resp_a == error_resp_b);
    assert (idle_a == idle_b);
    assert (busy_a == busy_b);
    if (started && beat_valid_a != '0) begin
      assert (taken);
    end
    if (taken) begin
      assert (beat_data_a == beat_data_b);
    end
  end

endmodule
