// -----------------------------------------------------------------------------
// pav_rc_mul.sv
// Sequential shift-add multiplier of rate control
// -----------------------------------------------------------------------------

module pav_rc_mul #(
    parameter int A_W = 36,
    parameter int B_W = 15,
    localparam int P_W = A_W + B_W,
    localparam int STEP_W = $clog2(B_W + 1)
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           start,
    input  logic [A_W-1:0] multiplicand,
    input  logic [B_W-1:0] multiplier,
    output logic           busy,
    output logic           done,
    output logic [P_W-1:0] product
);

  logic [   P_W-1:0] addend;
  logic [   B_W-1:0] remaining;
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
        steps <= STEP_W'(B_W);
      end else if (busy) begin
        steps <= steps - 1'b1;
        if (steps == STEP_W'(1'b1)) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  // One multiplier bit per cycle, lowest first
  always_ff @(posedge clk) begin
    if (start) begin
      product   <= '0;
      addend    <= P_W'(multiplicand);
      remaining <= multiplier;
    end else if (busy) begin
      if (remaining[0]) begin
        product <= product + addend;
      end
      addend    <= addend << 1;
      remaining <= remaining >> 1;
    end
  end

endmodule
