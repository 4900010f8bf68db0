package csh_model_pkg;
  import csh_pkg::*;
  import csh_model_mit_pkg::*;

  localparam longint unsigned INDEX_MASK = (64'd1 << INDEX_W) - 1;
  localparam int ROUND_CYCLES = SLOTS;

  function automatic int parity25(logic [LFSR_W-1:0] value);
    return int'(^value);
  endfunction

  function automatic int msb_index(longint unsigned value);
    for (int b = 63; b >= 0; b--) begin
      if (value[b]) return b;
    end
    return -1;
  endfunction

  function automatic longint floor_div_pow2(longint value, int shift);
    return value >>> shift;
  endfunction

  // 3-bit round sample value
  function automatic int level3(logic [2:0] code);
    int magnitude;
    magnitude = 2 * int'(code[1:0]) + 1;
    return code[2] ? -magnitude : magnitude;
  endfunction

  // whole file as bytes, read in fixed chunks that every simulator can fill
  function automatic void read_bytes(string path, ref byte data[]);
    int fd;
    int size;
    int got;
    int at;
    byte chunk[4096];
    fd = $fopen(path, "rb");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    void'($fseek(fd, 0, 2));
    size = $ftell(fd);
    void'($fseek(fd, 0, 0));
    data = new[size];
    at = 0;
    while (at < size) begin
      got = $fread(chunk, fd);
      if (got <= 0) $fatal(1, "short read of %s", path);
      for (int k = 0; k < got && at < size; k++) data[at++] = chunk[k];
    end
    $fclose(fd);
  endfunction

  // round index against rounds counted since the core reset, which differ after a forward
  // preset; bands, epochs and the testbench's round grid count, channels and records index
  class csh_round_map;
    static longint from_count[$];
    static longint to_index[$];

    // the round with count `count` and every later one carry index + (count' - count)
    static function void add_preset(longint count, longint index);
      from_count.push_back(count);
      to_index.push_back(index);
    endfunction

    static function longint index_of(longint count);
      longint index;
      index = count;
      foreach (from_count[k]) if (count >= from_count[k]) index = to_index[k] + (count - from_count[k]);
      return index;
    endfunction

    // an index that a preset skipped maps to the first round after the skip
    static function longint count_of(longint index);
      longint count;
      count = index;
      foreach (from_count[k]) begin
        if (index >= to_index[k]) count = from_count[k] + (index - to_index[k]);
        else if (index_of(from_count[k] - 1) < index) count = from_count[k];
      end
      return count;
    endfunction
  endclass

  typedef struct {
    logic       valid;
    logic       blanked;
    logic [2:0] i;
    logic [2:0] q;
    bit         known;
  } round_sample_t;

  // chip sequence of one bank
  class csh_code_seq;
    int          length;
    bit          chips[];
    code_cfg_t   cfg;

    static function logic [LFSR_W-1:0] step(lfsr_cfg_t reg_cfg, logic [LFSR_W-1:0] state);
      int n;
      logic [LFSR_W-1:0] mask;
      logic [LFSR_W-1:0] next;
      n = int'(reg_cfg.len_m1) + 1;
      mask = (n >= LFSR_W) ? '1 : ((LFSR_W'(1) << n) - 1);
      state &= mask;
      if (!reg_cfg.galois) begin
        next = ((state << 1) | LFSR_W'(parity25(state & reg_cfg.taps))) & mask;
      end else begin
        next = ((state << 1) & mask) ^ (state[n-1] ? (reg_cfg.taps & mask) : '0);
      end
      return next;
    endfunction

    function new(code_cfg_t code);
      logic [LFSR_W-1:0] state[2];
      cfg = code;
      length = int'(code.len_m1) + 1;
      chips = new[length];
      for (int r = 0; r < 2; r++) state[r] = code.lfsr[r].init0;
      for (int k = 0; k < length; k++) begin
        if (code.seg_en && k == int'(code.seg_chip) && k != 0) begin
          for (int r = 0; r < 2; r++) state[r] = code.lfsr[r].init1;
        end
        chips[k] = bit'(parity25(state[0] & code.lfsr[0].out_mask)
                        ^ parity25(state[1] & code.lfsr[1].out_mask));
        for (int r = 0; r < 2; r++) state[r] = step(code.lfsr[r], state[r]);
      end
    endfunction

    // a memory code takes chip k from bit k of the channel's code RAM page, which
    // repeats for codes longer than the page
    function void load_memory(bit page[]);
      if (cfg.src != CodeMemory) return;
      for (int k = 0; k < length; k++) chips[k] = page[k % page.size()];
    endfunction

    function bit sec_bit(int period);
      int span;
      if (!cfg.sec_en) return 1'b0;
      span = int'(cfg.sec_len_m1) + 1;
      return cfg.sec_code[((period % span) + span) % span];
    endfunction
  endclass

  // lock and C/N0 arithmetic of one channel
  class csh_lock_state;
    bit     seen;
    int     n;
    longint si;
    longint sq;
    longint ns;
    longint fc;
    longint fd;
    int     sh;
    int     k;
    bit     have_prev;
    longint ip;
    longint qp;
    int     counter[3];
    bit     flag[3];
    int     cn0;

    function csh_lock_state clone();
      csh_lock_state c = new();
      c.seen = seen; c.n = n; c.si = si; c.sq = sq; c.ns = ns; c.fc = fc; c.fd = fd;
      c.sh = sh; c.k = k; c.have_prev = have_prev; c.ip = ip; c.qp = qp;
      c.counter = counter; c.flag = flag; c.cn0 = cn0;
      return c;
    endfunction
  endclass

  class csh_lock_cfg;
    int window_log2 = 5;
    int lock_count = 3;
    int cn0_thresh = 'h1C00;
    int carr_thresh = 64;
    int freq_thresh = 64;
    int table_lookup[256];

    function new();
      for (int j = 0; j < 256; j++) begin
        table_lookup[j] = int'($floor(65536.0 * $ln(1.0 + (j + 0.5) / 256.0) / $ln(2.0) + 0.5));
      end
    endfunction

    function longint log2_fixed(longint unsigned x);
      int e;
      longint unsigned j;
      e = msb_index(x);
      if (e >= 8) j = (x >> (e - 8)) - 256;
      else j = (x << (8 - e)) - 256;
      return longint'(e) * 65536 + table_lookup[j];
    endfunction
  endclass

  // synchronization settings of one channel (SYNCCFG and SECCODE)
  class csh_sync_cfg;
    int           mode;
    bit           data;
    int           confirm;
    int           len_m1;
    int           loss;
    int           bits;
    int           thresh;
    logic [127:0] code;

    function logic [31:0] word();
      return 32'(mode & 3) | (32'(data) << 2) | (32'(confirm & 15) << 4) | (32'(len_m1 & 127) << 8)
             | (32'(loss & 15) << 16) | (32'(bits & 63) << 20) | (32'(thresh & 63) << 26);
    endfunction
  endclass

  // loop engine settings of one channel, as written through its registers
  class csh_loop_cfg;
    bit          enable;
    int          carr_mode;
    bit          code_en;
    bit          costas;
    int          set;
    int          bump_count;
    bit          long_en;
    int          long_set;
    int          aid;
    logic [31:0] nom;
    int          coef_k[4][7];
    int          coef_s[4][7];

    function logic [31:0] ctrl_word();
      return {13'd0, long_en, 2'(long_set), 8'(bump_count), 1'b0, 2'(set), costas, code_en, 2'(carr_mode),
              enable};
    endfunction
  endclass

  class csh_loop_state;
    bit     seeded;
    longint acc_a;
    longint acc_f;
    longint acc_c;
    int     bump;
    bit     prev_valid;
    longint prev_i;
    longint prev_q;
    // period count of the last dump, for the choice of the coefficient set
    bit         pc_valid;
    logic [7:0] pc_last;
    // coefficient set of every processed dump, by dump index
    longint     set_index[$];
    int         set_used[$];

    function csh_loop_state clone();
      csh_loop_state c = new();
      c.seeded = seeded; c.acc_a = acc_a; c.acc_f = acc_f; c.acc_c = acc_c; c.bump = bump;
      c.prev_valid = prev_valid; c.prev_i = prev_i; c.prev_q = prev_q;
      c.pc_valid = pc_valid; c.pc_last = pc_last; c.set_index = set_index; c.set_used = set_used;
      return c;
    endfunction
  endclass

  // loop engine arithmetic, shared by every channel
  class csh_loop_math;
    static int angle_table[16] = '{131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
                                   652, 326, 163, 81, 41, 20, 10, 5};

    static function longint sat(longint x, int bits);
      longint hi;
      longint lo;
      hi = (64'sd1 <<< (bits - 1)) - 1;
      lo = -(64'sd1 <<< (bits - 1));
      if (x > hi) return hi;
      if (x < lo) return lo;
      return x;
    endfunction

    static function int bit_length(longint unsigned x);
      for (int b = 63; b >= 0; b--) if (x[b]) return b + 1;
      return 0;
    endfunction

    // shift that brings every value of width bits into 16 bits
    static function int norm_shift(longint values[], int width);
      longint unsigned mask;
      longint unsigned field;
      longint sign_fill;
      int n;
      field = (width >= 64) ? '1 : ((64'd1 << width) - 1);
      mask = 0;
      // The sign fill is shifted in a signed variable of its own. In one expression with the
      // unsigned mask the shift would be logical, which sets the top bit of a 33-bit mask for
      // every negative value.
      foreach (values[k]) begin
        sign_fill = values[k] >>> (width - 1);
        mask |= longint'(values[k] ^ sign_fill) & field;
      end
      n = bit_length(mask);
      return (n > 15) ? n - 15 : 0;
    endfunction

    static function void cordic(longint x0, longint y0, bit four_quadrant, output longint angle,
                                output longint magnitude);
      longint x;
      longint y;
      longint z;
      longint xn;
      x = x0 <<< 2;
      y = y0 <<< 2;
      z = 0;
      if (x0 < 0) begin
        x = -x;
        y = -y;
        if (four_quadrant) z = 64'sd1 <<< 19;
      end
      for (int i = 0; i < 16; i++) begin
        if (y >= 0) begin
          xn = x + (y >>> i);
          y = y - (x >>> i);
          z = z + angle_table[i];
        end else begin
          xn = x - (y >>> i);
          y = y + (x >>> i);
          z = z - angle_table[i];
        end
        x = xn;
        z = z & 64'hF_FFFF;
      end
      angle = (z >= (64'sd1 <<< 19)) ? z - (64'sd1 <<< 20) : z;
      magnitude = x;
    endfunction

    static function longint term(int k, int s, longint e);
      return (longint'(k) * e) >>> s;
    endfunction

    static function longint recip_seed(int k);
      return longint'($floor(65536.0 / (1.0 + (2.0 * k + 1.0) / 128.0) + 0.5));
    endfunction

    static function longint code_error(longint me, longint ml);
      longint s;
      longint d;
      int p;
      longint sn;
      longint dn;
      longint m;
      longint d16;
      longint y0;
      longint t;
      longint e16;
      longint y1;
      s = me + ml;
      d = me - ml;
      if (s == 0) return 0;
      p = bit_length(s) - 1;
      sn = s <<< (19 - p);
      dn = d <<< (19 - p);
      m = sn >>> 4;
      d16 = dn >>> 5;
      y0 = recip_seed(int'((m >> 9) & 63));
      t = (m * y0) & 64'hFFFF_FFFF;
      e16 = (((64'd1 << 32) - t) & 64'hFFFF_FFFF) >> 16;
      y1 = (y0 * e16) >>> 15;
      return sat((d16 * y1) >>> 15, 16);
    endfunction

    static function longint aid(longint f, int scale);
      return (f * longint'(scale)) >>> 22;
    endfunction
  endclass

  // first_pass is the round count of the first pass that the record reaches, -1 when it
  // reaches the lane well before its apply pass
  typedef struct {
    bit     valid;
    update_t upd;
    longint first_pass;
  } pending_update_t;

  localparam int LOOP_GROUPS = 8;

  // waiting slew of one kind: the first record's apply index and source, and the host and
  // loop parts of the sum, each with its own total and record count
  typedef struct {
    bit          valid;
    logic [31:0] value;
    int          records;
    index_t      apply_index;
    bit          host;
    // round count of the first pass that examines the record, -1 when it is examined from
    // its own round on
    longint      first_pass;
    logic [31:0] host_value;
    int          host_records;
    logic [31:0] loop_value;
    int          loop_records;
    // generation of the newest loop record
    logic [7:0]  gen;
    // loop part by generation, so that each loop record is judged by its own
    logic [7:0]  group_gen[LOOP_GROUPS];
    logic [31:0] group_value[LOOP_GROUPS];
    int          group_records[LOOP_GROUPS];
    int          groups;
  } slew_wait_t;

  // a host slew as its channel's pass took it, with the sum of its kind that it left waiting
  typedef struct {
    int          chan;
    bit          carrier;
    longint      grant;
    longint      pass_index;
    slew_wait_t  wait_after;
  } host_arrival_t;

  // code RAM page of a channel: 8,192 chips in 256 words, chip k in bit k mod 32 of word k / 32
  localparam int CODE_RAM_CHIPS = 8192;
  localparam int CODE_RAM_WORDS = CODE_RAM_CHIPS / 32;

  typedef struct {
    int          chan;
    int          word;
    logic [31:0] data;
    longint      round;
  } code_ram_write_t;

  // band bits of one epoch's interval, from the previous epoch round to this one, both included
  typedef struct {
    longint     index;
    logic [7:0] covered;
    logic [7:0] unknown;
  } band_fault_expect_t;

  typedef struct {
    longint      index;
    meas_entry_t entry;
    meas_entry_t alt;
    bit          has_alt;
  } meas_expect_t;

  // one channel, one hypothesis of its history
  class csh_chan_model;
    int          chan;
    int          slot;
    string       tag;

    chan_state_e state;
    logic [7:0]  gen;
    logic [7:0]  reseed_gen;
    bit          reseed_flag;
    chan_cfg_t   active;
    csh_code_seq seq;

    // pending commit
    bit          commit_valid;
    commit_cmd_e commit_cmd;
    chan_cfg_t   commit_cfg;
    longint      commit_hs;
    longint      take_round;
    // a commit that a newer one replaces, until the lane takes the newer one
    bit          prev_valid;
    commit_cmd_e prev_cmd;
    chan_cfg_t   prev_cfg;
    longint      prev_hs;
    longint      prev_take_round;

    // live state
    longint unsigned carr_phase;
    int          chip;
    logic [31:0] code_frac;
    logic [31:0] carr_freq;
    logic [31:0] code_freq;
    longint      slew_rem;
    bit          epoch_next;
    logic [31:0] period_count;
    int          sec_period;
    int          sec_prev;
    bit          pending_sec_valid;
    int          pending_sec_index;
    logic [7:0]  pending_sec_gen;
    bit          pending_int_len;
    logic [31:0] first_chip_period;
    int          int_periods;
    int          periods_in_int;
    int          pending_int_periods;
    bit          pending_int_valid;
    longint      pending_int_index;

    // integration
    int          acc_i[TAPS];
    int          acc_q[TAPS];
    int          dump_samples;
    bit          dump_invalid;
    bit          dump_first;
    bit          dump_slew;
    bit          integrating;

    // measurement
    logic [15:0] cn0;
    lock_t       lock;
    logic [7:0]  slew_count;
    longint      blanked;
    meas_flags_t flags_seen;

    pending_update_t upd_lock;
    pending_update_t upd_loop;
    pending_update_t upd_int;
    slew_wait_t      code_wait;
    slew_wait_t      carr_wait;
    int              late_passes;
    bit              dm_known;
    logic [7:0]      dm_gen;
    int              dm_len;
    int              dm_phase;
    csh_loop_state   loop_state;

    // synchronization state of the dump manager
    bit              sy_seen;
    logic [7:0]      sy_gen;
    logic [7:0]      sy_pc;
    bit              sy_written;
    bit              sy_j_known;
    int              sy_j;
    bit              sy_align_wait;
    int              sy_align_j;
    bit              sy_pos[128];
    bit              sy_neg[128];
    int              sy_confirm;
    bit              sy_synced;
    bit              sy_pol;
    int              sy_m;
    int              sy_loss;
    bit              sy_verify;
    int              sy_starts;
    bit              sy_search_new;
    int              sy_bins[20];
    int              sy_rounds;
    int              sy_p;
    bit              sy_prev_usable;
    bit              sy_prev_sign;

    // expectations
    prompt_rec_t prompt_q[$];
    dump_t       dump_q[$];
    meas_expect_t meas_q[$];
    bit          pass_is_epoch;
    // a commit with disable_ch applied at the epoch of this pass
    bit          stopped_at_epoch;
    // passes that discarded a record, as the lanes count them
    bit          pass_discard;
    int          discard_passes;
    // passes that refused a code word or a code slew sum
    bit          pass_refuse;
    int          refuse_passes;
    // a copy that works out an entry, whose dumps go nowhere
    bit          probe;

    csh_lock_state lock_state;

    function new(int c);
      chan = c;
      slot = c % SLOTS;
      tag = "";
      state = ChIdle;
      gen = '0;
      reseed_gen = '0;
      reseed_flag = 1'b0;
      active = '0;
      seq = null;
      commit_valid = 1'b0;
      prev_valid = 1'b0;
      carr_phase = 0;
      chip = 0;
      code_frac = '0;
      carr_freq = '0;
      code_freq = '0;
      slew_rem = 0;
      epoch_next = 1'b0;
      period_count = '0;
      sec_period = 0;
      sec_prev = 0;
      pending_sec_valid = 1'b0;
      pending_sec_index = 0;
      pending_sec_gen = '0;
      pending_int_len = 1'b0;
      sy_seen = 1'b0;
      sy_gen = '0;
      sy_pc = '0;
      sy_written = 1'b0;
      sy_j_known = 1'b0;
      sy_j = 0;
      sy_align_wait = 1'b0;
      sy_align_j = 0;
      sy_pos = '{default: 1'b0};
      sy_neg = '{default: 1'b0};
      sy_confirm = 0;
      sy_synced = 1'b0;
      sy_pol = 1'b0;
      sy_m = 0;
      sy_loss = 0;
      sy_verify = 1'b0;
      sy_starts = 0;
      sy_search_new = 1'b0;
      sy_bins = '{default: 0};
      sy_rounds = 0;
      sy_p = 0;
      sy_prev_usable = 1'b0;
      sy_prev_sign = 1'b0;
      int_periods = 1;
      periods_in_int = 0;
      pending_int_valid = 1'b0;
      integrating = 1'b0;
      cn0 = '0;
      lock = '0;
      slew_count = '0;
      blanked = 0;
      flags_seen = '0;
      upd_lock = '{valid: 1'b0, first_pass: -1, default: '0};
      lock_state = new();
      loop_state = new();
      upd_loop = '{valid: 1'b0, first_pass: -1, default: '0};
      upd_int = '{valid: 1'b0, first_pass: -1, default: '0};
      code_wait = '{valid: 1'b0, first_pass: -1, default: '0};
      carr_wait = '{valid: 1'b0, first_pass: -1, default: '0};
      late_passes = 0;
      pass_discard = 1'b0;
      discard_passes = 0;
      pass_refuse = 1'b0;
      refuse_passes = 0;
      probe = 1'b0;
      dm_known = 1'b0;
      dm_gen = '0;
      dm_len = 1;
      dm_phase = 0;
      clear_acc();
    endfunction

    function void clear_acc();
      for (int k = 0; k < TAPS; k++) begin
        acc_i[k] = 0;
        acc_q[k] = 0;
      end
      dump_samples = 0;
      dump_invalid = 1'b0;
      dump_first = 1'b0;
      dump_slew = 1'b0;
    endfunction

    function csh_chan_model clone(string suffix);
      csh_chan_model c = new(chan);
      c.tag = {tag, suffix};
      c.state = state; c.gen = gen; c.reseed_gen = reseed_gen; c.reseed_flag = reseed_flag;
      c.active = active; c.seq = seq;
      c.commit_valid = commit_valid; c.commit_cmd = commit_cmd; c.commit_cfg = commit_cfg;
      c.commit_hs = commit_hs; c.take_round = take_round;
      c.prev_valid = prev_valid; c.prev_cmd = prev_cmd; c.prev_cfg = prev_cfg; c.prev_hs = prev_hs;
      c.prev_take_round = prev_take_round;
      c.carr_phase = carr_phase; c.chip = chip; c.code_frac = code_frac;
      c.carr_freq = carr_freq; c.code_freq = code_freq; c.slew_rem = slew_rem;
      c.epoch_next = epoch_next; c.period_count = period_count; c.sec_period = sec_period;
      c.first_chip_period = first_chip_period;
      c.sec_prev = sec_prev; c.pending_sec_valid = pending_sec_valid;
      c.pending_sec_index = pending_sec_index; c.pending_sec_gen = pending_sec_gen;
      c.pending_int_len = pending_int_len;
      c.sy_seen = sy_seen; c.sy_gen = sy_gen; c.sy_pc = sy_pc; c.sy_written = sy_written;
      c.sy_j_known = sy_j_known; c.sy_j = sy_j; c.sy_align_wait = sy_align_wait;
      c.sy_align_j = sy_align_j; c.sy_pos = sy_pos; c.sy_neg = sy_neg; c.sy_confirm = sy_confirm;
      c.sy_synced = sy_synced; c.sy_pol = sy_pol; c.sy_m = sy_m; c.sy_loss = sy_loss;
      c.sy_verify = sy_verify; c.sy_starts = sy_starts;
      c.sy_search_new = sy_search_new; c.sy_bins = sy_bins; c.sy_rounds = sy_rounds; c.sy_p = sy_p;
      c.sy_prev_usable = sy_prev_usable; c.sy_prev_sign = sy_prev_sign;
      c.int_periods = int_periods; c.periods_in_int = periods_in_int;
      c.pending_int_periods = pending_int_periods; c.pending_int_valid = pending_int_valid;
      c.pending_int_index = pending_int_index;
      c.acc_i = acc_i; c.acc_q = acc_q; c.dump_samples = dump_samples;
      c.dump_invalid = dump_invalid; c.dump_first = dump_first; c.dump_slew = dump_slew;
      c.integrating = integrating;
      c.cn0 = cn0; c.lock = lock; c.slew_count = slew_count; c.blanked = blanked;
      c.flags_seen = flags_seen; c.upd_lock = upd_lock; c.upd_loop = upd_loop; c.upd_int = upd_int;
      c.code_wait = code_wait; c.carr_wait = carr_wait; c.late_passes = late_passes;
      c.pass_discard = pass_discard; c.discard_passes = discard_passes; c.probe = probe;
      c.pass_refuse = pass_refuse; c.refuse_passes = refuse_passes;
      c.dm_known = dm_known; c.dm_gen = dm_gen; c.dm_len = dm_len; c.dm_phase = dm_phase;
      c.loop_state = loop_state.clone();
      c.prompt_q = prompt_q; c.dump_q = dump_q; c.meas_q = meas_q;
      c.lock_state = lock_state.clone();
      return c;
    endfunction

    // tap value in {-1, 0, +1} for tap k at the current code phase
    function int tap_value(int k);
      int offset;
      int x;
      int d;
      int idx;
      int length;
      bit chip_bit;
      bit boc_neg;
      offset = int'($signed(active.code.tap_off[k]));
      if (offset > 256) offset = 256;
      if (offset < -256) offset = -256;
      x = int'(code_frac[31:24]) + offset;
      d = (x < 0) ? -1 : (x >= 256 ? 1 : 0);
      idx = chip + d;
      length = seq.length;
      if (idx < 0) begin
        // chip n-1 is unknown at a start and from the other bank after a commit
        if (period_count == first_chip_period) return 0;
        chip_bit = seq.chips[length - 1] ^ seq.sec_bit(sec_prev);
      end else if (idx >= length) begin
        chip_bit = seq.chips[0] ^ seq.sec_bit(sec_period + 1);
      end else begin
        chip_bit = seq.chips[idx] ^ seq.sec_bit(sec_period);
      end
      boc_neg = active.code.boc && x[7];
      return (chip_bit ^ boc_neg) ? -1 : 1;
    endfunction

    function meas_entry_t entry_now(longint index);
      meas_entry_t e;
      e = '0;
      e.carr_frac = carr_phase[31:0];
      e.carr_cycles = carr_phase[63:32];
      e.chip_frac = code_frac;
      e.period_count = period_count;
      e.code_freq = code_freq;
      e.carr_freq = carr_freq;
      e.blanked = blanked[31:0];
      e.cn0 = cn0;
      e.chip = CHIP_W'(chip);
      e.chan = CHAN_W'(chan);
      e.state = state;
      e.lock = lock;
      e.flags = flags_seen;
      e.flags.slew_active = flags_seen.slew_active;
      e.slew_count = slew_count;
      e.gen = gen;
      return e;
    endfunction
  endclass

  // per-band mapping from round index to the sample files
  class csh_band_map;
    int     band;
    byte    data[];
    longint seg_round[$];
    longint seg_file[$];
    longint seg_end[$];
    longint known_until;
    bit     missing[longint];
    longint invalid_from[$];
    longint invalid_to[$];
    longint fuzzy_from[$];
    longint fuzzy_to[$];

    function new(int b);
      band = b;
      known_until = -1;
    endfunction

    function void load(string path);
      read_bytes(path, data);
    endfunction

    function longint samples();
      return data.size() / 2;
    endfunction

    // samples written from file position file_pos are carried from round start_round on
    function void add_segment(longint start_round, longint file_pos);
      seg_round.push_back(start_round);
      seg_file.push_back(file_pos);
      seg_end.push_back(64'h7FFF_FFFF_FFFF_FFFF);
    endfunction

    // the last segment carries no file sample from file_pos on, because the band stopped
    // there; its later rounds get invalid samples until the next segment
    function void end_segment(longint file_pos);
      seg_end[seg_end.size() - 1] = file_pos;
    endfunction

    // a band reset whose fault the read side takes at the start of round fault_round (an
    // index): that round and the later ones get substitutes, because the FIFO is flushed
    function void reset_at(longint fault_round);
      int last;
      longint pos;
      last = seg_round.size() - 1;
      if (last < 0) return;
      pos = seg_file[last] + (fault_round + csh_model_mit_pkg::BAND_LATENCY - seg_round[last]);
      if (pos < seg_end[last]) seg_end[last] = pos;
    endfunction

    // rounds whose validity the testbench cannot predict (around a band reset)
    function void add_fuzzy(longint from_round, longint to_round);
      fuzzy_from.push_back(from_round);
      fuzzy_to.push_back(to_round);
    endfunction

    function bit is_fuzzy(longint r);
      foreach (fuzzy_from[i]) if (r >= fuzzy_from[i] && r <= fuzzy_to[i]) return 1'b1;
      return 1'b0;
    endfunction

    function void raw(longint r, output bit valid, output byte i, output byte q);
      int s;
      longint pos;
      valid = 1'b0;
      i = 0;
      q = 0;
      s = -1;
      foreach (seg_round[k]) if (r >= seg_round[k]) s = k;
      if (s < 0) return;
      // a later fuzzy region ends the segment
      foreach (fuzzy_from[f]) if (fuzzy_from[f] > seg_round[s] && r >= fuzzy_from[f]) return;
      pos = seg_file[s] + (r - seg_round[s]);
      if (pos < 0 || pos >= samples() || pos >= seg_end[s] || missing.exists(pos)) return;
      valid = 1'b1;
      i = data[2*pos];
      q = data[2*pos+1];
    endfunction
  endclass

  // requantizer of the band interface, 8-bit to the 3-bit round code
  class csh_requant;
    int threshold[3] = '{16, 32, 48};

    function logic [2:0] code(byte value);
      int v;
      int magnitude;
      int m;
      v = int'(value);
      magnitude = (v < 0) ? -v : v;
      m = 0;
      for (int t = 0; t < 3; t++) if (threshold[t] <= magnitude) m++;
      return {logic'(v < 0), 2'(m)};
    endfunction
  endclass

  // sources of the update arbiter, in its search order
  localparam int SRC_LOOP = 0;
  localparam int SRC_LOCK = 1;
  localparam int SRC_INTCTL = 2;
  localparam int SRC_HOST = 3;
  localparam int SOURCES = 4;
  localparam longint NEVER = 64'h3FFF_FFFF_FFFF_FFFF;
  // a dump is forwarded while fewer than this many forwarded dumps wait for their issue
  localparam int FORWARD_LIMIT = 96;

  typedef class csh_model;

  // an update record on its way to its lane
  class csh_dlv_record;
    int      source;
    update_t upd;
    // index of the dump that sent it, -1 for a host record
    longint  dump_index;
    // cycle of the write into a lock or integration-control queue, and of joining it
    longint  write_cycle;
    longint  join_cycle;
    longint  offer = NEVER;
    longint  grant = -1;
    // round count of the first pass that sees it
    longint  seen_count = -1;
    bit      replaced;
  endclass

  // a dump from its write into the lane's dump buffer to its issue in the loop engine
  class csh_dlv_dump;
    int            chan;
    int            lane;
    longint        index;
    bit            truncated;
    // the dump itself, its channel and the sync flag that rides with it from the take
    dump_t         dump;
    csh_chan_model source_chan;
    bit            sync_flag;
    longint        write_cycle;
    longint        take = -1;
    longint        forward = -1;
    longint        issue = -1;
    csh_dlv_record loop_rec;
    csh_dlv_record lock_rec;
    csh_dlv_record int_rec;
  endclass

  // Delivery of update records in core cycles, for all channels together (interface
  // chapter, Delivery of update records): dump buffers, collection, forward, issue, the
  // lock and integration-control queues, the host record and the arbiter.
  class csh_delivery;
    int            num_lanes;
    // the units' decisions on a dump, made at its take, forward and issue
    csh_model      units;
    // next cycle to run, counted from the first cycle after the core reset, and whether its
    // grant has been made
    longint        now;
    bit            grant_done;

    csh_dlv_dump   lane_q[][$];
    longint        lane_last_take[];
    int            pointer;

    // dump manager output register
    csh_dlv_dump   out_reg;
    longint        out_from;
    int            recent_chan[$];
    longint        recent_cycle[$];

    // loop engine: forwarded and not issued, last issue of a dump that is not truncated per
    // channel, credits, output queue
    csh_dlv_dump   in_q[$];
    longint        last_issue[int];
    longint        credit_start[$];
    csh_dlv_record credit_rec[$];
    csh_dlv_record loop_out[$];

    // lock (0) and integration-control (1) queues, their output registers and writes
    csh_dlv_record queue_q[2][$];
    csh_dlv_record queue_out[2];
    csh_dlv_record queue_writes[2][$];

    // host records in the order of their writes; the channel manager holds one at a time,
    // because the testbench's host waits for each write response
    csh_dlv_record host_q[$];
    int            last_source;

    // granted records by channel, in grant order, until their pass takes them
    csh_dlv_record arrivals[][$];
    // every granted record and every dump, for the tests' own checks
    csh_dlv_record granted[$];
    csh_dlv_dump   dumps[$];
    bit            keep_log;
    int            max_in_q;
    int            max_credits;
    // cycles in which the forward limit held a dump, issue cycles lost to the credit limit
    // alone, and records replaced in place in the lock (0) and integration-control (1) queues
    int            forward_holds;
    int            credit_holds;
    int            queue_replaced[2];

    function new(int lanes);
      num_lanes = lanes;
      arrivals = new[lanes * SLOTS];
      now = 0;
      grant_done = 1'b0;
      lane_q = new[lanes];
      lane_last_take = new[lanes];
      foreach (lane_last_take[l]) lane_last_take[l] = -NEVER;
      pointer = 0;
      out_reg = null;
      queue_out[0] = null;
      queue_out[1] = null;
      // the search starts from the loop engine after reset
      last_source = SOURCES - 1;
      keep_log = 1'b1;
      max_in_q = 0;
      max_credits = 0;
      forward_holds = 0;
      credit_holds = 0;
      queue_replaced = '{0, 0};
    endfunction

    static function longint head_cycle(int chan, longint count);
      return count * longint'(SLOTS) + longint'(chan % SLOTS);
    endfunction

    // round count of the first pass of chan whose head cycle is later than cycle
    static function longint seen_after(int chan, longint cycle);
      longint n;
      n = (cycle - longint'(chan % SLOTS)) / longint'(SLOTS);
      while (head_cycle(chan, n) <= cycle) n++;
      while (n > 0 && head_cycle(chan, n - 1) > cycle) n--;
      return n;
    endfunction

    function csh_dlv_record make_record(int source, update_t u, longint dump_index);
      csh_dlv_record r = new();
      r.source = source;
      r.upd = u;
      r.dump_index = dump_index;
      return r;
    endfunction

    // a dump written into its lane's buffer in cycle write_cycle, with the records it sends
    function csh_dlv_dump add_dump(int chan, longint index, bit truncated, longint write_cycle,
                                   csh_dlv_record loop_rec, csh_dlv_record lock_rec, csh_dlv_record int_rec);
      csh_dlv_dump d = new();
      if (write_cycle < now - 1) begin
        $error("delivery: dump of channel %0d written in cycle %0d, after the model ran to %0d",
               chan, write_cycle, now);
      end
      d.chan = chan;
      d.lane = chan / SLOTS;
      d.index = index;
      d.truncated = truncated;
      d.write_cycle = write_cycle;
      d.loop_rec = loop_rec;
      d.lock_rec = lock_rec;
      d.int_rec = int_rec;
      lane_q[chan / SLOTS].push_back(d);
      if (keep_log) dumps.push_back(d);
      return d;
    endfunction

    // a host slew write launched by the register slave in cycle launch
    function void add_host(update_t u, longint launch);
      csh_dlv_record r;
      r = make_record(SRC_HOST, u, -1);
      r.offer = launch + 3;
      if (r.offer < now) begin
        $error("delivery: host record of channel %0d offered in cycle %0d, after the model ran to %0d",
               u.chan, r.offer, now);
      end
      host_q.push_back(r);
    endfunction

    function bit idle();
      foreach (lane_q[l]) if (lane_q[l].size() > 0) return 1'b0;
      if (out_reg != null || in_q.size() > 0 || loop_out.size() > 0 || host_q.size() > 0) return 1'b0;
      for (int q = 0; q < 2; q++) begin
        if (queue_q[q].size() > 0 || queue_out[q] != null || queue_writes[q].size() > 0) return 1'b0;
      end
      return 1'b1;
    endfunction

    // runs every cycle up to and including last, then the grant of the cycle after it
    function void run_to(longint last);
      while (now <= last) begin
        if (!grant_done && idle()) begin
          now = last + 1;
          break;
        end
        if (!grant_done) grant_cycle(now);
        rest_of_cycle(now);
        grant_done = 1'b0;
        now++;
      end
      if (!grant_done) begin
        grant_cycle(now);
        grant_done = 1'b1;
      end
    endfunction

    function csh_dlv_record offered(int source, longint t);
      case (source)
        SRC_LOOP: if (loop_out.size() > 0 && loop_out[0].offer <= t) return loop_out[0];
        SRC_LOCK: if (queue_out[0] != null && queue_out[0].offer <= t) return queue_out[0];
        SRC_INTCTL: if (queue_out[1] != null && queue_out[1].offer <= t) return queue_out[1];
        default: if (host_q.size() > 0 && host_q[0].offer <= t) return host_q[0];
      endcase
      return null;
    endfunction

    function int credits(longint t);
      int held;
      held = 0;
      foreach (credit_start[k]) begin
        longint last;
        if (credit_rec[k] == null) last = credit_start[k] + 47;
        else last = (credit_rec[k].grant >= 0) ? credit_rec[k].grant : NEVER;
        if (credit_start[k] <= t && t <= last) held++;
      end
      return held;
    endfunction

    function void prune_credits(longint t);
      for (int k = credit_start.size() - 1; k >= 0; k--) begin
        longint last;
        if (credit_rec[k] == null) last = credit_start[k] + 47;
        else last = (credit_rec[k].grant >= 0) ? credit_rec[k].grant : NEVER;
        if (last < t) begin
          credit_start.delete(k);
          credit_rec.delete(k);
        end
      end
    endfunction

    function bit forwarded_recently(int chan, longint t);
      foreach (recent_chan[k]) begin
        if (recent_chan[k] == chan && recent_cycle[k] >= t - 4 && recent_cycle[k] <= t - 1) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void grant(csh_dlv_record r, int source, longint t);
      int chan;
      chan = int'(r.upd.chan);
      r.grant = t;
      r.seen_count = seen_after(int'(r.upd.chan), t + 1);
      last_source = source;
      case (source)
        SRC_LOOP: void'(loop_out.pop_front());
        SRC_LOCK: queue_out[0] = null;
        SRC_INTCTL: queue_out[1] = null;
        default: begin
          void'(host_q.pop_front());
          if (host_q.size() > 0 && host_q[0].offer <= t) begin
            $error("delivery: host record of channel %0d offered in cycle %0d, before the one ahead was granted",
                   host_q[0].upd.chan, host_q[0].offer);
          end
        end
      endcase
      arrivals[chan].push_back(r);
      if (keep_log) granted.push_back(r);
    endfunction

    // moves and writes of a lock or integration-control queue in cycle t, after the grant
    function void queue_cycle(int q, longint t);
      bit head_written;
      if (queue_q[q].size() > 0 && queue_out[q] == null && queue_q[q][0].join_cycle <= t - 3) begin
        head_written = 1'b0;
        for (int k = 0; k < queue_writes[q].size(); k++) begin
          if (queue_writes[q][k].write_cycle == t && queue_writes[q][k].upd.chan == queue_q[q][0].upd.chan) begin
            head_written = 1'b1;
          end
        end
        if (!head_written) begin
          queue_out[q] = queue_q[q].pop_front();
          queue_out[q].offer = t + 1;
        end
      end
      while (queue_writes[q].size() > 0 && queue_writes[q][0].write_cycle <= t) begin
        csh_dlv_record w;
        int at;
        w = queue_writes[q].pop_front();
        if (w.write_cycle < t) $error("delivery: queue write of cycle %0d run in cycle %0d", w.write_cycle, t);
        at = -1;
        for (int k = 0; k < queue_q[q].size(); k++) if (queue_q[q][k].upd.chan == w.upd.chan) at = k;
        if (at >= 0) begin
          // the record takes the place of the older one, which never leaves the queue
          w.join_cycle = queue_q[q][at].join_cycle;
          queue_q[q][at].replaced = 1'b1;
          queue_replaced[q]++;
          queue_q[q][at] = w;
        end else begin
          w.join_cycle = t;
          queue_q[q].push_back(w);
        end
      end
    endfunction

    // the arbiter's grant in cycle t, which depends on nothing decided in t
    function void grant_cycle(longint t);
      csh_dlv_record r;
      for (int k = 1; k <= SOURCES; k++) begin
        int s;
        s = (last_source + k) % SOURCES;
        r = offered(s, t);
        if (r != null) begin
          grant(r, s, t);
          break;
        end
      end
    endfunction

    function void rest_of_cycle(longint t);
      int unissued;
      int forwarded_chan;

      // dumps forwarded before t and not issued before t
      unissued = in_q.size();

      // lock and integration-control queues
      for (int q = 0; q < 2; q++) queue_cycle(q, t);

      // issue in the loop engine, in even round slots
      prune_credits(t);
      if (t >= 2 && ((t % SLOTS) % 2) == 0 && in_q.size() > 0) begin
        csh_dlv_dump d;
        d = in_q[0];
        if (t >= d.forward + 3 && credits(t) >= 16 &&
            (d.truncated || !(last_issue.exists(d.chan) && t - last_issue[d.chan] <= 48))) begin
          credit_holds++;
        end
        if (t >= d.forward + 3 && credits(t) < 16 &&
            (d.truncated || !(last_issue.exists(d.chan) && t - last_issue[d.chan] <= 48))) begin
          void'(in_q.pop_front());
          d.issue = t;
          if (units != null) units.dump_issued(d, t);
          if (!d.truncated) last_issue[d.chan] = t;
          credit_start.push_back(t + 1);
          credit_rec.push_back(d.loop_rec);
          if (d.loop_rec != null) begin
            d.loop_rec.offer = t + 49;
            loop_out.push_back(d.loop_rec);
          end
        end
      end
      if (credits(t) > max_credits) max_credits = credits(t);

      // forward of the output register
      forwarded_chan = -1;
      if (out_reg != null && t >= out_from && unissued >= FORWARD_LIMIT) forward_holds++;
      if (out_reg != null && t >= out_from && unissued < FORWARD_LIMIT) begin
        out_reg.forward = t;
        if (units != null) units.dump_forwarded(out_reg, t);
        in_q.push_back(out_reg);
        if (in_q.size() > max_in_q) max_in_q = in_q.size();
        recent_chan.push_back(out_reg.chan);
        recent_cycle.push_back(t);
        if (out_reg.lock_rec != null) begin
          out_reg.lock_rec.write_cycle = t + 20;
          queue_writes[0].push_back(out_reg.lock_rec);
        end
        forwarded_chan = out_reg.chan;
        out_reg = null;
      end
      while (recent_cycle.size() > 0 && recent_cycle[0] < t - 4) begin
        void'(recent_cycle.pop_front());
        void'(recent_chan.pop_front());
      end

      // collection, round robin from the pointer
      if (t >= 1 && out_reg == null) begin
        for (int k = 0; k < num_lanes; k++) begin
          int l;
          csh_dlv_dump d;
          longint offer;
          l = (pointer + k) % num_lanes;
          if (lane_q[l].size() == 0) continue;
          d = lane_q[l][0];
          offer = (d.write_cycle + 1 > lane_last_take[l] + 1) ? d.write_cycle + 1 : lane_last_take[l] + 1;
          if (offer > t || d.chan == forwarded_chan || forwarded_recently(d.chan, t)) continue;
          void'(lane_q[l].pop_front());
          d.take = t;
          lane_last_take[l] = t;
          pointer = (l + 1) % num_lanes;
          out_reg = d;
          out_from = t + 1;
          if (units != null) units.dump_taken(d, t);
          if (d.int_rec != null) begin
            d.int_rec.write_cycle = t + 6;
            queue_writes[1].push_back(d.int_rec);
          end
          break;
        end
      end
    endfunction
  endclass

  // lock settings, in the order of the read cycles below
  localparam int LOCK_WINDOW = 0;
  localparam int LOCK_COUNT = 1;
  localparam int LOCK_CN0 = 2;
  localparam int LOCK_CARR = 3;
  localparam int LOCK_FREQ = 4;
  localparam int LOCK_FIELDS = 5;

  // A register write that holds its new value in the unit from cycle acts of the delivery
  // (Register access timing). The model folds it into the settings when the unit reads the
  // register for a dump in that cycle or later.
  class csh_timed_write;
    int          chan;
    longint      acts;
    // loop engine: CTRL, AID and NOM, or one coefficient
    csh_loop_cfg loop;
    int          set;
    int          term;
    int          mantissa;
    int          shift;
    // dump manager: INTCFG, or SYNCCFG and SECCODE as they stand after the write
    bit          int_enable;
    int          int_length;
    int          int_phase;
    csh_sync_cfg sync;
    // lock unit: one setting
    int          field;
    int          value;
  endclass

  class csh_model;
    int              num_chan;
    int              num_bands;
    // round samples of one band kept for the acquisition capture, rounds keep_from to keep_to
    int              keep_band = -1;
    longint          keep_from;
    longint          keep_to;
    round_sample_t   kept[$];
    csh_band_map     bands[];
    csh_requant      requant[];
    csh_band_path    paths[];
    csh_lock_cfg     lock_cfg;
    csh_loop_cfg     loop_cfg[];
    csh_sync_cfg     sync_cfg[];
    int              sync_gained;
    int              sync_lost;
    bit              int_enable[];
    int              int_length[];
    int              int_phase[];
    csh_chan_model   cand[][$];
    int              cos_table[64];
    int              sin_table[64];
    longint          next_round;
    // rounds counted since the core reset: the next one, and the one whose passes run
    longint          next_count;
    longint          round_count;
    bit              epochs_on;
    longint          epoch_first;
    longint          epoch_period;
    int              errors;
    int              compared_prompt;
    int              compared_meas;
    int              compared_dump;
    longint          meas_epochs[$];
    bit              loop_engine_on;
    bit              verbose;
    band_fault_expect_t fault_q[$];
    logic [7:0]      fault_covered;
    logic [7:0]      fault_unknown;
    bit              code_ram[][];
    // earliest pass that a test expects the loop and lock records of a dump to reach, by
    // channel and dump index
    longint          arrival[int][longint];
    csh_delivery     delivery;
    // round index and channel of every pass that discarded a record
    longint          discard_rounds[$];
    int              discard_chans[$];
    // slews that joined a waiting sum and slews that waited alone, by the host bit
    int              slew_joined[2];
    int              slew_alone[2];
    code_ram_write_t code_ram_q[$];
    int              code_ram_writes;
    host_arrival_t   host_arrivals[$];
    // timed register writes by unit, oldest first
    csh_timed_write  loop_writes[$];
    csh_timed_write  coef_writes[$];
    csh_timed_write  dm_writes[$];
    csh_timed_write  lock_writes[LOCK_FIELDS][$];
    // cycle after a dump's forward in which the lock unit reads each setting
    int              lock_read_cycle[LOCK_FIELDS];

    function new(int channels, int band_count);
      real angle;
      num_chan = channels;
      num_bands = band_count;
      bands = new[band_count];
      requant = new[band_count];
      paths = new[band_count];
      foreach (paths[b]) paths[b] = new(b, b >= 1);
      foreach (bands[b]) begin
        bands[b] = new(b);
        requant[b] = new();
      end
      lock_cfg = new();
      loop_cfg = new[channels];
      foreach (loop_cfg[c]) loop_cfg[c] = new();
      sync_cfg = new[channels];
      foreach (sync_cfg[c]) sync_cfg[c] = new();
      sync_gained = 0;
      sync_lost = 0;
      int_enable = new[channels];
      int_length = new[channels];
      int_phase = new[channels];
      foreach (int_length[c]) int_length[c] = 1;
      cand = new[channels];
      foreach (cand[c]) begin
        csh_chan_model m = new(c);
        cand[c].push_back(m);
      end
      for (int p = 0; p < 64; p++) begin
        angle = 2.0 * 3.14159265358979323846 * (p + 0.5) / 64.0;
        cos_table[p] = round_away(15.0 * $cos(angle));
        sin_table[p] = round_away(15.0 * $sin(angle));
      end
      next_round = 0;
      next_count = 0;
      round_count = 0;
      fault_covered = '0;
      fault_unknown = '0;
      code_ram = new[channels];
      foreach (code_ram[c]) code_ram[c] = new[CODE_RAM_CHIPS];
      code_ram_writes = 0;
      epochs_on = 1'b0;
      loop_engine_on = 1'b0;
      delivery = new((channels + SLOTS - 1) / SLOTS);
      delivery.units = this;
      lock_read_cycle = '{1, 19, 19, 12, 12};
    endfunction

    // Timed register writes, acts in cycles of the delivery. Every write of one queue acts
    // no earlier than the one before it, because the host makes one access at a time.
    function void loop_write(int c, csh_loop_cfg cfg, longint acts);
      csh_timed_write w = new();
      w.chan = c;
      w.acts = acts;
      w.loop = new();
      w.loop.enable = cfg.enable;
      w.loop.carr_mode = cfg.carr_mode;
      w.loop.code_en = cfg.code_en;
      w.loop.costas = cfg.costas;
      w.loop.set = cfg.set;
      w.loop.bump_count = cfg.bump_count;
      w.loop.long_en = cfg.long_en;
      w.loop.long_set = cfg.long_set;
      w.loop.aid = cfg.aid;
      w.loop.nom = cfg.nom;
      loop_writes.push_back(w);
    endfunction

    function void coef_write(int c, int set, int term, int mantissa, int shift, longint acts);
      csh_timed_write w = new();
      w.chan = c;
      w.acts = acts;
      w.set = set;
      w.term = term;
      w.mantissa = mantissa;
      w.shift = shift;
      coef_writes.push_back(w);
    endfunction

    function void intcfg_write(int c, bit enable, int periods, int phase, longint acts);
      csh_timed_write w = new();
      w.chan = c;
      w.acts = acts;
      w.int_enable = enable;
      w.int_length = periods;
      w.int_phase = phase;
      dm_writes.push_back(w);
    endfunction

    // a SYNCCFG or SECCODE write, with the channel's settings as they stand after it
    function void sync_write(int c, csh_sync_cfg cfg, longint acts);
      csh_timed_write w = new();
      w.chan = c;
      w.acts = acts;
      w.sync = new();
      w.sync.mode = cfg.mode;
      w.sync.data = cfg.data;
      w.sync.confirm = cfg.confirm;
      w.sync.len_m1 = cfg.len_m1;
      w.sync.loss = cfg.loss;
      w.sync.bits = cfg.bits;
      w.sync.thresh = cfg.thresh;
      w.sync.code = cfg.code;
      dm_writes.push_back(w);
    endfunction

    function void lock_write(int field, int value, longint acts);
      csh_timed_write w = new();
      w.acts = acts;
      w.field = field;
      w.value = value;
      lock_writes[field].push_back(w);
    endfunction

    // CTRL, AID and NOM as a dump issued in cycle t reads them
    function void loop_reads(longint t);
      while (loop_writes.size() > 0 && loop_writes[0].acts <= t) begin
        csh_timed_write w;
        csh_loop_cfg cfg;
        w = loop_writes.pop_front();
        cfg = loop_cfg[w.chan];
        cfg.enable = w.loop.enable;
        cfg.carr_mode = w.loop.carr_mode;
        cfg.code_en = w.loop.code_en;
        cfg.costas = w.loop.costas;
        cfg.set = w.loop.set;
        cfg.bump_count = w.loop.bump_count;
        cfg.long_en = w.loop.long_en;
        cfg.long_set = w.loop.long_set;
        cfg.aid = w.loop.aid;
        cfg.nom = w.loop.nom;
      end
    endfunction

    // coefficients as the read in cycle t finds them
    function void coef_reads(longint t);
      while (coef_writes.size() > 0 && coef_writes[0].acts <= t) begin
        csh_timed_write w;
        w = coef_writes.pop_front();
        loop_cfg[w.chan].coef_k[w.set][w.term] = w.mantissa;
        loop_cfg[w.chan].coef_s[w.set][w.term] = w.shift;
      end
    endfunction

    // INTCFG, SYNCCFG and SECCODE as the first stage after a take reads them in cycle t
    function void dm_reads(longint t);
      while (dm_writes.size() > 0 && dm_writes[0].acts <= t) begin
        csh_timed_write w;
        w = dm_writes.pop_front();
        if (w.sync != null) begin
          sync_settings(w.chan, w.sync);
        end else begin
          int_enable[w.chan] = w.int_enable;
          int_length[w.chan] = w.int_length;
          int_phase[w.chan] = w.int_phase;
        end
      end
    endfunction

    function void lock_reads(int field, longint t);
      while (lock_writes[field].size() > 0 && lock_writes[field][0].acts <= t) begin
        csh_timed_write w;
        w = lock_writes[field].pop_front();
        case (field)
          LOCK_WINDOW: lock_cfg.window_log2 = w.value;
          LOCK_COUNT: lock_cfg.lock_count = w.value;
          LOCK_CN0: lock_cfg.cn0_thresh = w.value;
          LOCK_CARR: lock_cfg.carr_thresh = w.value;
          default: lock_cfg.freq_thresh = w.value;
        endcase
      end
    endfunction

    // The dump manager takes a dump in cycle t and reads INTCFG, SYNCCFG and SECCODE in
    // t + 1, so a write whose value acts from t + 1 reaches it (interface chapter, Register
    // access timing). The sync flag that it forwards is the state after the channel's dump
    // before.
    function void dump_taken(csh_dlv_dump x, longint t);
      update_t u;
      if (x.source_chan == null) return;
      dm_reads(t + 1);
      x.sync_flag = x.source_chan.sy_synced;
      if (dump_mgr_dump(x.source_chan, x.dump, u)) x.int_rec = delivery.make_record(SRC_INTCTL, u, x.index);
    endfunction

    // The lock unit sees the dump in its forward, cycle 0 of its pipeline.
    function void dump_forwarded(csh_dlv_dump x, longint t);
      update_t u;
      if (x.source_chan == null) return;
      for (int field = 0; field < LOCK_FIELDS; field++) lock_reads(field, t + lock_read_cycle[field]);
      if (lock_dump(x.source_chan, x.dump, x.sync_flag, u)) x.lock_rec = delivery.make_record(SRC_LOCK, u, x.index);
    endfunction

    // The loop engine reads CTRL, AID and NOM at the issue and the coefficients 31 cycles
    // later.
    function void dump_issued(csh_dlv_dump x, longint t);
      update_t u;
      if (x.source_chan == null) return;
      loop_reads(t);
      coef_reads(t + 31);
      if (loop_dump(x.source_chan, x.dump, u)) x.loop_rec = delivery.make_record(SRC_LOOP, u, x.index);
    endfunction

    static function int round_away(real x);
      return (x >= 0.0) ? int'($floor(x + 0.5)) : -int'($floor(-x + 0.5));
    endfunction

    function void set_epochs(bit on, longint first, longint period);
      epochs_on = on;
      epoch_first = first;
      epoch_period = period;
    endfunction

    // the time base counts epochs in rounds, so a preset does not move them
    function bit epoch_at_count(longint count);
      if (!epochs_on || count < epoch_first || epoch_period <= 0) return 1'b0;
      return ((count - epoch_first) % epoch_period) == 0;
    endfunction

    function bit is_meas_epoch(longint r);
      longint count;
      count = csh_round_map::count_of(r);
      if (csh_round_map::index_of(count) != r) return 1'b0;
      return epoch_at_count(count);
    endfunction

    // First pass of channel c that sees a commit whose COMMIT write handshake was in core
    // cycle hs (counted from slot 0 of round 0), by the rule of the interface chapter. The
    // testbench's host has one access at a time, so the register slave is idle and launches
    // the write in the next cycle.
    static function longint take_round_of(int c, longint hs);
      longint launch;
      longint t;
      int slot;
      slot = c % SLOTS;
      launch = hs + 1;
      t = launch + 4;
      while (!(((t % SLOTS) - slot + 2 * SLOTS) % SLOTS inside {SLOTS - 2, SLOTS - 1})) t++;
      // the next head cycle of the channel after the take
      return (t - slot) / SLOTS + 1;
    endfunction

    // a SYNCCFG or SECCODE write restarts the channel's synchronization at its next dump
    function void sync_settings(int c, csh_sync_cfg cfg);
      sync_cfg[c] = cfg;
      for (int h = 0; h < cand[c].size(); h++) cand[c][h].sy_written = 1'b1;
    endfunction

    // host commit, with the cycle of its write handshake
    function void commit(int c, commit_cmd_e cmd, chan_cfg_t cfg, longint hs_cycle);
      for (int h = 0; h < cand[c].size(); h++) begin
        csh_chan_model m = cand[c][h];
        m.prev_valid = m.commit_valid;
        m.prev_cmd = m.commit_cmd;
        m.prev_cfg = m.commit_cfg;
        m.prev_hs = m.commit_hs;
        m.prev_take_round = m.take_round;
        m.commit_valid = 1'b1;
        m.commit_cmd = cmd;
        m.commit_cfg = cfg;
        m.commit_hs = hs_cycle;
        m.take_round = take_round_of(c, hs_cycle);
      end
    endfunction

    // a test that expects the loop and lock records of channel c's dump at index to reach the
    // lane no earlier than the pass of round index pass_index; the delivery rule places them,
    // and a record placed earlier fails the run
    function void late_arrival(int c, longint index, longint pass_index);
      arrival[c][index] = pass_index;
    endfunction

    function longint arrival_of(int c, longint index);
      if (arrival.exists(c) && arrival[c].exists(index)) return arrival[c][index];
      return -1;
    endfunction

    // host slew write whose AW and W handshakes ended in core cycle hs (counted from the
    // first cycle after the core reset); the register slave is idle, so it launches the
    // write in the next cycle, and the record goes through the update arbiter
    function void host_slew_write(int c, update_t u, longint hs);
      delivery.add_host(u, hs + 1);
    endfunction

    // host slew record placed at the lane directly, for tests that give its first pass
    // themselves: first_pass is the index of the channel's first pass that can see the
    // record, or -1 when it sees it from the round of the request on
    function void host_update(int c, update_t u, longint first_pass = -1);
      if (first_pass >= 0) first_pass = csh_round_map::count_of(first_pass);
      for (int h = 0; h < cand[c].size(); h++) begin
        csh_chan_model m = cand[c][h];
        if (u.code_slew_vld) wait_slew(m, m.code_wait, u, u.code_slew, first_pass);
        if (u.carr_slew_vld) wait_slew(m, m.carr_wait, u, u.carr_slew, first_pass);
      end
    endfunction

    // passes of all channels that discarded a record, as the DISCARDED register counts them
    function int discard_events();
      int total;
      total = 0;
      for (int c = 0; c < num_chan; c++) if (cand[c].size() > 0) total += cand[c][0].discard_passes;
      return total;
    endfunction

    // passes of all channels that refused a code word or sum, as the REFUSED register counts them
    function int refuse_events();
      int total;
      total = 0;
      for (int c = 0; c < num_chan; c++) if (cand[c].size() > 0) total += cand[c][0].refuse_passes;
      return total;
    endfunction

    // len * 2^32 < MIN_CODE_PERIOD * x, a code period below the bound
    static function bit short_period(longint len, longint x);
      return (len <<< 32) < longint'(csh_corr_lane_pkg::MIN_CODE_PERIOD) * x;
    endfunction

    // COMMIT rows answered with SLVERR and never sent to the lane
    static function bit commit_refused(chan_cfg_t row);
      longint len;
      len = longint'(row.code.len_m1) + 1;
      if (row.start_chip > row.code.len_m1 || row.code_freq[31]) return 1'b1;
      if (short_period(len, longint'(row.code_freq))) return 1'b1;
      // The lane keeps its running word, which can be any value below 2^32. Such a word
      // moves less than a chip a sample, so only a code of MIN_CODE_PERIOD chips or more
      // is sure of a long enough period.
      return !row.load_freq && len < longint'(csh_corr_lane_pkg::MIN_CODE_PERIOD);
    endfunction

    function void note_discard(csh_chan_model m);
      m.flags_seen.discarded = 1'b1;
      m.pass_discard = 1'b1;
    endfunction

    // records granted to channel m and seen by its pass of this round, in grant order, before
    // the pass's own epoch, commit and updates
    function void take_arrivals(csh_chan_model m, longint r);
      int chan;
      chan = m.chan;
      while (delivery.arrivals[chan].size() > 0 && delivery.arrivals[chan][0].seen_count <= round_count) begin
        csh_dlv_record rec;
        rec = delivery.arrivals[chan].pop_front();
        if (rec.seen_count != round_count) begin
          $error("model: channel %0d takes a record granted in cycle %0d at round count %0d, not %0d",
                 m.chan, rec.grant, round_count, rec.seen_count);
        end
        arrive(m, rec, r);
      end
    endfunction

    function void arrive(csh_chan_model m, csh_dlv_record rec, longint r);
      update_t u;
      u = rec.upd;
      if (rec.source != SRC_HOST && rec.source != SRC_INTCTL) begin
        longint hint;
        hint = arrival_of(m.chan, rec.dump_index);
        if (hint >= 0 && r < hint) begin
          $error("model: channel %0d sees the record of its dump %0d at index %0d, before %0d",
                 m.chan, rec.dump_index, r, hint);
        end
      end
      if (verbose) $display("model: channel %0d takes a %0d record of dump %0d, granted in cycle %0d, at %0d",
                            m.chan, rec.source, rec.dump_index, rec.grant, r);
      case (rec.source)
        SRC_LOOP: begin
          if (u.code_slew_vld) wait_slew(m, m.code_wait, u, u.code_slew, round_count);
          if (u.carr_freq_vld || u.code_freq_vld) begin
            m.upd_loop.valid = 1'b1;
            m.upd_loop.upd = u;
            m.upd_loop.first_pass = round_count;
          end
        end
        SRC_LOCK: begin
          m.upd_lock.valid = 1'b1;
          m.upd_lock.upd = u;
          m.upd_lock.first_pass = round_count;
        end
        SRC_INTCTL: begin
          m.upd_int.valid = 1'b1;
          m.upd_int.upd = u;
          m.upd_int.first_pass = round_count;
        end
        default: begin
          host_arrival_t a;
          if (u.code_slew_vld) wait_slew(m, m.code_wait, u, u.code_slew, round_count);
          if (u.carr_slew_vld) wait_slew(m, m.carr_wait, u, u.carr_slew, round_count);
          if (m == cand[m.chan][0]) begin
            a.chan = m.chan;
            a.carrier = u.carr_slew_vld;
            a.grant = rec.grant;
            a.pass_index = r;
            a.wait_after = u.carr_slew_vld ? m.carr_wait : m.code_wait;
            host_arrivals.push_back(a);
          end
        end
      endcase
    endfunction

    // A slew that finds one of its kind waiting joins its sum and keeps its apply pass. A
    // loop record of an old generation is dropped on arrival and joins nothing.
    function void wait_slew(csh_chan_model m, ref slew_wait_t w, input update_t u,
                            input logic [31:0] value, input longint first_pass);
      if (!u.host && byte'(u.gen - m.reseed_gen) < 0) begin
        note_discard(m);
        if (verbose) $display("model: channel %0d discards an arriving slew of generation %0d (reseed %0d)",
                              m.chan, u.gen, m.reseed_gen);
        return;
      end
      if (w.valid) slew_joined[u.host]++;
      else slew_alone[u.host]++;
      if (!w.valid) begin
        w.valid = 1'b1;
        w.apply_index = u.apply_index;
        w.host = u.host;
        w.first_pass = first_pass;
        w.host_value = '0;
        w.host_records = 0;
        w.loop_value = '0;
        w.loop_records = 0;
        w.gen = u.gen;
        w.groups = 0;
      end
      if (u.host) begin
        w.host_value = w.host_value + value;
        w.host_records++;
      end else begin
        int g;
        w.loop_value = w.loop_value + value;
        w.loop_records++;
        w.gen = u.gen;
        g = 0;
        while (g < w.groups && w.group_gen[g] != u.gen) g++;
        if (g == LOOP_GROUPS) begin
          $fatal(1, "model: channel %0d has loop slews of more than %0d generations waiting", m.chan, LOOP_GROUPS);
        end
        if (g == w.groups) begin
          w.groups++;
          w.group_gen[g] = u.gen;
          w.group_value[g] = '0;
          w.group_records[g] = 0;
        end
        w.group_value[g] = w.group_value[g] + value;
        w.group_records[g]++;
      end
      w.value = w.host_value + w.loop_value;
      w.records = w.host_records + w.loop_records;
    endfunction

    // drops each loop record of a waiting sum that the reseed generation has passed,
    // whatever the order of arrival; the rest still applies at the sum's pass
    function bit drop_stale_loop(csh_chan_model m, ref slew_wait_t w);
      int kept;
      bit dropped;
      if (!w.valid || w.loop_records == 0) return 1'b0;
      kept = 0;
      dropped = 1'b0;
      w.loop_value = '0;
      w.loop_records = 0;
      for (int g = 0; g < w.groups; g++) begin
        if (byte'(w.group_gen[g] - m.reseed_gen) < 0) begin
          dropped = 1'b1;
          continue;
        end
        w.group_gen[kept] = w.group_gen[g];
        w.group_value[kept] = w.group_value[g];
        w.group_records[kept] = w.group_records[g];
        w.loop_value = w.loop_value + w.group_value[g];
        w.loop_records += w.group_records[g];
        kept++;
      end
      w.groups = kept;
      if (kept > 0) w.gen = w.group_gen[kept - 1];
      w.value = w.host_value + w.loop_value;
      w.records = w.host_records + w.loop_records;
      w.valid = (w.records > 0);
      return dropped;
    endfunction

    // the pending commit has been seen by the pass of round count n; counts, because a
    // backward preset repeats indices
    function bit taken(csh_chan_model m, longint n);
      return n >= m.take_round;
    endfunction

    function bit band_known(longint r);
      for (int b = 0; b < num_bands; b++) begin
        if (bands[b].known_until < r) return 1'b0;
      end
      return 1'b1;
    endfunction

    // sample presented in round r: band A's requantized pop, or the output of
    // mitigation on bands B and C, each BAND_LATENCY rounds after its pop
    function void sample_of(int b, longint r, output round_sample_t s);
      band_out_t o;
      s.known = !bands[b].is_fuzzy(r);
      if (!paths[b].own_threshold) paths[b].threshold = requant[b].threshold;
      while (paths[b].next_round <= r - 1) begin
        raw_sample_t popped;
        bit   valid;
        byte  i;
        byte  q;
        bands[b].raw(paths[b].next_round + BAND_LATENCY, valid, i, q);
        popped.valid = valid;
        popped.i = valid ? i : 8'sd0;
        popped.q = valid ? q : 8'sd0;
        paths[b].step(popped);
      end
      o = paths[b].take(r);
      s.valid = o.valid;
      s.blanked = o.blanked;
      s.i = o.i;
      s.q = o.q;
    endfunction

    // an accepted code RAM write, effective from the passes of round r on
    function void code_ram_write(int c, int word, logic [31:0] data, longint r);
      code_ram_write_t w;
      w.chan = c;
      w.word = word;
      w.data = data;
      w.round = r;
      code_ram_q.push_back(w);
    endfunction

    function void code_ram_due(longint r);
      while (code_ram_q.size() > 0 && code_ram_q[0].round <= r) begin
        code_ram_write_t w;
        w = code_ram_q.pop_front();
        for (int b = 0; b < 32; b++) code_ram[w.chan][32 * w.word + b] = w.data[b];
        code_ram_writes++;
      end
    endfunction

    // runs every round up to and including index last
    function void run_until(longint last);
      while (next_round <= last) if (!step_round()) break;
    endfunction

    // runs every round up to and including count last, which a backward preset needs
    // because it gives two rounds one index
    function void run_to_count(longint last);
      while (next_count <= last) if (!step_round()) break;
    endfunction

    // one round, once the bands are known there; the bands, the epochs and the code RAM
    // writes are kept by round count, which a preset does not move
    function bit step_round();
      round_sample_t samples[MAX_BANDS];
      if (!band_known(next_count)) return 1'b0;
      round_count = next_count;
      code_ram_due(round_count);
      for (int b = 0; b < num_bands; b++) sample_of(b, round_count, samples[b]);
      if (keep_band >= 0 && next_round >= keep_from && next_round <= keep_to) begin
        kept.push_back(samples[keep_band]);
      end
      band_faults(next_round, samples);
      // Passes run slot by slot. The pass in slot s sees the records granted up to two cycles
      // before its head, and the dumps of the passes that ended a code period in slot s of the
      // round before are offered from that cycle on, so the delivery has run every cycle
      // before it and the grant of that cycle.
      for (int slot = 0; slot < SLOTS; slot++) begin
        delivery.run_to(csh_delivery::head_cycle(slot, round_count) - 3);
        for (int c = slot; c < num_chan; c += SLOTS) begin
          csh_chan_model next_set[$];
          if (cand[c].size() > 1) $fatal(1, "model: channel %0d has %0d histories, and delivery follows one",
                                         c, cand[c].size());
          for (int h = 0; h < cand[c].size(); h++) pass(cand[c][h], next_round, samples, next_set);
          cand[c] = next_set;
        end
      end
      next_count++;
      next_round = csh_round_map::index_of(next_count);
      return 1'b1;
    endfunction

    // passes of all channels that saw a late record, as the lanes count them
    function int late_passes();
      int total;
      total = 0;
      for (int c = 0; c < num_chan; c++) if (cand[c].size() > 0) total += cand[c][0].late_passes;
      return total;
    endfunction

    // invalid samples per band between measurement epochs, for the header's band_fault
    function void band_faults(longint r, round_sample_t samples[MAX_BANDS]);
      for (int b = 0; b < num_bands; b++) begin
        if (!samples[b].valid) fault_covered[b] = 1'b1;
        if (!samples[b].known) fault_unknown[b] = 1'b1;
      end
      if (epoch_at_count(round_count)) begin
        band_fault_expect_t x;
        x.index = r;
        x.covered = fault_covered;
        x.unknown = fault_unknown;
        fault_q.push_back(x);

        // the epoch's own sample is reported again with the next epoch
        fault_covered = '0;
        fault_unknown = '0;
        for (int b = 0; b < num_bands; b++) begin
          if (!samples[b].valid) fault_covered[b] = 1'b1;
          if (!samples[b].known) fault_unknown[b] = 1'b1;
        end
      end
    endfunction

    function void start_channel(csh_chan_model m, longint r);
      m.state = ChPreroll;
      m.active = m.commit_cfg;
      m.seq = new(m.active.code);
      m.seq.load_memory(code_ram[m.chan]);
      m.gen = m.gen + 8'd1;
      m.chip = int'(m.active.start_chip);
      m.code_frac = m.active.start_frac;
      m.carr_freq = m.active.carr_freq;
      m.code_freq = m.active.code_freq;
      m.reseed_gen = m.gen;
      m.reseed_flag = 1'b1;
      m.slew_rem = 0;
      if (INDEX_W'(r) != m.active.start_index) m.flags_seen.late_start = 1'b1;
      discard_waiting(m);
      m.commit_valid = 1'b0;
      m.integrating = 1'b0;
      m.clear_acc();
    endfunction

    // A dump closed at a code epoch belongs to the pass that ends the code period, the pass of
    // the round before the epoch, and a disable now's dump to the pass that disables the channel
    // (interface chapter, Integration-control delay and Delivery of update records).
    function void close_dump(csh_chan_model m, longint index, bit truncated, longint closing_count);
      dump_t d;
      prompt_rec_t p;
      d = '0;
      d.chan = CHAN_W'(m.chan);
      d.gen = m.gen;
      d.index = INDEX_W'(index);
      d.samples = DUMP_LEN_W'(m.dump_samples);
      d.flags.truncated = truncated;
      d.flags.invalid = m.dump_invalid;
      d.flags.first = m.dump_first;
      d.flags.slew = m.dump_slew;
      d.flags.reseed = m.reseed_flag;
      d.carr_freq = m.carr_freq;
      d.code_freq = m.code_freq;
      for (int k = 0; k < TAPS; k++) begin
        d.acc[k].i = m.acc_i[k];
        d.acc[k].q = m.acc_q[k];
      end
      if (!truncated) m.reseed_flag = 1'b0;
      d.period_count = m.period_count;
      p = '0;
      p.index = d.index;
      p.gen = d.gen;
      p.rtype = RecPrompt;
      p.samples = d.samples;
      p.flags = d.flags;
      p.chan = d.chan;
      p.p_i = d.acc[TapP].i;
      p.p_q = d.acc[TapP].q;
      p.period_count = d.period_count;
      m.prompt_q.push_back(p);
      m.dump_q.push_back(d);
      // The units decide on the dump when the delivery reaches its take, forward and issue.
      // The dump is written into the lane's buffer 11 cycles after the head of its pass.
      if (!m.probe) begin
        csh_dlv_dump x;
        x = delivery.add_dump(m.chan, index, truncated, csh_delivery::head_cycle(m.chan, closing_count) + 11,
                              null, null, null);
        x.dump = d;
        x.source_chan = m;
      end
      m.clear_acc();
      m.periods_in_int = 0;
    endfunction

    // lock and C/N0 unit on one dump; its record, when it sends one, applies T_APPLY rounds later
    function bit lock_dump(csh_chan_model m, dump_t d, bit sync_flag, output update_t u);
      csh_lock_state s;
      bit restart;
      bit skipped;
      bit send;
      bit window_end;
      longint i;
      longint q;
      u = '0;
      s = m.lock_state;
      window_end = 1'b0;
      restart = d.flags.first || d.flags.reseed || !s.seen;
      skipped = d.flags.truncated || d.flags.invalid;
      s.seen = 1'b1;
      send = 1'b0;
      if (restart) begin
        s.n = 0; s.si = 0; s.sq = 0; s.ns = 0; s.fc = 0; s.fd = 0;
        s.have_prev = 1'b0;
        foreach (s.counter[j]) begin
          s.counter[j] = 0;
          s.flag[j] = 1'b0;
        end
        s.cn0 = 0;
        send = 1'b1;
      end
      if (skipped) begin
        s.have_prev = 1'b0;
      end else begin
        longint dot;
        longint crossp;
        if (s.n == 0) begin
          s.sh = msb_index(longint'(d.samples)) / 2;
          s.k = lock_cfg.window_log2;
        end
        i = longint'(d.acc[TapP].i) >>> s.sh;
        q = longint'(d.acc[TapP].q) >>> s.sh;
        if (i > 32767) i = 32767;
        if (i < -32767) i = -32767;
        if (q > 32767) q = 32767;
        if (q < -32767) q = -32767;
        s.n++;
        s.si += i * i;
        s.sq += q * q;
        s.ns += longint'(d.samples);
        if (s.have_prev) begin
          dot = longint'(int'(s.ip * i + s.qp * q));
          crossp = longint'(int'(s.ip * q - s.qp * i));
          s.fc += (dot >= 0) ? crossp : -crossp;
          s.fd += (dot >= 0) ? dot : -dot;
        end
        s.ip = i;
        s.qp = q;
        s.have_prev = 1'b1;
        if (s.n == (1 << s.k)) begin
          window_done(s);
          send = 1'b1;
          window_end = 1'b1;
          s.n = 0; s.si = 0; s.sq = 0; s.ns = 0; s.fc = 0; s.fd = 0;
        end
      end
      if (send) begin
        u = '0;
        u.chan = d.chan;
        u.gen = d.gen;
        u.apply_index = INDEX_W'(longint'(d.index) + T_APPLY);
        u.cn0_vld = 1'b1;
        u.lock_vld = 1'b1;
        u.cn0 = CN0_W'(s.cn0);
        u.lock.carr_lock = s.flag[0];
        u.lock.freq_lock = s.flag[1];
        u.lock.code_lock = s.flag[2];
        // the dump manager's sync flag rides with the dump that completes a window
        u.lock.sync = window_end && sync_flag;
      end
      return send;
    endfunction

    function void window_done(csh_lock_state s);
      longint ss;
      longint dval;
      longint prod;
      longint fc_abs;
      bit pass_code;
      bit pass_carr;
      bit pass_freq;
      bit pass[3];
      int n_lock;
      ss = s.si - s.sq;
      if (s.si <= s.sq) begin
        s.cn0 = 0;
      end else if (s.sq == 0) begin
        s.cn0 = 65535;
      end else begin
        dval = lock_cfg.log2_fixed(ss) - lock_cfg.log2_fixed(s.sq) - lock_cfg.log2_fixed(s.ns)
             + longint'(s.k - 1) * 65536 + 1657163;
        prod = dval * 12330 + (64'sd1 << 19);
        prod = prod >>> 20;
        if (prod < 0) prod = 0;
        if (prod > 65535) prod = 65535;
        s.cn0 = int'(prod);
      end
      pass_code = s.cn0 >= lock_cfg.cn0_thresh;
      pass_carr = (256 * (s.si - s.sq) >= longint'(lock_cfg.carr_thresh) * (s.si + s.sq))
                  && pass_code;
      fc_abs = (s.fc < 0) ? -s.fc : s.fc;
      pass_freq = (s.fd > 0) && (256 * fc_abs <= longint'(lock_cfg.freq_thresh) * s.fd)
                  && pass_code;
      pass[0] = pass_carr;
      pass[1] = pass_freq;
      pass[2] = pass_code;
      n_lock = lock_cfg.lock_count;
      for (int j = 0; j < 3; j++) begin
        int c0;
        c0 = (s.counter[j] < n_lock) ? s.counter[j] : n_lock;
        s.counter[j] = pass[j] ? ((c0 + 1 < n_lock) ? c0 + 1 : n_lock) : ((c0 > 0) ? c0 - 1 : 0);
        if (s.counter[j] == n_lock) s.flag[j] = 1'b1;
        else if (s.counter[j] == 0) s.flag[j] = 1'b0;
      end
    endfunction

    // records waiting for a stopped, starting or stopping channel are dropped and counted
    function void discard_waiting(csh_chan_model m);
      if (m.upd_lock.valid || m.upd_loop.valid || m.upd_int.valid || m.code_wait.valid ||
          m.carr_wait.valid || m.pending_int_valid) begin
        note_discard(m);
        if (verbose) $display("model: channel %0d drops waiting records (%b%b%b%b%b)", m.chan,
                              m.upd_lock.valid, m.upd_loop.valid, m.upd_int.valid, m.code_wait.valid,
                              m.carr_wait.valid);
      end
      m.upd_lock.valid = 1'b0;
      m.upd_loop.valid = 1'b0;
      m.upd_int.valid = 1'b0;
      m.code_wait.valid = 1'b0;
      m.carr_wait.valid = 1'b0;
      m.pending_int_valid = 1'b0;
    endfunction

    // a record of a generation older than the reseed generation is dropped at any running pass
    function void discard_stale(csh_chan_model m);
      bit stale;
      stale = 1'b0;
      if (m.upd_lock.valid && !m.upd_lock.upd.host && byte'(m.upd_lock.upd.gen - m.reseed_gen) < 0) begin
        m.upd_lock.valid = 1'b0;
        stale = 1'b1;
      end
      if (m.upd_loop.valid && !m.upd_loop.upd.host && byte'(m.upd_loop.upd.gen - m.reseed_gen) < 0) begin
        m.upd_loop.valid = 1'b0;
        stale = 1'b1;
      end
      if (m.upd_int.valid && !m.upd_int.upd.host && byte'(m.upd_int.upd.gen - m.reseed_gen) < 0) begin
        m.upd_int.valid = 1'b0;
        stale = 1'b1;
      end
      if (drop_stale_loop(m, m.code_wait)) stale = 1'b1;
      if (drop_stale_loop(m, m.carr_wait)) stale = 1'b1;
      if (stale) note_discard(m);
    endfunction

    // update records at the pass of their apply index (step 4)
    function void intctl_due(csh_chan_model m, longint r);
      byte age;
      if (!m.upd_int.valid || !index_reached(r, m.upd_int.upd.apply_index)) return;
      age = byte'(m.upd_int.upd.gen - m.reseed_gen);
      m.upd_int.valid = 1'b0;
      if (age < 0) begin
        note_discard(m);
        if (verbose) $display("model: channel %0d discards integration control of generation %0d at %0d",
                              m.chan, m.upd_int.upd.gen, r);
      end else begin
        m.pending_int_valid = 1'b1;
        m.pending_int_len = m.upd_int.upd.intctl_vld;
        m.pending_int_periods = int'(m.upd_int.upd.int_periods);
        m.pending_sec_valid = m.upd_int.upd.sec_vld;
        m.pending_sec_index = int'(m.upd_int.upd.sec_index);
        m.pending_sec_gen = m.upd_int.upd.gen;
      end
    endfunction

    // r - apply_index >= 0 in 48-bit two's complement
    static function bit index_reached(longint r, index_t apply_index);
      index_t diff;
      diff = INDEX_W'(r) - apply_index;
      return !diff[INDEX_W-1];
    endfunction

    // a record whose apply index a preset skipped applies at the first pass after the skip,
    // and it is late only when the first pass that sees it is already past that index;
    // host records carry that pass, and loop and lock records only where a test sets it
    function void apply_updates(csh_chan_model m, longint r);
      int late_before;
      bit rising_sum;
      late_before = m.late_passes;
      discard_stale(m);
      intctl_due(m, r);
      // a code slew sum that is not negative and applies here bounds the code word too
      rising_sum = slew_due(m, r, m.code_wait) && !m.code_wait.value[31];
      apply_one(m, r, m.upd_lock, rising_sum);
      apply_one(m, r, m.upd_loop, rising_sum);
      apply_slew(m, r, m.code_wait, 1'b0);
      apply_slew(m, r, m.carr_wait, 1'b1);
      // the lane counts a pass once, however many of its records are late
      if (m.late_passes > late_before + 1) m.late_passes = late_before + 1;
    endfunction

    // the sum is taken at this pass, applied or refused
    function bit slew_due(csh_chan_model m, longint r, slew_wait_t w);
      return w.valid && !(w.first_pass >= 0 && r < w.first_pass) && index_reached(r, w.apply_index) &&
             m.state != ChIdle && m.state != ChArmed;
    endfunction

    function longint code_len(csh_chan_model m);
      return longint'(m.active.code.len_m1) + 1;
    endfunction

    // a sum of slews applies at the pass of the record that started it, and every record
    // left in the sum counts once
    function void apply_slew(csh_chan_model m, longint r, ref slew_wait_t w, input bit carrier);
      if (!w.valid || (w.first_pass >= 0 && round_count < w.first_pass) || !index_reached(r, w.apply_index)) return;
      if (m.state == ChIdle || m.state == ChArmed) begin
        w.valid = 1'b0;
        note_discard(m);
        if (verbose) $display("model: channel %0d discards a %s slew at %0d", m.chan,
                              carrier ? "carrier" : "code", r);
        return;
      end
      if (drop_stale_loop(m, w)) begin
        note_discard(m);
        if (verbose) $display("model: channel %0d discards the loop part of a %s slew at %0d (reseed %0d)",
                              m.chan, carrier ? "carrier" : "code", r, m.reseed_gen);
        if (!w.valid) return;
      end
      w.valid = 1'b0;
      if (w.first_pass >= 0 && round_count == w.first_pass && INDEX_W'(r) != w.apply_index) begin
        m.flags_seen.late_update = 1'b1;
        m.late_passes++;
        if (verbose) $display("model: channel %0d applies a late host slew at %0d (apply index %0d)",
                              m.chan, r, w.apply_index);
      end
      // a code slew sum that is not negative and would shorten a period below the bound is
      // taken and changes nothing
      // The model applies a commit at its epoch pass, not at the pass before it that applies
      // it in the lane, so that pass still judges the sum by the old bank and running word.
      if (!carrier && !w.value[31] && short_period(code_len(m), longint'(m.code_freq) + (64'd1 << 30))) begin
        m.pass_refuse = 1'b1;
        if (verbose) $display("model: channel %0d refuses a code slew sum %h at %0d (code word %h)", m.chan,
                              w.value, r, m.code_freq);
        return;
      end
      // slews arrive in 2^-24 chip and the remainder counts 2^-32 chip
      if (carrier) m.carr_phase = m.carr_phase + longint'($signed(w.value));
      else m.slew_rem = m.slew_rem + (longint'($signed(w.value)) <<< 8);
      m.slew_count = m.slew_count + 8'(w.records);
    endfunction

    function void apply_one(csh_chan_model m, longint r, ref pending_update_t pending, input bit rising_sum);
      update_t u;
      byte age;
      if (!pending.valid || (pending.first_pass >= 0 && round_count < pending.first_pass) ||
          !index_reached(r, pending.upd.apply_index)) return;
      u = pending.upd;
      pending.valid = 1'b0;
      age = byte'(u.gen - m.reseed_gen);
      if (m.state == ChIdle || m.state == ChArmed || (!u.host && age < 0)) begin
        note_discard(m);
        if (verbose) $display("model: channel %0d discards a record of generation %0d at %0d (reseed %0d)",
                              m.chan, u.gen, r, m.reseed_gen);
        return;
      end
      if (pending.first_pass >= 0 && round_count == pending.first_pass && INDEX_W'(r) != u.apply_index) begin
        m.flags_seen.late_update = 1'b1;
        m.late_passes++;
        if (verbose) $display("model: channel %0d applies a late record at %0d (apply index %0d)",
                              m.chan, r, u.apply_index);
      end
      if (u.cn0_vld) m.cn0 = u.cn0;
      if (u.lock_vld) m.lock = u.lock;
      if (u.carr_freq_vld) m.carr_freq = u.carr_freq;
      if (u.code_freq_vld) begin
        if (short_period(code_len(m), longint'(u.code_freq)) ||
            (short_period(code_len(m), longint'(u.code_freq) + (64'd1 << 30)) && (m.slew_rem > 0 || rising_sum))) begin
          m.pass_refuse = 1'b1;
          if (verbose) $display("model: channel %0d refuses the code word %h at %0d", m.chan, u.code_freq, r);
        end else begin
          m.code_freq = u.code_freq;
        end
      end
    endfunction

    // integration control of the dump manager; 1 when it posts a record
    function bit dump_mgr_dump(csh_chan_model m, dump_t d, output update_t u);
      int n;
      int phase;
      int post;
      longint wait_rounds;
      bit declare;
      int sec_index;
      bit sync_on;
      int span;
      if (d.flags.first) begin
        m.dm_known = 1'b1;
        m.dm_len = 1;
        m.dm_phase = 0;
      end else if (d.gen != m.dm_gen) begin
        m.dm_known = 1'b0;
      end
      m.dm_gen = d.gen;
      sync_dump(m, d, declare, sec_index);
      sync_on = (sync_cfg[m.chan].mode != 0);
      span = sync_cfg[m.chan].len_m1 + 1;
      n = int_length[m.chan];
      phase = int_phase[m.chan];
      // with synchronization the target is one period until synced and while verifying, on phase 0
      if (sync_on) begin
        phase = 0;
        if (!m.sy_synced || m.sy_verify) n = 1;
      end
      post = 0;
      if (!int_enable[m.chan] || (m.dm_known && m.dm_len == n && m.dm_phase == phase)) begin
        post = 0;
      end else if (m.dm_known && m.dm_len == 1) begin
        if (sync_on) begin
          if (m.sy_m == span - 1) post = n;
        end else if (longint'(d.period_count) % n == (phase - 1 + n) % n) begin
          post = n;
        end
      end else begin
        post = 1;
      end
      u = '0;
      if (post == 0 && !declare) return 1'b0;
      if (post == 0 && !(sync_cfg[m.chan].mode == 1)) return 1'b0;
      wait_rounds = longint'(d.samples) / 2;
      if (wait_rounds < 1) wait_rounds = 1;
      if (wait_rounds > 256) wait_rounds = 256;
      u = '0;
      u.chan = d.chan;
      u.gen = d.gen;
      u.apply_index = INDEX_W'(longint'(d.index) + wait_rounds);
      if (post != 0) begin
        u.intctl_vld = 1'b1;
        u.int_periods = PERIODS_W'(post);
      end
      if (declare && sync_cfg[m.chan].mode == 1) begin
        u.sec_vld = 1'b1;
        u.sec_index = $bits(u.sec_index)'(sec_index);
      end
      if (verbose) $display("model: channel %0d posts %0d periods (sec %0d %0d), generation %0d, from dump %0d (pc %0d, flags %b)",
                            m.chan, post, u.sec_vld, sec_index, d.gen, d.index, d.period_count, d.flags);
      if (post != 0) begin
        m.dm_known = 1'b1;
        m.dm_len = post;
        m.dm_phase = (post == 1) ? 0 : phase;
      end
      return 1'b1;
    endfunction

    // secondary-code and bit synchronization of one dump; the dump's forwarded
    // sync flag is the state before this call
    function void sync_dump(csh_chan_model m, dump_t d, output bit declare, output int sec_index);
      csh_sync_cfg cfg;
      int span;
      int n;
      bit b;
      bit restart;
      bit usable;
      int j_first;
      bit j_ok;
      bit align_now;
      cfg = sync_cfg[m.chan];
      span = cfg.len_m1 + 1;
      declare = 1'b0;
      sec_index = 0;
      b = d.acc[TapP].i[31];
      n = d.flags.first ? 1 : int'(8'(d.period_count[7:0] - m.sy_pc));
      restart = d.flags.first || !m.sy_seen || d.gen != m.sy_gen || m.sy_written;

      // generator's secondary index of the dump's first period
      if (d.flags.first || (m.sy_seen && d.gen != m.sy_gen)) begin
        m.sy_j_known = 1'b1;
        m.sy_j = 0;
        m.sy_align_wait = 1'b0;
      end else if (m.sy_written) begin
        m.sy_j_known = 1'b0;
        m.sy_align_wait = 1'b0;
      end
      j_first = m.sy_j;
      j_ok = m.sy_j_known;
      align_now = m.sy_align_wait;
      m.sy_j = (span > 0) ? (j_first + n) % span : 0;
      if (align_now) m.sy_j = m.sy_align_j;
      m.sy_align_wait = 1'b0;
      m.sy_seen = 1'b1;
      m.sy_gen = d.gen;
      m.sy_pc = d.period_count[7:0];
      m.sy_written = 1'b0;
      if (cfg.mode == 0) begin
        m.sy_synced = 1'b0;
        m.sy_verify = 1'b0;
        m.sy_starts = 0;
        return;
      end

      usable = (n == 1) && !d.flags.invalid && !d.flags.truncated;
      if (restart) begin
        m.sy_synced = 1'b0;
        m.sy_search_new = 1'b1;
        m.sy_loss = 0;
        m.sy_verify = 1'b0;
        m.sy_starts = 0;
      end

      // a synced channel checks its sign and moves its position
      if (m.sy_synced) begin
        int m_first;
        bit rel;
        bit bit_start;
        bit checked;
        bit verify_start;
        m_first = m.sy_m;
        m.sy_m = (m_first + n) % span;
        rel = (cfg.mode == 1) ? (b ^ cfg.code[j_first % span] ^ cfg.code[m_first]) : b;
        bit_start = (cfg.mode == 2 || cfg.data) && m_first == 0;
        checked = !d.flags.invalid && !d.flags.truncated && !align_now;
        verify_start = 1'b0;

        // a truncated bit start sets the polarity but is not checked
        if (bit_start && !d.flags.invalid && !align_now) begin
          m.sy_pol = rel;
          if (checked) begin
            if (m.sy_loss > 0) m.sy_loss--;
            if (m.sy_starts == 7) begin
              m.sy_starts = 0;
              m.sy_verify = 1'b1;
              verify_start = 1'b1;
              if (verbose) $display("model: channel %0d starts a sync verification at %0d", m.chan, d.index);
            end else begin
              m.sy_starts++;
            end
          end
        end else if (checked) begin
          m.sy_starts = 0;
          if (rel != m.sy_pol) begin
            m.sy_loss++;
            if (m.sy_loss >= cfg.loss) begin
              m.sy_synced = 1'b0;
              m.sy_search_new = 1'b1;
              m.sy_loss = 0;
              m.sy_verify = 1'b0;
              sync_lost++;
            end
          end else if (m.sy_loss > 0) begin
            m.sy_loss--;
          end
        end

        // the first later dump that leaves the last position of the cycle ends a verification
        if (m.sy_verify && !verify_start && m.sy_m == span - 1) begin
          m.sy_verify = 1'b0;
          if (verbose) $display("model: channel %0d ends its sync verification at %0d", m.chan, d.index);
        end
        m.sy_prev_usable = usable;
        m.sy_prev_sign = b;
        return;
      end

      if (cfg.mode == 1) begin
        bit pos[128];
        bit neg[128];
        int left;
        int last;
        if (m.sy_search_new) begin
          for (int k = 0; k < span; k++) begin
            m.sy_pos[k] = 1'b1;
            m.sy_neg[k] = 1'b1;
          end
          m.sy_search_new = 1'b0;
        end
        if (usable && j_ok) begin
          bit r;
          r = b ^ cfg.code[j_first % span];
          for (int k = 0; k < span; k++) begin
            if (cfg.code[k] != r) m.sy_pos[k] = 1'b0;
            if (cfg.code[k] == r) m.sy_neg[k] = 1'b0;
          end
          for (int k = 0; k < span; k++) begin
            pos[(k + 1) % span] = m.sy_pos[k];
            neg[(k + 1) % span] = m.sy_neg[k];
          end
          if (cfg.data) begin
            pos[0] = m.sy_pos[span - 1] | m.sy_neg[span - 1];
            neg[0] = pos[0];
          end
          left = 0;
          for (int k = 0; k < span; k++) begin
            m.sy_pos[k] = pos[k];
            m.sy_neg[k] = neg[k];
            left += int'(pos[k]) + int'(neg[k]);
            if (pos[k] || neg[k]) last = k;
          end
          if (left == 0) begin
            for (int k = 0; k < span; k++) begin
              m.sy_pos[k] = 1'b1;
              m.sy_neg[k] = 1'b1;
            end
          end
          if (restart) m.sy_confirm = 1;
          else if (left == 1) m.sy_confirm = (m.sy_confirm < 15) ? m.sy_confirm + 1 : 15;
          else m.sy_confirm = 0;
          if (left == 1 && m.sy_confirm == cfg.confirm) begin
            declare = 1'b1;
            m.sy_synced = 1'b1;
            m.sy_m = last;
            m.sy_pol = m.sy_neg[last] && !m.sy_pos[last];
            m.sy_loss = 0;
            m.sy_verify = 1'b0;
            m.sy_starts = 0;
            sec_index = (last + 1) % span;
            m.sy_align_wait = 1'b1;
            m.sy_align_j = sec_index;
            sync_gained++;
          end
        end else begin
          for (int k = 0; k < span; k++) begin
            m.sy_pos[k] = 1'b1;
            m.sy_neg[k] = 1'b1;
          end
          m.sy_confirm = restart ? 1 : 0;
        end
      end else begin
        if (restart || !usable || m.sy_search_new) begin
          m.sy_bins = '{default: 0};
          m.sy_rounds = 0;
          m.sy_p = 0;
          m.sy_search_new = 1'b0;
        end else begin
          int at;
          at = m.sy_p;
          if (m.sy_prev_usable && m.sy_prev_sign != b && m.sy_bins[at] < 63) m.sy_bins[at]++;
          m.sy_p = (at + 1) % span;
          if (at == span - 1) begin
            m.sy_rounds++;
            if (m.sy_rounds >= cfg.bits) begin
              int most;
              int bit_edge;
              bit clear_win;
              most = -1;
              bit_edge = 0;
              for (int k = 0; k < span; k++) begin
                if (m.sy_bins[k] > most) begin
                  most = m.sy_bins[k];
                  bit_edge = k;
                end
              end
              clear_win = (most >= cfg.thresh);
              for (int k = 0; k < span; k++) begin
                if (k != bit_edge && 2 * m.sy_bins[k] > most) clear_win = 1'b0;
              end
              if (clear_win) begin
                declare = 1'b1;
                m.sy_synced = 1'b1;
                m.sy_m = (span - bit_edge) % span;
                m.sy_pol = b;
                m.sy_loss = 0;
                m.sy_verify = 1'b0;
                m.sy_starts = 0;
                sync_gained++;
              end
              m.sy_bins = '{default: 0};
              m.sy_rounds = 0;
            end
          end
        end
      end
      m.sy_prev_usable = usable;
      m.sy_prev_sign = b;
    endfunction

    // loop engine on one dump; its record, when it sends one, applies T_APPLY rounds later
    function bit loop_dump(csh_chan_model m, dump_t d, output update_t u);
      csh_loop_cfg    cfg;
      csh_loop_state  st;
      longint         v[];
      longint         sums_i[TAPS];
      longint         sums_q[TAPS];
      int             shift;
      longint         angle;
      longint         mag;
      longint         ep;
      longint         ef;
      longint         ec;
      longint         mag_tap[TAPS];
      bit             four;
      longint         slew;
      longint         a_next;
      longint         g;
      longint         f_next;
      longint         w;
      longint         fc;
      longint         c_next;
      longint         z;
      longint         code_word;
      int             k[7];
      int             s[7];
      bit             reseed;
      bit             long_dump;
      int             set;

      cfg = loop_cfg[m.chan];
      st = m.loop_state;
      u = '0;

      // every dump moves the stored period count, processed or not
      long_dump = cfg.long_en && !d.flags.first && st.pc_valid && 8'(d.period_count[7:0] - st.pc_last) > 8'd1;
      set = long_dump ? cfg.long_set : cfg.set;
      st.pc_valid = cfg.enable;
      st.pc_last = cfg.enable ? d.period_count[7:0] : 8'd0;

      if (!cfg.enable) begin
        st.seeded = 1'b0;
        return 1'b0;
      end
      if (d.flags.truncated) begin
        st.prev_valid = 1'b0;
        return 1'b0;
      end
      reseed = d.flags.reseed || !st.seeded;
      if (reseed) begin
        st.acc_a = 0;
        st.acc_f = longint'($signed(d.carr_freq)) <<< 16;
        st.acc_c = csh_loop_math::sat(longint'(d.code_freq) - longint'(cfg.nom)
                   - csh_loop_math::aid(longint'($signed(d.carr_freq)), cfg.aid), 32) <<< 16;
        st.bump = 0;
        st.prev_valid = 1'b0;
        st.seeded = 1'b1;
      end
      if (d.flags.invalid) begin
        st.prev_valid = 1'b0;
        return 1'b0;
      end

      // normalization of the ten sums
      v = new[2 * TAPS];
      for (int t = 0; t < TAPS; t++) begin
        v[2*t] = longint'(d.acc[t].i);
        v[2*t+1] = longint'(d.acc[t].q);
      end
      shift = csh_loop_math::norm_shift(v, 32);
      for (int t = 0; t < TAPS; t++) begin
        sums_i[t] = v[2*t] >>> shift;
        sums_q[t] = v[2*t+1] >>> shift;
      end
      four = !cfg.costas;

      // discriminators
      csh_loop_math::cordic(sums_i[TapP], sums_q[TapP], four, angle, mag_tap[TapP]);
      ep = angle >>> 4;
      ef = 0;
      if (st.prev_valid) begin
        longint fll[];
        int fll_shift;
        fll = new[2];
        fll[0] = st.prev_i * sums_i[TapP] + st.prev_q * sums_q[TapP];
        fll[1] = st.prev_i * sums_q[TapP] - st.prev_q * sums_i[TapP];
        fll_shift = csh_loop_math::norm_shift(fll, 33);
        csh_loop_math::cordic(fll[0] >>> fll_shift, fll[1] >>> fll_shift, four, angle, mag);
        ef = angle >>> 4;
      end
      for (int t = 0; t < TAPS; t++) begin
        if (t != TapP) csh_loop_math::cordic(sums_i[t], sums_q[t], four, angle, mag_tap[t]);
      end
      ec = csh_loop_math::code_error(mag_tap[TapE], mag_tap[TapL]);
      if (d.flags.slew || !cfg.code_en) ec = 0;

      // bump-jump
      slew = 0;
      if (cfg.bump_count == 0) begin
        st.bump = 0;
      end else if (!d.flags.slew) begin
        if (mag_tap[TapVe] > mag_tap[TapP] && mag_tap[TapVe] >= mag_tap[TapVl]) st.bump++;
        else if (mag_tap[TapVl] > mag_tap[TapP]) st.bump--;
        else if (st.bump > 0) st.bump--;
        else if (st.bump < 0) st.bump++;
        if (st.bump >= cfg.bump_count) begin
          slew = 64'sd1 <<< 23;
          st.bump = 0;
        end else if (st.bump <= -cfg.bump_count) begin
          slew = -(64'sd1 <<< 23);
          st.bump = 0;
        end
      end

      // loop filters
      for (int j = 0; j < 7; j++) begin
        k[j] = cfg.coef_k[set][j];
        s[j] = cfg.coef_s[set][j];
      end
      st.set_index.push_back(longint'(d.index));
      st.set_used.push_back(set);
      begin
        longint ep_used;
        longint ef_used;
        ep_used = (cfg.carr_mode == 1 || cfg.carr_mode == 2) ? ep : 0;
        ef_used = ((cfg.carr_mode == 2 || cfg.carr_mode == 3) && st.prev_valid) ? ef : 0;
        fc = longint'($signed(d.carr_freq));
        if (cfg.carr_mode != 0) begin
          a_next = csh_loop_math::sat(st.acc_a + csh_loop_math::term(k[2], s[2], ep_used)
                                      + csh_loop_math::term(k[4], s[4], ef_used), 48);
          g = csh_loop_math::sat(st.acc_f + csh_loop_math::term(k[1], s[1], ep_used)
                                 + csh_loop_math::term(k[3], s[3], ef_used), 48);
          f_next = csh_loop_math::sat(g + a_next, 48);
          w = csh_loop_math::sat(f_next + csh_loop_math::term(k[0], s[0], ep_used), 48);
          fc = w >>> 16;
          st.acc_a = a_next;
          st.acc_f = f_next;
        end
        code_word = 0;
        if (cfg.code_en) begin
          c_next = csh_loop_math::sat(st.acc_c + csh_loop_math::term(k[6], s[6], ec), 48);
          z = csh_loop_math::sat(c_next + csh_loop_math::term(k[5], s[5], ec), 48);
          code_word = longint'(cfg.nom) + csh_loop_math::aid(fc, cfg.aid) + (z >>> 16);
          if (code_word < 0) code_word = 0;
          if (code_word > 64'h7FFF_FFFF) code_word = 64'h7FFF_FFFF;
          st.acc_c = c_next;
        end
      end
      st.prev_i = sums_i[TapP];
      st.prev_q = sums_q[TapP];
      st.prev_valid = 1'b1;

      u = '0;
      u.chan = d.chan;
      u.gen = d.gen;
      u.apply_index = INDEX_W'(longint'(d.index) + T_APPLY);
      u.carr_freq_vld = (cfg.carr_mode != 0);
      u.carr_freq = u.carr_freq_vld ? 32'(fc) : '0;
      u.code_freq_vld = cfg.code_en;
      u.code_freq = cfg.code_en ? 32'(code_word) : '0;
      u.code_slew_vld = (slew != 0);
      u.code_slew = 32'(slew);
      // a processed dump sends one record when any of its three valid bits is set
      return u.carr_freq_vld || u.code_freq_vld || u.code_slew_vld;
    endfunction

    // code epoch at the start of the pass in round r
    function void code_epoch(csh_chan_model m, longint r, bit apply_commit);
      bit intctl;
      if (m.state == ChPreroll) begin
        m.state = ChTracking;
        m.period_count = '0;
        m.sec_period = 0;
        m.first_chip_period = '0;
        m.integrating = 1'b1;
        m.int_periods = 1;
        m.periods_in_int = 0;
        m.clear_acc();
        m.dump_first = 1'b1;
        // a commit taken during pre-roll applies here, and tracking starts under it
        if (apply_commit) commit_at_epoch(m);
        return;
      end
      m.period_count = m.period_count + 32'd1;
      m.sec_prev = m.sec_period;
      m.sec_period = m.sec_period + 1;
      m.periods_in_int++;
      // an integration-control record due at this epoch is checked here, one due
      // earlier was checked at its own pass and waits in pending_int
      intctl_due(m, r);
      intctl = m.pending_int_valid && m.pending_int_len;
      // an alignment of the secondary index holds only under the generation that sent it
      if (m.pending_int_valid && m.pending_sec_valid && m.pending_sec_gen == m.gen) begin
        m.sec_period = m.pending_sec_index;
      end
      m.pending_int_valid = 1'b0;
      m.pending_sec_valid = 1'b0;
      if (m.periods_in_int >= m.int_periods || apply_commit || intctl) begin
        close_dump(m, r, m.periods_in_int < m.int_periods, round_count - 1);
      end
      if (intctl) m.int_periods = m.pending_int_periods;
      if (apply_commit) commit_at_epoch(m);
    endfunction

    // armed commit of a running channel, at its code epoch
    function void commit_at_epoch(csh_chan_model m);
      m.gen = m.gen + 8'd1;
      if (8'(m.gen - m.reseed_gen) > 8'd64) m.reseed_gen = m.reseed_gen + 8'd1;
      m.commit_valid = 1'b0;
      // a disabling commit still loads what it asks for (correlator lane chapter, Starts
      // and commits), and the idle channel shows the words in its entries
      if (m.commit_cfg.disable_ch) begin
        if (m.commit_cfg.load_freq) begin
          m.carr_freq = m.commit_cfg.carr_freq;
          m.code_freq = m.commit_cfg.code_freq;
        end
        if (m.commit_cfg.load_freq || m.commit_cfg.loop_reset) begin
          m.reseed_gen = m.gen;
          m.reseed_flag = 1'b1;
        end
        m.state = ChIdle;
        m.integrating = 1'b0;
        m.clear_acc();
        return;
      end
      m.active = m.commit_cfg;
      m.seq = new(m.active.code);
      m.seq.load_memory(code_ram[m.chan]);
      m.sec_period = 0;
      m.first_chip_period = m.period_count;
      if (m.active.load_freq) begin
        m.carr_freq = m.active.carr_freq;
        m.code_freq = m.active.code_freq;
      end
      if (m.active.load_freq || m.active.loop_reset) begin
        m.reseed_gen = m.gen;
        m.reseed_flag = 1'b1;
      end
    endfunction

    static function void swap_commits(csh_chan_model m);
      bit          valid;
      commit_cmd_e cmd;
      chan_cfg_t   cfg;
      longint      hs;
      longint      take;
      valid = m.commit_valid; cmd = m.commit_cmd; cfg = m.commit_cfg;
      hs = m.commit_hs; take = m.take_round;
      m.commit_valid = m.prev_valid; m.commit_cmd = m.prev_cmd; m.commit_cfg = m.prev_cfg;
      m.commit_hs = m.prev_hs; m.take_round = m.prev_take_round;
      m.prev_valid = valid; m.prev_cmd = cmd; m.prev_cfg = cfg;
      m.prev_hs = hs; m.prev_take_round = take;
    endfunction

    bit stop_after_epoch;

    // a replaced commit still applies at a pass where the lane has not taken its successor
    function void pass(csh_chan_model m, longint r, round_sample_t samples[MAX_BANDS],
                       ref csh_chan_model out[$]);
      bit swapped;
      bit bound;
      // The pass of sample r - 1 ended a code period after it saw the first commit, so the
      // first applies at this epoch and a successor taken since is a commit of its own.
      bound = m.prev_valid && m.prev_cmd == CmdCommit && m.epoch_next &&
              (m.state == ChPreroll || m.state == ChTracking) && round_count - 1 >= m.prev_take_round;
      if (m.commit_valid && m.prev_valid && taken(m, round_count) && !bound) m.prev_valid = 1'b0;
      swapped = 1'b0;
      m.stopped_at_epoch = 1'b0;
      m.pass_discard = 1'b0;
      m.pass_refuse = 1'b0;
      if (m.prev_valid) begin
        swap_commits(m);
        swapped = 1'b1;
      end
      // a disable now seen by the pass of the commit's epoch acts after that epoch
      stop_after_epoch = swapped && bound && m.prev_cmd == CmdDisableNow && round_count >= m.prev_take_round;
      pass_body(m, r, samples, out, 1'b0);
      // the replaced commit, consumed or not, goes back behind its successor
      if (swapped) swap_commits(m);
      if (stop_after_epoch) begin
        m.commit_valid = 1'b0;
        stop_after_epoch = 1'b0;
      end
      // The channel is idle from the epoch of this pass, which sees the idle state at its
      // start, so a successor seen by this pass arms the channel here and can start it.
      if (m.stopped_at_epoch && m.commit_valid && taken(m, round_count)) begin
        csh_chan_model again[$];
        pass_body(m, r, samples, again, 1'b1);
      end
      // the lane's refused and discard events pulse once for a pass
      if (m.pass_refuse) m.refuse_passes++;
      if (m.pass_discard) begin
        m.discard_passes++;
        if (!m.probe) begin
          discard_rounds.push_back(r);
          discard_chans.push_back(m.chan);
        end
      end
    endfunction

    // again is the second look of a pass at a channel that a commit stopped at its epoch,
    // after the entry of the pass was latched
    function void pass_body(csh_chan_model m, longint r, round_sample_t samples[MAX_BANDS],
                            ref csh_chan_model out[$], input bit again);
      round_sample_t s;
      bit epoch;
      bit arrive_late;
      longint code_sum;
      longint step;
      longint extra;
      longint reduce;

      if (m.commit_valid && taken(m, round_count) && m.state == ChIdle && m.commit_cmd == CmdCommit) begin
        m.state = ChArmed;
      end

      // measurement latch shows the state at the start of the pass
      if (!again && epoch_at_count(round_count)) latch_entry(m, r);

      // The pass that ended the code period made the decisions of an epoch at this pass, so
      // records that this pass sees come after them.
      arrive_late = !again && m.epoch_next && (m.state == ChPreroll || m.state == ChTracking);
      if (!again && !arrive_late) take_arrivals(m, r);

      if (m.commit_valid && taken(m, round_count) && m.commit_cmd == CmdDisableNow) begin
        // The pass before closed the epoch's dump, so a disable now at the epoch's own pass
        // closes the integration that the epoch opened, with no sample in it.
        if (arrive_late) begin
          m.epoch_next = 1'b0;
          code_epoch(m, r, 1'b0);
          take_arrivals(m, r);
        end
        if (m.state == ChTracking && m.integrating) begin
          close_dump(m, r, 1'b1, round_count);
        end
        m.state = ChIdle;
        m.integrating = 1'b0;
        m.commit_valid = 1'b0;
        m.epoch_next = 1'b0;
        m.clear_acc();
        discard_waiting(m);
      end

      if (m.commit_valid && taken(m, round_count) && m.commit_cmd == CmdCommit &&
          (m.state == ChIdle || m.state == ChArmed)) begin
        m.state = ChArmed;
        if (index_reached(r, m.commit_cfg.start_index)) start_channel(m, r);
      end

      if (m.state == ChIdle || m.state == ChArmed) begin
        discard_waiting(m);
        out.push_back(m);
        return;
      end

      epoch = m.epoch_next;
      m.epoch_next = 1'b0;
      if (epoch) begin
        // an epoch at sample r takes a commit that the pass of sample r - 1 saw
        code_epoch(m, r, m.commit_valid && taken(m, round_count - 1));
        if (arrive_late) take_arrivals(m, r);
        if (stop_after_epoch && m.state != ChIdle) begin
          if (m.state == ChTracking && m.integrating) close_dump(m, r, 1'b1, round_count);
          m.state = ChIdle;
          m.integrating = 1'b0;
          m.clear_acc();
        end
        // idle from this epoch on, so this pass discards every waiting record
        if (m.state == ChIdle) begin
          discard_waiting(m);
          m.stopped_at_epoch = 1'b1;
          out.push_back(m);
          return;
        end
      end

      s = samples[int'(m.active.band) < num_bands ? int'(m.active.band) : 0];

      // wipeoff, taps and accumulation
      if (m.state == ChTracking) begin
        int p;
        int iv;
        int qv;
        int iw;
        int qw;
        p = int'(m.carr_phase[31:26]);
        iv = level3(s.i);
        qv = level3(s.q);
        if (!s.valid || s.blanked) begin
          iw = 0;
          qw = 0;
        end else begin
          iw = iv * cos_table[p] + qv * sin_table[p];
          qw = qv * cos_table[p] - iv * sin_table[p];
        end
        for (int k = 0; k < TAPS; k++) begin
          int tv;
          tv = m.tap_value(k);
          m.acc_i[k] = m.acc_i[k] + tv * iw;
          m.acc_q[k] = m.acc_q[k] + tv * qw;
        end
        m.dump_samples++;
        if (!s.valid || !s.known) m.dump_invalid = 1'b1;
      end
      if (s.blanked) m.blanked++;
      if (!s.valid) m.flags_seen.band_fault = 1'b1;

      apply_updates(m, r);

      // a slew applied at this pass already moves this sample's code advance
      if (m.slew_rem != 0) begin
        m.flags_seen.slew_active = 1'b1;
        if (m.state == ChTracking) m.dump_slew = 1'b1;
      end

      // carrier and code advance
      m.carr_phase = m.carr_phase + longint'($signed(m.carr_freq));
      extra = 0;
      reduce = 0;
      if (m.slew_rem > 0) extra = (m.slew_rem < (64'd1 << 30)) ? m.slew_rem : (64'd1 << 30);
      if (m.slew_rem < 0) reduce = (-m.slew_rem < longint'(m.code_freq)) ? -m.slew_rem
                                                                        : longint'(m.code_freq);
      m.slew_rem = m.slew_rem - extra + reduce;
      step = longint'(m.code_freq) + extra - reduce;
      code_sum = longint'(m.code_frac) + step;
      m.code_frac = code_sum[31:0];
      if (code_sum[32]) begin
        m.chip++;
        if (m.chip > int'(m.active.code.len_m1)) begin
          m.chip = 0;
          m.epoch_next = 1'b1;
        end
      end
      out.push_back(m);
    endfunction

    function void latch_entry(csh_chan_model m, longint r);
      meas_expect_t x;
      x.index = r;
      x.has_alt = 1'b0;
      // the entry of the first sample of a code period shows the epoch already taken
      if (m.epoch_next && (m.state == ChTracking || m.state == ChPreroll)) begin
        csh_chan_model probe;
        probe = m.clone("");
        probe.probe = 1'b1;
        probe.epoch_next = 1'b0;
        code_epoch(probe, r, probe.commit_valid && taken(probe, round_count - 1));
        // a successor taken before this pass arms the channel that the epoch stopped
        if (probe.state == ChIdle && probe.prev_valid && probe.prev_cmd == CmdCommit &&
            round_count >= probe.prev_take_round) begin
          probe.state = ChArmed;
        end
        x.entry = probe.entry_now(r);
      end else begin
        x.entry = m.entry_now(r);
      end
      m.meas_q.push_back(x);
      m.blanked = 0;
      m.flags_seen = '0;
    endfunction
  endclass

endpackage
