// -----------------------------------------------------------------------------
// pav_ec_cabac_bin_chk.sv
// CABAC binarizer handshake and descriptor assertions
// -----------------------------------------------------------------------------

module pav_ec_cabac_bin_chk
  import pav_pkg::*;
  import pav_ec_pkg::*;
  import pav_ec_cabac_bin_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           clear,
    input logic                           mb_start,
    input logic                           head_valid,
    input logic                           release_slot,
    input logic                           slice_done,
    input logic                           read_sel,
    input logic [SYNTAX_WORD_INDEX_W-1:0] read_word,
    input logic                           push,
    input logic                           desc_full,
    // Only the fields that carry an invariant are checked
    // verilator lint_off UNUSEDSIGNAL
    input desc_t                          push_desc,
    // verilator lint_on UNUSEDSIGNAL
    input logic                           desc_pop,
    input logic                           desc_empty,
    input logic                           bin_valid,
    input logic                           bin_ready,
    input bin_t                           bin,
    input logic [SUFFIX_K_W-1:0]          eg_k,
    // I_PCM check
    input logic                           p_slice,
    input logic                           trial,
    input logic                           restart,
    input logic                           pcm_recode,
    input logic                           verdict_valid,
    input logic                           verdict_pcm,
    // Only the type and the flag are checked
    // verilator lint_off UNUSEDSIGNAL
    input mb_syntax_t                     mb
    // verilator lint_on UNUSEDSIGNAL
);

  localparam logic [CTX_INDEX_W-1:0] CTX_LAST_INDEX = CTX_INDEX_W'(CTX_COUNT - 1);
  localparam logic [SUFFIX_K_W-1:0] EG_K_LONG = SUFFIX_K_W'(12);
  localparam int PCM_WORD_COUNT = 24;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || clear);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  // A trial bin is withdrawn when the verdict comes first
  a_bin_hold :
  assert property (bin_valid && !bin_ready && !restart |=> bin_valid && $stable(bin));

  a_start_head :
  assert property (mb_start |-> head_valid);

  a_release_head :
  assert property (release_slot |-> head_valid);

  a_release_pulse :
  assert property (release_slot |=> !release_slot);

  a_slice_done_release :
  assert property (slice_done |-> release_slot);

  a_read_word :
  assert property (read_sel |-> (read_word < unsigned'(SYNTAX_WORD_INDEX_W'(SYNTAX_WORDS))) ||
                   (pcm_recode && (read_word >= unsigned'(SYNTAX_WORD_INDEX_W'(SYN_PCM0))) &&
                    (read_word < unsigned'(SYNTAX_WORD_INDEX_W'(SYN_PCM0 + PCM_WORD_COUNT)))));

  // ---------------------------------------------------------------------------
  // Descriptor queue
  // ---------------------------------------------------------------------------

  a_desc_overflow :
  assert property (push |-> !desc_full);

  a_desc_underflow :
  assert property (desc_pop |-> !desc_empty);

  a_desc_not_empty :
  assert property (push |-> (push_desc.fixed_count != '0) || push_desc.unary || push_desc.sign ||
                   push_desc.map || push_desc.pass);

  a_desc_fixed_count :
  assert property (push |-> push_desc.fixed_count <= unsigned'(FIXED_COUNT_W'(FIXED_BINS)));

  // The emitter enters the suffix from the prefix only
  a_desc_suffix :
  assert property (push && push_desc.suffix |-> push_desc.unary && push_desc.truncated);

  a_desc_truncated :
  assert property (push && push_desc.unary && push_desc.truncated |-> push_desc.ones != '0);

  a_desc_map_last :
  assert property (push && push_desc.map |-> push_desc.map_mask[push_desc.map_last] &&
                   (push_desc.map_last <= push_desc.map_end) &&
                   ((push_desc.map_mask >> push_desc.map_last) == unsigned'(BLOCKS_4X4'(1))));

  // ---------------------------------------------------------------------------
  // Bins
  // ---------------------------------------------------------------------------

  a_bin_kind :
  assert property (bin_valid |-> bin.kind inside {BIN_DECISION, BIN_BYPASS, BIN_TERMINATE,
                                                  BIN_START, BIN_ELEMENT, BIN_TRIAL});

  // ---------------------------------------------------------------------------
  // I_PCM check
  // ---------------------------------------------------------------------------

  logic decided;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || mb_start) begin
      decided <= 1'b0;
    end else if (restart) begin
      decided <= 1'b1;
    end
  end

  // One trial, so one checkpoint, per flagged macroblock
  a_trial_flagged :
  assert property (trial |-> mb.pcm_check);

  a_rewind_once :
  assert property (restart |-> !decided);

  a_verdict_in_trial :
  assert property (verdict_valid |-> trial);

  // A flagged entry is released only after its verdict
  a_release_decided :
  assert property (release_slot && mb.pcm_check |-> decided);

  a_recode_pcm :
  assert property (pcm_recode |-> mb.mb_type == MB_I_PCM);

  a_decision_ctx :
  assert property (bin_valid && (bin.kind == BIN_DECISION) |->
                   (bin.ctx_index <= CTX_LAST_INDEX) && (bin.ctx_index != CTX_TERMINATE));

  a_terminate_ctx :
  assert property (bin_valid && (bin.kind == BIN_TERMINATE) |-> bin.ctx_index == CTX_TERMINATE);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------

  c_bin_stall :
  cover property (bin_valid && !bin_ready);

  c_pcm_restart :
  cover property (bin_valid && bin_ready && (bin.kind == BIN_START));

  c_long_escape :
  cover property (eg_k >= EG_K_LONG);

  c_queue_full :
  cover property (push_desc.pass && desc_full);

  // Rewind from each coded type, in I and P slices
  logic rewind_i;
  logic rewind_p;

  assign rewind_i = restart && verdict_pcm && !p_slice;
  assign rewind_p = restart && verdict_pcm && p_slice;

  c_rewind_i_intra4 :
  cover property (rewind_i && (mb.mb_type == MB_I_4X4));

  c_rewind_i_intra16 :
  cover property (rewind_i && (mb.mb_type == MB_I_16X16));

  c_rewind_p_intra4 :
  cover property (rewind_p && (mb.mb_type == MB_I_4X4));

  c_rewind_p_intra16 :
  cover property (rewind_p && (mb.mb_type == MB_I_16X16));

  c_rewind_p_16x16 :
  cover property (rewind_p && (mb.mb_type == MB_P_16X16));

  c_rewind_p_16x8 :
  cover property (rewind_p && (mb.mb_type == MB_P_16X8));

  c_rewind_p_8x16 :
  cover property (rewind_p && (mb.mb_type == MB_P_8X16));

  c_rewind_p_8x8 :
  cover property (rewind_p && (mb.mb_type == MB_P_8X8));

  c_flagged_fits :
  cover property (restart && !verdict_pcm);

endmodule

bind pav_ec_cabac_bin pav_ec_cabac_bin_chk u_pav_ec_cabac_bin_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .mb_start    (mb_start),
    .head_valid  (head_valid),
    .release_slot(release_slot),
    .slice_done  (slice_done),
    .read_sel    (read_sel),
    .read_word   (read_word),
    .push        (push),
    .desc_full   (desc_full),
    .push_desc   (push_desc),
    .desc_pop    (desc_pop),
    .desc_empty  (desc_empty),
    .bin_valid   (bin_valid),
    .bin_ready   (bin_ready),
    .bin         (bin),
    .eg_k        (u_emit.eg_k),
    .p_slice     (p_slice),
    .trial       (trial),
    .restart     (restart),
    .pcm_recode  (pcm_recode),
    .verdict_valid(verdict_valid),
    .verdict_pcm (verdict_pcm),
    .mb          (mb)
);
