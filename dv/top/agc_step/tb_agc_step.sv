module tb_agc_step;
  import csh_pkg::*;
  import csh_model_mit_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam int FileMs = 6;
  localparam real DbPerStep = 0.5;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;

  // the model's word in force at a time after the band's first sample
  function automatic int word_at(int b, real ms);
    longint r;
    int word;
    r = env.start_index[b] + longint'(ms * 40920.0);
    word = 'h20;
    foreach (env.model.paths[b].agc.events[k]) begin
      if (env.model.paths[b].agc.events[k].round <= r) word = env.model.paths[b].agc.events[k].word;
    end
    return word;
  endfunction

  // a level step of step_db must move the settled word by -step_db / DbPerStep, within 2
  function automatic void settled_move(int b, real before_ms, real after_ms, real step_db);
    int moved;
    int expected;
    moved = word_at(b, after_ms) - word_at(b, before_ms);
    expected = int'(-step_db / DbPerStep);
    $display("band %0d: word %0d at %.1f ms, %0d at %.1f ms, moved %0d for a step of %.1f dB", b,
             word_at(b, before_ms), before_ms, word_at(b, after_ms), after_ms, moved, step_db);
    check(moved >= expected - 2 && moved <= expected + 2,
          $sformatf("band %0d: the AGC moved %0d steps for a step of %.1f dB", b, moved, step_db));
  endfunction

  initial begin
    logic [31:0] value;

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * (FileMs + 6);
    env.close_agc_loop(0, DbPerStep);
    env.close_agc_loop(1, DbPerStep);

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.set_requant(0, 12, 26, 40);
    env.set_requant(1, 12, 26, 40);
    env.agc_setup(0, 1'b1, 10, 128, 40, 2048);
    env.agc_setup(1, 1'b1, 10, 128, 40, 2048);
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
    foreach (env.plan[p]) begin
      chan_cfg_t cfg;
      longint start_round;
      start_round = env.start_index[0] + longint'(env.plan[p].start_us) * 4092 / 100;
      cfg = env.sat_config(env.plan[p].sat, start_round, env.plan[p].tap_off);
      env.commit(env.plan[p].chan, cfg);
    end

    env.wait_round(env.start_index[0] + longint'(FileMs) * 40920 - 400);
    env.drain(300);

    // the words at the port, the words of the model and the settled moves
    for (int b = 0; b < 2; b++) begin
      env.check_agc_words(b);
      env.host.read_ok(20'h02000 + 20'(32'h100 * b + 'h4C), value);
      $display("band %0d: AGC_ACC %h, model %h after %0d windows", b, value, env.model.paths[b].agc.acc,
               env.model.paths[b].agc.windows);
    end
    settled_move(0, 1.95, 3.95, -6.0);
    settled_move(0, 3.95, 5.9, 9.0);
    settled_move(1, 2.45, 4.45, 6.0);
    settled_move(1, 4.45, 5.9, -9.0);
    env.summary();
    env.report(8, Channels * (FileMs - 1) * 3);
    finish_test();
    $finish;
  end
endmodule
