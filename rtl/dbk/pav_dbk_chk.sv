// -----------------------------------------------------------------------------
// pav_dbk_chk.sv
// Assertions of the deblocking unit
// -----------------------------------------------------------------------------

module pav_dbk_chk
  import pav_pkg::*;
  import pav_dbk_pkg::*;
#(
    parameter int DATA_W = 128
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      abort,
    input logic                      start,
    input logic                      done,
    input logic                      busy,
    input logic                      slot,
    input logic                      row_valid,
    input logic [MB_ROW_INDEX_W-1:0] row,
    input logic                      info_valid,
    input logic                      recon_slot,
    input logic                      aw_valid,
    input logic                      aw_ready,
    input logic [        ADDR_W-1:0] aw_addr,
    input logic [     AXI_LEN_W-1:0] aw_len,
    input logic                      w_valid,
    input logic                      w_ready,
    input logic [        DATA_W-1:0] w_data,
    input logic                      w_last,
    input logic                      wr_idle,
    input logic                      last_in_frame,
    input logic                      item_push,
    input logic [  ITEM_COUNT_W-1:0] item_count,
    input logic                      out_write,
    input logic                      out_ready,
    input logic                      out_wait,
    input logic                      writer_quiet,
    input logic                      gate_enable,
    input logic                      filter_busy,
    input logic                      verdict_valid,
    input logic                      verdict_slot,
    input logic                      verdict_check,
    input logic                      verdict_match,
    input logic                      start_check,
    input logic                      start_slot
);

  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int BOUNDARY = BURST_BOUNDARY_BYTES;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Stage handshake
  // ---------------------------------------------------------------------------
  a_start_when_idle :
  assert property (start |-> !busy);

  a_done_when_busy :
  assert property (done |-> busy);

  a_done_one_cycle :
  assert property (done |=> !done);

  a_last_done_after_responses :
  assert property (done && last_in_frame |-> wr_idle);

  // The transform never writes the entry being deblocked
  a_entry_not_overwritten :
  assert property (busy && (row_valid || info_valid) |-> recon_slot != slot);

  a_row_in_entry :
  assert property (row_valid |-> int'(row) < MB_ROWS);

  // Every filter write-back has landed before the output step reads samples
  a_filter_drained_before_output :
  assert property (out_wait |-> !filter_busy);

  // ---------------------------------------------------------------------------
  // Write client
  // ---------------------------------------------------------------------------
  a_aw_held :
  assert property (aw_valid && !aw_ready && !abort |=> aw_valid);

  a_aw_stable :
  assert property (aw_valid && !aw_ready && !abort |=> $stable(aw_addr) && $stable(aw_len));

  a_w_held :
  assert property (w_valid && !w_ready && !abort |=> w_valid);

  a_w_stable :
  assert property (w_valid && !w_ready && !abort |=> $stable(w_data) && $stable(w_last));

  a_burst_in_boundary :
  assert property (aw_valid |-> (int'(aw_addr[5:0]) + (int'(aw_len) + 1) * BEAT_BYTES) <= BOUNDARY);

  a_burst_row_length :
  assert property (aw_valid |-> (int'(aw_len) + 1) * BEAT_BYTES inside {ROW_BYTES, 2 * ROW_BYTES});

  a_no_write_on_abort :
  assert property (abort |=> !aw_valid && !w_valid);

  // ---------------------------------------------------------------------------
  // Output buffer and items
  // ---------------------------------------------------------------------------
  a_item_room :
  assert property (item_push |-> int'(item_count) < ITEM_DEPTH);

  a_output_after_interlock :
  assert property (out_wait && !out_ready |=> !out_write);

  // ---------------------------------------------------------------------------
  // CABAC I_PCM verdict
  // ---------------------------------------------------------------------------
  logic [1:0] verdict_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      verdict_seen <= '0;
    end else begin
      if (info_valid) verdict_seen[recon_slot] <= 1'b0;
      if (verdict_valid) verdict_seen[verdict_slot] <= 1'b1;
    end
  end

  a_verdict_on_flagged_entry :
  assert property (verdict_valid |-> verdict_check && verdict_match && !(info_valid && recon_slot
      == verdict_slot));

  a_no_start_before_verdict :
  assert property (start && start_check |-> verdict_seen[start_slot]);

  a_gate_open_while_writing :
  assert property (!writer_quiet || busy |-> gate_enable);

endmodule

bind pav_dbk pav_dbk_chk #(
    .DATA_W(DATA_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .abort(frame.abort),
    .start(stage.start),
    .done(stage.done),
    .busy(stage.busy),
    .slot(slot_q),
    .row_valid(recon.row_valid),
    .row(recon.row),
    .info_valid(recon.info_valid),
    .recon_slot(recon.slot),
    .aw_valid(wr.aw_valid),
    .aw_ready(wr.aw_ready),
    .aw_addr(wr.aw_addr),
    .aw_len(wr.aw_len),
    .w_valid(wr.w_valid),
    .w_ready(wr.w_ready),
    .w_data(wr.w_data),
    .w_last(wr.w_last),
    .wr_idle(wr.idle),
    .last_in_frame(mb_q.last_in_frame),
    .item_push(item_push),
    .item_count(item_count),
    .out_write(|buf_write),
    .out_ready(out_ready),
    .out_wait(state == ST_OUT_WAIT),
    .writer_quiet(writer_quiet),
    .gate_enable(gate_enable),
    .filter_busy  (filter_valid_q || u_filter.s1_valid || u_filter.s2_valid ||
                   u_filter.s3_valid || wb_valid),
    .verdict_valid(verdict.valid),
    .verdict_slot(verdict.index[0]),
    .verdict_check(entry_info[verdict.index[0]].pcm_check),
    .verdict_match(entry_info[verdict.index[0]].pos.index == verdict.index),
    .start_check(entry_info[stage.slot].pcm_check),
    .start_slot(stage.slot)
);
