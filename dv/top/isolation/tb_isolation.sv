module tb_isolation;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_model_mit_pkg::*;
  import csh_model_acq_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;
  import csh_tb_acq_pkg::*;

  localparam int Channels = 28;
  localparam int Target = 2;
  localparam int SearchSat = 4;
  localparam int BandB = 1;
  // the search captures from 1 ms to 6 ms and the target's three changes end at 4.5 ms, so
  // 8 ms covers both with every check's minimum of compared records
  localparam int RunMs = 8;

  // Two copies of the block see the same samples and the same commands. The second one
  // alone has its target channel re-coded, respaced and disabled, runs an acquisition
  // search on band A, where its channels track, and blanks and notches band B, where DME
  // pulses and a tone arrive. Every other channel's records must be identical.
  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_plain ();

  csh_tb_harness #(
    .LargeBuild (1'b0),
    .Timekeeper (1'b0)
  ) u_changed ();

  csh_env env[2];
  csh_acq_env acq;

  task automatic bring_up(int k, longint epoch_first);
    env[k].set_requant(0, 12, 26, 40);
    env[k].set_requant(BandB, 12, 26, 40);
    env[k].start_band(0);
    env[k].start_band(1);
    env[k].start_background();
    env[k].set_lock(2, 3);
    env[k].set_prompts(1'b1);
    env[k].setup_ring(0, env[k].meas_ring);
    env[k].setup_ring(1, env[k].prompt_ring);
    env[k].tie_band(0, 0);
    env[k].tie_band(1, 0);
    env[k].set_epochs(epoch_first, 10230);
    foreach (env[k].plan[p]) begin
      chan_cfg_t cfg;
      longint start_round;
      start_round = env[k].start_index[0] + longint'(env[k].plan[p].start_us) * 4092 / 100;
      cfg = env[k].sat_config(env[k].plan[p].sat, start_round, env[k].plan[p].tap_off);
      env[k].commit(env[k].plan[p].chan, cfg);
    end
  endtask

  // the tone at 1.3 MHz is notched by an adapting notch started beside it
  function automatic csh_mit_bank hybrid_bank(csh_env e);
    csh_mit_bank bank;
    bank = e.mit_bank(MitHybrid);
    bank.step = 3;
    bank.en[0] = 1'b1;
    bank.adapt[0] = 1'b1;
    bank.g[0] = 32270;
    bank.k[0] = -31405;
    return bank;
  endfunction

  // re-code, spacing-only change and disable of the target channel
  task automatic reconfigure(csh_env e);
    chan_cfg_t cfg;
    plan_t target;
    sat_t s;
    int other_code;
    foreach (e.plan[p]) if (e.plan[p].chan == Target) target = e.plan[p];
    s = e.sats[target.sat];
    cfg = e.sat_config(target.sat, 0, target.tap_off);
    e.run_rounds(61380);
    other_code = -1;
    foreach (e.codes[c]) begin
      if (c != s.code && e.codes[c].len_m1 == cfg.code.len_m1) other_code = c;
    end
    check(other_code >= 0, "isolation: no second code of the same length");
    cfg.code = e.codes[other_code];
    for (int t = 0; t < TAPS; t++) cfg.code.tap_off[t] = TAP_OFF_W'(target.tap_off[t]);
    cfg.load_freq = 1'b0;
    e.commit(Target, cfg);
    $display("isolation: round %0d: target re-coded", round_now());

    e.run_rounds(61380);
    cfg.code = e.codes[s.code];
    cfg.code.tap_off = {-10'sd77, -10'sd40, 10'sd0, 10'sd40, 10'sd77};
    e.commit(Target, cfg);
    $display("isolation: round %0d: target spacing changed", round_now());

    e.run_rounds(61380);
    cfg.disable_ch = 1'b1;
    e.commit(Target, cfg);
    $display("isolation: round %0d: target disabled", round_now());
  endtask

  // every channel but the target must write the same records in both copies
  function automatic void compare_runs();
    prompt_rec_t list[2][int][$];
    int prompt_same;
    int entry_same;
    for (int k = 0; k < 2; k++) begin
      foreach (env[k].board.seen_prompts[i]) begin
        prompt_rec_t p;
        p = env[k].board.seen_prompts[i];
        list[k][int'(p.chan)].push_back(p);
      end
    end
    prompt_same = 0;
    foreach (list[0][c]) begin
      int n;
      if (c == Target) continue;
      n = (list[0][c].size() < list[1][c].size()) ? list[0][c].size() : list[1][c].size();
      check(n + 1 >= list[0][c].size() && n + 1 >= list[1][c].size(),
            $sformatf("channel %0d: %0d and %0d prompt records", c, list[0][c].size(),
                      list[1][c].size()));
      for (int i = 0; i < n; i++) begin
        check(list[0][c][i] === list[1][c][i],
              $sformatf("channel %0d prompt %0d differs between the copies:\n  %s\n  %s", c, i,
                        prompt_str(list[0][c][i]), prompt_str(list[1][c][i])));
        prompt_same++;
      end
    end
    entry_same = 0;
    begin
      int n;
      n = env[0].board.seen_entries.size();
      if (env[1].board.seen_entries.size() < n) n = env[1].board.seen_entries.size();
      for (int i = 0; i < n; i++) begin
        meas_entry_t a;
        meas_entry_t b;
        a = env[0].board.seen_entries[i];
        b = env[1].board.seen_entries[i];
        check(a.chan == b.chan, "measurement records out of step between the copies");
        if (int'(a.chan) == Target) continue;
        check(a === b, $sformatf("channel %0d entry %0d differs between the copies:\n  %s\n  %s",
                                 a.chan, i, entry_str(a), entry_str(b)));
        entry_same++;
      end
    end
    $display("isolation, acq_isolation, mit_isolation: %0d prompt records and %0d entries identical",
             prompt_same, entry_same);
    check(prompt_same > 20 && entry_same > 500, "too little compared between the copies");
  endfunction

  initial begin
    csh_acq_cfg cfg;
    longint capture_last;

    #1;
    env[0] = new(u_plain.axil, u_plain.axi, 2, u_plain.misc, Channels);
    env[0].attach_band(0, u_plain.band_vif[0]);
    env[0].attach_band(1, u_plain.band_vif[1]);
    env[1] = new(u_changed.axil, u_changed.axi, 2, u_changed.misc, Channels);
    env[1].attach_band(0, u_changed.band_vif[0]);
    env[1].attach_band(1, u_changed.band_vif[1]);
    foreach (env[k]) begin
      env[k].load_case();
      env[k].watchdog_limit = 64'd572_880 * (RunMs + 4);
      // the same bus timing in both copies
      env[k].host.delay.max_delay = 0;
    end
    acq = new(env[1]);
    acq.load_searches();

    u_plain.rst_n = 1'b0;
    u_changed.rst_n = 1'b0;
    fork
      env[0].power_up();
      env[1].power_up();
    join
    u_plain.rst_n = 1'b1;
    u_changed.rst_n = 1'b1;
    env[0].wait_cycles(8);
    fork
      bring_up(0, 6000 + 16);
      bring_up(1, 6000 + 16);
    join
    check(env[0].start_index[0] == env[1].start_index[0], "the copies started in different rounds");

    // band B of the second copy blanks and notches, while the first swaps into bypass with
    // the same writes, so that the bus timing matches
    fork
      env[0].mit_swap(BandB, env[0].mit_bank(MitBypass), round_now() + 3000);
      env[1].mit_swap(BandB, hybrid_bank(env[1]), round_now() + 3000);
    join

    // the window wraps from the last hypothesis to 0, around the epoch at hypothesis 1
    acq.run();
    acq.setup_ring();
    cfg = acq.sat_search(env[1].sats[SearchSat], acq.floats[0].offset,
                         acq.floats[0].noncoherent - 1, 2.046e6, 1561.098e6);
    cfg.windowed = 1'b1;
    cfg.hyp_first = 4061;
    cfg.hyp_count_m1 = 63;
    acq.configure(cfg);
    acq.start(cfg);
    capture_last = acq.capture_end(acq.items[0]);

    fork
      env[0].run_rounds(longint'(RunMs) * 40920 - (round_now() - env[0].start_index[0]));
      begin
        reconfigure(env[1]);
        env[1].run_rounds(longint'(RunMs) * 40920 - (round_now() - env[1].start_index[0]));
      end
    join
    check(round_now() > capture_last + 4092, "acq_isolation: the run ended before the search did");
    acq.wait_records(acq.deadline(0));
    if (acq.seen.size() > 0) acq.check_float(acq.seen[0], cfg, acq.floats[0], 0.0);
    env[0].poll_rings = 1'b0;
    env[1].poll_rings = 1'b0;
    fork
      env[0].drain();
      env[1].drain();
    join
    compare_runs();
    acq.report(1);
    $display("plain copy:");
    env[0].report(env[0].plan.size() * 3, Channels * 20);
    $display("changed copy:");
    env[1].report(env[1].plan.size() * 3, Channels * 20);
    finish_test();
    $finish;
  end
endmodule
