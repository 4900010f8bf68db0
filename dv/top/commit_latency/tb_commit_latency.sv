module tb_commit_latency;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;
  import csh_tb_regs_pkg::*;

  localparam int Channels = 28;
  localparam int Trials = 5;
  localparam int Committed = 8;
  // the requirement: a commit to a 1 ms code applies within 1 ms plus 100 cycles
  localparam longint LimitCycles = 572_880 + 100;
  localparam int Gap[Trials] = '{2, 14, 18, 22, 30};
  localparam int Target[Trials] = '{0, 15, 3, 16, 1};
  localparam int TapSet[Trials][TAPS] = '{'{-192, -96, 0, 96, 192}, '{-256, -128, 0, 128, 256},
                                          '{-128, -64, 0, 64, 128}, '{-160, -80, 0, 80, 160},
                                          '{-224, -112, 0, 112, 224}};

  typedef struct {
    int     chan;
    int     trial;
    longint hs_cycle;
    longint resp_cycle;
    gen_t   gen;
    longint next_epoch;
    longint seen_round;
    longint expected_epoch;
  } commit_log_t;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env     env;
  commit_log_t commits[$];

  function automatic longint pass_cycle(int c, longint r);
    return cycle_of_round(r) + longint'(c % SLOTS);
  endfunction

  // first epoch of channel c whose pass comes after core cycle t
  function automatic longint epoch_after_cycle(int c, longint t);
    longint e;
    e = env.epoch_after(c, (t - round0_cycle) / SLOTS);
    while (pass_cycle(c, e) <= t) e = env.epoch_after(c, e + 1);
    return e;
  endfunction

  // Round of the pass of channel c that first sees a commit whose COMMIT write handshake was
  // in core cycle hs. The host makes one access at a time, so the register slave launches the
  // write in the next cycle. The lane takes it from four cycles later, in the first slot 12 or
  // 13 slots after the channel's own, and the channel's next head cycle sees it.
  function automatic longint seen_round(int c, longint hs);
    longint take;
    int slot;
    slot = c % SLOTS;
    take = hs - round0_cycle + 1 + 4;
    while (!(((take - slot) % SLOTS) inside {SLOTS - 2, SLOTS - 1})) take++;
    return csh_round_map::index_of((take - slot) / SLOTS + 1);
  endfunction

  task automatic wait_tracking();
    int guard;
    bit all;
    guard = 0;
    do begin
      all = 1'b1;
      env.run_rounds(500);
      foreach (env.plan[p]) begin
        logic [31:0] status;
        env.chan_status(env.plan[p].chan, status);
        if (status[1:0] != 2'(ChTracking)) all = 1'b0;
      end
      if (++guard > 200) $fatal(1, "channels never reached tracking");
    end while (!all);
  endtask

  task automatic trial(int t);
    int target;
    longint epoch;
    chan_cfg_t cfg[int];
    int order[$];
    logic [31:0] status;
    gen_t gen_before[int];
    int guard;
    bit applied;

    target = Target[t];
    order.push_back(target);
    foreach (env.plan[p]) if (env.plan[p].chan != target) order.push_back(env.plan[p].chan);

    // shadow rows first, so the COMMIT writes can follow one another
    foreach (order[k]) begin
      int c;
      c = order[k];
      cfg[c] = env.plan_config(env.plan_of(c));
      cfg[c].load_freq = 1'b0;
      for (int j = 0; j < TAPS; j++) cfg[c].code.tap_off[j] = TAP_OFF_W'(TapSet[t][(j + k) % TAPS]);
      env.chan_status(c, status);
      gen_before[c] = status[15:8];
      env.write_shadow(c, cfg[c]);
    end

    env.pause_polling();
    epoch = env.epoch_after(target, round_now() + 40);
    env.wait_cycle(pass_cycle(target, epoch) - Gap[t] - 1);
    foreach (order[k]) begin
      commit_log_t entry;
      env.commit_write(order[k], cfg[order[k]]);
      entry.chan = order[k];
      entry.trial = t;
      entry.hs_cycle = env.host.last_hs_cycle;
      entry.resp_cycle = env.host.last_resp_cycle;
      entry.gen = gen_before[order[k]] + 8'd1;

      // the pass of sample r sees it, so it applies at the first epoch from sample r + 1 on
      entry.next_epoch = epoch_after_cycle(order[k], entry.hs_cycle);
      entry.seen_round = seen_round(order[k], entry.hs_cycle);
      entry.expected_epoch = env.epoch_after(order[k], entry.seen_round + 1);
      commits.push_back(entry);
    end
    $display("trial %0d: commit of channel %0d handshake %0d cycles before its pass in epoch round %0d",
             t, target, pass_cycle(target, epoch) - commits[commits.size() - Committed].hs_cycle, epoch);
    check(commits[commits.size() - Committed].hs_cycle < pass_cycle(target, epoch),
          "the timed commit missed its place before the epoch");
    env.poll_rings = 1'b1;

    // every channel shows its new generation before the next trial
    guard = 0;
    do begin
      env.run_rounds(1000);
      applied = 1'b1;
      foreach (order[k]) begin
        env.chan_status(order[k], status);
        if (status[15:8] != gen_before[order[k]] + 8'd1 || status[16]) applied = 1'b0;
      end
      if (++guard > 100) $fatal(1, "trial %0d: commits never applied", t);
    end while (!applied);
  endtask

  initial begin
    longint worst;
    int worst_chan;
    int measured;
    int deferred;

    // the harness sets its band handles at time 0

    #1;

    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);

    env.prompts_may_drop = 1'b1;
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * 10;

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.bring_up(6000, 40920);
    env.start_background();
    env.start_plan();
    wait_tracking();

    for (int t = 0; t < Trials; t++) trial(t);
    env.run_rounds(41500);
    env.pause_polling();
    env.poll();
    env.service();
    env.compare_prompts();

    // the first sample of the first dump of the new generation is the applying sample
    worst = 0;
    worst_chan = -1;
    measured = 0;
    deferred = 0;
    foreach (commits[k]) begin
      commit_log_t entry;
      prompt_rec_t all[$];
      longint applied;
      longint latency;
      entry = commits[k];
      applied = -1;
      if (env.chan_prompts.exists(entry.chan)) all = env.chan_prompts[entry.chan];
      foreach (all[j]) begin
        if (all[j].gen == entry.gen) begin
          applied = dump_first_sample(all[j]);
          break;
        end
      end
      if (applied < 0) begin
        fail($sformatf("channel %0d: no prompt record of generation %0d", entry.chan, entry.gen));
        continue;
      end
      latency = pass_cycle(entry.chan, applied) - entry.hs_cycle;
      check(applied == entry.expected_epoch,
            $sformatf("channel %0d: commit seen in round %0d applied at %0d, expected epoch %0d",
                      entry.chan, entry.seen_round, applied, entry.expected_epoch));
      if (entry.expected_epoch != entry.next_epoch) deferred++;
      check(latency <= LimitCycles,
            $sformatf("channel %0d: commit applied %0d cycles after its handshake, limit %0d",
                      entry.chan, latency, LimitCycles));
      $display("trial %0d channel %2d: handshake cycle %0d, answered after %0d, seen in round %0d, applied at sample %0d, latency %0d cycles",
               entry.trial, entry.chan, entry.hs_cycle, entry.resp_cycle - entry.hs_cycle,
               entry.seen_round, applied, latency);
      if (latency > worst) begin
        worst = latency;
        worst_chan = entry.chan;
      end
      measured++;
    end
    check(measured == Trials * Committed, $sformatf("%0d commit latencies measured", measured));

    // the timed commits put some on each side of the pass that ends a code period
    $display("%0d of %0d commits seen too late for the first epoch after their handshake",
             deferred, measured);
    check(deferred > 0 && deferred < measured, "every commit fell on the same side of its epoch");
    $display("commit latency: worst %0d core cycles (channel %0d), limit %0d", worst, worst_chan,
             LimitCycles);
    $display("model: %0d prompt records, %0d measurement entries compared", env.prompt_matched,
             env.board.meas_compared);
    check(env.prompt_matched >= 40 && env.board.meas_compared >= 100,
          "too few records compared with the model");
    check(env.prompt_missing == 0, $sformatf("%0d prompt records missing", env.prompt_missing));
    finish_test();
    $finish;
  end
endmodule
