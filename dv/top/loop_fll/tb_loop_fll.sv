module tb_loop_fll;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_regs_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam int Sats = 4;
  localparam int Variants = Channels / Sats;
  localparam longint Period = 4092;
  localparam int EpochPeriod = 1001;
  localparam int RunPeriods = 38;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;

  // one kind of channel: carrier mode, discriminator, gains, code loop, start offset and delay
  typedef struct {
    int carr_mode;
    bit costas;
    bit wide_fll;
    bit code_en;
    int offset_hz;
    int delay_periods;
  } variant_t;

  // channel c follows satellite c % 4 as variant c / 4
  variant_t variants[Variants] = '{
    '{3, 1'b1, 1'b0, 1'b0, 0, 0},
    '{3, 1'b1, 1'b0, 1'b0, 0, 1},
    '{3, 1'b0, 1'b0, 1'b0, 0, 0},
    '{2, 1'b1, 1'b0, 1'b0, 0, 0},
    '{2, 1'b0, 1'b0, 1'b1, 0, 0},
    '{3, 1'b1, 1'b1, 1'b0, 100, 0},
    '{2, 1'b1, 1'b1, 1'b1, 30, 0}
  };

  int loop_records[Channels];

  function automatic csh_loop_cfg loop_settings(variant_t v);
    csh_loop_cfg cfg;
    cfg = new();
    cfg.aid = 0;
    cfg.nom = 32'h4000_0000;
    cfg.enable = 1'b1;
    cfg.carr_mode = v.carr_mode;
    cfg.code_en = v.code_en;
    cfg.costas = v.costas;
    cfg.set = 0;
    cfg.bump_count = 0;
    for (int s = 0; s < 4; s++) begin
      // K1, K2, K3, KF1, KF2, KC1, KC2 as mantissa and shift
      cfg.coef_k[s] = '{2803, 600, 40, 300, 20, 840, 0};
      cfg.coef_s[s] = '{0, 4, 8, 4, 8, 0, 0};
      // about 0.06 and 0.002 of the dead-beat gain per update, so the FLL pulls in
      if (v.wide_fll) begin
        cfg.coef_k[s][3] = 65535;
        cfg.coef_s[s][3] = 0;
        cfg.coef_k[s][4] = 2000;
        cfg.coef_s[s][4] = 0;
      end
    end
    return cfg;
  endfunction

  // FLL products normalized and angled by the model, against the loop engine chapter's
  // arithmetic as the generator works it out in fll_cases.txt
  function automatic void check_fll_math();
    int fd;
    int cases;
    longint dot_sum;
    longint cross_sum;
    int costas;
    int shift;
    longint dot_norm;
    longint cross_norm;
    longint angle;
    fd = $fopen("fll_cases.txt", "r");
    if (fd == 0) $fatal(1, "fll_cases.txt is missing");
    cases = 0;
    while ($fscanf(fd, "%d %d %d %d %d %d %d", dot_sum, cross_sum, costas, shift, dot_norm, cross_norm,
                   angle) == 7) begin
      longint values[];
      int model_shift;
      longint model_angle;
      longint magnitude;
      values = new[2];
      values[0] = dot_sum;
      values[1] = cross_sum;
      model_shift = csh_loop_math::norm_shift(values, 33);
      csh_loop_math::cordic(dot_sum >>> model_shift, cross_sum >>> model_shift, costas == 0, model_angle,
                            magnitude);
      check(model_shift == shift && (dot_sum >>> model_shift) == dot_norm &&
            (cross_sum >>> model_shift) == cross_norm && model_angle == angle,
            $sformatf("FLL products %0d, %0d, costas %0d: model shift %0d, angle %0d, expected shift %0d, angle %0d",
                      dot_sum, cross_sum, costas, model_shift, model_angle, shift, angle));
      cases++;
    end
    $fclose(fd);
    $display("FLL arithmetic: %0d product pairs checked", cases);
    check(cases >= 400, $sformatf("only %0d FLL product pairs read", cases));
  endfunction

  task automatic count_records();
    logic [31:0] value;
    int total;
    total = 0;
    foreach (env.model.delivery.granted[k]) begin
      if (env.model.delivery.granted[k].source == SRC_LOOP) begin
        loop_records[int'(env.model.delivery.granted[k].upd.chan)]++;
        total++;
      end
    end
    for (int v = 0; v < Variants; v++) begin
      int n;
      n = 0;
      for (int s = 0; s < Sats; s++) n += loop_records[Sats * v + s];
      $display("variant %0d (carrier mode %0d, costas %0d, wide FLL %0d, code loop %0d, %0d Hz off): %0d loop records",
               v, variants[v].carr_mode, variants[v].costas, variants[v].wide_fll, variants[v].code_en,
               variants[v].offset_hz, n);
      for (int s = 0; s < Sats; s++) begin
        check(loop_records[Sats * v + s] >= RunPeriods - 4,
              $sformatf("channel %0d sent only %0d loop records", Sats * v + s, loop_records[Sats * v + s]));
      end
    end
    env.host.read_ok(csh_regs::loop_updates(), value);
    check(value == 32'(total), $sformatf("loop UPDATES %0d, the model sent %0d", value, total));
  endtask

  initial begin
    longint start_round;

    check_fll_math();

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd14 * Period * (RunPeriods + 8);
    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);

    env.start_band(0);
    env.start_band(1);
    env.start_background();
    env.set_requant(0, 12, 26, 40);
    env.set_lock(0, 3);
    env.set_prompts(1'b1);
    env.setup_ring(0, env.meas_ring);
    env.setup_ring(1, env.prompt_ring);
    env.host.write_ok(csh_regs::irq_enable(), 32'h3FFF);
    for (int b = 0; b < 2; b++) env.tie_band(b, 0);
    env.set_epochs(round_now() + 100, EpochPeriod);

    for (int c = 0; c < Channels; c++) env.set_loop(c, loop_settings(variants[c / Sats]));
    start_round = round_now() + 3000;
    for (int c = 0; c < Channels; c++) begin
      chan_cfg_t cfg;
      variant_t v;
      int taps[TAPS];
      v = variants[c / Sats];
      taps = '{128, 64, 0, -64, -128};
      if (v.delay_periods > 0) taps = '{256, 128, 0, -128, -256};
      cfg = env.sat_config(c % Sats, start_round + Period * v.delay_periods, taps);
      cfg.loop_reset = 1'b1;
      cfg.carr_freq = cfg.carr_freq + 32'(longint'($floor(real'(v.offset_hz) / 40.92e6 * 4294967296.0 + 0.5)));
      env.commit(c, cfg);
    end
    check(round_now() < start_round - 20, "the start commits ran past the start round");

    env.run_rounds(start_round + Period * RunPeriods - round_now());
    env.drain(600);
    count_records();
    env.check_no_late();
    check(env.model.late_passes() == 0, $sformatf("the model counts %0d late passes", env.model.late_passes()));
    env.summary();
    env.report(Channels * (RunPeriods - 4), Channels * (RunPeriods - 2) * 4);
    finish_test();
    $finish;
  end
endmodule
