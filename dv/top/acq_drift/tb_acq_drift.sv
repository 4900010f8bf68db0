module tb_acq_drift;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_model_acq_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;
  import csh_tb_acq_pkg::*;

  localparam int Channels = 28;
  localparam int RunMs = 24;
  localparam int TargetSat = 0;
  // code epoch move per millisecond and bin, times 2^16, for a 10.23 Mcps code on
  // band B at two samples per chip
  localparam int DriftPerBin = -285;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  csh_acq_env acq;

  // a 10.23 Mcps code at +10 kHz drifts about 3.3 snapshot samples over 20 noncoherent
  // milliseconds; with the drift shift its energy stays in one cell
  initial begin
    csh_acq_cfg cfg;
    csh_acq_cfg plain;
    acq_core_result_t without;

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
    env.set_requant(1, 12, 26, 40);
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
    env.set_epochs(env.start_index[0] + 6000, 409200);

    cfg = acq.sat_search(env.sats[TargetSat], acq.floats[0].offset, acq.floats[0].noncoherent - 1,
                         10.23e6, 1176.45e6);
    cfg.windowed = 1'b1;
    cfg.hyp_first = 12451;
    cfg.hyp_count_m1 = 15;
    cfg.drift = 1'b1;
    cfg.drift_per_bin = DriftPerBin;
    acq.configure(cfg);
    acq.start(cfg);

    acq.wait_records(acq.deadline(0));
    if (acq.seen.size() > 0) begin
      check(acq.seen[0].peak_bin == 7'sd40, $sformatf("Doppler bin %0d reported, 40 expected",
                                                       $signed(acq.seen[0].peak_bin)));
      check(acq.seen[0].peak_hyp == 16'd12459,
            $sformatf("hypothesis %0d reported, 12459 expected", acq.seen[0].peak_hyp));
      check(acq.seen[0].flags.detected, "no detection");
      acq.check_float(acq.seen[0], cfg, acq.floats[0], 0.0);

      // the same snapshot without the shift spreads the peak over neighbouring cells
      plain = cfg.copy();
      plain.drift = 1'b0;
      without = acq.core.search(plain, acq.items[0].snap);
      $display("model peak with the drift shift %0d, without %0d", acq.seen[0].peak_mag,
               without.peak_mag);
      check(longint'(acq.seen[0].peak_mag) > without.peak_mag,
            "the drift shift does not raise the peak");
    end
    env.drain();
    acq.report(1);
    env.report(0, 4);
    finish_test();
    $finish;
  end
endmodule
