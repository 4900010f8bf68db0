module tb_random_mix;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam int RunMs = 9;

  typedef enum int {
    EvRecode,
    EvSpacing,
    EvCodeSlew,
    EvCarrSlew,
    EvDisable,
    EvDisableNow,
    EvLoopSet,
    EvIntcfg
  } event_e;

  class mix_channel;
    rand int sat;
    rand int start_us;
    rand int spacing;
    rand int carr_mode;
    rand bit costas;
    rand bit code_loop;
    rand int periods;
    rand int phase;
    rand int set;
    rand bit boc;
    rand bit sec;
    rand bit [19:0] sec_bits;

    constraint c_sat { sat inside {[0:7]}; }
    constraint c_start { start_us inside {[200:900]}; }
    constraint c_spacing { spacing inside {[40:160]}; }
    constraint c_loop { carr_mode dist {0 := 2, 1 := 2, 2 := 1}; }
    constraint c_periods { periods inside {1, 2, 4}; phase inside {[0:3]}; phase < periods; }
    constraint c_set { set inside {[0:3]}; }
    constraint c_code { boc dist {0 := 3, 1 := 1}; sec dist {0 := 2, 1 := 1}; }
  endclass

  class mix_event;
    rand event_e kind;
    rand int     slot;
    rand int     at_tenth_ms;
    rand int     amount;
    rand int     delay;

    constraint c_kind { kind dist {EvRecode := 3, EvSpacing := 2, EvCodeSlew := 2, EvCarrSlew := 2,
                                   EvDisable := 1, EvDisableNow := 1, EvLoopSet := 2, EvIntcfg := 1}; }
    constraint c_at { at_tenth_ms inside {[25:65]}; }
    constraint c_slot { slot inside {[0:63]}; }
    constraint c_amount { amount inside {[-8000000:8000000]}; }
    constraint c_delay { delay inside {[0:SLOTS - 1]}; }
  endclass

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env     env;
  int         chans[$];
  mix_channel items[int];
  chan_cfg_t  current[int];

  function automatic csh_loop_cfg loop_of(mix_channel item, code_cfg_t code);
    csh_loop_cfg cfg;
    int rate;
    cfg = new();
    rate = int'(code.len_m1) + 1;
    cfg.aid = (rate > 5000) ? 27236 : ((rate > 1500) ? 5447 : 2724);
    cfg.nom = (rate > 5000) ? 32'h4000_0000 : ((rate > 1500) ? 32'd214748365 : 32'd107374182);
    cfg.enable = (item.carr_mode != 0);
    cfg.carr_mode = item.carr_mode;
    cfg.code_en = item.code_loop;
    cfg.costas = item.costas;
    cfg.set = item.set;
    cfg.bump_count = 0;
    for (int s = 0; s < 4; s++) begin
      cfg.coef_k[s] = '{2803 - 200 * s, 600, 40, 300, 20, 840, 10};
      cfg.coef_s[s] = '{0, 4, 8, 4, 8, 0, 4};
    end
    return cfg;
  endfunction

  // settings that the loop engine and dump manager read per dump change only
  // well away from the channel's epochs, so that no dump is in flight
  task automatic wait_clear_of_epochs(int c);
    while (1) begin
      longint next;
      next = env.next_epoch(c);
      if (next - round_now() > 300 && round_now() - env.model.next_round < 40) begin
        csh_chan_model m;
        m = env.model.cand[c][0];
        if (m.dump_q.size() == 0 || round_now() - longint'(m.dump_q[$].index) > 300) return;
      end
      env.run_rounds(100);
    end
  endtask

  task automatic apply_event(mix_event ev);
    int c;
    chan_cfg_t cfg;
    c = chans[ev.slot % chans.size()];
    cfg = current[c];
    if (env.model.cand[c][0].state != ChTracking && ev.kind != EvDisableNow) return;
    case (ev.kind)
      EvRecode: begin
        cfg = env.recode(cfg, ev.amount & 7);
        env.commit(c, cfg);
      end
      EvSpacing: begin
        int e;
        e = 30 + ((ev.amount >>> 4) & 127);
        cfg.code.tap_off = {TAP_OFF_W'(-2 * e), TAP_OFF_W'(-e), TAP_OFF_W'(0), TAP_OFF_W'(e),
                            TAP_OFF_W'(2 * e)};
        cfg.load_freq = 1'b0;
        cfg.loop_reset = ev.amount[0];
        env.commit(c, cfg);
      end
      EvCodeSlew, EvCarrSlew: begin
        env.wait_cycles(ev.delay);
        env.host_slew(c, ev.kind == EvCarrSlew, (ev.kind == EvCarrSlew) ? ev.amount * 256 : ev.amount);
      end
      EvDisable, EvDisableNow: begin
        longint start_round;
        if (ev.kind == EvDisable) begin
          cfg.disable_ch = 1'b1;
          env.commit(c, cfg);
        end else begin
          env.commit(c, cfg, CmdDisableNow);
        end
        env.run_rounds(3000);
        // restart on the same satellite later
        start_round = round_now() + 4000;
        cfg = env.sat_config(items[c].sat, start_round, '{2 * items[c].spacing, items[c].spacing, 0,
                                                         -items[c].spacing, -2 * items[c].spacing});
        cfg.loop_reset = 1'b1;
        env.commit(c, cfg);
      end
      EvLoopSet: begin
        wait_clear_of_epochs(c);
        env.model.loop_cfg[c].set = (env.model.loop_cfg[c].set + 1) % 4;
        env.host.write_ok(csh_regs::loop_ctrl(c), env.model.loop_cfg[c].ctrl_word());
      end
      EvIntcfg: begin
        wait_clear_of_epochs(c);
        env.set_intcfg(c, (ev.amount[1:0] == 0) ? 1 : 2 * ev.amount[1:0], 0, 1'b1);
      end
      default: ;
    endcase
    current[c] = cfg;
    $display("round %0d: %s on channel %0d", round_now(), ev.kind.name(), c);
  endtask

  initial begin
    mix_event events[$];
    int count;

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * (RunMs + 6);
    env.memory.b_delay.max_delay = 20;
    env.host.delay.max_delay = 6;

    // random channels on both lanes and both bands
    count = $urandom_range(10, 6);
    while (chans.size() < count) begin
      int c;
      c = $urandom_range(Channels - 1);
      if (!(c inside {chans})) chans.push_back(c);
    end
    foreach (chans[k]) begin
      mix_channel item;
      item = new();
      if (!item.randomize()) $fatal(1, "channel randomization failed");
      items[chans[k]] = item;
    end
    repeat ($urandom_range(14, 8)) begin
      mix_event ev;
      ev = new();
      if (!ev.randomize()) $fatal(1, "event randomization failed");
      events.push_back(ev);
    end
    events.sort(x) with (x.at_tenth_ms);

    // missing samples on band B
    repeat (3) begin
      longint at;
      int length;
      at = 3 * 40920 + $urandom_range(4 * 40920);
      length = $urandom_range(3, 1);
      env.add_gap(1, at, length);
      $display("band 1: %0d samples missing from file sample %0d", length, at);
    end

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.standard_start();
    foreach (chans[k]) begin
      int c;
      mix_channel item;
      chan_cfg_t cfg;
      longint start_round;
      c = chans[k];
      item = items[c];
      env.set_loop(c, loop_of(item, env.codes[env.sats[item.sat].code]));
      if (item.periods > 1) env.set_intcfg(c, item.periods, item.phase, 1'b1);
      start_round = env.start_index[env.sats[item.sat].band] + longint'(item.start_us) * 4092 / 100;
      cfg = env.sat_config(item.sat, start_round, '{2 * item.spacing, item.spacing, 0,
                                                    -item.spacing, -2 * item.spacing});
      cfg.loop_reset = 1'b1;
      // shaping and secondary code on the replica only, to exercise the generator
      cfg.code.boc = item.boc;
      cfg.code.sec_en = item.sec;
      cfg.code.sec_len_m1 = 7'd19;
      cfg.code.sec_code = SEC_W'(item.sec_bits);
      env.commit(c, cfg);
      current[c] = cfg;
      $display("channel %0d: satellite %0d, band %0d, carrier mode %0d, %0d periods, boc %0d, secondary %0d",
               c, item.sat, env.sats[item.sat].band, item.carr_mode, item.periods, item.boc, item.sec);
    end

    foreach (events[k]) begin
      longint at;
      at = env.start_index[0] + longint'(events[k].at_tenth_ms) * 4092;
      if (round_now() < at) env.run_rounds(at - round_now());
      apply_event(events[k]);
    end
    if (round_now() < env.start_index[0] + longint'(RunMs) * 40920) begin
      env.run_rounds(env.start_index[0] + longint'(RunMs) * 40920 - round_now());
    end
    env.drain();
    env.check_no_late();
    env.summary();
    env.report(chans.size() * 3, Channels * 20);
    finish_test();
    $finish;
  end
endmodule
