// -----------------------------------------------------------------------------
// pav_top_monitor.sv
// Per-macroblock trace of the S3 records
// -----------------------------------------------------------------------------

// Prints one line per decision, re-decision and header record when the
// simulation runs with +pav_trace
module pav_top_monitor
  import pav_pkg::*;
(
    input logic          clk,
    input logic          decision_taken,
    input mb_decision_t  decision,
    input logic          redecide_valid,
    input mb_decision_t  redecision,
    input logic          length_valid,
    input logic [15:0]   length_bits,
    input logic          hdr_valid,
    input mb_syntax_t    hdr,
    input ime_result_t   ime_entry,
    input fme_result_t   fme_entry,
    input intra_result_t intra_entry,
    input mb_pos_t       tq_mb,
    input logic          abort,
    input logic [8:0]    busy
);
  bit enabled;

  initial enabled = $test$plusargs("pav_trace");

  logic [8:0] busy_seen;

  always @(posedge clk) begin
    busy_seen <= busy;
    if (enabled && abort) begin
      $display("TRACE ABORT busy=%b", busy);
    end
    if (enabled && (busy != busy_seen)) begin
      $display("TRACE BUSY %b at %0t", busy, $time);
    end
    if (enabled && decision_taken) begin
      $display("TRACE DEC y=%0d x=%0d type=%0d qp=%0d i16=%0d cm=%0d skip_ok=%0d v0=(%0d,%0d) v1=(%0d,%0d) v2=(%0d,%0d) v3=(%0d,%0d) mvd0=(%0d,%0d) mvd1=(%0d,%0d)",
               tq_mb.y, tq_mb.x, decision.mb_type, decision.qp, decision.intra16_mode,
               decision.chroma_mode, decision.skip_allowed, decision.vectors[0].x,
               decision.vectors[0].y, decision.vectors[1].x, decision.vectors[1].y,
               decision.vectors[2].x, decision.vectors[2].y, decision.vectors[3].x,
               decision.vectors[3].y, decision.mvds[0].x, decision.mvds[0].y, decision.mvds[1].x,
               decision.mvds[1].y);
      $display("TRACE S1 y=%0d x=%0d early=%0d skipv=(%0d,%0d) v16=(%0d,%0d) sad16=%0d qp=%0d",
               tq_mb.y, tq_mb.x, ime_entry.early_skip, ime_entry.skip_vector.x,
               ime_entry.skip_vector.y, ime_entry.vectors[0].x, ime_entry.vectors[0].y,
               ime_entry.sads[0], ime_entry.qp);
      $display("TRACE S2 y=%0d x=%0d f16=(%0d,%0d) c16=%0d c16x8=%0d c8x16=%0d c8x8=%0d i16=%0d i16c=%0d cm=%0d cmc=%0d",
               tq_mb.y, tq_mb.x, fme_entry.vectors[0].x, fme_entry.vectors[0].y,
               fme_entry.costs[0], fme_entry.costs[1], fme_entry.costs[2], fme_entry.costs[3],
               intra_entry.intra16_mode, intra_entry.intra16_cost, intra_entry.chroma_mode,
               intra_entry.chroma_cost);
    end
    if (enabled && length_valid) begin
      $display("TRACE LEN y=%0d x=%0d bits=%0d", tq_mb.y, tq_mb.x, length_bits);
    end
    if (enabled && redecide_valid) begin
      $display("TRACE RED y=%0d x=%0d type=%0d", tq_mb.y, tq_mb.x, redecision.mb_type);
    end
    if (enabled && hdr_valid) begin
      $display("TRACE HDR y=%0d x=%0d type=%0d cbp=%0d/%0d dc=%0d qp=%0d dqp=%0d/%0d mvd0=(%0d,%0d) mvd1=(%0d,%0d)",
               hdr.pos.y, hdr.pos.x, hdr.mb_type, hdr.cbp_luma, hdr.cbp_chroma,
               hdr.luma_dc_coded, hdr.qp, hdr.qp_delta_present, hdr.qp_delta, hdr.mvds[0].x,
               hdr.mvds[0].y, hdr.mvds[1].x, hdr.mvds[1].y);
    end
  end

endmodule

bind pav_top pav_top_monitor u_monitor (
    .clk           (clk),
    .decision_taken(u_decision_if.tq_taken),
    .decision      (u_decision_if.decision),
    .redecide_valid(u_decision_if.redecide_valid),
    .redecision    (u_decision_if.redecision),
    .length_valid  (u_decision_if.length_valid),
    .length_bits   (u_decision_if.length_bits),
    .hdr_valid     (u_syntax_if.hdr_valid),
    .hdr           (u_syntax_if.hdr),
    .ime_entry     (u_ime_out_if.entry[u_md.slot]),
    .fme_entry     (u_s2_out_if.fme[u_md.slot]),
    .intra_entry   (u_s2_out_if.intra[u_md.slot]),
    .tq_mb         (u_tq.mb),
    .abort         (u_frame_if.abort),
    .busy          ({
      u_stage_ec.busy,
      u_stage_dbk.busy,
      u_stage_tq.busy,
      u_stage_mc.busy,
      u_stage_md.busy,
      u_stage_intra.busy,
      u_stage_fme.busy,
      u_stage_ime.busy,
      u_stage_fetch.busy
    })
);
