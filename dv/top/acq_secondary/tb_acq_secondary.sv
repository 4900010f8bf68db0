module tb_acq_secondary;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_model_acq_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;
  import csh_tb_acq_pkg::*;

  localparam int Channels = 28;
  localparam int RunMs = 14;
  localparam int TargetSat = 0;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  csh_acq_env acq;

  // a 2,046-chip code with the 20-bit secondary code on the signal, 0 Hz, its epoch
  // half a millisecond into the capture, so every coherent window that does not start
  // at the epoch sees a sign change in 8 of its 10 milliseconds
  initial begin
    csh_acq_cfg cfg;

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
    env.setup_ring(0, env.meas_ring);
    env.setup_ring(1, env.prompt_ring);
    acq.setup_ring();
    env.host.write_ok(csh_regs::irq_enable(), 32'h7FFF);
    env.tie_band(0, 0);
    env.tie_band(1, 0);
    env.set_epochs(env.start_index[0] + 6000, 40920);

    cfg = acq.sat_search(env.sats[TargetSat], acq.floats[0].offset, acq.floats[0].noncoherent - 1,
                         2.046e6, 1561.098e6);
    cfg.windowed = 1'b1;
    cfg.hyp_first = 2014;
    cfg.hyp_count_m1 = 63;
    acq.configure(cfg);
    acq.start(cfg);

    acq.wait_records(acq.deadline(0));
    if (acq.seen.size() > 0) begin
      check(acq.seen[0].peak_bin == '0, $sformatf("Doppler bin %0d reported, 0 expected",
                                                  $signed(acq.seen[0].peak_bin)));
      check(acq.seen[0].peak_hyp == 16'd2046, $sformatf("hypothesis %0d reported, 2046 expected",
                                                        acq.seen[0].peak_hyp));
      check(acq.seen[0].flags.detected, "no detection");
      acq.check_float(acq.seen[0], cfg, acq.floats[0], 0.0);
    end
    env.drain();
    acq.report(1);
    env.report(0, Channels * 4);
    finish_test();
    $finish;
  end
endmodule
