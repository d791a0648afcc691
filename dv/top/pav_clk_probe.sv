// -----------------------------------------------------------------------------
// pav_clk_probe.sv
// Clock enable counter bound into every clock gate
// -----------------------------------------------------------------------------
module pav_clk_probe (
    input logic clk,
    input logic rst_n,
    input logic enable
);

  import "DPI-C" function int pav_clk_probe_register(input string path);
  import "DPI-C" function void pav_clk_probe_sample(
    input int probe,
    input bit enabled
  );

  int probe;

  initial probe = pav_clk_probe_register($sformatf("%m"));

  always @(posedge clk) begin
    if (rst_n) pav_clk_probe_sample(probe, enable);
  end

endmodule

bind pav_clk_gate pav_clk_probe u_clk_probe (
    .clk   (clk),
    .rst_n (rst_n),
    .enable(enable)
);
