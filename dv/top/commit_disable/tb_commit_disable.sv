module tb_commit_disable;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  // channel 9 sits between two planned channels of lane 0, and 14 and 27 take their
  // commits in the slots that straddle a round boundary
  localparam int Swept = 9;
  localparam int Edges = 2;
  localparam int EdgeChan[Edges] = '{14, 27};
  // the second handshake sweeps two rounds of cycles either side of the head cycle of the
  // pass that ends the code period, so it is seen by that pass, the epoch pass or the two after
  localparam int FirstOffset = -120;
  localparam int SweepFrom = -27;
  localparam int Positions = 55;
  // start index of the second commit against the epoch where the first disables the channel
  localparam int Kinds = 3;
  localparam int StartDelta[Kinds] = '{0, -10, 30};
  // 18 chips at the largest word whose period is not below 255 samples. The period
  // exceeds 255 samples by under 10^-7 of a sample, so every period of the run holds 255.
  localparam int Chips = 18;
  localparam int PeriodSamples = 255;
  localparam logic [31:0] CodeWord = 32'h1212_1212;
  // a start on the last chip reaches its first epoch after one chip's worth of samples
  localparam int PrerollSamples = int'(((64'd1 <<< 32) + 64'(CodeWord) - 1) / 64'(CodeWord));
  localparam int Variants = 3;
  localparam int LockWindowLog2 = 5;
  // shadow words that hold code_freq (bits 125:94), carr_freq (157:126), load_freq (159)
  // and disable_ch (160)
  localparam int FlagWords[4] = '{2, 3, 4, 5};
  // Frequency words that a disabling commit of an entry trial loads into the idle channel.
  // Its code word is lower than the running one, because a higher word would bring the
  // period below the 255 samples that a commit may have.
  localparam logic [31:0] DisableCarrStep = 32'h0000_1000;
  localparam logic [31:0] DisableCodeStep = 32'h0000_0100;
  localparam logic [31:0] CommitErrorBit = 32'h200;
  // a handshake after the epoch pass, so that an aligning trial always restarts the channel
  localparam int AlignOffset = 14;
  // handshakes of the entry trials: the first replaced, seen by the epoch pass, seen by the next
  localparam int EntryOffsets[3] = '{-10, 0, 14};

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  typedef struct {
    int     chan;
    int     offset;
    int     kind;
    longint epoch;
    longint start_index;
    longint second_seen;
    bit     replaced;
    longint start_round;
  } outcome_t;

  csh_env env;
  outcome_t outcomes[$];
  int variant[int];
  int irq_mismatch;
  // measurement epoch that falls on a trial, by trial number
  longint entry_at[int];
  int entries_checked;
  int moved;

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
    cfg.start_chip = CHIP_W'(Chips - 1);
    cfg.start_frac = '0;
    return cfg;
  endfunction

  // the dump that closes at epoch completes a lock window, by the model's count of the
  // dumps in the window; a channel in pre-roll or with its reseed flag set restarts the
  // window at its next dump, a few dumps before any trial's epoch
  function automatic bit window_ends_at(int c, longint epoch);
    csh_chan_model m;
    longint next;
    m = env.model.cand[c][0];
    if (m.state != ChTracking || m.reseed_flag) return 1'b0;
    next = env.epoch_after(c, env.model.next_round);
    return m.lock_state.n + int'((epoch - next) / PeriodSamples) + 1 == (1 << LockWindowLog2);
  endfunction

  function automatic longint pass_cycle(int c, longint r);
    return cycle_of_round(r) + longint'(c % SLOTS);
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

  // A commit with disable_ch seen well inside the code period that ends at epoch, then a
  // plain commit whose handshake lies offset cycles from the head cycle of the pass that
  // ends that period. The second replaces the first when that pass sees it. Otherwise the
  // first makes the channel idle at the epoch, and the second, seen by the epoch pass or a
  // later one, finds an idle channel and starts it at the first pass that sees it and has
  // reached its start index.
  task automatic trial(int c, int offset, int kind, inout longint epoch, input longint start = -1,
                       input bit own_words = 1'b0);
    outcome_t x;
    chan_cfg_t first;
    chan_cfg_t second;
    longint first_seen;
    logic [31:0] pending;
    bit late;
    int v;

    if (window_ends_at(c, epoch)) begin
      epoch += PeriodSamples;
      moved++;
    end
    v = variant[c];
    x.chan = c;
    x.offset = offset;
    x.kind = kind;
    x.epoch = epoch;
    x.start_index = (start >= 0) ? start : epoch + StartDelta[kind];
    second = variant_config((v + 1) % Variants, x.start_index);
    first = second;
    first.disable_ch = 1'b1;
    // A row with load_freq clear on this code is refused, so every disabling commit loads
    // words, the running ones unless the trial gives its own.
    first.load_freq = 1'b1;
    if (own_words) begin
      first.carr_freq = second.carr_freq + DisableCarrStep;
      first.code_freq = second.code_freq - DisableCodeStep;
    end

    env.write_shadow(c, first);
    commit_write_at(c, first, epoch - 1, FirstOffset);
    first_seen = csh_model::take_round_of(c, env.host.last_hs_cycle - round0_cycle);
    check(first_seen > epoch - PeriodSamples && first_seen < epoch - 1,
          $sformatf("channel %0d: the disabling commit is seen by the pass of %0d, outside the period before %0d",
                    c, first_seen, epoch));
    foreach (FlagWords[w]) env.host.write_ok(csh_regs::shadow(c, FlagWords[w]), cfg_word(second, FlagWords[w]));
    commit_write_at(c, second, epoch - 1, offset);
    x.second_seen = csh_model::take_round_of(c, env.host.last_hs_cycle - round0_cycle);

    x.replaced = x.second_seen <= epoch - 1;
    x.start_round = (x.second_seen > x.start_index) ? x.second_seen : x.start_index;
    late = !x.replaced && x.start_round > x.start_index;
    outcomes.push_back(x);
    variant[c] = (v + 1) % Variants;

    // commit_error rises for a start after its start index and for nothing else here
    env.wait_round(((x.start_index > epoch) ? x.start_index : epoch) + 40);
    env.host.read_ok(csh_regs::irq_pending(), pending);
    if ((pending & CommitErrorBit) != (late ? CommitErrorBit : 32'd0)) begin
      irq_mismatch++;
      fail($sformatf("channel %0d, handshake %0d, start index %0d: commit_error pending %0d, the rule gives %0d",
                     c, offset, x.start_index, pending[9], late));
    end else begin
      checks++;
    end
    if (pending & CommitErrorBit) env.host.write_ok(csh_regs::irq_pending(), CommitErrorBit);
    env.poll();
    epoch = env.epoch_after(c, round_now() + 30);
    if (epoch < 0) $fatal(1, "channel %0d is not running after its trial", c);
  endtask

  // the prompt record of channel c closed at index, or the first one after it
  function automatic int find_dump(int c, longint index, bit after, output prompt_rec_t found);
    foreach (env.board.seen_prompts[k]) begin
      prompt_rec_t p;
      p = env.board.seen_prompts[k];
      if (int'(p.chan) != c) continue;
      if ((!after && longint'(p.index) == index) || (after && longint'(p.index) > index)) begin
        found = p;
        return 1;
      end
    end
    return 0;
  endfunction

  // state and generation that the rule gives for the entry of the pass in round p
  function automatic void entry_rule(outcome_t x, longint p, int base, output chan_state_e state,
                                     output int gen);
    gen = base + 1;
    if (x.replaced) begin
      state = ChTracking;
    end else if (x.start_round < p) begin
      state = (p >= x.start_round + PrerollSamples) ? ChTracking : ChPreroll;
      gen = base + 2;
    end else if (x.second_seen <= p) begin
      state = ChArmed;
    end else begin
      state = ChIdle;
    end
    gen = gen % 256;
  endfunction

  // The entry trials' disabling commits load their own frequency words, which an idle or
  // armed channel shows until the start loads the second commit's.
  function automatic bit check_entry(outcome_t x, longint meas, int base);
    chan_state_e state;
    int gen;
    logic [31:0] carr;
    logic [31:0] code;
    bit ok;
    entry_rule(x, meas, base, state, gen);
    carr = variant_config(0, 0).carr_freq;
    code = CodeWord;
    if (state == ChIdle || state == ChArmed) begin
      carr += DisableCarrStep;
      code -= DisableCodeStep;
    end
    foreach (env.meas_log[k]) begin
      meas_entry_t e;
      if (longint'(env.meas_log[k].header.index) != meas) continue;
      e = env.meas_log[k].entry[x.chan];
      ok = e.state == state && int'(e.gen) == gen && e.carr_freq == carr && e.code_freq == code;
      check(ok, $sformatf({"channel %0d, handshake %0d, start index %0d, entry %0d rounds after the epoch: state %0d ",
                           "generation %0d words %h %h, the rule gives %0d, %0d, %h and %h"},
                          x.chan, x.offset, x.start_index, meas - x.epoch, e.state, e.gen, e.carr_freq,
                          e.code_freq, state, gen, carr, code));
      entries_checked++;
      $display("entry %0d rounds after the epoch %0d of channel %0d, handshake %0d, start index %0d: %s",
               meas - x.epoch, x.epoch, x.chan, x.offset, x.start_index, entry_str(e));
      return ok;
    end
    fail($sformatf("channel %0d: no measurement record at %0d", x.chan, meas));
    return 1'b0;
  endfunction

  // The block's own records against the rule, counted from the generation of the dump
  // that the epoch closes. A replaced first commit leaves one commit applied at the epoch
  // and tracking going on. Otherwise the channel stops at the epoch and starts again
  // PrerollSamples before its first dump, which has the flag first.
  function automatic bit check_outcome(outcome_t x, int number);
    prompt_rec_t closing;
    prompt_rec_t next;
    int base;
    bit ok;
    string want;
    string got;
    if (!find_dump(x.chan, x.epoch, 1'b0, closing) || !find_dump(x.chan, x.epoch, 1'b1, next)) begin
      fail($sformatf("channel %0d, handshake %0d: no dump at or after the epoch %0d", x.chan, x.offset,
                     x.epoch));
      return 1'b0;
    end
    base = int'(closing.gen);
    if (x.replaced) begin
      ok = next.gen == 8'(base + 1) && !next.flags.first && longint'(next.index) == x.epoch + PeriodSamples;
      want = $sformatf("generation %0d from %0d on, tracking", 8'(base + 1), x.epoch);
    end else begin
      ok = next.gen == 8'(base + 2) && next.flags.first && int'(next.samples) == PeriodSamples &&
           dump_first_sample(next) == x.start_round + PrerollSamples;
      want = $sformatf("idle from %0d, started at %0d with generation %0d", x.epoch, x.start_round,
                       8'(base + 2));
    end
    got = $sformatf("next dump %0d to %0d, generation %0d, first %0d", dump_first_sample(next),
                    longint'(next.index) - 1, next.gen, next.flags.first);
    if (entry_at.exists(number) && !check_entry(x, entry_at[number], base)) ok = 1'b0;
    check(ok && longint'(closing.samples) == PeriodSamples,
          $sformatf("channel %0d, handshake %0d, second commit seen by the pass of %0d, start index %0d: %s, the rule gives %s",
                    x.chan, x.offset, x.second_seen, x.start_index, got, want));
    return ok;
  endfunction

  // first measurement epoch at or after round r
  function automatic longint meas_epoch_after(longint r);
    longint k;
    k = (r - env.epoch_first + env.epoch_period - 1) / env.epoch_period;
    return env.epoch_first + k * env.epoch_period;
  endfunction

  // A trial whose restart puts a code epoch of the channel delay rounds before a
  // measurement epoch, then a trial on that code epoch, so that the entry of the pass at
  // the epoch or one or two passes later is latched. The measurement epoch before it falls
  // between the two trials, so the entry's flags come from the second trial alone. The
  // restart's first dump closes one period before that code epoch, and its lock record
  // waits there for the round after it. The disabling commit of the second trial also
  // loads frequency words.
  task automatic entry_trial(int c, int delay, int offset, int kind, inout longint epoch);
    longint meas;
    longint target;
    longint start;
    meas = meas_epoch_after(epoch + 200 + env.epoch_period);
    target = meas - delay;
    start = target - PrerollSamples - 2 * PeriodSamples;
    check(start > meas - env.epoch_period, "the restart of an entry trial falls before the epoch between");
    trial(c, AlignOffset, 0, epoch, start);
    check((target - epoch) % PeriodSamples == 0 && target >= epoch,
          $sformatf("channel %0d: the restart at %0d left no code epoch at %0d", c, start, target));
    epoch = target;
    entry_at[outcomes.size()] = meas;
    trial(c, offset, kind, epoch, -1, 1'b1);
    check(outcomes[$].epoch == target, $sformatf("channel %0d: the entry trial moved off the epoch at %0d", c, target));
  endtask

  initial begin
    int replaced;
    int off_rule;
    int by_seen[longint];
    longint epoch;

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
    env.standard_start(1023);
    // Lock windows of 32 dumps, set before any channel dumps. A lock record sent from the
    // dump that a disable closes would reach the idle channel at a pass that the interface
    // chapter does not fix in cycles, and its discard would show in the entry of whichever
    // epoch follows that pass. Every trial restarts the window, and a trial whose epoch
    // would end one moves a period later.
    env.set_lock(LockWindowLog2, 3);
    start_channel(Swept);
    foreach (EdgeChan[e]) start_channel(EdgeChan[e]);
    env.run_rounds(6000);

    // the ring reader waits between trials, so that every handshake lands on its cycle
    env.quiet_bus();
    epoch = env.epoch_after(Swept, round_now() + 30);
    for (int kind = 0; kind < Kinds; kind++) begin
      for (int k = 0; k < Positions; k++) trial(Swept, SweepFrom + k, kind, epoch);
    end
    for (int delay = 0; delay < 3; delay++) begin
      foreach (EntryOffsets[k]) begin
        entry_trial(Swept, delay, EntryOffsets[k], 0, epoch);
        entry_trial(Swept, delay, EntryOffsets[k], 2, epoch);
      end
    end
    foreach (EdgeChan[e]) begin
      epoch = env.epoch_after(EdgeChan[e], round_now() + 30);
      for (int k = 0; k < Positions; k++) trial(EdgeChan[e], SweepFrom + k, 0, epoch);
    end
    env.poll_rings = 1'b1;
    env.drain();

    replaced = 0;
    off_rule = 0;
    foreach (outcomes[k]) begin
      if (!check_outcome(outcomes[k], k)) off_rule++;
      if (outcomes[k].replaced) replaced++;
      else by_seen[outcomes[k].second_seen - outcomes[k].epoch]++;
    end
    $display("%0d trials: %0d with the disabling commit replaced, %0d off the rule, %0d commit_error mismatches",
             outcomes.size(), replaced, off_rule, irq_mismatch);
    $display("%0d entries latched at or just after a trial's epoch checked against the rule", entries_checked);
    $display("%0d trials moved a period so that their epoch ends no lock window", moved);
    check(entries_checked == entry_at.num(), $sformatf("%0d of %0d entry trials checked", entries_checked,
                                                       entry_at.num()));
    foreach (by_seen[d]) $display("  %0d trials with the second commit seen by the pass of epoch %s %0d",
                                  by_seen[d], d < 0 ? "-" : "+", d < 0 ? -d : d);
    env.report(outcomes.size() * 2, Channels * 30);
    finish_test();
    $finish;
  end
endmodule
