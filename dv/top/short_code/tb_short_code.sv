module tb_short_code;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;
  import csh_tb_regs_pkg::*;

  localparam int Channels = 28;
  localparam int Shorts = 6;
  // short codes on lane 0, each between two running channels of the plan
  localparam int ShortChan[Shorts] = '{2, 4, 6, 8, 11, 13};
  localparam int ShortLength[Shorts] = '{1, 2, 7, 15, 7, 128};
  localparam bit ShortMemory[Shorts] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0};
  localparam int Spacing[TAPS] = '{-128, -64, 0, 64, 128};
  // planned channel re-coded to a 15-chip code while it tracks
  localparam int Recoded = 9;
  localparam int RecodedLength = 15;
  localparam int PeriodSamples = 255;
  // the shortest code that the top rate (2^31 - 1) keeps at 255 samples or more
  localparam int TopRateLength = 128;
  localparam logic [31:0] TopRate = 32'h7FFF_FFFF;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  int refused;
  int accepted_commits;
  chan_cfg_t started[int];
  chan_cfg_t recoded[int];

  // The largest word whose period is not below 255 samples. No word gives exactly 255
  // samples, because 255 would have to divide the length, so the period exceeds 255 samples
  // by the length divided by the word.
  function automatic logic [31:0] boundary_word(int length);
    return 32'((longint'(length) <<< 32) / longint'(PeriodSamples));
  endfunction

  function automatic longint code_span(chan_cfg_t cfg);
    return (longint'(cfg.code.len_m1) + 1) <<< 32;
  endfunction

  // code phase of sample n of a channel that has run at its committed word since its start
  function automatic longint start_phase_at(chan_cfg_t cfg, longint n);
    longint phase;
    phase = (longint'(cfg.start_chip) <<< 32) | longint'(cfg.start_frac);
    return (phase + (n - longint'(cfg.start_index)) * longint'(cfg.code_freq)) % code_span(cfg);
  endfunction

  function automatic chan_cfg_t short_config(int length, bit memory, longint start_round);
    chan_cfg_t cfg;
    cfg = '0;
    cfg.code.src = memory ? CodeMemory : CodeLfsr;
    cfg.code.len_m1 = CHIP_W'(length - 1);
    if (!memory) begin
      // 1 + x^3 + x^4, fifteen chips before it repeats
      cfg.code.lfsr[0].len_m1 = LFSR_LEN_W'(3);
      cfg.code.lfsr[0].taps = LFSR_W'('b1100);
      cfg.code.lfsr[0].out_mask = LFSR_W'('b1000);
      cfg.code.lfsr[0].init0 = LFSR_W'('b1001);
    end
    for (int k = 0; k < TAPS; k++) cfg.code.tap_off[k] = TAP_OFF_W'(Spacing[k]);
    cfg.band = '0;
    cfg.load_freq = 1'b1;
    cfg.carr_freq = 32'(104_962 * length);
    cfg.code_freq = (length == TopRateLength) ? TopRate : boundary_word(length);
    cfg.start_index = INDEX_W'(start_round);
    cfg.start_chip = CHIP_W'(length - 1);
    cfg.start_frac = 32'h4000_0000;
    return cfg;
  endfunction

  // seven chips of the m-sequence of 1 + x^2 + x^3
  function automatic bit_array_t memory_chips();
    bit_array_t chips;
    chips = new[7];
    chips = '{1'b1, 1'b1, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0};
    return chips;
  endfunction

  // a commit that must be refused: SLVERR, and the channel's status does not move
  task automatic refuse(int c, chan_cfg_t cfg, string what);
    logic [31:0] status_before;
    logic [31:0] status_after;
    logic [1:0] resp;
    env.chan_status(c, status_before);
    env.write_shadow(c, cfg);
    env.host.write(csh_regs::commit(), 32'(c), resp);
    check(resp == RESP_SLVERR, $sformatf("channel %0d, %s: commit answered %0d, expected SLVERR", c,
                                         what, resp));
    env.chan_status(c, status_after);
    check(status_after[16:0] == status_before[16:0],
          $sformatf("channel %0d, %s: status %h before the refused commit, %h after", c, what,
                    status_before[16:0], status_after[16:0]));
    refused++;
    $display("round %0d: channel %0d, %s: refused", round_now(), c, what);
  endtask

  task automatic accept(int c, chan_cfg_t cfg, string what);
    env.commit(c, cfg);
    accepted_commits++;
    $display("round %0d: channel %0d, %s: accepted", round_now(), c, what);
  endtask

  // Prompt records of a channel and generation against the code NCO. A record starts on the
  // sample whose phase passes the code's end, and holds the samples up to the next such
  // sample. The phase of generation 1 runs from the start, and that of a re-code from what
  // the old code left at the epoch of the first record of the new generation.
  task automatic check_periods(int c, int gen, int minimum);
    chan_cfg_t cfg;
    longint origin;
    longint origin_phase;
    int count;
    int wrong;
    int longer;
    cfg = started[c];
    origin = -1;
    origin_phase = 0;
    if (gen == 2) begin
      foreach (env.board.seen_prompts[k]) begin
        prompt_rec_t p;
        p = env.board.seen_prompts[k];
        if (int'(p.chan) == c && int'(p.gen) == gen && (origin < 0 || dump_first_sample(p) < origin)) begin
          origin = dump_first_sample(p);
        end
      end
      origin_phase = start_phase_at(cfg, origin);
      check(origin >= 0 && origin_phase < longint'(cfg.code_freq),
            $sformatf("channel %0d: the re-code took effect at %0d, which is no epoch of the old code", c, origin));
      cfg = recoded[c];
    end
    count = 0;
    wrong = 0;
    longer = 0;
    foreach (env.board.seen_prompts[k]) begin
      prompt_rec_t p;
      longint phase;
      longint expected;
      p = env.board.seen_prompts[k];
      if (int'(p.chan) != c || int'(p.gen) != gen || p.flags.truncated) continue;
      count++;
      if (gen == 1) phase = start_phase_at(cfg, dump_first_sample(p));
      else phase = (origin_phase + (dump_first_sample(p) - origin) * longint'(cfg.code_freq)) % code_span(cfg);
      expected = (code_span(cfg) - phase + longint'(cfg.code_freq) - 1) / longint'(cfg.code_freq);
      if (expected > PeriodSamples) longer++;
      if (phase >= longint'(cfg.code_freq) || longint'(p.samples) != expected) begin
        wrong++;
        if (wrong <= 4) $display("channel %0d: phase %h at its first sample, %0d samples expected: %s", c,
                                 phase, expected, prompt_str(p));
      end
    end
    $display("channel %0d generation %0d: %0d prompt records, %0d of them longer than %0d samples, %0d off the code NCO",
             c, gen, count, longer, PeriodSamples, wrong);
    check(count >= minimum, $sformatf("channel %0d generation %0d: %0d prompt records, expected %0d or more",
                                      c, gen, count, minimum));
    check(wrong == 0, $sformatf("channel %0d generation %0d: %0d records off the code NCO", c, gen, wrong));
  endtask

  initial begin
    chan_cfg_t cfg;
    logic [31:0] status;
    int pages;
    longint start_round;

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * 3;
    refused = 0;
    accepted_commits = 0;

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.standard_start(2046);
    env.run_rounds(6000);

    // one code word above the boundary, and a start chip past the last chip, on idle channels
    for (int s = 0; s < Shorts; s++) begin
      cfg = short_config(ShortLength[s], ShortMemory[s], round_now() + 500);
      cfg.code_freq = (ShortLength[s] == TopRateLength) ? TopRate + 32'd1 : boundary_word(ShortLength[s]) + 32'd1;
      refuse(ShortChan[s], cfg, $sformatf("%0d chips at %h", ShortLength[s], cfg.code_freq));
    end
    cfg = short_config(TopRateLength - 1, 1'b0, round_now() + 500);
    cfg.code_freq = TopRate;
    refuse(13, cfg, $sformatf("%0d chips at %h", TopRateLength - 1, cfg.code_freq));
    cfg = short_config(7, 1'b0, round_now() + 500);
    cfg.start_chip = CHIP_W'(7);
    refuse(6, cfg, "start chip 7 of a 7-chip code");

    env.load_code_ram(11, memory_chips(), RESP_OKAY, pages);
    check(pages == CODE_RAM_WORDS, $sformatf("%0d code RAM words accepted", pages));

    // exactly at the boundary: accepted and started
    start_round = round_now() + 600;
    for (int s = 0; s < Shorts; s++) begin
      cfg = short_config(ShortLength[s], ShortMemory[s], start_round + 3 * s);
      accept(ShortChan[s], cfg, $sformatf("%0d chips at %h", ShortLength[s], cfg.code_freq));
      started[ShortChan[s]] = cfg;
    end
    env.run_rounds(8000);
    for (int s = 0; s < Shorts; s++) begin
      env.chan_status(ShortChan[s], status);
      check(status[1:0] == 2'(ChTracking) && status[15:8] == 8'd1,
            $sformatf("channel %0d: status %h after its start", ShortChan[s], status));
    end

    // re-codes of tracking channels one word above the boundary
    cfg = short_config(2, 1'b0, 0);
    cfg.code_freq = boundary_word(2) + 32'd1;
    refuse(4, cfg, "re-code to 2 chips one word fast");
    cfg = short_config(7, 1'b1, 0);
    cfg.code_freq = boundary_word(7) + 32'd1;
    refuse(11, cfg, "memory code one word fast");
    cfg = short_config(RecodedLength, 1'b0, 0);
    cfg.code_freq = boundary_word(RecodedLength) + 32'd1;
    refuse(Recoded, cfg, "re-code from 1,023 chips to 15 one word fast");
    cfg = short_config(2, 1'b0, 0);
    cfg.code_freq = boundary_word(2) + 32'd1;
    refuse(2, cfg, "re-code from 1 chip to 2 one word fast");
    env.run_rounds(3000);

    // and at the boundary, applied at each channel's next epoch
    recoded[2] = short_config(2, 1'b0, 0);
    recoded[Recoded] = short_config(RecodedLength, 1'b0, 0);
    started[Recoded] = env.plan_config(env.plan_of(Recoded));
    accept(2, recoded[2], "re-code from 1 chip to 2");
    accept(Recoded, recoded[Recoded], "re-code from 1,023 chips to 15");
    env.run_rounds(8000);
    env.chan_status(2, status);
    check(status[1:0] == 2'(ChTracking) && status[15:8] == 8'd2 && !status[16],
          $sformatf("channel 2: status %h after its re-code", status));
    env.chan_status(Recoded, status);
    check(status[1:0] == 2'(ChTracking) && status[15:8] == 8'd2 && !status[16],
          $sformatf("channel %0d: status %h after its re-code", Recoded, status));
    env.drain();

    for (int s = 0; s < Shorts; s++) check_periods(ShortChan[s], 1, 35);
    check_periods(2, 2, 25);
    check_periods(Recoded, 2, 25);
    check(refused == 12 && accepted_commits == 8,
          $sformatf("%0d commits refused and %0d accepted", refused, accepted_commits));
    env.report(450, Channels * 10);
    finish_test();
    $finish;
  end
endmodule
