module tb_mit_band_reset;
  import csh_pkg::*;
  import csh_model_mit_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam int FileMs = 10;
  localparam int BandB = 1;
  localparam real DbPerStep = 0.5;
  // band clocks without samples before the reset: the FIFO drains and the delay
  // line empties, and the band stays below RECENTRE.LIMIT
  localparam int StopEdges = 45;
  localparam int ResetEdges = 10;
  localparam int SkipSamples = 1000;
  localparam logic [31:0] FloorWritten = 32'h0A00;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  longint read_round[2];
  logic [31:0] read_word[2];

  task automatic band_edges(int b, int n);
    if (b == 0) repeat (n) @(posedge u_harness.band_io[0].clk);
    else repeat (n) @(posedge u_harness.band_io[1].clk);
  endtask

  task automatic set_band_reset(int b, bit value);
    if (b == 0) u_harness.band_io[0].rst_n = value;
    else u_harness.band_io[1].rst_n = value;
  endtask

  // reset of band b alone while every channel runs, with a register access
  // presented in the first core cycle after the release
  task automatic band_reset(int b);
    longint stop_pos;
    longint new_start;
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;
    logic [1:0] resp;
    int guard;

    env.bands[b].stop();
    stop_pos = env.bands[b].file_pos;
    for (longint k = 0; k < SkipSamples; k++) env.model.bands[b].missing[stop_pos + k] = 1'b1;
    env.model.bands[b].known_until = round_now() + 20;
    band_edges(b, StopEdges);
    set_band_reset(b, 1'b0);
    $display("round %0d: band %0d reset after %0d band clocks without samples", round_now(), b, StopEdges);
    band_edges(b, ResetEdges);
    #(SAMPLE_PERIOD_NS / 4);
    set_band_reset(b, 1'b1);
    env.bands[b].file_pos = stop_pos + SkipSamples;
    env.bands[b].start();

    if (b == 0) begin
      env.host.read(20'h02010, read_word[0], resp, 1'b1);
      read_round[0] = round_now();
      check(resp == RESP_OKAY, $sformatf("AGC read in the first cycle after the reset answered %0d", resp));
    end else begin
      env.host.write(csh_regs::mitigation(BandB, 'h18), FloorWritten, resp, 4'hF, 1'b1);
      check(resp == RESP_OKAY, $sformatf("FLOOR write in the first cycle after the reset answered %0d", resp));
      env.model.paths[BandB].write_floor((env.host.last_hs_cycle - round0_cycle) / SLOTS, int'(FloorWritten));
      env.host.read(20'h02110, read_word[1], resp, 1'b1);
      read_round[1] = round_now();
      check(resp == RESP_OKAY, $sformatf("AGC read after the reset answered %0d", resp));
    end

    guard = 0;
    do begin
      env.wait_cycles(SLOTS * 4);
      env.host.read_ok(csh_regs::band_status(b), status);
      if (++guard > 200) $fatal(1, "band %0d never restarted", b);
    end while (!status[0]);
    env.host.read_ok(csh_regs::band_start(b), low);
    env.host.read_ok(csh_regs::band_start(b) + 20'h4, high);
    new_start = {16'd0, high[15:0], low};
    $display("round %0d: band %0d restarted, first sample in round %0d", round_now(), b, new_start);

    // the eighth band clock edge after the release carries the first sample stored
    env.model.bands[b].add_segment(new_start, stop_pos + SkipSamples + 7);
    env.model.bands[b].known_until = 64'h7FFF_FFFF_FFFF;
  endtask

  function automatic int word_at(int b, longint r);
    int word;
    word = 'h20;
    foreach (env.model.paths[b].agc.events[k]) begin
      if (env.model.paths[b].agc.events[k].round <= r) word = env.model.paths[b].agc.events[k].word;
    end
    return word;
  endfunction

  initial begin
    csh_mit_bank bank;
    longint end_round;

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * (FileMs + 6);
    env.close_agc_loop(0, DbPerStep);
    env.close_agc_loop(BandB, DbPerStep);

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.set_requant(0, 12, 26, 40);
    env.set_requant(BandB, 12, 26, 40);
    env.mit_detect(BandB, 'h40, 127, 8, 16, 16);
    env.agc_setup(0, 1'b1, 10, 128, 40, 2048);
    env.agc_setup(BandB, 1'b1, 10, 128, 40, 512);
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
    end_round = env.start_index[0] + longint'(FileMs) * 40920;

    // hybrid mode with notch 0 adapting onto the tone
    bank = env.mit_bank(MitHybrid);
    bank.step = 3;
    bank.en[0] = 1'b1;
    bank.adapt[0] = 1'b1;
    bank.g[0] = 32272;
    bank.k[0] = -31726;
    env.mit_swap(BandB, bank, env.start_index[BandB] + 4000);
    foreach (env.plan[p]) begin
      chan_cfg_t cfg;
      longint start_round;
      start_round = env.start_index[0] + longint'(env.plan[p].start_us) * 4092 / 100;
      cfg = env.sat_config(env.plan[p].sat, start_round, env.plan[p].tap_off);
      env.commit(env.plan[p].chan, cfg);
    end

    env.wait_round(env.start_index[0] + 3 * 40920);
    band_reset(0);
    env.wait_round(env.start_index[0] + 6 * 40920);
    band_reset(BandB);

    env.wait_round(end_round + 3000);
    env.drain();

    // the register accesses after the resets against the model
    for (int b = 0; b < 2; b++) begin
      $display("band %0d: AGC read %0d in round %0d, model %0d", b, read_word[b], read_round[b],
               word_at(b, read_round[b]));
      check(read_word[b] == 32'(word_at(b, read_round[b])), $sformatf("band %0d AGC read after the reset", b));
      env.check_agc_words(b);
    end
    env.mit_counters(BandB);
    env.summary();
    env.report(20, Channels * (FileMs - 2) * 3);
    finish_test();
    $finish;
  end
endmodule
