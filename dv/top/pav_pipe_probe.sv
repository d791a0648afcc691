// -----------------------------------------------------------------------------
// pav_pipe_probe.sv
// Stage occupancy and interlock counter of the pipeline
// -----------------------------------------------------------------------------
module pav_pipe_probe
  import pav_pkg::*;
#(
    parameter int GROUPS = 6,
    parameter int UNITS  = 9
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 running,
    input logic [   UNITS-1:0] unit_busy,
    input logic [  GROUPS-1:0] group_busy,
    input logic [  GROUPS-1:0] group_hold,
    input logic [  GROUPS-1:0] exhausted,
    input logic [  GROUPS-1:0] ready,
    input logic [GROUPS*4-1:0] blocked
);

  import "DPI-C" function void pav_pipe_probe_sample(
    input int unit_busy,
    input int group_busy,
    input int group_hold,
    input int group_idle,
    input int group_waiting,
    input longint blocked
  );

  logic [GROUPS-1:0] idle;
  logic [GROUPS-1:0] waiting;

  // Waiting means not busy, not yet past the last macroblock, and not ready
  assign idle    = ~group_busy & ~group_hold & exhausted;
  assign waiting = ~group_busy & ~group_hold & ~exhausted & ~ready;

  always @(posedge clk) begin
    if (rst_n && running) begin
      pav_pipe_probe_sample(int'(unit_busy), int'(group_busy), int'(group_hold), int'(idle),
                            int'(waiting), longint'(blocked));
    end
  end

endmodule

// Interlock terms, four per group, in the order of the control's ready terms
bind pav_ctrl_pipe pav_pipe_probe u_pipe_probe (
    .clk       (clk),
    .rst_n     (rst_n),
    .running   (running),
    .unit_busy ({stage_ec.busy, stage_dbk.busy, stage_tq.busy, stage_mc.busy, stage_md.busy,
                 stage_intra.busy, stage_fme.busy, stage_ime.busy, stage_fetch.busy}),
    .group_busy({pending_q[5] != '0, pending_q[4] != '0, pending_q[3] != '0,
                 pending_q[2] != '0, pending_q[1] != '0, pending_q[0] != '0}),
    .group_hold({hold_q[5] != '0, hold_q[4] != '0, hold_q[3] != '0,
                 hold_q[2] != '0, hold_q[1] != '0, hold_q[0] != '0}),
    .exhausted (exhausted),
    .ready     (ready_q),
    .blocked   ({
        3'b0, !(next_mb[5] < s3_done),
        3'b0, !(next_mb[4] < s3_done),
        2'b0, !(next_mb[3] <= s4_done + 1'b1), !(next_mb[3] < s2_done),
        2'b0, !(next_mb[2] <= s3_done + 1'b1), !(next_mb[2] < s1_done),
        !(next_mb[1] <= ec_done + QP_DISTANCE), !(top_need_q <= s3_done),
        !(next_mb[1] <= s2_done + 1'b1), !(next_mb[1] < fetched),
        3'b0, !(next_mb[0] < s3_done + SOURCE_SLOTS)
    })
);
