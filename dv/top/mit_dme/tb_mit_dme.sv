module tb_mit_dme;
  import csh_pkg::*;
  import csh_model_mit_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam int FileMs = 12;
  localparam int BandB = 1;
  localparam real SampleRate = 40.92e6;
  localparam real Pi = 3.14159265358979323846;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;

  // iirnotch coefficients at a centre frequency and bandwidth, as G and K
  function automatic void notch_at(csh_mit_bank bank, int j, real freq_hz, real width_hz);
    real g;
    real c;
    g = 1.0 / (1.0 + $tan(Pi * width_hz / SampleRate));
    c = $cos(2.0 * Pi * freq_hz / SampleRate);
    bank.en[j] = 1'b1;
    bank.g[j] = int'($floor(g * 32768.0 + 0.5));
    bank.k[j] = csh_model::round_away(-2.0 * g * c * 16384.0);
  endfunction

  function automatic csh_mit_bank hybrid_bank();
    csh_mit_bank bank;
    bank = env.mit_bank(MitHybrid);
    bank.step = 3;
    // notch 0 starts off the tone and adapts onto it, the others sit on the beacons
    notch_at(bank, 0, 2.5e6, 200.0e3);
    notch_at(bank, 1, 1.55e6, 500.0e3);
    notch_at(bank, 2, 6.45e6, 500.0e3);
    notch_at(bank, 3, 8.55e6, 500.0e3);
    bank.adapt[0] = 1'b1;
    return bank;
  endfunction

  initial begin
    csh_mit_bank bank;
    longint blanked_b;
    longint blanked_a;

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * (FileMs + 6);

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.set_requant(0, 12, 26, 40);
    env.set_requant(BandB, 12, 26, 40);
    env.mit_detect(BandB, 'h40, 127, 8, 16, 16);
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

    // blanking from before the channels start, hybrid from 4 ms, notch from 8 ms
    env.mit_swap(BandB, env.mit_bank(MitBlank), env.start_index[BandB] + 4000);
    foreach (env.plan[p]) begin
      chan_cfg_t cfg;
      longint start_round;
      start_round = env.start_index[0] + longint'(env.plan[p].start_us) * 4092 / 100;
      cfg = env.sat_config(env.plan[p].sat, start_round, env.plan[p].tap_off);
      env.commit(env.plan[p].chan, cfg);
    end
    env.wait_round(env.start_index[BandB] + 3 * 40920);
    env.mit_swap(BandB, hybrid_bank(), env.start_index[BandB] + 4 * 40920);
    env.wait_round(env.start_index[BandB] + 7 * 40920);
    bank = hybrid_bank();
    bank.mode = MitNotch;
    bank.load[0] = 1'b0;
    env.mit_swap(BandB, bank, env.start_index[BandB] + 8 * 40920 + 77);

    // past the end of the files, so the counters hold still
    env.wait_round(env.start_index[BandB] + longint'(FileMs) * 40920 + 2000);
    env.drain();
    env.mit_counters(BandB);

    blanked_a = 0;
    blanked_b = 0;
    foreach (env.board.seen_entries[k]) begin
      meas_entry_t e;
      e = env.board.seen_entries[k];
      if (int'(e.chan) == 0) blanked_a += longint'(e.blanked);
      if (int'(e.chan) == 1 || int'(e.chan) == 2 || int'(e.chan) == 17) blanked_b += longint'(e.blanked);
    end
    $display("blanked samples in the entries: band A channel %0d, band B channels %0d", blanked_a,
             blanked_b);
    check(blanked_a == 0, "a band A channel counted blanked samples");
    check(blanked_b > 1000, "band B channels counted almost no blanked samples");
    check(env.model.paths[BandB].swaps == 3, "the model did not take three swaps");
    env.summary();
    env.report(30, Channels * FileMs * 3);
    finish_test();
    $finish;
  end
endmodule
