// -----------------------------------------------------------------------------
// pav_state_probe.sv
// Clock enable counter per state of a unit
// -----------------------------------------------------------------------------
module pav_state_probe #(
    parameter int STATE_W = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic [STATE_W-1:0] state,
    input logic               enable
);

  import "DPI-C" function int pav_state_probe_register(input string path);
  import "DPI-C" function void pav_state_probe_sample(
    input int probe,
    input int state,
    input bit enabled
  );

  int probe;

  initial probe = pav_state_probe_register($sformatf("%m"));

  always @(posedge clk) begin
    if (rst_n) pav_state_probe_sample(probe, int'(state), enable);
  end

endmodule

bind pav_ime pav_state_probe #(
    .STATE_W(4)
) u_state_probe (
    .clk   (clk),
    .rst_n (rst_n),
    .state (state),
    .enable(clock_enable)
);

bind pav_tq pav_state_probe #(
    .STATE_W(5)
) u_state_probe (
    .clk   (clk),
    .rst_n (rst_n),
    .state (u_seq.state),
    .enable(gate_enable)
);
