// -----------------------------------------------------------------------------
// pav_fme_hadamard.sv
// 4x4 Hadamard transform of residues, one row per cycle
// -----------------------------------------------------------------------------

module pav_fme_hadamard
  import pav_pkg::*;
  import pav_fme_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      in_valid,
    input  logic     [           1:0] in_row,
    input  residue_t [           3:0] in_residues,
    output logic                      out_valid,
    output logic                      busy,
    output coef_t    [BLOCKS_4X4-1:0] out_coefs
);

  // Sign of H[i][k], with H rows 1 1 1 1, 1 1 -1 -1, 1 -1 -1 1, 1 -1 1 -1
  function automatic logic negative(input int i, input logic [1:0] k);
    case (i)
      1:       return k[1];
      2:       return k[1] ^ k[0];
      3:       return k[0];
      default: return 1'b0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Horizontal transform
  // ---------------------------------------------------------------------------

  logic signed [RESIDUE_W:0] sum01;
  logic signed [RESIDUE_W:0] sum23;
  logic signed [RESIDUE_W:0] diff01;
  logic signed [RESIDUE_W:0] diff23;
  logic row_valid;
  logic [1:0] row_index;
  row_coef_t [3:0] row_coefs;

  assign sum01  = (RESIDUE_W + 1)'(in_residues[0]) + (RESIDUE_W + 1)'(in_residues[1]);
  assign sum23  = (RESIDUE_W + 1)'(in_residues[2]) + (RESIDUE_W + 1)'(in_residues[3]);
  assign diff01 = (RESIDUE_W + 1)'(in_residues[0]) - (RESIDUE_W + 1)'(in_residues[1]);
  assign diff23 = (RESIDUE_W + 1)'(in_residues[2]) - (RESIDUE_W + 1)'(in_residues[3]);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      row_valid <= 1'b0;
    end else begin
      row_valid <= in_valid;
    end
  end

  assign busy = row_valid || out_valid;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      row_index    <= in_row;
      row_coefs[0] <= ROW_COEF_W'(sum01) + ROW_COEF_W'(sum23);
      row_coefs[1] <= ROW_COEF_W'(sum01) - ROW_COEF_W'(sum23);
      row_coefs[2] <= ROW_COEF_W'(diff01) - ROW_COEF_W'(diff23);
      row_coefs[3] <= ROW_COEF_W'(diff01) + ROW_COEF_W'(diff23);
    end
  end

  // ---------------------------------------------------------------------------
  // Vertical transform, accumulated over the four rows
  // ---------------------------------------------------------------------------

  // The coefficients stay in place for the cycle after the fourth row, which
  // is when the next block's first row can overwrite them at the earliest.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= row_valid && (row_index == 2'd3);
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid) begin
      for (int i = 0; i < 4; i++) begin
        for (int j = 0; j < 4; j++) begin
          coef_t base;
          base = (row_index == 2'd0) ? coef_t'(0) : out_coefs[4*i+j];
          if (negative(i, row_index)) begin
            out_coefs[4*i+j] <= base - COEF_W'(row_coefs[j]);
          end else begin
            out_coefs[4*i+j] <= base + COEF_W'(row_coefs[j]);
          end
        end
      end
    end
  end

endmodule
