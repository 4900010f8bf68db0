module tb_mit_swap;
  import csh_pkg::*;
  import csh_model_mit_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam int FileMs = 8;
  localparam int BandB = 1;
  localparam real SampleRate = 40.92e6;
  localparam real Pi = 3.14159265358979323846;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  longint points[$];

  function automatic void notch_at(csh_mit_bank bank, int j, real freq_hz, real width_hz);
    real g;
    real c;
    g = 1.0 / (1.0 + $tan(Pi * width_hz / SampleRate));
    c = $cos(2.0 * Pi * freq_hz / SampleRate);
    bank.en[j] = 1'b1;
    bank.g[j] = int'($floor(g * 32768.0 + 0.5));
    bank.k[j] = csh_model::round_away(-2.0 * g * c * 16384.0);
  endfunction

  // the pulse pair must really lie across the swapped epoch
  task automatic check_straddle(longint epoch);
    int around;
    env.wait_round(epoch + 200);
    around = 0;
    for (longint m = epoch - 8; m < epoch + 8; m++) begin
      if (env.model.paths[BandB].flag_pulse.exists(m + env.model.paths[BandB].pre) &&
          env.model.paths[BandB].flag_pulse[m + env.model.paths[BandB].pre]) around++;
    end
    $display("epoch %0d: %0d of 16 samples around it flagged as pulse, mode %0d before and %0d from it", epoch,
             around, env.model.paths[BandB].mode_of[epoch - 1], env.model.paths[BandB].mode_of[epoch]);
    check(around == 16, $sformatf("only %0d of 16 samples around the epoch at %0d flagged", around, epoch));
  endtask

  task automatic read_points();
    int fd;
    longint k;
    fd = $fopen("swap_points.txt", "r");
    if (fd == 0) $fatal(1, "swap_points.txt is missing");
    while ($fscanf(fd, "%d", k) == 1) points.push_back(k);
    $fclose(fd);
    if (points.size() != 2) $fatal(1, "%0d swap points", points.size());
  endtask

  initial begin
    csh_mit_bank bank;
    logic [31:0] status;
    longint epoch_sample[2];

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    read_points();
    env.watchdog_limit = 64'd572_880 * (FileMs + 6);

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.set_requant(0, 12, 26, 40);
    env.set_requant(BandB, 12, 26, 40);
    env.mit_detect(BandB, 'h40, 127, 8, 12, 20);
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
    foreach (points[k]) epoch_sample[k] = env.start_index[BandB] + points[k];

    env.mit_swap(BandB, env.mit_bank(MitBlank), env.start_index[BandB] + 4000);
    foreach (env.plan[p]) begin
      chan_cfg_t cfg;
      longint start_round;
      start_round = env.start_index[0] + longint'(env.plan[p].start_us) * 4092 / 100;
      cfg = env.sat_config(env.plan[p].sat, start_round, env.plan[p].tap_off);
      env.commit(env.plan[p].chan, cfg);
    end

    // blank to hybrid with new notch coefficients, one swap on the sample of a code
    // epoch that a pulse pair straddles
    env.wait_round(epoch_sample[0] - 20000);
    bank = env.mit_bank(MitHybrid);
    bank.step = 2;
    notch_at(bank, 0, 2.0e6, 300.0e3);
    notch_at(bank, 1, 3.0e6, 500.0e3);
    bank.adapt[0] = 1'b1;
    env.mit_swap(BandB, bank, epoch_sample[0]);
    check_straddle(epoch_sample[0]);

    // hybrid back to blank on the next straddled epoch, notch 0 keeping its K
    env.wait_round(epoch_sample[1] - 20000);
    bank.mode = MitBlank;
    bank.load[0] = 1'b0;
    env.mit_swap(BandB, bank, epoch_sample[1]);
    check_straddle(epoch_sample[1]);

    // notch mode off any epoch
    env.wait_round(epoch_sample[1] + 20000);
    bank.mode = MitNotch;
    env.mit_swap(BandB, bank, epoch_sample[1] + 40000);

    env.wait_round(env.start_index[BandB] + longint'(FileMs) * 40920 + 2000);
    env.drain();
    env.mit_counters(BandB);
    env.host.read_ok(csh_regs::mitigation(BandB, 'h00), status);
    $display("band B mitigation STATUS %h", status);
    check(status[2] == 1'b0, "a swap was taken late");
    check(status[5:4] == 2'(MitNotch), $sformatf("mode %0d after the last swap", status[5:4]));

    env.summary();
    env.report(20, Channels * FileMs * 3);
    finish_test();
    $finish;
  end
endmodule
