// -----------------------------------------------------------------------------
// pav_ec_synbuf.sv
// Syntax buffer between S3 and the entropy coder
// -----------------------------------------------------------------------------

// Coefficient words sit in a two-port RAM at {slot, word}. Header records and
// coded-word flags are flip-flops. Slots are coded in the order of their
// header commits, so the entry index chosen by S3 is kept in a queue.
module pav_ec_synbuf
  import pav_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          clear,
    // S3 side
    output logic                [                    1:0] free_slots,
    input  logic                                          coef_valid,
    input  logic                [      SYNTAX_SLOT_W-1:0] coef_slot,
    input  logic                [SYNTAX_WORD_INDEX_W-1:0] coef_word,
    input  logic                [      SYNTAX_WORD_W-1:0] coef_data,
    input  logic                                          hdr_valid,
    input  logic                [      SYNTAX_SLOT_W-1:0] hdr_slot,
    input  mb_syntax_t                                    hdr,
    input  logic                [       SYNTAX_WORDS-1:0] coded_words,
    // Entropy coder side
    output logic                                          head_valid,
    output mb_syntax_t                                    head_hdr,
    output logic                [       SYNTAX_WORDS-1:0] head_coded,
    input  logic                                          release_slot,
    input  logic                                          read_sel,
    input  logic                [SYNTAX_WORD_INDEX_W-1:0] read_word,
    output pav_ec_pkg::levels_t                           read_data
);

  localparam int WORDS_PER_SLOT = 1 << SYNTAX_WORD_INDEX_W;
  localparam int RAM_DEPTH = SYNTAX_SLOTS * WORDS_PER_SLOT;
  localparam int ORDER_COUNT_W = $clog2(SYNTAX_SLOTS + 1);

  localparam logic [1:0] FREE_ALL = 2'(SYNTAX_SLOTS);

  logic [SYNTAX_SLOT_W-1:0] head_slot;
  logic [SYNTAX_WORD_W-1:0] read_word_data;

  // ---------------------------------------------------------------------------
  // Coefficient words
  // ---------------------------------------------------------------------------

  pav_ram_tp #(
      .WIDTH(SYNTAX_WORD_W),
      .DEPTH(RAM_DEPTH)
  ) u_coef_ram (
      .clk    (clk),
      .wr_sel (coef_valid),
      .wr_addr({coef_slot, coef_word}),
      .wr_data(coef_data),
      .wr_mask('1),
      .rd_sel (read_sel),
      .rd_addr({head_slot, read_word}),
      .rd_data(read_word_data)
  );

  assign read_data = pav_ec_pkg::levels_t'(read_word_data);

  // ---------------------------------------------------------------------------
  // Headers
  // ---------------------------------------------------------------------------

  mb_syntax_t                    hdr_store  [SYNTAX_SLOTS];
  logic       [SYNTAX_WORDS-1:0] coded_store[SYNTAX_SLOTS];

  always_ff @(posedge clk) begin
    if (hdr_valid) begin
      hdr_store[hdr_slot]   <= hdr;
      coded_store[hdr_slot] <= coded_words;
    end
  end

  // ---------------------------------------------------------------------------
  // Commit order
  // ---------------------------------------------------------------------------

  logic                     order_empty;
  // S3 commits only into free entries, the checker asserts it
  // verilator lint_off UNUSEDSIGNAL
  logic                     order_full;
  // verilator lint_on UNUSEDSIGNAL
  logic [ORDER_COUNT_W-1:0] order_count;

  pav_fifo #(
      .WIDTH(SYNTAX_SLOT_W),
      .DEPTH(SYNTAX_SLOTS)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (hdr_valid),
      .push_data(hdr_slot),
      .pop      (release_slot),
      .pop_data (head_slot),
      .empty    (order_empty),
      .full     (order_full),
      .count    (order_count)
  );

  // Slot numbers past the last slot read as an empty entry
  logic head_in_range;

  assign head_in_range = {1'b0, head_slot} < unsigned'((SYNTAX_SLOT_W + 1)'(SYNTAX_SLOTS));
  assign head_valid    = !order_empty;
  assign head_hdr      = head_in_range ? hdr_store[head_slot] : '0;
  assign head_coded    = head_in_range ? coded_store[head_slot] : '0;
  assign free_slots    = FREE_ALL - order_count;

endmodule
