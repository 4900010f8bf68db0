module tb_update_delivery;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_regs_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam int Sats = 4;
  localparam longint Period = 4092;
  localparam int EpochPeriod = 193;
  localparam longint HalfChip = 64'sd1 <<< 31;
  // satellite epochs lie this many rounds apart
  localparam int Spacing = 5;
  // offsets from the actual grant that each sweep must cover, the writes placed before the
  // sweep (which leave the loop record after the slew's apply pass and after the disabling
  // pass), and the limit on the number of periods
  localparam int Covered = 14;
  localparam int Early[2][2] = '{'{-28, -24}, '{-22, -19}};
  localparam int MinTrials = 30;
  localparam int MaxPeriods = 34;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;

  // each satellite has six channels on both lanes: a bump-jump channel half a chip behind
  // it, three closed carrier loops and two closed carrier loops that are disabled in turn
  int bump_chan[Sats] = '{0, 1, 2, 3};
  int load_chans[Sats][3] = '{'{4, 8, 22}, '{5, 9, 23}, '{6, 10, 24}, '{7, 11, 25}};
  int stop_chans[Sats][2] = '{'{14, 18}, '{15, 19}, '{16, 20}, '{17, 21}};
  int intcfg_chans[2] = '{8, 23};

  longint start_round;
  chan_cfg_t plain[int];

  // one swept write: a host code slew to a bump-jump channel or a disable now, with its
  // handshake cycle and the dump whose loop record it was placed around
  typedef struct {
    bit     stop;
    int     chan;
    int     offset;
    longint dump_index;
    longint hs;
    longint apply_index;
  } trial_t;

  trial_t trials[$];
  // offset reached less offset aimed at, in the channel's last trial
  int     aim_error[int];
  longint discard_reads[$];
  longint discard_values[$];
  int     cancels;

  function automatic chan_cfg_t shift_start(chan_cfg_t cfg, longint delta);
    longint span;
    longint phase;
    span = (longint'(cfg.code.len_m1) + 1) <<< 32;
    phase = (((longint'(cfg.start_chip) <<< 32) | longint'(cfg.start_frac)) + delta) % span;
    if (phase < 0) phase += span;
    cfg.start_chip = CHIP_W'(phase >>> 32);
    cfg.start_frac = phase[31:0];
    return cfg;
  endfunction

  function automatic chan_cfg_t config_at(int sat, longint start, bit behind);
    chan_cfg_t cfg;
    cfg = env.sat_config(sat, start, '{128, 64, 0, -64, -128});
    cfg.loop_reset = 1'b1;
    if (behind) cfg = shift_start(cfg, -HalfChip);
    return cfg;
  endfunction

  task automatic set_loop(int c, bit bump);
    csh_loop_cfg cfg;
    cfg = new();
    cfg.aid = 0;
    cfg.nom = 32'h4000_0000;
    cfg.enable = 1'b1;
    cfg.carr_mode = bump ? 0 : 1 + (c % 2);
    cfg.code_en = 1'b0;
    cfg.costas = 1'b0;
    cfg.set = 0;
    cfg.bump_count = bump ? 1 : 0;
    for (int s = 0; s < 4; s++) begin
      cfg.coef_k[s] = '{2803, 600, 40, 300, 20, 840, 0};
      cfg.coef_s[s] = '{0, 4, 8, 4, 8, 0, 0};
    end
    env.host.write_ok(csh_regs::loop_aid(c), 32'(cfg.aid));
    env.host.write_ok(csh_regs::loop_nom(c), cfg.nom);
    for (int j = 0; j < 7; j++) begin
      env.host.write_ok(csh_regs::loop_coef(c, 0, j),
                        32'(cfg.coef_k[0][j] & 'hFFFF) | (32'(cfg.coef_s[0][j] & 31) << 16));
    end
    env.host.write_ok(csh_regs::loop_ctrl(c), cfg.ctrl_word());
    env.model.loop_cfg[c] = cfg;
  endtask

  function automatic csh_dlv_record find_record(int source, int c, longint first_index, longint last_index);
    foreach (env.model.delivery.granted[k]) begin
      csh_dlv_record r;
      r = env.model.delivery.granted[k];
      if (r.source == source && int'(r.upd.chan) == c && r.dump_index >= first_index &&
          r.dump_index <= last_index) return r;
    end
    return null;
  endfunction

  // the first host record of channel c granted at or after cycle t
  function automatic csh_dlv_record host_record(int c, longint t);
    foreach (env.model.delivery.granted[k]) begin
      csh_dlv_record r;
      r = env.model.delivery.granted[k];
      if (r.source == SRC_HOST && int'(r.upd.chan) == c && r.grant >= t) return r;
    end
    return null;
  endfunction

  // cycles from the head of the closing pass to the grant of the channel's last loop record
  function automatic longint last_grant_delay(int c);
    for (int k = env.model.delivery.granted.size() - 1; k >= 0; k--) begin
      csh_dlv_record r;
      r = env.model.delivery.granted[k];
      if (r.source == SRC_LOOP && int'(r.upd.chan) == c) begin
        return r.grant - csh_delivery::head_cycle(c, r.dump_index);
      end
    end
    return 65;
  endfunction

  // A host slew is placed against the first cycle in which the loop record is offered, which
  // is the grant of a record that meets no other, because a host record offered in the
  // record's grant cycle can take that grant. A disable now is placed against the grant.
  function automatic int trial_offset(trial_t x, csh_dlv_record loop);
    return int'(x.hs - (x.stop ? loop.grant : loop.offer));
  endfunction

  // handshake offsets from the loop record's grant reached so far, by kind
  function automatic void reached(ref bit hit[2][int], ref int count[2]);
    count = '{0, 0};
    foreach (trials[k]) begin
      csh_dlv_record loop;
      loop = find_record(SRC_LOOP, trials[k].chan, trials[k].dump_index - 2, trials[k].dump_index + 2);
      count[trials[k].stop]++;
      if (loop != null && (trials[k].stop || loop.upd.code_slew_vld)) begin
        int kind;
        int offset;
        int c;
        kind = int'(trials[k].stop);
        offset = trial_offset(trials[k], loop);
        c = trials[k].chan;
        hit[kind][offset] = 1'b1;
        aim_error[c] = offset - trials[k].offset;
      end
    end
  endfunction

  // the next offset of a kind: the early writes, then the first offset around the grant not
  // reached yet, counted on from the last one tried, then the whole range again
  function automatic int next_offset(bit stop, ref bit hit[2][int], ref int count[2], ref int cursor[2]);
    if (count[stop] < 2) return Early[stop][count[stop]];
    for (int k = 0; k < 2 * Covered + 1; k++) begin
      int d;
      d = -Covered + (cursor[stop] + k) % (2 * Covered + 1);
      if (!hit[stop].exists(d)) begin
        cursor[stop] = (d + Covered + 1) % (2 * Covered + 1);
        return d;
      end
    end
    cursor[stop] = (cursor[stop] + 1) % (2 * Covered + 1);
    return -Covered + cursor[stop];
  endfunction

  function automatic bit sweep_done(ref bit hit[2][int], ref int count[2]);
    bit done;
    done = 1'b1;
    for (int kind = 0; kind < 2; kind++) begin
      string missing;
      missing = "";
      for (int d = -Covered; d <= Covered; d++) if (!hit[kind].exists(d)) missing = {missing, $sformatf(" %0d", d)};
      $display("round %0d: %0d %s trials, offsets not reached:%s", round_now(), count[kind],
               kind ? "disable now" : "code slew", missing);
      if (count[kind] < MinTrials || missing != "") done = 1'b0;
    end
    return done;
  endfunction

  // round of the satellite's code epoch at or after round r, from a channel that follows it
  function automatic longint sat_epoch(int sat, longint r);
    return env.epoch_after(load_chans[sat][0], r);
  endfunction

  function automatic update_t code_slew(int c, longint hs, logic [31:0] value);
    update_t u;
    u = '0;
    u.chan = CHAN_W'(c);
    u.host = 1'b1;
    // the register slave launches the write in hs + 1 and presents it to the unit from hs + 2
    u.apply_index = INDEX_W'(round_of_cycle(hs + 2) + 2);
    u.code_slew_vld = 1'b1;
    u.code_slew = value;
    return u;
  endfunction

  // a host code slew of minus half a chip or a disable now, its handshake offset cycles
  // from the grant that the channel's loop record had one period before
  task automatic swept_write(bit stop, int c, int offset, longint index);
    trial_t x;
    longint target;
    logic [1:0] resp;
    target = round0_cycle + csh_delivery::head_cycle(c, index) + last_grant_delay(c) + offset;
    // a write that the one before it leaves no room for is not made, and the sweep goes on
    if (cycle >= target - 2) begin
      $display("write to channel %0d for the dump at %0d not made, %0d cycles too late", c, index,
               cycle - target + 2);
      return;
    end
    while (cycle < target - 1) @(posedge env.host.vif.clk);
    x.stop = stop;
    x.chan = c;
    x.offset = offset;
    x.dump_index = index;
    x.apply_index = -1;
    if (stop) begin
      env.host.write(csh_regs::commit(), 32'(c) | 32'h100, resp, 4'hF, 1'b1);
      check(resp == RESP_OKAY, $sformatf("disable now of channel %0d answered %0d", c, resp));
      x.hs = env.host.last_hs_cycle - round0_cycle;
      env.model.commit(c, CmdDisableNow, plain[c], x.hs);
    end else begin
      update_t u;
      env.host.write(csh_regs::slew(c, 1'b0), 32'(-(32'sd1 <<< 23)), resp, 4'hF, 1'b1);
      check(resp == RESP_OKAY, $sformatf("code slew of channel %0d answered %0d", c, resp));
      x.hs = env.host.last_hs_cycle - round0_cycle;
      u = code_slew(c, x.hs, 32'(-(32'sd1 <<< 23)));
      x.apply_index = longint'(u.apply_index);
      env.model.host_slew_write(c, u, x.hs);
    end
    trials.push_back(x);
    $display("%s of channel %0d: handshake in cycle %0d, %0d cycles from the head of the pass of %0d",
             stop ? "disable now" : "code slew", c, x.hs, x.hs - csh_delivery::head_cycle(c, index), index);
  endtask

  // a bump-jump slew that no swept write met is taken back by a host slew that joins it,
  // so that the channel stays half a chip behind its satellite
  task automatic cancel_jump(int c);
    csh_chan_model m;
    logic [1:0] resp;
    foreach (trials[k]) if (!trials[k].stop && trials[k].chan == c && trials[k].hs > cycle - round0_cycle - 3000) return;
    m = env.model.cand[c][0];
    if (!(m.code_wait.valid && m.code_wait.loop_records > 0 && m.code_wait.host_records == 0)) return;
    env.host.write(csh_regs::slew(c, 1'b0), 32'(-(32'sd1 <<< 23)), resp);
    check(resp == RESP_OKAY, $sformatf("code slew of channel %0d answered %0d", c, resp));
    env.model.host_slew_write(c, code_slew(c, env.host.last_hs_cycle - round0_cycle, 32'(-(32'sd1 <<< 23))),
                              env.host.last_hs_cycle - round0_cycle);
    cancels++;
  endtask

  task automatic read_discarded();
    logic [31:0] value;
    env.host.read_ok(csh_regs::discarded(), value);
    discard_reads.push_back(round_now());
    discard_values.push_back(longint'(value));
  endtask

  // each DISCARDED read lies in a round at least 20 rounds from every discarding pass
  task automatic check_discard_reads();
    foreach (discard_reads[k]) begin
      longint earlier;
      bit quiet;
      earlier = 0;
      quiet = 1'b1;
      foreach (env.model.discard_rounds[j]) begin
        if (env.model.discard_rounds[j] < discard_reads[k]) earlier++;
        if (env.model.discard_rounds[j] >= discard_reads[k] - 20 &&
            env.model.discard_rounds[j] <= discard_reads[k] + 20) quiet = 1'b0;
      end
      check(quiet, $sformatf("DISCARDED read in round %0d, within 20 rounds of a discard", discard_reads[k]));
      check(discard_values[k] == earlier, $sformatf("DISCARDED reads %0d in round %0d, the model counts %0d",
                                                   discard_values[k], discard_reads[k], earlier));
    end
  endtask

  // handshake offsets from the loop record's grant, and what the rule made of each trial
  task automatic check_sweep();
    int seen[2][int];
    int host_first;
    int loop_first;
    int apart;
    int same_pass;
    int idle_pass;
    host_first = 0;
    loop_first = 0;
    apart = 0;
    same_pass = 0;
    idle_pass = 0;
    foreach (trials[k]) begin
      csh_dlv_record loop;
      trial_t x;
      x = trials[k];
      loop = find_record(SRC_LOOP, x.chan, x.dump_index - 2, x.dump_index + 2);
      if (loop == null || (!x.stop && !loop.upd.code_slew_vld)) begin
        $display("trial %0d: channel %0d sent no %s for its dump at %0d", k, x.chan,
                 x.stop ? "loop record" : "bump-jump slew", x.dump_index);
        continue;
      end
      begin
        int kind;
        int offset;
        kind = int'(x.stop);
        offset = trial_offset(x, loop);
        seen[kind][offset]++;
      end
      if (x.stop) begin
        longint stop_count;
        string passes;
        stop_count = csh_model::take_round_of(x.chan, x.hs);
        passes = "";
        foreach (env.model.discard_rounds[d]) begin
          if (env.model.discard_chans[d] == x.chan && env.model.discard_rounds[d] >= x.dump_index &&
              env.model.discard_rounds[d] < x.dump_index + Period) begin
            passes = {passes, $sformatf(" %0d", env.model.discard_rounds[d])};
          end
        end
        $display("trial %0d: disable now of channel %0d in cycle %0d, loop record granted %0d and seen at %0d, disabling pass %0d, discards at%s",
                 k, x.chan, x.hs, loop.grant, loop.seen_count, stop_count, passes);
        if (loop.seen_count <= stop_count) same_pass++;
        else idle_pass++;
      end else begin
        csh_dlv_record host;
        host = host_record(x.chan, x.hs);
        if (host == null) begin
          fail($sformatf("trial %0d: no host record granted after cycle %0d", k, x.hs));
          continue;
        end
        $display("trial %0d: code slew of channel %0d in cycle %0d, apply index %0d, granted %0d, seen at %0d; loop record offered %0d, granted %0d, seen at %0d",
                 k, x.chan, x.hs, x.apply_index, host.grant, host.seen_count, loop.offer, loop.grant,
                 loop.seen_count);
        if (loop.seen_count < host.seen_count || (loop.seen_count == host.seen_count && loop.grant < host.grant)) begin
          loop_first++;
        end else if (loop.seen_count <= x.apply_index) begin
          host_first++;
        end else begin
          apart++;
        end
      end
    end
    for (int kind = 0; kind < 2; kind++) begin
      int missing;
      missing = 0;
      for (int d = -Covered; d <= Covered; d++) if (!seen[kind].exists(d)) missing++;
      $display("%s handshakes at %0d offsets from the loop record's %s; %0d of the %0d from %0d to %0d missing",
               kind ? "disable now" : "code slew", seen[kind].num(), kind ? "grant" : "first offer", missing,
               2 * Covered + 1, -Covered, Covered);
      check(missing == 0, $sformatf("%s sweep misses %0d offsets around the grant",
                                    kind ? "disable now" : "code slew", missing));
    end
    $display("code slews: %0d joined a waiting bump-jump slew, %0d were joined by it, %0d applied apart",
             loop_first, host_first, apart);
    $display("disables: the loop record was seen by the disabling pass or before it %0d times, later %0d times",
             same_pass, idle_pass);
    check(loop_first > 0 && host_first > 0 && apart > 0, "the slew sweep did not reach all three outcomes");
    check(same_pass > 0 && idle_pass > 0, "the disable sweep did not reach both outcomes");
  endtask

  task automatic check_counts();
    logic [31:0] value;
    int loop_records;
    int jumps;
    int lock_records;
    int posts;
    loop_records = 0;
    jumps = 0;
    foreach (env.model.delivery.granted[k]) begin
      if (env.model.delivery.granted[k].source == SRC_LOOP) begin
        loop_records++;
        if (env.model.delivery.granted[k].upd.code_slew_vld) jumps++;
      end
    end
    lock_records = 0;
    posts = 0;
    foreach (env.model.delivery.dumps[k]) begin
      if (env.model.delivery.dumps[k].lock_rec != null) lock_records++;
      if (env.model.delivery.dumps[k].int_rec != null) posts++;
    end
    check(env.model.delivery.idle(), "records still on their way at the end");
    env.host.read_ok(20'(CSH_DUMPS_FORWARDED), value);
    check(value == 32'(env.model.delivery.dumps.size()),
          $sformatf("DUMPS_FORWARDED %0d, the model forwarded %0d", value, env.model.delivery.dumps.size()));
    env.host.read_ok(csh_regs::loop_updates(), value);
    check(value == 32'(loop_records), $sformatf("loop UPDATES %0d, the model sent %0d", value, loop_records));
    env.host.read_ok(csh_regs::loop_jumps(), value);
    check(value == 32'(jumps), $sformatf("JUMPS %0d, the model sent %0d", value, jumps));
    env.host.read_ok(csh_regs::lock_updates(), value);
    check(value == 32'(lock_records), $sformatf("LOCK_UPDATES %0d, the model made %0d", value, lock_records));
    env.host.read_ok(20'(CSH_INTCTL_POSTS), value);
    check(value == 32'(posts), $sformatf("INTCTL_POSTS %0d, the model posted %0d", value, posts));
    env.host.read_ok(csh_regs::discarded(), value);
    check(value == 32'(env.model.discard_events()),
          $sformatf("DISCARDED %0d, the model counts %0d", value, env.model.discard_events()));
    $display("dumps %0d, loop records %0d (%0d with a jump), lock records %0d, posts %0d, discard events %0d, %0d jumps taken back",
             env.model.delivery.dumps.size(), loop_records, jumps, lock_records, posts,
             env.model.discard_events(), cancels);
    $display("slews in the model: %0d loop and %0d host slews joined a waiting sum, %0d and %0d waited alone",
             env.model.slew_joined[0], env.model.slew_joined[1], env.model.slew_alone[0],
             env.model.slew_alone[1]);
    $display("loop engine input queue at most %0d dumps, at most %0d credits held",
             env.model.delivery.max_in_q, env.model.delivery.max_credits);
    $display("delivery limits in the model: forward limit held a dump in %0d cycles, credit limit held an issue in %0d cycles, %0d lock and %0d integration-control records replaced in their queues",
             env.model.delivery.forward_holds, env.model.delivery.credit_holds,
             env.model.delivery.queue_replaced[0], env.model.delivery.queue_replaced[1]);
    env.check_no_late();
    check(env.model.late_passes() == 0, $sformatf("the model counts %0d late passes", env.model.late_passes()));
  endtask

  initial begin
    longint x;
    int period;
    int cursor[2];

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd2_400_000;
    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);

    // bands, rings, one-dump lock windows and epochs, as the usual start sets them up
    env.start_band(0);
    env.start_band(1);
    env.start_background();
    env.set_requant(0, 12, 26, 40);
    env.set_lock(0, 3);
    env.set_prompts(1'b1);
    env.setup_ring(0, env.meas_ring);
    env.setup_ring(1, env.prompt_ring);
    env.host.write_ok(csh_regs::irq_enable(), 32'h3FFF);
    for (int b = 0; b < 2; b++) env.tie_band(b, 0);
    env.set_epochs(round_now() + 100, EpochPeriod);

    // the satellites' epochs lie five rounds apart, so the dumps, lock records and loop
    // records of 24 channels on both lanes meet in one burst every period
    for (int s = 0; s < Sats; s++) begin
      set_loop(bump_chan[s], 1'b1);
      for (int k = 0; k < 3; k++) set_loop(load_chans[s][k], 1'b0);
      for (int k = 0; k < 2; k++) set_loop(stop_chans[s][k], 1'b0);
    end
    start_round = round_now() + 3000;
    for (int s = 0; s < Sats; s++) begin
      env.commit(bump_chan[s], config_at(s, start_round, 1'b1));
      for (int k = 0; k < 3; k++) begin
        plain[load_chans[s][k]] = config_at(s, start_round, 1'b0);
        env.commit(load_chans[s][k], plain[load_chans[s][k]]);
      end
      for (int k = 0; k < 2; k++) begin
        plain[stop_chans[s][k]] = config_at(s, start_round, 1'b0);
        env.commit(stop_chans[s][k], plain[stop_chans[s][k]]);
      end
    end
    check(round_now() < start_round - 20, "the start commits ran past the start round");
    env.poll_rings = 1'b0;

    // the epoch that ends pre-roll, a period of first dumps to learn the grants from, then in
    // each period two satellites take a swept host slew on their bump-jump channel and two a
    // swept disable now, in turn, until every offset around the grant has been reached
    env.wait_round(start_round + 40);
    x = sat_epoch(0, start_round + 1);
    if (x < start_round) $fatal(1, "satellite 0 has no epoch after round %0d in the model", start_round);
    cursor = '{0, 0};
    for (period = 0; period < MaxPeriods; period++) begin
      bit hit[2][int];
      int count[2];
      reached(hit, count);
      if (period >= 2 && sweep_done(hit, count)) break;
      for (int s = 0; s < Sats; s++) begin
        bit stop;
        int c;
        longint index;
        if (period < 2) break;
        stop = (period + s) % 2;
        index = sat_epoch(s, x - 2 + Spacing * s);
        if (stop) c = stop_chans[s][(period / 2) % 2];
        else begin
          c = bump_chan[s];
          index += 2;
        end
        begin
          int offset;
          offset = next_offset(stop, hit, count, cursor);
          if (aim_error.exists(c) && count[stop] >= 2) offset -= aim_error[c];
          swept_write(stop, c, offset, index);
        end
        count[stop]++;
      end

      // jumps that no swept slew met are taken back once the model has seen them
      env.wait_round(x + 60);
      for (int s = 0; s < Sats; s++) cancel_jump(bump_chan[s]);

      // every stopped channel starts again on its satellite a period later and dumps from
      // the period after that
      for (int s = 0; s < Sats; s++) begin
        for (int k = 0; k < 2; k++) begin
          int c;
          csh_chan_model m;
          c = stop_chans[s][k];
          m = env.model.cand[c][0];
          if (m.state == ChIdle && !m.commit_valid) begin
            plain[c] = config_at(s, x + Period - 1000, 1'b0);
            env.commit(c, plain[c]);
          end
        end
      end
      env.wait_round(x + 1500);
      env.poll();
      for (int k = 0; k < 2; k++) env.set_intcfg(intcfg_chans[k], 1 + (period + k) % 2, 0, 1'b1);
      env.wait_round(x + 2000);
      read_discarded();
      x += Period;
    end
    env.poll_rings = 1'b1;
    env.run_rounds(Period);
    env.drain(600);

    check_sweep();
    check_discard_reads();
    check_counts();
    env.summary();
    env.report(400, 3000);
    finish_test();
    $finish;
  end
endmodule
