`timescale 1ns / 1ps

module tb_acq;
  import csh_pkg::*;
  import csh_acq_pkg::*;

  localparam bit LargeBuild = 1'b0;
  localparam int unsigned NumBands = build_bands(LargeBuild);
  localparam int unsigned NumChannels = build_lanes(LargeBuild) * SLOTS;
  localparam longint unsigned Watchdog = 64'd40_000_000;

  // register offsets of the acquisition window
  localparam logic [19:0] Base = 20'h07000;
  localparam logic [11:0] RCmd = 12'h000;
  localparam logic [11:0] RStatus = 12'h004;
  localparam logic [11:0] RCode = 12'h008;
  localparam logic [11:0] RSearch = 12'h00C;
  localparam logic [11:0] RWindow = 12'h010;
  localparam logic [11:0] RDrift = 12'h014;
  localparam logic [11:0] RCentre = 12'h018;
  localparam logic [11:0] RThreshold = 12'h01C;
  localparam logic [11:0] RStartLow = 12'h020;
  localparam logic [11:0] RStartHigh = 12'h024;
  localparam logic [11:0] RCodeFreq = 12'h028;
  localparam logic [11:0] RAid = 12'h02C;
  localparam logic [11:0] RHoChan = 12'h030;
  localparam logic [11:0] RMargin = 12'h034;
  localparam logic [11:0] RCapLow = 12'h040;
  localparam logic [11:0] RCapHigh = 12'h044;
  localparam logic [11:0] RCapBlanked = 12'h048;
  localparam logic [11:0] RHoLow = 12'h050;
  localparam logic [11:0] RHoHigh = 12'h054;
  localparam logic [11:0] RHoChip = 12'h058;
  localparam logic [11:0] RHoFrac = 12'h05C;
  localparam logic [11:0] RHoCarr = 12'h060;
  localparam logic [11:0] RHoCode = 12'h064;
  localparam logic [11:0] RCodeMem = 12'h800;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "cycle watchdog");
  end

  // rounds and band samples
  round_t                  round;
  sample3_t [NumBands-1:0] samples;
  reg_req_t                req;
  reg_rsp_t                rsp;
  logic                    rec_valid;
  acq_rec_t                rec;
  logic                    rec_ready;
  logic                    ho_valid;
  handoff_req_t            ho;
  logic                    ho_ready;
  handoff_status_e         ho_status;
  logic                    irq_done;
  logic                    irq_handoff;

  csh_acq #(
      .LargeBuild (LargeBuild),
      .NumBands   (NumBands),
      .NumChannels(NumChannels)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .round_i         (round),
      .samples_i       (samples),
      .reg_req_i       (req),
      .reg_rsp_o       (rsp),
      .rec_valid_o     (rec_valid),
      .rec_o           (rec),
      .rec_ready_i     (rec_ready),
      .handoff_valid_o (ho_valid),
      .handoff_o       (ho),
      .handoff_ready_i (ho_ready),
      .handoff_status_i(ho_status),
      .irq_done_o      (irq_done),
      .irq_handoff_o   (irq_handoff)
  );

  // A second capture, its clock held on by the test enable and driven like the engine's own,
  // must give the same outputs in every cycle, so the gating of the engine's capture changes
  // nothing that can be seen.
  logic free_cap_start;
  logic free_cap_valid;
  acq_sample_t free_cap_sample;
  logic free_cap_done;
  csh_acq_ctrl_pkg::acq_cap_status_t free_cap_status;
  int unsigned capture_gated = 0;
  int unsigned capture_mismatches = 0;

  csh_acq_capture #(
      .NumBands(NumBands)
  ) u_free_capture (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .test_en_i   (1'b1),
      .round_i     (round),
      .samples_i   (samples),
      .arm_i       (dut.start),
      .stop_i      (dut.capture_stop),
      .cfg_i       (dut.cfg_q.cap),
      .dec_i       (dut.dec_q),
      .cap_start_o (free_cap_start),
      .cap_valid_o (free_cap_valid),
      .cap_sample_o(free_cap_sample),
      .done_o      (free_cap_done),
      .status_o    (free_cap_status)
  );

  always @(negedge clk) begin
    if (!dut.u_capture.clk_en) begin
      capture_gated++;
    end
    if ({dut.cap_start, dut.cap_valid, dut.cap_sample, dut.cap_done, dut.cap_status} !==
        {free_cap_start, free_cap_valid, free_cap_sample, free_cap_done, free_cap_status}) begin
      if (capture_mismatches < 10) begin
        $error("gated capture differs from the free-running one at cycle %0d", cycle);
      end
      capture_mismatches++;
    end
  end

  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // signal plan, one band carries the test signal
  int          sig_band = 0;
  longint      sig_epoch = 0;
  int          sig_rounds_per_chip = 40;
  int          sig_len = 1023;
  bit          sig_boc = 1'b0;
  real         sig_freq = 0.0;
  real         sig_amp = 0.0;
  real         noise_sigma = 1.0;
  bit          code_bits[10230];
  longint      fault_first = -1;
  longint      fault_last = -1;
  longint      blank_first = -1;
  longint      blank_last = -1;

  // every round's sample as driven, for the capture model
  typedef struct {
    int  i;
    int  q;
    bit  zero;
    bit  bad;
    bit  blanked;
  } round_rec_t;

  round_rec_t  round_log[longint];
  longint      answer_cycle;

  function automatic real gauss();
    real u1;
    real u2;
    u1 = ($urandom % 1000000 + 1) / 1000001.0;
    u2 = ($urandom % 1000000) / 1000000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.141592653589793 * u2);
  endfunction

  function automatic logic [2:0] quantize(real v);
    int m;
    m = int'($floor((v < 0.0 ? -v : v) / 2.0));
    if (m > 3) m = 3;
    return {v < 0.0, 2'(m)};
  endfunction

  function automatic int level(logic [2:0] code);
    int m;
    m = 2 * int'(code[1:0]) + 1;
    return code[2] ? -m : m;
  endfunction

  function automatic real chip_at(longint r);
    longint rel;
    longint sub;
    int     chip;
    real    value;
    rel   = r - sig_epoch;
    sub   = ((rel % (sig_rounds_per_chip * sig_len)) + sig_rounds_per_chip * sig_len) %
        (sig_rounds_per_chip * sig_len);
    chip  = int'(sub / sig_rounds_per_chip);
    value = code_bits[chip] ? -1.0 : 1.0;
    if (sig_boc && (sub % sig_rounds_per_chip) >= sig_rounds_per_chip / 2) value = -value;
    return value;
  endfunction

  // time base: slot 0 of round 0 is the first cycle after reset, samples change into slot 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round   <= '{index: '0, slot: '0, start: 1'b1, meas_epoch: 1'b0};
      samples <= '0;
    end else begin
      round.slot  <= round.slot == slot_t'(SLOTS - 1) ? '0 : round.slot + 1'b1;
      round.start <= round.slot == slot_t'(SLOTS - 1);
      if (round.slot == slot_t'(SLOTS - 1)) begin
        longint next;
        next = longint'(round.index) + 1;
        round.index <= index_t'(next);
        for (int b = 0; b < NumBands; b++) begin
          real         phase;
          real         vi;
          real         vq;
          real         c;
          sample3_t    s;
          bit          bad;
          bit          blank;
          c     = b == sig_band ? chip_at(next) : 0.0;
          phase = 2.0 * 3.141592653589793 * sig_freq * real'(next);
          vi    = sig_amp * c * $cos(phase) + noise_sigma * gauss();
          vq    = sig_amp * c * $sin(phase) + noise_sigma * gauss();
          bad   = b == sig_band && next >= fault_first && next <= fault_last;
          blank = b == sig_band && next >= blank_first && next <= blank_last;
          s.valid   = !bad;
          s.blanked = blank;
          s.i       = bad ? 3'b0 : quantize(vi);
          s.q       = bad ? 3'b0 : quantize(vq);
          samples[b] <= s;
          if (b == sig_band) begin
            round_log[next] = '{i: level(s.i), q: level(s.q), zero: bad || blank, bad: bad,
                                blanked: blank};
          end
        end
      end
    end
  end

  // register access, request held until the answer
  task automatic reg_access(input bit write, input logic [11:0] off, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    req.valid = 1'b1;
    req.write = write;
    req.addr  = Base | 20'(off);
    req.wdata = wdata;
    req.wstrb = write ? strb : 4'h0;
    do @(posedge clk); while (!rsp.ready);
    answer_cycle = cycle;
    rdata = rsp.rdata;
    err   = rsp.err;
    @(negedge clk);
    req = '0;
  endtask

  task automatic wr(input logic [11:0] off, input logic [31:0] data, input bit expect_err = 1'b0);
    logic [31:0] rdata;
    logic        err;
    reg_access(1'b1, off, data, 4'hF, rdata, err);
    check(err == expect_err, $sformatf("write 0x%03h = 0x%08h: err %0b, expected %0b", off, data,
                                       err, expect_err));
  endtask

  task automatic rd(input logic [11:0] off, output logic [31:0] data, input bit expect_err = 1'b0);
    logic err;
    reg_access(1'b0, off, 32'h0, 4'h0, data, err);
    check(err == expect_err, $sformatf("read 0x%03h: err %0b, expected %0b", off, err, expect_err));
  endtask

  task automatic expect_reg(input logic [11:0] off, input logic [31:0] value, string what);
    logic [31:0] data;
    rd(off, data);
    check(data == value, $sformatf("%s: read 0x%08h, expected 0x%08h", what, data, value));
  endtask

  // channel manager stand-in
  handoff_status_e ho_answer = HandoffStarted;
  int              ho_requests = 0;
  handoff_req_t    ho_seen;

  initial begin
    ho_ready  = 1'b0;
    ho_status = HandoffStarted;
    forever begin
      @(posedge clk);
      if (rst_n && ho_valid && !ho_ready) begin
        int wait_cycles;
        wait_cycles = $urandom_range(0, 20);
        ho_seen = ho;
        repeat (wait_cycles) begin
          @(negedge clk);
          check(ho_valid && ho == ho_seen, "handoff request held until taken");
        end
        @(negedge clk);
        ho_ready  = 1'b1;
        ho_status = ho_answer;
        ho_requests++;
        @(negedge clk);
        ho_ready  = 1'b0;
      end
    end
  end

  // ring stand-in, with stalls
  int        rec_count = 0;
  acq_rec_t  rec_seen;
  int        ring_stall = 0;

  // the draw is made in manual mode too, so the random sequence does not depend on the mode
  bit        ring_manual = 1'b0;

  initial begin
    rec_ready = 1'b0;
    forever begin
      bit ready;
      @(negedge clk);
      ready = $urandom_range(0, 99) >= ring_stall;
      if (!ring_manual) rec_ready = ready;
    end
  end

  always @(posedge clk) begin
    if (rst_n && rec_valid && rec_ready) begin
      rec_seen <= rec;
      rec_count <= rec_count + 1;
    end
  end

  // cycle stamps of the sequence, in the numbering of cycle
  bit          cap_start_slot_ok = 1'b1;
  bit          cap_valid_slot_ok = 1'b1;
  logic [47:0] cap_start_index;
  longint      done_cycle = -100;
  logic [47:0] round_at_check;
  longint      ho_rise_cycle;
  longint      ho_ready_cycle;
  longint      rec_rise_cycle;
  bit          ho_valid_before = 1'b0;
  bit          rec_valid_before = 1'b0;

  // monitors at the core ports
  int          cap_seen[$];
  int          cap_seen_q[$];
  int          cap_starts = 0;
  acq_result_t core_result;
  int          code_writes[int];
  int          irq_done_count = 0;
  int          irq_handoff_count = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_search.cap_start_i) begin
        cap_starts++;
        cap_seen.delete();
        cap_seen_q.delete();
      end
      if (dut.u_search.cap_valid_i) begin
        cap_seen.push_back(int'(dut.u_search.cap_sample_i.i));
        cap_seen_q.push_back(int'(dut.u_search.cap_sample_i.q));
      end
      if (dut.u_search.done_o) core_result = dut.u_search.result_o;
      if (dut.u_search.code_wr_valid_i) begin
        code_writes[int'(dut.u_search.code_wr_addr_i)] = int'(dut.u_search.code_wr_data_i);
      end
      if (irq_done) irq_done_count++;
      if (irq_handoff) irq_handoff_count++;
      if (dut.u_search.cap_start_i) begin
        cap_start_slot_ok &= round.slot == slot_t'(4);
        cap_start_index = round.index;
      end
      if (dut.u_search.cap_valid_i) cap_valid_slot_ok &= round.slot == slot_t'(9);
      if (dut.u_search.done_o) done_cycle = cycle;
      if (cycle == done_cycle + 40) round_at_check = round.index;
      if (ho_valid && !ho_valid_before) ho_rise_cycle = cycle;
      if (ho_ready) ho_ready_cycle = cycle;
      if (rec_valid && !rec_valid_before) rec_rise_cycle = cycle;
      ho_valid_before  = ho_valid;
      rec_valid_before = rec_valid;
    end
  end

  // A read answered in cycle A returns SEARCHES with the records taken up to A - 2, and
  // ACQ_CAP_BLANKED with the blanked rounds whose slot 5 falls in A or earlier. The edge counts
  // show that reads fell on both sides of each boundary.
  longint      take_log[$];
  longint      blank_start_cycle[longint];
  bit          blank_reads_on = 1'b0;
  int          take_offset = 0;
  int unsigned searches_edge_in = 0;
  int unsigned searches_edge_out = 0;
  int unsigned blanked_edge_in = 0;
  int unsigned blanked_edge_out = 0;

  function automatic bit taken_at(longint at);
    foreach (take_log[i]) if (take_log[i] == at) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      take_log.delete();
    end else begin
      if (round.start && blank_first >= 0 && longint'(round.index) >= blank_first &&
          longint'(round.index) <= blank_last) begin
        blank_start_cycle[longint'(round.index)] = longint'(cycle);
      end
      if (rec_valid && rec_ready) take_log.push_back(longint'(cycle));
      if (rsp.ready && req.valid && !req.write && req.addr == (Base | 20'(RStatus))) begin
        int taken;
        taken = 0;
        foreach (take_log[i]) if (take_log[i] <= longint'(cycle) - 2) taken++;
        check(rsp.rdata[31:16] == 16'(taken), $sformatf(
              "SEARCHES read answered at cycle %0d is %0d, expected %0d", cycle, rsp.rdata[31:16],
              taken));
        if (taken_at(longint'(cycle) - 2)) searches_edge_in++;
        if (taken_at(longint'(cycle) - 1)) searches_edge_out++;
      end
      if (blank_reads_on && rsp.ready && req.valid && !req.write &&
          req.addr == (Base | 20'(RCapBlanked))) begin
        int counted;
        counted = 0;
        foreach (blank_start_cycle[r]) begin
          if (blank_start_cycle[r] + 5 <= longint'(cycle)) counted++;
          if (blank_start_cycle[r] + 5 == longint'(cycle)) blanked_edge_in++;
          if (blank_start_cycle[r] + 4 == longint'(cycle)) blanked_edge_out++;
        end
        check(rsp.rdata == 32'(counted), $sformatf(
              "ACQ_CAP_BLANKED read answered at cycle %0d is %0d, expected %0d", cycle, rsp.rdata,
              counted));
      end
    end
  end

  // reference carrier table, rounded half away from zero
  function automatic int trig(int p, bit sine);
    real v;
    v = 15.0 * (sine ? $sin(2.0 * 3.141592653589793 * (p + 0.5) / 64.0) :
                      $cos(2.0 * 3.141592653589793 * (p + 0.5) / 64.0));
    return v < 0.0 ? -int'($floor(-v + 0.5)) : int'($floor(v + 0.5));
  endfunction

  function automatic int requant(int sum, int shift);
    int v;
    v = sum;
    if (shift > 0) v = v + (1 << (shift - 1));
    v = v >>> shift;
    if (v > 7) v = 7;
    if (v < -8) v = -8;
    return v;
  endfunction

  // capture model over the log of driven rounds
  task automatic check_capture(longint first, int dec, int count, logic [31:0] centre, int shift);
    logic [31:0] phase;
    int          errors;
    phase  = '0;
    errors = 0;
    check(cap_seen.size() == count, $sformatf("capture gave %0d samples, expected %0d",
                                               cap_seen.size(), count));
    for (int n = 0; n < count && n < cap_seen.size(); n++) begin
      int sum_i;
      int sum_q;
      sum_i = 0;
      sum_q = 0;
      for (int k = 0; k < dec; k++) begin
        longint     r;
        int         c;
        int         s;
        round_rec_t x;
        r = first + longint'(n) * dec + k;
        x = round_log[r];
        c = trig(int'(phase[31:26]), 1'b0);
        s = trig(int'(phase[31:26]), 1'b1);
        if (!x.zero) begin
          sum_i += x.i * c + x.q * s;
          sum_q += x.q * c - x.i * s;
        end
        phase = phase + centre;
      end
      if (requant(sum_i, shift) != cap_seen[n] || requant(sum_q, shift) != cap_seen_q[n]) begin
        if (errors < 5) begin
          $error("capture sample %0d: got (%0d, %0d), expected (%0d, %0d)", n, cap_seen[n],
                 cap_seen_q[n], requant(sum_i, shift), requant(sum_q, shift));
        end
        errors++;
      end
    end
    check(errors == 0, $sformatf("%0d capture samples differ", errors));
  endtask

  // handoff model
  typedef struct {
    logic [47:0] start_index;
    logic [13:0] chip;
    logic [31:0] frac;
    logic [31:0] carr;
    logic [31:0] code;
  } ho_model_t;

  function automatic ho_model_t handoff_model(logic [47:0] cap_index, int hyp, int bin, int len,
                                              bit boc, int spms, int noncoh_m1,
                                              logic [31:0] centre, logic [31:0] aid,
                                              logic [31:0] code_freq, int margin);
    ho_model_t          m;
    logic signed [95:0] doppler;
    logic signed [95:0] term;
    longint unsigned    delta;
    logic [127:0]       phi;
    int                 shift;
    m.carr   = centre + 32'(bin * 26240);
    doppler  = 96'($signed(m.carr)) * $signed({64'b0, aid});
    term     = (doppler + 96'sd2147483648) >>> 32;
    m.code   = code_freq + term[31:0];
    delta    = longint'(noncoh_m1 + 2) * 40920 + margin;
    m.start_index = cap_index + 48'(delta);
    shift    = boc ? 30 : 31;
    phi      = (128'(spms - hyp) << shift) + 128'(delta) * 128'(m.code);
    m.chip   = 14'((phi >> 32) % 128'(len));
    m.frac   = phi[31:0];
    return m;
  endfunction

  function automatic bit detect_model(acq_rec_t r, int threshold);
    logic [127:0] left;
    logic [127:0] right;
    left  = 128'(r.peak_mag) * 128'(r.cell_count) * 128'd16;
    right = 128'(threshold) * 128'(r.cell_sum);
    return left >= right && r.cell_count != 0;
  endfunction

  // one search, configured, run and checked
  typedef struct {
    int          len;
    bit          boc;
    int          dec;
    int          noncoh_m1;
    int          hyp;
    int          bin;
    int          band;
    int          window_first;
    int          window_count_m1;
    int          shift;
    logic [31:0] centre;
    int          threshold;
    bit          handoff;
    int          chan;
    int          margin;
    logic [31:0] code_freq;
    logic [31:0] aid;
    bit          start_now;
    longint      start_ahead;
    handoff_status_e answer;
    bit          fault;
    bit          blank;
    bit          expect_hyp;
  } search_t;

  task automatic load_code(int len);
    for (int c = 0; c < len; c++) code_bits[c] = $urandom_range(0, 1);
    for (int w = 0; w < (len + 31) / 32; w++) begin
      logic [31:0] word;
      for (int k = 0; k < 32; k++) word[k] = 32 * w + k < len ? code_bits[32*w+k] : 1'b0;
      wr(RCodeMem + 12'(4 * w), word);
      check(code_writes.exists(w) && code_writes[w] == int'(word),
            $sformatf("code word %0d reached the core as 0x%08h", w, code_writes[w]));
    end
  endtask

  task automatic run_search(search_t s);
    logic [31:0] data;
    longint      start_index;
    longint      first_round;
    int          spms;
    int          spc;
    int          recs_before;
    int          ho_before;
    int          irq_before;
    int          irqh_before;
    ho_model_t   m;
    bit          detected;
    bit          expect_ho;
    acq_ho_e     expect_result;

    spc  = s.boc ? 4 : 2;
    spms = s.len * spc;

    // signal with its epoch at the chosen hypothesis of the capture, set once the start is known
    sig_band            = s.band;
    sig_len             = s.len;
    sig_boc             = s.boc;
    sig_rounds_per_chip = s.dec * spc;
    sig_amp             = 3.0;
    noise_sigma         = 1.5;
    sig_freq            = (real'($signed(s.centre)) / 4294967296.0) + s.bin * 250.0 / 40.92e6;

    wr(RCode, {15'b0, s.boc, 2'b0, 14'(s.len - 1)});
    wr(RSearch, {4'b0, 4'(s.shift), 6'b0, 2'(s.band), 4'b0, s.start_now, 1'b0, s.handoff,
                 s.window_count_m1 >= 0, 3'b0, 5'(s.noncoh_m1)});
    wr(RWindow, {16'(s.window_count_m1), 16'(s.window_first)});
    wr(RCentre, s.centre);
    wr(RThreshold, 32'(s.threshold));
    wr(RCodeFreq, s.code_freq);
    wr(RAid, s.aid);
    wr(RHoChan, 32'(s.chan));
    wr(RMargin, 32'(s.margin));
    start_index = longint'(round.index) + s.start_ahead;
    wr(RStartLow, start_index[31:0]);
    wr(RStartHigh, {16'b0, start_index[47:32]});

    // the first round is known before the start, unless it starts now or late
    if (!s.start_now && s.start_ahead > 40) begin
      first_round = start_index;
    end else begin
      first_round = -1;
    end
    if (first_round >= 0) begin
      sig_epoch = first_round + longint'(s.hyp) * s.dec + (s.dec / 2 - 1);
    end else begin
      sig_epoch = longint'(round.index) + 2 + longint'(s.hyp) * s.dec;
    end
    fault_first = s.fault ? sig_epoch + 1000 : -1;
    fault_last  = s.fault ? sig_epoch + 1003 : -1;
    blank_first = s.blank ? sig_epoch + 2000 : -1;
    blank_last  = s.blank ? sig_epoch + 2049 : -1;
    ho_answer   = s.answer;

    recs_before = rec_count;
    ho_before   = ho_requests;
    irq_before  = irq_done_count;
    irqh_before = irq_handoff_count;
    wr(RCmd, 32'h1);
    if (first_round < 0) begin
      // the first round whose slot 0 comes after the answer; late when the index had passed
      first_round = longint'(round.index) + (round.slot == '0 ? 0 : 1);
      if (!s.start_now && start_index > first_round) first_round = start_index;
    end

    // ACQ_CAP_BLANKED read back to back across the blanked rounds
    if (s.blank) begin
      blank_start_cycle.delete();
      while (longint'(round.index) < blank_first - 1) @(negedge clk);
      blank_reads_on = 1'b1;
      while (longint'(round.index) <= blank_last + 1) rd(RCapBlanked, data);
      blank_reads_on = 1'b0;
    end

    // wait for the record; with take_offset set, the record is taken in a chosen cycle and
    // ACQ_STATUS is read so that the answer comes take_offset cycles after the take
    if (take_offset != 0) begin
      do @(negedge clk); while (!rec_valid);
      rec_ready = 1'b1;
      if (take_offset == 1) begin
        req.valid = 1'b1;
        req.write = 1'b0;
        req.addr  = Base | 20'(RStatus);
        req.wstrb = 4'h0;
      end
      @(negedge clk);
      rec_ready = 1'b0;
      if (take_offset == 2) begin
        req.valid = 1'b1;
        req.write = 1'b0;
        req.addr  = Base | 20'(RStatus);
        req.wstrb = 4'h0;
      end
      do @(posedge clk); while (!rsp.ready);
      @(negedge clk);
      req = '0;
    end
    while (rec_count == recs_before) @(posedge clk);
    @(negedge clk);
    rd(RCapLow, data);
    check(data == first_round[31:0], $sformatf("capture started at %0d, expected %0d", data,
                                               first_round));
    check_capture(first_round, s.dec, (s.noncoh_m1 + 2) * spms, s.centre, s.shift);

    // record against the core's result and the models
    detected = detect_model(rec_seen, s.threshold);
    check(rec_seen.rtype == RecAcq, "record type");
    check(rec_seen.index == 48'(first_round), "record index");
    check(rec_seen.peak_mag == core_result.peak_mag && rec_seen.peak_hyp == core_result.peak_hyp &&
          rec_seen.peak_bin == core_result.peak_bin &&
          rec_seen.second_mag == core_result.second_mag &&
          rec_seen.second_hyp == core_result.second_hyp &&
          rec_seen.cell_sum == core_result.cell_sum &&
          rec_seen.cell_count == core_result.cell_count, "record carries the core result");
    // the second peak's bin sits in bits 6:0 of word 4, and the rest of that word is 0
    begin
      logic [4:0][63:0] words;
      words = rec_seen;
      check($bits(acq_rec_t) == 5 * 64 && words[4][6:0] == 7'(core_result.second_bin) &&
            words[4][63:7] == '0, $sformatf("record word 4 is %h, second peak bin %0d", words[4],
                                            core_result.second_bin));
      check(words[4][6:0] == 7'(rec_seen.second_bin) && (rec_seen.second_mag == 0 ||
            ($signed(rec_seen.second_bin) >= -40 && $signed(rec_seen.second_bin) <= 40)),
            $sformatf("second peak bin %0d outside the 81 bins", $signed(rec_seen.second_bin)));
    end
    check(rec_seen.flags.detected == detected, $sformatf(
          "detected %0b, model %0b (peak %0d count %0d sum %0d threshold %0d)",
          rec_seen.flags.detected, detected, rec_seen.peak_mag, rec_seen.cell_count,
          rec_seen.cell_sum, s.threshold));
    check(rec_seen.flags.invalid == s.fault, "invalid flag");
    check(rec_seen.flags.blanked == s.blank, "blanked flag");
    check(rec_seen.flags.late_start == (!s.start_now && s.start_ahead <= 40 &&
                                        first_round > start_index), "late flag");
    check(rec_seen.flags.windowed == (s.window_count_m1 >= 0), "windowed flag");
    check(rec_seen.flags.handoff_en == s.handoff, "handoff flag");
    check(rec_seen.flags.narrow == (s.dec == 2), "narrow flag");
    check(rec_seen.noncoh_m1 == 5'(s.noncoh_m1) && rec_seen.ho_chan == 7'(s.chan),
          "record configuration fields");
    // every bin of every hypothesis of the window, or of the whole code, is a cell
    check(int'(rec_seen.cell_count) == 81 * (s.window_count_m1 >= 0 ? s.window_count_m1 + 1 : spms),
          $sformatf("cell count %0d for the searched hypotheses", rec_seen.cell_count));
    if (s.expect_hyp) begin
      check(int'(rec_seen.peak_hyp) == s.hyp && int'(rec_seen.peak_bin) == s.bin,
            $sformatf("peak at hypothesis %0d bin %0d, signal at %0d bin %0d",
                      rec_seen.peak_hyp, $signed(rec_seen.peak_bin), s.hyp, s.bin));
    end
    rd(RCapBlanked, data);
    check(data == (s.blank ? 50 : 0), $sformatf("blanked count %0d", data));

    // handoff
    expect_ho = s.handoff && detected && !s.fault;
    m = handoff_model(48'(first_round), int'(rec_seen.peak_hyp), int'($signed(rec_seen.peak_bin)),
                      s.len, s.boc, spms, s.noncoh_m1, s.centre, s.aid, s.code_freq, s.margin);
    if (!expect_ho) begin
      expect_result = HoNone;
    end else if ($signed(m.start_index - round_at_check) < 48'sd8) begin
      expect_result = HoLate;
    end else begin
      unique case (s.answer)
        HandoffStarted: expect_result = HoStarted;
        HandoffBusy:    expect_result = HoBusy;
        default:        expect_result = HoRefused;
      endcase
    end
    check(rec_seen.ho_result == expect_result, $sformatf("handoff result %0d, expected %0d",
                                                         rec_seen.ho_result, expect_result));
    check(ho_requests - ho_before == ((expect_result == HoNone || expect_result == HoLate) ? 0 : 1),
          "handoff requests sent");
    if (expect_result != HoNone && expect_result != HoLate) begin
      check(ho_seen.chan == 7'(s.chan) && ho_seen.start_index == m.start_index &&
            ho_seen.start_chip == m.chip && ho_seen.start_frac == m.frac &&
            ho_seen.carr_freq == m.carr && ho_seen.code_freq == m.code,
            $sformatf("handoff %0d/%0d/%08h/%08h/%08h, model %0d/%0d/%08h/%08h/%08h",
                      ho_seen.start_index, ho_seen.start_chip, ho_seen.start_frac,
                      ho_seen.carr_freq, ho_seen.code_freq, m.start_index, m.chip, m.frac,
                      m.carr, m.code));
    end
    if (expect_result != HoNone) begin
      expect_reg(RHoLow, m.start_index[31:0], "HO_INDEX_LO");
      expect_reg(RHoHigh, 32'(m.start_index[47:32]), "HO_INDEX_HI");
      expect_reg(RHoChip, 32'(m.chip), "HO_CHIP");
      expect_reg(RHoFrac, m.frac, "HO_FRAC");
      expect_reg(RHoCarr, m.carr, "HO_CARR");
      expect_reg(RHoCode, m.code, "HO_CODE");
    end
    check(cap_start_slot_ok && cap_valid_slot_ok && cap_start_index == 48'(first_round),
          "cap_start_i in slot 4 of the first round and samples in slot 9");
    if (expect_result == HoNone) begin
      check(rec_rise_cycle == done_cycle + 8, $sformatf("record offered %0d cycles after done",
                                                        rec_rise_cycle - done_cycle));
    end else if (expect_result == HoLate) begin
      check(rec_rise_cycle == done_cycle + 45, $sformatf(
            "record after a late handoff offered %0d cycles after done",
            rec_rise_cycle - done_cycle));
    end else begin
      check(ho_rise_cycle == done_cycle + 42, $sformatf("handoff offered %0d cycles after done",
                                                        ho_rise_cycle - done_cycle));
      check(rec_rise_cycle == ho_ready_cycle + 3, $sformatf(
            "record offered %0d cycles after the handoff answer", rec_rise_cycle - ho_ready_cycle));
    end
    repeat (3) @(posedge clk);
    check(irq_done_count - irq_before == 1, "acq_done pulse");
    check(irq_handoff_count - irqh_before ==
          ((expect_result == HoBusy || expect_result == HoRefused || expect_result == HoLate) ? 1 : 0),
          "acq_handoff pulse");
    rd(RStatus, data);
    check(data[3:0] == 4'h0 && data[4] == detected && data[5] == s.fault &&
          data[8:6] == 3'(expect_result), $sformatf("STATUS 0x%08h after the search", data));
  endtask

  function automatic search_t base_search();
    search_t s;
    s = '{len: 1023, boc: 1'b0, dec: 20, noncoh_m1: 0, hyp: 700, bin: 5, band: 0,
          window_first: 690, window_count_m1: 19, shift: 6, centre: 32'd104960,
          threshold: 16'h0030, handoff: 1'b1, chan: 9, margin: 200000,
          code_freq: 32'd107374182, aid: 32'd2789153, start_now: 1'b0, start_ahead: 300,
          answer: HandoffStarted, fault: 1'b0, blank: 1'b0, expect_hyp: 1'b1};
    return s;
  endfunction

  // register checks
  task automatic check_registers();
    logic [31:0] data;
    expect_reg(RStatus, 32'h0, "STATUS after reset");
    expect_reg(RCode, 32'd1022, "CODE after reset");
    expect_reg(RSearch, 32'h0600_0000, "SEARCH after reset");
    expect_reg(RThreshold, 32'h0100, "THRESHOLD after reset");
    expect_reg(RWindow, 32'h0, "WINDOW after reset");
    // byte strobes merge into the register
    begin
      logic [31:0] rdata;
      logic        err;
      reg_access(1'b1, RCentre, 32'h1122_3344, 4'hF, rdata, err);
      reg_access(1'b1, RCentre, 32'hAABB_CCDD, 4'b0101, rdata, err);
      expect_reg(RCentre, 32'h11BB_33DD, "CENTRE after a strobed write");
      reg_access(1'b1, RMargin, 32'hFFFF_FFFF, 4'hF, rdata, err);
      expect_reg(RMargin, 32'h00FF_FFFF, "MARGIN width");
      reg_access(1'b1, RHoChan, 32'hFFFF_FFFF, 4'hF, rdata, err);
      expect_reg(RHoChan, 32'h7F, "HANDOFF_CHAN width");
      reg_access(1'b1, RStartHigh, 32'hFFFF_FFFF, 4'hF, rdata, err);
      expect_reg(RStartHigh, 32'hFFFF, "START_HI width");
      reg_access(1'b1, RDrift, 32'hFFFF_8001, 4'hF, rdata, err);
      expect_reg(RDrift, 32'h8001, "DRIFT width");
    end
    // illegal accesses
    rd(RCmd, data, 1'b1);
    wr(RStatus, 32'h0, 1'b1);
    wr(RCapLow, 32'h0, 1'b1);
    wr(RHoFrac, 32'h0, 1'b1);
    rd(12'h070, data, 1'b1);
    wr(12'h070, 32'h0, 1'b1);
    rd(12'h0C2, data, 1'b1);
    rd(RCodeMem, data, 1'b1);
    wr(RCodeMem + 12'd1280, 32'h0, 1'b1);
    wr(12'h7FC, 32'h0, 1'b1);
  endtask

  // starts that are refused
  task automatic check_bad_starts();
    wr(RHoChan, 32'd5);
    wr(RCode, 32'd1000);
    wr(RCmd, 32'h1, 1'b1);
    wr(RCode, {15'b0, 1'b1, 2'b0, 14'd2045});
    wr(RCmd, 32'h1, 1'b1);
    wr(RCode, 32'd1022);
    wr(RSearch, {4'b0, 4'd6, 6'b0, 2'(NumBands), 16'b0});
    wr(RCmd, 32'h1, 1'b1);
    wr(RSearch, {4'b0, 4'd6, 6'b0, 2'd0, 11'b0, 5'd20});
    wr(RCmd, 32'h1, 1'b1);
    wr(RSearch, {4'b0, 4'd6, 6'b0, 2'd0, 7'b0, 1'b1, 3'b0, 5'd0});
    wr(RWindow, {16'd100, 16'd2046});
    wr(RCmd, 32'h1, 1'b1);
    wr(RWindow, {16'd2046, 16'd0});
    wr(RCmd, 32'h1, 1'b1);
    wr(RWindow, {16'd100, 16'd1945});
    wr(RSearch, {4'b0, 4'd6, 6'b0, 2'd0, 6'b0, 1'b1, 1'b1, 3'b0, 5'd0});
    wr(RHoChan, 32'(NumChannels));
    wr(RCmd, 32'h1, 1'b1);
    check(dut.state_q == 0, "refused starts leave the engine idle");
  endtask

  // abort in each phase, then a start that goes through
  task automatic check_abort(int phase);
    logic [31:0] data;
    int          recs_before;
    recs_before = rec_count;
    wr(RSearch, {4'b0, 4'd6, 6'b0, 2'd0, 4'b0, 1'b1, 1'b0, 1'b0, 1'b1, 3'b0, 5'd0});
    wr(RWindow, {16'd7, 16'd100});
    wr(RCmd, 32'h1);
    wr(RCmd, 32'h1, 1'b1);
    if (phase == 1) begin
      repeat (5000) @(posedge clk);
    end else if (phase == 2) begin
      while (dut.state_q != 3) @(posedge clk);
      repeat (10) @(posedge clk);
    end
    wr(RCmd, 32'h2);
    repeat (20) @(posedge clk);
    rd(RStatus, data);
    check(data[3:0] == 4'h0, $sformatf("abort in phase %0d left STATUS 0x%08h", phase, data));
    check(rec_count == recs_before, "an aborted search writes no record");
    wr(RCodeMem, 32'h0);
  endtask

  // An ABORT acting in a chosen slot of the last round of snapshot sample k must offer no sample
  // after its own cycle. In slot 4 the capture loads the round's cosine and sine, and sample k
  // would follow in slot 9 of that round.
  task automatic check_abort_last_round(int k, int slot);
    localparam int unsigned Dec = 20;
    logic [31:0] data;
    longint      first_round;
    longint      abort_round;
    longint      request_round;
    int          request_slot;
    longint      abort_cycle;
    int          recs_before;
    int          samples_before;
    int          late_samples;
    int          late_done;

    wr(RCode, 32'd1022);
    wr(RSearch, {4'b0, 4'd6, 6'b0, 2'd0, 4'b0, 1'b1, 1'b0, 1'b0, 1'b0, 3'b0, 5'd0});
    recs_before = rec_count;
    wr(RCmd, 32'h1);
    first_round = longint'(round.index) + (round.slot == '0 ? 0 : 1);
    abort_round = first_round + longint'(Dec) * k + Dec - 1;

    // the command acts in the cycle of its answer, one cycle after the request
    request_round = slot == 0 ? abort_round - 1 : abort_round;
    request_slot  = slot == 0 ? SLOTS - 1 : slot - 1;
    do @(negedge clk);
    while (!(longint'(round.index) == request_round && round.slot == slot_t'(request_slot)));
    req.valid = 1'b1;
    req.write = 1'b1;
    req.addr  = Base | 20'(RCmd);
    req.wdata = 32'h2;
    req.wstrb = 4'hF;
    @(negedge clk);
    abort_cycle = cycle;
    check(rsp.ready && !rsp.err && longint'(round.index) == abort_round &&
          round.slot == slot_t'(slot), $sformatf(
          "abort %0d/%0d answered (ready %0b err %0b) in round %0d slot %0d, planned round %0d",
          k, slot, rsp.ready, rsp.err, round.index, round.slot, abort_round));
    @(negedge clk);
    req = '0;
    check(cap_starts > 0 && cap_start_index == 48'(first_round),
          $sformatf("abort %0d/%0d: capture began in round %0d, expected %0d", k, slot,
                    cap_start_index, first_round));
    samples_before = cap_seen.size();
    check(samples_before == k + (slot >= 9 ? 1 : 0), $sformatf(
          "abort %0d/%0d: %0d samples up to the abort", k, slot, samples_before));

    // three rounds after the action cycle
    late_samples = 0;
    late_done    = 0;
    for (int c = 0; c < 3 * SLOTS; c++) begin
      if (dut.u_search.cap_valid_i || free_cap_valid) late_samples++;
      if (dut.cap_done || free_cap_done) late_done++;
      @(negedge clk);
    end
    check(late_samples == 0 && cap_seen.size() == samples_before,
          $sformatf("abort %0d/%0d at cycle %0d: %0d samples offered after it", k, slot,
                    abort_cycle, late_samples));
    check(late_done == 0, $sformatf("abort %0d/%0d: capture done after it", k, slot));
    rd(RStatus, data);
    check(data[3:0] == 4'h0, $sformatf("abort %0d/%0d left STATUS 0x%08h", k, slot, data));
    check(rec_count == recs_before, $sformatf("abort %0d/%0d wrote a record", k, slot));
  endtask

  // A request presented in the current cycle, held until the unit answers it in the next, and
  // the answer. A read samples its register in the cycle of the request.
  task automatic request_now(input bit write, input logic [11:0] off, input logic [31:0] wdata,
                             output logic [31:0] rdata, output logic err);
    req.valid = 1'b1;
    req.write = write;
    req.addr  = Base | 20'(off);
    req.wdata = wdata;
    req.wstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    check(rsp.ready, $sformatf("access to 0x%03h not answered in the cycle after its request", off));
    rdata = rsp.rdata;
    err   = rsp.err;
  endtask

  // The engine is in state 7 for exactly one cycle after an ABORT that ends a search. An ABORT
  // requested in cycle U acts in U + 1, so a read that samples ACQ_STATUS in U + 2 returns STATE
  // 7 and one that samples it in U + 3 returns 0.
  localparam int unsigned AbortStateFirst = 2;
  localparam int unsigned AbortStateCycles = 1;

  task automatic check_abort_state(int phase, int read_at);
    logic [31:0] data;
    logic        err;
    int          expect_state;
    wr(RCode, 32'd1022);
    wr(RStartLow, 32'(round.index) + 32'd1_000_000);
    wr(RStartHigh, 32'(round.index[47:32]));
    wr(RSearch, {4'b0, 4'd6, 6'b0, 2'd0, 4'b0, phase == 2, 1'b0, 1'b0, 1'b1, 3'b0, 5'd0});
    wr(RCmd, 32'h1);
    do rd(RStatus, data); while (data[2:0] != 3'(phase));
    @(negedge clk);
    request_now(1'b1, RCmd, 32'h2, data, err);
    check(!err, "ABORT refused");
    for (int k = 2; k <= read_at; k++) begin
      @(negedge clk);
      req = '0;
    end
    request_now(1'b0, RStatus, 32'h0, data, err);
    @(negedge clk);
    req = '0;
    expect_state = read_at >= AbortStateFirst && read_at < AbortStateFirst + AbortStateCycles ?
        7 : 0;
    check(!err && data[2:0] == 3'(expect_state) && data[3] == (expect_state != 0), $sformatf(
          "ABORT in state %0d: ACQ_STATUS sampled %0d cycles after the request is 0x%08h, STATE %0d expected",
          phase, read_at, data, expect_state));
    rd(RStatus, data);
    check(data[3:0] == 4'h0, $sformatf("ABORT in state %0d left STATUS 0x%08h", phase, data));
  endtask

  // ACQ_CAP_INDEX takes the first captured round r0 at the end of slot 3 of r0, so a read that
  // samples it in slot 3 of r0 returns 0, the value of the START, and one in slot 4 returns r0.
  localparam int unsigned CapIndexSlot = 4;

  task automatic check_cap_index_read(int slot);
    logic [31:0] data;
    logic [31:0] high;
    logic        err;
    longint      r0;
    longint      expect_index;
    wr(RCode, 32'd1022);
    wr(RSearch, {4'b0, 4'd6, 6'b0, 2'd0, 4'b0, 1'b0, 1'b0, 1'b0, 1'b1, 3'b0, 5'd0});
    r0 = longint'(round.index) + 40;
    wr(RStartLow, 32'(r0));
    wr(RStartHigh, 32'(r0 >> 32));
    wr(RCmd, 32'h1);
    do @(negedge clk);
    while (!(longint'(round.index) == r0 && round.slot == slot_t'(slot)));
    request_now(1'b0, RCapLow, 32'h0, data, err);
    @(negedge clk);
    req = '0;
    rd(RCapHigh, high);
    expect_index = slot >= CapIndexSlot ? r0 : 0;
    check(!err && {high[15:0], data} == 48'(expect_index), $sformatf(
          "ACQ_CAP_INDEX sampled in slot %0d of round %0d is %0d, expected %0d", slot, r0,
          {high[15:0], data}, expect_index));
    wr(RCmd, 32'h2);
    rd(RStatus, data);
    check(data[3:0] == 4'h0, $sformatf("capture index case left STATUS 0x%08h", data));
  endtask

  // a core reset in mid-search, and an access in the first cycle after it
  task automatic check_reset();
    logic [31:0] data;
    wr(RSearch, {4'b0, 4'd6, 6'b0, 2'd0, 4'b0, 1'b1, 1'b0, 1'b0, 1'b1, 3'b0, 5'd0});
    wr(RCmd, 32'h1);
    repeat (3000) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    req.valid = 1'b1;
    req.write = 1'b0;
    req.addr  = Base | 20'(RStatus);
    req.wstrb = 4'h0;
    check(rsp.ready == 1'b0, "no answer while in reset");
    rst_n = 1'b1;
    @(posedge clk);
    #0.1;
    check(rsp.ready == 1'b1 && rsp.err == 1'b0 && rsp.rdata == 32'h0,
          "STATUS answered idle in the first cycle after reset");
    @(posedge clk);
    @(negedge clk);
    req = '0;
    expect_reg(RCode, 32'd1022, "CODE back at reset value");
    check(ho_valid == 1'b0 && rec_valid == 1'b0, "nothing offered after reset");
  endtask

  initial begin
    search_t s;
    req = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (30) @(negedge clk);

    check_registers();
    check_bad_starts();
    load_code(1023);

    // detection handed off to an idle channel, with the ring stalling the record
    s = base_search();
    ring_stall = 97;
    run_search(s);
    ring_stall = 0;

    // the channel manager answers busy, with ACQ_STATUS answered in the cycle after the take
    ring_manual = 1'b1;
    rec_ready   = 1'b0;
    take_offset = 1;
    s = base_search();
    s.answer = HandoffBusy;
    s.hyp = 1200;
    s.window_first = 1190;
    s.bin = -7;
    run_search(s);

    // refused, with a negative centre, and a capture that starts late, with ACQ_STATUS answered
    // two cycles after the take
    take_offset = 2;
    s.answer = HandoffRefused;
    s.bin = 0;
    s.centre = 32'hFFF0_0000;
    s.start_ahead = -5;
    run_search(s);
    take_offset = 0;
    ring_manual = 1'b0;

    // late handoff after an immediate start, in a window that wraps to hypothesis 0
    s = base_search();
    s.margin = 0;
    s.start_now = 1'b1;
    s.hyp = 3;
    s.window_first = 2040;
    run_search(s);

    // a full search without detection, with invalid and blanked samples in the capture
    s = base_search();
    s.window_count_m1 = -1;
    s.threshold = 16'hFFFF;
    s.fault = 1'b1;
    s.blank = 1'b1;
    run_search(s);

    check_abort(0);
    check_abort(1);
    check_abort(2);
    for (int k = 2; k <= 6; k++) check_abort_last_round(k, 4);
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot != 4) check_abort_last_round(3, slot);
    end
    for (int phase = 1; phase <= 2; phase++) begin
      check_abort_state(phase, 2);
      check_abort_state(phase, 3);
    end
    check_cap_index_read(3);
    check_cap_index_read(4);

    // BOC at ten rounds a sample, handoff off
    load_code(1023);
    s = base_search();
    s.handoff = 1'b0;
    s.boc = 1'b1;
    s.dec = 10;
    s.hyp = 2801;
    s.window_first = 2790;
    s.shift = 6;
    run_search(s);

    // 10,230 chips at two rounds a sample in 1-bit storage, then three noncoherent milliseconds
    load_code(10230);
    s = base_search();
    s.len = 10230;
    s.dec = 2;
    s.hyp = 15003;
    s.window_first = 14990;
    s.shift = 5;
    s.bin = -3;
    s.code_freq = 32'd1073741824;
    run_search(s);
    load_code(1023);
    s = base_search();
    s.noncoh_m1 = 2;
    s.hyp = 2040;
    s.window_first = 2026;
    run_search(s);

    check_reset();

    $display("capture: %0d cycles with the capture clock stopped, %0d cycles differ",
             capture_gated, capture_mismatches);
    check(capture_gated > 0, "the capture clock stopped at some time");
    $display("counter reads at the boundary: SEARCHES %0d in, %0d out; blanked %0d in, %0d out",
             searches_edge_in, searches_edge_out, blanked_edge_in, blanked_edge_out);
    check(searches_edge_in > 0 && searches_edge_out > 0 && blanked_edge_in > 0 &&
          blanked_edge_out > 0, "counter reads on both sides of each boundary");
    check(capture_mismatches == 0, "the gated capture equals the free-running one");

    $display("acq: %0d checks passed, %0d failed", passed, failed);
    if (failed == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
