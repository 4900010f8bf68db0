module tb_acq_e6_full;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_model_acq_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;
  import csh_tb_acq_pkg::*;

  localparam int Channels = 28;
  localparam int RunMs = 11;
  localparam int TargetSat = 0;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  csh_acq_env acq;

  // a search over every hypothesis of the 10,230-chip code whose chips 8,190 on come
  // from the second segment, with 1-bit snapshot storage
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
    env.set_epochs(env.start_index[0] + 6000, 40920);

    check(env.codes[env.sats[TargetSat].code].seg_en &&
          env.codes[env.sats[TargetSat].code].seg_chip == 14'd8190, "the code has no second segment");
    cfg = acq.sat_search(env.sats[TargetSat], acq.floats[0].offset, acq.floats[0].noncoherent - 1,
                         10.23e6, 1176.45e6);
    cfg.windowed = 1'b0;
    acq.configure(cfg);
    acq.start(cfg);

    acq.wait_records(acq.deadline(0, 8 * 40920));
    if (acq.items[0].done) begin
      $display("%0d cycles from the last captured round to acq_done, the search core's rule gives %0d plus its fill",
               acq.items[0].done_cycle - cycle_of_round(acq.capture_end(acq.items[0])), 2558 * 8 * 128);
    end
    if (acq.seen.size() > 0) begin
      check(acq.seen[0].flags.narrow && !acq.seen[0].flags.windowed, "record flags");
      check(acq.seen[0].cell_count == 24'(81 * 20460), "not every hypothesis was searched");
      check(acq.seen[0].peak_hyp == 16'd2357, $sformatf("hypothesis %0d reported, 2357 expected",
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
