package csh_acq_ctrl_pkg;

  import csh_pkg::*;
  import csh_acq_pkg::*;

  // rounds per millisecond at 40.92 Msps
  localparam int unsigned ACQ_ROUNDS_PER_MS = 40920;
  localparam int unsigned ACQ_ROUNDS_MS_W = 16;

  // carrier word of one 250 Hz bin, 250 / 40.92e6 * 2^32 rounded
  localparam int unsigned ACQ_BIN_WORD = 26240;
  localparam int unsigned ACQ_BIN_WORD_W = 15;

  // capture sums and requantization
  localparam int unsigned ACQ_DEC_MAX = 20;
  localparam int unsigned ACQ_DEC_W = 5;
  localparam int unsigned ACQ_CAP_SUM_W = 14;
  localparam int unsigned ACQ_SHIFT_W = 4;
  localparam int unsigned ACQ_BLANK_W = 20;
  localparam int signed ACQ_SAMP_MAX = 7;
  localparam int signed ACQ_SAMP_MIN = -8;

  // threshold in 12.4 fixed point
  localparam int unsigned ACQ_THRESH_W = 16;
  localparam int unsigned ACQ_THRESH_FRAC = 4;
  localparam int unsigned ACQ_THRESH_COPIES = 3;
  localparam int unsigned ACQ_CELLS_COPIES = 2;

  // handoff
  localparam int unsigned ACQ_MARGIN_W = 24;
  localparam int unsigned ACQ_DELTA_W = 25;
  localparam int unsigned ACQ_HANDOFF_GUARD = 8;

  // supported code rates, by rounds per snapshot sample
  typedef enum logic [1:0] {
    Dec20 = 2'd0,
    Dec10 = 2'd1,
    Dec2  = 2'd2
  } acq_dec_e;

  // capture part of the configuration
  typedef struct packed {
    logic [BAND_W-1:0]      band;
    logic [ACQ_MS_W-1:0]    noncoh_m1;
    logic [ACQ_SHIFT_W-1:0] shift;
    logic                   start_now;
    index_t                 start_index;
    logic [NCO_W-1:0]       centre;
  } acq_cap_cfg_t;

  // search configuration as written by the host, taken whole at a start
  typedef struct packed {
    acq_cap_cfg_t                  cap;
    logic [CHIP_W-1:0]             code_len_m1;
    logic                          boc;
    logic                          windowed;
    logic [ACQ_HYP_W-1:0]          hyp_first;
    logic [ACQ_HYP_W-1:0]          hyp_count_m1;
    logic                          drift_en;
    logic signed [ACQ_DRIFT_W-1:0] drift_per_bin;
    logic [ACQ_THRESH_W-1:0]       threshold;
    logic                          handoff_en;
    chan_t                         handoff_chan;
    logic [ACQ_MARGIN_W-1:0]       margin;
    logic [NCO_W-1:0]              code_freq;
    logic [NCO_W-1:0]              aid;
  } acq_ctrl_cfg_t;

  // engine states as seen in STATUS
  typedef enum logic [2:0] {
    AcqIdle    = 3'd0,
    AcqWait    = 3'd1,
    AcqCapture = 3'd2,
    AcqSearch  = 3'd3,
    AcqDetect  = 3'd4,
    AcqHandoff = 3'd5,
    AcqRecord  = 3'd6,
    AcqAbort   = 3'd7
  } acq_state_e;

  // handoff values, as sent and as shown in the registers
  typedef struct packed {
    index_t            start_index;
    logic [CHIP_W-1:0] start_chip;
    logic [NCO_W-1:0]  start_frac;
    logic [NCO_W-1:0]  carr_freq;
    logic [NCO_W-1:0]  code_freq;
  } acq_handoff_t;

  // capture outcome
  typedef struct packed {
    index_t                 start_index;
    logic                   late;
    logic                   invalid;
    logic [ACQ_BLANK_W-1:0] blanked;
  } acq_cap_status_t;

  function automatic acq_dec_e dec_of(logic [CHIP_W-1:0] len_m1, logic boc);
    if (!boc && len_m1 == CHIP_W'(1022)) begin
      return Dec20;
    end
    if ((!boc && len_m1 == CHIP_W'(2045)) || (boc && len_m1 == CHIP_W'(1022))) begin
      return Dec10;
    end
    return Dec2;
  endfunction

  function automatic logic case_supported(logic [CHIP_W-1:0] len_m1, logic boc);
    return boc ? (len_m1 == CHIP_W'(1022) || len_m1 == CHIP_W'(5114)) :
        (len_m1 == CHIP_W'(1022) || len_m1 == CHIP_W'(2045) || len_m1 == CHIP_W'(10229));
  endfunction

  function automatic logic [ACQ_DEC_W-1:0] rounds_of(acq_dec_e dec);
    unique case (dec)
      Dec20:   return ACQ_DEC_W'(20);
      Dec10:   return ACQ_DEC_W'(10);
      default: return ACQ_DEC_W'(2);
    endcase
  endfunction

  function automatic logic [ACQ_SPMS_W-1:0] spms_of(acq_dec_e dec);
    unique case (dec)
      Dec20:   return ACQ_SPMS_W'(2046);
      Dec10:   return ACQ_SPMS_W'(4092);
      default: return ACQ_SPMS_W'(20460);
    endcase
  endfunction

endpackage
