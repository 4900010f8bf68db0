module tb_effect_cycles;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_regs_pkg::*;
  import csh_tb_env_pkg::*;
  import csh_tb_timed_pkg::*;

  localparam int Channels = 28;
  localparam int Sat = 0;
  // channels in slots 2, 4, 7 and 11, so that their dumps of one round meet nowhere on the way
  localparam int ChLoopEven = 2;
  localparam int ChLoopOdd = 7;
  localparam int ChSync = 18;
  localparam int ChInt = 25;
  // 25 chips at about 300 samples a period, secondary code of four periods
  localparam int SecLen = 4;
  localparam int SyncPeriods = 4;
  localparam longint EpochPeriod = 150;
  // rounds between the decision on a trial and the closing pass of its dump
  localparam longint Margin = 30;
  localparam int Attempts = 6;
  localparam logic [31:0] NomHigh = 32'd357_900_000;
  localparam logic [31:0] NomLow = 32'd357_899_000;
  localparam int AidHigh = 6000;
  localparam int AidLow = 5000;
  localparam int Kc1High = 20000;
  localparam int Kc1Low = 12000;
  localparam int Cn0Low = 'h1C00;
  localparam int Cn0High = 'hFF00;

  // rows of Register access timing as cycles after U; the coefficient row holds when U + 1
  // lies in an even round slot, so that W = U + 1
  localparam reg_row_t RowLoop = '{acts: 1, samples: 0, response: 2};
  localparam reg_row_t RowCoef = '{acts: 3, samples: 1, response: 4};
  localparam reg_row_t RowDump = '{acts: 2, samples: 1, response: 3};
  localparam reg_row_t RowLock = '{acts: 1, samples: 0, response: 2};

  typedef enum int {
    RegCtrl,
    RegAid,
    RegNom,
    RegCoef,
    RegIntcfg,
    RegSynccfg,
    RegSeccode,
    RegWindow,
    RegCarrThresh,
    RegFreqThresh,
    RegCn0Thresh
  } reg_e;

  // the cycle of a dump in which the unit reads each register, after the closing pass's head
  typedef enum int {
    AtIssue,
    AtCoefRead,
    AtTakeRead,
    AtForward
  } read_e;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  csh_timed_host timed;

  // the settings as the block holds them, kept apart from the model's objects
  csh_loop_cfg loop_now[int];
  csh_sync_cfg sync_now;
  chan_cfg_t sync_bank;
  int lock_now[LOCK_FIELDS];

  int trials;
  int attempts_used;
  string missed;

  function automatic csh_loop_cfg copy_loop(csh_loop_cfg from);
    csh_loop_cfg cfg;
    cfg = new();
    cfg.enable = from.enable;
    cfg.carr_mode = from.carr_mode;
    cfg.code_en = from.code_en;
    cfg.costas = from.costas;
    cfg.set = from.set;
    cfg.bump_count = from.bump_count;
    cfg.long_en = from.long_en;
    cfg.long_set = from.long_set;
    cfg.aid = from.aid;
    cfg.nom = from.nom;
    cfg.coef_k = from.coef_k;
    cfg.coef_s = from.coef_s;
    return cfg;
  endfunction

  // The carrier loop is open on the signal's own word and phase (the case starts the carrier
  // in phase at the channels' start), so the prompt stays in I and the lock detectors pass.
  // The code loop is a first-order DLL whose gain in set 1 differs from the others.
  function automatic csh_loop_cfg loop_settings(bit enable, bit code_on);
    csh_loop_cfg cfg;
    cfg = new();
    cfg.aid = AidLow;
    cfg.nom = NomHigh;
    cfg.enable = enable;
    cfg.carr_mode = 0;
    cfg.code_en = code_on;
    cfg.costas = 1'b0;
    cfg.set = 0;
    cfg.bump_count = 0;
    for (int s = 0; s < 4; s++) begin
      cfg.coef_k[s] = '{2803, 600, 40, 300, 20, Kc1High, 0};
      cfg.coef_s[s] = '{0, 4, 8, 4, 8, 0, 0};
    end
    cfg.coef_k[1][5] = 8000;
    return cfg;
  endfunction

  function automatic csh_sync_cfg secondary_search();
    csh_sync_cfg cfg;
    cfg = new();
    cfg.mode = 1;
    cfg.data = 1'b0;
    cfg.confirm = 1;
    cfg.len_m1 = SecLen - 1;
    cfg.loss = 15;
    cfg.bits = 0;
    cfg.thresh = 0;
    cfg.code = env.sat_mods[Sat].sec_code;
    return cfg;
  endfunction

  function automatic int lock_ctrl_word();
    return lock_now[LOCK_WINDOW] | (lock_now[LOCK_COUNT] << 8);
  endfunction

  function automatic read_e read_of(reg_e r);
    case (r)
      RegCtrl, RegAid, RegNom: return AtIssue;
      RegCoef: return AtCoefRead;
      RegIntcfg, RegSynccfg, RegSeccode: return AtTakeRead;
      default: return AtForward;
    endcase
  endfunction

  function automatic int chan_of(reg_e r, int trial);
    case (r)
      RegCtrl, RegAid, RegNom, RegCoef: return trial[0] ? ChLoopOdd : ChLoopEven;
      RegIntcfg: return ChInt;
      RegSynccfg, RegSeccode: return ChSync;
      default: return trial[0] ? ChLoopOdd : ChLoopEven;
    endcase
  endfunction

  // With no other dump near, a dump closed by the pass with head cycle h is taken in h + 12,
  // forwarded in h + 13 and issued in the first even round slot from h + 16 (interface
  // chapter, Delivery of update records).
  function automatic longint issue_after(longint h);
    return ((h + 16 - round0_cycle) % 2 == 0) ? h + 16 : h + 17;
  endfunction

  // cycle in which the unit reads the register for the dump closed by the pass at head h
  function automatic longint read_cycle(reg_e r, longint h);
    case (r)
      RegCtrl, RegAid, RegNom: return issue_after(h);
      RegCoef: return issue_after(h) + 31;
      RegIntcfg, RegSynccfg, RegSeccode: return h + 13;
      RegWindow: return h + 13 + 1;
      RegCarrThresh, RegFreqThresh: return h + 13 + 12;
      default: return h + 13 + 19;
    endcase
  endfunction

  // Epoch of the next dump of channel c whose closing pass is at least Margin rounds away,
  // from the model's state, for a constant integration length; later is the number of dumps
  // to pass over.
  function automatic longint next_dump(int c, longint margin = Margin);
    csh_chan_model m;
    longint e;
    int k;
    m = env.model.cand[c][0];
    e = env.model.next_round - 1;
    k = 0;
    forever begin
      e = env.epoch_after(c, e + 1);
      if (e < 0) return -1;
      k++;
      if ((m.periods_in_int + k) % m.int_periods == 0 && e - 1 >= round_now() + margin) return e;
    end
  endfunction

  // the lock unit has seen every dump of c before the next one, which starts a window
  function automatic bit window_starts(int c);
    csh_chan_model m;
    m = env.model.cand[c][0];
    for (int k = env.model.delivery.dumps.size() - 1; k >= 0; k--) begin
      if (env.model.delivery.dumps[k].chan == c) begin
        if (env.model.delivery.dumps[k].forward < 0) return 1'b0;
        break;
      end
    end
    return m.lock_state.n == 0 && next_dump(c) == next_dump(c, -1000);
  endfunction

  function automatic csh_dlv_dump find_dump(int c, longint index);
    for (int k = env.model.delivery.dumps.size() - 1; k >= 0; k--) begin
      csh_dlv_dump d;
      d = env.model.delivery.dumps[k];
      if (d.chan == c && d.index == index) return d;
    end
    return null;
  endfunction

  // the model in step with the block up to round r
  task automatic model_past(longint r);
    env.wait_round(r + env.model_lag + 2);
    while (env.model.next_round <= r) @(posedge env.host.vif.clk);
  endtask

  // the write of one trial, acting from cycle acts, and the same write in the model
  task automatic place_write(reg_e r, int c, longint acts);
    longint model_acts;
    string what;
    model_acts = acts - round0_cycle;
    what = $sformatf("%s of channel %0d", r.name(), c);
    case (r)
      RegCtrl: begin
        loop_now[c].set = 1 - loop_now[c].set;
        env.model.loop_write(c, loop_now[c], model_acts);
        timed.write_acting(csh_regs::loop_ctrl(c), loop_now[c].ctrl_word(), acts, RowLoop, what);
      end
      RegAid: begin
        loop_now[c].aid = (loop_now[c].aid == AidLow) ? AidHigh : AidLow;
        env.model.loop_write(c, loop_now[c], model_acts);
        timed.write_acting(csh_regs::loop_aid(c), 32'(loop_now[c].aid), acts, RowLoop, what);
      end
      RegNom: begin
        loop_now[c].nom = (loop_now[c].nom == NomLow) ? NomHigh : NomLow;
        env.model.loop_write(c, loop_now[c], model_acts);
        timed.write_acting(csh_regs::loop_nom(c), loop_now[c].nom, acts, RowLoop, what);
      end
      RegCoef: begin
        int s;
        int kc1;
        s = loop_now[c].set;
        kc1 = (loop_now[c].coef_k[s][5] == Kc1High) ? Kc1Low : Kc1High;
        loop_now[c].coef_k[s][5] = kc1;
        env.model.coef_write(c, s, 5, kc1, loop_now[c].coef_s[s][5], model_acts);
        timed.write_acting(csh_regs::loop_coef(c, s, 5), 32'(kc1) | (32'(loop_now[c].coef_s[s][5]) << 16),
                           acts, RowCoef, what);
      end
      RegIntcfg: begin
        env.model.intcfg_write(c, 1'b1, 1, 0, model_acts);
        timed.write_acting(20'(CSH_INTCFG(c)), 32'd1 | (32'd1 << 16), acts, RowDump, what);
      end
      RegSynccfg: begin
        env.model.sync_write(c, sync_now, model_acts);
        timed.write_acting(20'h05300 + 20'(4 * c), sync_now.word(), acts, RowDump, what);
      end
      RegSeccode: begin
        env.model.sync_write(c, sync_now, model_acts);
        timed.write_acting(20'h05800 + 20'(16 * c), sync_now.code[31:0], acts, RowDump, what);
      end
      RegWindow: begin
        lock_now[LOCK_WINDOW] = 1 - lock_now[LOCK_WINDOW];
        env.model.lock_write(LOCK_WINDOW, lock_now[LOCK_WINDOW], model_acts);
        env.model.lock_write(LOCK_COUNT, lock_now[LOCK_COUNT], model_acts);
        timed.write_acting(csh_regs::lock_ctrl(), 32'(lock_ctrl_word()), acts, RowLock, what);
      end
      RegCarrThresh: begin
        lock_now[LOCK_CARR] = (lock_now[LOCK_CARR] == 64) ? 255 : 64;
        env.model.lock_write(LOCK_CARR, lock_now[LOCK_CARR], model_acts);
        timed.write_acting(20'(CSH_CARR_THRESH), 32'(lock_now[LOCK_CARR]), acts, RowLock, what);
      end
      RegFreqThresh: begin
        lock_now[LOCK_FREQ] = (lock_now[LOCK_FREQ] == 64) ? 0 : 64;
        env.model.lock_write(LOCK_FREQ, lock_now[LOCK_FREQ], model_acts);
        timed.write_acting(20'(CSH_FREQ_THRESH), 32'(lock_now[LOCK_FREQ]), acts, RowLock, what);
      end
      default: begin
        lock_now[LOCK_CN0] = (lock_now[LOCK_CN0] == Cn0Low) ? Cn0High : Cn0Low;
        env.model.lock_write(LOCK_CN0, lock_now[LOCK_CN0], model_acts);
        timed.write_acting(csh_regs::cn0_thresh(), 32'(lock_now[LOCK_CN0]), acts, RowLock, what);
      end
    endcase
  endtask

  // an INTCFG write at no particular cycle, acting from U + 2 with U two cycles after the
  // write handshake
  task automatic intcfg_now(int c, int periods);
    env.host.write_ok(20'(CSH_INTCFG(c)), 32'(periods) | (32'd1 << 16));
    env.model.intcfg_write(c, 1'b1, periods, 0, env.host.last_hs_cycle + 4 - round0_cycle);
  endtask

  // the state that a trial of register r starts from
  task automatic ready_for(reg_e r, int c);
    csh_chan_model m;
    int guard;
    guard = 0;
    forever begin
      m = env.model.cand[c][0];
      case (r)
        RegIntcfg: if (m.dm_known && m.dm_len == 2 && m.int_periods == 2 && !m.upd_int.valid &&
                       !m.pending_int_valid) return;
        RegSynccfg, RegSeccode: if (m.sy_synced && m.dm_known && m.dm_len == SyncPeriods &&
                                    m.int_periods == SyncPeriods && !m.upd_int.valid &&
                                    !m.pending_int_valid) return;
        RegWindow: if (window_starts(c)) return;
        default: if (!m.upd_int.valid && !m.pending_int_valid) return;
      endcase
      if (++guard > 60) begin
        fail($sformatf("%s: channel %0d never reached the state of a trial", r.name(), c));
        return;
      end
      env.run_rounds(100);
    end
  endtask

  // Sync on the secondary code starts again only from a commit, because a settings write
  // leaves the generator's index unknown.
  task automatic sync_again();
    env.commit(ChSync, sync_bank);
  endtask

  // One trial: the write acts offset cycles from the cycle in which the unit reads the
  // register for the next dump of the channel, and that dump's cycles in the model must be
  // those the placement assumed. A dump that met another on its way is tried again.
  task automatic trial(reg_e r, int offset);
    int c;
    bit done;
    c = chan_of(r, trials);
    done = 1'b0;
    for (int attempt = 0; attempt < Attempts && !done; attempt++) begin
      longint x;
      longint h;
      longint acts;
      csh_dlv_dump d;
      longint expect_take;
      longint expect_issue;
      attempts_used++;
      ready_for(r, c);
      x = next_dump(c);
      if (x < 0) begin
        fail($sformatf("%s: channel %0d has no next dump", r.name(), c));
        return;
      end
      h = cycle_of_round(x - 1) + longint'(c % SLOTS);
      acts = read_cycle(r, h) + longint'(offset);
      timed.hold();
      if (cycle + 40 > acts) begin
        timed.let_go();
        $display("%s offset %0d: the write for the dump at %0d is too late, tried again", r.name(), offset, x);
        continue;
      end
      place_write(r, c, acts);
      timed.let_go();
      $display("round %0d: %s of channel %0d acts %0d cycles from its read for the dump at %0d",
               round_now(), r.name(), c, offset, x);

      model_past(x + 8);
      d = find_dump(c, x);
      expect_take = h + 12 - round0_cycle;
      expect_issue = issue_after(h) - round0_cycle;
      if (d == null || d.take != expect_take || d.forward != expect_take + 1 || d.issue != expect_issue) begin
        $display("%s offset %0d: the dump at %0d was %s, tried again", r.name(), offset, x,
                 (d == null) ? "not made" : $sformatf("taken in %0d, forwarded in %0d and issued in %0d, not %0d, %0d and %0d",
                                                      d.take, d.forward, d.issue, expect_take,
                                                      expect_take + 1, expect_issue));
        if (r == RegSynccfg || r == RegSeccode) sync_again();
        if (r == RegIntcfg) intcfg_now(ChInt, 2);
        continue;
      end

      // the write fell on the side of the read that its offset gives
      case (r)
        RegCtrl: begin
          csh_loop_state st;
          int used;
          st = env.model.cand[c][0].loop_state;
          used = -1;
          foreach (st.set_index[k]) if (st.set_index[k] == x) used = st.set_used[k];
          check(used == ((offset <= 0) ? loop_now[c].set : 1 - loop_now[c].set),
                $sformatf("CTRL offset %0d: the model used set %0d for the dump at %0d", offset, used, x));
        end
        RegIntcfg, RegSynccfg, RegSeccode: begin
          check((d.int_rec != null) == (offset <= 0),
                $sformatf("%s offset %0d: the model %s a length for the dump at %0d", r.name(), offset,
                          (d.int_rec != null) ? "posted" : "did not post", x));
        end
        default: ;
      endcase
      done = 1'b1;
    end
    if (!done) missed = {missed, $sformatf(" %s/%0d", r.name(), offset)};
    trials++;

    // the state of the next trial
    case (r)
      RegIntcfg: begin
        env.run_rounds(1200);
        intcfg_now(ChInt, 2);
      end
      RegSynccfg, RegSeccode: begin
        env.run_rounds(1500);
        sync_again();
      end
      default: ;
    endcase
  endtask

  // the placement's cycles against the model's for the dump of c at x, with h its head
  function automatic bit placed(int c, longint x, longint h, string what);
    csh_dlv_dump d;
    longint take;
    d = find_dump(c, x);
    take = h + 12 - round0_cycle;
    if (d != null && d.take == take && d.forward == take + 1 && d.issue == issue_after(h) - round0_cycle) begin
      return 1'b1;
    end
    $display("%s: the dump of channel %0d at %0d met another on its way, tried again", what, c, x);
    return 1'b0;
  endfunction

  // LOCK_COUNT changes a flag only from a count between 0 and the old limit, so the first
  // window of the channel after CN0_THRESH rises brings the code lock count from 3 to 2
  // and the count written from 3 to 1 acts around the read of the second window: with the
  // new limit the flag falls there, with the old one it stays
  task automatic count_trial(int offset);
    int c;
    bit done;
    c = trials[0] ? ChLoopOdd : ChLoopEven;
    done = 1'b0;
    for (int attempt = 0; attempt < Attempts && !done; attempt++) begin
      longint first;
      longint second;
      longint h1;
      longint h2;
      csh_dlv_dump d;
      int guard;
      attempts_used++;

      // limit 3 with every window passing
      env.host.write_ok(csh_regs::lock_ctrl(), 32'd3 << 8);
      env.model.lock_write(LOCK_WINDOW, 0, env.host.last_hs_cycle + 3 - round0_cycle);
      env.model.lock_write(LOCK_COUNT, 3, env.host.last_hs_cycle + 3 - round0_cycle);
      lock_now[LOCK_WINDOW] = 0;
      lock_now[LOCK_COUNT] = 3;
      env.host.write_ok(csh_regs::cn0_thresh(), 32'(Cn0Low));
      env.model.lock_write(LOCK_CN0, Cn0Low, env.host.last_hs_cycle + 3 - round0_cycle);
      lock_now[LOCK_CN0] = Cn0Low;
      guard = 0;
      do begin
        env.run_rounds(300);
        if (++guard > 20) begin
          fail($sformatf("LOCK_COUNT: channel %0d never held its code lock count at 3", c));
          return;
        end
      end while (!(env.model.cand[c][0].lock_state.counter[2] == 3 && window_starts(c)));

      first = next_dump(c);
      second = env.epoch_after(c, first + 1);
      h1 = cycle_of_round(first - 1) + longint'(c % SLOTS);
      h2 = cycle_of_round(second - 1) + longint'(c % SLOTS);
      timed.hold();
      if (cycle + 40 > read_cycle(RegCn0Thresh, h1) - 1) begin
        timed.let_go();
        continue;
      end
      place_write(RegCn0Thresh, c, read_cycle(RegCn0Thresh, h1) - 1);
      timed.let_go();
      env.wait_round(first + 20);
      timed.hold();
      lock_now[LOCK_COUNT] = 1;
      env.model.lock_write(LOCK_WINDOW, lock_now[LOCK_WINDOW], read_cycle(RegCn0Thresh, h2) + offset - round0_cycle);
      env.model.lock_write(LOCK_COUNT, 1, read_cycle(RegCn0Thresh, h2) + offset - round0_cycle);
      timed.write_acting(csh_regs::lock_ctrl(), 32'(lock_ctrl_word()), read_cycle(RegCn0Thresh, h2) + offset,
                         RowLock, "LOCK_COUNT");
      timed.let_go();
      $display("round %0d: LOCK_COUNT acts %0d cycles from its read for channel %0d's dump at %0d", round_now(),
               offset, c, second);
      model_past(second + 8);
      if (!placed(c, first, h1, "LOCK_COUNT") || !placed(c, second, h2, "LOCK_COUNT")) continue;
      d = find_dump(c, second);
      check(d.lock_rec != null && d.lock_rec.upd.lock.code_lock == (offset > 0),
            $sformatf("LOCK_COUNT offset %0d: the model's code lock after the dump at %0d is not %0d", offset,
                      second, offset > 0));
      done = 1'b1;
    end
    if (!done) missed = {missed, $sformatf(" LOCK_COUNT/%0d", offset)};
    trials++;
  endtask

  task automatic start_channel(int c, csh_loop_cfg loop, longint start_round, bit secondary);
    chan_cfg_t cfg;
    int accepted;
    env.load_code_ram(c, env.code_chips[env.sats[Sat].code], RESP_OKAY, accepted);
    cfg = env.sat_config(Sat, start_round, '{128, 64, 0, -64, -128});
    cfg.loop_reset = 1'b1;
    if (secondary) begin
      cfg = env.with_secondary(cfg, Sat);
      sync_bank = cfg;
    end
    env.set_loop(c, loop);
    loop_now[c] = copy_loop(loop);
    env.commit(c, cfg);
  endtask

  initial begin
    longint start_round;
    reg_e order[$];

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * 6;
    timed = new(env.host);
    trials = 0;
    attempts_used = 0;
    missed = "";

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.start_band(0);
    env.start_band(1);
    env.start_background();
    env.set_requant(0, 12, 26, 40);
    lock_now = '{0, 1, Cn0Low, 64, 64};
    env.set_lock(lock_now[LOCK_WINDOW], lock_now[LOCK_COUNT]);
    env.set_prompts(1'b1);
    env.setup_ring(0, env.meas_ring);
    env.setup_ring(1, env.prompt_ring);
    env.host.write_ok(csh_regs::irq_enable(), 32'h3FFF);
    env.tie_band(0, 0);
    env.tie_band(1, 0);

    start_round = env.start_index[0] + 3000;
    env.set_epochs(start_round + 1000, EpochPeriod);
    env.set_intcfg(ChInt, 2, 0, 1'b1);
    env.set_intcfg(ChSync, SyncPeriods, 0, 1'b1);
    sync_now = secondary_search();
    env.set_sync(ChSync, secondary_search());
    start_channel(ChLoopEven, loop_settings(1'b1, 1'b1), start_round, 1'b0);
    start_channel(ChLoopOdd, loop_settings(1'b1, 1'b1), start_round + 3, 1'b0);
    start_channel(ChInt, loop_settings(1'b0, 1'b0), start_round + 5, 1'b0);
    start_channel(ChSync, loop_settings(1'b1, 1'b0), start_round + 7, 1'b1);
    env.wait_round(start_round + 6000);

    order = '{RegCtrl, RegAid, RegNom, RegCoef, RegIntcfg, RegSynccfg, RegSeccode, RegWindow, RegCarrThresh,
              RegFreqThresh, RegCn0Thresh};
    foreach (order[k]) begin
      // the coefficient read lies in an odd round slot and every write acts in an even one
      for (int offset = -1; offset <= 1; offset++) begin
        if (order[k] == RegCoef && offset == 0) continue;
        trial(order[k], offset);
        // a trial on the other loop channel for the registers of the loop engine and lock unit
        if (read_of(order[k]) == AtIssue || read_of(order[k]) == AtCoefRead ||
            read_of(order[k]) == AtForward) begin
          trial(order[k], offset);
        end
      end
    end

    for (int offset = -1; offset <= 1; offset++) begin
      count_trial(offset);
      count_trial(offset);
    end

    env.drain();
    env.check_no_late();
    env.summary();
    $display("%0d trials in %0d attempts, missed:%s", trials, attempts_used, (missed == "") ? " none" : missed);
    check(missed == "", $sformatf("trials whose dump never met the placement:%s", missed));
    env.report(200, 1000);
    finish_test();
    $finish;
  end
endmodule
