module tb_commit_epoch;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  // channels 8 and 10 follow the same satellite as 9 and share its epochs
  localparam int Target = 9;
  localparam int Left = 8;
  localparam int Right = 10;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  int offsets[] = '{-60, -30, -20, -12, -4, -1, 0, 2, 5};

  initial begin
    virtual csh_band_io band_vif[];
    chan_cfg_t cfg;
    int same;

    #1;
    band_vif = new[2];
    band_vif[0] = u_harness.band_vif[0];
    band_vif[1] = u_harness.band_vif[1];
    env = new(u_harness.axil, u_harness.axi, band_vif, u_harness.misc, Channels);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * (offsets.size() + 6);
    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.standard_start();
    env.run_rounds(40920 + 20000);

    // one commit per epoch, its handshake swept across the target's pass in
    // the round where the target and both neighbours dump
    cfg = env.planned(Target);
    foreach (offsets[k]) begin
      longint epoch;
      env.quiet_bus();
      while (env.next_epoch(Target) - round_now() < 400) env.run_rounds(500);
      epoch = env.next_epoch(Target);
      check(env.next_epoch(Left) == epoch && env.next_epoch(Right) == epoch,
            "the neighbours do not share the target's epoch");
      cfg = env.recode(cfg, k);
      env.commit_at(Target, cfg, epoch, offsets[k]);
      env.poll_rings = 1'b1;
      env.run_rounds(1000);
    end
    env.run_rounds(2 * 40920);
    env.drain();

    // the neighbours saw the same samples with the same settings
    same = 0;
    begin
      prompt_rec_t left[$];
      prompt_rec_t right[$];
      foreach (env.board.seen_prompts[i]) begin
        if (int'(env.board.seen_prompts[i].chan) == Left) left.push_back(env.board.seen_prompts[i]);
        if (int'(env.board.seen_prompts[i].chan) == Right) right.push_back(env.board.seen_prompts[i]);
      end
      check(left.size() == right.size() && left.size() > offsets.size(),
            $sformatf("neighbours wrote %0d and %0d prompt records", left.size(), right.size()));
      foreach (left[i]) begin
        if (i >= right.size()) break;
        right[i].chan = left[i].chan;
        check(left[i] === right[i], $sformatf("neighbours differ:\n  %s\n  %s",
                                              prompt_str(left[i]), prompt_str(right[i])));
        same++;
      end
    end
    $display("neighbours: %0d prompt records identical", same);
    foreach (env.board.seen_prompts[i]) begin
      if (int'(env.board.seen_prompts[i].chan) == Target) begin
        $display("target %s", prompt_str(env.board.seen_prompts[i]));
      end
    end
    foreach (env.model.cand[Target][h]) begin
      $display("model history of the target that matched: %s (y applied at the epoch, n at the next)",
               env.model.cand[Target][h].tag);
    end
    env.report(30, Channels * 10);
    finish_test();
    $finish;
  end
endmodule
