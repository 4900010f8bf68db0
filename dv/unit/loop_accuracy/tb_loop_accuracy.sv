`timescale 1ns / 1ps

// closed loops of simulated channels around the loop engine; the testbench
// models the ten correlator sums from each channel's NCOs and a noisy signal
module tb_loop_accuracy;

  import csh_pkg::*;

  localparam int unsigned NumLanes = 1;
  localparam int unsigned NumChannels = NumLanes * SLOTS;
  localparam real Fs = 40.92e6;
  localparam real T = 1.0e-3;
  localparam int unsigned N = 40920;
  localparam real Pi = 3.14159265358979323846;
  localparam real Word = 4294967296.0;
  localparam real ChipRate = 1.023e6;
  localparam real CarrierHz = 1575.42e6;
  localparam int unsigned Settle = 1500;
  localparam int unsigned Measure = 2000;
  localparam int unsigned Epochs = Settle + Measure;
  localparam int unsigned Blocks = 20;
  localparam real NoiseSigma = 4000.0;
  localparam real PllBn = 15.0;
  localparam real DllBn = 5.0;
  localparam int SwitchChannel = 12;
  localparam int BocChannel = 13;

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
    .upd_ready_i     (1'b1),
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

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 64'd20_000_000) $fatal(1, "watchdog: %0d cycles", cycle);
    round.slot <= round.slot == 4'(SLOTS - 1) ? '0 : round.slot + 1;
  end

  // seeded gaussian source, xorshift64* and box-muller
  longint unsigned rng_state[NumChannels];

  // %+ is not a standard format flag, so the sign is written here
  function automatic string signed_db(real value);
    return $sformatf("%s%0.2f", value < 0.0 ? "" : "+", value);
  endfunction

  function automatic real uniform(int c);
    longint unsigned x;
    x = rng_state[c];
    x ^= x >> 12;
    x ^= x << 25;
    x ^= x >> 27;
    rng_state[c] = x;
    return (real'((x * 64'h2545_f491_4f6c_dd1d) >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  function automatic real gauss(int c);
    return $sqrt(-2.0 * $ln(uniform(c))) * $cos(2.0 * Pi * uniform(c));
  endfunction

  // correlation of the chip shapes
  function automatic real corr(real x, bit boc);
    if (x < 0) x = -x;
    if (x >= 1.0) return 0.0;
    if (!boc) return 1.0 - x;
    return x < 0.5 ? 1.0 - 3.0 * x : x - 1.0;
  endfunction

  // register bus
  task automatic reg_write(input logic [19:0] addr, input logic [31:0] data);
    int unsigned waited;
    reg_req.valid <= 1'b1;
    reg_req.write <= 1'b1;
    reg_req.addr  <= addr;
    reg_req.wdata <= data;
    reg_req.wstrb <= 4'hf;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > REG_TIMEOUT) $fatal(1, "register write to %h not answered", addr);
    end while (!reg_rsp.ready);
    check(!reg_rsp.err, $sformatf("write %h accepted", addr));
    reg_req.valid <= 1'b0;
    @(posedge clk);
  endtask

  // the continuous third-order loop with a3 = 1.1 and b3 = 2.4 has a noise bandwidth of 1.153 w0
  localparam real ThirdOrderBw = 1.153;

  function automatic real coef_value(logic [31:0] word);
    return real'(word[15:0]) / (2.0 ** word[20:16]);
  endfunction

  function automatic logic [31:0] coef(real gain);
    int s;
    longint k;
    s = 0;
    while (s < 31 && gain * (2.0 ** (s + 1)) < 65535.0) s++;
    k = longint'(gain * (2.0 ** s) + 0.5);
    if (k > 65535) k = 65535;
    return {11'd0, 5'(s), 16'(k)};
  endfunction

  // coefficient set for a third-order pll and a first-order carrier-aided dll
  // noise bandwidth of the sampled loops from their programmed gains; the frequency found from
  // dump k applies early in dump k + 1, so the nco moves half a dump on each word
  function automatic real pll_bandwidth(real k1, real k2, real k3);
    real a;
    real f;
    real e;
    real phi;
    real freq;
    real freq_old;
    real energy;
    a = 0.0;
    f = 0.0;
    phi = 0.0;
    freq_old = 0.0;
    energy = 0.0;
    for (int k = 0; k < 20000; k++) begin
      e = -phi + (k == 0 ? 1.0 : 0.0);
      a += k3 * e;
      f += k2 * e + a;
      freq = f + k1 * e;
      energy += phi * phi;
      phi += T / 2.0 * (freq_old + freq);
      freq_old = freq;
    end
    return energy / (2.0 * T);
  endfunction

  function automatic real dll_bandwidth(real gain);
    real tau;
    real rate;
    real rate_old;
    real energy;
    tau = 0.0;
    rate_old = 0.0;
    energy = 0.0;
    for (int k = 0; k < 20000; k++) begin
      rate = gain * (-tau + (k == 0 ? 1.0 : 0.0));
      energy += tau * tau;
      tau += T / 2.0 * (rate_old + rate);
      rate_old = rate;
    end
    return energy / (2.0 * T);
  endfunction

  real pll_bn_real[NumChannels][2];
  real dll_bn_real[NumChannels][2];

  task automatic write_set(int c, int set, real pll_bn, real dll_bn, real spacing);
    real w0;
    real per_hz;
    logic [31:0] k1;
    logic [31:0] k2;
    logic [31:0] k3;
    logic [31:0] kc;
    logic [19:0] base;
    w0 = pll_bn / ThirdOrderBw;
    per_hz = Word / Fs;
    k1 = coef(1.1 * w0 * per_hz);
    k2 = coef(2.4 * w0 * w0 * T * per_hz);
    k3 = coef(w0 * w0 * w0 * T * T * per_hz);
    kc = coef(2.0 * 4.0 * dll_bn * (2.0 - spacing) / 2.0 * per_hz);
    base = 20'h20000 + 20'(c * 'h200 + 'h100 + 'h20 * set);
    reg_write(base + 0, k1);
    reg_write(base + 4, k2);
    reg_write(base + 8, k3);
    reg_write(base + 12, coef(0.0));
    reg_write(base + 16, coef(0.0));
    reg_write(base + 20, kc);
    reg_write(base + 24, coef(0.0));
    pll_bn_real[c][set] = pll_bandwidth(coef_value(k1) / per_hz, coef_value(k2) / per_hz,
                                        coef_value(k3) / per_hz);
    dll_bn_real[c][set] = dll_bandwidth(coef_value(kc) / 2.0 / per_hz * 2.0 / (2.0 - spacing));
  endtask

  // channel scenarios
  typedef struct {
    bit   active;
    real  cn0_db;
    bit   boc;
    real  offsets[5];
    real  spacing;
    real  pll_bn;
    real  dll_bn;
    int   switch_every;
    int   bump_count;
    real  doppler;
    real  phase0;
    real  tau0;
  } scenario_t;

  scenario_t sc[NumChannels];

  // channel state: nco words, phases at the start of the integration, pending update
  real       carr_word[NumChannels];
  real       code_word[NumChannels];
  real       carr_phase[NumChannels];
  real       code_phase[NumChannels];
  bit        pending[NumChannels];
  real       pending_carr[NumChannels];
  real       pending_code[NumChannels];
  real       pending_slew[NumChannels];
  bit        slew_in_dump[NumChannels];
  int        updates_got[NumChannels];
  int        slews[NumChannels];
  real       phase_err[NumChannels][$];
  real       code_err[NumChannels][$];
  int        cycle_slips[NumChannels];
  int        lock_point[NumChannels];
  real       recent[NumChannels][$];
  int        switches[NumChannels];
  real       chol[5][5];
  real       chol_boc[5][5];

  function automatic void cholesky(real offsets[5], bit boc, output real l[5][5]);
    real a[5][5];
    real s;
    for (int i = 0; i < 5; i++) begin
      for (int j = 0; j < 5; j++) begin
        a[i][j] = corr(offsets[i] - offsets[j], boc) + (i == j ? 1.0e-9 : 0.0);
        l[i][j] = 0.0;
      end
    end
    for (int i = 0; i < 5; i++) begin
      for (int j = 0; j <= i; j++) begin
        s = a[i][j];
        for (int k = 0; k < j; k++) s -= l[i][k] * l[j][k];
        if (i == j) l[i][j] = $sqrt(s > 0.0 ? s : 0.0);
        else l[i][j] = l[j][j] > 0.0 ? s / l[j][j] : 0.0;
      end
    end
  endfunction

  function automatic real truth_phase(int c, real n);
    return sc[c].phase0 + sc[c].doppler / Fs * n;
  endfunction

  function automatic real truth_code(int c, real n);
    return sc[c].tau0 + (ChipRate + sc[c].doppler * ChipRate / CarrierHz) / Fs * n;
  endfunction

  // nco phases at offset dn into integration k
  function automatic void nco_at(int c, real dn, output real phi, output real tau);
    if (!pending[c] || dn < 256.0) begin
      phi = carr_phase[c] + carr_word[c] / Word * dn;
      tau = code_phase[c] + code_word[c] / Word * dn;
    end else begin
      phi = carr_phase[c] + carr_word[c] / Word * 256.0 + pending_carr[c] / Word * (dn - 256.0);
      tau = code_phase[c] + code_word[c] / Word * 256.0 + pending_code[c] / Word * (dn - 256.0) +
          pending_slew[c];
    end
  endfunction

  function automatic dump_t make_dump(int c, int k);
    dump_t d;
    real amp;
    real si[5];
    real sq[5];
    real wi[5];
    real wq[5];
    real n0;
    real dn;
    real phi;
    real tau;
    real dphi;
    real dtau;
    real l[5][5];
    amp = NoiseSigma * $sqrt(2.0 * (10.0 ** (sc[c].cn0_db / 10.0)) * T);
    n0 = real'(k) * real'(N);
    for (int t = 0; t < 5; t++) begin
      si[t] = 0.0;
      sq[t] = 0.0;
    end
    for (int m = 0; m < Blocks; m++) begin
      dn = (real'(m) + 0.5) * real'(N) / real'(Blocks);
      nco_at(c, dn, phi, tau);
      dphi = truth_phase(c, n0 + dn) - phi;
      dtau = truth_code(c, n0 + dn) - tau;
      for (int t = 0; t < 5; t++) begin
        si[t] += amp / Blocks * corr(dtau - sc[c].offsets[t], sc[c].boc) * $cos(2.0 * Pi * dphi);
        sq[t] += amp / Blocks * corr(dtau - sc[c].offsets[t], sc[c].boc) * $sin(2.0 * Pi * dphi);
      end
    end
    if (sc[c].boc) l = chol_boc;
    else l = chol;
    for (int t = 0; t < 5; t++) begin
      wi[t] = gauss(c);
      wq[t] = gauss(c);
    end
    for (int t = 0; t < 5; t++) begin
      for (int j = 0; j <= t; j++) begin
        si[t] += NoiseSigma * l[t][j] * wi[j];
        sq[t] += NoiseSigma * l[t][j] * wq[j];
      end
    end

    // error at the middle of the integration
    nco_at(c, real'(N) / 2.0, phi, tau);
    if (k >= Settle) begin
      phase_err[c].push_back(truth_phase(c, n0 + N / 2.0) - phi);
      code_err[c].push_back(truth_code(c, n0 + N / 2.0) - tau);
    end

    d = '0;
    d.chan = chan_t'(c);
    d.gen = 8'd1;
    d.index = 48'(k + 1) * 48'(N);
    d.samples = 20'(N);
    d.flags.reseed = k == 0;
    d.flags.first = k == 0;
    d.flags.slew = slew_in_dump[c];
    d.carr_freq = 32'($rtoi(pending[c] ? pending_carr[c] : carr_word[c]));
    d.code_freq = 32'($rtoi(pending[c] ? pending_code[c] : code_word[c]));
    for (int t = 0; t < 5; t++) begin
      d.acc[t].i = 32'($rtoi(si[t]));
      d.acc[t].q = 32'($rtoi(sq[t]));
    end
    return d;
  endfunction

  // move a channel's nco to the end of its integration and take its pending update
  function automatic void advance(int c);
    real phi;
    real tau;
    nco_at(c, real'(N), phi, tau);
    carr_phase[c] = phi;
    code_phase[c] = tau;
    slew_in_dump[c] = 1'b0;
    if (pending[c]) begin
      carr_word[c] = pending_carr[c];
      code_word[c] = pending_code[c];
      pending[c] = 1'b0;
    end
    pending_slew[c] = 0.0;
  endfunction

  // cycle slips: a ten-update average of the phase error leaving its integer
  function automatic void slip_watch(int c, real err);
    real avg;
    recent[c].push_back(err);
    if (recent[c].size() > 10) void'(recent[c].pop_front());
    if (recent[c].size() < 10) return;
    avg = recent[c].sum() / 10.0;
    if (avg - lock_point[c] > 0.5 || avg - lock_point[c] < -0.5) begin
      cycle_slips[c] += $rtoi(avg - lock_point[c] + (avg > lock_point[c] ? 0.5 : -0.5)) *
          (avg > lock_point[c] ? 1 : -1);
      lock_point[c] = $rtoi(avg + (avg >= 0 ? 0.5 : -0.5));
    end
  endfunction

  // updates back from the engine
  always @(posedge clk) begin
    if (rst_n && upd_valid) begin
      int c;
      c = upd.chan;
      updates_got[c]++;
      check(upd.apply_index == dump_index_of[c] + 48'd256, $sformatf("apply index %0d of channel %0d is the dump index %0d plus 256", upd.apply_index, c, dump_index_of[c]));
      if (upd.carr_freq_vld) pending_carr[c] = real'($signed(upd.carr_freq));
      else pending_carr[c] = carr_word[c];
      if (upd.code_freq_vld) pending_code[c] = real'(upd.code_freq);
      else pending_code[c] = code_word[c];
      if (upd.code_slew_vld) begin
        pending_slew[c] = real'($signed(upd.code_slew)) / 16777216.0;
        slew_in_dump[c] = 1'b1;
        slews[c]++;
        if (c == BocChannel && first_slew < 0) first_slew = epoch_now;
      end
      pending[c] = 1'b1;
    end
  end

  index_t dump_index_of[NumChannels];
  dump_t  dump_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      dump_valid <= 1'b0;
    end else begin
      if (dump_valid && dump_ready) void'(dump_q.pop_front());
      if (dump_valid && !dump_ready) begin
        dump_valid <= 1'b1;
      end else if (dump_q.size() > 0) begin
        dump_valid <= 1'b1;
        dump <= dump_q[0];
      end else begin
        dump_valid <= 1'b0;
      end
    end
  end

  function automatic void set_scenario(int c, real cn0, bit boc, real pll_bn, real dll_bn,
                                       int switch_every, int bump_count, real tau0);
    sc[c].active = 1'b1;
    sc[c].cn0_db = cn0;
    sc[c].boc = boc;
    sc[c].spacing = boc ? 0.25 : 0.5;
    sc[c].offsets = '{0.5, sc[c].spacing / 2.0, 0.0, -sc[c].spacing / 2.0, -0.5};
    sc[c].pll_bn = pll_bn;
    sc[c].dll_bn = dll_bn;
    sc[c].switch_every = switch_every;
    sc[c].bump_count = bump_count;
    sc[c].doppler = 1000.0 + 137.0 * c;
    sc[c].phase0 = 0.1;
    sc[c].tau0 = tau0;
    rng_state[c] = 64'h9e37_79b9_7f4a_7c15 * longint'(c + 1) + 64'd12345;
  endfunction

  function automatic real sample_std(real v[$]);
    real mean;
    real acc;
    mean = v.sum() / v.size();
    acc = 0.0;
    foreach (v[i]) acc += (v[i] - mean) * (v[i] - mean);
    return $sqrt(acc / (v.size() - 1));
  endfunction

  function automatic real db(real ratio);
    return 20.0 * $log10(ratio);
  endfunction

  real pll_formula[NumChannels];
  real pll_run[NumChannels];
  real dll_run[NumChannels];
  int  first_slew;
  int  epoch_now;
  real dll_formula[NumChannels];

  initial begin
    int unsigned waited;
    real cn0;
    real x;
    passed = 0;
    failed = 0;
    cycle = 0;
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    reg_req = '0;
    round = '0;
    foreach (sc[c]) sc[c].active = 1'b0;

    // jitter at 35 and 45 dB-Hz, bandwidth switches at 40 dB-Hz, a boc side-peak handoff
    for (int c = 0; c < 6; c++) set_scenario(c, 35.0, 1'b0, PllBn, DllBn, 0, 0, 0.02);
    for (int c = 6; c < 12; c++) set_scenario(c, 45.0, 1'b0, PllBn, DllBn, 0, 0, 0.02);
    set_scenario(SwitchChannel, 40.0, 1'b0, PllBn, DllBn, 2, 0, 0.02);
    set_scenario(BocChannel, 45.0, 1'b1, PllBn, DllBn, 0, 8, 0.45);

    cholesky(sc[0].offsets, 1'b0, chol);
    cholesky(sc[BocChannel].offsets, 1'b1, chol_boc);

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    foreach (sc[c]) begin
      if (!sc[c].active) continue;
      write_set(c, 0, sc[c].pll_bn, sc[c].dll_bn, sc[c].spacing);
      write_set(c, 1, sc[c].pll_bn / 3.0, sc[c].dll_bn / 2.0, sc[c].spacing);
      reg_write(20'h20000 + 20'(c * 'h200 + 4), 32'($rtoi(4194304.0 * ChipRate / CarrierHz + 0.5)));
      reg_write(20'h20000 + 20'(c * 'h200 + 8), 32'($rtoi(ChipRate / Fs * Word)));
      reg_write(20'h20000 + 20'(c * 'h200), {16'd0, 8'(sc[c].bump_count), 8'b0000_1011});
      carr_word[c] = $floor((sc[c].doppler + 2.0) / Fs * Word);
      code_word[c] = $floor((ChipRate + sc[c].doppler * ChipRate / CarrierHz) / Fs * Word);
      carr_phase[c] = 0.0;
      code_phase[c] = 0.0;
      pending[c] = 1'b0;
      pending_slew[c] = 0.0;
      slew_in_dump[c] = 1'b0;
      cn0 = 10.0 ** (sc[c].cn0_db / 10.0);
      pll_formula[c] = $sqrt(pll_bn_real[c][0] / cn0 * (1.0 + 1.0 / (2.0 * T * cn0)));
      x = sc[c].spacing;
      dll_formula[c] = $sqrt(dll_bn_real[c][0] * x / (2.0 * cn0) *
                             (1.0 + 2.0 / ((2.0 - x) * T * cn0)));
    end

    first_slew = -1;
    for (int k = 0; k < Epochs; k++) begin
      epoch_now = k;
      round.index = 48'(k + 1) * 48'(N) + 48'd1;
      foreach (sc[c]) begin
        if (!sc[c].active) continue;
        dump_index_of[c] = 48'(k + 1) * 48'(N);
        dump_q.push_back(make_dump(c, k));
      end
      waited = 0;
      while (dump_q.size() != 0 || dump_valid || dut.u_regs.queue_count_i != 0 ||
             dut.u_regs.pipe_count_i != 0 || dut.u_regs.out_count_i != 0) begin
        @(posedge clk);
        waited++;
        if (waited > 5000) $fatal(1, "epoch %0d: the engine did not finish", k);
      end
      @(posedge clk);
      foreach (sc[c]) begin
        if (!sc[c].active) continue;
        if (k >= Settle) slip_watch(c, phase_err[c][phase_err[c].size()-1]);
        advance(c);
        if (sc[c].switch_every != 0 && k >= Settle && (k - Settle) % sc[c].switch_every == 0) begin
          switches[c]++;
          reg_write(20'h20000 + 20'(c * 'h200), {16'd0, 8'(sc[c].bump_count), 1'b0,
                                                 2'(switches[c] % 2), 5'b0_1011});
        end
      end
    end

    if ($test$plusargs("trace")) begin
      int fd;
      fd = $fopen("errors.txt", "w");
      for (int i = 0; i < Measure; i++) begin
        foreach (sc[c]) if (sc[c].active) $fwrite(fd, "%0.6e %0.6e ", phase_err[c][i], code_err[c][i]);
        $fwrite(fd, "\n");
      end
      $fclose(fd);
    end

    // results, each run over its own 2,000 updates and the runs of one C/N0 pooled
    foreach (sc[c]) begin
      if (!sc[c].active) continue;
      check(updates_got[c] == Epochs, $sformatf("channel %0d got one update per dump", c));
      pll_run[c] = sample_std(phase_err[c]) * 2.0 * Pi;
      dll_run[c] = sample_std(code_err[c]);
      $display("RUN channel %0d at %0.1f dB-Hz: pll %0.4f rad (formula %0.4f at Bn %0.2f Hz, %s dB), dll %0.5f chip (formula %0.5f at Bn %0.2f Hz, %s dB), slips %0d, switches %0d, slews %0d",
               c, sc[c].cn0_db, pll_run[c], pll_formula[c], pll_bn_real[c][0],
               signed_db(db(pll_run[c] / pll_formula[c])), dll_run[c], dll_formula[c],
               dll_bn_real[c][0], signed_db(db(dll_run[c] / dll_formula[c])), cycle_slips[c], switches[c], slews[c]);
    end
    for (int g = 0; g < 2; g++) begin
      real pll_power;
      real dll_power;
      real pll_ratio;
      real dll_ratio;
      int in_range;
      pll_power = 0.0;
      dll_power = 0.0;
      in_range = 0;
      for (int c = 6 * g; c < 6 * g + 6; c++) begin
        pll_power += (pll_run[c] / pll_formula[c]) ** 2 / 6.0;
        dll_power += (dll_run[c] / dll_formula[c]) ** 2 / 6.0;
        if (db(pll_run[c] / pll_formula[c]) <= 1.0 && db(pll_run[c] / pll_formula[c]) >= -1.0 &&
            db(dll_run[c] / dll_formula[c]) <= 1.0 && db(dll_run[c] / dll_formula[c]) >= -1.0) begin
          in_range++;
        end
        check(cycle_slips[c] == 0, $sformatf("no cycle slip on channel %0d", c));
      end
      pll_ratio = 10.0 * $log10(pll_power);
      dll_ratio = 10.0 * $log10(dll_power);
      $display("RESULT %0d dB-Hz: pll jitter %s dB and dll jitter %s dB from the formulas (6 runs of %0d updates pooled), %0d of 6 runs within 1 dB on both",
               g == 0 ? 35 : 45, signed_db(pll_ratio), signed_db(dll_ratio), Measure, in_range);
      check(pll_ratio <= 1.0 && pll_ratio >= -1.0, $sformatf("pll jitter in_range 1 dB at %0d dB-Hz",
                                                             g == 0 ? 35 : 45));
      check(dll_ratio <= 1.0 && dll_ratio >= -1.0, $sformatf("dll jitter in_range 1 dB at %0d dB-Hz",
                                                             g == 0 ? 35 : 45));
    end
    $display("RESULT 40 dB-Hz: %0d cycle slips in %0d bandwidth switches (sets at Bn %0.2f and %0.2f Hz)",
             cycle_slips[SwitchChannel], switches[SwitchChannel], pll_bn_real[SwitchChannel][0],
             pll_bn_real[SwitchChannel][1]);
    check(switches[SwitchChannel] == 1000, "1,000 bandwidth switches made");
    check(cycle_slips[SwitchChannel] <= 2, "at most 2 cycle slips in 1,000 switches");
    begin
      real tail;
      tail = 0.0;
      for (int i = Measure - 200; i < Measure; i++) tail += code_err[BocChannel][i] / 200.0;
      $display("RESULT boc handoff 0.45 chip from the main peak: %0d slews, first at update %0d, mean code error over the last 200 updates %0.4f chip",
               slews[BocChannel], first_slew, tail);
      check(slews[BocChannel] >= 1, "bump-jump slewed off the side peak");
      check(tail < 0.05 && tail > -0.05, "boc channel tracks the main peak at the end");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
