module tb_memory_codes;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam int RunMs = 15;

  // codes and satellites of the case, in the generator's order
  localparam int CodeCa1 = 0;
  localparam int CodeCa7 = 1;
  localparam int CodeMem4092b = 4;

  localparam int ChE1 = 0;
  localparam int ChL5 = 1;
  localparam int ChSame = 2;
  localparam int ChOther = 3;
  localparam int ChSpare = 4;
  localparam int ChLong = 5;
  localparam int CodeMem8192 = 6;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;

  function automatic csh_loop_cfg loop_settings(bit enable, int aid, logic [31:0] nom);
    csh_loop_cfg cfg;
    cfg = new();
    cfg.aid = aid;
    cfg.nom = nom;
    cfg.enable = enable;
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

  function automatic longint power(prompt_rec_t p);
    return longint'(p.p_i) * longint'(p.p_i) + longint'(p.p_q) * longint'(p.p_q);
  endfunction

  // mean prompt power per sample of a channel's records of one generation
  function automatic real mean_power(int c, int gen, output int count);
    real sum;
    sum = 0.0;
    count = 0;
    foreach (env.board.seen_prompts[k]) begin
      prompt_rec_t p;
      p = env.board.seen_prompts[k];
      if (int'(p.chan) != c || int'(p.gen) != gen || p.flags[0] || p.samples == 0) continue;
      sum += real'(power(p)) / (real'(p.samples) * real'(p.samples));
      count++;
    end
    return (count > 0) ? sum / count : 0.0;
  endfunction

  // the chips of a code moved by one chip, so that a channel reading them sees no peak
  function automatic bit_array_t rotated(bit_array_t chips);
    bit_array_t out;
    out = new[chips.size()];
    foreach (chips[k]) out[k] = chips[(k + 1) % chips.size()];
    return out;
  endfunction

  task automatic recode(int c, bit memory);
    chan_cfg_t cfg;
    cfg = env.planned(c);
    cfg.code.src = memory ? CodeMemory : CodeLfsr;
    cfg.load_freq = 1'b0;
    cfg.loop_reset = 1'b0;
    env.commit(c, cfg);
    $display("round %0d: channel %0d re-coded to its %s code", round_now(), c,
             memory ? "memory" : "LFSR");
  endtask

  // every word of an idle channel's page reads back as written
  task automatic read_back(int c, bit_array_t chips);
    int same;
    same = 0;
    for (int w = 0; w < CODE_RAM_WORDS; w++) begin
      logic [31:0] data;
      env.host.read_ok(csh_regs::code_ram(c, w), data);
      if (data === env.code_ram_word(chips, w)) same++;
    end
    check(same == CODE_RAM_WORDS, $sformatf("channel %0d: %0d of %0d code RAM words read back as written",
                                            c, same, CODE_RAM_WORDS));
  endtask

  initial begin
    int accepted;
    int count[3];
    real level[3];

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
    env.set_requant(1, 12, 26, 40);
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
    env.set_epochs(env.start_index[0] + 6000, 10230);

    // pages of idle channels: the two memory codes, the C/A code of channel 2 as a
    // memory code, that of channel 3 one chip off, and a spare page to read back
    foreach (env.plan[p]) begin
      sat_t s;
      s = env.sats[env.plan[p].sat];
      if (env.codes[s.code].src == CodeMemory) begin
        env.load_code_ram(env.plan[p].chan, env.code_chips[s.code], RESP_OKAY, accepted);
      end
    end
    env.load_code_ram(ChSame, env.code_chips[CodeCa1], RESP_OKAY, accepted);
    env.load_code_ram(ChOther, rotated(env.code_chips[CodeCa7]), RESP_OKAY, accepted);
    env.load_code_ram(ChSpare, env.code_chips[CodeMem4092b], RESP_OKAY, accepted);
    check(env.model.code_ram_q.size() + env.model.code_ram_writes == 6 * CODE_RAM_WORDS,
          "not every code RAM word was accepted");
    read_back(ChSpare, env.code_chips[CodeMem4092b]);
    read_back(ChLong, env.code_chips[CodeMem8192]);

    // closed loops on the memory codes and on channel 2, channel 3 open
    env.set_loop(ChE1, loop_settings(1'b1, 2724, 32'd107374182));
    env.set_loop(ChL5, loop_settings(1'b1, 18236, 32'd536870912));
    env.set_loop(ChSame, loop_settings(1'b1, 2724, 32'd107374182));
    foreach (env.plan[p]) begin
      chan_cfg_t cfg;
      longint start_round;
      start_round = env.start_index[0] + longint'(env.plan[p].start_us) * 4092 / 100;
      cfg = env.sat_config(env.plan[p].sat, start_round, env.plan[p].tap_off);
      cfg.loop_reset = 1'b1;
      env.commit(env.plan[p].chan, cfg);
    end

    // LFSR to memory code and back on channels 2 and 3
    env.run_rounds(longint'(5) * 40920);
    recode(ChSame, 1'b1);
    recode(ChOther, 1'b1);
    env.run_rounds(longint'(5) * 40920);
    recode(ChSame, 1'b0);
    recode(ChOther, 1'b0);
    env.run_rounds(longint'(RunMs - 10) * 40920);
    env.drain();
    env.check_no_late();

    // the memory codes must correlate, and the moved copy must not
    for (int g = 1; g <= 3; g++) level[g-1] = mean_power(ChSame, g, count[g-1]);
    $display("channel %0d prompt power by generation: %.1f (%0d), %.1f (%0d), %.1f (%0d)", ChSame,
             level[0], count[0], level[1], count[1], level[2], count[2]);
    check(count[0] >= 3 && count[1] >= 3 && count[2] >= 3, "too few prompt records on channel 2");
    check(level[1] > 0.5 * level[0], "channel 2 lost its signal on the memory copy of its code");
    for (int g = 1; g <= 3; g++) level[g-1] = mean_power(ChOther, g, count[g-1]);
    $display("channel %0d prompt power by generation: %.1f (%0d), %.1f (%0d), %.1f (%0d)", ChOther,
             level[0], count[0], level[1], count[1], level[2], count[2]);
    check(count[1] >= 3, "too few prompt records on channel 3 under the moved code");
    check(level[1] < 0.1 * level[0] && level[2] > 0.5 * level[0],
          "channel 3 does not follow its code RAM page");

    // the moved copy gives the noise level for the two memory codes
    level[2] = mean_power(ChOther, 2, count[2]);
    level[0] = mean_power(ChE1, 1, count[0]);
    level[1] = mean_power(ChL5, 1, count[1]);
    $display("memory code prompt power: 4,092 chips %.3f (%0d), 5,115 chips %.3f (%0d), noise %.3f",
             level[0], count[0], level[1], count[1], level[2]);
    check(count[0] >= 2 && count[1] >= 10, "too few prompt records on the memory codes");
    check(level[0] > 20.0 * level[2] && level[1] > 20.0 * level[2], "no correlation on a memory code");
    level[0] = mean_power(ChLong, 1, count[0]);
    $display("memory code prompt power: 8,192 chips %.3f (%0d)", level[0], count[0]);
    check(count[0] >= 10 && level[0] > 20.0 * level[2], "no correlation on the 8,192-chip memory code");
    env.summary();
    env.report(40, Channels * (RunMs - 1) * 4);
    finish_test();
    $finish;
  end
endmodule
