module tb_queue_replace;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_regs_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam int Sat = 0;
  localparam int Periods = 2;
  localparam longint Period = 255;
  // the channels that take a re-commit and a disable now, one in each burst
  localparam int StopChan = 13;
  localparam int ResetChan = 27;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  chan_cfg_t cfg;
  int phase_used;
  longint burst_epochs[$];

  // A disable now whose write handshake lies 12 cycles before the channel's pass in round
  // r is taken in one of the two cycles before that pass, so the pass of round r - 1 has
  // closed the epoch's dump and the pass of round r closes a truncated one.
  task automatic disable_before(int c, longint r);
    longint head;
    longint target;
    head = cycle_of_round(r) + longint'(c % SLOTS);
    target = head - 12;
    check(cycle < target - 2, $sformatf("disable now of channel %0d for round %0d set up too late", c, r));
    while (cycle < target - 1) @(posedge env.host.vif.clk);
    env.commit_write(c, cfg, CmdDisableNow, 1'b1);
    $display("disable now of channel %0d: handshake %0d cycles from its pass in round %0d", c,
             env.host.last_hs_cycle - head, r);
    check(env.host.last_hs_cycle >= head - 18 && env.host.last_hs_cycle <= head - 6,
          $sformatf("disable now of channel %0d taken outside the round before its pass", c));
  endtask

  // The channel's generation moves at epoch x0, so its dump at x1 finds the dump manager's
  // state unknown and posts one period. Every channel is then enabled for two-period
  // integrations on the phase that the dumps at x1 post, and the disable now's dump of
  // the channel, one pass later and of the same generation, posts two periods behind them.
  task automatic burst(int c);
    chan_cfg_t plain;
    longint x0;
    longint x1;
    int phase;
    logic [7:0] gen_before;
    csh_chan_model m;
    x0 = env.epoch_after(c, round_now() + 40);
    check(x0 > 0, $sformatf("channel %0d has no next code epoch", c));
    gen_before = env.model.cand[c][0].gen;
    // The re-commit loads the running words, because a row with load_freq clear on this
    // code is refused.
    plain = cfg;
    plain.loop_reset = 1'b0;
    env.commit(c, plain);

    // the ring reader keeps off the bus, so that the disable now's handshake has a known cycle
    env.poll_rings = 1'b0;
    env.wait_round(x0 + 60);
    m = env.model.cand[c][0];
    check(m.gen == gen_before + 8'd1, $sformatf("channel %0d: the re-commit did not apply at %0d", c, x0));
    x1 = env.epoch_after(c, round_now());
    phase = (int'(m.period_count) + 2) % Periods;
    phase_used = phase;
    for (int k = 0; k < Channels; k++) env.set_intcfg(k, Periods, phase, 1'b1);
    $display("index %0d: channel %0d re-committed at %0d, %0d periods on phase %0d from the dumps at %0d",
             round_now(), c, x0, Periods, phase, x1);
    burst_epochs.push_back(x1);
    disable_before(c, x1);
    env.poll_rings = 1'b1;
    env.wait_round(x1 + 2 * Period);
  endtask

  // The 25 chips fill the first word of a page, and the code never reads the others.
  task automatic load_code_word(int c, bit_array_t chips);
    logic [31:0] data;
    data = env.code_ram_word(chips, 0);
    env.host.write_ok(csh_regs::code_ram(c, 0), data);
    env.model.code_ram_write(c, 0, data, (env.host.last_resp_cycle - round0_cycle) / SLOTS);
  endtask

  // first code epoch from round after at which the channel closes an integration
  function automatic longint dump_epoch(int c, longint after);
    csh_chan_model m;
    longint e;
    int done;
    m = env.model.cand[c][0];
    e = env.epoch_after(c, env.model.next_round);
    done = m.periods_in_int + 1;
    while (done < m.int_periods || e < after) begin
      e = env.epoch_after(c, e + 1);
      done = (done >= m.int_periods) ? 1 : done + 1;
    end
    return e;
  endfunction

  // The channel takes a commit with loop_reset at a dump epoch of every channel and a
  // disable now at the next pass. The epoch's dump completes a one-dump window and the
  // disable now's dump restarts one, so both send lock records, in a burst where every
  // other channel sends one too and posts one period after a change of phase.
  task automatic lock_burst(int c, int phase);
    chan_cfg_t reset_cfg;
    longint x;
    logic [7:0] gen_before;
    x = dump_epoch(c, round_now() + Period / 2);
    env.wait_round(x - Period + 40);
    env.poll_rings = 1'b0;
    gen_before = env.model.cand[c][0].gen;
    reset_cfg = cfg;
    reset_cfg.loop_reset = 1'b1;
    env.commit(c, reset_cfg);
    for (int k = 0; k < Channels; k++) env.set_intcfg(k, Periods, phase, 1'b1);
    $display("index %0d: channel %0d takes a loop reset at %0d, %0d periods on phase %0d", round_now(), c,
             x, Periods, phase);
    burst_epochs.push_back(x);
    disable_before(c, x);
    env.poll_rings = 1'b1;
    env.wait_round(x + 40);
    check(env.model.cand[c][0].gen == gen_before + 8'd1, $sformatf("channel %0d: the commit did not apply at %0d", c, x));
    env.wait_round(x + 2 * Period);
  endtask

  initial begin
    longint start_round;
    int lock_records;
    int posts;
    logic [31:0] value;
    sat_t s;

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * 2;

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.start_band(0);
    env.start_band(1);
    env.start_background();
    env.set_requant(0, 12, 26, 40);
    // one-dump windows, so every used dump sends a lock record
    env.set_lock(0, 3);
    env.set_prompts(1'b1);
    env.setup_ring(0, env.meas_ring);
    env.setup_ring(1, env.prompt_ring);
    env.host.write_ok(csh_regs::irq_enable(), 32'h3FFF);
    env.tie_band(0, 0);
    env.tie_band(1, 0);

    // every channel on the 25-chip code of 255 samples, started in one round, so that both
    // lanes dump all their slots in the same round
    start_round = env.start_index[0] + 1500;
    s = env.sats[Sat];
    cfg = env.sat_config(Sat, start_round, '{128, 64, 0, -64, -128});
    cfg.loop_reset = 1'b1;
    for (int c = 0; c < Channels; c++) begin
      load_code_word(c, env.code_chips[s.code]);
      env.commit(c, cfg);
    end
    $display("index %0d: every channel committed for its start at %0d", round_now(), start_round);
    check(round_now() + 20 < start_round, "the channels were committed too late for their start");
    env.set_epochs(start_round + 4 * Period + Period / 2, 2 * Period);
    env.poll_rings = 1'b1;
    env.wait_round(start_round + 4 * Period);

    burst(StopChan);
    lock_burst(ResetChan, (phase_used + 1) % Periods);
    env.drain();

    lock_records = 0;
    posts = 0;
    foreach (env.model.delivery.dumps[k]) begin
      csh_dlv_dump d;
      bit shown;
      d = env.model.delivery.dumps[k];
      shown = 1'b0;
      foreach (burst_epochs[j]) begin
        if ((d.chan == StopChan || d.chan == ResetChan) && d.index == burst_epochs[j]) shown = 1'b1;
      end
      if (d.lock_rec != null) begin
        lock_records++;
        if (d.lock_rec.replaced || shown) begin
          $display("channel %0d dump %0d: lock record written in cycle %0d, joined %0d, granted %0d%s", d.chan,
                   d.index, d.lock_rec.write_cycle, d.lock_rec.join_cycle, d.lock_rec.grant,
                   d.lock_rec.replaced ? ", replaced" : "");
        end
      end
      if (d.int_rec != null) begin
        posts++;
        if (d.int_rec.replaced || shown) begin
          $display("channel %0d dump %0d: post written in cycle %0d, joined %0d, granted %0d%s", d.chan,
                   d.index, d.int_rec.write_cycle, d.int_rec.join_cycle, d.int_rec.grant,
                   d.int_rec.replaced ? ", replaced" : "");
        end
      end
    end
    $display("delivery in the model: %0d lock records, %0d posts, %0d lock and %0d integration-control records replaced in their queues",
             lock_records, posts, env.model.delivery.queue_replaced[0], env.model.delivery.queue_replaced[1]);
    check(env.model.delivery.idle(), "records still on their way at the end");
    check(env.model.delivery.queue_replaced[1] > 0, "no integration-control record was replaced in its queue");
    check(env.model.delivery.queue_replaced[0] > 0, "no lock record was replaced in its queue");
    env.host.read_ok(20'(CSH_INTCTL_DEFERRED), value);
    check(value == 32'(env.model.delivery.queue_replaced[1]),
          $sformatf("INTCTL_DEFERRED %0d, the model replaced %0d", value, env.model.delivery.queue_replaced[1]));
    env.host.read_ok(20'(CSH_LOCK_LOST), value);
    check(value == 32'(env.model.delivery.queue_replaced[0]),
          $sformatf("LOCK_LOST %0d, the model replaced %0d", value, env.model.delivery.queue_replaced[0]));
    env.host.read_ok(20'(CSH_INTCTL_POSTS), value);
    check(value == 32'(posts), $sformatf("INTCTL_POSTS %0d, the model posted %0d", value, posts));
    env.host.read_ok(csh_regs::lock_updates(), value);
    check(value == 32'(lock_records), $sformatf("LOCK_UPDATES %0d, the model made %0d", value, lock_records));
    env.host.read_ok(20'(CSH_DUMPS_FORWARDED), value);
    check(value == 32'(env.model.delivery.dumps.size()),
          $sformatf("DUMPS_FORWARDED %0d, the model forwarded %0d", value, env.model.delivery.dumps.size()));
    env.host.read_ok(csh_regs::discarded(), value);
    check(value == 32'(env.model.discard_events()),
          $sformatf("DISCARDED %0d, the model counts %0d", value, env.model.discard_events()));
    env.check_no_late();
    env.summary();
    env.report(Channels * 8, Channels * 4);
    finish_test();
    $finish;
  end
endmodule
