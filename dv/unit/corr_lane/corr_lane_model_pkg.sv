// transaction-level model of one correlator lane, per slot and per sample
package corr_lane_model_pkg;

  import csh_pkg::*;
  import corr_lane_code_pkg::*;

  localparam longint unsigned MASK48 = (64'd1 << 48) - 1;
  localparam int GROUPS = 5;
  localparam int G_FREQ = 0;
  localparam int G_CODE_SLEW = 1;
  localparam int G_CARR_SLEW = 2;
  localparam int G_STATUS = 3;
  localparam int G_INTCTL = 4;
  localparam int RESEED_LAG_MAX = 64;

  // 48-bit difference a - b as a signed number
  function automatic longint diff48(longint unsigned a, longint unsigned b);
    longint unsigned d;
    d = (a - b) & MASK48;
    return d[47] ? longint'(d | ~MASK48) : longint'(d);
  endfunction

  function automatic longint wrap40(longint value);
    return (value <<< 24) >>> 24;
  endfunction

  function automatic int level(logic [2:0] code);
    int magnitude;
    magnitude = 2 * int'(code[1:0]) + 1;
    return code[2] ? -magnitude : magnitude;
  endfunction

  function automatic int round_away(real value);
    return value >= 0.0 ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
  endfunction

  typedef struct {
    bit          valid;
    bit          unseen;
    update_t     rec;
  } pending_t;

  // a waiting slew of one kind: host records summed, loop records summed per generation, each
  // judged by its own generation, the apply index of the record that started the sum
  typedef struct {
    bit              valid;
    bit              unseen;
    longint unsigned apply_index;
    bit [31:0]       host_value;
    int unsigned     host_count;
    bit [31:0]       loop_value[bit [7:0]];
    int unsigned     loop_count[bit [7:0]];
  } slew_sum_t;

  localparam longint unsigned SlewStep = 64'd1 << 30;
  localparam int SLEW_CODE = 0;
  localparam int SLEW_CARR = 1;

  typedef struct packed {
    bit late_start;
    bit slew_active;
    bit band_fault;
    bit late_update;
    bit discarded;
  } events_t;

  // late start decision of one pass, in the order of the passes
  typedef struct {
    bit              late_start;
    int unsigned     slot;
    longint unsigned index;
  } pass_start_t;

  class slot_model;
    int unsigned   slot;
    chan_state_e   state;
    bit [7:0]      gen;
    bit            arm;
    bit            bank;
    bit            dnow;
    chan_cfg_t     cfg[2];
    code_seq_t     seq[2];

    longint unsigned carr;
    int unsigned     chip;
    int unsigned     frac;
    int unsigned     carr_freq;
    int unsigned     code_freq;
    longint          rem;
    // code length of the bank active at the head of the pass, for the period bound
    int unsigned     head_len_m1;

    int unsigned     period_j;
    int unsigned     prev_j;
    bit              prev_same;

    int              acc_i[TAPS];
    int              acc_q[TAPS];
    int unsigned     samples;
    int unsigned     periods;
    int unsigned     int_periods;
    bit              invalid;
    bit              slew;
    bit              first;
    int unsigned     period_count;
    bit [7:0]        reseed_gen;
    bit              reseed;

    bit [15:0]       cn0;
    lock_t           lock;
    int unsigned     blanked;
    bit [7:0]        slew_count;
    events_t         events;

    pending_t        pend[GROUPS];
    slew_sum_t       slews[2];
    // a loop slew of an old generation arrived, to be counted at the next pass
    bit              arrived_old;
    int unsigned     freq_applied;
    int unsigned     aligned;
    longint unsigned next_index;

    function new(int unsigned slot);
      this.slot = slot;
      freq_applied = 0;
      aligned = 0;
      next_index = 0;
      state = ChIdle;
      gen = 0;
      arm = 0;
      bank = 0;
      dnow = 0;
      for (int b = 0; b < 2; b++) begin
        cfg[b] = '0;
        seq[b] = primary('0);
      end
      carr = 0;
      chip = 0;
      frac = 0;
      carr_freq = 0;
      code_freq = 0;
      rem = 0;
      period_j = 0;
      prev_j = 0;
      prev_same = 0;
      clear_integration();
      int_periods = 0;
      first = 0;
      period_count = 0;
      reseed_gen = 0;
      reseed = 0;
      cn0 = 0;
      lock = '0;
      blanked = 0;
      slew_count = 0;
      events = '0;
      for (int g = 0; g < GROUPS; g++) begin
        pend[g].valid = 0;
        pend[g].unseen = 0;
        pend[g].rec = '0;
      end
      for (int k = 0; k < 2; k++) begin
        slews[k].valid = 0;
        slews[k].unseen = 0;
        slews[k].apply_index = 0;
        slews[k].host_value = 0;
        slews[k].host_count = 0;
        slews[k].loop_value.delete();
        slews[k].loop_count.delete();
      end
      arrived_old = 0;
    endfunction

    function void clear_integration();
      for (int k = 0; k < TAPS; k++) begin
        acc_i[k] = 0;
        acc_q[k] = 0;
      end
      samples = 0;
      periods = 0;
      invalid = 0;
      slew = 0;
    endfunction
  endclass

  class lane_model;
    int unsigned lane;
    int unsigned num_bands;
    slot_model   slots[SLOTS];
    dump_t       dumps[$];
    meas_entry_t meas[SLOTS];
    int unsigned count_late_start;
    pass_start_t start_trace[$];
    int unsigned count_discarded;
    int unsigned count_refused;
    // code period bound of the lane in samples
    int unsigned min_period;
    int unsigned count_late_update;
    int unsigned count_dumps;
    int          cos_table[64];
    int          sin_table[64];

    // code RAM pages, chip 32k+i of a slot's page in bit i of word k
    localparam int unsigned PageWords = 256;
    bit [31:0]   ram[SLOTS][PageWords];

    function new(int unsigned lane, int unsigned num_bands);
      this.lane = lane;
      this.num_bands = num_bands;
      for (int s = 0; s < SLOTS; s++) begin
        slots[s] = new(s);
        meas[s] = '0;
        for (int w = 0; w < PageWords; w++) ram[s][w] = '0;
      end
      count_late_start = 0;
      count_discarded = 0;
      count_refused = 0;
      min_period = 255;
      count_late_update = 0;
      count_dumps = 0;
      for (int p = 0; p < 64; p++) begin
        real angle;
        angle = 2.0 * 3.14159265358979323846 * (real'(p) + 0.5) / 64.0;
        cos_table[p] = round_away(15.0 * $cos(angle));
        sin_table[p] = round_away(15.0 * $sin(angle));
      end
    endfunction

    function chan_t chan_of(int unsigned slot);
      return chan_t'(lane * SLOTS + slot);
    endfunction

    // commit taken by the lane
    function void commit(commit_req_t req);
      slot_model s;
      s = slots[req.slot];
      if (req.cmd == CmdDisableNow) begin
        s.dnow = 1;
        return;
      end
      s.cfg[!s.bank] = req.cfg;
      s.seq[!s.bank] = req.cfg.code.src == CodeMemory ? page(req.slot, req.cfg.code)
          : primary(req.cfg.code);
      s.arm = 1;
      if (s.state == ChIdle) s.state = ChArmed;
    endfunction

    // A memory code reads its slot's page. The page can change only while the channel is idle,
    // and a commit makes it armed or leaves it running, so the page at the commit is the code.
    function code_seq_t page(int unsigned slot, code_cfg_t cfg);
      code_seq_t seq;
      int unsigned len;
      len = int'(cfg.len_m1) + 1;
      seq = new[len];
      for (int unsigned k = 0; k < len; k++) begin
        seq[k] = ram[slot][(k / 32) % PageWords][k%32];
      end
      return seq;
    endfunction

    // Update record taken by the lane. A newer record replaces the older of its group, except
    // that a slew joins a waiting slew of its kind, which keeps its apply index. A loop slew that
    // is of an old generation when it arrives joins nothing and is counted at the next pass.
    function void update(update_t rec);
      slot_model s;
      bit [GROUPS-1:0] groups;
      s = slots[rec.chan - chan_of(0)];
      groups[G_FREQ] = rec.carr_freq_vld || rec.code_freq_vld;
      groups[G_CODE_SLEW] = rec.code_slew_vld;
      groups[G_CARR_SLEW] = rec.carr_slew_vld;
      groups[G_STATUS] = rec.cn0_vld || rec.lock_vld;
      groups[G_INTCTL] = rec.intctl_vld || rec.sec_vld;
      if (rec.code_slew_vld) add_slew(s, s.slews[SLEW_CODE], rec, rec.code_slew);
      if (rec.carr_slew_vld) add_slew(s, s.slews[SLEW_CARR], rec, rec.carr_slew);
      for (int g = 0; g < GROUPS; g++) begin
        if (!groups[g] || g == G_CODE_SLEW || g == G_CARR_SLEW) continue;
        s.pend[g].unseen = 1;
        s.pend[g].valid = 1;
        s.pend[g].rec = rec;
      end
    endfunction

    function void add_slew(slot_model s, ref slew_sum_t w, input update_t rec,
                           input bit [31:0] value);
      if (!rec.host && $signed(8'(rec.gen - s.reseed_gen)) < 0) begin
        s.arrived_old = 1;
        return;
      end
      w.unseen = 1;
      if (!w.valid) begin
        w.valid = 1;
        w.apply_index = rec.apply_index;
        w.host_value = 0;
        w.host_count = 0;
        w.loop_value.delete();
        w.loop_count.delete();
      end
      if (rec.host) begin
        w.host_value += value;
        w.host_count++;
      end else begin
        if (!w.loop_count.exists(rec.gen)) begin
          w.loop_value[rec.gen] = 0;
          w.loop_count[rec.gen] = 0;
        end
        w.loop_value[rec.gen] += value;
        w.loop_count[rec.gen]++;
      end
    endfunction

    function meas_entry_t snapshot(slot_model s);
      meas_entry_t e;
      e = '0;
      e.gen = s.gen;
      e.slew_count = s.slew_count;
      e.flags.late_start = s.events.late_start;
      e.flags.slew_active = s.events.slew_active;
      e.flags.band_fault = s.events.band_fault;
      e.flags.late_update = s.events.late_update;
      e.flags.discarded = s.events.discarded;
      e.lock = s.lock;
      e.state = s.state;
      e.chan = chan_of(s.slot);
      e.chip = CHIP_W'(s.chip);
      e.cn0 = s.cn0;
      e.blanked = s.blanked;
      e.carr_freq = s.carr_freq;
      e.code_freq = s.code_freq;
      e.period_count = s.period_count;
      e.chip_frac = s.frac;
      e.carr_cycles = s.carr[63:32];
      e.carr_frac = s.carr[31:0];
      return e;
    endfunction

    // tap value in {-1, 0, +1} at the slot's current code phase
    function int tap(slot_model s, int unsigned k);
      code_cfg_t c;
      int unsigned len;
      int x;
      bit value;
      bit known;
      c = s.cfg[s.bank].code;
      len = int'(c.len_m1) + 1;
      x = int'(s.frac >> 24) + tap_offset(c, k);
      known = 1;
      if (x < 0) begin
        if (s.chip > 0) begin
          value = s.seq[s.bank][s.chip-1] ^ secondary(c, s.period_j);
        end else if (s.prev_same) begin
          value = s.seq[s.bank][len-1] ^ secondary(c, s.prev_j);
        end else begin
          known = 0;
        end
      end else if (x < 256) begin
        value = s.seq[s.bank][s.chip] ^ secondary(c, s.period_j);
      end else if (s.chip + 1 < len) begin
        value = s.seq[s.bank][s.chip+1] ^ secondary(c, s.period_j);
      end else begin
        value = s.seq[s.bank][0] ^ secondary(c, s.period_j + 1);
      end
      if (!known) return 0;
      if (c.boc && ((x >> 7) & 1)) value = !value;
      return value ? -1 : 1;
    endfunction

    function void emit_dump(slot_model s, longint unsigned index, bit truncated,
                            int unsigned period_count);
      dump_t d;
      d = '0;
      d.chan = chan_of(s.slot);
      d.gen = s.gen;
      d.index = index & MASK48;
      d.samples = DUMP_LEN_W'(s.samples);
      d.flags.reseed = s.reseed;
      d.flags.slew = s.slew;
      d.flags.first = s.first;
      d.flags.invalid = s.invalid;
      d.flags.truncated = truncated;
      d.period_count = period_count;
      d.carr_freq = s.carr_freq;
      d.code_freq = s.code_freq;
      for (int k = 0; k < TAPS; k++) begin
        d.acc[k].i = s.acc_i[k];
        d.acc[k].q = s.acc_q[k];
      end
      dumps.push_back(d);
      count_dumps++;
      s.clear_integration();
      s.first = 0;
      if (!truncated) s.reseed = 0;
    endfunction

    // every applied commit moves the generation; the reseed generation follows within 64
    function void next_gen(slot_model s);
      s.gen++;
      if (8'(s.gen - s.reseed_gen) > RESEED_LAG_MAX) s.reseed_gen++;
    endfunction

    // an armed commit reaching the slot's code epoch
    function void apply_commit(slot_model s);
      chan_cfg_t n;
      s.bank = !s.bank;
      next_gen(s);
      s.arm = 0;
      n = s.cfg[s.bank];
      if (n.load_freq) begin
        s.carr_freq = n.carr_freq;
        s.code_freq = n.code_freq;
      end
      if (n.load_freq || n.loop_reset) begin
        s.reseed_gen = s.gen;
        s.reseed = 1;
      end
      if (n.disable_ch) s.state = ChIdle;
    endfunction

    // one pass of slot k in round r
    function void pass(int unsigned k, longint unsigned r, sample3_t band_samples[],
                       bit meas_latch);
      slot_model s;
      events_t   ev;
      bit        blank;
      bit        running;
      bit        apply[GROUPS];
      bit        int_ready;
      bit [31:0] slew_value[2];
      int unsigned slew_records[2];
      s = slots[k];
      s.next_index = r + 1;
      s.head_len_m1 = s.cfg[s.bank].code.len_m1;
      ev = '0;
      blank = 0;

      if (meas_latch) meas[k] = snapshot(s);

      // pending records
      running = (s.state == ChPreroll || s.state == ChTracking) && !s.dnow;
      int_ready = 0;
      for (int g = 0; g < GROUPS; g++) begin
        longint d;
        bit discard;
        apply[g] = 0;
        if (g == G_CODE_SLEW || g == G_CARR_SLEW) begin
          pass_slew(s, s.slews[g == G_CODE_SLEW ? SLEW_CODE : SLEW_CARR], r, running, ev,
                    apply[g], slew_value[g == G_CODE_SLEW ? SLEW_CODE : SLEW_CARR],
                    slew_records[g == G_CODE_SLEW ? SLEW_CODE : SLEW_CARR]);
          continue;
        end
        if (!s.pend[g].valid) continue;
        d = diff48(r, s.pend[g].rec.apply_index);
        discard = !running
            || (!s.pend[g].rec.host && $signed(8'(s.pend[g].rec.gen - s.reseed_gen)) < 0);
        if (discard) begin
          ev.discarded = 1;
          s.pend[g].valid = 0;
        end else begin
          if (g != G_INTCTL && s.pend[g].unseen && d > 0) ev.late_update = 1;
          if (g == G_INTCTL) begin
            int_ready = diff48(r + 1, s.pend[g].rec.apply_index) >= 0;
          end else if (d >= 0) begin
            apply[g] = 1;
            s.pend[g].valid = 0;
          end
        end
        s.pend[g].unseen = 0;
      end
      if (s.arrived_old) ev.discarded = 1;
      s.arrived_old = 0;

      if (s.dnow) begin
        if (s.state == ChTracking) emit_dump(s, r, 1, s.period_count);
        s.state = ChIdle;
        s.arm = 0;
        s.dnow = 0;
        finish_pass(s, ev, blank, meas_latch);
        return;
      end

      if (s.state == ChIdle || s.state == ChArmed) begin
        if (s.arm && diff48(r, s.cfg[!s.bank].start_index) >= 0) begin
          chan_cfg_t n;
          s.bank = !s.bank;
          next_gen(s);
          s.arm = 0;
          n = s.cfg[s.bank];
          ev.late_start = diff48(r, n.start_index) != 0;
          if (n.disable_ch) begin
            s.state = ChIdle;
          end else begin
            s.state = ChPreroll;
            s.chip = n.start_chip;
            s.frac = n.start_frac;
            s.carr_freq = n.carr_freq;
            s.code_freq = n.code_freq;
            s.rem = 0;
            s.int_periods = 1;
            s.reseed_gen = s.gen;
            s.reseed = 1;
          end
        end
        if (s.state != ChPreroll) begin
          finish_pass(s, ev, blank, meas_latch);
          return;
        end
      end

      run_sample(s, r, band_samples, apply, slew_value, slew_records, int_ready, ev, blank);
      finish_pass(s, ev, blank, meas_latch);
    endfunction

    // A pass of a running channel drops the loop records of a waiting slew that the reseed
    // generation has passed, and the rest still applies at the sum's index. Any other pass drops
    // the whole sum.
    function void pass_slew(slot_model s, ref slew_sum_t w, input longint unsigned r,
                            input bit running, ref events_t ev, output bit apply,
                            output bit [31:0] value, output int unsigned records);
      longint d;
      apply = 0;
      value = 0;
      records = 0;
      if (w.valid && !running) begin
        ev.discarded = 1;
        w.valid = 0;
      end
      if (w.valid) begin
        bit [7:0] old_gens[$];
        foreach (w.loop_count[g]) begin
          if ($signed(8'(g - s.reseed_gen)) < 0) old_gens.push_back(g);
        end
        foreach (old_gens[i]) begin
          ev.discarded = 1;
          w.loop_value.delete(old_gens[i]);
          w.loop_count.delete(old_gens[i]);
        end
        w.valid = w.host_count > 0 || w.loop_count.size() > 0;
      end
      if (w.valid) begin
        d = diff48(r, w.apply_index);
        if (w.unseen && d > 0) ev.late_update = 1;
        if (d >= 0) begin
          apply = 1;
          value = w.host_value;
          records = w.host_count;
          foreach (w.loop_count[g]) begin
            value += w.loop_value[g];
            records += w.loop_count[g];
          end
          w.valid = 0;
        end
      end
      w.unseen = 0;
    endfunction

    // code period below the bound at a rate in 2^-32 chip per sample
    function bit period_short(int unsigned len_m1, longint unsigned rate);
      return ((longint'(len_m1) + 1) << 32) < longint'(min_period) * rate;
    endfunction

    function void run_sample(slot_model s, longint unsigned r, sample3_t band_samples[],
                             bit apply[GROUPS], bit [31:0] slew_value[2],
                             int unsigned slew_records[2], bit int_ready, ref events_t ev,
                             ref bit blank);
      bit word_refused;
      bit slew_refused;
      chan_cfg_t   c;
      sample3_t    smp;
      bit          tracking;
      longint      carr_slew;
      longint      extra;
      longint      reduce;
      longint unsigned total;
      bit          wrap;
      c = s.cfg[s.bank];
      smp = c.band < num_bands ? band_samples[c.band] : '0;
      tracking = s.state == ChTracking;
      if (!smp.valid) ev.band_fault = 1;
      if (smp.valid && smp.blanked) blank = 1;

      // wipeoff, taps and sums
      if (tracking) begin
        int iw;
        int qw;
        int p;
        iw = 0;
        qw = 0;
        p = s.carr[31:26];
        if (smp.valid && !smp.blanked) begin
          iw = level(smp.i) * cos_table[p] + level(smp.q) * sin_table[p];
          qw = level(smp.q) * cos_table[p] - level(smp.i) * sin_table[p];
        end
        for (int k = 0; k < TAPS; k++) begin
          int t;
          t = tap(s, k);
          s.acc_i[k] += t * iw;
          s.acc_q[k] += t * qw;
        end
        s.samples++;
        if (!smp.valid) s.invalid = 1;
      end

      // updates
      carr_slew = 0;
      // a code word that makes the period short, alone or at the largest slew step while a
      // positive remainder drains or a slew sum that is not negative applies, is refused, and so
      // is such a sum when the period at the word in force plus that step is short
      word_refused = 0;
      slew_refused = 0;
      if (apply[G_FREQ] || apply[G_CODE_SLEW]) begin
        bit word_due;
        bit code_ahead;
        longint unsigned w;
        w = longint'(s.pend[G_FREQ].rec.code_freq);
        word_due = apply[G_FREQ] && s.pend[G_FREQ].rec.code_freq_vld;
        code_ahead = apply[G_CODE_SLEW] && !slew_value[SLEW_CODE][31];
        word_refused = word_due && (period_short(s.head_len_m1, w)
            || ((s.rem > 0 || code_ahead) && period_short(s.head_len_m1, w + SlewStep)));
        slew_refused = code_ahead && (word_due && !word_refused
            ? period_short(s.head_len_m1, w + SlewStep)
            : period_short(s.head_len_m1, longint'(s.code_freq) + SlewStep));
        if (word_refused || slew_refused) count_refused++;
      end
      if (apply[G_FREQ]) begin
        s.freq_applied++;
        if (s.pend[G_FREQ].rec.carr_freq_vld) s.carr_freq = s.pend[G_FREQ].rec.carr_freq;
        if (s.pend[G_FREQ].rec.code_freq_vld && !word_refused) begin
          s.code_freq = s.pend[G_FREQ].rec.code_freq;
        end
      end
      if (apply[G_CODE_SLEW] && !slew_refused) begin
        s.rem = wrap40(s.rem + longint'($signed(slew_value[SLEW_CODE])) * 256);
        s.slew_count += 8'(slew_records[SLEW_CODE]);
      end
      if (apply[G_CARR_SLEW]) begin
        carr_slew = longint'($signed(slew_value[SLEW_CARR]));
        s.slew_count += 8'(slew_records[SLEW_CARR]);
      end
      if (apply[G_STATUS]) begin
        if (s.pend[G_STATUS].rec.cn0_vld) s.cn0 = s.pend[G_STATUS].rec.cn0;
        if (s.pend[G_STATUS].rec.lock_vld) s.lock = s.pend[G_STATUS].rec.lock;
      end

      // carrier
      s.carr = s.carr + longint'($signed(s.carr_freq)) + carr_slew;

      // code, with the slew carried out through the step
      if (s.rem != 0) begin
        ev.slew_active = 1;
        if (tracking) s.slew = 1;
      end
      extra = 0;
      reduce = 0;
      if (s.rem > 0) begin
        extra = s.rem < (64'd1 << 30) ? s.rem : (64'd1 << 30);
        s.rem -= extra;
      end else if (s.rem < 0) begin
        reduce = -s.rem < longint'(s.code_freq) ? -s.rem : longint'(s.code_freq);
        s.rem += reduce;
      end
      total = longint'(s.frac) + longint'(s.code_freq) + extra - reduce;
      s.frac = total[31:0];
      wrap = 0;
      if (total[32]) begin
        if (s.chip == c.code.len_m1) begin
          s.chip = 0;
          wrap = 1;
        end else begin
          s.chip++;
        end
      end

      if (wrap) epoch(s, r + 1, int_ready);
    endfunction

    // The code epoch at sample index e, after the pass of sample e - 1. An alignment record of
    // the channel's generation gives the period starting at e its secondary index, unless a
    // commit restarts the index there. An index past the secondary code's length stands for 0.
    function void epoch(slot_model s, longint unsigned e, bit int_ready);
      update_t ic;
      bit      commit_here;
      bit      align;
      ic = s.pend[G_INTCTL].rec;
      commit_here = s.arm;
      align = int_ready && ic.sec_vld && ic.gen == s.gen;
      if (s.state == ChPreroll) begin
        s.state = ChTracking;
        s.period_count = 0;
        s.clear_integration();
        s.first = 1;
        s.period_j = 0;
        s.prev_same = 0;
        if (commit_here) apply_commit(s);
      end else begin
        bit natural;
        bit int_close;
        s.period_count++;
        s.periods++;
        natural = s.periods >= s.int_periods;
        int_close = int_ready && ic.intctl_vld;
        if (natural || commit_here || int_close) emit_dump(s, e, !natural, s.period_count);
        if (commit_here) begin
          apply_commit(s);
          s.period_j = 0;
          s.prev_same = 0;
        end else begin
          code_cfg_t c;
          c = s.cfg[s.bank].code;
          s.prev_j = s.period_j;
          if (!align) s.period_j++;
          else if (ic.sec_index > c.sec_len_m1) s.period_j = 0;
          else s.period_j = ic.sec_index;
          s.prev_same = 1;
          if (align) s.aligned++;
        end
      end
      if (int_ready) begin
        if (ic.intctl_vld) s.int_periods = ic.int_periods;
        s.pend[G_INTCTL].valid = 0;
      end
    endfunction

    function void finish_pass(slot_model s, events_t ev, bit blank, bit meas_latch);
      start_trace.push_back('{late_start: ev.late_start, slot: s.slot,
                              index: s.next_index - 1});
      if (ev.late_start) count_late_start++;
      if (ev.discarded) count_discarded++;
      if (ev.late_update) count_late_update++;
      if (meas_latch) begin
        s.events = ev;
        s.blanked = blank;
      end else begin
        s.events = s.events | ev;
        s.blanked += blank;
      end
    endfunction

    // the pass that will close the current code period, given no slew
    function bit wraps_next(int unsigned k);
      slot_model s;
      s = slots[k];
      return (s.state == ChPreroll || s.state == ChTracking) && s.rem == 0
          && s.chip == s.cfg[s.bank].code.len_m1
          && longint'(s.frac) + longint'(s.code_freq) >= (64'd1 << 32);
    endfunction
  endclass

endpackage
