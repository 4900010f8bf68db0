module tb_disable_cases;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;
  import csh_tb_regs_pkg::*;

  localparam int Channels = 28;
  localparam int LateChan = 4;
  localparam int ArmedChan = 5;
  localparam int FrozenChan = 16;
  localparam int PrerollChan = 17;
  localparam int PlainChan = 0;
  localparam int Taps[TAPS] = '{-128, -64, 0, 64, 128};

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;

  function automatic int sat_of(int c);
    return env.plan[env.plan_of(c)].sat;
  endfunction

  task automatic status_of(int c, output chan_state_e state, output gen_t gen,
                           output logic pending);
    logic [31:0] status;
    env.chan_status(c, status);
    state = chan_state_e'(status[1:0]);
    gen = status[15:8];
    pending = status[16];
  endtask

  task automatic expect_state(int c, chan_state_e state, gen_t gen, string what);
    chan_state_e got_state;
    gen_t got_gen;
    logic got_pending;
    status_of(c, got_state, got_gen, got_pending);
    check(got_state == state && got_gen == gen,
          $sformatf("%s: channel %0d in state %0d generation %0d, expected %0d generation %0d", what,
                    c, got_state, got_gen, state, gen));
  endtask

  function automatic int prompt_count(int c);
    return env.chan_prompts.exists(c) ? env.chan_prompts[c].size() : 0;
  endfunction

  // a start index already in the past starts the channel at its next pass, late
  task automatic late_start();
    chan_cfg_t cfg;
    logic [31:0] data;
    env.host.write_ok(csh_regs::irq_pending(), 32'h3FFF);
    cfg = env.sat_config(0, round_now() - 2000, Taps);
    env.commit(LateChan, cfg);
    $display("late commit: handshake cycle %0d, answer cycle %0d, round 0 at cycle %0d, slot %0d",
             env.host.last_hs_cycle, env.host.last_resp_cycle, round0_cycle, LateChan % SLOTS);
    env.wait_cycles(30);
    expect_state(LateChan, ChPreroll, 8'd1, "start index in the past");
    env.host.read_ok(csh_regs::irq_pending(), data);
    check(|(data & CSH_IRQ_COMMIT_ERROR), "no commit_error interrupt for a late start");
    check(u_harness.misc.irq[IrqErrors] === 1'b1, "irq_o of the error group low after a late start");
    env.read_value(20'(CSH_LATE_START), 32'd1, '1, "LATE_START");
  endtask

  // disable now on an armed channel
  task automatic disable_armed();
    chan_cfg_t cfg;
    longint start_round;
    int earlier;
    start_round = round_now() + 12000;
    cfg = env.sat_config(0, start_round, Taps);
    env.commit(ArmedChan, cfg);
    env.wait_cycles(30);
    expect_state(ArmedChan, ChArmed, 8'd0, "commit with a later start");
    env.commit(ArmedChan, cfg, CmdDisableNow);
    env.wait_cycles(30);
    expect_state(ArmedChan, ChIdle, 8'd0, "disable now while armed");
    earlier = prompt_count(ArmedChan);
    env.wait_round(start_round + 8000);
    expect_state(ArmedChan, ChIdle, 8'd0, "start index of the dropped commit passed");
    check(prompt_count(ArmedChan) == earlier, "prompt records from a disabled channel");
  endtask

  // code_freq 0 holds a tracking channel off its next epoch; disable now still stops it
  task automatic disable_frozen();
    chan_cfg_t cfg;
    chan_state_e state;
    gen_t gen;
    logic pending;
    int guard;
    int count;
    longint hs_round;
    longint resp_round;
    prompt_rec_t last;

    status_of(FrozenChan, state, gen, pending);
    check(state == ChTracking, $sformatf("channel %0d not tracking", FrozenChan));
    cfg = env.plan_config(env.plan_of(FrozenChan));
    cfg.code_freq = 32'd0;
    cfg.load_freq = 1'b1;
    env.commit(FrozenChan, cfg);
    guard = 0;
    do begin
      env.run_rounds(200);
      status_of(FrozenChan, state, gen, pending);
      if (++guard > 100) $fatal(1, "commit of code_freq 0 never applied");
    end while (pending);
    check(state == ChTracking && gen == 8'd2,
          $sformatf("code_freq 0 commit: state %0d generation %0d", state, gen));
    env.run_rounds(2000);
    count = prompt_count(FrozenChan);
    env.run_rounds(10000);
    expect_state(FrozenChan, ChTracking, 8'd2, "code_freq 0");
    check(prompt_count(FrozenChan) == count, "dumps from a channel whose code does not move");

    env.commit(FrozenChan, cfg, CmdDisableNow);
    hs_round = (env.host.last_hs_cycle - round0_cycle) / SLOTS;
    resp_round = (env.host.last_resp_cycle - round0_cycle) / SLOTS;
    env.wait_cycles(30);
    expect_state(FrozenChan, ChIdle, 8'd2, "disable now on a tracking channel with code_freq 0");
    env.run_rounds(400);
    check(prompt_count(FrozenChan) == count + 1, "no truncated dump at disable now");
    if (prompt_count(FrozenChan) == count + 1) begin
      last = env.chan_prompts[FrozenChan][count];
      check(last.flags.truncated && last.gen == 8'd2 &&
            longint'(last.index) >= hs_round && longint'(last.index) <= resp_round + 1,
            $sformatf("dump at disable now: %s, commit between rounds %0d and %0d",
                      prompt_str(last), hs_round, resp_round));
      check(last.samples > 12000, $sformatf("dump at disable now holds %0d samples", last.samples));
    end
  endtask

  // code_freq 0 from the start keeps a channel in pre-roll
  task automatic disable_preroll();
    chan_cfg_t cfg;
    cfg = env.sat_config(sat_of(2), round_now() + 100, Taps);
    cfg.code_freq = 32'd0;
    env.commit(PrerollChan, cfg);
    env.run_rounds(3000);
    expect_state(PrerollChan, ChPreroll, 8'd1, "code_freq 0 from the start");
    env.commit(PrerollChan, cfg, CmdDisableNow);
    env.wait_cycles(30);
    expect_state(PrerollChan, ChIdle, 8'd1, "disable now in pre-roll");
  endtask

  task automatic disable_plain();
    int count;
    count = prompt_count(PlainChan);
    env.commit(PlainChan, env.plan_config(env.plan_of(PlainChan)), CmdDisableNow);
    env.wait_cycles(30);
    expect_state(PlainChan, ChIdle, 8'd1, "disable now while tracking");
    env.run_rounds(400);
    check(prompt_count(PlainChan) == count + 1, "disable now while tracking gave no single dump");
    if (prompt_count(PlainChan) == count + 1) begin
      check(env.chan_prompts[PlainChan][count].flags.truncated, "dump at disable now not truncated");
    end
  endtask

  // the disabled channel starts again without a core reset
  task automatic restart_frozen();
    chan_cfg_t cfg;
    int count;
    cfg = env.sat_config(sat_of(FrozenChan), round_now() + 1500, Taps);
    count = prompt_count(FrozenChan);
    env.commit(FrozenChan, cfg);
    env.run_rounds(20000);
    expect_state(FrozenChan, ChTracking, 8'd3, "restart after disable now");
    check(prompt_count(FrozenChan) >= count + 3, "restarted channel gave too few dumps");
  endtask

  // the first entry of the late channel after its start carries late_start, and only that one
  function automatic void late_flag_seen();
    int flagged;
    int first;
    flagged = 0;
    first = -1;
    foreach (env.meas_log[k]) begin
      meas_entry_t e;
      e = env.meas_log[k].entry[LateChan];
      if (first < 0 && e.state != ChIdle) first = k;
      if (e.flags.late_start) begin
        flagged++;
        check(k == first, $sformatf("late_start in record %0d, the channel started before record %0d", k,
                                    first));
      end
      for (int c = 0; c < Channels; c++) begin
        if (c != LateChan && env.meas_log[k].entry[c].flags.late_start)
          fail($sformatf("late_start on channel %0d", c));
      end
    end
    check(flagged == 1, $sformatf("late_start in %0d entries", flagged));
  endfunction

  initial begin
    int guard;
    logic [31:0] status;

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
      env.chan_status(FrozenChan, status);
      if (++guard > 50) $fatal(1, "channel %0d never tracked", FrozenChan);
    end while (status[1:0] != 2'(ChTracking));

    $display("%0d: late_start in round %0d", cycle, round_now());
    late_start();
    $display("%0d: disable_armed in round %0d", cycle, round_now());
    disable_armed();
    $display("%0d: disable_frozen in round %0d", cycle, round_now());
    disable_frozen();
    $display("%0d: disable_preroll in round %0d", cycle, round_now());
    disable_preroll();
    $display("%0d: disable_plain in round %0d", cycle, round_now());
    disable_plain();
    $display("%0d: restart_frozen in round %0d", cycle, round_now());
    restart_frozen();

    env.drain(1000);
    env.compare_prompts();
    $display("model: %0d prompt records, %0d measurement entries compared", env.prompt_matched,
             env.board.meas_compared);
    check(env.prompt_matched >= 60 && env.board.meas_compared >= 400,
          "too few records compared with the model");
    check(env.prompt_missing == 0, $sformatf("%0d prompt records missing", env.prompt_missing));
    env.read_value(20'(CSH_LATE_START), 32'd1, '1, "LATE_START at the end");
    late_flag_seen();
    finish_test();
    $finish;
  end
endmodule
