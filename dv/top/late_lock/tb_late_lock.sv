module tb_late_lock;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_regs_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam int RunMs = 6;
  localparam longint Ms = 40920;
  localparam longint EpochPeriod = 10230;

  // the lock record of this channel's dump is on its way to the lane when the index jumps
  localparam int LateChan = 3;
  // and this one's waits in the lane across a jump
  localparam int WaitChan = 15;
  localparam longint Jump = 5000;
  // no other channel dumps in this many rounds before a jump
  localparam int QuietRounds = 120;
  // nor is an entry latched in this many rounds after it
  localparam int EntryGap = 60;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;

  function automatic longint count_of_cycle(longint t);
    return (t - round0_cycle) / longint'(SLOTS);
  endfunction

  // round count of channel c's next code epoch, from the model, and its code period
  function automatic void epochs_of(int c, output longint next, output longint period);
    csh_chan_model m;
    m = env.model.cand[c][0];
    period = ((longint'(m.active.code.len_m1) + 1) <<< 32) / longint'(m.code_freq);
    next = csh_round_map::count_of(env.next_epoch(c));
  endfunction

  // the code epoch of channel c at or before round count k
  function automatic longint epoch_before(int c, longint k);
    longint e;
    longint period;
    epochs_of(c, e, period);
    while (e > k) e -= period;
    while (e + period <= k) e += period;
    return e;
  endfunction

  function automatic bit entry_between(longint from_count, longint to_count);
    for (longint k = from_count; k <= to_count; k++) begin
      if (k >= env.epoch_first && (k - env.epoch_first) % EpochPeriod == 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A round count n for a jump that lands in round n: channel c dumped back rounds before
  // it, no other channel dumped in the QuietRounds before it, and no entry is latched from
  // the dump to EntryGap rounds after the jump
  function automatic longint jump_round(int c, longint first, longint back);
    longint next;
    longint period;
    epochs_of(c, next, period);
    for (longint e = next; e < next + 8 * period; e += period) begin
      bit ok;
      longint n;
      n = e + back;
      if (n < first) continue;
      ok = !entry_between(e - 2, n + EntryGap);
      foreach (env.plan[p]) begin
        int other;
        other = env.plan[p].chan;
        if (other != c && epoch_before(other, n) >= n - QuietRounds) ok = 1'b0;
      end
      if (ok) return n;
    end
    $fatal(1, "no round for a jump after channel %0d's dump", c);
  endfunction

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

  // round n carries index(n - 1) + 1 + Jump
  task automatic jump(longint n);
    longint index;
    index = csh_round_map::index_of(n - 1) + 1 + Jump;
    env.host.write_ok(20'(CSH_TB_PRESET_LO), index[31:0]);
    env.host.write_ok(20'(CSH_TB_PRESET_HI), {16'd0, index[47:32]});
    preset_at(n, index);
  endtask

  task automatic check_late(int expected, bit irq_expected, int irq_rises);
    logic [31:0] late_update;
    logic [31:0] pending;
    logic [31:0] late_count;
    env.host.read_ok(csh_regs::late_update(), late_update);
    env.host.read_ok(csh_regs::irq_pending(), pending);
    env.host.read_ok(csh_regs::loop_late_count(), late_count);
    $display("LATE_UPDATE %0d (model %0d, expected %0d), loop_late pending %0d, irq_o[3] rises %0d, LATE_COUNT %0d",
             late_update, env.model.late_passes(), expected, pending[7], env.irq_rises[3], late_count);
    check(env.irq_rises[3] == irq_rises, $sformatf("irq_o[3] rose %0d times, expected %0d",
                                                   env.irq_rises[3], irq_rises));
    check(late_update == 32'(expected), $sformatf("LATE_UPDATE %0d, expected %0d", late_update,
                                                  expected));
    check(env.model.late_passes() == expected,
          $sformatf("the model counts %0d late passes, the test expects %0d", env.model.late_passes(),
                    expected));
    check(pending[7] == irq_expected, $sformatf("loop_late pending %0d, expected %0d", pending[7],
                                                irq_expected));
    check(late_count == 0, $sformatf("loop engine LATE_COUNT %0d with every loop off", late_count));
  endtask

  initial begin
    longint n;
    longint dump_count;
    longint dump_index;
    longint next;
    longint period;
    csh_chan_model m;

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * (RunMs + 5);

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.set_requant(0, 12, 26, 40);
    env.start_band(0);
    env.start_band(1);
    env.start_background();

    // windows of one dump, so that every dump sends a lock record; every loop stays off
    env.set_lock(0, 2);
    env.set_prompts(1'b1);
    env.setup_ring(0, env.meas_ring);
    env.setup_ring(1, env.prompt_ring);
    env.host.write_ok(csh_regs::irq_enable(), 32'h3FFF);
    env.tie_band(0, 0);
    env.tie_band(1, 0);
    env.set_epochs(env.start_index[0] + 6000, EpochPeriod);
    env.start_plan();

    env.run_rounds(2 * Ms);
    check_late(0, 1'b0, 0);

    // The lock record of WaitChan's dump reached its lane long before the jump, which skips
    // its apply index: it applies at the first pass after the jump and is not late.
    env.quiet_bus();
    n = jump_round(WaitChan, count_of_cycle(cycle) + 40, 150);
    dump_count = n - 150;
    env.wait_round(csh_round_map::index_of(n - 60));
    m = env.model.cand[WaitChan][0];
    check(m.upd_lock.valid && longint'(m.upd_lock.upd.apply_index) > csh_round_map::index_of(n - 1) + 1 &&
          longint'(m.upd_lock.upd.apply_index) < csh_round_map::index_of(n - 1) + 1 + Jump,
          $sformatf("channel %0d has no lock record waiting across the jump", WaitChan));
    jump(n);
    env.wait_round(csh_round_map::index_of(n + 40));
    m = env.model.cand[WaitChan][0];
    check(!m.upd_lock.valid, $sformatf("channel %0d: the lock record from the dump at count %0d still waits",
                                       WaitChan, dump_count));
    env.poll_rings = 1'b1;
    env.run_rounds(400);
    check_late(0, 1'b0, 0);

    // LateChan dumps in the round before the jump. Its lock record reaches the queue at
    // least 20 cycles after the dump, which the lane offers 12 cycles after the head of the
    // pass, so every pass that can see it carries an index past its apply index: it is late.
    // The model places it at the earliest such pass, and no entry is latched before the
    // latest, so every record compares the same either way.
    env.run_rounds(Ms / 2);
    env.quiet_bus();
    n = jump_round(LateChan, count_of_cycle(cycle) + 40, 1);
    dump_count = n - 1;
    dump_index = csh_round_map::index_of(dump_count);
    env.model.late_arrival(LateChan, dump_index, csh_round_map::index_of(n - 1) + 2 + Jump);
    jump(n);
    env.wait_round(csh_round_map::index_of(n + 40));
    m = env.model.cand[LateChan][0];
    check(!m.upd_lock.valid && m.late_passes == 1,
          $sformatf("channel %0d: the lock record from the dump at %0d was not applied late in the model",
                    LateChan, dump_index));
    env.poll_rings = 1'b1;
    env.run_rounds(400);
    check_late(1, 1'b1, 1);

    env.run_rounds(Ms);
    env.drain();
    check_late(1, 1'b1, 1);
    begin
      int flagged[int];
      foreach (env.board.seen_entries[k]) begin
        if (env.board.seen_entries[k].flags.late_update) flagged[int'(env.board.seen_entries[k].chan)]++;
      end
      foreach (flagged[c]) $display("channel %0d: late_update in %0d entries", c, flagged[c]);
      check(flagged.num() == 1 && flagged.exists(LateChan) && flagged[LateChan] == 1,
            $sformatf("late_update must show in one entry of channel %0d only", LateChan));
    end
    env.summary();
    env.report(env.plan.size() * 3, Channels * 16);
    finish_test();
    $finish;
  end
endmodule
