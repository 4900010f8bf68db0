module tb_band_recentre;
  import csh_pkg::*;
  import csh_model_mit_pkg::*;
  import csh_model_pkg::*;
  import csh_model_band_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_regs_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam int RunMs = 6;
  localparam longint Ms = 40920;
  localparam int Band = 1;
  localparam int Limit = 30;
  localparam int HeldEdges = 20;
  localparam int ExtraEdges = 4;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;

  function automatic csh_loop_cfg loop_settings(int c, code_cfg_t code);
    csh_loop_cfg cfg;
    bit fast_code;
    cfg = new();
    fast_code = (code.len_m1 > 14'd1500);
    cfg.aid = fast_code ? 5447 : 2724;
    cfg.nom = fast_code ? 32'd214748365 : 32'd107374182;
    cfg.enable = (c == 14);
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

  function automatic longint count_of_cycle(longint t);
    return (t - round0_cycle) / longint'(SLOTS);
  endfunction

  // band registers of the fault and recentring state
  task automatic band_state(int b, output longint start, output logic [31:0] slip,
                            output logic [31:0] faults, output logic [31:0] causes);
    logic [31:0] low;
    logic [31:0] high;
    env.host.read_ok(20'(CSH_BAND_START_LO(b)), low);
    env.host.read_ok(20'(CSH_BAND_START_HI(b)), high);
    start = {16'd0, high[15:0], low};
    env.host.read_ok(20'(CSH_BAND_SLIP(b)), slip);
    env.host.read_ok(20'(CSH_BAND_FAULT_COUNT(b)), faults);
    env.host.read_ok(20'(CSH_BAND_FAULT_CAUSE(b)), causes);
    $display("band %0d: START_INDEX %0d, SLIP %h, FAULT_COUNT %0d, FAULT_CAUSE %h", b, start, slip,
             faults, causes);
  endtask

  initial begin
    csh_band_driver driver;
    longint first_epoch;
    longint hold;
    longint last_pos;
    longint last_cycle;
    longint file0;
    longint start_b;
    longint first_bottom;
    longint recentre_round;
    longint valid_round;
    longint head_pos;
    longint new_start;
    longint shift;
    longint start_a;
    logic [31:0] slip;
    logic [31:0] faults;
    logic [31:0] causes;
    logic [31:0] pending;
    int slot;
    longint hand_round[2];
    longint hand_wait_end[2];
    longint hand_shift[2];

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * (RunMs + 5);
    // the model stays far enough behind to learn the recentring from the band's edges
    env.model_lag = 400;
    driver = env.bands[Band];
    driver.keep_rises = 1'b1;
    // three core cycles earlier than the default phase puts its edges in slot 7
    driver.phase_ns = 3.1 + 7.3 * Band - 3.0 * CORE_PERIOD_NS;

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.set_requant(0, 12, 26, 40);
    env.set_requant(1, 12, 26, 40);
    env.host.write_ok(20'(CSH_BAND_RECENTRE(Band)), 32'(Limit));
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
    first_epoch = env.start_index[0] + 6000;
    env.set_epochs(first_epoch, 10230);

    foreach (env.plan[p]) begin
      sat_t s;
      s = env.sats[env.plan[p].sat];
      env.set_loop(env.plan[p].chan, loop_settings(env.plan[p].chan, env.codes[s.code]));
    end
    foreach (env.plan[p]) begin
      chan_cfg_t cfg;
      longint start_round;
      start_round = env.start_index[0] + longint'(env.plan[p].start_us) * 4092 / 100;
      cfg = env.sat_config(env.plan[p].sat, start_round, env.plan[p].tap_off);
      cfg.loop_reset = 1'b1;
      env.commit(env.plan[p].chan, cfg);
    end

    env.run_rounds(2 * Ms);
    env.host.write_ok(csh_regs::irq_pending(), 32'(CSH_IRQ_BAND_FAULT));
    band_state(Band, start_b, slip, faults, causes);
    check(start_b == env.start_index[Band] && slip == 0 && faults == 0,
          "band B has moved before its clock was held");
    band_state(0, start_a, slip, faults, causes);

    // edges between the fourth and ninth cycle of a round land after an empty FIFO's
    // emptying and are seen by the next round start, away from either boundary
    slot = int'((driver.rise_cycle[$] - round0_cycle) % SLOTS);
    $display("band %0d: rising edges in slot %0d", Band, slot);
    check(slot >= 4 && slot <= 9, $sformatf("band %0d edges in slot %0d", Band, slot));

    // hold the band clock
    hold = driver.rising + 50;
    driver.hold_first = hold;
    driver.hold_count = HeldEdges;
    while (driver.rising <= hold + 4) env.run_rounds(1);
    file0 = driver.seg_start[0];
    last_pos = -1;
    foreach (driver.rise_cycle[k]) begin
      if (driver.rise_pos[k] >= 0 && driver.rise_cycle[k] < driver.rise_cycle[$] - 10 * SLOTS) begin
        last_pos = driver.rise_pos[k];
        last_cycle = driver.rise_cycle[k];
      end
    end

    // bottom from the pop round of the first held sample, recentring at the
    // (LIMIT + 1)-th bottom round, and eight entries from that round's edge on
    first_bottom = start_b + (last_pos + 1 - file0) - BAND_LATENCY;
    recentre_round = first_bottom + Limit;
    valid_round = recentre_round + 8;
    check(count_of_cycle(last_cycle) < first_bottom,
          "the last sample before the hold is written after its round");
    env.model.bands[Band].add_segment(first_bottom + BAND_LATENCY, -(64'sd1 << 40));
    while (count_of_cycle(cycle) <= recentre_round + 2) env.run_rounds(1);
    head_pos = -1;
    foreach (driver.rise_cycle[k]) begin
      if (count_of_cycle(driver.rise_cycle[k]) == recentre_round) head_pos = driver.rise_pos[k];
    end
    check(head_pos >= 0, $sformatf("no band edge in round %0d", recentre_round));
    new_start = valid_round + BAND_LATENCY - (head_pos - file0);
    shift = start_b - new_start;
    env.model.bands[Band].add_segment(valid_round + BAND_LATENCY,
                                      file0 + (valid_round + BAND_LATENCY - new_start));
    hand_round[0] = recentre_round;
    hand_wait_end[0] = valid_round;
    hand_shift[0] = shift;
    $display("band %0d: last sample %0d before the hold, bottom from round %0d, recentre in round %0d, sample %0d in round %0d, shift %0d",
             Band, last_pos - file0, first_bottom, recentre_round, head_pos - file0, valid_round,
             shift);

    // registers after the wait
    while (count_of_cycle(cycle) <= valid_round + BAND_LATENCY + 4) env.run_rounds(1);
    band_state(Band, start_b, slip, faults, causes);
    check(start_b == new_start, $sformatf("band B START_INDEX %0d, expected %0d", start_b, new_start));
    check($signed(slip[15:0]) == 16'(shift), $sformatf("band B SLIP %0d, expected %0d",
                                                       $signed(slip[15:0]), shift));
    check(slip[31:24] == 8'd1, $sformatf("band B RECENTRES %0d, expected 1", slip[31:24]));
    check(faults == 2, $sformatf("band B FAULT_COUNT %0d, expected 2", faults));
    check(causes == 32'h1, $sformatf("band B FAULT_CAUSE %h, expected one underflow", causes));
    begin
      longint start_again;
      band_state(0, start_again, slip, faults, causes);
      check(start_again == start_a && slip == 0 && faults == 0, "band A moved with band B");
    end
    env.host.read_ok(csh_regs::irq_pending(), pending);
    check(pending[6], "no band_fault interrupt");

    // four extra pulses keep 12 entries in the FIFO (top) from the round after the last
    // one; emptying 12 entries outlasts the recentring round's own edge, so the wait
    // starts with the next round's edge and ends a round later than after the underflow
    env.run_rounds(300);
    driver.extra_first = driver.grid + 50;
    driver.extra_count = ExtraEdges;
    while (driver.grid <= driver.extra_first + ExtraEdges + 2) env.run_rounds(1);
    last_cycle = -1;
    foreach (driver.rise_extra[k]) begin
      if (driver.rise_extra[k]) begin
        slot = int'((driver.rise_cycle[k] - round0_cycle) % SLOTS);
        check(slot >= 1 && slot <= 5, $sformatf("extra edge of band %0d in slot %0d", Band, slot));
        last_cycle = driver.rise_cycle[k];
      end
    end
    check(last_cycle >= 0, "no extra edge");
    first_bottom = count_of_cycle(last_cycle) + 1;
    recentre_round = first_bottom + Limit;
    valid_round = recentre_round + 9;
    env.model.bands[Band].add_segment(recentre_round + BAND_LATENCY, -(64'sd1 << 40));
    while (count_of_cycle(cycle) <= recentre_round + 2) env.run_rounds(1);
    head_pos = -1;
    foreach (driver.rise_cycle[k]) begin
      if (count_of_cycle(driver.rise_cycle[k]) == recentre_round + 1) head_pos = driver.rise_pos[k];
    end
    check(head_pos >= 0, $sformatf("no band edge in round %0d", recentre_round));
    begin
      longint second_start;
      longint second_shift;
      second_start = valid_round + BAND_LATENCY - (head_pos - file0);
      second_shift = new_start - second_start;
      env.model.bands[Band].add_segment(valid_round + BAND_LATENCY,
                                        file0 + (valid_round + BAND_LATENCY - second_start));
      hand_round[1] = recentre_round;
      hand_wait_end[1] = valid_round;
      hand_shift[1] = second_shift;
      $display("band %0d: top from round %0d, recentre in round %0d, sample %0d in round %0d, shift %0d",
               Band, first_bottom, recentre_round, head_pos - file0, valid_round, second_shift);
      while (count_of_cycle(cycle) <= valid_round + BAND_LATENCY + 4) env.run_rounds(1);
      band_state(Band, start_b, slip, faults, causes);
      check(start_b == second_start, $sformatf("band B START_INDEX %0d, expected %0d", start_b,
                                               second_start));
      check($signed(slip[15:0]) == 16'(shift + second_shift),
            $sformatf("band B SLIP %0d, expected %0d", $signed(slip[15:0]), shift + second_shift));
      check(slip[31:24] == 8'd2, $sformatf("band B RECENTRES %0d, expected 2", slip[31:24]));
      check(faults == 3, $sformatf("band B FAULT_COUNT %0d, expected 3", faults));
      check(causes == 32'h1, $sformatf("band B FAULT_CAUSE %h, expected one underflow", causes));
    end

    // the band interface model on the same edges agrees with the rounds worked out above
    // and with the registers read
    begin
      csh_band_read_model reader;
      longint now;
      reader = new(Band, round0_cycle);
      reader.write_limit(round0_cycle - WRITE_DELAY, Limit);
      foreach (driver.rise_cycle[k]) reader.add_edge(driver.rise_cycle[k], driver.rise_pos[k]);
      now = cycle;
      reader.run_to(now - SEEN_EDGES - 1);
      check(reader.moves.size() == 2, $sformatf("band model: %0d recentrings, expected 2", reader.moves.size()));
      foreach (reader.moves[k]) begin
        $display("band model: recentred from the %s in round %0d, wait ended in round %0d, shift %0d",
                 reader.moves[k].top ? "top" : "bottom", reader.moves[k].round, reader.moves[k].wait_end,
                 reader.moves[k].shift);
        if (k > 1) break;
        check(reader.moves[k].round == hand_round[k] && reader.moves[k].wait_end == hand_wait_end[k] &&
              reader.moves[k].shift == hand_shift[k],
              $sformatf("band model: recentring %0d in round %0d, wait end %0d, shift %0d, expected %0d, %0d, %0d",
                        k, reader.moves[k].round, reader.moves[k].wait_end, reader.moves[k].shift, hand_round[k],
                        hand_wait_end[k], hand_shift[k]));
      end
      check(reader.moves.size() < 1 || (reader.moves[0].bottom && !reader.moves[0].top),
            "band model: the first recentring is not from the bottom");
      check(reader.moves.size() < 2 || (reader.moves[1].top && !reader.moves[1].bottom),
            "band model: the second recentring is not from the top");
      check(reader.value_at(RegStart, now) == start_b && reader.value_at(RegFaults, now) == longint'(faults) &&
            reader.causes_at(now) == causes && reader.slip_at(now) == slip,
            $sformatf("band model: START_INDEX %0d, FAULT_COUNT %0d, FAULT_CAUSE %h, SLIP %h, read %0d, %0d, %h, %h",
                      reader.value_at(RegStart, now), reader.value_at(RegFaults, now), reader.causes_at(now),
                      reader.slip_at(now), start_b, faults, causes, slip));
      check(reader.pulses.size() == 3 &&
            reader.pulses[0] == reader.cycle_of(hand_round[0] - Limit + BAND_LATENCY, 0),
            $sformatf("band model: %0d band_fault pulses", reader.pulses.size()));
      check(reader.started && reader.moves.size() > 0 &&
            reader.value_at(RegStart, reader.cycle_of(reader.moves[0].round, 0)) == env.start_index[Band],
            "band model: first START_INDEX differs from the one read");
    end

    env.run_rounds(3 * Ms);
    env.drain();
    env.check_no_late();
    env.summary();
    env.report(env.plan.size() * 3, Channels * 12);
    finish_test();
    $finish;
  end
endmodule
