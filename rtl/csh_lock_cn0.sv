`include "csh_assert.svh"

module csh_lock_cn0
  import csh_pkg::*;
  import csh_lock_pkg::*;
#(
    parameter int unsigned  NumLanes    = 6,
    localparam int unsigned NumChannels = NumLanes * SLOTS
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  round_t   round_i,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,
    input  logic     dump_valid_i,
    input  dump_t    dump_i,
    input  logic     dump_sync_i,
    output logic     dump_ready_o,
    output logic     upd_valid_o,
    output update_t  upd_o,
    input  logic     upd_ready_i,
    output logic     irq_lock_change_o
);

  localparam int unsigned ChanAddrW = $clog2(NumChannels);

  // register settings
  logic [WindowLog2W-1:0] window_log2;
  logic [LockCountW-1:0] lock_count;
  logic [CN0_W-1:0] cn0_thresh;
  logic [OperandSegs-1:0][ThreshW-1:0] carr_thresh;
  logic [OperandSegs-1:0][ThreshW-1:0] freq_thresh;
  logic [ChanAddrW-1:0] status_addr;
  report_t status;

  // stage bundles
  logic operands_valid;
  operands_t operands;
  logic skip;
  logic sums_valid;
  tag_t sums_tag;
  sums_t sums;
  logic estimate_valid;
  outcome_t estimate;
  logic [DiffW-1:0] log_offset;
  logic read_valid;
  chan_t read_chan;
  logic result_valid;
  outcome_t result;
  logic signed [CodeW-1:0] code;
  logic record_valid;
  record_t record;
  logic act;
  chan_t act_chan;
  logic replace;

  assign dump_ready_o = 1'b1;

  // window control and product operands, stages 1 and 2
  csh_lock_window #(
      .NumChannels(NumChannels)
  ) u_window (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dump_valid_i    (dump_valid_i),
      .dump_i          (dump_i),
      .dump_sync_i     (dump_sync_i),
      .window_log2_i   (window_log2),
      .operands_valid_o(operands_valid),
      .operands_o      (operands),
      .skip_o          (skip)
  );

  // products and window sums, stages 3 to 10
  csh_lock_sums #(
      .NumChannels(NumChannels)
  ) u_sums (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .operands_valid_i(operands_valid),
      .operands_i      (operands),
      .sums_valid_o    (sums_valid),
      .sums_tag_o      (sums_tag),
      .sums_o          (sums)
  );

  // logarithms and detector margins, stages 11 to 16
  csh_lock_eval u_eval (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sums_valid_i    (sums_valid),
      .sums_tag_i      (sums_tag),
      .sums_i          (sums),
      .carr_thresh_i   (carr_thresh),
      .freq_thresh_i   (freq_thresh),
      .estimate_valid_o(estimate_valid),
      .outcome_o       (estimate),
      .log_offset_o    (log_offset)
  );

  // scale to dB, stages 17 to 19
  csh_lock_scale u_scale (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .estimate_valid_i(estimate_valid),
      .outcome_i       (estimate),
      .log_offset_i    (log_offset),
      .read_valid_o    (read_valid),
      .read_chan_o     (read_chan),
      .result_valid_o  (result_valid),
      .result_o        (result),
      .code_o          (code)
  );

  // counters and flags, stages 19 and 20
  csh_lock_detect #(
      .NumChannels(NumChannels)
  ) u_detect (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .read_valid_i     (read_valid),
      .read_chan_i      (read_chan),
      .result_valid_i   (result_valid),
      .result_i         (result),
      .code_i           (code),
      .lock_count_i     (lock_count),
      .cn0_thresh_i     (cn0_thresh),
      .status_addr_i    (status_addr),
      .status_o         (status),
      .record_valid_o   (record_valid),
      .record_o         (record),
      .act_o            (act),
      .act_chan_o       (act_chan),
      .irq_lock_change_o(irq_lock_change_o)
  );

  // update queue
  csh_lock_queue #(
      .NumChannels(NumChannels)
  ) u_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .record_valid_i(record_valid),
      .record_i      (record),
      .act_i         (act),
      .act_chan_i    (act_chan),
      .upd_valid_o   (upd_valid_o),
      .upd_o         (upd_o),
      .upd_ready_i   (upd_ready_i),
      .replace_o     (replace)
  );

  // registers and statistics
  csh_lock_regs #(
      .NumChannels(NumChannels)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .reg_req_i    (reg_req_i),
      .reg_rsp_o    (reg_rsp_o),
      .status_addr_o(status_addr),
      .status_i     (status),
      .window_log2_o(window_log2),
      .lock_count_o (lock_count),
      .cn0_thresh_o (cn0_thresh),
      .carr_thresh_o(carr_thresh),
      .freq_thresh_o(freq_thresh),
      .update_i     (act),
      .lost_i       (replace),
      .skipped_i    (skip)
  );

  logic unused;
  assign unused = ^{round_i};

  `CSH_ASSERT_STATIC(ChannelsFitWidth, NumChannels <= 2 ** CHAN_W)
  `CSH_ASSERT_KNOWN(IrqKnown, irq_lock_change_o, clk_i, rst_ni)

endmodule
