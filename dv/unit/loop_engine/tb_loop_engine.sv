`timescale 1ns / 1ps

module tb_loop_engine;

  import csh_pkg::*;
  import loop_model_pkg::*;

  localparam int unsigned NumLanes = 6;
  localparam int unsigned NumChannels = NumLanes * SLOTS;
  localparam int unsigned Watchdog = 400000;
  localparam logic [19:0] Global = 20'h2f000;
  // input queue, and the most dumps it can hold with every code period at least 255 samples
  localparam int unsigned QueueDepth = 96;
  localparam int unsigned QueueBound = 72;
  localparam int unsigned Credits = 16;
  localparam int unsigned IssueToDone = 48;

  logic     clk;
  logic     rst_n;
  round_t   round;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  logic     dump_valid;
  dump_t    dump;
  logic     dump_ready;
  logic     upd_valid;
  update_t  upd;
  logic     upd_ready;
  logic     irq_late;

  csh_loop_engine #(
    .NumLanes (NumLanes)
  ) dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .round_i         (round),
    .reg_req_i       (reg_req),
    .reg_rsp_o       (reg_rsp),
    .dump_valid_i    (dump_valid),
    .dump_i          (dump),
    .dump_ready_o    (dump_ready),
    .upd_valid_o     (upd_valid),
    .upd_o           (upd),
    .upd_ready_i     (upd_ready),
    .irq_loop_late_o (irq_late)
  );

  initial clk = 1'b0;
  always #0.873 clk = !clk;

  int unsigned passed;
  int unsigned failed;
  longint      cycle;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("check failed: %s", what);
    end
  endfunction

  // rounds of 14 cycles
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      round <= '0;
    end else if (round.slot == 4'(SLOTS - 1)) begin
      round.slot  <= '0;
      round.index <= round.index + 1;
    end else begin
      round.slot <= round.slot + 1;
    end
    if (cycle > Watchdog) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // register bus
  task automatic reg_access(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int unsigned waited;
    reg_req.valid <= 1'b1;
    reg_req.write <= write;
    reg_req.addr  <= addr;
    reg_req.wdata <= wdata;
    reg_req.wstrb <= strb;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > REG_TIMEOUT) $fatal(1, "register access to %h not answered", addr);
    end while (!reg_rsp.ready);
    rdata = reg_rsp.rdata;
    err = reg_rsp.err;
    reg_req.valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic reg_write(input logic [19:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit err;
    reg_access(1'b1, addr, data, 4'hf, unused, err);
    check(!err, $sformatf("write %h answered without error", addr));
  endtask

  task automatic reg_read(input logic [19:0] addr, output logic [31:0] data);
    bit err;
    reg_access(1'b0, addr, '0, 4'h0, data, err);
    check(!err, $sformatf("read %h answered without error", addr));
  endtask

  function automatic logic [19:0] chan_addr(int unsigned c, int unsigned offset);
    return 20'h20000 + 20'(c * 'h200 + offset);
  endfunction

  // model and configuration
  loop_model model;

  task automatic configure(int unsigned c, chan_cfg_m k);
    logic [31:0] ctrl;
    model.cfg[c] = k;
    reg_write(chan_addr(c, 'h004), 32'(k.aid));
    reg_write(chan_addr(c, 'h008), 32'(k.nominal));
    for (int s = 0; s < 4; s++) begin
      for (int j = 0; j < 7; j++) begin
        reg_write(chan_addr(c, 'h100 + 'h20 * s + 4 * j), {11'd0, 5'(k.shift[s][j]), 16'(k.mant[s][j])});
      end
    end
    ctrl = ctrl_of(k);
    reg_write(chan_addr(c, 'h000), ctrl);
  endtask

  function automatic logic [31:0] ctrl_of(chan_cfg_m k);
    return {13'd0, k.long_en, 2'(k.long_set), 8'(k.bump_count), 1'b0, 2'(k.set), k.costas,
            k.code_en, 2'(k.carr_mode), k.enable};
  endfunction

  task automatic set_ctrl(int unsigned c);
    reg_write(chan_addr(c, 'h000), ctrl_of(model.cfg[c]));
  endtask

  function automatic chan_cfg_m random_cfg();
    chan_cfg_m k;
    k.enable = $urandom_range(9) != 0;
    k.carr_mode = $urandom_range(3);
    k.code_en = $urandom_range(3) != 0;
    k.costas = $urandom_range(1);
    k.set = $urandom_range(3);
    k.long_en = $urandom_range(1);
    k.long_set = $urandom_range(3);
    k.bump_count = $urandom_range(3) == 0 ? 0 : $urandom_range(1, 6);
    k.aid = $urandom_range(65535);
    k.nominal = $urandom();
    for (int s = 0; s < 4; s++) begin
      for (int j = 0; j < 7; j++) begin
        k.mant[s][j] = $urandom_range(65535);
        k.shift[s][j] = $urandom_range(31);
      end
    end
    return k;
  endfunction

  // dump source and update scoreboard
  dump_t       dump_q[$];
  update_t     expect_q[$];
  int unsigned send_percent;
  int unsigned ready_percent;
  int unsigned model_updates;
  int unsigned model_skips;
  int unsigned model_jumps;
  int          worst_slack;
  int unsigned late_seen;
  int unsigned updates_seen;

  // what the model says of each dump, in the order of the dump queue
  typedef struct {
    int unsigned chan;
    bit          truncated;
    bit          sends;
  } dump_meta_t;

  dump_meta_t meta_q[$];
  dump_meta_t forward_meta;
  bit         worst_arbiter;
  int unsigned offer_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      dump_valid <= 1'b0;
    end else begin
      if (dump_valid && dump_ready) begin
        void'(dump_q.pop_front());
      end
      if (dump_valid && !dump_ready) begin
        dump_valid <= 1'b1;
      end else if (dump_q.size() > 0 && $urandom_range(99) < send_percent) begin
        dump_valid <= 1'b1;
        dump <= dump_q[0];
      end else begin
        dump_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      upd_ready <= 1'b0;
    end else begin
      // The worst share the update arbiter gives the engine: the three other sources are
      // granted first whenever the engine offers, so each record waits three cycles.
      if (upd_valid && !upd_ready) offer_wait = offer_wait + 1;
      else offer_wait = 0;
      if (worst_arbiter) upd_ready <= offer_wait == 3;
      else upd_ready <= $urandom_range(99) < ready_percent;
      if (upd_valid && upd_ready) begin
        int slack;
        if ($test$plusargs("debug")) $display("%0t update ch %0d %p", $time, upd.chan, upd);
        updates_seen++;
        slack = int'($signed(upd.apply_index - round.index));
        if (slack < worst_slack) worst_slack = slack;
        if (slack < 16) late_seen++;
        if (expect_q.size() == 0) begin
          check(1'b0, $sformatf("unexpected update for channel %0d", upd.chan));
        end else begin
          update_t e;
          e = expect_q.pop_front();
          check(upd == e, $sformatf("update channel %0d gen %0d: got %p, expected %p", upd.chan,
                                    upd.gen, upd, e));
        end
      end
    end
  end

  task automatic send(dump_t d);
    update_t u;
    bit sends;
    sends = model.run(d, u);
    if ($test$plusargs("debug")) begin
      $display("%0t dump ch %0d flags %b en %0d mode %0d code %0d bump %0d -> %0d ep %0d ef %0d ec %0d",
               $time, d.chan, d.flags, model.cfg[d.chan].enable, model.cfg[d.chan].carr_mode,
               model.cfg[d.chan].code_en, model.cfg[d.chan].bump_count, sends, model.last_disc.phase,
               model.last_disc.freq, model.last_disc.code);
    end
    if (sends) begin
      expect_q.push_back(u);
      model_updates++;
      if (u.code_slew_vld) model_jumps++;
    end else begin
      model_skips++;
    end
    dump_q.push_back(d);
    meta_q.push_back('{chan: d.chan, truncated: d.flags.truncated, sends: sends});
  endtask

  // Forward and issue in cycles, as the interface specification gives them (Delivery of update
  // records, rules 3 and 4): cycle 0 is the first cycle after the reset is released.
  typedef struct {
    int unsigned chan;
    bit          truncated;
    bit          sends;
    longint      forward;
    longint      issue;
    bit          granted;
    longint      grant;
  } flight_t;

  flight_t     waiting_q[$];
  flight_t     issued_q[$];
  event        skip_issued;
  longint      since_reset;
  int unsigned rule_errors;
  int unsigned held_forwards;
  int unsigned truncated_overtakes;
  int unsigned issues_seen;

  function automatic bit holds_credit(flight_t f, longint t);
    if (t < f.issue + 1) return 0;
    if (!f.sends) return t <= f.issue + IssueToDone;
    return !f.granted || t <= f.grant;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      since_reset = 0;
    end else begin
      longint t;
      int unsigned credits;
      bit want_issue;
      bit channel_busy;
      bit want_ready;
      t = since_reset;

      // rule 3: forwarded before t and not issued before t
      want_ready = t >= 1 && waiting_q.size() < QueueDepth;
      if (dump_ready !== want_ready) begin
        rule_errors++;
        if (rule_errors < 10) $error("cycle %0d: dump_ready %b, rule 3 gives %b with %0d waiting", t,
                                     dump_ready, want_ready, waiting_q.size());
      end
      if (dump_valid && !dump_ready) held_forwards++;

      // rule 4
      credits = 0;
      foreach (issued_q[n]) if (holds_credit(issued_q[n], t)) credits++;
      want_issue = 0;
      channel_busy = 0;
      if (t >= 2 && t % 2 == 0 && waiting_q.size() != 0 && t >= waiting_q[0].forward + 3 &&
          credits < Credits) begin
        foreach (issued_q[n]) begin
          if (issued_q[n].chan == waiting_q[0].chan && !issued_q[n].truncated &&
              issued_q[n].issue >= t - IssueToDone && issued_q[n].issue <= t - 1) begin
            channel_busy = 1;
          end
        end
        want_issue = waiting_q[0].truncated || !channel_busy;
      end
      if (dut.issue !== want_issue) begin
        rule_errors++;
        if (rule_errors < 10) $error("cycle %0d: issue %b, rule 4 gives %b (%0d credits held)", t,
                                     dut.issue, want_issue, credits);
      end
      if (dut.issue && waiting_q.size() != 0) begin
        flight_t f;
        f = waiting_q.pop_front();
        f.issue = t;
        if (f.truncated && channel_busy) truncated_overtakes++;
        if (!f.sends) -> skip_issued;
        issued_q.push_back(f);
        issues_seen++;
      end

      // grants come in the order of issue
      if (upd_valid && upd_ready) begin
        foreach (issued_q[n]) begin
          if (issued_q[n].sends && !issued_q[n].granted) begin
            issued_q[n].granted = 1;
            issued_q[n].grant = t;
            break;
          end
        end
      end
      while (issued_q.size() != 0 && t > issued_q[0].issue + 2 * IssueToDone &&
             (issued_q[0].granted || !issued_q[0].sends)) begin
        void'(issued_q.pop_front());
      end

      if (dump_valid && dump_ready) begin
        flight_t f;
        forward_meta = meta_q.pop_front();
        f.chan = forward_meta.chan;
        f.truncated = forward_meta.truncated;
        f.sends = forward_meta.sends;
        f.forward = t;
        f.issue = -1;
        f.granted = 0;
        f.grant = -1;
        waiting_q.push_back(f);
      end
      since_reset = t + 1;
    end
  end

  task automatic drain();
    int unsigned waited;
    waited = 0;
    while (dump_q.size() != 0 || expect_q.size() != 0 || dump_valid || upd_valid) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) $fatal(1, "drain: %0d dumps and %0d updates still waiting", dump_q.size(),
                                 expect_q.size());
    end
    repeat (60) @(posedge clk);
    check(expect_q.size() == 0 && !upd_valid, "nothing left after drain");
  endtask

  // dumps
  longint unsigned gen_of[NumChannels];
  logic [31:0]     period_of[NumChannels];

  // period count of a channel's next dump: mostly one period on, at times up to 20 or a jump
  function automatic logic [31:0] next_period(int unsigned c);
    int unsigned pick;
    pick = $urandom_range(9);
    if (pick < 5) period_of[c] += 1;
    else if (pick < 9) period_of[c] += $urandom_range(2, 20);
    else period_of[c] = $urandom();
    return period_of[c];
  endfunction

  function automatic logic [31:0] random_sum(int unsigned scale);
    longint v;
    if (scale >= 31) return $urandom();
    v = longint'($urandom_range(32'(2 ** scale))) - longint'(2 ** (scale - 1 < 0 ? 0 : scale - 1));
    return 32'(v);
  endfunction

  function automatic dump_t random_dump(int unsigned c, int unsigned flag_percent);
    dump_t d;
    int unsigned scale;
    d = '0;
    d.chan = chan_t'(c);
    d.gen = gen_t'(gen_of[c]);
    d.index = round.index;
    d.samples = 20'd40920;
    d.period_count = next_period(c);
    d.carr_freq = $urandom_range(3) == 0 ? $urandom() : 32'($signed($urandom_range(2000000)) - 1000000);
    d.code_freq = $urandom_range(3) == 0 ? $urandom() : 32'd107374182 + $urandom_range(2000);
    d.flags.truncated = $urandom_range(99) < flag_percent;
    d.flags.invalid = $urandom_range(99) < flag_percent;
    d.flags.reseed = $urandom_range(99) < flag_percent;
    d.flags.slew = $urandom_range(99) < flag_percent;
    d.flags.first = $urandom_range(99) < flag_percent;
    scale = $urandom_range(3) == 0 ? $urandom_range(32) : $urandom_range(10, 22);
    if ($urandom_range(30) == 0) scale = 0;
    for (int t = 0; t < TAPS; t++) begin
      d.acc[t].i = random_sum(scale);
      d.acc[t].q = random_sum(scale);
    end
    return d;
  endfunction

  // tap sums of a signal at code offset tau (chips) and carrier phase phi (cycles)
  function automatic dump_t shaped_dump(int unsigned c, real tau, real phi, real amp, bit boc);
    dump_t d;
    real offsets[TAPS];
    real r;
    real x;
    d = '0;
    offsets = '{0.5, 0.25, 0.0, -0.25, -0.5};
    d.chan = chan_t'(c);
    d.gen = gen_t'(gen_of[c]);
    d.index = round.index;
    period_of[c] += 1;
    d.period_count = period_of[c];
    d.carr_freq = 32'd1000;
    d.code_freq = 32'd107374182;
    for (int t = 0; t < TAPS; t++) begin
      x = tau - offsets[t];
      if (x < 0) x = -x;
      if (boc) begin
        r = x >= 1.0 ? 0.0 : (x < 0.5 ? 1.0 - 3.0 * x : x - 1.0);
      end else begin
        r = x >= 1.0 ? 0.0 : 1.0 - x;
      end
      d.acc[t].i = 32'($rtoi(amp * r * $cos(2.0 * 3.14159265358979 * phi)));
      d.acc[t].q = 32'($rtoi(amp * r * $sin(2.0 * 3.14159265358979 * phi)));
    end
    return d;
  endfunction

  // register checks
  task automatic test_registers();
    logic [31:0] data;
    bit err;
    reg_read(chan_addr(5, 'h000), data);
    check(data == 0, "control register resets to 0");
    reg_write(chan_addr(5, 'h000), 32'hffff_ffff);
    reg_read(chan_addr(5, 'h000), data);
    check(data == 32'h0007_ff7f, $sformatf("control keeps only its fields, read %h", data));
    reg_access(1'b1, chan_addr(5, 'h000), 32'h0000_0000, 4'h1, data, err);
    reg_read(chan_addr(5, 'h000), data);
    check(data == 32'h0007_ff00, $sformatf("byte strobes respected, read %h", data));
    reg_write(chan_addr(5, 'h000), 32'h0);
    reg_write(chan_addr(7, 'h160 + 8), 32'hdead_beef);
    reg_read(chan_addr(7, 'h160 + 8), data);
    check(data == 32'h000d_beef, $sformatf("coefficient read back, read %h", data));
    reg_access(1'b1, chan_addr(7, 'h160 + 8), 32'h0000_1200, 4'h2, data, err);
    reg_read(chan_addr(7, 'h160 + 8), data);
    check(data == 32'h000d_12ef, $sformatf("coefficient byte write, read %h", data));
    reg_write(chan_addr(83, 'h008), 32'h1234_5678);
    reg_read(chan_addr(83, 'h008), data);
    check(data == 32'h1234_5678, "nominal code word read back");
    reg_access(1'b1, chan_addr(83, 'h008), 32'h00ab_00cd, 4'h4, data, err);
    reg_read(chan_addr(83, 'h008), data);
    check(data == 32'h12ab_5678, $sformatf("nominal byte write, read %h", data));
    reg_write(chan_addr(83, 'h004), 32'h1234_5678);
    reg_read(chan_addr(83, 'h004), data);
    check(data == 32'h0000_5678, "aiding scale keeps 16 bits");
    reg_access(1'b0, chan_addr(3, 'h00c), '0, 4'h0, data, err);
    check(err, "unused channel offset gives SLVERR");
    reg_access(1'b0, chan_addr(3, 'h11c), '0, 4'h0, data, err);
    check(err, "unused coefficient slot gives SLVERR");
    reg_access(1'b0, chan_addr(3, 'h180), '0, 4'h0, data, err);
    check(err, "offset past the sets gives SLVERR");
    reg_access(1'b0, chan_addr(84, 'h000), '0, 4'h0, data, err);
    check(err, "channel beyond the build gives SLVERR");
    reg_access(1'b0, 20'h20002, '0, 4'h0, data, err);
    check(err, "unaligned address gives SLVERR");
    reg_access(1'b1, Global + 'h008, 32'h1, 4'hf, data, err);
    check(err, "write to a counter gives SLVERR");
    reg_access(1'b0, Global + 'h020, '0, 4'h0, data, err);
    check(err, "unused global offset gives SLVERR");
    reg_read(Global + 'h018, data);
    check(data == 32'h0000_7fff, "SLACK_MIN resets to 0x7fff");
    reg_read(Global + 'h004, data);
    check(data == 0, "ERROR resets to 0");
  endtask


  task automatic configure_all_random();
    for (int c = 0; c < NumChannels; c++) begin
      configure(c, random_cfg());
    end
  endtask

  task automatic random_batches(int unsigned batches, int unsigned flag_percent);
    int unsigned order[NumChannels];
    int unsigned count;
    foreach (order[c]) order[c] = c;
    for (int b = 0; b < batches; b++) begin
      order.shuffle();
      count = $urandom_range(1, NumChannels);
      for (int i = 0; i < count; i++) begin
        send(random_dump(order[i], flag_percent));
      end
      drain();
      if ($urandom_range(3) == 0) begin
        int unsigned c;
        c = $urandom_range(NumChannels - 1);
        model.cfg[c].set = $urandom_range(3);
        set_ctrl(c);
      end
    end
  endtask

  // coefficient set switches on a channel that tracks a rotating phasor
  task automatic test_set_switch();
    chan_cfg_m k;
    k = random_cfg();
    k.enable = 1;
    k.carr_mode = 2;
    k.code_en = 1;
    k.costas = 0;
    k.bump_count = 0;
    for (int s = 0; s < 4; s++) begin
      k.mant[s] = '{17000 + 1000 * s, 24000, 24000 - 1000 * s, 30000, 20000, 50000, 30000};
      k.shift[s] = '{3 + s, 10, 15, 8, 12, 7, 14};
    end
    k.set = 0;
    configure(10, k);
    for (int n = 0; n < 60; n++) begin
      send(shaped_dump(10, 0.05 * $sin(n * 0.3), 0.02 * n, 20000.0, 1'b0));
      drain();
      if (n % 10 == 9) begin
        model.cfg[10].set = (model.cfg[10].set + 1) % 4;
        set_ctrl(10);
      end
    end
  endtask

  // The long-integration set takes over at the first dump of more than one period and gives way
  // at the first one-period dump after a loss of sync or a commit; integrators carry over.
  task automatic test_long_set();
    chan_cfg_m k;
    dump_t d;
    int unsigned want[$];
    int unsigned seen[$];
    int unsigned step;
    k = random_cfg();
    k.enable = 1;
    k.carr_mode = 2;
    k.code_en = 1;
    k.costas = 0;
    k.bump_count = 0;
    for (int s = 0; s < 4; s++) begin
      k.mant[s] = '{15000 + 3000 * s, 22000 + 500 * s, 21000 - 900 * s, 31000 - 700 * s,
                    19000 + 600 * s, 48000 - 2000 * s, 29000 + 800 * s};
      k.shift[s] = '{4 + s, 10, 15 - s, 8, 12, 7 + s, 14};
    end
    k.set = 1;
    k.long_en = 1;
    k.long_set = 3;
    configure(11, k);
    step = 0;

    // one-period dumps, then four-period dumps from the alignment on
    for (int n = 0; n < 24; n++) begin
      int unsigned periods;
      periods = n < 8 ? 1 : 4;
      d = shaped_dump(11, 0.04 * $sin(step * 0.4), 0.03 * step, 20000.0, 1'b0);
      period_of[11] += periods - 1;
      d.period_count = period_of[11];
      d.flags.reseed = n == 0;
      send(d);
      seen.push_back(model.last_set);
      want.push_back(n < 8 ? 1 : 3);
      step++;
    end

    // loss of sync: the long integration is cut after one period, then one-period dumps
    d = shaped_dump(11, 0.02, 0.03 * step, 20000.0, 1'b0);
    d.flags.truncated = 1'b1;
    send(d);
    seen.push_back(model.last_set);
    want.push_back(1);
    for (int n = 0; n < 6; n++) begin
      step++;
      send(shaped_dump(11, 0.04 * $sin(step * 0.4), 0.03 * step, 20000.0, 1'b0));
      seen.push_back(model.last_set);
      want.push_back(1);
    end

    // synced again, then a commit: a truncated dump, a long dump of the new generation that
    // re-seeds, and one-period dumps
    for (int n = 0; n < 5; n++) begin
      step++;
      d = shaped_dump(11, 0.04 * $sin(step * 0.4), 0.03 * step, 20000.0, 1'b0);
      period_of[11] += 4;
      d.period_count = period_of[11];
      send(d);
      seen.push_back(model.last_set);
      want.push_back(3);
    end
    gen_of[11]++;
    d = shaped_dump(11, 0.01, 0.03 * step, 20000.0, 1'b0);
    d.flags.truncated = 1'b1;
    d.flags.reseed = 1'b1;
    send(d);
    seen.push_back(model.last_set);
    want.push_back(1);
    step++;
    d = shaped_dump(11, 0.02, 0.03 * step, 20000.0, 1'b0);
    period_of[11] += 3;
    d.period_count = period_of[11];
    d.flags.reseed = 1'b1;
    send(d);
    seen.push_back(model.last_set);
    want.push_back(3);
    for (int n = 0; n < 4; n++) begin
      step++;
      send(shaped_dump(11, 0.04 * $sin(step * 0.4), 0.03 * step, 20000.0, 1'b0));
      seen.push_back(model.last_set);
      want.push_back(1);
    end

    // a start of tracking is one period whatever the count before it
    step++;
    d = shaped_dump(11, 0.02, 0.03 * step, 20000.0, 1'b0);
    period_of[11] = 32'd1;
    d.period_count = period_of[11];
    d.flags.first = 1'b1;
    d.flags.reseed = 1'b1;
    send(d);
    seen.push_back(model.last_set);
    want.push_back(1);

    // a dump of a disabled channel leaves the count unknown, so the next dump is short
    drain();
    model.cfg[11].enable = 0;
    set_ctrl(11);
    send(shaped_dump(11, 0.0, 0.0, 20000.0, 1'b0));
    seen.push_back(model.last_set);
    want.push_back(1);
    drain();
    model.cfg[11].enable = 1;
    set_ctrl(11);
    d = shaped_dump(11, 0.02, 0.03 * step, 20000.0, 1'b0);
    period_of[11] += 5;
    d.period_count = period_of[11];
    send(d);
    seen.push_back(model.last_set);
    want.push_back(1);
    step++;
    d = shaped_dump(11, 0.02, 0.03 * step, 20000.0, 1'b0);
    period_of[11] += 5;
    d.period_count = period_of[11];
    send(d);
    seen.push_back(model.last_set);
    want.push_back(3);

    // with the switch off every dump takes SET
    drain();
    model.cfg[11].long_en = 0;
    set_ctrl(11);
    d = shaped_dump(11, 0.02, 0.03 * step, 20000.0, 1'b0);
    period_of[11] += 5;
    d.period_count = period_of[11];
    send(d);
    seen.push_back(model.last_set);
    want.push_back(1);
    drain();

    check(seen.size() == want.size(), "one set per dump");
    foreach (want[n]) begin
      check(seen[n] == want[n], $sformatf("dump %0d of the long-set case took set %0d, expected %0d",
                                          n, seen[n], want[n]));
    end
  endtask

  // a truncated dump keeps the reseed for the next full dump
  task automatic test_reseed();
    dump_t d;
    chan_cfg_m k;
    k = random_cfg();
    k.enable = 1;
    k.carr_mode = 1;
    k.code_en = 1;
    configure(20, k);
    for (int n = 0; n < 6; n++) begin
      d = shaped_dump(20, 0.1, 0.05 * n, 15000.0, 1'b0);
      d.carr_freq = 32'd5000 + 32'(n);
      d.flags.reseed = n == 0 || n == 3 || n == 4;
      d.flags.truncated = n == 3;
      d.flags.invalid = n == 5;
      send(d);
      drain();
    end
  endtask

  // bump-jump from side peaks of a boc signal on both sides
  task automatic test_bump_jump();
    chan_cfg_m k;
    int unsigned jumps_before;
    k = random_cfg();
    k.enable = 1;
    k.carr_mode = 1;
    k.code_en = 1;
    k.bump_count = 4;
    configure(30, k);
    jumps_before = model_jumps;
    // the counter keeps its value from the random traffic before, so the first dump re-seeds it
    for (int n = 0; n < 12; n++) begin
      dump_t d;
      d = shaped_dump(30, 0.5, 0.0, 30000.0, 1'b1);
      d.flags.reseed = n == 0;
      send(d);
    end
    for (int n = 0; n < 12; n++) begin
      send(shaped_dump(30, -0.5, 0.0, 30000.0, 1'b1));
    end
    drain();
    check(model_jumps - jumps_before == 6, $sformatf("six slews from side peaks, model saw %0d",
                                                     model_jumps - jumps_before));
  endtask

  // every channel dumps in one round, one dump per cycle
  task automatic test_burst(int unsigned ready, output int margin);
    logic [31:0] data;
    for (int c = 0; c < NumChannels; c++) begin
      chan_cfg_m k;
      k = random_cfg();
      k.enable = 1;
      k.carr_mode = 2;
      k.code_en = 1;
      configure(c, k);
    end
    reg_write(Global + 'h018, 0);
    reg_write(Global + 'h01c, 0);
    worst_slack = 1 << 30;
    send_percent = 100;
    ready_percent = ready;
    while (round.slot != 0) @(posedge clk);
    for (int c = 0; c < NumChannels; c++) begin
      send(random_dump(c, 0));
    end
    drain();
    margin = worst_slack - 16;
    reg_read(Global + 'h018, data);
    check(int'($signed(data[15:0])) == worst_slack, $sformatf("SLACK_MIN %0d matches the measured %0d",
                                                       $signed(data[15:0]), worst_slack));
    reg_read(Global + 'h01c, data);
    check(data <= QueueBound && data >= 1, $sformatf("queue peak %0d within %0d", data, QueueBound));
    $display("burst of %0d dumps, ready %0d%%: worst slack %0d rounds, margin %0d rounds, queue peak %0d",
             NumChannels, ready, worst_slack, margin, data);
  endtask

  // The worst burst: every channel's epoch dump and a disable-now dump every seventh cycle, one
  // dump per cycle, each disable-now six cycles after its channel's epoch dump, with the engine
  // granted the update port only after three other sources each time it offers.
  task automatic test_worst_burst(output int unsigned peak, output int margin);
    logic [31:0] data;
    int unsigned order[NumChannels];
    int unsigned placed[$];
    int unsigned next;
    int unsigned held_before;
    for (int c = 0; c < NumChannels; c++) begin
      chan_cfg_m k;
      k = random_cfg();
      k.enable = 1;
      k.carr_mode = 2;
      k.code_en = 1;
      configure(c, k);
    end
    reg_write(Global + 'h01c, 0);
    worst_slack = 1 << 30;
    foreach (order[c]) order[c] = c;
    order.shuffle();
    send_percent = 100;
    worst_arbiter = 1;
    held_before = held_forwards;
    next = 0;
    for (int p = 0; p < NumChannels + NumChannels / 6; p++) begin
      dump_t d;
      if (p % 7 == 6) begin
        d = random_dump(placed[p - 6 - (p / 7)], 0);
        d.flags.truncated = 1'b1;
      end else begin
        d = random_dump(order[next], 0);
        placed.push_back(order[next]);
        next++;
      end
      send(d);
    end
    drain();
    worst_arbiter = 0;
    reg_read(Global + 'h01c, data);
    peak = data;
    margin = worst_slack - 16;
    check(held_forwards == held_before, $sformatf("worst burst: %0d forwards held",
                                                  held_forwards - held_before));
    check(peak <= QueueBound, $sformatf("worst burst: queue peak %0d above %0d", peak, QueueBound));
    $display("worst burst of %0d dumps: queue peak %0d of %0d, bound %0d, margin %0d rounds",
             NumChannels + NumChannels / 6, peak, QueueDepth, QueueBound, margin);
  endtask

  // A disable-now dump six cycles behind its channel's epoch dump is issued without waiting for
  // the write-back, and the next full dump then finds the prompt marked invalid.
  task automatic test_truncated_pairs();
    chan_cfg_m k;
    dump_t d;
    int unsigned overtakes_before;
    overtakes_before = truncated_overtakes;
    for (int c = 40; c < 46; c++) begin
      k = random_cfg();
      k.enable = 1;
      k.carr_mode = c % 2 == 0 ? 2 : 3;
      k.code_en = 1;
      k.bump_count = 0;
      configure(c, k);
    end
    send_percent = 100;
    ready_percent = 100;
    for (int n = 0; n < 6; n++) begin
      for (int c = 40; c < 46; c++) begin
        send(shaped_dump(c, 0.05, 0.01 * n + 0.002 * c, 18000.0, 1'b0));
        repeat (6) @(posedge clk);
        d = shaped_dump(c, 0.05, 0.01 * n + 0.002 * c + 0.1, 18000.0, 1'b0);
        d.flags.truncated = 1'b1;
        send(d);
        repeat (6) @(posedge clk);
        if (n % 2 == 1) begin
          send(shaped_dump(c, 0.04, 0.01 * n + 0.002 * c + 0.2, 18000.0, 1'b0));
          repeat (6) @(posedge clk);
        end
      end
      drain();
    end
    check(truncated_overtakes - overtakes_before >= 30, $sformatf(
          "%0d truncated dumps issued while their channel was in the pipeline",
          truncated_overtakes - overtakes_before));
  endtask

  // updates held back past their deadline are still sent and flagged
  // SKIPPED counts a dump issued in cycle i that sends no record from cycle i + 50. A read
  // started at the edge that ends cycle i is served in i + 1.
  task automatic test_skip_timing();
    chan_cfg_m k;
    logic [31:0] data;
    k = random_cfg();
    k.enable = 0;
    configure(41, k);
    for (int offset = 49; offset <= 50; offset++) begin
      int unsigned skips_before;
      skips_before = model_skips;
      send(random_dump(41, 0));
      check(model_skips == skips_before + 1, "a dump of a disabled channel sends no record");
      @(skip_issued);
      repeat (offset - 1) @(posedge clk);
      reg_read(Global + 'h00c, data);
      check(data == model_skips - (offset < 50 ? 1 : 0), $sformatf(
            "SKIPPED read %0d cycles after the issue: %0d, model %0d", offset, data,
            model_skips - (offset < 50 ? 1 : 0)));
      drain();
    end
  endtask

  task automatic test_late();
    logic [31:0] data;
    int unsigned irq_pulses;
    int unsigned late_before;
    $assertoff(0, tb_loop_engine.dut.u_out.UpdateLate);
    ready_percent = 0;
    late_before = late_seen;
    for (int c = 0; c < 4; c++) begin
      send(random_dump(c, 0));
    end
    repeat (300 * SLOTS) @(posedge clk);
    irq_pulses = 0;
    ready_percent = 100;
    fork
      begin
        repeat (200) begin
          @(posedge clk);
          if (irq_late) irq_pulses++;
        end
      end
      drain();
    join
    check(late_seen - late_before == 4, $sformatf("four late updates seen, %0d", late_seen - late_before));
    check(irq_pulses == 4, $sformatf("one late pulse each, %0d", irq_pulses));
    reg_read(Global + 'h004, data);
    check(data == 1, "ERROR.LATE set");
    reg_read(Global + 'h010, data);
    check(data == 4, $sformatf("LATE_COUNT 4, read %0d", data));
    reg_write(Global + 'h004, 1);
    reg_read(Global + 'h004, data);
    check(data == 0, "ERROR.LATE cleared by a write of 1");
    $asserton(0, tb_loop_engine.dut.u_out.UpdateLate);
  endtask

  initial begin
    logic [31:0] data;
    int margin_full;
    int margin_slow;
    int unsigned worst_peak;
    int margin_worst;
    passed = 0;
    failed = 0;
    cycle = 0;
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    reg_req = '0;
    send_percent = 100;
    ready_percent = 100;
    model_updates = 0;
    model_skips = 0;
    model_jumps = 0;
    late_seen = 0;
    updates_seen = 0;
    worst_slack = 1 << 30;
    worst_arbiter = 0;
    offer_wait = 0;
    rule_errors = 0;
    held_forwards = 0;
    truncated_overtakes = 0;
    issues_seen = 0;
    foreach (gen_of[c]) gen_of[c] = $urandom_range(255);
    foreach (period_of[c]) period_of[c] = $urandom();
    model = new(NumChannels);
    repeat (5) @(posedge clk);
    check(!dump_ready, "no dump taken in reset");
    rst_n = 1'b1;
    @(posedge clk);

    test_registers();
    reg_write(chan_addr(5, 'h000), 32'h0);

    configure_all_random();
    send_percent = 70;
    ready_percent = 60;
    random_batches(12, 8);
    send_percent = 100;
    ready_percent = 100;
    random_batches(6, 0);

    test_set_switch();
    test_long_set();
    test_reseed();
    test_bump_jump();

    test_truncated_pairs();

    test_burst(100, margin_full);
    test_burst(30, margin_slow);
    test_worst_burst(worst_peak, margin_worst);
    check(late_seen == 0, "no update late in normal operation");

    reg_read(Global + 'h008, data);
    check(data == model_updates, $sformatf("UPDATES %0d, model %0d", data, model_updates));
    reg_read(Global + 'h00c, data);
    check(data == model_skips, $sformatf("SKIPPED %0d, model %0d", data, model_skips));
    reg_read(Global + 'h014, data);
    check(data == model_jumps, $sformatf("JUMPS %0d, model %0d", data, model_jumps));

    test_skip_timing();

    check(held_forwards == 0, $sformatf("%0d forwards held before the held-port case", held_forwards));
    test_late();
    check(rule_errors == 0, $sformatf("%0d cycles differ from the forward and issue rules",
                                      rule_errors));
    check(issues_seen == model_updates + model_skips, $sformatf(
          "%0d issues followed, %0d dumps sent", issues_seen, model_updates + model_skips));

    $display("%0d updates compared, %0d skipped dumps, %0d slews", updates_seen, model_skips,
             model_jumps);
    $display("worst-case margin over the T_apply deadline: %0d rounds (all ready), %0d rounds (30%% ready)",
             margin_full, margin_slow);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
