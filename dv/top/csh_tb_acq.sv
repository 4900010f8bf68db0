package csh_tb_acq_pkg;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_model_acq_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;

  localparam logic [19:0] ACQ_BASE = 20'h07000;
  localparam int ACQ_RING = 2;
  localparam int ACQ_IRQ_GROUP = 2;
  localparam int IRQ_ACQ_DONE = 4;
  localparam int IRQ_ACQ_HANDOFF = 14;
  localparam int ACQ_WORDS = int'(csh_tb_regs_pkg::CSH_ACQ_WORDS);
  localparam int ACQ_RECORD_BYTES = 8 * ACQ_WORDS;

  // acquisition register offsets
  localparam int ACQ_CMD = 'h000;
  localparam int ACQ_STATUS = 'h004;
  localparam int ACQ_CODE = 'h008;
  localparam int ACQ_SEARCH = 'h00C;
  localparam int ACQ_WINDOW = 'h010;
  localparam int ACQ_DRIFT = 'h014;
  localparam int ACQ_CENTRE = 'h018;
  localparam int ACQ_THRESHOLD = 'h01C;
  localparam int ACQ_START_LO = 'h020;
  localparam int ACQ_START_HI = 'h024;
  localparam int ACQ_CODE_FREQ = 'h028;
  localparam int ACQ_AID = 'h02C;
  localparam int ACQ_HANDOFF_CHAN = 'h030;
  localparam int ACQ_MARGIN = 'h034;
  localparam int ACQ_CAP_INDEX_LO = 'h040;
  localparam int ACQ_CAP_BLANKED = 'h048;
  localparam int ACQ_HO_INDEX_LO = 'h050;
  localparam int ACQ_HO_CHIP = 'h058;
  localparam int ACQ_HO_FRAC = 'h05C;
  localparam int ACQ_HO_CARR = 'h060;
  localparam int ACQ_HO_CODE = 'h064;
  localparam int ACQ_CODE_MEM = 'h800;

  function automatic logic [19:0] acq_reg(int offset);
    return ACQ_BASE + 20'(offset);
  endfunction

  // one search from START to its record
  class csh_acq_search_item;
    csh_acq_cfg       cfg;
    longint           r0;
    bit               late_start;
    bit               computed;
    bit               done;
    csh_acq_snapshot  snap;
    acq_core_result_t core;
    acq_rec_t         expect_rec;
    acq_handoff_t     ho;
    bit               ho_tried;
    // the record is taken by the ring DMA but never written (full or stopped ring)
    bit               not_written;
    bit               compared;
    chan_cfg_t        ho_row;
    longint           done_cycle;
  endclass

  // floating-point search of one capture, from the generator
  typedef struct {
    longint offset;
    int     code;
    int     noncoherent;
    real    lag;
    real    doppler_hz;
  } acq_float_t;

  // acquisition side of a top-level test: registers, ring, model and checks
  class csh_acq_env;
    csh_env             env;
    csh_acq_model       amodel;
    csh_acq_core_model  core;
    csh_ring            ring;
    chan_cfg_t          shadow[int];
    csh_acq_search_item items[$];
    acq_rec_t           seen[$];
    int                 compared;
    int                 handoffs_started;
    int                 done_rises;
    bit                 stop;
    acq_float_t         floats[$];

    function new(csh_env e);
      env = e;
      amodel = new(e.model);
      core = new();
      if ($bits(acq_rec_t) != 64 * ACQ_WORDS) begin
        $fatal(1, "acq_rec_t has %0d bits, the register header gives %0d words", $bits(acq_rec_t),
               ACQ_WORDS);
      end
      ring = new("acquisition", 40'h30_0000_0000, 4 * 1024, ACQ_RECORD_BYTES);
    endfunction

    // after a core reset: a new model, no search, an empty ring
    function void restart();
      amodel = new(env.model);
      items.delete();
      seen.delete();
      ring.rd = 0;
      ring.records = 0;
    endfunction

    function void load_searches();
      int fd;
      fd = $fopen("searches.txt", "r");
      if (fd == 0) $fatal(1, "searches.txt is missing");
      forever begin
        acq_float_t f;
        if ($fscanf(fd, "%d %d %d %f %f", f.offset, f.code, f.noncoherent, f.lag,
                    f.doppler_hz) != 5) break;
        floats.push_back(f);
      end
      $fclose(fd);
      if (floats.size() == 0) $fatal(1, "searches.txt holds no search");
    endfunction

    // a search of the code of satellite s, its capture at a file offset of its band
    function csh_acq_cfg sat_search(sat_t s, longint offset, int noncoh_m1, real chip_rate,
                                    real carrier_hz);
      csh_acq_cfg cfg;
      cfg = new();
      cfg.len_m1 = int'(env.codes[s.code].len_m1);
      cfg.boc = 1'b0;
      cfg.band = s.band;
      cfg.noncoh_m1 = noncoh_m1;
      cfg.chips = env.code_chips[s.code];
      cfg.start_index = env.start_index[s.band] + offset;
      cfg.code_freq = 32'(longint'($floor(chip_rate / 40.92e6 * 4294967296.0 + 0.5)));
      cfg.aid = 32'(longint'($floor(chip_rate / carrier_hz * 4294967296.0 + 0.5)));
      cfg.threshold = 'h40;
      cfg.margin = 20460;
      return cfg;
    endfunction

    // the record's peak against the floating-point search of the same samples: the epoch
    // within D/2 rounds of hypothesis peak_hyp and the Doppler within half a bin
    function void check_float(acq_rec_t rec, csh_acq_cfg cfg, acq_float_t f, real centre_hz);
      real epoch;
      real error;
      real doppler;
      int d;
      d = cfg.decimation();
      epoch = real'(rec.peak_hyp) * d;
      error = epoch - f.lag;
      if (error > 20460.0) error -= 40920.0;
      if (error < -20460.0) error += 40920.0;
      doppler = centre_hz + 250.0 * $signed(rec.peak_bin);
      $display("float: epoch %0.2f rounds, Doppler %0.1f Hz; record: %0.1f rounds, %0.1f Hz",
               f.lag, f.doppler_hz, epoch, doppler);
      check(error <= d / 2.0 && error >= -d / 2.0,
            $sformatf("peak hypothesis %0d is %0.2f rounds from the floating-point epoch",
                      rec.peak_hyp, error));
      check(doppler - f.doppler_hz <= 125.0 && f.doppler_hz - doppler <= 125.0,
            $sformatf("peak bin %0d is %0.1f Hz from the floating-point Doppler",
                      $signed(rec.peak_bin), doppler - f.doppler_hz));
    endfunction

    task automatic reg_write(int offset, logic [31:0] value);
      env.host.write_ok(acq_reg(offset), value);
    endtask

    task automatic reg_read(int offset, output logic [31:0] value);
      env.host.read_ok(acq_reg(offset), value);
    endtask

    // every register of a search and the code memory
    task automatic configure(csh_acq_cfg cfg);
      int words;
      reg_write(ACQ_CODE, cfg.code_word());
      reg_write(ACQ_SEARCH, cfg.search_word());
      reg_write(ACQ_WINDOW, cfg.window_word());
      reg_write(ACQ_DRIFT, 32'(cfg.drift_per_bin) & 32'hFFFF);
      reg_write(ACQ_CENTRE, cfg.centre);
      reg_write(ACQ_THRESHOLD, 32'(cfg.threshold));
      reg_write(ACQ_START_LO, cfg.start_index[31:0]);
      reg_write(ACQ_START_HI, {16'd0, cfg.start_index[47:32]});
      reg_write(ACQ_CODE_FREQ, cfg.code_freq);
      reg_write(ACQ_AID, cfg.aid);
      reg_write(ACQ_HANDOFF_CHAN, 32'(cfg.ho_chan));
      reg_write(ACQ_MARGIN, 32'(cfg.margin));
      words = (cfg.chips.size() + 31) / 32;
      for (int w = 0; w < words; w++) reg_write(ACQ_CODE_MEM + 4 * w, cfg.code_mem_word(w));
    endtask

    // a shadow row written without a commit, for a handoff to start from
    task automatic write_row(int c, chan_cfg_t cfg);
      env.write_shadow(c, cfg);
      shadow[c] = cfg;
    endtask

    // START with the start index in the future, so that the capture starts exactly there
    task automatic start(csh_acq_cfg cfg);
      csh_acq_search_item item;
      logic [1:0] resp;
      if (!cfg.now && cfg.start_index <= round_now() + 4) begin
        fail($sformatf("acquisition start index %0d set up too late", cfg.start_index));
        return;
      end
      env.host.write(acq_reg(ACQ_CMD), 32'd1, resp);
      check(resp == RESP_OKAY, $sformatf("acquisition START answered %0d", resp));
      item = new();
      item.cfg = cfg.copy();
      item.r0 = cfg.start_index;
      item.late_start = 1'b0;
      if (!amodel.keep(cfg, item.r0)) fail("the model passed the capture start before the START");
      items.push_back(item);
      $display("round %0d: acquisition started, capture from round %0d, %0d snapshot samples",
               round_now(), item.r0, (cfg.noncoh_m1 + 2) * cfg.spms());
    endtask

    function longint capture_end(csh_acq_search_item item);
      return item.r0 + longint'((item.cfg.noncoh_m1 + 2) * item.cfg.spms()) *
             longint'(item.cfg.decimation());
    endfunction

    // the model's view of a search once the model has passed its last captured round
    function void compute(csh_acq_search_item item);
      acq_ho_e ho_result;
      acq_rec_t rec;
      item.snap = amodel.capture(item.cfg, item.r0);
      if (!item.snap.known) fail("the capture's round samples are not all known to the model");
      item.core = core.search(item.cfg, item.snap);
      ho_result = HoNone;
      rec = csh_acq_model::record(item.cfg, item.snap, item.late_start, item.core, HoNone);
      item.ho_tried = csh_acq_model::tries_handoff(item.cfg, item.snap, rec);
      if (item.ho_tried) begin
        csh_chan_model m;
        item.ho = csh_acq_model::handoff_values(item.cfg, item.r0, item.core.peak_hyp,
                                                item.core.peak_bin);
        if (!shadow.exists(item.cfg.ho_chan)) begin
          fail($sformatf("handoff channel %0d has no shadow row in the test", item.cfg.ho_chan));
        end
        item.ho_row = csh_acq_model::handoff_row(shadow[item.cfg.ho_chan], item.ho);
        m = env.model.cand[item.cfg.ho_chan][0];
        if (item.cfg.margin < HANDOFF_LATE_ROUNDS) ho_result = HoLate;
        else if (m.state != ChIdle || m.commit_valid) ho_result = HoBusy;
        else if (csh_acq_model::row_refused(item.ho_row)) ho_result = HoRefused;
        else ho_result = HoStarted;
        $display("model: handoff to channel %0d, start %0d chip %0d frac %h carr %h code %h, %s",
                 item.cfg.ho_chan, item.ho.start_index, item.ho.start_chip, item.ho.start_frac,
                 item.ho.carr_freq, item.ho.code_freq, ho_result.name());
      end
      item.expect_rec = csh_acq_model::record(item.cfg, item.snap, item.late_start, item.core,
                                              ho_result);
      item.computed = 1'b1;
      $display("model: acquisition record %s", acq_rec_str(item.expect_rec));
    endfunction

    // runs the model's search when the model passes each capture, and times each acq_done
    task automatic run();
      fork
        forever begin
          repeat (SLOTS) @(posedge env.host.vif.clk);
          foreach (items[k]) begin
            if (!items[k].computed && env.model.next_round > capture_end(items[k])) begin
              compute(items[k]);
            end
          end
        end
        watch_done();
        forever begin
          repeat (SLOTS * 100) @(posedge env.host.vif.clk);
          if (core_up && !stop) read_ring();
        end
      join_none
    endtask

    // acq_done through irq_o: the record is offered three cycles after the channel manager
    // answers the handoff and acq_done follows its take, so the handoff's take is placed
    // 20 cycles before the rise; only the state of a measurement entry latched within a
    // round or two of that take depends on the estimate
    task automatic watch_done();
      logic last;
      last = 1'b0;
      forever begin
        @(posedge env.host.vif.clk);
        if (env.misc.irq[ACQ_IRQ_GROUP] === 1'b1 && last !== 1'b1) begin
          done_rises++;
          foreach (items[k]) begin
            if (!items[k].done) begin
              items[k].done = 1'b1;
              items[k].done_cycle = cycle;
              handoff_taken(items[k]);
              break;
            end
          end
        end
        last = env.misc.irq[ACQ_IRQ_GROUP];
      end
    endtask

    function void handoff_taken(csh_acq_search_item item);
      longint rise;
      if (!item.computed) begin
        fail("acq_done before the model finished its capture");
        return;
      end
      if (item.expect_rec.ho_result != HoStarted) return;
      rise = cycle - round0_cycle;
      if (env.model.next_round >= longint'(item.ho.start_index)) begin
        fail("the model passed the handoff start before the handoff was seen");
        return;
      end
      env.model.commit(item.cfg.ho_chan, CmdCommit, item.ho_row, rise - 20);
      handoffs_started++;
    endfunction

    // the ring, and acq_done and acq_handoff enabled, since acq_done is timed on irq_o
    task automatic setup_ring();
      logic [31:0] enable;
      if (ring.record_bytes != ACQ_RECORD_BYTES) begin
        $fatal(1, "acquisition ring set up with %0d-byte records, the register header gives %0d",
               ring.record_bytes, ACQ_RECORD_BYTES);
      end
      env.setup_ring(ACQ_RING, ring);
      env.host.read_ok(csh_regs::irq_enable(), enable);
      env.host.write_ok(csh_regs::irq_enable(),
                        enable | (32'd1 << IRQ_ACQ_DONE) | (32'd1 << IRQ_ACQ_HANDOFF));
    endtask

    // a WR that is not whole records past RD, or a record of another type, is a misread,
    // and the reads stop there
    task automatic read_ring();
      logic [31:0] wr;
      int count;
      env.host.read_ok(csh_regs::ring(ACQ_RING, 'h0C), wr);
      count = env.ring_records(ring, wr);
      if (ring.misread) begin
        stop = 1'b1;
        return;
      end

      repeat (count) begin
        logic [ACQ_WORDS-1:0][63:0] words;
        acq_rec_t rec;
        for (int k = 0; k < ACQ_WORDS; k++) words[k] = env.ring_word(ring, ring.rd, k);
        rec = acq_rec_t'(words);
        if (rec.rtype != RecAcq || rec.rsvd4 != '0) begin
          fail($sformatf("acquisition ring offset %0d holds type %h and word 4 %h", ring.rd,
                         rec.rtype, words[ACQ_WORDS-1]));
          stop = 1'b1;
          return;
        end
        ring.rd = (ring.rd + ring.record_bytes) % ring.size_bytes;
        ring.records++;
        take(rec);
      end
      env.host.write_ok(csh_regs::ring(ACQ_RING, 'h10), 32'(ring.rd));
    endtask

    // the next search whose record the ring must hold
    function void take(acq_rec_t rec);
      csh_acq_search_item item;
      int k;
      seen.push_back(rec);
      k = -1;
      foreach (items[i]) begin
        if (!items[i].compared && !items[i].not_written) begin
          k = i;
          break;
        end
      end
      $display("acquisition record of search %0d: %s", k, acq_rec_str(rec));
      if (k < 0) begin
        fail("an acquisition record that no search explains");
        return;
      end
      item = items[k];
      item.compared = 1'b1;
      if (!item.computed) begin
        fail("acquisition record read before the model finished its capture");
        return;
      end
      check(rec === item.expect_rec,
            $sformatf("acquisition record of search %0d differs from the model:\n  got    %s\n  expect %s",
                      k, acq_rec_str(rec), acq_rec_str(item.expect_rec)));
      compared++;
    endfunction

    // the ACQ_HO_* registers against the model's handoff values
    task automatic check_ho_regs(csh_acq_search_item item);
      logic [31:0] value;
      longint index;
      env.host.read48(acq_reg(ACQ_HO_INDEX_LO), index);
      check(index == longint'(item.ho.start_index),
            $sformatf("ACQ_HO_INDEX %0d, expected %0d", index, item.ho.start_index));
      reg_read(ACQ_HO_CHIP, value);
      check(value == 32'(item.ho.start_chip),
            $sformatf("ACQ_HO_CHIP %0d, expected %0d", value, item.ho.start_chip));
      reg_read(ACQ_HO_FRAC, value);
      check(value == item.ho.start_frac,
            $sformatf("ACQ_HO_FRAC %h, expected %h", value, item.ho.start_frac));
      reg_read(ACQ_HO_CARR, value);
      check(value == item.ho.carr_freq,
            $sformatf("ACQ_HO_CARR %h, expected %h", value, item.ho.carr_freq));
      reg_read(ACQ_HO_CODE, value);
      check(value == item.ho.code_freq,
            $sformatf("ACQ_HO_CODE %h, expected %h", value, item.ho.code_freq));
    endtask

    // waits until every started search has its record, or round last_round passes
    task automatic wait_records(longint last_round);
      while (!all_done() && round_now() < last_round) begin
        repeat (SLOTS * 100) @(posedge env.host.vif.clk);
      end
      check(all_done(), $sformatf("%0d acquisition records and %0d acq_done for %0d searches",
                                  seen.size(), done_rises, items.size()));
    endtask

    // every search has its acq_done, and every record that the ring must hold was read
    // unless the ring is left unread on purpose
    function bit all_done();
      foreach (items[k]) begin
        if (!items[k].done) return 1'b0;
        if (!stop && !items[k].not_written && !items[k].compared) return 1'b0;
      end
      return 1'b1;
    endfunction

    // the last round by which the search of item k must have its record
    function longint deadline(int k, int search_rounds = 40920);
      return capture_end(items[k]) + longint'(items[k].cfg.margin) + search_rounds;
    endfunction

    // acq_done pending, acq_handoff pending as expected, then both cleared so that
    // irq_o falls before the next search
    task automatic check_irq(bit handoff_irq);
      logic [31:0] pending;
      env.host.read_ok(csh_regs::irq_pending(), pending);
      check(pending[IRQ_ACQ_DONE], "acq_done is not pending after a record");
      check(pending[IRQ_ACQ_HANDOFF] == handoff_irq,
            $sformatf("acq_handoff pending %0d, expected %0d", pending[IRQ_ACQ_HANDOFF], handoff_irq));
      check(env.misc.irq[ACQ_IRQ_GROUP] === 1'b1, "irq_o[2] is low with acq_done pending");
      env.host.write_ok(csh_regs::irq_pending(), (32'd1 << IRQ_ACQ_DONE) | (32'd1 << IRQ_ACQ_HANDOFF));
    endtask

    task automatic chan_status(int c, output int state, output int gen);
      logic [31:0] value;
      env.host.read_ok(csh_regs::chan_status(c), value);
      state = int'(value[1:0]);
      gen = int'(value[15:8]);
    endtask

    function void report(int minimum);
      $display("acquisition: %0d records compared with the model, %0d handoffs started",
               compared, handoffs_started);
      check(compared >= minimum, $sformatf("only %0d acquisition records compared", compared));
    endfunction
  endclass
endpackage
