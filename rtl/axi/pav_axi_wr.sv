// -----------------------------------------------------------------------------
// pav_axi_wr.sv
// Write burst issue, data sequencing and response routing
// -----------------------------------------------------------------------------

module pav_axi_wr
  import pav_pkg::*;
#(
    parameter  int DATA_W       = 128,
    parameter  int BUFFER_BEATS = 8,
    localparam int STRB_W       = DATA_W / 8,
    localparam int CLIENT_W     = $clog2(WR_CLIENTS),
    localparam int INDEX_W      = $clog2(BUFFER_BEATS)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      abort,
    input  logic                                      accept,
    // Clients
    input  logic      [WR_CLIENTS-1:0]                aw_valid,
    output logic      [WR_CLIENTS-1:0]                aw_ready,
    input  logic      [WR_CLIENTS-1:0][   ADDR_W-1:0] aw_addr,
    input  logic      [WR_CLIENTS-1:0][AXI_LEN_W-1:0] aw_len,
    input  logic      [WR_CLIENTS-1:0]                w_valid,
    output logic      [WR_CLIENTS-1:0]                w_ready,
    input  logic      [WR_CLIENTS-1:0][   DATA_W-1:0] w_data,
    input  logic      [WR_CLIENTS-1:0][   STRB_W-1:0] w_strb,
    input  logic      [WR_CLIENTS-1:0]                w_last,
    output logic      [WR_CLIENTS-1:0]                b_valid,
    output axi_resp_e                                 b_resp,
    output logic      [WR_CLIENTS-1:0]                client_idle,
    // AXI
    output logic      [  AXI_ID_W-1:0]                awid,
    output logic      [    ADDR_W-1:0]                awaddr,
    output logic      [ AXI_LEN_W-1:0]                awlen,
    output logic                                      awvalid,
    input  logic                                      awready,
    output logic      [    DATA_W-1:0]                wdata,
    output logic      [    STRB_W-1:0]                wstrb,
    output logic                                      wlast,
    output logic                                      wvalid,
    input  logic                                      wready,
    // IDs above the client range are never issued, the checker flags them
    // verilator lint_off UNUSEDSIGNAL
    input  logic      [  AXI_ID_W-1:0]                bid,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [           1:0]                bresp,
    input  logic                                      bvalid,
    // Error report and state
    output logic                                      error_valid,
    output logic      [    ADDR_W-1:0]                error_addr,
    output logic      [  AXI_ID_W-1:0]                error_id,
    output axi_resp_e                                 error_resp,
    output logic                                      idle,
    output logic                                      busy
);

  localparam int AW_DEPTH = 2;
  localparam int ORDER_DEPTH = 4;
  localparam int W_DEPTH = 3;
  localparam int OUTSTANDING = 8;
  localparam int AW_W = CLIENT_W + ADDR_W + AXI_LEN_W;
  localparam int ORDER_W = CLIENT_W + INDEX_W + AXI_LEN_W;
  localparam int W_W = DATA_W + STRB_W + 1;
  localparam int W_COUNT_W = $clog2(W_DEPTH + 1);
  localparam logic [W_COUNT_W-1:0] W_CAPACITY = W_COUNT_W'(W_DEPTH);

  typedef struct packed {
    logic [CLIENT_W-1:0]  client;
    logic [ADDR_W-1:0]    addr;
    logic [AXI_LEN_W-1:0] len;
  } aw_entry_t;

  typedef struct packed {
    logic [CLIENT_W-1:0]  client;
    logic [INDEX_W-1:0]   start;
    logic [AXI_LEN_W-1:0] len;
  } order_entry_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } w_entry_t;

  // ---------------------------------------------------------------------------
  // Merge buffers
  // ---------------------------------------------------------------------------

  logic [WR_CLIENTS-1:0]                burst_valid;
  logic [WR_CLIENTS-1:0][   ADDR_W-1:0] burst_addr;
  logic [WR_CLIENTS-1:0][AXI_LEN_W-1:0] burst_len;
  logic [WR_CLIENTS-1:0][  INDEX_W-1:0] burst_start;
  logic [WR_CLIENTS-1:0]                burst_grant;
  logic [WR_CLIENTS-1:0]                read_sel;
  logic [   INDEX_W-1:0]                read_index;
  logic [WR_CLIENTS-1:0][   DATA_W-1:0] read_data;
  logic [WR_CLIENTS-1:0][   STRB_W-1:0] read_strb;
  logic [WR_CLIENTS-1:0]                merge_empty;

  for (genvar client = 0; client < WR_CLIENTS; client++) begin : g_merge
    pav_axi_wr_merge #(
        .DATA_W      (DATA_W),
        .BUFFER_BEATS(BUFFER_BEATS)
    ) u_merge (
        .clk        (clk),
        .rst_n      (rst_n),
        .abort      (abort),
        .aw_valid   (aw_valid[client]),
        .aw_ready   (aw_ready[client]),
        .aw_addr    (aw_addr[client]),
        .aw_len     (aw_len[client]),
        .w_valid    (w_valid[client]),
        .w_ready    (w_ready[client]),
        .w_data     (w_data[client]),
        .w_strb     (w_strb[client]),
        .w_last     (w_last[client]),
        .burst_valid(burst_valid[client]),
        .burst_addr (burst_addr[client]),
        .burst_len  (burst_len[client]),
        .burst_start(burst_start[client]),
        .burst_grant(burst_grant[client]),
        .read_sel   (read_sel[client]),
        .read_index (read_index),
        .read_data  (read_data[client]),
        .read_strb  (read_strb[client]),
        .empty      (merge_empty[client])
    );
  end

  // ---------------------------------------------------------------------------
  // Issue arbitration
  // ---------------------------------------------------------------------------

  // A burst is granted into the AW queue and the data order queue in the same
  // cycle, so W data always follows AW order.
  logic                  aw_full;
  logic                  order_full;
  logic [WR_CLIENTS-1:0] outstanding_full;
  logic                  grant_valid;
  logic [  CLIENT_W-1:0] grant_client;

  pav_axi_arb #(
      .CLIENTS(WR_CLIENTS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (burst_valid & ~outstanding_full),
      .enable     (!aw_full && !order_full),
      .grant_valid(grant_valid),
      .grant_index(grant_client)
  );

  always_comb begin
    burst_grant = '0;
    burst_grant[grant_client] = grant_valid;
  end

  // ---------------------------------------------------------------------------
  // Address queue towards AW
  // ---------------------------------------------------------------------------

  aw_entry_t                          aw_push;
  aw_entry_t                          aw_head;
  logic                               aw_empty;
  // Occupancy is not needed beyond full and empty
  // verilator lint_off UNUSEDSIGNAL
  logic      [$clog2(AW_DEPTH+1)-1:0] aw_count;
  // verilator lint_on UNUSEDSIGNAL

  assign aw_push.client = grant_client;
  assign aw_push.addr   = burst_addr[grant_client];
  assign aw_push.len    = burst_len[grant_client];

  pav_fifo #(
      .WIDTH(AW_W),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (grant_valid),
      .push_data(aw_push),
      .pop      (awvalid && awready),
      .pop_data (aw_head),
      .empty    (aw_empty),
      .full     (aw_full),
      .count    (aw_count)
  );

  assign awvalid = !aw_empty;
  assign awid    = AXI_ID_W'(aw_head.client);
  assign awaddr  = aw_head.addr;
  assign awlen   = aw_head.len;

  // ---------------------------------------------------------------------------
  // Data order queue
  // ---------------------------------------------------------------------------

  order_entry_t                             order_push;
  order_entry_t                             order_head;
  logic                                     order_empty;
  // Occupancy is not needed beyond full and empty
  // verilator lint_off UNUSEDSIGNAL
  logic         [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  // verilator lint_on UNUSEDSIGNAL
  logic                                     read_beat;
  logic                                     read_last;

  assign order_push.client = grant_client;
  assign order_push.start  = burst_start[grant_client];
  assign order_push.len    = burst_len[grant_client];

  pav_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (grant_valid),
      .push_data(order_push),
      .pop      (read_beat && read_last),
      .pop_data (order_head),
      .empty    (order_empty),
      .full     (order_full),
      .count    (order_count)
  );

  // ---------------------------------------------------------------------------
  // Data sequencer
  // ---------------------------------------------------------------------------

  // Beats are read from the merge buffer only while the W queue has room for
  // them and for the beat still in the RAM read stage.
  logic     [AXI_LEN_W-1:0] beat_q;
  logic                     inflight_q;
  logic     [ CLIENT_W-1:0] inflight_client_q;
  logic                     inflight_last_q;
  logic                     w_empty;
  // Only the occupancy matters at the W queue input
  // verilator lint_off UNUSEDSIGNAL
  logic                     w_full;
  // verilator lint_on UNUSEDSIGNAL
  logic     [W_COUNT_W-1:0] w_count;
  w_entry_t                 w_push;
  w_entry_t                 w_head;

  assign read_beat  = !order_empty && ((w_count + W_COUNT_W'(inflight_q)) < W_CAPACITY);
  assign read_last  = beat_q == order_head.len;
  assign read_index = order_head.start + INDEX_W'(beat_q);

  always_comb begin
    read_sel = '0;
    read_sel[order_head.client] = read_beat;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q            <= '0;
      inflight_q        <= 1'b0;
      inflight_client_q <= '0;
      inflight_last_q   <= 1'b0;
    end else begin
      inflight_q <= read_beat;
      if (read_beat) begin
        beat_q            <= read_last ? '0 : beat_q + 1'b1;
        inflight_client_q <= order_head.client;
        inflight_last_q   <= read_last;
      end
    end
  end

  assign w_push.data = read_data[inflight_client_q];
  assign w_push.strb = read_strb[inflight_client_q];
  assign w_push.last = inflight_last_q;

  pav_fifo #(
      .WIDTH(W_W),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (inflight_q),
      .push_data(w_push),
      .pop      (wvalid && wready),
      .pop_data (w_head),
      .empty    (w_empty),
      .full     (w_full),
      .count    (w_count)
  );

  // The last flag is held low while no beat is offered, so that it is known
  // from reset although the W queue storage has none
  assign wvalid = !w_empty;
  assign wdata  = w_head.data;
  assign wstrb  = w_head.strb;
  assign wlast  = wvalid && w_head.last;

  // ---------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------

  logic                     b_valid_q;
  logic      [CLIENT_W-1:0] b_client_q;
  axi_resp_e                b_resp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q  <= 1'b0;
      b_client_q <= '0;
      b_resp_q   <= AXI_RESP_OKAY;
    end else begin
      b_valid_q <= bvalid && accept;
      if (bvalid && accept) begin
        b_client_q <= bid[CLIENT_W-1:0];
        b_resp_q   <= axi_resp_e'(bresp);
      end
    end
  end

  always_comb begin
    b_valid = '0;
    b_valid[b_client_q] = b_valid_q;
  end

  assign b_resp = b_resp_q;

  // ---------------------------------------------------------------------------
  // Issued burst addresses per ID
  // ---------------------------------------------------------------------------

  logic [WR_CLIENTS-1:0][ADDR_W-1:0] issued_addr;
  logic [WR_CLIENTS-1:0]             issued_empty;

  for (genvar client = 0; client < WR_CLIENTS; client++) begin : g_issued
    // Occupancy is not needed beyond full and empty
    // verilator lint_off UNUSEDSIGNAL
    logic [$clog2(OUTSTANDING+1)-1:0] issued_count;
    // verilator lint_on UNUSEDSIGNAL

    pav_fifo #(
        .WIDTH(ADDR_W),
        .DEPTH(OUTSTANDING)
    ) u_issued_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (1'b0),
        .push     (burst_grant[client]),
        .push_data(burst_addr[client]),
        .pop      (b_valid[client]),
        .pop_data (issued_addr[client]),
        .empty    (issued_empty[client]),
        .full     (outstanding_full[client]),
        .count    (issued_count)
    );
  end

  // ---------------------------------------------------------------------------
  // Errors and state
  // ---------------------------------------------------------------------------

  assign error_valid = b_valid_q && b_resp_q[1];
  assign error_addr  = issued_addr[b_client_q];
  assign error_id    = AXI_ID_W'(b_client_q);
  assign error_resp  = b_resp_q;

  assign client_idle = merge_empty & issued_empty;
  assign idle        = &client_idle;
  assign busy        = !idle || b_valid_q || (|aw_valid) || (|w_valid);

endmodule
