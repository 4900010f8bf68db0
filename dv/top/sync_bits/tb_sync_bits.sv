module tb_sync_bits;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam int RunMs = 66;
  localparam int Periods = 20;
  localparam int ChLoop = 0;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;

  // Costas PLL and carrier-aided DLL; set 0 for 1 ms dumps, set 1 for 20 ms
  function automatic csh_loop_cfg loop_settings(int set);
    csh_loop_cfg cfg;
    cfg = new();
    cfg.aid = 2724;
    cfg.nom = 32'd107374182;
    cfg.enable = 1'b1;
    cfg.carr_mode = 1;
    cfg.code_en = 1'b1;
    cfg.costas = 1'b1;
    cfg.set = set;
    cfg.bump_count = 0;
    for (int s = 0; s < 4; s++) begin
      cfg.coef_k[s] = '{2803, 600, 40, 300, 20, 840, 0};
      cfg.coef_s[s] = '{0, 4, 8, 4, 8, 0, 0};
    end
    // about 10 Hz at 20 ms: K2 and K3 grow with the dump length, K1 does not
    cfg.coef_k[1] = '{1003, 379, 28, 0, 0, 840, 0};
    cfg.coef_s[1] = '{0, 0, 0, 0, 0, 0, 0};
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

  // long integrations start on data bit edges, and the carrier never slips
  task automatic check_channel(int c, int sat_id, bit closed);
    sat_mod_t x;
    int long_dumps;
    int aligned;
    real last;
    real worst;
    int steps;
    bit synced;
    bit polarity;
    x = env.sat_mods[sat_id];
    long_dumps = 0;
    aligned = 0;
    foreach (env.board.seen_prompts[k]) begin
      prompt_rec_t p;
      longint first_period;
      p = env.board.seen_prompts[k];
      if (int'(p.chan) != c || p.flags[0] || p.samples < 600000) continue;
      first_period = env.sat_period(sat_id, longint'(p.index) - longint'(p.samples));
      long_dumps++;
      if ((first_period - x.data_phase) % x.data_ms == 0) aligned++;
    end
    $display("channel %0d: %0d integrations of 20 ms, %0d on a bit edge", c, long_dumps, aligned);
    check(long_dumps >= 2, $sformatf("channel %0d: only %0d integrations of 20 ms", c, long_dumps));
    check(aligned == long_dumps, $sformatf("channel %0d: an integration of 20 ms is off the bits", c));
    env.sync_status(c, synced, polarity);
    check(synced, $sformatf("channel %0d is not bit synced", c));
    if (!closed) return;

    // the carrier offset to the signal moves by less than a fifth of a cycle per epoch
    // once the loop has pulled in; a Costas slip would move it by half a cycle
    worst = 0.0;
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
        if (step < 0.0) step = -step;
        if (step > worst) worst = step;
        steps++;
      end
      last = offset;
    end
    $display("channel %0d: largest carrier offset step %.3f cycles over %0d epochs", c, worst, steps);
    check(steps > 100, $sformatf("channel %0d: only %0d epochs to look for slips", c, steps));
    check(worst < 0.2, $sformatf("channel %0d: the carrier slipped (step of %.3f cycles)", c, worst));
  endtask

  initial begin
    logic [31:0] gained;
    logic [31:0] lost;
    longint long_start;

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

    env.set_loop(ChLoop, loop_settings(0));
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

    // the coefficient set for 20 ms goes in once the first long integration runs
    // and no dump of the channel is near
    while (env.model.cand[ChLoop][0].int_periods != Periods) env.wait_cycles(SLOTS * 100);
    long_start = env.model.next_round;
    env.wait_round(long_start + 4000);
    env.set_loop(ChLoop, loop_settings(1));
    $display("round %0d: channel %0d switched to coefficient set 1", round_now(), ChLoop);

    env.run_rounds(env.start_index[0] + longint'(RunMs) * 40920 - round_now());
    env.drain();

    foreach (env.plan[p]) check_channel(env.plan[p].chan, env.plan[p].sat, env.plan[p].chan == ChLoop);
    env.host.read_ok(20'h05018, gained);
    env.host.read_ok(20'h0501C, lost);
    $display("SYNC_GAINED %0d, SYNC_LOST %0d, model %0d and %0d", gained, lost, env.model.sync_gained,
             env.model.sync_lost);
    check(gained == 32'(env.model.sync_gained) && lost == 32'(env.model.sync_lost),
          "sync counters differ from the model");
    check(lost == 0, "a bit sync was lost");
    env.check_no_late();
    env.summary();
    env.report(60, Channels * (RunMs - 1) * 4);
    finish_test();
    $finish;
  end
endmodule
