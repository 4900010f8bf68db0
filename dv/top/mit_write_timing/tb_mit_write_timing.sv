module tb_mit_write_timing;
  import csh_pkg::*;
  import csh_model_mit_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;
  import csh_tb_timed_pkg::*;

  localparam int Channels = 28;
  localparam int FileMs = 4;
  localparam int BandA = 0;
  localparam int BandB = 1;
  localparam int DetectOffset = 'h10;
  localparam int GuardOffset = 'h14;
  localparam int FloorOffset = 'h18;
  localparam int PulsesOffset = 'h1C;
  localparam int BlankedOffset = 'h20;
  localparam logic [19:0] BandBase = 20'h02000;
  localparam int AgcOffset = 'h10;
  localparam int StatWindowOffset = 'h18;
  localparam int StatSeqOffset = 'h1C;
  localparam int StatMagOffset = 'h20;
  localparam int StatPowOffset = 'h24;
  localparam int StatFullOffset = 'h28;
  localparam int AgcCtrlOffset = 'h3C;
  localparam int AgcAccOffset = 'h4C;
  localparam int StatShort = 99;
  localparam int StatLong = 4091;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  csh_timed_host timed;

  // FLOOR reads, compared once the model has run their rounds
  typedef struct {
    longint round;
    int     slot;
    int     value;
    logic [31:0] read;
    string  what;
  } floor_case_t;

  // AGC_ACC after an AGC write in a window's last round
  typedef struct {
    longint round;
    int     slot;
    int     word;
    logic [31:0] read;
  } acc_case_t;

  // counter reads, compared with the rounds in which the model counted
  typedef struct {
    longint round;
    logic [31:0] pulses;
    logic [31:0] blanked;
    string  what;
  } count_case_t;

  // AGC_ACC after the window that an AGC_CTRL write meets and after the next one
  typedef struct {
    longint round;
    int     slot;
    logic [31:0] first;
    logic [31:0] second;
  } restart_case_t;

  floor_case_t floor_cases[$];
  count_case_t count_cases[$];
  acc_case_t acc_cases[$];
  restart_case_t restart_cases[$];

  function automatic logic [19:0] band_reg(int b, int offset);
    return BandBase + 20'(32'h100 * b + offset);
  endfunction

  function automatic logic [31:0] detect_word(int mult, int full, int shift);
    return 32'(mult & 255) | (32'(full & 255) << 8) | (32'(shift & 15) << 16);
  endfunction

  function automatic longint now_count();
    return count_of_cycle(cycle);
  endfunction

  task automatic mit_write(mit_setting_e what, int offset, logic [31:0] value, longint round, int slot,
                           string text);
    int values[3];
    timed.write_acting(csh_regs::mitigation(BandB, offset), value, cycle_at(round, slot), ROW_MIT,
                       $sformatf("%s acting in slot %0d", text, slot));
    values = '{int'(value), 0, 0};
    env.model.paths[BandB].write_at(what, round, slot, values);
  endtask

  task automatic requant_write(int b, int t1, int t2, int t3, longint round, int slot);
    int values[3];
    timed.write_acting(csh_regs::band_requant(b), 32'(t1) | (32'(t2) << 8) | (32'(t3) << 16),
                       cycle_at(round, slot), ROW_BAND,
                       $sformatf("band %0d REQUANT acting in slot %0d", b, slot));
    values = '{t1, t2, t3};
    env.model.paths[b].write_at(SetRequant, round, slot, values);
  endtask

  // FLOOR written to act in a slot of a round in which the floor is updated, then read in
  // a later cycle of that round (or slot 4 of the next, before its update)
  task automatic floor_case(int slot, int value);
    floor_case_t f;
    longint q;
    longint read_at;
    timed.hold();
    q = now_count() + 4;
    env.model.paths[BandB].keep_floor[q] = 1'b1;
    mit_write(SetFloor, FloorOffset, 32'(value), q, slot, "FLOOR");
    if (slot <= 5) read_at = cycle_at(q, 11);
    else if (slot <= 7) read_at = cycle_at(q, 13);
    else read_at = cycle_at(q + 1, 4);
    timed.read_sampling(csh_regs::mitigation(BandB, FloorOffset), read_at, ROW_MIT, "FLOOR read", f.read);
    timed.let_go();
    f.round = q;
    f.slot = slot;
    f.value = value;
    f.what = $sformatf("FLOOR %h acting in slot %0d", value, slot);
    floor_cases.push_back(f);
  endtask

  // PULSES and BLANKED, read long after the samples of the last case were counted
  task automatic read_counts(string what);
    count_case_t c;
    env.run_rounds(80);
    c.round = round_now();
    env.host.read_ok(csh_regs::mitigation(BandB, PulsesOffset), c.pulses);
    env.host.read_ok(csh_regs::mitigation(BandB, BlankedOffset), c.blanked);
    c.what = what;
    count_cases.push_back(c);
  endtask

  // a DETECT write acting in slot first_slot of round q and one restoring the settings in
  // slot second_slot of round q + 6
  task automatic detect_pair(bit full_field, int first_slot, int second_slot);
    longint q;
    string what;
    what = $sformatf("DETECT changing %s in slot %0d, restored in slot %0d six rounds later",
                     full_field ? "FULL" : "MULT", first_slot, second_slot);
    timed.hold();
    q = now_count() + 4;
    mit_write(SetDetect, DetectOffset, full_field ? detect_word('hFF, 1, 15) : detect_word(0, 127, 15), q,
              first_slot, full_field ? "DETECT with FULL 1" : "DETECT with MULT 0");
    mit_write(SetDetect, DetectOffset, detect_word('hFF, 127, 15), q + 6, second_slot, "DETECT restored");
    timed.let_go();
    $display("round %0d: %s", q, what);
    read_counts(what);
  endtask

  // one detection by FULL in round d, with POST 5 written to act in slot guard_slot of d;
  // by slot 2 it stretches that detection over five more samples
  task automatic guard_case(int guard_slot);
    longint d;
    string what;
    what = $sformatf("GUARD POST 5 acting in slot %0d of the round of a detection", guard_slot);
    timed.hold();
    d = now_count() + 5;
    mit_write(SetDetect, DetectOffset, detect_word('hFF, 1, 15), d - 1, 6, "DETECT with FULL 1");
    mit_write(SetGuard, GuardOffset, 32'h0500, d, guard_slot, "GUARD with POST 5");
    mit_write(SetDetect, DetectOffset, detect_word('hFF, 127, 15), d, 10, "DETECT restored");
    mit_write(SetGuard, GuardOffset, 32'h0000, d + 20, 0, "GUARD restored");
    timed.let_go();
    $display("round %0d: %s", d, what);
    read_counts(what);
  endtask

  // FLOOR set at the end of round q - 1, then SHIFT written to act in shift_slot of q; by
  // slot 4 it shifts the update of round q
  task automatic shift_case(int shift_slot);
    floor_case_t f;
    longint q;
    timed.hold();
    q = now_count() + 4;
    env.model.paths[BandB].keep_floor[q] = 1'b1;
    mit_write(SetFloor, FloorOffset, 32'h3000, q - 1, 11, "FLOOR");
    mit_write(SetDetect, DetectOffset, detect_word('hFF, 127, 2), q, shift_slot, "DETECT with SHIFT 2");
    timed.read_sampling(csh_regs::mitigation(BandB, FloorOffset), cycle_at(q, 11), ROW_MIT, "FLOOR read", f.read);
    mit_write(SetDetect, DetectOffset, detect_word('hFF, 127, 4), q + 2, 0, "DETECT with SHIFT 4");
    timed.let_go();
    f.round = q;
    f.slot = shift_slot;
    f.value = 'h3000;
    f.what = $sformatf("SHIFT 2 acting in slot %0d", shift_slot);
    floor_cases.push_back(f);
  endtask

  // the AGC loop of band A over windows of 16 samples from slot 0 of round q, and AGC
  // written to act in slot agc_slot of the round that closes the first window, q + 15.
  // The update's step is added to a word written by slot 9, and one written in slot 10
  // wins over the update.
  task automatic agc_loop_case(int agc_slot, int word);
    longint q;
    logic [31:0] acc;
    int values[3];
    timed.hold();
    q = now_count() + 4;
    env.model.paths[BandA].keep_acc[q + 15] = 1'b1;
    timed.write_acting(band_reg(BandA, AgcCtrlOffset), 32'h0010_0401, cycle_at(q, 0), ROW_BAND,
                       "band 0 AGC_CTRL with LOOP, WINDOW 4 and GAIN 16 acting in slot 0");
    values = '{32'h0010_0401, 0, 0};
    env.model.paths[BandA].write_at(SetAgcCtrl, q, 0, values);
    timed.write_acting(band_reg(BandA, AgcOffset), 32'(word), cycle_at(q + 15, agc_slot), ROW_BAND,
                       $sformatf("band 0 AGC acting in slot %0d of a window's last round", agc_slot));
    values = '{word, 0, 0};
    env.model.paths[BandA].write_at(SetAgc, q + 15, agc_slot, values);
    timed.read_sampling(band_reg(BandA, AgcAccOffset), cycle_at(q + 16, 2), ROW_BAND, "AGC_ACC read", acc);
    timed.write_acting(band_reg(BandA, AgcCtrlOffset), 32'h0010_0C00, cycle_at(q + 17, 0), ROW_BAND,
                       "band 0 AGC_CTRL back to host mode");
    values = '{32'h0010_0C00, 0, 0};
    env.model.paths[BandA].write_at(SetAgcCtrl, q + 17, 0, values);
    timed.let_go();
    acc_cases.push_back('{round: q + 15, slot: agc_slot, word: word, read: acc});
  endtask

  // The AGC loop of band A over windows of 16 samples from slot 0 of round q, and AGC_CTRL
  // written with GAIN 48 to act in slot ctrl_slot of q + 15, whose sample closes the first
  // window. In slot 5 the restart wins and the window makes no update. From slot 6 the
  // update is made with GAIN 16, and in both cases the next window starts with the sample
  // of q + 16 and closes in q + 31 with GAIN 48.
  task automatic agc_ctrl_case(int ctrl_slot);
    restart_case_t c;
    longint q;
    int values[3];
    timed.hold();
    q = now_count() + 4;
    env.model.paths[BandA].keep_acc[q + 14] = 1'b1;
    env.model.paths[BandA].keep_acc[q + 15] = 1'b1;
    env.model.paths[BandA].keep_acc[q + 31] = 1'b1;
    timed.write_acting(band_reg(BandA, AgcCtrlOffset), 32'h0010_0401, cycle_at(q, 0), ROW_BAND,
                       "band 0 AGC_CTRL with LOOP, WINDOW 4 and GAIN 16 acting in slot 0");
    values = '{32'h0010_0401, 0, 0};
    env.model.paths[BandA].write_at(SetAgcCtrl, q, 0, values);
    timed.write_acting(band_reg(BandA, AgcCtrlOffset), 32'h0030_0401, cycle_at(q + 15, ctrl_slot), ROW_BAND,
                       $sformatf("band 0 AGC_CTRL with GAIN 48 acting in slot %0d of a window's last round",
                                 ctrl_slot));
    values = '{32'h0030_0401, 0, 0};
    env.model.paths[BandA].write_at(SetAgcCtrl, q + 15, ctrl_slot, values);
    timed.read_sampling(band_reg(BandA, AgcAccOffset), cycle_at(q + 16, 2), ROW_BAND, "AGC_ACC read", c.first);
    timed.read_sampling(band_reg(BandA, AgcAccOffset), cycle_at(q + 32, 2), ROW_BAND, "AGC_ACC read", c.second);
    timed.write_acting(band_reg(BandA, AgcCtrlOffset), 32'h0010_0C00, cycle_at(q + 33, 0), ROW_BAND,
                       "band 0 AGC_CTRL back to host mode");
    values = '{32'h0010_0C00, 0, 0};
    env.model.paths[BandA].write_at(SetAgcCtrl, q + 33, 0, values);
    timed.let_go();
    c.round = q + 15;
    c.slot = ctrl_slot;
    restart_cases.push_back(c);
  endtask

  // A swap to the same hybrid bank at the sample that enters the notches in round p, armed
  // ten rounds earlier, and SWAP.ARM cleared to act in disarm_slot of p. By slot 2 the
  // disarm comes before the decision of slot 2 and no swap is made. From slot 3 the swap
  // completes, so STATUS still reads ARMED and a standby write is refused until the flip in
  // slot 6 of p + 1.
  task automatic disarm_case(int disarm_slot);
    csh_mit_bank bank;
    logic [31:0] status_before;
    logic [31:0] status_armed;
    logic [31:0] status_after;
    logic [1:0] standby_resp;
    logic [31:0] swaps_before;
    logic [31:0] swaps_after;
    longint p;
    bit swapped;
    bank = env.mit_bank(MitHybrid);
    env.host.read_ok(csh_regs::mitigation(BandB, 'h00), status_before);
    env.host.read_ok(csh_regs::mitigation(BandB, 'h24), swaps_before);
    env.host.write_ok(csh_regs::mitigation(BandB, 'h40), bank.ctrl_word());
    timed.hold();
    p = now_count() + 40;
    timed.write_acting(csh_regs::mitigation(BandB, 'h08), 32'(p + 2), cycle_at(p - 30, 0), ROW_MIT, "SWAP_LO");
    timed.write_acting(csh_regs::mitigation(BandB, 'h0C), 32'd0, cycle_at(p - 20, 0), ROW_MIT, "SWAP_HI");
    timed.write_acting(csh_regs::mitigation(BandB, 'h04), 32'd1, cycle_at(p - 10, 0), ROW_MIT, "SWAP ARM");
    env.model.paths[BandB].arm_at(bank, p + 2, p - 10, 0);
    timed.write_acting(csh_regs::mitigation(BandB, 'h04), 32'd0, cycle_at(p, disarm_slot), ROW_MIT,
                       $sformatf("SWAP disarm acting in slot %0d of the decision round", disarm_slot));
    env.model.paths[BandB].disarm_at(p, disarm_slot);
    timed.read_sampling(csh_regs::mitigation(BandB, 'h00), cycle_at(p, disarm_slot) + 6, ROW_MIT,
                        "STATUS before the flip", status_armed);
    timed.write_acting(csh_regs::mitigation(BandB, 'h40), bank.ctrl_word(), cycle_at(p, disarm_slot) + 14, ROW_MIT,
                       "BANK_CTRL before the flip", RESP_OKAY, 1'b1);
    standby_resp = timed.last_resp;
    timed.let_go();
    env.run_rounds(10);
    env.host.read_ok(csh_regs::mitigation(BandB, 'h00), status_after);
    env.host.read_ok(csh_regs::mitigation(BandB, 'h24), swaps_after);
    swapped = (disarm_slot > 2);
    $display("round %0d: disarm acting in slot %0d, STATUS %h before the flip, BANK_CTRL response %0d, STATUS %h to %h, SWAPS %0d to %0d",
             p, disarm_slot, status_armed, standby_resp, status_before, status_after, swaps_before, swaps_after);
    check(status_armed[1] == swapped && standby_resp == (swapped ? RESP_SLVERR : RESP_OKAY),
          $sformatf("disarm acting in slot %0d of the decision round: STATUS %h and a BANK_CTRL response of %0d before the flip",
                    disarm_slot, status_armed, standby_resp));
    check(status_after[1] == 1'b0 && status_after[0] == (status_before[0] ^ swapped) && status_after[2] == 1'b0 &&
          swaps_after == swaps_before + 32'(swapped),
          $sformatf("disarm acting in slot %0d of the decision round: STATUS %h to %h, SWAPS %0d to %0d",
                    disarm_slot, status_before, status_after, swaps_before, swaps_after));
  endtask

  // a swap to the same hybrid bank at the sample that enters the notches in round p,
  // armed by a write acting in arm_slot of p; the decision in slot 2 takes an ARM that
  // acts by slot 2 and is late by one sample otherwise
  task automatic arm_case(int arm_slot);
    csh_mit_bank bank;
    logic [31:0] status;
    logic [31:0] swaps_before;
    logic [31:0] swaps_after;
    longint p;
    bit late;
    bank = env.mit_bank(MitHybrid);
    env.host.read_ok(csh_regs::mitigation(BandB, 'h24), swaps_before);
    env.host.write_ok(csh_regs::mitigation(BandB, 'h40), bank.ctrl_word());
    for (int j = 0; j < NOTCHES; j++) begin
      env.host.write_ok(csh_regs::mitigation(BandB, 'h44 + 8 * j), 32'(bank.k[j] & 'hFFFF));
      env.host.write_ok(csh_regs::mitigation(BandB, 'h48 + 8 * j), 32'(bank.g[j] & 'h7FFF));
    end
    timed.hold();
    p = now_count() + 40;
    timed.write_acting(csh_regs::mitigation(BandB, 'h08), 32'(p + 2), cycle_at(p - 30, 0), ROW_MIT, "SWAP_LO");
    timed.write_acting(csh_regs::mitigation(BandB, 'h0C), 32'd0, cycle_at(p - 20, 0), ROW_MIT, "SWAP_HI");
    timed.write_acting(csh_regs::mitigation(BandB, 'h04), 32'd1, cycle_at(p, arm_slot), ROW_MIT,
                       $sformatf("SWAP ARM acting in slot %0d of the decision round", arm_slot));
    timed.let_go();
    env.model.paths[BandB].arm_at(bank, p + 2, p, arm_slot);
    env.run_rounds(10);
    env.host.read_ok(csh_regs::mitigation(BandB, 'h00), status);
    env.host.read_ok(csh_regs::mitigation(BandB, 'h24), swaps_after);
    late = (arm_slot > 2);
    $display("round %0d: ARM acting in slot %0d for sample %0d, STATUS %h, SWAPS %0d to %0d", p, arm_slot, p + 2,
             status, swaps_before, swaps_after);
    check(status[1] == 1'b0 && status[2] == late && swaps_after == swaps_before + 1,
          $sformatf("ARM acting in slot %0d of the decision round: STATUS %h (LATE expected %0d), SWAPS %0d to %0d",
                    arm_slot, status, late, swaps_before, swaps_after));
  endtask

  // thresholds for four rounds, from a write acting in first_slot of round q to one
  // acting in second_slot of round q + 3
  task automatic requant_case(int b, int first_slot, int second_slot);
    longint q;
    timed.hold();
    q = now_count() + 4;
    requant_write(b, 3, 6, 9, q, first_slot);
    requant_write(b, 12, 26, 40, q + 3, second_slot);
    timed.let_go();
    $display("round %0d: band %0d REQUANT in slots %0d and %0d", q, b, first_slot, second_slot);
    env.run_rounds(40);
  endtask

  // the model's sums of the window that starts with the sample popped in round first
  function automatic void window_sums(int b, longint first, int length, output longint mag,
                                      output longint pow, output longint full);
    int taken;
    longint r;
    mag = 0;
    pow = 0;
    full = 0;
    taken = 0;
    r = first;
    while (taken < length) begin
      bit valid;
      byte i;
      byte q;
      env.model.bands[b].raw(r + BAND_LATENCY, valid, i, q);
      if (valid) begin
        mag += longint'(magnitude8(i) + magnitude8(q));
        pow += longint'(int'(i) * int'(i) + int'(q) * int'(q));
        if (i == -128 || i == 127 || q == -128 || q == 127) full++;
        taken++;
      end
      r++;
    end
  endfunction

  // a short statistics window from a STAT_WINDOW write acting in a slot of round q; the
  // sample popped in q is added in slot 3, so it is the window's first from slot 3 on
  task automatic stat_case(int b, int slot);
    logic [31:0] seq_before;
    logic [31:0] seq_after;
    logic [31:0] mag;
    logic [31:0] pow;
    logic [31:0] full;
    longint q;
    longint first;
    longint want_mag;
    longint want_pow;
    longint want_full;
    env.host.write_ok(band_reg(b, StatWindowOffset), 32'(StatLong));
    env.host.read_ok(band_reg(b, StatSeqOffset), seq_before);
    timed.hold();
    q = now_count() + 4;
    timed.write_acting(band_reg(b, StatWindowOffset), 32'(StatShort), cycle_at(q, slot), ROW_BAND,
                       $sformatf("band %0d STAT_WINDOW acting in slot %0d", b, slot));
    timed.let_go();
    env.run_rounds(StatShort + 60);
    env.host.read_ok(band_reg(b, StatSeqOffset), seq_after);
    env.host.read_ok(band_reg(b, StatMagOffset), mag);
    env.host.read_ok(band_reg(b, StatPowOffset), pow);
    env.host.read_ok(band_reg(b, StatFullOffset), full);
    env.host.write_ok(band_reg(b, StatWindowOffset), 32'(StatLong));
    first = (slot <= 3) ? q : q + 1;
    window_sums(b, first, StatShort + 1, want_mag, want_pow, want_full);
    $display("band %0d STAT_WINDOW acting in slot %0d of round %0d: window from round %0d, sums %0d %0d %0d, model %0d %0d %0d",
             b, slot, q, first, mag, pow, full, want_mag, want_pow, want_full);
    check(seq_after == seq_before + 1, $sformatf("band %0d STAT_SEQ moved from %0d to %0d over one short window",
                                                 b, seq_before, seq_after));
    check(longint'(mag) == want_mag && longint'(pow) == want_pow && longint'(full) == want_full,
          $sformatf("band %0d STAT_WINDOW acting in slot %0d: the captured window is not the one from round %0d",
                    b, slot, first));
  endtask

  // AGC in host mode: the word and the integrator from the cycle the write acts in
  task automatic agc_case(int b, int slot, int word);
    logic [31:0] value;
    logic [31:0] acc;
    longint q;
    timed.hold();
    q = now_count() + 4;
    timed.write_acting(band_reg(b, AgcOffset), 32'(word), cycle_at(q, slot), ROW_BAND,
                       $sformatf("band %0d AGC acting in slot %0d", b, slot));
    timed.read_sampling(band_reg(b, AgcOffset), cycle_at(q, slot) + 6, ROW_BAND, "AGC read", value);
    timed.read_sampling(band_reg(b, AgcAccOffset), cycle_at(q, slot) + 14, ROW_BAND, "AGC_ACC read", acc);
    timed.let_go();
    check(value[5:0] == 6'(word) && acc[17:0] == 18'(word) << 12,
          $sformatf("band %0d AGC %h and AGC_ACC %h after a write of %h", b, value, acc, word));
  endtask

  initial begin
    int pulses_log;
    int blanked_log;

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * (FileMs + 6);
    timed = new(env.host);

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.set_requant(0, 12, 26, 40);
    env.set_requant(BandB, 12, 26, 40);
    env.mit_detect(BandB, 'hFF, 127, 4, 0, 0);
    env.agc_setup(BandB, 1'b0, 12, 16, 40, 'hFFFF);
    env.model.paths[BandB].keep_counts = 1'b1;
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

    // hybrid mode with the notches off: a full sample is blanked, a pulse passes unchanged
    env.mit_swap(BandB, env.mit_bank(MitHybrid), env.start_index[BandB] + 4000);
    env.start_plan();
    env.wait_round(env.start_index[BandB] + 16000);

    // FLOOR against the update of slot 5, the slot 5 case first, then SHIFT around slot 4
    floor_case(5, 'h3000);
    floor_case(0, 'h3400);
    floor_case(3, 'h3800);
    floor_case(6, 'h2C00);
    floor_case(7, 'h2800);
    floor_case(12, 'h2400);
    shift_case(4);
    shift_case(5);
    read_counts("FLOOR and SHIFT writes");

    // DETECT with SHIFT 15 from an unambiguous slot, then pairs that change FULL or MULT
    timed.hold();
    mit_write(SetDetect, DetectOffset, detect_word('hFF, 127, 15), now_count() + 4, 0, "DETECT with SHIFT 15");
    timed.let_go();
    detect_pair(1'b1, 1, 7);
    detect_pair(1'b0, 1, 7);
    detect_pair(1'b1, 0, 0);
    detect_pair(1'b0, 0, 0);
    detect_pair(1'b1, 13, 6);
    detect_pair(1'b0, 13, 6);
    guard_case(0);
    guard_case(1);
    guard_case(2);
    guard_case(3);

    // SHIFT 15 only lowers the floor, so the floor is let back to the noise
    timed.hold();
    mit_write(SetDetect, DetectOffset, detect_word('hFF, 127, 4), now_count() + 4, 0, "DETECT with SHIFT 4");
    timed.let_go();

    arm_case(2);
    arm_case(3);
    disarm_case(2);
    disarm_case(3);

    // thresholds of band A at the requantizer (slot 1), of band B at the output select
    requant_case(BandA, 1, 2);
    requant_case(BandA, 2, 1);
    requant_case(BandA, 0, 0);
    requant_case(BandB, 12, 13);
    requant_case(BandB, 13, 12);

    stat_case(BandA, 3);
    stat_case(BandA, 4);
    stat_case(BandB, 1);
    stat_case(BandB, 4);
    agc_case(BandA, 5, 'h11);
    agc_case(BandB, 9, 'h2A);
    agc_loop_case(9, 'h24);
    agc_loop_case(10, 'h1C);
    agc_ctrl_case(5);
    agc_ctrl_case(6);
    agc_ctrl_case(9);

    env.wait_round(env.start_index[BandB] + longint'(FileMs) * 40920 + 2000);
    env.drain();
    env.mit_counters(BandB);

    // FLOOR reads against the floor after the round of the write
    foreach (floor_cases[k]) begin
      floor_case_t f;
      int want;
      f = floor_cases[k];
      want = env.model.paths[BandB].floor_at[f.round][3];
      $display("%s in round %0d: FLOOR read %h, model %h (updated %0d)", f.what, f.round, f.read[15:0], want,
               env.model.paths[BandB].floor_updated.exists(f.round));
      check(env.model.paths[BandB].floor_updated.exists(f.round),
            $sformatf("%s: no floor update in round %0d to meet", f.what, f.round));
      check(f.read[15:0] == 16'(want), $sformatf("%s: FLOOR reads %h, model %h", f.what, f.read[15:0], want));
    end

    // PULSES and BLANKED added by each case against the rounds the model counted them in
    foreach (count_cases[k]) begin
      count_case_t c;
      longint from_round;
      longint pulses_before;
      longint blanked_before;
      c = count_cases[k];
      from_round = (k == 0) ? 0 : count_cases[k - 1].round;
      pulses_before = (k == 0) ? 0 : longint'(count_cases[k - 1].pulses);
      blanked_before = (k == 0) ? 0 : longint'(count_cases[k - 1].blanked);
      pulses_log = 0;
      blanked_log = 0;
      foreach (env.model.paths[BandB].pulse_rounds[j]) begin
        longint r;
        r = env.model.paths[BandB].pulse_rounds[j];
        if (r >= from_round && r < c.round) pulses_log++;
      end
      foreach (env.model.paths[BandB].blanked_rounds[j]) begin
        longint r;
        r = env.model.paths[BandB].blanked_rounds[j];
        if (r >= from_round && r < c.round) blanked_log++;
      end
      $display("%s: PULSES up %0d and BLANKED up %0d, model %0d and %0d", c.what, longint'(c.pulses) - pulses_before,
               longint'(c.blanked) - blanked_before, pulses_log, blanked_log);
      check(longint'(c.pulses) - pulses_before == pulses_log && longint'(c.blanked) - blanked_before == blanked_log,
            $sformatf("%s: PULSES up %0d and BLANKED up %0d, model %0d and %0d", c.what,
                      longint'(c.pulses) - pulses_before, longint'(c.blanked) - blanked_before, pulses_log,
                      blanked_log));
    end
    check(env.model.paths[BandB].pulses > 40, "the DETECT and GUARD cases flagged almost nothing in the model");

    // AGC_ACC after each write in a window's last round
    foreach (acc_cases[k]) begin
      acc_case_t a;
      longint want;
      a = acc_cases[k];
      want = env.model.paths[BandA].acc_at[a.round];
      $display("band 0 AGC %h acting in slot %0d of round %0d: AGC_ACC %h, model %h", a.word, a.slot, a.round,
               a.read, want);
      check(longint'(a.read[17:0]) == want && ((want != (longint'(a.word) <<< 12)) == (a.slot < 10)),
            $sformatf("band 0 AGC %h acting in slot %0d of a window's last round: AGC_ACC %h, model %h", a.word,
                      a.slot, a.read, want));
    end
    // AGC_ACC after a window met by an AGC_CTRL write and after the next window
    foreach (restart_cases[k]) begin
      restart_case_t c;
      longint previous;
      longint first;
      longint second;
      c = restart_cases[k];
      previous = env.model.paths[BandA].acc_at[c.round - 1];
      first = env.model.paths[BandA].acc_at[c.round];
      second = env.model.paths[BandA].acc_at[c.round + 16];
      $display("band 0 AGC_CTRL acting in slot %0d of round %0d: AGC_ACC %h and %h, model %h to %h and %h", c.slot,
               c.round, c.first, c.second, previous, first, second);
      check((first == previous) == (c.slot == 5) && second != first,
            $sformatf("band 0 AGC_CTRL acting in slot %0d of round %0d: the model's AGC_ACC goes %h, %h, %h",
                      c.slot, c.round, previous, first, second));
      check(longint'(c.first[17:0]) == first && longint'(c.second[17:0]) == second,
            $sformatf("band 0 AGC_CTRL acting in slot %0d of a window's last round: AGC_ACC %h and %h, model %h and %h",
                      c.slot, c.first, c.second, first, second));
    end
    $display("%0d timed register accesses", timed.accesses);
    env.summary();
    env.report(8, 3 * FileMs);
    finish_test();
    $finish;
  end
endmodule
