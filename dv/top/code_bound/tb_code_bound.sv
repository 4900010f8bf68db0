module tb_code_bound;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_regs_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam int SatBoc = 0;
  localparam int Chan = 4;
  localparam int ChanLong = 18;
  localparam int ChanRecode = 9;

  // 25 chips: the largest code word whose period is not below 255 samples
  localparam longint Period = 255;
  localparam logic [31:0] BoundWord = 32'd421_075_225;
  localparam logic [31:0] StartWord = BoundWord - 32'd64;
  localparam int RisingSlew = 32'h0010_0000;
  localparam int FallingSlew = -32'sh0010_0000;
  localparam longint EpochPeriod = 2 * Period;
  localparam longint EpochPhase = Period / 2;
  // 100 chips: the largest code word w with short(w + 2^30) false, about 703 samples a period
  localparam logic [31:0] SlewWord = 32'd610_559_076;
  localparam longint LongPeriod = 704;
  // 255 chips of the C/A code at w, about 1,794 samples a period
  localparam longint TruncPeriod = 1794;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  csh_loop_cfg loop;

  // loops open with the code loop on and no gains, so that every record carries NOM as
  // its code word and nothing else
  function automatic csh_loop_cfg word_loop();
    csh_loop_cfg cfg;
    cfg = new();
    cfg.aid = 0;
    cfg.nom = StartWord;
    cfg.enable = 1'b1;
    cfg.carr_mode = 0;
    cfg.code_en = 1'b1;
    cfg.costas = 1'b0;
    cfg.set = 0;
    cfg.bump_count = 0;
    for (int s = 0; s < 4; s++) begin
      cfg.coef_k[s] = '{0, 0, 0, 0, 0, 0, 0};
      cfg.coef_s[s] = '{0, 0, 0, 0, 0, 0, 0};
    end
    return cfg;
  endfunction

  // round offset rounds after the channel's next code epoch
  task automatic into_period(int offset);
    longint epoch;
    epoch = env.epoch_after(Chan, round_now() + 2);
    check(epoch > 0, "the channel has no next code epoch");
    env.wait_round(epoch + offset);
  endtask

  // The block reads NOM for the dumps issued after the write is answered and the model
  // for the dumps it processes after this call. Mid-period both lie between two dumps.
  task automatic write_nom(logic [31:0] value);
    env.host.write_ok(csh_regs::loop_nom(Chan), value);
    loop.nom = value;
    $display("index %0d: NOM of channel %0d set to %0d", round_now(), Chan, value);
  endtask

  task automatic check_state(string step, logic [31:0] word, int refused, int slews, int c = Chan);
    logic [31:0] value;
    csh_chan_model m;
    env.host.read_ok(csh_regs::refused(), value);
    m = env.model.cand[c][0];
    $display("%s: REFUSED %0d, model %0d, code word %0d, slew count %0d", step, value,
             env.model.refuse_events(), m.code_freq, m.slew_count);
    check(value == 32'(env.model.refuse_events()),
          $sformatf("%s: REFUSED %0d, the model counts %0d", step, value, env.model.refuse_events()));
    check(env.model.refuse_events() == refused && m.code_freq == word && int'(m.slew_count) == slews,
          $sformatf("%s: the model has %0d refusals, code word %0d and slew count %0d, not %0d, %0d and %0d",
                    step, env.model.refuse_events(), m.code_freq, m.slew_count, refused, word, slews));
  endtask

  // The commit is made early in a code period, and a rising host slew is placed on the
  // pass offset rounds from the commit's epoch, so offset -1 is the pass that applies the
  // commit and offset 0 the first pass under the new bank.
  task automatic slew_at_commit(int c, chan_cfg_t cfg, int offset);
    longint epoch;
    longint target;
    longint hs;
    longint apply_index;
    logic [7:0] gen_before;

    // the ring reader keeps off the bus, so the slew's write handshake has a known round
    env.poll_rings = 1'b0;
    env.wait_cycles(4000);
    epoch = env.epoch_after(c, round_now() + 2);
    check(epoch > 0, $sformatf("channel %0d has no next code epoch", c));
    env.wait_round(epoch + 20);
    gen_before = env.model.cand[c][0].gen;
    env.commit(c, cfg);
    epoch = env.epoch_after(c, round_now() + 2);
    target = epoch + offset;
    check(round_now() + 20 < target, "the slew is set up too late for the commit's epoch");
    env.wait_round(target - 2);
    env.host_slew(c, 1'b0, RisingSlew, 1'b1);
    hs = env.host.last_hs_cycle - round0_cycle;
    apply_index = round_of_cycle(hs + 2) + 2;
    $display("index %0d: commit of %0d chips at word %0d applies at the epoch of %0d, slew due at %0d",
             round_now(), cfg.code.len_m1 + 1, cfg.code_freq, epoch, apply_index);
    check(apply_index == target, $sformatf("the slew is due at %0d, not at %0d", apply_index, target));
    env.wait_round(target + 40);
    check(env.model.cand[c][0].gen == gen_before + 8'd1,
          "the model did not apply the commit at the expected epoch");
    env.poll_rings = 1'b1;
  endtask

  // A refused commit leaves no commit pending and the generation where it was, and the
  // model takes nothing from it.
  task automatic refused_commit(int c, chan_cfg_t cfg, string step);
    logic [31:0] status;
    logic [7:0] gen_before;
    check(csh_model::commit_refused(cfg), $sformatf("%s: the model accepts the row", step));
    gen_before = env.model.cand[c][0].gen;
    env.commit(c, cfg);
    env.chan_status(c, status);
    $display("index %0d: %s, CHAN_STATUS of channel %0d %h", round_now(), step, c, status);
    check(status[16] == 1'b0 && status[15:8] == gen_before,
          $sformatf("%s: CHAN_STATUS %h, no commit pending and generation %0d expected", step,
                    status, gen_before));
  endtask

  // a commit that the model takes, applied at the channel's next code epoch
  task automatic taken_commit(int c, chan_cfg_t cfg, string step);
    logic [7:0] gen_before;
    longint epoch;
    check(!csh_model::commit_refused(cfg), $sformatf("%s: the model refuses the row", step));
    gen_before = env.model.cand[c][0].gen;
    env.commit(c, cfg);
    epoch = env.epoch_after(c, round_now() + 2);
    env.wait_round(epoch + 40);
    check(env.model.cand[c][0].gen == gen_before + 8'd1 &&
          env.model.cand[c][0].active.code.len_m1 == cfg.code.len_m1,
          $sformatf("%s: the model did not apply the commit at %0d", step, epoch));
  endtask

  initial begin
    chan_cfg_t cfg;
    chan_cfg_t short_cfg;
    chan_cfg_t recode_cfg;
    longint start_round;
    longint grid;
    int accepted;
    int code_long;
    int code_ca;
    code_cfg_t code;
    sat_t s;

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * 4;

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.start_band(0);
    env.start_band(1);
    env.start_background();
    env.set_requant(0, 12, 26, 40);
    env.set_lock(5, 3);
    env.set_prompts(1'b1);
    env.setup_ring(0, env.meas_ring);
    env.setup_ring(1, env.prompt_ring);
    env.host.write_ok(csh_regs::irq_enable(), 32'h3FFF);
    env.tie_band(0, 0);
    env.tie_band(1, 0);
    env.start_plan();

    // measurement epochs half a period from the code epochs
    start_round = env.start_index[0] + 4000;
    s = env.sats[SatBoc];
    env.load_code_ram(Chan, env.code_chips[s.code], RESP_OKAY, accepted);
    cfg = env.sat_config(SatBoc, start_round, '{128, 64, 0, -64, -128});
    cfg.code_freq = StartWord;
    cfg.loop_reset = 1'b1;
    grid = start_round + (((longint'(cfg.code.len_m1) + 1) <<< 32) -
                          ((longint'(cfg.start_chip) <<< 32) | longint'(cfg.start_frac)) +
                          longint'(cfg.code_freq) - 1) / longint'(cfg.code_freq);
    grid = grid + EpochPhase - ((grid - round_now() - 20) / Period) * Period;
    env.set_epochs(grid, EpochPeriod);
    loop = word_loop();
    env.set_loop(Chan, loop);
    env.commit(Chan, cfg);
    env.poll_rings = 1'b1;
    env.wait_round(start_round + 3 * Period);
    into_period(Period / 2);
    check_state("start", StartWord, 0, 0);

    // a word exactly at the bound applies
    write_nom(BoundWord);
    into_period(Period / 2);
    into_period(Period / 2);
    check_state("word at the bound", BoundWord, 0, 0);

    // one word above is refused once, and the word at the bound sent after it applies
    write_nom(BoundWord + 32'd1);
    into_period(Period / 2);
    write_nom(BoundWord);
    into_period(Period / 2);
    into_period(Period / 2);
    check_state("word above the bound", BoundWord, 1, 0);

    // at the bound any slew that is not negative would shorten the period
    into_period(60);
    env.host_slew(Chan, 1'b0, RisingSlew);
    env.wait_round(round_now() + 40);
    check_state("rising slew", BoundWord, 2, 0);

    // a negative slew lengthens it and applies
    into_period(60);
    env.host_slew(Chan, 1'b0, FallingSlew);
    env.wait_round(round_now() + 40);
    check_state("falling slew", BoundWord, 2, 1);

    into_period(Period / 2);
    into_period(Period / 2);
    check_state("end of the 25-chip code", BoundWord, 2, 1);

    // On 100 chips a rising slew applies at the largest word that leaves room for it, and
    // is refused one word above. The loops of the channel stay off.
    code_long = -1;
    foreach (env.codes[k]) if (env.codes[k].len_m1 == 99) code_long = k;
    check(code_long >= 0, "the case has no 100-chip code");
    env.load_code_ram(ChanLong, env.code_chips[code_long], RESP_OKAY, accepted);
    cfg = env.sat_config(SatBoc, round_now() + 400, '{128, 64, 0, -64, -128});
    code = env.codes[code_long];
    code.boc = 1'b0;
    code.tap_off = cfg.code.tap_off;
    cfg.code = code;
    cfg.start_chip = '0;
    cfg.start_frac = '0;
    cfg.code_freq = SlewWord;
    env.commit(ChanLong, cfg);
    env.wait_round(longint'(cfg.start_index) + 2 * LongPeriod);
    check_state("100 chips", SlewWord, 2, 0, ChanLong);
    env.host_slew(ChanLong, 1'b0, RisingSlew);
    env.wait_round(round_now() + 40);
    check_state("rising slew at the largest word", SlewWord, 2, 1, ChanLong);
    cfg.code_freq = SlewWord + 32'd1;
    cfg.loop_reset = 1'b0;
    env.commit(ChanLong, cfg);
    env.wait_round(round_now() + 2 * LongPeriod);
    check_state("one word above", SlewWord + 32'd1, 2, 1, ChanLong);
    env.host_slew(ChanLong, 1'b0, RisingSlew);
    env.wait_round(round_now() + 40);
    check_state("rising slew one word above", SlewWord + 32'd1, 3, 1, ChanLong);
    env.host_slew(ChanLong, 1'b0, FallingSlew);
    env.wait_round(round_now() + 40);
    check_state("falling slew one word above", SlewWord + 32'd1, 3, 2, ChanLong);

    // At the pass that applies a commit the slew is judged by the running word, and from
    // the epoch by the committed one.
    cfg.load_freq = 1'b1;
    cfg.code_freq = SlewWord;
    slew_at_commit(ChanLong, cfg, -1);
    check_state("slew at the commit's pass, down to the largest word", SlewWord, 4, 2, ChanLong);
    cfg.code_freq = SlewWord + 32'd1;
    slew_at_commit(ChanLong, cfg, 0);
    check_state("slew at the epoch, up one word", SlewWord + 32'd1, 5, 2, ChanLong);
    cfg.code_freq = SlewWord;
    slew_at_commit(ChanLong, cfg, 0);
    check_state("slew at the epoch, down to the largest word", SlewWord, 5, 3, ChanLong);

    // The length is the old bank's too. A channel on 25 chips at the bound is re-coded to
    // 100 chips at the largest word, and the slew at the commit's pass is refused, where
    // the new length alone would let it apply.
    env.load_code_ram(ChanRecode, env.code_chips[s.code], RESP_OKAY, accepted);
    short_cfg = env.sat_config(SatBoc, round_now() + 400, '{128, 64, 0, -64, -128});
    short_cfg.code_freq = BoundWord;
    short_cfg.loop_reset = 1'b1;
    env.commit(ChanRecode, short_cfg);
    env.wait_round(longint'(short_cfg.start_index) + 3 * Period);
    check_state("25 chips at the bound", BoundWord, 5, 0, ChanRecode);
    cfg.code_freq = SlewWord;
    cfg.loop_reset = 1'b0;
    slew_at_commit(ChanRecode, cfg, -1);
    check_state("slew at the pass that re-codes to 100 chips", SlewWord, 6, 0, ChanRecode);

    // With load_freq clear the lane keeps its running word, so a code under 255 chips is
    // refused whatever the row's word. At w the 25 chips would last 176 samples.
    recode_cfg = short_cfg;
    recode_cfg.load_freq = 1'b0;
    recode_cfg.loop_reset = 1'b0;
    refused_commit(ChanLong, recode_cfg, "25 chips with load_freq clear at w");
    env.wait_round(round_now() + 2 * LongPeriod);
    check_state("after the refused re-code to 25 chips", SlewWord, 6, 3, ChanLong);
    check(env.model.cand[ChanLong][0].active.code.len_m1 == CHIP_W'(99), "channel 18 left its 100-chip code");

    // 254 chips are refused and 255 taken
    code_ca = -1;
    foreach (env.codes[k]) if (env.codes[k].len_m1 == 1022) code_ca = k;
    check(code_ca >= 0, "the case has no 1,023-chip code");
    recode_cfg = cfg;
    recode_cfg.code = env.codes[code_ca];
    recode_cfg.code.boc = 1'b0;
    recode_cfg.code.tap_off = cfg.code.tap_off;
    recode_cfg.code.len_m1 = CHIP_W'(253);
    recode_cfg.load_freq = 1'b0;
    refused_commit(ChanLong, recode_cfg, "254 chips with load_freq clear");
    recode_cfg.code.len_m1 = CHIP_W'(254);
    taken_commit(ChanLong, recode_cfg, "255 chips with load_freq clear");
    env.wait_round(round_now() + 2 * TruncPeriod);
    check_state("255 chips at w", SlewWord, 6, 3, ChanLong);

    // with load_freq set a short code is judged by the row's word
    recode_cfg = short_cfg;
    recode_cfg.loop_reset = 1'b0;
    recode_cfg.code_freq = BoundWord + 32'd1;
    refused_commit(ChanRecode, recode_cfg, "25 chips loading one word above the bound");
    recode_cfg.code_freq = BoundWord;
    taken_commit(ChanRecode, recode_cfg, "25 chips loading the word at the bound");
    env.wait_round(round_now() + 2 * Period);
    check_state("25 chips at the bound again", BoundWord, 6, 0, ChanRecode);
    env.wait_round(round_now() + LongPeriod);
    env.drain();
    env.check_no_late();
    env.summary();
    env.report(10, Channels * 4);
    finish_test();
    $finish;
  end
endmodule
