// directed and random scenarios, included by tb_corr_lane

localparam longint unsigned Wrap48 = 64'd1 << 48;

// commit whose valid is high from a chosen cycle relative to slot k's wrapping pass:
// lead 0 from the head cycle of that pass, lead 2 from two cycles before it
task automatic commit_at_epoch(int unsigned k, int unsigned lead, commit_cmd_e cmd, chan_cfg_t cfg,
                               output bit [7:0] gen, output bit armed);
  commit_lock.get();
  do @(negedge clk);
  while (!(round_slot == slot_t'((k + SLOTS - lead) % SLOTS) && model.wraps_next(k)));
  gen = model.slots[k].gen;
  armed = model.slots[k].arm;
  commit_valid = 1'b1;
  commit.slot = slot_t'(k);
  commit.cmd = cmd;
  commit.cfg = cfg;
  do @(posedge clk); while (!commit_ready);
  @(negedge clk);
  commit_valid = 1'b0;
  commit_lock.put();
endtask

function automatic chan_cfg_t active_cfg(int unsigned k);
  return model.slots[k].cfg[model.slots[k].bank];
endfunction

task automatic wait_dumps(int unsigned k, int unsigned n);
  int unsigned start;
  start = model.slots[k].period_count;
  do @(negedge clk); while (model.slots[k].period_count < start + n);
endtask

// all 14 slots on different codes, bands, taps and frequencies with loop traffic
task automatic scenario_all_slots();
  start_scenario("all_slots", 1000);
  invalid_permille = 10;
  blanked_permille = 30;
  ready_permille = 600;
  epoch_period = 400;
  epoch_phase = 123;
  loop_on = '1;
  intctl_permille = 300;
  slew_permille = 50;
  for (int s = 0; s < SLOTS; s++) begin
    send_commit(s, CmdCommit, random_cfg(s % Bands, 31 + $urandom % 120, 0.12 + 0.02 * s,
                                         1000 + 10 + s * 7));
  end
  wait_rounds(3200);
  end_scenario();
endtask

// starts on time and late, across the 48-bit wrap of the round index
task automatic part_starts(longint unsigned base);
  chan_cfg_t c;
  send_commit(0, CmdCommit, random_cfg(0, 63, 0.3, (base + 40) % Wrap48));
  send_commit(1, CmdCommit, random_cfg(1, 40, 0.25, (base - 500) % Wrap48));
  send_commit(2, CmdCommit, random_cfg(2, 50, 0.2, (base + Wrap48 - (64'd1 << 46)) % Wrap48));
  send_commit(3, CmdCommit, random_cfg(0, 50, 0.2, (base + 1_000_000) % Wrap48));
  c = random_cfg(1, 50, 0.2, (base + 30) % Wrap48);
  c.disable_ch = 1'b1;
  send_commit(4, CmdCommit, c);
endtask

// re-code a tracking channel: register B's first initial state, then the segment states
task automatic part_recode(longint unsigned base);
  chan_cfg_t c;
  c = random_cfg(2, 63, 0.3, (base + 20) % Wrap48);
  c.code.seg_en = 1'b0;
  c.code.sec_en = 1'b0;
  send_commit(5, CmdCommit, c);
  wait_state(5, ChTracking);
  wait_dumps(5, 3);
  c = active_cfg(5);
  c.load_freq = 1'b0;
  c.code.lfsr[1].init0 = c.code.lfsr[1].init0 ^ LFSR_W'(5);
  send_commit(5, CmdCommit, c);
  wait_dumps(5, 4);
  c = active_cfg(5);
  c.load_freq = 1'b0;
  c.code.seg_en = 1'b1;
  c.code.seg_chip = CHIP_W'(41);
  c.code.lfsr[0].init1 = c.code.lfsr[0].init1 ^ LFSR_W'(9);
  c.code.lfsr[1].init1 = c.code.lfsr[1].init1 ^ LFSR_W'(3);
  send_commit(5, CmdCommit, c);
  wait_dumps(5, 3);
endtask

// spacing-only commit on a tracking channel with the loop running
task automatic part_spacing(longint unsigned base);
  chan_cfg_t   c;
  int unsigned applied;
  loop_on[6] = 1'b1;
  send_commit(6, CmdCommit, random_cfg(0, 45, 0.33, (base + 60) % Wrap48));
  wait_state(6, ChTracking);
  wait_dumps(6, 6);
  applied = model.slots[6].freq_applied;
  check(applied > 0, "spacing: loop updates applied before the commit");
  c = active_cfg(6);
  c.load_freq = 1'b0;
  c.loop_reset = 1'b0;
  c.carr_freq = c.carr_freq + 32'd100000;
  c.code.tap_off[TapE] = TAP_OFF_W'(-40);
  c.code.tap_off[TapL] = TAP_OFF_W'(40);
  send_commit(6, CmdCommit, c);
  wait_dumps(6, 6);
  check(model.slots[6].freq_applied > applied + 2, "spacing: loop updates applied after the commit");
  check(model.slots[6].reseed_gen != model.slots[6].gen, "spacing: the commit did not ask for a reseed");
endtask

// replacing commit timed onto the epoch, and a commit landing with a neighbour's dump
task automatic part_replace(longint unsigned base);
  chan_cfg_t c7;
  chan_cfg_t c8;
  chan_cfg_t a;
  chan_cfg_t b;
  bit [7:0]  gen;
  bit        armed;
  c7 = random_cfg(1, 47, 0.31, (base + 90) % Wrap48);
  c8 = random_cfg(2, 47, 0.31, (base + 90) % Wrap48);
  c8.start_chip = c7.start_chip;
  c8.start_frac = c7.start_frac;
  c8.code_freq = c7.code_freq;
  send_commit(7, CmdCommit, c7);
  send_commit(8, CmdCommit, c8);
  wait_state(7, ChTracking);
  wait_dumps(7, 2);

  // A armed, B raised in the head cycle of the pass that applies A
  a = random_cfg(1, 47, 0.31, 0);
  a.code_freq = c7.code_freq;
  b = random_cfg(1, 47, 0.31, 0);
  b.code_freq = c7.code_freq;
  b.load_freq = 1'b0;
  send_commit(7, CmdCommit, a);
  commit_at_epoch(7, 0, CmdCommit, b, gen, armed);
  check(armed, "replace: A armed when B is raised");
  check(model.slots[7].gen == gen + 1, "replace: A applied once at its epoch");
  check(model.slots[7].arm, "replace: B waits for the next epoch");
  check(model.slots[7].cfg[model.slots[7].bank].code == a.code, "replace: A's code is active");
  wait_dumps(7, 2);
  check(model.slots[7].gen == gen + 2, "replace: B applied at the following epoch");

  // taken two cycles before the pass, same sample as the neighbour's dump
  a = random_cfg(1, 47, 0.31, 0);
  a.code_freq = c7.code_freq;
  commit_at_epoch(7, 2, CmdCommit, a, gen, armed);
  wait_dumps(7, 1);
  check(model.slots[7].gen == gen + 1, "same sample: commit applied at that epoch");
  wait_dumps(7, 2);
endtask

// code slews of both signs across chip 0, half-chip slews and carrier slews
task automatic part_slews(longint unsigned base);
  chan_cfg_t c;
  int        slews[6];
  c = random_cfg(0, 35, 0.27, (base + 70) % Wrap48);
  c.code.boc = 1'b1;
  send_commit(9, CmdCommit, c);
  wait_state(9, ChTracking);
  wait_dumps(9, 2);
  slews[0] = 1 << 23;
  slews[1] = -(1 << 23);
  slews[2] = -(3 << 24);
  slews[3] = 3 << 24;
  slews[4] = -(1 << 23);
  slews[5] = 1 << 23;
  for (int i = 0; i < 6; i++) begin
    update_t u;
    do @(negedge clk); while (model.slots[9].chip != c.code.len_m1);
    u = blank_update(9, round_index + 1);
    u.code_slew_vld = 1'b1;
    u.code_slew = slews[i];
    u.carr_slew_vld = i % 2 == 0;
    u.carr_slew = $urandom;
    send_update(u);
    wait_dumps(9, 2);
  end
endtask

// late and discarded updates
task automatic part_updates(longint unsigned base);
  chan_cfg_t c;
  update_t   u;
  bit [7:0]  old_gen;
  c = random_cfg(1, 40, 0.29, (base + 50) % Wrap48);
  send_commit(10, CmdCommit, c);
  wait_state(10, ChTracking);
  wait_dumps(10, 1);

  u = blank_update(10, round_index - 5);
  u.carr_freq_vld = 1'b1;
  u.carr_freq = c.carr_freq + 32'd777;
  u.cn0_vld = 1'b1;
  u.cn0 = 16'h2a80;
  send_update(u);
  wait_dumps(10, 1);

  old_gen = model.slots[10].gen;
  c = active_cfg(10);
  c.load_freq = 1'b1;
  c.carr_freq = c.carr_freq - 32'd5000;
  send_commit(10, CmdCommit, c);
  wait_dumps(10, 1);
  u = blank_update(10, round_index + 40);
  u.gen = old_gen;
  u.carr_freq_vld = 1'b1;
  u.carr_freq = 32'd123456;
  send_update(u);
  wait_rounds(2);
  u.host = 1'b1;
  u.carr_freq = 32'd654321;
  u.apply_index = round_index + 60;
  u.lock_vld = 1'b1;
  u.lock = 4'b1011;
  send_update(u);
  wait_dumps(10, 2);

  // idle slot
  u = blank_update(13, round_index + 3);
  u.cn0_vld = 1'b1;
  send_update(u);
  wait_rounds(10);
endtask

// integration control up to 20 periods, then a shorter one mid-integration
task automatic part_intctl(longint unsigned base);
  chan_cfg_t c;
  update_t   u;
  c = random_cfg(2, 31, 0.44, (base + 80) % Wrap48);
  send_commit(11, CmdCommit, c);
  wait_state(11, ChTracking);
  wait_dumps(11, 1);
  u = blank_update(11, round_index + 20);
  u.intctl_vld = 1'b1;
  u.int_periods = 5'd20;
  u.sec_vld = 1'b1;
  u.sec_index = 7'd9;
  send_update(u);
  wait_dumps(11, 45);
  u = blank_update(11, round_index + 10);
  u.intctl_vld = 1'b1;
  u.int_periods = 5'd3;
  send_update(u);
  wait_dumps(11, 8);

  // a loop reset, then a truncated dump before the first full one keeps the reseed flag
  u = blank_update(11, round_index + 5);
  u.intctl_vld = 1'b1;
  u.int_periods = 5'd6;
  send_update(u);
  wait_dumps(11, 4);
  c = active_cfg(11);
  c.load_freq = 1'b0;
  c.loop_reset = 1'b1;
  send_commit(11, CmdCommit, c);
  wait_dumps(11, 2);
  check(model.slots[11].reseed, "reseed: flag set by the loop reset");
  c.loop_reset = 1'b0;
  c.code.tap_off[TapVe] = TAP_OFF_W'(-300);
  send_commit(11, CmdCommit, c);
  wait_dumps(11, 2);
  check(model.slots[11].reseed, "reseed: flag kept over a truncated dump");
  wait_dumps(11, 7);
  check(!model.slots[11].reseed, "reseed: flag cleared by a full dump");
endtask

// commit with disable at the epoch
task automatic part_disable_epoch(longint unsigned base);
  chan_cfg_t c;
  c = random_cfg(0, 33, 0.4, (base + 100) % Wrap48);
  send_commit(12, CmdCommit, c);
  wait_state(12, ChTracking);
  wait_dumps(12, 3);
  c = active_cfg(12);
  c.disable_ch = 1'b1;
  c.load_freq = 1'b0;
  send_commit(12, CmdCommit, c);
  wait_state(12, ChIdle);
endtask

task automatic scenario_directed();
  longint unsigned base;
  base = Wrap48 - 1500;
  start_scenario("directed", base);
  invalid_permille = 5;
  blanked_permille = 20;
  ready_permille = 800;
  epoch_period = 700;
  epoch_phase = 11;
  fork
    part_starts(base);
    part_recode(base);
    part_spacing(base);
    part_replace(base);
    part_slews(base);
    part_updates(base);
    part_intctl(base);
    part_disable_epoch(base);
  join
  check(model.count_late_start == 2, "directed: two late starts");
  check(model.count_late_update >= 1, "directed: a late update");
  check(model.count_discarded >= 2, "directed: discarded updates");
  check(model.slots[3].state == ChArmed, "directed: a far start stays armed");
  check(model.slots[4].state == ChIdle && model.slots[4].gen == 1, "directed: disabled start");
  end_scenario();
endtask

// disable now in every state, a stuck pre-roll, and measurement epochs with hold
task automatic scenario_disable();
  chan_cfg_t c;
  bit [7:0]  gen;
  bit        armed;
  start_scenario("disable", 5000);
  epoch_period = 150;
  epoch_phase = 7;
  hold_extra_rounds = 0;
  ready_permille = 900;
  loop_on = 14'h3fc0;
  for (int s = 0; s < 6; s++) begin
    c = random_cfg(s % Bands, 60 + s * 10, 0.2 + 0.03 * s, 5000 + 20 + s);
    if (s == 1) c.start_chip = '0;
    if (s == 1) c.start_frac = '0;
    if (s == 2) c.start_index = index_t'(5000 + 1_000_000);
    if (s == 3) c.code_freq = '0;
    send_commit(s, CmdCommit, c);
  end
  for (int s = 6; s < SLOTS; s++) begin
    send_commit(s, CmdCommit, random_cfg(s % Bands, 40 + s, 0.25, 5000 + 30 + s));
  end
  wait_rounds(60);
  send_commit(1, CmdDisableNow, '0);
  send_commit(2, CmdDisableNow, '0);
  send_commit(3, CmdDisableNow, '0);
  wait_state(0, ChTracking);
  wait_dumps(0, 1);
  wait_rounds(37);
  send_commit(0, CmdDisableNow, '0);

  // a commit dropped by a later disable now
  wait_state(4, ChTracking);
  c = active_cfg(4);
  c.code.lfsr[0].init0 = c.code.lfsr[0].init0 ^ LFSR_W'(1);
  send_commit(4, CmdCommit, c);
  send_commit(4, CmdDisableNow, '0);

  // disable now taken just before the pass that ends a period
  wait_state(5, ChTracking);
  commit_at_epoch(5, 2, CmdDisableNow, '0, gen, armed);

  // hold the buffer across the next epochs, then release
  hold_extra_rounds = 200;
  for (int i = 0; i < 6; i++) begin
    int unsigned k;
    k = 6 + $urandom % 8;
    wait_rounds(100 + $urandom % 200);
    c = active_cfg(k);
    c.load_freq = 1'($urandom);
    c.loop_reset = 1'($urandom);
    c.code.lfsr[1].init0 = LFSR_W'($urandom) | 1;
    c.code.tap_off[TapP] = TAP_OFF_W'(int'($urandom % 17) - 8);
    send_commit(k, CmdCommit, c);
  end
  hold_extra_rounds = 0;
  wait_rounds(400);
  check(model.slots[0].state == ChIdle && model.slots[1].state == ChIdle
        && model.slots[2].state == ChIdle && model.slots[3].state == ChIdle
        && model.slots[4].state == ChIdle && model.slots[5].state == ChIdle,
        "disable: every disabled channel is idle");
  end_scenario();
endtask

// core reset with channels tracking, records pending and dumps queued, then a commit and an
// update in the first cycle after the reset ends
task automatic scenario_reset();
  update_t u;
  start_scenario("reset", 300);
  epoch_period = 90;
  epoch_phase = 5;
  ready_permille = 300;
  loop_on = '1;
  for (int s = 0; s < SLOTS; s++) begin
    send_commit(s, CmdCommit, random_cfg(s % Bands, 37 + s, 0.3, 300 + 16 + s));
  end
  wait_rounds(500);
  loop_on = '0;
  wait_rounds(4);
  wait (epoch_entries.size() == 0 && !meas_hold);
  check(!upd_valid && !commit_valid, "reset: no transfer open at the reset");

  @(negedge clk);
  monitor_on = 1'b0;
  rst_n = 1'b0;
  model = new(Lane, Bands);
  seen_dumps.delete();
  meas_round = 1'b0;
  dut_late_start = 0;
  dut_discarded = 0;
  dut_late_update = 0;
  dut_dumps = 0;
  repeat (3) @(negedge clk);
  rst_n = 1'b1;
  monitor_on = 1'b1;
  commit_valid = 1'b1;
  commit.slot = slot_t'(2);
  commit.cmd = CmdCommit;
  commit.cfg = random_cfg(2, 41, 0.33, 300 + 12);
  u = blank_update(3, 300 + 2);
  u.cn0_vld = 1'b1;
  upd_valid = 1'b1;
  upd = u;
  // the lane opens its commit port on the first edge after the release, so the commit offered
  // in the first cycle is taken in the second
  @(posedge clk);
  check(!commit_ready, "reset: commit port closed in the first cycle after the reset");
  @(negedge clk);
  upd_valid = 1'b0;
  @(posedge clk);
  check(commit_ready, "reset: commit taken in the second cycle after the reset");
  @(negedge clk);
  commit_valid = 1'b0;
  check(model.count_discarded == 0, "reset: idle record waits for its pass");
  wait_rounds(2);
  check(model.count_discarded == 1, "reset: record for an idle channel discarded");
  for (int s = 4; s < SLOTS; s++) begin
    send_commit(s, CmdCommit, random_cfg(s % Bands, 45, 0.27, 300 + 40 + s));
  end
  ready_permille = 700;
  wait_rounds(600);
  end_scenario();
endtask

// 200 plain commits on one channel with its loop running: the reseed generation follows the
// generation at 64 behind, so the loop records of the current generation keep applying
task automatic scenario_generation();
  chan_cfg_t   c;
  update_t     u;
  meas_entry_t entry;
  int unsigned applied;
  int unsigned discarded;
  int unsigned changed;
  int unsigned compared;
  int unsigned first_dump;
  dump_t       last;
  bit          have_last;
  start_scenario("generation", 2000);
  epoch_period = 61;
  epoch_phase = 3;
  ready_permille = 900;
  // periods of about 16 samples, so the loop answers each dump before the next one
  loop_delay = 8;
  loop_on[0] = 1'b1;
  c = random_cfg(0, 7, 0.45, 2000 + 20);
  c.code.seg_en = 1'b0;
  send_commit(0, CmdCommit, c);
  wait_state(0, ChTracking);
  wait_dumps(0, 2);
  check(model.slots[0].freq_applied > 0, "generation: loop updates apply after the start");

  for (int n = 1; n <= 200; n++) begin
    bit [7:0] gen;
    gen = model.slots[0].gen;
    c = active_cfg(0);
    c.load_freq = 1'b0;
    c.loop_reset = 1'b0;
    send_commit(0, CmdCommit, c);
    do @(negedge clk); while (model.slots[0].gen == gen);
    if (n == 130) begin
      applied = model.slots[0].freq_applied;
      first_dump = lane_dumps.size();
    end
  end

  // dumps the lane gave after commit 130 carry the words that the loop updates set
  have_last = 0;
  changed = 0;
  compared = 0;
  for (int i = first_dump; i < lane_dumps.size(); i++) begin
    if (lane_dumps[i].chan == chan_t'(Lane * SLOTS)) begin
      if (have_last) begin
        compared++;
        if (lane_dumps[i].carr_freq != last.carr_freq) changed++;
      end
      last = lane_dumps[i];
      have_last = 1;
    end
  end
  check(8'(model.slots[0].gen - model.slots[0].reseed_gen) == 8'(64),
        "generation: the reseed generation trails by 64 after 200 plain commits");
  check(dut_discarded == 0, $sformatf("generation: %0d records discarded over 200 plain commits",
                                      dut_discarded));
  check(model.slots[0].freq_applied >= applied + 60,
        $sformatf("generation: %0d loop updates applied over commits 131 to 200",
                  model.slots[0].freq_applied - applied));
  check(compared >= 60 && changed + 5 >= compared,
        $sformatf("generation: %0d of %0d dumps after commit 130 took a new carrier word", changed,
                  compared));

  // records just inside and just outside the reach of the reseed generation
  loop_on[0] = 1'b0;
  wait_rounds(20);
  discarded = dut_discarded;
  u = blank_update(0, round_index + 3);
  u.gen = model.slots[0].gen - 8'(64);
  u.cn0_vld = 1'b1;
  u.cn0 = 16'h1234;
  send_update(u);
  wait_rounds(6);
  check(dut_discarded == discarded, "generation: a record 64 behind applies");
  next_dut_entry(0, entry);
  check(entry.cn0 == 16'h1234 && !entry.flags.discarded,
        $sformatf("generation: entry after the record 64 behind: cn0 %h", entry.cn0));
  u = blank_update(0, round_index + 3);
  u.gen = model.slots[0].gen - 8'(65);
  u.cn0_vld = 1'b1;
  u.cn0 = 16'h5678;
  send_update(u);
  wait_rounds(6);
  check(dut_discarded == discarded + 1, "generation: a record 65 behind is discarded");
  next_dut_entry(0, entry);
  check(entry.cn0 == 16'h1234, $sformatf("generation: cn0 %h after the discarded record", entry.cn0));

  // the one-step move of the reseed generation with an old and a current loop slew waiting
  for (int unsigned order = 0; order < 4; order++) step_slew_case(0, order);
  end_scenario();
endtask

// A plain commit 64 generations ahead of the reseed generation moves it by one. A loop carrier
// slew of the old reseed generation and one of the current generation wait across that pass,
// taken in either order before its head read or between its head read and its write-back. Only
// the current one applies, and the old one is discarded.
task automatic step_slew_case(int unsigned k, int unsigned order);
  update_t         recs[$];
  int              after[$];
  meas_entry_t     earlier;
  meas_entry_t     later;
  int unsigned     m;
  int unsigned     discarded;
  bit [7:0]        gen;
  bit              armed;
  bit [31:0]       current_value;
  longint unsigned e;
  longint unsigned head_round;
  chan_cfg_t       c;
  update_t         old_rec;
  update_t         current_rec;
  string           what;
  what = $sformatf("reseed step: %s loop slew first, taken %s the head read of the commit pass",
                   order % 2 == 0 ? "old" : "current", order < 2 ? "before" : "after");
  check(8'(model.slots[k].gen - model.slots[k].reseed_gen) == 8'(64),
        {what, ": reseed generation not 64 behind"});
  c = active_cfg(k);
  c.load_freq = 1'b0;
  c.loop_reset = 1'b0;
  current_value = $urandom;
  do begin
    wait_epoch(m);
    e = rounds_to_epoch(k);
  end while (e < 4 || e > 20);
  discarded = dut_discarded;
  old_rec = carrier_slew(k, 0, $urandom);
  old_rec.gen = model.slots[k].reseed_gen;
  current_rec = carrier_slew(k, 0, current_value);
  current_rec.gen = model.slots[k].gen;
  recs = order % 2 == 0 ? '{old_rec, current_rec} : '{current_rec, old_rec};
  if (order < 2) begin
    after = '{int'(e) + 25, int'(e) + 25};
    send_burst_at(recs, after, round_index + 1, k + 1);
  end
  commit_at_epoch(k, 2, CmdCommit, c, gen, armed);
  check(!armed && gen == current_rec.gen, {what, ": commit not taken as planned"});
  if (order >= 2) begin
    do @(negedge clk); while (round_slot != slot_t'(k));
    head_round = round_index;
    after = '{20, 20};
    send_burst_at(recs, after, head_round, k + 3);
  end
  epoch_pair(m, k, earlier, later);
  check_carrier_slews(what, earlier, later, sext(current_value), 1);
  check(dut_discarded == discarded + 1, {what, ": discarded records"});
  check(later.gen == gen + 8'd1, {what, ": commit applied"});
  check(8'(model.slots[k].gen - model.slots[k].reseed_gen) == 8'(64),
        {what, ": reseed generation moved by one"});
endtask

// two frequency records taken in the head cycle of the pass that applies a waiting one and in
// the cycle after: the pass applies the record it read and the newer of the two replaces the other
task automatic part_freq_after_head(int unsigned k);
  update_t     recs[$];
  int          after[$];
  update_t     u;
  meas_entry_t earlier;
  meas_entry_t later;
  int unsigned m;
  longint unsigned r;
  bit [31:0]   words[3];
  for (int i = 0; i < 3; i++) words[i] = active_cfg(k).carr_freq + 32'(1000 * (i + 1));
  wait_epoch(m);
  r = round_index + 2;
  u = blank_update(k, 0);
  u.carr_freq_vld = 1'b1;
  u.carr_freq = words[0];
  send_at(u, 3, r, k + 3);
  for (int i = 1; i < 3; i++) begin
    u.carr_freq = words[i];
    recs.push_back(u);
    after.push_back(2);
  end
  send_burst_at(recs, after, r + 3, k);
  epoch_pair(m, k, earlier, later);
  check(later.carr_freq == words[2],
        $sformatf("records after the head: carrier word %h, expected %h", later.carr_freq, words[2]));
endtask

// two integration-control records taken in the cycles after the head read of the pass that
// takes a waiting one at its epoch: the newer one applies at the next epoch
task automatic part_intctl_after_head(int unsigned k);
  update_t     recs[$];
  int          after[$];
  update_t     u;
  dump_t       last[$];
  u = blank_update(k, round_index + 1);
  u.intctl_vld = 1'b1;
  u.int_periods = 5'd2;
  send_update(u);
  do @(negedge clk); while (!(round_slot == slot_t'((k + SLOTS - 1) % SLOTS) && model.wraps_next(k)));
  u.int_periods = 5'd3;
  recs.push_back(u);
  u.int_periods = 5'd4;
  recs.push_back(u);
  after = '{1, 1};
  send_burst_at(recs, after, round_index, k);
  wait_dumps(k, 14);
  foreach (lane_dumps[i]) begin
    if (lane_dumps[i].chan == chan_t'(Lane * SLOTS + k) && !lane_dumps[i].flags.truncated) begin
      last.push_back(lane_dumps[i]);
    end
  end
  check(last.size() >= 2 && last[$].period_count - last[$-1].period_count == 4,
        "records after the head: four periods per dump after the newer integration control");
endtask

// an integration-control record whose apply index has passed is not late and applies at the
// next epoch, where a status record of the same age is late
task automatic part_intctl_past(int unsigned k);
  update_t     u;
  meas_entry_t earlier;
  meas_entry_t later;
  int unsigned m;
  int unsigned late;
  dump_t       last[$];
  wait_epoch(m);
  late = dut_late_update;
  u = blank_update(k, round_index - 30);
  u.intctl_vld = 1'b1;
  u.int_periods = 5'd3;
  send_update(u);
  epoch_pair(m, k, earlier, later);
  check(dut_late_update == late, "past integration control: no late_update event");
  check(!later.flags.late_update, "past integration control: late_update flag clear");
  wait_dumps(k, 10);
  foreach (lane_dumps[i]) begin
    if (lane_dumps[i].chan == chan_t'(Lane * SLOTS + k) && !lane_dumps[i].flags.truncated) begin
      last.push_back(lane_dumps[i]);
    end
  end
  check(last.size() >= 2 && last[$].period_count - last[$-1].period_count == 3,
        "past integration control: three periods per dump");

  wait_epoch(m);
  late = dut_late_update;
  u = blank_update(k, round_index - 30);
  u.cn0_vld = 1'b1;
  u.cn0 = 16'h3100;
  send_update(u);
  epoch_pair(m, k, earlier, later);
  check(dut_late_update == late + 1, "past status record: one late_update event");
  check(later.flags.late_update && later.cn0 == 16'h3100, "past status record: late and applied");
endtask

// records taken while a pass of their slot is between its head read and its decision
task automatic scenario_record_timing();
  start_scenario("record_timing", 9000);
  epoch_period = 50;
  epoch_phase = 7;
  for (int s = 4; s < 8; s++) begin
    send_commit(s, CmdCommit, random_cfg(s % Bands, 40 + 3 * s, 0.25, 9000 + 20 + s));
  end
  for (int s = 4; s < 8; s++) wait_state(s, ChTracking);
  part_freq_after_head(5);
  part_intctl_after_head(6);
  part_intctl_past(7);
  end_scenario();
endtask

// An integration-control record whose apply index is a code epoch with the low 16 bits of the
// index at 0. The channel's epochs fall every 256 samples from start + 1, so the record must be
// taken at the epoch of its apply index and lengthen the integrations from there.
task automatic part_intctl_boundary(int unsigned k, longint unsigned target);
  chan_cfg_t       c;
  update_t         u;
  longint unsigned start;
  bit              seen[longint unsigned];
  start = (target + Wrap48 - 1 - 256 * 6) % Wrap48;
  c = random_cfg(k % Bands, 32, 0.125, start);
  c.code_freq = NCO_W'(1) << 29;
  c.start_chip = CHIP_W'(31);
  c.start_frac = -(NCO_W'(1) << 29);
  send_commit(k, CmdCommit, c);
  wait_state(k, ChTracking);
  u = blank_update(k, target);
  u.intctl_vld = 1'b1;
  u.int_periods = 5'd2;
  send_update(u);
  do @(negedge clk); while (round_index != index_t'((target + 256 * 4 + 40) % Wrap48));
  foreach (lane_dumps[i]) begin
    if (lane_dumps[i].chan == chan_t'(Lane * SLOTS + k) && !lane_dumps[i].flags.truncated) begin
      seen[longint'(lane_dumps[i].index)] = 1'b1;
    end
  end
  check(seen.exists(target) && seen.exists((target + 512) % Wrap48)
        && seen.exists((target + 1024) % Wrap48),
        $sformatf("integration control at %h: dumps at the apply index and every 512 after", target));
  check(!seen.exists((target + 256) % Wrap48) && !seen.exists((target + 768) % Wrap48),
        $sformatf("integration control at %h: no dump between", target));
endtask

// apply indices at a 16-bit part boundary and at the wrap of the round index
task automatic scenario_index_boundary();
  longint unsigned targets[$];
  targets = '{64'h0000_1234_0000, 64'h0001_0000_0000, 64'h0000_0000_0000};
  foreach (targets[i]) begin
    start_scenario($sformatf("index_boundary %h", targets[i]),
                   (targets[i] + Wrap48 - 256 * 6 - 300) % Wrap48);
    epoch_period = 500;
    epoch_phase = 17;
    fork
      part_intctl_boundary(2, targets[i]);
      part_intctl_boundary(9, targets[i]);
    join
    end_scenario();
  end
endtask

// carrier phase of an entry in units of 2^-32 cycle, and code phase in units of 2^-32 chip
function automatic longint unsigned carrier_of(meas_entry_t e);
  return {e.carr_cycles, e.carr_frac};
endfunction

function automatic longint unsigned code_of(meas_entry_t e);
  return (longint'(e.chip) << 32) | longint'(e.chip_frac);
endfunction

// Between the entries of two epochs the carrier moves by the frequency word once per round and
// by every slew applied in between, and the slew count rises once per record.
task automatic check_carrier_slews(string what, meas_entry_t earlier, meas_entry_t later,
                                   longint unsigned slews, int unsigned records);
  longint unsigned expected;
  expected = epoch_period * longint'($signed(earlier.carr_freq)) + slews;
  check(later.carr_freq == earlier.carr_freq, {what, ": carrier word held"});
  check(carrier_of(later) - carrier_of(earlier) == expected,
        $sformatf("%s: carrier moved by %0h, expected %0h", what,
                  carrier_of(later) - carrier_of(earlier), expected));
  check(8'(later.slew_count - earlier.slew_count) == 8'(records),
        $sformatf("%s: slew count rose by %0d, expected %0d", what,
                  8'(later.slew_count - earlier.slew_count), records));
endtask

// the same for the code phase, modulo the code length, once the remainder has drained
task automatic check_code_slews(string what, int unsigned len, meas_entry_t earlier,
                                meas_entry_t later, longint slews, int unsigned records);
  longint modulus;
  longint moved;
  longint expected;
  modulus = longint'(len) << 32;
  moved = ((longint'(code_of(later)) - longint'(code_of(earlier))) % modulus + modulus) % modulus;
  expected = longint'(epoch_period) * longint'(earlier.code_freq) + slews * 256;
  expected = (expected % modulus + modulus) % modulus;
  check(later.code_freq == earlier.code_freq, {what, ": code word held"});
  check(moved == expected, $sformatf("%s: code phase moved by %0h, expected %0h", what, moved,
                                     expected));
  check(8'(later.slew_count - earlier.slew_count) == 8'(records),
        $sformatf("%s: slew count rose by %0d, expected %0d", what,
                  8'(later.slew_count - earlier.slew_count), records));
endtask

// a slew as a signed number; slews that meet are added modulo 2^32 before this
function automatic longint sext(bit [31:0] value);
  return longint'(int'(value));
endfunction

function automatic update_t carrier_slew(int unsigned k, bit host, bit [31:0] value);
  update_t u;
  u = blank_update(k, 0);
  u.host = host;
  u.carr_slew_vld = 1'b1;
  u.carr_slew = value;
  return u;
endfunction

function automatic update_t code_slew(int unsigned k, bit host, bit [31:0] value);
  update_t u;
  u = blank_update(k, 0);
  u.host = host;
  u.code_slew_vld = 1'b1;
  u.code_slew = value;
  return u;
endfunction

// host carrier slews that meet a waiting one: two rounds apart as the channel manager sends
// them, then two and three in consecutive cycles
task automatic part_carrier_merge(int unsigned k);
  update_t     recs[$];
  int          after[$];
  meas_entry_t earlier;
  meas_entry_t later;
  int unsigned m;
  bit [31:0]   a;
  bit [31:0]   b;
  bit [31:0]   c;
  longint unsigned r;

  a = $urandom;
  b = $urandom;
  c = $urandom;
  wait_epoch(m);
  r = round_index + 2;
  send_at(carrier_slew(k, 1, a), 2, r, k - 2);
  send_at(carrier_slew(k, 1, b), 2, r + 2, k - 2);
  epoch_pair(m, k, earlier, later);
  check_carrier_slews("two host slews two rounds apart", earlier, later, sext(a + b), 2);

  a = $urandom;
  b = $urandom;
  wait_epoch(m);
  recs = '{carrier_slew(k, 1, a), carrier_slew(k, 1, b)};
  after = '{2, 2};
  send_burst_at(recs, after, round_index + 2, k - 2);
  epoch_pair(m, k, earlier, later);
  check_carrier_slews("two carrier slews back to back", earlier, later, sext(a + b), 2);

  a = $urandom;
  b = $urandom;
  c = $urandom;
  wait_epoch(m);
  recs = '{carrier_slew(k, 1, a), carrier_slew(k, 0, b), carrier_slew(k, 1, c)};
  after = '{2, 40, 2};
  send_burst_at(recs, after, round_index + 2, k - 3);
  epoch_pair(m, k, earlier, later);
  check_carrier_slews("three carrier slews back to back", earlier, later, sext(a + b + c), 3);
endtask

// a host code slew meeting a bump-jump slew of half a chip, in both orders
task automatic part_code_merge(int unsigned k);
  meas_entry_t earlier;
  meas_entry_t later;
  int unsigned m;
  int unsigned len;
  longint unsigned r;
  len = int'(active_cfg(k).code.len_m1) + 1;

  wait_epoch(m);
  r = round_index + 2;
  send_at(code_slew(k, 0, 32'(1 << 23)), 4, r, k - 2);
  send_at(code_slew(k, 1, 32'(3 << 24)), 2, r + 1, k - 2);
  epoch_pair(m, k, earlier, later);
  check_code_slews("host slew meeting a waiting bump-jump", len, earlier, later,
                   (1 << 23) + (3 << 24), 2);

  wait_epoch(m);
  r = round_index + 2;
  send_at(code_slew(k, 1, -32'(5 << 22)), 2, r, k - 2);
  send_at(code_slew(k, 0, -32'(1 << 23)), 200, r + 1, k - 3);
  epoch_pair(m, k, earlier, later);
  check_code_slews("bump-jump meeting a waiting host slew", len, earlier, later,
                   -(5 << 22) - (1 << 23), 2);
endtask

// slews taken in the cycles around the head read of the pass that applies a waiting one: one
// before it joins the sum, the ones after it wait for the next pass on their own
task automatic slew_window_case(int unsigned k, int first_offset, int unsigned count,
                                int x_after, bit x_old);
  update_t     recs[$];
  int          after[$];
  meas_entry_t earlier;
  meas_entry_t later;
  int unsigned m;
  int unsigned discarded;
  longint unsigned r;
  longint      total;
  bit [31:0]   later_sum;
  update_t     x;
  string       what;
  what = $sformatf("window: %0d slews from head %0d, waiting slew due %0d rounds on%s", count,
                   first_offset, x_after, x_old ? ", old generation" : "");
  x = carrier_slew(k, !x_old, $urandom);
  if (x_old) x.gen = x.gen - 8'(1);
  later_sum = 0;
  for (int i = 0; i < count; i++) begin
    recs.push_back(carrier_slew(k, 1, $urandom));
    after.push_back(2);
    later_sum += recs[i].carr_slew;
  end
  // the later slews join the waiting one unless the pass that reads it takes it first
  if (x_old) begin
    total = sext(later_sum);
  end else if (first_offset < 0 || x_after > 3) begin
    total = sext(x.carr_slew + later_sum);
  end else begin
    total = sext(x.carr_slew) + sext(later_sum);
  end
  wait_epoch(m);
  discarded = dut_discarded;
  r = round_index + 2;
  // an old record is discarded by the first pass that reads it, so it is written just before
  if (x_old) begin
    send_at(x, 0, r + 3, k - 1);
  end else begin
    send_at(x, x_after, r, k + 3);
  end
  send_burst_at(recs, after, r + 3, k + first_offset);
  epoch_pair(m, k, earlier, later);
  check_carrier_slews(what, earlier, later, total, count + (x_old ? 0 : 1));
  check(dut_discarded == discarded + 32'(x_old), {what, ": discarded records"});
endtask

task automatic part_slew_window(int unsigned k);
  for (int d = -1; d <= 3; d++) slew_window_case(k, d, 1, 3, 0);
  slew_window_case(k, 0, 3, 3, 0);
  slew_window_case(k, 0, 1, 8, 0);
  slew_window_case(k, 1, 2, 3, 1);
endtask

// a code slew taken in the cycle after the head read of the pass that applies a waiting one
task automatic part_code_window(int unsigned k);
  meas_entry_t earlier;
  meas_entry_t later;
  int unsigned m;
  int unsigned len;
  longint unsigned r;
  len = int'(active_cfg(k).code.len_m1) + 1;
  wait_epoch(m);
  r = round_index + 2;
  send_at(code_slew(k, 1, 32'(1 << 23)), 3, r, k + 3);
  send_at(code_slew(k, 1, 32'(1 << 24)), 2, r + 3, k + 1);
  epoch_pair(m, k, earlier, later);
  check_code_slews("window: code slew after the head read", len, earlier, later,
                   (1 << 23) + (1 << 24), 2);
endtask

// rounds from the model's last pass of slot k to its next code epoch, with no slew running
function automatic longint unsigned rounds_to_epoch(int unsigned k);
  longint unsigned left;
  left = ((longint'(active_cfg(k).code.len_m1) - longint'(model.slots[k].chip)) << 32)
       + (longint'(1) << 32) - longint'(model.slots[k].frac);
  return (left + longint'(model.slots[k].code_freq) - 1) / longint'(model.slots[k].code_freq);
endfunction

// A commit that re-seeds the loops applies while a carrier slew sum waits. The pass after it
// drops the loop part, and the host part applies at the sum's index. A loop slew of the old
// generation taken between the head read of the commit's pass and its write-back joins no sum,
// so a host slew taken behind it applies at its own index, one or two rounds on, and so does a
// loop slew of the new generation taken after the write-back and before the next head read. An
// old loop slew taken in the write-back cycle itself is dropped as well. A host slew taken in the
// write-back cycle behind such a loop slew starts the sum that is left, at its own index, which
// falls after the next epoch, so a sum left at any other index shows in the first epoch pair.
task automatic reseed_slew_case(int unsigned k, int unsigned order);
  update_t         recs[$];
  int              after[$];
  meas_entry_t     earlier;
  meas_entry_t     later;
  int unsigned     m;
  int unsigned     discarded;
  bit [7:0]        gen;
  bit              armed;
  bit [31:0]       host_value;
  longint unsigned e;
  chan_cfg_t       c;
  update_t         loop_rec;
  update_t         host_rec;
  string           what;
  what = order == 0 ? "re-seed: host slew joining a waiting loop slew"
       : order == 1 ? "re-seed: loop slew joining a waiting host slew"
       : order == 4 ? "re-seed: old loop slew in the commit pass, new one after its write-back"
       : order == 5 ? "re-seed: old loop slew in the write-back cycle of the commit pass"
       : order == 6 ? "re-seed: old loop slew in the commit pass, host slew in its write-back cycle"
       : $sformatf("re-seed: old loop slew in the commit pass, host slew due %0d on", 4 - order);
  c = active_cfg(k);
  c.load_freq = 1'b0;
  c.loop_reset = 1'b1;
  host_value = $urandom;
  do begin
    wait_epoch(m);
    e = rounds_to_epoch(k);
  end while (e < 8 || e > 20);
  discarded = dut_discarded;
  loop_rec = carrier_slew(k, 0, $urandom);
  host_rec = carrier_slew(k, 1, host_value);
  if (order < 2) begin
    if (order == 0) recs = '{loop_rec, host_rec};
    else recs = '{host_rec, loop_rec};
    after = '{int'(e) + 25, 2};
    send_burst_at(recs, after, round_index + 1, k + 1);
  end
  commit_at_epoch(k, 2, CmdCommit, c, gen, armed);
  check(!armed && gen == loop_rec.gen, {what, ": commit not taken as planned"});
  if (order == 4) begin
    longint unsigned round;
    update_t         new_rec;
    round = round_index;
    new_rec = carrier_slew(k, 0, host_value);
    new_rec.gen = gen + 8'd1;
    send_at(loop_rec, 200, round, k + 3);
    send_at(new_rec, 2, round + (k + 12) / SLOTS, (k + 12) % SLOTS);
  end else if (order == 5) begin
    send_at(loop_rec, 2, round_index + (k + csh_corr_lane_pkg::LANE_WB) / SLOTS,
            (k + csh_corr_lane_pkg::LANE_WB) % SLOTS);
  end else if (order == 6) begin
    longint unsigned round;
    round = round_index;
    send_at(loop_rec, 200, round, k + 3);
    send_at(host_rec, int'(epoch_period) + 10, round + (k + csh_corr_lane_pkg::LANE_WB) / SLOTS,
            (k + csh_corr_lane_pkg::LANE_WB) % SLOTS);
  end else if (order >= 2) begin
    recs = '{loop_rec, host_rec};
    after = '{200, 4 - int'(order)};
    send_burst_at(recs, after, round_index, k + 3);
  end
  epoch_pair(m, k, earlier, later);
  if (order == 5 || order == 6) check_carrier_slews(what, earlier, later, 0, 0);
  else check_carrier_slews(what, earlier, later, sext(host_value), 1);
  if (order == 6) begin
    epoch_pair(m + 1, k, earlier, later);
    check_carrier_slews({what, ", epoch after"}, earlier, later, sext(host_value), 1);
  end
  check(dut_discarded == discarded + 1, {what, ": discarded records"});
  check(later.gen == gen + 8'd1, {what, ": commit applied"});
endtask

task automatic part_reseed_slews(int unsigned k);
  for (int unsigned order = 0; order < 7; order++) reseed_slew_case(k, order);
endtask

// random slews of both kinds, host and loop, some of an old generation, on four channels
task automatic part_slew_storm(int unsigned first, int unsigned rounds);
  longint unsigned stop;
  stop = round_index + rounds;
  while (round_index < stop) begin
    update_t u;
    int unsigned k;
    k = first + $urandom % 4;
    u = blank_update(k, round_index + index_t'(int'($urandom % 12) - 3));
    u.host = ($urandom % 3) == 0;
    if (($urandom % 4) == 0) u.gen = u.gen - 8'(1);
    u.code_slew_vld = ($urandom % 2) == 0;
    u.code_slew = 32'(int'($urandom % (1 << 24)) - (1 << 23));
    u.carr_slew_vld = !u.code_slew_vld || ($urandom % 2) == 0;
    u.carr_slew = $urandom;
    send_update(u);
    repeat ($urandom % 12) @(negedge clk);
  end
endtask

task automatic scenario_slews();
  start_scenario("slews", 7000);
  epoch_period = 50;
  epoch_phase = 7;
  ready_permille = 900;
  invalid_permille = 5;
  blanked_permille = 10;
  for (int s = 0; s < SLOTS; s++) begin
    send_commit(s, CmdCommit, random_cfg(s % Bands, 40 + 3 * s, 0.21 + 0.01 * s, 7000 + 20 + s));
  end
  for (int s = 0; s < SLOTS; s++) wait_state(s, ChTracking);
  part_carrier_merge(3);
  part_code_merge(4);
  part_slew_window(5);
  part_code_window(6);
  part_reseed_slews(7);
  loop_on[13:10] = '1;
  slew_permille = 300;
  fork
    part_slew_storm(8, 2500);
    part_slew_storm(10, 2500);
  join
  end_scenario();
endtask

// The lane compares indices in three 16-bit parts. Check those compares against the model's
// 48-bit difference at every part boundary and on random pairs.
task automatic check_index_compares();
  longint unsigned steps[$];
  int unsigned     errors;
  int unsigned     count;
  steps = '{0, 1, 2, 3, 64'hffff, 64'h10000, 64'h10001, 64'hffff_ffff, 64'h1_0000_0000,
            64'h1_0000_0001, 64'h7fff_ffff_ffff, 64'h8000_0000_0000, 64'h8000_0000_0001};
  errors = 0;
  count = 0;
  for (int i = 0; i < 20000 + steps.size() * 64; i++) begin
    longint unsigned a;
    longint unsigned b;
    longint          d;
    a = {$urandom, $urandom} & MASK48;
    if (i < steps.size() * 64) begin
      longint unsigned step;
      step = steps[(i / 4) % steps.size()];
      // three pairs in four put a just below a part boundary or the wrap
      case ((i / 2) % 4)
        0: a = (a & ~64'hffff) | 64'hfffe;
        1: a = (a & ~64'hffff) | 64'hffff;
        2: a = (i / 8) % 2 == 0 ? (a & ~64'hffff_ffff) | 64'hffff_ffff : MASK48;
        default: ;
      endcase
      b = i % 2 == 0 ? (a + step) & MASK48 : (a - step) & MASK48;
    end else begin
      b = {$urandom, $urandom} & MASK48;
    end
    d = diff48(a, b);
    count++;
    // the integration-control due test, r + 1 - apply_index >= 0
    if (csh_corr_lane_pkg::index_before(index_t'(a), index_t'(b)) != (d < 0)
        || csh_corr_lane_pkg::index_next(index_t'(a)) != index_t'((a + 1) & MASK48)
        || csh_corr_lane_pkg::index_before(csh_corr_lane_pkg::index_next(index_t'(a)),
                                           index_t'(b)) != (diff48(a + 1, b) < 0)) begin
      errors++;
      if (errors <= 5) $display("index compare of %h and %h, difference %0d", a, b, d);
    end
  end
  scenario = "index_compare";
  check(errors == 0, $sformatf("%0d of %0d index compares differ from the 48-bit difference",
                               errors, count));
endtask

// code RAM pages and memory codes
function automatic code_seq_t random_chips(int unsigned len);
  code_seq_t chips;
  chips = new[len];
  foreach (chips[i]) chips[i] = 1'($urandom);
  return chips;
endfunction

function automatic chan_cfg_t memory_cfg(int unsigned band, int unsigned len, real chips_per_sample,
                                         longint unsigned start_index, int unsigned start_chip);
  chan_cfg_t c;
  // the register fields stay random, because a memory code must not use them
  c = random_cfg(band, len, chips_per_sample, start_index);
  c.code.src = CodeMemory;
  c.start_chip = CHIP_W'(start_chip);
  return c;
endfunction

// A write and a commit to one idle slot in one round. The write is put on the bus in the cycle
// of round slot k + 6 or k + 7, and the commit, which takes slot k only in the cycles of round
// slots k + 12 and k + 13, in the cycle of k + 12. The slot's RAM cycle is round slot k + 7.
task automatic write_as_commit_arrives(int unsigned k, int unsigned present_after_head,
                                       chan_cfg_t cfg);
  bit        err;
  bit [31:0] rdata;
  fork
    ram_access(1'b1, k, 0, $urandom, 4'hF, err, rdata, (k + present_after_head) % SLOTS);
    begin
      commit_lock.get();
      do @(negedge clk); while (round_slot != slot_t'((k + present_after_head) % SLOTS));
      do @(negedge clk); while (round_slot != slot_t'((k + 12) % SLOTS));
      commit_valid = 1'b1;
      commit.slot = slot_t'(k);
      commit.cmd = CmdCommit;
      commit.cfg = cfg;
      do @(posedge clk); while (!commit_ready);
      @(negedge clk);
      commit_valid = 1'b0;
      commit_lock.put();
    end
  join
endtask

task automatic scenario_code_ram();
  chan_cfg_t   c;
  chan_cfg_t   lfsr_cfg;
  code_seq_t   chips;
  bit          err;
  bit [31:0]   rdata;
  bit [7:0]    gen;
  bit          armed;
  int unsigned taken;
  int unsigned refused;
  start_scenario("code_ram", 5000);
  invalid_permille = 10;
  blanked_permille = 30;
  ready_permille = 700;
  epoch_period = 1500;
  epoch_phase = 77;
  loop_on = '1;
  intctl_permille = 200;
  slew_permille = 20;

  // slot 3's page first, for its re-code later, then 13 slots on LFSR codes
  ram_load(3, random_chips(100));
  for (int s = 1; s < SLOTS; s++) begin
    send_commit(s, CmdCommit, random_cfg(s % Bands, 31 + $urandom % 90, 0.3 + 0.01 * s,
                                         5000 + 300 + s * 3));
  end
  wait_state(13, ChTracking);

  // slot 0's page is written while the other 13 run, read back, and run as a 5,115-chip code
  ram_load(0, random_chips(5115));
  for (int w = 0; w < 4; w++) ram_access(1'b0, 0, 40 * w, '0, 4'h0, err, rdata);
  send_commit(0, CmdCommit, memory_cfg(0, 5115, 0.49, round_index + 10, 5040));
  wait_state(0, ChTracking);

  // accesses to a running slot are refused and change nothing; every dump stays on the model
  refused = ram_refused;
  ram_access(1'b1, 0, 2, $urandom, 4'hF, err, rdata);
  ram_access(1'b1, 0, 159, $urandom, 4'hF, err, rdata);
  ram_access(1'b0, 0, 2, '0, 4'h0, err, rdata);
  ram_access(1'b1, 7, 0, $urandom, 4'hF, err, rdata);
  check(ram_refused == refused + 4, "accesses to running slots were not all refused");

  // channels of the lanes on either side belong to other lanes
  ram_foreign(Lane * SLOTS - 1);
  ram_foreign((Lane + 1) * SLOTS);

  // LFSR code to a memory code and back, by commits just before epochs
  lfsr_cfg = active_cfg(3);
  c = memory_cfg(2, 100, 0.3, 0, 0);
  c.load_freq = 1'b0;
  commit_at_epoch(3, 2, CmdCommit, c, gen, armed);
  wait_dumps(3, 6);
  lfsr_cfg.load_freq = 1'b0;
  commit_at_epoch(3, 0, CmdCommit, lfsr_cfg, gen, armed);
  wait_dumps(3, 3);

  // 4,092 chips with BOC(1,1) and a secondary code, on a slot stopped for its page
  send_commit(1, CmdDisableNow, '0);
  wait_state(1, ChIdle);
  wait_rounds(1);
  ram_load(1, random_chips(4092));
  c = memory_cfg(1, 4092, 0.45, round_index + 10, 4050);
  c.code.boc = 1'b1;
  c.code.sec_en = 1'b1;
  send_commit(1, CmdCommit, c);

  // 8,192 chips, the whole page
  send_commit(2, CmdDisableNow, '0);
  wait_state(2, ChIdle);
  wait_rounds(1);
  ram_load(2, random_chips(8192));
  send_commit(2, CmdCommit, memory_cfg(2, 8192, 0.49, round_index + 10, 8150));

  // writes around the cycle in which a channel leaves idle
  for (int k = 4; k <= 5; k++) begin
    send_commit(k, CmdDisableNow, '0);
    wait_state(k, ChIdle);
    wait_rounds(1);
    ram_load(k, random_chips(40));
  end
  // the RAM has no byte mask, so a write without every strobe is refused even when idle
  refused = ram_refused;
  ram_access(1'b1, 4, 1, $urandom, 4'b0111, err, rdata);
  check(ram_refused == refused + 1, "write with three byte strobes was not refused");
  taken = ram_taken;
  refused = ram_refused;
  write_as_commit_arrives(4, 6, memory_cfg(0, 40, 0.4, round_index + 20, 0));
  check(ram_taken == taken + 1, "write decided before the commit was not taken");
  write_as_commit_arrives(5, 7, memory_cfg(1, 40, 0.4, round_index + 20, 0));
  check(ram_refused == refused + 1, "write decided after the commit was not refused");

  // slot 2 runs one whole period, wrapping at both ends
  wait_state(2, ChTracking);
  wait_dumps(2, 1);
  end_scenario();
  $display("scenario code_ram: %0d code RAM accesses taken, %0d refused", ram_taken, ram_refused);
endtask

// a code with a 20-bit secondary code whose bits take both values
function automatic chan_cfg_t sec_cfg(int unsigned band, int unsigned len, real chips_per_sample,
                                      longint unsigned start_index);
  chan_cfg_t c;
  c = random_cfg(band, len, chips_per_sample, start_index);
  c.code.sec_en = 1'b1;
  c.code.sec_len_m1 = SEC_IDX_W'(19);
  c.code.sec_code[1:0] = 2'b10;
  return c;
endfunction

// sample index of slot k's next code epoch, for a slot without a code slew
function automatic longint unsigned next_epoch(int unsigned k);
  slot_model       s;
  longint unsigned need;
  s = model.slots[k];
  need = ((longint'(s.cfg[s.bank].code.len_m1) + 1 - longint'(s.chip)) << 32) - longint'(s.frac);
  return s.next_index + (need + longint'(s.code_freq) - 1) / longint'(s.code_freq);
endfunction

// wait until slot k's next epoch is at least the given number of rounds away
task automatic wait_epoch_room(int unsigned k, int unsigned rounds);
  do @(negedge clk); while (next_epoch(k) < longint'(round_index) + rounds);
endtask

// the index the slot counts to at its next epoch, and an index whose secondary bit differs
function automatic int unsigned counted_next(int unsigned k);
  return (model.slots[k].period_j + 1) % (int'(active_cfg(k).code.sec_len_m1) + 1);
endfunction

function automatic int unsigned other_index(int unsigned k, int unsigned counted);
  chan_cfg_t c;
  c = active_cfg(k);
  for (int unsigned j = 1; j <= c.code.sec_len_m1; j++) begin
    int unsigned idx;
    idx = (counted + 3 * j) % (int'(c.code.sec_len_m1) + 1);
    if (c.code.sec_code[idx] != c.code.sec_code[counted]) return idx;
  end
  return counted;
endfunction

// wait until slot k has passed the epoch at sample index e
task automatic wait_past(int unsigned k, longint unsigned e);
  do @(negedge clk); while (model.slots[k].next_index <= e);
endtask

function automatic update_t align_update(int unsigned k, longint unsigned apply_index,
                                         int unsigned sec_index);
  update_t u;
  u = blank_update(k, apply_index);
  u.sec_vld = 1'b1;
  u.sec_index = SEC_IDX_W'(sec_index);
  return u;
endfunction

// alignments applied inside a period, exactly at an epoch and one sample after one, then one
// sent alone in a four-period integration
task automatic part_align_epoch(int unsigned k);
  chan_cfg_t       c;
  update_t         u;
  longint unsigned e;
  int unsigned     target;
  int unsigned     aligned;
  int unsigned     truncated;
  c = sec_cfg(0, 45, 0.31, 20000 + 30);
  send_commit(k, CmdCommit, c);
  wait_state(k, ChTracking);
  wait_dumps(k, 2);

  wait_epoch_room(k, 12);
  e = next_epoch(k);
  target = other_index(k, counted_next(k));
  aligned = model.slots[k].aligned;
  u = align_update(k, e - 6, target);
  u.intctl_vld = 1'b1;
  u.int_periods = 5'd1;
  send_update(u);
  wait_past(k, e);
  check(model.slots[k].aligned == aligned + 1 && model.slots[k].period_j == target,
        $sformatf("alignment inside a period: index %0d, expected %0d", model.slots[k].period_j,
                  target));

  wait_epoch_room(k, 12);
  e = next_epoch(k);
  target = other_index(k, counted_next(k));
  u = align_update(k, e, target);
  send_update(u);
  wait_past(k, e);
  check(model.slots[k].aligned == aligned + 2 && model.slots[k].period_j == target,
        "alignment with its apply index at the epoch");

  wait_epoch_room(k, 12);
  e = next_epoch(k);
  target = other_index(k, (model.slots[k].period_j + 2) % 20);
  u = align_update(k, e + 1, target);
  send_update(u);
  wait_past(k, e);
  check(model.slots[k].aligned == aligned + 2, "alignment one sample after an epoch waits");
  wait_past(k, e + 1);
  wait_past(k, next_epoch(k));
  check(model.slots[k].aligned == aligned + 3 && model.slots[k].period_j == target,
        "alignment one sample after an epoch applies at the next one");

  // sec_vld alone changes the index and leaves a four-period integration whole
  u = blank_update(k, round_index + 2);
  u.intctl_vld = 1'b1;
  u.int_periods = 5'd4;
  send_update(u);
  wait_dumps(k, 6);
  truncated = 0;
  foreach (lane_dumps[i]) truncated += lane_dumps[i].chan == chan_t'(Lane * SLOTS + k)
      && lane_dumps[i].flags.truncated;
  wait_epoch_room(k, 12);
  e = next_epoch(k);
  target = other_index(k, counted_next(k));
  send_update(align_update(k, e - 4, target));
  wait_past(k, e);
  check(model.slots[k].aligned == aligned + 4 && model.slots[k].period_j == target,
        "alignment without integration control");
  wait_dumps(k, 9);
  foreach (lane_dumps[i]) truncated -= lane_dumps[i].chan == chan_t'(Lane * SLOTS + k)
      && lane_dumps[i].flags.truncated;
  check(truncated == 0 && model.slots[k].int_periods == 4,
        "alignment without integration control: integrations stay whole");
endtask

// a plain commit applies between the post and the epoch, so the record is of an older
// generation there: its length applies and its index does not
task automatic part_align_old_gen(int unsigned k);
  chan_cfg_t       c;
  update_t         u;
  longint unsigned e;
  int unsigned     aligned;
  bit [7:0]        gen;
  c = sec_cfg(1, 52, 0.37, 20000 + 40);
  send_commit(k, CmdCommit, c);
  wait_state(k, ChTracking);
  wait_dumps(k, 2);
  wait_epoch_room(k, 20);
  e = next_epoch(k);
  gen = model.slots[k].gen;
  aligned = model.slots[k].aligned;
  u = align_update(k, e + 1, 7);
  u.intctl_vld = 1'b1;
  u.int_periods = 5'd2;
  send_update(u);
  c = active_cfg(k);
  c.load_freq = 1'b0;
  c.loop_reset = 1'b0;
  c.code.tap_off[TapVl] = TAP_OFF_W'(250);
  send_commit(k, CmdCommit, c);
  wait_past(k, e);
  check(model.slots[k].gen == gen + 1 && model.slots[k].period_j == 0,
        "old generation: the commit applies first");
  wait_past(k, e + 1);
  wait_past(k, next_epoch(k));
  check(model.slots[k].aligned == aligned && model.slots[k].period_j == 1
        && model.slots[k].int_periods == 2 && !model.slots[k].pend[G_INTCTL].valid,
        $sformatf("old generation: index %0d, length %0d", model.slots[k].period_j,
                  model.slots[k].int_periods));
  wait_dumps(k, 4);
endtask

// a commit applied at the epoch of an alignment restarts the index at 0, with the commit taken
// two cycles before the head of the epoch pass
task automatic part_align_commit(int unsigned k);
  chan_cfg_t   c;
  int unsigned aligned;
  bit [7:0]    gen;
  bit          armed;
  c = sec_cfg(2, 48, 0.28, 20000 + 50);
  c.code.boc = 1'b1;
  send_commit(k, CmdCommit, c);
  wait_state(k, ChTracking);
  wait_dumps(k, 3);
  wait_epoch_room(k, 30);
  aligned = model.slots[k].aligned;
  send_update(align_update(k, round_index + 2, other_index(k, 0)));
  c = active_cfg(k);
  c.load_freq = 1'b0;
  c.code.tap_off[TapE] = TAP_OFF_W'(-100);
  commit_at_epoch(k, 2, CmdCommit, c, gen, armed);
  wait_dumps(k, 1);
  check(model.slots[k].gen == gen + 1 && model.slots[k].period_j == 0
        && model.slots[k].aligned == aligned,
        $sformatf("commit at the alignment epoch: index %0d", model.slots[k].period_j));
  wait_dumps(k, 3);
endtask

// an index past the secondary length stands for 0, and the last index wraps to 0 next
task automatic part_align_range(int unsigned k);
  chan_cfg_t       c;
  longint unsigned e;
  int unsigned     aligned;
  c = sec_cfg(0, 41, 0.34, 20000 + 60);
  c.code.sec_code[19] = !c.code.sec_code[0];
  send_commit(k, CmdCommit, c);
  wait_state(k, ChTracking);
  wait_dumps(k, 2);
  aligned = model.slots[k].aligned;
  do begin
    wait_epoch_room(k, 12);
  end while (c.code.sec_code[counted_next(k)] == c.code.sec_code[0]);
  e = next_epoch(k);
  send_update(align_update(k, e - 3, 20 + 5));
  wait_past(k, e);
  check(model.slots[k].aligned == aligned + 1 && model.slots[k].period_j == 0,
        "alignment past the secondary length");
  wait_epoch_room(k, 12);
  e = next_epoch(k);
  send_update(align_update(k, e - 3, 19));
  wait_past(k, e);
  wait_dumps(k, 3);
  check(model.slots[k].aligned == aligned + 2 && model.slots[k].period_j % 20 == 2,
        "alignment to the last index wraps");
endtask

// a host record waiting in pre-roll is taken at the epoch that ends it, where tracking starts
// with index 0 and the record's length
task automatic part_align_preroll(int unsigned k);
  chan_cfg_t   c;
  update_t     u;
  int unsigned aligned;
  c = sec_cfg(1, 60, 0.2, 20000 + 70);
  c.start_chip = CHIP_W'(1);
  send_commit(k, CmdCommit, c);
  wait_state(k, ChPreroll);
  wait_rounds(2);
  aligned = model.slots[k].aligned;
  u = align_update(k, round_index, 9);
  u.host = 1'b1;
  u.intctl_vld = 1'b1;
  u.int_periods = 5'd3;
  send_update(u);
  wait_state(k, ChTracking);
  wait_rounds(2);
  check(model.slots[k].period_j == 0 && model.slots[k].aligned == aligned
        && model.slots[k].int_periods == 3 && !model.slots[k].pend[G_INTCTL].valid,
        "alignment waiting in pre-roll");
  wait_dumps(k, 7);
endtask

// a waiting alignment applies at the epoch pass that reads it, and two taken in the head cycle
// of that pass and the cycle after wait for the next epoch, where the newer one applies
task automatic part_align_after_head(int unsigned k);
  chan_cfg_t   c;
  update_t     recs[$];
  int          after[$];
  int unsigned first;
  int unsigned second;
  c = sec_cfg(2, 44, 0.36, 20000 + 80);
  send_commit(k, CmdCommit, c);
  wait_state(k, ChTracking);
  wait_dumps(k, 2);
  wait_epoch_room(k, 12);
  first = other_index(k, counted_next(k));
  send_update(align_update(k, round_index + 1, first));
  do @(negedge clk); while (!(round_slot == slot_t'((k + SLOTS - 1) % SLOTS) && model.wraps_next(k)));
  second = other_index(k, (first + 1) % 20);
  recs.push_back(align_update(k, 0, (second + 5) % 20));
  recs.push_back(align_update(k, 0, second));
  after = '{1, 1};
  send_burst_at(recs, after, round_index, k);
  check(model.slots[k].period_j == first, "alignment read at the epoch pass's head");
  wait_dumps(k, 1);
  check(model.slots[k].period_j == second, "newer alignment taken after the head");
  wait_dumps(k, 3);
endtask

// the alignment rule of the secondary index on six channels at once, with dump backpressure
task automatic scenario_sec_index();
  start_scenario("sec_index", 20000);
  invalid_permille = 5;
  blanked_permille = 10;
  ready_permille = 700;
  epoch_period = 300;
  epoch_phase = 5;
  fork
    part_align_epoch(0);
    part_align_old_gen(1);
    part_align_commit(2);
    part_align_range(3);
    part_align_preroll(4);
    part_align_after_head(5);
  join
  end_scenario();
endtask

// The late_start pulse of a pass comes in the cycle after its write-back, 12 cycles after its head
// cycle, and is checked there against the model's decision for that pass.
localparam int unsigned StartEventDelay = csh_corr_lane_pkg::LANE_WB + 1;

always @(negedge clk) begin
  if (rst_n && monitor_on && model.start_trace.size() >= StartEventDelay) begin
    pass_start_t expected;
    check(model.start_trace.size() == StartEventDelay, "late_start trace out of step");
    expected = model.start_trace.pop_front();
    if (lane_event.late_start != expected.late_start) begin
      check(0, $sformatf("late_start %0d for the pass of slot %0d at index %0d, model %0d",
                         lane_event.late_start, expected.slot, expected.index,
                         expected.late_start));
    end
  end
end

function automatic chan_cfg_t start_cfg(int unsigned k, longint unsigned start_index,
                                         bit disable_start);
  chan_cfg_t c;
  c = random_cfg(k % Bands, 31 + k, 0.3, start_index % Wrap48);
  c.disable_ch = disable_start;
  return c;
endfunction

// commits for the slots from first on, one a cycle, each taken in the cycle before the head of
// its slot, so the passes that read them follow each other
task automatic commit_run(int unsigned first, longint unsigned starts[$], bit disables[$]);
  commit_lock.get();
  do @(negedge clk); while (round_slot != slot_t'((first + SLOTS - 1) % SLOTS));
  foreach (starts[i]) begin
    commit_valid = 1'b1;
    commit.slot = slot_t'((first + i) % SLOTS);
    commit.cmd = CmdCommit;
    commit.cfg = start_cfg((first + i) % SLOTS, starts[i], disables[i]);
    @(posedge clk);
    check(commit_ready, $sformatf("late_starts: commit of slot %0d not taken before its head",
                                  (first + i) % SLOTS));
    @(negedge clk);
  end
  commit_valid = 1'b0;
  commit_lock.put();
endtask

// late starts in the first pass of a slot that can take a commit after reset, in a run of
// adjacent passes across the round boundary, alternating with passes that wait for their start
// index, with and without disable, and across the 48-bit wrap of the round index
task automatic scenario_late_starts();
  longint unsigned base;
  longint unsigned now;
  longint unsigned starts[$];
  bit              disables[$];
  base = Wrap48 - 4;
  start_scenario("late_starts", base);

  // nothing is taken in the cycle after reset, so slot 2 is the first that can start
  send_commit(2, CmdCommit, start_cfg(2, base - 2, 1'b0));
  check(model.slots[2].arm && round_slot == slot_t'(2) && round_index == index_t'(base),
        "late_starts: commit of slot 2 taken before its first head");

  // slots 11 to 13 and then 0 and 1 of the next round
  starts = '{base - 6, base - 7, base - 9, base - 1, base - 300};
  disables = '{0, 1, 0, 0, 0};
  commit_run(11, starts, disables);
  wait_rounds(1);
  check(model.count_late_start == 6, "late_starts: a run of five late starts");

  // late, waiting, late, waiting and late with disable in slots 3 to 7
  now = round_index;
  starts = '{now - 1, now + 3, now - 2, now + 3, now - 3};
  disables = '{0, 0, 0, 0, 1};
  commit_run(3, starts, disables);
  @(negedge clk);
  check(model.count_late_start == 9 && model.slots[4].state == ChArmed
        && model.slots[6].state == ChArmed, "late_starts: late starts between waiting ones");

  // a start index before the wrap reached after it
  wait_rounds(4);
  check(round_index < index_t'(100), "late_starts: round index past the wrap");
  send_commit(8, CmdCommit, start_cfg(8, Wrap48 - 1, 1'b0));
  wait_rounds(8);

  check(model.count_late_start == 10, $sformatf("late_starts: %0d late starts, expected 10",
                                                model.count_late_start));
  check(model.slots[4].state != ChIdle && model.slots[6].state != ChIdle
        && model.slots[12].state == ChIdle && model.slots[7].state == ChIdle,
        "late_starts: on-time starts running, disabled starts idle");
  end_scenario();
endtask

task automatic run_scenarios();
  check_index_compares();
  scenario_all_slots();
  scenario_directed();
  scenario_disable();
  scenario_reset();
  scenario_generation();
  scenario_record_timing();
  scenario_index_boundary();
  scenario_slews();
  scenario_code_ram();
  scenario_sec_index();
  scenario_late_starts();
endtask

// Code words and code slews against the period bound of the design (tb_corr_lane_period). Slot 0
// runs a 25-chip code just below the largest word whose period is 255 samples, slot 1 a 100-chip
// code whose slew remainder drains while a new word comes, and slots 2 and 3 100-chip codes at
// the largest running word that still takes a slew and one word above it.
function automatic bit [31:0] largest_word(int unsigned chips, longint unsigned step);
  return 32'(((longint'(chips) << 32) / 255) - step);
endfunction

task automatic expect_refused(int unsigned refused, string what);
  wait_rounds(8);
  check(dut_refused == refused && model.count_refused == refused,
        $sformatf("%s: %0d refused, model %0d, expected %0d", what, dut_refused,
                  model.count_refused, refused));
endtask

task automatic scenario_period_bound();
  chan_cfg_t   c;
  update_t     u;
  bit   [31:0] bound;
  bit   [31:0] slew_bound;
  int unsigned refused;
  start_scenario("period_bound", 5000);
  epoch_period = 700;
  bound = largest_word(25, 0);
  slew_bound = largest_word(100, 64'd1 << 30);
  for (int k = 0; k < 4; k++) begin
    c = random_cfg(k, k == 0 ? 25 : 100, 0.05, 5000 + 20 + 10 * k);
    c.code.seg_en = 1'b0;
    c.code_freq = k == 0 ? bound - 1000 : k == 1 ? 32'(longint'(0.1 * 4294967296.0))
        : k == 2 ? slew_bound : slew_bound + 1;
    send_commit(k, CmdCommit, c);
  end
  for (int k = 0; k < 4; k++) wait_state(k, ChTracking);
  refused = 0;

  // the largest word of the 25-chip code applies, and one above it is refused while the
  // carrier word of the same record applies
  u = blank_update(0, round_index + 3);
  u.code_freq_vld = 1'b1;
  u.code_freq = bound;
  send_update(u);
  expect_refused(refused, "period bound: word with a period of 255 samples");
  check(model.slots[0].code_freq == bound, "period bound: word at the bound applied");
  u = blank_update(0, round_index + 3);
  u.code_freq_vld = 1'b1;
  u.code_freq = bound + 1;
  u.carr_freq_vld = 1'b1;
  u.carr_freq = 32'h0123_4567;
  send_update(u);
  refused++;
  expect_refused(refused, "period bound: word one above the bound");
  check(model.slots[0].code_freq == bound && model.slots[0].carr_freq == 32'h0123_4567,
        "period bound: code word refused, carrier word applied");

  // a bump-jump slew of half a chip would shorten a 255-sample period of 25 chips
  u = code_slew(0, 0, 32'd1 << 23);
  u.apply_index = round_index + 3;
  send_update(u);
  refused++;
  expect_refused(refused, "period bound: half-chip slew on the 25-chip code");
  // a negative slew lengthens the period and applies, and the word at the bound still applies
  // while its remainder drains
  u = code_slew(0, 1, -(32'd1 << 23));
  u.apply_index = round_index + 3;
  send_update(u);
  u = blank_update(0, round_index + 4);
  u.code_freq_vld = 1'b1;
  u.code_freq = bound;
  send_update(u);
  expect_refused(refused, "period bound: negative half-chip slew and the word at the bound");

  // a slew of 50 chips drains over 200 samples at a quarter chip a sample, and a word that is
  // legal alone but short at the slewing rate is refused until it has drained
  u = code_slew(1, 1, 32'd50 << 24);
  u.apply_index = round_index + 3;
  send_update(u);
  expect_refused(refused, "period bound: 50-chip slew on the 100-chip code");
  u = blank_update(1, round_index + 3);
  u.code_freq_vld = 1'b1;
  u.code_freq = 32'(longint'(0.2 * 4294967296.0));
  send_update(u);
  refused++;
  expect_refused(refused, "period bound: word while the slew drains");
  wait_rounds(250);
  check(model.slots[1].rem == 0, "period bound: slew drained");
  u.apply_index = round_index + 3;
  send_update(u);
  expect_refused(refused, "period bound: the same word after the slew");
  check(model.slots[1].code_freq == u.code_freq, "period bound: word applied after the slew");

  // the largest running word that takes a slew, and one word above it
  u = code_slew(2, 1, 32'd1 << 23);
  u.apply_index = round_index + 3;
  send_update(u);
  expect_refused(refused, "period bound: slew at the largest word");
  u = code_slew(3, 1, 32'd1 << 23);
  u.apply_index = round_index + 3;
  send_update(u);
  refused++;
  expect_refused(refused, "period bound: slew one word above");
  end_scenario();
endtask
