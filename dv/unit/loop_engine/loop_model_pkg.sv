// reference model of the loop engine, written from the loop engine chapter
package loop_model_pkg;

  import csh_pkg::*;

  typedef struct {
    bit          enable;
    int unsigned carr_mode;
    bit          code_en;
    bit          costas;
    int unsigned set;
    bit          long_en;
    int unsigned long_set;
    int unsigned bump_count;
    longint      aid;
    longint      nominal;
    longint      mant[4][7];
    int unsigned shift[4][7];
  } chan_cfg_m;

  typedef struct {
    bit     seeded;
    longint acc_a;
    longint acc_f;
    longint acc_c;
    longint prev_i;
    longint prev_q;
    bit     prev_valid;
    longint bump;
    bit     period_valid;
    int unsigned period_low;
  } chan_state_m;

  typedef struct {
    longint phase;
    longint freq;
    longint code;
    longint mag[5];
  } disc_m;

  function automatic longint sext(longint v, int unsigned width);
    longint m;
    m = longint'(1) << width;
    v = v & (m - 1);
    if (v >= (m >> 1)) v -= m;
    return v;
  endfunction

  function automatic longint sat(longint v, int unsigned width);
    longint hi;
    longint lo;
    hi = (longint'(1) << (width - 1)) - 1;
    lo = -(longint'(1) << (width - 1));
    if (v > hi) return hi;
    if (v < lo) return lo;
    return v;
  endfunction

  function automatic int unsigned bit_length(longint unsigned v);
    int unsigned n;
    n = 0;
    while (v != 0) begin
      n++;
      v = v >> 1;
    end
    return n;
  endfunction

  // one shift for all values so that each fits 16 bits
  function automatic void normalize(ref longint v[], input int unsigned width);
    longint unsigned mask;
    int unsigned n;
    int unsigned s;
    mask = 0;
    foreach (v[k]) mask |= longint'(v[k] ^ (v[k] >>> 63)) & ((longint'(1) << width) - 1);
    n = bit_length(mask);
    s = n > 15 ? n - 15 : 0;
    foreach (v[k]) v[k] = v[k] >>> s;
  endfunction

  function automatic longint atan_entry(int i);
    real a;
    a = $atan(2.0 ** (-i)) / (2.0 * 3.14159265358979323846) * (2.0 ** 20);
    return longint'($floor(a + 0.5));
  endfunction

  function automatic void cordic(longint x0, longint y0, bit four_quadrant, output longint angle,
                                 output longint mag);
    longint x;
    longint y;
    longint z;
    longint xn;
    longint yn;
    x = x0 * 4;
    y = y0 * 4;
    z = 0;
    if (x0 < 0) begin
      x = -x;
      y = -y;
      z = four_quadrant ? (longint'(1) << 19) : 0;
    end
    for (int i = 0; i < 16; i++) begin
      if (y >= 0) begin
        xn = x + (y >>> i);
        yn = y - (x >>> i);
        z  = z + atan_entry(i);
      end else begin
        xn = x - (y >>> i);
        yn = y + (x >>> i);
        z  = z - atan_entry(i);
      end
      x = sext(xn, 20);
      y = sext(yn, 20);
      z = sext(z, 20);
    end
    angle = z;
    mag = x;
  endfunction

  function automatic longint seed_entry(int k);
    real r;
    r = (2.0 ** 16) / (1.0 + (2.0 * k + 1.0) / 128.0);
    return longint'($floor(r + 0.5));
  endfunction

  // 2^15 (mE - mL) / (mE + mL) by seed and one newton step
  function automatic longint code_ratio(longint me, longint ml);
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
    sn = s << (19 - p);
    dn = d << (19 - p);
    m = sn >> 4;
    d16 = dn >>> 5;
    y0 = seed_entry(int'((m >> 9) & 63));
    t = m * y0;
    e16 = (((longint'(1) << 32) - t) & 64'hffff_ffff) >> 16;
    y1 = (y0 * e16) >> 15;
    return sat((d16 * y1) >>> 15, 16);
  endfunction

  function automatic longint term(longint k, int unsigned s, longint e);
    return (k * e) >>> s;
  endfunction

  function automatic longint aid_of(longint f, longint scale);
    return (f * scale) >>> 22;
  endfunction

  class loop_model;
    int unsigned num_channels;
    chan_cfg_m   cfg[];
    chan_state_m st[];
    disc_m       last_disc;
    int unsigned last_set;

    function new(int unsigned channels);
      num_channels = channels;
      cfg = new[channels];
      st  = new[channels];
      foreach (st[c]) st[c].seeded = 0;
      foreach (st[c]) st[c].period_valid = 0;
      foreach (cfg[c]) cfg[c].enable = 0;
    endfunction

    // returns 1 and the record when the dump sends an update
    function bit run(dump_t d, output update_t u);
      int unsigned c;
      chan_cfg_m k;
      bit reseed;
      longint v[];
      longint sums_i[5];
      longint sums_q[5];
      longint angle;
      longint mag;
      longint ep;
      longint ef;
      longint ec;
      longint mags[5];
      bit carr_run;
      bit phase_on;
      bit freq_on;
      longint a1;
      longint g;
      longint f1;
      longint w;
      longint c1;
      longint z;
      longint carr_new;
      longint code_new;
      longint fc;
      longint step;
      bit jump;
      bit jump_neg;
      int unsigned set;
      bit long_dump;

      c = d.chan;
      k = cfg[c];
      u = '0;

      // coefficient set: the long-integration set for a dump of more than one code period
      long_dump = k.long_en && !d.flags.first && st[c].period_valid &&
          ((d.period_count - st[c].period_low) % 256) > 1;
      last_set = long_dump ? k.long_set : k.set;
      st[c].period_valid = k.enable;
      st[c].period_low = d.period_count % 256;

      if (!k.enable) begin
        st[c].seeded = 0;
        return 0;
      end
      if (d.flags.truncated) begin
        st[c].prev_valid = 0;
        return 0;
      end
      reseed = d.flags.reseed || !st[c].seeded;
      if (reseed) begin
        st[c].acc_a = 0;
        st[c].acc_f = sext(d.carr_freq, 32) * 65536;
        st[c].acc_c = sat(longint'(d.code_freq) - k.nominal - aid_of(sext(d.carr_freq, 32), k.aid),
                          32) * 65536;
        st[c].bump = 0;
        st[c].prev_valid = 0;
        st[c].seeded = 1;
      end
      if (d.flags.invalid) begin
        st[c].prev_valid = 0;
        return 0;
      end

      // normalization
      v = new[10];
      for (int t = 0; t < 5; t++) begin
        v[2*t]   = sext(d.acc[t].i, 32);
        v[2*t+1] = sext(d.acc[t].q, 32);
      end
      normalize(v, 32);
      for (int t = 0; t < 5; t++) begin
        sums_i[t] = v[2*t];
        sums_q[t] = v[2*t+1];
      end

      // discriminators
      for (int t = 0; t < 5; t++) begin
        cordic(sums_i[t], sums_q[t], t == TapP ? !k.costas : 1'b1, angle, mag);
        mags[t] = mag;
        if (t == TapP) ep = angle >>> 4;
      end
      ef = 0;
      if (st[c].prev_valid) begin
        v = new[2];
        v[0] = st[c].prev_i * sums_i[TapP] + st[c].prev_q * sums_q[TapP];
        v[1] = st[c].prev_i * sums_q[TapP] - st[c].prev_q * sums_i[TapP];
        normalize(v, 33);
        cordic(v[0], v[1], !k.costas, angle, mag);
        ef = angle >>> 4;
      end
      ec = code_ratio(mags[TapE], mags[TapL]);
      if (d.flags.slew || !k.code_en) ec = 0;
      last_disc.phase = ep;
      last_disc.freq = ef;
      last_disc.code = ec;
      foreach (mags[t]) last_disc.mag[t] = mags[t];

      // carrier loop
      set = last_set;
      carr_run = k.carr_mode != 0;
      phase_on = k.carr_mode == 1 || k.carr_mode == 2;
      freq_on = k.carr_mode == 2 || k.carr_mode == 3;
      if (!phase_on) ep = 0;
      if (!freq_on) ef = 0;
      carr_new = 0;
      if (carr_run) begin
        a1 = sat(st[c].acc_a + term(k.mant[set][2], k.shift[set][2], ep) +
                 term(k.mant[set][4], k.shift[set][4], ef), 48);
        g = sat(st[c].acc_f + term(k.mant[set][1], k.shift[set][1], ep) +
                term(k.mant[set][3], k.shift[set][3], ef), 48);
        f1 = sat(g + a1, 48);
        w = sat(f1 + term(k.mant[set][0], k.shift[set][0], ep), 48);
        carr_new = w >>> 16;
        st[c].acc_a = a1;
        st[c].acc_f = f1;
      end

      // code loop
      code_new = 0;
      if (k.code_en) begin
        c1 = sat(st[c].acc_c + term(k.mant[set][6], k.shift[set][6], ec), 48);
        z = sat(c1 + term(k.mant[set][5], k.shift[set][5], ec), 48);
        fc = carr_run ? carr_new : sext(d.carr_freq, 32);
        code_new = k.nominal + aid_of(fc, k.aid) + (z >>> 16);
        if (code_new < 0) code_new = 0;
        if (code_new > 64'h7fff_ffff) code_new = 64'h7fff_ffff;
        st[c].acc_c = c1;
      end

      // bump-jump
      jump = 0;
      jump_neg = 0;
      if (!d.flags.slew) begin
        if (k.bump_count == 0) begin
          st[c].bump = 0;
        end else begin
          step = st[c].bump;
          if (mags[TapVe] > mags[TapP] && mags[TapVe] >= mags[TapVl]) step++;
          else if (mags[TapVl] > mags[TapP]) step--;
          else if (step > 0) step--;
          else if (step < 0) step++;
          if (step >= longint'(k.bump_count)) begin
            jump = 1;
            step = 0;
          end else if (step <= -longint'(k.bump_count)) begin
            jump = 1;
            jump_neg = 1;
            step = 0;
          end
          st[c].bump = step;
        end
      end

      st[c].prev_i = sums_i[TapP];
      st[c].prev_q = sums_q[TapP];
      st[c].prev_valid = 1;

      if (!(carr_run || k.code_en || jump)) return 0;
      u.chan = d.chan;
      u.gen = d.gen;
      u.apply_index = d.index + 48'd256;
      u.host = 0;
      u.carr_freq_vld = carr_run;
      u.carr_freq = carr_run ? 32'(carr_new) : '0;
      u.code_freq_vld = k.code_en;
      u.code_freq = k.code_en ? 32'(code_new) : '0;
      u.code_slew_vld = jump;
      u.code_slew = jump ? (jump_neg ? -32'sh0080_0000 : 32'sh0080_0000) : '0;
      return 1;
    endfunction
  endclass

endpackage
