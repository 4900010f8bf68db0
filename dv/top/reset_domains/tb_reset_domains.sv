module tb_reset_domains;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;
  import csh_tb_regs_pkg::*;

  localparam int Channels = 28;
  localparam int Runs = 4;
  localparam longint TrackRounds = 40920;
  localparam longint BandResetAt = 18000;
  localparam int CoreResetCycles = 60;
  localparam int BandResetEdges = 8;
  localparam int StopEdges = 24;
  localparam logic [5:0] AgcReset = 6'h20;
  localparam logic [5:0] AgcValue[2] = '{6'h11, 6'h2B};
  localparam logic [19:0] AddrAgc = 20'(CSH_BAND_AGC(0));
  localparam logic [19:0] AddrFaultCause = 20'(CSH_BAND_FAULT_CAUSE(0));
  localparam logic [19:0] AddrTimebaseCtrl = 20'(CSH_TB_CTRL);

  // what one run leaves for the comparison between runs
  class run_result;
    prompt_rec_t prompts[int][$];
    csh_meas_rec meas[$];
    longint      start[2];
    longint      cutoff;
  endclass

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env   env;
  run_result results[Runs];
  bit        model_on;
  longint    last_poll_round;
  int        reset_checks;
  int        total_prompts;
  int        total_entries;

  function automatic int band_of(int c);
    foreach (env.plan[p]) begin
      if (env.plan[p].chan == c) return env.sats[env.plan[p].sat].band;
    end
    return -1;
  endfunction

  task automatic service_loop();
    forever begin
      repeat (SLOTS) @(posedge u_harness.clk);
      if (core_up && model_on) env.service();
    end
  endtask

  task automatic run_polled(longint rounds);
    longint until_round;
    until_round = round_now() + rounds;
    while (round_now() < until_round) begin
      env.run_rounds(100);
      env.poll();
      last_poll_round = round_now();
    end
  endtask

  task automatic wait_band_edges(int b, int n);
    if (b == 0) repeat (n) @(posedge u_harness.band_io[0].clk);
    else repeat (n) @(posedge u_harness.band_io[1].clk);
  endtask

  task automatic force_junk(int b, bit on);
    if (on) begin
      if (b == 0) begin
        force u_harness.band_io[0].valid = 1'b1;
        force u_harness.band_io[0].i = 8'h7F;
        force u_harness.band_io[0].q = 8'h80;
      end else begin
        force u_harness.band_io[1].valid = 1'b1;
        force u_harness.band_io[1].i = 8'h7F;
        force u_harness.band_io[1].q = 8'h80;
      end
    end else begin
      if (b == 0) begin
        release u_harness.band_io[0].valid;
        release u_harness.band_io[0].i;
        release u_harness.band_io[0].q;
      end else begin
        release u_harness.band_io[1].valid;
        release u_harness.band_io[1].i;
        release u_harness.band_io[1].q;
      end
    end
  endtask

  // band_agc_o of band b takes value within limit band clocks
  task automatic expect_agc(int b, logic [5:0] value, int limit, string what);
    int k;
    k = 0;
    while (u_harness.band_agc[b] !== value && k < limit) begin
      wait_band_edges(b, 1);
      k++;
    end
    check(u_harness.band_agc[b] === value,
          $sformatf("%s: band %0d AGC output %h, expected %h", what, b, u_harness.band_agc[b], value));
  endtask

  // the release of the core reset falls at the same phase of the band clocks in every run,
  // so every run sees the same start indices
  task automatic release_core_aligned();
    @(posedge u_harness.band_io[0].clk);
    @(negedge u_harness.clk);
    u_harness.rst_n = 1'b1;
  endtask

  task automatic start_run(int run);
    logic [31:0] data;
    longint bursts_at_release;
    results[run] = new();
    env.restart_model();
    bursts_at_release = env.memory.bursts;
    foreach (env.bands[b]) env.bands[b].file_pos = 0;
    fork
      env.start_band(0);
      env.start_band(1);
    join
    model_on = 1'b1;

    // registers at their reset values
    env.read_value(csh_regs::irq_enable(), 32'd0, '1, "IRQ_ENABLE after reset");
    env.read_value(csh_regs::ring(0, RING_CTRL), 32'd0, '1, "ring 0 CTRL after reset");
    env.read_value(csh_regs::ring(0, RING_WR), 32'd0, '1, "ring 0 WR after reset");
    env.read_value(csh_regs::ring(1, RING_WR), 32'd0, '1, "ring 1 WR after reset");
    env.read_value(20'(CSH_DUMP_CTRL), 32'd0, '1, "DUMP_CTRL after reset");
    env.read_value(AddrTimebaseCtrl, 32'd0, '1, "time base CTRL after reset");
    for (int b = 0; b < 2; b++) begin
      env.read_value(AddrAgc + 20'(32'h100 * b), 32'(AgcReset), '1, "AGC register after reset");
      env.read_value(csh_regs::band_fault_count(b), 32'd0, '1, "FAULT_COUNT after reset");
    end
    foreach (env.plan[p]) begin
      env.read_value(csh_regs::chan_status(env.plan[p].chan), 32'd0, '1,
                     "CHAN_STATUS after reset");
    end
    env.host.read_ok(csh_regs::tb_index(), data);
    check(longint'(data) <= round_now() && longint'(data) + 2 >= round_now(),
          $sformatf("round index %0d after reset, testbench expects %0d", data, round_now()));
    check(env.memory.bursts == bursts_at_release, "the master wrote before any ring was set up");

    env.set_prompts(1'b1);
    env.setup_ring(0, env.meas_ring);
    env.setup_ring(1, env.prompt_ring);
    env.host.write_ok(csh_regs::irq_enable(), 32'h3FFF);
    for (int b = 0; b < 2; b++) env.host.write_ok(AddrAgc + 20'(32'h100 * b), 32'(AgcValue[b]));
    for (int b = 0; b < 2; b++) expect_agc(b, AgcValue[b], 40, "AGC write");
    for (int b = 0; b < 2; b++) env.tie_band(b, env.bands[b].seg_start.size() - 1);
    results[run].start[0] = env.start_index[0];
    results[run].start[1] = env.start_index[1];
    env.set_epochs(env.start_index[0] + 3000, 4092);
    env.start_plan();
  endtask

  // core reset alone with channels tracking, ring bursts and host accesses in flight
  task automatic core_reset(bit first_write);
    process traffic;
    csh_axil_master other;
    logic [5:0] agc_before[2];
    int waited;
    int accepted;
    bit done;
    logic [1:0] resp;
    logic [31:0] data;

    waited = 0;
    while (!(u_harness.axi.awvalid || u_harness.axi.wvalid) && waited < 50000) begin
      @(posedge u_harness.clk);
      waited++;
    end
    check(waited < 50000, "no ring burst in flight before the core reset");

    other = new(u_harness.axil);
    fork
      begin
        traffic = process::self();
        forever begin
          other.write(csh_regs::scratch(), $urandom(), resp);
          other.read(csh_regs::chan_status(0), data, resp);
        end
      end
    join_none
    repeat ($urandom_range(40, 5)) @(posedge u_harness.clk);

    model_on = 1'b0;
    foreach (env.bands[b]) env.bands[b].stop();
    agc_before[0] = u_harness.band_agc[0];
    agc_before[1] = u_harness.band_agc[1];
    @(negedge u_harness.clk);
    u_harness.rst_n = 1'b0;
    $display("core reset in round %0d, ring bursts %0d", round_now(), env.memory.bursts);
    for (int k = 0; k < CoreResetCycles; k++) begin
      @(negedge u_harness.clk);
      check(!u_harness.axil.awready && !u_harness.axil.wready && !u_harness.axil.arready &&
            !u_harness.axil.bvalid && !u_harness.axil.rvalid,
            "AXI4-Lite slave active during the core reset");
      check(!u_harness.axi.awvalid && !u_harness.axi.wvalid, "master valid during the core reset");
      for (int b = 0; b < 2; b++) begin
        check(u_harness.band_agc[b] === agc_before[b],
              $sformatf("band %0d AGC output changed during the core reset", b));
      end
      reset_checks++;
    end
    traffic.kill();
    env.host = new(u_harness.axil);
    u_harness.axil.awvalid = 1'b0;
    u_harness.axil.wvalid = 1'b0;
    u_harness.axil.arvalid = 1'b0;
    u_harness.axil.bready = 1'b0;
    u_harness.axil.rready = 1'b0;

    // an access presented in the first cycle after the reset
    @(posedge u_harness.band_io[0].clk);
    @(negedge u_harness.clk);
    u_harness.rst_n = 1'b1;
    if (first_write) begin
      u_harness.axil.awvalid = 1'b1;
      u_harness.axil.awaddr = csh_regs::scratch();
      u_harness.axil.wvalid = 1'b1;
      u_harness.axil.wdata = 32'hC0DE_0001;
      u_harness.axil.wstrb = 4'hF;
    end else begin
      u_harness.axil.arvalid = 1'b1;
      u_harness.axil.araddr = csh_regs::id();
    end
    accepted = 0;
    done = 1'b0;
    while (!done && accepted < 20) begin
      @(posedge u_harness.clk);
      accepted++;
      done = first_write ? (u_harness.axil.awready && u_harness.axil.wready) : u_harness.axil.arready;
    end
    @(negedge u_harness.clk);
    u_harness.axil.awvalid = 1'b0;
    u_harness.axil.wvalid = 1'b0;
    u_harness.axil.arvalid = 1'b0;
    u_harness.axil.bready = 1'b1;
    u_harness.axil.rready = 1'b1;
    check(done && accepted <= 4, $sformatf("access of the first cycle after reset accepted at edge %0d",
                                           accepted));
    $display("first-cycle %s accepted at the %0d-th clock edge after rst_ni rose",
             first_write ? "write" : "read", accepted);
    waited = 0;
    do begin
      @(posedge u_harness.clk);
      waited++;
    end while (!(first_write ? u_harness.axil.bvalid : u_harness.axil.rvalid) && waited < 100);
    if (first_write) begin
      check(u_harness.axil.bvalid && u_harness.axil.bresp == RESP_OKAY, "first-cycle write response");
    end else begin
      check(u_harness.axil.rvalid && u_harness.axil.rresp == RESP_OKAY &&
            u_harness.axil.rdata == CSH_ID_VALUE,
            $sformatf("first-cycle read of ID gave %h resp %0d", u_harness.axil.rdata,
                      u_harness.axil.rresp));
    end
    @(negedge u_harness.clk);
    u_harness.axil.bready = 1'b0;
    u_harness.axil.rready = 1'b0;
    env.read_value(csh_regs::scratch(), first_write ? 32'hC0DE_0001 : 32'd0, '1,
                   "SCRATCH after the first-cycle access");

    // the AGC register returns to its reset value and is sent again
    for (int b = 0; b < 2; b++) expect_agc(b, AgcReset, 40, "end of the core reset");
  endtask

  // reset of band b alone in mid traffic
  task automatic band_reset(int run, int b);
    int other;
    int seg;
    logic [31:0] count_before[2];
    logic [31:0] cause_before[2];
    logic [31:0] count_after;
    logic [31:0] cause_after;
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] pending;
    longint r0;
    longint new_start;
    int guard;

    other = 1 - b;

    // Band A stops first and its FIFO empties into the rounds of its samples. Band B is cut
    // off while it delivers, and the entries still in its FIFO are flushed from the round
    // start that takes the reset fault on. The model waits for the new start.
    if (b == 0) begin
      env.bands[b].stop();
      env.model.bands[b].end_segment(env.bands[b].file_pos);
      env.model.bands[b].known_until = round_now() + 4;
      wait_band_edges(b, StopEdges);
    end
    for (int k = 0; k < 2; k++) begin
      env.host.read_ok(csh_regs::band_fault_count(k), count_before[k]);
      env.host.read_ok(AddrFaultCause + 20'(32'h100 * k), cause_before[k]);
    end
    env.host.write_ok(csh_regs::irq_pending(), 32'h3FFF);
    r0 = round_now();
    if (b != 0) begin
      env.model.bands[b].known_until = r0 + 4;
      env.bands[b].stop();
      env.model.bands[b].end_segment(env.bands[b].file_pos);
    end
    wait_band_edges(b, 1);
    #(SAMPLE_PERIOD_NS / 4);
    if (b == 0) u_harness.band_io[0].rst_n = 1'b0;
    else u_harness.band_io[1].rst_n = 1'b0;
    $display("band %0d reset in round %0d", b, r0);

    // the read side closes on the second core clock edge after the assertion, and the
    // first round start cycle that begins on that edge or later takes the reset fault
    fork
      begin
        longint fault_count;
        repeat (2) @(posedge u_harness.clk);
        fault_count = (cycle + 1 - round0_cycle + longint'(SLOTS) - 1) / longint'(SLOTS);
        env.model.bands[b].reset_at(csh_round_map::index_of(fault_count));
        $display("band %0d reset fault at the start of round %0d", b, csh_round_map::index_of(fault_count));
      end
    join_none

    // samples presented during the reset must not be stored
    force_junk(b, 1'b1);
    for (int k = 0; k < BandResetEdges; k++) begin
      wait_band_edges(b, 1);
      check(u_harness.band_agc[b] === AgcReset,
            $sformatf("band %0d AGC output %h in its reset", b, u_harness.band_agc[b]));
      check(u_harness.band_agc[other] === AgcValue[other],
            $sformatf("band %0d AGC output %h during the reset of band %0d", other,
                      u_harness.band_agc[other], b));
      reset_checks++;
    end

    // a sample in the first band clock after the reset ends
    #1;
    force_junk(b, 1'b0);
    if (b == 0) u_harness.band_io[0].rst_n = 1'b1;
    else u_harness.band_io[1].rst_n = 1'b1;
    env.bands[b].start();
    seg = env.bands[b].seg_start.size() - 1;
    expect_agc(b, AgcValue[b], 40, "end of the band reset");

    guard = 0;
    do begin
      env.wait_cycles(SLOTS * 4);
      env.host.read_ok(csh_regs::band_status(b), status);
      if (++guard > 200) $fatal(1, "band %0d never restarted", b);
    end while (!status[0]);
    env.host.read_ok(csh_regs::band_start(b), low);
    env.host.read_ok(csh_regs::band_start(b) + 20'h4, high);
    new_start = {16'd0, high[15:0], low};
    $display("band %0d restarted in round %0d", b, new_start);
    check(new_start > r0, $sformatf("band %0d start index %0d after its reset in round %0d", b,
                                    new_start, r0));

    // the first sample stored after a band reset is that of the eighth band clock edge
    env.model.bands[b].add_segment(new_start, env.bands[b].seg_start[seg] + 7);
    env.model.bands[b].known_until = 64'h7FFF_FFFF_FFFF;
    env.start_index[b] = new_start;

    for (int k = 0; k < 2; k++) begin
      env.host.read_ok(csh_regs::band_fault_count(k), count_after);
      env.host.read_ok(AddrFaultCause + 20'(32'h100 * k), cause_after);
      if (k == b) begin
        check(count_after == count_before[k] + 1,
              $sformatf("band %0d FAULT_COUNT %0d after its reset, was %0d", k, count_after,
                        count_before[k]));
        check(cause_after == cause_before[k] + 32'h0100_0000,
              $sformatf("band %0d FAULT_CAUSE %h after its reset, was %h", k, cause_after,
                        cause_before[k]));
      end else begin
        check(count_after == count_before[k] && cause_after == cause_before[k],
              $sformatf("band %0d fault counters moved during the reset of band %0d", k, b));
      end
    end
    // the fault is counted at the pop but raised with the substitute it presents, 34 rounds
    // later, and the pop falls at most two rounds after r0
    while (round_now() < r0 + 2 + csh_model_mit_pkg::BAND_LATENCY + 2) env.wait_cycles(SLOTS);
    env.host.read_ok(csh_regs::irq_pending(), pending);
    check(|(pending & CSH_IRQ_BAND_FAULT), "no band_fault interrupt after a band reset");
  endtask

  // header fault bits of one run
  task automatic check_headers(int run, int reset_band, longint reset_round);
    int with_bit[2];
    longint first_after;
    with_bit = '{0, 0};
    first_after = -1;
    foreach (env.meas_log[k]) begin
      meas_header_t h;
      h = env.meas_log[k].header;
      // every band delivers substitute samples until its FIFO first fills, and the first header
      // after the core reset reports that
      if (k == 0) begin
        check(h.band_fault[1:0] == 2'b11, $sformatf("run %0d: first header fault bits %b", run,
                                                     h.band_fault[1:0]));
        continue;
      end
      for (int b = 0; b < 2; b++) if (h.band_fault[b]) with_bit[b]++;
      if (first_after < 0 && longint'(h.index) > reset_round) first_after = longint'(h.index);
      if (reset_band >= 0 && longint'(h.index) == first_after) begin
        check(h.band_fault[reset_band], $sformatf("run %0d: record %0d after the reset of band %0d has no fault bit",
                                                  run, h.index, reset_band));
      end
    end
    for (int b = 0; b < 2; b++) begin
      check(with_bit[b] == ((b == reset_band) ? 1 : 0),
            $sformatf("run %0d: %0d records with the fault bit of band %0d", run, with_bit[b], b));
    end
  endtask

  // dumps over the band reset are flagged invalid on that band only
  function automatic void check_invalid(int run, int reset_band);
    foreach (env.plan[p]) begin
      int c;
      int flagged;
      prompt_rec_t all[$];
      c = env.plan[p].chan;
      flagged = 0;
      if (env.chan_prompts.exists(c)) all = env.chan_prompts[c];
      foreach (all[k]) if (all[k].flags.invalid) flagged++;
      if (band_of(c) == reset_band) begin
        check(flagged >= 1 && flagged <= 2,
              $sformatf("run %0d channel %0d: %0d invalid dumps around the band reset", run, c, flagged));
      end else begin
        check(flagged == 0, $sformatf("run %0d channel %0d: %0d invalid dumps", run, c, flagged));
      end
    end
  endfunction

  function automatic void keep_run(int run);
    results[run].prompts = env.chan_prompts;
    results[run].meas = env.meas_log;
    results[run].cutoff = last_poll_round - 500;
  endfunction

  // channels of the band that was not reset match the run without a reset
  function automatic void compare_runs(int run, int kept_band);
    longint cutoff;
    bit same_start;
    int compared;
    int entries;
    cutoff = (results[run].cutoff < results[1].cutoff) ? results[run].cutoff : results[1].cutoff;
    same_start = (results[run].start[0] == results[1].start[0]) &&
                 (results[run].start[1] == results[1].start[1]);
    check(same_start, $sformatf("run %0d started bands at %0d/%0d, run 1 at %0d/%0d", run,
                                results[run].start[0], results[run].start[1],
                                results[1].start[0], results[1].start[1]));
    compared = 0;
    foreach (env.plan[p]) begin
      int c;
      prompt_rec_t ref_list[$];
      prompt_rec_t got_list[$];
      c = env.plan[p].chan;
      if (band_of(c) != kept_band) continue;
      if (results[1].prompts.exists(c)) begin
        prompt_rec_t all[$];
        all = results[1].prompts[c];
        foreach (all[k]) if (longint'(all[k].index) < cutoff) ref_list.push_back(all[k]);
      end
      if (results[run].prompts.exists(c)) begin
        prompt_rec_t all[$];
        all = results[run].prompts[c];
        foreach (all[k]) if (longint'(all[k].index) < cutoff) got_list.push_back(all[k]);
      end
      check(ref_list.size() >= 4 && got_list.size() == ref_list.size(),
            $sformatf("run %0d channel %0d: %0d prompt records, %0d without the reset", run, c,
                      got_list.size(), ref_list.size()));
      foreach (got_list[k]) begin
        if (k >= ref_list.size()) break;
        check(got_list[k] === ref_list[k],
              $sformatf("run %0d channel %0d: prompt record\n  got %s\n  without reset %s", run, c,
                        prompt_str(got_list[k]), prompt_str(ref_list[k])));
        compared++;
      end
    end
    entries = 0;
    foreach (results[run].meas[k]) begin
      csh_meas_rec got;
      got = results[run].meas[k];
      if (longint'(got.header.index) >= cutoff) continue;
      foreach (results[1].meas[j]) begin
        csh_meas_rec expected;
        expected = results[1].meas[j];
        if (expected.header.index != got.header.index) continue;
        foreach (env.plan[p]) begin
          int c;
          c = env.plan[p].chan;
          if (band_of(c) != kept_band) continue;
          check(got.entry[c] === expected.entry[c],
                $sformatf("run %0d epoch %0d channel %0d:\n  got %s\n  without reset %s", run,
                          got.header.index, c, entry_str(got.entry[c]), entry_str(expected.entry[c])));
          entries++;
        end
      end
    end
    $display("run %0d: %0d prompt records and %0d entries of band %0d equal to the run without reset",
             run, compared, entries, kept_band);
    check(compared >= 20 && entries >= 15, $sformatf("run %0d: too few records compared", run));
  endfunction

  initial begin
    longint band_reset_round[Runs];

    // the harness sets its band handles at time 0

    #1;

    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);

    env.prompts_may_drop = 1'b1;
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * 6;
    model_on = 1'b0;

    u_harness.rst_n = 1'b0;
    env.power_up();
    release_core_aligned();
    env.wait_cycles(8);
    fork
      service_loop();
    join_none

    for (int run = 0; run < Runs; run++) begin
      int reset_band;
      // run 0 brings the block up to the first core reset, run 1 is the reference
      reset_band = run - 2;
      start_run(run);
      run_polled(BandResetAt);
      band_reset_round[run] = -1;
      if (reset_band >= 0) begin
        band_reset_round[run] = round_now();
        band_reset(run, reset_band);
      end
      run_polled(TrackRounds - BandResetAt);
      env.board.compare();
      env.compare_prompts();
      check_headers(run, reset_band, band_reset_round[run]);
      check_invalid(run, reset_band);
      keep_run(run);
      $display("run %0d: %0d prompt records matched the model, %0d entries, %0d records not in the ring",
               run, env.prompt_matched, env.board.meas_compared, env.prompt_missing);
      total_prompts += env.prompt_matched;
      total_entries += env.board.meas_compared;
      env.prompt_matched = 0;
      check(env.prompt_missing == 0, $sformatf("run %0d: %0d prompt records missing", run,
                                               env.prompt_missing));
      if (run < Runs - 1) core_reset(run == 2);
    end

    compare_runs(2, 1);
    compare_runs(3, 0);
    check(reset_checks >= 3 * CoreResetCycles + 2 * BandResetEdges, "reset checks did not run");
    $display("model: %0d prompt records and %0d measurement entries compared in all runs",
             total_prompts, total_entries);
    check(total_prompts >= 100 && total_entries >= 300, "too few records compared with the model");
    finish_test();
    $finish;
  end
endmodule
