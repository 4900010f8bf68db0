`timescale 1ns / 1ps

// The scenarios run short codes, so the lane and its model take a period bound of one sample
// here, and the period scenario sets the bound of the design.
module tb_corr_lane #(
    parameter int unsigned MinPeriod = 1,
    parameter bit PeriodScenario = 1'b0
);

  import csh_pkg::*;
  import corr_lane_code_pkg::*;
  import corr_lane_model_pkg::*;

  localparam int unsigned Lane = 1;
  localparam int unsigned Bands = 3;
  localparam longint unsigned WatchdogCycles = 1_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // time base
  longint unsigned index_base = 0;
  slot_t           round_slot;
  index_t          round_index;
  round_t          round;
  longint unsigned epoch_period = 0;
  longint unsigned epoch_phase = 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_slot <= '0;
      round_index <= index_t'(index_base);
    end else if (round_slot == slot_t'(SLOTS - 1)) begin
      round_slot <= '0;
      round_index <= round_index + 1'b1;
    end else begin
      round_slot <= round_slot + 1'b1;
    end
  end

  assign round.slot = round_slot;
  assign round.index = round_index;
  assign round.start = round_slot == '0;
  assign round.meas_epoch = epoch_period != 0
      && (longint'(round_index) % epoch_period) == epoch_phase;

  // samples, a new set at every round start
  sample3_t [Bands-1:0] samples;
  int unsigned          invalid_permille = 0;
  int unsigned          blanked_permille = 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      samples <= '0;
    end else if (round_slot == slot_t'(SLOTS - 1)) begin
      for (int b = 0; b < Bands; b++) begin
        samples[b].i <= 3'($urandom);
        samples[b].q <= 3'($urandom);
        samples[b].valid <= ($urandom % 1000) >= invalid_permille;
        samples[b].blanked <= ($urandom % 1000) < blanked_permille;
      end
    end
  end

  // design under test
  logic                      commit_valid = 1'b0;
  commit_req_t               commit = '0;
  logic                      commit_ready;
  slot_status_t [SLOTS-1:0]  slot_status;
  lane_event_t               lane_event;
  logic                      upd_valid = 1'b0;
  update_t                   upd = '0;
  logic                      dump_valid;
  dump_t                     dump;
  logic                      dump_ready = 1'b1;
  logic                      meas_hold = 1'b0;
  logic                      meas_rd_en = 1'b0;
  slot_t                     meas_rd_slot = '0;
  meas_entry_t               meas_rd_data;
  reg_req_t                  ram_req = '0;
  reg_rsp_t                  ram_rsp;

  csh_corr_lane #(
    .LaneIndex (Lane),
    .NumBands  (Bands),
    .MinPeriod (MinPeriod)
  ) u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .round_i        (round),
    .samples_i      (samples),
    .commit_valid_i (commit_valid),
    .commit_i       (commit),
    .commit_ready_o (commit_ready),
    .slot_status_o  (slot_status),
    .event_o        (lane_event),
    .upd_valid_i    (upd_valid),
    .upd_i          (upd),
    .dump_valid_o   (dump_valid),
    .dump_o         (dump),
    .dump_ready_i   (dump_ready),
    .meas_hold_i    (meas_hold),
    .meas_rd_en_i   (meas_rd_en),
    .meas_rd_slot_i (meas_rd_slot),
    .meas_rd_data_o (meas_rd_data),
    .code_ram_req_i (ram_req),
    .code_ram_rsp_o (ram_rsp)
  );

  // checks
  int unsigned passed = 0;
  int unsigned failed = 0;
  string       scenario = "";

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("[%s] %s", scenario, what);
    end
  endfunction

  // model and monitor
  lane_model       model;
  bit              monitor_on = 1'b0;
  bit              meas_round;
  int unsigned     dut_late_start;
  int unsigned     dut_discarded;
  int unsigned     dut_refused;
  int unsigned     dut_late_update;
  int unsigned     dut_dumps;
  longint unsigned cycles = 0;
  dump_t           seen_dumps[$];
  dump_t           lane_dumps[$];
  class meas_set;
    meas_entry_t entry[SLOTS];
  endclass

  meas_set         epoch_entries[$];
  meas_set         dut_sets[$];
  int unsigned     epochs_latched = 0;
  int unsigned     mismatch_reports = 0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) $fatal(1, "cycle watchdog expired in scenario %s", scenario);
  end

  // code RAM window: the access the driver holds, and what the model decided for it
  typedef struct {
    bit        active;
    bit        captured;
    bit        decided;
    bit        write;
    int        slot;
    int        word;
    bit [31:0] data;
    bit [3:0]  strobe;
    bit        allowed;
    bit [31:0] rdata;
  } ram_access_t;

  ram_access_t ram_access_now = '{default: 0};
  chan_state_e head_state[SLOTS];
  int unsigned ram_taken = 0;
  int unsigned ram_refused = 0;

  always @(posedge clk) begin
    if (rst_n && monitor_on) begin
      int unsigned k;
      bit          latch;
      sample3_t    band_samples[];
      k = round_slot;

      // A held access is decided in its slot's RAM cycle, seven cycles after the slot's head, on
      // the state the channel had at that head. No commit and no write-back of the slot falls
      // between the two.
      if (ram_access_now.active && ram_access_now.captured && !ram_access_now.decided
          && int'(k) == (ram_access_now.slot + 7) % SLOTS) begin
        ram_access_now.allowed = head_state[ram_access_now.slot] == ChIdle
            && (!ram_access_now.write || ram_access_now.strobe == 4'hF);
        if (ram_access_now.allowed && ram_access_now.write) begin
          model.ram[ram_access_now.slot][ram_access_now.word] = ram_access_now.data;
        end
        ram_access_now.rdata = ram_access_now.allowed && !ram_access_now.write ?
            model.ram[ram_access_now.slot][ram_access_now.word] : '0;
        ram_access_now.decided = 1'b1;
        if (ram_access_now.allowed) ram_taken++;
        else ram_refused++;
      end
      if (ram_access_now.active && ram_req.valid) ram_access_now.captured = 1'b1;
      head_state[k] = model.slots[k].state;

      // status seen at the head, before the pass
      if (slot_status[k].state != model.slots[k].state || slot_status[k].gen != model.slots[k].gen
          || slot_status[k].commit_pending != model.slots[k].arm) begin
        check(0, $sformatf("slot %0d status %p, model state %s gen %0d arm %0d", k,
                           slot_status[k], model.slots[k].state.name(), model.slots[k].gen,
                           model.slots[k].arm));
      end

      latch = round.start ? round.meas_epoch && !meas_hold : meas_round;
      if (round.start) meas_round = round.meas_epoch && !meas_hold;
      band_samples = new[Bands];
      for (int b = 0; b < Bands; b++) band_samples[b] = samples[b];
      model.pass(k, round_index, band_samples, latch);
      if (latch && k == SLOTS - 1) begin
        meas_set set;
        set = new();
        set.entry = model.meas;
        epoch_entries.push_back(set);
        epochs_latched++;
      end

      if (commit_valid && commit_ready) model.commit(commit);
      if (upd_valid) model.update(upd);

      if (dump_valid && dump_ready) begin
        dut_dumps++;
        seen_dumps.push_back(dump);
        lane_dumps.push_back(dump);
        if (model.dumps.size() == 0) begin
          check(0, $sformatf("dump the model did not produce: %p", dump));
        end else begin
          dump_t expected;
          expected = model.dumps.pop_front();
          if (dump !== expected && mismatch_reports < 20) begin
            mismatch_reports++;
            $display("expected %p", expected);
            $display("got      %p", dump);
          end
          check(dump === expected, $sformatf("dump of channel %0d at index %0d", dump.chan,
                                             dump.index));
        end
      end

      dut_late_start += lane_event.late_start;
      dut_discarded += lane_event.discarded;
      dut_late_update += lane_event.late_update;
      dut_refused += lane_event.refused;
      check(!lane_event.dump_overflow, "dump buffer overflow");
    end
  end

  // measurement reader, standing in for the ring DMA
  int unsigned hold_extra_rounds = 0;
  int unsigned epochs_read = 0;

  initial begin
    forever begin
      meas_set expected;
      meas_set read;
      wait (epoch_entries.size() != 0);
      expected = epoch_entries.pop_front();
      read = new();
      @(negedge clk);
      meas_hold = 1'b1;
      for (int s = 0; s < SLOTS; s++) begin
        meas_rd_en = 1'b1;
        meas_rd_slot = slot_t'(s);
        @(posedge clk);
        #0.1;
        if (meas_rd_data !== expected.entry[s] && mismatch_reports < 20) begin
          mismatch_reports++;
          $display("expected %p", expected.entry[s]);
          $display("got      %p", meas_rd_data);
        end
        check(meas_rd_data === expected.entry[s], $sformatf("measurement entry of slot %0d", s));
        read.entry[s] = meas_rd_data;
        @(negedge clk);
      end
      dut_sets.push_back(read);
      meas_rd_en = 1'b0;
      epochs_read++;
      repeat (hold_extra_rounds * SLOTS) @(negedge clk);
      meas_hold = 1'b0;
    end
  end

  // one access of the code RAM window, held until answered as the host interface holds it
  semaphore ram_lock = new(1);

  task automatic ram_access(bit write, int unsigned slot, int unsigned word, bit [31:0] data,
                            bit [3:0] strobe, output bit err, output bit [31:0] rdata,
                            input int present_slot = -1);
    int unsigned waited;
    ram_lock.get();
    // present_slot puts the request on the bus in the cycle of that round slot
    do @(negedge clk); while (present_slot >= 0 && int'(round_slot) != present_slot);
    ram_access_now = '{active: 1'b1, write: write, slot: slot, word: word, data: data,
                       strobe: strobe, default: 0};
    ram_req.valid = 1'b1;
    ram_req.write = write;
    ram_req.addr = REG_ADDR_W'(WIN_CODE_RAM + CODE_RAM_PAGE_BYTES * (Lane * SLOTS + slot) + 4 * word);
    ram_req.wdata = data;
    ram_req.wstrb = strobe;
    waited = 0;
    do begin
      @(posedge clk);
      #0.1;
      waited++;
    end while (!ram_rsp.ready && waited < REG_TIMEOUT);
    check(ram_rsp.ready, $sformatf("code RAM access to slot %0d not answered", slot));
    check(ram_access_now.decided, $sformatf("code RAM answer for slot %0d before its slot cycle",
                                            slot));
    err = ram_rsp.err;
    rdata = ram_rsp.rdata;
    check(err == !ram_access_now.allowed, $sformatf(
          "code RAM %s of slot %0d word %0d: err %0d, expected %0d", write ? "write" : "read",
          slot, word, err, !ram_access_now.allowed));
    if (!write && ram_access_now.allowed) begin
      check(rdata == ram_access_now.rdata, $sformatf(
            "code RAM read of slot %0d word %0d: %h, expected %h", slot, word, rdata,
            ram_access_now.rdata));
    end
    @(negedge clk);
    ram_req.valid = 1'b0;
    ram_access_now.active = 1'b0;
    @(negedge clk);
    check(!ram_rsp.ready, "code RAM answered twice");
    ram_lock.put();
  endtask

  // a request for a channel of another lane, which this lane must leave unanswered
  task automatic ram_foreign(int unsigned chan);
    bit answered;
    ram_lock.get();
    @(negedge clk);
    ram_req.valid = 1'b1;
    ram_req.write = 1'b1;
    ram_req.addr = REG_ADDR_W'(WIN_CODE_RAM + CODE_RAM_PAGE_BYTES * chan);
    ram_req.wdata = $urandom;
    ram_req.wstrb = 4'hF;
    answered = 1'b0;
    repeat (2 * SLOTS) begin
      @(posedge clk);
      #0.1;
      answered |= ram_rsp.ready;
    end
    check(!answered, $sformatf("lane %0d answered a code RAM access to channel %0d", Lane, chan));
    @(negedge clk);
    ram_req.valid = 1'b0;
    ram_lock.put();
  endtask

  // a whole code written into a slot's page, word by word
  task automatic ram_load(int unsigned slot, code_seq_t chips);
    bit        err;
    bit [31:0] rdata;
    for (int unsigned w = 0; w * 32 < chips.size(); w++) begin
      bit [31:0] data;
      data = '0;
      for (int unsigned i = 0; i < 32 && w * 32 + i < chips.size(); i++) data[i] = chips[w*32+i];
      ram_access(1'b1, slot, w, data, 4'hF, err, rdata);
      check(!err, $sformatf("code RAM load of slot %0d word %0d refused", slot, w));
    end
  endtask

  // dump consumer with backpressure
  int unsigned ready_permille = 1000;

  always @(negedge clk) begin
    dump_ready <= ($urandom % 1000) < ready_permille;
  end

  // drivers
  semaphore commit_lock = new(1);
  semaphore upd_lock = new(1);

  task automatic send_commit(int unsigned slot, commit_cmd_e cmd, chan_cfg_t cfg);
    commit_lock.get();
    @(negedge clk);
    commit_valid = 1'b1;
    commit.slot = slot_t'(slot);
    commit.cmd = cmd;
    commit.cfg = cfg;
    do @(posedge clk); while (!commit_ready);
    @(negedge clk);
    commit_valid = 1'b0;
    commit_lock.put();
  endtask

  task automatic send_update(update_t rec);
    upd_lock.get();
    @(negedge clk);
    upd_valid = 1'b1;
    upd = rec;
    @(negedge clk);
    upd_valid = 1'b0;
    upd_lock.put();
  endtask

  // records taken in consecutive cycles from the cycle of the given round and slot on, each
  // applying its own number of rounds after the round it is taken in
  task automatic send_burst_at(update_t recs[$], int apply_after[$], longint unsigned round,
                               int unsigned slot);
    upd_lock.get();
    do @(negedge clk); while (!(round_index == index_t'(round) && round_slot == slot_t'(slot)));
    foreach (recs[i]) begin
      upd_valid = 1'b1;
      upd = recs[i];
      upd.apply_index = round_index + index_t'(apply_after[i]);
      @(negedge clk);
    end
    upd_valid = 1'b0;
    upd_lock.put();
  endtask

  task automatic send_at(update_t rec, int apply_after, longint unsigned round, int unsigned slot);
    update_t recs[$];
    int      after[$];
    recs.push_back(rec);
    after.push_back(apply_after);
    send_burst_at(recs, after, round, slot);
  endtask

  // configurations
  function automatic chan_cfg_t random_cfg(int unsigned band, int unsigned len, real chips_per_sample,
                                           longint unsigned start_index);
    chan_cfg_t c;
    c = '0;
    c.code.src = CodeLfsr;
    for (int r = 0; r < 2; r++) begin
      c.code.lfsr[r].galois = 1'($urandom);
      c.code.lfsr[r].len_m1 = LFSR_LEN_W'(9 + r * ($urandom % 4));
      c.code.lfsr[r].taps = LFSR_W'($urandom) & ((LFSR_W'(1) << (c.code.lfsr[r].len_m1 + 1)) - 1);
      c.code.lfsr[r].taps[c.code.lfsr[r].len_m1] = 1'b1;
      c.code.lfsr[r].out_mask = LFSR_W'(1) << c.code.lfsr[r].len_m1;
      c.code.lfsr[r].init0 = LFSR_W'($urandom) & ((LFSR_W'(1) << (c.code.lfsr[r].len_m1 + 1)) - 1);
      c.code.lfsr[r].init0[0] = 1'b1;
      c.code.lfsr[r].init1 = LFSR_W'($urandom) & ((LFSR_W'(1) << (c.code.lfsr[r].len_m1 + 1)) - 1);
      c.code.lfsr[r].init1[1] = 1'b1;
    end
    c.code.len_m1 = CHIP_W'(len - 1);
    c.code.seg_en = ($urandom % 3) == 0;
    c.code.seg_chip = CHIP_W'($urandom % len);
    c.code.sec_en = ($urandom % 2) == 0;
    c.code.sec_len_m1 = SEC_IDX_W'(3 + $urandom % 20);
    c.code.sec_code = {$urandom, $urandom, $urandom, $urandom};
    c.code.boc = ($urandom % 3) == 0;
    c.code.tap_off[TapVe] = TAP_OFF_W'(-(128 + $urandom % 200));
    c.code.tap_off[TapE] = TAP_OFF_W'(-(int'($urandom % 128)));
    c.code.tap_off[TapP] = TAP_OFF_W'(int'($urandom % 9) - 4);
    c.code.tap_off[TapL] = TAP_OFF_W'($urandom % 128);
    c.code.tap_off[TapVl] = TAP_OFF_W'(128 + $urandom % 200);
    c.band = BAND_W'(band);
    c.disable_ch = 1'b0;
    c.load_freq = 1'b1;
    c.loop_reset = 1'b0;
    c.carr_freq = NCO_W'(int'($urandom % (1 << 29)) - (1 << 28));
    c.code_freq = NCO_W'(longint'(chips_per_sample * 4294967296.0) + $urandom % 4096);
    c.start_index = index_t'(start_index);
    c.start_chip = CHIP_W'($urandom % len);
    c.start_frac = NCO_W'($urandom);
    return c;
  endfunction

  function automatic update_t blank_update(int unsigned slot, longint unsigned apply_index);
    update_t u;
    u = '0;
    u.chan = chan_t'(Lane * SLOTS + slot);
    u.gen = model.slots[slot].gen;
    u.apply_index = index_t'(apply_index);
    return u;
  endfunction

  // loop stand-in: answers dumps with frequency and status updates at the dump index plus T_apply
  bit [SLOTS-1:0] loop_on = '0;
  int unsigned    intctl_permille = 0;
  int unsigned    slew_permille = 0;

  // test periods are far shorter than 1 ms, so the loop answers well inside T_apply; with
  // T_apply longer than a period every record would be replaced by the next before it applied
  int unsigned    loop_delay = 40;

  initial begin
    forever begin
      dump_t d;
      wait (seen_dumps.size() != 0);
      d = seen_dumps.pop_front();
      if (loop_on[d.chan - Lane * SLOTS] && !d.flags.truncated) begin
        update_t u;
        u = '0;
        u.chan = d.chan;
        u.gen = d.gen;
        u.apply_index = d.index + index_t'(loop_delay);
        u.carr_freq_vld = 1'b1;
        u.carr_freq = d.carr_freq + NCO_W'(int'($urandom % 2001) - 1000);
        u.code_freq_vld = ($urandom % 2) == 0;
        u.code_freq = d.code_freq + NCO_W'(int'($urandom % 201) - 100);
        u.cn0_vld = 1'b1;
        u.cn0 = CN0_W'($urandom);
        u.lock_vld = ($urandom % 2) == 0;
        u.lock = lock_t'($urandom);
        u.intctl_vld = ($urandom % 1000) < intctl_permille;
        u.int_periods = PERIODS_W'(1 + $urandom % 4);
        u.sec_vld = u.intctl_vld && ($urandom % 2) == 0;
        u.sec_index = SEC_IDX_W'($urandom);
        u.code_slew_vld = ($urandom % 1000) < slew_permille;
        u.code_slew = ($urandom % 2) ? 32'(1 << 23) : -32'(1 << 23);
        u.carr_slew_vld = ($urandom % 1000) < slew_permille;
        u.carr_slew = $urandom;
        send_update(u);
      end
    end
  end

  // scenario control
  task automatic start_scenario(string name, longint unsigned base);
    scenario = name;
    monitor_on = 1'b0;
    rst_n = 1'b0;
    index_base = base;
    model = new(Lane, Bands);
    model.min_period = MinPeriod;
    meas_round = 1'b0;
    dut_late_start = 0;
    dut_discarded = 0;
    dut_late_update = 0;
    dut_refused = 0;
    dut_dumps = 0;
    loop_on = '0;
    intctl_permille = 0;
    slew_permille = 0;
    epoch_period = 0;
    hold_extra_rounds = 0;
    invalid_permille = 0;
    blanked_permille = 0;
    ready_permille = 1000;
    loop_delay = 40;
    seen_dumps.delete();
    lane_dumps.delete();
    ram_req.valid = 1'b0;
    ram_access_now.active = 1'b0;
    for (int s = 0; s < SLOTS; s++) head_state[s] = ChIdle;
    epoch_entries.delete();
    dut_sets.delete();
    epochs_latched = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    monitor_on = 1'b1;
    $display("scenario %s", name);
  endtask

  task automatic end_scenario();
    loop_on = '0;
    epoch_period = 0;
    repeat (SLOTS * 4) @(negedge clk);
    wait (epoch_entries.size() == 0 && !meas_hold);
    ready_permille = 1000;
    // stop every channel so the last dumps drain
    for (int s = 0; s < SLOTS; s++) send_commit(s, CmdDisableNow, '0);
    repeat (SLOTS * 3) @(negedge clk);
    check(model.dumps.size() == 0, $sformatf("%0d model dumps never came out",
                                               model.dumps.size()));
    check(dut_late_start == model.count_late_start,
          $sformatf("late_start events %0d, model %0d", dut_late_start, model.count_late_start));
    check(dut_discarded == model.count_discarded,
          $sformatf("discarded events %0d, model %0d", dut_discarded, model.count_discarded));
    check(dut_late_update == model.count_late_update,
          $sformatf("late_update events %0d, model %0d", dut_late_update, model.count_late_update));
    check(dut_refused == model.count_refused,
          $sformatf("refused events %0d, model %0d", dut_refused, model.count_refused));
    $display("scenario %s: %0d dumps, %0d epochs read, events %0d/%0d/%0d", scenario, dut_dumps,
             epochs_read, dut_late_start, dut_discarded, dut_late_update);
  endtask

  task automatic wait_rounds(int unsigned n);
    repeat (n * SLOTS) @(negedge clk);
  endtask

  // negedge before the head cycle of slot k
  task automatic wait_before_head(int unsigned k);
    do @(negedge clk); while (round_slot != slot_t'((k + SLOTS - 1) % SLOTS));
  endtask

  task automatic wait_state(int unsigned k, chan_state_e state);
    do @(negedge clk); while (model.slots[k].state != state);
  endtask

  // number of the epoch that is latched next, returned once it has been
  task automatic wait_epoch(output int unsigned number);
    number = epochs_latched;
    wait (epochs_latched > number);
  endtask

  // entries of slot k that the lane gave for epoch m and the one after it
  task automatic epoch_pair(int unsigned m, int unsigned k, output meas_entry_t earlier,
                            output meas_entry_t later);
    wait (dut_sets.size() > m + 1);
    earlier = dut_sets[m].entry[k];
    later = dut_sets[m+1].entry[k];
  endtask

  // entry of slot k that the lane gave for the first epoch latched after this call
  task automatic next_dut_entry(int unsigned k, output meas_entry_t entry);
    int unsigned first;
    first = epochs_latched;
    wait (dut_sets.size() > first);
    entry = dut_sets[first].entry[k];
  endtask

  `include "corr_lane_scenarios.svh"

  initial begin
    if (PeriodScenario) scenario_period_bound();
    else run_scenarios();
    if (failed == 0) begin
      $display("%0d passed, %0d failed", passed, failed);
      $display("TEST PASSED");
    end else begin
      $display("%0d passed, %0d failed", passed, failed);
      $display("TEST FAILED");
    end
    $display("%0d cycles", cycles);
    $finish;
  end

endmodule
