package csh_dump_mgr_pkg;

  import csh_pkg::*;

  // longest integration that INTCFG accepts, in code periods
  localparam int unsigned MAX_PERIODS = 20;

  typedef struct packed {
    logic                 enable;
    logic [PERIODS_W-1:0] periods_m1;
    logic [PERIODS_W-1:0] phase;
  } intcfg_t;

  // synchronization settings of one channel
  localparam int unsigned CONFIRM_W = 4;
  localparam int unsigned LOSS_W = 4;
  localparam int unsigned BITS_W = 6;
  localparam int unsigned HIST_W = 6;
  localparam int unsigned MAX_BIT_PERIODS = 20;
  localparam int unsigned SEC_WORDS = SEC_W / 32;

  // a synced channel in a data mode re-checks its sync after this many long dumps without a check
  localparam int unsigned VERIFY_DUMPS = 8;
  localparam int unsigned VERIFY_W = $clog2(VERIFY_DUMPS);

  typedef enum logic [1:0] {
    SyncOff       = 2'd0,
    SyncSecondary = 2'd1,
    SyncBit       = 2'd2
  } sync_mode_e;

  typedef struct packed {
    logic [HIST_W-1:0]    thresh;
    logic [BITS_W-1:0]    bits;
    logic [LOSS_W-1:0]    loss;
    logic [SEC_IDX_W-1:0] len_m1;
    logic [CONFIRM_W-1:0] confirm;
    logic                 data;
    sync_mode_e           mode;
  } synccfg_t;

  // per-channel synchronization state; the bit histogram shares the candidate masks
  typedef struct packed {
    gen_t                 gen;
    logic [7:0]           prev_period;
    logic                 known;
    logic [SEC_IDX_W-1:0] gen_next;
    logic                 align_pending;
    logic [SEC_IDX_W-1:0] align_index;
    logic                 synced;
    logic                 pol;
    logic [SEC_IDX_W-1:0] pos_next;
    logic [CONFIRM_W-1:0] count;
    logic                 verify;
    logic [VERIFY_W-1:0]  unchecked;
    logic                 prev_valid;
    logic                 prev_sign;
    logic [BITS_W-1:0]    rounds;
    logic [SEC_W-1:0]     pos_mask;
    logic [SEC_W-1:0]     neg_mask;
  } sync_state_t;

  // what the integration control needs from synchronization, per dump
  typedef struct packed {
    logic                 on;
    logic                 synced;
    logic                 verify;
    logic                 cycle_end;
    logic                 sec_post;
    logic [SEC_IDX_W-1:0] sec_index;
  } sync_result_t;

endpackage
