module tb_preset_running;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_regs_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam longint Ms = 40920;
  localparam longint Index48 = 64'h0000_FFFF_FFFF_FFFF;
  localparam longint Wrap = 64'h0001_0000_0000_0000;
  localparam longint EpochPeriod = 4092;
  localparam longint PpsPeriod = 2500;
  localparam int PpsSlot = 3;
  localparam int ShortChan = 9;
  localparam int ArmedForward = 20;
  localparam int ArmedBackward = 21;

  // records are compared once the model has passed the round in which they were read, so
  // a preset in either direction never lets a record meet a model that has not made it
  // (the scoreboard's own gate compares indices, which a backward preset or the wrap moves)
  class preset_env extends csh_env;
    prompt_rec_t  held[$];
    longint       held_count[$];
    longint       meas_count[$];
    int           meas_seen;
    // measurement records read from here on are not compared, because the scoreboard
    // places a record by its index, which the 48-bit wrap takes back to 0
    longint       wrap_count;
    int           meas_skipped;
    int           after_wrap[int];

    function new(virtual csh_axil_if axil, virtual csh_axi_wr_if axi, int band_count,
                 virtual csh_misc_io pins, int channels);
      super.new(axil, axi, band_count, pins, channels);
      prompts_may_drop = 1'b1;
      meas_seen = 0;
      wrap_count = 64'h7FFF_FFFF_FFFF_FFFF;
      meas_skipped = 0;
    endfunction

    function longint count_now();
      return (cycle - round0_cycle) / longint'(SLOTS);
    endfunction

    virtual function void service();
      longint target;
      target = count_now() - model_lag;
      if (target >= model.next_count) model.run_to_count(target);
      while (held.size() > 0 && held_count[0] + 4 < model.next_count) begin
        prompt_rec_t p;
        longint read_count;
        read_count = held_count.pop_front();
        p = held.pop_front();
        if (read_count > wrap_count + 400 && longint'(p.index) < 64'h0000_0100_0000_0000) after_wrap[int'(p.chan)]++;
        board.compare_prompt(p);
      end
      while (meas_count.size() > 0 && meas_count[0] + 4 < model.next_count) begin
        meas_header_t h;
        meas_entry_t e[];
        h = board.header_pending.pop_front();
        e = board.meas_pending.pop_front();
        if (meas_count.pop_front() + 300 >= wrap_count) meas_skipped++;
        else board.compare_meas(h, e);
      end
    endfunction

    virtual task automatic poll();
      longint now;
      now = count_now();
      if (ring_read_on[0]) read_ring(0, meas_ring);
      if (ring_read_on[1]) read_ring(1, prompt_ring);
      while (prompt_wait.size() > 0) begin
        held.push_back(prompt_wait.pop_front());
        held_count.push_back(now);
      end
      while (meas_seen < meas_records) begin
        meas_count.push_back(now);
        meas_seen++;
      end
    endtask
  endclass

  typedef longint count_q_t[$];

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  preset_env env;
  int        closed_loop[$] = '{0, 3, 15};
  longint    pps_first_count;
  int        presets_done;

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

  // a 255-sample code period: 15 chips at just under 1/17 chip per sample, so that a
  // two-period dump's integration-control record applies after the next epoch
  function automatic chan_cfg_t row_255(longint start);
    chan_cfg_t cfg;
    cfg = short_row(start);
    cfg.code_freq = 32'd252_645_135;
    return cfg;
  endfunction

  // a 256-sample code period: 15 chips at 15/256 chip per sample
  function automatic chan_cfg_t short_row(longint start);
    chan_cfg_t cfg;
    cfg = '0;
    cfg.code.src = CodeLfsr;
    cfg.code.len_m1 = CHIP_W'(14);
    cfg.code.lfsr[0].len_m1 = LFSR_LEN_W'(3);
    cfg.code.lfsr[0].taps = LFSR_W'('b1100);
    cfg.code.lfsr[0].out_mask = LFSR_W'('b1000);
    cfg.code.lfsr[0].init0 = LFSR_W'('b1001);
    cfg.band = '0;
    cfg.load_freq = 1'b1;
    cfg.carr_freq = 32'd1_574_430;
    cfg.code_freq = 32'(15) << 24;
    cfg.start_index = INDEX_W'(start);
    return cfg;
  endfunction

  function automatic longint cycle_at(longint count, int slot);
    return round0_cycle + count * longint'(SLOTS) + longint'(slot);
  endfunction

  // round counts of a running channel's next code epochs, from the model's live state; the
  // frequency word is taken as constant, which the margins allow for
  function automatic count_q_t epochs_ahead(csh_model model, int c, longint upto);
    count_q_t list;
    csh_chan_model m;
    longint length;
    longint phase;
    longint step;
    longint n;
    m = model.cand[c][0];
    if (m.state != ChTracking && m.state != ChPreroll) return list;
    length = (longint'(m.active.code.len_m1) + 1) <<< 32;
    phase = (longint'(m.chip) <<< 32) + longint'(m.code_frac);
    step = longint'(m.code_freq);
    n = model.next_count;
    if (m.epoch_next) list.push_back(n);
    while (n < upto) begin
      longint k;
      k = (length - phase + step - 1) / step;
      n = n + k;
      phase = phase + k * step - length;
      list.push_back(n);
    end
    return list;
  endfunction

  // a round with no epoch of any running channel close before it, so no dump or update
  // record is on its way to a lane when the index jumps; a backward jump also keeps the
  // measurement epochs out of the rounds whose indices it repeats
  function automatic longint quiet_round(csh_model model, longint first, longint back);
    count_q_t epochs[Channels];
    for (int c = 0; c < Channels; c++) epochs[c] = epochs_ahead(model, c, first + 4000);
    for (longint n = first; n < first + 4000; n++) begin
      bit ok;
      ok = 1'b1;
      for (int c = 0; c < Channels && ok; c++) begin
        longint margin;
        margin = (c inside {closed_loop}) ? 120 : 8;
        foreach (epochs[c][k]) if (epochs[c][k] >= n - margin && epochs[c][k] <= n + 2) ok = 1'b0;
      end
      if (ok && back > 0) begin
        for (longint k = n - back - 2; k <= n + 2; k++) if (model.epoch_at_count(k)) ok = 1'b0;
      end
      if (ok) return n;
    end
    $fatal(1, "no quiet round after %0d", first);
  endfunction

  // the CTRL write with PRESET whose U falls in slot s; the preset round is the next round
  // for slots 0 to 11 and the one after for 12 and 13 (Preset of the round index)
  task automatic preset_at_slot(longint n, int s, longint value, bit epochs_on);
    logic [1:0] resp;
    longint u_count;
    longint u;
    longint hs;
    u_count = (s <= 11) ? n - 1 : n - 2;
    u = cycle_at(u_count, s);
    env.host.write_ok(20'(CSH_TB_PRESET_LO), value[31:0]);
    env.host.write_ok(20'(CSH_TB_PRESET_HI), {16'd0, value[47:32]});
    hs = u - 2;
    if (cycle >= hs - 1) begin
      fail($sformatf("preset for round count %0d set up too late", n));
      return;
    end
    while (cycle < hs - 1) @(posedge u_harness.clk);
    env.host.write(csh_regs::tb_ctrl(), 32'(CSH_TB_CTRL_PPS_EN | CSH_TB_CTRL_PRESET) |
                   (epochs_on ? 32'(CSH_TB_CTRL_EPOCH_EN) : 32'd0), resp, 4'hF, 1'b1);
    check(resp == RESP_OKAY, $sformatf("preset write answered %0d", resp));
    check(env.host.last_hs_cycle == hs, $sformatf("preset write handshake in %0d, aimed at %0d",
                                                  env.host.last_hs_cycle, hs));
    csh_round_map::add_preset(n, value & Index48);
    presets_done++;
    $display("preset with U in slot %0d of round count %0d: round count %0d carries %0d (D = %0d)", s,
             u_count, n, value & Index48, (value & Index48) - (csh_round_map::index_of(n - 1) + 1));
  endtask

  // loop-engine records that the late check of Preset of the round index counts: the round
  // index at the grant less the dump index plus 240 is positive as a 48-bit two's complement
  // number
  function automatic int spec_late_count(csh_model model);
    int late;
    late = 0;
    foreach (model.delivery.granted[k]) begin
      csh_dlv_record r;
      longint at;
      longint excess;
      r = model.delivery.granted[k];
      if (r.source != SRC_LOOP) continue;
      at = csh_round_map::index_of(r.grant / longint'(SLOTS)) & Index48;
      excess = (at - r.dump_index - 240) & Index48;
      if (excess != 0 && excess < Wrap / 2) begin
        late++;
        $display("loop record of channel %0d for dump %0d granted in round index %0d: late by the rule", r.upd.chan,
                 r.dump_index & Index48, at);
      end
    end
    return late;
  endfunction

  function automatic int loop_grants(csh_model model);
    int n;
    n = 0;
    foreach (model.delivery.granted[k]) if (model.delivery.granted[k].source == SRC_LOOP) n++;
    return n;
  endfunction

  task automatic check_start_index();
    for (int b = 0; b < 2; b++) begin
      logic [31:0] low;
      logic [31:0] high;
      env.host.read_ok(csh_regs::band_start(b), low);
      env.host.read_ok(csh_regs::band_start(b) + 20'h4, high);
      check({16'd0, high[15:0], low} == env.start_index[b],
            $sformatf("band %0d START_INDEX reads %0d after the presets, took %0d", b,
                      {16'd0, high[15:0], low}, env.start_index[b]));
    end
  endtask

  // the 1PPS rises: the first in the preset round that PPS_FIRST names, then every
  // PPS_PERIOD rounds whatever the presets
  function automatic void check_pps();
    check(env.pps_rises.size() >= 5, $sformatf("only %0d pps rises", env.pps_rises.size()));
    foreach (env.pps_rises[k]) begin
      longint expected;
      expected = cycle_at(pps_first_count + longint'(k) * PpsPeriod, PpsSlot);
      check(env.pps_rises[k] == expected, $sformatf("pps rise %0d in cycle %0d, expected %0d (round count %0d)",
                                                   k, env.pps_rises[k], expected,
                                                   pps_first_count + longint'(k) * PpsPeriod));
    end
  endfunction

  task automatic check_errors(string when, int late_update_expected);
    logic [31:0] late_count;
    logic [31:0] error;
    logic [31:0] late_update;
    logic [31:0] pending;
    logic [31:0] updates;
    env.host.read_ok(csh_regs::loop_late_count(), late_count);
    env.host.read_ok(20'(CSH_LOOP_ERROR), error);
    env.host.read_ok(csh_regs::late_update(), late_update);
    env.host.read_ok(csh_regs::irq_pending(), pending);
    env.host.read_ok(csh_regs::loop_updates(), updates);
    $display("%s: LATE_COUNT %0d, ERROR %h, LATE_UPDATE %0d (model %0d), loop_late pending %0d, UPDATES %0d, loop records granted in the model %0d, late by the rule of the late check %0d",
             when, late_count, error, late_update, env.model.late_passes(), pending[7], updates,
             loop_grants(env.model), spec_late_count(env.model));
    check(late_count == 0 && spec_late_count(env.model) == 0,
          $sformatf("%s: the loop engine counted %0d late records, the rule of the late check %0d", when, late_count,
                    spec_late_count(env.model)));
    check(error[0] == 1'b0, $sformatf("%s: loop engine ERROR.LATE set", when));
    check(late_update == 32'(late_update_expected) && env.model.late_passes() == late_update_expected,
          $sformatf("%s: LATE_UPDATE %0d, model %0d, expected %0d", when, late_update,
                    env.model.late_passes(), late_update_expected));
    check(pending[7] == 1'b0, $sformatf("%s: loop_late pending", when));
  endtask

  // a preset in each slot, forward and backward by turns, with the armed channels and the
  // 1PPS schedule on the first ones
  task automatic slot_presets();
    for (int k = 0; k < 2 * SLOTS; k++) begin
      int s;
      bit forward;
      longint n;
      longint d;
      longint value;
      s = k / 2;
      forward = (k % 2 == 0);
      d = forward ? 1500 + 97 * s : -(150 + 13 * s);
      env.pause_polling();
      n = quiet_round(env.model, env.count_now() + ((k < 2) ? 200 : 60), forward ? 0 : -d);
      value = csh_round_map::index_of(n - 1) + 1 + d;
      if (k == 0) begin
        // PPS waits for the first index, which only this jump reaches, and an armed channel
        // whose start index the jump passes starts in the preset round, late
        env.host.write_ok(20'(CSH_TB_PPS_FIRST_LO), value[31:0]);
        env.host.write_ok(20'(CSH_TB_PPS_FIRST_HI), {16'd0, value[47:32]});
        env.host.write_ok(20'(CSH_TB_PPS_SLOT), 32'(PpsSlot));
        env.host.write_ok(20'(CSH_TB_PPS_WIDTH), 32'd50);
        env.host.write_ok(20'(CSH_TB_PPS_PERIOD), 32'(PpsPeriod));
        env.host.write_ok(csh_regs::tb_ctrl(), 32'(CSH_TB_CTRL_PPS_EN | CSH_TB_CTRL_EPOCH_EN));
        pps_first_count = n;
        env.commit(ArmedForward, short_row(value - 200));
      end
      if (k == 1) begin
        // an armed channel whose start a backward jump delays by -D rounds
        env.commit(ArmedBackward, short_row(csh_round_map::index_of(n - 1) + 1 + 100));
      end
      check(env.count_now() < n - 4, $sformatf("preset for round count %0d prepared too late", n));
      preset_at_slot(n, s, value, 1'b1);
      env.poll_rings = 1'b1;
      env.run_rounds(150);
    end
  endtask

  // an integration-control record posted by a 2-period dump at index X for one period, with
  // apply index X + 256, an epoch of the channel. In the first trial that index falls where
  // the channel runs, in the second a jump puts it at a multiple of 65,536. The dump closed
  // at the apply index must be truncated with 256 samples.
  task automatic intctl_trial(bit at_zero);
    count_q_t list;
    longint x;
    longint n;
    longint value;
    longint target;
    csh_chan_model m;
    env.pause_polling();
    m = env.model.cand[ShortChan][0];
    check(m.int_periods == 2, $sformatf("channel %0d integrates %0d periods, not 2", ShortChan, m.int_periods));
    list = epochs_ahead(env.model, ShortChan, env.model.next_count + 4000);
    // dumps close at every second epoch, counted from the periods already in the integration
    x = -1;
    foreach (list[k]) begin
      if ((m.periods_in_int + k + 1) % 2 == 0 && list[k] > env.count_now() + 900) begin
        x = list[k];
        break;
      end
    end
    if (x < 0) $fatal(1, "no 2-period dump of channel %0d ahead", ShortChan);
    if (at_zero) begin
      n = quiet_round(env.model, env.count_now() + 60, 0);
      if (n > x - 600) $fatal(1, "no quiet round before the dump at count %0d", x);
      target = ((csh_round_map::index_of(x) >> 16) + 3) << 16;
      value = target - 256 - (x - n);
      preset_at_slot(n, 4, value, 1'b1);
    end else begin
      target = csh_round_map::index_of(x) + 256;
      check(target[15:0] != 16'd0, "the first trial's apply index has its low 16 bits at 0");
    end
    env.poll_rings = 1'b1;
    $display("channel %0d: 2-period dump at index %0d posts its integration control for index %0d",
             ShortChan, target - 256, target);
    // the INTCFG write is taken after the dump before X and before the dump at X
    env.wait_round(csh_round_map::index_of(x - 40));
    env.pause_polling();
    check(env.count_now() > x - 512 + 20 && env.count_now() < x - 10,
          $sformatf("INTCFG write at round count %0d for the dump at %0d", env.count_now(), x));
    env.set_intcfg(ShortChan, 1, 0, 1'b1);
    env.poll_rings = 1'b1;
    env.wait_round(target + 300);
    if (at_zero) env.commit(ShortChan, short_row(0), CmdDisableNow);
    env.run_rounds(300);
    begin
      bit truncated_seen;
      truncated_seen = 1'b0;
      foreach (env.chan_prompts[ShortChan][k]) begin
        prompt_rec_t r;
        r = env.chan_prompts[ShortChan][k];
        if (longint'(r.index) == target) begin
          truncated_seen = 1'b1;
          check(r.flags.truncated && r.samples == 256,
                $sformatf("channel %0d: the dump at index %0d has %0d samples and flags %b, expected 256 and truncated",
                          ShortChan, target, r.samples, r.flags));
        end
        if (longint'(r.index) >= target - 512 && longint'(r.index) <= target + 512) begin
          $display("channel %0d: prompt record index %0d samples %0d flags %b", ShortChan, r.index, r.samples,
                   r.flags);
        end
      end
      check(truncated_seen, $sformatf("channel %0d: no dump at index %0d, where the integration-control record applies",
                                      ShortChan, target));
    end
    if (!at_zero) begin
      // back to two periods for the second trial
      env.pause_polling();
      env.set_intcfg(ShortChan, 2, 0, 1'b1);
      env.poll_rings = 1'b1;
      env.run_rounds(1600);
    end
  endtask

  // a jump to 2^48 minus a few hundred with the loops closed, so a closed loop's dump falls
  // 100 rounds before the wrap and its record is granted before it and applies after it
  task automatic across_wrap();
    longint list[$];
    longint d_count;
    longint n;
    longint value;
    logic [31:0] updates_start;
    logic [31:0] updates_end;
    longint read_start[2];
    longint read_end[2];
    env.pause_polling();
    list = epochs_ahead(env.model, 3, env.model.next_count + 2 * Ms);
    d_count = -1;
    foreach (list[k]) if (list[k] > env.count_now() + 500) begin
      d_count = list[k];
      break;
    end
    if (d_count < 0) $fatal(1, "channel 3 has no epoch ahead");
    n = quiet_round(env.model, d_count - 320, 0);
    if (n > d_count - 150) $fatal(1, "no quiet round before channel 3's dump at %0d", d_count);
    // the dump of samples up to count d_count - 1 has index Wrap - 100
    value = Wrap - 100 - (d_count - n);
    read_start[0] = cycle;
    env.host.read_ok(csh_regs::loop_updates(), updates_start);
    read_start[1] = cycle;
    env.wrap_count = n;
    preset_at_slot(n, 7, value, 1'b1);
    env.poll_rings = 1'b1;
    $display("channel 3 dumps at index %0d, %0d rounds before the 48-bit wrap", Wrap - 100, 100);
    env.run_rounds(3 * Ms / 2);
    env.pause_polling();
    read_end[0] = cycle;
    env.host.read_ok(csh_regs::loop_updates(), updates_end);
    read_end[1] = cycle;
    env.run_rounds(40);
    // UPDATES against the loop records that the model granted between the two reads; no grant
    // may lie within 100 cycles of a read, because the chapter gives no cycle for the count
    begin
      int granted;
      granted = 0;
      foreach (env.model.delivery.granted[k]) begin
        csh_dlv_record r;
        longint g;
        r = env.model.delivery.granted[k];
        if (r.source != SRC_LOOP) continue;
        g = r.grant + round0_cycle;
        check(!(g > read_start[0] - 100 && g < read_start[1] + 100) && !(g > read_end[0] - 100 && g < read_end[1] + 100),
              $sformatf("a loop record granted in cycle %0d, too close to a read of UPDATES", g));
        if (g > read_start[1] && g < read_end[0]) granted++;
        if ((r.dump_index & Index48) > Wrap - 300) begin
          $display("loop record of channel %0d for dump %0d: granted in round index %0d, apply index %0d", r.upd.chan,
                   r.dump_index & Index48, csh_round_map::index_of(r.grant / longint'(SLOTS)) & Index48,
                   r.upd.apply_index);
        end
      end
      $display("the loop engine sent %0d records across the wrap, the model %0d", updates_end - updates_start, granted);
      check(updates_end - updates_start == 32'(granted) && granted >= 2,
            $sformatf("the loop engine sent %0d records across the wrap, the model %0d", updates_end - updates_start,
                      granted));
    end
    env.poll_rings = 1'b1;
  endtask

  // A second jump to just below 2^48. Channel 9 runs three-period integrations of a
  // 255-sample code, and its dump at index 2^48 - 128 posts one period with apply index 128,
  // past its next epoch at 127, so the new length takes effect at the epoch after that
  // (index 382), which closes the integration early. An armed channel committed before the
  // wrap with start index 300 starts at index 300.
  task automatic intctl_wrap();
    count_q_t list;
    csh_chan_model m;
    longint x;
    longint n;
    longint value;
    longint dump_index;
    longint next_index;
    longint full_index;
    int at;
    bit late_seen;
    bit full_seen;
    logic [31:0] late_start;
    env.set_intcfg(ShortChan, 3, 0, 1'b1);
    env.commit(ShortChan, row_255(round_now() + 600));
    env.run_rounds(4000);
    env.pause_polling();
    m = env.model.cand[ShortChan][0];
    check(m.int_periods == 3, $sformatf("channel %0d integrates %0d periods, not 3", ShortChan, m.int_periods));
    list = epochs_ahead(env.model, ShortChan, env.model.next_count + 4000);
    x = -1;
    at = -1;
    foreach (list[k]) begin
      if ((m.periods_in_int + k + 1) % 3 == 0 && list[k] > env.count_now() + 1500 && k + 2 < list.size()) begin
        x = list[k];
        at = k;
        break;
      end
    end
    if (x < 0) $fatal(1, "no 3-period dump of channel %0d ahead", ShortChan);
    n = quiet_round(env.model, env.count_now() + 60, 0);
    if (n > x - 700) $fatal(1, "no quiet round well before the dump at count %0d", x);
    dump_index = Wrap - 128;
    value = dump_index - (x - n);
    // the next epoch lies before the apply index and the one after it past it
    next_index = (dump_index + list[at + 1] - x) & Index48;
    full_index = (dump_index + list[at + 2] - x) & Index48;
    check(next_index < 128 && full_index > 128, $sformatf("channel %0d: epochs at %0d and %0d after the dump at %0d",
                                                          ShortChan, next_index, full_index, dump_index));
    env.wrap_count = n;
    preset_at_slot(n, 9, value, 1'b1);
    env.poll_rings = 1'b1;
    env.wait_round(csh_round_map::index_of(n + 2));
    env.commit(ArmedForward, short_row(300));
    check(env.count_now() < x - 520, "the armed channel was committed after the dump before the wrap");
    env.wait_round(csh_round_map::index_of(x - 40));
    env.pause_polling();
    check(env.count_now() > list[at - 1] + 20 && env.count_now() < x - 10,
          $sformatf("INTCFG write at round count %0d for the dump at %0d", env.count_now(), x));
    env.set_intcfg(ShortChan, 1, 0, 1'b1);
    env.poll_rings = 1'b1;
    $display("channel %0d: 3-period dump at index %0d posts one period for index 128, epochs at %0d and %0d",
             ShortChan, dump_index, next_index, full_index);
    env.run_rounds(2000);
    late_seen = 1'b0;
    full_seen = 1'b0;
    foreach (env.chan_prompts[ShortChan][k]) begin
      prompt_rec_t r;
      r = env.chan_prompts[ShortChan][k];
      if (longint'(r.index) >= Wrap - 1000 || longint'(r.index) < 2000) begin
        $display("channel %0d: prompt record index %0d samples %0d flags %b", ShortChan, r.index, r.samples, r.flags);
      end
      if (longint'(r.index) == next_index) late_seen = 1'b1;
      if (longint'(r.index) == full_index && r.flags.truncated &&
          longint'(r.samples) == list[at + 2] - x) full_seen = 1'b1;
    end
    check(!late_seen && full_seen, $sformatf("channel %0d: the one-period record did not wait for the epoch at index %0d",
                                             ShortChan, full_index));
    env.host.read_ok(20'(CSH_LATE_START), late_start);
    check(late_start == 1, $sformatf("LATE_START %0d after a start at index 300 armed before the wrap", late_start));
    foreach (env.chan_prompts[ArmedForward][k]) begin
      prompt_rec_t r;
      r = env.chan_prompts[ArmedForward][k];
      if (longint'(r.index) < 2000) begin
        $display("channel %0d: prompt record index %0d samples %0d flags %b", ArmedForward, r.index, r.samples, r.flags);
      end
    end
    env.commit(ArmedForward, short_row(0), CmdDisableNow);
    env.commit(ShortChan, short_row(0), CmdDisableNow);
  endtask

  initial begin
    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * 9;
    presets_done = 0;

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
    env.set_epochs(env.start_index[0] + 6000, EpochPeriod);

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
    env.set_intcfg(ShortChan, 2, 0, 1'b1);
    env.commit(ShortChan, short_row(env.start_index[0] + 9000));
    // the closed loops have made their first records before the jumps start
    for (int k = 0; k < 40 && loop_grants(env.model) < 3; k++) env.run_rounds(Ms / 10);
    check(loop_grants(env.model) >= 3, $sformatf("only %0d loop records before the presets", loop_grants(env.model)));
    check_errors("before the presets", 0);

    slot_presets();
    env.run_rounds(400);
    check_errors("after the presets in every slot", 0);
    begin
      logic [31:0] late_start;
      logic [31:0] pending;
      env.host.read_ok(20'(CSH_LATE_START), late_start);
      env.host.read_ok(csh_regs::irq_pending(), pending);
      check(late_start == 1, $sformatf("LATE_START %0d after a jump past one armed channel's start", late_start));
      check(pending[9] == 1'b1, "commit_error not pending after a jump past an armed channel's start");
      env.host.write_ok(csh_regs::irq_pending(), 32'h200);
    end
    check_start_index();
    env.commit(ArmedForward, short_row(0), CmdDisableNow);
    env.commit(ArmedBackward, short_row(0), CmdDisableNow);

    intctl_trial(1'b0);
    intctl_trial(1'b1);
    across_wrap();
    env.run_rounds(2000);
    intctl_wrap();
    env.run_rounds(500);
    env.pause_polling();
    check_errors("across the 48-bit wrap", 0);
    check_pps();
    env.poll_rings = 1'b1;
    env.run_rounds(300);
    env.poll();
    env.service();
    check(presets_done == 2 * SLOTS + 3, $sformatf("%0d presets made", presets_done));
    foreach (closed_loop[k]) begin
      int c;
      c = closed_loop[k];
      $display("channel %0d: %0d prompt records after the wrap compared", c,
               env.after_wrap.exists(c) ? env.after_wrap[c] : 0);
      check(env.after_wrap.exists(c) && env.after_wrap[c] >= 1,
            $sformatf("no prompt record of closed loop %0d after the wrap compared", c));
    end
    begin
      int late_flagged;
      late_flagged = 0;
      foreach (env.board.seen_entries[k]) if (env.board.seen_entries[k].flags.late_update) late_flagged++;
      check(late_flagged == 0, $sformatf("late_update in %0d measurement entries", late_flagged));
    end
    env.summary();
    $display("compared: %0d prompt records, %0d measurement entries", env.board.prompt_compared,
             env.board.meas_compared);
    $display("%0d measurement records read after the wrap, not compared", env.meas_skipped);
    env.report(200, Channels * 15);
    finish_test();
    $finish;
  end
endmodule
