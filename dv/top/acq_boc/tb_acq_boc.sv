module tb_acq_boc;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_model_acq_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;
  import csh_tb_acq_pkg::*;

  localparam int Channels = 28;
  localparam int RunMs = 13;
  localparam int Target = 4;
  localparam int TargetSat = 0;
  localparam longint HalfChip = 64'd1 <<< 31;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  csh_acq_env acq;

  // Costas carrier loop and bump-jump, code loop off, as for the side-peak channels
  // of the corner-case test
  function automatic csh_loop_cfg bump_loop();
    csh_loop_cfg cfg;
    cfg = new();
    cfg.aid = 2724;
    cfg.nom = 32'd107374182;
    cfg.enable = 1'b1;
    cfg.carr_mode = 1;
    cfg.code_en = 1'b0;
    cfg.costas = 1'b1;
    cfg.set = 0;
    cfg.bump_count = 2;
    for (int s = 0; s < 4; s++) begin
      cfg.coef_k[s] = '{2803, 600, 40, 300, 20, 840, 0};
      cfg.coef_s[s] = '{0, 4, 8, 4, 8, 0, 0};
    end
    return cfg;
  endfunction

  // code phase error of an entry against the signal, in units of 2^-32 chip
  function automatic longint phase_error(meas_entry_t e, longint r);
    sat_t s;
    longint span;
    longint truth;
    longint error;
    s = env.sats[TargetSat];
    span = (longint'(env.codes[s.code].len_m1) + 1) <<< 32;
    truth = (s.phase0 + (r - env.start_index[s.band]) * longint'(s.code_word)) % span;
    error = ((longint'(e.chip) <<< 32) | longint'(e.chip_frac)) - truth;
    if (error > span / 2) error -= span;
    if (error < -span / 2) error += span;
    return error;
  endfunction

  // a search with the BPSK replica of a BOC(1,1) signal peaks half a chip either side
  // of the code epoch, so the handed-off channel starts on a side peak of its BOC
  // replica; bump-jump must take it to the main peak with one half-chip slew
  initial begin
    csh_acq_cfg cfg;
    chan_cfg_t row;
    longint before_jump;
    longint after_jump;
    longint power_side;
    longint power_main;
    int count_side;
    int count_main;
    logic [31:0] jumps;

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
    env.set_loop(Target, bump_loop());

    row = env.sat_config(TargetSat, 0, '{128, 64, 0, -64, -128});
    check(row.code.boc, "the target row has no BOC(1,1)");
    row.loop_reset = 1'b1;
    acq.write_row(Target, row);

    cfg = acq.sat_search(env.sats[TargetSat], acq.floats[0].offset, acq.floats[0].noncoherent - 1,
                         1.023e6, 1575.42e6);
    cfg.boc = 1'b0;
    cfg.windowed = 1'b1;
    cfg.hyp_first = 1191;
    cfg.hyp_count_m1 = 63;
    cfg.handoff = 1'b1;
    cfg.ho_chan = Target;
    acq.configure(cfg);
    acq.start(cfg);

    acq.wait_records(acq.deadline(0));
    if (acq.seen.size() > 0) begin
      int dh;
      dh = int'(acq.seen[0].peak_hyp) - 1223;
      $display("peak hypothesis %0d, %0d from the epoch; floating point %0.2f rounds",
               acq.seen[0].peak_hyp, dh, acq.floats[0].lag);
      check(dh == 1 || dh == -1, $sformatf("peak hypothesis %0d is not a side peak of epoch 1223",
                                           acq.seen[0].peak_hyp));
      check(acq.seen[0].ho_result == HoStarted, "handoff not started");
      acq.check_ho_regs(acq.items[0]);
    end

    env.wait_round(longint'(acq.items[0].ho.start_index) + 5 * 40920);
    env.drain();
    env.summary();

    // entries before the jump sit half a chip off, entries after it within half a cell
    count_side = 0;
    count_main = 0;
    foreach (env.board.seen_entries[k]) begin
      meas_entry_t e;
      longint error;
      e = env.board.seen_entries[k];
      if (int'(e.chan) != Target || e.state != ChTracking || e.flags.slew_active) continue;
      error = phase_error(e, env.board.seen_entry_index[k]);
      if (error < 0) error = -error;
      if (e.slew_count == 0) begin
        check(error > HalfChip / 2 && error < 3 * HalfChip / 2,
              $sformatf("entry before the jump %0.3f chip from the signal", real'(error) / 4294967296.0));
        count_side++;
      end else begin
        check(e.slew_count == 1, $sformatf("%0d slews on the target", e.slew_count));
        check(error <= HalfChip / 2,
              $sformatf("entry after the jump %0.3f chip from the signal", real'(error) / 4294967296.0));
        count_main++;
      end
    end
    $display("target entries: %0d on the side peak, %0d after the jump", count_side, count_main);
    check(count_side > 0 && count_main > 0, "the jump was not seen in the entries");

    // prompt power rises after the jump
    power_side = 0;
    power_main = 0;
    foreach (env.chan_prompts[Target][k]) begin
      prompt_rec_t p;
      p = env.chan_prompts[Target][k];
      if (k < 2) power_side += prompt_power(p) / 2;
      if (k >= env.chan_prompts[Target].size() - 2) power_main += prompt_power(p) / 2;
    end
    check(power_main > 2 * power_side,
          $sformatf("prompt power %0d after the jump against %0d before", power_main, power_side));
    env.host.read_ok(csh_regs::loop_jumps(), jumps);
    check(jumps == 1, $sformatf("loop engine counted %0d bump-jump slews, expected 1", jumps));

    acq.report(1);
    check(acq.handoffs_started == 1, "the handoff was not seen to start");
    env.report(3, Channels * 20);
    finish_test();
    $finish;
  end
endmodule
