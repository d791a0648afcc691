// -----------------------------------------------------------------------------
// pav_wcache.sv
// Search window cache and source macroblock buffer
// -----------------------------------------------------------------------------

module pav_wcache
  import pav_pkg::*;
  import pav_wcache_pkg::*;
#(
    parameter int MAX_WIDTH      = 1920,
    parameter int SEARCH_RANGE_X = 64,
    parameter int DATA_W         = 128
) (
    input logic                clk,
    input logic                rst_n,
          pav_frame_if.unit    frame,
          pav_progress_if.unit progress,
          pav_stage_if.unit    stage,
          pav_axi_rd_if.client rd_win_luma,
          pav_axi_rd_if.client rd_win_chroma,
          pav_axi_rd_if.client rd_src_luma,
          pav_axi_rd_if.client rd_src_chroma,
          pav_win_rd_if.cache  win_ime,
          pav_win_rd_if.cache  win_fme,
          pav_win_rd_if.cache  win_mc,
          pav_dec_rd_if.cache  dec_ime,
          pav_src_rd_if.buffer src_ime,
          pav_src_rd_if.buffer src_fme,
          pav_src_rd_if.buffer src_intra,
          pav_src_rd_if.buffer src_tq
);

  localparam int SLOTS = (SEARCH_RANGE_X == 64) ? 20 : 16;
  localparam int LOCAL_SLOTS = SLOTS / BANKS;
  localparam int LUMA_ADDR_W = $clog2(LOCAL_SLOTS * LUMA_ROWS);
  localparam int CHROMA_ADDR_W = $clog2(LOCAL_SLOTS * CHROMA_ROWS);
  localparam int DEC_ADDR_W = $clog2(LOCAL_SLOTS * DEC_ROWS);
  localparam int WIN_PORTS = 3;
  localparam int SRC_PORTS = 4;
  localparam int START_DELAY = 2;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------

  if (SEARCH_RANGE_X != 32 && SEARCH_RANGE_X != 64) begin : g_bad_range
    $error("pav_wcache: SEARCH_RANGE_X must be 32 or 64");
  end
  if (DATA_W != 64 && DATA_W != 128) begin : g_bad_width
    $error("pav_wcache: DATA_W must be 64 or 128");
  end
  if (MAX_WIDTH < 352 || MAX_WIDTH > 2048) begin : g_bad_max_width
    $error("pav_wcache: MAX_WIDTH must be 352 to 2048");
  end

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------

  logic clk_gated;
  logic enable;

  pav_clk_gate u_clk_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (enable),
      .test_enable(1'b0),
      .clk_gated  (clk_gated)
  );

  // ---------------------------------------------------------------------------
  // Frame control
  // ---------------------------------------------------------------------------

  geom_t                             geom;
  logic                              clear;
  logic                              running;
  logic  [$clog2(START_DELAY+1)-1:0] start_count;

  // Progress counters restart with the frame, so work begins a little later
  assign clear = frame.frame_start || frame.abort;

  always_ff @(posedge clk_gated) begin
    if (!rst_n || frame.abort) begin
      running     <= 1'b0;
      start_count <= '0;
    end else if (frame.frame_start) begin
      running     <= 1'b0;
      start_count <= ($clog2(START_DELAY + 1))'(START_DELAY);
    end else if (start_count != '0) begin
      start_count <= start_count - 1'b1;
      running     <= (start_count == 1);
    end
  end

  always_ff @(posedge clk_gated) begin
    if (!rst_n) begin
      geom <= '0;
    end else if (frame.frame_start) begin
      geom.inter        <= (frame.cfg.frame_type == FRAME_P);
      geom.width        <= frame.cfg.coding.width;
      geom.height       <= frame.cfg.coding.height;
      geom.width_mbs    <= frame.cfg.width_mbs;
      geom.height_mbs   <= frame.cfg.height_mbs;
      geom.groups       <= MB_X_W'((frame.cfg.width_mbs + 1'b1) >> 1);
      geom.coded_width  <= PIC_DIM_W'(frame.cfg.width_mbs) << 4;
      geom.coded_height <= PIC_DIM_W'(frame.cfg.height_mbs) << 4;
      geom.src_luma     <= frame.cfg.buffers.src_luma;
      geom.src_chroma   <= frame.cfg.buffers.src_chroma;
      geom.src_stride   <= frame.cfg.buffers.src_stride;
      geom.ref_luma     <= frame.cfg.buffers.ref_luma;
      geom.ref_chroma   <= frame.cfg.buffers.ref_chroma;
      geom.pic_stride   <= frame.cfg.buffers.pic_stride;
    end
  end

  // S3 progress is registered at the input, so slots are freed a cycle later
  logic [MB_INDEX_W:0] s3_done;
  logic [MB_INDEX_W:0] s2_done;
  logic [MB_INDEX_W:0] source_release;

  always_ff @(posedge clk_gated) begin
    if (!rst_n || clear) begin
      s3_done <= '0;
      s2_done <= '0;
    end else begin
      s3_done <= progress.s3_done;
      s2_done <= progress.s2_done;
    end
  end

  // The intra search of macroblock m + 1 reads the left column from the slot
  // of m when m was early-skip, so that slot waits for S2 to pass m + 1 too.
  // The release is taken from the registered progress into a register of its
  // own, so that its compare stays off the input ports and the fetch request
  // path. The compare is written without the decrement, which is equal for S2
  // done past zero. The release follows the progress a cycle later, so a
  // release still to be taken keeps the clock on.
  logic [MB_INDEX_W:0] release_next;

  always_comb begin
    if (s2_done == '0) begin
      release_next = '0;
    end else if (s2_done <= s3_done) begin
      release_next = s2_done - 1'b1;
    end else begin
      release_next = s3_done;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (!rst_n || clear) begin
      source_release <= '0;
    end else begin
      source_release <= release_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Fetch stage
  // ---------------------------------------------------------------------------

  logic [  MB_INDEX_W:0] fetched;
  logic [MB_INDEX_W-1:0] stage_index;
  logic                  stage_busy;
  logic                  stage_done;

  // A start in the frame start cycle is kept, the fetch counter restarts
  // under it
  always_ff @(posedge clk_gated) begin
    if (!rst_n || frame.abort) begin
      stage_busy  <= 1'b0;
      stage_done  <= 1'b0;
      stage_index <= '0;
    end else begin
      stage_done <= 1'b0;
      if (stage.start) begin
        stage_busy  <= 1'b1;
        stage_index <= stage.mb.index;
      end else if (frame.frame_start) begin
        stage_busy <= 1'b0;
      end else if (stage_busy && (fetched > (MB_INDEX_W + 1)'(stage_index))) begin
        stage_busy <= 1'b0;
        stage_done <= 1'b1;
      end
    end
  end

  // Idle while in reset, also before its first clock edge
  assign stage.busy = stage_busy && rst_n;
  assign stage.done = stage_done && rst_n;

  // ---------------------------------------------------------------------------
  // Source fetch and buffer
  // ---------------------------------------------------------------------------

  logic [SRC_PORTS-1:0]                     src_req_valid;
  logic [SRC_PORTS-1:0]                     src_req_ready;
  logic [SRC_PORTS-1:0][    SRC_SLOT_W-1:0] src_req_slot;
  logic [SRC_PORTS-1:0][MB_ROW_INDEX_W-1:0] src_req_row;
  logic [SRC_PORTS-1:0]                     src_resp_valid;
  logic [SRC_PORTS-1:0][         ROW_W-1:0] src_resp_data;
  logic                                     src_wake;
  // verilator lint_off UNUSEDSIGNAL
  // Observed by the bound checker
  logic [PIC_DIM_W-1:0]                     src_luma_line;
  logic [PIC_DIM_W-1:0]                     src_luma_column;
  logic [PIC_DIM_W-1:0]                     src_chroma_line;
  logic [PIC_DIM_W-1:0]                     src_chroma_column;
  logic                                     src_luma_reserve_ok;
  logic                                     src_chroma_reserve_ok;
  // verilator lint_on UNUSEDSIGNAL

  assign src_req_valid = {
    src_tq.req_valid, src_intra.req_valid, src_fme.req_valid, src_ime.req_valid
  };
  assign src_req_slot = {src_tq.req_slot, src_intra.req_slot, src_fme.req_slot, src_ime.req_slot};
  assign src_req_row = {src_tq.req_row, src_intra.req_row, src_fme.req_row, src_ime.req_row};

  assign src_ime.req_ready = src_req_ready[0];
  assign src_fme.req_ready = src_req_ready[1];
  assign src_intra.req_ready = src_req_ready[2];
  assign src_tq.req_ready = src_req_ready[3];
  assign src_ime.resp_valid = src_resp_valid[0];
  assign src_fme.resp_valid = src_resp_valid[1];
  assign src_intra.resp_valid = src_resp_valid[2];
  assign src_tq.resp_valid = src_resp_valid[3];
  assign src_ime.resp_data = src_resp_data[0];
  assign src_fme.resp_data = src_resp_data[1];
  assign src_intra.resp_data = src_resp_data[2];
  assign src_tq.resp_data = src_resp_data[3];

  pav_wcache_src #(
      .DATA_W(DATA_W)
  ) u_src (
      .clk                  (clk_gated),
      .rst_n                (rst_n),
      .clear                (clear),
      .run                  (running),
      .geom                 (geom),
      .s3_done              (source_release),
      .rd_luma              (rd_src_luma),
      .rd_chroma            (rd_src_chroma),
      .req_valid            (src_req_valid),
      .req_ready            (src_req_ready),
      .req_slot             (src_req_slot),
      .req_row              (src_req_row),
      .resp_valid           (src_resp_valid),
      .resp_data            (src_resp_data),
      .fetched              (fetched),
      .wake                 (src_wake),
      .luma_request_line    (src_luma_line),
      .luma_request_column  (src_luma_column),
      .chroma_request_line  (src_chroma_line),
      .chroma_request_column(src_chroma_column),
      .luma_reserve_ok      (src_luma_reserve_ok),
      .chroma_reserve_ok    (src_chroma_reserve_ok)
  );

  // ---------------------------------------------------------------------------
  // Window fill
  // ---------------------------------------------------------------------------

  logic                           fill_luma_write;
  logic       [       BANK_W-1:0] fill_luma_bank;
  logic       [        BANKS-1:0] fill_luma_banks;
  logic       [  LUMA_ADDR_W-1:0] fill_luma_addr;
  logic       [       SLOT_W-1:0] fill_luma_data;
  logic       [       SLOT_W-1:0] fill_luma_mask;
  logic                           fill_chroma_write;
  logic       [       BANK_W-1:0] fill_chroma_bank;
  logic       [        BANKS-1:0] fill_chroma_banks;
  logic       [CHROMA_ADDR_W-1:0] fill_chroma_addr;
  logic       [       SLOT_W-1:0] fill_chroma_data;
  logic       [       SLOT_W-1:0] fill_chroma_mask;
  logic                           fill_dec_write;
  logic       [       BANK_W-1:0] fill_dec_bank;
  logic       [   DEC_ADDR_W-1:0] fill_dec_addr;
  logic       [   DEC_SLOT_W-1:0] fill_dec_data;
  ring_tail_t                     tail;
  logic       [    PIC_DIM_W-1:0] tail_line;
  logic       [    PIC_DIM_W-1:0] tail_next_line;
  logic       [  GROUP_INDEX_W:0] tail_groups_left;
  logic       [        SLOTS-1:0] luma_filled;
  logic       [        SLOTS-1:0] chroma_filled;
  logic       [        SLOTS-1:0] release_mask;
  logic       [        SLOTS-1:0] read_hold;
  logic                           fill_wake;
  // verilator lint_off UNUSEDSIGNAL
  // Observed by the bound checker
  logic       [GROUP_COUNT_W-1:0] alloc_count;
  logic       [GROUP_COUNT_W-1:0] tail_count;
  logic                           release_now;
  logic       [GROUP_COUNT_W-1:0] win_luma_issue_count;
  logic       [GROUP_COUNT_W-1:0] win_chroma_issue_count;
  logic       [    PIC_DIM_W-1:0] win_luma_line;
  logic       [    PIC_DIM_W-1:0] win_luma_column;
  logic       [    PIC_DIM_W-1:0] win_chroma_line;
  logic       [    PIC_DIM_W-1:0] win_chroma_column;
  // verilator lint_on UNUSEDSIGNAL

  pav_wcache_fill #(
      .SEARCH_RANGE_X(SEARCH_RANGE_X),
      .DATA_W        (DATA_W)
  ) u_fill (
      .clk                  (clk_gated),
      .rst_n                (rst_n),
      .clear                (clear),
      .run                  (running && geom.inter),
      .geom                 (geom),
      .s3_done              (s3_done),
      .rd_luma              (rd_win_luma),
      .rd_chroma            (rd_win_chroma),
      .read_hold            (read_hold),
      .luma_write           (fill_luma_write),
      .luma_bank            (fill_luma_bank),
      .luma_banks           (fill_luma_banks),
      .luma_addr            (fill_luma_addr),
      .luma_data            (fill_luma_data),
      .luma_mask            (fill_luma_mask),
      .chroma_write         (fill_chroma_write),
      .chroma_bank          (fill_chroma_bank),
      .chroma_banks         (fill_chroma_banks),
      .chroma_addr          (fill_chroma_addr),
      .chroma_data          (fill_chroma_data),
      .chroma_mask          (fill_chroma_mask),
      .dec_write            (fill_dec_write),
      .dec_bank             (fill_dec_bank),
      .dec_addr             (fill_dec_addr),
      .dec_data             (fill_dec_data),
      .tail                 (tail),
      .tail_line            (tail_line),
      .tail_next_line       (tail_next_line),
      .tail_groups_left     (tail_groups_left),
      .luma_filled          (luma_filled),
      .chroma_filled        (chroma_filled),
      .release_mask         (release_mask),
      .wake                 (fill_wake),
      .alloc_count          (alloc_count),
      .tail_count           (tail_count),
      .release_now          (release_now),
      .luma_issue_count     (win_luma_issue_count),
      .chroma_issue_count   (win_chroma_issue_count),
      .luma_request_line    (win_luma_line),
      .luma_request_column  (win_luma_column),
      .chroma_request_line  (win_chroma_line),
      .chroma_request_column(win_chroma_column)
  );

  // ---------------------------------------------------------------------------
  // Window read ports: MC, FME, IME
  // ---------------------------------------------------------------------------

  logic [WIN_PORTS-1:0]                                   port_request;
  logic [WIN_PORTS-1:0]                                   port_chroma;
  logic [WIN_PORTS-1:0][      BANKS-1:0]                  port_need;
  logic [WIN_PORTS-1:0][      BANKS-1:0][LUMA_ADDR_W-1:0] port_addr;
  logic [WIN_PORTS-1:0]                                   port_grant;
  logic [WIN_PORTS-1:0][      BANKS-1:0][     SLOT_W-1:0] port_rdata;
  logic [WIN_PORTS-1:0][      SLOTS-1:0]                  port_hold;
  // verilator lint_off UNUSEDSIGNAL
  // Observed by the bound checker
  logic [WIN_PORTS-1:0]                                   port_issue;
  logic [WIN_PORTS-1:0][      SLOTS-1:0]                  port_issue_slots;
  // verilator lint_on UNUSEDSIGNAL
  logic [WIN_PORTS-1:0]                                   port_busy;
  logic [WIN_PORTS-1:0]                                   port_req_valid;
  logic [WIN_PORTS-1:0]                                   port_req_ready;
  logic [WIN_PORTS-1:0]                                   port_req_chroma;
  logic [WIN_PORTS-1:0][WIN_COORD_W-1:0]                  port_req_x;
  logic [WIN_PORTS-1:0][WIN_COORD_W-1:0]                  port_req_y;
  logic [WIN_PORTS-1:0]                                   port_resp_valid;
  logic [WIN_PORTS-1:0][ WIN_READ_W-1:0]                  port_resp_data;

  assign port_req_valid     = {win_ime.req_valid, win_fme.req_valid, win_mc.req_valid};
  assign port_req_chroma    = {win_ime.req_chroma, win_fme.req_chroma, win_mc.req_chroma};
  assign port_req_x         = {win_ime.req_x, win_fme.req_x, win_mc.req_x};
  assign port_req_y         = {win_ime.req_y, win_fme.req_y, win_mc.req_y};

  assign win_mc.req_ready   = port_req_ready[0];
  assign win_fme.req_ready  = port_req_ready[1];
  assign win_ime.req_ready  = port_req_ready[2];
  assign win_mc.resp_valid  = port_resp_valid[0];
  assign win_fme.resp_valid = port_resp_valid[1];
  assign win_ime.resp_valid = port_resp_valid[2];
  assign win_mc.resp_data   = port_resp_data[0];
  assign win_fme.resp_data  = port_resp_data[1];
  assign win_ime.resp_data  = port_resp_data[2];

  for (genvar port = 0; port < WIN_PORTS; port++) begin : g_port
    pav_wcache_port #(
        .DEC           (1'b0),
        .SEARCH_RANGE_X(SEARCH_RANGE_X)
    ) u_port (
        .clk             (clk_gated),
        .rst_n           (rst_n),
        .clear           (clear),
        .geom            (geom),
        .tail            (tail),
        .tail_line       (tail_line),
        .tail_next_line  (tail_next_line),
        .tail_groups_left(tail_groups_left),
        .luma_filled     (luma_filled),
        .chroma_filled   (chroma_filled),
        .release_mask    (release_mask),
        .req_valid       (port_req_valid[port]),
        .req_ready       (port_req_ready[port]),
        .req_chroma      (port_req_chroma[port]),
        .req_x           ($signed(port_req_x[port])),
        .req_y           ($signed(port_req_y[port])),
        .resp_valid      (port_resp_valid[port]),
        .resp_data       (port_resp_data[port]),
        .bank_request    (port_request[port]),
        .bank_chroma     (port_chroma[port]),
        .bank_need       (port_need[port]),
        .bank_addr       (port_addr[port]),
        .bank_grant      (port_grant[port]),
        .bank_rdata      (port_rdata[port]),
        .hold            (port_hold[port]),
        .issue           (port_issue[port]),
        .issue_slots     (port_issue_slots[port]),
        .busy            (port_busy[port])
    );
  end

  // ---------------------------------------------------------------------------
  // Decimated window port
  // ---------------------------------------------------------------------------

  logic                             dec_request;
  logic                             dec_chroma;
  logic [BANKS-1:0]                 dec_need;
  logic [BANKS-1:0][DEC_ADDR_W-1:0] dec_read_addr;
  logic                             dec_grant;
  logic [BANKS-1:0][DEC_SLOT_W-1:0] dec_rdata;
  logic [SLOTS-1:0]                 dec_hold;
  // verilator lint_off UNUSEDSIGNAL
  // Observed by the bound checker
  logic                             dec_issue;
  logic [SLOTS-1:0]                 dec_issue_slots;
  // verilator lint_on UNUSEDSIGNAL
  logic                             dec_busy;

  pav_wcache_port #(
      .DEC           (1'b1),
      .SEARCH_RANGE_X(SEARCH_RANGE_X)
  ) u_dec_port (
      .clk             (clk_gated),
      .rst_n           (rst_n),
      .clear           (clear),
      .geom            (geom),
      .tail            (tail),
      .tail_line       (tail_line),
      .tail_next_line  (tail_next_line),
      .tail_groups_left(tail_groups_left),
      .luma_filled     (luma_filled),
      .chroma_filled   (chroma_filled),
      .release_mask    (release_mask),
      .req_valid       (dec_ime.req_valid),
      .req_ready       (dec_ime.req_ready),
      .req_chroma      (1'b0),
      .req_x           (dec_ime.req_x),
      .req_y           (dec_ime.req_y),
      .resp_valid      (dec_ime.resp_valid),
      .resp_data       (dec_ime.resp_data),
      .bank_request    (dec_request),
      .bank_chroma     (dec_chroma),
      .bank_need       (dec_need),
      .bank_addr       (dec_read_addr),
      .bank_grant      (dec_grant),
      .bank_rdata      (dec_rdata),
      .hold            (dec_hold),
      .issue           (dec_issue),
      .issue_slots     (dec_issue_slots),
      .busy            (dec_busy)
  );

  assign read_hold = port_hold[0] | port_hold[1] | port_hold[2] | dec_hold;

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  pav_wcache_banks #(
      .SEARCH_RANGE_X(SEARCH_RANGE_X)
  ) u_banks (
      .clk          (clk_gated),
      .rst_n        (rst_n),
      .luma_write   (fill_luma_write),
      .luma_bank    (fill_luma_bank),
      .luma_banks   (fill_luma_banks),
      .luma_addr    (fill_luma_addr),
      .luma_data    (fill_luma_data),
      .luma_mask    (fill_luma_mask),
      .chroma_write (fill_chroma_write),
      .chroma_bank  (fill_chroma_bank),
      .chroma_banks (fill_chroma_banks),
      .chroma_addr  (fill_chroma_addr),
      .chroma_data  (fill_chroma_data),
      .chroma_mask  (fill_chroma_mask),
      .dec_write    (fill_dec_write),
      .dec_bank     (fill_dec_bank),
      .dec_addr     (fill_dec_addr),
      .dec_data     (fill_dec_data),
      .port_request (port_request),
      .port_chroma  (port_chroma),
      .port_need    (port_need),
      .port_addr    (port_addr),
      .port_grant   (port_grant),
      .port_rdata   (port_rdata),
      .dec_request  (dec_request),
      .dec_need     (dec_need),
      .dec_read_addr(dec_read_addr),
      .dec_grant    (dec_grant),
      .dec_rdata    (dec_rdata)
  );

  // ---------------------------------------------------------------------------
  // Clock enable
  // ---------------------------------------------------------------------------

  // A change of S2 or S3 progress wakes the clock, so that its registers follow
  assign enable = frame.frame_start || frame.abort || (start_count != '0) || stage.start ||
                  stage_busy || stage_done || src_wake || fill_wake || (port_busy != '0) ||
                  (port_req_valid != '0) || dec_busy || dec_ime.req_valid ||
                  (progress.s3_done != s3_done) || (progress.s2_done != s2_done) ||
                  (release_next != source_release);

  logic unused;
  assign unused = ^{dec_chroma, progress.fetched, progress.s1_done,
                    progress.s4_done, frame.frame_active, stage.slot, stage.mb.x, stage.mb.y,
                    stage.mb.first_in_row, stage.mb.last_in_row, stage.mb.last_in_frame,
                    frame.cfg.coding.entropy_mode};

endmodule
