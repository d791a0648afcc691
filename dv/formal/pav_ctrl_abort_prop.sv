// -----------------------------------------------------------------------------
// pav_ctrl_abort_prop.sv
// Quiet stage starts after a frame abort
// -----------------------------------------------------------------------------

// Unit pipelines that a frame abort clears, such as the mode decision costs,
// rely on no stage starting within ABORT_GAP cycles after the abort pulse
module pav_ctrl_abort_prop #(
    parameter int STAGES    = 9,
    parameter int ABORT_GAP = 11
) (
    input logic              clk,
    input logic              rst_n,
    input logic              abort,
    input logic [STAGES-1:0] starts
);

  localparam int GAP_W = $clog2(ABORT_GAP + 1);

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Reset in the first cycle
  reset_first_m :
  assume property (@(posedge clk) started || !rst_n);

  // Cycles left of the quiet time
  logic [GAP_W-1:0] quiet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet <= '0;
    end else if (abort) begin
      quiet <= GAP_W'(ABORT_GAP);
    end else if (quiet != '0) begin
      quiet <= quiet - 1'b1;
    end
  end

  no_start_at_abort_a :
  assert property (@(posedge clk) !rst_n || !abort || starts == '0);

  no_start_after_abort_a :
  assert property (@(posedge clk) !rst_n || quiet == '0 || starts == '0);

  c_last_quiet :
  cover property (@(posedge clk) rst_n && quiet == GAP_W'(1));

endmodule

bind pav_ctrl pav_ctrl_abort_prop u_abort_prop (
    .clk   (clk),
    .rst_n (rst_n),
    .abort (frame.abort),
    .starts({
      stage_fetch.start,
      stage_ime.start,
      stage_fme.start,
      stage_intra.start,
      stage_md.start,
      stage_mc.start,
      stage_tq.start,
      stage_dbk.start,
      stage_ec.start
    })
);
