package csh_acq_pkg;

  import csh_pkg::*;

  // array shape
  localparam int unsigned ACQ_SEGMENTS = 32;
  localparam int unsigned ACQ_FFT_N = 128;
  localparam int unsigned ACQ_BIN_HALF = 40;
  localparam int unsigned ACQ_BINS = 2 * ACQ_BIN_HALF + 1;

  function automatic int unsigned acq_hypotheses(bit is_large);
    return is_large ? 32 : 8;
  endfunction

  // widths
  localparam int unsigned ACQ_SAMP_W = 4;
  localparam int unsigned ACQ_CODE_CHIPS = 10230;
  localparam int unsigned ACQ_CODE_WORDS = (ACQ_CODE_CHIPS + 31) / 32;
  localparam int unsigned ACQ_CODE_ADDR_W = $clog2(ACQ_CODE_WORDS);
  localparam int unsigned ACQ_HYP_W = 16;
  localparam int unsigned ACQ_SPMS_W = 15;
  localparam int unsigned ACQ_MS_W = 5;
  localparam int unsigned ACQ_BIN_W = 7;
  localparam int unsigned ACQ_MAG_W = 32;
  localparam int unsigned ACQ_SUM_W = 48;
  localparam int unsigned ACQ_CELLS_W = 24;
  localparam int unsigned ACQ_DRIFT_W = 16;

  // decimated capture sample, two's complement components
  typedef struct packed {
    logic signed [ACQ_SAMP_W-1:0] i;
    logic signed [ACQ_SAMP_W-1:0] q;
  } acq_sample_t;

  // one search, held stable from start to done
  typedef struct packed {
    logic [CHIP_W-1:0]              code_len_m1;
    logic                           boc;
    logic [ACQ_SPMS_W-1:0]          spms;
    logic                           snap_narrow;
    logic [ACQ_MS_W-1:0]            noncoh_m1;
    logic [ACQ_HYP_W-1:0]           hyp_first;
    logic [ACQ_HYP_W-1:0]           hyp_count_m1;
    logic                           drift_en;
    logic signed [ACQ_DRIFT_W-1:0]  drift_per_bin;
  } acq_search_cfg_t;

  // hyp is the snapshot sample where the code epoch falls, bin is in steps of 250 Hz
  typedef struct packed {
    logic [ACQ_MAG_W-1:0]          peak_mag;
    logic [ACQ_HYP_W-1:0]          peak_hyp;
    logic signed [ACQ_BIN_W-1:0]   peak_bin;
    logic [ACQ_MAG_W-1:0]          second_mag;
    logic [ACQ_HYP_W-1:0]          second_hyp;
    logic signed [ACQ_BIN_W-1:0]   second_bin;
    logic [ACQ_SUM_W-1:0]          cell_sum;
    logic [ACQ_CELLS_W-1:0]        cell_count;
  } acq_result_t;

endpackage
