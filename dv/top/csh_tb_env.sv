package csh_tb_env_pkg;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;

  typedef struct {
    int          id;
    int          band;
    int          code;
    logic [31:0] code_word;
    logic [31:0] carr_word;
    longint      phase0;
    bit          boc;
  } sat_t;

  typedef struct {
    int chan;
    int sat;
    int start_us;
    int tap_off[TAPS];
  } plan_t;

  // everything a top-level test needs around the block
  class csh_env;
    int                  num_bands;
    int                  num_chan;
    csh_axil_master      host;
    csh_axi_mem          memory;
    csh_band_driver      bands[];
    virtual csh_band_io  band_vif[];
    virtual csh_misc_io  misc;
    csh_model            model;
    csh_scoreboard       board;
    code_cfg_t           codes[int];
    sat_t                sats[int];
    plan_t               plan[$];
    longint              start_index[];
    csh_ring             meas_ring;
    csh_ring             prompt_ring;
    int                  model_lag;
    longint              epoch_first;
    longint              epoch_period;
    int                  meas_records;
    int                  prompt_records;
    int                  irq_rises[IRQ_GROUPS];
    longint              pps_rises[$];
    longint              watchdog_limit;
    bit                  poll_rings;

`ifdef VERILATOR
    // not every tool passes an array of interface handles as an argument, so the bands
    // are attached one by one after construction
    function new(virtual csh_axil_if axil, virtual csh_axi_wr_if axi, int band_count,
                 virtual csh_misc_io pins, int channels);
      setup(axil, axi, band_count, pins, channels);
    endfunction
`else
    function new(virtual csh_axil_if axil, virtual csh_axi_wr_if axi,
                 virtual csh_band_io band_io[], virtual csh_misc_io pins, int channels);
      setup(axil, axi, band_io.size(), pins, channels);
      foreach (band_io[b]) attach_band(b, band_io[b]);
    endfunction
