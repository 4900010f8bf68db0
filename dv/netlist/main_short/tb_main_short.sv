module tb_main_short;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  // the main path's sequence, shortened for the netlist, with the channels started at 30 to 80 us
  localparam int RunUs = 1300;
  localparam int SlewUs = 700;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;

  // closed loops on the first channels of the plan, open loops on the rest
  function automatic csh_loop_cfg loop_settings(int index, sat_t s, code_cfg_t code);
    csh_loop_cfg cfg;
    bit fast_code;
    cfg = new();
    fast_code = (code.len_m1 > 14'd1500);
    cfg.aid = fast_code ? 5447 : 2724;
    cfg.nom = fast_code ? 32'd214748365 : 32'd107374182;
    cfg.enable = (index < 3);
    cfg.carr_mode = (index == 2) ? 2 : 1;
    cfg.code_en = 1'b1;
    cfg.costas = (index == 1);
    cfg.set = index % 4;
    cfg.bump_count = (index == 0) ? 4 : 0;
    for (int set = 0; set < 4; set++) begin
      // K1, K2, K3, KF1, KF2, KC1, KC2 as mantissa and shift
      cfg.coef_k[set] = '{2803, 600, 40, 300, 20, 840, 0};
      cfg.coef_s[set] = '{0, 4, 8, 4, 8, 0, 0};
      cfg.coef_k[set][0] += 16 * set;
    end
    return cfg;
  endfunction

  // progress of the slow netlist run
  initial begin
    forever begin
      repeat (50_000) @(posedge u_harness.clk);
      $display("cycle %0d, round %0d", csh_tb_pkg::cycle, csh_tb_pkg::round_now());
      $fflush();
    end
  end

  initial begin
    longint first_epoch;
    int index;

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd573 * (RunUs + 4000);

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
    env.set_intcfg(0, 2, 0, 1'b1);
    env.set_intcfg(6, 4, 3, 1'b1);
    env.setup_ring(0, env.meas_ring);
    env.setup_ring(1, env.prompt_ring);
    env.host.write_ok(csh_regs::irq_enable(), 32'h3FFF);
    env.tie_band(0, 0);
    env.tie_band(1, 0);
    first_epoch = env.start_index[0] + 6000;
    env.set_epochs(first_epoch, 10230);

    index = 0;
    foreach (env.plan[p]) begin
      sat_t s;
      s = env.sats[env.plan[p].sat];
      env.set_loop(env.plan[p].chan, loop_settings(index, s, env.codes[s.code]));
      index++;
    end
    foreach (env.plan[p]) begin
      chan_cfg_t cfg;
      longint start_round;
      start_round = env.start_index[0] + longint'(env.plan[p].start_us) * 4092 / 100;
      cfg = env.sat_config(env.plan[p].sat, start_round, env.plan[p].tap_off);
      cfg.loop_reset = 1'b1;
      env.commit(env.plan[p].chan, cfg);
    end

    env.run_rounds(longint'(RunUs - SlewUs) * 4092 / 100);

    // commanded slews of both signs on open-loop channels
    env.quiet_bus();
    env.host_slew(3, 1'b0, 5033165);
    env.host_slew(5, 1'b0, -3355443);
    env.host_slew(6, 1'b1, 32'sh4000_0000);
    env.poll_rings = 1'b1;
    env.run_rounds(longint'(SlewUs) * 4092 / 100);
    env.drain();
    env.check_no_late();
    env.summary();
    // channels 0 and 2 close a dump in the run, and five epochs fall in it
    env.report(2, Channels * 5);
    finish_test();
    $finish;
  end
endmodule
