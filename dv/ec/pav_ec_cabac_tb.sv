// -----------------------------------------------------------------------------
// pav_ec_cabac_tb.sv
// CABAC arithmetic coder against the model's coder
// -----------------------------------------------------------------------------

// Slices of random bins at random QP and initialization type are coded by the
// design and by the model's CabacEncoder, and the output is compared bit for
// bit, with every forwarded element at the model's bit position. A
// macroblock end must carry the model's shift count less its written bits,
// the offset that the packer adds to its bit count. Output stalls
// vary per slice. A last run without stalls must take one cycle per bin.
module pav_ec_cabac_tb;
  import pav_pkg::*;
  import pav_ec_pkg::*;

  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int SLICES = 48;
  localparam int THROUGHPUT_BINS = 20_000;
  localparam int INIT_CYCLES_MAX = CTX_COUNT + 4;

  import "DPI-C" function int cabac_ref_open();
  import "DPI-C" function int cabac_ref_table_mismatches();
  import "DPI-C" function void cabac_ref_init(
    int slice_qp,
    int init_type
  );
  import "DPI-C" function void cabac_ref_bin(
    int kind,
    int value,
    int ctx
  );
  import "DPI-C" function int cabac_ref_low();
  import "DPI-C" function int cabac_ref_range();
  import "DPI-C" function int cabac_ref_outstanding();
  import "DPI-C" function int cabac_ref_bit_count();
  import "DPI-C" function int cabac_ref_shifts();
  import "DPI-C" function int cabac_ref_bit(int index);
  import "DPI-C" function void cabac_ref_save();
  import "DPI-C" function void cabac_ref_restore();

  logic                           clk;
  logic                           rst_n;
  logic                           clear;
  logic                           init_start;
  logic     [           QP_W-1:0] slice_qp;
  logic     [CTX_INIT_TYPE_W-1:0] init_type;
  logic                           init_done;
  logic                           bin_valid;
  logic                           bin_ready;
  bin_t                           bin;
  logic                           out_valid;
  logic                           out_ready;
  element_t                       out_element;
  logic     [    PCM_COUNT_W-1:0] limit;
  logic                           verdict_valid;
  logic                           verdict_pcm;
  logic                           busy;
  logic                           trial;

  int                             cycle;
  int                             errors;
  int                             stall_percent;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL ec_cabac watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  pav_ec_cabac u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .init_start   (init_start),
      .slice_qp     (slice_qp),
      .init_type    (init_type),
      .init_done    (init_done),
      .bin_valid    (bin_valid),
      .bin_ready    (bin_ready),
      .bin          (bin),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_element  (out_element),
      .limit        (limit),
      .verdict_valid(verdict_valid),
      .verdict_pcm  (verdict_pcm),
      .busy         (busy)
  );

  // ---------------------------------------------------------------------------
  // Output side: random stalls and comparison
  // ---------------------------------------------------------------------------

  element_t expected_elements [$];
  int       expected_positions[$];
  int       received_bits;
  int       received_elements;
  int       chunks;
  int       long_runs;

  always @(negedge clk) begin
    out_ready <= ($urandom_range(99) >= stall_percent);
  end

  task automatic report(input string what);
    errors++;
    if (errors <= 20) begin
      $display("  mismatch at cycle %0d: %s", cycle, what);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && !clear && out_valid && out_ready) begin
      if ((expected_positions.size() != 0) && (expected_positions[0] == received_bits)) begin
        if (out_element !== expected_elements[0]) begin
          report($sformatf("element %p, expected %p", out_element, expected_elements[0]));
        end
        void'(expected_elements.pop_front());
        void'(expected_positions.pop_front());
        received_elements++;
      end else if (out_element.kind != ELEM_BITS) begin
        report($sformatf("element %p at bit %0d, none expected", out_element, received_bits));
      end else if ((out_element.length == '0) || (out_element.length > LENGTH_W'(WORD_W))) begin
        report($sformatf("chunk of %0d bits", out_element.length));
      end else begin
        chunks++;
        if ((expected_positions.size() != 0) &&
            (received_bits + int'(out_element.length) > expected_positions[0])) begin
          report($sformatf("chunk crosses the element at bit %0d", expected_positions[0]));
        end
        for (int index = int'(out_element.length) - 1; index >= 0; index--) begin
          if (int'(out_element.value[index]) != cabac_ref_bit(received_bits)) begin
            report($sformatf(
                   "bit %0d is %0d, model %0d",
                   received_bits,
                   out_element.value[index],
                   cabac_ref_bit(
                       received_bits
                   )
                   ));
          end
          received_bits++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bin side
  // ---------------------------------------------------------------------------

  int source_gap_percent;
  int bins_sent;

  // Bit count of section 9.2 of the encoder specification since the slice
  // start: shifts, and three bits for the flush end of every I_PCM restart
  int slice_shift_base;
  int slice_bit_base;
  int pcm_restarts;
  bit engine_flushed;
  int count_marks;

  // A macroblock end leaves with the count minus the bits written
  function automatic element_t expected_element(input element_t element);
    element_t expected;
    int       offset;
    expected = element;
    if (element.kind == ELEM_MB_END) begin
      offset = (cabac_ref_shifts() - slice_shift_base) + 3 * pcm_restarts -
               (cabac_ref_bit_count() - slice_bit_base);
      expected.value = {(VALUE_W - 1)'(offset), element.value[0]};
      count_marks++;
    end
    return expected;
  endfunction

  task automatic send(input bin_kind_e kind, input logic value, input int ctx,
                      input element_t element);
    while ($urandom_range(
        99
    ) < source_gap_percent) begin
      @(negedge clk);
    end
    bin_valid     = 1'b1;
    bin.kind      = kind;
    bin.value     = value;
    bin.ctx_index = CTX_INDEX_W'(ctx);
    bin.element   = element;
    bin.trial     = trial;
    while (!bin_ready) begin
      @(negedge clk);
    end
    if (kind == BIN_ELEMENT) begin
      expected_elements.push_back(expected_element(element));
      expected_positions.push_back(cabac_ref_bit_count());
    end else begin
      if (kind == BIN_START) begin
        pcm_restarts += int'(engine_flushed);
        engine_flushed = 1'b0;
      end else if ((kind == BIN_TERMINATE) && value) begin
        engine_flushed = 1'b1;
      end
      if ((kind == BIN_BYPASS) && (cabac_ref_outstanding() > 64)) begin
        long_runs++;
      end
      cabac_ref_bin(int'(kind), int'(value), ctx);
    end
    bins_sent++;
    @(negedge clk);
    bin_valid = 1'b0;
  endtask

  function automatic element_t no_element();
    return make_element(ELEM_BITS, '0, '0);
  endfunction

  // Contexts that the initialization type defines, never the terminate ctx
  function automatic int random_context(input int type_index);
    int ctx;
    do begin
      ctx = $urandom_range(CTX_COUNT - 1);
    end while ((ctx == int'(CTX_TERMINATE)) || ((type_index == 0) && (ctx >= 11) && (ctx <= 59)));
    return ctx;
  endfunction

  // A bypass value that keeps the model's low in the middle half, so that
  // every shift adds an outstanding bit
  function automatic logic steered_value();
    int doubled;
    doubled = 2 * cabac_ref_low();
    if ((doubled >= 512) && (doubled < 1024)) begin
      return 1'b0;
    end
    if ((doubled + cabac_ref_range() >= 512) && (doubled + cabac_ref_range() < 1024)) begin
      return 1'b1;
    end
    return 1'($urandom_range(1));
  endfunction

  task automatic initialize(input int qp, input int type_index);
    int start_cycle;
    @(negedge clk);
    slice_qp   = QP_W'(qp);
    init_type  = CTX_INIT_TYPE_W'(type_index);
    init_start = 1'b1;
    cabac_ref_init(qp, type_index);
    slice_shift_base = cabac_ref_shifts();
    slice_bit_base   = cabac_ref_bit_count();
    pcm_restarts     = 0;
    engine_flushed   = 1'b0;
    @(negedge clk);
    init_start  = 1'b0;
    start_cycle = cycle;
    while (!init_done) begin
      @(negedge clk);
    end
    if (cycle - start_cycle > INIT_CYCLES_MAX) begin
      report($sformatf("initialization took %0d cycles", cycle - start_cycle));
    end
  endtask

  task automatic wait_drained();
    int limit;
    limit = 0;
    while ((busy || (expected_positions.size() != 0)) && (limit < 100_000)) begin
      @(negedge clk);
      limit++;
    end
    if (received_bits != cabac_ref_bit_count()) begin
      report($sformatf("%0d bits out, model wrote %0d", received_bits, cabac_ref_bit_count()));
    end
    if (expected_positions.size() != 0) begin
      report($sformatf("%0d elements not forwarded", expected_positions.size()));
    end
  endtask

  // I_PCM path: flush, alignment and samples, engine start
  task automatic pcm_samples();
    int samples;
    send(BIN_TERMINATE, 1'b1, int'(CTX_TERMINATE), no_element());
    send(BIN_ELEMENT, 1'b0, 0, make_element(ELEM_ALIGN, '0, '0));
    samples = $urandom_range(1, 6);
    for (int sample = 0; sample < samples; sample ++) begin
      send(BIN_ELEMENT, 1'b0, 0, make_element(ELEM_BITS, VALUE_W'($urandom_range(255)), 8));
    end
    send(BIN_START, 1'b0, 0, no_element());
  endtask

  task automatic slice(input int index, input int bin_count, input bit allow_clear);
    int type_index;
    int repeat_contexts[4];
    int bias;
    int choice;
    int run;
    bit steer;
    type_index    = $urandom_range(CTX_INIT_TYPES - 1);
    stall_percent = (index % 4 == 0) ? 0 : $urandom_range(10, 90);
    source_gap_percent = (index % 3 == 0) ? 0 : $urandom_range(0, 50);
    bias = $urandom_range(2) * 45 + 5;
    steer = (index % 2 == 1);
    foreach (repeat_contexts[slot]) begin
      repeat_contexts[slot] = random_context(type_index);
    end
    initialize($urandom_range(51), type_index);
    send(BIN_START, 1'b0, 0, no_element());
    for (int count = 0; count < bin_count; count++) begin
      choice = $urandom_range(99);
      if (choice < 35) begin
        send(BIN_DECISION, 1'($urandom_range(99) < bias), random_context(type_index), no_element());
      end else if (choice < 65) begin
        send(BIN_DECISION, 1'($urandom_range(99) < bias), repeat_contexts[$urandom_range(3)],
             no_element());
      end else if (choice < 85) begin
        run = $urandom_range(1, steer ? 300 : 24);
        for (int bypass = 0; bypass < run; bypass++) begin
          send(BIN_BYPASS, steer ? steered_value() : 1'($urandom_range(1)), 0, no_element());
        end
      end else if (choice < 91) begin
        send(BIN_TERMINATE, 1'b0, int'(CTX_TERMINATE), no_element());
      end else if (choice < 97) begin
        send(BIN_ELEMENT, 1'b0, 0, make_element(ELEM_MB_END, VALUE_W'($urandom_range(1)), '0));
      end else if (choice < 98) begin
        pcm_samples();
      end else if (choice < 99) begin
        trial_group(type_index);
      end else if (allow_clear) begin
        // Frame abort in mid-slice, then a fresh reference
        @(negedge clk);
        clear = 1'b1;
        @(negedge clk);
        clear = 1'b0;
        expected_elements.delete();
        expected_positions.delete();
        received_bits = 0;
        if (cabac_ref_open() != 0) begin
          $display("FAIL ec_cabac model coder could not be opened");
          $fatal(1);
        end
        return;
      end
    end
    send(BIN_TERMINATE, 1'b1, int'(CTX_TERMINATE), no_element());
    send(BIN_ELEMENT, 1'b0, 0, make_element(ELEM_MB_END, '0, '0));
    send(BIN_ELEMENT, 1'b0, 0, make_element(ELEM_ALIGN, '0, '0));
    wait_drained();
  endtask

  // ---------------------------------------------------------------------------
  // Trials of flagged macroblocks
  // ---------------------------------------------------------------------------

  // A group of bins is sent as a trial with a random limit, then again as
  // coded. The verdict must be the model's, taken after each bin by the rules
  // of the I_PCM check, and the coded bins must come out as if no trial had
  // been sent. Once the verdict is seen the rest of the trial is not sent, as
  // the binarizer does.
  localparam int TRIAL_BINS_MAX = 600;

  int trial_verdicts;
  bit trial_verdict_seen;
  bit trial_verdict_pcm;
  int trials;
  int trials_pcm;
  int trials_early;
  int trials_at_end;

  always @(posedge clk) begin
    if (rst_n && verdict_valid) begin
      trial_verdicts++;
      trial_verdict_seen <= 1'b1;
      trial_verdict_pcm  <= verdict_pcm;
    end
  end

  task automatic trial_group(input int type_index);
    int kinds[$];
    int values[$];
    int contexts[$];
    int bound;
    int reach;
    int shift_base;
    int expected_at;
    bit expected_pcm;
    int count;
    int wait_cycles;
    int verdicts_before;
    count = $urandom_range(1, TRIAL_BINS_MAX);
    bound = 0;
    for (int index = 0; index < count; index++) begin
      int choice;
      choice = $urandom_range(99);
      if (choice < 70) begin
        kinds.push_back(int'(BIN_DECISION));
        values.push_back($urandom_range(1));
        contexts.push_back(random_context(type_index));
        bound += 6;
      end else if (choice < 97) begin
        kinds.push_back(int'(BIN_BYPASS));
        values.push_back($urandom_range(1));
        contexts.push_back(0);
        bound += 1;
      end else begin
        kinds.push_back(int'(BIN_TERMINATE));
        values.push_back(0);
        contexts.push_back(int'(CTX_TERMINATE));
        bound += 1;
      end
    end

    // Expected verdict: the first bin after which it is certain, else the end
    limit = PCM_COUNT_W'($urandom_range(bound));
    cabac_ref_save();
    shift_base   = cabac_ref_shifts();
    reach        = bound;
    expected_at  = count;
    expected_pcm = 1'b0;
    if (reach <= int'(limit)) begin
      expected_at = 0;
    end else begin
      for (int index = 0; index < count; index++) begin
        cabac_ref_bin(kinds[index], values[index], contexts[index]);
        reach -= (kinds[index] == int'(BIN_DECISION)) ? 6 : 1;
        if (cabac_ref_shifts() - shift_base > int'(limit)) begin
          expected_pcm = 1'b1;
          expected_at  = index + 1;
          break;
        end
        if (cabac_ref_shifts() - shift_base + reach <= int'(limit)) begin
          expected_at = index + 1;
          break;
        end
      end
    end
    cabac_ref_restore();

    // Trial
    verdicts_before    = trial_verdicts;
    trial_verdict_seen = 1'b0;
    trial              = 1'b1;
    send(BIN_TRIAL, 1'b0, 0, make_element(ELEM_BITS, VALUE_W'(bound), '0));
    for (int index = 0; index < count && !trial_verdict_seen; index++) begin
      send_trial(bin_kind_e'(kinds[index]), 1'(values[index]), contexts[index]);
    end
    if (!trial_verdict_seen) begin
      send_trial(BIN_ELEMENT, 1'b0, 0);
    end
    trial = 1'b0;
    wait_cycles = 0;
    while (!trial_verdict_seen && (wait_cycles < 100)) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (!trial_verdict_seen) begin
      report($sformatf("trial of %0d bins, limit %0d: no verdict", count, limit));
    end else if (trial_verdict_pcm != expected_pcm) begin
      report($sformatf(
             "trial of %0d bins, bound %0d, limit %0d: verdict %0d, model %0d",
             count,
             bound,
             limit,
             trial_verdict_pcm,
             expected_pcm
             ));
    end
    repeat (4) @(negedge clk);
    if (trial_verdicts != verdicts_before + 1) begin
      report($sformatf("%0d verdicts for one trial", trial_verdicts - verdicts_before));
    end
    trials++;
    trials_pcm += int'(expected_pcm);
    trials_early += int'(!expected_pcm && (expected_at < count));
    trials_at_end += int'(!expected_pcm && (expected_at == count));

    // The same bins coded from the state before the trial
    for (int index = 0; index < count; index++) begin
      send(bin_kind_e'(kinds[index]), 1'(values[index]), contexts[index], no_element());
    end
  endtask

  // A trial bin goes to the design only
  task automatic send_trial(input bin_kind_e kind, input logic value, input int ctx);
    bin_valid     = 1'b1;
    bin.kind      = kind;
    bin.value     = value;
    bin.ctx_index = CTX_INDEX_W'(ctx);
    bin.element   = (kind == BIN_ELEMENT) ? make_element(ELEM_MB_END, '0, '0) : no_element();
    bin.trial     = 1'b1;
    while (!bin_ready) begin
      @(negedge clk);
    end
    @(negedge clk);
    bin_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Throughput without stalls
  // ---------------------------------------------------------------------------

  int stall_cycles;
  bit measuring;

  always @(posedge clk) begin
    if (measuring && bin_valid && !bin_ready) begin
      stall_cycles++;
    end
  end

  task automatic throughput_run();
    int first_cycle;
    int repeat_context;
    stall_percent      = 0;
    source_gap_percent = 0;
    repeat_context     = random_context(1);
    initialize(26, 1);
    send(BIN_START, 1'b0, 0, no_element());
    measuring   = 1'b1;
    first_cycle = cycle;
    bin_valid   = 1'b1;
    for (int count = 0; count < THROUGHPUT_BINS; count++) begin
      int choice;
      choice = $urandom_range(99);
      bin.element = no_element();
      bin.trial = 1'b0;
      if (choice < 40) begin
        bin.kind      = BIN_DECISION;
        bin.ctx_index = CTX_INDEX_W'(random_context(1));
      end else if (choice < 70) begin
        bin.kind      = BIN_DECISION;
        bin.ctx_index = CTX_INDEX_W'(repeat_context);
      end else if (choice < 97) begin
        bin.kind      = BIN_BYPASS;
        bin.ctx_index = '0;
      end else begin
        bin.kind      = BIN_TERMINATE;
        bin.ctx_index = CTX_TERMINATE;
      end
      bin.value = (bin.kind == BIN_TERMINATE) ? 1'b0 : 1'($urandom_range(1));
      while (!bin_ready) begin
        @(negedge clk);
      end
      cabac_ref_bin(int'(bin.kind), int'(bin.value), int'(bin.ctx_index));
      bins_sent++;
      @(negedge clk);
    end
    bin_valid = 1'b0;
    measuring = 1'b0;
    $display("  throughput: %0d bins in %0d cycles, %0d stalled", THROUGHPUT_BINS,
             cycle - first_cycle, stall_cycles);
    if ((stall_cycles != 0) || (cycle - first_cycle != THROUGHPUT_BINS)) begin
      report($sformatf("%0d bins took %0d cycles", THROUGHPUT_BINS, cycle - first_cycle));
    end
    send(BIN_TERMINATE, 1'b1, int'(CTX_TERMINATE), no_element());
    wait_drained();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  int table_mismatches;

  initial begin
    rst_n              = 1'b0;
    clear              = 1'b0;
    init_start         = 1'b0;
    slice_qp           = '0;
    init_type          = '0;
    bin_valid          = 1'b0;
    bin                = '0;
    trial              = 1'b0;
    limit              = PCM_LIMIT_CAP;
    stall_percent      = 0;
    source_gap_percent = 0;
    if (cabac_ref_open() != 0) begin
      $display("FAIL ec_cabac the model's CABAC tables are missing");
      $fatal(1);
    end
    table_mismatches = cabac_ref_table_mismatches();
    if (table_mismatches != 0) begin
      report($sformatf("%0d table entries differ from the model's", table_mismatches));
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int index = 0; index < SLICES; index++) begin
      slice(index, (index < 4) ? 40 : $urandom_range(200, 3000), (index % 8 == 5));
    end
    throughput_run();

    $display(
        "  %0d bins, %0d bits in %0d chunks, %0d elements (%0d with a bit count), %0d bypass bins behind 64+ outstanding",
        bins_sent, received_bits, chunks, received_elements, count_marks, long_runs);
    if (count_marks == 0) begin
      report("no macroblock end was forwarded");
    end
    if (long_runs == 0) begin
      report("no outstanding run over 64 bits was reached");
    end
    $display("  %0d trials: %0d I_PCM, %0d normal before the end, %0d normal at the end", trials,
             trials_pcm, trials_early, trials_at_end);
    if ((trials_pcm == 0) || (trials_early == 0) || (trials_at_end == 0)) begin
      report("a kind of verdict was not reached");
    end
    if (errors == 0) begin
      $display("PASS ec_cabac");
      $finish;
    end else begin
      $display("FAIL ec_cabac %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