`endif

    function void setup(virtual csh_axil_if axil, virtual csh_axi_wr_if axi, int band_count,
                        virtual csh_misc_io pins, int channels);
      num_bands = band_count;
      num_chan = channels;
      host = new(axil);
      memory = new(axi);
      misc = pins;
      band_vif = new[num_bands];
      bands = new[num_bands];
      model = new(channels, num_bands);
      model.verbose = $test$plusargs("model_verbose");
      board = new(model);
      start_index = new[num_bands];
      model_lag = 16;
      meas_ring = new("measurement", 40'h10_0000_0000, 64 * 1024,
                      8 * (2 + MEAS_ENTRY_WORDS * channels));
      prompt_ring = new("prompt", 40'h20_0000_0000, 16 * 1024, 32);
      watchdog_limit = 64'd50_000_000;
      poll_rings = 1'b1;
    endfunction

    function void attach_band(int b, virtual csh_band_io io);
      band_vif[b] = io;
      bands[b] = new(io, b);
    endfunction

    // files written by the sample generator
    function void load_case();
      int fd;
      int fields[16];
      fd = $fopen("codes.txt", "r");
      if (fd == 0) $fatal(1, "codes.txt is missing");
      while ($fscanf(fd, "%h %h %h %h", fields[0], fields[1], fields[2], fields[3]) == 4) begin
        code_cfg_t cfg;
        for (int k = 4; k < 16; k++) void'($fscanf(fd, "%h", fields[k]));
        cfg = '0;
        cfg.src = CodeLfsr;
        cfg.len_m1 = CHIP_W'(fields[1]);
        cfg.seg_en = fields[2][0];
        cfg.seg_chip = CHIP_W'(fields[3]);
        for (int r = 0; r < 2; r++) begin
          cfg.lfsr[r].galois = fields[4+6*r][0];
          cfg.lfsr[r].len_m1 = LFSR_LEN_W'(fields[5+6*r]);
          cfg.lfsr[r].taps = LFSR_W'(fields[6+6*r]);
          cfg.lfsr[r].out_mask = LFSR_W'(fields[7+6*r]);
          cfg.lfsr[r].init0 = LFSR_W'(fields[8+6*r]);
          cfg.lfsr[r].init1 = LFSR_W'(fields[9+6*r]);
        end
        codes[fields[0]] = cfg;
      end
      $fclose(fd);

      fd = $fopen("sats.txt", "r");
      if (fd == 0) $fatal(1, "sats.txt is missing");
      forever begin
        sat_t s;
        int boc;
        if ($fscanf(fd, "%h %h %h %h %h %h %h", s.id, s.band, s.code, s.code_word, s.carr_word,
                    s.phase0, boc) != 7) break;
        s.boc = boc[0];
        sats[s.id] = s;
      end
      $fclose(fd);

      fd = $fopen("chans.txt", "r");
      if (fd != 0) begin
        forever begin
          plan_t p;
          if ($fscanf(fd, "%d %d %d", p.chan, p.sat, p.start_us) != 3) break;
          for (int k = 0; k < TAPS; k++) void'($fscanf(fd, "%d", p.tap_off[k]));
          plan.push_back(p);
        end
        $fclose(fd);
      end

      for (int b = 0; b < num_bands; b++) begin
        string path;
        path = $sformatf("band_%0d.bin", b);
        bands[b].load(path);
        model.bands[b].load(path);
      end
    endfunction

    // configuration of a channel that follows a satellite from round start_round on
    function chan_cfg_t sat_config(int sat_id, longint start_round, int tap_off[TAPS]);
      chan_cfg_t cfg;
      sat_t s;
      longint k;
      longint length;
      longint phase;
      s = sats[sat_id];
      cfg = '0;
      cfg.code = codes[s.code];
      cfg.code.boc = s.boc;
      for (int t = 0; t < TAPS; t++) cfg.code.tap_off[t] = TAP_OFF_W'(tap_off[t]);
      cfg.band = BAND_W'(s.band);
      cfg.load_freq = 1'b1;
      cfg.carr_freq = s.carr_word;
      cfg.code_freq = s.code_word;
      cfg.start_index = INDEX_W'(start_round);
      // code phase of the sample that the start round carries
      k = start_round - start_index[s.band];
      length = longint'(cfg.code.len_m1) + 1;
      phase = (s.phase0 + k * longint'(s.code_word)) % (length <<< 32);
      cfg.start_chip = CHIP_W'(phase >>> 32);
      cfg.start_frac = phase[31:0];
      return cfg;
    endfunction

    task automatic wait_cycles(int n);
      repeat (n) @(posedge host.vif.clk);
    endtask

    task automatic wait_round(longint r);
      while (round_now() < r) begin
        @(posedge host.vif.clk);
        service();
      end
    endtask

    // core and band resets, then the band samples
    task automatic power_up();
      host.idle();
      misc.event_mark = 1'b0;
      foreach (bands[b]) begin
        automatic int bb = b;
        band_vif[b].rst_n = 1'b0;
        fork
          bands[bb].clock();
          bands[bb].drive();
        join_none
      end
      memory.run();
      fork
        watch_pins();
        watchdog();
      join_none
      wait_cycles(40);
      foreach (bands[b]) band_vif[b].rst_n = 1'b1;
      wait_cycles(10);
    endtask

    task automatic watchdog();
      forever begin
        @(posedge host.vif.clk);
        if (cycle > watchdog_limit) $fatal(1, "watchdog: %0d cycles", cycle);
      end
    endtask

    task automatic watch_pins();
      logic [IRQ_GROUPS-1:0] irq_last;
      logic pps_last;
      irq_last = '0;
      pps_last = 1'b0;
      forever begin
        @(posedge host.vif.clk);
        for (int g = 0; g < IRQ_GROUPS; g++) begin
          if (misc.irq[g] === 1'b1 && irq_last[g] !== 1'b1) irq_rises[g]++;
        end
        if (misc.pps === 1'b1 && pps_last !== 1'b1) pps_rises.push_back(cycle);
        irq_last = misc.irq;
        pps_last = misc.pps;
      end
    endtask

    // keeps the model a few rounds behind the block and reads the rings
    function void service();
      longint target;
      target = round_now() - model_lag;
      if (target >= model.next_round) model.run_until(target);
      board.compare();
    endfunction

    // model and ring reader run beside the test's own sequence
    task automatic start_background();
      fork
        forever begin
          repeat (SLOTS) @(posedge host.vif.clk);
          if (core_up) service();
        end
        forever begin
          repeat (SLOTS * 100) @(posedge host.vif.clk);
          if (core_up && poll_rings) poll();
        end
      join_none
    endtask

    task automatic run_rounds(longint rounds);
      longint until_round;
      until_round = round_now() + rounds;
      while (round_now() < until_round) @(posedge host.vif.clk);
    endtask

    // waits until band b delivers samples, then ties its samples to rounds
    task automatic tie_band(int b, int seg);
      logic [31:0] status;
      logic [31:0] low;
      logic [31:0] high;
      int guard;
      guard = 0;
      do begin
        wait_cycles(SLOTS * 4);
        host.read_ok(csh_regs::band_status(b), status);
        if (++guard > 200) $fatal(1, "band %0d never started", b);
      end while (!status[0]);
      host.read_ok(csh_regs::band_start(b), low);
      host.read_ok(csh_regs::band_start(b) + 20'h4, high);
      start_index[b] = {16'd0, high[15:0], low};
      model.bands[b].add_segment(start_index[b], bands[b].seg_start[seg]);
      model.bands[b].known_until = 64'h7FFF_FFFF_FFFF;
      $display("band %0d: first sample in round %0d", b, start_index[b]);
    endtask

    task automatic set_epochs(longint first, longint period);
      host.write_ok(csh_regs::tb_ctrl(), 32'd0);
      host.write_ok(csh_regs::epoch_first(), first[31:0]);
      host.write_ok(csh_regs::epoch_first() + 20'h4, {16'd0, first[47:32]});
      host.write_ok(csh_regs::epoch_period(), period[31:0]);
      host.write_ok(csh_regs::tb_ctrl(), 32'd1);
      model.set_epochs(1'b1, first, period);
      epoch_first = first;
      epoch_period = period;
    endtask

    task automatic set_requant(int b, int t1, int t2, int t3);
      host.write_ok(csh_regs::band_requant(b), 32'(t1) | (32'(t2) << 8) | (32'(t3) << 16));
      model.requant[b].threshold = '{t1, t2, t3};
    endtask

    // samples go out from the sixth band edge after both resets, past the
    // edges that the write side's reset synchronizer swallows
    task automatic start_band(int b);
      repeat (6) @(posedge band_vif[b].clk);
      bands[b].start();
    endtask

    task automatic set_prompts(bit enable);
      host.write_ok(20'h05000, 32'(enable));
    endtask

    task automatic set_intcfg(int c, int periods, int phase, bit enable);
      host.write_ok(20'h05100 + 20'(4 * c), 32'(periods) | (32'(phase) << 8) | (32'(enable) << 16));
      model.int_enable[c] = enable;
      model.int_length[c] = periods;
      model.int_phase[c] = phase;
    endtask

    // samples that the band leaves out; their rounds carry substitutes
    function void add_gap(int b, longint file_pos, int length);
      for (int k = 0; k < length; k++) begin
        bands[b].skip[file_pos + k] = 1'b1;
        model.bands[b].missing[file_pos + k] = 1'b1;
      end
    endfunction

    task automatic set_lock(int window_log2, int lock_count);
      host.write_ok(csh_regs::lock_ctrl(), 32'(window_log2) | (32'(lock_count) << 8));
      model.lock_cfg.window_log2 = window_log2;
      model.lock_cfg.lock_count = lock_count;
    endtask

    task automatic set_loop(int c, csh_loop_cfg cfg);
      host.write_ok(csh_regs::loop_aid(c), 32'(cfg.aid));
      host.write_ok(csh_regs::loop_nom(c), cfg.nom);
      for (int s = 0; s < 4; s++) begin
        for (int j = 0; j < 7; j++) begin
          host.write_ok(csh_regs::loop_coef(c, s, j),
                        32'(cfg.coef_k[s][j] & 'hFFFF) | (32'(cfg.coef_s[s][j] & 31) << 16));
        end
      end
      host.write_ok(csh_regs::loop_ctrl(c), cfg.ctrl_word());
      model.loop_cfg[c] = cfg;
    endtask

    // commit of the shadow row; the model learns when the write was taken
    task automatic commit(int c, chan_cfg_t cfg, commit_cmd_e cmd = CmdCommit);
      logic [1:0] resp;
      if (cmd == CmdCommit) write_shadow(c, cfg);
      host.write(csh_regs::commit(), 32'(c) | (cmd == CmdDisableNow ? 32'h100 : 32'h0), resp);
      check(resp == RESP_OKAY, $sformatf("commit of channel %0d answered %0d", c, resp));
      model.commit(c, cmd, cfg, host.last_hs_cycle - round0_cycle, host.last_resp_cycle - round0_cycle);
      check(host.last_resp_cycle - host.last_hs_cycle <= 40 + 8,
            $sformatf("commit of channel %0d answered after %0d cycles", c,
                      host.last_resp_cycle - host.last_hs_cycle));
    endtask

    // the usual start: bands, rings, lock windows, epochs, then every planned channel
    task automatic standard_start(longint epoch_period = 10230);
      start_band(0);
      if (num_bands > 1) start_band(1);
      start_background();
      set_requant(0, 12, 26, 40);
      set_lock(2, 3);
      set_prompts(1'b1);
      setup_ring(0, meas_ring);
      setup_ring(1, prompt_ring);
      host.write_ok(csh_regs::irq_enable(), 32'h3FFF);
      for (int b = 0; b < num_bands; b++) tie_band(b, 0);
      set_epochs(start_index[0] + 6000, epoch_period);
      foreach (plan[p]) begin
        chan_cfg_t cfg;
        longint start_round;
        start_round = start_index[sats[plan[p].sat].band] + longint'(plan[p].start_us) * 4092 / 100;
        cfg = sat_config(plan[p].sat, start_round, plan[p].tap_off);
        commit(plan[p].chan, cfg);
      end
    endtask

    // a configuration of the same length with another code, for re-code commits
    function chan_cfg_t recode(chan_cfg_t cfg, int step = 1);
      int candidates[$];
      int pick;
      foreach (codes[k]) begin
        if (codes[k].len_m1 == cfg.code.len_m1 && codes[k].lfsr != cfg.code.lfsr) candidates.push_back(k);
      end
      if (candidates.size() == 0) $fatal(1, "no second code of length %0d", cfg.code.len_m1 + 1);
      pick = candidates[step % candidates.size()];
      cfg.code.lfsr = codes[pick].lfsr;
      cfg.code.seg_en = codes[pick].seg_en;
      cfg.code.seg_chip = codes[pick].seg_chip;
      cfg.load_freq = 1'b0;
      cfg.loop_reset = 1'b0;
      return cfg;
    endfunction

    // the configuration a planned channel was started with
    function chan_cfg_t planned(int c);
      foreach (plan[p]) begin
        if (plan[p].chan == c) return sat_config(plan[p].sat, start_index[sats[plan[p].sat].band],
                                                 plan[p].tap_off);
      end
      $fatal(1, "channel %0d is not in the plan", c);
    endfunction

    // round of the next code epoch of an open-loop channel, from the model
    function longint next_epoch(int c);
      csh_chan_model m;
      longint remaining;
      longint steps;
      m = model.cand[c][0];
      remaining = ((longint'(m.active.code.len_m1) + 1 - m.chip) <<< 32) - longint'(m.code_frac);
      steps = (remaining + longint'(m.code_freq) - 1) / longint'(m.code_freq);
      return model.next_round + steps;
    endfunction

    // commit whose write handshake falls offset cycles from the channel's pass in round r
    task automatic commit_at(int c, chan_cfg_t cfg, longint r, int offset);
      longint target;
      logic [1:0] resp;
      write_shadow(c, cfg);
      target = cycle_of_round(r) + longint'(c % 14) + longint'(offset);
      if (cycle >= target - 2) begin
        fail($sformatf("commit of channel %0d for round %0d set up too late", c, r));
        return;
      end
      while (cycle < target - 1) @(posedge host.vif.clk);
      host.write(csh_regs::commit(), 32'(c), resp, 4'hF, 1'b1);
      check(resp == RESP_OKAY, $sformatf("commit of channel %0d answered %0d", c, resp));
      model.commit(c, CmdCommit, cfg, host.last_hs_cycle - round0_cycle,
                   host.last_resp_cycle - round0_cycle);
      $display("commit of channel %0d: handshake %0d cycles from its pass in round %0d", c,
               host.last_hs_cycle - (cycle_of_round(r) + longint'(c % 14)), r);
    endtask

    // host slew through the channel manager, applied two rounds after the request;
    // the write is placed early in a round so that the request round is known
    task automatic host_slew(int c, bit carrier, int value);
      longint hs_round;
      logic [1:0] resp;
      update_t u;
      while (((cycle - round0_cycle) % 14) != 1) @(posedge host.vif.clk);
      host.write(csh_regs::slew(c, carrier), 32'(value), resp, 4'hF, 1'b1);
      check(resp == RESP_OKAY, $sformatf("slew of channel %0d answered %0d", c, resp));
      check(((host.last_hs_cycle - round0_cycle) % 14) <= 4, "slew write accepted late in its round");
      hs_round = (host.last_hs_cycle - round0_cycle) / 14;
      u = '0;
      u.chan = CHAN_W'(c);
      u.host = 1'b1;
      u.apply_index = INDEX_W'(hs_round + 2);
      if (carrier) begin
        u.carr_slew_vld = 1'b1;
        u.carr_slew = 32'(value);
      end else begin
        u.code_slew_vld = 1'b1;
        u.code_slew = 32'(value);
      end
      model.host_update(c, u);
      $display("round %0d: %s slew %0d on channel %0d", hs_round, carrier ? "carrier" : "code",
               value, c);
    endtask

    // stops the ring reader and lets a read in progress finish
    task automatic quiet_bus();
      poll_rings = 1'b0;
      wait_cycles(4000);
    endtask

    // settles the model and rings, then checks that nothing expected is missing
    task automatic drain(int rounds = 2000);
      run_rounds(rounds);
      poll();
      service();
      board.final_check(model.next_round);
    endtask

    // the model applies every record at its apply pass, so a closed-loop run
    // must show no late record in either counter
    task automatic check_no_late();
      logic [31:0] late_count;
      logic [31:0] late_update;
      host.read_ok(csh_regs::loop_late_count(), late_count);
      host.read_ok(csh_regs::late_update(), late_update);
      $display("late updates: loop engine LATE_COUNT %0d, channel manager LATE_UPDATE %0d",
               late_count, late_update);
      check(late_count == 0, $sformatf("loop engine counted %0d late updates", late_count));
      check(late_update == 0, $sformatf("lanes counted %0d late updates", late_update));
    endtask

    function void summary();
      int lines;
      foreach (board.per_chan_prompts[c]) begin
        if (board.per_chan_prompts[c] > 0) begin
          $display("channel %0d: %0d prompt records compared", c, board.per_chan_prompts[c]);
        end
      end
      // the last records of the run, for the log
      lines = 0;
      for (int k = board.seen_prompts.size() - 1; k >= 0 && lines < 8; k--, lines++) begin
        $display("last prompt %s", prompt_str(board.seen_prompts[k]));
      end
      lines = 0;
      for (int k = board.seen_entries.size() - 1; k >= 0 && lines < 8; k--) begin
        if (board.seen_entries[k].state != ChIdle) begin
          $display("last entry %s", entry_str(board.seen_entries[k]));
          lines++;
        end
      end
    endfunction

    function void report(int minimum_prompts, int minimum_meas);
      int flag_count[5];
      foreach (board.seen_prompts[k]) begin
        for (int f = 0; f < 5; f++) if (board.seen_prompts[k].flags[f]) flag_count[f]++;
      end
      $display("prompt flags seen: truncated %0d, invalid %0d, first %0d, slew %0d, reseed %0d",
               flag_count[0], flag_count[1], flag_count[2], flag_count[3], flag_count[4]);
      $display("compared: %0d prompt records, %0d measurement entries in %0d records",
               board.prompt_compared, board.meas_compared, board.header_compared);
      $display("rings: %0d measurement records, %0d prompt records, %0d bursts, %0d beats",
               meas_records, prompt_records, memory.bursts, memory.beats);
      check(board.prompt_compared >= minimum_prompts,
            $sformatf("only %0d prompt records compared", board.prompt_compared));
      check(board.meas_compared >= minimum_meas,
            $sformatf("only %0d measurement entries compared", board.meas_compared));
    endfunction

    localparam int RING_BASE_LO = 'h00;
    localparam int RING_BASE_HI = 'h04;
    localparam int RING_SIZE = 'h08;
    localparam int RING_WR = 'h0C;
    localparam int RING_RD = 'h10;
    localparam int RING_CTRL = 'h14;
    localparam int RING_STATUS = 'h18;
    localparam int RING_DROPS = 'h1C;

    task automatic setup_ring(int r, csh_ring ring);
      host.write_ok(csh_regs::ring(r, RING_CTRL), 32'd0);
      host.write_ok(csh_regs::ring(r, RING_BASE_LO), ring.base[31:0]);
      host.write_ok(csh_regs::ring(r, RING_BASE_HI), {24'd0, ring.base[39:32]});
      host.write_ok(csh_regs::ring(r, RING_SIZE), 32'(ring.size_bytes));
      host.write_ok(csh_regs::ring(r, RING_CTRL), 32'd1);
      ring.rd = 0;
    endtask

    function logic [63:0] ring_word(csh_ring ring, longint offset, int k);
      return memory.read64(ring.base + ((offset + 8 * k) % ring.size_bytes));
    endfunction

    // reads every record between RD and WR and hands it to the scoreboard
    task automatic read_ring(int r, csh_ring ring);
      logic [31:0] wr;
      int words;
      host.read_ok(csh_regs::ring(r, RING_WR), wr);
      if (longint'(wr) >= ring.size_bytes) begin
        fail($sformatf("%s ring WR %0d outside size %0d", ring.name, wr, ring.size_bytes));
        return;
      end
      words = ring.record_bytes / 8;
      while (ring.rd != longint'(wr)) begin
        logic [63:0] w[];
        w = new[words];
        for (int k = 0; k < words; k++) w[k] = ring_word(ring, ring.rd, k);
        if (r == 0) take_meas(w);
        else take_prompt(w);
        ring.rd = (ring.rd + ring.record_bytes) % ring.size_bytes;
        ring.records++;
      end
      host.write_ok(csh_regs::ring(r, RING_RD), 32'(ring.rd));
    endtask

    function void take_prompt(logic [63:0] w[]);
      prompt_rec_t p;
      p = {w[3], w[2], w[1], w[0]};
      if (p.rtype != RecPrompt) fail($sformatf("prompt ring record type %h", p.rtype));
      prompt_records++;
      board.add_prompt(p);
    endfunction

    function void take_meas(logic [63:0] w[]);
      meas_header_t h;
      meas_entry_t e[];
      h = {w[1], w[0]};
      e = new[num_chan];
      foreach (e[c]) begin
        e[c] = {w[2+5*c+4], w[2+5*c+3], w[2+5*c+2], w[2+5*c+1], w[2+5*c]};
      end
      meas_records++;
      board.add_meas(h, e);
    endfunction

    bit ring_read_on[2] = '{1'b1, 1'b1};

    virtual task automatic poll();
      if (ring_read_on[0]) read_ring(0, meas_ring);
      if (ring_read_on[1]) read_ring(1, prompt_ring);
    endtask

    task automatic ring_reg(int r, int offset, output logic [31:0] value);
      host.read_ok(csh_regs::ring(r, offset), value);
    endtask

    task automatic write_shadow(int c, chan_cfg_t cfg);
      for (int w = 0; w < 19; w++) host.write_ok(csh_regs::shadow(c, w), cfg_word(cfg, w));
    endtask
  endclass
endpackage
