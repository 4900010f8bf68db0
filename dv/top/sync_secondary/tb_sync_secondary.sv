module tb_sync_secondary;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  // Channel 17 finds its 20-bit secondary code, waits for the start of a code cycle and
  // ends its third 4 ms integration, the last that any check needs, at round 1,563,533
  // (38.2 ms). Its timing follows from the signal, not from the noise.
  localparam int RunMs = 40;
  localparam int PeriodSamples = 40920;
  localparam int LossPeriods = 2;
  localparam int ChLoss = 1;
  localparam int ChCommit = 16;
  localparam int ShortSet = 0;
  localparam int LongSet = 1;

  localparam real Pi = 3.14159265358979323846;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;

  // Four cases share the run, each on its own pair of channels: a 2,046-chip code on
  // band A, 10,230-chip codes with a 10-bit and a 20-bit secondary code on band B, the
  // segment switch on the epoch wrap at the highest code rate on band B, and the loss of
  // sync by a half-cycle slew beside a commit's restart in closed loop on band A.
  localparam int Parts = 4;
  localparam string PartName[Parts] = '{"sync_secondary", "sync_e6", "sync_seg_wrap", "sync_loss"};
  localparam int LossPart = 3;

  int part_checks[Parts];
  int part_failed[Parts];

  function automatic int part_of(int c);
    case (c)
      0, 15: return 0;
      2, 17: return 1;
      3, 18: return 2;
      1, 16: return 3;
      default: $fatal(1, "channel %0d belongs to no case", c);
    endcase
    return 0;
  endfunction

  // every check of a channel counts for its case, and its message names the case
  function automatic void part_check(int c, bit ok, string msg);
    int part;
    part = part_of(c);
    part_checks[part]++;
    if (!ok) part_failed[part]++;
    check(ok, {PartName[part], ": ", msg});
  endfunction

  // integration length after sync, a divisor of the secondary code length
  function automatic int periods_of(int c);
    return (env.sat_mods[env.plan_sat(c)].sec_len == 10) ? 5 : 4;
  endfunction

  function automatic csh_sync_cfg secondary_search(int sat_id, int loss);
    csh_sync_cfg cfg;
    cfg = new();
    cfg.mode = 1;
    cfg.data = 1'b0;
    cfg.confirm = 2;
    cfg.len_m1 = env.sat_mods[sat_id].sec_len - 1;
    cfg.loss = loss;
    cfg.code = env.sat_mods[sat_id].sec_code;
    return cfg;
  endfunction

  // what the synced channel must show, from the signal the generator wrote
  task automatic check_channel(int c, int sat_id);
    sat_mod_t x;
    int long_dumps;
    int aligned;
    real long_level;
    real short_level;
    int short_dumps;
    bit synced;
    bit polarity;
    bit expected_polarity;
    real offset;
    int offsets;
    longint third_end;
    x = env.sat_mods[sat_id];
    third_end = -1;
    long_dumps = 0;
    aligned = 0;
    long_level = 0.0;
    short_level = 0.0;
    short_dumps = 0;
    foreach (env.board.seen_prompts[k]) begin
      prompt_rec_t p;
      longint first_period;
      real level;
      p = env.board.seen_prompts[k];
      if (int'(p.chan) != c || p.flags[0] || p.samples == 0) continue;
      level = $sqrt(real'(p.p_i) * real'(p.p_i) + real'(p.p_q) * real'(p.p_q)) / real'(p.samples);
      if (p.samples < 60000 || p.samples < 40920 * periods_of(c) / 2) begin
        short_level += level;
        short_dumps++;
        continue;
      end
      // a long integration starts on a multiple of its length within the received cycle
      first_period = env.sat_period(sat_id, longint'(p.index) - longint'(p.samples));
      long_dumps++;
      if (long_dumps == 3) third_end = longint'(p.index);
      long_level += level;
      if ((first_period + x.sec_start) % x.sec_len % periods_of(c) == 0) aligned++;
    end
    $display("%s: channel %0d: %0d long dumps, %0d aligned, level %.2f against %.2f over %0d short ones, the third ending at round %0d",
             PartName[part_of(c)], c, long_dumps, aligned, (long_dumps > 0) ? long_level / long_dumps : 0.0,
             (short_dumps > 0) ? short_level / short_dumps : 0.0, short_dumps, third_end);
    part_check(c, long_dumps >= 3,
               $sformatf("channel %0d: only %0d integrations of %0d periods", c, long_dumps, periods_of(c)));
    part_check(c, aligned == long_dumps,
               $sformatf("channel %0d: %0d of %0d long integrations off the cycle", c, long_dumps - aligned,
                         long_dumps));
    part_check(c, long_dumps > 0 && short_dumps > 0 && long_level / long_dumps > 0.7 * short_level / short_dumps,
               $sformatf("channel %0d: long integrations lost their coherence", c));

    // the reported polarity is the inversion of the signal seen through the replica's carrier
    env.sync_status(c, synced, polarity);
    offsets = 0;
    expected_polarity = 1'b0;
    foreach (env.board.seen_entries[k]) begin
      meas_entry_t e;
      e = env.board.seen_entries[k];
      if (int'(e.chan) != c || e.state != ChTracking) continue;
      offset = env.carrier_offset(sat_id, env.board.seen_entry_index[k], e);
      expected_polarity = x.sec_invert ^ ($cos(2.0 * Pi * offset) < 0.0);
      part_check(c, $cos(2.0 * Pi * offset) > 0.3 || $cos(2.0 * Pi * offset) < -0.3,
                 $sformatf("channel %0d: carrier offset %.3f leaves the sign open", c, offset));
      offsets++;
      break;
    end
    part_check(c, offsets == 1, $sformatf("channel %0d: no tracking entry to take the carrier offset from", c));
    $display("%s: channel %0d: SYNC_STATUS synced %0d polarity %0d, expected polarity %0d",
             PartName[part_of(c)], c, synced, polarity, expected_polarity);
    part_check(c, synced, $sformatf("channel %0d is not synced", c));
    part_check(c, polarity == expected_polarity, $sformatf("channel %0d reports polarity %0d", c, polarity));
  endtask

  // Costas PLL and carrier-aided DLL, set 0 for 1 ms dumps and set 1 for 2 ms dumps.
  // Sets 2 and 3 differ from both, so a dump that took a wrong set shows in the records.
  function automatic csh_loop_cfg loss_loop_settings();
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
  function automatic bit loss_polarity(int c, int sat_id, longint r);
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
      part_check(c, $cos(2.0 * Pi * offset) > 0.3 || $cos(2.0 * Pi * offset) < -0.3,
                 $sformatf("channel %0d: carrier offset %.3f at %0d leaves the sign open", c, offset,
                           env.board.seen_entry_index[k]));
      polarity = env.sat_mods[sat_id].sec_invert ^ ($cos(2.0 * Pi * offset) < 0.0);
      found++;
    end
    part_check(c, found > 0, $sformatf("channel %0d: no tracking entry before round %0d", c, r));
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
      part_check(c, found >= 0,
                 $sformatf("channel %0d: the dump at %0d never reached the model's loop", c, p.index));
      if (found < 0) continue;
      part_check(c, st.set_used[found] == expected,
                 $sformatf("channel %0d: the dump at %0d of %0d samples took set %0d", c, p.index, p.samples,
                           st.set_used[found]));
      if (!after && expected == LongSet) long_before++;
      if (after && expected == ShortSet) short_after++;
      if (after && expected == LongSet && short_after > 0) long_after_short++;
    end
    $display("sync_loss: channel %0d: %0d long dumps before round %0d, then %0d truncated, %0d one-period and %0d long",
             c, long_before, event_round, truncated_after, short_after, long_after_short);
    part_check(c, long_before >= 3,
               $sformatf("channel %0d: only %0d long dumps before round %0d", c, long_before, event_round));
    part_check(c, short_after >= 1, $sformatf("channel %0d: no one-period dump after round %0d", c, event_round));
    part_check(c, long_after_short >= 1, $sformatf("channel %0d: no long dump after the return to sync", c));
    if (expect_truncated) begin
      part_check(c, truncated_after >= 1,
                 $sformatf("channel %0d: no truncated dump after round %0d", c, event_round));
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
    $display("sync_loss: channel %0d: %0d half-cycle steps and %0d other steps over 0.2 cycle in %0d epochs, span %.3f cycles",
             c, halves, others, steps, high - low);
    part_check(c, steps > 100, $sformatf("channel %0d: only %0d epochs to look for slips", c, steps));
    part_check(c, high - low < 0.35, $sformatf("channel %0d: the carrier slipped (span of %.3f cycles)", c, high - low));
    part_check(c, halves == half_steps && others == 0,
               $sformatf("channel %0d: %0d half-cycle and %0d other carrier steps, expected %0d and 0", c, halves,
                         others, half_steps));
  endtask

  // the loss case: three long dumps on both channels, then a half-cycle slew of one and
  // a spacing-only commit of the other, whose checks run at the end of the test
  longint loss_event;
  bit loss_polarity_before;
  bit loss_started;

  // no channel of the lane of channel c has a code epoch within margin rounds of now
  function automatic bit lane_clear(int c, longint margin);
    foreach (env.plan[p]) begin
      csh_chan_model m;
      longint period;
      longint to_next;
      if (env.plan[p].chan / 14 != c / 14) continue;
      m = env.model.cand[env.plan[p].chan][0];
      period = ((longint'(m.active.code.len_m1) + 1) <<< 32) / longint'(m.code_freq);
      to_next = env.next_epoch(env.plan[p].chan) - round_now();
      if (to_next < margin || period - to_next < margin) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic loss_sequence();
    longint give_up;
    bit synced;
    int sat_commit;
    sat_commit = env.plan_sat(ChCommit);
    give_up = env.start_index[0] + 40 * PeriodSamples;
    while ((long_dumps_seen(ChLoss) < 3 || long_dumps_seen(ChCommit) < 3) && round_now() < give_up) begin
      env.run_rounds(2046);
    end
    part_check(ChLoss, round_now() < give_up, "the channels never reached three long dumps");
    env.sync_status(ChLoss, synced, loss_polarity_before);
    part_check(ChLoss, synced, "the slewed channel is not synced before its slew");

    // The slew is placed in the middle of a code period of its channel and away from the
    // epochs of the other channels of its lane, because the environment's slew task
    // bypasses the update arbiter and must stay clear of every record's grant.
    while (env.next_epoch(ChLoss) - round_now() < 10000 || env.next_epoch(ChLoss) - round_now() > 30000 ||
           !lane_clear(ChLoss, 400)) begin
      env.run_rounds(100);
    end
    loss_event = round_now();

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
    $display("sync_loss: round %0d: half-cycle slew on channel %0d, spacing commit on channel %0d", loss_event,
             ChLoss, ChCommit);
    loss_started = 1'b1;
  endtask

  task automatic check_loss();
    bit synced;
    bit polarity_after;
    bit expected_before;
    bit expected_after;
    bit commit_synced;
    bit commit_polarity;
    int sat_loss;
    int sat_commit;
    int last_gen;
    sat_loss = env.plan_sat(ChLoss);
    sat_commit = env.plan_sat(ChCommit);

    // loss and recovery
    check_sets(ChLoss, loss_event, 1'b1);
    check_slips(ChLoss, sat_loss, 1);
    expected_before = loss_polarity(ChLoss, sat_loss, loss_event);
    env.sync_status(ChLoss, synced, polarity_after);
    expected_after = loss_polarity(ChLoss, sat_loss, env.model.next_round);
    $display("sync_loss: channel %0d: polarity %0d before the slew and %0d after, expected %0d and %0d", ChLoss,
             loss_polarity_before, polarity_after, expected_before, expected_after);
    part_check(ChLoss, synced, "the slewed channel did not regain sync");
    part_check(ChLoss, loss_polarity_before == expected_before && polarity_after == expected_after,
               "the slewed channel reports the wrong polarity");
    part_check(ChLoss, polarity_after != loss_polarity_before, "the half-cycle slew did not invert the polarity");

    // commit restart
    check_sets(ChCommit, loss_event, 1'b0);
    check_slips(ChCommit, sat_commit, 0);
    env.sync_status(ChCommit, commit_synced, commit_polarity);
    part_check(ChCommit, commit_synced, "the committed channel did not regain sync");
    part_check(ChCommit, commit_polarity == loss_polarity(ChCommit, sat_commit, env.model.next_round),
               "the committed channel reports the wrong polarity");
    last_gen = -1;
    foreach (env.board.seen_prompts[k]) begin
      if (int'(env.board.seen_prompts[k].chan) == ChCommit) last_gen = int'(env.board.seen_prompts[k].gen);
    end
    part_check(ChCommit, last_gen == 2, $sformatf("the committed channel ends on generation %0d", last_gen));
  endtask

  initial begin
    logic [31:0] gained;
    logic [31:0] lost;
    int sync_entries;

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

    // open loops on the exact signal words, so every sign comes from the codes, except
    // for the loss case, which runs its loops with their own sets for short and long dumps
    foreach (env.plan[p]) begin
      chan_cfg_t cfg;
      longint start_round;
      int c;
      c = env.plan[p].chan;
      start_round = env.start_index[0] + longint'(env.plan[p].start_us) * 4092 / 100;
      cfg = env.sat_config(env.plan[p].sat, start_round, env.plan[p].tap_off);
      if (part_of(c) == LossPart) begin
        env.set_loop(c, loss_loop_settings());
        env.set_sync(c, secondary_search(env.plan[p].sat, 2));
        env.set_intcfg(c, LossPeriods, 0, 1'b1);
        cfg.loop_reset = 1'b1;
      end else begin
        env.set_sync(c, secondary_search(env.plan[p].sat, 3));
        env.set_intcfg(c, periods_of(c), 0, 1'b1);
      end
      env.commit(c, env.with_secondary(cfg, env.plan[p].sat));
    end

    fork
      loss_sequence();
    join_none
    env.run_rounds(longint'(RunMs) * PeriodSamples);
    wait (loss_started);
    env.drain();

    foreach (env.plan[p]) begin
      if (part_of(env.plan[p].chan) != LossPart) check_channel(env.plan[p].chan, env.plan[p].sat);
    end
    check_loss();
    env.host.read_ok(20'h05018, gained);
    env.host.read_ok(20'h0501C, lost);
    $display("SYNC_GAINED %0d, SYNC_LOST %0d, model %0d and %0d", gained, lost, env.model.sync_gained,
             env.model.sync_lost);
    // one gain on every channel, and on each loss channel a second gain and on one of them the loss
    check(gained == 32'(env.plan.size() + 2) && lost == 1,
          "sync counters differ from one gain per channel, two on the loss channels and one loss");
    check(gained == 32'(env.model.sync_gained) && lost == 32'(env.model.sync_lost),
          "sync counters differ from the model");
    sync_entries = 0;
    foreach (env.board.seen_entries[k]) if (env.board.seen_entries[k].lock[3]) sync_entries++;
    $display("%0d measurement entries carry the sync flag", sync_entries);
    check(sync_entries > 0, "no measurement entry carries the sync flag");

    // each case keeps the minimum of synced entries and compared prompt records it had alone
    for (int part = 0; part < Parts; part++) begin
      int part_entries;
      int part_prompts;
      int first_chan;
      part_entries = 0;
      part_prompts = 0;
      first_chan = -1;
      foreach (env.plan[p]) begin
        int c;
        c = env.plan[p].chan;
        if (part_of(c) != part) continue;
        if (first_chan < 0) first_chan = c;
        part_prompts += env.board.per_chan_prompts[c];
        foreach (env.board.seen_entries[k]) begin
          if (int'(env.board.seen_entries[k].chan) == c && env.board.seen_entries[k].lock[3]) part_entries++;
        end
      end
      $display("%s: %0d measurement entries carry the sync flag, %0d prompt records compared", PartName[part],
               part_entries, part_prompts);
      part_check(first_chan, part_entries > 0, "no measurement entry carries the sync flag");
      part_check(first_chan, part_prompts >= ((part == LossPart) ? 45 : 40),
                 $sformatf("only %0d prompt records compared", part_prompts));
    end
    env.check_no_late();
    env.summary();
    env.report((Parts - 1) * 40 + 45, Channels * (RunMs - 2) * 4);
    for (int part = 0; part < Parts; part++) begin
      $display("%s: %0d checks, %0d failed", PartName[part], part_checks[part], part_failed[part]);
    end
    finish_test();
    $finish;
  end
endmodule
