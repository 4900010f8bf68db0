`timescale 1ns / 1ps

module acq_search_bench
  import csh_acq_pkg::*;
#(
    parameter int unsigned NumHyp = 32,
    parameter int unsigned NumFft = 4,
    parameter int unsigned CycleLimit = 0,
    parameter bit Detect = 1'b0,
    parameter bit Reference = 1'b0
);

  localparam int unsigned Watchdog = 3_000_000;

  logic clk;
  logic rst_n;
  logic code_wr_valid;
  logic [ACQ_CODE_ADDR_W-1:0] code_wr_addr;
  logic [31:0] code_wr_data;
  logic cap_start;
  logic cap_valid;
  acq_sample_t cap_sample;
  acq_search_cfg_t cfg;
  logic search_start;
  logic abort;
  logic busy;
  logic done;
  acq_result_t result;

  initial clk = 1'b0;
  always #1 clk = !clk;

  csh_acq_search #(
      .NumHyp(NumHyp),
      .NumFft(NumFft)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .test_en_i      (1'b0),
      .code_wr_valid_i(code_wr_valid),
      .code_wr_addr_i (code_wr_addr),
      .code_wr_data_i (code_wr_data),
      .cap_start_i    (cap_start),
      .cap_valid_i    (cap_valid),
      .cap_sample_i   (cap_sample),
      .cfg_i          (cfg),
      .search_start_i (search_start),
      .abort_i        (abort),
      .busy_o         (busy),
      .done_o         (done),
      .result_o       (result)
  );

  int errors;
  int cases_run;

  // A second core with its clocks held on by the test enable must give the same outputs in every
  // cycle, so the gating of the first changes nothing that can be seen.
  int gated_cycles;
  int mismatches;

  if (Reference) begin : g_reference
    logic free_busy;
    logic free_done;
    acq_result_t free_result;

    csh_acq_search #(
        .NumHyp(NumHyp),
        .NumFft(NumFft)
    ) u_free (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .test_en_i      (1'b1),
        .code_wr_valid_i(code_wr_valid),
        .code_wr_addr_i (code_wr_addr),
        .code_wr_data_i (code_wr_data),
        .cap_start_i    (cap_start),
        .cap_valid_i    (cap_valid),
        .cap_sample_i   (cap_sample),
        .cfg_i          (cfg),
        .search_start_i (search_start),
        .abort_i        (abort),
        .busy_o         (free_busy),
        .done_o         (free_done),
        .result_o       (free_result)
    );

    always @(negedge clk) begin
      if (!u_dut.core_clk_en) begin
        gated_cycles++;
      end
      if ({busy, done, result} !== {free_busy, free_done, free_result}) begin
        if (mismatches < 10) begin
          $error("gated core differs from the free-running one: busy %b/%b done %b/%b result %h/%h",
                 busy, free_busy, done, free_done, result, free_result);
        end
        mismatches++;
      end
    end
  end
  int fd;
  string name;
  int narrow;
  int boc;
  int spms;
  int code_len_m1;
  int noncoh_m1;
  int hyp_first;
  int hyp_count_m1;
  int drift_en;
  int drift;
  int cap_len;
  int word_count;
  int action;
  int action_cycle;
  int gap;
  logic [31:0] words[$];
  logic [7:0] samples[$];
  longint expect_field[8];
  int search_cycles;

  task automatic idle_inputs();
    code_wr_valid <= 1'b0;
    cap_start <= 1'b0;
    cap_valid <= 1'b0;
    search_start <= 1'b0;
    abort <= 1'b0;
  endtask

  task automatic load_code();
    foreach (words[w]) begin
      code_wr_valid <= 1'b1;
      code_wr_addr  <= ACQ_CODE_ADDR_W'(w);
      code_wr_data  <= words[w];
      @(posedge clk);
    end
    code_wr_valid <= 1'b0;
  endtask

  task automatic capture();
    cap_start <= 1'b1;
    @(posedge clk);
    cap_start <= 1'b0;
    foreach (samples[n]) begin
      cap_valid <= 1'b1;
      cap_sample <= '{i: samples[n][7:4], q: samples[n][3:0]};
      @(posedge clk);
      if (gap > 0) begin
        cap_valid <= 1'b0;
        repeat (gap) @(posedge clk);
      end
    end
    cap_valid <= 1'b0;
  endtask

  // garbage on the code and capture ports while busy must be dropped
  task automatic disturb(int cycles);
    for (int c = 0; c < cycles; c++) begin
      code_wr_valid <= 1'b1;
      code_wr_addr <= ACQ_CODE_ADDR_W'($urandom_range(0, 40));
      code_wr_data <= $urandom;
      cap_start <= (c == 3);
      cap_valid <= 1'b1;
      cap_sample <= acq_sample_t'($urandom);
      @(posedge clk);
    end
    code_wr_valid <= 1'b0;
    cap_start <= 1'b0;
    cap_valid <= 1'b0;
  endtask

  task automatic run_search(output bit finished);
    int cycles;
    search_start <= 1'b1;
    @(posedge clk);
    search_start <= 1'b0;
    cycles = 1;
    finished = 1'b0;
    while (cycles < Watchdog) begin
      @(posedge clk);
      cycles++;
      if (!busy && !done) begin
        $error("%s: busy low before done", name);
        errors++;
        return;
      end
      if (done) begin
        finished = 1'b1;
        search_cycles = cycles;
        return;
      end
    end
    $error("%s: no done within %0d cycles", name, Watchdog);
    errors++;
  endtask

  // Search time from the acquisition chapter (Search timing): B * N * H / P * 128 cycles for B
  // blocks of N milliseconds, plus a fixed part for the snapshot length and three cycles for
  // every cell of the last block, from search_start_i to done_o, both included. A search in
  // which no block can hold a cell takes 11 cycles counted the same way.
  function automatic int shift_of(int b, int m, int d);
    longint product;
    product = longint'(b) * longint'(m) * longint'(d) + 32768;
    return int'(product >>> 16);
  endfunction

  function automatic int fixed_part(int samples_per_ms);
    case (samples_per_ms)
      2046: return 318;
      4092: return 446;
      20460: return 958;
      default: return -1;
    endcase
  endfunction

  function automatic int expected_cycles();
    int span;
    int block_cells;
    int window;
    int before_wrap;
    int parts[2];
    int blocks;
    int last_cells;
    span = 0;
    if (drift_en != 0) begin
      int high;
      int low;
      high = shift_of(40, noncoh_m1, drift);
      low = shift_of(-40, noncoh_m1, drift);
      span = high < 0 ? -high : high;
      if ((low < 0 ? -low : low) > span) span = low < 0 ? -low : low;
    end
    if (2 * span >= int'(NumHyp)) return 11;
    block_cells = int'(NumHyp) - 2 * span;
    window = hyp_count_m1 + 1;
    before_wrap = spms - hyp_first;
    parts[0] = window < before_wrap ? window : before_wrap;
    parts[1] = window - parts[0];
    blocks = 0;
    last_cells = 0;
    foreach (parts[k]) begin
      if (parts[k] > 0) begin
        blocks += (parts[k] + block_cells - 1) / block_cells;
        last_cells = parts[k] - ((parts[k] - 1) / block_cells) * block_cells;
      end
    end
    return blocks * (noncoh_m1 + 1) * int'(NumHyp / NumFft) * 128 + fixed_part(spms) +
        3 * last_cells;
  endfunction

  task automatic check_result();
    longint got[8];
    got[0] = result.peak_mag;
    got[1] = result.peak_hyp;
    got[2] = longint'(result.peak_bin);
    got[3] = result.second_mag;
    got[4] = result.second_hyp;
    got[5] = longint'(result.second_bin);
    got[6] = result.cell_sum;
    got[7] = result.cell_count;
    for (int k = 0; k < 8; k++) begin
      if (got[k] != expect_field[k]) begin
        $error("%s: result field %0d is %0d, model %0d", name, k, got[k], expect_field[k]);
        errors++;
      end
    end
    $display("%s: peak %0d at hyp %0d bin %0d, second %0d at %0d bin %0d, sum %0d, cells %0d, %0d cycles",
             name, got[0], got[1], got[2], got[3], got[4], got[5], got[6], got[7], search_cycles);
    if (search_cycles != expected_cycles()) begin
      $error("%s: search took %0d cycles, the search timing rule gives %0d", name, search_cycles,
             expected_cycles());
      errors++;
    end
  endtask

  task automatic read_case();
    int value;
    int got;
    got = $fscanf(fd, "case %s %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n", name, narrow, boc,
                  spms, code_len_m1, noncoh_m1, hyp_first, hyp_count_m1, drift_en, drift,
                  cap_len, word_count, action, action_cycle, gap);
    if (got != 15) $fatal(1, "case header not read (%0d fields)", got);
    words.delete();
    samples.delete();
    for (int w = 0; w < word_count; w++) begin
      got = $fscanf(fd, "%h", value);
      words.push_back(value);
    end
    for (int n = 0; n < cap_len; n++) begin
      got = $fscanf(fd, "%h", value);
      if (got != 1) $fatal(1, "sample %0d of %s not read", n, name);
      samples.push_back(8'(value));
    end
    got = $fscanf(fd, "%d %d %d %d %d %d %d %d\n", expect_field[0], expect_field[1],
                  expect_field[2], expect_field[3], expect_field[4], expect_field[5],
                  expect_field[6], expect_field[7]);
    if (got != 8) $fatal(1, "expected result of %s not read", name);
    cfg = '0;
    cfg.code_len_m1 = 14'(code_len_m1);
    cfg.boc = boc[0];
    cfg.spms = ACQ_SPMS_W'(spms);
    cfg.snap_narrow = narrow[0];
    cfg.noncoh_m1 = ACQ_MS_W'(noncoh_m1);
    cfg.hyp_first = ACQ_HYP_W'(hyp_first);
    cfg.hyp_count_m1 = ACQ_HYP_W'(hyp_count_m1);
    cfg.drift_en = drift_en[0];
    cfg.drift_per_bin = ACQ_DRIFT_W'(drift);
  endtask

  // detection by the decision rule of the engine, on the core result
  int truth_fd;
  int threshold;
  int signal_runs;
  int noise_runs;
  int hits;
  int false_hits;
  int float_hits;
  int float_false;

  task automatic judge();
    int kind;
    int phase;
    int bin;
    int float_detect;
    int distance;
    bit detect;
    void'($fscanf(truth_fd, "%d %d %d %d\n", kind, phase, bin, float_detect));
    detect = 80'(result.peak_mag) * 80'(result.cell_count) * 80'(16) >=
        80'(threshold) * 80'(result.cell_sum) && result.cell_count != 0;
    distance = int'(result.peak_hyp) - phase;
    if (distance < 0) distance = -distance;
    if (spms - distance < distance) distance = spms - distance;
    if (kind == 1) begin
      signal_runs++;
      float_hits += float_detect;
      if (detect && distance <= 2 && (int'(result.peak_bin) - bin) <= 1 &&
          (bin - int'(result.peak_bin)) <= 1) begin
        hits++;
      end
    end else begin
      noise_runs++;
      float_false += float_detect;
      if (detect) begin
        false_hits++;
      end
    end
  endtask

  task automatic detection_summary();
    $display("detection: %0d of %0d signal windows (float reference %0d), %0d false of %0d noise windows (float reference %0d), threshold %0d/16",
             hits, signal_runs, float_hits, false_hits, noise_runs, float_false, threshold);
    if (signal_runs == 0 || noise_runs == 0) begin
      $error("no detection runs");
      errors++;
    end else begin
      if (hits * 10 < signal_runs * 9) begin
        $error("detection %0d of %0d is under 90%%", hits, signal_runs);
        errors++;
      end
      if (false_hits * 50 >= noise_runs) begin
        $error("false detections %0d of %0d are not under 2%%", false_hits, noise_runs);
        errors++;
      end
      if ((float_hits - hits) * 20 > signal_runs) begin
        $error("detection %0d trails the floating-point reference %0d by more than 5%%", hits,
               float_hits);
        errors++;
      end
    end
  endtask

  initial begin
    int count;
    bit finished;
    signal_runs = 0;
    noise_runs = 0;
    hits = 0;
    false_hits = 0;
    float_hits = 0;
    float_false = 0;
    if (Detect) begin
      truth_fd = $fopen("truth.txt", "r");
      if (truth_fd == 0) $fatal(1, "truth.txt missing");
      void'($fscanf(truth_fd, "%d\n", threshold));
    end
    errors = 0;
    cases_run = 0;
    gated_cycles = 0;
    mismatches = 0;
    rst_n = 1'b0;
    idle_inputs();
    cfg = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    fd = $fopen("cases.txt", "r");
    if (fd == 0) $fatal(1, "cases.txt missing");
    void'($fscanf(fd, "%d\n", count));
    for (int c = 0; c < count; c++) begin
      read_case();
      load_code();
      if (cap_len > 0) begin
        capture();
      end
      repeat (3) @(posedge clk);
      if (action == 1) begin
        search_start <= 1'b1;
        @(posedge clk);
        search_start <= 1'b0;
        fork
          disturb(action_cycle);
        join
        abort <= 1'b1;
        @(posedge clk);
        abort <= 1'b0;
        @(posedge clk);
        if (busy) begin
          $error("%s: busy one cycle after abort", name);
          errors++;
        end
        for (int k = 0; k < 400; k++) begin
          if (done) begin
            $error("%s: done after abort", name);
            errors++;
          end
          @(posedge clk);
        end
      end else if (action == 2) begin
        search_start <= 1'b1;
        @(posedge clk);
        search_start <= 1'b0;
        repeat (action_cycle) @(posedge clk);
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        if (busy || done) begin
          $error("%s: busy or done in reset", name);
          errors++;
        end
        rst_n <= 1'b1;
        @(posedge clk);
        capture();
        repeat (3) @(posedge clk);
      end
      run_search(finished);
      if (finished) begin
        @(posedge clk);
        if (busy) begin
          $error("%s: busy after done", name);
          errors++;
        end
        check_result();
        if (CycleLimit > 0 && search_cycles >= CycleLimit) begin
          $error("%s: search took %0d cycles, limit %0d", name, search_cycles, CycleLimit);
          errors++;
        end
        if (Detect) begin
          judge();
        end
      end
      cases_run++;
    end
    $fclose(fd);
    if (Detect) begin
      detection_summary();
    end
    if (Reference) begin
      $display("reference: %0d cycles with the core clock stopped, %0d cycles differ", gated_cycles,
               mismatches);
      if (gated_cycles == 0) begin
        $error("the core clock never stopped, so the comparison checked no gating");
        errors++;
      end
      errors += mismatches;
    end
    if (errors == 0 && cases_run == count && count > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors in %0d cases", errors, cases_run);
    end
    $finish;
  end

endmodule
