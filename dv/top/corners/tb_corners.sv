module tb_corners;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam int RunMs = 6;

  // satellites of the case, in the order of sats.txt
  localparam int SatBoc = 0;
  localparam int SatPre = 1;
  localparam int SatFast = 2;

  // lane 0 and lane 1 channels
  localparam int ChRecode = 1;
  localparam int ChControl = 2;
  localparam int ChBehind = 4;
  localparam int ChSeg = 6;
  localparam int ChEdge = 8;
  localparam int ChDisable = 15;
  localparam int ChFreq = 16;
  localparam int ChAhead = 18;
  localparam int ChSegWide = 20;

  localparam longint HalfChip = 64'sd1 <<< 31;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env    env;
  chan_cfg_t started[int];
  longint    start_round;

  function automatic longint code_span(chan_cfg_t cfg);
    return (longint'(cfg.code.len_m1) + 1) <<< 32;
  endfunction

  function automatic longint start_phase(chan_cfg_t cfg);
    return (longint'(cfg.start_chip) <<< 32) | longint'(cfg.start_frac);
  endfunction

  // moves the start phase by delta (2^-32 chip), modulo the code length
  function automatic chan_cfg_t shift_start(chan_cfg_t cfg, longint delta);
    longint phase;
    phase = (start_phase(cfg) + delta) % code_span(cfg);
    if (phase < 0) phase += code_span(cfg);
    cfg.start_chip = CHIP_W'(phase >>> 32);
    cfg.start_frac = phase[31:0];
    return cfg;
  endfunction

  function automatic longint power(prompt_rec_t p);
    return longint'(p.p_i) * longint'(p.p_i) + longint'(p.p_q) * longint'(p.p_q);
  endfunction

  function automatic void prompts_of(int c, ref prompt_rec_t list[$]);
    list.delete();
    foreach (env.board.seen_prompts[k]) begin
      if (int'(env.board.seen_prompts[k].chan) == c) list.push_back(env.board.seen_prompts[k]);
    end
  endfunction

  // bump-jump needs a processed dump per period, so the carrier loop is closed
  // (Costas, which ignores the negative side peak) and the code loop is off
  function automatic csh_loop_cfg bump_loop();
    csh_loop_cfg cfg;
    cfg = new();
    cfg.aid = 2724;
    cfg.nom = 32'd107374182;
    cfg.enable = 1'b1;
    cfg.carr_mode = 1;
    cfg.code_en = 1'b0;
    cfg.costas = 1'b1;
    cfg.set = 0;
    cfg.bump_count = 2;
    for (int s = 0; s < 4; s++) begin
      cfg.coef_k[s] = '{2803, 600, 40, 300, 20, 840, 0};
      cfg.coef_s[s] = '{0, 4, 8, 4, 8, 0, 0};
    end
    return cfg;
  endfunction

  task automatic read_status(int c, output int state, output int gen);
    logic [31:0] value;
    env.host.read_ok(csh_regs::chan_status(c), value);
    state = int'(value[1:0]);
    gen = int'(value[15:8]);
  endtask

  // a commit that an open channel takes during its pre-roll
  task automatic commit_in_preroll(int c, chan_cfg_t cfg);
    int state;
    int gen;
    read_status(c, state, gen);
    check(state == int'(ChPreroll) && gen == 1,
          $sformatf("channel %0d: state %0d generation %0d before the pre-roll commit", c, state, gen));
    env.commit(c, cfg);
    $display("round %0d: commit of channel %0d during pre-roll", round_now(), c);
  endtask

  // the code phase of every entry against the open-loop phase, plus or minus the
  // bump-jump's half chip once the entry counts it
  task automatic check_jump(int c, longint direction);
    chan_cfg_t cfg;
    longint on_side;
    longint on_main;
    longint last_count;
    cfg = started[c];
    on_side = 0;
    on_main = 0;
    last_count = 0;
    foreach (env.board.seen_entries[k]) begin
      meas_entry_t e;
      longint r;
      longint expected;
      longint got;
      e = env.board.seen_entries[k];
      r = env.board.seen_entry_index[k];
      if (int'(e.chan) != c || !(e.state inside {ChPreroll, ChTracking})) continue;
      expected = (start_phase(cfg) + (r - start_round) * longint'(cfg.code_freq)) % code_span(cfg);
      got = (longint'(e.chip) <<< 32) | longint'(e.chip_frac);
      last_count = longint'(e.slew_count);
      if (e.slew_count == 0 && !e.flags.slew_active) begin
        check(got == expected, $sformatf("channel %0d at %0d: code phase %h, open loop %h", c, r,
                                         got, expected));
        on_side++;
      end else if (e.slew_count == 1 && !e.flags.slew_active) begin
        expected = (expected + direction * HalfChip + code_span(cfg)) % code_span(cfg);
        check(got == expected, $sformatf("channel %0d at %0d: code phase %h, expected %h after the jump",
                                         c, r, got, expected));
        on_main++;
      end
    end
    $display("channel %0d: %0d entries before and %0d after the jump, slew count %0d", c, on_side,
             on_main, last_count);
    check(last_count == 1, $sformatf("channel %0d: %0d slews counted, expected one jump", c, last_count));
    check(on_side >= 4 && on_main >= 4,
          $sformatf("channel %0d: %0d entries before and %0d after the jump", c, on_side, on_main));
  endtask

  // prompt power rises once the prompt leaves the side peak
  task automatic check_jump_power(int c);
    prompt_rec_t list[$];
    longint side;
    longint main;
    int n_side;
    int n_main;
    prompts_of(c, list);
    side = 0;
    main = 0;
    n_side = 0;
    n_main = 0;
    foreach (list[k]) begin
      if (list[k].flags.slew || list[k].flags.truncated) continue;
      if (k < 2) begin
        side += power(list[k]);
        n_side++;
      end else begin
        main += power(list[k]);
        n_main++;
      end
    end
    check(n_side == 2 && n_main >= 2, $sformatf("channel %0d: %0d and %0d records around the jump",
                                                  c, n_side, n_main));
    if (n_side > 0 && n_main > 0) begin
      $display("channel %0d: prompt power %0d on the side peak, %0d after the jump", c,
               side / n_side, main / n_main);
      check(main / n_main > 2 * (side / n_side),
            $sformatf("channel %0d: prompt power did not rise after the jump", c));
    end
  endtask

  task automatic check_first_prompt(int c, longint floor_power);
    prompt_rec_t list[$];
    prompts_of(c, list);
    if (list.size() == 0) begin
      fail($sformatf("channel %0d wrote no prompt record", c));
      return;
    end
    $display("channel %0d: first prompt %s, power %0d", c, prompt_str(list[0]), power(list[0]));
    check(list[0].gen == 8'd2 && list[0].flags.first && !list[0].flags.truncated,
          $sformatf("channel %0d: first prompt record not of the pre-roll commit", c));
    check(power(list[0]) > floor_power,
          $sformatf("channel %0d: first prompt power %0d not above %0d", c, power(list[0]),
                    floor_power));
  endtask

  initial begin
    chan_cfg_t cfg;
    longint stall_epoch;
    longint edge_epoch;
    longint period;
    longint noise_power;
    logic [31:0] value;
    prompt_rec_t list[$];
    int state;
    int gen;
    bit found[4];

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * (RunMs + 3);

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.standard_start();
    period = env.epoch_period;

    // missing samples on band B in the interval of epoch 4
    env.add_gap(1, env.epoch_first + 3 * period + period / 2 - env.start_index[1], 2);

    start_round = env.start_index[0] + 12000;
    env.set_loop(ChBehind, bump_loop());
    env.set_loop(ChAhead, bump_loop());

    // pre-roll commits: a wrong code, a disable and a wrong carrier word at the start
    cfg = env.sat_config(SatPre, start_round, '{128, 64, 0, -64, -128});
    started[ChControl] = env.recode(cfg, 1);
    started[ChControl].load_freq = 1'b1;
    started[ChRecode] = started[ChControl];
    started[ChEdge] = started[ChControl];
    started[ChDisable] = cfg;
    started[ChFreq] = cfg;
    started[ChFreq].carr_freq = cfg.carr_freq + 32'd314_911;

    // the replica half a chip behind and half a chip ahead of a BOC(1,1) signal
    cfg = env.sat_config(SatBoc, start_round, '{128, 64, 0, -64, -128});
    started[ChBehind] = shift_start(cfg, -HalfChip);
    started[ChAhead] = shift_start(cfg, HalfChip);

    // a segment chip on the last chip at the highest code rate
    started[ChSeg] = env.sat_config(SatFast, start_round, '{128, 64, 0, -64, -128});
    started[ChSegWide] = env.sat_config(SatFast, start_round, '{256, 128, 0, -128, -256});
    check(started[ChSeg].code.seg_en && started[ChSeg].code.seg_chip == started[ChSeg].code.len_m1 &&
          started[ChSeg].code_freq == 32'h7FFF_FFFF, "segment case is not at the last chip and top rate");

    foreach (started[c]) env.commit(c, started[c]);

    env.wait_round(start_round + 2000);
    cfg = env.sat_config(SatPre, start_round, '{128, 64, 0, -64, -128});
    cfg.load_freq = 1'b0;
    commit_in_preroll(ChRecode, cfg);
    cfg.disable_ch = 1'b1;
    commit_in_preroll(ChDisable, cfg);
    cfg = env.sat_config(SatPre, start_round, '{96, 48, 0, -48, -96});
    commit_in_preroll(ChFreq, cfg);

    // a commit whose write lands four cycles before the pass that ends pre-roll,
    // which the lane may take before or after that pass
    cfg = env.sat_config(SatPre, start_round, '{128, 64, 0, -64, -128});
    cfg.load_freq = 1'b0;
    edge_epoch = env.next_epoch(ChEdge);
    env.commit_at(ChEdge, cfg, edge_epoch, -4);

    // a stalled ring master holds one epoch's entries over the next two epochs
    env.run_rounds(longint'(2) * 40920);
    stall_epoch = env.epoch_first + ((round_now() + 1000 - env.epoch_first) / period + 1) * period;
    env.add_gap(1, stall_epoch + period + period / 2 - env.start_index[1], 3);
    env.wait_round(stall_epoch - 300);
    env.memory.stall = 1'b1;
    $display("round %0d: ring master stalled over epochs %0d to %0d", round_now(), stall_epoch,
             stall_epoch + 2 * period);
    env.wait_round(stall_epoch + 2 * period + period / 2);
    env.memory.stall = 1'b0;

    env.wait_round(start_round + longint'(RunMs) * 40920);
    env.drain();
    env.check_no_late();

    // pre-roll commits, against a channel that keeps the wrong code
    prompts_of(ChControl, list);
    noise_power = 0;
    foreach (list[k]) noise_power += power(list[k]);
    noise_power = (list.size() > 0) ? noise_power / list.size() : 64'h7FFF_FFFF_FFFF;
    check(list.size() >= 3, "control channel wrote too few prompt records");
    check_first_prompt(ChRecode, 20 * noise_power);
    check_first_prompt(ChFreq, 20 * noise_power);
    prompts_of(ChDisable, list);
    check(list.size() == 0, $sformatf("channel %0d wrote %0d prompt records after its disable",
                                      ChDisable, list.size()));
    read_status(ChDisable, state, gen);
    check(state == int'(ChIdle) && gen == 2,
          $sformatf("channel %0d: state %0d generation %0d after its disable in pre-roll", ChDisable,
                    state, gen));

    prompts_of(ChEdge, list);
    check(list.size() >= 3, $sformatf("channel %0d: %0d prompt records", ChEdge, list.size()));
    if (list.size() > 0) begin
      $display("channel %0d: commit at the pre-roll epoch %0d applied %s, first prompt %s", ChEdge,
               edge_epoch, (list[0].gen == 8'd2) ? "there" : "at the next epoch", prompt_str(list[0]));
    end

    // bump-jump off the side peaks
    check_jump(ChBehind, 1);
    check_jump(ChAhead, -1);
    check_jump_power(ChBehind);
    check_jump_power(ChAhead);
    env.host.read_ok(csh_regs::loop_jumps(), value);
    check(value == 2, $sformatf("loop engine counted %0d bump-jump slews, expected 2", value));

    // segment switch at the wrap: every record of both channels carries the signal
    for (int n = 0; n < 2; n++) begin
      int c;
      c = (n == 0) ? ChSeg : ChSegWide;
      prompts_of(c, list);
      check(list.size() >= 6, $sformatf("channel %0d: %0d prompt records", c, list.size()));
      foreach (list[k]) begin
        check(power(list[k]) > 20 * noise_power,
              $sformatf("channel %0d: prompt power %0d at %0d", c, power(list[k]), list[k].index));
      end
    end

    // skipped epochs and band faults in the headers
    foreach (env.board.seen_headers[k]) begin
      meas_header_t h;
      h = env.board.seen_headers[k];
      if (k == 0) begin
        check(h.band_fault == 8'b11, $sformatf("first header band_fault %b, expected 11", h.band_fault));
      end
      if (longint'(h.index) == env.epoch_first + 4 * period) begin
        found[0] = 1'b1;
        check(h.band_fault[1], "band B gap not in the header of epoch 4");
      end
      if (longint'(h.index) == stall_epoch) found[1] = 1'b1;
      if (longint'(h.index) == stall_epoch + period || longint'(h.index) == stall_epoch + 2 * period) begin
        fail($sformatf("epoch %0d written during the stall", h.index));
      end
      if (longint'(h.index) == stall_epoch + 3 * period) begin
        found[2] = 1'b1;
        check(h.skipped == 16'd2, $sformatf("header after the stall: skipped %0d", h.skipped));
        check(h.band_fault[1], "band B gap of a skipped epoch not in the next header");
      end
    end
    check(found[0] && found[1] && found[2], $sformatf("headers around the stall missing (%b)",
                                                      {found[2], found[1], found[0]}));
    env.host.read_ok(csh_regs::meas_skips(), value);
    check(value == 2, $sformatf("MEAS_SKIPS %0d, expected 2", value));
    check(env.board.skipped_seen == 2, $sformatf("headers counted %0d skipped epochs", env.board.skipped_seen));
    $display("headers: %0d compared, %0d with a band fault", env.board.header_compared,
             env.board.band_fault_headers);

    env.summary();
    env.report(40, Channels * 20);
    finish_test();
    $finish;
  end
endmodule
