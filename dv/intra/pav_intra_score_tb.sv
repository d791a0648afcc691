// -----------------------------------------------------------------------------
// pav_intra_score_tb.sv
// Mode scoring testbench with directed block streams
// -----------------------------------------------------------------------------

module pav_intra_score_tb
  import pav_pkg::*;
  import pav_intra_pkg::*;
;

  localparam int MACROBLOCKS = 40;
  localparam int LUMA_BLOCKS = 16;
  localparam int CHROMA_BLOCKS = 8;
  localparam int FINISH_LATENCY = 2;
  localparam int WATCHDOG_CYCLES = 200000;

  logic                clk;
  logic                rst_n;
  logic                flush;
  logic                clear;
  logic                in_valid;
  block_tag_t          in_tag;
  logic [  SATD_W-1:0] in_satd;
  logic                finished;
  intra16_mode_e       luma_mode;
  logic [  COST_W-1:0] luma_cost;
  chroma_mode_e        chroma_mode;
  logic [  COST_W-1:0] chroma_cost;

  int                  errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  pav_intra_score u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .clear      (clear),
      .in_valid   (in_valid),
      .in_tag     (in_tag),
      .in_satd    (in_satd),
      .finished   (finished),
      .luma_mode  (luma_mode),
      .luma_cost  (luma_cost),
      .chroma_mode(chroma_mode),
      .chroma_cost(chroma_cost)
  );

  task automatic fail(input string text);
    $display("FAIL intra score: %s", text);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // Finished flag
  // ---------------------------------------------------------------------------

  // The flag must stay low from a clear or flush until the final block of the
  // macroblock has been taken, and rise exactly FINISH_LATENCY cycles after it
  bit final_taken;
  int since_final;

  always @(posedge clk) begin
    if (rst_n) begin
      if (!final_taken && finished) begin
        fail("finished before the final block");
      end
      if (final_taken && since_final >= FINISH_LATENCY && !finished) begin
        fail("not finished after the final block");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  task automatic idle(input int cycles);
    in_valid = 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      #1;
      if (final_taken) since_final++;
    end
  endtask

  task automatic send_block(input bit chroma, input int mode, input int index, input int blocks,
                            input bit final_block, input int satd);
    in_valid             = 1'b1;
    in_tag               = '0;
    in_tag.chroma        = chroma;
    in_tag.mode          = 2'(mode);
    in_tag.band          = 2'(index / 4);
    in_tag.column        = 2'(index % 4);
    in_tag.first         = (index == 0);
    in_tag.last          = (index == blocks - 1);
    in_tag.final_block   = final_block;
    in_satd              = SATD_W'(satd);
    @(posedge clk);
    #1;
    if (final_block) final_taken = 1'b1;
    else if (final_taken) since_final++;
    in_valid = 1'b0;
    if ($urandom_range(3) == 0) idle($urandom_range(3, 1));
  endtask

  // One macroblock: a clear, the luma modes in ascending order, then the
  // chroma modes. A flush part way through leaves the flag low.
  task automatic run_macroblock(input bit flush_midway);
    int luma_modes[$];
    int chroma_modes[$];
    int best_luma;
    int best_luma_cost;
    int best_chroma;
    int best_chroma_cost;
    int flush_at;
    int sent;

    for (int mode = 0; mode < 4; mode++) begin
      if (mode == 2 || $urandom_range(1) != 0) luma_modes.push_back(mode);
      if (mode == 0 || $urandom_range(1) != 0) chroma_modes.push_back(mode);
    end
    flush_at = flush_midway ? $urandom_range(LUMA_BLOCKS * luma_modes.size()) : -1;

    clear = 1'b1;
    @(posedge clk);
    #1;
    clear       = 1'b0;
    final_taken = 1'b0;
    since_final = 0;

    best_luma = -1;
    best_luma_cost = 0;
    best_chroma = -1;
    best_chroma_cost = 0;
    sent = 0;
    foreach (luma_modes[position]) begin
      int total;
      total = 0;
      for (int index = 0; index < LUMA_BLOCKS; index++) begin
        int satd;
        if (sent == flush_at) begin
          flush = 1'b1;
          @(posedge clk);
          #1;
          flush = 1'b0;
          idle(FINISH_LATENCY + 2);
          return;
        end
        satd = ($urandom_range(7) == 0) ? 65280 : $urandom_range(2000);
        total += satd;
        send_block(1'b0, luma_modes[position], index, LUMA_BLOCKS, 1'b0, satd);
        sent++;
      end
      if (best_luma < 0 || total < best_luma_cost) begin
        best_luma = luma_modes[position];
        best_luma_cost = total;
      end
    end
    foreach (chroma_modes[position]) begin
      int total;
      total = 0;
      for (int index = 0; index < CHROMA_BLOCKS; index++) begin
        int satd;
        satd = $urandom_range(3000);
        total += satd;
        send_block(1'b1, chroma_modes[position], index, CHROMA_BLOCKS,
                   (position == chroma_modes.size() - 1) && (index == CHROMA_BLOCKS - 1), satd);
      end
      if (best_chroma < 0 || total < best_chroma_cost) begin
        best_chroma = chroma_modes[position];
        best_chroma_cost = total;
      end
    end

    idle(FINISH_LATENCY + $urandom_range(2));
    if (int'(luma_mode) != best_luma || int'(luma_cost) != best_luma_cost) begin
      fail($sformatf("luma mode %0d cost %0d, expected mode %0d cost %0d", luma_mode, luma_cost,
                     best_luma, best_luma_cost));
    end
    if (int'(chroma_mode) != best_chroma || int'(chroma_cost) != best_chroma_cost) begin
      fail($sformatf("chroma mode %0d cost %0d, expected mode %0d cost %0d", chroma_mode,
                     chroma_cost, best_chroma, best_chroma_cost));
    end
  endtask

  initial begin
    errors      = 0;
    rst_n       = 1'b0;
    flush       = 1'b0;
    clear       = 1'b0;
    in_valid    = 1'b0;
    in_tag      = '0;
    in_satd     = '0;
    final_taken = 1'b0;
    since_final = 0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    idle(3);

    for (int macroblock = 0; macroblock < MACROBLOCKS; macroblock++) begin
      run_macroblock(macroblock % 5 == 3);
    end

    if (errors != 0) begin
      $display("FAIL intra score: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS intra score (%0d macroblocks)", MACROBLOCKS);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL intra score watchdog");
    $fatal(1);
  end

endmodule
