module tb_slew_stale;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_regs_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;

  // satellites of the case, in the order of sats.txt
  localparam int SatBoc = 0;

  // a loop slew that starts a sum, and a host slew that starts one
  localparam int ChLoopFirst = 4;
  localparam int ChHostFirst = 18;

  // 25 chips at the largest word whose period is not below 255 samples. The period
  // exceeds 255 samples by under 10^-7 of a sample, so code epochs lie 255 rounds apart
  // where no slew applies, and a commit at the epoch after a dump applies one round before
  // the dump's loop record.
  localparam longint Period = 255;
  localparam longint HalfChip = 64'sd1 <<< 31;
  localparam int BumpCount = 3;
  localparam logic [31:0] BumpSlew = 32'h0080_0000;
  localparam logic [31:0] HostSlewLoopFirst = 32'hFFE0_0000;
  // Both host slews are negative. A sum that is not negative is refused at this code word,
  // because it would shorten a period below 255 samples.
  localparam logic [31:0] HostSlewHostFirst = 32'hFFF0_0000;
  // Measurement epochs every ten code periods, half a period from the code epochs, so
  // that no entry falls within the rounds in which a record is on its way to its lane
  localparam longint EpochPeriod = 10 * Period;
  localparam longint EpochPhase = Period / 2;
  // the index runs back this many rounds, and the host slew waits that long
  localparam longint Back = 300;
  // rounds from the request of the host slew to the dump that sends the bump-jump slew
  localparam longint HostLead = 30;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  // The model runs a fixed number of round counts behind the block, because after a
  // backward preset the round index repeats.
  class stale_env extends csh_env;
    // slew count of the model's entries for the two channels, by epoch number
    int model_slews[int][longint];

    function new(virtual csh_axil_if axil, virtual csh_axi_wr_if axi, int band_count,
                 virtual csh_misc_io pins, int channels);
      super.new(axil, axi, band_count, pins, channels);
    endfunction

    virtual function void service();
      longint target;
      target = (cycle - round0_cycle) / longint'(SLOTS) - longint'(model_lag);
      if (target >= model.next_count) model.run_to_count(target);
      foreach (model.cand[ChLoopFirst][0].meas_q[k]) keep_count(ChLoopFirst, model.cand[ChLoopFirst][0].meas_q[k]);
      foreach (model.cand[ChHostFirst][0].meas_q[k]) keep_count(ChHostFirst, model.cand[ChHostFirst][0].meas_q[k]);
      board.compare();
    endfunction

    function void keep_count(int c, meas_expect_t x);
      longint k;
      k = (csh_round_map::count_of(longint'(x.index)) - epoch_first) / EpochPeriod;
      model_slews[c][k] = int'(x.entry.slew_count);
    endfunction

    function int model_count(int c, longint k);
      if (model_slews.exists(c) && model_slews[c].exists(k)) return model_slews[c][k];
      return -1;
    endfunction
  endclass

  stale_env env;

  function automatic longint count_now();
    return (cycle - round0_cycle) / longint'(SLOTS);
  endfunction

  task automatic wait_count(longint n);
    while (count_now() < n) begin
      @(posedge env.host.vif.clk);
      env.service();
    end
  endtask

  function automatic longint code_span(chan_cfg_t cfg);
    return (longint'(cfg.code.len_m1) + 1) <<< 32;
  endfunction

  // moves the start phase by delta (2^-32 chip), modulo the code length
  function automatic chan_cfg_t shift_start(chan_cfg_t cfg, longint delta);
    longint phase;
    phase = (((longint'(cfg.start_chip) <<< 32) | longint'(cfg.start_frac)) + delta) % code_span(cfg);
    if (phase < 0) phase += code_span(cfg);
    cfg.start_chip = CHIP_W'(phase >>> 32);
    cfg.start_frac = phase[31:0];
    return cfg;
  endfunction

  // loops open and bump-jump on, so that the loop engine sends code slews and nothing else
  function automatic csh_loop_cfg bump_loop();
    csh_loop_cfg cfg;
    cfg = new();
    cfg.aid = 0;
    cfg.nom = 32'h4000_0000;
    cfg.enable = 1'b1;
    cfg.carr_mode = 0;
    cfg.code_en = 1'b0;
    cfg.costas = 1'b0;
    cfg.set = 0;
    cfg.bump_count = BumpCount;
    for (int s = 0; s < 4; s++) begin
      cfg.coef_k[s] = '{0, 0, 0, 0, 0, 0, 0};
      cfg.coef_s[s] = '{0, 0, 0, 0, 0, 0, 0};
    end
    return cfg;
  endfunction

  // a channel half a chip behind the BOC(1,1) signal, on a memory code
  task automatic start_behind(int c, longint start_round, output chan_cfg_t cfg);
    int accepted;
    sat_t s;
    s = env.sats[SatBoc];
    env.load_code_ram(c, env.code_chips[s.code], RESP_OKAY, accepted);
    env.set_loop(c, bump_loop());
    cfg = shift_start(env.sat_config(SatBoc, start_round, '{128, 64, 0, -64, -128}), -HalfChip);
    cfg.loop_reset = 1'b1;
    env.commit(c, cfg);
  endtask

  // runs until the model has made the pass of the round with count n, and no further
  task automatic model_through(longint n);
    while (env.model.next_count <= n) begin
      @(posedge env.host.vif.clk);
      env.service();
    end
    check(env.model.next_count == n + 1, $sformatf("the model ran to count %0d, past %0d",
                                                   env.model.next_count - 1, n));
  endtask

  // the stimulus must leave the model with this sum waiting, or the case was not made
  function automatic void expect_waiting(int c, logic [31:0] host_value, int host_records,
                                         logic [31:0] loop_value, int loop_records, bit host,
                                         logic [7:0] gen);
    slew_wait_t w;
    w = env.model.cand[c][0].code_wait;
    $display("count %0d: channel %0d code slew waiting: host %h in %0d, loop %h in %0d, started by host %0d, loop generation %0d, apply index %0d",
             count_now(), c, w.host_value, w.host_records, w.loop_value, w.loop_records, w.host, w.gen,
             w.apply_index);
    check(w.valid && w.host_value == host_value && w.host_records == host_records &&
          w.loop_value == loop_value && w.loop_records == loop_records && w.host == host &&
          (loop_records == 0 || w.gen == gen) && w.value == host_value + loop_value &&
          w.records == host_records + loop_records,
          $sformatf("channel %0d: code slew waiting %0d, host %h in %0d, loop %h in %0d, started by host %0d, loop generation %0d",
                    c, w.valid, w.host_value, w.host_records, w.loop_value, w.loop_records, w.host, w.gen));
  endfunction

  // the model applies what is left of the sum at the pass of count n, one count per record
  task automatic expect_applied(int c, longint n, int records);
    int earlier;
    model_through(n - 1);
    earlier = int'(env.model.cand[c][0].slew_count);
    check(env.model.cand[c][0].code_wait.valid, $sformatf("channel %0d: no sum waits before count %0d", c, n));
    model_through(n);
    $display("count %0d: channel %0d slew count %0d before the pass and %0d after it", n, c, earlier,
             env.model.cand[c][0].slew_count);
    check(!env.model.cand[c][0].code_wait.valid && int'(env.model.cand[c][0].slew_count) == earlier + records,
          $sformatf("channel %0d: the model's sum still waits (%0d) or counted %0d, not %0d, at count %0d", c,
                    env.model.cand[c][0].code_wait.valid, int'(env.model.cand[c][0].slew_count) - earlier,
                    records, n));
  endtask

  // A plain commit of the running configuration that re-seeds the loops, applied at the
  // channel's next code epoch at least 20 rounds ahead. It loads the running words, because
  // a row with load_freq clear on this code is refused.
  task automatic reseed_commit(int c, chan_cfg_t cfg, output longint epoch);
    csh_chan_model m;
    epoch = env.epoch_after(c, round_now() + 20);
    cfg.load_freq = 1'b1;
    cfg.loop_reset = 1'b1;
    env.commit(c, cfg);
    m = env.model.cand[c][0];
    // the model takes commits by round count, and the epoch is an index
    check(m.commit_valid && m.take_round <= csh_round_map::count_of(epoch) - 1,
          $sformatf("channel %0d: the re-seeding commit is seen by the pass of count %0d, not before %0d", c,
                    m.take_round, csh_round_map::count_of(epoch)));
    $display("index %0d: re-seeding commit of channel %0d for the epoch at %0d, seen by the pass of count %0d",
             round_now(), c, epoch, m.take_round);
  endtask

  // host slew requested in the first slots of the round with count n; it is examined from
  // the round of its request on
  task automatic slew_in_round(int c, logic [31:0] value, longint n, output longint apply_index);
    logic [1:0] resp;
    longint request_count;
    update_t u;
    if (cycle > round0_cycle + n * SLOTS + 5) begin
      fail($sformatf("slew of channel %0d for round %0d set up too late", c, n));
      return;
    end
    while (cycle < round0_cycle + n * SLOTS) @(posedge env.host.vif.clk);
    env.host.write(csh_regs::slew(c, 1'b0), value, resp, 4'hF, 1'b1);
    check(resp == RESP_OKAY, $sformatf("slew of channel %0d answered %0d", c, resp));
    request_count = (env.host.last_hs_cycle + 1 - round0_cycle) / SLOTS;
    check(request_count == n && ((env.host.last_hs_cycle + 1 - round0_cycle) % SLOTS) <= 6,
          $sformatf("slew of channel %0d reached the unit in round %0d slot %0d", c, request_count,
                    (env.host.last_hs_cycle + 1 - round0_cycle) % SLOTS));
    apply_index = csh_round_map::index_of(request_count) + 2;
    u = '0;
    u.chan = CHAN_W'(c);
    u.gen = env.model.cand[c][0].gen;
    u.host = 1'b1;
    u.apply_index = INDEX_W'(apply_index);
    u.code_slew_vld = 1'b1;
    u.code_slew = value;
    env.model.host_update(c, u);
    $display("count %0d (index %0d): code slew %h on channel %0d, apply index %0d", n,
             csh_round_map::index_of(n), value, c, apply_index);
  endtask

  // a preset presented in slot 12 or 13 takes effect one round later than one in slots
  // 0 to 11, so this one lands in round n
  task automatic preset_at(longint n, longint index);
    logic [1:0] resp;
    longint target;
    longint presented;
    longint effective;
    target = round0_cycle + (n - 2) * SLOTS + 12;
    if (cycle >= target - 1) begin
      fail($sformatf("preset for round %0d set up too late", n));
      return;
    end
    while (cycle < target - 1) @(posedge env.host.vif.clk);
    env.host.write(csh_regs::tb_ctrl(), 32'(CSH_TB_CTRL_EPOCH_EN | CSH_TB_CTRL_PRESET), resp, 4'hF,
                   1'b1);
    check(resp == RESP_OKAY, $sformatf("preset write answered %0d", resp));
    presented = env.host.last_hs_cycle + 1 - round0_cycle;
    effective = presented / SLOTS + (((presented % SLOTS) <= 11) ? 1 : 2);
    check(effective == n, $sformatf("preset presented in slot %0d of round %0d takes effect at %0d, not %0d",
                                    presented % SLOTS, presented / SLOTS, effective, n));
    csh_round_map::add_preset(effective, index);
    $display("preset: round %0d carries index %0d instead of %0d", effective, index,
             csh_round_map::index_of(effective - 1) + 1);
  endtask

  // the model's loop engine has counted toward a bump-jump slew that the channel's next
  // dump sends
  function automatic bit slew_next_dump(int c);
    csh_chan_model m;
    m = env.model.cand[c][0];
    return m.state == ChTracking && m.loop_state.seeded && m.loop_state.bump == BumpCount - 1 &&
           !m.code_wait.valid;
  endfunction

  // first sample of the first dump of channel c with an index above index_from and up to
  // index_to whose flag slew is set, in ring order, or -1
  function automatic longint first_slewed(int c, longint index_from, longint index_to);
    foreach (env.board.seen_prompts[k]) begin
      prompt_rec_t p;
      p = env.board.seen_prompts[k];
      if (int'(p.chan) != c || longint'(p.index) <= index_from || longint'(p.index) > index_to) continue;
      if (p.flags.slew) return dump_first_sample(p);
    end
    return -1;
  endfunction

  // slew count of channel c in the entry of the measurement epoch with count k
  function automatic int count_at_epoch(int c, longint k);
    foreach (env.meas_log[j]) begin
      if (longint'(env.meas_log[j].header.epoch_count) == k) return int'(env.meas_log[j].entry[c].slew_count);
    end
    return -1;
  endfunction

  function automatic longint epoch_number(longint count);
    return (count - env.epoch_first) / EpochPeriod;
  endfunction

  initial begin
    chan_cfg_t loop_cfg;
    chan_cfg_t host_cfg;
    longint start_round;
    longint grid;
    longint dump_round;
    longint apply_index;
    longint epoch;
    longint n;
    longint host_apply;
    longint preset_index;
    longint slewed;
    longint loop_dump_index;
    logic [7:0] gen;
    csh_chan_model m;

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * 6;

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.start_band(0);
    env.start_band(1);
    env.start_background();
    env.set_requant(0, 12, 26, 40);
    // windows of 32 dumps, so that lock records come seldom
    env.set_lock(5, 3);
    env.set_prompts(1'b1);
    env.setup_ring(0, env.meas_ring);
    env.setup_ring(1, env.prompt_ring);
    env.host.write_ok(csh_regs::irq_enable(), 32'h3FFF);
    env.tie_band(0, 0);
    env.tie_band(1, 0);
    env.start_plan();

    // epochs placed half a period from the code epochs of the first channel, then the channel
    start_round = env.start_index[0] + 4000;
    loop_cfg = shift_start(env.sat_config(SatBoc, start_round, '{128, 64, 0, -64, -128}), -HalfChip);
    grid = start_round + (code_span(loop_cfg) - ((longint'(loop_cfg.start_chip) <<< 32) | longint'(loop_cfg.start_frac))
                          + longint'(loop_cfg.code_freq) - 1) / longint'(loop_cfg.code_freq);
    grid = grid + EpochPhase - ((grid - round_now() - 20) / Period) * Period;
    env.set_epochs(grid, EpochPeriod);
    start_behind(ChLoopFirst, start_round, loop_cfg);

    // A bump-jump slew waits, a host slew joins its sum, and a commit that re-seeds the
    // loops applies while the sum waits. The loop slew is dropped and counted at the pass
    // after the commit, and the host slew alone applies at the bump-jump slew's index.
    env.quiet_bus();
    while (!(env.model.cand[ChLoopFirst][0].code_wait.valid && !env.model.cand[ChLoopFirst][0].code_wait.host)) begin
      if (round_now() > start_round + 20 * Period) $fatal(1, "no bump-jump slew on channel %0d", ChLoopFirst);
      env.run_rounds(1);
    end
    m = env.model.cand[ChLoopFirst][0];
    apply_index = longint'(m.code_wait.apply_index);
    loop_dump_index = apply_index - T_APPLY;
    gen = m.gen;
    $display("index %0d: bump-jump slew of channel %0d from the dump at %0d waits for index %0d", round_now(),
             ChLoopFirst, loop_dump_index, apply_index);
    env.wait_round(loop_dump_index + 40);
    env.host_slew(ChLoopFirst, 1'b0, int'($signed(HostSlewLoopFirst)));
    // The host slew goes through the update arbiter, and a record that is not late is
    // seen by the pass of its own apply index.
    host_apply = longint'(env.host_slew_record(ChLoopFirst, 1'b0, int'($signed(HostSlewLoopFirst)),
                                               env.host.last_hs_cycle - round0_cycle).apply_index);
    check(host_apply < apply_index, $sformatf("channel %0d: the host slew's index %0d is not before the sum's %0d",
                                              ChLoopFirst, host_apply, apply_index));
    model_through(csh_round_map::count_of(host_apply));
    expect_waiting(ChLoopFirst, HostSlewLoopFirst, 1, BumpSlew, 1, 1'b0, gen);
    reseed_commit(ChLoopFirst, loop_cfg, epoch);
    check(epoch == loop_dump_index + Period && apply_index == epoch + 1,
          $sformatf("channel %0d: the commit applies at %0d, not one period after the dump and one round before %0d",
                    ChLoopFirst, epoch, apply_index));
    // the pass of the epoch applies the commit and drops the loop part, and the next one
    // applies the host part
    model_through(csh_round_map::count_of(epoch));
    m = env.model.cand[ChLoopFirst][0];
    check(m.gen == gen + 8'd1 && m.reseed_gen == gen + 8'd1,
          $sformatf("channel %0d: the model missed the commit (generation %0d, reseed %0d)", ChLoopFirst, m.gen,
                    m.reseed_gen));
    expect_waiting(ChLoopFirst, HostSlewLoopFirst, 1, '0, 0, 1'b0, gen);
    check(longint'(m.code_wait.apply_index) == apply_index, "the host part left the apply index of the sum");
    env.poll_rings = 1'b1;
    expect_applied(ChLoopFirst, csh_round_map::count_of(apply_index), 1);
    env.wait_round(apply_index + 2 * Period);

    // A host slew waits across a preset that takes the index back, a bump-jump slew joins
    // it, and a commit that re-seeds the loops applies while the sum waits. The loop slew
    // is dropped and counted at the pass after the commit, and the host slew applies alone
    // at its own index.
    start_round = round_now() + 400;
    start_behind(ChHostFirst, start_round, host_cfg);
    // The ring reader stays off until the model has passed the preset. A record read
    // earlier could carry a repeated index that the model has not yet reached by count.
    env.quiet_bus();
    while (!slew_next_dump(ChHostFirst)) begin
      if (round_now() > start_round + 20 * Period) $fatal(1, "channel %0d never counted toward a bump-jump", ChHostFirst);
      env.run_rounds(1);
    end
    dump_round = csh_round_map::count_of(env.epoch_after(ChHostFirst, env.model.next_round + 1));
    gen = env.model.cand[ChHostFirst][0].gen;
    n = dump_round - HostLead + 2;
    $display("count %0d: channel %0d sends a bump-jump slew from the dump at count %0d", count_now(),
             ChHostFirst, dump_round);
    check(n - 2 > count_now() + 4, "no time left for the host slew before the dump");
    check(((n - env.epoch_first) % EpochPeriod + EpochPeriod) % EpochPeriod > Back,
          "a measurement epoch lies within the rounds whose indices the preset repeats");
    preset_index = csh_round_map::index_of(n - 1) + 1 - Back;
    env.host.write_ok(20'(CSH_TB_PRESET_LO), preset_index[31:0]);
    env.host.write_ok(20'(CSH_TB_PRESET_HI), {16'd0, preset_index[47:32]});
    slew_in_round(ChHostFirst, HostSlewHostFirst, n - 2, host_apply);
    preset_at(n, preset_index);
    wait_count(dump_round + 40);
    expect_waiting(ChHostFirst, HostSlewHostFirst, 1, BumpSlew, 1, 1'b1, gen);
    check(longint'(env.model.cand[ChHostFirst][0].code_wait.apply_index) == host_apply,
          "the sum left the apply index of the host slew");
    reseed_commit(ChHostFirst, host_cfg, epoch);
    check(csh_round_map::count_of(epoch) == dump_round + Period,
          $sformatf("channel %0d: the commit applies at %0d, not one period after the dump", ChHostFirst, epoch));
    model_through(csh_round_map::count_of(epoch));
    m = env.model.cand[ChHostFirst][0];
    check(m.gen == gen + 8'd1 && m.reseed_gen == gen + 8'd1,
          $sformatf("channel %0d: the model missed the commit (generation %0d, reseed %0d)", ChHostFirst, m.gen,
                    m.reseed_gen));
    expect_waiting(ChHostFirst, HostSlewHostFirst, 1, '0, 0, 1'b1, gen);
    env.poll_rings = 1'b1;
    // the preset repeats Back indices, so the host slew's index comes Back counts late
    check(csh_round_map::index_of(n + host_apply - preset_index) == host_apply,
          "the host slew's index is not where the preset puts it");
    expect_applied(ChHostFirst, n + host_apply - preset_index, 1);
    wait_count(n + Back + 4 * Period);
    env.drain();
    env.check_no_late();

    // the block's own records: the host slew applies at the index of the sum and counts once
    slewed = first_slewed(ChLoopFirst, loop_dump_index, apply_index + 2 * Period);
    $display("channel %0d: first slewed dump starts at %0d, the sum's index is %0d", ChLoopFirst, slewed,
             apply_index);
    check(slewed >= 0 && slewed <= apply_index && slewed + Period > apply_index,
          $sformatf("channel %0d: the first slewed dump starts at %0d, not in the period of index %0d",
                    ChLoopFirst, slewed, apply_index));
    begin
      int count_then;
      int after;
      int expected;
      longint k;
      k = epoch_number(loop_dump_index);
      count_then = count_at_epoch(ChLoopFirst, k);
      after = count_at_epoch(ChLoopFirst, epoch_number(apply_index) + 1);
      expected = env.model_count(ChLoopFirst, epoch_number(apply_index) + 1);
      $display("channel %0d: slew count %0d before the bump-jump slew and %0d after its apply index, model %0d",
               ChLoopFirst, count_then, after, expected);
      check(count_then == 0 && env.model_count(ChLoopFirst, k) == 0 && expected >= 0 && after == expected,
            $sformatf("channel %0d: slew count %0d then %0d, expected 0 then %0d", ChLoopFirst, count_then, after,
                      expected));
    end

    // the host slew alone applies at its own index
    slewed = first_slewed(ChHostFirst, preset_index, host_apply + 3 * Period);
    $display("channel %0d: first slewed dump starts at %0d, the host slew's index is %0d", ChHostFirst, slewed,
             host_apply);
    check(slewed >= 0 && slewed <= host_apply && slewed + Period > host_apply,
          $sformatf("channel %0d: the first slewed dump starts at %0d, not in the period of index %0d",
                    ChHostFirst, slewed, host_apply));
    begin
      int count_then;
      int after;
      int expected;
      longint k;
      k = epoch_number(n);
      count_then = count_at_epoch(ChHostFirst, k);
      after = count_at_epoch(ChHostFirst, epoch_number(n + Back) + 1);
      expected = env.model_count(ChHostFirst, epoch_number(n + Back) + 1);
      $display("channel %0d: slew count %0d before the host slew and %0d after the sum applied, model %0d",
               ChHostFirst, count_then, after, expected);
      check(count_then == 0 && env.model_count(ChHostFirst, k) == 0 && expected >= 0 && after == expected,
            $sformatf("channel %0d: slew count %0d then %0d, expected 0 then %0d", ChHostFirst, count_then, after,
                      expected));
    end

    // bump-jump slews that reach the lane alone are refused
    begin
      logic [31:0] refused;
      env.host.read_ok(csh_regs::refused(), refused);
      $display("REFUSED %0d, the model counts %0d", refused, env.model.refuse_events());
      check(refused == 32'(env.model.refuse_events()) && refused > 0,
            $sformatf("REFUSED %0d, the model counts %0d", refused, env.model.refuse_events()));
    end

    env.summary();
    env.report(30, Channels * 4);
    finish_test();
    $finish;
  end
endmodule
