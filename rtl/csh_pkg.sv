package csh_pkg;

  // build sizes
  localparam int unsigned SLOTS = 14;
  localparam int unsigned MAX_BANDS = 3;
  localparam int unsigned MAX_LANES = 6;
  localparam int unsigned MAX_CHANNELS = MAX_LANES * SLOTS;

  function automatic int unsigned build_bands(bit is_large);
    return is_large ? 3 : 2;
  endfunction

  function automatic int unsigned build_lanes(bit is_large);
    return is_large ? 6 : 2;
  endfunction

  function automatic int unsigned build_mac_lanes(bit is_large);
    return is_large ? 1024 : 256;
  endfunction

  function automatic int unsigned build_fft_pipes(bit is_large);
    return is_large ? 4 : 1;
  endfunction

  // common widths
  localparam int unsigned INDEX_W = 48;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned CHAN_W = 7;
  localparam int unsigned GEN_W = 8;
  localparam int unsigned BAND_W = 2;
  localparam int unsigned NCO_W = 32;
  localparam int unsigned ACC_W = 32;
  localparam int unsigned CHIP_W = 14;
  localparam int unsigned LFSR_W = 25;
  localparam int unsigned LFSR_LEN_W = 5;
  localparam int unsigned SEC_W = 128;
  localparam int unsigned SEC_IDX_W = 7;
  localparam int unsigned TAPS = 5;
  localparam int unsigned TAP_OFF_W = 10;
  localparam int unsigned TAP_FRAC_W = 8;
  localparam int unsigned PERIODS_W = 5;
  localparam int unsigned DUMP_LEN_W = 20;
  localparam int unsigned CN0_W = 16;
  localparam int unsigned SLEW_CNT_W = 8;

  // loop results apply this many rounds after the dump sample
  localparam int unsigned T_APPLY = 256;

  // register space
  localparam int unsigned REG_ADDR_W = 20;
  localparam int unsigned REG_DATA_W = 32;

  // ring master
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_ID_W = 4;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [CHAN_W-1:0] chan_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [GEN_W-1:0] gen_t;

  // round sample bus, one per band: value = (q.sign ? -1 : 1) * (2 * mag + 1)
  typedef struct packed {
    logic       valid;
    logic       blanked;
    logic [2:0] i;
    logic [2:0] q;
  } sample3_t;

  // time base broadcast
  typedef struct packed {
    index_t index;
    slot_t  slot;
    logic   start;
    logic   meas_epoch;
  } round_t;

  typedef enum logic [1:0] {
    ChIdle     = 2'd0,
    ChArmed    = 2'd1,
    ChPreroll  = 2'd2,
    ChTracking = 2'd3
  } chan_state_e;

  typedef enum logic [2:0] {
    TapVe = 3'd0,
    TapE  = 3'd1,
    TapP  = 3'd2,
    TapL  = 3'd3,
    TapVl = 3'd4
  } tap_e;

  typedef enum logic {
    CodeLfsr   = 1'b0,
    CodeMemory = 1'b1
  } code_src_e;

  typedef struct packed {
    logic                  galois;
    logic [LFSR_LEN_W-1:0] len_m1;
    logic [LFSR_W-1:0]     taps;
    logic [LFSR_W-1:0]     out_mask;
    logic [LFSR_W-1:0]     init0;
    logic [LFSR_W-1:0]     init1;
  } lfsr_cfg_t;

  // code part of a configuration bank, held by the code generator
  typedef struct packed {
    code_src_e                         src;
    lfsr_cfg_t [1:0]                   lfsr;
    logic [CHIP_W-1:0]                 len_m1;
    logic                              seg_en;
    logic [CHIP_W-1:0]                 seg_chip;
    logic                              sec_en;
    logic [SEC_IDX_W-1:0]              sec_len_m1;
    logic [SEC_W-1:0]                  sec_code;
    logic                              boc;
    logic [TAPS-1:0][TAP_OFF_W-1:0]    tap_off;
  } code_cfg_t;

  // one configuration bank of a channel
  typedef struct packed {
    code_cfg_t         code;
    logic [BAND_W-1:0] band;
    logic              disable_ch;
    logic              load_freq;
    logic              loop_reset;
    logic [NCO_W-1:0]  carr_freq;
    logic [NCO_W-1:0]  code_freq;
    index_t            start_index;
    logic [CHIP_W-1:0] start_chip;
    logic [NCO_W-1:0]  start_frac;
  } chan_cfg_t;

  typedef enum logic {
    CmdCommit     = 1'b0,
    CmdDisableNow = 1'b1
  } commit_cmd_e;

  typedef struct packed {
    slot_t       slot;
    commit_cmd_e cmd;
    chan_cfg_t   cfg;
  } commit_req_t;

  // per-slot status from a lane
  typedef struct packed {
    chan_state_e state;
    gen_t        gen;
    logic        commit_pending;
  } slot_status_t;

  // lane events, one-cycle pulses
  typedef struct packed {
    logic late_start;
    logic dump_overflow;
    logic discarded;
    logic late_update;
    logic refused;
  } lane_event_t;

  // code generator response follows its request by exactly this many cycles
  localparam int unsigned CODEGEN_LAT = 3;

  // code generator interface, one request per lane cycle
  typedef struct packed {
    slot_t                 slot;
    logic                  bank;
    logic                  advance;
    logic                  epoch;
    logic                  start;
    logic                  reseed;
    logic                  align;
    logic [SEC_IDX_W-1:0]  sec_index;
    logic [CHIP_W-1:0]     chip;
    logic [TAP_FRAC_W-1:0] frac;
  } codegen_req_t;

  typedef struct packed {
    logic on;
    logic neg;
  } tap_val_t;

  typedef struct packed {
    slot_t                 slot;
    tap_val_t [TAPS-1:0]   taps;
  } codegen_rsp_t;

  typedef struct packed {
    slot_t     slot;
    logic      bank;
    code_cfg_t cfg;
  } codegen_wr_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] i;
    logic signed [ACC_W-1:0] q;
  } acc_pair_t;

  typedef struct packed {
    logic reseed;
    logic slew;
    logic first;
    logic invalid;
    logic truncated;
  } dump_flags_t;

  // lane to dump manager
  typedef struct packed {
    chan_t                   chan;
    gen_t                    gen;
    index_t                  index;
    logic [DUMP_LEN_W-1:0]   samples;
    dump_flags_t             flags;
    logic [31:0]             period_count;
    logic [NCO_W-1:0]        carr_freq;
    logic [NCO_W-1:0]        code_freq;
    acc_pair_t [TAPS-1:0]    acc;
  } dump_t;

  typedef struct packed {
    logic sync;
    logic code_lock;
    logic freq_lock;
    logic carr_lock;
  } lock_t;

  // update record, fields apply only where their valid bit is set
  typedef struct packed {
    chan_t                  chan;
    gen_t                   gen;
    index_t                 apply_index;
    logic                   host;
    logic                   carr_freq_vld;
    logic [NCO_W-1:0]       carr_freq;
    logic                   code_freq_vld;
    logic [NCO_W-1:0]       code_freq;
    logic                   code_slew_vld;
    logic [31:0]            code_slew;
    logic                   carr_slew_vld;
    logic [31:0]            carr_slew;
    logic                   cn0_vld;
    logic [CN0_W-1:0]       cn0;
    logic                   lock_vld;
    lock_t                  lock;
    logic                   intctl_vld;
    logic [PERIODS_W-1:0]   int_periods;
    logic                   sec_vld;
    logic [SEC_IDX_W-1:0]   sec_index;
  } update_t;

  typedef struct packed {
    logic late_start;
    logic slew_active;
    logic band_fault;
    logic late_update;
    logic discarded;
    logic [2:0] rsvd;
  } meas_flags_t;

  // one channel of a measurement record, five 64-bit words, word 0 in bits [63:0]
  typedef struct packed {
    gen_t                  gen;
    logic [SLEW_CNT_W-1:0] slew_count;
    meas_flags_t           flags;
    lock_t                 lock;
    chan_state_e           state;
    logic [26:0]           rsvd4;
    chan_t                 chan;
    logic [1:0]            rsvd3;
    logic [CHIP_W-1:0]     chip;
    logic [CN0_W-1:0]      cn0;
    logic [31:0]           blanked;
    logic [NCO_W-1:0]      carr_freq;
    logic [NCO_W-1:0]      code_freq;
    logic [31:0]           period_count;
    logic [NCO_W-1:0]      chip_frac;
    logic [31:0]           carr_cycles;
    logic [NCO_W-1:0]      carr_frac;
  } meas_entry_t;

  localparam int unsigned MEAS_ENTRY_WORDS = 5;

  typedef enum logic [7:0] {
    RecMeas   = 8'h01,
    RecPrompt = 8'h02,
    RecAcq    = 8'h03
  } rec_type_e;

  // measurement record header, two words, word 0 in bits [63:0]
  typedef struct packed {
    logic [31:0]        epoch_count;
    logic [7:0]         channels;
    logic [7:0]         band_fault;
    logic [15:0]        skipped;
    rec_type_e          rtype;
    logic [7:0]         rsvd;
    index_t             index;
  } meas_header_t;

  // prompt ring record, four words, word 0 in bits [63:0]
  typedef struct packed {
    logic [31:0]             period_count;
    logic [31:0]             rsvd3;
    logic signed [ACC_W-1:0] p_i;
    logic signed [ACC_W-1:0] p_q;
    logic                    rsvd1a;
    chan_t                   chan;
    logic [2:0]              rsvd1b;
    dump_flags_t             flags;
    logic [27:0]             rsvd1c;
    logic [DUMP_LEN_W-1:0]   samples;
    rec_type_e               rtype;
    gen_t                    gen;
    index_t                  index;
  } prompt_rec_t;

  // acquisition record fields
  localparam int unsigned ACQ_REC_MAG_W = 32;
  localparam int unsigned ACQ_REC_HYP_W = 16;
  localparam int unsigned ACQ_REC_BIN_W = 7;
  localparam int unsigned ACQ_REC_SUM_W = 48;
  localparam int unsigned ACQ_REC_CELLS_W = 24;
  localparam int unsigned ACQ_REC_MS_W = 5;

  // outcome of a handoff as reported in the record
  typedef enum logic [2:0] {
    HoNone    = 3'd0,
    HoStarted = 3'd1,
    HoBusy    = 3'd2,
    HoRefused = 3'd3,
    HoLate    = 3'd4
  } acq_ho_e;

  typedef struct packed {
    logic rsvd;
    logic narrow;
    logic handoff_en;
    logic windowed;
    logic blanked;
    logic late_start;
    logic invalid;
    logic detected;
  } acq_flags_t;

  // acquisition ring record, five words, word 0 in bits [63:0]
  typedef struct packed {
    logic [63-ACQ_REC_BIN_W:0]         rsvd4;
    logic signed [ACQ_REC_BIN_W-1:0]   second_bin;
    logic [ACQ_REC_HYP_W-1:0]          second_hyp;
    logic [ACQ_REC_SUM_W-1:0]          cell_sum;
    logic [ACQ_REC_MS_W-1:0]           noncoh_m1;
    acq_ho_e                           ho_result;
    logic [ACQ_REC_CELLS_W-1:0]        cell_count;
    logic [ACQ_REC_MAG_W-1:0]          second_mag;
    chan_t                             ho_chan;
    logic [1:0]                        rsvd1;
    logic signed [ACQ_REC_BIN_W-1:0]   peak_bin;
    logic [ACQ_REC_HYP_W-1:0]          peak_hyp;
    logic [ACQ_REC_MAG_W-1:0]          peak_mag;
    rec_type_e                         rtype;
    acq_flags_t                        flags;
    index_t                            index;
  } acq_rec_t;

  // acquisition handoff to the channel manager, fields override the channel's shadow row
  typedef struct packed {
    chan_t             chan;
    index_t            start_index;
    logic [CHIP_W-1:0] start_chip;
    logic [NCO_W-1:0]  start_frac;
    logic [NCO_W-1:0]  carr_freq;
    logic [NCO_W-1:0]  code_freq;
  } handoff_req_t;

  typedef enum logic [1:0] {
    HandoffStarted = 2'd0,
    HandoffBusy    = 2'd1,
    HandoffRefused = 2'd2
  } handoff_status_e;

  // register bus from the host interface to each unit window
  typedef struct packed {
    logic                    valid;
    logic                    write;
    logic [REG_ADDR_W-1:0]   addr;
    logic [REG_DATA_W-1:0]   wdata;
    logic [3:0]              wstrb;
  } reg_req_t;

  typedef struct packed {
    logic                  ready;
    logic                  err;
    logic [REG_DATA_W-1:0] rdata;
  } reg_rsp_t;

  // unit windows, byte addresses
  localparam logic [REG_ADDR_W-1:0] WIN_GLOBAL = 20'h00000;
  localparam logic [REG_ADDR_W-1:0] WIN_TIMEBASE = 20'h01000;
  localparam logic [REG_ADDR_W-1:0] WIN_BAND = 20'h02000;
  localparam logic [REG_ADDR_W-1:0] WIN_MITIGATION = 20'h03000;
  localparam logic [REG_ADDR_W-1:0] WIN_RING = 20'h04000;
  localparam logic [REG_ADDR_W-1:0] WIN_DUMP = 20'h05000;
  localparam logic [REG_ADDR_W-1:0] WIN_LOCK = 20'h06000;
  localparam logic [REG_ADDR_W-1:0] WIN_ACQ = 20'h07000;
  localparam logic [REG_ADDR_W-1:0] WIN_CHAN = 20'h08000;
  localparam logic [REG_ADDR_W-1:0] WIN_SHADOW = 20'h10000;
  localparam logic [REG_ADDR_W-1:0] WIN_LOOP = 20'h20000;
  localparam logic [REG_ADDR_W-1:0] WIN_CODE_RAM = 20'h40000;

  localparam int unsigned WIN_SMALL_BYTES = 32'h1000;
  localparam int unsigned WIN_SHADOW_BYTES = 32'h8000;
  localparam int unsigned WIN_LOOP_BYTES = 32'h10000;
  localparam int unsigned WIN_CODE_RAM_BYTES = 32'h20000;
  localparam int unsigned SHADOW_ROW_BYTES = 256;
  localparam int unsigned REG_TIMEOUT = 64;

  // register targets decoded by the host interface
  typedef enum logic [3:0] {
    TgtTimebase = 4'd0,
    TgtBand0    = 4'd1,
    TgtBand1    = 4'd2,
    TgtBand2    = 4'd3,
    TgtRing     = 4'd4,
    TgtDump     = 4'd5,
    TgtLock     = 4'd6,
    TgtChan     = 4'd7,
    TgtLoop     = 4'd8,
    TgtMitB     = 4'd9,
    TgtMitC     = 4'd10,
    TgtAcq      = 4'd11,
    TgtCodeRam  = 4'd12
  } reg_target_e;

  localparam int unsigned REG_TARGETS = 13;

  // mitigation window halves, band B low and band C high
  localparam int unsigned MIT_WIN_BYTES = 32'h800;

  // code RAM window, one 1 KiB page per channel
  localparam int unsigned CODE_RAM_PAGE_BYTES = 32'h400;

  // interrupt sources, one pulse per event
  typedef struct packed {
    logic agc_lockout;
    logic acq_handoff;
    logic event_overflow;
    logic lock_change;
    logic event_mark;
    logic pps;
    logic commit_error;
    logic dump_overflow;
    logic loop_late;
    logic band_fault;
    logic ring_error;
    logic acq_done;
    logic prompt_dropped;
    logic prompt_written;
    logic meas_skipped;
    logic meas_written;
  } irq_src_t;

  localparam int unsigned IRQ_SOURCES = $bits(irq_src_t);

  typedef enum int unsigned {
    IrqRecords = 0,
    IrqDumps   = 1,
    IrqAcq     = 2,
    IrqErrors  = 3,
    IrqEvents  = 4
  } irq_group_e;

  localparam int unsigned IRQ_GROUPS = 5;

  // source bit to group, indexed by the bit position in irq_src_t
  localparam logic [IRQ_SOURCES-1:0][2:0] IRQ_GROUP_OF = {
    3'(IrqEvents),
    3'(IrqAcq),
    3'(IrqEvents),
    3'(IrqEvents),
    3'(IrqEvents),
    3'(IrqEvents),
    3'(IrqErrors),
    3'(IrqErrors),
    3'(IrqErrors),
    3'(IrqErrors),
    3'(IrqErrors),
    3'(IrqAcq),
    3'(IrqDumps),
    3'(IrqDumps),
    3'(IrqRecords),
    3'(IrqRecords)
  };

  localparam logic [31:0] BLOCK_ID = 32'h4353_4847;

endpackage
