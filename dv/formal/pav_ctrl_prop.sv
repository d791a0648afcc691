// -----------------------------------------------------------------------------
// pav_ctrl_prop.sv
// Proof properties of the job and status queues
// -----------------------------------------------------------------------------

module pav_ctrl_prop #(
    parameter int COUNT_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               job_push,
    input logic               job_pop,
    input logic               job_full,
    input logic               job_empty,
    input logic [COUNT_W-1:0] job_count,
    input logic               status_push,
    input logic               status_pop,
    input logic               status_full,
    input logic               status_empty,
    input logic [COUNT_W-1:0] status_count,
    input logic [COUNT_W-1:0] status_reserved,
    input logic               frame_start,
    input logic               frame_active,
    input logic               seq_busy,
    input logic [        3:0] seq_state
);
  import pav_pkg::*;

  localparam logic [COUNT_W-1:0] JOB_SLOTS = COUNT_W'(unsigned'(JOB_DEPTH));
  localparam logic [COUNT_W-1:0] STATUS_SLOTS = COUNT_W'(unsigned'(STATUS_DEPTH));

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  // Reset in the first cycle
  reset_first_m :
  assume property (@(posedge clk) started || !rst_n);

  // ---------------------------------------------------------------------------
  // Jobs and their status entries, in pairs
  // ---------------------------------------------------------------------------

  // Jobs taken from the queue less status entries written, which must stay 0
  // or 1 so that the n-th status entry belongs to the n-th job
  logic [1:0] open_jobs;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_jobs <= '0;
    end else begin
      open_jobs <= open_jobs + 2'(job_pop) - 2'(status_push);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  job_no_overflow_a :
  assert property (@(posedge clk) !rst_n || !(job_push && job_full));

  job_no_underflow_a :
  assert property (@(posedge clk) !rst_n || !(job_pop && job_empty));

  status_no_overflow_a :
  assert property (@(posedge clk) !rst_n || !(status_push && status_full));

  status_no_underflow_a :
  assert property (@(posedge clk) !rst_n || !(status_pop && status_empty));

  status_room_a :
  assert property (@(posedge clk) !rst_n || status_count + status_reserved <= STATUS_SLOTS);

  job_level_a :
  assert property (@(posedge clk) !rst_n || job_count <= JOB_SLOTS);

  // A job leaves the queue and its frame starts only with a status entry held
  job_pop_reserved_a :
  assert property (@(posedge clk) !rst_n || !job_pop || status_reserved != '0);

  frame_start_reserved_a :
  assert property (@(posedge clk) !rst_n || !frame_start || status_reserved != '0);

  // One job at a time, each closed by its own status entry
  jobs_paired_a :
  assert property (@(posedge clk) !rst_n || open_jobs <= 2'd1);

  pop_when_closed_a :
  assert property (@(posedge clk) !rst_n || !job_pop || open_jobs == '0);

  push_when_open_a :
  assert property (@(posedge clk) !rst_n || !status_push || open_jobs == 2'd1);

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------

  // Sequencer states in their order of declaration
  localparam logic [3:0] SEQ_DECIDE = 4'd1;
  localparam logic [3:0] SEQ_START = 4'd4;
  localparam logic [3:0] SEQ_RUN = 4'd5;
  localparam logic [3:0] SEQ_END = 4'd8;

  logic choosing;
  logic in_frame;

  assign choosing = seq_state >= SEQ_DECIDE && seq_state < SEQ_START;
  assign in_frame = seq_state >= SEQ_RUN && seq_state <= SEQ_END;

  state_range_a :
  assert property (@(posedge clk) !rst_n || seq_state <= SEQ_END);

  // The sequencer holds one reservation from taking a job to its status
  // entry, and the job is open from its frame start to that entry
  reserved_busy_a :
  assert property (@(posedge clk) !rst_n || status_reserved == COUNT_W'(seq_busy));

  active_in_frame_a :
  assert property (@(posedge clk) !rst_n || frame_active == in_frame);

  open_in_frame_a :
  assert property (@(posedge clk) !rst_n || open_jobs == 2'(frame_start || in_frame));

  job_held_a :
  assert property (@(posedge clk) !rst_n || !choosing || !job_empty);

endmodule

bind pav_ctrl pav_ctrl_prop #(
    .COUNT_W($clog2(pav_pkg::JOB_DEPTH + 1))
) u_prop (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_push       (job_push),
    .job_pop        (job_pop),
    .job_full       (job_full),
    .job_empty      (job_empty),
    .job_count      (job_count),
    .status_push    (status_push),
    .status_pop     (status_pop),
    .status_full    (status_full),
    .status_empty   (status_empty),
    .status_count   (status_count),
    .status_reserved(status_reserved),
    .frame_start    (frame.frame_start),
    .frame_active   (frame.frame_active),
    .seq_busy       (seq_busy),
    .seq_state      (u_seq.state)
);
