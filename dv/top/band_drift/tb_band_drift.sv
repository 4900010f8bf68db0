package csh_band_drift_pkg;
  import csh_pkg::*;
  import csh_model_mit_pkg::BAND_LATENCY;
  import csh_model_pkg::*;
  import csh_model_band_pkg::*;
  import csh_tb_pkg::*;

  // least distance of a rising band clock edge from a rising core clock edge
  localparam longint GUARD_PS = 3;

  // Band clock at an offset of ppm_now from 14 core cycles, changed at any time by the
  // test. A rising edge that would fall within GUARD_PS of a rising core clock edge is
  // moved to GUARD_PS after it, so the simulator's order of events in one time step never
  // decides which core edge first sees a write. Every rising edge is kept with its core
  // cycle and the file position of the sample it carries (-1 for none).
  class csh_drift_driver extends csh_band_driver;
    real    ppm_now;
    longint edge_count;
    longint edge_cycle[$];
    longint edge_pos[$];
    longint moved_edges;

    function new(virtual csh_band_io io, int b);
      super.new(io, b);
      ppm_now = 0.0;
      edge_count = 0;
      moved_edges = 0;
    endfunction

    // rising core clock edges are the odd edges of the harness's clock
    static function longint core_edge_ps(longint n);
      return longint'($floor(real'(n) * 0.5 * CORE_PERIOD_NS * 1000.0 + 0.5));
    endfunction

    function longint guarded_ps(real t_ns);
      longint ps;
      longint n;
      ps = longint'($floor(t_ns * 1000.0 + 0.5));
      n = longint'($floor(t_ns / (0.5 * CORE_PERIOD_NS)));
      for (longint m = n - 2; m <= n + 2; m++) begin
        longint edge_ps;
        if (m < 1 || m % 2 == 0) continue;
        edge_ps = core_edge_ps(m);
        if (ps > edge_ps - GUARD_PS && ps < edge_ps + GUARD_PS) begin
          ps = edge_ps + GUARD_PS;
          moved_edges++;
        end
      end
      return ps;
    endfunction

    task automatic clock_drift();
      real t;
      vif.clk = 1'b0;
      t = phase_ns;
      forever begin
        longint rise_ps;
        real period;
        rise_ps = guarded_ps(t);
        #(real'(rise_ps) / 1000.0 - $realtime);
        edge_cycle.push_back(cycle);
        edge_pos.push_back(vif.valid ? file_pos - 1 : -1);
        edge_count++;
        rising++;
        vif.clk = 1'b1;
        period = SAMPLE_PERIOD_NS * (1.0 - ppm_now * 1.0e-6);
        #(0.5 * period);
        vif.clk = 1'b0;
        t = t + period;
      end
    endtask
  endclass

  // Runs the read-side model of one band on the driver's edges and ties the model's band
  // map to what every round start delivers, through segments by presenting round.
  class csh_drift_tracker;
    csh_drift_driver    driver;
    csh_band_read_model reader;
    csh_band_map        map;
    longint             tag;
    longint             last_write_cycle;
    bit                 seg_valid;
    longint             seg_round;
    longint             seg_file;
    int                 segments;

    function new(csh_drift_driver d, csh_band_map m, int limit, longint first_cycle);
      driver = d;
      map = m;
      reader = new(d.band, limit, first_cycle);
      tag = 0;
      last_write_cycle = -1;
      seg_valid = 1'b0;
      segments = 0;
      map.known_until = -1;
    endfunction

    function void update(longint last);
      while (driver.edge_cycle.size() > 0) begin
        longint edge_cycle;
        longint pos;
        edge_cycle = driver.edge_cycle.pop_front();
        pos = driver.edge_pos.pop_front();
        if (pos >= 0) begin
          reader.add_entry(tag, pos, edge_cycle);
          last_write_cycle = edge_cycle;
        end
        tag++;
      end
      reader.run_to(last);
      while (reader.rounds.size() > 0) map_round(reader.rounds.pop_front());
      map.known_until = reader.decided();
    endfunction

    function void map_round(band_round_t x);
      longint shown;
      longint pos;
      bit shown_valid;
      shown = x.round + BAND_LATENCY;
      pos = seg_file + (shown - seg_round);
      shown_valid = seg_valid && pos >= 0 && pos < map.samples() && !map.missing.exists(pos);
      if (x.valid) begin
        if (!shown_valid || pos != x.pos) begin
          map.add_segment(shown, x.pos);
          seg_valid = 1'b1;
          seg_round = shown;
          seg_file = x.pos;
          segments++;
        end
      end else if (shown_valid) begin
        map.add_segment(shown, -(64'sd1 << 40));
        seg_valid = 1'b0;
        segments++;
      end
    endfunction

    // round slot in which the read side first sees the newest sample
    function int seen_slot();
      return int'((last_write_cycle + SEEN_EDGES - reader.round0_cycle) % longint'(SLOTS));
    endfunction
  endclass
endpackage

module tb_band_drift;
  import csh_pkg::*;
  import csh_model_mit_pkg::*;
  import csh_model_pkg::*;
  import csh_model_band_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_regs_pkg::*;
  import csh_tb_env_pkg::*;
  import csh_band_drift_pkg::*;

  localparam int Channels = 28;
  localparam int Bands = 2;
  localparam int Drift = 0;
  localparam int Clean = 1;
  localparam int Limit = 63;
  localparam real FastPpm = 400.0;
  localparam real SlowPpm = -400.0;
  localparam longint EpochPeriod = 2046;
  localparam longint Ms = 40920;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env           env;
  csh_drift_driver  drivers[Bands];
  csh_drift_tracker trackers[Bands];

  // scenario of the drifting band, stepped with the trackers
  int               step;
  longint           step_round;
  int               burst_length[$];
  longint           burst_round[$];
  int               burst_bottom[$];
  bit               scenario_done;

  function automatic csh_loop_cfg loop_settings(int c);
    csh_loop_cfg cfg;
    cfg = new();
    // 4.092 Mcps: chips per sample times 2^32, and code rate over an L1 carrier times 2^22
    cfg.aid = 10895;
    cfg.nom = 32'd429496730;
    cfg.enable = (c == 0 || c == 14 || c == 16);
    cfg.carr_mode = 1;
    cfg.code_en = 1'b1;
    cfg.costas = 1'b0;
    cfg.set = 0;
    cfg.bump_count = 0;
    for (int set = 0; set < 4; set++) begin
      cfg.coef_k[set] = '{2803, 600, 40, 300, 20, 840, 0};
      cfg.coef_s[set] = '{0, 4, 8, 4, 8, 0, 0};
    end
    return cfg;
  endfunction

  function automatic longint round_count();
    return (cycle - round0_cycle) / longint'(SLOTS);
  endfunction

  // resets and clocks as in the environment's power-up, with the drifting clocks
  task automatic power_up();
    env.host.idle();
    env.misc.event_mark = 1'b0;
    for (int b = 0; b < Bands; b++) begin
      automatic int bb = b;
      env.band_vif[b].rst_n = 1'b0;
      fork
        drivers[bb].clock_drift();
        drivers[bb].drive();
      join_none
    end
    env.memory.run();
    fork
      env.watch_pins();
      env.watchdog();
    join_none
    env.wait_cycles(40);
    for (int b = 0; b < Bands; b++) env.band_vif[b].rst_n = 1'b1;
    env.wait_cycles(10);
  endtask

  // a run of missing samples that starts 20 band clocks ahead
  function automatic void burst(int length, int bottom);
    longint first;
    first = drivers[Drift].file_pos + 20;
    env.add_gap(Drift, first, length);
    burst_length.push_back(length);
    burst_round.push_back(round_count());
    burst_bottom.push_back(bottom);
    $display("round %0d: %0d missing samples from file position %0d, level %0d, seen in slot %0d, bottom run %0d planned",
             round_count(), length, first, trackers[Drift].reader.start_level,
             trackers[Drift].seen_slot(), bottom);
  endfunction

  // The bursts start while the newest sample is first seen in the middle of a round, so
  // the level holds through the burst and the first sample after it never becomes the head
  // in a round start cycle. A burst of M samples at a level of L entries then leaves the
  // FIFO empty at M - L + 1 round starts.
  function automatic bit burst_slot();
    int slot;
    slot = trackers[Drift].seen_slot();
    return slot >= 4 && slot <= 9 && trackers[Drift].reader.state == ReadRun &&
           trackers[Drift].reader.run_count == 0;
  endfunction

  function automatic void scenario();
    csh_band_read_model reader;
    longint now;
    int level;
    reader = trackers[Drift].reader;
    now = round_count();
    level = reader.start_level;
    case (step)
      // a short burst: the round starts find the later samples, so the event is missing
      0: if (reader.started && now >= reader.start_index + 7000 && burst_slot()) begin
        burst(3, 0);
        step = 1;
      end
      // after the first recentring from the top, an underflow of 30 round starts
      1: if (reader.moves.size() >= 1 && reader.moves[0].wait_end >= 0 &&
             now >= reader.moves[0].wait_end + 1500 && burst_slot()) begin
        burst(level + 29, 30);
        step = 2;
        step_round = now;
      end
      // an underflow of exactly LIMIT round starts, which does not recentre
      2: if (now >= step_round + 2500 && burst_slot() && level <= 10) begin
        burst(level + Limit - 1, Limit);
        step = 3;
      end
      // after the second recentring from the top, the band clock turns slow
      3: if (reader.moves.size() >= 2 && reader.moves[1].wait_end >= 0 &&
             now >= reader.moves[1].wait_end + 500) begin
        drivers[Drift].ppm_now = SlowPpm;
        $display("round %0d: band %0d clock at %0.1f ppm", now, Drift, SlowPpm);
        step = 4;
      end
      // one round start more than LIMIT: recentred from the bottom on a slow band
      4: if (level <= 5 && burst_slot()) begin
        burst(level + Limit, Limit + 1);
        step = 5;
      end
      // the slow band runs off the bottom by itself
      5: if (reader.moves.size() >= 4 && reader.moves[3].wait_end >= 0 &&
             now >= reader.moves[3].wait_end + 1500) begin
        scenario_done = 1'b1;
        step = 6;
      end
      default: ;
    endcase
  endfunction

  // the read-side models, the band maps and the scenario, once a round
  task automatic track();
    forever begin
      repeat (SLOTS) @(posedge u_harness.clk);
      for (int b = 0; b < Bands; b++) trackers[b].update(cycle - 5);
      scenario();
    end
  endtask

  // no fault, wait or scenario burst near this round on either band
  function automatic bit quiet();
    longint now;
    now = round_count();
    for (int b = 0; b < Bands; b++) begin
      csh_band_read_model reader;
      reader = trackers[b].reader;
      if (!reader.started || reader.state != ReadRun || reader.run_count != 0) return 1'b0;
      if (reader.last_change >= now - 60) return 1'b0;
      if (reader.start_level < 2 || reader.start_level > 11) return 1'b0;
    end
    foreach (drivers[Drift].skip[pos]) begin
      if (pos >= drivers[Drift].file_pos - 150 && pos <= drivers[Drift].file_pos + 100) return 1'b0;
    end
    return 1'b1;
  endfunction

  longint events_before;

  function automatic longint event_total();
    return longint'(trackers[Drift].reader.events.size() + trackers[Clean].reader.events.size());
  endfunction

  // the band registers and the band_fault interrupt against the read-side models
  task automatic checkpoint(string label);
    longint quiet_from;
    longint change_before[Bands];
    longint events_now;
    logic [31:0] pending;
    while (!quiet()) env.run_rounds(20);
    quiet_from = round_count();
    for (int b = 0; b < Bands; b++) change_before[b] = trackers[b].reader.last_change;
    events_now = event_total();

    for (int b = 0; b < Bands; b++) begin
      csh_band_read_model reader;
      longint start;
      logic [31:0] slip;
      logic [31:0] faults;
      logic [31:0] causes;
      logic [31:0] drops;
      logic [31:0] status;
      logic [31:0] expected_slip;
      logic [31:0] expected_causes;
      reader = trackers[b].reader;
      env.host.read48(20'(CSH_BAND_START_LO(b)), start);
      env.host.read_ok(20'(CSH_BAND_SLIP(b)), slip);
      env.host.read_ok(20'(CSH_BAND_FAULT_COUNT(b)), faults);
      env.host.read_ok(20'(CSH_BAND_FAULT_CAUSE(b)), causes);
      env.host.read_ok(20'(CSH_BAND_DROP_COUNT(b)), drops);
      env.host.read_ok(20'(CSH_BAND_STATUS(b)), status);
      expected_slip = {8'(reader.recentres), 8'd0, 16'(reader.slip)};
      expected_causes = {8'(reader.causes[CAUSE_RESET]), 8'(reader.causes[CAUSE_MISSING]),
                         8'(reader.causes[CAUSE_OVERFLOW]), 8'(reader.causes[CAUSE_UNDERFLOW])};
      $display("%s, band %0d: START_INDEX %0d SLIP %h FAULT_COUNT %0d FAULT_CAUSE %h DROP_COUNT %0d STATUS %h",
               label, b, start, slip, faults, causes, drops, status);
      check(start == reader.start_index, $sformatf("%s: band %0d START_INDEX %0d, expected %0d", label, b,
                                                   start, reader.start_index));
      check(slip == expected_slip, $sformatf("%s: band %0d SLIP %h, expected %h", label, b, slip,
                                             expected_slip));
      check(faults == 32'(reader.faults), $sformatf("%s: band %0d FAULT_COUNT %0d, expected %0d", label, b,
                                                    faults, reader.faults));
      check(causes == expected_causes, $sformatf("%s: band %0d FAULT_CAUSE %h, expected %h", label, b,
                                                 causes, expected_causes));
      check(drops == 0, $sformatf("%s: band %0d DROP_COUNT %0d", label, b, drops));
      check(status[0] && !status[1] && status[31:30] == 2'(b),
            $sformatf("%s: band %0d STATUS %h, expected running", label, b, status));
    end

    env.host.read_ok(csh_regs::irq_pending(), pending);
    $display("%s: band_fault pending %0d, %0d fault events since the last read", label, pending[6],
             events_now - events_before);
    check(pending[6] == (events_now > events_before),
          $sformatf("%s: band_fault pending %0d after %0d new fault events", label, pending[6],
                    events_now - events_before));
    if (pending[6]) env.host.write_ok(csh_regs::irq_pending(), 32'(CSH_IRQ_BAND_FAULT));
    events_before = events_now;

    // nothing may have moved while the registers were read
    for (int b = 0; b < Bands; b++) begin
      check(trackers[b].reader.last_change == change_before[b],
            $sformatf("%s: band %0d changed in round %0d, during the reads from round %0d", label, b,
                      trackers[b].reader.last_change, quiet_from));
    end
    check(event_total() == events_now, $sformatf("%s: a fault event during the reads", label));
  endtask

  // the band's first sample, as the read side delivered it and as START_INDEX gives it
  task automatic tie(int b);
    logic [31:0] low;
    logic [31:0] high;
    longint start;
    while (!trackers[b].reader.started) env.run_rounds(4);
    while (round_count() < trackers[b].reader.start_index + 2) env.run_rounds(1);
    env.host.read_ok(csh_regs::band_start(b), low);
    env.host.read_ok(csh_regs::band_start(b) + 20'h4, high);
    start = {16'd0, high[15:0], low};
    check(start == trackers[b].reader.start_index,
          $sformatf("band %0d START_INDEX %0d, the read side model %0d", b, start,
                    trackers[b].reader.start_index));
    env.start_index[b] = trackers[b].reader.start_index;
    $display("band %0d: first sample in round %0d, file position %0d", b, env.start_index[b],
             drivers[b].seg_start[0]);
  endtask

  function automatic void show_moves(int b);
    csh_band_read_model reader;
    reader = trackers[b].reader;
    foreach (reader.moves[k]) begin
      string side;
      side = reader.moves[k].top ? "top" : "bottom";
      $display("band %0d: recentred from the %s in round %0d (presented in %0d), wait ended in round %0d, shift %0d",
               b, side, reader.moves[k].round,
               reader.moves[k].round + BAND_LATENCY, reader.moves[k].wait_end, reader.moves[k].shift);
    end
    foreach (reader.events[k]) begin
      $display("band %0d: fault event in round %0d (presented in %0d), cause %0d", b,
               reader.events[k].round, reader.events[k].round + BAND_LATENCY, reader.events[k].cause);
    end
    $display("band %0d: bottom runs %p, largest level %0d, %0d segments, %0d edges moved off core edges",
             b, reader.bottom_runs, reader.level_max, trackers[b].segments, drivers[b].moved_edges);
  endfunction

  initial begin
    longint first_epoch;
    longint next_check;
    int checkpoints;

    #1;
    env = new(u_harness.axil, u_harness.axi, Bands, u_harness.misc, Channels);
    for (int b = 0; b < Bands; b++) begin
      env.attach_band(b, u_harness.band_vif[b]);
      drivers[b] = new(u_harness.band_vif[b], b);
      env.bands[b] = drivers[b];
    end
    drivers[Drift].ppm_now = FastPpm;
    env.load_case();
    env.watchdog_limit = 64'd572_880 * 4;
    step = 0;
    scenario_done = 1'b0;
    events_before = 0;

    u_harness.rst_n = 1'b0;
    power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    for (int b = 0; b < Bands; b++) trackers[b] = new(drivers[b], env.model.bands[b], Limit, round0_cycle);
    fork
      track();
    join_none

    env.set_requant(0, 12, 26, 40);
    env.set_requant(1, 12, 26, 40);
    env.start_band(0);
    env.start_band(1);
    env.start_background();

    env.set_lock(2, 3);
    env.set_prompts(1'b1);
    env.setup_ring(0, env.meas_ring);
    env.setup_ring(1, env.prompt_ring);
    env.host.write_ok(csh_regs::irq_enable(), 32'h3FFF);
    tie(0);
    tie(1);
    first_epoch = env.start_index[Clean] + 4000;
    env.set_epochs(first_epoch, EpochPeriod);

    foreach (env.plan[p]) env.set_loop(env.plan[p].chan, loop_settings(env.plan[p].chan));
    foreach (env.plan[p]) begin
      chan_cfg_t cfg;
      cfg = env.plan_config(p);
      cfg.loop_reset = 1'b1;
      env.commit(env.plan[p].chan, cfg);
    end

    // register checks every 3,000 rounds at a quiet round, until the scenario is done
    checkpoints = 0;
    next_check = round_count() + 3000;
    while (!scenario_done) begin
      env.run_rounds(50);
      if (round_count() >= next_check) begin
        checkpoint($sformatf("checkpoint %0d", checkpoints));
        checkpoints++;
        next_check = round_count() + 3000;
      end
      if (round_count() >= 4 * Ms) break;
    end
    check(scenario_done, "the scenario did not finish in 4 ms");
    checkpoint("end");

    env.drain();
    env.check_no_late();
    for (int b = 0; b < Bands; b++) begin
      show_moves(b);
      foreach (trackers[b].reader.unspecified[k]) begin
        fail($sformatf("outside the specification: %s", trackers[b].reader.unspecified[k]));
      end
    end

    // the scenario reached every case it aims at
    begin
      csh_band_read_model reader;
      int missing_events;
      int limit_runs;
      reader = trackers[Drift].reader;
      missing_events = 0;
      limit_runs = 0;
      foreach (reader.events[k]) if (reader.events[k].cause == CAUSE_MISSING) missing_events++;
      foreach (reader.bottom_runs[k]) if (reader.bottom_runs[k] == Limit) limit_runs++;
      check(missing_events == 1, $sformatf("%0d missing-sample events, expected 1", missing_events));
      check(limit_runs == 1, $sformatf("%0d bottom runs of exactly LIMIT, expected 1", limit_runs));
      check(reader.moves.size() == 4, $sformatf("%0d recentrings, expected 4", reader.moves.size()));
      if (reader.moves.size() == 4) begin
        check(reader.moves[0].top && reader.moves[1].top && reader.moves[0].shift > 0 &&
              reader.moves[1].shift > 0, "the fast band was not recentred twice from the top");
        check(!reader.moves[2].top && !reader.moves[3].top && reader.moves[2].shift < 0 &&
              reader.moves[3].shift < 0, "the slow band was not recentred twice from the bottom");
      end
      foreach (burst_bottom[k]) begin
        $display("burst %0d: %0d samples in round %0d, bottom run %0d planned", k, burst_length[k],
                 burst_round[k], burst_bottom[k]);
      end
      check(trackers[Clean].reader.events.size() == 0 && trackers[Clean].reader.moves.size() == 0,
            "the clean band has fault events in the model");
      check(checkpoints >= 8, $sformatf("only %0d checkpoints", checkpoints));
    end

    env.summary();
    env.report(16, 400);
    finish_test();
    $finish;
  end
endmodule
