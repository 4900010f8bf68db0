module tb_full_load;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_regs_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam int RunMs = 5;
  localparam int Bursts = 3;
  localparam int SlewsPerBurst = 5;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;

  initial begin
    longint start_round;
    logic [31:0] value;

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * (RunMs + 4);
    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.standard_start();

    // every channel in closed loop, all started in one round on one satellite, so that every
    // lane dumps all its slots in the same round and the loop engine's credits run out
    start_round = env.start_index[0] + 20000;
    for (int c = 0; c < Channels; c++) begin
      csh_loop_cfg loop;
      chan_cfg_t cfg;
      int sat;
      sat = 0;
      loop = new();
      loop.aid = 5447;
      loop.nom = 32'd214748365;
      loop.enable = 1'b1;
      loop.carr_mode = 1 + (c % 3);
      loop.code_en = 1'b1;
      loop.costas = c[0];
      loop.set = c % 4;
      for (int s = 0; s < 4; s++) begin
        loop.coef_k[s] = '{2803 - 100 * s, 600, 40, 300, 20, 840, 10};
        loop.coef_s[s] = '{0, 4, 8, 4, 8, 0, 4};
      end
      env.set_loop(c, loop);
      cfg = env.sat_config(sat, start_round, '{128, 64, 0, -64, -128});
      cfg.loop_reset = 1'b1;
      env.commit(c, cfg);
    end
    // host slews at random cycles across bursts of dumps, so that host records meet the
    // loop, lock and integration-control records at the arbiter
    env.run_rounds(longint'(2) * 40920);
    for (int b = 0; b < Bursts; b++) begin
      longint e;
      e = env.epoch_after(0, round_now() + 200);
      env.wait_cycle(cycle_of_round(e - 1) + longint'($urandom_range(60)));
      for (int k = 0; k < SlewsPerBurst; k++) begin
        env.wait_cycles($urandom_range(SLOTS - 1));
        env.host_slew($urandom_range(Channels - 1), 1'b1, 32'sh0100_0000);
      end
      env.run_rounds(1000);
    end
    env.run_rounds(start_round + longint'(RunMs) * 40920 - round_now());
    env.drain();

    // every burst fills the loop engine's credits, so issues wait for the credit limit
    $display("loop engine input queue at most %0d dumps, at most %0d credits held",
             env.model.delivery.max_in_q, env.model.delivery.max_credits);
    $display("delivery limits in the model: forward limit held a dump in %0d cycles, credit limit held an issue in %0d cycles, %0d lock and %0d integration-control records replaced in their queues",
             env.model.delivery.forward_holds, env.model.delivery.credit_holds,
             env.model.delivery.queue_replaced[0], env.model.delivery.queue_replaced[1]);
    check(env.model.delivery.credit_holds > 0, "no issue waited for the credit limit");
    env.host.read_ok(20'(CSH_DUMPS_FORWARDED), value);
    check(value == 32'(env.model.delivery.dumps.size()),
          $sformatf("DUMPS_FORWARDED %0d, the model forwarded %0d", value, env.model.delivery.dumps.size()));

    // no update may miss its apply index under the full load
    env.check_no_late();
    env.host.read_ok(20'(CSH_LOOP_SLACK_MIN), value);
    $display("loop engine: smallest slack %0d rounds", $signed(value[15:0]));
    check($signed(value[15:0]) >= 16, "loop engine slack below the reserve of 16 rounds");
    foreach (env.board.per_chan_prompts[c]) begin
      check(env.board.per_chan_prompts[c] >= RunMs - 2,
            $sformatf("channel %0d: %0d prompt records", c, env.board.per_chan_prompts[c]));
    end
    env.report(Channels * (RunMs - 2), Channels * 10);
    finish_test();
    $finish;
  end
endmodule
