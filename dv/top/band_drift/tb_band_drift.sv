package csh_band_drift_pkg;
  import csh_pkg::*;
  import csh_model_mit_pkg::BAND_LATENCY;
  import csh_model_pkg::*;
  import csh_model_band_pkg::*;
  import csh_tb_pkg::*;

  // least distance of a rising band clock edge from a rising core clock edge
  localparam longint GUARD_PS = 3;
  // rising edges planned ahead of the clock, so the read-side model can run ahead of the block
  localparam int PLAN_DEPTH = 4;
  // least spacing of two planned rising edges, in core cycles, unless a test lowers it
  localparam int MIN_SPACING = 7;
  // a wandering clock's period in core cycles, 14 + sin(2 pi n / WANDER_EDGES) plus a
  // jitter of up to WANDER_JITTER, kept within 13 and 15
  localparam int WANDER_EDGES = 700;
  localparam real WANDER_JITTER = 0.3;

  // Band clock at an offset of ppm_now from 14 core cycles, with a wandering period, or
  // with single edges placed at a chosen point of a chosen core cycle. Each rising edge,
  // with its sample, is fixed PLAN_DEPTH edges ahead, so a change of ppm_now or a
  // placement takes effect that many edges later. A rising
  // edge that would fall within GUARD_PS of a rising core clock edge is moved to GUARD_PS
  // after it, so the simulator's order of events in one time step never decides which core
  // edge first sees a write. Every planned edge is announced with its core cycle and the
  // file position of its sample (-1 for none).
  class csh_drift_driver extends csh_band_driver;
    real        ppm_now;
    longint     edge_count;
    longint     planned_edges;
    longint     moved_edges;
    longint     wrong_cycles;
    longint     plan_ps[$];
    longint     plan_cycle[$];
    longint     plan_pos[$];
    real        plan_high[$];
    real        next_ns;
    real        placed_ns[longint];
    real        min_spacing;
    bit         wander;
    longint unsigned jitter_state;
    longint     last_write_cycle;
    band_edge_t announced[$];

    function new(virtual csh_band_io io, int b);
      super.new(io, b);
      ppm_now = 0.0;
      edge_count = 0;
      planned_edges = 0;
      moved_edges = 0;
      wrong_cycles = 0;
      min_spacing = real'(MIN_SPACING);
      wander = 1'b0;
      jitter_state = 64'd1;
      last_write_cycle = -1;
    endfunction

    // rising core clock edges are the odd edges of the harness's clock
    static function longint core_edge_ps(longint n);
      return longint'($floor(real'(n) * 0.5 * CORE_PERIOD_NS * 1000.0 + 0.5));
    endfunction

    // core cycle in which a band clock edge at ps falls: the rising core edges before it
    static function longint cycle_at(longint ps);
      longint n;
      n = longint'($floor(real'(ps) / (CORE_PERIOD_NS * 1000.0) + 0.5));
      while (core_edge_ps(2 * (n + 1) - 1) < ps) n++;
      while (n > 0 && core_edge_ps(2 * n - 1) > ps) n--;
      return n;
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

    // tag of the first edge not yet planned
    function longint next_tag();
      return planned_edges;
    endfunction

    // the edge with this tag rises at a fraction of core cycle edge_cycle, by default in its middle
    function void place(longint tag, longint edge_cycle, real fraction = 0.5);
      placed_ns[tag] = (real'(edge_cycle) - 0.5 + fraction) * CORE_PERIOD_NS;
    endfunction

    // a uniform number in [-1, 1) from a generator of its own, so both simulators drive the same clock
    function real jitter();
      jitter_state = jitter_state * 64'd6364136223846793005 + 64'd1442695040888963407;
      return real'(jitter_state >> 40) / real'(64'd1 << 23) - 1.0;
    endfunction

    function void plan_one();
      longint tag;
      real t;
      real period;
      longint ps;
      longint pos;
      band_edge_t e;
      tag = next_tag();
      t = next_ns;
      if (placed_ns.exists(tag)) begin
        t = placed_ns[tag];
        placed_ns.delete(tag);
      end
      ps = guarded_ps(t);
      if (plan_ps.size() > 0) begin
        check(ps > plan_ps[$] + longint'(min_spacing * CORE_PERIOD_NS * 1000.0),
              $sformatf("band %0d: edge %0d placed %0d ps after the one before", band, tag, ps - plan_ps[$]));
      end
      period = SAMPLE_PERIOD_NS * (1.0 - ppm_now * 1.0e-6);
      if (wander) begin
        real cycles;
        cycles = 14.0 + $sin(2.0 * 3.14159265358979 * real'(tag) / real'(WANDER_EDGES)) +
                 WANDER_JITTER * jitter();
        if (cycles < 13.0) cycles = 13.0;
        if (cycles > 15.0) cycles = 15.0;
        period = cycles * CORE_PERIOD_NS;
      end

      // the sample, picked as the environment's driver picks it
      pos = -1;
      if (running && vif.rst_n && skip.exists(file_pos)) begin
        file_pos++;
      end else if (running && vif.rst_n && file_pos < data.size() / 2) begin
        pos = file_pos;
        file_pos++;
        written++;
      end

      plan_ps.push_back(ps);
      plan_cycle.push_back(cycle_at(ps));
      plan_pos.push_back(pos);
      plan_high.push_back(0.5 * period);
      e.cycle = cycle_at(ps);
      e.pos = pos;
      announced.push_back(e);
      if (pos >= 0) last_write_cycle = e.cycle;
      planned_edges++;
      next_ns = t + period;
    endfunction

    task automatic clock_drift();
      vif.clk = 1'b0;
      vif.valid <= 1'b0;
      vif.i <= '0;
      vif.q <= '0;
      next_ns = phase_ns;
      forever begin
        longint rise_ps;
        longint planned;
        real high;
        while (plan_ps.size() < PLAN_DEPTH) plan_one();
        rise_ps = plan_ps.pop_front();
        planned = plan_cycle.pop_front();
        void'(plan_pos.pop_front());
        high = plan_high.pop_front();
        #(real'(rise_ps) / 1000.0 - $realtime);
        if (cycle != planned) begin
          wrong_cycles++;
          fail($sformatf("band %0d: edge %0d in core cycle %0d, planned for %0d", band, edge_count, cycle,
                         planned));
        end
        edge_count++;
        rising++;
        vif.clk = 1'b1;
        while (plan_ps.size() < PLAN_DEPTH) plan_one();
        // a short period keeps the clock high for less than half of it
        if (high > 0.45 * real'(plan_ps[0] - rise_ps) / 1000.0) begin
          high = 0.45 * real'(plan_ps[0] - rise_ps) / 1000.0;
        end
        #(high);
        vif.clk = 1'b0;

        // the next edge's sample, set up while the clock is low
        if (plan_pos[0] >= 0) begin
          vif.valid <= 1'b1;
          vif.i <= data[2*plan_pos[0]];
          vif.q <= data[2*plan_pos[0]+1];
        end else begin
          vif.valid <= 1'b0;
        end
      end
    endtask
  endclass

  // Runs the band interface model of one band on the driver's planned edges, as far ahead
  // as they reach, and ties the model's band map to what every round start delivers,
  // through segments by presenting round.
  class csh_drift_tracker;
    csh_drift_driver    driver;
    csh_band_read_model reader;
    csh_band_map        map;
    longint             last_known;
    // the model steps no cycle from hold on while a host write to RECENTRE is on its way
    longint             hold;
    bit                 seg_valid;
    longint             seg_round;
    longint             seg_file;
    int                 segments;

    function new(csh_drift_driver d, csh_band_map m, longint first_cycle);
      driver = d;
      map = m;
      reader = new(d.band, first_cycle);
      last_known = -1;
      hold = -1;
      seg_valid = 1'b0;
      segments = 0;
      map.known_until = -1;
    endfunction

    function void update();
      longint bound;
      while (driver.announced.size() > 0) begin
        band_edge_t e;
        e = driver.announced.pop_front();
        reader.add_edge(e.cycle, e.pos);
        last_known = e.cycle;
      end

      // every edge the read side can have seen by then is known, as the next edge can fall in
      // the cycle of the last one
      bound = last_known + SEEN_EDGES - 1;
      if (hold >= 0 && bound >= hold) bound = hold - 1;
      reader.run_to(bound);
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
      return int'((driver.last_write_cycle + SEEN_EDGES - reader.round0_cycle) % longint'(SLOTS));
    endfunction
  endclass
endpackage

module tb_band_drift #(
  parameter int Scenario = 0
);
  import csh_pkg::*;
  import csh_model_mit_pkg::*;
  import csh_model_pkg::*;
  import csh_model_band_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_regs_pkg::*;
  import csh_tb_env_pkg::*;
  import csh_band_drift_pkg::*;

  localparam int ScenarioDrift = 0;
  localparam int ScenarioPhase = 1;
  localparam int Channels = 28;
  localparam int Bands = 2;
  localparam int Drift = 0;
  localparam int Clean = 1;
  localparam int Limit = 63;
  localparam int HighLimit = 255;
  localparam int DropLimit = 20;
  localparam int LateLimit = 10;
  localparam int DropOverflows = 3;
  localparam real FastPpm = 400.0;
  localparam real SlowPpm = -400.0;
  localparam real DropPpm = 40000.0;
  localparam longint EpochPeriod = 2046;
  // clock offsets of 13 and 15 core cycles per sample, and the rounds of each stage
  localparam real Cycles13Ppm = 1.0e6 / 14.0;
  localparam real Cycles15Ppm = -1.0e6 / 14.0;
  localparam int StageRounds = 3000;
  localparam int WanderRounds = 8000;
  // the phase scenario starts and ends this many rounds after the band's first sample, after
  // the set-up, whose host accesses take random times, and late enough for every channel to dump
  localparam int PhaseStart = 1000;
  localparam int PhaseRounds = 26000;
  // a missing sample every this many band clocks while the clock wanders
  localparam int WanderGapEvery = 97;
  localparam int PhaseCases = 6;
  localparam int CheckRounds = (Scenario == ScenarioPhase) ? 500 : 3000;
  localparam longint Ms = 40920;
  localparam int FaultGroup = 3;
  // a band register read is answered on R in the fifth cycle after its handshake
  localparam int UnitResponse = 5;
  // the unit request reaches the band interface two cycles after the handshake
  localparam int UnitArrival = 2;
  // reads near a register change are chosen this many cycles ahead at least, and take the
  // host ProbeHost cycles before their handshake
  localparam int ProbeLead = 8;
  localparam int ProbeHost = 8;
  localparam int ProbesPerSide = 3;
  // the pending bit is cleared only when the next band_fault pulse is this far away
  localparam int ClearLead = 150;

  // band registers by offset
  localparam logic [19:0] RegStatus = 20'h00;
  localparam logic [19:0] RegFaultCount = 20'h04;
  localparam logic [19:0] RegFaultCause = 20'h08;
  localparam logic [19:0] RegDropCount = 20'h0C;
  localparam logic [19:0] RegStartLow = 20'h2C;
  localparam logic [19:0] RegStartHigh = 20'h30;
  localparam logic [19:0] RegSlipCount = 20'h34;
  localparam logic [19:0] RegRecentre = 20'h38;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env           env;
  csh_drift_driver  drivers[Bands];
  csh_drift_tracker trackers[Bands];

  bit               scenario_done;
  int               burst_length[$];
  longint           burst_round[$];
  int               burst_bottom[$];

  // round and slot in which each LIMIT write that recentres reaches the band
  longint           drop_write_round;
  longint           late_write_round;
  int               drop_write_slot;
  int               late_write_slot;

  // reads that landed one cycle before a register change, or in its first cycle
  int               probe_hits[RegCount][2];
  int               probes_missed;
  int               reads_checked;
  int               slot_reads;
  int               late_pairs;
  int               late_triples;
  int               fresh_gaps;

  // band_fault pending bit: rises and falls of irq_o, and the clears written
  longint           irq_rises[$];
  longint           irq_falls[$];
  longint           clear_start[$];
  longint           clear_done[$];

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

  function automatic longint cycle_in(longint r, int slot);
    return round0_cycle + r * longint'(SLOTS) + longint'(slot);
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

  // host accesses in chosen cycles

  // returns right after the rising edge that starts cycle c, or at once when c has begun
  task automatic enter_cycle(longint c);
    @(posedge u_harness.clk);
    while (cycle < c - 1) @(posedge u_harness.clk);
  endtask

  // read with its address presented from cycle target on; the caller holds the host
  task automatic access_read(logic [19:0] addr, longint target, output logic [31:0] data,
                             output longint t0, output longint answer);
    enter_cycle(target);
    env.host.vif.arvalid <= 1'b1;
    env.host.vif.araddr <= addr;
    do @(posedge u_harness.clk); while (!env.host.vif.arready);
    t0 = cycle;
    env.host.vif.arvalid <= 1'b0;
    env.host.vif.rready <= 1'b1;
    do @(posedge u_harness.clk); while (!env.host.vif.rvalid);
    answer = cycle;
    data = env.host.vif.rdata;
    check(env.host.vif.rresp == RESP_OKAY, $sformatf("read %h answered %0d", addr, env.host.vif.rresp));
    env.host.vif.rready <= 1'b0;
  endtask

  // write with address and data presented together from cycle target on
  task automatic access_write(logic [19:0] addr, logic [31:0] value, longint target, output longint t0,
                              output longint answer);
    bit aw_done;
    bit w_done;
    enter_cycle(target);
    env.host.vif.awvalid <= 1'b1;
    env.host.vif.awaddr <= addr;
    env.host.vif.wvalid <= 1'b1;
    env.host.vif.wdata <= value;
    env.host.vif.wstrb <= 4'hF;
    aw_done = 1'b0;
    w_done = 1'b0;
    while (!(aw_done && w_done)) begin
      @(posedge u_harness.clk);
      if (env.host.vif.awvalid && env.host.vif.awready) begin
        aw_done = 1'b1;
        env.host.vif.awvalid <= 1'b0;
      end
      if (env.host.vif.wvalid && env.host.vif.wready) begin
        w_done = 1'b1;
        env.host.vif.wvalid <= 1'b0;
      end
    end
    t0 = cycle;
    env.host.vif.bready <= 1'b1;
    do @(posedge u_harness.clk); while (!env.host.vif.bvalid);
    answer = cycle;
    check(env.host.vif.bresp == RESP_OKAY, $sformatf("write %h answered %0d", addr, env.host.vif.bresp));
    env.host.vif.bready <= 1'b0;
  endtask

  // band registers against the model, taken in the cycle after the request reaches the band

  function automatic logic [31:0] expected_reg(int b, logic [19:0] offset, longint c);
    csh_band_read_model reader;
    reader = trackers[b].reader;
    case (offset)
      RegStatus: return reader.status_at(c);
      RegFaultCount: return 32'(reader.value_at(RegFaults, c));
      RegFaultCause: return reader.causes_at(c);
      RegDropCount: return 32'(reader.value_at(RegDrops, c));
      RegStartLow: return 32'(reader.value_at(RegStart, c));
      RegStartHigh: return {16'd0, 16'(reader.value_at(RegStart, c) >> 32)};
      RegSlipCount: return reader.slip_at(c);
      RegRecentre: return 32'(reader.value_at(RegLimit, c));
      default: return 32'hDEAD_BEEF;
    endcase
  endfunction

  function automatic string reg_name(logic [19:0] offset);
    case (offset)
      RegStatus: return "STATUS";
      RegFaultCount: return "FAULT_COUNT";
      RegFaultCause: return "FAULT_CAUSE";
      RegDropCount: return "DROP_COUNT";
      RegStartLow: return "START_LO";
      RegStartHigh: return "START_HI";
      RegSlipCount: return "SLIP";
      RegRecentre: return "RECENTRE";
      default: return "?";
    endcase
  endfunction

  // reads one band register with its handshake in cycle target or later, and checks it
  // against the model in the cycle that read is taken; latched is the cycle whose START_INDEX
  // START_HI returns
  task automatic check_reg(int b, logic [19:0] offset, longint target, string label, output longint taken,
                           output logic [31:0] value, input longint latched = -1);
    logic [31:0] expected;
    longint t0;
    longint answer;
    env.host.lock.get(1);
    if (target < cycle + 2) target = cycle + 2;
    access_read(20'(CSH_WIN_BAND(b)) + offset, target, value, t0, answer);
    env.host.lock.put(1);
    taken = t0 + UnitArrival + 1;
    check(answer == t0 + UnitResponse,
          $sformatf("%s: band %0d %s handshake in cycle %0d answered in cycle %0d", label, b, reg_name(offset),
                    t0, answer));
    while (trackers[b].reader.next_cycle <= taken) @(posedge u_harness.clk);
    expected = expected_reg(b, offset, (offset == RegStartHigh) ? latched : taken);
    reads_checked++;
    check(value == expected, $sformatf("%s: band %0d %s %h taken in cycle %0d (round %0d slot %0d), expected %h",
                                       label, b, reg_name(offset), value, taken,
                                       (taken - round0_cycle) / SLOTS, (taken - round0_cycle) % SLOTS,
                                       expected));
  endtask

  // a RECENTRE write that reaches the band in cycle arrive; the model holds before the
  // cycle from which the write can apply until the handshake is known
  task automatic write_limit(int value, longint arrive, output longint arrived);
    csh_drift_tracker tracker;
    longint target;
    longint t0;
    longint answer;
    tracker = trackers[Drift];
    target = arrive - UnitArrival;
    check(tracker.reader.next_cycle <= target + WRITE_DELAY,
          $sformatf("RECENTRE write for cycle %0d planned after the model reached cycle %0d", target,
                    tracker.reader.next_cycle));
    tracker.hold = target + WRITE_DELAY;
    env.host.lock.get(1);
    check(cycle < target - 1, $sformatf("RECENTRE write for cycle %0d got the host in cycle %0d", target, cycle));
    access_write(20'(CSH_BAND_RECENTRE(Drift)), 32'(value), target, t0, answer);
    env.host.lock.put(1);
    check(answer == t0 + UnitResponse,
          $sformatf("RECENTRE write handshake in cycle %0d answered in cycle %0d", t0, answer));
    tracker.reader.write_limit(t0, value);
    tracker.hold = -1;
    arrived = t0 + UnitArrival;
    $display("round %0d: RECENTRE.LIMIT %0d reaches band %0d in round %0d slot %0d", round_count(), value, Drift,
             (arrived - round0_cycle) / SLOTS, (arrived - round0_cycle) % SLOTS);
  endtask

  // every register of both bands, at any time
  task automatic checkpoint(string label);
    for (int b = 0; b < Bands; b++) begin
      logic [19:0] offsets[7];
      logic [31:0] values[7];
      logic [31:0] high;
      longint taken;
      longint start_taken;
      offsets = '{RegStatus, RegFaultCount, RegFaultCause, RegDropCount, RegStartLow, RegSlipCount, RegRecentre};
      foreach (offsets[k]) begin
        check_reg(b, offsets[k], -1, label, taken, values[k]);
        if (offsets[k] == RegStartLow) begin
          start_taken = taken;
          check_reg(b, RegStartHigh, -1, label, taken, high, start_taken);
        end
      end
      $display("%s", $sformatf({"%s, band %0d: STATUS %h FAULT_COUNT %0d FAULT_CAUSE %h ",
                                "DROP_COUNT %0d START_INDEX %0d SLIP %h LIMIT %0d"},
                               label, b, values[0], values[1], values[2], values[3],
                               {high[15:0], values[4]}, values[5], values[6]));
    end
  endtask

  // reads placed one cycle before a register change and in its first cycle

  function automatic band_reg_e probe_kind(band_reg_e id);
    if (id == RegOverflow || id == RegMissing || id == RegResetCause) return RegUnderflow;
    return id;
  endfunction

  function automatic logic [19:0] probe_offset(band_reg_e kind);
    case (kind)
      RegFaults: return RegFaultCount;
      RegUnderflow: return RegFaultCause;
      RegRecentres, RegSlip: return RegSlipCount;
      RegStart: return RegStartLow;
      RegRunning: return RegStatus;
      default: return RegDropCount;
    endcase
  endfunction

  task automatic probe_run();
    forever begin
      int best_band;
      int best_index;
      int best_side;
      int best_hits;
      longint change;
      band_reg_e kind;
      longint taken;
      logic [31:0] value;
      @(posedge u_harness.clk);
      best_band = -1;
      best_index = -1;
      best_side = 0;
      best_hits = ProbesPerSide;
      for (int b = 0; b < Bands; b++) begin
        csh_band_read_model reader;
        reader = trackers[b].reader;
        while (reader.changes.size() > 0 && reader.changes[0].cycle < cycle + ProbeLead) begin
          void'(reader.changes.pop_front());
        end
        foreach (reader.changes[k]) begin
          band_reg_e id;
          if (reader.changes[k].cycle > cycle + ProbeLead + 2 * SLOTS) break;
          id = probe_kind(reader.changes[k].reg_id);
          for (int side = 0; side < 2; side++) begin
            if (probe_hits[id][side] < best_hits) begin
              best_hits = probe_hits[id][side];
              best_band = b;
              best_index = k;
              best_side = side;
            end
          end
        end
      end
      if (best_band < 0) continue;

      change = trackers[best_band].reader.changes[best_index].cycle;
      kind = probe_kind(trackers[best_band].reader.changes[best_index].reg_id);
      trackers[best_band].reader.changes.delete(best_index);
      // the read is taken in the cycle after its request reaches the band
      begin
        longint target;
        target = change - longint'(best_side == 0) - 1 - UnitArrival;
        while (cycle < target - ProbeHost) @(posedge u_harness.clk);
        check_reg(best_band, probe_offset(kind), target, "probe", taken, value);
        if (taken == change - 1) probe_hits[kind][0]++;
        else if (taken == change) probe_hits[kind][1]++;
        else probes_missed++;
      end
    end
  endtask

  // the band_fault interrupt on irq_o of its group, and its pending bit cleared between faults

  task automatic irq_watch();
    logic last;
    last = 1'b0;
    forever begin
      @(posedge u_harness.clk);
      if (u_harness.misc.irq[FaultGroup] === 1'b1 && last !== 1'b1) irq_rises.push_back(cycle);
      if (u_harness.misc.irq[FaultGroup] !== 1'b1 && last === 1'b1) irq_falls.push_back(cycle);
      last = u_harness.misc.irq[FaultGroup];
    end
  endtask

  // band_fault pulses of both bands, in order and once per cycle
  function automatic void fault_pulses(output longint pulses[$]);
    longint all[$];
    for (int b = 0; b < Bands; b++) begin
      foreach (trackers[b].reader.pulses[k]) all.push_back(trackers[b].reader.pulses[k]);
    end
    all.sort();
    pulses.delete();
    foreach (all[k]) if (pulses.size() == 0 || pulses[$] != all[k]) pulses.push_back(all[k]);
  endfunction

  task automatic irq_clear();
    longint last_clear;
    longint pulses[$];
    int known;
    last_clear = -1;
    known = 0;
    forever begin
      longint last_pulse;
      longint next_pulse;
      @(posedge u_harness.clk);
      if (trackers[Drift].reader.pulses.size() + trackers[Clean].reader.pulses.size() != known) begin
        fault_pulses(pulses);
        known = trackers[Drift].reader.pulses.size() + trackers[Clean].reader.pulses.size();
      end
      last_pulse = -1;
      next_pulse = -1;
      // a pulse that has not yet set the pending bit counts as the next one
      foreach (pulses[k]) begin
        if (pulses[k] + 2 <= cycle) last_pulse = pulses[k];
        else if (next_pulse < 0) next_pulse = pulses[k];
      end
      if (last_pulse < 0 || last_pulse < last_clear) continue;
      if (next_pulse >= 0 && next_pulse - cycle < ClearLead) continue;
      begin
        longint t0;
        longint answer;
        env.host.lock.get(1);
        clear_start.push_back(cycle);
        access_write(csh_regs::irq_pending(), 32'(CSH_IRQ_BAND_FAULT), cycle + 2, t0, answer);
        env.host.lock.put(1);
        clear_done.push_back(answer);
        last_clear = answer;
        if (next_pulse >= 0) begin
          check(answer < next_pulse, $sformatf("IRQ_PENDING cleared in cycle %0d, after the band_fault pulse of %0d",
                                               answer, next_pulse));
        end
      end
    end
  endtask

  // irq_o rises in slot 2 of the round that presents a fault's first substitute, unless the
  // pending bit of an earlier fault is still set
  function automatic void check_irq(longint last_cycle);
    longint pulses[$];
    longint expected[$];
    fault_pulses(pulses);
    foreach (pulses[k]) begin
      bit cleared;
      if (pulses[k] + 2 > last_cycle) break;
      cleared = (k == 0);
      if (k > 0) begin
        foreach (clear_done[j]) if (clear_start[j] > pulses[k-1] && clear_done[j] < pulses[k]) cleared = 1'b1;
      end
      if (cleared) expected.push_back(pulses[k] + 2);
    end
    $display("band_fault: %0d pulses, %0d rises of irq_o[%0d] expected, %0d seen, %0d clears, %0d falls",
             pulses.size(), expected.size(), FaultGroup, irq_rises.size(), clear_done.size(), irq_falls.size());
    check(irq_rises.size() == expected.size(),
          $sformatf("irq_o[%0d] rose %0d times, expected %0d", FaultGroup, irq_rises.size(), expected.size()));
    foreach (expected[k]) begin
      if (k >= irq_rises.size()) break;
      check(irq_rises[k] == expected[k],
            $sformatf({"irq_o[%0d] rise %0d in cycle %0d (round %0d slot %0d), ",
                       "expected cycle %0d (round %0d slot %0d)"},
                      FaultGroup, k, irq_rises[k], (irq_rises[k] - round0_cycle) / SLOTS,
                      (irq_rises[k] - round0_cycle) % SLOTS, expected[k], (expected[k] - round0_cycle) / SLOTS,
                      (expected[k] - round0_cycle) % SLOTS));
    end
    check(irq_falls.size() == clear_done.size(),
          $sformatf("irq_o[%0d] fell %0d times after %0d clears", FaultGroup, irq_falls.size(), clear_done.size()));
    check(expected.size() >= 10, $sformatf("only %0d band_fault rises checked", expected.size()));
  endfunction

  // the scenario of the drifting band

  // a run of missing samples that starts 20 band clocks ahead
  function automatic void burst(int length, int bottom);
    longint first;
    first = drivers[Drift].file_pos + 20;
    env.add_gap(Drift, first, length);
    burst_length.push_back(length);
    burst_round.push_back(round_count());
    burst_bottom.push_back(bottom);
    $display("%s", $sformatf({"round %0d: %0d missing samples from file position %0d, level %0d, ",
                              "seen in slot %0d, bottom run %0d planned"},
                             round_count(), length, first, trackers[Drift].reader.start_level,
                             trackers[Drift].seen_slot(), bottom));
  endfunction

  // The bursts start while the newest sample is first seen in the middle of a round, so
  // the level holds through the burst and the first sample after it never becomes the head
  // in a round start cycle. A burst of M samples at a level of L entries then leaves the
  // FIFO empty at M - L + 1 round starts.
  function automatic bit burst_slot();
    int slot;
    csh_band_read_model reader;
    reader = trackers[Drift].reader;
    slot = trackers[Drift].seen_slot();
    return slot >= 4 && slot <= 9 && reader.state == ReadRun && reader.top_count == 0 &&
           reader.bottom_count == 0;
  endfunction

  // from the next unplanned edge on, every sample at the nominal rate and first seen by the
  // read side d cycles after the start of its own round
  function automatic void steer(int d);
    csh_band_read_model reader;
    longint tag;
    longint own;
    longint edge_cycle;
    reader = trackers[Drift].reader;
    tag = drivers[Drift].next_tag();
    check(reader.state == ReadRun, $sformatf("steering band %0d while it waits", Drift));
    own = reader.decided() + 1 + (tag - reader.expected);
    edge_cycle = reader.cycle_of(own, 0) + longint'(d) - SEEN_EDGES;
    drivers[Drift].ppm_now = 0.0;
    drivers[Drift].place(tag, edge_cycle);
    $display("round %0d: band %0d sample %0d of round %0d first seen %0d cycles after that round starts",
             round_count(), Drift, tag, own, d);
  endfunction

  // STATUS, with its LEVEL, read in a chosen slot of a round two rounds ahead; a read that
  // the host took too late for its slot is repeated in a later round
  task automatic status_in_slot(int slot, string label);
    longint taken;
    logic [31:0] value;
    for (int attempt = 0; attempt < 4; attempt++) begin
      longint r;
      r = round_count() + 2;
      check_reg(Drift, RegStatus, cycle_in(r, slot) - UnitArrival - 1, label, taken, value);
      if (taken == cycle_in(r, slot)) break;
    end
    slot_reads++;
    check((taken - round0_cycle) % SLOTS == slot, $sformatf("%s: STATUS not read in slot %0d", label, slot));
    $display("round %0d: %s, STATUS %h in slot %0d", (taken - round0_cycle) / SLOTS, label, value, slot);
  endtask

  task automatic wait_rounds(int n);
    env.run_rounds(n);
  endtask

  task automatic scenario_run();
    csh_band_read_model reader;
    longint mark;
    longint arrived;
    reader = trackers[Drift].reader;

    // a short burst on the fast band: the round starts find the later samples, so the event
    // is a missing sample
    while (!(reader.started && round_count() >= reader.start_index + 7000 && burst_slot())) wait_rounds(1);
    burst(3, 0);

    // after the first recentring from the top, an underflow of 30 round starts
    while (!(reader.moves.size() >= 1 && reader.moves[0].wait_end >= 0 &&
             round_count() >= reader.moves[0].wait_end + 1500 && burst_slot())) wait_rounds(1);
    burst(reader.start_level + 29, 30);
    mark = round_count();

    // an underflow of exactly LIMIT round starts, which does not recentre
    while (!(round_count() >= mark + 2500 && burst_slot() && reader.start_level <= 10)) wait_rounds(1);
    burst(reader.start_level + Limit - 1, Limit);

    // after the second recentring from the top, the band runs far ahead with LIMIT at its
    // maximum until the write side drops samples
    while (!(reader.moves.size() >= 2 && reader.moves[1].wait_end >= 0 &&
             round_count() >= reader.moves[1].wait_end + 300)) wait_rounds(1);
    write_limit(HighLimit, cycle_in(round_count() + 10, 5), arrived);
    drivers[Drift].ppm_now = DropPpm;
    $display("round %0d: band %0d clock at %0.1f ppm", round_count(), Drift, DropPpm);
    while (reader.causes[CAUSE_OVERFLOW] < DropOverflows) wait_rounds(1);

    // a LIMIT below the running top count that reaches the band in slot 13 applies from
    // the round start after next
    drop_write_round = round_count() + 10;
    drop_write_slot = 13;
    write_limit(DropLimit, cycle_in(drop_write_round, drop_write_slot), arrived);
    while (reader.moves.size() < 3) wait_rounds(1);
    drivers[Drift].ppm_now = SlowPpm;
    $display("round %0d: band %0d clock at %0.1f ppm", round_count(), Drift, SlowPpm);
    while (!(reader.moves[2].wait_end >= 0 && round_count() >= reader.moves[2].wait_end + 20)) wait_rounds(1);
    write_limit(Limit, cycle_in(round_count() + 10, 5), arrived);

    // one round start more than LIMIT: recentred from the bottom on a slow band
    while (!(reader.start_level <= 7 && burst_slot())) wait_rounds(1);
    burst(reader.start_level + Limit, Limit + 1);
    while (!(reader.moves.size() >= 4 && reader.moves[3].wait_end >= 0 &&
             round_count() >= reader.moves[3].wait_end + 200)) wait_rounds(1);

    // every sample seen in the first cycle of the round before its own, then one sample
    // missing: the next sample is a new head ahead of the expected tag
    steer(-SLOTS);
    wait_rounds(30);
    burst(1, 1);
    wait_rounds(60);

    // samples a round late: seen in the last cycle of their round and discarded at the next
    // round start, then seen in the first cycle of the next round and discarded in its second
    steer(SLOTS - 1);
    wait_rounds(6);
    for (int slot = 0; slot < 3; slot++) status_in_slot(slot, "late head seen in the last slot");
    steer(SLOTS);
    wait_rounds(6);
    for (int slot = 0; slot < 3; slot++) status_in_slot(slot, "late head seen in the first slot");
    steer(SLOTS - 1);
    wait_rounds(3);

    // a LIMIT below the running bottom count that reaches the band in slot 12 applies from
    // the next round start
    late_write_round = round_count() + 10;
    late_write_slot = 12;
    write_limit(LateLimit, cycle_in(late_write_round, late_write_slot), arrived);
    while (!(reader.moves.size() >= 5 && reader.moves[4].wait_end >= 0 &&
             round_count() >= reader.moves[4].wait_end + 20)) wait_rounds(1);
    write_limit(Limit, cycle_in(round_count() + 10, 5), arrived);

    // the slow band runs off the bottom by itself
    drivers[Drift].ppm_now = SlowPpm;
    $display("round %0d: band %0d clock at %0.1f ppm", round_count(), Drift, SlowPpm);
    while (!(reader.moves.size() >= 6 && reader.moves[5].wait_end >= 0 &&
             round_count() >= reader.moves[5].wait_end + 300)) wait_rounds(1);
    scenario_done = 1'b1;
  endtask

  // the scenario of band clocks far from 14 core cycles

  // own round of a tag not yet planned, from the expected tag of the next round start
  function automatic longint own_round(longint tag);
    csh_band_read_model reader;
    reader = trackers[Drift].reader;
    return reader.decided() + 1 + (tag - reader.expected);
  endfunction

  // A sample first seen in slot 13 of its own round, and the next one first seen in the
  // round start after it, 1.5 core cycles later. The round start finds the late one as R
  // and the on-time one as F. The band then runs at the nominal rate, each sample first
  // seen in the round start of its own round.
  function automatic void late_pair();
    longint tag;
    longint own;
    csh_band_read_model reader;
    reader = trackers[Drift].reader;
    tag = drivers[Drift].next_tag();
    own = own_round(tag);
    drivers[Drift].ppm_now = 0.0;
    drivers[Drift].place(tag, reader.cycle_of(own, SLOTS - 1 - SEEN_EDGES), 0.3);
    drivers[Drift].place(tag + 1, reader.cycle_of(own, SLOTS - SEEN_EDGES), 0.8);
    late_pairs++;
    $display("round %0d: band %0d sample %0d late in slot 13 of round %0d, sample %0d seen in its round start",
             round_count(), Drift, tag, own, tag + 1);
  endfunction

  // Two samples late by a round and 13 cycles and by a round, and the sample of the round,
  // the last two first seen together in its round start (a band clock faster than the
  // core clock for two edges). The round start finds both late entries as R and F and
  // gives the round a substitute.
  function automatic void late_triple();
    longint tag;
    longint own;
    csh_band_read_model reader;
    reader = trackers[Drift].reader;
    tag = drivers[Drift].next_tag();
    own = own_round(tag);
    drivers[Drift].ppm_now = 0.0;
    drivers[Drift].place(tag, reader.cycle_of(own + 1, SLOTS - 1 - SEEN_EDGES), 0.3);
    drivers[Drift].place(tag + 1, reader.cycle_of(own + 1, SLOTS - SEEN_EDGES), 0.2);
    drivers[Drift].place(tag + 2, reader.cycle_of(own + 1, SLOTS - SEEN_EDGES), 0.7);
    late_triples++;
    $display("round %0d: band %0d samples %0d and %0d late, sample %0d of round %0d seen with the second",
             round_count(), Drift, tag, tag + 1, tag + 2, own + 2);
  endfunction

  // one missing sample, while every sample is first seen in slot 0 of the round before its
  // own, so the next sample first reaches the FIFO in the round start of the missing one.
  // The band moves a round ahead in two steps of half a round, which keeps its edges apart.
  task automatic fresh_gap();
    steer(-int'(SLOTS) / 2);
    wait_rounds(6);
    steer(-SLOTS);
    wait_rounds(20);
    env.add_gap(Drift, drivers[Drift].file_pos + 8, 1);
    fresh_gaps++;
    $display("round %0d: band %0d sample at file position %0d missing", round_count(), Drift,
             drivers[Drift].file_pos + 8);
    wait_rounds(20);
  endtask

  // the band in Run with neither condition counting, so a steered stretch starts clean
  task automatic settle();
    csh_band_read_model reader;
    reader = trackers[Drift].reader;
    while (!(reader.state == ReadRun && reader.top_count == 0 && reader.bottom_count == 0)) wait_rounds(1);
  endtask

  task automatic scenario_phase();
    csh_band_read_model reader;
    longint first;
    longint mark;
    reader = trackers[Drift].reader;
    first = reader.start_index;
    check(round_count() < first + PhaseStart, $sformatf("the set-up ran to round %0d, past the scenario's start",
                                                        round_count()));
    while (round_count() < first + PhaseStart) wait_rounds(1);

    // 13 core cycles per sample: the band runs ahead, drops samples and is recentred from the top
    drivers[Drift].ppm_now = Cycles13Ppm;
    $display("round %0d: band %0d at 13 core cycles per sample", round_count(), Drift);
    wait_rounds(StageRounds);

    // 15 core cycles per sample: late samples in every slot, and recentrings from the bottom
    drivers[Drift].ppm_now = Cycles15Ppm;
    $display("round %0d: band %0d at 15 core cycles per sample", round_count(), Drift);
    wait_rounds(StageRounds);

    // a period that wanders between 13 and 15 core cycles, with single missing samples
    drivers[Drift].wander = 1'b1;
    $display("round %0d: band %0d period wandering between 13 and 15 core cycles", round_count(), Drift);
    mark = round_count();
    while (round_count() < mark + WanderRounds) begin
      env.add_gap(Drift, drivers[Drift].file_pos + 20, 1);
      wait_rounds(WanderGapEvery);
    end
    drivers[Drift].wander = 1'b0;
    drivers[Drift].ppm_now = 0.0;

    // placed edges at the nominal rate
    drivers[Drift].min_spacing = 0.4;
    for (int k = 0; k < PhaseCases; k++) begin
      settle();
      steer(SLOTS - 1);
      wait_rounds(6);
      late_pair();
      wait_rounds(12);
      settle();
      steer(SLOTS - 1);
      wait_rounds(6);
      late_triple();
      wait_rounds(12);
      settle();
      fresh_gap();
    end
    settle();
    while (round_count() < first + PhaseRounds) wait_rounds(1);
    scenario_done = 1'b1;
  endtask

  // the read-side models and band maps, every cycle
  task automatic track();
    forever begin
      @(posedge u_harness.clk);
      for (int b = 0; b < Bands; b++) trackers[b].update();
    end
  endtask

  // the band's first sample, as the read side delivered it and as START_INDEX gives it
  task automatic tie(int b);
    longint taken;
    logic [31:0] value;
    while (!trackers[b].reader.started) env.run_rounds(4);
    while (round_count() < trackers[b].reader.start_index + 2) env.run_rounds(1);
    check_reg(b, RegStartLow, -1, "start", taken, value);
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
      $display("%s", $sformatf({"band %0d: recentred from the %s in round %0d (presented in %0d), ",
                                "late head discarded %0d, wait ended in round %0d, shift %0d"},
                               b, side, reader.moves[k].round, reader.moves[k].round + BAND_LATENCY,
                               reader.moves[k].late_discarded, reader.moves[k].wait_end, reader.moves[k].shift));
    end
    foreach (reader.events[k]) begin
      $display("band %0d: fault event in round %0d (presented in %0d), cause %0d", b,
               reader.events[k].round, reader.events[k].round + BAND_LATENCY, reader.events[k].cause);
    end
    $display("band %0d: bottom runs %p, longest top run %0d, largest level %0d, %0d dropped, %0d segments",
             b, reader.bottom_runs, reader.top_runs_max, reader.level_max, reader.dropped, trackers[b].segments);
    $display("%s", $sformatf({"band %0d: late heads at round starts %0d (%0d with the round's entry as F, ",
                              "%0d with two late entries before it), entries first seen at round starts ",
                              "%0d ahead, %0d equal and %0d behind, heads ahead %0d, top and bottom at once %0d, ",
                              "%0d edges moved off core edges"},
                             b, reader.late_at_start, reader.late_then_equal, reader.late_late_equal,
                             reader.fresh_ahead, reader.fresh_equal, reader.fresh_behind, reader.held_ahead,
                             reader.top_and_bottom, drivers[b].moved_edges));
  endfunction

  function automatic void phase_reached(int checkpoints);
    csh_band_read_model reader;
    int tops;
    int bottoms;
    reader = trackers[Drift].reader;
    tops = 0;
    bottoms = 0;
    foreach (reader.moves[k]) begin
      if (reader.moves[k].top) tops++;
      if (reader.moves[k].bottom) bottoms++;
      check(reader.moves[k].wait_end >= 0, $sformatf("recentring %0d did not end its wait", k));
    end
    $display("%s", $sformatf({"band %0d: %0d late pairs, %0d late triples and %0d missing samples placed, ",
                              "%0d recentrings from the top and %0d from the bottom, causes %p"},
                             Drift, late_pairs, late_triples, fresh_gaps, tops, bottoms, reader.causes));
    check(late_pairs == PhaseCases && late_triples == PhaseCases && fresh_gaps == PhaseCases,
          "the placed cases did not all run");
    check(reader.late_then_equal >= PhaseCases,
          $sformatf("%0d round starts with a late R and F equal, expected %0d or more", reader.late_then_equal,
                    PhaseCases));
    check(reader.late_late_equal >= PhaseCases,
          $sformatf("%0d round starts with two late entries before the equal one, expected %0d or more",
                    reader.late_late_equal, PhaseCases));
    check(reader.fresh_ahead >= PhaseCases,
          $sformatf("%0d round starts with an entry first seen there and ahead, expected %0d or more",
                    reader.fresh_ahead, PhaseCases));
    check(reader.late_then_other >= 10 && reader.fresh_equal >= 10 && reader.fresh_behind >= 1,
          $sformatf("late R with F not equal %0d, entries first seen at a round start equal %0d and behind %0d",
                    reader.late_then_other, reader.fresh_equal, reader.fresh_behind));
    check(tops >= 2 && bottoms >= 2, $sformatf("%0d recentrings from the top and %0d from the bottom", tops, bottoms));
    check(reader.causes[CAUSE_UNDERFLOW] >= 1 && reader.causes[CAUSE_OVERFLOW] >= 1 &&
          reader.causes[CAUSE_MISSING] >= PhaseCases,
          $sformatf("causes %p, expected an underflow, an overflow and %0d missing samples", reader.causes,
                    PhaseCases));
    check(trackers[Clean].reader.events.size() == 0 && trackers[Clean].reader.moves.size() == 0,
          "the clean band has fault events in the model");
    check(checkpoints >= 10, $sformatf("only %0d checkpoints", checkpoints));
    foreach (probe_hits[k]) begin
      band_reg_e id;
      id = band_reg_e'(k);
      if (id != probe_kind(id) || id == RegLimit || id == RegCount) continue;
      $display("reads at the change of %s: %0d one cycle before, %0d in its first cycle", id.name(),
               probe_hits[k][0], probe_hits[k][1]);
      check(probe_hits[k][0] >= 1 && probe_hits[k][1] >= 1,
            $sformatf("register %s not read on both sides of a change", id.name()));
    end
    $display("%0d band register reads checked, %0d planned reads missed their cycle", reads_checked, probes_missed);
    for (int b = 0; b < Bands; b++) check(drivers[b].wrong_cycles == 0, "band edges off their planned cycles");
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
    if (Scenario == ScenarioDrift) drivers[Drift].ppm_now = FastPpm;
    env.load_case();
    env.watchdog_limit = 64'd572_880 * 4;
    scenario_done = 1'b0;
    probes_missed = 0;
    reads_checked = 0;
    slot_reads = 0;
    late_pairs = 0;
    late_triples = 0;
    fresh_gaps = 0;
    foreach (probe_hits[k, side]) probe_hits[k][side] = 0;

    u_harness.rst_n = 1'b0;
    power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    for (int b = 0; b < Bands; b++) trackers[b] = new(drivers[b], env.model.bands[b], round0_cycle);
    fork
      track();
      irq_watch();
    join_none

    env.set_requant(0, 12, 26, 40);
    env.set_requant(1, 12, 26, 40);
    env.start_band(0);
    env.start_band(1);
    env.start_background();
    fork
      probe_run();
    join_none

    env.set_lock(2, 3);
    env.set_prompts(1'b1);
    env.setup_ring(0, env.meas_ring);
    env.setup_ring(1, env.prompt_ring);
    // irq_o[3] carries band_fault alone
    env.host.write_ok(csh_regs::irq_enable(), 32'h3FFF & ~32'(CSH_IRQ_RING_ERROR | CSH_IRQ_LOOP_LATE |
                                                               CSH_IRQ_DUMP_OVERFLOW | CSH_IRQ_COMMIT_ERROR));
    tie(0);
    tie(1);
    fork
      irq_clear();
    join_none
    first_epoch = env.start_index[Clean] + ((Scenario == ScenarioPhase) ? 1000 : 4000);
    env.set_epochs(first_epoch, EpochPeriod);

    foreach (env.plan[p]) env.set_loop(env.plan[p].chan, loop_settings(env.plan[p].chan));
    foreach (env.plan[p]) begin
      chan_cfg_t cfg;
      cfg = env.plan_config(p);
      cfg.loop_reset = 1'b1;
      env.commit(env.plan[p].chan, cfg);
    end
    if (Scenario == ScenarioPhase) begin
      fork
        scenario_phase();
      join_none
    end else begin
      fork
        scenario_run();
      join_none
    end

    // every band register at a checkpoint every CheckRounds rounds, until the scenario is done
    checkpoints = 0;
    next_check = round_count() + CheckRounds;
    while (!scenario_done) begin
      env.run_rounds(50);
      if (round_count() >= next_check) begin
        checkpoint($sformatf("checkpoint %0d", checkpoints));
        checkpoints++;
        next_check = round_count() + CheckRounds;
      end
      if (round_count() >= 4 * Ms) break;
    end
    check(scenario_done, "the scenario did not finish in 4 ms");
    checkpoint("end");

    env.drain();
    env.check_no_late();
    check_irq(cycle - 100);
    for (int b = 0; b < Bands; b++) show_moves(b);

    // the scenario reached every case it aims at
    if (Scenario == ScenarioPhase) begin
      phase_reached(checkpoints);
    end else begin
      csh_band_read_model reader;
      int limit_runs;
      reader = trackers[Drift].reader;
      limit_runs = 0;
      foreach (reader.bottom_runs[k]) if (reader.bottom_runs[k] == Limit) limit_runs++;
      check(reader.causes[CAUSE_MISSING] == 2,
            $sformatf("%0d missing-sample events, expected 2", reader.causes[CAUSE_MISSING]));
      check(reader.causes[CAUSE_OVERFLOW] >= DropOverflows,
            $sformatf("%0d overflow events, expected %0d or more", reader.causes[CAUSE_OVERFLOW], DropOverflows));
      check(limit_runs == 1, $sformatf("%0d bottom runs of exactly LIMIT, expected 1", limit_runs));
      check(reader.fresh_ahead >= 1 && reader.fresh_behind >= 1,
            $sformatf("entries first seen at round starts with the register empty: %0d ahead and %0d behind",
                      reader.fresh_ahead, reader.fresh_behind));
      check(slot_reads == 6, $sformatf("%0d STATUS reads in chosen slots, expected 6", slot_reads));
      check(reader.late_at_start >= 10,
            $sformatf("%0d late heads discarded at round starts", reader.late_at_start));
      check(reader.moves.size() == 6, $sformatf("%0d recentrings, expected 6", reader.moves.size()));
      if (reader.moves.size() == 6) begin
        check(reader.moves[0].top && reader.moves[1].top && reader.moves[0].shift > 0 &&
              reader.moves[1].shift > 0, "the fast band was not recentred twice from the top");
        check(reader.moves[2].top && !reader.moves[2].bottom && reader.moves[2].round == drop_write_round + 2,
              $sformatf("recentring from the top in round %0d, expected %0d after a LIMIT write in slot %0d of %0d",
                        reader.moves[2].round, drop_write_round + 2, drop_write_slot, drop_write_round));
        check(!reader.moves[3].top && reader.moves[3].bottom && reader.moves[3].shift < 0,
              "the slow band was not recentred from the bottom by the burst");
        check(reader.moves[4].bottom && reader.moves[4].late_discarded &&
              reader.moves[4].round == late_write_round + 1,
              $sformatf({"recentring from the bottom in round %0d (late head discarded %0d), expected %0d ",
                         "after a LIMIT write in slot %0d of %0d"},
                        reader.moves[4].round, reader.moves[4].late_discarded, late_write_round + 1,
                        late_write_slot, late_write_round));
        check(!reader.moves[5].top && reader.moves[5].bottom && reader.moves[5].shift < 0,
              "the slow band did not run off the bottom");
      end
      foreach (burst_bottom[k]) begin
        $display("burst %0d: %0d samples in round %0d, bottom run %0d planned", k, burst_length[k],
                 burst_round[k], burst_bottom[k]);
      end
      check(trackers[Clean].reader.events.size() == 0 && trackers[Clean].reader.moves.size() == 0,
            "the clean band has fault events in the model");
      check(checkpoints >= 8, $sformatf("only %0d checkpoints", checkpoints));

      // reads one cycle before each kind of register change and in its first cycle
      foreach (probe_hits[k]) begin
        band_reg_e id;
        id = band_reg_e'(k);
        if (id != probe_kind(id) || id == RegLimit || id == RegCount) continue;
        $display("reads at the change of %s: %0d one cycle before, %0d in its first cycle", id.name(),
                 probe_hits[k][0], probe_hits[k][1]);
        check(probe_hits[k][0] >= 1 && probe_hits[k][1] >= 1,
              $sformatf("register %s not read on both sides of a change", id.name()));
      end
      $display("%0d band register reads checked, %0d planned reads missed their cycle", reads_checked,
               probes_missed);
      for (int b = 0; b < Bands; b++) check(drivers[b].wrong_cycles == 0, "band edges off their planned cycles");
    end

    env.summary();
    if (Scenario == ScenarioPhase) env.report(8, 200);
    else env.report(16, 400);
    finish_test();
    $finish;
  end
endmodule
