package csh_band_if_pkg;

  localparam int unsigned AGC_W = 6;
  localparam int unsigned LIMIT_W = 8;
  localparam int unsigned SLIP_W = 16;
  localparam int unsigned WINDOW_W = 16;
  localparam int unsigned MAG_SUM_W = 25;
  localparam int unsigned POW_SUM_W = 32;
  localparam int unsigned FULL_SUM_W = 17;

  // agc loop
  localparam int unsigned AGC_LOG_W = 4;
  localparam int unsigned AGC_TARGET_W = 9;
  localparam int unsigned AGC_GAIN_W = 8;
  localparam int unsigned AGC_FRAC_W = 12;
  localparam int unsigned AGC_ACC_W = AGC_W + AGC_FRAC_W;
  localparam int unsigned LOCK_LIMIT_W = 16;
  localparam int unsigned AGC_COUNT_W = 17;
  localparam int unsigned AGC_SUM_W = 24;
  localparam int unsigned ENV_W = 9;
  // noise floor, unsigned with FLOOR_FRAC_W fraction bits
  localparam int unsigned FLOOR_W = 16;
  localparam int unsigned FLOOR_FRAC_W = 7;

  // rounds from the pop of an entry to the round that presents it, on every band
  localparam int unsigned BAND_LATENCY = 34;

  typedef struct packed {
    logic [7:0] i;
    logic [7:0] q;
  } iq_t;

  // 8-bit sample of a round, handed to mitigation
  typedef struct packed {
    logic valid;
    iq_t  iq;
  } sample8_t;

  // sample of the agc statistic with its pulse flag
  typedef struct packed {
    logic valid;
    logic pulse;
    iq_t  iq;
  } agc_sample_t;

  typedef struct packed {
    logic                    loop;
    logic [AGC_LOG_W-1:0]    window_log2;
    logic [AGC_TARGET_W-1:0] target;
    logic [AGC_GAIN_W-1:0]   gain;
    logic [LOCK_LIMIT_W-1:0] lock_limit;
  } agc_cfg_t;

  function automatic logic [7:0] magnitude(logic [7:0] x);
    return x[7] ? 8'(-x) : x;
  endfunction

  // |I| + |Q|, with |-128| = 128
  function automatic logic [ENV_W-1:0] envelope(iq_t s);
    logic [ENV_W-1:0] mag_i;
    logic [ENV_W-1:0] mag_q;
    mag_i = s.i[7] ? ENV_W'(-$signed({s.i[7], s.i})) : ENV_W'(s.i);
    mag_q = s.q[7] ? ENV_W'(-$signed({s.q[7], s.q})) : ENV_W'(s.q);
    return mag_i + mag_q;
  endfunction

endpackage
