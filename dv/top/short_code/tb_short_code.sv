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
  localparam int ShortLength[Shorts] = '{1, 2, 7, 15, 7, 16};
  localparam bit ShortMemory[Shorts] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0};
  localparam int Spacing[TAPS] = '{-128, -64, 0, 64, 128};
  // planned channel re-coded to a 15-chip code while it tracks
  localparam int Recoded = 9;
  localparam int RecodedLength = 15;
  localparam int PeriodSamples = 32;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  int refused;
  int accepted_commits;

  // the word that gives a period of exactly 32 samples
  function automatic logic [31:0] boundary_word(int length);
    return 32'(longint'(length) <<< 27);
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
    cfg.code_freq = (length == 16) ? 32'h7FFF_FFFF : boundary_word(length);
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

  // prompt records of a channel and generation, every one of the expected length
  task automatic check_periods(int c, int gen, int minimum);
    int count;
    int wrong;
    count = 0;
    wrong = 0;
    foreach (env.board.seen_prompts[k]) begin
      prompt_rec_t p;
      p = env.board.seen_prompts[k];
      if (int'(p.chan) != c || int'(p.gen) != gen || p.flags.truncated) continue;
      count++;
      // sixteen chips at 2^31 - 1 give a period a little over 32 samples
      if (!(p.samples == PeriodSamples || (c == 13 && p.samples == PeriodSamples + 1))) begin
        wrong++;
        if (wrong <= 4) $display("channel %0d: %s", c, prompt_str(p));
      end
    end
    $display("channel %0d generation %0d: %0d prompt records, %0d of another length", c, gen,
             count, wrong);
    check(count >= minimum, $sformatf("channel %0d generation %0d: %0d prompt records, expected %0d or more",
                                      c, gen, count, minimum));
    check(wrong == 0, $sformatf("channel %0d generation %0d: %0d records not of %0d samples", c, gen,
                                wrong, PeriodSamples));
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
      cfg.code_freq = (ShortLength[s] == 16) ? 32'h8000_0000 : boundary_word(ShortLength[s]) + 32'd1;
      refuse(ShortChan[s], cfg, $sformatf("%0d chips at %h", ShortLength[s], cfg.code_freq));
    end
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
    accept(2, short_config(2, 1'b0, 0), "re-code from 1 chip to 2");
    accept(Recoded, short_config(RecodedLength, 1'b0, 0), "re-code from 1,023 chips to 15");
    env.run_rounds(8000);
    env.chan_status(2, status);
    check(status[1:0] == 2'(ChTracking) && status[15:8] == 8'd2 && !status[16],
          $sformatf("channel 2: status %h after its re-code", status));
    env.chan_status(Recoded, status);
    check(status[1:0] == 2'(ChTracking) && status[15:8] == 8'd2 && !status[16],
          $sformatf("channel %0d: status %h after its re-code", Recoded, status));
    env.drain();

    for (int s = 0; s < Shorts; s++) check_periods(ShortChan[s], 1, 300);
    check_periods(2, 2, 200);
    check_periods(Recoded, 2, 200);
    check(refused == 11 && accepted_commits == 8,
          $sformatf("%0d commits refused and %0d accepted", refused, accepted_commits));
    env.report(3000, Channels * 10);
    finish_test();
    $finish;
  end
endmodule
