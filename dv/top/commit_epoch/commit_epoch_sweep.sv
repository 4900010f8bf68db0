module tb_commit_epoch_sweep #(
  parameter int FirstPosition = 0,
  parameter int Positions = 28
);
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
  // The full sweep puts the handshakes on 28 consecutive cycles around the last one whose
  // commit the pass before the epoch still sees: the take cycle must come at least five
  // cycles after the handshake and in one of the two slots before the channel's head cycle,
  // so the commit applies at the epoch when the handshake is at least 20 cycles before the
  // epoch's pass. The sweep is run in parts, each from FirstPosition on with the offsets and
  // codes those positions have in the whole sweep.
  localparam int FirstOffset = -34;
  localparam int LastAtEpoch = -20;
  int offsets[Positions];
  longint epochs[Positions];
  logic [7:0] gens[Positions];

  initial begin
    chan_cfg_t cfg;
    int same;

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * (2 * Positions + 12);
    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.standard_start();
    env.run_rounds(40920 + 20000);

    // each re-code picks its code from the one before, so the earlier positions' codes
    // are worked out without committing them
    cfg = env.planned(Target);
    for (int k = 0; k < FirstPosition; k++) cfg = env.recode(cfg, k);

    // one commit per epoch, its handshake swept across the target's pass in
    // the round where the target and both neighbours dump
    foreach (offsets[k]) begin
      longint epoch;
      offsets[k] = FirstOffset + FirstPosition + k;
      env.quiet_bus();
      while (env.next_epoch(Target) - round_now() < 400) env.run_rounds(500);
      epoch = env.next_epoch(Target);
      check(env.next_epoch(Left) == epoch && env.next_epoch(Right) == epoch,
            "the neighbours do not share the target's epoch");
      epochs[k] = epoch;
      gens[k] = env.model.cand[Target][0].gen;
      cfg = env.recode(cfg, FirstPosition + k);
      env.commit_at(Target, cfg, epoch, offsets[k]);
      env.poll_rings = 1'b1;
      // the next commit waits until this one has applied, so that it never replaces it
      env.run_rounds(1000);
      while (env.model.cand[Target][0].commit_valid) env.run_rounds(1000);
    end
    env.run_rounds(2 * 40920);
    env.drain();

    // the block's own records give the epoch of each commit, by the rule above
    foreach (offsets[k]) begin
      bit found;
      bit applied;
      found = 1'b0;
      applied = 1'b0;
      foreach (env.board.seen_prompts[i]) begin
        prompt_rec_t p;
        p = env.board.seen_prompts[i];
        if (int'(p.chan) == Target && dump_first_sample(p) == epochs[k]) begin
          found = 1'b1;
          applied = p.gen != gens[k];
        end
      end
      check(found, $sformatf("no prompt record of the target starts at epoch %0d", epochs[k]));
      check(applied == (offsets[k] <= LastAtEpoch),
            $sformatf("handshake %0d cycles from the pass of epoch %0d: commit %s that epoch",
                      offsets[k], epochs[k], applied ? "applied at" : "did not apply at"));
      $display("handshake %0d cycles from the pass of epoch %0d: applied %s", offsets[k], epochs[k],
               applied ? "there" : "at the next epoch");
    end

    // the neighbours saw the same samples with the same settings
    same = 0;
    begin
      prompt_rec_t left[$];
      prompt_rec_t right[$];
      foreach (env.board.seen_prompts[i]) begin
        if (int'(env.board.seen_prompts[i].chan) == Left) left.push_back(env.board.seen_prompts[i]);
        if (int'(env.board.seen_prompts[i].chan) == Right) right.push_back(env.board.seen_prompts[i]);
      end
      check(left.size() == right.size() && left.size() > Positions,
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
    env.report(30, Channels * 10);
    finish_test();
    $finish;
  end
endmodule
