module tb_late_update;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_regs_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam int RunMs = 6;
  localparam longint Ms = 40920;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  int     closed_loop[$] = '{3, 15};

  function automatic csh_loop_cfg loop_settings(int c, code_cfg_t code);
    csh_loop_cfg cfg;
    bit fast_code;
    cfg = new();
    fast_code = (code.len_m1 > 14'd1500);
    cfg.aid = fast_code ? 5447 : 2724;
    cfg.nom = fast_code ? 32'd214748365 : 32'd107374182;
    cfg.enable = (c inside {closed_loop});
    cfg.carr_mode = 1;
    cfg.code_en = 1'b1;
    cfg.costas = 1'b0;
    cfg.set = 0;
    cfg.bump_count = 0;
    for (int set = 0; set < 4; set++) begin
      cfg.coef_k[set] = '{2803, 600, 40, 300, 20, 840, 0};
      cfg.coef_s[set] = '{0, 4, 8, 4, 8, 0, 0};
    end
    return cfg;
  endfunction

  // cycle of the head read of channel c's pass in the round with count n
  function automatic longint head_cycle(int c, longint n);
    return round0_cycle + n * longint'(SLOTS) + longint'(c % SLOTS);
  endfunction

  function automatic longint count_of_cycle(longint t);
    return (t - round0_cycle) / longint'(SLOTS);
  endfunction

  // round counts of channel c's code epochs, from the model, over the next period or two
  function automatic void epochs_of(int c, output longint next, output longint period);
    csh_chan_model m;
    m = env.model.cand[c][0];
    period = ((longint'(m.active.code.len_m1) + 1) <<< 32) / longint'(m.code_freq);
    next = csh_round_map::count_of(env.next_epoch(c));
  endfunction

  // no loop or lock record may be on its way to a lane when the index jumps, so no
  // channel has an epoch in the margin; a pending channel's last epoch lies 130 to 240
  // rounds back, so its loop record waits in the lane across the jump
  function automatic longint quiet_round(longint first, int margin, int pending);
    for (longint k = first; k < first + 2 * Ms; k++) begin
      bit ok;
      ok = 1'b1;
      foreach (env.plan[p]) begin
        longint next;
        longint period;
        longint e;
        epochs_of(env.plan[p].chan, next, period);
        e = next;
        while (e > k + 4) e -= period;
        while (e + period <= k + 4) e += period;
        if (e >= k - margin) ok = 1'b0;
        if (env.plan[p].chan == pending && !(k - e >= 130 && k - e <= 240)) ok = 1'b0;
      end
      if (ok) return k;
    end
    $fatal(1, "no quiet round after %0d", first);
  endfunction

  // the lane takes a slew record between the request and the write response, so both
  // ends must give the same first pass unless both passes come before the apply index
  function automatic longint first_pass(int c, longint hs, longint resp, longint apply_index);
    longint early;
    longint late;
    early = count_of_cycle(hs);
    while (head_cycle(c, early) <= hs) early++;
    late = count_of_cycle(resp);
    while (head_cycle(c, late) < resp) late++;
    if (early != late && csh_round_map::index_of(late) >= apply_index) begin
      fail($sformatf("slew of channel %0d: the stimulus does not decide its first pass (%0d or %0d)",
                     c, early, late));
    end
    return csh_round_map::index_of(early);
  endfunction

  // host slew requested in the first slots of the round with count n
  task automatic slew_in_round(int c, bit carrier, int value, longint n);
    logic [1:0] resp;
    longint request_count;
    longint apply_index;
    longint seen;
    update_t u;
    if (cycle > round0_cycle + n * SLOTS + 5) begin
      fail($sformatf("slew of channel %0d for round %0d set up too late", c, n));
      return;
    end
    while (cycle < round0_cycle + n * SLOTS) @(posedge env.host.vif.clk);
    env.host.write(csh_regs::slew(c, carrier), 32'(value), resp, 4'hF, 1'b1);
    check(resp == RESP_OKAY, $sformatf("slew of channel %0d answered %0d", c, resp));
    request_count = count_of_cycle(env.host.last_hs_cycle + 1);
    check(request_count == n && ((env.host.last_hs_cycle + 1 - round0_cycle) % SLOTS) <= 6,
          $sformatf("slew of channel %0d reached the unit in round %0d slot %0d", c, request_count,
                    (env.host.last_hs_cycle + 1 - round0_cycle) % SLOTS));
    apply_index = csh_round_map::index_of(request_count) + 2;
    seen = first_pass(c, env.host.last_hs_cycle, env.host.last_resp_cycle, apply_index);
    u = '0;
    u.chan = CHAN_W'(c);
    u.host = 1'b1;
    u.apply_index = INDEX_W'(apply_index);
    if (carrier) begin
      u.carr_slew_vld = 1'b1;
      u.carr_slew = 32'(value);
    end else begin
      u.code_slew_vld = 1'b1;
      u.code_slew = 32'(value);
    end
    env.model.host_update(c, u, seen);
    $display("round %0d (index %0d): %s slew %0d on channel %0d, apply index %0d, first pass %0d",
             n, csh_round_map::index_of(n), carrier ? "carrier" : "code", value, c, apply_index,
             seen);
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

  // the index register and the preset flag after a preset
  task automatic check_index();
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] ctrl;
    longint low_round;
    longint high_round;
    longint value;
    low_round = round_now();
    env.host.read_ok(csh_regs::tb_index(), low);
    high_round = round_now();
    env.host.read_ok(csh_regs::tb_index() + 20'h4, high);
    value = {16'd0, high[15:0], low};
    check(value >= low_round && value <= high_round,
          $sformatf("INDEX reads %0d between rounds %0d and %0d", value, low_round, high_round));
    env.host.read_ok(csh_regs::tb_ctrl(), ctrl);
    check(ctrl[2:0] == 3'b001, $sformatf("time base CTRL reads %h after the preset", ctrl));
  endtask

  task automatic check_late(int expected, bit irq_expected, int irq_rises);
    logic [31:0] late_update;
    logic [31:0] pending;
    env.host.read_ok(csh_regs::late_update(), late_update);
    env.host.read_ok(csh_regs::irq_pending(), pending);
    $display("LATE_UPDATE %0d (model %0d, expected %0d), loop_late pending %0d, irq_o[3] rises %0d",
             late_update, env.model.late_passes(), expected, pending[7], env.irq_rises[3]);
    check(env.irq_rises[3] == irq_rises, $sformatf("irq_o[3] rose %0d times, expected %0d",
                                                   env.irq_rises[3], irq_rises));
    check(late_update == 32'(expected), $sformatf("LATE_UPDATE %0d, expected %0d", late_update,
                                                  expected));
    check(env.model.late_passes() == expected,
          $sformatf("the model counts %0d late passes, the test expects %0d", env.model.late_passes(),
                    expected));
    check(pending[7] == irq_expected, $sformatf("loop_late pending %0d, expected %0d", pending[7],
                                                irq_expected));
  endtask

  // round n carries index(n - 1) + 1 + skip; skip_chan's slew applies at index(n - 1) + 1,
  // which the jump skips, and late_chan's at index(n - 1) + 2, first seen in round n
  task automatic jump(longint skip, int late_chan, bit late_carrier, int late_value, int skip_chan,
                      int pending_chan);
    longint n;
    longint index;
    env.quiet_bus();
    n = quiet_round(count_of_cycle(cycle) + 40, 120, pending_chan);
    index = csh_round_map::index_of(n - 1) + 1 + skip;
    env.host.write_ok(20'(CSH_TB_PRESET_LO), index[31:0]);
    env.host.write_ok(20'(CSH_TB_PRESET_HI), {16'd0, index[47:32]});
    if (skip_chan >= 0) slew_in_round(skip_chan, 1'b1, 32'sh2000_0000, n - 2);
    if (pending_chan >= 0) begin
      csh_chan_model m;
      m = env.model.cand[pending_chan][0];
      check(m.upd_loop.valid && longint'(m.upd_loop.upd.apply_index) > csh_round_map::index_of(n - 1) &&
            longint'(m.upd_loop.upd.apply_index) < index,
            $sformatf("channel %0d has no loop record waiting across the jump", pending_chan));
      $display("channel %0d: loop record for index %0d waits across the jump", pending_chan,
               m.upd_loop.upd.apply_index);
    end
    preset_at(n, index);
    slew_in_round(late_chan, late_carrier, late_value, n - 1);
    env.run_rounds(64);
    check_index();
    env.poll_rings = 1'b1;
  endtask

  initial begin
    longint first_epoch;
    longint run_end;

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

    env.set_lock(2, 3);
    env.set_prompts(1'b1);
    env.setup_ring(0, env.meas_ring);
    env.setup_ring(1, env.prompt_ring);
    env.host.write_ok(csh_regs::irq_enable(), 32'h3FFF);
    env.tie_band(0, 0);
    env.tie_band(1, 0);
    first_epoch = env.start_index[0] + 6000;
    env.set_epochs(first_epoch, 10230);

    foreach (env.plan[p]) begin
      sat_t s;
      s = env.sats[env.plan[p].sat];
      env.set_loop(env.plan[p].chan, loop_settings(env.plan[p].chan, env.codes[s.code]));
    end
    foreach (env.plan[p]) begin
      chan_cfg_t cfg;
      longint start_round;
      start_round = env.start_index[0] + longint'(env.plan[p].start_us) * 4092 / 100;
      cfg = env.sat_config(env.plan[p].sat, start_round, env.plan[p].tap_off);
      cfg.loop_reset = 1'b1;
      env.commit(env.plan[p].chan, cfg);
    end

    env.run_rounds(2 * Ms);
    check_late(0, 1'b0, 0);

    // the first pass that sees the record is its apply pass: on time
    jump(1, 0, 1'b1, 32'sh4000_0000, 2, -1);
    env.run_rounds(400);
    check_late(0, 1'b0, 0);

    // one round past: late by one sample
    env.run_rounds(Ms / 2);
    jump(2, 14, 1'b1, -32'sh3000_0000, 16, -1);
    env.run_rounds(400);
    check_late(1, 1'b1, 1);
    env.host.write_ok(csh_regs::irq_pending(), 32'h80);
    check_late(1, 1'b0, 1);

    // far past, with a closed loop's record waiting across the jump
    env.run_rounds(Ms / 2);
    jump(5002, 1, 1'b0, 32'sh0020_0000, 0, 3);
    env.run_rounds(400);
    check_late(2, 1'b1, 2);

    run_end = round_now() + 3 * Ms / 2;
    while (round_now() < run_end) env.run_rounds(1000);
    env.drain();
    begin
      logic [31:0] loop_late;
      env.host.read_ok(csh_regs::loop_late_count(), loop_late);
      check(loop_late == 0, $sformatf("loop engine LATE_COUNT %0d", loop_late));
    end
    check_late(2, 1'b1, 2);
    begin
      int flagged[int];
      foreach (env.board.seen_entries[k]) begin
        if (env.board.seen_entries[k].flags.late_update) flagged[int'(env.board.seen_entries[k].chan)]++;
      end
      foreach (flagged[c]) $display("channel %0d: late_update in %0d entries", c, flagged[c]);
      check(flagged.num() == 2 && flagged.exists(14) && flagged.exists(1),
            "late_update must show in the entries of channels 14 and 1 only");
    end
    env.summary();
    env.report(env.plan.size() * 3, Channels * 16);
    finish_test();
    $finish;
  end
endmodule
