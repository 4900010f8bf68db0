module tb_sync_bits;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam int RunMs = 66;
  localparam int Periods = 20;
  localparam int ChLoop = 0;
  localparam int ShortSet = 0;
  localparam int LongSet = 1;
  localparam longint HalfChip = 64'd1 << 31;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;

  // Costas PLL and carrier-aided DLL. The engine takes set 0 for 1 ms dumps and set 1
  // for 20 ms dumps on its own. Sets 2 and 3 differ from set 0, so a dump that took a
  // wrong set shows in the records.
  function automatic csh_loop_cfg loop_settings();
    csh_loop_cfg cfg;
    cfg = new();
    cfg.aid = 2724;
    cfg.nom = 32'd107374182;
    cfg.enable = 1'b1;
    cfg.carr_mode = 1;
    cfg.code_en = 1'b1;
    cfg.costas = 1'b1;
    cfg.set = ShortSet;
    cfg.long_en = 1'b1;
    cfg.long_set = LongSet;
    cfg.bump_count = 0;
    for (int s = 0; s < 4; s++) begin
      cfg.coef_k[s] = '{2803 - 100 * s, 600, 40, 300, 20, 840, 0};
      cfg.coef_s[s] = '{0, 4, 8, 4, 8, 0, 0};
    end
    // about 10 Hz at 20 ms: K2 and K3 grow with the dump length, K1 does not
    cfg.coef_k[LongSet] = '{1003, 379, 28, 0, 0, 840, 0};
    cfg.coef_s[LongSet] = '{0, 0, 0, 0, 0, 0, 0};
    return cfg;
  endfunction

  function automatic csh_sync_cfg bit_search();
    csh_sync_cfg cfg;
    cfg = new();
    cfg.mode = 2;
    cfg.data = 1'b0;
    cfg.confirm = 1;
    cfg.len_m1 = Periods - 1;
    cfg.loss = 3;
    cfg.bits = 1;
    cfg.thresh = 1;
    cfg.code = '0;
    return cfg;
  endfunction

  // code epoch of the signal nearest to the sample of round r, and its distance in 2^-32 chip
  function automatic void nearest_epoch(int sat_id, longint r, output longint period,
                                        output longint distance);
    sat_t s;
    longint length;
    longint phase;
    longint into_period;
    s = env.sats[sat_id];
    length = (longint'(env.codes[s.code].len_m1) + 1) <<< 32;
    phase = s.phase0 + (r - env.start_index[s.band]) * longint'(s.code_word);
    period = phase / length;
    into_period = phase % length;
    if (into_period >= length / 2) begin
      period++;
      distance = length - into_period;
    end else begin
      distance = into_period;
    end
  endfunction

  // Long integrations start within half a chip of a signal epoch that begins a data bit.
  // The closed loop leaves the replica a few hundredths of a chip to either side of the
  // signal, so the first sample of a dump can still belong to the signal's previous period.
  task automatic check_channel(int c, int sat_id, bit closed);
    sat_mod_t x;
    int long_dumps;
    int aligned;
    real last;
    real worst;
    real drift;
    real low;
    real high;
    int steps;
    bit synced;
    bit polarity;
    x = env.sat_mods[sat_id];
    long_dumps = 0;
    aligned = 0;
    foreach (env.board.seen_prompts[k]) begin
      prompt_rec_t p;
      longint period;
      longint distance;
      p = env.board.seen_prompts[k];
      if (int'(p.chan) != c || p.flags[0] || p.samples < 600000) continue;
      nearest_epoch(sat_id, dump_first_sample(p), period, distance);
      long_dumps++;
      if ((period - x.data_phase) % x.data_ms == 0 && distance < HalfChip) aligned++;
      $display("channel %0d: %0d samples from %0d, signal period %0d, %.4f chip from its epoch", c,
               p.samples, dump_first_sample(p), period, real'(distance) / 4294967296.0);
    end
    $display("channel %0d: %0d integrations of 20 ms, %0d on a bit edge", c, long_dumps, aligned);
    check(long_dumps >= 2, $sformatf("channel %0d: only %0d integrations of 20 ms", c, long_dumps));
    check(aligned == long_dumps, $sformatf("channel %0d: an integration of 20 ms is off the bits", c));
    env.sync_status(c, synced, polarity);
    check(synced, $sformatf("channel %0d is not bit synced", c));
    if (!closed) return;

    // The carrier offset to the signal moves by less than a fifth of a cycle per epoch once
    // the loop has pulled in. A Costas slip takes tens of epochs, so the offset summed over
    // the steps must also stay inside a span of 0.35 cycle, against the 0.5 of a slip.
    worst = 0.0;
    drift = 0.0;
    low = 0.0;
    high = 0.0;
    steps = 0;
    last = -1.0;
    foreach (env.board.seen_entries[k]) begin
      meas_entry_t e;
      real offset;
      real step;
      e = env.board.seen_entries[k];
      if (int'(e.chan) != c || e.state != ChTracking) continue;
      if (env.board.seen_entry_index[k] < env.start_index[0] + 10 * 40920) continue;
      offset = env.carrier_offset(sat_id, env.board.seen_entry_index[k], e);
      if (last >= 0.0) begin
        step = offset - last;
        step = step - $floor(step + 0.5);
        drift += step;
        if (drift < low) low = drift;
        if (drift > high) high = drift;
        if (step < 0.0) step = -step;
        if (step > worst) worst = step;
        steps++;
      end
      last = offset;
    end
    $display("channel %0d: largest carrier offset step %.3f cycles, span %.3f cycles over %0d epochs", c, worst,
             high - low, steps);
    check(steps > 100, $sformatf("channel %0d: only %0d epochs to look for slips", c, steps));
    check(worst < 0.2, $sformatf("channel %0d: the carrier slipped (step of %.3f cycles)", c, worst));
    check(high - low < 0.35, $sformatf("channel %0d: the carrier slipped (span of %.3f cycles)", c, high - low));
  endtask

  // The block's updates are compared through the frequency words of every entry, so
  // here the model's own choice of set is held against the dump lengths the block wrote.
  task automatic check_sets(int c);
    csh_loop_state st;
    int long_seen;
    int short_seen;
    int first_long_set;
    st = env.model.cand[c][0].loop_state;
    long_seen = 0;
    short_seen = 0;
    first_long_set = -1;
    foreach (env.board.seen_prompts[k]) begin
      prompt_rec_t p;
      int found;
      int expected;
      p = env.board.seen_prompts[k];
      if (int'(p.chan) != c || p.flags.truncated || p.flags.invalid) continue;
      found = -1;
      foreach (st.set_index[j]) if (st.set_index[j] == longint'(p.index)) found = j;
      expected = (p.samples > 61380 && !p.flags.first) ? LongSet : ShortSet;
      check(found >= 0, $sformatf("channel %0d: the dump at %0d never reached the model's loop", c, p.index));
      if (found < 0) continue;
      check(st.set_used[found] == expected,
            $sformatf("channel %0d: the dump at %0d of %0d samples took set %0d", c, p.index, p.samples,
                      st.set_used[found]));
      if (expected == LongSet) begin
        if (long_seen == 0) first_long_set = st.set_used[found];
        long_seen++;
      end else begin
        short_seen++;
      end
    end
    $display("channel %0d: %0d one-period dumps on set %0d, %0d long dumps on set %0d, the first on set %0d", c,
             short_seen, ShortSet, long_seen, LongSet, first_long_set);
    check(long_seen >= 2 && first_long_set == LongSet,
          $sformatf("channel %0d: the long dumps did not switch to LONG_SET", c));
    check(short_seen >= 20, $sformatf("channel %0d: only %0d one-period dumps before the switch", c, short_seen));
  endtask

  initial begin
    logic [31:0] gained;
    logic [31:0] lost;

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * (RunMs + 5);

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.set_requant(0, 12, 26, 40);
    env.start_band(0);
    env.start_band(1);
    env.start_background();
    env.set_lock(2, 3);
    env.set_prompts(1'b1);
    env.setup_ring(0, env.meas_ring);
    env.setup_ring(1, env.prompt_ring);
    env.host.write_ok(csh_regs::irq_enable(), 32'h3FFF);
    env.tie_band(0, 0);
    env.tie_band(1, 0);
    env.set_epochs(env.start_index[0] + 6000, 10230);

    // both coefficient sets are in place before the start, and nothing is written
    // to the loop engine afterwards
    env.set_loop(ChLoop, loop_settings());
    foreach (env.plan[p]) begin
      chan_cfg_t cfg;
      longint start_round;
      int c;
      c = env.plan[p].chan;
      env.set_sync(c, bit_search());
      env.set_intcfg(c, Periods, 0, 1'b1);
      start_round = env.start_index[0] + longint'(env.plan[p].start_us) * 4092 / 100;
      cfg = env.sat_config(env.plan[p].sat, start_round, env.plan[p].tap_off);
      cfg.loop_reset = 1'b1;
      env.commit(c, cfg);
    end

    env.run_rounds(env.start_index[0] + longint'(RunMs) * 40920 - round_now());
    env.drain();

    foreach (env.plan[p]) check_channel(env.plan[p].chan, env.plan[p].sat, env.plan[p].chan == ChLoop);
    check_sets(ChLoop);
    env.host.read_ok(20'h05018, gained);
    env.host.read_ok(20'h0501C, lost);
    $display("SYNC_GAINED %0d, SYNC_LOST %0d, model %0d and %0d", gained, lost, env.model.sync_gained,
             env.model.sync_lost);
    check(gained == 32'(env.plan.size()) && lost == 0, "sync counters differ from one gain per channel");
    check(gained == 32'(env.model.sync_gained) && lost == 32'(env.model.sync_lost),
          "sync counters differ from the model");
    env.check_no_late();
    env.summary();
    // each channel dumps every period for about 22 ms and then twice in 20 ms
    env.report(45, Channels * (RunMs - 1) * 4);
    finish_test();
    $finish;
  end
endmodule
