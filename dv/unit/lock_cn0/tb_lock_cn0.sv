module tb_lock_cn0;
  import csh_pkg::*;

  localparam int unsigned NumLanes = 6;
  localparam int unsigned NumChannels = NumLanes * SLOTS;
  localparam int unsigned FifoDepth = 128;
  localparam int unsigned MinSpacing = 28;
  localparam longint unsigned WatchdogCycles = 3_000_000;
  localparam real SampleRate = 40.92e6;
  localparam real NoisePerSample = 50.0;

  logic     clk = 1'b0;
  logic     rst_n;
  round_t   round;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  logic     dump_valid;
  dump_t    dump;
  logic     dump_sync;
  logic     dump_ready;
  logic     upd_valid;
  update_t  upd;
  logic     upd_ready;
  logic     irq_lock_change;

  always #0.873ns clk = ~clk;

  csh_lock_cn0 #(
    .NumLanes (NumLanes)
  ) u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .round_i           (round),
    .reg_req_i         (reg_req),
    .reg_rsp_o         (reg_rsp),
    .dump_valid_i      (dump_valid),
    .dump_i            (dump),
    .dump_sync_i       (dump_sync),
    .dump_ready_o      (dump_ready),
    .upd_valid_o       (upd_valid),
    .upd_o             (upd),
    .upd_ready_i       (upd_ready),
    .irq_lock_change_o (irq_lock_change)
  );

  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // register copies used by the model
  int unsigned reg_window_log2 = 5;
  int unsigned reg_lock_count = 3;
  int unsigned reg_cn0_thresh = 'h1C00;
  int unsigned reg_carr_thresh = 64;
  int unsigned reg_freq_thresh = 64;

  // model of the lock and C/N0 chapter
  typedef struct {
    int          n;
    int          k;
    int          sh;
    longint      si;
    longint      sq;
    longint      ns;
    longint      fc;
    longint      fd;
    longint      ip;
    longint      qp;
    bit          prev;
  } window_m;

  typedef struct {
    int unsigned cn0;
    int unsigned count[3];
    bit          flag[3];
    bit          sync;
  } report_m;

  typedef struct {
    int unsigned chan;
    int unsigned gen;
    longint unsigned apply_index;
    int unsigned cn0;
    bit [3:0]    lock;
    bit          change;
  } record_m;

  window_m     win[NumChannels];
  report_m     rep[NumChannels];
  bit          known[NumChannels];
  record_m     expected[$];
  int unsigned table_value[256];
  int unsigned model_skipped = 0;
  int unsigned model_updates = 0;
  int unsigned model_changes = 0;
  int unsigned model_replaced = 0;
  int unsigned hit_full_scale = 0;
  int unsigned hit_no_signal = 0;
  int unsigned hit_restart_record = 0;
  int unsigned hit_window[8] = '{default: 0};

  function automatic int msb(longint unsigned x);
    int position;
    position = 0;
    for (int b = 0; b < 64; b++) begin
      if (x[b]) position = b;
    end
    return position;
  endfunction

  function automatic longint log_fixed(longint unsigned x);
    int e;
    longint unsigned j;
    e = msb(x);
    j = ((x << 8) >> e) - 256;
    return longint'(e) * 65536 + table_value[j];
  endfunction

  function automatic longint sat16(longint x);
    if (x > 32767) return 32767;
    if (x < -32767) return -32767;
    return x;
  endfunction

  function automatic int unsigned step_count(int unsigned c, int unsigned limit, bit pass);
    int unsigned held;
    held = c > limit ? limit : c;
    if (pass) return held == limit ? limit : held + 1;
    return held == 0 ? 0 : held - 1;
  endfunction

  // the dump manager's sync flag rides with each dump and is reported by the window it completes
  function automatic void model_dump(dump_t d, bit sync);
    int c;
    bit restart;
    bit skip;
    bit complete;
    bit [3:0] old_lock;
    record_m rec;
    c = d.chan;
    restart = d.flags.first || d.flags.reseed || !known[c];
    skip = d.flags.truncated || d.flags.invalid;
    complete = 1'b0;
    old_lock = {rep[c].sync, rep[c].flag[2], rep[c].flag[1], rep[c].flag[0]};
    known[c] = 1'b1;
    if (restart) begin
      win[c] = '{default: 0};
      rep[c] = '{cn0: 0, count: '{0, 0, 0}, flag: '{0, 0, 0}, sync: 0};
    end
    if (skip) begin
      model_skipped++;
      win[c].prev = 1'b0;
    end else begin
      longint i;
      longint q;
      if (win[c].n == 0) begin
        win[c].sh = msb(d.samples) / 2;
        win[c].k = reg_window_log2;
      end
      i = sat16(longint'(d.acc[TapP].i) >>> win[c].sh);
      q = sat16(longint'(d.acc[TapP].q) >>> win[c].sh);
      if (win[c].prev) begin
        longint dot_product;
        longint cross_product;
        dot_product = win[c].ip * i + win[c].qp * q;
        cross_product = win[c].ip * q - win[c].qp * i;
        win[c].fc += dot_product >= 0 ? cross_product : -cross_product;
        win[c].fd += dot_product >= 0 ? dot_product : -dot_product;
      end
      win[c].n++;
      win[c].si += i * i;
      win[c].sq += q * q;
      win[c].ns += d.samples;
      win[c].ip = i;
      win[c].qp = q;
      win[c].prev = 1'b1;
      if (win[c].n == (1 << win[c].k)) begin
        longint cn0;
        bit pass[3];
        complete = 1'b1;
        hit_window[win[c].k]++;
        if (win[c].si <= win[c].sq) begin
          cn0 = 0;
          hit_no_signal++;
        end else if (win[c].sq == 0) begin
          cn0 = 65535;
          hit_full_scale++;
        end else begin
          longint dl;
          dl = log_fixed(win[c].si - win[c].sq) - log_fixed(win[c].sq) -
              log_fixed(win[c].ns) + longint'(win[c].k - 1) * 65536 + 1657163;
          cn0 = (dl * 12330 + (longint'(1) << 19)) >>> 20;
          if (cn0 < 0) cn0 = 0;
          if (cn0 > 65535) cn0 = 65535;
        end
        pass[2] = cn0 >= longint'(reg_cn0_thresh);
        pass[0] = pass[2] &&
            256 * (win[c].si - win[c].sq) >= longint'(reg_carr_thresh) * (win[c].si + win[c].sq);
        pass[1] = pass[2] && win[c].fd > 0 &&
            256 * (win[c].fc < 0 ? -win[c].fc : win[c].fc) <= longint'(reg_freq_thresh) * win[c].fd;
        rep[c].cn0 = cn0;
        rep[c].sync = sync;
        for (int f = 0; f < 3; f++) begin
          rep[c].count[f] = step_count(rep[c].count[f], reg_lock_count, pass[f]);
          if (rep[c].count[f] == reg_lock_count) rep[c].flag[f] = 1'b1;
          else if (rep[c].count[f] == 0) rep[c].flag[f] = 1'b0;
        end
        win[c].n = 0;
        win[c].si = 0;
        win[c].sq = 0;
        win[c].ns = 0;
        win[c].fc = 0;
        win[c].fd = 0;
      end
    end
    if (restart && !complete) hit_restart_record++;
    if (restart || complete) begin
      rec.chan = c;
      rec.gen = d.gen;
      rec.apply_index = (d.index + T_APPLY) & 48'hffff_ffff_ffff;
      rec.cn0 = rep[c].cn0;
      rec.lock = {rep[c].sync, rep[c].flag[2], rep[c].flag[1], rep[c].flag[0]};
      rec.change = rec.lock != old_lock;
      model_updates++;
      if (rec.change) model_changes++;
      expected.push_back(rec);
    end
  endfunction

  // output checks
  int unsigned records_seen = 0;
  int unsigned irq_seen = 0;
  int unsigned cn0_log[NumChannels][$];
  bit [3:0]    lock_log[NumChannels][$];
  int unsigned ready_percent = 100;
  int unsigned ready_every = 0;
  // in the congestion case the records are collected and checked per channel afterwards
  bit          relaxed = 1'b0;
  update_t     relaxed_seen[$];

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
    if (rst_n) begin
      if (dump_ready !== 1'b1) fail("dump_ready_o is not 1");
      if (irq_lock_change) irq_seen++;
      if (upd_valid && upd_ready && relaxed) begin
        relaxed_seen.push_back(upd);
      end else if (upd_valid && upd_ready) begin
        record_m want;
        update_t golden;
        if (expected.size() == 0) begin
          fail($sformatf("unexpected update for channel %0d", upd.chan));
        end else begin
          want = expected.pop_front();
          golden = '0;
          golden.chan = want.chan;
          golden.gen = want.gen;
          golden.apply_index = want.apply_index;
          golden.cn0_vld = 1'b1;
          golden.cn0 = want.cn0;
          golden.lock_vld = 1'b1;
          golden.lock = want.lock;
          check(upd === golden, $sformatf(
              "update %0d: chan %0d gen %0d cn0 %0d lock %b apply %0d, model chan %0d gen %0d cn0 %0d lock %b apply %0d",
              records_seen, upd.chan, upd.gen, upd.cn0, upd.lock, upd.apply_index, want.chan,
              want.gen, want.cn0, want.lock, want.apply_index));
          cn0_log[upd.chan].push_back(upd.cn0);
          lock_log[upd.chan].push_back(upd.lock);
        end
        records_seen++;
      end
    end
    upd_ready <= ($urandom_range(99) < ready_percent);
    if (ready_every != 0) upd_ready <= cycle % ready_every == 0;
  end

  // register access
  task automatic reg_access(bit write, int unsigned offset, logic [31:0] wdata, logic [3:0] wstrb,
                            output logic [31:0] rdata, output bit err);
    @(negedge clk);
    reg_req = '{valid: 1'b1, write: write, addr: WIN_LOCK + REG_ADDR_W'(offset), wdata: wdata,
                 wstrb: wstrb};
    do @(negedge clk); while (!reg_rsp.ready);
    rdata = reg_rsp.rdata;
    err = reg_rsp.err;
    reg_req = '0;
  endtask

  task automatic reg_write(int unsigned offset, logic [31:0] wdata, bit expect_err = 1'b0);
    logic [31:0] rdata;
    bit err;
    reg_access(1'b1, offset, wdata, 4'hf, rdata, err);
    check(err == expect_err, $sformatf("write 0x%03x: err %0d, expected %0d", offset, err, expect_err));
  endtask

  task automatic reg_read(int unsigned offset, output logic [31:0] rdata, input bit expect_err = 1'b0);
    bit err;
    reg_access(1'b0, offset, '0, 4'h0, rdata, err);
    check(err == expect_err, $sformatf("read 0x%03x: err %0d, expected %0d", offset, err, expect_err));
  endtask

  task automatic set_window(int unsigned window_log2, int unsigned lock_count);
    reg_write('h000, (lock_count << 8) | window_log2);
    reg_window_log2 = window_log2;
    reg_lock_count = lock_count;
  endtask

  task automatic set_thresholds(int unsigned cn0, int unsigned carr, int unsigned freq);
    reg_write('h004, cn0);
    reg_write('h008, carr);
    reg_write('h00C, freq);
    reg_cn0_thresh = cn0;
    reg_carr_thresh = carr;
    reg_freq_thresh = freq;
  endtask

  // stimulus
  // testbench processes change inputs on falling edges, the design samples them on rising ones
  bit hold_for_waiting = 1'b1;

  function automatic bit record_expected(int c);
    foreach (expected[n]) if (expected[n].chan == c) return 1'b1;
    return 1'b0;
  endfunction

  // A channel's next dump waits until its last record has left, so that no record is replaced
  // in the queue and every record can be compared in order. The replacement has its own case.
  task automatic drive(dump_t d, int sync_given = -1);
    if (hold_for_waiting) begin
      while (record_expected(d.chan)) begin
        dump_valid = 1'b0;
        dump = 'x;
        @(negedge clk);
      end
    end
    begin
      bit sync;
      sync = sync_given < 0 ? $urandom_range(3) == 0 : sync_given != 0;
      model_dump(d, sync);
      dump_sync = sync;
    end
    dump = d;
    dump_valid = 1'b1;
    @(negedge clk);
  endtask

  task automatic idle(int unsigned cycles);
    dump_valid = 1'b0;
    dump = 'x;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic drain();
    int unsigned guard;
    guard = 0;
    idle(16);
    while (expected.size() != 0 && guard < 100_000) begin
      @(negedge clk);
      guard++;
    end
    check(expected.size() == 0, $sformatf("%0d updates never came out", expected.size()));
    idle(4);
  endtask

  // wait until a burst of this size fits the update FIFO
  task automatic wait_room(int unsigned burst);
    dump_valid = 1'b0;
    while (expected.size() + burst > FifoDepth - 8) @(negedge clk);
  endtask

  index_t      next_index[NumChannels];
  gen_t        chan_gen[NumChannels];

  // Noise of the random dumps, from a generator per channel (xorshift64*). The lock runs and
  // the accuracy points take their prompts from the generator files instead, so that every
  // simulator sees the same numbers there.
  longint unsigned noise_state[NumChannels];

  initial begin
    for (int c = 0; c < NumChannels; c++) noise_state[c] = 64'h9E37_79B9_7F4A_7C15 * longint'(c + 1);
  end

  function automatic real uniform_noise(int c);
    longint unsigned x;
    x = noise_state[c];
    x ^= x >> 12;
    x ^= x << 25;
    x ^= x >> 27;
    noise_state[c] = x;
    x = x * 64'h2545_F491_4F6C_DD1D;
    return (real'(x >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  function automatic real gauss(int c);
    real u1;
    real u2;
    u1 = uniform_noise(c);
    u2 = uniform_noise(c);
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.14159265358979 * u2);
  endfunction

  function automatic int clamp32(real x);
    if (x > 2147483647.0) return 32'sh7fffffff;
    if (x < -2147483648.0) return 32'sh80000000;
    return $rtoi(x);
  endfunction

  // a prompt from a given C/N0 (dB-Hz), phase error and data sign; cn0_db below 0 means noise only
  function automatic dump_t make_dump(int c, int unsigned samples, real cn0_db, real phi, int sign,
                                      dump_flags_t flags);
    dump_t d;
    real sigma;
    real amp;
    d = '0;
    sigma = NoisePerSample * $sqrt(real'(samples));
    amp = 0.0;
    if (cn0_db >= 0.0) begin
      amp = $sqrt(2.0 * sigma * sigma * (10.0 ** (cn0_db / 10.0)) * real'(samples) / SampleRate);
    end
    d.chan = chan_t'(c);
    d.gen = chan_gen[c];
    d.index = next_index[c];
    d.samples = DUMP_LEN_W'(samples);
    d.flags = flags;
    d.period_count = $urandom;
    d.acc[TapP].i = clamp32(sign * amp * $cos(phi) + sigma * gauss(c));
    d.acc[TapP].q = clamp32(sign * amp * $sin(phi) + sigma * gauss(c));
    for (int t = 0; t < TAPS; t++) begin
      if (t != TapP) begin
        d.acc[t].i = $urandom;
        d.acc[t].q = $urandom;
      end
    end
    next_index[c] += samples;
    return d;
  endfunction

  // random dumps for the bit-exact comparison, in bursts that keep channels 28 cycles apart
  task automatic random_bursts(int unsigned bursts, bit full, int unsigned restart_per_mille);
    int order[NumChannels];
    for (int c = 0; c < NumChannels; c++) order[c] = c;
    for (int b = 0; b < bursts; b++) begin
      int unsigned count;
      count = full ? NumChannels : $urandom_range(1, NumChannels);
      order.shuffle();
      wait_room(count);
      for (int n = 0; n < count; n++) begin
        int c;
        dump_t d;
        dump_flags_t flags;
        int unsigned samples;
        int unsigned kind;
        c = order[n];
        flags = '0;
        kind = $urandom_range(99);
        flags.truncated = $urandom_range(99) < 4;
        flags.invalid = $urandom_range(99) < 3;
        flags.first = $urandom_range(999) < restart_per_mille;
        flags.reseed = $urandom_range(999) < restart_per_mille;
        flags.slew = $urandom_range(99) < 5;
        case ($urandom_range(5))
          0: samples = $urandom_range(2, 300);
          1: samples = $urandom_range(1, 1_048_575);
          2: samples = 40920 * $urandom_range(1, 20);
          default: samples = 40920 + $urandom_range(0, 2) - 1;
        endcase
        if (flags.first) chan_gen[c]++;
        if (kind < 5) begin
          // extreme prompts for saturation and sign corners
          d = make_dump(c, samples, -1.0, 0.0, 1, flags);
          d.acc[TapP].i = $urandom_range(1) ? 32'sh7fffffff : 32'sh80000000;
          d.acc[TapP].q = $urandom_range(2) == 0 ? 0 : $urandom;
        end else if (kind < 10) begin
          d = make_dump(c, samples, -1.0, 0.0, 1, flags);
          d.acc[TapP].i = $urandom_range(3) - 2;
          d.acc[TapP].q = $urandom_range(1) ? 0 : ($urandom_range(3) - 2);
        end else begin
          d = make_dump(c, samples, 20.0 + 40.0 * real'($urandom_range(1000)) / 1000.0,
                        0.6 * gauss(c), $urandom_range(1) ? 1 : -1, flags);
        end
        drive(d);
        if ($urandom_range(9) == 0) idle($urandom_range(1, 3));
      end
      idle(MinSpacing + $urandom_range(0, 40));
    end
  endtask

  // register tests
  task automatic register_checks();
    logic [31:0] value;
    reg_read('h000, value);
    check(value == 32'h0000_0305, $sformatf("LOCK_CTRL reset 0x%08x", value));
    reg_read('h004, value);
    check(value == 32'h1C00, $sformatf("CN0_THRESH reset 0x%08x", value));
    reg_read('h008, value);
    check(value == 64, $sformatf("CARR_THRESH reset 0x%08x", value));
    reg_read('h00C, value);
    check(value == 64, $sformatf("FREQ_THRESH reset 0x%08x", value));
    reg_write('h000, 32'h0000_0002, 1'b1);
    reg_read('h000, value);
    check(value == 32'h0000_0305, "LOCK_CTRL changed by a refused write");
    reg_write('h010, 0, 1'b1);
    reg_write('h014, 0, 1'b1);
    reg_write('h018, 0, 1'b1);
    reg_write('h100, 0, 1'b1);
    reg_read('h01C, value, 1'b1);
    reg_read('h002, value, 1'b1);
    reg_read('h100 + 4 * NumChannels, value, 1'b1);
    reg_read('h100 + 4 * (NumChannels - 1), value);
    check(value == 0, "LOCK_STATUS reset");
    begin
      logic [31:0] rdata;
      bit err;
      // a byte write keeps the other bytes
      reg_access(1'b1, 'h004, 32'hAAAA_BB12, 4'b0001, rdata, err);
      check(!err, "byte write refused");
      reg_read('h004, value);
      check(value == 32'h1C12, $sformatf("byte write of CN0_THRESH gave 0x%08x", value));
      reg_write('h004, 'h1C00);
    end
  endtask

  task automatic compare_status();
    logic [31:0] value;
    for (int c = 0; c < NumChannels; c++) begin
      reg_read('h100 + 4 * c, value);
      check(value == {12'b0, rep[c].sync, rep[c].flag[2], rep[c].flag[1], rep[c].flag[0], 16'(rep[c].cn0)},
            $sformatf("LOCK_STATUS[%0d] 0x%08x, model cn0 %0d", c, value, rep[c].cn0));
    end
    reg_read('h010, value);
    check(value == model_updates, $sformatf("LOCK_UPDATES %0d, model %0d", value, model_updates));
    reg_read('h014, value);
    check(value == model_skipped, $sformatf("LOCK_SKIPPED %0d, model %0d", value, model_skipped));
    reg_read('h018, value);
    check(value == model_replaced, $sformatf("LOCK_LOST %0d, model %0d replaced", value,
                                             model_replaced));
    check(irq_seen == model_changes, $sformatf("%0d lock change pulses, model %0d", irq_seen,
                                               model_changes));
  endtask

  task automatic restart_all();
    dump_flags_t flags;
    flags = '0;
    flags.first = 1'b1;
    flags.truncated = 1'b1;
    for (int c = 0; c < NumChannels; c++) begin
      chan_gen[c]++;
      drive(make_dump(c, 40920, -1.0, 0.0, 1, flags));
    end
    idle(MinSpacing);
  endtask

  // core reset in the middle of a burst, then a register read in the first cycle after it
  task automatic reset_test();
    int unsigned busy_in_reset;
    int order[NumChannels];
    busy_in_reset = 0;
    for (int c = 0; c < NumChannels; c++) order[c] = c;
    order.shuffle();
    for (int n = 0; n < 40; n++) begin
      drive(make_dump(order[n], 40920, 40.0, 0.0, 1, '0));
    end
    dump_valid = 1'b0;
    rst_n = 1'b0;
    repeat (20) begin
      @(negedge clk);
      if (upd_valid || irq_lock_change || reg_rsp.ready) busy_in_reset++;
    end
    check(busy_in_reset == 0, $sformatf("%0d cycles of outputs in reset", busy_in_reset));
    // the model starts over with the design
    expected.delete();
    foreach (known[c]) begin
      known[c] = 1'b0;
      win[c] = '{default: 0};
      rep[c] = '{cn0: 0, count: '{0, 0, 0}, flag: '{0, 0, 0}, sync: 0};
    end
    model_updates = 0;
    model_skipped = 0;
    model_changes = 0;
    model_replaced = 0;
    irq_seen = 0;
    reg_window_log2 = 5;
    reg_lock_count = 3;
    reg_cn0_thresh = 'h1C00;
    reg_carr_thresh = 64;
    reg_freq_thresh = 64;
    reg_req = '{valid: 1'b1, write: 1'b0, addr: WIN_LOCK, wdata: '0, wstrb: '0};
    rst_n = 1'b1;
    do @(negedge clk); while (!reg_rsp.ready);
    check(!reg_rsp.err && reg_rsp.rdata == 32'h0000_0305, $sformatf(
          "first read after reset: err %0d data 0x%08x", reg_rsp.err, reg_rsp.rdata));
    reg_req = '0;
    idle(MinSpacing);
    random_bursts(30, 1'b0, 10);
    drain();
    compare_status();
  endtask

  function automatic void clear_logs();
    for (int c = 0; c < NumChannels; c++) begin
      cn0_log[c].delete();
      lock_log[c].delete();
    end
  endfunction

  function automatic dump_t file_dump(int c, int prompt_i, int prompt_q);
    dump_t d;
    d = make_dump(c, 40920, -1.0, 0.0, 1, '0);
    d.acc[TapP].i = prompt_i;
    d.acc[TapP].q = prompt_q;
    return d;
  endfunction

  function automatic void expect_word(int fd, string word, string file);
    string seen;
    if ($fscanf(fd, "%s", seen) != 1 || seen != word) begin
      $fatal(1, "%s: expected %s, read %s", file, word, seen);
    end
  endfunction

  // rounds of one dump per channel from a generator file, each line channel, prompt and sync
  task automatic drive_rounds(int fd, int unsigned rounds, string file);
    for (int r = 0; r < rounds; r++) begin
      wait_room(NumChannels);
      for (int n = 0; n < NumChannels; n++) begin
        int c;
        int prompt_i;
        int prompt_q;
        int sync;
        if ($fscanf(fd, "%d %d %d %d", c, prompt_i, prompt_q, sync) != 4 || c < 0 ||
            c >= NumChannels) begin
          $fatal(1, "%s: bad dump line in round %0d", file, r);
        end
        drive(file_dump(c, prompt_i, prompt_q), sync);
      end
      idle(MinSpacing);
    end
  endtask

  // Lock flags over independent runs of noise alone, a locked signal, a frequency error, a
  // locked signal and noise alone, every record compared with the generator's own computation.
  task automatic lock_runs();
    int fd;
    int runs;
    int segments;
    string rest;
    fd = $fopen("lock_runs.txt", "r");
    if (fd == 0) $fatal(1, "lock_runs.txt missing");
    if ($fscanf(fd, "%d %d", runs, segments) != 2 || runs < 1 || segments < 1) begin
      $fatal(1, "lock_runs.txt: no run and segment count");
    end
    ready_percent = 100;
    set_window(4, 3);
    set_thresholds('h1C00, 64, 64);
    for (int run = 0; run < runs; run++) begin
      int run_number;
      expect_word(fd, "run", "lock_runs.txt");
      if ($fscanf(fd, "%d", run_number) != 1 || run_number != run) begin
        $fatal(1, "lock_runs.txt: run %0d out of place", run);
      end
      restart_all();
      drain();
      for (int segment = 0; segment < segments; segment++) begin
        string name;
        int rounds;
        int unsigned matched;
        int unsigned flagged;
        expect_word(fd, "segment", "lock_runs.txt");
        if ($fscanf(fd, "%s %d", name, rounds) != 2) $fatal(1, "lock_runs.txt: bad segment");
        clear_logs();
        drive_rounds(fd, rounds, "lock_runs.txt");
        drain();
        expect_word(fd, "expect", "lock_runs.txt");
        matched = 0;
        flagged = 0;
        for (int n = 0; n < NumChannels; n++) begin
          int c;
          int windows;
          int unsigned bad;
          bad = 0;
          if ($fscanf(fd, "%d %d", c, windows) != 2 || c < 0 || c >= NumChannels || windows < 1) begin
            $fatal(1, "lock_runs.txt: bad expectation line");
          end
          for (int w = 0; w < windows; w++) begin
            int cn0;
            int lock;
            if ($fscanf(fd, "%d %d", cn0, lock) != 2) $fatal(1, "lock_runs.txt: short expectation");
            if (w >= cn0_log[c].size() || cn0_log[c][w] != cn0 || lock_log[c][w] != 4'(lock)) begin
              if (bad == 0 && w < cn0_log[c].size()) begin
                $display("run %0d %s channel %0d window %0d: cn0 %0d lock %b, computed %0d %b", run,
                         name, c, w, cn0_log[c][w], lock_log[c][w], cn0, 4'(lock));
              end
              bad++;
            end
          end
          check(bad == 0 && cn0_log[c].size() == windows, $sformatf(
                "run %0d %s: channel %0d has %0d records, computed %0d, %0d differ", run, name, c,
                cn0_log[c].size(), windows, bad));
          if (bad == 0) matched++;
          if (windows != 0 && cn0_log[c].size() != 0 && lock_log[c][$][2:0] != 3'b000) flagged++;
        end
        $display("lock run %0d, %s: %0d of %0d channels as computed, %0d with a lock flag at the end",
                 run, name, matched, NumChannels, flagged);
      end
    end
    check($fscanf(fd, "%s", rest) != 1, "lock_runs.txt: lines left over");
    $fclose(fd);
  endtask

  // C/N0 accuracy: every window against the generator's exact value and its floating-point
  // estimate of the same sums, within the bound that the table and the rounding allow
  task automatic accuracy_points();
    int fd;
    int points;
    string rest;
    fd = $fopen("accuracy.txt", "r");
    if (fd == 0) $fatal(1, "accuracy.txt missing");
    if ($fscanf(fd, "%d", points) != 1 || points < 1) $fatal(1, "accuracy.txt: no point count");
    ready_percent = 100;
    for (int p = 0; p < points; p++) begin
      int true_cn0;
      int window_log2;
      int rounds;
      int bound_micro;
      int raw_mean_micro;
      int raw_spread_micro;
      int ideal_mean_micro;
      int ideal_spread_micro;
      int ideal_windows;
      real bound;
      real unit_sum;
      real unit_sum_sq;
      real ref_sum;
      real ref_sum_sq;
      real worst;
      real unit_mean;
      real unit_spread;
      real ref_mean;
      real ref_spread;
      int unsigned n;
      int unsigned exact_bad;
      int unsigned float_bad;
      expect_word(fd, "point", "accuracy.txt");
      if ($fscanf(fd, "%d %d %d %d %d %d %d %d %d", true_cn0, window_log2, rounds, bound_micro,
                  raw_mean_micro, raw_spread_micro, ideal_mean_micro, ideal_spread_micro,
                  ideal_windows) != 9) begin
        $fatal(1, "accuracy.txt: bad point line");
      end
      bound = real'(bound_micro) * 1.0e-6;
      set_window(window_log2, 3);
      restart_all();
      drain();
      clear_logs();
      drive_rounds(fd, rounds, "accuracy.txt");
      drain();
      expect_word(fd, "expect", "accuracy.txt");
      unit_sum = 0.0;
      unit_sum_sq = 0.0;
      ref_sum = 0.0;
      ref_sum_sq = 0.0;
      worst = 0.0;
      n = 0;
      exact_bad = 0;
      float_bad = 0;
      for (int line = 0; line < NumChannels; line++) begin
        int c;
        int windows;
        if ($fscanf(fd, "%d %d", c, windows) != 2 || c < 0 || c >= NumChannels || windows < 1) begin
          $fatal(1, "accuracy.txt: bad expectation line");
        end
        check(cn0_log[c].size() == windows, $sformatf(
              "accuracy %0d dB-Hz: channel %0d has %0d records, expected %0d", true_cn0, c,
              cn0_log[c].size(), windows));
        for (int w = 0; w < windows; w++) begin
          int exact;
          int ref_micro;
          real unit;
          real ref_db;
          if ($fscanf(fd, "%d %d", exact, ref_micro) != 2) $fatal(1, "accuracy.txt: short line");
          if (w >= cn0_log[c].size()) continue;
          unit = real'(cn0_log[c][w]) / 256.0;
          ref_db = ref_micro < 0 ? 0.0 : real'(ref_micro) * 1.0e-6;
          if (cn0_log[c][w] != exact) begin
            if (exact_bad == 0) begin
              $display("accuracy %0d dB-Hz channel %0d window %0d: cn0 %0d, exact %0d", true_cn0,
                       c, w, cn0_log[c][w], exact);
            end
            exact_bad++;
          end
          // a window without signal above the noise must read 0
          if (ref_micro < 0 ? cn0_log[c][w] != 0 : (unit - ref_db > bound || ref_db - unit > bound)) begin
            if (float_bad == 0) begin
              $display("accuracy %0d dB-Hz channel %0d window %0d: %0.4f dB-Hz, floating point %0.4f",
                       true_cn0, c, w, unit, ref_db);
            end
            float_bad++;
          end
          if (unit - ref_db > worst) worst = unit - ref_db;
          if (ref_db - unit > worst) worst = ref_db - unit;
          unit_sum += unit;
          unit_sum_sq += unit * unit;
          ref_sum += ref_db;
          ref_sum_sq += ref_db * ref_db;
          n++;
        end
      end
      check(n == NumChannels * (rounds >> window_log2), $sformatf(
            "accuracy %0d dB-Hz: %0d windows compared", true_cn0, n));
      check(exact_bad == 0, $sformatf("accuracy %0d dB-Hz: %0d of %0d windows differ from the exact value",
                                      true_cn0, exact_bad, n));
      check(float_bad == 0, $sformatf(
            "accuracy %0d dB-Hz: %0d of %0d windows over %0.4f dB from the floating-point estimate",
            true_cn0, float_bad, n, bound));
      unit_mean = unit_sum / n;
      unit_spread = $sqrt(unit_sum_sq / n - unit_mean * unit_mean);
      ref_mean = ref_sum / n;
      ref_spread = $sqrt(ref_sum_sq / n - ref_mean * ref_mean);
      check(unit_mean - ref_mean <= bound && ref_mean - unit_mean <= bound, $sformatf(
            "accuracy %0d dB-Hz: mean %0.4f, floating point %0.4f", true_cn0, unit_mean, ref_mean));
      check(unit_spread - ref_spread <= bound && ref_spread - unit_spread <= bound, $sformatf(
            "accuracy %0d dB-Hz: spread %0.4f dB, floating point %0.4f dB", true_cn0, unit_spread,
            ref_spread));
      $display("accuracy: true %0d dB-Hz, window %0d, %0d windows: mean %0.3f, bias %0.3f dB, spread %0.3f dB",
               true_cn0, 1 << window_log2, n, unit_mean, unit_mean - true_cn0, unit_spread);
      $display("  floating point on the same sums: mean %0.3f, spread %0.3f dB, largest difference %0.4f dB, bound %0.4f dB",
               ref_mean, ref_spread, worst, bound);
      $display("  floating point on the raw prompts: mean %0.3f, spread %0.3f dB; over %0d ideal windows: mean %0.3f, spread %0.3f dB",
               real'(raw_mean_micro) * 1.0e-6, real'(raw_spread_micro) * 1.0e-6, ideal_windows,
               real'(ideal_mean_micro) * 1.0e-6, real'(ideal_spread_micro) * 1.0e-6);
    end
    check($fscanf(fd, "%s", rest) != 1, "accuracy.txt: lines left over");
    $fclose(fd);
  endtask

  function automatic update_t update_of(record_m r);
    update_t u;
    u = '0;
    u.chan = r.chan;
    u.gen = r.gen;
    u.apply_index = r.apply_index;
    u.cn0_vld = 1'b1;
    u.cn0 = r.cn0;
    u.lock_vld = 1'b1;
    u.lock = r.lock;
    return u;
  endfunction

  // one-dump windows on a held port: the first record is in the output register, every other
  // channel's second record replaces its first, and the first channel's second queues anew
  task automatic replacement_test();
    record_m made[$];
    record_m want[$];
    set_window(0, 3);
    restart_all();
    drain();
    ready_percent = 0;
    hold_for_waiting = 1'b0;
    idle(4);
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < NumChannels; c++) drive(make_dump(c, 40920, 45.0, 0.0, 1, '0));
      idle(MinSpacing);
    end
    idle(30);
    made = expected;
    check(made.size() == 2 * NumChannels, $sformatf("replacement case: model made %0d records",
                                                    made.size()));
    want.push_back(made[0]);
    for (int n = 1; n < NumChannels; n++) want.push_back(made[NumChannels+n]);
    want.push_back(made[NumChannels]);
    expected = want;
    model_replaced += NumChannels - 1;
    ready_percent = 100;
    drain();
    hold_for_waiting = 1'b1;
    compare_status();
    $display("replacement: %0d records made on a held port, %0d delivered", made.size(),
             want.size());
  endtask

  // one-dump windows in back-to-back bursts while the port takes one record in three: the
  // queue never holds more than one record per channel, nothing overflows, and every
  // channel's records arrive in order and end with its newest
  task automatic congestion_test(int unsigned bursts);
    record_m made[NumChannels][$];
    int unsigned seen_count;
    int unsigned made_count;
    int unsigned quiet;
    int unsigned guard;
    int order[NumChannels];
    drain();
    relaxed = 1'b1;
    relaxed_seen.delete();
    hold_for_waiting = 1'b0;
    ready_every = 3;
    for (int c = 0; c < NumChannels; c++) order[c] = c;
    for (int b = 0; b < bursts; b++) begin
      order.shuffle();
      for (int n = 0; n < NumChannels; n++) begin
        drive(make_dump(order[n], 40920, 45.0, 0.0, 1, '0));
      end
      idle(MinSpacing);
    end
    made_count = expected.size();
    foreach (expected[n]) made[expected[n].chan].push_back(expected[n]);
    expected.delete();
    quiet = 0;
    guard = 0;
    while (quiet < 20 && guard < 100_000) begin
      @(negedge clk);
      quiet = upd_valid ? 0 : quiet + 1;
      guard++;
    end
    check(quiet >= 20, "congestion: update queue never drained");
    seen_count = relaxed_seen.size();
    for (int c = 0; c < NumChannels; c++) begin
      int unsigned position;
      bit in_order;
      update_t last_seen;
      bit any;
      position = 0;
      in_order = 1'b1;
      any = 1'b0;
      foreach (relaxed_seen[n]) begin
        if (relaxed_seen[n].chan == c) begin
          any = 1'b1;
          last_seen = relaxed_seen[n];
          while (position < made[c].size() && update_of(made[c][position]) !== relaxed_seen[n]) begin
            position++;
          end
          if (position == made[c].size()) in_order = 1'b0;
          else position++;
        end
      end
      check(in_order, $sformatf("congestion: channel %0d received a record out of order or not made",
                                c));
      check(any && made[c].size() != 0 && last_seen === update_of(made[c][made[c].size()-1]),
            $sformatf("congestion: channel %0d did not end with its newest record", c));
    end
    model_replaced += made_count - seen_count;
    ready_every = 0;
    relaxed = 1'b0;
    hold_for_waiting = 1'b1;
    compare_status();
    $display("congestion: %0d records made in %0d bursts at one record in three, %0d delivered, %0d replaced",
             made_count, bursts, seen_count, made_count - seen_count);
  endtask

  // The cycles in which a dump presented in cycle 0 reads each setting (lock chapter,
  // Pipeline): WINDOW_LOG2 for the first used dump of a window, the detector thresholds and
  // LOCK_COUNT for the dump that completes it. A write acts from the cycle after its request.
  localparam int WindowReadCycle = 1;
  localparam int CarrReadCycle = 12;
  localparam int Cn0ReadCycle = 19;
  localparam int WriteActs = 1;

  function automatic bit write_seen(int request, int read_cycle);
    return request + WriteActs <= read_cycle;
  endfunction

  // A register write with its request in cycle f + request, where f is the cycle in which the
  // dump is presented. The caller has set the model's copy of the register as the rule gives it
  // for this dump.
  task automatic timed_write(int unsigned offset, logic [31:0] value, int request, dump_t d,
                             bit sync);
    fork
      begin
        repeat (2) @(negedge clk);
        drive(d, sync);
        idle(1);
      end
      begin
        logic [31:0] rdata;
        bit err;
        repeat (1 + request) @(negedge clk);
        reg_access(1'b1, offset, value, 4'hf, rdata, err);
        check(!err, $sformatf("timed write 0x%03x refused", offset));
      end
    join
  endtask

  task automatic take_cycle_test();
    dump_flags_t first;
    int          c;
    first = '0;
    first.first = 1'b1;
    c = 5;
    hold_for_waiting = 1'b0;

    // WINDOW_LOG2 from 1 to 3 with its request a cycle before, in and after the cycle of the
    // restart dump; sixteen used dumps give two windows of 8, or windows of 2 and 8 and an open one
    for (int request = -1; request <= 1; request++) begin
      drain();
      set_window(1, 1);
      set_thresholds('h1C00, 64, 64);
      chan_gen[c]++;
      reg_window_log2 = write_seen(request, WindowReadCycle) ? 3 : 1;
      timed_write('h000, (1 << 8) | 3, request, make_dump(c, 40920, 40.0, 0.0, 1, first), 1'b0);
      reg_window_log2 = 3;
      for (int n = 1; n < 16; n++) begin
        idle(60);
        drive(make_dump(c, 40920, 40.0, 0.0, 1, '0), 0);
      end
      idle(60);
      drain();
    end

    // CN0_THRESH from 0 to 0xFFFF and CARR_THRESH from 0 to 255 around their read cycles, on
    // windows of one dump with LOCK_COUNT 1, so that the flags of the dump's record show which
    // value it read
    for (int kind = 0; kind < 2; kind++) begin
      int read_cycle;
      read_cycle = kind == 0 ? Cn0ReadCycle : CarrReadCycle;
      for (int request = read_cycle - 2; request <= read_cycle; request++) begin
        drain();
        set_window(0, 1);
        set_thresholds(0, 0, 64);
        drive(make_dump(c, 40920, 45.0, 0.0, 1, '0), 0);
        idle(60);
        if (kind == 0) begin
          reg_cn0_thresh = write_seen(request, read_cycle) ? 'hFFFF : 0;
          timed_write('h004, 'hFFFF, request, make_dump(c, 40920, 45.0, 0.0, 1, '0), 1'b0);
          reg_cn0_thresh = 'hFFFF;
        end else begin
          reg_carr_thresh = write_seen(request, read_cycle) ? 255 : 0;
          timed_write('h008, 255, request, make_dump(c, 40920, 45.0, 0.0, 1, '0), 1'b0);
          reg_carr_thresh = 255;
        end
        idle(60);
        drain();
      end
    end
    hold_for_waiting = 1'b1;
    set_thresholds('h1C00, 64, 64);
    set_window(5, 3);
    $display("take cycles: WINDOW_LOG2 in cycle %0d, CARR_THRESH in %0d, CN0_THRESH in %0d",
             WindowReadCycle, CarrReadCycle, Cn0ReadCycle);
  endtask

  initial begin
    for (int j = 0; j < 256; j++) begin
      table_value[j] = $rtoi(65536.0 * $ln(1.0 + (real'(j) + 0.5) / 256.0) / $ln(2.0) + 0.5);
    end
    for (int c = 0; c < NumChannels; c++) begin
      next_index[c] = index_t'($urandom) << 8;
      chan_gen[c] = $urandom;
    end
    round = '0;
    reg_req = '0;
    dump_valid = 1'b0;
    dump = '0;
    dump_sync = 1'b0;
    upd_ready = 1'b1;
    rst_n = 1'b0;
    idle(5);
    rst_n = 1'b1;
    idle(3);

    register_checks();

    // bit-exact comparison over random dumps and settings
    ready_percent = 70;
    for (int phase_number = 0; phase_number < 14; phase_number++) begin
      int unsigned window_log2;
      window_log2 = phase_number < 8 ? phase_number : $urandom_range(0, 7);
      drain();
      set_window(window_log2, $urandom_range(1, 7));
      set_thresholds($urandom_range('h1000, 'h3000), $urandom_range(0, 255), $urandom_range(0, 255));
      if (window_log2 >= 5) begin
        random_bursts((3 << window_log2) / 2, 1'b1, 1);
      end else begin
        random_bursts(40, 1'b0, 10);
      end
    end
    drain();
    compare_status();
    check(hit_full_scale != 0 && hit_no_signal != 0 && hit_restart_record != 0,
          $sformatf("corner cases not reached: full scale %0d, no signal %0d, restart %0d",
                    hit_full_scale, hit_no_signal, hit_restart_record));
    for (int k = 0; k < 8; k++) begin
      check(hit_window[k] != 0, $sformatf("no window of %0d dumps completed", 1 << k));
    end
    $display("random phase: %0d records, %0d full scale, %0d without signal, %0d restarts alone",
             model_updates, hit_full_scale, hit_no_signal, hit_restart_record);

    take_cycle_test();
    compare_status();

    reset_test();

    lock_runs();
    compare_status();

    accuracy_points();
    compare_status();

    // the update queue: replacement on a held port, and a congested port
    replacement_test();
    congestion_test(6);

    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
