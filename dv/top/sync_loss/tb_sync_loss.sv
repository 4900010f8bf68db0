module tb_sync_loss;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam int RunMs = 40;
  localparam int Periods = 2;
  localparam int ChLoss = 0;
  localparam int ChCommit = 15;
  localparam int ShortSet = 0;
  localparam int LongSet = 1;
  localparam int PeriodSamples = 40920;
  localparam real Pi = 3.14159265358979323846;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;

  // Costas PLL and carrier-aided DLL, set 0 for 1 ms dumps and set 1 for 2 ms dumps.
  // Sets 2 and 3 differ from both, so a dump that took a wrong set shows in the records.
  function automatic csh_loop_cfg loop_settings();
    csh_loop_cfg cfg;
    cfg = new();
    cfg.aid = 5497;
    cfg.nom = 32'd214748365;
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
    // K2 grows with the dump length and K3 with its square
    cfg.coef_s[LongSet] = '{0, 3, 6, 4, 8, 0, 0};
    return cfg;
  endfunction

  function automatic csh_sync_cfg secondary_search(int sat_id);
    csh_sync_cfg cfg;
    cfg = new();
    cfg.mode = 1;
    cfg.data = 1'b0;
    cfg.confirm = 2;
    cfg.len_m1 = env.sat_mods[sat_id].sec_len - 1;
    cfg.loss = 2;
    cfg.code = env.sat_mods[sat_id].sec_code;
    return cfg;
  endfunction

  function automatic int long_dumps_seen(int c);
    csh_loop_state st;
    int count;
    st = env.model.cand[c][0].loop_state;
    count = 0;
    foreach (st.set_used[k]) if (st.set_used[k] == LongSet) count++;
    return count;
  endfunction

  function automatic bit is_long(prompt_rec_t p);
    return p.samples > PeriodSamples * 3 / 2;
  endfunction

  // polarity that SYNC_STATUS must show, from the signal seen through the replica's carrier
  // at the last tracking entry of the channel before round r
  function automatic bit expected_polarity(int c, int sat_id, longint r);
    bit polarity;
    int found;
    found = 0;
    polarity = 1'b0;
    foreach (env.board.seen_entries[k]) begin
      meas_entry_t e;
      real offset;
      e = env.board.seen_entries[k];
      if (int'(e.chan) != c || e.state != ChTracking || env.board.seen_entry_index[k] >= r) continue;
      offset = env.carrier_offset(sat_id, env.board.seen_entry_index[k], e);
      check($cos(2.0 * Pi * offset) > 0.3 || $cos(2.0 * Pi * offset) < -0.3,
            $sformatf("channel %0d: carrier offset %.3f at %0d leaves the sign open", c, offset,
                      env.board.seen_entry_index[k]));
      polarity = env.sat_mods[sat_id].sec_invert ^ ($cos(2.0 * Pi * offset) < 0.0);
      found++;
    end
    check(found > 0, $sformatf("channel %0d: no tracking entry before round %0d", c, r));
    return polarity;
  endfunction

  // every dump on the set its length calls for, the long set given up after the event
  // at round event_round and taken again once the channel is back in sync
  task automatic check_sets(int c, longint event_round, bit expect_truncated);
    csh_loop_state st;
    int long_before;
    int truncated_after;
    int short_after;
    int long_after_short;
    st = env.model.cand[c][0].loop_state;
    long_before = 0;
    truncated_after = 0;
    short_after = 0;
    long_after_short = 0;
    foreach (env.board.seen_prompts[k]) begin
      prompt_rec_t p;
      int found;
      int expected;
      bit after;
      p = env.board.seen_prompts[k];
      if (int'(p.chan) != c) continue;
      after = longint'(p.index) > event_round;
      if (p.flags.truncated) begin
        if (after) truncated_after++;
        continue;
      end
      if (p.flags.invalid) continue;
      found = -1;
      foreach (st.set_index[j]) if (st.set_index[j] == longint'(p.index)) found = j;
      expected = (is_long(p) && !p.flags.first) ? LongSet : ShortSet;
      check(found >= 0, $sformatf("channel %0d: the dump at %0d never reached the model's loop", c, p.index));
      if (found < 0) continue;
      check(st.set_used[found] == expected,
            $sformatf("channel %0d: the dump at %0d of %0d samples took set %0d", c, p.index, p.samples,
                      st.set_used[found]));
      if (!after && expected == LongSet) long_before++;
      if (after && expected == ShortSet) short_after++;
      if (after && expected == LongSet && short_after > 0) long_after_short++;
    end
    $display("channel %0d: %0d long dumps before round %0d, then %0d truncated, %0d one-period and %0d long",
             c, long_before, event_round, truncated_after, short_after, long_after_short);
    check(long_before >= 3, $sformatf("channel %0d: only %0d long dumps before round %0d", c, long_before,
                                      event_round));
    check(short_after >= 1, $sformatf("channel %0d: no one-period dump after round %0d", c, event_round));
    check(long_after_short >= 1, $sformatf("channel %0d: no long dump after the return to sync", c));
    if (expect_truncated) begin
      check(truncated_after >= 1, $sformatf("channel %0d: no truncated dump after round %0d", c, event_round));
    end
  endtask

  // Carrier offset steps between epochs from 10 ms on. A commanded half-cycle slew must show
  // as often as it was sent, and no other step may reach a fifth of a cycle. A Costas slip
  // takes tens of epochs, so the other steps summed must stay inside a span of 0.35 cycle.
  task automatic check_slips(int c, int sat_id, int half_steps);
    real last;
    real drift;
    real low;
    real high;
    int steps;
    int halves;
    int others;
    last = -1.0;
    steps = 0;
    halves = 0;
    others = 0;
    drift = 0.0;
    low = 0.0;
    high = 0.0;
    foreach (env.board.seen_entries[k]) begin
      meas_entry_t e;
      real offset;
      real step;
      e = env.board.seen_entries[k];
      if (int'(e.chan) != c || e.state != ChTracking) continue;
      if (env.board.seen_entry_index[k] < env.start_index[0] + 10 * PeriodSamples) continue;
      offset = env.carrier_offset(sat_id, env.board.seen_entry_index[k], e);
      if (last >= 0.0) begin
        step = offset - last;
        step = step - $floor(step + 0.5);
        if (step > 0.3 || step < -0.3) begin
          halves++;
        end else begin
          if (step >= 0.2 || step <= -0.2) others++;
          drift += step;
          if (drift < low) low = drift;
          if (drift > high) high = drift;
        end
        steps++;
      end
      last = offset;
    end
    $display("channel %0d: %0d half-cycle steps and %0d other steps over 0.2 cycle in %0d epochs, span %.3f cycles",
             c, halves, others, steps, high - low);
    check(steps > 100, $sformatf("channel %0d: only %0d epochs to look for slips", c, steps));
    check(high - low < 0.35, $sformatf("channel %0d: the carrier slipped (span of %.3f cycles)", c, high - low));
    check(halves == half_steps && others == 0,
          $sformatf("channel %0d: %0d half-cycle and %0d other carrier steps, expected %0d and 0", c, halves,
                    others, half_steps));
  endtask

  initial begin
    logic [31:0] gained;
    logic [31:0] lost;
    longint event_round;
    longint give_up;
    bit synced;
    bit polarity_before;
    bit polarity_after;
    bit expected_before;
    bit expected_after;
    bit commit_synced;
    bit commit_polarity;
    int sat_loss;
    int sat_commit;
    int last_gen;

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

    foreach (env.plan[p]) begin
      chan_cfg_t cfg;
      longint start_round;
      int c;
      c = env.plan[p].chan;
      env.set_loop(c, loop_settings());
      env.set_sync(c, secondary_search(env.plan[p].sat));
      env.set_intcfg(c, Periods, 0, 1'b1);
      start_round = env.start_index[0] + longint'(env.plan[p].start_us) * 4092 / 100;
      cfg = env.sat_config(env.plan[p].sat, start_round, env.plan[p].tap_off);
      cfg.loop_reset = 1'b1;
      env.commit(c, env.with_secondary(cfg, env.plan[p].sat));
    end
    sat_loss = env.plan_sat(ChLoss);
    sat_commit = env.plan_sat(ChCommit);

    // both channels run long integrations on the long set
    give_up = env.start_index[0] + 40 * PeriodSamples;
    while ((long_dumps_seen(ChLoss) < 3 || long_dumps_seen(ChCommit) < 3) && round_now() < give_up) begin
      env.run_rounds(2046);
    end
    check(round_now() < give_up, "the channels never reached three long dumps");
    env.sync_status(ChLoss, synced, polarity_before);
    check(synced, "the slewed channel is not synced before its slew");
    event_round = round_now();

    // half a cycle inverts every later dump against the sync polarity, so the sync is lost,
    // while the Costas loop holds; a spacing-only commit restarts the other channel
    env.host_slew(ChLoss, 1'b1, 32'sh8000_0000);
    begin
      chan_cfg_t cfg;
      int taps[TAPS];
      taps = '{96, 48, 0, -48, -96};
      cfg = env.with_secondary(env.sat_config(sat_commit, env.start_index[0], taps), sat_commit);
      cfg.load_freq = 1'b0;
      cfg.loop_reset = 1'b0;
      env.commit(ChCommit, cfg);
    end
    $display("round %0d: half-cycle slew on channel %0d, spacing commit on channel %0d", event_round, ChLoss,
             ChCommit);

    env.run_rounds(env.start_index[0] + longint'(RunMs) * PeriodSamples - round_now());
    env.drain();

    // loss and recovery
    check_sets(ChLoss, event_round, 1'b1);
    check_slips(ChLoss, sat_loss, 1);
    expected_before = expected_polarity(ChLoss, sat_loss, event_round);
    env.sync_status(ChLoss, synced, polarity_after);
    expected_after = expected_polarity(ChLoss, sat_loss, env.model.next_round);
    $display("channel %0d: polarity %0d before the slew and %0d after, expected %0d and %0d", ChLoss,
             polarity_before, polarity_after, expected_before, expected_after);
    check(synced, "the slewed channel did not regain sync");
    check(polarity_before == expected_before && polarity_after == expected_after,
          "the slewed channel reports the wrong polarity");
    check(polarity_after != polarity_before, "the half-cycle slew did not invert the polarity");

    // commit restart
    check_sets(ChCommit, event_round, 1'b0);
    check_slips(ChCommit, sat_commit, 0);
    env.sync_status(ChCommit, commit_synced, commit_polarity);
    check(commit_synced, "the committed channel did not regain sync");
    check(commit_polarity == expected_polarity(ChCommit, sat_commit, env.model.next_round),
          "the committed channel reports the wrong polarity");
    last_gen = -1;
    foreach (env.board.seen_prompts[k]) begin
      if (int'(env.board.seen_prompts[k].chan) == ChCommit) last_gen = int'(env.board.seen_prompts[k].gen);
    end
    check(last_gen == 2, $sformatf("the committed channel ends on generation %0d", last_gen));

    env.host.read_ok(20'h05018, gained);
    env.host.read_ok(20'h0501C, lost);
    $display("SYNC_GAINED %0d, SYNC_LOST %0d, model %0d and %0d", gained, lost, env.model.sync_gained,
             env.model.sync_lost);
    check(gained == 32'd4 && lost == 32'd1, "sync counters differ from two gains per channel and one loss");
    check(gained == 32'(env.model.sync_gained) && lost == 32'(env.model.sync_lost),
          "sync counters differ from the model");
    env.check_no_late();
    env.summary();
    env.report(45, Channels * (RunMs - 1) * 4);
    finish_test();
    $finish;
  end
endmodule
