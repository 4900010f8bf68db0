package csh_loop_pkg;

  import csh_pkg::*;

  // datapath widths
  localparam int unsigned SUM_W = 16;
  localparam int unsigned CORDIC_W = 20;
  localparam int unsigned ANGLE_W = 20;
  localparam int unsigned CORDIC_ITERS = 16;
  localparam int unsigned ERR_W = 16;
  localparam int unsigned MAG_W = 20;
  localparam int unsigned INT_W = 48;
  localparam int unsigned TERM_W = 32;
  localparam int unsigned AID_W = 16;
  localparam int unsigned AID_SHIFT = 22;
  localparam int unsigned BUMP_W = 9;
  localparam int unsigned BUMP_COUNT_W = 8;

  // coefficient sets
  localparam int unsigned COEF_MANT_W = 16;
  localparam int unsigned COEF_SHIFT_W = 5;
  localparam int unsigned COEFS = 7;
  localparam int unsigned SETS = 4;
  localparam int unsigned SET_W = 2;

  // pipeline latencies in cycles
  localparam int unsigned CORDIC_LAT = CORDIC_ITERS + 1;
  localparam int unsigned NORM_LAT = 2;
  localparam int unsigned MUL_LAT = 2;
  localparam int unsigned ADD_LAT = 2;
  localparam int unsigned RECIP_LAT = 4 + 3 * MUL_LAT + 2;
  localparam int unsigned FLL_PRE_LAT = 1 + MUL_LAT + ADD_LAT;
  // one cycle over the code path, so that the filter's RAM reads stay off the issue slots
  localparam int unsigned DISC_LAT = CORDIC_LAT + RECIP_LAT + 1;
  localparam int unsigned AID_LAT = MUL_LAT + 2;
  localparam int unsigned TERM_LAT = 2 + MUL_LAT;
  localparam int unsigned FILTER_LAT = TERM_LAT + 3 * ADD_LAT + AID_LAT + ADD_LAT;
  localparam int unsigned ISSUE_TO_DISC = 2;
  localparam int unsigned ISSUE_TO_FILTER = ISSUE_TO_DISC + DISC_LAT;
  localparam int unsigned ISSUE_TO_DONE = ISSUE_TO_FILTER + FILTER_LAT;

  // rounds kept free for the update arbiter and the lane
  localparam int unsigned LATE_MARGIN = 16;
  localparam logic signed [31:0] HALF_CHIP_SLEW = 32'sh0080_0000;

  typedef enum logic [1:0] {
    CarrOpen   = 2'd0,
    CarrPll    = 2'd1,
    CarrFllPll = 2'd2,
    CarrFll    = 2'd3
  } carr_mode_e;

  typedef enum int unsigned {
    CoefK1  = 0,
    CoefK2  = 1,
    CoefK3  = 2,
    CoefKf1 = 3,
    CoefKf2 = 4,
    CoefKc1 = 5,
    CoefKc2 = 6
  } coef_e;

  // low bits of the period count kept per channel, enough for 20-period dumps
  localparam int unsigned PERIOD_LOW_W = 8;

  // per-channel control register
  typedef struct packed {
    logic                    long_en;
    logic [SET_W-1:0]        long_set;
    logic [BUMP_COUNT_W-1:0] bump_count;
    logic                    rsvd;
    logic [SET_W-1:0]        set;
    logic                    costas;
    logic                    code_en;
    carr_mode_e              carr_mode;
    logic                    enable;
  } loop_ctrl_t;

  localparam int unsigned CTRL_W = $bits(loop_ctrl_t);

  typedef struct packed {
    logic [COEF_SHIFT_W-1:0] shift;
    logic [COEF_MANT_W-1:0]  mant;
  } coef_t;

  localparam int unsigned COEF_W = $bits(coef_t);

  typedef coef_t [COEFS-1:0] coef_set_t;

  typedef struct packed {
    logic signed [SUM_W-1:0] i;
    logic signed [SUM_W-1:0] q;
  } sum16_t;

  typedef sum16_t [TAPS-1:0] sums_t;

  // input queue entry, sums already normalized
  typedef struct packed {
    chan_t                   chan;
    gen_t                    gen;
    index_t                  index;
    dump_flags_t             flags;
    logic [PERIOD_LOW_W-1:0] period_low;
    logic [NCO_W-1:0]        carr_freq;
    logic [NCO_W-1:0]        code_freq;
    sum16_t [TAPS-1:0]       sums;
  } loop_job_t;

  // period count of a channel's last dump, valid when that dump found the channel enabled
  typedef struct packed {
    logic                    valid;
    logic [PERIOD_LOW_W-1:0] count;
  } loop_period_t;

  // per-channel loop state, read at issue
  typedef struct packed {
    sum16_t                   prev;
    logic                     prev_valid;
    logic signed [BUMP_W-1:0] bump;
  } loop_track_t;

  // per-channel integrators, read by the loop filter
  typedef struct packed {
    logic signed [INT_W-1:0] acc_a;
    logic signed [INT_W-1:0] acc_f;
    logic signed [INT_W-1:0] acc_c;
  } loop_int_t;

  // output queue entry
  typedef struct packed {
    chan_t            chan;
    gen_t             gen;
    index_t           apply_index;
    index_t           late_index;
    logic             carr_vld;
    logic [NCO_W-1:0] carr_freq;
    logic             code_vld;
    logic [NCO_W-1:0] code_freq;
    logic             slew_vld;
    logic             slew_neg;
  } loop_upd_t;

endpackage
