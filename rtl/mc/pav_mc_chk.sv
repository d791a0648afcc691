// -----------------------------------------------------------------------------
// pav_mc_chk.sv
// Assertions of motion compensation, bound into pav_mc
// -----------------------------------------------------------------------------

module pav_mc_chk
  import pav_pkg::*;
  import pav_mc_pkg::*;
#(
    parameter int SEARCH_RANGE_X = 64
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             abort,
    input logic                             idle,
    input logic                             stage_start,
    input logic                             stage_done,
    input logic                             decision_valid,
    input logic                             mc_taken,
    input logic                             decided_inter,
    input mb_type_e                         decided_type,
    input mv_t         [               3:0] decided_vectors,
    input logic                             req_valid,
    input logic                             req_ready,
    input logic                             req_chroma,
    input logic signed [   WIN_COORD_W-1:0] req_x,
    input logic signed [   WIN_COORD_W-1:0] req_y,
    input logic                             resp_valid,
    input logic                             feed_active,
    input logic        [   OUT_COUNT_W-1:0] pending,
    input logic                             out_push,
    input logic                             out_full,
    input logic                             luma_valid,
    input logic                             chroma_valid,
    input logic                             pred_valid,
    input logic                             pred_ready,
    input logic        [MB_ROW_INDEX_W-1:0] pred_row,
    input logic        [         ROW_W-1:0] pred_data,
    input logic                             pred_last
);

  localparam int RANGE_Y = 32;
  localparam int QUARTER = 4;
  localparam logic signed [MV_W-1:0] LIMIT_X = MV_W'(QUARTER * SEARCH_RANGE_X);
  localparam logic signed [MV_W-1:0] LIMIT_Y = MV_W'(QUARTER * RANGE_Y);
  localparam int OUTSTANDING_W = 8;
  localparam logic [OUT_COUNT_W-1:0] OUT_LIMIT = OUT_COUNT_W'(OUT_DEPTH);
  localparam logic [MB_ROW_INDEX_W-1:0] ROW_END = MB_ROW_INDEX_W'(MB_ROWS);
  localparam logic [MB_ROWS-1:0] ROW_FIRST_BIT = MB_ROWS'(1);

  default clocking cb @(posedge clk);
  endclocking

  // An abort drops the macroblock with its reads and rows
  default disable iff (!rst_n || abort);

  // ---------------------------------------------------------------------------
  // Rows of the macroblock
  // ---------------------------------------------------------------------------

  logic               taken_inter;
  logic [MB_ROWS-1:0] rows_seen;
  logic [MB_ROWS-1:0] row_bit;

  assign row_bit = ROW_FIRST_BIT << pred_row;

  always_ff @(posedge clk) begin
    if (!rst_n || abort || stage_start) begin
      taken_inter <= 1'b0;
      rows_seen   <= '0;
    end else begin
      if (mc_taken) taken_inter <= decided_inter;
      if (pred_valid && pred_ready) rows_seen <= rows_seen | row_bit;
    end
  end

  // Window reads not yet answered
  logic [OUTSTANDING_W-1:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(req_valid && req_ready) -
          OUTSTANDING_W'(resp_valid);
    end
  end

  function automatic logic in_range(input mv_t vector);
    return (vector.x >= -LIMIT_X) && (vector.x <= LIMIT_X) && (vector.y >= -LIMIT_Y) &&
        (vector.y <= LIMIT_Y);
  endfunction

  function automatic logic partitions_agree(input mb_type_e mb_type, input mv_t [3:0] vectors);
    case (mb_type)
      MB_P_SKIP, MB_P_16X16:
      return (vectors[0] == vectors[1]) && (vectors[0] == vectors[2]) && (vectors[0] == vectors[3]);
      MB_P_16X8: return (vectors[0] == vectors[1]) && (vectors[2] == vectors[3]);
      MB_P_8X16: return (vectors[0] == vectors[2]) && (vectors[1] == vectors[3]);
      MB_P_8X8, MB_I_16X16, MB_I_4X4, MB_I_PCM: return 1'b1;
      default: return 1'b1;
    endcase
  endfunction

  // verilog_format: off

  // ---------------------------------------------------------------------------
  // Stage and decision handshakes
  // ---------------------------------------------------------------------------

  a_start_idle:    assert property (stage_start |-> idle);

  a_done_pulse:    assert property (stage_done |=> !stage_done);

  a_taken_valid:   assert property (mc_taken |-> decision_valid);

  a_taken_once:    assert property (mc_taken |=> !mc_taken until_with stage_start);

  a_vectors_range: assert property (mc_taken && decided_inter |->
      in_range(decided_vectors[0]) && in_range(decided_vectors[1]) &&
      in_range(decided_vectors[2]) && in_range(decided_vectors[3]));

  // One vector per partition, repeated in each of its quadrants
  a_vectors_partition: assert property (mc_taken |->
      partitions_agree(decided_type, decided_vectors));

  // ---------------------------------------------------------------------------
  // Window reads
  // ---------------------------------------------------------------------------

  a_req_held:      assert property (!abort && req_valid && !req_ready |=>
      req_valid && $stable(req_chroma) && $stable(req_x) && $stable(req_y));

  a_req_busy:      assert property (req_valid |-> !idle);

  a_resp_expected: assert property (resp_valid |-> (outstanding != '0) && feed_active);

  // ---------------------------------------------------------------------------
  // Prediction rows
  // ---------------------------------------------------------------------------

  a_pending_bound: assert property (pending <= OUT_LIMIT);

  a_out_room:      assert property (out_push |-> !out_full);

  a_out_single:    assert property (!(luma_valid && chroma_valid));

  a_pred_held:     assert property (!abort && pred_valid && !pred_ready |=>
      pred_valid && $stable(pred_row) && $stable(pred_data) && $stable(pred_last));

  a_pred_row:      assert property (pred_valid |-> (pred_row < ROW_END));

  a_pred_inter:    assert property (pred_valid |-> taken_inter);

  a_pred_once:     assert property (pred_valid |-> ((rows_seen & row_bit) == '0));

  a_pred_last:     assert property (pred_valid |->
      (pred_last == ((rows_seen | row_bit) == {MB_ROWS{1'b1}})));

  a_done_rows:     assert property (stage_done |->
      (rows_seen == (taken_inter ? {MB_ROWS{1'b1}} : '0)));

  a_done_empty:    assert property (stage_done |->
      (outstanding == '0) && (pending == '0) && !pred_valid);

  // verilog_format: on

endmodule

bind pav_mc pav_mc_chk #(
    .SEARCH_RANGE_X(SEARCH_RANGE_X)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .abort          (frame.abort),
    .idle           (state == ST_IDLE),
    .stage_start    (stage.start),
    .stage_done     (stage.done),
    .decision_valid (decision.valid),
    .mc_taken       (decision.mc_taken),
    .decided_inter  (decided_inter),
    .decided_type   (decision.decision.mb_type),
    .decided_vectors(decision.decision.vectors),
    .req_valid      (win.req_valid),
    .req_ready      (win.req_ready),
    .req_chroma     (win.req_chroma),
    .req_x          (win.req_x),
    .req_y          (win.req_y),
    .resp_valid     (win.resp_valid),
    .feed_active    (feed_active),
    .pending        (pending),
    .out_push       (out_push),
    .out_full       (out_full),
    .luma_valid     (luma_valid),
    .chroma_valid   (chroma_valid),
    .pred_valid     (pred.valid),
    .pred_ready     (pred.ready),
    .pred_row       (pred_row),
    .pred_data      (pred_data),
    .pred_last      (pred.last)
);
