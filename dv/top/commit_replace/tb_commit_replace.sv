module tb_commit_replace;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  // channel 9 sits between two planned channels of lane 0, and 14 and 27 take the
  // commit in the slots that straddle a round boundary
  localparam int Swept = 9;
  localparam int Edges = 2;
  localparam int EdgeChan[Edges] = '{14, 27};
  // the handshakes sweep the two rounds of cycles up to the pass of an epoch round
  localparam int FirstOffset = -27;
  localparam int Positions = 28;
  localparam int EdgeFirst[2] = '{-20, -19};
  // 18 chips at the largest word whose period is not below 255 samples. The period
  // exceeds 255 samples by under 10^-7 of a sample, so every period of the run holds 255.
  localparam int Chips = 18;
  localparam int PeriodSamples = 255;
  localparam logic [31:0] CodeWord = 32'h1212_1212;
  localparam int Variants = 3;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  typedef struct {
    int     chan;
    int     first_offset;
    int     second_offset;
    longint epoch;
    longint first_epoch;
    longint second_epoch;
    bit     replaced;
  } outcome_t;

  csh_env env;
  outcome_t outcomes[$];
  int variant[int];

  // a truncated C/A code; the variants differ in the first register's start state
  function automatic chan_cfg_t variant_config(int v, longint start_round);
    chan_cfg_t cfg;
    logic [9:0] starts[Variants];
    starts = '{10'h3FF, 10'h155, 10'h2AA};
    cfg = '0;
    cfg.code = env.codes[0];
    cfg.code.len_m1 = CHIP_W'(Chips - 1);
    cfg.code.lfsr[0].init0 = LFSR_W'(starts[v]);
    for (int k = 0; k < TAPS; k++) cfg.code.tap_off[k] = TAP_OFF_W'(64 * (k - 2));
    cfg.band = '0;
    cfg.load_freq = 1'b1;
    cfg.carr_freq = 32'd209_924;
    cfg.code_freq = CodeWord;
    cfg.start_index = INDEX_W'(start_round);
    return cfg;
  endfunction

  function automatic longint pass_cycle(int c, longint r);
    return cycle_of_round(r) + longint'(c % SLOTS);
  endfunction

  // first epoch after the pass of round r, on the grid of epoch e
  function automatic longint epoch_after_pass(longint e, longint r);
    longint periods;
    periods = (r + 1 - e + PeriodSamples - 1) / PeriodSamples;
    if (r + 1 - e <= 0) periods = -((e - r - 1) / PeriodSamples);
    return e + periods * PeriodSamples;
  endfunction

  task automatic start_channel(int c);
    chan_cfg_t cfg;
    cfg = variant_config(0, round_now() + 300);
    env.commit(c, cfg);
    variant[c] = 0;
  endtask

  // COMMIT write of a shadow row written earlier, its handshake offset cycles from the
  // channel's pass in round r
  task automatic commit_write_at(int c, chan_cfg_t cfg, longint r, int offset);
    longint target;
    logic [1:0] resp;
    target = pass_cycle(c, r) + longint'(offset);
    if (cycle >= target - 2) begin
      fail($sformatf("commit of channel %0d for round %0d set up too late", c, r));
      return;
    end
    while (cycle < target - 1) @(posedge env.host.vif.clk);
    env.host.write(csh_regs::commit(), 32'(c), resp, 4'hF, 1'b1);
    check(resp == RESP_OKAY, $sformatf("commit of channel %0d answered %0d", c, resp));
    env.model.commit(c, CmdCommit, cfg, env.host.last_hs_cycle - round0_cycle);
    check(env.host.last_hs_cycle == target,
          $sformatf("channel %0d: handshake %0d cycles from the pass of round %0d, wanted %0d", c,
                    env.host.last_hs_cycle - pass_cycle(c, r), r, offset));
  endtask

  // a commit and a replacing one, the first offset cycles from the pass of an epoch
  // round and the second from the pass one period later; the next trial starts two
  // periods after the second, when either commit has applied
  task automatic trial(int c, int first_offset, int second_offset, inout longint epoch);
    outcome_t x;
    chan_cfg_t first;
    chan_cfg_t second;
    longint first_seen;
    longint second_seen;
    int v;

    // Both rows load the running words, because a row with load_freq clear on this code
    // is refused.
    v = variant[c];
    first = variant_config((v + 1) % Variants, 0);
    second = variant_config((v + 2) % Variants, 0);

    env.write_shadow(c, first);
    commit_write_at(c, first, epoch, first_offset);
    first_seen = csh_model::take_round_of(c, env.host.last_hs_cycle - round0_cycle);
    env.write_shadow(c, second);
    commit_write_at(c, second, epoch + PeriodSamples, second_offset);
    second_seen = csh_model::take_round_of(c, env.host.last_hs_cycle - round0_cycle);

    // the rule: each commit applies at the first epoch after the pass that sees it, and
    // the second replaces the first only when the pass that ends the period before the
    // first's epoch sees the second as well
    x.chan = c;
    x.first_offset = first_offset;
    x.second_offset = second_offset;
    x.epoch = epoch;
    x.first_epoch = epoch_after_pass(epoch, first_seen);
    x.second_epoch = epoch_after_pass(epoch, second_seen);
    x.replaced = second_seen < x.first_epoch;
    outcomes.push_back(x);
    variant[c] = (v + 2) % Variants;
    epoch += 3 * PeriodSamples;
    env.poll();
  endtask

  function automatic int gen_of_dump(int c, longint first_sample, longint index);
    foreach (env.board.seen_prompts[k]) begin
      prompt_rec_t p;
      p = env.board.seen_prompts[k];
      if (int'(p.chan) == c && dump_first_sample(p) == first_sample && longint'(p.index) == index) begin
        return int'(p.gen);
      end
    end
    return -1;
  endfunction

  // The block's own records against the rule: the generation of the dumps around the
  // trial's three epochs, counted from the block's generation before the trial, so that
  // one trial off the rule does not hide the outcome of the next.
  function automatic bit check_outcome(outcome_t x);
    int gens[4];
    int expected[4];
    int base;
    bit same;
    for (int k = 0; k < 4; k++) begin
      longint e;
      e = x.epoch + longint'(k - 1) * PeriodSamples;
      gens[k] = gen_of_dump(x.chan, e, e + PeriodSamples);
    end
    base = gen_of_dump(x.chan, x.epoch - PeriodSamples, x.epoch);
    for (int k = 0; k < 4; k++) begin
      longint e;
      e = x.epoch + longint'(k - 1) * PeriodSamples;
      expected[k] = base;
      if (!x.replaced && e >= x.first_epoch) expected[k]++;
      if (e >= x.second_epoch) expected[k]++;
      expected[k] = expected[k] % 256;
    end
    same = base >= 0 && gens == expected;
    check(same, $sformatf({"channel %0d, handshakes %0d and %0d: generations %0d %0d %0d %0d of the",
                           " dumps from %0d on, the rule gives %0d %0d %0d %0d (%s)"}, x.chan,
                          x.first_offset, x.second_offset, gens[0], gens[1], gens[2], gens[3],
                          x.epoch - PeriodSamples, expected[0], expected[1], expected[2],
                          expected[3], x.replaced ? "the first replaced" : "both applied"));
    return same;
  endfunction

  initial begin
    int replaced;
    int off_rule;
    longint epoch;

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * 20;

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.standard_start(1023);
    start_channel(Swept);
    foreach (EdgeChan[e]) start_channel(EdgeChan[e]);
    env.run_rounds(6000);

    // the ring reader waits between trials, so that every handshake lands on its cycle
    env.quiet_bus();
    epoch = env.epoch_after(Swept, round_now() + 40);
    for (int first = 0; first < Positions; first++) begin
      for (int second = 0; second < Positions; second++) begin
        trial(Swept, FirstOffset + first, FirstOffset + second, epoch);
      end
    end
    foreach (EdgeChan[e]) begin
      env.wait_round(epoch);
      epoch = env.epoch_after(EdgeChan[e], round_now() + 40);
      foreach (EdgeFirst[f]) begin
        for (int second = 0; second < Positions; second++) begin
          trial(EdgeChan[e], EdgeFirst[f], FirstOffset + second, epoch);
        end
      end
    end
    env.poll_rings = 1'b1;
    env.drain();

    replaced = 0;
    off_rule = 0;
    foreach (outcomes[k]) begin
      if (!check_outcome(outcomes[k])) off_rule++;
      if (outcomes[k].replaced) replaced++;
    end
    $display("%0d trials, %0d with the first commit replaced, %0d off the rule", outcomes.size(),
             replaced, off_rule);
    env.report(Positions * Positions * 3, Channels * 100);
    finish_test();
    $finish;
  end
endmodule
