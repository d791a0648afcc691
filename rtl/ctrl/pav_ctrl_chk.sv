// -----------------------------------------------------------------------------
// pav_ctrl_chk.sv
// Assertions for registers, queues and pipeline control
// -----------------------------------------------------------------------------

module pav_ctrl_chk #(
    parameter int COUNT_W = 3
) (
    input logic                                       clk,
    input logic                                       rst_n,
    // APB
    input logic             [pav_pkg::APB_ADDR_W-1:0] paddr,
    input logic                                       psel,
    input logic                                       penable,
    input logic                                       pwrite,
    input logic             [pav_pkg::APB_DATA_W-1:0] pwdata,
    input logic                                       pready,
    input logic                                       pslverr,
    // Queues
    input logic                                       job_push,
    input logic                                       job_pop,
    input logic                                       job_full,
    input logic                                       job_empty,
    input logic             [            COUNT_W-1:0] job_count,
    input logic                                       status_push,
    input logic                                       status_pop,
    input logic                                       status_full,
    input logic                                       status_empty,
    input logic             [            COUNT_W-1:0] status_count,
    input logic             [            COUNT_W-1:0] status_reserved,
    // Sequencer
    input logic                                       seq_busy,
    input logic             [                    3:0] seq_state,
    // Frame
    input logic                                       frame_start,
    input logic                                       frame_active,
    input logic                                       abort,
    input logic             [      pav_pkg::MB_X_W:0] width_mbs,
    // Stages, unit order fetch, ime, fme, intra, md, mc, tq, dbk, ec
    input logic             [                    8:0] start,
    input logic             [                    8:0] done,
    input logic             [                    8:0] busy,
    input pav_pkg::mb_pos_t                           mb             [9],
    // Progress
    input logic             [  pav_pkg::MB_INDEX_W:0] fetched,
    input logic             [  pav_pkg::MB_INDEX_W:0] s1_done,
    input logic             [  pav_pkg::MB_INDEX_W:0] s2_done,
    input logic             [  pav_pkg::MB_INDEX_W:0] s3_done,
    input logic             [  pav_pkg::MB_INDEX_W:0] s4_done
);
  import pav_pkg::*;

  localparam int UNITS = 9;
  localparam int U_FETCH = 0;

  localparam logic [COUNT_W-1:0] JOB_SLOTS = COUNT_W'(unsigned'(JOB_DEPTH));
  localparam logic [COUNT_W-1:0] STATUS_SLOTS = COUNT_W'(unsigned'(STATUS_DEPTH));
  localparam int U_IME = 1;
  localparam int U_FME = 2;
  localparam int U_INTRA = 3;
  localparam int U_MD = 4;
  localparam int U_TQ = 6;
  localparam int U_DBK = 7;
  localparam int U_EC = 8;

  // ---------------------------------------------------------------------------
  // APB protocol
  // ---------------------------------------------------------------------------

  a_apb_access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_apb_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  a_apb_error_in_access_only :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable);

  a_apb_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_apb_ready_known :
  assert property (@(posedge clk) !$isunknown(pready));

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------

  a_job_level :
  assert property (@(posedge clk) disable iff (!rst_n) job_count <= JOB_SLOTS);

  a_job_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(job_push && job_full));

  a_job_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(job_pop && job_empty));

  a_status_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_count + status_reserved <= STATUS_SLOTS);

  a_status_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(status_push && status_full));

  a_status_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(status_pop && status_empty));

  a_status_push_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) status_push |-> status_reserved != '0);

  a_job_pop_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) job_pop |-> status_reserved != '0);

  a_frame_start_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> status_reserved != '0);

  // Jobs taken less status entries written stays 0 or 1, so the n-th status
  // entry belongs to the n-th job
  logic [1:0] open_jobs;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_jobs <= '0;
    end else begin
      open_jobs <= open_jobs + 2'(job_pop) - 2'(status_push);
    end
  end

  a_jobs_paired :
  assert property (@(posedge clk) disable iff (!rst_n) open_jobs <= 2'd1);

  a_pop_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n) job_pop |-> open_jobs == '0);

  a_push_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) status_push |-> open_jobs == 2'd1);

  // ---------------------------------------------------------------------------
  // One frame at a time
  // ---------------------------------------------------------------------------

  a_frame_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> !frame_active);

  a_abort_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> frame_active);

  a_start_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) start != '0 |-> frame_active && !abort);

  // Unit pipelines that an abort clears, such as the mode decision costs,
  // rely on no stage starting in the 11 cycles after the abort pulse
  localparam int ABORT_GAP = 11;

  a_no_start_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort |=> (start == '0) [* ABORT_GAP]);

  // ---------------------------------------------------------------------------
  // Sequencer and queue invariants
  // ---------------------------------------------------------------------------

  // Sequencer states in their order of declaration
  localparam logic [3:0] SEQ_DECIDE = 4'd1;
  localparam logic [3:0] SEQ_START = 4'd4;
  localparam logic [3:0] SEQ_RUN = 4'd5;
  localparam logic [3:0] SEQ_END = 4'd8;

  logic choosing;
  logic in_frame;

  assign choosing = (seq_state >= SEQ_DECIDE) && (seq_state < SEQ_START);
  assign in_frame = (seq_state >= SEQ_RUN) && (seq_state <= SEQ_END);

  a_seq_state_range :
  assert property (@(posedge clk) disable iff (!rst_n) seq_state <= SEQ_END);

  // One reservation from taking a job to its status entry, and the job is
  // open from its frame start to that entry
  a_reserved_busy :
  assert property (@(posedge clk) disable iff (!rst_n) status_reserved == COUNT_W'(seq_busy));

  a_active_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) frame_active == in_frame);

  a_open_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) open_jobs == 2'(frame_start || in_frame));

  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n) choosing |-> !job_empty);

  // ---------------------------------------------------------------------------
  // Stage handshakes and order
  // ---------------------------------------------------------------------------

  logic [UNITS-1:0]    pending;
  logic [MB_INDEX_W:0] unit_done [UNITS];
  logic [MB_INDEX_W:0] unit_next [UNITS];

  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    always_ff @(posedge clk) begin
      if (!rst_n || frame_start || abort) begin
        pending[u] <= 1'b0;
      end else if (start[u]) begin
        pending[u] <= 1'b1;
      end else if (done[u]) begin
        pending[u] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || frame_start) begin
        unit_done[u] <= '0;
        unit_next[u] <= '0;
      end else begin
        if (start[u]) begin
          unit_next[u] <= unit_next[u] + 1'b1;
        end
        if (done[u] && pending[u]) begin
          unit_done[u] <= unit_done[u] + 1'b1;
        end
      end
    end

    a_one_macroblock :
    assert property (@(posedge clk) disable iff (!rst_n) start[u] |-> !pending[u] && !busy[u]);

    a_done_after_start :
    assert property (@(posedge clk) disable iff (!rst_n || abort) done[u] |-> pending[u]);

    a_raster_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        start[u] |-> (MB_INDEX_W + 1)'(mb[u].index) == unit_next[u]);
  end

  // ---------------------------------------------------------------------------
  // Interlocks
  // ---------------------------------------------------------------------------

  localparam int CMP_W = MB_INDEX_W + 2;

  localparam logic [CMP_W-1:0] TOP_AHEAD = CMP_W'(2'd3);
  localparam logic [CMP_W-1:0] SOURCE_SLOTS = CMP_W'(unsigned'(SRC_SLOTS));
  localparam logic [CMP_W-1:0] QP_DISTANCE = CMP_W'(unsigned'(MB_QP_DELAY - 1));

  function automatic logic [CMP_W-1:0] wide(input logic [MB_INDEX_W:0] value);
    return CMP_W'(value);
  endfunction

  logic [CMP_W-1:0] top_need;
  logic [CMP_W-1:0] ime_n;

  assign ime_n = CMP_W'(mb[U_IME].index);

  // S3 must have finished (r-1, c+2), or all of row r-1 near the row end
  always_comb begin
    logic [CMP_W-1:0] ahead;
    logic [CMP_W-1:0] row_end;
    ahead   = CMP_W'(mb[U_IME].y - 1'b1) * CMP_W'(width_mbs) + CMP_W'(mb[U_IME].x) + TOP_AHEAD;
    row_end = CMP_W'(mb[U_IME].y) * CMP_W'(width_mbs);
    if (mb[U_IME].y == '0) begin
      top_need = '0;
    end else begin
      top_need = (ahead < row_end) ? ahead : row_end;
    end
  end

  a_fetch_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      start[U_FETCH] |-> CMP_W'(mb[U_FETCH].index) < wide(
      s3_done
  ) + SOURCE_SLOTS);

  a_ime_fetched :
  assert property (@(posedge clk) disable iff (!rst_n) start[U_IME] |-> ime_n < wide(fetched));

  a_ime_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) start[U_IME] |-> ime_n <= wide(
      s2_done
  ) + 1'b1);

  a_ime_top_row :
  assert property (@(posedge clk) disable iff (!rst_n) start[U_IME] |-> top_need <= wide(s3_done));

  a_ime_qp_delay :
  assert property (@(posedge clk) disable iff (!rst_n) start[U_IME] |-> ime_n <= wide(
      unit_done[U_EC]
  ) + QP_DISTANCE);

  for (genvar u = U_FME; u <= U_INTRA; u++) begin : g_s2
    a_s2_after_s1 :
    assert property (@(posedge clk) disable iff (!rst_n) start[u] |-> CMP_W'(mb[u].index) < wide(
        s1_done
    ) && CMP_W'(mb[u].index) <= wide(
        s3_done
    ) + 1'b1);
  end

  for (genvar u = U_MD; u <= U_TQ; u++) begin : g_s3
    a_s3_after_s2 :
    assert property (@(posedge clk) disable iff (!rst_n) start[u] |-> CMP_W'(mb[u].index) < wide(
        s2_done
    ) && CMP_W'(mb[u].index) <= wide(
        s4_done
    ) + 1'b1);
  end

  a_dbk_after_s3 :
  assert property (@(posedge clk) disable iff (!rst_n) start[U_DBK] |-> CMP_W'(mb[U_DBK].index) <
      wide(
      s3_done
  ));

  // The entropy coder needs only the committed syntax of the transform
  a_ec_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) start[U_EC] |-> CMP_W'(mb[U_EC].index) <
      wide(
      unit_done[U_TQ]
  ));

  // ---------------------------------------------------------------------------
  // Cover points of the unit test
  // ---------------------------------------------------------------------------

  logic access;
  logic after_reset;

  assign access = psel && penable;

  always_ff @(posedge clk) begin
    after_reset <= !rst_n;
  end

  c_job_queue_full :
  cover property (@(posedge clk) rst_n && job_full);

  c_access_refused :
  cover property (@(posedge clk) rst_n && access && pslverr);

  c_status_queue_full :
  cover property (@(posedge clk) rst_n && status_full);

  c_job_waits_for_status :
  cover property (@(posedge clk) rst_n && !job_empty && !frame_active &&
      status_count + status_reserved == STATUS_SLOTS);

  c_abort :
  cover property (@(posedge clk) rst_n && abort);

  c_reset_in_frame :
  cover property (@(posedge clk) !rst_n && frame_active);

  c_access_after_reset :
  cover property (@(posedge clk) rst_n && after_reset && psel);

  c_ime_waits_for_top_row :
  cover property (@(posedge clk) rst_n && start[U_IME] && top_need == wide(s3_done) &&
      top_need != '0);

endmodule

bind pav_ctrl pav_ctrl_chk #(
    .COUNT_W($clog2(pav_pkg::JOB_DEPTH + 1))
) u_ctrl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pready(pready),
    .pslverr(pslverr),
    .job_push(job_push),
    .job_pop(job_pop),
    .job_full(job_full),
    .job_empty(job_empty),
    .job_count(job_count),
    .status_push(status_push),
    .status_pop(status_pop),
    .status_full(status_full),
    .status_empty(status_empty),
    .status_count(status_count),
    .status_reserved(status_reserved),
    .seq_busy(seq_busy),
    .seq_state(u_seq.state),
    .frame_start(frame.frame_start),
    .frame_active(frame.frame_active),
    .abort(frame.abort),
    .width_mbs(frame.cfg.width_mbs),
    .start({
      stage_ec.start,
      stage_dbk.start,
      stage_tq.start,
      stage_mc.start,
      stage_md.start,
      stage_intra.start,
      stage_fme.start,
      stage_ime.start,
      stage_fetch.start
    }),
    .done({
      stage_ec.done,
      stage_dbk.done,
      stage_tq.done,
      stage_mc.done,
      stage_md.done,
      stage_intra.done,
      stage_fme.done,
      stage_ime.done,
      stage_fetch.done
    }),
    .busy({
      stage_ec.busy,
      stage_dbk.busy,
      stage_tq.busy,
      stage_mc.busy,
      stage_md.busy,
      stage_intra.busy,
      stage_fme.busy,
      stage_ime.busy,
      stage_fetch.busy
    }),
    .mb(
    '{
        stage_fetch.mb,
        stage_ime.mb,
        stage_fme.mb,
        stage_intra.mb,
        stage_md.mb,
        stage_mc.mb,
        stage_tq.mb,
        stage_dbk.mb,
        stage_ec.mb
    }
    ),
    .fetched(progress.fetched),
    .s1_done(progress.s1_done),
    .s2_done(progress.s2_done),
    .s3_done(progress.s3_done),
    .s4_done(progress.s4_done)
);
