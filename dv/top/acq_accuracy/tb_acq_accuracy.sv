module tb_acq_accuracy;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_model_acq_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;
  import csh_tb_acq_pkg::*;

  localparam int Channels = 28;
  localparam int RunMs = 15;
  localparam int Searches = 4;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  csh_acq_env acq;

  // hypothesis of each satellite's code epoch; the signals put the epoch 1.5, -2.5,
  // 3.5 and -3.5 rounds from it and their carriers 60, -80, -40 and 95 Hz from a bin
  int epoch_hyp[Searches] = '{1091, 311, 3500, 2222};

  initial begin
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
    env.tie_band(0, 0);
    env.tie_band(1, 0);
    env.set_epochs(env.start_index[0] + 6000, 40920);

    for (int k = 0; k < Searches; k++) begin
      csh_acq_cfg cfg;
      cfg = acq.sat_search(env.sats[k], acq.floats[k].offset, acq.floats[k].noncoherent - 1,
                           2.046e6, 1561.098e6);
      cfg.windowed = 1'b1;
      cfg.hyp_first = epoch_hyp[k] - 32;
      cfg.hyp_count_m1 = 63;
      acq.configure(cfg);
      acq.start(cfg);
      acq.wait_records(acq.deadline(k));
      if (acq.seen.size() > k) begin
        acq.check_float(acq.seen[k], cfg, acq.floats[k], 0.0);
        check(acq.seen[k].peak_hyp == 16'(epoch_hyp[k]),
              $sformatf("search %0d: hypothesis %0d, the signal's epoch is at %0d", k,
                        acq.seen[k].peak_hyp, epoch_hyp[k]));
        check(acq.seen[k].flags.detected, $sformatf("search %0d did not detect", k));
      end
      acq.check_irq(1'b0);
    end
    env.drain();
    acq.report(Searches);
    env.report(0, Channels * 10);
    finish_test();
    $finish;
  end
endmodule
