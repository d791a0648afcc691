// -----------------------------------------------------------------------------
// pav_ime_chk.sv
// Handshake and invariant checks for integer motion estimation
// -----------------------------------------------------------------------------

module pav_ime_chk
  import pav_pkg::*;
#(
    parameter int SEARCH_RANGE_X = 64
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              start,
    input logic                              idle,
    input logic                              done,
    input logic                              abort,
    input logic                              requests_stop,
    input logic                              win_req_valid,
    input logic                              win_req_ready,
    input logic signed [    WIN_COORD_W-1:0] win_req_x,
    input logic signed [    WIN_COORD_W-1:0] win_req_y,
    input logic                              win_resp_valid,
    input logic        [                5:0] window_outstanding,
    input logic                              src_req_valid,
    input logic                              src_req_ready,
    input logic        [ MB_ROW_INDEX_W-1:0] src_req_row,
    input logic                              src_resp_valid,
    input logic        [                5:0] source_outstanding,
    input logic                              dec_req_valid,
    input logic                              dec_req_ready,
    input logic signed [    WIN_COORD_W-1:0] dec_req_x,
    input logic signed [    WIN_COORD_W-1:0] dec_req_y,
    input logic                              dec_resp_valid,
    input logic        [                5:0] coarse_outstanding,
    input logic                              coarse_stop,
    input logic                              fifo_push,
    input logic                              fifo_pop,
    input logic                              fifo_full,
    input logic                              drain_start,
    input logic                              select_busy,
    input mv_t         [     PARTITIONS-1:0] vectors0,
    input mv_t         [     PARTITIONS-1:0] vectors1,
    input logic                              result_valid,
    input logic                              result_restricted,
    input logic                              result_early_skip,
    input logic        [REFRESH_LIMIT_W-1:0] result_limit_x,
    input mv_t         [     PARTITIONS-1:0] result_vectors
);

  localparam int LIMIT_X = 4 * SEARCH_RANGE_X;
  localparam int LIMIT_Y = 4 * 32;

  function automatic logic in_range(input mv_t [PARTITIONS-1:0] vectors);
    for (int part = 0; part < PARTITIONS; part++) begin
      if (int'(vectors[part].x) > LIMIT_X || int'(vectors[part].x) < -LIMIT_X ||
          int'(vectors[part].y) > LIMIT_Y || int'(vectors[part].y) < -LIMIT_Y) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Every vector of a macroblock left of the refresh column meets its limit
  function automatic logic within_refresh(input logic [REFRESH_LIMIT_W-1:0] limit_x,
                                          input mv_t [PARTITIONS-1:0] vectors);
    for (int part = 0; part < PARTITIONS; part++) begin
      if (int'(vectors[part].x) > 4 * int'($signed(limit_x))) return 1'b0;
    end
    return 1'b1;
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Stage handshake
  // ---------------------------------------------------------------------------

  a_start_when_idle :
  assert property (start |-> idle);
  a_done_one_cycle :
  assert property (done |=> !done);
  a_done_leaves :
  assert property (done |-> idle);

  // ---------------------------------------------------------------------------
  // Read ports: requests held until taken, responses only when owed
  // ---------------------------------------------------------------------------

  a_win_hold :
  assert property (win_req_valid && !win_req_ready && !requests_stop && !abort
                                |=> win_req_valid && $stable(
      win_req_x
  ) && $stable(
      win_req_y
  ));
  a_src_hold :
  assert property (src_req_valid && !src_req_ready && !requests_stop && !abort
                                |=> src_req_valid && $stable(
      src_req_row
  ));
  a_dec_hold :
  assert property (dec_req_valid && !dec_req_ready && !coarse_stop && !abort
                                |=> dec_req_valid && $stable(
      dec_req_x
  ) && $stable(
      dec_req_y
  ));

  a_win_owed :
  assert property (win_resp_valid |-> window_outstanding != '0);
  a_src_owed :
  assert property (src_resp_valid |-> source_outstanding != '0);
  a_dec_owed :
  assert property (dec_resp_valid |-> coarse_outstanding != '0);

  // Nothing is left in flight when the unit goes idle
  a_idle_quiet :
  assert property (idle |-> window_outstanding == '0 && source_outstanding == '0 &&
                                  coarse_outstanding == '0);

  // ---------------------------------------------------------------------------
  // Row FIFO and selection
  // ---------------------------------------------------------------------------

  a_fifo_room :
  assert property (fifo_push && fifo_full |-> fifo_pop);
  a_drain_alone :
  assert property (drain_start |-> !select_busy);

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  a_range0 :
  assert property (done |-> in_range(vectors0));
  a_range1 :
  assert property (done |-> in_range(vectors1));
  a_refresh_limit :
  assert property (result_valid && result_restricted |-> !result_early_skip && within_refresh(
      result_limit_x, result_vectors
  ));

endmodule

bind pav_ime pav_ime_chk #(
    .SEARCH_RANGE_X(SEARCH_RANGE_X)
) u_pav_ime_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .start             (stage.start),
    .idle              (state == S_IDLE),
    .done              (stage.done),
    .abort             (frame.abort),
    .requests_stop     (requests_stop),
    .win_req_valid     (win.req_valid),
    .win_req_ready     (win.req_ready),
    .win_req_x         (win.req_x),
    .win_req_y         (win.req_y),
    .win_resp_valid    (win.resp_valid),
    .window_outstanding(window_outstanding),
    .src_req_valid     (src.req_valid),
    .src_req_ready     (src.req_ready),
    .src_req_row       (src.req_row),
    .src_resp_valid    (src.resp_valid),
    .source_outstanding(source_outstanding),
    .dec_req_valid     (dec.req_valid),
    .dec_req_ready     (dec.req_ready),
    .dec_req_x         (dec.req_x),
    .dec_req_y         (dec.req_y),
    .dec_resp_valid    (dec.resp_valid),
    .coarse_outstanding(u_coarse.outstanding),
    .coarse_stop       (coarse_stop),
    .fifo_push         (reference_valid),
    .fifo_pop          (u_refine.pull),
    .fifo_full         (u_refine.fifo_full),
    .drain_start       (drain_start),
    .select_busy       (select_busy),
    .vectors0          (out.entry[0].vectors),
    .vectors1          (out.entry[1].vectors),
    .result_valid      (state == S_OUTPUT),
    .result_restricted (result.restricted),
    .result_early_skip (result.early_skip),
    .result_limit_x    (result.limit_x),
    .result_vectors    (result.vectors)
);
