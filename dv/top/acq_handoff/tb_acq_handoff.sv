module tb_acq_handoff;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_model_acq_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;
  import csh_tb_acq_pkg::*;

  localparam int Channels = 28;
  localparam int RunMs = 15;
  localparam int Target = 4;
  localparam int TargetSat = 0;
  localparam real CarrierHz = 1561.098e6;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  csh_acq_env acq;

  // the handed-off channel's first code phase and frequency against the satellite
  function automatic void check_truth(csh_acq_search_item item);
    sat_t s;
    longint k;
    longint length;
    longint truth;
    longint error;
    longint half_cell;
    longint carr_error;
    s = env.sats[TargetSat];
    length = longint'(env.codes[s.code].len_m1) + 1;
    k = longint'(item.ho.start_index) - env.start_index[s.band];
    truth = (s.phase0 + k * longint'(s.code_word)) % (length <<< 32);
    error = ((longint'(item.ho.start_chip) <<< 32) + longint'(item.ho.start_frac)) - truth;
    if (error > (length <<< 31)) error -= length <<< 32;
    if (error < -(length <<< 31)) error += length <<< 32;
    // half a hypothesis step is a quarter chip
    half_cell = 64'd1 <<< 30;
    carr_error = longint'(signed'(item.ho.carr_freq)) - longint'(signed'(s.carr_word));
    $display("handoff: code phase error %0.4f chip, carrier word error %0d (%0.1f Hz)",
             real'(error) / 4294967296.0, carr_error, real'(carr_error) * 40.92e6 / 4294967296.0);
    check(error <= half_cell && error >= -half_cell,
          $sformatf("handoff code phase %0.4f chip from the signal", real'(error) / 4294967296.0));
    check(carr_error <= 13120 && carr_error >= -13120, "handoff carrier more than 125 Hz off");
  endfunction

  initial begin
    longint first_epoch;
    csh_acq_cfg cfg;
    chan_cfg_t row;
    int tap_off[TAPS];
    longint target_prompts;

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
    first_epoch = env.start_index[0] + 6000;
    env.set_epochs(first_epoch, 10230);

    // one channel already tracking another satellite
    foreach (env.plan[p]) begin
      chan_cfg_t plan_cfg;
      longint start_round;
      start_round = env.start_index[0] + longint'(env.plan[p].start_us) * 4092 / 100;
      plan_cfg = env.sat_config(env.plan[p].sat, start_round, env.plan[p].tap_off);
      env.commit(env.plan[p].chan, plan_cfg);
    end

    // the target's row holds the code and taps; the handoff fills in the rest
    tap_off = '{128, 64, 0, -64, -128};
    row = env.sat_config(TargetSat, 0, tap_off);
    row.start_chip = '0;
    row.start_frac = '0;
    acq.write_row(Target, row);

    cfg = acq.sat_search(env.sats[TargetSat], acq.floats[0].offset, acq.floats[0].noncoherent - 1,
                         2.046e6, CarrierHz);
    cfg.windowed = 1'b1;
    cfg.hyp_first = 2659;
    cfg.hyp_count_m1 = 63;
    cfg.handoff = 1'b1;
    cfg.ho_chan = Target;
    acq.configure(cfg);
    acq.start(cfg);

    acq.wait_records(acq.deadline(0));
    if (acq.items[0].computed && acq.items[0].ho_tried) begin
      check(acq.items[0].expect_rec.ho_result == HoStarted, "the model expected no started handoff");
      acq.check_ho_regs(acq.items[0]);
      check_truth(acq.items[0]);
    end
    if (acq.seen.size() > 0) acq.check_float(acq.seen[0], cfg, acq.floats[0], 0.0);

    // the handed-off channel tracks for a few milliseconds
    env.wait_round(longint'(acq.items[0].ho.start_index) + 4 * 40920);
    env.drain();
    env.summary();
    target_prompts = env.board.per_chan_prompts[Target];
    check(target_prompts >= 3, $sformatf("only %0d prompt records of the handed-off channel",
                                         target_prompts));
    acq.report(1);
    check(acq.handoffs_started == 1, "the handoff was not seen to start");
    env.report(6, Channels * 10);
    finish_test();
    $finish;
  end
endmodule
