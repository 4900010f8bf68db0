module tb_mit_step;
  import csh_pkg::*;
  import csh_model_mit_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam int FileMs = 8;
  localparam int BandB = 1;
  // a coarse front end, so that two steps of 14 dB stay inside the word's range
  localparam real DbPerStep = 1.0;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;

  function automatic int word_at(real ms);
    longint r;
    int word;
    r = env.start_index[BandB] + longint'(ms * 40920.0);
    word = 'h20;
    foreach (env.model.paths[BandB].agc.events[k]) begin
      if (env.model.paths[BandB].agc.events[k].round <= r) word = env.model.paths[BandB].agc.events[k].word;
    end
    return word;
  endfunction

  function automatic int lockouts_between(real from_ms, real to_ms);
    int n;
    n = 0;
    foreach (env.model.paths[BandB].agc.events[k]) begin
      agc_event_t e;
      e = env.model.paths[BandB].agc.events[k];
      if (e.lockout && e.round >= env.start_index[BandB] + longint'(from_ms * 40920.0) &&
          e.round < env.start_index[BandB] + longint'(to_ms * 40920.0)) n++;
    end
    return n;
  endfunction

  initial begin
    logic [31:0] value;
    int moved;
    int floor_before;
    int floor_after;

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * (FileMs + 6);
    env.close_agc_loop(BandB, DbPerStep);

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.set_requant(0, 12, 26, 40);
    env.set_requant(BandB, 12, 26, 40);
    env.mit_detect(BandB, 'h40, 127, 8, 16, 16);
    env.agc_setup(BandB, 1'b1, 10, 128, 40, 512);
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

    // blanking through the first step, hybrid through the second
    env.mit_swap(BandB, env.mit_bank(MitBlank), env.start_index[BandB] + 4000);
    foreach (env.plan[p]) begin
      chan_cfg_t cfg;
      longint start_round;
      start_round = env.start_index[0] + longint'(env.plan[p].start_us) * 4092 / 100;
      cfg = env.sat_config(env.plan[p].sat, start_round, env.plan[p].tap_off);
      env.commit(env.plan[p].chan, cfg);
    end
    env.wait_round(env.start_index[BandB] + 1900 * 41);
    floor_before = env.model.paths[BandB].floor_value;
    env.wait_round(env.start_index[BandB] + 3 * 40920);
    env.mit_swap(BandB, env.mit_bank(MitHybrid), env.start_index[BandB] + 4 * 40920);
    env.wait_round(env.start_index[BandB] + 4900 * 41);
    floor_after = env.model.paths[BandB].floor_value;

    env.wait_round(env.start_index[BandB] + longint'(FileMs) * 40920 - 400);
    env.drain(300);

    // every lockout and word against the model, and the loop back on its target
    env.host.read_ok(20'h02148, value);
    $display("LOCKOUTS %0d, model %0d (%0d after the first step, %0d after the second)", value,
             env.model.paths[BandB].agc.lockouts, lockouts_between(2.0, 2.5), lockouts_between(5.0, 5.5));
    check(value == 32'(env.model.paths[BandB].agc.lockouts), "LOCKOUTS differs from the model");
    check(lockouts_between(2.0, 2.5) >= 1 && lockouts_between(5.0, 5.5) >= 1,
          "a step above the blanking threshold did not lock out");
    check(lockouts_between(0.5, 1.95) == 0 && lockouts_between(3.0, 4.95) == 0 &&
          lockouts_between(6.0, 7.9) == 0, "a window locked out away from the steps");
    env.host.read_ok(csh_regs::irq_pending(), value);
    check(value[15], "agc_lockout is not pending");
    env.check_agc_words(BandB);
    moved = word_at(4.9) - word_at(1.9);
    $display("AGC word %0d before the first step, %0d before the second, %0d at the end; floor %h then %h",
             word_at(1.9), word_at(4.9), word_at(7.9), floor_before, floor_after);
    check(moved >= -16 && moved <= -12, $sformatf("the word moved %0d steps for 14 dB", moved));
    moved = word_at(7.9) - word_at(4.9);
    check(moved >= -16 && moved <= -12, $sformatf("the word moved %0d steps for the second 14 dB", moved));
    check(floor_after > floor_before / 2 && floor_after < floor_before * 2,
          "the floor did not come back to its level once the AGC had recovered");
    env.summary();
    env.report(15, Channels * (FileMs - 1) * 3);
    finish_test();
    $finish;
  end
endmodule
