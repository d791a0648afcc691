// -----------------------------------------------------------------------------
// pav_axi_chk.sv
// Protocol and invariant checks for the AXI engine
// -----------------------------------------------------------------------------

module pav_axi_chk
  import pav_pkg::*;
#(
    parameter  int DATA_W = 128,
    localparam int STRB_W = DATA_W / 8
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [  AXI_ID_W-1:0]                m_axi_awid,
    input logic [    ADDR_W-1:0]                m_axi_awaddr,
    input logic [ AXI_LEN_W-1:0]                m_axi_awlen,
    input logic [           2:0]                m_axi_awsize,
    input logic [           1:0]                m_axi_awburst,
    input logic                                 m_axi_awvalid,
    input logic                                 m_axi_awready,
    input logic [    DATA_W-1:0]                m_axi_wdata,
    input logic [    STRB_W-1:0]                m_axi_wstrb,
    input logic                                 m_axi_wlast,
    input logic                                 m_axi_wvalid,
    input logic                                 m_axi_wready,
    input logic [  AXI_ID_W-1:0]                m_axi_bid,
    input logic                                 m_axi_bvalid,
    input logic                                 m_axi_bready,
    input logic [  AXI_ID_W-1:0]                m_axi_arid,
    input logic [    ADDR_W-1:0]                m_axi_araddr,
    input logic [ AXI_LEN_W-1:0]                m_axi_arlen,
    input logic [           2:0]                m_axi_arsize,
    input logic [           1:0]                m_axi_arburst,
    input logic                                 m_axi_arvalid,
    input logic                                 m_axi_arready,
    input logic [  AXI_ID_W-1:0]                m_axi_rid,
    input logic                                 m_axi_rlast,
    input logic                                 m_axi_rvalid,
    input logic                                 m_axi_rready,
    input logic                                 error,
    // Client requests, indexed by ID
    input logic [RD_CLIENTS-1:0]                rd_ar_valid,
    input logic [RD_CLIENTS-1:0][   ADDR_W-1:0] rd_ar_addr,
    input logic [RD_CLIENTS-1:0][AXI_LEN_W-1:0] rd_ar_len,
    input logic [WR_CLIENTS-1:0]                wr_aw_valid,
    input logic [WR_CLIENTS-1:0]                wr_aw_ready,
    input logic [WR_CLIENTS-1:0][   ADDR_W-1:0] wr_aw_addr,
    input logic [WR_CLIENTS-1:0][AXI_LEN_W-1:0] wr_aw_len,
    input logic [WR_CLIENTS-1:0]                wr_w_valid,
    input logic [WR_CLIENTS-1:0]                wr_w_ready,
    input logic [WR_CLIENTS-1:0]                wr_w_last,
    input logic                                 abort
);

  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int OFFSET_W = $clog2(BURST_BOUNDARY_BYTES);
  localparam int COUNT_W = 8;

  // Bytes from the burst start to the end of its last beat, relative to the
  // enclosing 64-byte block
  function automatic int burst_reach(input logic [OFFSET_W-1:0] offset,
                                     input logic [AXI_LEN_W-1:0] len);
    int aligned;
    aligned = int'(offset) & ~(BEAT_BYTES - 1);
    return aligned + (int'(len) + 1) * BEAT_BYTES;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  reset_quiet_a :
  assert property (@(posedge clk) !rst_n |=> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid);

  reset_ready_low_a :
  assert property (@(posedge clk) !rst_n |-> !m_axi_rready && !m_axi_bready);

  responses_accepted_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      rst_n, 2
  ) |-> m_axi_rready && m_axi_bready);

  // ---------------------------------------------------------------------------
  // Handshake stability
  // ---------------------------------------------------------------------------

  ar_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
                   m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));

  aw_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
                   m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));

  w_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
                   m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  // ---------------------------------------------------------------------------
  // Burst shape and IDs
  // ---------------------------------------------------------------------------

  ar_boundary_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> burst_reach(
      m_axi_araddr[OFFSET_W-1:0], m_axi_arlen
  ) <= BURST_BOUNDARY_BYTES);

  aw_boundary_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> burst_reach(
      m_axi_awaddr[OFFSET_W-1:0], m_axi_awlen
  ) <= BURST_BOUNDARY_BYTES);

  ar_size_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
                   (m_axi_arsize == BEAT_SHIFT[2:0]) && (m_axi_arburst == 2'b01));

  aw_size_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
                   (m_axi_awsize == BEAT_SHIFT[2:0]) && (m_axi_awburst == 2'b01));

  arid_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
                   m_axi_arid < RD_CLIENTS[AXI_ID_W-1:0]);

  awid_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
                   m_axi_awid < WR_CLIENTS[AXI_ID_W-1:0]);

  rid_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |->
                   m_axi_rid < RD_CLIENTS[AXI_ID_W-1:0]);

  bid_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |->
                   m_axi_bid < WR_CLIENTS[AXI_ID_W-1:0]);

  error_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) error |=> !error);

  // ---------------------------------------------------------------------------
  // Outstanding reads per ID
  // ---------------------------------------------------------------------------

  logic [RD_CLIENTS-1:0][COUNT_W-1:0] reads_per_id;
  logic [   COUNT_W-1:0]              reads_total;
  logic                               ar_fire;
  logic                               r_done;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_done  = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_per_id <= '0;
    end else begin
      for (int id = 0; id < RD_CLIENTS; id++) begin
        reads_per_id[id] <= reads_per_id[id] +
            COUNT_W'(ar_fire && (m_axi_arid == id[AXI_ID_W-1:0])) -
            COUNT_W'(r_done && (m_axi_rid == id[AXI_ID_W-1:0]));
      end
    end
  end

  always_comb begin
    reads_total = '0;
    for (int id = 0; id < RD_CLIENTS; id++) begin
      reads_total = reads_total + reads_per_id[id];
    end
  end

  reads_outstanding_a :
  assert property (@(posedge clk) disable iff (!rst_n) reads_total <= MAX_READS_OUTSTANDING[COUNT_W-1:0]);

  r_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_rready &&
                   (m_axi_rid < RD_CLIENTS[AXI_ID_W-1:0]) |->
                   reads_per_id[m_axi_rid[$clog2(
      RD_CLIENTS
  )-1:0]] != '0);

  // ---------------------------------------------------------------------------
  // Outstanding writes per ID
  // ---------------------------------------------------------------------------

  logic [WR_CLIENTS-1:0][COUNT_W-1:0] writes_per_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_per_id <= '0;
    end else begin
      for (int id = 0; id < WR_CLIENTS; id++) begin
        writes_per_id[id] <= writes_per_id[id] +
            COUNT_W'(m_axi_awvalid && m_axi_awready && (m_axi_awid == id[AXI_ID_W-1:0])) -
            COUNT_W'(m_axi_bvalid && m_axi_bready && (m_axi_bid == id[AXI_ID_W-1:0]));
      end
    end
  end

  b_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && m_axi_bready &&
                   (m_axi_bid < WR_CLIENTS[AXI_ID_W-1:0]) |->
                   writes_per_id[m_axi_bid[$clog2(
      WR_CLIENTS
  )-1:0]] != '0);

  // ---------------------------------------------------------------------------
  // Client requests
  // ---------------------------------------------------------------------------

  // Clients split their bursts at 64-byte boundaries, and a write client hands
  // over exactly AWLEN+1 beats per burst. A longer burst would never fit the
  // merge buffer.
  for (genvar client = 0; client < RD_CLIENTS; client++) begin : g_read_client
    client_ar_boundary_a :
    assert property (@(posedge clk) disable iff (!rst_n) rd_ar_valid[client] |-> burst_reach(
        rd_ar_addr[client][OFFSET_W-1:0], rd_ar_len[client]
    ) <= BURST_BOUNDARY_BYTES);
  end

  for (genvar client = 0; client < WR_CLIENTS; client++) begin : g_write_client
    int client_aw_lengths[$];
    int client_w_lengths [$];
    int client_w_beats;

    client_aw_boundary_a :
    assert property (@(posedge clk) disable iff (!rst_n) wr_aw_valid[client] |-> burst_reach(
        wr_aw_addr[client][OFFSET_W-1:0], wr_aw_len[client]
    ) <= BURST_BOUNDARY_BYTES);

    always_ff @(posedge clk) begin
      if (!rst_n || abort) begin
        client_aw_lengths.delete();
        client_w_lengths.delete();
        client_w_beats <= 0;
      end else begin
        if (wr_aw_valid[client] && wr_aw_ready[client]) begin
          client_aw_lengths.push_back(int'(wr_aw_len[client]) + 1);
        end
        if (wr_w_valid[client] && wr_w_ready[client]) begin
          if (wr_w_last[client]) begin
            client_w_lengths.push_back(client_w_beats + 1);
            client_w_beats <= 0;
          end else begin
            client_w_beats <= client_w_beats + 1;
          end
        end
        while (client_aw_lengths.size() != 0 && client_w_lengths.size() != 0) begin
          client_w_last_a :
          assert (client_aw_lengths[0] == client_w_lengths[0])
          else
            $error(
                "pav_axi_chk: client %0d burst of %0d beats against AWLEN+1 %0d",
                client,
                client_w_lengths[0],
                client_aw_lengths[0]
            );
          void'(client_aw_lengths.pop_front());
          void'(client_w_lengths.pop_front());
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WLAST against AW order
  // ---------------------------------------------------------------------------

  // W data may lead its address, so lengths from both channels are queued
  // and compared in order.
  int aw_lengths[$];
  int w_lengths [$];
  int w_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_lengths.delete();
      w_lengths.delete();
      w_beats <= 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_lengths.push_back(int'(m_axi_awlen) + 1);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wlast) begin
          w_lengths.push_back(w_beats + 1);
          w_beats <= 0;
        end else begin
          w_beats <= w_beats + 1;
        end
      end
      while (aw_lengths.size() != 0 && w_lengths.size() != 0) begin
        wlast_position_a :
        assert (aw_lengths[0] == w_lengths[0])
        else
          $error(
              "pav_axi_chk: W burst of %0d beats against AWLEN+1 %0d", w_lengths[0], aw_lengths[0]
          );
        void'(aw_lengths.pop_front());
        void'(w_lengths.pop_front());
      end
      w_overrun_a :
      assert (aw_lengths.size() != 0 || w_beats < int'(BURST_BOUNDARY_BYTES / BEAT_BYTES))
      else $error("pav_axi_chk: W burst longer than any allowed burst");
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points of the unit test
  // ---------------------------------------------------------------------------

  int ids_reading;

  always_comb begin
    ids_reading = 0;
    for (int id = 0; id < RD_CLIENTS; id++) begin
      ids_reading += int'(reads_per_id[id] != '0);
    end
  end

  c_reads_at_limit :
  cover property (@(posedge clk) rst_n &&
      reads_total == COUNT_W'(unsigned'(MAX_READS_OUTSTANDING)));

  c_beat_among_ids :
  cover property (@(posedge clk) rst_n && m_axi_rvalid && m_axi_rready && ids_reading >= 2);

  c_ar_stalled :
  cover property (@(posedge clk) rst_n && m_axi_arvalid && !m_axi_arready);

  c_w_stalled :
  cover property (@(posedge clk) rst_n && m_axi_wvalid && !m_axi_wready);

  c_error :
  cover property (@(posedge clk) rst_n && error);

  c_abort_with_reads :
  cover property (@(posedge clk) rst_n && abort && reads_total != '0);

  c_reset_with_reads :
  cover property (@(posedge clk) !rst_n && reads_total != '0);

endmodule

bind pav_axi pav_axi_chk #(
    .DATA_W(DATA_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .error(err.error),
    .rd_ar_valid({
      rd_src_chroma.ar_valid, rd_src_luma.ar_valid, rd_win_chroma.ar_valid, rd_win_luma.ar_valid
    }),
    .rd_ar_addr({
      rd_src_chroma.ar_addr, rd_src_luma.ar_addr, rd_win_chroma.ar_addr, rd_win_luma.ar_addr
    }),
    .rd_ar_len({
      rd_src_chroma.ar_len, rd_src_luma.ar_len, rd_win_chroma.ar_len, rd_win_luma.ar_len
    }),
    .wr_aw_valid({wr_bitstream.aw_valid, wr_recon.aw_valid}),
    .wr_aw_ready({wr_bitstream.aw_ready, wr_recon.aw_ready}),
    .wr_aw_addr({wr_bitstream.aw_addr, wr_recon.aw_addr}),
    .wr_aw_len({wr_bitstream.aw_len, wr_recon.aw_len}),
    .wr_w_valid({wr_bitstream.w_valid, wr_recon.w_valid}),
    .wr_w_ready({wr_bitstream.w_ready, wr_recon.w_ready}),
    .wr_w_last({wr_bitstream.w_last, wr_recon.w_last}),
    .abort(frame.abort)
);
