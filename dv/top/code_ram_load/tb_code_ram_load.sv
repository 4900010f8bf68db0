module tb_code_ram_load;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam int RunMs = 11;

  localparam int CodeMem = 5;
  localparam int CodeMemOther = 6;
  localparam int SatMem = 0;

  localparam int ChMem = 0;
  localparam int ChBusy = 20;
  localparam int ChLoaded = 27;
  localparam int ChIdle = 13;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;

  function automatic real mean_power(int c, int gen, output int count);
    real sum;
    sum = 0.0;
    count = 0;
    foreach (env.board.seen_prompts[k]) begin
      prompt_rec_t p;
      p = env.board.seen_prompts[k];
      if (int'(p.chan) != c || int'(p.gen) != gen || p.flags[0] || p.samples == 0) continue;
      sum += (real'(p.p_i) * real'(p.p_i) + real'(p.p_q) * real'(p.p_q))
             / (real'(p.samples) * real'(p.samples));
      count++;
    end
    return (count > 0) ? sum / count : 0.0;
  endfunction

  function automatic chan_cfg_t start_soon(int sat, longint delay_rounds);
    int taps[TAPS];
    taps = '{128, 64, 0, -64, -128};
    return env.sat_config(sat, round_now() + delay_rounds, taps);
  endfunction

  initial begin
    int accepted;
    int count[2];
    real level[2];
    chan_cfg_t cfg;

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
    env.set_epochs(env.start_index[0] + 6000, 10230);

    // memory code pages of the planned channels, loaded while idle
    env.load_code_ram(ChMem, env.code_chips[CodeMem], RESP_OKAY, accepted);
    env.load_code_ram(24, env.code_chips[CodeMem], RESP_OKAY, accepted);
    foreach (env.plan[p]) begin
      longint start_round;
      start_round = env.start_index[0] + longint'(env.plan[p].start_us) * 4092 / 100;
      cfg = env.sat_config(env.plan[p].sat, start_round, env.plan[p].tap_off);
      env.commit(env.plan[p].chan, cfg);
    end
    env.run_rounds(longint'(2) * 40920);

    // slot 13 of lane 1 is loaded while its 13 neighbours track
    env.load_code_ram(ChLoaded, env.code_chips[CodeMem], RESP_OKAY, accepted);
    check(accepted == CODE_RAM_WORDS, $sformatf("%0d words of the idle page accepted", accepted));
    $display("round %0d: page of channel %0d loaded beside 13 tracking slots", round_now(), ChLoaded);

    // pages of tracking channels refuse every word and keep their code, and the
    // refused writes leave every chip that the channel reads meanwhile alone
    for (int pass = 0; pass < 3; pass++) begin
      env.load_code_ram(ChMem, env.code_chips[CodeMemOther], RESP_SLVERR, accepted);
      check(accepted == 0, $sformatf("%0d words accepted into the page of tracking channel %0d",
                                     accepted, ChMem));
    end
    env.load_code_ram(ChBusy, env.code_chips[CodeMemOther], RESP_SLVERR, accepted);
    check(accepted == 0, $sformatf("%0d words accepted into the page of tracking channel %0d", accepted,
                                   ChBusy));
    $display("round %0d: writes to the pages of channels %0d and %0d refused", round_now(), ChMem,
             ChBusy);

    // reads of a running page are refused with zero data; a write without every
    // byte strobe is refused on an idle page and leaves the word as it was
    begin
      logic [31:0] data;
      logic [1:0] resp;
      env.host.read(csh_regs::code_ram(ChMem, 3), data, resp);
      check(resp == RESP_SLVERR && data == '0,
            $sformatf("read of a running page answered %0d with %h", resp, data));
      env.host.write_ok(csh_regs::code_ram(ChIdle, 9), 32'hC0DE_5A17);
      env.model.code_ram_write(ChIdle, 9, 32'hC0DE_5A17, (env.host.last_resp_cycle - round0_cycle) / SLOTS);
      env.host.write(csh_regs::code_ram(ChIdle, 9), 32'h1234_5678, resp, 4'h3);
      check(resp == RESP_SLVERR, $sformatf("write with two byte strobes answered %0d", resp));
      env.host.read(csh_regs::code_ram(ChIdle, 9), data, resp);
      check(resp == RESP_OKAY && data == 32'hC0DE_5A17,
            $sformatf("idle page word read back %h, answer %0d", data, resp));
      env.host.read(csh_regs::code_ram(Channels, 0), data, resp);
      check(resp == RESP_DECERR, $sformatf("page of channel %0d answered %0d", Channels, resp));
    end

    env.commit(ChLoaded, start_soon(SatMem, 2000));
    env.run_rounds(longint'(3) * 40920);

    // once idle, channel 0 takes a new page and runs on it
    cfg = env.planned(ChMem);
    cfg.disable_ch = 1'b1;
    env.commit(ChMem, cfg);
    env.run_rounds(longint'(3) * 40920 / 2);
    env.load_code_ram(ChMem, env.code_chips[CodeMemOther], RESP_OKAY, accepted);
    check(accepted == CODE_RAM_WORDS, $sformatf("%0d words accepted after the disable", accepted));
    env.commit(ChMem, start_soon(SatMem, 2000));
    env.run_rounds(longint'(RunMs - 7) * 40920);
    env.drain();

    level[0] = mean_power(ChLoaded, 1, count[0]);
    level[1] = mean_power(ChMem, 3, count[1]);
    $display("prompt power: channel %0d on its loaded page %.3f (%0d), channel %0d on the other code %.3f (%0d)",
             ChLoaded, level[0], count[0], ChMem, level[1], count[1]);
    check(count[0] >= 3 && count[1] >= 3, "too few prompt records after the loads");
    check(level[0] > 20.0 * level[1], "the page loaded during traffic does not hold the code");
    env.summary();
    env.report(120, Channels * (RunMs - 1) * 4);
    finish_test();
    $finish;
  end
endmodule
