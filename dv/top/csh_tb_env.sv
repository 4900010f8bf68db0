package csh_tb_env_pkg;
  import csh_pkg::*;
  import csh_model_mit_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_regs_pkg::*;

  typedef struct {
    int          id;
    int          band;
    int          code;
    logic [31:0] code_word;
    logic [31:0] carr_word;
    longint      phase0;
    bit          boc;
  } sat_t;

  typedef bit bit_array_t[];

  // secondary code and data bits of a satellite's signal, from sat_mod.txt
  typedef struct {
    int           sec_len;
    logic [127:0] sec_code;
    int           sec_start;
    bit           sec_invert;
    int           data_ms;
    int           data_phase;
    int           slip_period;
    int           slip_periods;
  } sat_mod_t;

  typedef struct {
    int chan;
    int sat;
    int start_us;
    int tap_off[TAPS];
  } plan_t;

  // offsets inside one ring's window
  localparam int RING_BASE_LO = 0;
  localparam int RING_BASE_HI = int'(CSH_RING_BASE_HI(0) - CSH_RING_BASE_LO(0));
  localparam int RING_SIZE = int'(CSH_RING_SIZE(0) - CSH_RING_BASE_LO(0));
  localparam int RING_WR = int'(CSH_RING_WR(0) - CSH_RING_BASE_LO(0));
  localparam int RING_RD = int'(CSH_RING_RD(0) - CSH_RING_BASE_LO(0));
  localparam int RING_CTRL = int'(CSH_RING_CTRL(0) - CSH_RING_BASE_LO(0));
  localparam int RING_STATUS = int'(CSH_RING_STATUS(0) - CSH_RING_BASE_LO(0));
  localparam int RING_DROPS = int'(CSH_RING_DROPS(0) - CSH_RING_BASE_LO(0));

  // record lengths from the register header
  localparam int PROMPT_RECORD_BYTES = 8 * int'(CSH_PROMPT_WORDS);

  function automatic int meas_record_bytes(int channels);
    return 8 * int'(CSH_MEAS_HEADER_WORDS + CSH_MEAS_ENTRY_WORDS * channels);
  endfunction

  function automatic longint prompt_power(prompt_rec_t p);
    return longint'(p.p_i) * longint'(p.p_i) + longint'(p.p_q) * longint'(p.p_q);
  endfunction

  // first sample of a dump
  function automatic longint dump_first_sample(prompt_rec_t p);
    return longint'(p.index) - longint'(p.samples);
  endfunction

  // one measurement record as read from the ring
  class csh_meas_rec;
    meas_header_t header;
    meas_entry_t  entry[];
  endclass

  // everything a top-level test needs around the block
  class csh_env;
    int                  num_bands;
    int                  num_chan;
    csh_axil_master      host;
    csh_axi_mem          memory;
    csh_band_driver      bands[];
    virtual csh_band_io  band_vif[];
    virtual csh_misc_io  misc;
    csh_model            model;
    csh_scoreboard       board;
    code_cfg_t           codes[int];
    bit                  code_chips[int][];
    sat_t                sats[int];
    sat_mod_t            sat_mods[int];
    plan_t               plan[$];
    longint              start_index[];
    csh_ring             meas_ring;
    csh_ring             prompt_ring;
    int                  model_lag;
    longint              epoch_first;
    longint              epoch_period;
    int                  meas_records;
    int                  prompt_records;
    int                  irq_rises[IRQ_GROUPS];
    longint              pps_rises[$];
    longint              watchdog_limit;
    bit                  poll_rings;
    // every record read, kept for the tests' own checks
    prompt_rec_t         chan_prompts[int][$];
    csh_meas_rec         meas_log[$];
    // prompt records that the block may drop (a reset or a full ring) are compared here
    // instead of by the scoreboard, and those missing from the ring are counted
    bit                  prompts_may_drop;
    prompt_rec_t         prompt_wait[$];
    int                  prompt_matched;
    int                  prompt_missing;

    // the bands are attached one by one after construction, because not every tool passes
    // an array of interface handles as an argument
    function new(virtual csh_axil_if axil, virtual csh_axi_wr_if axi, int band_count,
                 virtual csh_misc_io pins, int channels);
      setup(axil, axi, band_count, pins, channels);
    endfunction

    function void setup(virtual csh_axil_if axil, virtual csh_axi_wr_if axi, int band_count,
                        virtual csh_misc_io pins, int channels);
      num_bands = band_count;
      num_chan = channels;
      host = new(axil);
      memory = new(axi);
      misc = pins;
      band_vif = new[num_bands];
      bands = new[num_bands];
      model = new(channels, num_bands);
      model.verbose = $test$plusargs("model_verbose");
      board = new(model);
      start_index = new[num_bands];
      model_lag = 16;
      // the records are decoded with the design's types, so their sizes must match the header
      if ($bits(prompt_rec_t) != 64 * CSH_PROMPT_WORDS || $bits(meas_header_t) != 64 * CSH_MEAS_HEADER_WORDS ||
          $bits(meas_entry_t) != 64 * CSH_MEAS_ENTRY_WORDS) begin
        $fatal(1, "record types of %0d, %0d and %0d bits, the register header gives %0d, %0d and %0d words",
               $bits(prompt_rec_t), $bits(meas_header_t), $bits(meas_entry_t), CSH_PROMPT_WORDS,
               CSH_MEAS_HEADER_WORDS, CSH_MEAS_ENTRY_WORDS);
      end
      meas_ring = new("measurement", 40'h10_0000_0000, 64 * 1024, meas_record_bytes(channels));
      prompt_ring = new("prompt", 40'h20_0000_0000, 16 * 1024, PROMPT_RECORD_BYTES);
      watchdog_limit = 64'd50_000_000;
      poll_rings = 1'b1;
    endfunction

    function void attach_band(int b, virtual csh_band_io io);
      band_vif[b] = io;
      bands[b] = new(io, b);
    endfunction

    // files written by the sample generator
    function void load_case();
      int fd;
      int fields[16];
      fd = $fopen("codes.txt", "r");
      if (fd == 0) $fatal(1, "codes.txt is missing");
      while ($fscanf(fd, "%h %h %h %h", fields[0], fields[1], fields[2], fields[3]) == 4) begin
        code_cfg_t cfg;
        for (int k = 4; k < 16; k++) void'($fscanf(fd, "%h", fields[k]));
        cfg = '0;
        cfg.src = CodeLfsr;
        cfg.len_m1 = CHIP_W'(fields[1]);
        cfg.seg_en = fields[2][0];
        cfg.seg_chip = CHIP_W'(fields[3]);
        for (int r = 0; r < 2; r++) begin
          cfg.lfsr[r].galois = fields[4+6*r][0];
          cfg.lfsr[r].len_m1 = LFSR_LEN_W'(fields[5+6*r]);
          cfg.lfsr[r].taps = LFSR_W'(fields[6+6*r]);
          cfg.lfsr[r].out_mask = LFSR_W'(fields[7+6*r]);
          cfg.lfsr[r].init0 = LFSR_W'(fields[8+6*r]);
          cfg.lfsr[r].init1 = LFSR_W'(fields[9+6*r]);
        end
        codes[fields[0]] = cfg;
      end
      $fclose(fd);

      // chips of every code, for the code RAM; memory codes have no register settings
      foreach (codes[id]) code_chips[id] = read_chips(id, int'(codes[id].len_m1) + 1);
      fd = $fopen("memcodes.txt", "r");
      if (fd != 0) begin
        int id;
        int length;
        while ($fscanf(fd, "%h %h", id, length) == 2) begin
          if (!codes.exists(id)) $fatal(1, "memory code %0d is not in codes.txt", id);
          codes[id].src = CodeMemory;
        end
        $fclose(fd);
      end

      fd = $fopen("sats.txt", "r");
      if (fd == 0) $fatal(1, "sats.txt is missing");
      forever begin
        sat_t s;
        int boc;
        if ($fscanf(fd, "%h %h %h %h %h %h %h", s.id, s.band, s.code, s.code_word, s.carr_word,
                    s.phase0, boc) != 7) break;
        s.boc = boc[0];
        sats[s.id] = s;
      end
      $fclose(fd);

      fd = $fopen("sat_mod.txt", "r");
      if (fd != 0) begin
        forever begin
          int id;
          int invert;
          sat_mod_t x;
          if ($fscanf(fd, "%h %h %h %h %h %h %h %h %h", id, x.sec_len, x.sec_code, x.sec_start, invert,
                      x.data_ms, x.data_phase, x.slip_period, x.slip_periods) != 9) break;
          x.sec_invert = invert[0];
          sat_mods[id] = x;
        end
        $fclose(fd);
      end

      fd = $fopen("chans.txt", "r");
      if (fd != 0) begin
        forever begin
          plan_t p;
          if ($fscanf(fd, "%d %d %d", p.chan, p.sat, p.start_us) != 3) break;
          for (int k = 0; k < TAPS; k++) void'($fscanf(fd, "%d", p.tap_off[k]));
          plan.push_back(p);
        end
        $fclose(fd);
      end

      for (int b = 0; b < num_bands; b++) begin
        string path;
        path = $sformatf("band_%0d.bin", b);
        bands[b].load(path);
        model.bands[b].load(path);
      end
    endfunction

    // chip file of any code, as the generator wrote it from its galois sequences
    function automatic bit_array_t read_chips(int id, int length);
      int fd;
      string text;
      bit_array_t chips;
      fd = $fopen($sformatf("chips_%0d.txt", id), "r");
      if (fd == 0) $fatal(1, "chips_%0d.txt is missing", id);
      void'($fscanf(fd, "%s", text));
      $fclose(fd);
      if (text.len() != length) $fatal(1, "chips_%0d.txt holds %0d chips, not %0d", id, text.len(), length);
      chips = new[length];
      foreach (chips[k]) chips[k] = (text[k] == "1");
      return chips;
    endfunction

    function automatic logic [31:0] code_ram_word(bit_array_t chips, int w);
      logic [31:0] data;
      data = '0;
      for (int b = 0; b < 32; b++) if (32 * w + b < chips.size()) data[b] = chips[32 * w + b];
      return data;
    endfunction

    // writes chips into a channel's code RAM page and checks every response; an
    // accepted word reaches the model from the round of its response on
    task automatic load_code_ram(int c, bit_array_t chips, logic [1:0] expect_resp,
                                 output int accepted);
      logic [1:0] resp;
      accepted = 0;
      for (int w = 0; w < CODE_RAM_WORDS; w++) begin
        logic [31:0] data;
        data = code_ram_word(chips, w);
        host.write(csh_regs::code_ram(c, w), data, resp);
        check(resp == expect_resp, $sformatf("code RAM write of channel %0d word %0d answered %0d, expected %0d",
                                             c, w, resp, expect_resp));
        if (resp == RESP_OKAY) begin
          model.code_ram_write(c, w, data, (host.last_resp_cycle - round0_cycle) / SLOTS);
          accepted++;
        end
      end
    endtask

    // code period of a satellite's signal that holds the sample carried by round r
    function longint sat_period(int sat_id, longint r);
      sat_t s;
      longint length;
      s = sats[sat_id];
      length = longint'(codes[s.code].len_m1) + 1;
      return (s.phase0 + (r - start_index[s.band]) * longint'(s.code_word)) / (length <<< 32);
    endfunction

    // carrier phase of a satellite's signal less that of a channel's replica, in cycles,
    // at the sample of a measurement entry
    function real carrier_offset(int sat_id, longint index, meas_entry_t e);
      sat_t s;
      longint signal_phase;
      longint replica_phase;
      longint difference;
      s = sats[sat_id];
      signal_phase = (index - start_index[s.band]) * longint'($signed(s.carr_word));
      replica_phase = longint'({e.carr_cycles, e.carr_frac});
      difference = signal_phase - replica_phase;
      return real'(difference[31:0]) / 4294967296.0;
    endfunction

    // sign of the secondary and data bits, and the secondary code, on a channel's bank
    function chan_cfg_t with_secondary(chan_cfg_t cfg, int sat_id);
      sat_mod_t x;
      x = sat_mods[sat_id];
      cfg.code.sec_en = 1'b1;
      cfg.code.sec_len_m1 = 7'(x.sec_len - 1);
      cfg.code.sec_code = x.sec_code;
      return cfg;
    endfunction

    // configuration of a channel that follows a satellite from round start_round on
    function chan_cfg_t sat_config(int sat_id, longint start_round, int tap_off[TAPS]);
      chan_cfg_t cfg;
      sat_t s;
      longint k;
      longint length;
      longint phase;
      s = sats[sat_id];
      cfg = '0;
      cfg.code = codes[s.code];
      cfg.code.boc = s.boc;
      for (int t = 0; t < TAPS; t++) cfg.code.tap_off[t] = TAP_OFF_W'(tap_off[t]);
      cfg.band = BAND_W'(s.band);
      cfg.load_freq = 1'b1;
      cfg.carr_freq = s.carr_word;
      cfg.code_freq = s.code_word;
      cfg.start_index = INDEX_W'(start_round);
      // code phase of the sample that the start round carries
      k = start_round - start_index[s.band];
      length = longint'(cfg.code.len_m1) + 1;
      phase = (s.phase0 + k * longint'(s.code_word)) % (length <<< 32);
      cfg.start_chip = CHIP_W'(phase >>> 32);
      cfg.start_frac = phase[31:0];
      return cfg;
    endfunction

    task automatic wait_cycles(int n);
      repeat (n) @(posedge host.vif.clk);
    endtask

    task automatic wait_round(longint r);
      while (round_now() < r) begin
        @(posedge host.vif.clk);
        service();
      end
    endtask

    // core and band resets, then the band samples
    task automatic power_up();
      host.idle();
      misc.event_mark = 1'b0;
      foreach (bands[b]) begin
        automatic int bb = b;
        band_vif[b].rst_n = 1'b0;
        fork
          bands[bb].clock();
          bands[bb].drive();
        join_none
      end
      memory.run();
      fork
        watch_pins();
        watchdog();
      join_none
      wait_cycles(40);
      foreach (bands[b]) band_vif[b].rst_n = 1'b1;
      wait_cycles(10);
    endtask

    task automatic watchdog();
      forever begin
        @(posedge host.vif.clk);
        if (cycle > watchdog_limit) $fatal(1, "watchdog: %0d cycles", cycle);
      end
    endtask

    task automatic watch_pins();
      logic [IRQ_GROUPS-1:0] irq_last;
      logic pps_last;
      irq_last = '0;
      pps_last = 1'b0;
      forever begin
        @(posedge host.vif.clk);
        for (int g = 0; g < IRQ_GROUPS; g++) begin
          if (misc.irq[g] === 1'b1 && irq_last[g] !== 1'b1) irq_rises[g]++;
        end
        if (misc.pps === 1'b1 && pps_last !== 1'b1) pps_rises.push_back(cycle);
        irq_last = misc.irq;
        pps_last = misc.pps;
      end
    endtask

    // keeps the model a few rounds behind the block and reads the rings
    virtual function void service();
      longint target;
      target = round_now() - model_lag;
      if (target >= model.next_round) model.run_until(target);
      board.compare();
    endfunction

    // model and ring reader run beside the test's own sequence
    task automatic start_background();
      fork
        forever begin
          repeat (SLOTS) @(posedge host.vif.clk);
          if (core_up) service();
        end
        forever begin
          repeat (SLOTS * 100) @(posedge host.vif.clk);
          if (core_up && poll_rings) poll();
        end
      join_none
    endtask

    task automatic run_rounds(longint rounds);
      longint until_round;
      until_round = round_now() + rounds;
      while (round_now() < until_round) @(posedge host.vif.clk);
    endtask

    // waits until band b delivers samples, then ties its samples to rounds
    task automatic tie_band(int b, int seg);
      logic [31:0] status;
      logic [31:0] low;
      logic [31:0] high;
      int guard;
      guard = 0;
      do begin
        wait_cycles(SLOTS * 4);
        host.read_ok(csh_regs::band_status(b), status);
        if (++guard > 200) $fatal(1, "band %0d never started", b);
      end while (!status[0]);
      host.read_ok(csh_regs::band_start(b), low);
      host.read_ok(csh_regs::band_start(b) + 20'h4, high);
      start_index[b] = {16'd0, high[15:0], low};
      model.bands[b].add_segment(start_index[b], bands[b].seg_start[seg]);
      model.bands[b].known_until = 64'h7FFF_FFFF_FFFF;
      $display("band %0d: first sample in round %0d", b, start_index[b]);
    endtask

    task automatic set_epochs(longint first, longint period);
      host.write_ok(csh_regs::tb_ctrl(), 32'd0);
      host.write_ok(csh_regs::epoch_first(), first[31:0]);
      host.write_ok(csh_regs::epoch_first() + 20'h4, {16'd0, first[47:32]});
      host.write_ok(csh_regs::epoch_period(), period[31:0]);
      host.write_ok(csh_regs::tb_ctrl(), 32'd1);
      model.set_epochs(1'b1, first, period);
      epoch_first = first;
      epoch_period = period;
    endtask

    task automatic set_requant(int b, int t1, int t2, int t3);
      host.write_ok(csh_regs::band_requant(b), 32'(t1) | (32'(t2) << 8) | (32'(t3) << 16));
      model.requant[b].threshold = '{t1, t2, t3};
    endtask

    // samples go out from the sixth band edge after both resets, past the
    // edges that the write side's reset synchronizer swallows
    task automatic start_band(int b);
      repeat (6) @(posedge band_vif[b].clk);
      bands[b].start();
    endtask

    // acts from U + 2, two cycles after the write handshake
    task automatic set_prompts(bit enable);
      host.write_ok(20'(CSH_DUMP_CTRL), 32'(enable));
      model.prompt_write(-1, 32'(enable), host.last_hs_cycle + 4 - round0_cycle);
    endtask

    task automatic set_intcfg(int c, int periods, int phase, bit enable);
      host.write_ok(20'(CSH_INTCFG(c)), 32'(periods) | (32'(phase) << 8) | (32'(enable) << 16));
      model.int_enable[c] = enable;
      model.int_length[c] = periods;
      model.int_phase[c] = phase;
    endtask

    // detection settings of a band's mitigation, written before the band runs
    task automatic mit_detect(int b, int mult, int full, int shift, int pre, int post);
      host.write_ok(csh_regs::mitigation(b, 'h10), 32'(mult & 255) | (32'(full & 255) << 8) |
                    (32'(shift & 15) << 16));
      host.write_ok(csh_regs::mitigation(b, 'h14), 32'(pre & 31) | (32'(post & 255) << 8));
      model.paths[b].mult = mult;
      model.paths[b].full_level = full;
      model.paths[b].shift = shift;
      model.paths[b].pre = pre;
      model.paths[b].post = post;
    endtask

    // the whole standby bank, then a swap armed at a sample index that lies ahead
    task automatic mit_swap(int b, csh_mit_bank bank, longint index);
      host.write_ok(csh_regs::mitigation(b, 'h40), bank.ctrl_word());
      for (int j = 0; j < NOTCHES; j++) begin
        host.write_ok(csh_regs::mitigation(b, 'h44 + 8 * j), 32'(bank.k[j] & 'hFFFF));
        host.write_ok(csh_regs::mitigation(b, 'h48 + 8 * j), 32'(bank.g[j] & 'h7FFF));
      end
      host.write_ok(csh_regs::mitigation(b, 'h08), index[31:0]);
      host.write_ok(csh_regs::mitigation(b, 'h0C), {16'd0, index[47:32]});
      host.write_ok(csh_regs::mitigation(b, 'h04), 32'd1);
      check(round_now() + 40 < index, $sformatf("swap of band %0d at %0d armed too late", b, index));
      model.paths[b].arm(bank, index);
    endtask

    // a bank in one mode with its notches off
    function csh_mit_bank mit_bank(int mode);
      csh_mit_bank bank;
      bank = new();
      bank.mode = mode;
      return bank;
    endfunction

    // the band's front end takes its gain from band_agc_o, in steps of db_per_step
    function void close_agc_loop(int b, real db_per_step);
      bands[b].load_wide($sformatf("band_%0d_wide.bin", b));
      bands[b].mirror = model.bands[b];
      bands[b].db_per_step = db_per_step;
      bands[b].agc_loop = 1'b1;
    endfunction

    // AGC words seen at band_agc_o, in order, against the words of the model's windows
    function void check_agc_words(int b);
      int expected[$];
      int n;
      expected.push_back('h20);
      foreach (model.paths[b].agc.events[k]) begin
        if (model.paths[b].agc.events[k].word != expected[$]) expected.push_back(model.paths[b].agc.events[k].word);
      end
      // the port may not yet show the model's last words, nor the model the port's last
      n = (bands[b].agc_seen.size() < expected.size()) ? bands[b].agc_seen.size() : expected.size();
      $display("band %0d: %0d AGC words at the port, %0d in the model, last %0d and %0d", b,
               bands[b].agc_seen.size(), expected.size(), bands[b].agc_seen[$], expected[$]);
      check(n >= 3, $sformatf("band %0d: the AGC word hardly moved", b));
      check(bands[b].agc_seen.size() + 1 >= expected.size() && expected.size() + 1 >= bands[b].agc_seen.size(),
            $sformatf("band %0d: %0d AGC words at the port, %0d in the model", b, bands[b].agc_seen.size(),
                      expected.size()));
      for (int k = 0; k < n; k++) begin
        check(bands[b].agc_seen[k] == expected[k], $sformatf("band %0d: AGC word %0d is %0d, model %0d", b, k,
                                                             bands[b].agc_seen[k], expected[k]));
      end
    endfunction

    // AGC settings of a band, written before the band runs
    task automatic agc_setup(int b, bit loop, int window_log2, int gain, int target, int limit);
      host.write_ok(20'h02000 + 20'(32'h100 * b + 'h3C), 32'(loop) | (32'(window_log2 & 15) << 8) |
                    (32'(gain & 255) << 16));
      host.write_ok(20'h02000 + 20'(32'h100 * b + 'h40), 32'(target & 511));
      host.write_ok(20'h02000 + 20'(32'h100 * b + 'h44), 32'(limit & 'hFFFF));
      model.paths[b].agc.loop = loop;
      model.paths[b].agc.window_log2 = window_log2;
      model.paths[b].agc.gain = gain;
      model.paths[b].agc.target = target;
      model.paths[b].agc.limit = limit;
      model.paths[b].agc.restart();
    endtask

    // counters of a band's mitigation against the model, once the band has stopped
    task automatic mit_counters(int b);
      logic [31:0] pulses;
      logic [31:0] blanked;
      logic [31:0] swaps;
      logic [31:0] floor_now;
      host.read_ok(csh_regs::mitigation(b, 'h1C), pulses);
      host.read_ok(csh_regs::mitigation(b, 'h20), blanked);
      host.read_ok(csh_regs::mitigation(b, 'h24), swaps);
      host.read_ok(csh_regs::mitigation(b, 'h18), floor_now);
      $display("band %0d mitigation: PULSES %0d BLANKED %0d SWAPS %0d FLOOR %h, model %0d %0d %0d %h", b,
               pulses, blanked, swaps, floor_now, model.paths[b].pulses, model.paths[b].blanked,
               model.paths[b].swaps, model.paths[b].floor_value);
      check(pulses == 32'(model.paths[b].pulses), $sformatf("band %0d PULSES %0d", b, pulses));
      check(blanked == 32'(model.paths[b].blanked), $sformatf("band %0d BLANKED %0d", b, blanked));
      check(swaps == 32'(model.paths[b].swaps), $sformatf("band %0d SWAPS %0d", b, swaps));
      check(floor_now[15:0] == 16'(model.paths[b].floor_value), $sformatf("band %0d FLOOR %h", b, floor_now));
    endtask

    // secondary code words, then SYNCCFG; either write restarts synchronization
    task automatic set_sync(int c, csh_sync_cfg cfg);
      for (int w = 0; w < 4; w++) host.write_ok(20'h05800 + 20'(16 * c + 4 * w), cfg.code[32*w +: 32]);
      host.write_ok(20'h05300 + 20'(4 * c), cfg.word());
      model.sync_settings(c, cfg);
    endtask

    task automatic sync_status(int c, output bit synced, output bit polarity);
      logic [31:0] value;
      host.read_ok(20'h05500 + 20'(4 * c), value);
      synced = value[0];
      polarity = value[1];
    endtask

    // samples that the band leaves out; their rounds carry substitutes
    function void add_gap(int b, longint file_pos, int length);
      for (int k = 0; k < length; k++) begin
        bands[b].skip[file_pos + k] = 1'b1;
        model.bands[b].missing[file_pos + k] = 1'b1;
      end
    endfunction

    task automatic set_lock(int window_log2, int lock_count);
      host.write_ok(csh_regs::lock_ctrl(), 32'(window_log2) | (32'(lock_count) << 8));
      model.lock_cfg.window_log2 = window_log2;
      model.lock_cfg.lock_count = lock_count;
    endtask

    task automatic set_loop(int c, csh_loop_cfg cfg);
      host.write_ok(csh_regs::loop_aid(c), 32'(cfg.aid));
      host.write_ok(csh_regs::loop_nom(c), cfg.nom);
      for (int s = 0; s < 4; s++) begin
        for (int j = 0; j < 7; j++) begin
          host.write_ok(csh_regs::loop_coef(c, s, j),
                        32'(cfg.coef_k[s][j] & 'hFFFF) | (32'(cfg.coef_s[s][j] & 31) << 16));
        end
      end
      host.write_ok(csh_regs::loop_ctrl(c), cfg.ctrl_word());
      model.loop_cfg[c] = cfg;
    endtask

    // answer that the model gives a COMMIT write; disable now sends its row unchecked
    function logic [1:0] commit_answer(commit_cmd_e cmd, chan_cfg_t cfg);
      if (cmd == CmdCommit && csh_model::commit_refused(cfg)) return RESP_SLVERR;
      return RESP_OKAY;
    endfunction

    // the answer against the model's, and the model takes the commit only when it accepts it
    function void commit_taken(int c, commit_cmd_e cmd, chan_cfg_t cfg, logic [1:0] resp);
      logic [1:0] expected;
      expected = commit_answer(cmd, cfg);
      check(resp == expected, $sformatf("commit of channel %0d answered %0d, the model gives %0d", c,
                                        resp, expected));
      if (expected == RESP_OKAY) model.commit(c, cmd, cfg, host.last_hs_cycle - round0_cycle);
      else $display("commit of channel %0d refused", c);
    endfunction

    // commit of the shadow row; the model learns when the write was taken
    task automatic commit(int c, chan_cfg_t cfg, commit_cmd_e cmd = CmdCommit);
      logic [1:0] resp;
      if (cmd == CmdCommit) write_shadow(c, cfg);
      host.write(csh_regs::commit(), 32'(c) | (cmd == CmdDisableNow ? 32'h100 : 32'h0), resp);
      commit_taken(c, cmd, cfg, resp);
      check(host.last_resp_cycle - host.last_hs_cycle <= 40 + 8,
            $sformatf("commit of channel %0d answered after %0d cycles", c,
                      host.last_resp_cycle - host.last_hs_cycle));
    endtask

    // the usual start: bands, rings, lock windows, epochs, then every planned channel
    task automatic standard_start(longint epoch_period = 10230);
      start_band(0);
      if (num_bands > 1) start_band(1);
      start_background();
      set_requant(0, 12, 26, 40);
      set_lock(2, 3);
      set_prompts(1'b1);
      setup_ring(0, meas_ring);
      setup_ring(1, prompt_ring);
      host.write_ok(csh_regs::irq_enable(), 32'h3FFF);
      for (int b = 0; b < num_bands; b++) tie_band(b, 0);
      set_epochs(start_index[0] + 6000, epoch_period);
      foreach (plan[p]) begin
        chan_cfg_t cfg;
        longint start_round;
        start_round = start_index[sats[plan[p].sat].band] + longint'(plan[p].start_us) * 4092 / 100;
        cfg = sat_config(plan[p].sat, start_round, plan[p].tap_off);
        commit(plan[p].chan, cfg);
      end
    endtask

    // a configuration of the same length with another code, for re-code commits
    function chan_cfg_t recode(chan_cfg_t cfg, int step = 1);
      int candidates[$];
      int pick;
      foreach (codes[k]) begin
        if (codes[k].len_m1 == cfg.code.len_m1 && codes[k].lfsr != cfg.code.lfsr) candidates.push_back(k);
      end
      if (candidates.size() == 0) $fatal(1, "no second code of length %0d", cfg.code.len_m1 + 1);
      pick = candidates[step % candidates.size()];
      cfg.code.lfsr = codes[pick].lfsr;
      cfg.code.seg_en = codes[pick].seg_en;
      cfg.code.seg_chip = codes[pick].seg_chip;
      cfg.load_freq = 1'b0;
      cfg.loop_reset = 1'b0;
      return cfg;
    endfunction

    // satellite of a planned channel
    function int plan_sat(int c);
      foreach (plan[p]) if (plan[p].chan == c) return plan[p].sat;
      $fatal(1, "channel %0d is not in the plan", c);
    endfunction

    // the configuration a planned channel was started with
    function chan_cfg_t planned(int c);
      foreach (plan[p]) begin
        if (plan[p].chan == c) return sat_config(plan[p].sat, start_index[sats[plan[p].sat].band],
                                                 plan[p].tap_off);
      end
      $fatal(1, "channel %0d is not in the plan", c);
    endfunction

    // round of the next code epoch of an open-loop channel, from the model
    function longint next_epoch(int c);
      csh_chan_model m;
      longint remaining;
      longint steps;
      m = model.cand[c][0];
      remaining = ((longint'(m.active.code.len_m1) + 1 - m.chip) <<< 32) - longint'(m.code_frac);
      steps = (remaining + longint'(m.code_freq) - 1) / longint'(m.code_freq);
      return model.next_round + steps;
    endfunction

    // commit whose write handshake falls offset cycles from the channel's pass in round r
    task automatic commit_at(int c, chan_cfg_t cfg, longint r, int offset);
      longint target;
      logic [1:0] resp;
      write_shadow(c, cfg);
      target = cycle_of_round(r) + longint'(c % 14) + longint'(offset);
      if (cycle >= target - 2) begin
        fail($sformatf("commit of channel %0d for round %0d set up too late", c, r));
        return;
      end
      while (cycle < target - 1) @(posedge host.vif.clk);
      host.write(csh_regs::commit(), 32'(c), resp, 4'hF, 1'b1);
      commit_taken(c, CmdCommit, cfg, resp);
      $display("commit of channel %0d: handshake %0d cycles from its pass in round %0d", c,
               host.last_hs_cycle - (cycle_of_round(r) + longint'(c % 14)), r);
    endtask

    // host slew through the channel manager, at whatever cycle the bus gives it; the model
    // runs its record through the update arbiter from the write handshake
    task automatic host_slew(int c, bit carrier, int value, bit no_delay = 1'b0);
      longint hs;
      logic [1:0] resp;
      update_t u;
      host.write(csh_regs::slew(c, carrier), 32'(value), resp, 4'hF, no_delay);
      check(resp == RESP_OKAY, $sformatf("slew of channel %0d answered %0d", c, resp));
      hs = host.last_hs_cycle - round0_cycle;
      u = host_slew_record(c, carrier, value, hs);
      model.host_slew_write(c, u, hs);
      $display("cycle %0d (round %0d slot %0d): %s slew %0d on channel %0d, apply index %0d", hs,
               round_of_cycle(hs), hs % SLOTS, carrier ? "carrier" : "code", value, c, u.apply_index);
    endtask

    // the channel manager serves the write in S = hs + 2, because the testbench's host makes
    // one access at a time and no acquisition handoff runs, and stamps the round of S plus 2
    function update_t host_slew_record(int c, bit carrier, int value, longint hs);
      update_t u;
      u = '0;
      u.chan = CHAN_W'(c);
      u.host = 1'b1;
      u.apply_index = INDEX_W'(round_of_cycle(hs + 2) + 2);
      if (carrier) begin
        u.carr_slew_vld = 1'b1;
        u.carr_slew = 32'(value);
      end else begin
        u.code_slew_vld = 1'b1;
        u.code_slew = 32'(value);
      end
      return u;
    endfunction

    // stops the ring reader and lets a read in progress finish
    task automatic quiet_bus();
      poll_rings = 1'b0;
      wait_cycles(4000);
    endtask

    // settles the model and rings, then checks that nothing expected is missing
    task automatic drain(int rounds = 2000);
      run_rounds(rounds);
      poll();
      service();
      board.final_check(model.next_round);
    endtask

    // the model applies every record at its apply pass, so a closed-loop run
    // must show no late record in either counter
    task automatic check_no_late();
      logic [31:0] late_count;
      logic [31:0] late_update;
      host.read_ok(csh_regs::loop_late_count(), late_count);
      host.read_ok(csh_regs::late_update(), late_update);
      $display("late updates: loop engine LATE_COUNT %0d, channel manager LATE_UPDATE %0d",
               late_count, late_update);
      check(late_count == 0, $sformatf("loop engine counted %0d late updates", late_count));
      check(late_update == 0, $sformatf("lanes counted %0d late updates", late_update));
    endtask

    function void summary();
      int lines;
      foreach (board.per_chan_prompts[c]) begin
        if (board.per_chan_prompts[c] > 0) begin
          $display("channel %0d: %0d prompt records compared", c, board.per_chan_prompts[c]);
        end
      end
      // the last records of the run, for the log
      lines = 0;
      for (int k = board.seen_prompts.size() - 1; k >= 0 && lines < 8; k--, lines++) begin
        $display("last prompt %s", prompt_str(board.seen_prompts[k]));
      end
      lines = 0;
      for (int k = board.seen_entries.size() - 1; k >= 0 && lines < 8; k--) begin
        if (board.seen_entries[k].state != ChIdle) begin
          $display("last entry %s", entry_str(board.seen_entries[k]));
          lines++;
        end
      end
    endfunction

    function void report(int minimum_prompts, int minimum_meas);
      int flag_count[5];
      foreach (board.seen_prompts[k]) begin
        for (int f = 0; f < 5; f++) if (board.seen_prompts[k].flags[f]) flag_count[f]++;
      end
      $display("prompt flags seen: truncated %0d, invalid %0d, first %0d, slew %0d, reseed %0d",
               flag_count[0], flag_count[1], flag_count[2], flag_count[3], flag_count[4]);
      $display("compared: %0d prompt records, %0d measurement entries in %0d records",
               board.prompt_compared, board.meas_compared, board.header_compared);
      $display("rings: %0d measurement records, %0d prompt records, %0d bursts, %0d beats",
               meas_records, prompt_records, memory.bursts, memory.beats);
      check(board.prompt_compared >= minimum_prompts,
            $sformatf("only %0d prompt records compared", board.prompt_compared));
      check(board.meas_compared >= minimum_meas,
            $sformatf("only %0d measurement entries compared", board.meas_compared));
    endfunction

    task automatic setup_ring(int r, csh_ring ring);
      host.write_ok(csh_regs::ring(r, RING_CTRL), 32'd0);
      host.write_ok(csh_regs::ring(r, RING_BASE_LO), ring.base[31:0]);
      host.write_ok(csh_regs::ring(r, RING_BASE_HI), {24'd0, ring.base[39:32]});
      host.write_ok(csh_regs::ring(r, RING_SIZE), 32'(ring.size_bytes));
      host.write_ok(csh_regs::ring(r, RING_CTRL), 32'd1);
      ring.rd = 0;
    endtask

    function logic [63:0] ring_word(csh_ring ring, longint offset, int k);
      return memory.read64(ring.base + ((offset + 8 * k) % ring.size_bytes));
    endfunction

    // records from RD up to WR
    // A WR outside the ring or not a whole number of records past RD fails the test and stops
    // the reads of that ring, because stepping RD by records would never meet it.
    function int ring_records(csh_ring ring, logic [31:0] wr);
      longint distance;
      if (ring.misread) return 0;
      distance = (longint'(wr) - ring.rd + ring.size_bytes) % ring.size_bytes;
      if (longint'(wr) < ring.size_bytes && distance % ring.record_bytes == 0) begin
        return int'(distance / ring.record_bytes);
      end
      ring.misread = 1'b1;
      fail($sformatf({"%s ring at %h of %0d bytes with %0d-byte records, read at cycle %0d from RD %0d: ",
                      "expected WR below %0d and a whole number of records past RD, got WR %0d, ",
                      "%0d bytes past RD"}, ring.name, ring.base, ring.size_bytes, ring.record_bytes,
                     cycle, ring.rd, ring.size_bytes, wr, distance));
      return 0;
    endfunction

    // reads every record between RD and WR and hands it to the scoreboard
    task automatic read_ring(int r, csh_ring ring);
      logic [31:0] wr;
      int words;
      int count;
      host.read_ok(csh_regs::ring(r, RING_WR), wr);
      count = ring_records(ring, wr);
      if (ring.misread) return;

      words = ring.record_bytes / 8;
      repeat (count) begin
        logic [63:0] w[];
        w = new[words];
        for (int k = 0; k < words; k++) w[k] = ring_word(ring, ring.rd, k);
        if (r == 0) take_meas(w);
        else take_prompt(w);
        ring.rd = (ring.rd + ring.record_bytes) % ring.size_bytes;
        ring.records++;
      end
      host.write_ok(csh_regs::ring(r, RING_RD), 32'(ring.rd));
    endtask

    function void take_prompt(logic [63:0] w[]);
      prompt_rec_t p;
      p = {w[3], w[2], w[1], w[0]};
      if (p.rtype != RecPrompt) fail($sformatf("prompt ring record type %h", p.rtype));
      prompt_records++;
      chan_prompts[int'(p.chan)].push_back(p);
      if (prompts_may_drop) prompt_wait.push_back(p);
      else board.add_prompt(p);
    endfunction

    function void take_meas(logic [63:0] w[]);
      meas_header_t h;
      meas_entry_t e[];
      csh_meas_rec rec;
      h = {w[1], w[0]};
      e = new[num_chan];
      foreach (e[c]) begin
        e[c] = {w[2+5*c+4], w[2+5*c+3], w[2+5*c+2], w[2+5*c+1], w[2+5*c]};
      end
      rec = new();
      rec.header = h;
      rec.entry = e;
      meas_log.push_back(rec);
      meas_records++;
      board.add_meas(h, e);
    endfunction

    bit ring_read_on[2] = '{1'b1, 1'b1};

    virtual task automatic poll();
      if (ring_read_on[0]) read_ring(0, meas_ring);
      if (ring_read_on[1]) read_ring(1, prompt_ring);
      if (prompts_may_drop) compare_prompts();
    endtask

    task automatic ring_reg(int r, int offset, output logic [31:0] value);
      host.read_ok(csh_regs::ring(r, offset), value);
    endtask

    task automatic write_shadow(int c, chan_cfg_t cfg);
      for (int w = 0; w < 19; w++) host.write_ok(csh_regs::shadow(c, w), cfg_word(cfg, w));
    endtask

    // a fresh model after a core reset, with the sample files loaded again
    function void restart_model();
      model = new(num_chan, num_bands);
      for (int b = 0; b < num_bands; b++) model.bands[b].load($sformatf("band_%0d.bin", b));
      board = new(model);
      prompt_wait.delete();
      chan_prompts.delete();
      meas_log.delete();
      meas_ring.rd = 0;
      prompt_ring.rd = 0;
    endfunction

    // samples of a dump taken while its band was in an unpredictable state
    function bit dump_fuzzy(csh_chan_model m, prompt_rec_t p);
      int b;
      longint first;
      b = int'(m.active.band);
      if (b >= num_bands) return 1'b0;
      first = dump_first_sample(p);
      for (int k = 0; k < model.bands[b].fuzzy_from.size(); k++) begin
        if (first <= model.bands[b].fuzzy_to[k] && longint'(p.index) > model.bands[b].fuzzy_from[k])
          return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit prompt_same(csh_chan_model m, prompt_rec_t expected, prompt_rec_t got);
      if (expected.flags.invalid && dump_fuzzy(m, expected)) begin
        expected.p_i = '0;
        expected.p_q = '0;
        got.p_i = '0;
        got.p_q = '0;
      end
      return expected === got;
    endfunction

    function void check_prompt(prompt_rec_t got);
      int c;
      bit matched;
      string detail;
      csh_chan_model keep[$];
      c = int'(got.chan);
      checks++;
      if (c >= model.num_chan) begin
        fail($sformatf("prompt record for channel %0d: %s", c, prompt_str(got)));
        return;
      end
      matched = 1'b0;
      detail = "";
      for (int h = 0; h < model.cand[c].size(); h++) begin
        csh_chan_model m = model.cand[c][h];
        prompt_rec_t skipped[$];
        while (m.prompt_q.size() > 0 && longint'(m.prompt_q[0].index) < longint'(got.index)) begin
          skipped.push_back(m.prompt_q.pop_front());
        end
        if (m.prompt_q.size() > 0 && prompt_same(m, m.prompt_q[0], got)) begin
          void'(m.prompt_q.pop_front());
          keep.push_back(m);
          // records skipped by the first hypothesis that still holds count as missing
          if (!matched) begin
            foreach (skipped[k]) begin
              $display("prompt record expected and not in the ring: %s", prompt_str(skipped[k]));
            end
            prompt_missing += skipped.size();
          end
          matched = 1'b1;
        end else if (m.prompt_q.size() > 0) begin
          detail = {detail, $sformatf("\n  [%s] expected %s", m.tag, prompt_str(m.prompt_q[0]))};
        end else begin
          detail = {detail, $sformatf("\n  [%s] expected nothing", m.tag)};
        end
      end
      if (!matched) begin
        fail($sformatf("prompt record mismatch\n  got %s%s", prompt_str(got), detail));
        return;
      end
      model.cand[c] = keep;
      prompt_matched++;
    endfunction

    function void compare_prompts();
      while (prompt_wait.size() > 0 && model.prompt_due(prompt_wait[0])) begin
        check_prompt(prompt_wait.pop_front());
      end
    endfunction

    // the COMMIT write alone, for a shadow row written earlier
    task automatic commit_write(int c, chan_cfg_t cfg, commit_cmd_e cmd = CmdCommit,
                                bit no_delay = 1'b1);
      logic [1:0] resp;
      host.write(csh_regs::commit(), 32'(c) | (cmd == CmdDisableNow ? 32'h100 : 32'h0), resp,
                 4'hF, no_delay);
      commit_taken(c, cmd, cfg, resp);
      check(host.last_resp_cycle - host.last_hs_cycle <= 40 + 8,
            $sformatf("commit of channel %0d answered after %0d cycles", c,
                      host.last_resp_cycle - host.last_hs_cycle));
    endtask

    // first code epoch at or after round after, from the model's live state,
    // for a channel running at a constant code rate without slews
    function longint epoch_after(int c, longint after);
      csh_chan_model m;
      longint length;
      longint phase;
      longint step;
      longint r;
      longint k;
      m = model.cand[c][0];
      if (m.state != ChTracking && m.state != ChPreroll) return -1;
      if (m.epoch_next && after <= model.next_round) return model.next_round;
      length = (longint'(m.active.code.len_m1) + 1) <<< 32;
      phase = (longint'(m.chip) <<< 32) + longint'(m.code_frac);
      step = longint'(m.code_freq);
      r = model.next_round;
      forever begin
        // samples r to r + k - 1 finish the period, so r + k starts the next one
        k = (length - phase + step - 1) / step;
        if (r + k >= after) return r + k;
        phase = phase + k * step - length;
        r = r + k;
      end
    endfunction

    task automatic wait_cycle(longint target);
      while (cycle < target) begin
        @(posedge host.vif.clk);
      end
    endtask

    task automatic expect_read(logic [19:0] addr, logic [1:0] resp_expected, output logic [31:0] data,
                               input string what = "");
      logic [1:0] resp;
      host.read(addr, data, resp);
      check(resp == resp_expected, $sformatf("read %h %s answered %0d, expected %0d", addr, what,
                                             resp, resp_expected));
    endtask

    task automatic expect_write(logic [19:0] addr, logic [31:0] data, logic [1:0] resp_expected,
                                input logic [3:0] strb = 4'hF, input string what = "");
      logic [1:0] resp;
      host.write(addr, data, resp, strb);
      check(resp == resp_expected, $sformatf("write %h = %h %s answered %0d, expected %0d", addr,
                                             data, what, resp, resp_expected));
    endtask

    task automatic read_value(logic [19:0] addr, logic [31:0] expected, input logic [31:0] mask = '1,
                              input string what = "");
      logic [31:0] data;
      host.read_ok(addr, data);
      check((data & mask) == (expected & mask),
            $sformatf("%s at %h reads %h, expected %h (mask %h)", what, addr, data, expected, mask));
    endtask

    // after the core reset: bands started and tied, prompts, rings, interrupts and epochs on
    task automatic bring_up(longint epoch_offset, longint period);
      fork
        start_band(0);
        start_band(1);
      join
      set_prompts(1'b1);
      setup_ring(0, meas_ring);
      setup_ring(1, prompt_ring);
      host.write_ok(csh_regs::irq_enable(), 32'h3FFF);
      for (int b = 0; b < num_bands; b++) tie_band(b, bands[b].seg_start.size() - 1);
      set_epochs(start_index[0] + epoch_offset, period);
    endtask

    // stops the background ring reads and lets a read in progress finish
    task automatic pause_polling();
      poll_rings = 1'b0;
      wait_cycles(SLOTS * 8);
    endtask

    task automatic chan_status(int c, output logic [31:0] status);
      host.read_ok(csh_regs::chan_status(c), status);
    endtask

    // configuration of a plan entry, as start_plan commits it
    function chan_cfg_t plan_config(int p);
      sat_t s;
      longint start_round;
      s = sats[plan[p].sat];
      start_round = start_index[s.band] + longint'(plan[p].start_us) * 4092 / 100;
      return sat_config(plan[p].sat, start_round, plan[p].tap_off);
    endfunction

    function int plan_of(int c);
      foreach (plan[p]) if (plan[p].chan == c) return p;
      return -1;
    endfunction

    // commits from the plan, every channel started at its plan offset from the band start
    task automatic start_plan(int skip_chan = -1);
      foreach (plan[p]) begin
        chan_cfg_t cfg;
        longint start_round;
        sat_t s;
        if (plan[p].chan == skip_chan) continue;
        s = sats[plan[p].sat];
        start_round = start_index[s.band] + longint'(plan[p].start_us) * 4092 / 100;
        cfg = sat_config(plan[p].sat, start_round, plan[p].tap_off);
        cfg.loop_reset = 1'b1;
        commit(plan[p].chan, cfg);
      end
    endtask
  endclass
endpackage
