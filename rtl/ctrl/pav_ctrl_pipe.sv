// -----------------------------------------------------------------------------
// pav_ctrl_pipe.sv
// Macroblock pipeline control, stage starts and interlocks
// -----------------------------------------------------------------------------

module pav_ctrl_pipe (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    frame_start,
    input  logic                                    abort,
    input  logic                                    running,
    input  logic                [pav_pkg::MB_X_W:0] width_mbs,
    input  logic                [pav_pkg::MB_Y_W:0] height_mbs,
           pav_stage_if.ctrl                        stage_fetch,
           pav_stage_if.ctrl                        stage_ime,
           pav_stage_if.ctrl                        stage_fme,
           pav_stage_if.ctrl                        stage_intra,
           pav_stage_if.ctrl                        stage_md,
           pav_stage_if.ctrl                        stage_mc,
           pav_stage_if.ctrl                        stage_tq,
           pav_stage_if.ctrl                        stage_dbk,
           pav_stage_if.ctrl                        stage_ec,
           pav_progress_if.ctrl                     progress,
    output logic                                    frame_coded,
    output logic                                    ec_last_started
);
  import pav_pkg::*;

  // ---------------------------------------------------------------------------
  // Groups and units
  // ---------------------------------------------------------------------------

  localparam int GROUPS = 6;
  localparam int G_FETCH = 0;
  localparam int G_S1 = 1;
  localparam int G_S2 = 2;
  localparam int G_S3 = 3;
  localparam int G_DBK = 4;
  localparam int G_EC = 5;

  localparam int UNITS = 9;
  localparam int U_FETCH = 0;
  localparam int U_IME = 1;
  localparam int U_FME = 2;
  localparam int U_INTRA = 3;
  localparam int U_MD = 4;
  localparam int U_MC = 5;
  localparam int U_TQ = 6;
  localparam int U_DBK = 7;
  localparam int U_EC = 8;

  // Units of a group start together, the S2 and S3 units in lockstep
  localparam logic [UNITS-1:0] GROUP_UNITS[GROUPS] = '{
      9'b0_0000_0001,
      9'b0_0000_0010,
      9'b0_0000_1100,
      9'b0_0111_0000,
      9'b0_1000_0000,
      9'b1_0000_0000
  };

  localparam int COUNT_W = MB_INDEX_W + 1;
  localparam int CMP_W = MB_INDEX_W + 2;
  localparam int HOLD_W = 2;

  // Cycles after a start before the next start of the group is considered,
  // so the registered interlock terms always see the advanced position
  localparam logic [HOLD_W-1:0] HOLD_CYCLES = 2'd3;

  localparam logic [CMP_W-1:0] TOP_AHEAD = CMP_W'(2'd3);
  localparam logic [CMP_W-1:0] SOURCE_SLOTS = CMP_W'(unsigned'(SRC_SLOTS));
  localparam logic [CMP_W-1:0] QP_DISTANCE = CMP_W'(unsigned'(MB_QP_DELAY - 1));

  // ---------------------------------------------------------------------------
  // Unit done collection
  // ---------------------------------------------------------------------------

  logic [UNITS-1:0] unit_done;

  assign unit_done[U_FETCH] = stage_fetch.done;
  assign unit_done[U_IME]   = stage_ime.done;
  assign unit_done[U_FME]   = stage_fme.done;
  assign unit_done[U_INTRA] = stage_intra.done;
  assign unit_done[U_MD]    = stage_md.done;
  assign unit_done[U_MC]    = stage_mc.done;
  assign unit_done[U_TQ]    = stage_tq.done;
  assign unit_done[U_DBK]   = stage_dbk.done;
  assign unit_done[U_EC]    = stage_ec.done;

  // ---------------------------------------------------------------------------
  // Group state
  // ---------------------------------------------------------------------------

  mb_pos_t                  position    [GROUPS];
  logic    [MB_INDEX_W-1:0] row_base    [GROUPS];
  logic    [    GROUPS-1:0] exhausted;
  mb_pos_t                  start_mb    [GROUPS];
  logic    [    GROUPS-1:0] start_q;
  logic    [     UNITS-1:0] pending_q   [GROUPS];
  logic    [    HOLD_W-1:0] hold_q      [GROUPS];
  logic    [    GROUPS-1:0] ready_q;
  logic    [    GROUPS-1:0] ready;
  logic    [    GROUPS-1:0] issue;
  logic    [    GROUPS-1:0] complete;
  logic    [   COUNT_W-1:0] done_count  [GROUPS];
  logic    [     CMP_W-1:0] next_mb     [GROUPS];
  logic    [   COUNT_W-1:0] s4_done_q;
  logic    [   COUNT_W-1:0] committed_q;
  logic    [     CMP_W-1:0] top_need_q;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic [UNITS-1:0] pending_left;

    assign next_mb[g] = CMP_W'(position[g].index);
    assign pending_left = pending_q[g] & ~unit_done;
    assign complete[g] = (pending_q[g] != '0) && (pending_left == '0);
    assign issue[g]        = running && ready_q[g] && !exhausted[g] && (pending_q[g] == '0) &&
                             (hold_q[g] == '0);

    pav_ctrl_mb_counter u_counter (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (frame_start),
        .advance   (issue[g]),
        .width_mbs (width_mbs),
        .height_mbs(height_mbs),
        .pos       (position[g]),
        .row_base  (row_base[g]),
        .exhausted (exhausted[g])
    );

    always_ff @(posedge clk) begin
      if (!rst_n || frame_start) begin
        start_q[g]    <= 1'b0;
        start_mb[g]   <= '0;
        pending_q[g]  <= '0;
        hold_q[g]     <= '0;
        ready_q[g]    <= 1'b0;
        done_count[g] <= '0;
      end else if (abort) begin
        start_q[g]   <= 1'b0;
        pending_q[g] <= '0;
        hold_q[g]    <= '0;
        ready_q[g]   <= 1'b0;
      end else begin
        start_q[g]    <= issue[g];
        ready_q[g]    <= ready[g];
        done_count[g] <= done_count[g] + COUNT_W'(complete[g]);
        if (issue[g]) begin
          start_mb[g]  <= position[g];
          pending_q[g] <= GROUP_UNITS[g];
          hold_q[g]    <= HOLD_CYCLES;
        end else begin
          pending_q[g] <= pending_left;
          if (hold_q[g] != '0) begin
            hold_q[g] <= hold_q[g] - 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interlocks
  // ---------------------------------------------------------------------------

  logic [CMP_W-1:0] fetched;
  logic [CMP_W-1:0] s1_done;
  logic [CMP_W-1:0] s2_done;
  logic [CMP_W-1:0] s3_done;
  logic [CMP_W-1:0] s4_done;
  logic [CMP_W-1:0] ec_done;
  logic [CMP_W-1:0] committed;
  logic [CMP_W-1:0] width_cmp;
  logic [CMP_W-1:0] top_ahead;
  logic [CMP_W-1:0] top_row_base;

  assign fetched      = CMP_W'(done_count[G_FETCH]);
  assign s1_done      = CMP_W'(done_count[G_S1]);
  assign s2_done      = CMP_W'(done_count[G_S2]);
  assign s3_done      = CMP_W'(done_count[G_S3]);
  assign s4_done      = CMP_W'(s4_done_q);
  assign ec_done      = CMP_W'(done_count[G_EC]);
  assign committed    = CMP_W'(committed_q);
  assign width_cmp    = CMP_W'(width_mbs);
  assign top_ahead    = next_mb[G_S1] + TOP_AHEAD - width_cmp;
  assign top_row_base = CMP_W'(row_base[G_S1]);

  // Macroblocks whose syntax the transform has committed. Under CABAC mode
  // decision holds the S3 done of a flagged macroblock until the entropy
  // coder's verdict, so the coder starts on the commit instead.
  always_ff @(posedge clk) begin
    if (!rst_n || frame_start) begin
      committed_q <= '0;
    end else if (stage_tq.done && pending_q[G_S3][U_TQ]) begin
      committed_q <= committed_q + 1'b1;
    end
  end

  // S1 of (r, c) needs S3 done with (r-1, c+2), or with row r-1 near its end
  always_ff @(posedge clk) begin
    if (!rst_n || frame_start) begin
      top_need_q <= '0;
      s4_done_q  <= '0;
    end else begin
      if (position[G_S1].y == '0) begin
        top_need_q <= '0;
      end else if (top_ahead < top_row_base) begin
        top_need_q <= top_ahead;
      end else begin
        top_need_q <= top_row_base;
      end
      s4_done_q <= (done_count[G_DBK] < done_count[G_EC]) ? done_count[G_DBK] : done_count[G_EC];
    end
  end

  assign ready[G_FETCH] = next_mb[G_FETCH] < s3_done + SOURCE_SLOTS;
  // Mode decision takes its fields of the S1 entry at its start, so S1 of n
  // also waits for S3 to have started n-2, whose entry it overwrites
  assign ready[G_S1]    = (next_mb[G_S1] < fetched) && (next_mb[G_S1] <= s2_done + 1'b1) &&
                          (next_mb[G_S1] <= next_mb[G_S3] + 1'b1) &&
                          (top_need_q <= s3_done) &&
                          (next_mb[G_S1] <= ec_done + QP_DISTANCE);
  assign ready[G_S2] = (next_mb[G_S2] < s1_done) && (next_mb[G_S2] <= s3_done + 1'b1);
  assign ready[G_S3] = (next_mb[G_S3] < s2_done) && (next_mb[G_S3] <= s4_done + 1'b1);
  assign ready[G_DBK] = next_mb[G_DBK] < s3_done;
  assign ready[G_EC] = next_mb[G_EC] < committed;

  // ---------------------------------------------------------------------------
  // Stage outputs
  // ---------------------------------------------------------------------------

  assign stage_fetch.start = start_q[G_FETCH];
  assign stage_fetch.mb = start_mb[G_FETCH];
  assign stage_fetch.slot = start_mb[G_FETCH].index[0];
  assign stage_ime.start = start_q[G_S1];
  assign stage_ime.mb = start_mb[G_S1];
  assign stage_ime.slot = start_mb[G_S1].index[0];
  assign stage_fme.start = start_q[G_S2];
  assign stage_fme.mb = start_mb[G_S2];
  assign stage_fme.slot = start_mb[G_S2].index[0];
  assign stage_intra.start = start_q[G_S2];
  assign stage_intra.mb = start_mb[G_S2];
  assign stage_intra.slot = start_mb[G_S2].index[0];
  assign stage_md.start = start_q[G_S3];
  assign stage_md.mb = start_mb[G_S3];
  assign stage_md.slot = start_mb[G_S3].index[0];
  assign stage_mc.start = start_q[G_S3];
  assign stage_mc.mb = start_mb[G_S3];
  assign stage_mc.slot = start_mb[G_S3].index[0];
  assign stage_tq.start = start_q[G_S3];
  assign stage_tq.mb = start_mb[G_S3];
  assign stage_tq.slot = start_mb[G_S3].index[0];
  assign stage_dbk.start = start_q[G_DBK];
  assign stage_dbk.mb = start_mb[G_DBK];
  assign stage_dbk.slot = start_mb[G_DBK].index[0];
  assign stage_ec.start = start_q[G_EC];
  assign stage_ec.mb = start_mb[G_EC];
  assign stage_ec.slot = start_mb[G_EC].index[0];

  assign progress.fetched = done_count[G_FETCH];
  assign progress.s1_done = done_count[G_S1];
  assign progress.s2_done = done_count[G_S2];
  assign progress.s3_done = done_count[G_S3];
  assign progress.s4_done = s4_done_q;

  assign frame_coded     = exhausted[G_DBK] && (pending_q[G_DBK] == '0) && exhausted[G_EC] &&
                           (pending_q[G_EC] == '0);
  assign ec_last_started = exhausted[G_EC];

endmodule
