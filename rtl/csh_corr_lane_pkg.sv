package csh_corr_lane_pkg;

  import csh_pkg::*;

  // pipeline depth: a pass is read in cycle 0 and written back in cycle LANE_WB
  localparam int unsigned LANE_WB = 11;

  // the code generator request carries the code advance of the pass, known in stage 6
  localparam int unsigned REQ_STAGE = 6;

  // the NCO state is written back as soon as the advance is known, a stage after the request
  localparam int unsigned NCO_WB_STAGE = REQ_STAGE + 1;
  localparam int unsigned RSP_STAGE = REQ_STAGE + CODEGEN_LAT;

  // code RAM, one page of 8,192 chips per slot in words of 32 chips, chip 32k+i in bit i of word k
  localparam int unsigned CODE_MEM_CHIPS = 8192;
  localparam int unsigned CODE_WORD_CHIPS = 32;
  localparam int unsigned CODE_WORDS = CODE_MEM_CHIPS / CODE_WORD_CHIPS;
  localparam int unsigned CODE_BIT_W = $clog2(CODE_WORD_CHIPS);
  localparam int unsigned CODE_WORD_W = $clog2(CODE_WORDS);
  localparam int unsigned CODE_RAM_ADDR_W = SLOT_W + CODE_WORD_W;

  // the code RAM cycle of a slot is the cycle in which the generator's stage 1 holds it
  localparam int unsigned CODE_RAM_STAGE = REQ_STAGE + 1;

  typedef logic [CODE_WORD_W-1:0] code_word_t;
  typedef logic [CODE_WORD_CHIPS-1:0] code_chips_t;

  // carrier and code slew records
  localparam int unsigned SLEW_W = 32;

  // code slew remainder, signed, in units of 2^-32 chip
  localparam int unsigned SLEW_REM_W = 40;
  localparam int unsigned SLEW_EXTRA_MAX_LOG2 = 30;

  // shortest code period in samples that code words and code slews may give, the commit bound
  localparam int unsigned MIN_CODE_PERIOD = 255;

  // carrier table entries are signed values in -15..15
  localparam int unsigned TRIG_W = 5;
  localparam int unsigned TRIG_ADDR_W = 6;

  // wiped-off sample, |Iw| and |Qw| are at most 210
  localparam int unsigned WIPE_W = 9;

  localparam int unsigned INDEX_HALF_W = INDEX_W / 2;

  // Index compares work on three 16-bit parts, so that no 48-bit carry chain is needed.
  localparam int unsigned INDEX_PART_W = INDEX_W / 3;

  // a - b < 0 as a 48-bit two's complement difference; a borrow into the high part flips its
  // sign only when the bits below the sign are zero
  function automatic logic index_before(index_t a, index_t b);
    logic [INDEX_PART_W-1:0] high;
    logic                    borrow;
    high = a[INDEX_W-1:2*INDEX_PART_W] - b[INDEX_W-1:2*INDEX_PART_W];
    borrow = a[2*INDEX_PART_W-1:INDEX_PART_W] < b[2*INDEX_PART_W-1:INDEX_PART_W]
        || (a[2*INDEX_PART_W-1:INDEX_PART_W] == b[2*INDEX_PART_W-1:INDEX_PART_W]
            && a[INDEX_PART_W-1:0] < b[INDEX_PART_W-1:0]);
    return high[INDEX_PART_W-1] ^ (borrow && high[INDEX_PART_W-2:0] == '0);
  endfunction

  // a + 1, wrapping at 2^48, with each part incremented by the all-ones test of the parts below
  function automatic index_t index_next(index_t a);
    logic low_ones;
    logic mid_ones;
    low_ones = a[INDEX_PART_W-1:0] == '1;
    mid_ones = a[2*INDEX_PART_W-1:INDEX_PART_W] == '1;
    return {
      a[INDEX_W-1:2*INDEX_PART_W] + INDEX_PART_W'(low_ones && mid_ones),
      a[2*INDEX_PART_W-1:INDEX_PART_W] + INDEX_PART_W'(low_ones),
      a[INDEX_PART_W-1:0] + INDEX_PART_W'(1)
    };
  endfunction

  // the reseed generation trails the generation by at most this much
  localparam int unsigned RESEED_LAG_MAX = 64;

  localparam int unsigned UPD_GROUPS = 5;

  // Write tags count the records of a slot and group modulo 16. A pass compares the tag it read
  // at its head with the current one up to 10 cycles later, so one write a cycle never wraps it.
  localparam int unsigned UPD_TAG_W = 4;

  typedef enum int unsigned {
    GrpFreq   = 0,
    GrpCodeSl = 1,
    GrpCarrSl = 2,
    GrpStatus = 3,
    GrpIntCtl = 4
  } upd_group_e;

  // lane part of one configuration bank
  typedef struct packed {
    logic [BAND_W-1:0] band;
    logic              disable_ch;
    logic              load_freq;
    logic              loop_reset;
    logic [NCO_W-1:0]  carr_freq;
    logic [NCO_W-1:0]  code_freq;
    index_t            start_index;
    logic [CHIP_W-1:0] start_chip;
    logic [NCO_W-1:0]  start_frac;
    logic [CHIP_W-1:0] len_m1;
  } lane_bank_t;

  // per-slot control, held in flops
  typedef struct packed {
    chan_state_e state;
    gen_t        gen;
    logic        arm;
    logic        bank;
    logic        dnow;
  } slot_ctl_t;

  // live NCO state
  typedef struct packed {
    logic [31:0]      carr_cycles;
    logic [NCO_W-1:0] carr_frac;
    logic [NCO_W-1:0] carr_freq;
    logic [NCO_W-1:0] code_freq;
  } carr_state_t;

  typedef struct packed {
    logic [CHIP_W-1:0]            chip;
    logic [NCO_W-1:0]             code_frac;
    logic signed [SLEW_REM_W-1:0] slew_rem;
  } code_state_t;

  // NCO results of a pass
  typedef struct packed {
    logic [31:0]                  carr_cycles;
    logic [NCO_W-1:0]             carr_frac;
    logic [CHIP_W-1:0]            chip;
    logic [NCO_W-1:0]             code_frac;
    logic signed [SLEW_REM_W-1:0] slew_rem;
    logic                         slew_busy;
    logic                         advance;
    logic                         wrap;
  } nco_out_t;

  typedef struct packed {
    logic late_start;
    logic slew_active;
    logic band_fault;
    logic late_update;
    logic discarded;
  } meas_events_t;

  // integration, loop and measurement state
  typedef struct packed {
    logic [DUMP_LEN_W-1:0] samples;
    logic [PERIODS_W-1:0]  periods;
    logic [PERIODS_W-1:0]  int_periods;
    logic                  invalid;
    logic                  slew;
    logic                  first;
    logic [31:0]           period_count;
    gen_t                  reseed_gen;
    logic                  reseed;
    logic [CN0_W-1:0]      cn0;
    lock_t                 lock;
    logic [31:0]           blanked;
    logic [SLEW_CNT_W-1:0] slew_count;
    meas_events_t          events;
  } misc_state_t;

  // pending update records, one per field group
  typedef struct packed {
    index_t apply_index;
    gen_t   gen;
    logic   host;
  } upd_meta_t;

  typedef struct packed {
    upd_meta_t        meta;
    logic             carr_freq_vld;
    logic [NCO_W-1:0] carr_freq;
    logic             code_freq_vld;
    logic [NCO_W-1:0] code_freq;
  } upd_freq_t;

  // a slew as a pass applies it, count is the number of records in it
  typedef struct packed {
    logic [SLEW_W-1:0]     slew;
    logic [SLEW_CNT_W-1:0] count;
  } upd_slew_t;

  // part of a waiting slew, its sum held in carry-save form so that adding a record needs no
  // carry chain
  typedef struct packed {
    logic [SLEW_W-1:0]     partial;
    logic [SLEW_W-1:0]     carry;
    logic [SLEW_CNT_W-1:0] count;
  } slew_part_t;

  // a waiting slew, host and loop records summed apart. Loop records of the reseed generation
  // they were judged against form the base part, newer ones the ahead part, which keeps the
  // generation of its oldest record
  typedef struct packed {
    index_t     apply_index;
    gen_t       base_gen;
    gen_t       ahead_gen;
    slew_part_t host;
    slew_part_t base;
    slew_part_t ahead;
  } slew_wait_t;

  // a slew record taken for the slot of a pass between its head read and its take, with the
  // part it joined
  typedef struct packed {
    logic              host;
    logic              base;
    logic              ahead;
    logic [SLEW_W-1:0] value;
  } slew_taken_t;

  typedef struct packed {
    upd_meta_t        meta;
    logic             cn0_vld;
    logic [CN0_W-1:0] cn0;
    logic             lock_vld;
    lock_t            lock;
  } upd_status_t;

  typedef struct packed {
    upd_meta_t            meta;
    logic                 int_vld;
    logic [PERIODS_W-1:0] int_periods;
    logic                 sec_vld;
    logic [SEC_IDX_W-1:0] sec_index;
  } upd_intctl_t;

  // outcome of the pending records at one pass
  typedef struct packed {
    logic        freq_apply;
    upd_freq_t   freq;
    logic        code_slew_apply;
    upd_slew_t   code_slew;
    logic        carr_slew_apply;
    upd_slew_t   carr_slew;
    logic        status_apply;
    upd_status_t status;
    logic        intctl_ready;
    upd_intctl_t intctl;
    logic        discarded;
    logic        late;
    logic        refused;
  } upd_outcome_t;

  // values of the dump record the pass decides on, the sums join at write-back
  typedef struct packed {
    chan_t                 chan;
    gen_t                  gen;
    index_t                index;
    logic [DUMP_LEN_W-1:0] samples;
    dump_flags_t           flags;
    logic [31:0]           period_count;
    logic [NCO_W-1:0]      carr_freq;
    logic [NCO_W-1:0]      code_freq;
  } dump_head_t;

  // everything a pass carries from its head to its write-back
  typedef struct packed {
    logic                  valid;
    slot_t                 slot;
    index_t                index;
    logic                  meas;
    slot_ctl_t             ctl;
    logic [BAND_W-1:0]     active_band;
    logic [CHIP_W-1:0]     active_len_m1;
    lane_bank_t            standby;
    carr_state_t           carr;
    code_state_t           code;
    misc_state_t           misc;
    logic                  start_reached;
    logic                  start_passed;
    logic [INDEX_HALF_W:0] next_index_lo;
    logic                  start;
    logic                  start_run;
    logic                  late_start;
    logic                  running;
    logic                  tracking;
    logic                  sample_valid;
    logic                  sample_blanked;
    logic [NCO_W-1:0]      carr_freq;
    logic [NCO_W-1:0]      code_freq;
    upd_outcome_t          upd;
    logic                  sec_align;
    nco_out_t              nco;
    logic [31:0]           period_count_inc;
    logic [DUMP_LEN_W-1:0] samples_inc;
    logic [PERIODS_W-1:0]  periods_inc;
    logic [31:0]           blanked_inc;
    logic [SLEW_CNT_W-1:0] slew_count_inc;
    gen_t                  gen_inc;
    gen_t                  reseed_gen_inc;
    logic                  reseed_lag_full;
    // write-back
    chan_state_e           wb_state;
    gen_t                  wb_gen;
    logic                  wb_flip;
    logic                  wb_arm_clear;
    logic                  wb_dnow_clear;
    misc_state_t           wb_misc;
    logic                  acc_keep;
    logic                  dump;
    dump_head_t            dump_head;
    meas_events_t          events;
  } pass_t;

endpackage
