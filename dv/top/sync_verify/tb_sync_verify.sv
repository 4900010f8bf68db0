module tb_sync_verify;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam longint RunRounds = 171_864;
  localparam int ChBitsLong = 0;
  localparam int ChBitsShort = 15;
  localparam int ChSecondary = 2;
  localparam int Loss = 3;
  localparam int StartsPerCheck = 8;
  localparam int ShortSet = 0;
  localparam int LongSet = 1;

  localparam real Pi = 3.14159265358979323846;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;

  // A Costas PLL on the bit channels. Set 0 moves the carrier by a few tens of words per
  // one-period dump and set 1 has no gains, so a dump that takes the wrong set changes the
  // carrier phase of the next measurement entries. Sets 2 and 3 differ from both.
  function automatic csh_loop_cfg loop_settings(int sat_id);
    csh_loop_cfg cfg;
    cfg = new();
    cfg.aid = 0;
    cfg.nom = env.sats[sat_id].code_word;
    cfg.enable = 1'b1;
    cfg.carr_mode = 1;
    cfg.code_en = 1'b0;
    cfg.costas = 1'b1;
    cfg.set = ShortSet;
    cfg.long_en = 1'b1;
    cfg.long_set = LongSet;
    cfg.bump_count = 0;
    for (int s = 0; s < 4; s++) begin
      cfg.coef_k[s] = '{2803 - 100 * s, 600, 40, 0, 0, 0, 0};
      cfg.coef_s[s] = '{0, 4, 8, 0, 0, 0, 0};
    end
    cfg.coef_k[LongSet] = '{0, 0, 0, 0, 0, 0, 0};
    cfg.coef_s[LongSet] = '{0, 0, 0, 0, 0, 0, 0};
    return cfg;
  endfunction

  function automatic csh_sync_cfg sync_settings(int sat_id);
    csh_sync_cfg cfg;
    sat_mod_t x;
    x = env.sat_mods[sat_id];
    cfg = new();
    cfg.loss = Loss;
    if (x.sec_len > 0) begin
      cfg.mode = 1;
      cfg.data = 1'b1;
      cfg.confirm = 2;
      cfg.len_m1 = x.sec_len - 1;
      cfg.code = x.sec_code;
    end else begin
      cfg.mode = 2;
      cfg.confirm = 1;
      cfg.len_m1 = x.data_ms - 1;
      cfg.bits = 1;
      cfg.thresh = 1;
      cfg.code = '0;
    end
    return cfg;
  endfunction

  function automatic int cycle_length(int sat_id);
    sat_mod_t x;
    x = env.sat_mods[sat_id];
    return (x.sec_len > 0) ? x.sec_len : x.data_ms;
  endfunction

  // signal code period whose epoch lies nearest to the sample of round r
  function automatic longint signal_period(int sat_id, longint r);
    sat_t s;
    longint length;
    longint phase;
    s = env.sats[sat_id];
    length = (longint'(env.codes[s.code].len_m1) + 1) <<< 32;
    phase = s.phase0 + (r - env.start_index[s.band]) * longint'(s.code_word);
    return (phase + length / 2) / length;
  endfunction

  // first round whose sample lies in signal period p
  function automatic longint epoch_round(int sat_id, longint p);
    sat_t s;
    longint length;
    longint ahead;
    s = env.sats[sat_id];
    length = (longint'(env.codes[s.code].len_m1) + 1) <<< 32;
    ahead = p * length - s.phase0;
    return env.start_index[s.band] + (ahead + longint'(s.code_word) - 1) / longint'(s.code_word);
  endfunction

  // whether a signal period starts a data bit or a secondary code cycle, on the
  // modulation before or after the slip
  function automatic bit cycle_start(int sat_id, longint period, bit slipped);
    sat_mod_t x;
    longint index;
    longint span;
    x = env.sat_mods[sat_id];
    index = period + (slipped ? longint'(x.slip_periods) : 0);
    if (x.sec_len > 0) begin
      span = x.sec_len;
      return ((index + x.sec_start) % span) == 0;
    end
    span = x.data_ms;
    return (((index - x.data_phase) % span) + span) % span == 0;
  endfunction

  // The records of a channel after its first long dump are long dumps and runs of
  // one-period dumps, each run opened by a truncated dump. Before the slip every run must
  // be a verification, one cycle after 8 long dumps on the signal's cycle. The first run
  // that starts after the slip must be longer than a cycle, because the channel lost its
  // sync and searched again, and the long dumps after it must start on the moved cycle.
  // The record that opens a run covers two periods when the period after the long dump
  // is shorter than the 256 samples to the apply index of the length change, else one.
  task automatic check_channel(int c, int sat_id);
    sat_mod_t x;
    prompt_rec_t records[$];
    int span;
    bit seen_long;
    bit run_open;
    bit run_truncated;
    longint run_start;
    int run_periods;
    int run_longs;
    int longs;
    int clean;
    int clean_after;
    int slipped_runs;
    bit loss_found;
    int longs_after;
    int misaligned;
    int unexpected;
    int opened_early;
    int opened_late;
    bit synced;
    bit polarity;
    x = env.sat_mods[sat_id];
    span = cycle_length(sat_id);
    foreach (env.board.seen_prompts[k]) begin
      if (int'(env.board.seen_prompts[k].chan) == c) records.push_back(env.board.seen_prompts[k]);
    end
    seen_long = 1'b0;
    run_open = 1'b0;
    run_truncated = 1'b0;
    run_start = 0;
    run_periods = 0;
    run_longs = 0;
    longs = 0;
    clean = 0;
    clean_after = 0;
    slipped_runs = 0;
    loss_found = 1'b0;
    longs_after = 0;
    misaligned = 0;
    unexpected = 0;
    opened_early = 0;
    opened_late = 0;
    for (int k = 1; k < records.size(); k++) begin
      prompt_rec_t p;
      int n;
      longint first;
      p = records[k];
      n = int'(8'(p.period_count[7:0] - records[k-1].period_count[7:0]));
      first = signal_period(sat_id, dump_first_sample(p));

      // long dump, closing any run before it
      if (n > 1 && !p.flags.truncated) begin
        if (run_open) begin
          bit slipped;
          bit verification;
          slipped = run_start >= longint'(x.slip_period);
          verification = run_truncated && run_periods == span && run_longs == StartsPerCheck &&
                         cycle_start(sat_id, run_start, loss_found);
          $display("channel %0d: run of %0d periods from signal period %0d after %0d long dumps%s", c,
                   run_periods, run_start, run_longs, verification ? ", a verification" : "");
          if (slipped) slipped_runs++;
          if (verification && !loss_found && !slipped) begin
            clean++;
          end else if (verification && loss_found) begin
            clean_after++;
          end else if (!loss_found && slipped && slipped_runs == 1 && run_periods > span &&
                       run_truncated && run_longs == StartsPerCheck) begin
            loss_found = 1'b1;
          end else begin
            unexpected++;
          end
          run_open = 1'b0;
        end
        if (n != span) unexpected++;
        if (!cycle_start(sat_id, first, loss_found)) misaligned++;
        seen_long = 1'b1;
        longs++;
        if (loss_found) longs_after++;
        continue;
      end
      if (!seen_long) continue;

      // one-period or truncated dump
      if (!run_open) begin
        longint next_epoch;
        int expected;
        next_epoch = epoch_round(sat_id, first + 1);
        expected = (next_epoch - dump_first_sample(p) < 256) ? 2 : 1;
        if (p.flags.truncated && n == expected) begin
          if (n == 2) opened_late++;
          else opened_early++;
        end else begin
          $display("channel %0d: run opened at %0d by a dump of %0d periods (truncated %0d), expected %0d", c,
                   dump_first_sample(p), n, p.flags.truncated, expected);
          unexpected++;
        end
        run_open = 1'b1;
        run_truncated = p.flags.truncated;
        run_start = first;
        run_periods = 0;
        run_longs = longs;
        longs = 0;
      end
      run_periods += n;
    end

    env.sync_status(c, synced, polarity);
    $display("channel %0d: %0d verifications before the slip, loss found %0d, then %0d long dumps and %0d verifications, %0d misaligned, %0d unexpected, synced %0d",
             c, clean, loss_found, longs_after, clean_after, misaligned, unexpected, synced);
    $display("channel %0d: runs opened by a truncated dump of one period %0d times and of two periods %0d times", c,
             opened_early, opened_late);
    check(clean >= 1, $sformatf("channel %0d: no verification before the slip", c));
    check(loss_found, $sformatf("channel %0d: the first verification after the slip kept the sync", c));
    check(longs_after >= 2, $sformatf("channel %0d: only %0d long dumps after the new sync", c, longs_after));
    check(misaligned == 0, $sformatf("channel %0d: %0d long dumps off the signal's cycle", c, misaligned));
    check(unexpected == 0, $sformatf("channel %0d: %0d runs or dumps of unexpected length", c, unexpected));
    check(synced, $sformatf("channel %0d is not synced at the end", c));
    if (c == ChBitsShort) check(opened_late >= 1, "no run opened by a truncated dump of two periods");
  endtask

  // The block's updates are compared through the carrier phase of every entry, so here the
  // model's own choice of set is held against the lengths of the dumps the block wrote.
  task automatic check_sets(int c);
    csh_loop_state st;
    prompt_rec_t previous;
    bit have_previous;
    int long_seen;
    int short_seen;
    int wrong;
    st = env.model.cand[c][0].loop_state;
    long_seen = 0;
    short_seen = 0;
    wrong = 0;
    have_previous = 1'b0;
    foreach (env.board.seen_prompts[k]) begin
      prompt_rec_t p;
      int found;
      int expected;
      int n;
      p = env.board.seen_prompts[k];
      if (int'(p.chan) != c) continue;
      n = have_previous ? int'(8'(p.period_count[7:0] - previous.period_count[7:0])) : 1;
      previous = p;
      have_previous = 1'b1;
      if (p.flags.truncated || p.flags.invalid) continue;
      found = -1;
      foreach (st.set_index[j]) if (st.set_index[j] == longint'(p.index)) found = j;
      expected = (n > 1 && !p.flags.first) ? LongSet : ShortSet;
      check(found >= 0, $sformatf("channel %0d: the dump at %0d never reached the model's loop", c, p.index));
      if (found < 0) continue;
      if (st.set_used[found] != expected) wrong++;
      if (expected == LongSet) long_seen++;
      else short_seen++;
    end
    $display("channel %0d: %0d one-period dumps and %0d long dumps through the loop, %0d on the wrong set", c,
             short_seen, long_seen, wrong);
    check(wrong == 0, $sformatf("channel %0d: %0d dumps took the wrong coefficient set", c, wrong));
    check(long_seen >= 20 && short_seen >= 60, $sformatf("channel %0d: too few dumps through the loop", c));
  endtask

  // the carrier offset must leave the sign to the prompt's I sum
  task automatic check_carrier(int c, int sat_id);
    int found;
    found = 0;
    foreach (env.board.seen_entries[k]) begin
      meas_entry_t e;
      real offset;
      e = env.board.seen_entries[k];
      if (int'(e.chan) != c || e.state != ChTracking || found > 0) continue;
      offset = env.carrier_offset(sat_id, env.board.seen_entry_index[k], e);
      check($cos(2.0 * Pi * offset) > 0.5 || $cos(2.0 * Pi * offset) < -0.5,
            $sformatf("channel %0d: carrier offset of %.3f cycle", c, offset));
      found++;
    end
    check(found == 1, $sformatf("channel %0d: no tracking entry", c));
  endtask

  initial begin
    logic [31:0] gained;
    logic [31:0] lost;
    int accepted;

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd14 * (RunRounds + 40_000);

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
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
    env.tie_band(0, 0);
    env.tie_band(1, 0);
    env.set_epochs(env.start_index[0] + 6000, 10230);

    // memory codes of 120 and 127 chips give code periods of 255 to 301 samples, so a
    // cycle of 20 periods takes about 6,000 rounds
    foreach (env.plan[p]) begin
      sat_t s;
      s = env.sats[env.plan[p].sat];
      env.load_code_ram(env.plan[p].chan, env.code_chips[s.code], RESP_OKAY, accepted);
    end

    // open loops on the exact signal words, except for the carrier of the bit channels
    env.set_loop(ChBitsLong, loop_settings(env.plan_sat(ChBitsLong)));
    env.set_loop(ChBitsShort, loop_settings(env.plan_sat(ChBitsShort)));
    foreach (env.plan[p]) begin
      chan_cfg_t cfg;
      longint start_round;
      int c;
      int sat_id;
      c = env.plan[p].chan;
      sat_id = env.plan[p].sat;
      env.set_sync(c, sync_settings(sat_id));
      env.set_intcfg(c, cycle_length(sat_id), 0, 1'b1);
      start_round = env.start_index[0] + longint'(env.plan[p].start_us) * 4092 / 100;
      cfg = env.sat_config(sat_id, start_round, env.plan[p].tap_off);
      if (env.sat_mods[sat_id].sec_len > 0) cfg = env.with_secondary(cfg, sat_id);
      cfg.loop_reset = (c == ChBitsLong || c == ChBitsShort);
      env.commit(c, cfg);
    end

    env.run_rounds(env.start_index[0] + RunRounds - round_now());
    env.drain();

    foreach (env.plan[p]) begin
      check_channel(env.plan[p].chan, env.plan[p].sat);
      check_carrier(env.plan[p].chan, env.plan[p].sat);
    end
    check_sets(ChBitsLong);
    check_sets(ChBitsShort);
    env.host.read_ok(20'h05018, gained);
    env.host.read_ok(20'h0501C, lost);
    $display("SYNC_GAINED %0d, SYNC_LOST %0d, model %0d and %0d", gained, lost, env.model.sync_gained,
             env.model.sync_lost);
    check(gained == 32'(2 * env.plan.size()) && lost == 32'(env.plan.size()),
          "sync counters differ from two gains and one loss per channel");
    check(gained == 32'(env.model.sync_gained) && lost == 32'(env.model.sync_lost),
          "sync counters differ from the model");
    env.check_no_late();
    env.summary();
    env.report(300, Channels * 12);
    finish_test();
    $finish;
  end
endmodule
