package csh_lock_pkg;

  import csh_pkg::*;

  // The constants keep the names they have in the modules of the unit, so the arithmetic reads
  // the same in every stage.

  // arithmetic widths
  localparam int unsigned NormW = 16;
  localparam int unsigned ByteW = 8;
  localparam int unsigned SquareW = 37;
  localparam int unsigned SamplesSumW = 27;
  localparam int unsigned CrossSumW = 39;
  localparam int unsigned DotSumW = 38;
  localparam int unsigned WindowLog2W = 3;
  localparam int unsigned DiffW = 25;
  localparam int unsigned CodeW = 20;
  localparam int unsigned ThreshW = 8;
  localparam int unsigned LockCountW = 3;

  // one threshold copy for each operand segment of the detector products
  localparam int unsigned OperandSegs = 4;

  // products, each formed from four byte partial products
  typedef enum logic [2:0] {
    ProdII,
    ProdQQ,
    ProdPrevII,
    ProdPrevQQ,
    ProdPrevIQ,
    ProdPrevQI
  } product_e;

  localparam int unsigned Products = 6;
  localparam int unsigned Parts = 4;

  typedef struct packed {
    chan_t chan;
    gen_t gen;
    index_t apply_index;
    logic restart;
    logic skip;
    logic complete;
    logic sync;
    logic [WindowLog2W-1:0] window_log2;
  } tag_t;

  typedef struct packed {
    logic [SquareW-1:0]          sum_ii;
    logic [SquareW-1:0]          sum_qq;
    logic [SamplesSumW-1:0]      sum_samples;
    logic signed [CrossSumW-1:0] sum_cross;
    logic [DotSumW-1:0]          sum_dot;
  } sums_t;

  typedef struct packed {
    logic [CN0_W-1:0]      cn0;
    logic                  sync;
    logic                  code_lock;
    logic                  freq_lock;
    logic                  carr_lock;
    logic [LockCountW-1:0] code_count;
    logic [LockCountW-1:0] freq_count;
    logic [LockCountW-1:0] carr_count;
  } report_t;

  typedef struct packed {
    chan_t            chan;
    gen_t             gen;
    index_t           apply_index;
    logic [CN0_W-1:0] cn0;
    lock_t            lock;
  } record_t;

  // stage 2 to the products, part p taking byte p[1] of operand a and byte p[0] of operand b
  typedef struct packed {
    tag_t tag;
    logic [DUMP_LEN_W-1:0] samples;
    logic [Products-1:0][Parts-1:0][ByteW-1:0] byte_a;
    logic [Products-1:0][Parts-1:0][ByteW-1:0] byte_b;
  } operands_t;

  // window results carried beside the C/N0 from stage 16 to the detectors
  typedef struct packed {
    tag_t tag;
    logic signal;
    logic noise_zero;
    logic carr_pass;
    logic freq_pass;
  } outcome_t;

  function automatic logic [5:0] msb(logic [SquareW-1:0] value);
    logic [5:0] position;
    position = '0;
    for (int b = 0; b < SquareW; b++) begin
      if (value[b]) begin
        position = 6'(b);
      end
    end
    return position;
  endfunction

endpackage
