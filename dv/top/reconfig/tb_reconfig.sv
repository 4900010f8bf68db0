module tb_reconfig;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam int CommitCount = 8;
  // the requirement: a commit to a 1 ms code applies within 1 ms plus 100 cycles
  localparam longint LatencyLimit = 572_880 + 100;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  int     targets[CommitCount] = '{0, 1, 2, 3, 14, 15, 16, 17};
  longint hs_cycle[CommitCount];
  logic [7:0] old_gen[CommitCount];

  initial begin
    longint first;
    chan_cfg_t cfg[CommitCount];
    longint worst;
    int worst_chan;
    logic [1:0] resp;

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * 10;
    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.standard_start();
    env.run_rounds(2 * 40920);

    // eight re-code commits back to back, the first landing just before an epoch
    env.quiet_bus();
    $display("round %0d: next epoch of channel %0d in round %0d, model at %0d", round_now(), targets[0],
             env.next_epoch(targets[0]), env.model.next_round);
    while (env.next_epoch(targets[0]) - round_now() < 400) env.run_rounds(500);
    first = env.next_epoch(targets[0]);
    for (int k = 0; k < CommitCount; k++) begin
      cfg[k] = env.recode(env.planned(targets[k]), k);
      old_gen[k] = env.model.cand[targets[k]][0].gen;
      if (k > 0) env.write_shadow(targets[k], cfg[k]);
    end
    $display("round %0d: rows written", round_now());
    env.commit_at(targets[0], cfg[0], first, -6);
    hs_cycle[0] = env.host.last_hs_cycle;
    for (int k = 1; k < CommitCount; k++) begin
      env.host.write(csh_regs::commit(), 32'(targets[k]), resp, 4'hF, 1'b1);
      check(resp == RESP_OKAY, "commit answered with an error");
      hs_cycle[k] = env.host.last_hs_cycle;
      env.model.commit(targets[k], CmdCommit, cfg[k], env.host.last_hs_cycle - round0_cycle);
    end
    $display("round %0d: commits sent", round_now());
    env.poll_rings = 1'b1;
    env.run_rounds(3 * 40920);
    $display("round %0d: draining", round_now());
    env.drain();

    // latency from each handshake to the first sample under the new code
    worst = 0;
    worst_chan = -1;
    for (int k = 0; k < CommitCount; k++) begin
      longint apply_round;
      longint latency;
      apply_round = -1;
      foreach (env.board.seen_prompts[i]) begin
        prompt_rec_t p;
        p = env.board.seen_prompts[i];
        if (int'(p.chan) == targets[k] && p.gen == old_gen[k] + 8'd1 && apply_round < 0) begin
          apply_round = longint'(p.index) - longint'(p.samples);
        end
      end
      if (apply_round < 0) begin
        fail($sformatf("commit of channel %0d never applied", targets[k]));
        continue;
      end
      latency = cycle_of_round(apply_round) + longint'(targets[k] % 14) - hs_cycle[k];
      $display("channel %0d: commit applied in round %0d, %0d cycles after its handshake",
               targets[k], apply_round, latency);
      check(latency > 0 && latency <= LatencyLimit,
            $sformatf("commit of channel %0d took %0d cycles", targets[k], latency));
      if (latency > worst) begin
        worst = latency;
        worst_chan = targets[k];
      end
    end
    $display("worst commit latency: %0d cycles (channel %0d), limit %0d", worst, worst_chan,
             LatencyLimit);
    env.report(20, Channels * 10);
    finish_test();
    $finish;
  end
endmodule
