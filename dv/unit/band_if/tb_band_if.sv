`timescale 1ns / 1fs

module tb_band_if;
  import csh_pkg::*;
  import band_if_model_pkg::*;

  localparam longint Watchdog = 8_000_000;
  localparam real CorePeriod = 1.746;
  localparam real BandNominal = 14.0 * CorePeriod;

  localparam logic [19:0] Base = 20'h02100;
  localparam logic [19:0] Status = Base + 20'h00;
  localparam logic [19:0] FaultCount = Base + 20'h04;
  localparam logic [19:0] FaultCause = Base + 20'h08;
  localparam logic [19:0] DropCount = Base + 20'h0C;
  localparam logic [19:0] Agc = Base + 20'h10;
  localparam logic [19:0] Requant = Base + 20'h14;
  localparam logic [19:0] StatWindow = Base + 20'h18;
  localparam logic [19:0] StatSeq = Base + 20'h1C;
  localparam logic [19:0] StatMag = Base + 20'h20;
  localparam logic [19:0] StatPow = Base + 20'h24;
  localparam logic [19:0] StatFull = Base + 20'h28;
  localparam logic [19:0] StartLo = Base + 20'h2C;
  localparam logic [19:0] StartHi = Base + 20'h30;
  localparam logic [19:0] Slip = Base + 20'h34;
  localparam logic [19:0] Recentre = Base + 20'h38;
  localparam logic [19:0] AgcCtrl = Base + 20'h3C;
  localparam logic [19:0] Lockout = Base + 20'h44;
  localparam logic [19:0] Lockouts = Base + 20'h48;
  localparam int unsigned LimitDefault = 63;
  localparam int unsigned TopLevel = 12;
  // rounds a sample waits after the band interface's own round, to match the mitigated bands
  localparam int unsigned PadRounds = 33;

  // Reset handshake of the fifo. The other side closes on its second clock edge after the
  // assertion and answers on its third. The request ends on the fifth edge of its own clock after
  // the release, or on the third after the answer if that is later. After a band reset the read
  // side opens on the third core edge after the request ends, and the first sample is stored on
  // the third band edge after that. After a core reset the first sample is stored on the fourth
  // band edge after the request ends, and the read side opens on the second core edge after the
  // third of those band edges.
  localparam int unsigned ClosedEdges = 2;
  localparam int unsigned AnswerEdges = 3;
  localparam int unsigned AnswerCycles = 3;
  localparam int unsigned RequestEdges = 5;
  localparam int unsigned CoreReleaseCycles = 5;
  localparam int unsigned BandOpenCycles = 3;
  localparam int unsigned BandFirstEdges = 3;
  localparam int unsigned CoreReleaseEdges = 3;
  localparam int unsigned CoreOpenEdges = 2;
  localparam int unsigned CoreOpenCycles = 2;
  // band edges the write side needs to see the first pop after the reads were held
  localparam int unsigned DropLag = 3;

  logic       clk;
  logic       rst_n;
  logic       band_clk;
  logic       band_rst_n;
  logic       band_valid;
  logic [7:0] band_i;
  logic [7:0] band_q;
  logic [5:0] band_agc;
  round_t     round;
  reg_req_t   req;
  reg_rsp_t   rsp;
  sample3_t   sample;
  logic       fault;

  csh_band_if #(
    .BandIndex (1)
  ) dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .band_clk_i   (band_clk),
    .band_rst_ni  (band_rst_n),
    .band_valid_i (band_valid),
    .band_i_i     (band_i),
    .band_q_i     (band_q),
    .band_agc_o   (band_agc),
    .round_i      (round),
    .reg_req_i    (req),
    .reg_rsp_o    (rsp),
    .mit_sample_o (),
    .requant_o    (),
    .mit_agc_i    ('0),
    .seed_valid_o (),
    .seed_o       (),
    .sample_o     (sample),
    .fault_o      (fault),
    .lockout_o    ()
  );

  int unsigned passed;
  int unsigned failed;
  longint      cycle;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // core clock and the round counter a time base would drive; the drop tests may hold it
  bit     freeze_rounds;
  longint round_count;

  initial clk = 1'b0;
  always #(CorePeriod / 2) clk = ~clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round.index      <= '0;
      round.slot       <= '0;
      round.start      <= 1'b1;
      round.meas_epoch <= 1'b0;
    end else if (!(freeze_rounds && round.slot == 8)) begin
      round.slot  <= round.slot == 13 ? '0 : round.slot + 1;
      round.start <= round.slot == 13;
      if (round.slot == 13) begin
        round.index <= round.index + 1;
        round_count++;
      end
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // band clock with a settable period, a stop and a random start phase
  real band_half;
  bit  band_stopped;

  initial begin
    band_clk = 1'b0;
    #(($urandom_range(1000) / 1000.0) * BandNominal);
    forever begin
      #(band_half);
      if (!band_stopped) begin
        band_clk = ~band_clk;
      end
    end
  end

  // band samples: n counts every band clock edge
  typedef enum {
    DataTimeline,
    DataRandom
  } data_mode_e;

  typedef struct {
    logic [7:0] i;
    logic [7:0] q;
    bit         timeline;
  } band_sample_t;

  data_mode_e   data_mode;
  longint       n_next;

  // read side model, stepped once a core cycle from each core reset release on
  typedef struct {
    longint round;
    bit     valid;
    longint edge_index;
  } pop_round_t;

  band_read_model model = new();
  pop_round_t     model_pops[$];
  bit             sweep_mode;
  int unsigned    presented_checks;
  bit             model_on;
  longint         model_cycle;
  bit             model_pending;
  model_round_t   model_round;
  int unsigned    model_rounds;
  int unsigned    model_errors;
  int unsigned    level_errors;
  band_sample_t history[longint];
  bit           drop_valid_once;
  longint       release_edge;
  bit           watch_release;
  int unsigned  drops_seen;

  // values that requantize to each code with the default thresholds 16, 32, 48
  function automatic logic [7:0] timeline_value(int unsigned code);
    logic [7:0] magnitudes[4];
    magnitudes = '{8'd8, 8'd24, 8'd40, 8'd100};
    return code[2] ? 8'(-magnitudes[code[1:0]]) : magnitudes[code[1:0]];
  endfunction

  function automatic logic [7:0] random_value();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 4) return 8'h80;
    if (pick < 8) return 8'h7F;
    if (pick < 60) return 8'($signed($urandom_range(80)) - 40);
    return 8'($urandom());
  endfunction

  always @(negedge band_clk) begin
    band_sample_t s;
    if (data_mode == DataTimeline) begin
      s.i = timeline_value(n_next % 8);
      s.q = timeline_value((n_next / 8) % 8);
      s.timeline = 1'b1;
    end else begin
      s.i = random_value();
      s.q = random_value();
      s.timeline = 1'b0;
    end
    history[n_next] = s;
    band_i = s.i;
    band_q = s.q;
    band_valid = !drop_valid_once;
    drop_valid_once = 1'b0;
    if (history.exists(n_next - 40000)) history.delete(n_next - 40000);
  end

  always @(posedge band_clk) begin
    if (model_on) model.band_edge(n_next, 48'(n_next), model_cycle, band_valid);
    drops_seen += dut.u_fifo.wr_drop_o;
    if (watch_release && band_rst_n && rst_n) begin
      release_edge = n_next;
      watch_release = 1'b0;
    end
    n_next++;
  end

  // The core flops of the band interface see the fifo's read side; every signal they take from
  // it must change only at a core clock edge, whatever the band reset does. The AGC output
  // changes only at band clock edges and keeps its value while the core is in reset.
  realtime     core_edge_time = -1;
  realtime     band_edge_time = -1;
  int unsigned crossing_errors = 0;
  bit          core_reset_seen = 1'b0;

  always @(posedge clk) core_edge_time = $realtime;
  always @(posedge band_clk) band_edge_time = $realtime;

  always @(dut.rd_empty or dut.rd_level or dut.rd_in_reset) begin
    if (rst_n && core_reset_seen && $realtime != core_edge_time) begin
      crossing_errors++;
      $error("fifo read side changed between core clock edges (empty %0b level %0d in reset %0b)",
             dut.rd_empty, dut.rd_level, dut.rd_in_reset);
    end
  end

  always @(dut.rd_entry or dut.rd_gap or dut.rd_drop_count) begin
    if (rst_n && core_reset_seen && !dut.rd_empty && $realtime != core_edge_time) begin
      crossing_errors++;
      $error("fifo head entry changed between core clock edges while shown");
    end
  end

  always @(band_agc) begin
    if (band_rst_n && core_reset_seen && $realtime != band_edge_time) begin
      crossing_errors++;
      $error("band_agc_o changed between band clock edges");
    end
    if (band_rst_n && core_reset_seen && !rst_n) begin
      crossing_errors++;
      $error("band_agc_o changed to %02h during a core reset", band_agc);
    end
  end

  // requantizer reference; a change applies from the presented round thresholds_from
  logic [7:0] thresholds[3];
  logic [7:0] thresholds_next[3];
  bit         thresholds_pending = 1'b0;
  longint     thresholds_from;

  function automatic logic [2:0] ref_code_with(logic [7:0] x, logic [7:0] levels[3]);
    int magnitude;
    int level;
    magnitude = x[7] ? 256 - int'(x) : int'(x);
    level = 0;
    for (int k = 0; k < 3; k++) begin
      if (magnitude >= int'(levels[k])) level++;
    end
    return {x[7], 2'(level)};
  endfunction

  function automatic logic [2:0] ref_code(logic [7:0] x);
    return ref_code_with(x, thresholds);
  endfunction

  function automatic int code_to_timeline(logic [2:0] code);
    return int'(code);
  endfunction

  function automatic logic [4:0] cause_bits(cause_e cause);
    case (cause)
      CauseUnderflow: return 5'b00001;
      CauseOverflow:  return 5'b00010;
      CauseMissing:   return 5'b00100;
      CauseRecentre:  return 5'b01000;
      default:        return 5'b00000;
    endcase
  endfunction

  // counted events of the model by the cycle that decides them: the round start of a fault, and
  // the cycle in which an entry with the gap flag leaves the fifo
  typedef struct {
    longint cycle;
    cause_e cause;
    int     count;
  } count_event_t;

  count_event_t fault_events[$];
  count_event_t drop_events[$];
  longint       drops_logged = 0;

  // The model decides cycle c at the edge that ends it. The round start's sample and cause are
  // in the unit's stage a registers in the next cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      model_pending = 1'b0;
      model.reset();
    end else if (model_on) begin
      if (model_pending) begin
        csh_band_if_pkg::sample8_t got;
        logic [4:0] got_cause;
        got = dut.mit_sample_o;
        got_cause = {dut.ent_cause_q.recentre, dut.ent_cause_q.missing, dut.ent_cause_q.overflow,
                     dut.ent_cause_q.underflow} | {dut.ent_cause_q.reset, 4'b0};
        model_rounds++;
        if (sweep_mode) begin
          model_pops.push_back('{round: longint'(round.index), valid: model_round.valid,
                                 edge_index: model_round.edge_index});
        end
        if (got.valid != model_round.valid || got_cause != cause_bits(model_round.cause) ||
            (model_round.valid && (!history.exists(model_round.edge_index) ||
             got.iq.i != history[model_round.edge_index].i ||
             got.iq.q != history[model_round.edge_index].q))) begin
          model_errors++;
          if (model_errors <= 10) begin
            $error("round %0d: delivered valid %0b %02h/%02h cause %05b, model valid %0b edge %0d cause %05b",
                   longint'(round.index) - 1, got.valid, got.iq.i, got.iq.q, got_cause,
                   model_round.valid, model_round.edge_index, cause_bits(model_round.cause));
          end
        end
      end
      model.step(model_cycle, round.start, int'(dut.limit));
      if (model.round_done && model.result.cause != CauseNone) begin
        fault_events.push_back('{cycle: model_cycle, cause: model.result.cause, count: 1});
      end
      if (model.drop_total < drops_logged) drops_logged = 0;
      if (model.drop_total != drops_logged) begin
        drop_events.push_back('{cycle: model_cycle, cause: CauseOverflow,
                                count: int'(model.drop_total - drops_logged)});
        drops_logged = model.drop_total;
      end
      if (model.level != int'(dut.seen_level)) begin
        level_errors++;
        if (level_errors <= 10) begin
          $error("cycle %0d: read side sees %0d entries, model %0d", model_cycle, dut.seen_level,
                 model.level);
        end
      end
      model_pending = model.round_done;
      model_round = model.result;
    end
    model_cycle++;
  end

  // output checker. Band edge n rides round n + offset from the first sample after a start on;
  // only a recentring may change the offset, and the change must show in SLIP.
  longint      offset;
  bit          started;
  bit          restart_pending;
  bit          in_invalid_run;
  longint      n_start;
  longint      last_align_round;
  int unsigned fault_pulses;
  int unsigned valid_rounds;
  int unsigned invalid_rounds;
  int unsigned invalid_run;
  int unsigned longest_invalid_run;
  int unsigned last_invalid_run;
  int unsigned shift_errors;
  int unsigned data_errors;
  int unsigned skip_data_checks;
  longint      first_n_after_reset;
  bit          expect_first;
  bit          shifts_allowed;
  int unsigned shift_events;
  longint      shift_total;
  longint      last_shift;
  int          slip_model;
  bit          slip_saturated_model;
  int unsigned pulse_runs[$];

  // entries the read side sees at each round start, for the recentring limit (the model checks
  // the count in every cycle)
  int unsigned top_run;
  int unsigned top_run_prev;
  // top runs of the last rounds, because a fault pulse comes PadRounds rounds after its cause
  int unsigned top_run_hist[PadRounds+1];
  int unsigned top_runs_at_pulse[$];

  // window sums of the samples presented, for the power statistics
  bit          stat_on;
  longint      stat_first_round;
  int unsigned stat_window;
  longint      stat_mag[int unsigned];
  longint      stat_pow[int unsigned];
  longint      stat_full[int unsigned];

  function automatic int abs8(logic [7:0] x);
    return x[7] ? 256 - int'(x) : int'(x);
  endfunction

  function automatic int sq8(logic [7:0] x);
    return $signed(x) * $signed(x);
  endfunction

  function automatic int saturate16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  // the latest band edge whose timeline code matches the sample; the band path is far
  // shorter than the 64-sample period of the timeline
  function automatic longint learn_edge();
    int residue;
    longint n;
    residue = code_to_timeline(sample.i) + 8 * code_to_timeline(sample.q);
    n = n_next - 1;
    while (n % 64 != residue) n--;
    return n;
  endfunction

  function automatic bit sample_matches(longint n);
    if (!history.exists(n)) return 1'b0;
    return sample.i == ref_code(history[n].i) && sample.q == ref_code(history[n].q);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      started        = 1'b0;
      in_invalid_run = 1'b0;
      invalid_run    = 0;
      top_run        = 0;
    end else if (round.start) begin
      longint r;
      r = longint'(round.index);
      if (thresholds_pending && r >= thresholds_from) begin
        thresholds = thresholds_next;
        thresholds_pending = 1'b0;
      end
      top_run_prev = top_run_hist[PadRounds];
      top_run = dut.seen_level >= TopLevel ? top_run + 1 : 0;
      for (int k = PadRounds; k > 0; k--) top_run_hist[k] = top_run_hist[k-1];
      top_run_hist[0] = top_run;
      // in the sweeps the model gives the sample of every round, from its pop round
      if (sweep_mode) begin
        while (model_pops.size() > 0 && model_pops[0].round < r - PadRounds - 1) begin
          void'(model_pops.pop_front());
        end
        if (model_pops.size() > 0 && model_pops[0].round == r - PadRounds - 1) begin
          pop_round_t x;
          x = model_pops.pop_front();
          presented_checks++;
          check(sample.valid == x.valid && (!x.valid || sample_matches(x.edge_index)), $sformatf(
                "round %0d: presented valid %0b %0d/%0d, model valid %0b edge %0d", r,
                sample.valid, sample.i, sample.q, x.valid, x.edge_index));
        end
      end
      if (fault) begin
        fault_pulses++;
        pulse_runs.push_back(invalid_run + 1);
        top_runs_at_pulse.push_back(top_run_prev);
      end
      if (!sample.valid) begin
        if (started && !in_invalid_run && !fault) begin
          shift_errors++;
          $error("round %0d: invalid sample without a fault pulse", r);
        end
        in_invalid_run = 1'b1;
        invalid_rounds++;
        invalid_run++;
        check(sample.i == 0 && sample.q == 0 && !sample.blanked, "invalid sample not zero");
      end else begin
        longint n;
        valid_rounds++;
        if (invalid_run > 0) begin
          last_invalid_run = invalid_run;
          if (invalid_run > longest_invalid_run) longest_invalid_run = invalid_run;
        end
        invalid_run = 0;
        check(!sample.blanked, "band interface set blanked");
        if (sweep_mode) begin
          n = -1;
        end else if (!started || (restart_pending && in_invalid_run)) begin
          n = learn_edge();
          if (!history.exists(n) || !history[n].timeline) begin
            data_errors++;
            $error("round %0d: started on a sample that is not a timeline sample", r);
          end
          if (expect_first) begin
            check(n == first_n_after_reset, $sformatf(
                  "first sample after reset is band edge %0d, expected %0d", n,
                  first_n_after_reset));
            expect_first = 1'b0;
          end
          offset = r - n;
          n_start = n;
          started = 1'b1;
          restart_pending = 1'b0;
          last_align_round = r;
        end else begin
          n = r - offset;
          // after a run of substitutes the sample is located afresh, which finds a shift of any size
          if (in_invalid_run && data_mode == DataTimeline && skip_data_checks == 0) begin
            longint found;
            found = learn_edge();
            if (found != n) begin
              last_shift = found - n;
              shift_events++;
              shift_total += last_shift;
              if (longint'(slip_model) + last_shift != saturate16(longint'(slip_model) + last_shift))
                slip_saturated_model = 1'b1;
              slip_model = saturate16(longint'(slip_model) + last_shift);
              $display("round %0d: band moved by %0d samples", r, last_shift);
              if (!shifts_allowed) begin
                shift_errors++;
                $error("round %0d: band moved by %0d samples where no recentring was due", r,
                       last_shift);
              end
              offset = r - found;
              n = found;
            end
          end
          if (!history.exists(n)) begin
            data_errors++;
            $error("round %0d: no band sample %0d", r, n);
          end else if (skip_data_checks == 0 && !sample_matches(n)) begin
            data_errors++;
            if (data_errors < 10) begin
              $error("round %0d sample %0d: code %0d/%0d, expected %0d/%0d from %0d/%0d", r, n,
                     sample.i, sample.q, ref_code(history[n].i), ref_code(history[n].q),
                     $signed(history[n].i), $signed(history[n].q));
            end
          end
        end
        if (stat_on && r >= stat_first_round && history.exists(n)) begin
          int unsigned w;
          w = int'((r - stat_first_round) / stat_window) + 1;
          stat_mag[w] += abs8(history[n].i) + abs8(history[n].q);
          stat_pow[w] += sq8(history[n].i) + sq8(history[n].q);
          stat_full[w] += (history[n].i == 8'h80 || history[n].i == 8'h7F ||
                           history[n].q == 8'h80 || history[n].q == 8'h7F);
        end
        in_invalid_run = 1'b0;
      end
      if (skip_data_checks > 0) skip_data_checks--;
    end
  end

  // register port
  task automatic reg_access(input bit write, input logic [19:0] addr, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] rdata,
                            output logic err);
    @(negedge clk);
    req.valid = 1'b1;
    req.write = write;
    req.addr  = addr;
    req.wdata = data;
    req.wstrb = strobe;
    do @(posedge clk); while (!rsp.ready);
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

  task automatic expect_reg(logic [19:0] addr, logic [31:0] value, string what);
    logic [31:0] got;
    read_reg(addr, got);
    check(got == value, $sformatf("%s: read %08h, expected %08h", what, got, value));
  endtask

  // lockout pulses by round and slot, as round * 14 + slot
  longint lockout_pulses[$];

  always @(posedge clk) begin
    if (rst_n && dut.lockout) lockout_pulses.push_back(longint'(round.index) * 14 + round.slot);
  end

  // A register read requested in the current cycle; it is taken in the next cycle.
  task automatic read_taken(logic [19:0] addr, output logic [31:0] value, output longint taken);
    taken = model_cycle + 1;
    req.valid = 1'b1;
    req.write = 1'b0;
    req.addr  = addr;
    req.wdata = '0;
    req.wstrb = 4'h0;
    do @(posedge clk); while (!rsp.ready);
    value = rsp.rdata;
    check(!rsp.err, $sformatf("read %05h refused", addr));
    @(negedge clk);
    req = '0;
  endtask

  // Counter timing. A counted event decided in cycle c shows in FAULT_COUNT, FAULT_CAUSE and
  // RECENTRES (SLIP[31:24]) from cycle c + 2, slot 2 of its round, and the drop count of a gap
  // entry that leaves the fifo in cycle c shows in DROP_COUNT from c + 2. The probe reads the
  // register, waits for the unit's next event of the kind, reads again in that cycle (taken one
  // cycle later, so the count must not show yet) or in the cycle after (taken two cycles later,
  // so it must), and compares the growth with the model's events.
  localparam int unsigned CountDelay = 2;

  typedef enum {
    ProbeFaultCount,
    ProbeCause,
    ProbeRecentres,
    ProbeDrops
  } probe_e;

  bit probe_busy = 1'b0;

  // the underflow, overflow and missing fields of FAULT_CAUSE are its bytes 0 to 2
  function automatic int probe_field(probe_e kind, cause_e cause, logic [31:0] value);
    int field;
    field = cause == CauseMissing ? 2 : cause == CauseOverflow ? 1 : 0;
    case (kind)
      ProbeCause:     return int'(value[8*field+:8]);
      ProbeRecentres: return int'(value[31:24]);
      default:        return int'(value);
    endcase
  endfunction

  function automatic int events_between(probe_e kind, cause_e cause, longint after, longint upto);
    int total;
    total = 0;
    if (kind == ProbeDrops) begin
      foreach (drop_events[k]) begin
        if (drop_events[k].cycle > after && drop_events[k].cycle <= upto) begin
          total += drop_events[k].count;
        end
      end
    end else begin
      foreach (fault_events[k]) begin
        if (fault_events[k].cycle > after && fault_events[k].cycle <= upto &&
            (kind == ProbeFaultCount || fault_events[k].cause == cause)) begin
          total++;
        end
      end
    end
    return total;
  endfunction

  task automatic probe_count(probe_e kind, cause_e cause, bit late, string what);
    logic [19:0] addr;
    logic [31:0] first_value;
    logic [31:0] second_value;
    longint      taken_before;
    longint      taken_after;
    longint      event_cycle;
    int          grown;
    int          expected;
    probe_busy = 1'b1;
    addr = kind == ProbeFaultCount ? FaultCount : kind == ProbeCause ? FaultCause :
        kind == ProbeRecentres ? Slip : DropCount;
    @(negedge clk);
    read_taken(addr, first_value, taken_before);
    forever begin
      if (kind == ProbeDrops) begin
        if (dut.rd_pop && dut.rd_gap) break;
      end else if (round.start) begin
        if (kind == ProbeFaultCount ? dut.cause != '0 && !dut.cause.reset :
            kind == ProbeRecentres ? dut.cause.recentre :
            cause == CauseMissing ? dut.cause.missing :
            cause == CauseOverflow ? dut.cause.overflow : dut.cause.underflow) begin
          break;
        end
      end
      @(negedge clk);
    end
    event_cycle = model_cycle;
    if (late) @(negedge clk);
    read_taken(addr, second_value, taken_after);
    grown = probe_field(kind, cause, second_value) - probe_field(kind, cause, first_value);
    expected = events_between(kind, cause, taken_before - CountDelay, taken_after - CountDelay);
    check(events_between(kind, cause, event_cycle - 1, event_cycle) > 0, $sformatf(
          "%s: the model counts no event in cycle %0d", what, event_cycle));
    check(grown == expected, $sformatf(
          "%s: read taken %0d cycles after the event grew by %0d, the model's events give %0d",
          what, taken_after - event_cycle, grown, expected));
    $display("%s: read taken %0d cycles after the event grew by %0d", what,
             taken_after - event_cycle, grown);
    probe_busy = 1'b0;
  endtask

  task automatic wait_rounds(int unsigned rounds);
    repeat (rounds * 14) @(posedge clk);
  endtask

  // fault counters as the host sees them, against the pulses the testbench counted
  int unsigned base_faults;
  logic [31:0] base_causes;
  logic [31:0] base_slip;
  int unsigned base_invalid;
  int unsigned base_shifts;
  longint      base_start;

  function automatic int slip_of(logic [31:0] value);
    return int'($signed(value[15:0]));
  endfunction

  task automatic read_start(output longint value);
    logic [31:0] low;
    logic [31:0] high;
    read_reg(StartLo, low);
    read_reg(StartHi, high);
    value = longint'({high[15:0], low});
  endtask

  task automatic snapshot_faults();
    read_reg(FaultCount, base_faults);
    read_reg(FaultCause, base_causes);
    read_reg(Slip, base_slip);
    read_start(base_start);
    base_invalid = invalid_rounds;
    base_shifts  = shift_events;
    pulse_runs.delete();
    top_runs_at_pulse.delete();
    check(base_faults == fault_pulses, $sformatf("FAULT_COUNT %0d, fault pulses %0d", base_faults,
                                                 fault_pulses));
  endtask

  // cause fields: 0 underflow, 1 overflow, 2 missing, 3 band reset, 4 recentring (in SLIP)
  task automatic expect_faults(int unsigned min_total, int unsigned max_total,
                               int unsigned cause_field, int unsigned min_cause, string what);
    logic [31:0] total;
    logic [31:0] causes;
    logic [31:0] slip;
    int unsigned grown[5];
    read_reg(FaultCount, total);
    read_reg(FaultCause, causes);
    read_reg(Slip, slip);
    for (int k = 0; k < 4; k++) begin
      grown[k] = 8'(causes[8*k+:8] - base_causes[8*k+:8]);
    end
    grown[4] = 8'(slip[31:24] - base_slip[31:24]);
    check(total - base_faults >= min_total && total - base_faults <= max_total,
          $sformatf("%s: %0d faults, expected %0d to %0d", what, total - base_faults, min_total,
                    max_total));
    check(grown[cause_field] >= min_cause, $sformatf("%s: cause %0d grew by %0d", what,
                                                     cause_field, grown[cause_field]));
    check(grown[0] + grown[1] + grown[2] + grown[3] + grown[4] == total - base_faults,
          $sformatf("%s: causes do not add up to the fault count", what));
    check(total == fault_pulses, $sformatf("%s: FAULT_COUNT %0d, pulses %0d", what, total,
                                           fault_pulses));
    check(slip_of(slip) == slip_model, $sformatf("%s: SLIP %0d, moves seen add up to %0d", what,
                                                 slip_of(slip), slip_model));
    check(slip[16] == slip_saturated_model && slip[23:17] == '0, $sformatf(
          "%s: SLIP.SATURATED %0b, expected %0b", what, slip[16], slip_saturated_model));
    $display("%s: %0d fault(s), causes underflow %0d overflow %0d missing %0d reset %0d recentre %0d, %0d invalid rounds, last invalid run %0d rounds, %0d dropped in all, SLIP %0d",
             what, total - base_faults, grown[0], grown[1], grown[2], grown[3], grown[4],
             invalid_rounds - base_invalid, last_invalid_run, drops_seen, slip_of(slip));
  endtask

  // the band kept its place: no move, START_INDEX unchanged, and exactly the samples that
  // never reached the fifo in time rode as substitutes
  task automatic expect_no_shift(int unsigned min_invalid, int unsigned max_invalid, string what);
    longint start_now;
    read_start(start_now);
    check(shift_events == base_shifts, $sformatf("%s: band moved %0d times", what,
                                                 shift_events - base_shifts));
    check(start_now == base_start, $sformatf("%s: START_INDEX moved from %0d to %0d", what,
                                             base_start, start_now));
    check(invalid_rounds - base_invalid >= min_invalid &&
          invalid_rounds - base_invalid <= max_invalid, $sformatf(
          "%s: %0d substitute rounds, expected %0d to %0d", what, invalid_rounds - base_invalid,
          min_invalid, max_invalid));
  endtask

  task automatic expect_running(string what);
    logic [31:0] status;
    longint      start_now;
    read_reg(Status, status);
    check(status[0] == 1'b1 && started, $sformatf("%s: band not delivering (status %08h)", what,
                                                  status));
    read_start(start_now);
    check(48'(start_now) == 48'(offset + n_start), $sformatf(
          "%s: START_INDEX %0d, but band edge %0d of the start rides round %0d", what, start_now,
          n_start, offset + n_start));
  endtask

  // band edges ahead of rounds, counted from the start of the test
  function automatic longint band_phase();
    return n_next - round_count;
  endfunction

  // bring the band back to a phase by running it slow or fast, then return to nominal
  task automatic restore_phase(longint target, real slow_rate, real fast_rate);
    if (band_phase() > target) begin
      band_half = BandNominal / 2 / slow_rate;
      while (band_phase() > target) @(posedge clk);
    end else if (band_phase() < target) begin
      band_half = BandNominal / 2 / fast_rate;
      while (band_phase() < target) @(posedge clk);
    end
    band_half = BandNominal / 2;
  endtask

  // drop exactly count samples in one run, then bring the band back to where it was. With the
  // reads held the fifo fills and every band edge drops; reads resume DropLag edges before the
  // last drop. A single drop comes from a fast drift of the fifo level, with the recentring
  // limit raised so that the top is held long enough. The band then runs at a quarter rate
  // until it is back, which keeps the fifo between empty and full while the dropped samples'
  // rounds pass.
  task automatic drop_samples(int unsigned count);
    int unsigned start;
    longint      home;
    start = drops_seen;
    home  = band_phase();
    if (count == 1) begin
      write_reg(Recentre, 32'd255);
      band_half = BandNominal / 2 * (1.0 - 20000.0e-6);
      wait (drops_seen - start >= 1);
    end else begin
      while (round.slot != 7) @(negedge clk);
      freeze_rounds = 1'b1;
      wait (drops_seen - start >= count - DropLag);
      @(negedge clk);
      freeze_rounds = 1'b0;
      wait (drops_seen - start >= count);
    end
    restore_phase(home, 0.25, 1.0);
    if (count == 1) write_reg(Recentre, LimitDefault);
    wait_rounds(40 + PadRounds);
    check(drops_seen - start == count, $sformatf("dropped %0d samples for a drop of %0d",
                                                 drops_seen - start, count));
  endtask

  bit answer_seen;

  task automatic assert_core_reset();
    @(negedge clk);
    rst_n = 1'b0;
    answer_seen = 1'b0;
    fork
      begin
        repeat (AnswerEdges) @(posedge band_clk);
        repeat (AnswerCycles) @(posedge clk);
        answer_seen = 1'b1;
      end
      begin
        for (int k = 1; k <= ClosedEdges; k++) begin
          @(posedge band_clk);
          @(negedge band_clk);
          check(dut.wr_in_reset == (k == ClosedEdges), $sformatf(
                "write side in reset %0b on band edge %0d of a core reset", dut.wr_in_reset, k));
        end
      end
    join_none
  endtask

  // the release comes between clock edges, or on an edge as from a reset synchronizer
  task automatic release_core_reset(bit on_edge = 1'b0);
    if (on_edge) begin
      @(posedge clk);
      rst_n <= 1'b1;
      #0.1;
    end else begin
      @(negedge clk);
      rst_n = 1'b1;
    end
    repeat (CoreReleaseCycles) @(posedge clk);
    wait (answer_seen);
    watch_release = 1'b1;
    wait (!watch_release);
    first_n_after_reset = release_edge + CoreReleaseEdges;
    model.first_edge = first_n_after_reset;
    expect_first = 1'b1;

    repeat (CoreOpenEdges) @(posedge band_clk);
    for (int k = 1; k <= CoreOpenCycles; k++) begin
      @(posedge clk);
      @(negedge clk);
      check(dut.rd_in_reset == (k < CoreOpenCycles), $sformatf(
            "read side in reset %0b on core edge %0d after the write side opened", dut.rd_in_reset,
            k));
    end
  endtask

  // A band reset closes the read side on the second core edge after the assertion, and the first
  // round start from there on takes the reset fault. The model starts again after that round.
  longint band_reset_cycle;

  task automatic band_reset_close();
    bit closed;
    closed = 1'b0;
    for (int k = 1; k <= ClosedEdges; k++) begin
      @(posedge clk);
      @(negedge clk);
      closed = k == ClosedEdges;
      check(dut.rd_in_reset == closed, $sformatf(
            "read side in reset %0b on core edge %0d of a band reset", dut.rd_in_reset, k));
      if (round.start) begin
        check(dut.cause.reset == closed, $sformatf(
              "round start on core edge %0d of a band reset takes reset fault %0b", k,
              dut.cause.reset));
      end
    end
    if (!round.start) begin
      while (!round.start) @(negedge clk);
      check(dut.cause.reset, "reset fault at the first round start after the read side closed");
    end
    @(negedge clk);
    check(dut.ent_cause_q.reset, "reset fault entered after its round start");
    model_pending = 1'b0;
    model.reset();
    model_on = 1'b1;
  endtask

  // The read side answers on the third core edge after the assertion, so a band reset longer than
  // that ends the request on the fifth band edge after the release.
  task automatic band_reset_open();
    check(cycle - band_reset_cycle > AnswerCycles, "band reset ended before the read side answered");
    repeat (RequestEdges - 1) @(posedge band_clk);
    for (int k = 1; k <= BandOpenCycles; k++) begin
      @(posedge clk);
      @(negedge clk);
      check(dut.rd_in_reset == (k < BandOpenCycles), $sformatf(
            "read side in reset %0b on core edge %0d after the request ended", dut.rd_in_reset, k));
    end
    first_n_after_reset = n_next + BandFirstEdges - 1;
    wait (model_on);
    model.first_edge = first_n_after_reset;
    expect_first = 1'b1;
  endtask

  // Explicit band clock edges for the directed cases: the periodic clock stops low, and each
  // edge falls in the middle of the core cycle of the given slot, so its entry is seen three
  // slots later. The stimulus peeks at the expected tag and the band's tag counter to place
  // the edges; the model alone gives the expected results.
  task automatic hold_band_clock();
    if (!band_stopped) begin
      @(negedge band_clk);
      band_stopped = 1'b1;
    end
  endtask

  task automatic edge_in_slot(int unsigned slot, bit valid = 1'b1);
    @(negedge clk);
    while (round.slot != slot) @(negedge clk);
    band_valid = valid;
    band_clk = 1'b1;
    #(CorePeriod / 4);
    band_clk = 1'b0;
  endtask

  // samples the read side expects before the sample of the next band edge
  function automatic int band_lag();
    return int'(shortint'(dut.expect_tag_q - dut.tag_q));
  endfunction

  // in slot 2 of a round, with the band lag samples behind the next round start and nothing
  // seen, in Run (state 1); late edges are added in slots 3 to 8 to catch up
  task automatic reach_lag(int target);
    forever begin
      int lag;
      int extra;
      @(negedge clk);
      while (round.slot != 2) @(negedge clk);
      lag = band_lag();
      if (lag == target && dut.seen_level == 0 && dut.state_q == 1'b1) return;
      extra = lag + 1 - target;
      if (extra > 6) extra = 6;
      for (int k = 0; k < extra; k++) edge_in_slot(3 + k);
    end
  endtask

  // periodic band clock of period cycles core cycles, from a random phase
  task automatic run_band(real cycles);
    hold_band_clock();
    #($urandom_range(999) / 1000.0 * CorePeriod);
    band_half = cycles * CorePeriod / 2;
    band_stopped = 1'b0;
  endtask

  initial begin
    logic [31:0] value;
    logic [31:0] seq_before;
    longint window_round;
    int ppm_runs[3];
    longint unsigned drop_counts[5];
    longint home;
    longint edges;
    int unsigned stim_seed;

    passed = 0;
    failed = 0;
    cycle = 0;
    fault_pulses = 0;
    valid_rounds = 0;
    invalid_rounds = 0;
    longest_invalid_run = 0;
    last_invalid_run = 0;
    shift_errors = 0;
    shifts_allowed = 1'b0;
    shift_events = 0;
    shift_total = 0;
    slip_model = 0;
    slip_saturated_model = 1'b0;
    restart_pending = 1'b0;
    data_errors = 0;
    skip_data_checks = 0;
    drops_seen = 0;
    freeze_rounds = 1'b0;
    stat_on = 1'b0;
    expect_first = 1'b0;
    watch_release = 1'b0;
    answer_seen = 1'b1;
    crossing_errors = 0;
    drop_valid_once = 1'b0;
    sweep_mode = 1'b0;
    presented_checks = 0;
    model_on = 1'b1;
    model_cycle = 0;
    model_rounds = 0;
    model_errors = 0;
    level_errors = 0;
    data_mode = DataTimeline;
    n_next = 0;
    thresholds = '{8'd16, 8'd32, 8'd48};
    band_half = BandNominal / 2;
    band_stopped = 1'b0;
    req = '0;
    band_valid = 1'b0;
    band_i = '0;
    band_q = '0;
    rst_n = 1'b0;
    band_rst_n = 1'b0;
    // the stimulus seed can be changed with +stim_seed=N for more phases and periods
    if (!$value$plusargs("stim_seed=%d", stim_seed)) stim_seed = 7;
    void'($urandom(stim_seed));

    // band out of reset first, long enough for its side of the fifo to have settled, then the
    // core, whose release alone then decides the first sample
    repeat (30) @(posedge clk);
    @(negedge band_clk);
    band_rst_n = 1'b1;
    repeat (12) @(posedge band_clk);
    release_core_reset();
    core_reset_seen = 1'b1;

    // reset values and illegal accesses
    expect_reg(Agc, 32'h20, "AGC reset");
    expect_reg(Requant, 32'h0030_2010, "REQUANT reset");
    expect_reg(StatWindow, 32'd4091, "STAT_WINDOW reset");
    expect_reg(FaultCount, 32'h0, "FAULT_COUNT reset");
    expect_reg(Slip, 32'h0, "SLIP reset");
    expect_reg(Recentre, LimitDefault, "RECENTRE reset");
    write_reg(FaultCount, 32'h1, 1'b1);
    write_reg(Status, 32'h1, 1'b1);
    write_reg(StartLo, 32'h1, 1'b1);
    write_reg(Slip, 32'h1, 1'b1);
    write_reg(Base + 20'h50, 32'h1, 1'b1);
    read_reg(Base + 20'h50, value, 1'b1);
    read_reg(Base + 20'h11, value, 1'b1);
    check(band_agc == 6'h20, "band_agc_o reset value");

    wait_rounds(40 + PadRounds);
    expect_running("after start");
    check(!expect_first, "a first sample was delivered after reset");
    read_reg(Status, value);
    check(value[31:30] == 2'd1, "band index in STATUS");
    check(value[12:8] >= 6 && value[12:8] <= 9, $sformatf("level %0d in STATUS", value[12:8]));
    snapshot_faults();

    // long runs at nominal rate and at plus and minus 100 ppm
    ppm_runs = '{0, 100, -100};
    for (int k = 0; k < 3; k++) begin
      band_half = BandNominal / 2 * (1.0 - $itor(ppm_runs[k]) * 1.0e-6);
      wait_rounds(25000);
      expect_faults(0, 0, 0, 0, $sformatf("%0d ppm run", int'(ppm_runs[k])));
      expect_running("after long run");
      read_reg(Status, value);
      $display("level %0d after %0d ppm", value[12:8], int'(ppm_runs[k]));
    end
    band_half = BandNominal / 2;
    wait_rounds(20 + PadRounds);

    // a missing sample rides as one substitute and the band keeps its place; each of four
    // reads FAULT_COUNT or FAULT_CAUSE in the round of the fault, a cycle before or at the
    // cycle from which the count shows
    for (int k = 0; k < 4; k++) begin
      snapshot_faults();
      fork
        probe_count(k < 2 ? ProbeFaultCount : ProbeCause, CauseMissing, k % 2 == 1,
                    $sformatf("missing sample %0d", k));
      join_none
      @(posedge band_clk);
      drop_valid_once = 1'b1;
      wait_rounds(30 + PadRounds);
      check(!probe_busy, "missing sample: the probe saw no fault");
      wait (!probe_busy);
      expect_faults(1, 1, 2, 1, "one missing sample");
      expect_no_shift(1, 1, "one missing sample");
      expect_running("after missing sample");
    end

    // overflow drops, each seen; the dropped samples ride as substitutes and nothing moves
    drop_counts = '{1, 15, 16, 17, 32};
    for (int k = 0; k < 5; k++) begin
      snapshot_faults();
      // the drop of one sample writes RECENTRE, so it carries no probe
      if (k > 0) begin
        fork
          probe_count(k < 3 ? ProbeDrops : ProbeCause, CauseOverflow, k % 2 == 0,
                      $sformatf("drop of %0d", drop_counts[k]));
        join_none
      end
      drop_samples(drop_counts[k]);
      wait_rounds(20 + PadRounds);
      check(!probe_busy, "drop: the probe saw no event");
      wait (!probe_busy);
      expect_faults(1, 1, 1, 1, $sformatf("drop of %0d", drop_counts[k]));
      expect_no_shift(drop_counts[k], drop_counts[k], $sformatf("drop of %0d", drop_counts[k]));
      expect_running("after drop");
    end
    read_reg(DropCount, value);
    // each gap carries a drop count that saturates at 15
    check(value == 1 + 15 + 15 + 15 + 15, $sformatf("DROP_COUNT %0d for %0d dropped", value,
                                                     drops_seen));

    // underflow of a few samples: the band stops for 14 rounds and catches up at twice the
    // rate; the late samples are thrown away and the rest keep their rounds
    snapshot_faults();
    fork
      probe_count(ProbeCause, CauseUnderflow, 1'b0, "short underflow");
    join_none
    home = band_phase();
    band_stopped = 1'b1;
    while (band_phase() > home - 14) @(posedge clk);
    band_stopped = 1'b0;
    restore_phase(home, 0.5, 2.0);
    wait_rounds(30 + PadRounds);
    check(!probe_busy, "short underflow: the probe saw no underflow");
    wait (!probe_busy);
    expect_faults(1, 1, 0, 1, "short underflow");
    expect_no_shift(2, 20, "short underflow");
    expect_running("after short underflow");

    // band clock stopped for 12 rounds without catching up: the band is really 12 samples
    // late, the fifo stays at the bottom and the band is recentred once the limit passes
    snapshot_faults();
    shifts_allowed = 1'b1;
    fork
      probe_count(ProbeCause, CauseUnderflow, 1'b1, "band clock stopped");
    join_none
    band_stopped = 1'b1;
    wait_rounds(12 + PadRounds);
    band_stopped = 1'b0;
    wait_rounds(LimitDefault + 40 + PadRounds);
    check(!probe_busy, "band clock stopped: the probe saw no underflow");
    wait (!probe_busy);
    shifts_allowed = 1'b0;
    expect_faults(2, 2, 0, 1, "band clock stopped");
    expect_faults(2, 2, 4, 1, "band clock stopped");
    check(shift_events == base_shifts + 1 && last_shift < 0, $sformatf(
          "band clock stopped: %0d moves, last %0d", shift_events - base_shifts, last_shift));
    check(pulse_runs.size() == 2 && pulse_runs[1] == LimitDefault + 1, $sformatf(
          "band clock stopped: recentred after %0d substitutes, limit %0d",
          pulse_runs.size() == 2 ? pulse_runs[1] : 0, LimitDefault));
    expect_running("after the stopped band clock");

    // band 5000 ppm fast: the fifo climbs to the top and is recentred after LIMIT + 1 rounds
    // there, each time without a drop; every fault is a recentring
    snapshot_faults();
    shifts_allowed = 1'b1;
    edges = drops_seen;
    fork
      begin
        probe_count(ProbeRecentres, CauseRecentre, 1'b0, "first recentring");
        probe_count(ProbeRecentres, CauseRecentre, 1'b1, "second recentring");
      end
    join_none
    band_half = BandNominal / 2 * (1.0 - 5000.0e-6);
    wait_rounds(3200);
    check(!probe_busy, "band 5000 ppm fast: the probe saw fewer than two recentrings");
    wait (!probe_busy);
    band_half = BandNominal / 2;
    wait_rounds(LimitDefault + 40 + PadRounds);
    shifts_allowed = 1'b0;
    expect_faults(2, 8, 4, 2, "band 5000 ppm fast");
    check(fault_pulses - base_faults == shift_events - base_shifts && last_shift > 0, $sformatf(
          "band 5000 ppm fast: %0d faults, %0d moves, last %0d", fault_pulses - base_faults,
          shift_events - base_shifts, last_shift));
    check(drops_seen == edges, "band 5000 ppm fast: samples were dropped");
    foreach (top_runs_at_pulse[k]) begin
      check(top_runs_at_pulse[k] == LimitDefault + 1, $sformatf(
            "band 5000 ppm fast: recentred after %0d rounds at the top, limit %0d",
            top_runs_at_pulse[k], LimitDefault));
    end
    expect_running("after 5000 ppm fast");

    // band 5000 ppm slow with a limit of 20: the fifo runs dry, an underflow, and a recentring
    // once the bottom has held for 21 rounds
    write_reg(Recentre, 32'd20);
    expect_reg(Recentre, 32'd20, "RECENTRE written");
    snapshot_faults();
    shifts_allowed = 1'b1;
    band_half = BandNominal / 2 * (1.0 + 5000.0e-6);
    wait_rounds(2000);
    band_half = BandNominal / 2;
    wait_rounds(40 + PadRounds);
    shifts_allowed = 1'b0;
    expect_faults(2, 2, 4, 1, "band 5000 ppm slow");
    check(shift_events == base_shifts + 1 && last_shift < 0, $sformatf(
          "band 5000 ppm slow: %0d moves, last %0d", shift_events - base_shifts, last_shift));
    check(pulse_runs.size() == 2 && pulse_runs[1] == 21, $sformatf(
          "band 5000 ppm slow: recentred after %0d substitutes, limit 20",
          pulse_runs.size() == 2 ? pulse_runs[1] : 0));
    expect_running("after 5000 ppm slow");
    write_reg(Recentre, LimitDefault);

    // SLIP saturates: the reads are held for 20,000 band clocks twice, which moves the band by
    // about 20,000 samples each time, then the band clock stops for 20,000 rounds. Then moves
    // of either sign at and beyond 32,768 samples, where a 16-bit shift would wrap, each
    // checked on START_INDEX against the band edges and on SLIP against the saturated sum
    for (int k = 0; k < 7; k++) begin
      int unsigned hold;
      hold = k < 3 ? 20000 : k == 3 ? 32765 : k == 4 ? 32768 : k == 5 ? 40000 : 36000;
      snapshot_faults();
      shifts_allowed = 1'b1;
      edges = n_next;
      if (k < 2 || k == 6) begin
        while (round.slot != 7) @(negedge clk);
        freeze_rounds = 1'b1;
        wait (n_next - edges >= hold);
        @(negedge clk);
        freeze_rounds = 1'b0;
      end else begin
        band_stopped = 1'b1;
        wait_rounds(hold);
        band_stopped = 1'b0;
      end
      wait_rounds(LimitDefault + 60 + PadRounds);
      shifts_allowed = 1'b0;
      expect_faults(1, 2, 4, 1, $sformatf("long move %0d", k));
      check(shift_events == base_shifts + 1, $sformatf("long move %0d: %0d moves", k,
                                                        shift_events - base_shifts));
      expect_running("after a long move");
      if (k == 1) begin
        // expect_faults compared SLIP with the saturated sum; make sure the sum did saturate
        check(slip_model == 32767 && shift_total > 32767 && slip_saturated_model, $sformatf(
              "SLIP model %0d for moves adding up to %0d", slip_model, shift_total));
      end
      if (k >= 3) begin
        check(k == 6 ? last_shift > 32767 : last_shift <= -longint'(hold), $sformatf(
              "long move %0d: shift %0d for a move of %0d", k, last_shift, hold));
      end
    end

    // requantizer on random data with several threshold sets
    data_mode = DataRandom;
    wait_rounds(30 + PadRounds);
    // Band A requantizes in slot 1, so a write requested in slot 13 acts in slot 1 of the next
    // round and applies to its entry, and one requested in slot 0 acts in slot 2 and applies
    // from the entry of the round after. The thresholds are drawn until the sample of the
    // boundary round, the first new one or the last old one, has a code that tells them apart.
    for (int k = 0; k < 4; k++) begin
      logic [7:0] t1;
      logic [7:0] t2;
      logic [7:0] t3;
      logic [7:0] old_thresholds[3];
      longint     first_new;
      longint     boundary;
      bit         tells;
      while (round.slot != (k % 2 == 0 ? 12 : 13)) @(negedge clk);
      first_new = longint'(round.index) + (k % 2 == 0 ? 1 : 2);
      boundary = (k % 2 == 0 ? first_new : first_new - 1) + PadRounds + 1 - offset;
      old_thresholds = thresholds;
      tells = 1'b0;
      for (int draw = 0; draw < 200 && !tells; draw++) begin
        t1 = 8'($urandom_range(1, 40));
        t2 = t1 + 8'($urandom_range(1, 40));
        t3 = t2 + 8'($urandom_range(1, 47));
        thresholds = '{t1, t2, t3};
        tells = history.exists(boundary) &&
            {ref_code(history[boundary].i), ref_code(history[boundary].q)} !=
            {ref_code_with(history[boundary].i, old_thresholds),
             ref_code_with(history[boundary].q, old_thresholds)};
      end
      thresholds = old_thresholds;
      check(tells, $sformatf("REQUANT %0d: no threshold set tells sample %0d apart", k, boundary));
      thresholds_next = '{t1, t2, t3};
      thresholds_from = first_new + PadRounds + 1;
      thresholds_pending = 1'b1;
      write_reg(Requant, {8'h0, t3, t2, t1});
      wait_rounds(2000);
      check(!thresholds_pending, "REQUANT: the new thresholds never applied");
    end
    write_reg(Requant, 32'h0030_2010);
    thresholds = '{8'd16, 8'd32, 8'd48};
    skip_data_checks = 3 + PadRounds;
    wait_rounds(10 + PadRounds);

    // power statistics over windows of 300 samples
    read_reg(StatSeq, seq_before);
    while (round.slot != 5) @(negedge clk);
    window_round = longint'(round.index);
    stat_first_round = longint'(round.index) + 2 + PadRounds;
    stat_window = 300;
    stat_mag.delete();
    stat_pow.delete();
    stat_full.delete();
    stat_on = 1'b1;
    write_reg(StatWindow, 32'd299);

    // The write arrives in slot 6, so the window starts with the next round's sample and its
    // 300th sample is added in slot 3 of round window_round + 300. STAT_SEQ shows the window from
    // slot 4: a read taken in slot 3 of that round misses it, and one taken in slot 4 of the round
    // that closes the second window sees both.
    begin
      logic [31:0] seq_start;
      logic [31:0] seq_probe;
      longint      taken;
      read_reg(StatSeq, seq_start);
      for (int k = 1; k <= 2; k++) begin
        while (longint'(round.index) != window_round + 300 * k ||
               round.slot != slot_t'(k + 1)) begin
          @(negedge clk);
        end
        read_taken(StatSeq, seq_probe, taken);
        check(seq_probe == seq_start + 32'(k - 1) + 32'(k == 2), $sformatf(
              "STAT_SEQ %0d in slot %0d of the round that closes window %0d, expected %0d",
              seq_probe - seq_start, k + 2, k, k - 1 + int'(k == 2)));
      end
    end
    for (int k = 0; k < 4; k++) begin
      logic [31:0] seq;
      logic [31:0] mag;
      logic [31:0] pow;
      logic [31:0] full;
      int unsigned w;
      wait_rounds(450);
      read_reg(StatSeq, seq);
      read_reg(StatMag, mag);
      read_reg(StatPow, pow);
      read_reg(StatFull, full);
      // the statistic sees a sample PadRounds rounds before it is presented
      wait_rounds(PadRounds + 1);
      w = seq - seq_before;
      check(w >= 1, "no window completed");
      check(mag == stat_mag[w] && pow == stat_pow[w] && full == stat_full[w], $sformatf(
            "window %0d: sums %0d %0d %0d, expected %0d %0d %0d", w, mag, pow, full,
            stat_mag[w], stat_pow[w], stat_full[w]));
    end
    stat_on = 1'b0;

    // LOCKOUTS counts a lockout window from slot 7 of the round that closes it, a cycle after
    // lockout_o in slot 6. Band A never flags a sample, so its AGC samples are forced flagged
    // here. In host mode with windows of 4 samples and LIMIT 0 every window locks out, so the
    // windows close every fourth round: a read taken in slot 7 of the first sees it, and one
    // taken in slot 6 of the next does not yet see the second.
    begin
      logic [31:0] lockouts_start;
      logic [31:0] lockouts_seen;
      longint      taken;
      longint      closing_round;
      lockout_pulses.delete();
      force dut.agc_sample = '{valid: dut.ent_valid_q, pulse: 1'b1, iq: dut.ent_q};
      write_reg(AgcCtrl, 32'h0010_0200);
      write_reg(Lockout, 32'd0);
      read_reg(Lockouts, lockouts_start);
      @(negedge clk);
      while (!dut.lockout) @(negedge clk);
      closing_round = longint'(round.index);
      check(round.slot == 6, $sformatf("lockout_o in slot %0d", round.slot));
      read_taken(Lockouts, lockouts_seen, taken);
      check(lockouts_seen == lockouts_start + 1, $sformatf(
            "LOCKOUTS grew by %0d in slot 7 of the round that closed the first window",
            lockouts_seen - lockouts_start));
      while (longint'(round.index) != closing_round + 4 || round.slot != 5) @(negedge clk);
      read_taken(Lockouts, lockouts_seen, taken);
      check(lockouts_seen == lockouts_start + 1, $sformatf(
            "LOCKOUTS grew by %0d in slot 6 of the round that closed the second window",
            lockouts_seen - lockouts_start));
      check(lockout_pulses.size() == 2 && lockout_pulses[1] == (closing_round + 4) * 14 + 6,
            "no second lockout_o in slot 6 four rounds after the first");
      release dut.agc_sample;
      write_reg(AgcCtrl, 32'h0010_0C00);
      write_reg(Lockout, 32'd2048);
    end

    // agc word into the band domain
    write_reg(Agc, 32'h15);
    repeat (12) @(posedge band_clk);
    check(band_agc == 6'h15, $sformatf("band_agc_o %02h after writing 15", band_agc));

    // band reset alone in mid traffic: one fault, agc back to reset value, then resent. The
    // model holds the reset fault's round out and starts again from the round after it.
    data_mode = DataTimeline;
    wait_rounds(30 + PadRounds);
    snapshot_faults();
    model_on = 1'b0;
    @(negedge band_clk);
    band_rst_n = 1'b0;
    band_reset_cycle = cycle;
    restart_pending = 1'b1;
    fork
      band_reset_close();
      begin
        #1;
        check(band_agc == 6'h20, "band_agc_o during band reset");
        repeat (5) @(posedge band_clk);
        @(negedge band_clk);
        band_rst_n = 1'b1;
        watch_release = 1'b1;
        wait (!watch_release);
        band_reset_open();
      end
    join
    wait_rounds(30 + PadRounds);
    expect_faults(1, 1, 3, 1, "band reset");
    check(!expect_first, "a first sample was delivered after the band reset");
    expect_running("after band reset");
    check(band_agc == 6'h15, $sformatf("band_agc_o %02h after band reset", band_agc));

    // core reset alone in mid traffic: agc holds, counters clear, restart from half full
    assert_core_reset();
    model_on = 1'b1;
    repeat (20) @(posedge clk);
    check(band_agc == 6'h15, "band_agc_o holds during core reset");
    check(!sample.valid && !fault, "outputs idle during core reset");
    fault_pulses = 0;
    slip_model = 0;
    slip_saturated_model = 1'b0;
    release_core_reset(1'b1);
    expect_reg(FaultCount, 32'h0, "FAULT_COUNT after core reset");
    expect_reg(Slip, 32'h0, "SLIP after core reset");
    expect_reg(Recentre, LimitDefault, "RECENTRE after core reset");
    wait_rounds(30 + PadRounds);
    check(!expect_first, "a first sample was delivered after the core reset");
    expect_running("after core reset");
    check(band_agc == 6'h20, $sformatf("band_agc_o %02h after core reset", band_agc));
    base_faults = 0;
    base_causes = 0;
    base_slip = 0;
    expect_faults(0, 0, 0, 0, "core reset");

    // Directed phases against the round, with random data and the model giving every sample
    // and cause. A late entry seen in slot 13 with the round's own entry seen behind it in
    // slot 0: the late entry is taken into the head register in slot 13, and the round start
    // delivers the entry behind it. The grid moves both edges over the round.
    sweep_mode = 1'b1;
    model_pops.delete();
    data_mode = DataRandom;
    write_reg(Recentre, 32'd255);
    wait_rounds(10);
    hold_band_clock();
    for (int x = 3; x <= 10; x++) begin
      for (int y = x + 1; y <= 12; y++) begin
        int unsigned passed_before;
        int unsigned delivered_before;
        passed_before = model.passed_late_head;
        reach_lag(1);
        edge_in_slot(x);
        edge_in_slot(y);
        wait_rounds(1);
        if (x == 10 && y == 11) begin
          check(model.passed_late_head == passed_before + 1,
                "late head seen in slot 13: the round start did not pass over it");
        end
      end
    end

    // A missing sample whose next entry is first seen in a round start cycle is a missing
    // sample, wherever the next entry lands in the round. One sample on time first ends the
    // event of the rounds before, so that the missing sample starts one of its own.
    for (int z = 6; z <= 13; z++) begin
      int unsigned missing_before;
      int unsigned underflow_before;
      int unsigned new_ahead_before;
      reach_lag(0);
      edge_in_slot(5);
      @(negedge clk);
      while (round.slot != 2) @(negedge clk);
      missing_before = model.causes[CauseMissing];
      underflow_before = model.causes[CauseUnderflow];
      new_ahead_before = model.new_ahead_at_start;
      edge_in_slot(5, 1'b0);
      edge_in_slot(z);
      wait_rounds(2);
      if (z <= 11) begin
        check(model.causes[CauseMissing] == missing_before + 1 &&
              model.causes[CauseUnderflow] == underflow_before, $sformatf(
              "missing sample with the next entry sent in slot %0d: not counted as missing", z));
      end
      if (z == 11) begin
        check(model.new_ahead_at_start == new_ahead_before + 1,
              "missing sample: the next entry was not first seen at the round start");
      end
    end
    run_band(14.0);
    write_reg(Recentre, LimitDefault);
    wait_rounds(LimitDefault + 40);

    // Sweep of the band clock's period and phase, from far above to far below the core clock
    // divided by 14. Each step stops the band for a while, runs it from a random phase with
    // a missing sample now and then, and takes a recentring limit that lets it recentre often.
    begin
      // 1.01 to 1.1 lie just above the shortest band clock period allowed, one core cycle
      real periods[] = '{1.01, 1.02, 1.05, 1.1, 1.3, 1.7, 2.2, 3.1, 4.9, 7.0, 9.7, 12.6, 13.97, 14.0, 14.03, 15.4,
                         18.3, 21.0, 27.9, 35.5};
      int  limits[] = '{4, 20, 63};
      foreach (periods[k]) begin
        write_reg(Recentre, limits[k % 3]);
        hold_band_clock();
        wait_rounds($urandom_range(25));
        run_band(periods[k] * (1.0 + $urandom_range(3000) * 1.0e-6));
        for (int step = 0; step < 8; step++) begin
          wait_rounds(20 + $urandom_range(30));
          @(negedge band_clk);
          drop_valid_once = 1'b1;
        end
      end
    end
    run_band(14.0);
    write_reg(Recentre, LimitDefault);
    wait_rounds(2 * LimitDefault + 60 + PadRounds);

    // the host's counters against the model since the core reset
    begin
      logic [31:0] total;
      logic [31:0] causes;
      logic [31:0] slip;
      logic [31:0] drops;
      read_reg(FaultCount, total);
      read_reg(FaultCause, causes);
      read_reg(Slip, slip);
      read_reg(DropCount, drops);
      check(causes == {8'd0, 8'(model.causes[CauseMissing]), 8'(model.causes[CauseOverflow]),
                       8'(model.causes[CauseUnderflow])} &&
            slip[31:24] == 8'(model.causes[CauseRecentre]) &&
            total == model.causes[CauseUnderflow] + model.causes[CauseOverflow] +
                     model.causes[CauseMissing] + model.causes[CauseRecentre], $sformatf(
            "sweep: FAULT_COUNT %0d FAULT_CAUSE %08h RECENTRES %0d, model %0d/%0d/%0d/%0d",
            total, causes, slip[31:24], model.causes[CauseUnderflow],
            model.causes[CauseOverflow], model.causes[CauseMissing],
            model.causes[CauseRecentre]));
      check(slip_of(slip) == model.slip, $sformatf("sweep: SLIP %0d, model %0d", slip_of(slip),
                                                   model.slip));
      check(slip[16] == model.slip_saturated, $sformatf("sweep: SLIP.SATURATED %0b, model %0b",
                                                        slip[16], model.slip_saturated));
      check(drops == model.drop_total, $sformatf("sweep: DROP_COUNT %0d, model %0d", drops,
                                                 model.drop_total));
      $display("sweep: causes underflow %0d overflow %0d missing %0d recentre %0d, SLIP %0d, DROP_COUNT %0d",
               model.causes[CauseUnderflow], model.causes[CauseOverflow],
               model.causes[CauseMissing], model.causes[CauseRecentre], model.slip, drops);
    end
    sweep_mode = 1'b0;
    check(presented_checks > 1000, $sformatf("%0d presented samples checked in the sweeps",
                                             presented_checks));
    check(model.passed_late_head > 0 && model.new_ahead_at_start > 0 &&
          model.new_behind_at_start > 0, $sformatf(
          "cases reached: late head passed over %0d, new entry ahead %0d, behind %0d at a round start",
          model.passed_late_head, model.new_ahead_at_start, model.new_behind_at_start));
    check(model.lost_in_time == 0, $sformatf("%0d samples seen by their round start were lost",
                                             model.lost_in_time));
    check(model.cause_errors == 0, $sformatf("%0d causes that other entries seen contradict",
                                             model.cause_errors));
    $display("model: %0d rounds compared, %0d late discards, late head passed over %0d times, new entry at a round start ahead %0d and behind %0d times",
             model_rounds, model.late_discards, model.passed_late_head,
             model.new_ahead_at_start, model.new_behind_at_start);
    check(model_rounds > 100000, $sformatf("%0d rounds compared with the model", model_rounds));
    check(model_errors == 0, $sformatf("%0d rounds differ from the model", model_errors));
    check(level_errors == 0, $sformatf("%0d cycles in which the count seen differs from the model",
                                       level_errors));

    check(shift_errors == 0, $sformatf("%0d samples shifted without a fault", shift_errors));
    $display("%0d moves seen, adding up to %0d samples", shift_events, shift_total);
    check(data_errors == 0, $sformatf("%0d sample mismatches", data_errors));
    check(crossing_errors == 0, $sformatf("%0d changes across a clock domain between edges",
                                          crossing_errors));
    $display("%0d valid and %0d invalid rounds, longest invalid run %0d, %0d samples dropped",
             valid_rounds, invalid_rounds, longest_invalid_run, drops_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
