module tb_acq_busy;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_model_acq_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;
  import csh_tb_acq_pkg::*;

  localparam int Channels = 28;
  localparam int RunMs = 13;
  localparam int TargetSat = 0;
  localparam int Tracking = 1;
  localparam int Refused = 5;
  localparam int Late = 6;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  csh_acq_env acq;

  // three detections whose handoffs the block must turn down: a channel that is
  // tracking, a row with a code frequency word of 2^31 or more, and a start index
  // already past when the values are ready
  task automatic one_search(int k, int chan, logic [31:0] code_freq, int margin,
                            acq_ho_e expected);
    csh_acq_cfg cfg;
    cfg = acq.sat_search(env.sats[TargetSat], acq.floats[k].offset, acq.floats[k].noncoherent - 1,
                         2.046e6, 1561.098e6);
    cfg.windowed = 1'b1;
    cfg.hyp_first = 1059;
    cfg.hyp_count_m1 = 63;
    cfg.handoff = 1'b1;
    cfg.ho_chan = chan;
    cfg.margin = margin;
    if (code_freq != '0) cfg.code_freq = code_freq;
    acq.configure(cfg);
    acq.start(cfg);
    acq.wait_records(acq.deadline(k));
    if (acq.seen.size() <= k) return;
    check(acq.seen[k].flags.detected, $sformatf("search %0d did not detect", k));
    check(acq.seen[k].ho_result == expected,
          $sformatf("search %0d: handoff result %0d, expected %0d", k, acq.seen[k].ho_result,
                    expected));
    acq.check_float(acq.seen[k], cfg, acq.floats[k], 0.0);
    acq.check_ho_regs(acq.items[k]);
    acq.check_irq(1'b1);
  endtask

  initial begin
    int state;
    int gen;

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * (RunMs + 4);
    acq = new(env);
    acq.load_searches();

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.set_requant(0, 12, 26, 40);
    env.start_band(0);
    env.start_band(1);
    env.start_background();
    acq.run();
    env.set_lock(2, 3);
    env.set_prompts(1'b1);
    env.setup_ring(0, env.meas_ring);
    env.setup_ring(1, env.prompt_ring);
    acq.setup_ring();
    env.host.write_ok(csh_regs::irq_enable(), 32'h7FFF);
    env.tie_band(0, 0);
    env.tie_band(1, 0);
    env.set_epochs(env.start_index[0] + 6000, 10230);

    foreach (env.plan[p]) begin
      chan_cfg_t plan_cfg;
      longint start_round;
      start_round = env.start_index[0] + longint'(env.plan[p].start_us) * 4092 / 100;
      plan_cfg = env.sat_config(env.plan[p].sat, start_round, env.plan[p].tap_off);
      env.commit(env.plan[p].chan, plan_cfg);
    end
    begin
      chan_cfg_t row;
      row = env.sat_config(TargetSat, 0, '{128, 64, 0, -64, -128});
      acq.write_row(Tracking, env.planned(Tracking));
      acq.write_row(Refused, row);
      acq.write_row(Late, row);
    end

    one_search(0, Tracking, '0, 20460, HoBusy);
    one_search(1, Refused, 32'h8000_1000, 20460, HoRefused);
    one_search(2, Late, '0, 0, HoLate);

    // nothing changed on any of the three channels
    acq.chan_status(Tracking, state, gen);
    check(state == int'(ChTracking) && gen == 1,
          $sformatf("tracking channel in state %0d generation %0d", state, gen));
    acq.chan_status(Refused, state, gen);
    check(state == int'(ChIdle) && gen == 0,
          $sformatf("refused channel in state %0d generation %0d", state, gen));
    acq.chan_status(Late, state, gen);
    check(state == int'(ChIdle) && gen == 0,
          $sformatf("late channel in state %0d generation %0d", state, gen));

    env.drain();
    env.summary();
    acq.report(3);
    check(acq.handoffs_started == 0, "a refused handoff started a channel");
    env.report(8, Channels * 30);
    finish_test();
    $finish;
  end
endmodule
