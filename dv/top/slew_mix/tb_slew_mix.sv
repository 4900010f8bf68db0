module tb_slew_mix;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam int RunMs = 7;
  localparam longint Ms = 40920;

  // satellites of the case, in the order of sats.txt
  localparam int SatBoc = 0;
  localparam int SatMix = 1;
  localparam int SatPair = 2;

  localparam int ChMix = 2;
  localparam int ChBehind = 4;
  localparam int ChPair = 9;
  localparam int ChAhead = 18;

  localparam longint HalfChip = 64'sd1 <<< 31;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  int     host_slews[int];

  function automatic longint code_span(chan_cfg_t cfg);
    return (longint'(cfg.code.len_m1) + 1) <<< 32;
  endfunction

  // moves the start phase by delta (2^-32 chip), modulo the code length
  function automatic chan_cfg_t shift_start(chan_cfg_t cfg, longint delta);
    longint phase;
    phase = (((longint'(cfg.start_chip) <<< 32) | longint'(cfg.start_frac)) + delta) % code_span(cfg);
    if (phase < 0) phase += code_span(cfg);
    cfg.start_chip = CHIP_W'(phase >>> 32);
    cfg.start_frac = phase[31:0];
    return cfg;
  endfunction

  // carrier loop closed, code loop open, so that only bump-jump moves the code
  function automatic csh_loop_cfg bump_loop();
    csh_loop_cfg cfg;
    cfg = new();
    cfg.aid = 2724;
    cfg.nom = 32'd107374182;
    cfg.enable = 1'b1;
    cfg.carr_mode = 1;
    cfg.code_en = 1'b0;
    cfg.costas = 1'b1;
    cfg.set = 0;
    cfg.bump_count = 2;
    for (int s = 0; s < 4; s++) begin
      cfg.coef_k[s] = '{2803, 600, 40, 300, 20, 840, 0};
      cfg.coef_s[s] = '{0, 4, 8, 4, 8, 0, 0};
    end
    return cfg;
  endfunction

  // two slews written back to back after a random wait, with random bus delays; returns the
  // position of the first in the model's log of host slews taken by their passes
  task automatic slew_pair(int c, bit first_carrier, int first, bit second_carrier, int second,
                           output int at);
    at = env.model.host_arrivals.size();
    env.wait_cycles($urandom_range(SLOTS - 1));
    env.host_slew(c, first_carrier, first);
    env.host_slew(c, second_carrier, second);
    host_slews[c] += 2;
    settle(at + 2);
  endtask

  // waits until the model's passes have taken count host slews
  task automatic settle(int count);
    int guard;
    guard = 0;
    while (env.model.host_arrivals.size() < count && guard++ < 200) env.run_rounds(1);
    if (env.model.host_arrivals.size() < count) $fatal(1, "the model never took host slew %0d", count);
  endtask

  // the sum of its kind that the k-th host slew taken by the model left waiting
  function automatic bit left_waiting(int k, int c, bit carrier, int records, logic [31:0] value,
                                      bit host);
    host_arrival_t a;
    slew_wait_t w;
    a = env.model.host_arrivals[k];
    w = a.wait_after;
    $display("channel %0d %s slew granted in cycle %0d, taken at %0d: %0d records waiting, sum %h, host %0d, apply index %0d",
             a.chan, a.carrier ? "carrier" : "code", a.grant, a.pass_index, w.records, w.value, w.host,
             w.apply_index);
    return a.chan == c && a.carrier == carrier && w.valid && w.records == records &&
           w.value == value && w.host == host;
  endfunction

  function automatic void expect_waiting(int k, int c, bit carrier, int records, logic [31:0] value,
                                         bit host);
    check(left_waiting(k, c, carrier, records, value, host),
          $sformatf("host slew %0d on channel %0d left no %s sum of %0d records at %h", k, c,
                    carrier ? "carrier" : "code", records, value));
  endfunction

  // two slews of one kind, tried until the second meets the first waiting; a second that
  // comes after the first applied waits alone, which the model gives as well
  task automatic same_kind_pair(int c, bit carrier, int first, int second);
    int at;
    int apart;
    bit joined;
    apart = 0;
    joined = 1'b0;
    for (int attempt = 0; attempt < 6 && !joined; attempt++) begin
      env.quiet_bus();
      slew_pair(c, carrier, first, carrier, second, at);
      env.poll_rings = 1'b1;
      expect_waiting(at, c, carrier, 1, 32'(first), 1'b1);
      joined = left_waiting(at + 1, c, carrier, 2, 32'(first) + 32'(second), 1'b1);
      if (!joined) begin
        expect_waiting(at + 1, c, carrier, 1, 32'(second), 1'b1);
        apart++;
      end
      env.run_rounds(2000);
    end
    $display("channel %0d: %s slew pair joined after %0d pairs that applied apart", c,
             carrier ? "carrier" : "code", apart);
    check(joined, $sformatf("no %s slew pair of channel %0d met in a sum", carrier ? "carrier" : "code", c));
  endtask

  // last slew count reported for a channel
  function automatic int last_count(int c);
    int count;
    count = -1;
    foreach (env.board.seen_entries[k]) begin
      if (int'(env.board.seen_entries[k].chan) == c) count = int'(env.board.seen_entries[k].slew_count);
    end
    return count;
  endfunction

  initial begin
    chan_cfg_t cfg;
    chan_cfg_t started[int];
    longint start_round;
    longint deadline;
    longint apply_index;
    logic [31:0] value;
    csh_chan_model m;
    int at;

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * (RunMs + 3);

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.standard_start();

    start_round = env.start_index[0] + 12000;
    env.set_loop(ChBehind, bump_loop());
    env.set_loop(ChAhead, bump_loop());
    started[ChMix] = env.sat_config(SatMix, start_round, '{128, 64, 0, -64, -128});
    started[ChPair] = env.sat_config(SatPair, start_round, '{128, 64, 0, -64, -128});
    cfg = env.sat_config(SatBoc, start_round, '{128, 64, 0, -64, -128});
    started[ChBehind] = shift_start(cfg, -HalfChip);
    started[ChAhead] = shift_start(cfg, HalfChip);
    foreach (started[c]) env.commit(c, started[c]);
    env.wait_round(start_round + 3 * Ms / 2);

    // carrier and code slews waiting together, in both orders
    env.quiet_bus();
    slew_pair(ChMix, 1'b1, 32'sh2000_0000, 1'b0, 32'sd3 <<< 22, at);
    env.poll_rings = 1'b1;
    expect_waiting(at, ChMix, 1'b1, 1, 32'h2000_0000, 1'b1);
    expect_waiting(at + 1, ChMix, 1'b0, 1, 32'h00C0_0000, 1'b1);
    env.run_rounds(3000);
    env.quiet_bus();
    slew_pair(ChMix, 1'b0, -(32'sd1 <<< 23), 1'b1, -32'sh3000_0000, at);
    env.poll_rings = 1'b1;
    expect_waiting(at, ChMix, 1'b0, 1, 32'hFF80_0000, 1'b1);
    expect_waiting(at + 1, ChMix, 1'b1, 1, 32'hD000_0000, 1'b1);

    // two code slews of opposite sign, then two carrier slews whose sum wraps
    env.run_rounds(3000);
    same_kind_pair(ChPair, 1'b0, 32'sd1 <<< 22, -(32'sd3 <<< 21));
    same_kind_pair(ChPair, 1'b1, 32'sh4000_0000, 32'sh5000_0000);

    // a host code slew written while the bump-jump slew waits, well after the
    // loop record reached the lane, joins it and applies at its index
    deadline = start_round + 11 * Ms / 2;
    apply_index = -1;
    env.quiet_bus();
    while (round_now() < deadline) begin
      env.run_rounds(1);
      m = env.model.cand[ChBehind][0];
      if (m.code_wait.valid && !m.code_wait.host) begin
        apply_index = longint'(m.code_wait.apply_index);
        break;
      end
    end
    check(apply_index >= 0, "no bump-jump slew on the channel behind the signal");
    if (apply_index < 0) env.poll_rings = 1'b1;
    if (apply_index >= 0) begin
      $display("round %0d: bump-jump slew of channel %0d waits for index %0d", round_now(), ChBehind,
               apply_index);
      env.wait_round(apply_index - T_APPLY + 100);
      at = env.model.host_arrivals.size();
      env.host_slew(ChBehind, 1'b0, -(32'sd1 <<< 21));
      host_slews[ChBehind]++;
      env.poll_rings = 1'b1;
      settle(at + 1);
      expect_waiting(at, ChBehind, 1'b0, 2, 32'h0060_0000, 1'b0);
      check(longint'(env.model.host_arrivals[at].wait_after.apply_index) == apply_index,
            "the sum left the apply index of the bump-jump slew");
    end

    env.wait_round(start_round + longint'(RunMs) * Ms);
    env.drain();
    env.check_no_late();

    // every record in a sum counts once
    check(last_count(ChMix) == host_slews[ChMix],
          $sformatf("channel %0d: slew count %0d after %0d host slews", ChMix, last_count(ChMix),
                    host_slews[ChMix]));
    check(last_count(ChPair) == host_slews[ChPair],
          $sformatf("channel %0d: slew count %0d after %0d host slews", ChPair, last_count(ChPair),
                    host_slews[ChPair]));
    env.host.read_ok(csh_regs::loop_jumps(), value);
    $display("loop engine counted %0d bump-jump slews", value);
    check(last_count(ChBehind) >= 2,
          $sformatf("channel %0d: slew count %0d after a bump-jump and a host slew", ChBehind,
                    last_count(ChBehind)));

    env.summary();
    env.report(20, Channels * 20);
    finish_test();
    $finish;
  end
endmodule
