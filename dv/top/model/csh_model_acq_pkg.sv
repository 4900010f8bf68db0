package csh_model_acq_pkg;
  import csh_pkg::*;
  import csh_model_pkg::*;

  localparam longint ROUNDS_PER_MS = 40920;
  localparam longint BIN_WORD = 26240;
  localparam int HANDOFF_LATE_ROUNDS = 8;

  // register image of one search, as a START copies it
  class csh_acq_cfg;
    int          len_m1 = 1022;
    bit          boc;
    int          noncoh_m1;
    bit          windowed;
    bit          handoff;
    bit          drift;
    bit          now;
    int          band;
    int          shift = 6;
    int          hyp_first;
    int          hyp_count_m1;
    int          drift_per_bin;
    logic [31:0] centre = '0;
    int          threshold = 'h100;
    longint      start_index;
    logic [31:0] code_freq = '0;
    logic [31:0] aid = '0;
    int          ho_chan;
    int          margin;
    bit          chips[];

    function int spms();
      return (int'(len_m1) + 1) * (boc ? 4 : 2);
    endfunction

    function int decimation();
      return 40920 / spms();
    endfunction

    function bit narrow();
      return spms() == 20460;
    endfunction

    function int per_chip();
      return boc ? 4 : 2;
    endfunction

    function bit supported();
      int length;
      length = len_m1 + 1;
      return (length == 1023) || (length == 2046 && !boc) || (length == 10230 && !boc) ||
             (length == 5115 && boc);
    endfunction

    function logic [31:0] code_word();
      return {15'd0, boc, 2'd0, 14'(len_m1)};
    endfunction

    function logic [31:0] search_word();
      return {4'd0, 4'(shift), 6'd0, 2'(band), 4'd0, now, drift, handoff, windowed, 3'd0,
              5'(noncoh_m1)};
    endfunction

    function logic [31:0] window_word();
      return {16'(hyp_count_m1), 16'(hyp_first)};
    endfunction

    // CODE_MEM word w, chip 32*w + k in bit k, a 1 for the chip value -1
    function logic [31:0] code_mem_word(int w);
      logic [31:0] word;
      word = '0;
      for (int k = 0; k < 32; k++) begin
        if (32 * w + k < chips.size()) word[k] = chips[32*w+k];
      end
      return word;
    endfunction

    function csh_acq_cfg copy();
      csh_acq_cfg c = new();
      c.len_m1 = len_m1; c.boc = boc; c.noncoh_m1 = noncoh_m1; c.windowed = windowed;
      c.handoff = handoff; c.drift = drift; c.now = now; c.band = band; c.shift = shift;
      c.hyp_first = hyp_first; c.hyp_count_m1 = hyp_count_m1; c.drift_per_bin = drift_per_bin;
      c.centre = centre; c.threshold = threshold; c.start_index = start_index;
      c.code_freq = code_freq; c.aid = aid; c.ho_chan = ho_chan; c.margin = margin;
      c.chips = chips;
      return c;
    endfunction
  endclass

  // what the search core reports for one snapshot
  typedef struct {
    longint unsigned peak_mag;
    int              peak_hyp;
    int              peak_bin;
    longint unsigned second_mag;
    int              second_hyp;
    int              second_bin;
    longint unsigned cell_count;
    longint unsigned cell_sum;
  } acq_core_result_t;

  typedef struct {
    logic [INDEX_W-1:0] start_index;
    logic [CHIP_W-1:0]  start_chip;
    logic [31:0]        start_frac;
    logic [31:0]        carr_freq;
    logic [31:0]        code_freq;
  } acq_handoff_t;

  // snapshot as the capture writes it
  class csh_acq_snapshot;
    longint r0;
    int     count;
    int     si[];
    int     sq[];
    bit     invalid;
    bit     blanked_seen;
    int     blanked;
    bit     known;
  endclass

  class csh_acq_model;
    csh_model model;
    int       cos_table[64];
    int       sin_table[64];

    function new(csh_model m);
      model = m;
      cos_table = m.cos_table;
      sin_table = m.sin_table;
    endfunction

    // the model keeps the round samples of the capture's band as it runs past them
    function bit keep(csh_acq_cfg cfg, longint r0);
      if (model.next_round > r0) return 1'b0;
      model.keep_band = cfg.band;
      model.keep_from = r0;
      model.keep_to = r0 + longint'((cfg.noncoh_m1 + 2) * cfg.spms()) * cfg.decimation() - 1;
      model.kept.delete();
      return 1'b1;
    endfunction

    // mixing, integrate and dump and requantization of rounds r0 to r0 + N*D - 1
    function csh_acq_snapshot capture(csh_acq_cfg cfg, longint r0);
      csh_acq_snapshot snap;
      int d;
      logic [31:0] theta;
      snap = new();
      snap.r0 = r0;
      d = cfg.decimation();
      snap.count = (cfg.noncoh_m1 + 2) * cfg.spms();
      snap.si = new[snap.count];
      snap.sq = new[snap.count];
      snap.known = 1'b1;
      if (model.keep_from != r0 || model.kept.size() != snap.count * d) begin
        $error("acquisition model: %0d round samples kept from round %0d for a capture of %0d from %0d",
               model.kept.size(), model.keep_from, snap.count * d, r0);
        snap.known = 1'b0;
        return snap;
      end
      theta = '0;
      for (int n = 0; n < snap.count; n++) begin
        int sum_i;
        int sum_q;
        sum_i = 0;
        sum_q = 0;
        for (int k = 0; k < d; k++) begin
          round_sample_t s;
          int p;
          int level_i;
          int level_q;
          s = model.kept[n*d+k];
          if (!s.known) snap.known = 1'b0;
          p = int'(theta[31:26]);
          if (!s.valid) snap.invalid = 1'b1;
          if (s.blanked) begin
            snap.blanked_seen = 1'b1;
            snap.blanked++;
          end
          if (s.valid && !s.blanked) begin
            level_i = level3(s.i);
            level_q = level3(s.q);
            sum_i += level_i * cos_table[p] + level_q * sin_table[p];
            sum_q += level_q * cos_table[p] - level_i * sin_table[p];
          end
          theta = theta + cfg.centre;
        end
        snap.si[n] = requant(sum_i, cfg.shift);
        snap.sq[n] = requant(sum_q, cfg.shift);
      end
      model.keep_band = -1;
      model.kept.delete();
      return snap;
    endfunction

    static function int requant(int x, int s);
      int v;
      v = (s == 0) ? x : ((x + (1 <<< (s - 1))) >>> s);
      if (v < -8) v = -8;
      if (v > 7) v = 7;
      return v;
    endfunction

    // detection rule, both products exact
    static function bit detect(longint unsigned peak_mag, longint unsigned cell_count,
                               longint unsigned cell_sum, int threshold);
      longint unsigned left;
      longint unsigned right;
      left = peak_mag * cell_count * 16;
      right = longint'(threshold) * cell_sum;
      return left >= right;
    endfunction

    // handoff values from the peak, steps 1 to 5 of the handoff rule
    static function acq_handoff_t handoff_values(csh_acq_cfg cfg, longint r0, int h, int b);
      acq_handoff_t ho;
      logic [31:0] carr;
      longint carr_s;
      longint product;
      longint aid;
      logic [31:0] code;
      longint delta;
      longint length;
      longint unsigned phi;
      longint unsigned chips;
      carr = cfg.centre + 32'(longint'(b) * BIN_WORD);
      carr_s = longint'(signed'(carr));
      product = carr_s * longint'({32'd0, cfg.aid});
      aid = (product + 64'sd2147483648) >>> 32;
      code = cfg.code_freq + 32'(aid);
      delta = longint'(cfg.noncoh_m1 + 2) * ROUNDS_PER_MS + longint'(cfg.margin);
      length = longint'(cfg.len_m1) + 1;
      phi = (longint'(cfg.spms() - h) <<< 32) / cfg.per_chip() + delta * longint'({32'd0, code});
      chips = phi >> 32;
      ho.start_index = INDEX_W'(r0 + delta);
      ho.start_chip = CHIP_W'(chips % length);
      ho.start_frac = phi[31:0];
      ho.carr_freq = carr;
      ho.code_freq = code;
      return ho;
    endfunction

    // the record of a search whose core result is given
    static function acq_rec_t record(csh_acq_cfg cfg, csh_acq_snapshot snap, bit late_start,
                                     acq_core_result_t core, acq_ho_e ho_result);
      acq_rec_t rec;
      rec = '0;
      rec.index = INDEX_W'(snap.r0);
      rec.rtype = RecAcq;
      rec.flags.detected = detect(core.peak_mag, core.cell_count, core.cell_sum, cfg.threshold);
      rec.flags.invalid = snap.invalid;
      rec.flags.late_start = late_start;
      rec.flags.blanked = snap.blanked_seen;
      rec.flags.windowed = cfg.windowed;
      rec.flags.handoff_en = cfg.handoff;
      rec.flags.narrow = cfg.narrow();
      rec.peak_mag = ACQ_REC_MAG_W'(core.peak_mag);
      rec.peak_hyp = ACQ_REC_HYP_W'(core.peak_hyp);
      rec.peak_bin = ACQ_REC_BIN_W'(core.peak_bin);
      rec.ho_chan = CHAN_W'(cfg.ho_chan);
      rec.second_mag = ACQ_REC_MAG_W'(core.second_mag);
      rec.cell_count = ACQ_REC_CELLS_W'(core.cell_count);
      rec.ho_result = ho_result;
      rec.noncoh_m1 = ACQ_REC_MS_W'(cfg.noncoh_m1);
      rec.cell_sum = ACQ_REC_SUM_W'(core.cell_sum);
      rec.second_hyp = ACQ_REC_HYP_W'(core.second_hyp);
      rec.second_bin = ACQ_REC_BIN_W'(core.second_bin);
      return rec;
    endfunction

    // whether a detection is handed off at all
    static function bit tries_handoff(csh_acq_cfg cfg, csh_acq_snapshot snap, acq_rec_t rec);
      return cfg.handoff && rec.flags.detected && !snap.invalid;
    endfunction

    // the row the channel manager sends for a handoff
    static function chan_cfg_t handoff_row(chan_cfg_t shadow, acq_handoff_t ho);
      chan_cfg_t row;
      row = shadow;
      row.start_index = ho.start_index;
      row.start_chip = ho.start_chip;
      row.start_frac = ho.start_frac;
      row.carr_freq = ho.carr_freq;
      row.code_freq = ho.code_freq;
      row.load_freq = 1'b1;
      row.disable_ch = 1'b0;
      return row;
    endfunction

    static function bit row_refused(chan_cfg_t row);
      return (row.start_chip > row.code.len_m1) || row.code_freq[31];
    endfunction
  endclass

  function automatic string acq_rec_str(acq_rec_t r);
    return $sformatf({"index %0d flags %b peak %0d hyp %0d bin %0d second %0d hyp %0d bin %0d ",
                      "cells %0d sum %0d ho %0d chan %0d noncoh_m1 %0d word4 %h"}, r.index, r.flags,
                     r.peak_mag, r.peak_hyp, $signed(r.peak_bin), r.second_mag, r.second_hyp,
                     $signed(r.second_bin), r.cell_count, r.cell_sum, r.ho_result, r.ho_chan,
                     r.noncoh_m1, {r.rsvd4, r.second_bin});
  endfunction
  // search core: MAC partials, 128-point FFT, noncoherent sums with the drift shift, peak search
  class csh_acq_core_model;
    int hyps_per_block = 8;
    int twiddle_re[64];
    int twiddle_im[64];
    int bitrev[128];

    // partials and powers of one hypothesis, kept per millisecond
    longint unsigned power[int][];
    csh_acq_cfg      cfg;
    int              xi[];
    int              xq[];
    int              replica[];
    int              seg_len;
    int              spms;

    function new(int hyps = 8);
      hyps_per_block = hyps;
      for (int k = 0; k < 64; k++) begin
        twiddle_re[k] = round_away(8192.0 * $cos(2.0 * 3.14159265358979323846 * k / 128.0));
        twiddle_im[k] = round_away(-8192.0 * $sin(2.0 * 3.14159265358979323846 * k / 128.0));
      end
      for (int k = 0; k < 128; k++) begin
        int r;
        r = 0;
        for (int bit_index = 0; bit_index < 7; bit_index++) begin
          if (k[bit_index]) r |= 1 << (6 - bit_index);
        end
        bitrev[k] = r;
      end
    endfunction

    // no twiddle lands on a half, so the rule for halves never matters
    static function int round_away(real x);
      return (x >= 0.0) ? int'($floor(x + 0.5)) : -int'($floor(-x + 0.5));
    endfunction

    static function longint floor_div(longint a, longint b);
      longint q;
      q = a / b;
      if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
      return q;
    endfunction

    function int shift_of(int b, int m);
      if (!cfg.drift) return 0;
      return int'(floor_div(longint'(b) * m * cfg.drift_per_bin + 32768, 65536));
    endfunction

    function void prepare(csh_acq_cfg c, csh_acq_snapshot snap);
      int h;
      cfg = c;
      spms = cfg.spms();
      seg_len = 32 * ((spms + 1023) / 1024);
      h = cfg.boc ? 2 : 1;
      replica = new[32 * seg_len];
      foreach (replica[n]) begin
        if (n < spms) begin
          bit chip;
          chip = cfg.chips[n >> h] ^ (cfg.boc & n[1]);
          replica[n] = chip ? -1 : 1;
        end else begin
          replica[n] = 0;
        end
      end
      xi = new[snap.count];
      xq = new[snap.count];
      foreach (xi[t]) begin
        if (cfg.narrow()) begin
          xi[t] = (snap.si[t] < 0) ? -1 : 1;
          xq[t] = (snap.sq[t] < 0) ? -1 : 1;
        end else begin
          xi[t] = snap.si[t];
          xq[t] = snap.sq[t];
        end
      end
      power.delete();
    endfunction

    // 7 decimation-in-frequency stages on 18-bit data, bins in bit-reversed positions
    function void fft(ref longint re[128], ref longint im[128]);
      for (int s = 0; s < 7; s++) begin
        int span;
        span = 64 >> s;
        for (int b = 0; b < 128; b += 2 * span) begin
          for (int n = 0; n < span; n++) begin
            longint ur;
            longint ui;
            longint dr;
            longint di;
            int wr;
            int wi;
            ur = re[b+n];
            ui = im[b+n];
            dr = ur - re[b+n+span];
            di = ui - im[b+n+span];
            re[b+n] = ur + re[b+n+span];
            im[b+n] = ui + im[b+n+span];
            wr = twiddle_re[n << s];
            wi = twiddle_im[n << s];
            re[b+n+span] = (dr * wr - di * wi + 4096) >>> 13;
            im[b+n+span] = (dr * wi + di * wr + 4096) >>> 13;
          end
        end
      end
    endfunction

    // powers of bins -40 to +40 of hypothesis g in millisecond m
    function void powers_of(int g, int m, ref longint unsigned out[81]);
      longint re[128];
      longint im[128];
      int base;
      for (int n = 0; n < 128; n++) begin
        re[n] = 0;
        im[n] = 0;
      end
      base = g + m * spms;
      for (int j = 0; j < 32; j++) begin
        longint sum_i;
        longint sum_q;
        sum_i = 0;
        sum_q = 0;
        for (int k = 0; k < seg_len; k++) begin
          int n;
          int t;
          n = j * seg_len + k;
          t = base + n;
          if (t >= 0 && t < xi.size() && replica[n] != 0) begin
            sum_i += replica[n] * xi[t];
            sum_q += replica[n] * xq[t];
          end
        end
        if (sum_i > 1024 || sum_i < -1024 || sum_q > 1024 || sum_q < -1024) begin
          $error("acquisition model: partial %0d,%0d beyond 1,024", sum_i, sum_q);
        end
        re[j] = sum_i;
        im[j] = sum_q;
      end
      fft(re, im);
      for (int b = -40; b <= 40; b++) begin
        int position;
        longint e;
        position = bitrev[(b + 128) % 128];
        e = re[position] * re[position] + im[position] * im[position];
        out[b+40] = longint'(e) >>> 6;
      end
    endfunction

    function longint unsigned cell_power(int g, int m, int b);
      if (!power.exists(g)) begin
        longint unsigned all[];
        all = new[81 * (cfg.noncoh_m1 + 1)];
        for (int mm = 0; mm <= cfg.noncoh_m1; mm++) begin
          longint unsigned one[81];
          powers_of(g, mm, one);
          for (int k = 0; k < 81; k++) all[81*mm+k] = one[k];
        end
        power[g] = all;
      end
      return power[g][81*m+b+40];
    endfunction

    function acq_core_result_t search(csh_acq_cfg c, csh_acq_snapshot snap);
      acq_core_result_t res;
      int first;
      int count;
      int span;
      int chip_samples;
      longint unsigned best;
      int best_pos;
      int best_bin;
      longint unsigned cells[][81];
      int hyp_of[];
      prepare(c, snap);
      res = '{default: 0};
      first = cfg.windowed ? cfg.hyp_first : 0;
      count = cfg.windowed ? cfg.hyp_count_m1 + 1 : spms;

      span = 0;
      for (int b = -40; b <= 40; b += 80) begin
        int s;
        s = shift_of(b, cfg.noncoh_m1);
        if (s < 0) s = -s;
        if (s > span) span = s;
      end
      if (2 * span >= hyps_per_block) return res;

      // cells in window order
      cells = new[count];
      hyp_of = new[count];
      for (int pos = 0; pos < count; pos++) begin
        int h;
        h = (first + pos) % spms;
        hyp_of[pos] = h;
        for (int b = -40; b <= 40; b++) begin
          longint unsigned sum;
          sum = 0;
          for (int m = 0; m <= cfg.noncoh_m1; m++) sum += cell_power(h + shift_of(b, m), m, b);
          cells[pos][b+40] = sum & 64'hFFFF_FFFF;
          res.cell_sum += cells[pos][b+40];
        end
      end
      res.cell_sum &= 64'hFFFF_FFFF_FFFF;
      res.cell_count = 81 * count;

      // value first, then the lower window position, then the lower bin
      best = 0;
      best_pos = 0;
      best_bin = -40;
      for (int pos = 0; pos < count; pos++) begin
        for (int b = -40; b <= 40; b++) begin
          if ((pos == 0 && b == -40) || cells[pos][b+40] > best) begin
            best = cells[pos][b+40];
            best_pos = pos;
            best_bin = b;
          end
        end
      end
      res.peak_mag = best;
      res.peak_hyp = hyp_of[best_pos];
      res.peak_bin = best_bin;

      chip_samples = cfg.boc ? 4 : 2;
      begin
        bit found;
        found = 1'b0;
        for (int pos = 0; pos < count; pos++) begin
          int dh;
          dh = hyp_of[pos] - res.peak_hyp;
          if (dh < 0) dh = -dh;
          if (spms - dh < dh) dh = spms - dh;
          if (dh <= chip_samples) continue;
          for (int b = -40; b <= 40; b++) begin
            if (!found || cells[pos][b+40] > res.second_mag) begin
              found = 1'b1;
              res.second_mag = cells[pos][b+40];
              res.second_hyp = hyp_of[pos];
              res.second_bin = b;
            end
          end
        end
      end
      return res;
    endfunction
  endclass
endpackage
