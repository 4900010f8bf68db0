package csh_acq_core_pkg;

  import csh_acq_pkg::*;

  // snapshot memory, two banks of even and odd words
  localparam int unsigned ACQ_SNAP_WORDS = 4096;
  localparam int unsigned ACQ_SNAP_ADDR_W = $clog2(ACQ_SNAP_WORDS);
  localparam int unsigned ACQ_SNAP_WORD_W = 256;
  localparam int unsigned ACQ_WIDE_PER_WORD = ACQ_SNAP_WORD_W / (2 * ACQ_SAMP_W);
  localparam int unsigned ACQ_NARROW_PER_WORD = ACQ_SNAP_WORD_W / 2;
  localparam int unsigned ACQ_WIDE_CAPACITY = ACQ_SNAP_WORDS * ACQ_WIDE_PER_WORD;
  localparam int unsigned ACQ_NARROW_CAPACITY = ACQ_SNAP_WORDS * ACQ_NARROW_PER_WORD;
  localparam int unsigned ACQ_CAP_W = $clog2(ACQ_NARROW_CAPACITY) + 1;
  localparam int unsigned ACQ_POS_W = 22;

  // chunks of 32 replica samples, at most 32 per segment
  localparam int unsigned ACQ_CHUNK = 32;
  localparam int unsigned ACQ_CHUNK_W = 10;
  localparam int unsigned ACQ_SEG_CHUNKS_W = 6;

  // arithmetic widths
  localparam int unsigned ACQ_TERM_W = ACQ_SAMP_W + 1;
  localparam int unsigned ACQ_CHUNK_SUM_W = ACQ_TERM_W + 5;
  localparam int unsigned ACQ_PART_W = 13;
  localparam int unsigned ACQ_FFT_W = 18;
  localparam int unsigned ACQ_TW_W = 15;
  localparam int unsigned ACQ_TW_FRAC = 13;
  localparam int unsigned ACQ_POW_SHIFT = 6;
  localparam int unsigned ACQ_FFT_POS_W = $clog2(ACQ_FFT_N);
  localparam int unsigned ACQ_MD_W = ACQ_DRIFT_W + ACQ_MS_W + 1;
  localparam int unsigned ACQ_SHIFT_W = 12;
  localparam int unsigned ACQ_BIN_OFFSET_W = 7;

  // candidates kept for the second peak, enough for any neighbourhood of four samples per chip
  localparam int unsigned ACQ_TOP = 10;

  // one block of hypotheses over one coherent millisecond
  typedef struct packed {
    logic signed [ACQ_POS_W-1:0] base;
    logic [ACQ_MS_W-1:0]         ms;
    logic                        last_ms;
    logic signed [ACQ_MD_W-1:0]  drift_ms;
    logic [ACQ_HYP_W-1:0]        first_pos;
    logic [ACQ_HYP_W-1:0]        first_hyp;
    logic [ACQ_HYP_W-1:0]        cells;
    logic                        last_block;
  } acq_item_t;

  // one fft frame, the item it belongs to and its frame number
  typedef struct packed {
    acq_item_t  item;
    logic [7:0] frame;
  } acq_frame_tag_t;

  // block closed by its last millisecond
  typedef struct packed {
    logic [ACQ_HYP_W-1:0] first_pos;
    logic [ACQ_HYP_W-1:0] first_hyp;
    logic [ACQ_HYP_W-1:0] cells;
    logic                 last_block;
  } acq_block_t;

endpackage
