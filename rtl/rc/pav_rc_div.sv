// -----------------------------------------------------------------------------
// pav_rc_div.sv
// Sequential restoring divider of rate control
// -----------------------------------------------------------------------------

module pav_rc_div #(
    parameter int N_W = 33,
    parameter int D_W = 8,
    localparam int STEP_W = $clog2(N_W + 1)
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           start,
    input  logic [N_W-1:0] numerator,
    input  logic [D_W-1:0] denominator,
    output logic           busy,
    output logic           done,
    output logic [N_W-1:0] quotient
);

  logic [ D_W-1:0] partial;
  logic [   D_W:0] shifted;
  logic [ D_W-1:0] difference;
  logic [ D_W-1:0] divisor;
  logic [STEP_W-1:0] steps;

  // Step control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy  <= 1'b0;
      done  <= 1'b0;
      steps <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy  <= 1'b1;
        steps <= STEP_W'(N_W);
      end else if (busy) begin
        steps <= steps - 1'b1;
        if (steps == STEP_W'(1'b1)) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  // One quotient bit per cycle, highest first. The partial remainder stays
  // below the divisor, so the shifted remainder needs one bit more.
  assign shifted    = {partial, quotient[N_W-1]};
  assign difference = shifted[D_W-1:0] - divisor;

  always_ff @(posedge clk) begin
    if (start) begin
      partial  <= '0;
      quotient <= numerator;
      divisor  <= denominator;
    end else if (busy) begin
      if (shifted >= {1'b0, divisor}) begin
        partial  <= difference;
        quotient <= {quotient[N_W-2:0], 1'b1};
      end else begin
        partial  <= shifted[D_W-1:0];
        quotient <= {quotient[N_W-2:0], 1'b0};
      end
    end
  end

endmodule
