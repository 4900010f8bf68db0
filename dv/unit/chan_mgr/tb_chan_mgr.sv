`timescale 1ns / 1ps

module tb_chan_mgr;
  import csh_pkg::*;

  localparam int unsigned NumLanes = 6;
  localparam int unsigned NumChannels = NumLanes * SLOTS;
  localparam int unsigned Watchdog = 40000000;
  localparam int unsigned RowW = $bits(chan_cfg_t);
  localparam int unsigned CommitBound = 40;
  localparam int unsigned MaxLaneDelay = 34;
  localparam real Period = 1.746;

  localparam logic [19:0] Commit = 20'h08000;
  localparam logic [19:0] Channels = 20'h08004;
  localparam logic [19:0] LateStart = 20'h08010;
  localparam logic [19:0] DumpOverflow = 20'h08014;
  localparam logic [19:0] Discarded = 20'h08018;
  localparam logic [19:0] LateUpdate = 20'h0801C;
  localparam logic [19:0] Refused = 20'h08020;
  localparam logic [19:0] StatusBase = 20'h08400;
  localparam logic [19:0] SlewBase = 20'h08800;
  localparam logic [19:0] ShadowBase = 20'h10000;

  logic                                  clk;
  logic                                  rst_n;
  round_t                                round;
  reg_req_t                              req;
  reg_rsp_t                              rsp;
  logic         [NumLanes-1:0]           commit_valid;
  commit_req_t                           commit;
  logic         [NumLanes-1:0]           commit_ready;
  slot_status_t [NumLanes-1:0][SLOTS-1:0] slot_status;
  lane_event_t  [NumLanes-1:0]           lane_event;
  logic                                  upd_valid;
  update_t                               upd;
  logic                                  upd_ready;
  logic                                  irq_commit_error;
  logic                                  irq_loop_late;
  logic                                  irq_dump_overflow;

  csh_chan_mgr #(
    .NumLanes (NumLanes)
  ) dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .round_i             (round),
    .reg_req_i           (req),
    .reg_rsp_o           (rsp),
    .commit_valid_o      (commit_valid),
    .commit_o            (commit),
    .commit_ready_i      (commit_ready),
    .slot_status_i       (slot_status),
    .lane_event_i        (lane_event),
    .upd_valid_o         (upd_valid),
    .upd_o               (upd),
    .upd_ready_i         (upd_ready),
    .irq_commit_error_o  (irq_commit_error),
    .irq_loop_late_o     (irq_loop_late),
    .irq_dump_overflow_o (irq_dump_overflow),
    .handoff_valid_i     (1'b0),
    .handoff_i           ('0),
    .handoff_ready_o     (),
    .handoff_status_o    ()
  );

  int unsigned passed;
  int unsigned failed;
  longint      cycle;

  // replacing commits on a real lane, run alongside the checks below
  bit          sweep_done;
  int unsigned sweep_passed;
  int unsigned sweep_failed;

  commit_sweep u_sweep (
    .clk    (clk),
    .start  (1'b1),
    .done   (sweep_done),
    .passed (sweep_passed),
    .failed (sweep_failed)
  );

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  initial clk = 1'b0;
  always #(Period / 2) clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // round counter, started just below a 2^24 carry
  localparam logic [47:0] FirstIndex = 48'h0000_00FF_FFF0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round.index      <= FirstIndex;
      round.slot       <= '0;
      round.start      <= 1'b1;
      round.meas_epoch <= 1'b0;
    end else begin
      round.slot  <= round.slot == 13 ? '0 : round.slot + 1;
      round.start <= round.slot == 13;
      if (round.slot == 13) round.index <= round.index + 1;
    end
  end

  // fake lanes: each takes a commit after a random delay
  typedef struct {
    int unsigned lane;
    commit_req_t commit;
    realtime     taken_time;
  } taken_t;

  taken_t      commits_taken[$];
  int unsigned commits_checked;
  int unsigned commits_refused;
  int unsigned lane_delay[NumLanes];
  bit          lane_busy[NumLanes];
  int unsigned max_lane_delay;

  always @(negedge clk) begin
    for (int l = 0; l < NumLanes; l++) begin
      if (!rst_n) begin
        lane_busy[l]    = 1'b0;
        commit_ready[l] = 1'b0;
      end else if (commit_valid[l] && !lane_busy[l]) begin
        lane_busy[l]  = 1'b1;
        lane_delay[l] = $urandom_range(max_lane_delay);
        commit_ready[l] = lane_delay[l] == 0;
      end else if (lane_busy[l]) begin
        if (lane_delay[l] > 0) lane_delay[l]--;
        commit_ready[l] = lane_delay[l] == 0;
      end else begin
        commit_ready[l] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      check($onehot0(commit_valid), "commit valid to several lanes");
      for (int l = 0; l < NumLanes; l++) begin
        if (commit_valid[l] && commit_ready[l]) begin
          taken_t t;
          t.lane = l;
          t.commit = commit;
          t.taken_time = $realtime;
          commits_taken.push_back(t);
          lane_busy[l] <= 1'b0;
        end
        if (commit_ready[l] && !commit_valid[l]) begin
          check(1'b0, "fake lane ready without a commit");
        end
      end
    end
  end

  // update port with a random wait
  update_t     updates_taken[$];
  realtime     update_times[$];
  int unsigned upd_delay;
  bit          upd_busy;

  always @(negedge clk) begin
    if (!rst_n) begin
      upd_busy  = 1'b0;
      upd_ready = 1'b0;
    end else if (upd_valid && !upd_busy) begin
      upd_busy  = 1'b1;
      upd_delay = $urandom_range(6);
      upd_ready = upd_delay == 0;
    end else if (upd_busy) begin
      if (upd_delay > 0) upd_delay--;
      upd_ready = upd_delay == 0;
    end else begin
      upd_ready = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && upd_valid && upd_ready) begin
      updates_taken.push_back(upd);
      update_times.push_back($realtime);
      upd_busy <= 1'b0;
    end
  end

  // lane events and the interrupts they raise
  int unsigned event_counts[5];
  int unsigned irq_expected[3];
  int unsigned irq_seen[3];
  bit          events_on;
  lane_event_t [NumLanes-1:0] last_events;
  lane_event_t [NumLanes-1:0] single_event;

  always @(negedge clk) begin
    if (events_on && rst_n) begin
      for (int l = 0; l < NumLanes; l++) begin
        lane_event[l] = lane_event_t'($urandom_range(31) & $urandom_range(31));
      end
    end else begin
      lane_event = single_event;
      single_event = '0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      bit any[4];
      any = '{0, 0, 0, 0};
      for (int l = 0; l < NumLanes; l++) begin
        event_counts[0] += lane_event[l].late_start;
        event_counts[1] += lane_event[l].dump_overflow;
        event_counts[2] += lane_event[l].discarded;
        event_counts[3] += lane_event[l].late_update;
        event_counts[4] += lane_event[l].refused;
        any[0] |= lane_event[l].late_start;
        any[1] |= lane_event[l].dump_overflow;
        any[3] |= lane_event[l].late_update;
      end
      irq_expected[0] += any[0];
      irq_expected[1] += any[1];
      irq_expected[2] += any[3];
      irq_seen[0] += irq_commit_error;
      irq_seen[1] += irq_dump_overflow;
      irq_seen[2] += irq_loop_late;
    end
  end

  // register port
  realtime req_time;
  realtime rsp_time;
  logic [47:0] req_index;

  task automatic reg_access(input bit write, input logic [19:0] addr, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] rdata,
                            output logic err);
    @(negedge clk);
    req.valid = 1'b1;
    req.write = write;
    req.addr  = addr;
    req.wdata = data;
    req.wstrb = strobe;
    req_time = $realtime;
    req_index = round.index;
    do @(posedge clk); while (!rsp.ready);
    rsp_time = $realtime;
    rdata = rsp.rdata;
    err   = rsp.err;
    @(negedge clk);
    req = '0;
  endtask

  task automatic write_reg(logic [19:0] addr, logic [31:0] data, bit expect_err = 1'b0,
                           logic [3:0] strobe = 4'hF);
    logic [31:0] rdata;
    logic        err;
    reg_access(1'b1, addr, data, strobe, rdata, err);
    check(err == expect_err, $sformatf("write %05h: err %0b, expected %0b", addr, err, expect_err));
  endtask

  task automatic read_reg(logic [19:0] addr, output logic [31:0] value, input bit expect_err = 1'b0);
    logic err;
    reg_access(1'b0, addr, '0, 4'h0, value, err);
    check(err == expect_err, $sformatf("read %05h: err %0b, expected %0b", addr, err, expect_err));
  endtask

  // cycles from the edge that first sees a request to the edge that sees its answer
  int unsigned longest_commit;

  function automatic int unsigned answer_cycles();
    return int'((rsp_time - req_time - Period / 2) / Period);
  endfunction

  // shadow reference: rows are zero after reset
  logic [RowW-1:0] shadow_ref[NumChannels];

  task automatic clear_shadow_ref();
    for (int c = 0; c < NumChannels; c++) shadow_ref[c] = '0;
  endtask

  function automatic logic [19:0] shadow_addr(int unsigned chan, int unsigned word);
    return ShadowBase + 20'(chan * 256 + word * 4);
  endfunction

  task automatic shadow_write(int unsigned chan, int unsigned word, logic [31:0] data,
                              logic [3:0] strobe);
    write_reg(shadow_addr(chan, word), data, 1'b0, strobe);
    for (int b = 0; b < 4; b++) begin
      if (strobe[b] && word * 32 + b * 8 < RowW) begin
        shadow_ref[chan][word*32+b*8+:8] = data[8*b+:8];
      end
    end
  endtask

  task automatic shadow_check(int unsigned chan, int unsigned word);
    logic [31:0] got;
    logic [31:0] expected;
    read_reg(shadow_addr(chan, word), got);
    for (int k = 0; k < 32; k++) begin
      expected[k] = word * 32 + k < RowW ? shadow_ref[chan][word*32+k] : 1'b0;
    end
    check(got == expected, $sformatf("shadow %0d word %0d: %08h, expected %08h", chan, word, got,
                                     expected));
  endtask

  // a code period (chips times 2^32 over the rate word) under 255 samples is refused
  localparam longint MinPeriod = 255;

  function automatic bit period_short(chan_cfg_t row);
    return (longint'(row.code.len_m1) + 1) * (longint'(1) << 32) <
        MinPeriod * longint'(row.code_freq);
  endfunction

  // without load_freq the lane keeps its own code word, so a code under 255 chips is refused
  localparam int unsigned MinKeptChips = 255;

  function automatic bit kept_word_short(chan_cfg_t row);
    return !row.load_freq && int'(row.code.len_m1) + 1 < MinKeptChips;
  endfunction

  // rewrite a random row so that its start chip and code rate are ones a commit accepts
  task automatic legalize_row(int unsigned chan);
    chan_cfg_t row;
    logic [19*32-1:0] padded;
    row = shadow_ref[chan];
    row.code_freq[31] = 1'b0;
    if (period_short(row)) row.code_freq = row.code_freq >> 8;
    if (kept_word_short(row)) row.load_freq = 1'b1;
    if (row.start_chip > row.code.len_m1) row.start_chip = row.code.len_m1;
    padded = (19 * 32)'(row);
    for (int w = 0; w < 19; w++) shadow_write(chan, w, padded[w*32+:32], 4'hF);
  endtask

  task automatic commit_channel(int unsigned chan, bit disable_now);
    logic [31:0] rdata;
    logic        err;
    int unsigned taken_before;
    bit          refuse;
    chan_cfg_t   row;
    taken_before = commits_taken.size();
    commits_checked++;
    row = shadow_ref[chan];
    refuse = !disable_now && (row.start_chip > row.code.len_m1 || row.code_freq[31] ||
                              period_short(row) || kept_word_short(row));
    if (refuse) commits_refused++;
    reg_access(1'b1, Commit, {23'h0, disable_now, 1'b0, 7'(chan)}, 4'hF, rdata, err);
    check(err == refuse, $sformatf("commit of channel %0d answered err=%0b, expected %0b", chan,
                                   err, refuse));
    if (refuse) begin
      check(commits_taken.size() == taken_before, $sformatf("refused commit of channel %0d sent",
                                                            chan));
      return;
    end
    check(commits_taken.size() == taken_before + 1, $sformatf("commit of channel %0d sent %0d times",
                                                        chan, commits_taken.size() - taken_before));
    if (commits_taken.size() == taken_before + 1) begin
      taken_t t;
      t = commits_taken[taken_before];
      check(t.lane == chan / SLOTS && t.commit.slot == chan % SLOTS,
            $sformatf("channel %0d committed to lane %0d slot %0d", chan, t.lane, t.commit.slot));
      check(t.commit.cmd == (disable_now ? CmdDisableNow : CmdCommit), "commit command");
      check(t.commit.cfg == shadow_ref[chan], $sformatf("channel %0d committed a different row",
                                                        chan));
      check(rsp_time > t.taken_time, "COMMIT answered before the lane took it");
      check(answer_cycles() <= CommitBound, $sformatf("COMMIT answered after %0d cycles",
                                                      answer_cycles()));
      if (answer_cycles() > longest_commit) longest_commit = answer_cycles();
    end
  endtask

  task automatic slew_channel(int unsigned chan, bit carrier, logic [31:0] value);
    logic [31:0] rdata;
    logic        err;
    int unsigned taken_before;
    update_t     u;
    gen_t        gen;
    taken_before = updates_taken.size();
    gen = slot_status[chan/SLOTS][chan%SLOTS].gen;
    reg_access(1'b1, SlewBase + 20'(chan * 8 + (carrier ? 4 : 0)), value, 4'hF, rdata, err);
    check(!err, "slew write refused");
    check(updates_taken.size() == taken_before + 1, "slew did not send exactly one update");
    if (updates_taken.size() == taken_before + 1) begin
      update_t exp;
      u = updates_taken[taken_before];
      exp = '0;
      exp.chan = chan_t'(chan);
      exp.gen = gen;
      exp.host = 1'b1;
      exp.apply_index = req_index + 48'd2;
      exp.code_slew_vld = !carrier;
      exp.code_slew = carrier ? '0 : value;
      exp.carr_slew_vld = carrier;
      exp.carr_slew = carrier ? value : '0;
      check(u == exp, $sformatf("slew update %p, expected %p", u, exp));
      check(rsp_time > update_times[taken_before], "slew answered before the update was taken");
    end
  endtask

  // One event of counter k on one lane in cycle e, read in cycle e + delay. The read is served
  // in the cycle of the negedge that presents it, and the event is driven at the negedge before.
  task automatic event_read_after(int unsigned k, int unsigned lane, int unsigned delay,
                                  output logic [31:0] value);
    @(posedge clk);
    single_event[lane] = lane_event_t'(5'b10000 >> k);
    repeat (delay) @(posedge clk);
    read_reg(LateStart + 20'(4 * k), value);
  endtask

  task automatic randomize_status();
    for (int l = 0; l < NumLanes; l++) begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_status[l][s] = slot_status_t'($urandom());
      end
    end
  endtask

  initial begin
    logic [31:0] value;
    int unsigned chan;

    passed = 0;
    failed = 0;
    cycle = 0;
    max_lane_delay = MaxLaneDelay;
    commits_checked = 0;
    commits_refused = 0;
    longest_commit = 0;
    events_on = 1'b0;
    event_counts = '{0, 0, 0, 0, 0};
    irq_expected = '{0, 0, 0};
    irq_seen = '{0, 0, 0};
    req = '0;
    lane_event = '0;
    single_event = '0;
    commit_ready = '0;
    upd_ready = 1'b0;
    void'($urandom(3));
    randomize_status();
    clear_shadow_ref();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // rows read zero after reset, whatever the ram held
    read_reg(Channels, value);
    check(value == NumChannels, "CHANNELS");
    for (int k = 0; k < 40; k++) begin
      shadow_check($urandom_range(NumChannels - 1), $urandom_range(18));
    end

    // illegal accesses
    read_reg(Commit, value, 1'b1);
    write_reg(Commit, NumChannels, 1'b1);
    write_reg(Commit, 127, 1'b1);
    write_reg(shadow_addr(NumChannels, 0), 32'h1, 1'b1);
    read_reg(shadow_addr(NumChannels, 3), value, 1'b1);
    write_reg(shadow_addr(5, 19), 32'h1, 1'b1);
    write_reg(shadow_addr(5, 63), 32'h1, 1'b1);
    read_reg(shadow_addr(5, 19), value);
    check(value == 0, "reserved shadow word reads zero");
    read_reg(shadow_addr(5, 63), value);
    check(value == 0, "last reserved shadow word reads zero");
    read_reg(shadow_addr(5, 0) + 1, value, 1'b1);
    write_reg(LateStart, 32'h1, 1'b1);
    read_reg(20'h08024, value, 1'b1);
    write_reg(Refused, 32'h1, 1'b1);
    read_reg(SlewBase, value, 1'b1);
    read_reg(StatusBase + 20'(4 * NumChannels), value, 1'b1);
    write_reg(StatusBase, 32'h0, 1'b1);
    write_reg(SlewBase + 20'(8 * NumChannels), 32'h1, 1'b1);
    check(commits_taken.size() == 0 && updates_taken.size() == 0, "refused writes sent nothing");

    // read-modify-write of rows with byte strobes
    for (int k = 0; k < 600; k++) begin
      int unsigned word;
      chan = $urandom_range(NumChannels - 1);
      word = $urandom_range(18);
      shadow_write(chan, word, $urandom(), 4'($urandom_range(1, 15)));
      if ($urandom_range(3) == 0) shadow_check(chan, $urandom_range(18));
    end
    for (int c = 0; c < NumChannels; c += 7) begin
      for (int w = 0; w < 19; w++) shadow_check(c, w);
    end

    // full rows, then commits with a lane that waits
    for (int k = 0; k < 60; k++) begin
      chan = $urandom_range(NumChannels - 1);
      for (int w = 0; w < 19; w++) shadow_write(chan, w, $urandom(), 4'hF);
      if ($urandom_range(3) != 0) legalize_row(chan);
      commit_channel(chan, $urandom_range(4) == 0);
    end
    // every lane and slot at least once, with the longest wait
    max_lane_delay = 0;
    for (int c = 0; c < NumChannels; c++) begin
      if (c % 13 == 0) max_lane_delay = MaxLaneDelay;
      legalize_row(c);
      commit_channel(c, 1'b0);
      max_lane_delay = c % 3;
    end
    // Both sides of the shortest code period, 255 samples, for codes of 1 to 127 chips: the
    // fastest word that gives at least 255 samples, one word below it and one word above.
    // Longer codes cannot be short, because a word of half a chip per sample is refused.
    begin
      int unsigned lengths[5] = '{1, 2, 17, 64, 127};
      int unsigned refused_before;
      refused_before = commits_refused;
      foreach (lengths[n]) begin
        for (int side = 0; side < 3; side++) begin
          chan_cfg_t row;
          logic [19*32-1:0] padded;
          int unsigned chan;
          chan = (n * 17 + side * 5) % NumChannels;
          row = shadow_ref[chan];
          row.code.len_m1 = CHIP_W'(lengths[n] - 1);
          row.start_chip = '0;
          row.load_freq = 1'b1;
          row.code_freq = 32'((longint'(lengths[n]) << 32) / MinPeriod);
          if (side == 0) row.code_freq = row.code_freq - 1;
          if (side == 2) row.code_freq = row.code_freq + 1;
          padded = (19 * 32)'(row);
          for (int w = 0; w < 19; w++) shadow_write(chan, w, padded[w*32+:32], 4'hF);
          check(period_short(row) == (side == 2), $sformatf(
                "%0d chips at rate %08h: model says short %0b", lengths[n], row.code_freq,
                period_short(row)));
          commit_channel(chan, 1'b0);
        end
      end
      check(commits_refused - refused_before == 5, $sformatf(
            "%0d short codes refused at the period bound, expected 5",
            commits_refused - refused_before));
    end

    // Commits without load_freq on both sides of 255 chips, each at a word that passes the
    // period test, and the same short codes with load_freq set. The 25-chip word gives a period
    // just above 255 samples, and the 254-chip word is the fastest one a commit accepts.
    begin
      static int unsigned lengths[4] = '{1, 25, 254, 255};
      static logic [31:0] words[4] = '{32'd0, 32'd421_075_225, 32'h7FFF_FFFF, 32'h7FFF_FFFF};
      int unsigned refused_before;
      refused_before = commits_refused;
      foreach (lengths[n]) begin
        for (int load = 0; load < 2; load++) begin
          chan_cfg_t row;
          logic [19*32-1:0] padded;
          int unsigned chan;
          chan = (n * 23 + load * 11 + 3) % NumChannels;
          row = shadow_ref[chan];
          row.code.len_m1 = CHIP_W'(lengths[n] - 1);
          row.start_chip = CHIP_W'(lengths[n] - 1);
          row.code_freq = words[n];
          row.load_freq = load[0];
          padded = (19 * 32)'(row);
          for (int w = 0; w < 19; w++) shadow_write(chan, w, padded[w*32+:32], 4'hF);
          check(!period_short(row) && kept_word_short(row) == (load == 0 && n < 3), $sformatf(
                "%0d chips at rate %08h with load_freq %0d: model says short %0b, %0b", lengths[n],
                row.code_freq, load, period_short(row), kept_word_short(row)));
          commit_channel(chan, 1'b0);
        end
      end
      check(commits_refused - refused_before == 3, $sformatf(
            "%0d commits without load_freq refused around 255 chips, expected 3",
            commits_refused - refused_before));
    end

    // strobes on COMMIT: the command byte left out reads as a plain commit
    begin
      logic [31:0] rdata;
      logic        err;
      int unsigned taken_before;
      // the row left by the random writes may hold a start chip past the code, which is refused
      legalize_row(5);
      taken_before = commits_taken.size();
      reg_access(1'b1, Commit, 32'h0000_0105, 4'b0001, rdata, err);
      check(!err && commits_taken.size() == taken_before + 1 &&
            commits_taken[taken_before].commit.cmd == CmdCommit &&
            commits_taken[taken_before].commit.slot == 5 && commits_taken[taken_before].lane == 0,
            "COMMIT with only byte 0 strobed");
    end

    // status registers
    for (int k = 0; k < 3; k++) begin
      randomize_status();
      for (int c = 0; c < NumChannels; c++) begin
        slot_status_t st;
        st = slot_status[c/SLOTS][c%SLOTS];
        read_reg(StatusBase + 20'(4 * c), value);
        check(value == {15'h0, st.commit_pending, st.gen, 6'h0, st.state},
              $sformatf("status of channel %0d: %08h", c, value));
      end
    end

    // host slews, across the 2^24 index carry as well
    for (int k = 0; k < 150; k++) begin
      randomize_status();
      slew_channel($urandom_range(NumChannels - 1), $urandom_range(1), $urandom());
    end

    // lane event counters and interrupts, long enough for each counter to carry into its upper half
    events_on = 1'b1;
    repeat (100000) @(posedge clk);
    @(negedge clk);
    events_on = 1'b0;
    repeat (3) @(posedge clk);
    read_reg(LateStart, value);
    check(value == event_counts[0], $sformatf("LATE_START %0d, expected %0d", value,
                                              event_counts[0]));
    read_reg(DumpOverflow, value);
    check(value == event_counts[1], $sformatf("DUMP_OVERFLOW %0d, expected %0d", value,
                                              event_counts[1]));
    read_reg(Discarded, value);
    check(value == event_counts[2], $sformatf("DISCARDED %0d, expected %0d", value,
                                              event_counts[2]));
    read_reg(LateUpdate, value);
    check(value == event_counts[3], $sformatf("LATE_UPDATE %0d, expected %0d", value,
                                              event_counts[3]));
    read_reg(Refused, value);
    check(value == event_counts[4], $sformatf("REFUSED %0d, expected %0d", value,
                                              event_counts[4]));
    for (int k = 0; k < 5; k++) begin
      check(event_counts[k] > 65536, $sformatf("counter %0d reached only %0d", k, event_counts[k]));
    end
    check(irq_seen[0] == irq_expected[0] && irq_seen[1] == irq_expected[1] &&
          irq_seen[2] == irq_expected[2], $sformatf("interrupt cycles %0d %0d %0d, expected %0d %0d %0d",
          irq_seen[0], irq_seen[1], irq_seen[2], irq_expected[0], irq_expected[1],
          irq_expected[2]));

    // each counter shows an event of cycle e to a read served in e + 2 and not in e + 1
    for (int k = 0; k < 5; k++) begin
      for (int delay = 1; delay <= 2; delay++) begin
        int unsigned lane;
        lane = (k + delay) % NumLanes;
        event_read_after(k, lane, delay, value);
        check(value == event_counts[k] - 1 + (delay - 1), $sformatf(
              "counter %0d read %0d cycles after an event of lane %0d: %0d, expected %0d", k,
              delay, lane, value, event_counts[k] - 1 + (delay - 1)));
      end
    end

    // reset in mid commit: the lane never sees ready taken, rows and counters clear
    max_lane_delay = MaxLaneDelay;
    @(negedge clk);
    req.valid = 1'b1;
    req.write = 1'b1;
    req.addr  = Commit;
    req.wdata = 32'd30;
    req.wstrb = 4'hF;
    wait (commit_valid != '0);
    @(negedge clk);
    rst_n = 1'b0;
    req = '0;
    #0.2;
    check(commit_valid == '0 && !upd_valid && !rsp.ready, "ports idle in reset");
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    clear_shadow_ref();
    event_counts = '{0, 0, 0, 0, 0};
    commits_taken.delete();
    read_reg(LateStart, value);
    check(value == 0, "counter after reset");
    shadow_check(30, 2);
    shadow_check(83, 18);
    shadow_write(30, 2, 32'h1234_5678, 4'hF);
    // load_freq alone in word 4, because the one-chip code of a cleared row needs it
    shadow_write(30, 4, 32'h8000_0000, 4'hF);
    commit_channel(30, 1'b0);

    $display("%0d commits (%0d refused) and %0d slews checked, longest COMMIT answer %0d cycles",
             commits_checked, commits_refused, updates_taken.size(), longest_commit);
    check(commits_refused > 5 && commits_refused < commits_checked / 2,
          "both refused and accepted commits were exercised");
    wait (sweep_done);
    passed += sweep_passed;
    failed += sweep_failed;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
