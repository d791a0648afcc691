// -----------------------------------------------------------------------------
// pav_ec_chk.sv
// Entropy coder handshake and invariant assertions
// -----------------------------------------------------------------------------

module pav_ec_chk
  import pav_pkg::*;
  import pav_ec_pkg::*;
#(
    parameter int DATA_W = 128
) (
    input logic                               clk_gated,
    input logic                               rst_n,
    input logic                               clear,
    // Internal streams
    input logic                               job_valid,
    input logic                               job_ready,
    input walk_job_t                          job,
    input logic                               element_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the bit offset within a byte is checked
    input logic         [                5:0] pack_fill,
    // verilator lint_on UNUSEDSIGNAL
    input logic                               element_ready,
    input element_t                           element,
    input logic                               word_valid,
    input logic                               word_ready,
    input word_t                              word,
    input logic                               group_valid,
    input logic                               group_ready,
    input group_t                             group,
    input logic                               record_push,
    input logic                               record_full,
    input logic                               record_pop,
    input logic                               record_empty,
    input logic                               level_push,
    input logic                               level_full,
    input logic                               level_pop,
    input logic                               level_empty,
    // The adjusted flag needs no check
    // verilator lint_off UNUSEDSIGNAL
    input level_entry_t                       level_push_data,
    // verilator lint_on UNUSEDSIGNAL
    // Frame and syntax buffer
    input logic                               frame_start,
    input logic                               frame_idle,
    input logic                               writer_aborting,
    input logic                               cabac,
    input logic                               cavlc_enable,
    input logic                               cabac_enable,
    input logic                               coder_init,
    input logic         [CTX_INIT_TYPE_W-1:0] init_type,
    input logic                               coder_init_done,
    input logic                               bin_valid,
    input logic                               bin_ready,
    input bin_t                               bin,
    input logic                               coder_valid,
    input logic                               coder_ready,
    input element_t                           coder_element,
    input logic                               tail_valid,
    input logic                               hdr_commit,
    input logic                               delta_expected,
    input logic                               delta_flag,
    input logic                               stage_start,
    input logic                               stage_busy,
    input logic                               mb_start,
    input logic         [     MB_INDEX_W-1:0] head_index,
    input logic         [     MB_INDEX_W-1:0] stage_index,
    input logic         [                1:0] free_slots,
    // Ring and AXI write client
    input logic         [         ADDR_W-1:0] ring_base,
    input logic         [         ADDR_W-1:0] ring_size,
    input logic         [         ADDR_W-1:0] write_offset,
    input logic                               aw_valid,
    input logic                               aw_ready,
    input logic         [         ADDR_W-1:0] aw_addr,
    input logic         [      AXI_LEN_W-1:0] aw_len,
    input logic                               w_valid,
    input logic                               w_ready,
    input logic         [         DATA_W-1:0] w_data,
    input logic         [       DATA_W/8-1:0] w_strb,
    input logic                               w_last
);

  localparam int BEAT_BYTES = DATA_W / 8;
  localparam logic [LEVEL_CODE_W-1:0] LEVEL_CODE_MAX = 4125;  // levels of magnitude 2063
  localparam logic [LENGTH_W-1:0] CODE_LENGTH_MAX = 33;
  localparam logic [2:0] WORD_BYTE_COUNT = 3'(WORD_BYTES);
  localparam logic [2:0] GROUP_BYTE_COUNT = 3'(GROUP_BYTES);
  localparam logic [ADDR_W-1:0] BEAT_MASK = BEAT_BYTES - 1;

  logic [ADDR_W-1:0] burst_bytes;

  assign burst_bytes = (ADDR_W'(aw_len) + 1'b1) << $clog2(BEAT_BYTES);

  default clocking cb @(posedge clk_gated);
  endclocking

  default disable iff (!rst_n || clear);

  // ---------------------------------------------------------------------------
  // Streams hold their offer until taken
  // ---------------------------------------------------------------------------

  a_job_hold :
  assert property (job_valid && !job_ready |=> job_valid && $stable(job));

  a_element_hold :
  assert property (element_valid && !element_ready |=> element_valid && $stable(element));

  a_word_hold :
  assert property (word_valid && !word_ready |=> word_valid && $stable(word));

  a_group_hold :
  assert property (group_valid && !group_ready |=> group_valid && $stable(group));

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------

  a_record_overflow :
  assert property (record_push |-> !record_full);

  a_record_underflow :
  assert property (record_pop |-> !record_empty);

  a_level_overflow :
  assert property (level_push |-> !level_full);

  a_level_underflow :
  assert property (level_pop |-> !level_empty);

  // ---------------------------------------------------------------------------
  // Code ranges
  // ---------------------------------------------------------------------------

  a_level_range :
  assert property (level_push |-> level_push_data.level_code <= LEVEL_CODE_MAX);

  a_code_length :
  assert property (element_valid && (element.kind == ELEM_BITS) |-> element.length <= CODE_LENGTH_MAX);

  // Start codes, the access unit mark and the frame end meet a byte boundary
  a_raw_aligned :
  assert property (element_valid && (element.kind inside {ELEM_RAW, ELEM_MARK, ELEM_END}) |->
                   pack_fill[2:0] == '0);

  a_word_bytes :
  assert property (word_valid |-> word.bytes <= WORD_BYTE_COUNT);

  a_group_bytes :
  assert property (group_valid |-> group.bytes <= GROUP_BYTE_COUNT);

  // ---------------------------------------------------------------------------
  // Frame and syntax buffer
  // ---------------------------------------------------------------------------

  a_bin_hold :
  assert property (bin_valid && !bin_ready |=> bin_valid && $stable(bin));

  a_init_type :
  assert property (coder_init |-> int'(init_type) < CTX_INIT_TYPES);

  a_bins_after_init :
  assert property (bin_valid && bin_ready |-> coder_init_done);

  a_coder_hold :
  assert property (coder_valid && !coder_ready |=> coder_valid && $stable(coder_element));

  // The slice end follows every bin and every coder output of the slice
  a_slice_end_order :
  assert property (tail_valid |-> !bin_valid && !coder_valid);

  // The path of the other entropy mode keeps its clock stopped for the frame
  a_cavlc_gate_closed :
  assert property (cabac && !frame_start && !frame_idle |-> !cavlc_enable);

  a_cabac_gate_closed :
  assert property (!cabac && !frame_start && !frame_idle |-> !cabac_enable);

  // A frame starts only after the writer has settled an abort
  a_start_after_abort :
  assert property (frame_start |-> !writer_aborting);

  a_frame_start_idle :
  assert property (frame_start |-> frame_idle);

  a_one_macroblock :
  assert property (stage_start |-> !stage_busy);

  a_start_order :
  assert property (mb_start |-> head_index == stage_index);

  // S3 and the syntax agree on when mb_qp_delta is present
  a_delta_present :
  assert property (mb_start |-> delta_expected == delta_flag);

  a_commit_free :
  assert property (hdr_commit |-> free_slots != '0);

  // ---------------------------------------------------------------------------
  // Ring and AXI bursts
  // ---------------------------------------------------------------------------

  a_write_offset :
  assert property (ring_size != '0 |-> write_offset < ring_size);

  a_aw_hold :
  assert property (aw_valid && !aw_ready |=> aw_valid && $stable(aw_addr) && $stable(aw_len));

  a_w_hold :
  assert property (w_valid && !w_ready |=> w_valid && $stable(
      w_data
  ) && $stable(
      w_strb
  ) && $stable(
      w_last
  ));

  a_aw_boundary :
  assert property (aw_valid |-> (int'(aw_addr[5:0]) + (int'(aw_len) + 1) * BEAT_BYTES) <=
                   BURST_BOUNDARY_BYTES);

  a_aw_aligned :
  assert property (aw_valid |-> (aw_addr & BEAT_MASK) == '0);

  a_aw_in_ring :
  assert property (aw_valid |-> (aw_addr >= ring_base) &&
                   ((aw_addr - ring_base + burst_bytes) <= ring_size));

  a_w_strobes :
  assert property (w_valid |-> w_strb != '0);

endmodule

bind pav_ec pav_ec_chk #(
    .DATA_W(DATA_W)
) u_pav_ec_chk (
    .clk_gated      (clk_gated),
    .rst_n          (rst_n),
    .clear          (clear),
    .job_valid      (u_walk.job_valid),
    .job_ready      (job_ready),
    .job            (job),
    .element_valid  (element_valid),
    .pack_fill      (u_pack.fill),
    .element_ready  (element_ready),
    .element        (element),
    .word_valid     (word_valid),
    .word_ready     (word_ready),
    .word           (word),
    .group_valid    (group_valid),
    .group_ready    (group_ready),
    .group          (group),
    .record_push    (record_push),
    .record_full    (record_full),
    .record_pop     (record_pop),
    .record_empty   (record_empty),
    .level_push     (level_push),
    .level_full     (level_full),
    .level_pop      (level_pop),
    .level_empty    (level_empty),
    .level_push_data(level_push_data),
    .frame_start    (frame.frame_start),
    .frame_idle     ((state == FRAME_IDLE) || ((state == FRAME_DRAIN) && frame_done)),
    .writer_aborting(u_bsw.aborting),
    .cabac          (cabac),
    .cavlc_enable   (cavlc_enable),
    .cabac_enable   (cabac_enable),
    .coder_init     (coder_init),
    .init_type      (init_type),
    .coder_init_done(coder_init_done),
    .bin_valid      (bin_valid),
    .bin_ready      (bin_ready),
    .bin            (bin),
    .coder_valid    (coder_valid),
    .coder_ready    (coder_ready),
    .coder_element  (coder_element),
    .tail_valid     (tail_valid),
    .hdr_commit     (syntax.hdr_valid),
    .delta_expected (u_mbseq.steps_present[u_mbseq.STEP_QP_DELTA]),
    .delta_flag     (head_hdr.qp_delta_present),
    .stage_start    (stage.start),
    .stage_busy     (stage.busy),
    .mb_start       (mb_start),
    .head_index     (head_hdr.pos.index),
    .stage_index    (stage_index),
    .free_slots     (syntax.free_slots),
    .ring_base      (ring.base),
    .ring_size      (ring.size),
    .write_offset   (ring.write_offset),
    .aw_valid       (wr.aw_valid),
    .aw_ready       (wr.aw_ready),
    .aw_addr        (wr.aw_addr),
    .aw_len         (wr.aw_len),
    .w_valid        (wr.w_valid),
    .w_ready        (wr.w_ready),
    .w_data         (wr.w_data),
    .w_strb         (wr.w_strb),
    .w_last         (wr.w_last)
);
