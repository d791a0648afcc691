// -----------------------------------------------------------------------------
// pav_fme_datapath.sv
// Nine Hadamard units and coefficient groups
// -----------------------------------------------------------------------------

module pav_fme_datapath
  import pav_pkg::*;
  import pav_fme_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   clear,
    input  logic                                   row_valid,
    input  logic     [PART_INDEX_W-1:0]            row_part,
    input  logic     [             1:0]            row_index,
    input  logic                                   row_first,
    input  logic                                   row_last,
    input  residue_t [   POSITIONS-1:0][      3:0] row_residues,
    output logic                                   group_valid,
    output logic     [PART_INDEX_W-1:0]            group_part,
    output logic                                   group_first,
    output logic                                   group_last,
    output coef_t    [   POSITIONS-1:0][GROUP-1:0] group_coefs,
    output logic                                   busy
);

  // Rows into the units until the block's coefficients are out
  localparam int LATENCY = 2;

  typedef struct packed {
    logic [PART_INDEX_W-1:0] part;
    logic                    first;
    logic                    last;
  } tag_t;

  // ---------------------------------------------------------------------------
  // Units, one per integer position
  // ---------------------------------------------------------------------------

  logic [POSITIONS-1:0] coef_valid;
  logic [POSITIONS-1:0] unit_busy;
  coef_t [POSITIONS-1:0][BLOCKS_4X4-1:0] coefs;

  for (genvar position = 0; position < POSITIONS; position++) begin : g_unit
    pav_fme_hadamard u_hadamard (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear      (clear),
        .in_valid   (row_valid),
        .in_row     (row_index),
        .in_residues(row_residues[position]),
        .out_valid  (coef_valid[position]),
        .busy       (unit_busy[position]),
        .out_coefs  (coefs[position])
    );
  end

  // ---------------------------------------------------------------------------
  // Block tags, delayed with the units
  // ---------------------------------------------------------------------------

  tag_t [LATENCY-1:0] tags;
  tag_t tag_in;

  assign tag_in = '{part: row_part, first: row_first, last: row_last};

  always_ff @(posedge clk) begin
    if (row_valid && (row_index == 2'd3)) begin
      tags[0] <= tag_in;
    end
    tags[LATENCY-1:1] <= tags[LATENCY-2:0];
  end

  // ---------------------------------------------------------------------------
  // Coefficients held for four groups
  // ---------------------------------------------------------------------------

  // Blocks follow each other every four cycles, which is exactly the time the
  // four groups of the held block take.
  coef_t [POSITIONS-1:0][BLOCKS_4X4-1:0] held;
  tag_t held_tag;
  logic [1:0] group_index;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      group_valid <= 1'b0;
      group_index <= '0;
    end else if (coef_valid[0]) begin
      group_valid <= 1'b1;
      group_index <= '0;
    end else if (group_valid) begin
      group_valid <= (group_index != 2'd3);
      group_index <= group_index + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (coef_valid[0]) begin
      held     <= coefs;
      held_tag <= tags[LATENCY-1];
    end
  end

  assign busy        = unit_busy[0] || group_valid;
  assign group_part  = held_tag.part;
  assign group_first = held_tag.first && (group_index == 2'd0);
  assign group_last  = held_tag.last && (group_index == 2'd3);

  always_comb begin
    for (int position = 0; position < POSITIONS; position++) begin
      for (int coef = 0; coef < GROUP; coef++) begin
        group_coefs[position][coef] = held[position][{group_index, 2'(coef)}];
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // Every unit takes the same rows, so the first one's valid stands for all
  logic unused;
  assign unused = ^{coef_valid[POSITIONS-1:1], unit_busy[POSITIONS-1:1]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
