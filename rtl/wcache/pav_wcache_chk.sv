// -----------------------------------------------------------------------------
// pav_wcache_chk.sv
// Search window cache assertions, bound into pav_wcache
// -----------------------------------------------------------------------------

module pav_wcache_chk
  import pav_pkg::*;
  import pav_wcache_pkg::*;
#(
    parameter  int SEARCH_RANGE_X = 64,
    parameter  int DATA_W         = 128,
    localparam int SLOTS          = (SEARCH_RANGE_X == 64) ? 20 : 16,
    localparam int RING_GROUPS    = SLOTS / 2,
    localparam int LOCAL_SLOTS    = SLOTS / BANKS,
    localparam int LUMA_ADDR_W    = $clog2(LOCAL_SLOTS * LUMA_ROWS),
    localparam int CHROMA_ADDR_W  = $clog2(LOCAL_SLOTS * CHROMA_ROWS),
    localparam int WIN_PORTS      = 3
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      clear,
    input geom_t                                     geom,
    // Window fill requests
    input logic                                      win_luma_ar_valid,
    input logic                                      win_luma_ar_ready,
    input logic       [       ADDR_W-1:0]            win_luma_ar_addr,
    input logic       [    AXI_LEN_W-1:0]            win_luma_ar_len,
    input logic                                      win_chroma_ar_valid,
    input logic                                      win_chroma_ar_ready,
    input logic       [       ADDR_W-1:0]            win_chroma_ar_addr,
    input logic       [    AXI_LEN_W-1:0]            win_chroma_ar_len,
    input logic       [GROUP_COUNT_W-1:0]            alloc_count,
    input logic       [GROUP_COUNT_W-1:0]            tail_count,
    input logic       [GROUP_COUNT_W-1:0]            win_luma_issue_count,
    input logic       [GROUP_COUNT_W-1:0]            win_chroma_issue_count,
    input logic       [    PIC_DIM_W-1:0]            win_luma_line,
    input logic       [    PIC_DIM_W-1:0]            win_luma_column,
    input logic       [    PIC_DIM_W-1:0]            win_chroma_line,
    input logic       [    PIC_DIM_W-1:0]            win_chroma_column,
    // Source fetch requests
    input logic                                      src_luma_ar_valid,
    input logic                                      src_luma_ar_ready,
    input logic       [       ADDR_W-1:0]            src_luma_ar_addr,
    input logic       [    AXI_LEN_W-1:0]            src_luma_ar_len,
    input logic                                      src_chroma_ar_valid,
    input logic                                      src_chroma_ar_ready,
    input logic       [       ADDR_W-1:0]            src_chroma_ar_addr,
    input logic       [    AXI_LEN_W-1:0]            src_chroma_ar_len,
    input logic       [    PIC_DIM_W-1:0]            src_luma_line,
    input logic       [    PIC_DIM_W-1:0]            src_luma_column,
    input logic       [    PIC_DIM_W-1:0]            src_chroma_line,
    input logic       [    PIC_DIM_W-1:0]            src_chroma_column,
    input logic                                      src_luma_reserve_ok,
    input logic                                      src_chroma_reserve_ok,
    // Ring
    input ring_tail_t                                tail,
    input logic       [        SLOTS-1:0]            luma_filled,
    input logic       [        SLOTS-1:0]            chroma_filled,
    input logic                                      release_now,
    input logic                                      fill_luma_write,
    input logic       [       BANK_W-1:0]            fill_luma_bank,
    input logic       [        BANKS-1:0]            fill_luma_banks,
    input logic       [  LUMA_ADDR_W-1:0]            fill_luma_addr,
    input logic                                      fill_chroma_write,
    input logic       [       BANK_W-1:0]            fill_chroma_bank,
    input logic       [        BANKS-1:0]            fill_chroma_banks,
    input logic       [CHROMA_ADDR_W-1:0]            fill_chroma_addr,
    // Read ports
    input logic       [    WIN_PORTS-1:0]            port_issue,
    input logic       [    WIN_PORTS-1:0]            port_request,
    input logic       [    WIN_PORTS-1:0]            port_grant,
    input logic       [    WIN_PORTS-1:0][BANKS-1:0] port_need,
    input logic       [    WIN_PORTS-1:0]            port_chroma,
    input logic       [    WIN_PORTS-1:0][SLOTS-1:0] port_issue_slots,
    input logic                                      dec_issue,
    input logic       [        SLOTS-1:0]            dec_issue_slots,
    // Fetch stage
    input logic                                      stage_start,
    input logic                                      stage_busy,
    input logic                                      stage_done,
    input logic       [   MB_INDEX_W-1:0]            stage_index,
    input logic       [     MB_INDEX_W:0]            fetched
);

  localparam int BEAT_BYTES = DATA_W / 8;

  // Slot of a fill write from its bank and address
  function automatic int fill_slot(input int bank, input int addr, input int rows);
    return (addr / rows) * BANKS + bank;
  endfunction

  // Distance of a slot's group from the tail, in ring order
  // Signals are passed in, because a function body that reads module signals
  // may see them after the clock edge in a four-state simulator
  function automatic int ring_distance(input int slot, input int tail_group);
    return (slot / 2 - tail_group + RING_GROUPS) % RING_GROUPS;
  endfunction

  function automatic int resident(input logic [GROUP_COUNT_W-1:0] allocated,
                                  input logic [GROUP_COUNT_W-1:0] released);
    logic [GROUP_COUNT_W-1:0] groups;
    groups = allocated - released;
    return int'(groups);
  endfunction

  function automatic int tail_slot(input int tail_group);
    return 2 * tail_group;
  endfunction

  function automatic int burst_bytes(input logic [AXI_LEN_W-1:0] len);
    return (int'(len) + 1) * BEAT_BYTES;
  endfunction

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  property request_held(valid, ready, addr, len);
    @(posedge clk) disable iff (!rst_n || clear) !clear && valid && !ready |=> valid && $stable(
        addr
    ) && $stable(
        len
    );
  endproperty

  // verilator lint_off UNUSEDSIGNAL
  // Only the offset inside the 64-byte block matters
  property inside_boundary(logic valid, logic [ADDR_W-1:0] addr, logic [AXI_LEN_W-1:0] len);
    @(posedge clk) disable iff (!rst_n) valid |-> (int'(addr[5:0]) + burst_bytes(
        len
    ) <= BURST_BOUNDARY_BYTES);
  endproperty
  // verilator lint_on UNUSEDSIGNAL

  a_win_luma_held :
  assert property (request_held(
      win_luma_ar_valid, win_luma_ar_ready, win_luma_ar_addr, win_luma_ar_len
  ));
  a_win_chroma_held :
  assert property (request_held(
      win_chroma_ar_valid, win_chroma_ar_ready, win_chroma_ar_addr, win_chroma_ar_len
  ));
  a_src_luma_held :
  assert property (request_held(
      src_luma_ar_valid, src_luma_ar_ready, src_luma_ar_addr, src_luma_ar_len
  ));
  a_src_chroma_held :
  assert property (request_held(
      src_chroma_ar_valid, src_chroma_ar_ready, src_chroma_ar_addr, src_chroma_ar_len
  ));

  a_win_luma_boundary :
  assert property (inside_boundary(win_luma_ar_valid, win_luma_ar_addr, win_luma_ar_len));
  a_win_chroma_boundary :
  assert property (inside_boundary(win_chroma_ar_valid, win_chroma_ar_addr, win_chroma_ar_len));
  a_src_luma_boundary :
  assert property (inside_boundary(src_luma_ar_valid, src_luma_ar_addr, src_luma_ar_len));
  a_src_chroma_boundary :
  assert property (inside_boundary(src_chroma_ar_valid, src_chroma_ar_addr, src_chroma_ar_len));

  // A window burst is requested only for a group whose slots are allocated
  a_win_luma_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_luma_ar_valid |-> (win_luma_issue_count < alloc_count));
  a_win_chroma_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_chroma_ar_valid |-> (win_chroma_issue_count < alloc_count));

  // A source burst is requested only with landing space for all its beats
  a_src_luma_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) src_luma_ar_valid |-> src_luma_reserve_ok);
  a_src_chroma_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      src_chroma_ar_valid |-> src_chroma_reserve_ok);

  // Reference reads inside the coded picture
  a_win_luma_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_luma_ar_valid |-> (win_luma_line < geom.coded_height) &&
      (int'(win_luma_column) + burst_bytes(
      win_luma_ar_len
  ) <= int'(geom.coded_width)));
  a_win_chroma_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_chroma_ar_valid |-> (int'(win_chroma_line) < int'(geom.coded_height) / 2) &&
      (int'(win_chroma_column) + burst_bytes(
      win_chroma_ar_len
  ) <= int'(geom.coded_width)));

  // Source reads inside the picture, the last beat starting at a picture column
  a_src_luma_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      src_luma_ar_valid |-> (src_luma_line < geom.height) &&
      (int'(src_luma_column) + burst_bytes(
      src_luma_ar_len
  ) - BEAT_BYTES < int'(geom.width)));
  a_src_chroma_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      src_chroma_ar_valid |-> (int'(src_chroma_line) < int'(geom.height) / 2) &&
      (int'(src_chroma_column) + burst_bytes(
      src_chroma_ar_len
  ) - BEAT_BYTES < int'(geom.width)));

  // ---------------------------------------------------------------------------
  // Ring
  // ---------------------------------------------------------------------------

  // Only slots whose group is allocated and not yet filled are written
  a_luma_refill :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      fill_luma_write |->
      !luma_filled[fill_slot(
      int'(fill_luma_bank), int'(fill_luma_addr), LUMA_ROWS
  )] && (ring_distance(
      fill_slot(int'(fill_luma_bank), int'(fill_luma_addr), LUMA_ROWS), int'(tail.slot_group)
  ) < resident(
      alloc_count, tail_count
  )));
  a_chroma_refill :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      fill_chroma_write |->
      !chroma_filled[fill_slot(
      int'(fill_chroma_bank), int'(fill_chroma_addr), CHROMA_ROWS
  )] && (ring_distance(
      fill_slot(int'(fill_chroma_bank), int'(fill_chroma_addr), CHROMA_ROWS), int'(tail.slot_group)
  ) < resident(
      alloc_count, tail_count
  )));

  // The registered fill banks of the arbitration are the decoded write banks
  a_luma_fill_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_luma_banks == (fill_luma_write ? BANKS'(1) << fill_luma_bank : '0));
  a_chroma_fill_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_chroma_banks == (fill_chroma_write ? BANKS'(1) << fill_chroma_bank : '0));

  // Released groups were filled in both planes
  a_release_filled :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      release_now |-> luma_filled[tail_slot(
      int'(tail.slot_group)
  )] && chroma_filled[tail_slot(
      int'(tail.slot_group)
  )] && (alloc_count != tail_count));

  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) resident(
      alloc_count, tail_count
  ) <= RING_GROUPS);

  // No read is issued to a slot that is not filled
  for (genvar port = 0; port < WIN_PORTS; port++) begin : g_port
    a_read_filled :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        port_issue[port] |->
        ((port_issue_slots[port] & ~(port_chroma[port] ? chroma_filled : luma_filled)) == '0));
  end

  a_dec_read_filled :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      dec_issue |-> ((dec_issue_slots & ~luma_filled) == '0));

  // ---------------------------------------------------------------------------
  // Bank arbitration
  // ---------------------------------------------------------------------------

  localparam int MC_PORT = 0;
  localparam int FME_PORT = 1;
  localparam int IME_PORT = 2;

  // A bank of a plane has one user per cycle, a fill write or one read
  for (genvar port = 0; port < WIN_PORTS; port++) begin : g_grant
    a_grant_requested :
    assert property (@(posedge clk) disable iff (!rst_n) port_grant[port] |-> port_request[port]);
    a_grant_after_fill :
    assert property (@(posedge clk) disable iff (!rst_n) port_grant[port] |->
        ((port_need[port] & (port_chroma[port] ? fill_chroma_banks : fill_luma_banks)) == '0));
    for (genvar other = port + 1; other < WIN_PORTS; other++) begin : g_other
      a_grant_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
          port_grant[port] && port_grant[other] && (port_chroma[port] == port_chroma[other]) |->
          ((port_need[port] & port_need[other]) == '0));
    end
  end

  // The integer search is never refused for a later port
  a_ime_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_request[IME_PORT] && !port_grant[IME_PORT] |->
      ((port_need[IME_PORT] & (port_chroma[IME_PORT] ? fill_chroma_banks : fill_luma_banks)) !=
       '0));

  // Both orders of the two later ports are used
  cover property (@(posedge clk) rst_n && port_request[MC_PORT] && port_request[FME_PORT] &&
                  port_grant[MC_PORT] && !port_grant[FME_PORT]);
  cover property (@(posedge clk) rst_n && port_request[MC_PORT] && port_request[FME_PORT] &&
                  port_grant[FME_PORT] && !port_grant[MC_PORT]);

  // ---------------------------------------------------------------------------
  // Fetch stage
  // ---------------------------------------------------------------------------

  a_done_when_fetched :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      stage_done |-> (fetched > (MB_INDEX_W + 1)'(stage_index)));
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n || clear) stage_done |=> !stage_done);
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || clear) stage_start |-> !stage_busy);

  logic unused;
  assign unused = ^{geom, tail};

endmodule

bind pav_wcache pav_wcache_chk #(
    .SEARCH_RANGE_X(SEARCH_RANGE_X),
    .DATA_W        (DATA_W)
) u_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .clear                 (clear),
    .geom                  (geom),
    .win_luma_ar_valid     (rd_win_luma.ar_valid),
    .win_luma_ar_ready     (rd_win_luma.ar_ready),
    .win_luma_ar_addr      (rd_win_luma.ar_addr),
    .win_luma_ar_len       (rd_win_luma.ar_len),
    .win_chroma_ar_valid   (rd_win_chroma.ar_valid),
    .win_chroma_ar_ready   (rd_win_chroma.ar_ready),
    .win_chroma_ar_addr    (rd_win_chroma.ar_addr),
    .win_chroma_ar_len     (rd_win_chroma.ar_len),
    .alloc_count           (alloc_count),
    .tail_count            (tail_count),
    .win_luma_issue_count  (win_luma_issue_count),
    .win_chroma_issue_count(win_chroma_issue_count),
    .win_luma_line         (win_luma_line),
    .win_luma_column       (win_luma_column),
    .win_chroma_line       (win_chroma_line),
    .win_chroma_column     (win_chroma_column),
    .src_luma_ar_valid     (rd_src_luma.ar_valid),
    .src_luma_ar_ready     (rd_src_luma.ar_ready),
    .src_luma_ar_addr      (rd_src_luma.ar_addr),
    .src_luma_ar_len       (rd_src_luma.ar_len),
    .src_chroma_ar_valid   (rd_src_chroma.ar_valid),
    .src_chroma_ar_ready   (rd_src_chroma.ar_ready),
    .src_chroma_ar_addr    (rd_src_chroma.ar_addr),
    .src_chroma_ar_len     (rd_src_chroma.ar_len),
    .src_luma_line         (src_luma_line),
    .src_luma_column       (src_luma_column),
    .src_chroma_line       (src_chroma_line),
    .src_chroma_column     (src_chroma_column),
    .src_luma_reserve_ok   (src_luma_reserve_ok),
    .src_chroma_reserve_ok (src_chroma_reserve_ok),
    .tail                  (tail),
    .luma_filled           (luma_filled),
    .chroma_filled         (chroma_filled),
    .release_now           (release_now),
    .fill_luma_write       (fill_luma_write),
    .fill_luma_bank        (fill_luma_bank),
    .fill_luma_banks       (fill_luma_banks),
    .fill_luma_addr        (fill_luma_addr),
    .fill_chroma_write     (fill_chroma_write),
    .fill_chroma_bank      (fill_chroma_bank),
    .fill_chroma_banks     (fill_chroma_banks),
    .fill_chroma_addr      (fill_chroma_addr),
    .port_issue            (port_issue),
    .port_request          (port_request),
    .port_grant            (port_grant),
    .port_need             (port_need),
    .port_chroma           (port_chroma),
    .port_issue_slots      (port_issue_slots),
    .dec_issue             (dec_issue),
    .dec_issue_slots       (dec_issue_slots),
    .stage_start           (stage.start),
    .stage_busy            (stage_busy),
    .stage_done            (stage_done),
    .stage_index           (stage_index),
    .fetched               (fetched)
);
