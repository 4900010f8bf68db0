`timescale 1ns / 1fs

module tb_band_if;
  import csh_pkg::*;

  localparam longint Watchdog = 3_000_000;
  localparam real CorePeriod = 1.746;
  localparam real BandNominal = 14.0 * CorePeriod;

  localparam logic [19:0] Base = 20'h02100;
  localparam logic [19:0] Status = Base + 20'h00;
  localparam logic [19:0] FaultCount = Base + 20'h04;
  localparam logic [19:0] FaultCause = Base + 20'h08;
  localparam logic [19:0] DropCount = Base + 20'h0C;
  localparam logic [19:0] Agc = Base + 20'h10;
  localparam logic [19:0] Requant = Base + 20'h14;
  localparam logic [19:0] StatWindow = Base + 20'h18;
  localparam logic [19:0] StatSeq = Base + 20'h1C;
  localparam logic [19:0] StatMag = Base + 20'h20;
  localparam logic [19:0] StatPow = Base + 20'h24;
  localparam logic [19:0] StatFull = Base + 20'h28;
  localparam logic [19:0] StartLo = Base + 20'h2C;
  localparam logic [19:0] StartHi = Base + 20'h30;

  // samples lost in the write-side reset synchronizer after a release
  localparam int unsigned ReleaseEdges = 3;

  logic       clk;
  logic       rst_n;
  logic       band_clk;
  logic       band_rst_n;
  logic       band_valid;
  logic [7:0] band_i;
  logic [7:0] band_q;
  logic [5:0] band_agc;
  round_t     round;
  reg_req_t   req;
  reg_rsp_t   rsp;
  sample3_t   sample;
  logic       fault;

  csh_band_if #(
    .BandIndex (1)
  ) dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .band_clk_i   (band_clk),
    .band_rst_ni  (band_rst_n),
    .band_valid_i (band_valid),
    .band_i_i     (band_i),
    .band_q_i     (band_q),
    .band_agc_o   (band_agc),
    .round_i      (round),
    .reg_req_i    (req),
    .reg_rsp_o    (rsp),
    .sample_o     (sample),
    .fault_o      (fault)
  );

  int unsigned passed;
  int unsigned failed;
  longint      cycle;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // core clock and the round counter a time base would drive; the drop tests may hold it
  bit freeze_rounds;

  initial clk = 1'b0;
  always #(CorePeriod / 2) clk = ~clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round.index      <= '0;
      round.slot       <= '0;
      round.start      <= 1'b1;
      round.meas_epoch <= 1'b0;
    end else if (!(freeze_rounds && round.slot == 8)) begin
      round.slot  <= round.slot == 13 ? '0 : round.slot + 1;
      round.start <= round.slot == 13;
      if (round.slot == 13) begin
        round.index <= round.index + 1;
      end
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // band clock with a settable period, a stop and a random start phase
  real band_half;
  bit  band_stopped;

  initial begin
    band_clk = 1'b0;
    #(($urandom_range(1000) / 1000.0) * BandNominal);
    forever begin
      #(band_half);
      if (!band_stopped) begin
        band_clk = ~band_clk;
      end
    end
  end

  // band samples: n counts every band clock edge
  typedef enum {
    DataTimeline,
    DataRandom
  } data_mode_e;

  typedef struct {
    logic [7:0] i;
    logic [7:0] q;
    bit         timeline;
  } band_sample_t;

  data_mode_e   data_mode;
  longint       n_next;
  band_sample_t history[longint];
  bit           drop_valid_once;
  longint       release_edge;
  bit           watch_release;
  int unsigned  drops_seen;

  // values that requantize to each code with the default thresholds 16, 32, 48
  function automatic logic [7:0] timeline_value(int unsigned code);
    logic [7:0] magnitudes[4];
    magnitudes = '{8'd8, 8'd24, 8'd40, 8'd100};
    return code[2] ? 8'(-magnitudes[code[1:0]]) : magnitudes[code[1:0]];
  endfunction

  function automatic logic [7:0] random_value();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 4) return 8'h80;
    if (pick < 8) return 8'h7F;
    if (pick < 60) return 8'($signed($urandom_range(80)) - 40);
    return 8'($urandom());
  endfunction

  always @(negedge band_clk) begin
    band_sample_t s;
    if (data_mode == DataTimeline) begin
      s.i = timeline_value(n_next % 8);
      s.q = timeline_value((n_next / 8) % 8);
      s.timeline = 1'b1;
    end else begin
      s.i = random_value();
      s.q = random_value();
      s.timeline = 1'b0;
    end
    history[n_next] = s;
    band_i = s.i;
    band_q = s.q;
    band_valid = !drop_valid_once;
    drop_valid_once = 1'b0;
    if (history.exists(n_next - 400)) history.delete(n_next - 400);
  end

  always @(posedge band_clk) begin
    drops_seen += dut.u_fifo.wr_drop_o;
    if (watch_release && band_rst_n && rst_n) begin
      release_edge = n_next;
      watch_release = 1'b0;
    end
    n_next++;
  end

  // requantizer reference
  logic [7:0] thresholds[3];

  function automatic logic [2:0] ref_code(logic [7:0] x);
    int magnitude;
    int level;
    magnitude = x[7] ? 256 - int'(x) : int'(x);
    level = 0;
    for (int k = 0; k < 3; k++) begin
      if (magnitude >= int'(thresholds[k])) level++;
    end
    return {x[7], 2'(level)};
  endfunction

  function automatic int code_to_timeline(logic [2:0] code);
    return int'(code);
  endfunction

  // output checker: every valid sample after the first of a run must follow its predecessor
  longint      offset;
  bit          aligned;
  bit          fault_since_valid;
  longint      last_valid_round;
  longint      last_n;
  longint      last_align_round;
  int unsigned fault_pulses;
  int unsigned valid_rounds;
  int unsigned invalid_rounds;
  int unsigned invalid_run;
  int unsigned longest_invalid_run;
  int unsigned last_invalid_run;
  int unsigned shift_errors;
  int unsigned data_errors;
  int unsigned skip_data_checks;
  longint      first_n_after_reset;
  bit          expect_first;

  // window sums of the samples presented, for the power statistics
  bit          stat_on;
  longint      stat_first_round;
  int unsigned stat_window;
  longint      stat_mag[int unsigned];
  longint      stat_pow[int unsigned];
  longint      stat_full[int unsigned];

  function automatic int abs8(logic [7:0] x);
    return x[7] ? 256 - int'(x) : int'(x);
  endfunction

  function automatic int sq8(logic [7:0] x);
    return $signed(x) * $signed(x);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      aligned           = 1'b0;
      fault_since_valid = 1'b1;
      invalid_run       = 0;
    end else if (round.start) begin
      longint r;
      r = longint'(round.index);
      if (fault) fault_pulses++;
      if (fault) fault_since_valid = 1'b1;
      if (!sample.valid) begin
        if (aligned && !fault) begin
          shift_errors++;
          $error("round %0d: invalid sample without a fault pulse", r);
        end
        invalid_rounds++;
        invalid_run++;
        fault_since_valid = fault_since_valid | aligned;
        aligned = 1'b0;
        check(sample.i == 0 && sample.q == 0 && !sample.blanked, "invalid sample not zero");
      end else begin
        longint n;
        valid_rounds++;
        if (invalid_run > 0) begin
          last_invalid_run = invalid_run;
          if (invalid_run > longest_invalid_run) longest_invalid_run = invalid_run;
        end
        invalid_run = 0;
        check(!sample.blanked, "band interface set blanked");
        if (!aligned) begin
          // learn the sample number from the timeline code
          int residue;
          residue = code_to_timeline(sample.i) + 8 * code_to_timeline(sample.q);
          n = n_next - 1;
          while (n % 64 != residue) n--;
          if (!history.exists(n) || !history[n].timeline) begin
            data_errors++;
            $error("round %0d: realigned on a sample that is not a timeline sample", r);
          end
          if (expect_first) begin
            check(n == first_n_after_reset, $sformatf(
                  "first sample after reset is band edge %0d, expected %0d", n,
                  first_n_after_reset));
            expect_first = 1'b0;
          end
          offset  = r - n;
          aligned = 1'b1;
          last_align_round = r;
        end else begin
          n = r - offset;
          if (!fault_since_valid && n - last_n != r - last_valid_round) begin
            shift_errors++;
          end
          if (!history.exists(n)) begin
            data_errors++;
            $error("round %0d: no band sample %0d", r, n);
          end else if (skip_data_checks == 0) begin
            logic [2:0] exp_i;
            logic [2:0] exp_q;
            exp_i = ref_code(history[n].i);
            exp_q = ref_code(history[n].q);
            if (sample.i != exp_i || sample.q != exp_q) begin
              data_errors++;
              if (data_errors < 10) begin
                $error("round %0d sample %0d: code %0d/%0d, expected %0d/%0d from %0d/%0d", r,
                       n, sample.i, sample.q, exp_i, exp_q, $signed(history[n].i),
                       $signed(history[n].q));
              end
            end
          end
        end
        if (stat_on && r >= stat_first_round && history.exists(n)) begin
          int unsigned w;
          w = int'((r - stat_first_round) / stat_window) + 1;
          stat_mag[w] += abs8(history[n].i) + abs8(history[n].q);
          stat_pow[w] += sq8(history[n].i) + sq8(history[n].q);
          stat_full[w] += (history[n].i == 8'h80 || history[n].i == 8'h7F ||
                           history[n].q == 8'h80 || history[n].q == 8'h7F);
        end
        fault_since_valid = 1'b0;
        last_n = n;
        last_valid_round = r;
      end
      if (skip_data_checks > 0) skip_data_checks--;
    end
  end

  // register port
  task automatic reg_access(input bit write, input logic [19:0] addr, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] rdata,
                            output logic err);
    @(negedge clk);
    req.valid = 1'b1;
    req.write = write;
    req.addr  = addr;
    req.wdata = data;
    req.wstrb = strobe;
    do @(posedge clk); while (!rsp.ready);
    rdata = rsp.rdata;
    err   = rsp.err;
    @(negedge clk);
    req = '0;
  endtask

  task automatic write_reg(logic [19:0] addr, logic [31:0] data, bit expect_err = 1'b0,
                           logic [3:0] strobe = 4'hF);
    logic [31:0] rdata;
    logic        err;
    reg_access(1'b1, addr, data, strobe, rdata, err);
    check(err == expect_err, $sformatf("write %05h: err %0b, expected %0b", addr, err, expect_err));
  endtask

  task automatic read_reg(logic [19:0] addr, output logic [31:0] value, input bit expect_err = 1'b0);
    logic err;
    reg_access(1'b0, addr, '0, 4'h0, value, err);
    check(err == expect_err, $sformatf("read %05h: err %0b, expected %0b", addr, err, expect_err));
  endtask

  task automatic expect_reg(logic [19:0] addr, logic [31:0] value, string what);
    logic [31:0] got;
    read_reg(addr, got);
    check(got == value, $sformatf("%s: read %08h, expected %08h", what, got, value));
  endtask

  task automatic wait_rounds(int unsigned rounds);
    repeat (rounds * 14) @(posedge clk);
  endtask

  // fault counters as the host sees them, against the pulses the testbench counted
  int unsigned base_faults;
  logic [31:0] base_causes;

  task automatic snapshot_faults();
    read_reg(FaultCount, base_faults);
    read_reg(FaultCause, base_causes);
    check(base_faults == fault_pulses, $sformatf("FAULT_COUNT %0d, fault pulses %0d", base_faults,
                                                 fault_pulses));
  endtask

  task automatic expect_faults(int unsigned min_total, int unsigned max_total,
                               int unsigned cause_field, int unsigned min_cause, string what);
    logic [31:0] total;
    logic [31:0] causes;
    int unsigned grown[4];
    read_reg(FaultCount, total);
    read_reg(FaultCause, causes);
    for (int k = 0; k < 4; k++) begin
      grown[k] = 8'(causes[8*k+:8] - base_causes[8*k+:8]);
    end
    check(total - base_faults >= min_total && total - base_faults <= max_total,
          $sformatf("%s: %0d faults, expected %0d to %0d", what, total - base_faults, min_total,
                    max_total));
    check(grown[cause_field] >= min_cause, $sformatf("%s: cause %0d grew by %0d", what,
                                                     cause_field, grown[cause_field]));
    check(grown[0] + grown[1] + grown[2] + grown[3] == total - base_faults,
          $sformatf("%s: causes do not add up to the fault count", what));
    check(total == fault_pulses, $sformatf("%s: FAULT_COUNT %0d, pulses %0d", what, total,
                                           fault_pulses));
    $display("%s: %0d fault(s), causes underflow %0d overflow %0d missing %0d reset %0d, last invalid run %0d rounds, %0d dropped in all",
             what, total - base_faults, grown[0], grown[1], grown[2], grown[3], last_invalid_run,
             drops_seen);
  endtask

  task automatic expect_running(string what);
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;
    read_reg(Status, status);
    check(status[0] == 1'b1 && aligned, $sformatf("%s: band not delivering (status %08h)", what,
                                                  status));
    read_reg(StartLo, low);
    read_reg(StartHi, high);
    check({high[15:0], low} == 48'(last_align_round), $sformatf(
          "%s: START_INDEX %0d, first sample of the run in round %0d", what, {high[15:0], low},
          last_align_round));
  endtask

  // drop exactly count samples in one run. With the reads held the fifo fills and every band
  // edge drops; reads resume after count - 2 drops, and the write side sees the first read two
  // edges later. A single drop comes from a slow upward drift of the fifo level instead.
  task automatic drop_samples(int unsigned count);
    int unsigned start;
    start = drops_seen;
    if (count == 1) begin
      band_half = BandNominal / 2 * (1.0 - 2000.0e-6);
      wait (drops_seen - start >= 1);
      band_half = BandNominal / 2;
    end else begin
      while (round.slot != 7) @(negedge clk);
      freeze_rounds = 1'b1;
      wait (drops_seen - start >= count - 2);
      @(negedge clk);
      freeze_rounds = 1'b0;
    end
    wait_rounds(40);
    check(drops_seen - start == count, $sformatf("dropped %0d samples for a drop of %0d",
                                                 drops_seen - start, count));
  endtask

  task automatic release_core_reset();
    @(negedge clk);
    rst_n = 1'b1;
    watch_release = 1'b1;
    wait (!watch_release);
    first_n_after_reset = release_edge + ReleaseEdges;
    expect_first = 1'b1;
  endtask

  initial begin
    logic [31:0] value;
    logic [31:0] seq_before;
    int ppm_runs[3];
    longint unsigned drop_counts[5];

    passed = 0;
    failed = 0;
    cycle = 0;
    fault_pulses = 0;
    valid_rounds = 0;
    invalid_rounds = 0;
    longest_invalid_run = 0;
    last_invalid_run = 0;
    shift_errors = 0;
    data_errors = 0;
    skip_data_checks = 0;
    drops_seen = 0;
    freeze_rounds = 1'b0;
    stat_on = 1'b0;
    expect_first = 1'b0;
    watch_release = 1'b0;
    drop_valid_once = 1'b0;
    data_mode = DataTimeline;
    n_next = 0;
    thresholds = '{8'd16, 8'd32, 8'd48};
    band_half = BandNominal / 2;
    band_stopped = 1'b0;
    req = '0;
    band_valid = 1'b0;
    band_i = '0;
    band_q = '0;
    rst_n = 1'b0;
    band_rst_n = 1'b0;
    void'($urandom(7));

    // band out of reset first, then the core: first sample stored is on the third band edge
    repeat (30) @(posedge clk);
    @(negedge band_clk);
    band_rst_n = 1'b1;
    repeat (3) @(posedge band_clk);
    release_core_reset();

    // reset values and illegal accesses
    expect_reg(Agc, 32'h20, "AGC reset");
    expect_reg(Requant, 32'h0030_2010, "REQUANT reset");
    expect_reg(StatWindow, 32'd4091, "STAT_WINDOW reset");
    expect_reg(FaultCount, 32'h0, "FAULT_COUNT reset");
    write_reg(FaultCount, 32'h1, 1'b1);
    write_reg(Status, 32'h1, 1'b1);
    write_reg(StartLo, 32'h1, 1'b1);
    write_reg(Base + 20'h34, 32'h1, 1'b1);
    read_reg(Base + 20'h34, value, 1'b1);
    read_reg(Base + 20'h11, value, 1'b1);
    check(band_agc == 6'h20, "band_agc_o reset value");

    wait_rounds(40);
    expect_running("after start");
    check(!expect_first, "a first sample was delivered after reset");
    read_reg(Status, value);
    check(value[31:30] == 2'd1, "band index in STATUS");
    check(value[12:8] >= 6 && value[12:8] <= 9, $sformatf("level %0d in STATUS", value[12:8]));
    snapshot_faults();

    // long runs at nominal rate and at plus and minus 100 ppm
    ppm_runs = '{0, 100, -100};
    for (int k = 0; k < 3; k++) begin
      band_half = BandNominal / 2 * (1.0 - $itor(ppm_runs[k]) * 1.0e-6);
      wait_rounds(25000);
      expect_faults(0, 0, 0, 0, $sformatf("%0d ppm run", int'(ppm_runs[k])));
      expect_running("after long run");
      read_reg(Status, value);
      $display("level %0d after %0d ppm", value[12:8], int'(ppm_runs[k]));
    end
    band_half = BandNominal / 2;
    wait_rounds(20);

    // a missing sample is a fault, never a shift
    snapshot_faults();
    @(posedge band_clk);
    drop_valid_once = 1'b1;
    wait_rounds(30);
    expect_faults(1, 1, 2, 1, "one missing sample");
    expect_running("after missing sample");

    // overflow drops, each seen
    drop_counts = '{1, 15, 16, 17, 32};
    for (int k = 0; k < 5; k++) begin
      snapshot_faults();
      drop_samples(drop_counts[k]);
      wait_rounds(20);
      expect_faults(1, 1, 1, 1, $sformatf("drop of %0d", drop_counts[k]));
      expect_running("after drop");
    end
    read_reg(DropCount, value);
    // each gap carries a drop count that saturates at 15
    check(value == 1 + 15 + 15 + 15 + 15, $sformatf("DROP_COUNT %0d for %0d dropped", value,
                                                     drops_seen));

    // underflow: band clock stops for 12 rounds
    snapshot_faults();
    band_stopped = 1'b1;
    wait_rounds(12);
    band_stopped = 1'b0;
    wait_rounds(30);
    expect_faults(1, 1, 0, 1, "underflow");
    expect_running("after underflow");

    // requantizer on random data with several threshold sets
    data_mode = DataRandom;
    wait_rounds(30);
    for (int k = 0; k < 4; k++) begin
      logic [7:0] t1;
      logic [7:0] t2;
      logic [7:0] t3;
      t1 = 8'($urandom_range(1, 40));
      t2 = t1 + 8'($urandom_range(1, 40));
      t3 = t2 + 8'($urandom_range(1, 47));
      while (round.slot != 7) @(negedge clk);
      write_reg(Requant, {8'h0, t3, t2, t1});
      thresholds = '{t1, t2, t3};
      skip_data_checks = 3;
      wait_rounds(2000);
    end
    write_reg(Requant, 32'h0030_2010);
    thresholds = '{8'd16, 8'd32, 8'd48};
    skip_data_checks = 3;
    wait_rounds(10);

    // power statistics over windows of 300 samples
    read_reg(StatSeq, seq_before);
    while (round.slot != 5) @(negedge clk);
    stat_first_round = longint'(round.index) + 2;
    stat_window = 300;
    stat_mag.delete();
    stat_pow.delete();
    stat_full.delete();
    stat_on = 1'b1;
    write_reg(StatWindow, 32'd299);
    for (int k = 0; k < 4; k++) begin
      logic [31:0] seq;
      logic [31:0] mag;
      logic [31:0] pow;
      logic [31:0] full;
      int unsigned w;
      wait_rounds(450);
      read_reg(StatSeq, seq);
      read_reg(StatMag, mag);
      read_reg(StatPow, pow);
      read_reg(StatFull, full);
      w = seq - seq_before;
      check(w >= 1, "no window completed");
      check(mag == stat_mag[w] && pow == stat_pow[w] && full == stat_full[w], $sformatf(
            "window %0d: sums %0d %0d %0d, expected %0d %0d %0d", w, mag, pow, full,
            stat_mag[w], stat_pow[w], stat_full[w]));
    end
    stat_on = 1'b0;

    // agc word into the band domain
    write_reg(Agc, 32'h15);
    repeat (12) @(posedge band_clk);
    check(band_agc == 6'h15, $sformatf("band_agc_o %02h after writing 15", band_agc));

    // band reset alone in mid traffic: one fault, agc back to reset value, then resent
    data_mode = DataTimeline;
    wait_rounds(30);
    snapshot_faults();
    @(negedge band_clk);
    band_rst_n = 1'b0;
    #1;
    check(band_agc == 6'h20, "band_agc_o during band reset");
    repeat (5) @(posedge band_clk);
    @(negedge band_clk);
    band_rst_n = 1'b1;
    watch_release = 1'b1;
    wait (!watch_release);
    first_n_after_reset = release_edge + ReleaseEdges;
    expect_first = 1'b1;
    wait_rounds(30);
    expect_faults(1, 1, 3, 1, "band reset");
    check(!expect_first, "a first sample was delivered after the band reset");
    expect_running("after band reset");
    check(band_agc == 6'h15, $sformatf("band_agc_o %02h after band reset", band_agc));

    // core reset alone in mid traffic: agc holds, counters clear, restart from half full
    @(negedge clk);
    rst_n = 1'b0;
    repeat (20) @(posedge clk);
    check(band_agc == 6'h15, "band_agc_o holds during core reset");
    check(!sample.valid && !fault, "outputs idle during core reset");
    fault_pulses = 0;
    release_core_reset();
    expect_reg(FaultCount, 32'h0, "FAULT_COUNT after core reset");
    wait_rounds(30);
    check(!expect_first, "a first sample was delivered after the core reset");
    expect_running("after core reset");
    check(band_agc == 6'h20, $sformatf("band_agc_o %02h after core reset", band_agc));
    base_faults = 0;
    base_causes = 0;
    expect_faults(0, 0, 0, 0, "core reset");

    check(shift_errors == 0, $sformatf("%0d samples shifted without a fault", shift_errors));
    check(data_errors == 0, $sformatf("%0d sample mismatches", data_errors));
    $display("%0d valid and %0d invalid rounds, longest invalid run %0d, %0d samples dropped",
             valid_rounds, invalid_rounds, longest_invalid_run, drops_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
