// -----------------------------------------------------------------------------
// pav_ec_cabac_ctx.sv
// CABAC context store, initialization and state update
// -----------------------------------------------------------------------------

// The 399 context states are flip-flops. A decision bin reads its state, and
// the updated state is written back at the edge that moves the bin on, so the
// next bin reads it in the following cycle without a hazard.
//
// Trial bins write a second bank and mark the context dirty, and read the
// second bank where it is dirty. The first bin after a trial drops the marks,
// which restores every state the trial changed.
module pav_ec_cabac_ctx
  import pav_pkg::*;
  import pav_ec_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            clear,
    // Initialization, clause 9.3.1.1
    input  logic                            init_start,
    input  logic [           QP_W-1:0]      slice_qp,
    input  logic [CTX_INIT_TYPE_W-1:0]      init_type,
    output logic                            init_busy,
    output logic                            init_done,
    // Decision bin in stage 1
    input  logic                            update,
    input  logic                            trial,
    input  logic                            trial_over,
    input  logic [    CTX_INDEX_W-1:0]      ctx_index,
    input  logic                            bin_value,
    output logic                            lps,
    output logic [                3:0][7:0] range_lps
);

  localparam int STATE_W = 6;
  localparam int CONTEXT_W = STATE_W + 1;  // valMPS above pStateIdx
  localparam logic [CTX_INDEX_W-1:0] LAST_CTX = CTX_INDEX_W'(CTX_COUNT - 1);

  logic        [      CONTEXT_W-1:0] store       [CTX_COUNT];
  logic        [      CONTEXT_W-1:0] trial_store [CTX_COUNT];
  logic        [      CTX_COUNT-1:0] dirty;

  // ---------------------------------------------------------------------------
  // Initialization sequence
  // ---------------------------------------------------------------------------

  logic                              read_valid;
  logic        [    CTX_INDEX_W-1:0] read_index;
  logic                              write_valid;
  logic        [    CTX_INDEX_W-1:0] write_index;
  logic        [           QP_W-1:0] qp;
  logic        [CTX_INIT_TYPE_W-1:0] table_type;
  logic signed [                7:0] table_m;
  logic signed [                7:0] table_n;
  logic signed [                7:0] m;
  logic signed [                7:0] n;

  pav_ec_cabac_init_tab u_init_tab (
      .ctx_index(read_index),
      .init_type(table_type),
      .m        (table_m),
      .n        (table_n)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      init_busy   <= 1'b0;
      init_done   <= 1'b0;
      read_valid  <= 1'b0;
      read_index  <= '0;
      write_valid <= 1'b0;
      write_index <= '0;
      qp          <= '0;
      table_type  <= '0;
    end else if (init_start) begin
      init_busy   <= 1'b1;
      init_done   <= 1'b0;
      read_valid  <= 1'b1;
      read_index  <= '0;
      write_valid <= 1'b0;
      qp          <= slice_qp;
      table_type  <= init_type;
    end else begin
      write_valid <= read_valid;
      write_index <= read_index;
      if (read_valid) begin
        read_valid <= (read_index != LAST_CTX);
        read_index <= read_index + 1'b1;
      end
      if (write_valid && (write_index == LAST_CTX)) begin
        init_busy <= 1'b0;
        init_done <= 1'b1;
      end
    end
  end

  // Table values, data only
  always_ff @(posedge clk) begin
    if (read_valid) begin
      m <= table_m;
      n <= table_n;
    end
  end

  // ---------------------------------------------------------------------------
  // preCtxState from m, n and SliceQPY
  // ---------------------------------------------------------------------------

  localparam int PRODUCT_W = 15;
  localparam int PRE_W = 11;

  logic signed [PRODUCT_W-1:0] product;
  logic signed [    PRE_W-1:0] pre_state;
  logic        [CONTEXT_W-1:0] init_word;

  // The arithmetic shift is the floor of the standard's >> on a negative product
  assign product   = PRODUCT_W'(m) * PRODUCT_W'(signed'({1'b0, qp}));
  assign pre_state = PRE_W'(product >>> 4) + PRE_W'(n);

  always_comb begin
    if (pre_state <= PRE_W'(1)) begin
      init_word = {1'b0, STATE_W'(62)};
    end else if (pre_state <= PRE_W'(63)) begin
      init_word = {1'b0, STATE_W'(PRE_W'(63) - pre_state)};
    end else if (pre_state < PRE_W'(126)) begin
      init_word = {1'b1, STATE_W'(pre_state - PRE_W'(64))};
    end else begin
      init_word = {1'b1, STATE_W'(62)};
    end
  end

  // ---------------------------------------------------------------------------
  // State read and transition, tables 9-44 and 9-45
  // ---------------------------------------------------------------------------

  logic [CONTEXT_W-1:0] word;
  logic [  STATE_W-1:0] state;
  logic                 mps;
  logic [  STATE_W-1:0] next_lps;
  logic [  STATE_W-1:0] next_mps;
  logic [CONTEXT_W-1:0] next_word;

  // Indexes past the last context read zero, the checker asserts none comes
  always_comb begin
    word = '0;
    if (ctx_index <= LAST_CTX) begin
      word = (trial && dirty[ctx_index]) ? trial_store[ctx_index] : store[ctx_index];
    end
  end

  assign state = word[STATE_W-1:0];
  assign mps   = word[CONTEXT_W-1];
  assign lps   = (bin_value != mps);

  pav_ec_cabac_range_tab u_range_tab (
      .state    (state),
      .range_lps(range_lps),
      .next_lps (next_lps),
      .next_mps (next_mps)
  );

  always_comb begin
    if (lps) begin
      next_word = {mps ^ (state == '0), next_lps};
    end else begin
      next_word = {mps, next_mps};
    end
  end

  // ---------------------------------------------------------------------------
  // Store, data only
  // ---------------------------------------------------------------------------

  // Initialization and bins never overlap, the checker asserts it
  always_ff @(posedge clk) begin
    if (write_valid) begin
      store[write_index] <= init_word;
    end else if (update && !trial) begin
      store[ctx_index] <= next_word;
    end
  end

  always_ff @(posedge clk) begin
    if (update && trial) begin
      trial_store[ctx_index] <= next_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Trial marks
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || clear || init_start || trial_over) begin
      dirty <= '0;
    end else if (update && trial && (ctx_index <= LAST_CTX)) begin
      dirty[ctx_index] <= 1'b1;
    end
  end

endmodule
