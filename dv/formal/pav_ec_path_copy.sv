// -----------------------------------------------------------------------------
// pav_ec_path_copy.sv
// Entropy coder element path, wired as in pav_ec
// -----------------------------------------------------------------------------

module pav_ec_path_copy
  import pav_pkg::*;
  import pav_ec_pkg::*;
#(
    parameter int RECORD_DEPTH = 4,
    parameter int LEVEL_DEPTH  = 32
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic                frame_start,
    input  logic                job_valid,
    output logic                job_ready,
    input  walk_job_t           job,
    input  levels_t             job_levels,
    output logic                word_valid,
    input  logic                word_ready,
    output word_t               word,
    output logic                mb_bits_valid,
    output logic [BITS_W-1:0]   mb_bits,
    output logic                hdr_bits_valid,
    output logic [BITS_W-1:0]   hdr_bits,
    output logic                busy
);

  logic         record_push;
  record_t      record_push_data;
  logic         record_full;
  logic         record_pop;
  record_t      record_head;
  logic         record_empty;
  logic         level_push;
  level_entry_t level_push_data;
  logic         level_full;
  logic         level_pop;
  level_entry_t level_head;
  logic         level_empty;
  logic         walk_busy;
  logic         emit_busy;
  logic         pack_busy;
  logic         element_valid;
  logic         element_ready;
  element_t     element;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(RECORD_DEPTH+1)-1:0] record_count;
  logic [ $clog2(LEVEL_DEPTH+1)-1:0] level_count;
  /* verilator lint_on UNUSEDSIGNAL */

  pav_ec_walk u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job           (job),
      .job_levels    (job_levels),
      .record_push   (record_push),
      .record_data   (record_push_data),
      .record_full   (record_full),
      .level_push    (level_push),
      .level_data    (level_push_data),
      .level_full    (level_full),
      .busy          (walk_busy)
  );

  pav_fifo #(
      .WIDTH         ($bits(record_t)),
      .DEPTH         (RECORD_DEPTH)
  ) u_record_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .push          (record_push),
      .push_data     (record_push_data),
      .pop           (record_pop),
      .pop_data      (record_head),
      .empty         (record_empty),
      .full          (record_full),
      .count         (record_count)
  );

  pav_fifo #(
      .WIDTH         ($bits(level_entry_t)),
      .DEPTH         (LEVEL_DEPTH)
  ) u_level_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .push          (level_push),
      .push_data     (level_push_data),
      .pop           (level_pop),
      .pop_data      (level_head),
      .empty         (level_empty),
      .full          (level_full),
      .count         (level_count)
  );

  pav_ec_emit u_emit (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .record_empty  (record_empty),
      .record_data   (record_head),
      .record_pop    (record_pop),
      .level_empty   (level_empty),
      .level_data    (level_head),
      .level_pop     (level_pop),
      .out_valid     (element_valid),
      .out_ready     (element_ready),
      .out_element   (element),
      .busy          (emit_busy)
  );

  pav_ec_pack u_pack (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .in_valid      (element_valid),
      .in_ready      (element_ready),
      .in_element    (element),
      .out_valid     (word_valid),
      .out_ready     (word_ready),
      .out_word      (word),
      .mb_bits_valid (mb_bits_valid),
      .mb_bits       (mb_bits),
      .busy          (pack_busy)
  );

  pav_ec_hdr_bits u_hdr_bits (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .frame_start   (frame_start),
      .taken         (element_valid && element_ready),
      .element       (element),
      .hdr_bits_valid(hdr_bits_valid),
      .hdr_bits      (hdr_bits)
  );

  assign busy = walk_busy || emit_busy || pack_busy;

endmodule
