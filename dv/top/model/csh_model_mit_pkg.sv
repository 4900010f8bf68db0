package csh_model_mit_pkg;

  // rounds from the pop of a sample to the round that presents it
  localparam int BAND_LATENCY = 34;
  // rounds from the pop to the read from the delay line
  localparam int LINE_DELAY = 32;
  localparam int NOTCHES = 4;

  typedef enum int {
    MitBypass = 0,
    MitBlank  = 1,
    MitNotch  = 2,
    MitHybrid = 3
  } mit_mode_e;

  typedef struct {
    bit  valid;
    byte i;
    byte q;
  } raw_sample_t;

  typedef struct {
    bit         valid;
    bit         blanked;
    logic [2:0] i;
    logic [2:0] q;
  } band_out_t;

  typedef struct {
    longint round;
    int     word;
    bit     lockout;
  } agc_event_t;

  // a host register write, placed at a point of the round in which it acts:
  // 0 before the detection, 1 before the floor update, 2 before the floor seed, 3 after it
  typedef enum int {
    SetFloor,
    SetDetect,
    SetGuard,
    SetRequant,
    SetAgc,
    SetAgcCtrl,
    // an AGC_CTRL, AGC_TARGET or LOCKOUT restart that meets the end of a window
    SetAgcCut,
    // the parts of a DETECT write, which reach a round by different slots
    SetLevels,
    SetShift,
    SetArm,
    SetDisarm
  } mit_setting_e;


  function automatic longint sat16(longint x);
    if (x > 32767) return 32767;
    if (x < -32768) return -32768;
    return x;
  endfunction

  function automatic int sgn(longint x);
    return (x > 0) ? 1 : ((x < 0) ? -1 : 0);
  endfunction

  function automatic int magnitude8(byte x);
    return (x < 0) ? -int'(x) : int'(x);
  endfunction

  // 3-bit code of a Q10.5 value against the REQUANT thresholds
  function automatic logic [2:0] requant_q5(longint v, int threshold[3]);
    longint size;
    int m;
    size = (v < 0) ? -v : v;
    m = 0;
    for (int t = 0; t < 3; t++) if (size >= longint'(threshold[t]) * 32) m++;
    return {logic'(v < 0), 2'(m)};
  endfunction

  // one coefficient bank of the mitigation unit
  class csh_mit_bank;
    int mode;
    int step;
    bit en[NOTCHES];
    bit adapt[NOTCHES];
    bit load[NOTCHES];
    int k[NOTCHES];
    int g[NOTCHES];

    function new();
      mode = MitBypass;
      step = 4;
      en = '{default: 1'b0};
      adapt = '{default: 1'b0};
      load = '{default: 1'b1};
      k = '{default: 0};
      g = '{default: 'h7E00};
    endfunction

    function csh_mit_bank copy();
      csh_mit_bank b = new();
      b.mode = mode; b.step = step; b.en = en; b.adapt = adapt; b.load = load; b.k = k; b.g = g;
      return b;
    endfunction

    function logic [31:0] ctrl_word();
      logic [31:0] w;
      w = 32'(mode & 3) | (32'(step & 15) << 4);
      for (int j = 0; j < NOTCHES; j++) begin
        w[8 + j] = en[j];
        w[12 + j] = adapt[j];
        w[16 + j] = load[j];
      end
      return w;
    endfunction
  endclass

  typedef struct {
    longint       round;
    int           point;
    mit_setting_e what;
    int           value[3];
    csh_mit_bank  bank;
    longint       index;
  } mit_write_t;

  // AGC statistic and loop of one band interface
  class csh_agc_model;
    bit     loop;
    int     window_log2;
    int     gain;
    int     target;
    int     limit;
    longint acc;
    int     word;
    longint s_all;
    longint s_in;
    longint n_in;
    longint n_p;
    longint taken;
    bit     cut;
    int     lockouts;
    int     windows;
    agc_event_t events[$];

    function new();
      loop = 1'b0;
      window_log2 = 12;
      gain = 16;
      target = 40;
      limit = 2048;
      acc = 'h20000;
      word = 'h20;
      lockouts = 0;
      windows = 0;
      restart();
    endfunction

    function void restart();
      s_all = 0;
      s_in = 0;
      n_in = 0;
      n_p = 0;
      taken = 0;
      cut = 1'b0;
    endfunction

    function void set_word(int w);
      word = w & 63;
      acc = longint'(word) <<< 12;
    endfunction

    // one valid sample; returns 1 with the floor seed when the window locks out
    function bit take(longint r, int envelope, bit flagged, bit can_lock, output int seed);
      bit lockout;
      longint s;
      longint n;
      longint e;
      seed = 0;
      s_all += envelope;
      if (flagged) begin
        n_p++;
      end else begin
        s_in += envelope;
        n_in++;
      end
      taken++;
      if (taken < (longint'(1) << window_log2)) return 1'b0;
      if (cut) begin
        restart();
        return 1'b0;
      end
      lockout = can_lock && (n_p > longint'(limit));
      if (lockout) begin
        seed = int'((s_all <<< 7) >>> window_log2);
        lockouts++;
        s = s_all;
        n = longint'(1) << window_log2;
      end else begin
        s = s_in;
        n = n_in;
      end
      e = (longint'(target) * n - s) >>> window_log2;
      if (loop) begin
        acc = acc + e * longint'(gain);
        if (acc < 0) acc = 0;
        if (acc > 'h3FFFF) acc = 'h3FFFF;
        word = int'(acc >>> 12) & 63;
      end
      windows++;
      events.push_back('{round: r, word: word, lockout: lockout});
      restart();
      return lockout;
    endfunction
  endclass

  // the path of one band from the pop to the round sample bus: requantizer and
  // padding on band A, mitigation on bands B and C, and the AGC statistic
  class csh_band_path;
    int           band;
    bit           has_mit;
    longint       next_round;
    int           threshold[3];

    // detection settings and state
    int           mult;
    int           full_level;
    int           shift;
    int           pre;
    int           post;
    int           floor_value;
    int           count_all;
    int           count_full;
    raw_sample_t  line[longint];
    bit           flag_pulse[longint];
    bit           flag_full[longint];

    // notches
    csh_mit_bank  live;
    csh_mit_bank  standby;
    bit           armed;
    longint       swap_index;
    bit           late;
    int           swaps;
    int           k_live[NOTCHES];
    longint       x1[NOTCHES][2];
    longint       x2[NOTCHES][2];
    longint       y1[NOTCHES][2];
    longint       y2[NOTCHES][2];

    // results and counters
    band_out_t    out[longint];
    int           mode_of[longint];
    longint       pulses;
    longint       blanked;
    longint       seeds;
    csh_agc_model agc;
    longint       floor_write_round[$];
    int           floor_write_value[$];
    mit_write_t   timed[$];
    // REQUANT follows the timed writes alone once one is placed
    bit           own_threshold;
    // floor after each point of a round, kept for the rounds a test asks for
    bit           keep_floor[longint];
    int           floor_at[longint][4];
    bit           floor_updated[longint];
    // the AGC integrator at the end of a round, kept for the rounds a test asks for
    bit           keep_acc[longint];
    longint       acc_at[longint];
    // rounds in which PULSES and BLANKED count, kept when a test asks
    bit           keep_counts;
    longint       pulse_rounds[$];
    longint       blanked_rounds[$];

    function new(int b, bit mitigated);
      band = b;
      has_mit = mitigated;
      next_round = 0;
      threshold = '{16, 32, 48};
      mult = 'h40;
      full_level = 127;
      shift = 8;
      pre = 16;
      post = 16;
      floor_value = 'h0800;
      count_all = 0;
      count_full = 0;
      live = new();
      standby = new();
      armed = 1'b0;
      swap_index = 0;
      late = 1'b0;
      swaps = 0;
      k_live = '{default: 0};
      for (int j = 0; j < NOTCHES; j++) begin
        for (int c = 0; c < 2; c++) begin
          x1[j][c] = 0;
          x2[j][c] = 0;
          y1[j][c] = 0;
          y2[j][c] = 0;
        end
      end
      pulses = 0;
      blanked = 0;
      seeds = 0;
      agc = new();
      own_threshold = 1'b0;
      keep_counts = 1'b0;
    endfunction

    // a host write that holds its new value from slot `slot` of round `round`, placed by
    // the requests-that-meet rules of the mitigation chapter and the band interface
    // chapter's Requantizer and AGC sections
    function void write_at(mit_setting_e what, longint round, int slot, int value[3]);
      mit_write_t w;
      w.what = what;
      w.value = value;
      w.round = round;
      w.point = 0;
      case (what)
        SetFloor: w.point = (slot == 0) ? 0 : ((slot <= 5) ? 1 : ((slot == 6) ? 2 : 3));
        SetDetect: begin
          // MULT and FULL by slot 0 reach the round's detection, SHIFT by slot 4 its update
          w.what = SetLevels;
          if (slot != 0) w.round = round + 1;
          place(w);
          w.what = SetShift;
          w.round = round;
          if (slot <= 4) w.point = 1;
          else w.round = round + 1;
        end
        SetGuard: if (slot > 2) w.round = round + 1;
        SetRequant: begin
          if (has_mit) begin
            // selected in slot 12 of the round after the delay-line read
            w.round = ((slot <= 12) ? round : round + 1) - 1;
            w.point = 3;
          end else if (slot > 1) begin
            w.round = round + 1;
          end
          own_threshold = 1'b1;
        end
        // the integrator takes the window's step at the end of slot 9
        SetAgc: if (slot >= 10) w.point = 3;
        // A restart by slot 4 comes before the round's sample joins the window. One in slot 5
        // meets the end of a window that the sample completes and wins, so that window
        // makes no update (no lockout either), and from slot 6 the update is made first.
        // Either way the round's sample joins no window.
        SetAgcCtrl: begin
          if (slot == 5) begin
            mit_write_t cut;
            cut = w;
            cut.what = SetAgcCut;
            place(cut);
          end
          if (slot >= 5) w.point = 3;
        end
        default: ;
      endcase
      place(w);
    endfunction

    // SWAP.ARM written to act in slot `slot` of round `round`, with the standby bank and
    // SWAP_INDEX written earlier; the swap decision of slot 2 sees an ARM that acts by slot 2
    function void arm_at(csh_mit_bank b, longint index, longint round, int slot);
      mit_write_t w;
      w.what = SetArm;
      w.round = (slot <= 2) ? round : round + 1;
      w.point = 0;
      w.bank = b.copy();
      w.index = index;
      place(w);
    endfunction

    // SWAP.ARM cleared to act in slot `slot` of round `round`: by slot 2 it disarms before
    // the decision of that round, and from slot 3 a swap decided there completes
    function void disarm_at(longint round, int slot);
      mit_write_t w;
      w.what = SetDisarm;
      w.round = (slot <= 2) ? round : round + 1;
      w.point = 0;
      place(w);
    endfunction

    function void place(mit_write_t w);
      if (w.round < next_round) begin
        $fatal(1, "band %0d: a write for round %0d comes after the model ran it", band, w.round);
      end
      timed.push_back(w);
    endfunction

    // writes due at a point of round r, in the order they were made
    function void apply_due(longint r, int point);
      int k;
      k = 0;
      while (k < timed.size()) begin
        if (timed[k].round < r || (timed[k].round == r && timed[k].point <= point)) begin
          mit_write_t w;
          w = timed[k];
          timed.delete(k);
          case (w.what)
            SetFloor: floor_value = w.value[0] & 'hFFFF;
            SetLevels: begin
              mult = w.value[0] & 255;
              full_level = (w.value[0] >> 8) & 255;
            end
            SetShift: shift = (w.value[0] >> 16) & 15;
            SetGuard: begin
              pre = w.value[0] & 31;
              post = (w.value[0] >> 8) & 255;
            end
            SetAgc: agc.set_word(w.value[0]);
            SetArm: arm(w.bank, w.index);
            SetDisarm: armed = 1'b0;
            SetAgcCut: agc.cut = 1'b1;
            SetAgcCtrl: begin
              agc.loop = (w.value[0] & 1) != 0;
              agc.window_log2 = (w.value[0] >> 8) & 15;
              agc.gain = (w.value[0] >> 16) & 255;
              agc.restart();
            end
            default: threshold = '{w.value[0], w.value[1], w.value[2]};
          endcase
        end else begin
          k++;
        end
      end
      if (keep_floor.exists(r)) floor_at[r][point] = floor_value;
      if (point == 3 && keep_acc.exists(r)) acc_at[r] = agc.acc;
    endfunction

    // a host FLOOR write in round r; tests place it where no valid sample meets it
    function void write_floor(longint r, int value);
      floor_write_round.push_back(r);
      floor_write_value.push_back(value);
    endfunction

    // the host arms a swap of the standby bank at sample index
    function void arm(csh_mit_bank bank, longint index);
      standby = bank.copy();
      swap_index = index;
      armed = 1'b1;
    endfunction

    // round r: the sample popped in r (index r + BAND_LATENCY) and the sample read
    // from the delay line (index r + 2)
    function void step(raw_sample_t popped);
      longint r;
      longint fresh;
      longint m;
      r = next_round;
      fresh = r + BAND_LATENCY;
      next_round++;
      // a host FLOOR write counts from the round after its own
      while (floor_write_round.size() > 0 && floor_write_round[0] < r) begin
        void'(floor_write_round.pop_front());
        floor_value = floor_write_value.pop_front() & 'hFFFF;
      end
      apply_due(r, 0);
      if (!has_mit) begin
        band_out_t o;
        int seed;
        o.valid = popped.valid;
        o.blanked = 1'b0;
        o.i = popped.valid ? requant_q5(longint'(popped.i) * 32, threshold) : 3'd0;
        o.q = popped.valid ? requant_q5(longint'(popped.q) * 32, threshold) : 3'd0;
        out[fresh] = o;
        if (popped.valid) begin
          void'(agc.take(r, magnitude8(popped.i) + magnitude8(popped.q), 1'b0, 1'b0, seed));
        end
        apply_due(r, 3);
        return;
      end
      detect(fresh, popped);
      apply_due(r, 1);
      m = r + 2;
      delayed(r, m);
    endfunction

    function void detect(longint n, raw_sample_t s);
      int envelope;
      bit full;
      bit hit;
      int guard;
      envelope = magnitude8(s.i) + magnitude8(s.q);
      full = s.valid && (magnitude8(s.i) >= full_level || magnitude8(s.q) >= full_level);
      hit = s.valid && ((longint'(envelope) <<< 11) > longint'(floor_value) * longint'(mult) || full);
      guard = (pre + post) & 511;
      flag_pulse[n] = hit || count_all != 0;
      flag_full[n] = full || count_full != 0;
      if (hit) count_all = guard;
      else if (count_all != 0) count_all--;
      if (full) count_full = guard;
      else if (count_full != 0) count_full--;
      line[n] = s;
    endfunction

    function void delayed(longint r, longint m);
      raw_sample_t s;
      bit pulse;
      bit full;
      int envelope;
      int seed;
      band_out_t o;
      longint v[2];
      longint y_pre[NOTCHES][2];
      longint s2_keep[NOTCHES][2];
      bit allow;
      if (line.exists(m)) s = line[m];
      else s = '{valid: 1'b0, i: 0, q: 0};
      pulse = flag_pulse.exists(m + pre) ? flag_pulse[m + pre] : 1'b0;
      full = flag_full.exists(m + pre) ? flag_full[m + pre] : 1'b0;
      if (!s.valid) begin
        pulse = 1'b0;
        full = 1'b0;
      end
      envelope = magnitude8(s.i) + magnitude8(s.q);
      if (s.valid && pulse) begin
        pulses++;
        if (keep_counts) pulse_rounds.push_back(r);
      end

      // floor update, then the AGC window and its seed
      if (s.valid && !pulse) begin
        longint diff;
        diff = (longint'(envelope) <<< 7) - longint'(floor_value);
        floor_value = int'(longint'(floor_value) + (diff >>> shift)) & 'hFFFF;
        if (keep_floor.exists(r)) floor_updated[r] = 1'b1;
      end
      apply_due(r, 2);
      if (s.valid) begin
        if (agc.take(r, envelope, pulse, 1'b1, seed)) begin
          floor_value = seed & 'hFFFF;
          seeds++;
        end
      end
      apply_due(r, 3);

      // swap decision for the sample entering the notches
      if (armed && (m - swap_index) >= 0) begin
        late = (m != swap_index);
        live.mode = standby.mode;
        live.step = standby.step;
        live.en = standby.en;
        live.adapt = standby.adapt;
        live.g = standby.g;
        for (int j = 0; j < NOTCHES; j++) if (standby.load[j]) k_live[j] = standby.k[j];
        live.k = k_live;
        armed = 1'b0;
        swaps++;
      end
      mode_of[m] = live.mode;

      // notch cascade, I and Q with their own state
      v[0] = (s.valid && !(live.mode == MitHybrid && full)) ? longint'(s.i) * 32 : 0;
      v[1] = (s.valid && !(live.mode == MitHybrid && full)) ? longint'(s.q) * 32 : 0;
      for (int j = 0; j < NOTCHES; j++) begin
        for (int c = 0; c < 2; c++) begin
          longint x;
          longint s1;
          longint s2;
          longint t;
          longint y;
          longint o_val;
          x = v[c];
          s1 = sat16(x + x2[j][c] - 2 * y2[j][c]);
          s2 = sat16(x1[j][c] - y1[j][c]);
          t = longint'(live.g[j]) * s1 + 2 * longint'(k_live[j]) * s2;
          y = sat16((t >>> 15) + y2[j][c] + longint'(t[14]));
          o_val = live.en[j] ? y : x;
          x2[j][c] = x1[j][c];
          x1[j][c] = x;
          y2[j][c] = y1[j][c];
          y1[j][c] = o_val;
          y_pre[j][c] = y;
          s2_keep[j][c] = s2;
          v[c] = o_val;
        end
        allow = (live.mode == MitNotch && s.valid) ||
                (live.mode == MitHybrid && s.valid && pulse && !full);
        if (live.en[j] && live.adapt[j] && allow) begin
          longint delta;
          delta = longint'(sgn(y_pre[j][0]) * sgn(s2_keep[j][0]) + sgn(y_pre[j][1]) * sgn(s2_keep[j][1]));
          k_live[j] = int'(sat16(longint'(k_live[j]) - (delta <<< live.step)));
        end
      end
      live.k = k_live;

      // output select, blanking and requantizer
      o.valid = s.valid;
      o.blanked = 1'b0;
      o.i = 3'd0;
      o.q = 3'd0;
      if (s.valid) begin
        longint vi;
        longint vq;
        bit use_notch;
        use_notch = (live.mode == MitNotch) || (live.mode == MitHybrid && pulse);
        vi = use_notch ? v[0] : longint'(s.i) * 32;
        vq = use_notch ? v[1] : longint'(s.q) * 32;
        if ((live.mode == MitBlank && pulse) || (live.mode == MitHybrid && full)) begin
          o.blanked = 1'b1;
          blanked++;
          if (keep_counts) blanked_rounds.push_back(r + 1);
        end else begin
          o.i = requant_q5(vi, threshold);
          o.q = requant_q5(vq, threshold);
        end
      end
      out[m] = o;
      line.delete(m);
      flag_pulse.delete(m - 512);
      flag_full.delete(m - 512);
    endfunction

    // sample presented in round index, after its processing round has run
    function band_out_t take(longint index);
      band_out_t o;
      if (out.exists(index)) begin
        o = out[index];
        out.delete(index);
      end else begin
        o = '{valid: 1'b0, blanked: 1'b0, i: 3'd0, q: 3'd0};
      end
      return o;
    endfunction
  endclass

endpackage
