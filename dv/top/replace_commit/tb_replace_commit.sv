module tb_replace_commit;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;
  import csh_tb_regs_pkg::*;

  localparam int Channels = 28;
  localparam int Trials = 2;
  localparam int Chan[Trials] = '{2, 16};
  localparam int Gap[Trials] = '{60, 30};
  // code of the first commit, absent from band B
  localparam int AbsentCode = 0;
  localparam int NewTaps[TAPS] = '{-256, -128, 0, 128, 256};

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  longint  strong_power;

  function automatic longint pass_cycle(int c, longint r);
    return cycle_of_round(r) + longint'(c % SLOTS);
  endfunction

  task automatic trial(int t);
    int c;
    chan_cfg_t first;
    chan_cfg_t second;
    logic [31:0] status;
    gen_t gen_before;
    longint epoch;
    longint hs;
    longint old_power;
    int old_count;
    int new_count;
    int kept;
    prompt_rec_t all[$];

    c = Chan[t];
    env.chan_status(c, status);
    gen_before = status[15:8];
    check(status[1:0] == 2'(ChTracking), $sformatf("channel %0d not tracking", c));

    // the first commit carries a code that is not in the signal
    first = env.plan_config(env.plan_of(c));
    first.load_freq = 1'b0;
    first.code = env.codes[AbsentCode];
    for (int k = 0; k < TAPS; k++) first.code.tap_off[k] = TAP_OFF_W'(env.plan[env.plan_of(c)].tap_off[k]);
    second = env.plan_config(env.plan_of(c));
    second.load_freq = 1'b0;
    for (int k = 0; k < TAPS; k++) second.code.tap_off[k] = TAP_OFF_W'(NewTaps[k]);

    env.pause_polling();
    epoch = env.epoch_after(c, round_now() + 1500);
    env.wait_round(epoch - 2500);
    env.write_shadow(c, first);
    env.commit_write(c, first, CmdCommit, 1'b0);
    env.chan_status(c, status);
    check(status[16] && status[15:8] == gen_before,
          $sformatf("channel %0d after the first commit: status %h", c, status));
    env.write_shadow(c, second);

    // the replacing commit lands shortly before the pass of the epoch
    env.wait_cycle(pass_cycle(c, epoch) - Gap[t] - 1);
    env.commit_write(c, second);
    hs = env.host.last_hs_cycle;
    env.poll_rings = 1'b1;
    $display("trial %0d: replacing commit of channel %0d %0d cycles before its pass in epoch %0d, answered after %0d",
             t, c, pass_cycle(c, epoch) - hs, epoch, env.host.last_resp_cycle - hs);

    env.wait_round(epoch + 5 * 4092);
    env.chan_status(c, status);
    check(status[15:8] == gen_before + 8'd1 && !status[16],
          $sformatf("channel %0d generation %0d after the replacing commit, was %0d", c,
                    status[15:8], gen_before));
    env.poll();

    // records of the old generation set the power of the signal's code
    all = env.chan_prompts[c];
    old_power = 0;
    old_count = 0;
    new_count = 0;
    kept = 0;
    foreach (all[k]) begin
      if (all[k].gen == gen_before && !all[k].flags.first) begin
        old_power += prompt_power(all[k]);
        old_count++;
      end
    end
    check(old_count >= 5, $sformatf("channel %0d: %0d records before the commits", c, old_count));
    if (old_count > 0) old_power = old_power / old_count;
    strong_power = old_power;
    foreach (all[k]) begin
      if (all[k].gen == gen_before + 8'd1) begin
        new_count++;
        check(dump_first_sample(all[k]) >= epoch, $sformatf("channel %0d: new generation before the epoch: %s",
                                                            c, prompt_str(all[k])));
        check(prompt_power(all[k]) * 4 >= old_power,
              $sformatf("channel %0d: new generation record with low power (%0d, before %0d): %s", c,
                        prompt_power(all[k]), old_power, prompt_str(all[k])));
        if (dump_first_sample(all[k]) == epoch) kept++;
      end
      check(all[k].gen == gen_before || all[k].gen == gen_before + 8'd1,
            $sformatf("channel %0d: record of generation %0d: %s", c, all[k].gen, prompt_str(all[k])));
    end
    check(new_count >= 4, $sformatf("channel %0d: %0d records of the new generation", c, new_count));
    check(kept == 1, $sformatf("channel %0d: second commit did not apply at epoch %0d", c, epoch));
  endtask

  // the absent code really is absent: a channel on it shows low power
  task automatic control_channel();
    chan_cfg_t cfg;
    longint power;
    int count;
    prompt_rec_t all[$];
    cfg = env.sat_config(2, round_now() + 800, '{-128, -64, 0, 64, 128});
    cfg.code = env.codes[AbsentCode];
    env.commit(20, cfg);
    env.run_rounds(6 * 4092);
    env.poll();
    all = env.chan_prompts[20];
    count = 0;
    foreach (all[k]) begin
      count++;
      check(prompt_power(all[k]) * 8 < strong_power,
            $sformatf("absent code correlates (%0d against %0d): %s", prompt_power(all[k]),
                      strong_power, prompt_str(all[k])));
    end
    check(count >= 4, $sformatf("control channel gave %0d records", count));
  endtask

  initial begin
    logic [31:0] status;
    int guard;

    // the harness sets its band handles at time 0

    #1;

    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);

    env.prompts_may_drop = 1'b1;
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * 4;

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.bring_up(3000, 4092);
    env.start_background();
    env.start_plan();
    guard = 0;
    do begin
      env.run_rounds(500);
      env.chan_status(Chan[Trials - 1], status);
      if (++guard > 50) $fatal(1, "channels never tracked");
    end while (status[1:0] != 2'(ChTracking));
    env.run_rounds(6 * 4092);

    for (int t = 0; t < Trials; t++) trial(t);
    control_channel();

    env.drain(1000);
    env.compare_prompts();
    $display("model: %0d prompt records, %0d measurement entries compared", env.prompt_matched,
             env.board.meas_compared);
    check(env.prompt_matched >= 60 && env.board.meas_compared >= 300,
          "too few records compared with the model");
    check(env.prompt_missing == 0, $sformatf("%0d prompt records missing", env.prompt_missing));
    finish_test();
    $finish;
  end
endmodule
