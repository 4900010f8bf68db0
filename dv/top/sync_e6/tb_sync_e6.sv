module tb_sync_e6;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam int RunMs = 46;

  localparam real Pi = 3.14159265358979323846;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;

  // integration length after sync, a divisor of the secondary code length
  function automatic int periods_of(int c);
    return (env.sat_mods[env.plan_sat(c)].sec_len == 10) ? 5 : 4;
  endfunction

  function automatic csh_sync_cfg secondary_search(int sat_id);
    csh_sync_cfg cfg;
    cfg = new();
    cfg.mode = 1;
    cfg.data = 1'b0;
    cfg.confirm = 2;
    cfg.len_m1 = env.sat_mods[sat_id].sec_len - 1;
    cfg.loss = 3;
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
    x = env.sat_mods[sat_id];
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
      long_level += level;
      if ((first_period + x.sec_start) % x.sec_len % periods_of(c) == 0) aligned++;
    end
    $display("channel %0d: %0d long dumps, %0d aligned, level %.2f against %.2f over %0d short ones", c,
             long_dumps, aligned, (long_dumps > 0) ? long_level / long_dumps : 0.0,
             (short_dumps > 0) ? short_level / short_dumps : 0.0, short_dumps);
    check(long_dumps >= 3, $sformatf("channel %0d: only %0d integrations of %0d periods", c, long_dumps,
                                     periods_of(c)));
    check(aligned == long_dumps, $sformatf("channel %0d: %0d of %0d long integrations off the cycle", c,
                                           long_dumps - aligned, long_dumps));
    check(long_dumps > 0 && short_dumps > 0 &&
          long_level / long_dumps > 0.7 * short_level / short_dumps,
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
      check($cos(2.0 * Pi * offset) > 0.3 || $cos(2.0 * Pi * offset) < -0.3,
            $sformatf("channel %0d: carrier offset %.3f leaves the sign open", c, offset));
      offsets++;
      break;
    end
    check(offsets == 1, $sformatf("channel %0d: no tracking entry to take the carrier offset from", c));
    $display("channel %0d: SYNC_STATUS synced %0d polarity %0d, expected polarity %0d", c, synced, polarity,
             expected_polarity);
    check(synced, $sformatf("channel %0d is not synced", c));
    check(polarity == expected_polarity, $sformatf("channel %0d reports polarity %0d", c, polarity));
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

    // open loops on the exact signal words, so every sign comes from the codes
    foreach (env.plan[p]) begin
      chan_cfg_t cfg;
      longint start_round;
      int c;
      c = env.plan[p].chan;
      env.set_sync(c, secondary_search(env.plan[p].sat));
      env.set_intcfg(c, periods_of(c), 0, 1'b1);
      start_round = env.start_index[0] + longint'(env.plan[p].start_us) * 4092 / 100;
      cfg = env.sat_config(env.plan[p].sat, start_round, env.plan[p].tap_off);
      env.commit(c, env.with_secondary(cfg, env.plan[p].sat));
    end

    env.run_rounds(longint'(RunMs) * 40920);
    env.drain();

    foreach (env.plan[p]) check_channel(env.plan[p].chan, env.plan[p].sat);
    env.host.read_ok(20'h05018, gained);
    env.host.read_ok(20'h0501C, lost);
    $display("SYNC_GAINED %0d, SYNC_LOST %0d, model %0d and %0d", gained, lost, env.model.sync_gained,
             env.model.sync_lost);
    check(gained == 32'(env.plan.size()) && lost == 0, "sync counters differ from one gain per channel");
    check(gained == 32'(env.model.sync_gained) && lost == 32'(env.model.sync_lost),
          "sync counters differ from the model");
    sync_entries = 0;
    foreach (env.board.seen_entries[k]) if (env.board.seen_entries[k].lock[3]) sync_entries++;
    $display("%0d measurement entries carry the sync flag", sync_entries);
    check(sync_entries > 0, "no measurement entry carries the sync flag");
    env.summary();
    env.report(40, Channels * (RunMs - 2) * 4);
    finish_test();
    $finish;
  end
endmodule
