`include "csh_assert.svh"

module csh_lock_cn0
  import csh_pkg::*;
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
    output logic     dump_ready_o,
    output logic     upd_valid_o,
    output update_t  upd_o,
    input  logic     upd_ready_i,
    output logic     irq_lock_change_o
);

  // arithmetic widths
  localparam int unsigned NormW = 16;
  localparam int unsigned SquareW = 37;
  localparam int unsigned SamplesSumW = 27;
  localparam int unsigned CrossSumW = 39;
  localparam int unsigned DotSumW = 38;
  localparam int unsigned CountW = 8;
  localparam int unsigned WindowLog2W = 3;
  localparam int unsigned ShiftW = 4;
  localparam int unsigned LogW = 22;
  localparam int unsigned DiffW = 25;
  localparam int unsigned ProductW = 40;
  localparam int unsigned ThreshW = 8;
  localparam int unsigned LockCountW = 3;
  localparam int unsigned CompareW = CrossSumW + ThreshW + 2;
  localparam int unsigned OrderDepth = 2 ** $clog2(NumLanes * SLOTS);

  localparam logic signed [DiffW-1:0] LogSampleRate = DiffW'(1657163);
  localparam logic signed [15:0] DbScale = 16'sd12330;
  localparam logic signed [NormW-1:0] NormMax = 16'sd32767;

  typedef struct packed {
    logic [CountW-1:0]           count;
    logic [WindowLog2W-1:0]      window_log2;
    logic [ShiftW-1:0]           shift;
    logic [SquareW-1:0]          sum_ii;
    logic [SquareW-1:0]          sum_qq;
    logic [SamplesSumW-1:0]      sum_samples;
    logic signed [CrossSumW-1:0] sum_cross;
    logic [DotSumW-1:0]          sum_dot;
    logic signed [NormW-1:0]     prev_i;
    logic signed [NormW-1:0]     prev_q;
    logic                        prev_valid;
  } window_t;

  typedef struct packed {
    logic [CN0_W-1:0]      cn0;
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

  typedef struct packed {
    chan_t  chan;
    gen_t   gen;
    index_t apply_index;
    logic   restart;
    logic   complete;
  } tag_t;

  typedef logic signed [3:0][NormW+4:0] half_t;

  localparam int unsigned WindowW = $bits(window_t);
  localparam int unsigned ReportW = $bits(report_t);
  localparam int unsigned RecordW = $bits(record_t);
  localparam int unsigned ChanAddrW = $clog2(NumChannels);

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

  function automatic logic signed [NormW-1:0] saturate(logic signed [ACC_W-1:0] value);
    if (value > ACC_W'(NormMax)) begin
      return NormMax;
    end else if (value < -ACC_W'(NormMax)) begin
      return -NormMax;
    end
    return value[NormW-1:0];
  endfunction

  // mantissa index: the eight bits below the leading one
  function automatic logic [7:0] mantissa(logic [SquareW-1:0] value, logic [5:0] position);
    return 8'((value << (6'(SquareW - 1) - position)) >> (SquareW - 9));
  endfunction

  // registers
  logic [WindowLog2W-1:0] window_log2_q;
  logic [LockCountW-1:0] lock_count_q;
  logic [CN0_W-1:0] cn0_thresh_q;
  logic [ThreshW-1:0] carr_thresh_q;
  logic [ThreshW-1:0] freq_thresh_q;
  logic [31:0] updates_q;
  logic [31:0] skipped_q;
  logic [31:0] lost_q;
  logic clear_stats;

  // input stage
  logic [5:0] samples_msb;
  logic s1_valid_q;
  chan_t s1_chan_q;
  gen_t s1_gen_q;
  index_t s1_index_q;
  logic [DUMP_LEN_W-1:0] s1_samples_q;
  dump_flags_t s1_flags_q;
  acc_pair_t s1_prompt_q;
  logic [ShiftW-1:0] s1_shift_new_q;
  logic s1_known_q;
  logic [2**ChanAddrW-1:0] known_q;
  logic [WindowW-1:0] window_rdata;

  assign dump_ready_o = 1'b1;
  assign samples_msb  = msb(SquareW'(dump_i.samples));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= dump_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dump_valid_i) begin
      s1_chan_q <= dump_i.chan;
      s1_gen_q <= dump_i.gen;
      s1_index_q <= dump_i.index;
      s1_samples_q <= dump_i.samples;
      s1_flags_q <= dump_i.flags;
      s1_prompt_q <= dump_i.acc[TapP];
      s1_shift_new_q <= ShiftW'(samples_msb >> 1);
      s1_known_q <= known_q[ChanAddrW'(dump_i.chan)];
    end
  end

  // scale the prompt
  logic s1_restart;
  logic s1_skip;
  window_t s1_window;
  logic s1_fresh;
  logic [ShiftW-1:0] s1_shift;
  logic [WindowLog2W-1:0] s1_window_log2;
  logic signed [ACC_W-1:0] s1_i_shifted;
  logic signed [ACC_W-1:0] s1_q_shifted;

  assign s1_restart = s1_flags_q.first || s1_flags_q.reseed || !s1_known_q;
  assign s1_skip = s1_flags_q.truncated || s1_flags_q.invalid;
  assign s1_window = s1_restart ? '0 : window_t'(window_rdata);
  assign s1_fresh = s1_window.count == '0;
  assign s1_shift = s1_fresh ? s1_shift_new_q : s1_window.shift;
  assign s1_window_log2 = s1_fresh ? window_log2_q : s1_window.window_log2;
  assign s1_i_shifted = s1_prompt_q.i >>> s1_shift;
  assign s1_q_shifted = s1_prompt_q.q >>> s1_shift;

  logic s2_valid_q;
  tag_t s2_tag_q;
  logic s2_skip_q;
  window_t s2_window_q;
  logic [ShiftW-1:0] s2_shift_q;
  logic [WindowLog2W-1:0] s2_window_log2_q;
  logic [DUMP_LEN_W-1:0] s2_samples_q;
  logic signed [NormW-1:0] s2_i_q;
  logic signed [NormW-1:0] s2_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_tag_q.chan <= s1_chan_q;
      s2_tag_q.gen <= s1_gen_q;
      s2_tag_q.apply_index <= s1_index_q + INDEX_W'(T_APPLY);
      s2_tag_q.restart <= s1_restart;
      s2_tag_q.complete <= 1'b0;
      s2_skip_q <= s1_skip;
      s2_window_q <= s1_window;
      s2_shift_q <= s1_shift;
      s2_window_log2_q <= s1_window_log2;
      s2_samples_q <= s1_samples_q;
      s2_i_q <= saturate(s1_i_shifted);
      s2_q_q <= saturate(s1_q_shifted);
    end
  end

  // partial products of the second operand's four nibbles, the top one signed
  function automatic half_t half_product(logic signed [NormW-1:0] a, logic signed [NormW-1:0] b);
    half_t result;
    for (int unsigned k = 0; k < 3; k++) begin
      result[k] = a * $signed({1'b0, b[4*k+:4]});
    end
    result[3] = a * $signed(b[NormW-1:NormW-4]);
    return result;
  endfunction

  function automatic logic signed [2*NormW-1:0] join_halves(half_t value);
    logic signed [2*NormW-1:0] sum;
    sum = '0;
    for (int unsigned k = 0; k < 4; k++) begin
      sum = sum + ((2 * NormW)'($signed(value[k])) <<< (4 * k));
    end
    return sum;
  endfunction

  logic s3_valid_q;
  tag_t s3_tag_q;
  logic s3_skip_q;
  window_t s3_window_q;
  logic [ShiftW-1:0] s3_shift_q;
  logic [WindowLog2W-1:0] s3_window_log2_q;
  logic [DUMP_LEN_W-1:0] s3_samples_q;
  logic signed [NormW-1:0] s3_i_q;
  logic signed [NormW-1:0] s3_q_q;
  half_t s3_ii_q;
  half_t s3_qq_q;
  half_t s3_prev_i_i_q;
  half_t s3_prev_q_q_q;
  half_t s3_prev_i_q_q;
  half_t s3_prev_q_i_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_tag_q <= s2_tag_q;
      s3_skip_q <= s2_skip_q;
      s3_window_q <= s2_window_q;
      s3_shift_q <= s2_shift_q;
      s3_window_log2_q <= s2_window_log2_q;
      s3_samples_q <= s2_samples_q;
      s3_i_q <= s2_i_q;
      s3_q_q <= s2_q_q;
      s3_ii_q <= half_product(s2_i_q, s2_i_q);
      s3_qq_q <= half_product(s2_q_q, s2_q_q);
      s3_prev_i_i_q <= half_product(s2_window_q.prev_i, s2_i_q);
      s3_prev_q_q_q <= half_product(s2_window_q.prev_q, s2_q_q);
      s3_prev_i_q_q <= half_product(s2_window_q.prev_i, s2_q_q);
      s3_prev_q_i_q <= half_product(s2_window_q.prev_q, s2_i_q);
    end
  end

  // products
  logic s4_valid_q;
  tag_t s4_tag_q;
  logic s4_skip_q;
  window_t s4_window_q;
  logic [ShiftW-1:0] s4_shift_q;
  logic [WindowLog2W-1:0] s4_window_log2_q;
  logic [DUMP_LEN_W-1:0] s4_samples_q;
  logic signed [NormW-1:0] s4_i_q;
  logic signed [NormW-1:0] s4_q_q;
  logic signed [2*NormW-1:0] s4_ii_q;
  logic signed [2*NormW-1:0] s4_qq_q;
  logic signed [2*NormW-1:0] s4_prev_i_i_q;
  logic signed [2*NormW-1:0] s4_prev_q_q_q;
  logic signed [2*NormW-1:0] s4_prev_i_q_q;
  logic signed [2*NormW-1:0] s4_prev_q_i_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_tag_q <= s3_tag_q;
      s4_skip_q <= s3_skip_q;
      s4_window_q <= s3_window_q;
      s4_shift_q <= s3_shift_q;
      s4_window_log2_q <= s3_window_log2_q;
      s4_samples_q <= s3_samples_q;
      s4_i_q <= s3_i_q;
      s4_q_q <= s3_q_q;
      s4_ii_q <= join_halves(s3_ii_q);
      s4_qq_q <= join_halves(s3_qq_q);
      s4_prev_i_i_q <= join_halves(s3_prev_i_i_q);
      s4_prev_q_q_q <= join_halves(s3_prev_q_q_q);
      s4_prev_i_q_q <= join_halves(s3_prev_i_q_q);
      s4_prev_q_i_q <= join_halves(s3_prev_q_i_q);
    end
  end

  // dot and cross products, sign corrected
  logic signed [2*NormW-1:0] s4_dot;
  logic signed [2*NormW-1:0] s4_cross;

  assign s4_dot   = s4_prev_i_i_q + s4_prev_q_q_q;
  assign s4_cross = s4_prev_i_q_q - s4_prev_q_i_q;

  logic s5_valid_q;
  tag_t s5_tag_q;
  logic s5_skip_q;
  window_t s5_window_q;
  logic [ShiftW-1:0] s5_shift_q;
  logic [WindowLog2W-1:0] s5_window_log2_q;
  logic [DUMP_LEN_W-1:0] s5_samples_q;
  logic signed [NormW-1:0] s5_i_q;
  logic signed [NormW-1:0] s5_q_q;
  logic [2*NormW-1:0] s5_ii_q;
  logic [2*NormW-1:0] s5_qq_q;
  logic signed [2*NormW-1:0] s5_cross_q;
  logic [2*NormW-1:0] s5_dot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      s5_tag_q <= s4_tag_q;
      s5_skip_q <= s4_skip_q;
      s5_window_q <= s4_window_q;
      s5_shift_q <= s4_shift_q;
      s5_window_log2_q <= s4_window_log2_q;
      s5_samples_q <= s4_samples_q;
      s5_i_q <= s4_i_q;
      s5_q_q <= s4_q_q;
      s5_ii_q <= s4_ii_q;
      s5_qq_q <= s4_qq_q;
      s5_cross_q <= s4_dot < 0 ? -s4_cross : s4_cross;
      s5_dot_q <= s4_dot < 0 ? -s4_dot : s4_dot;
    end
  end

  // accumulate and write back
  window_t s5_sum;
  window_t s5_next;
  logic s5_complete;

  always_comb begin
    s5_sum = s5_window_q;
    s5_sum.count = s5_window_q.count + 1'b1;
    s5_sum.window_log2 = s5_window_log2_q;
    s5_sum.shift = s5_shift_q;
    s5_sum.sum_ii = s5_window_q.sum_ii + SquareW'(s5_ii_q);
    s5_sum.sum_qq = s5_window_q.sum_qq + SquareW'(s5_qq_q);
    s5_sum.sum_samples = s5_window_q.sum_samples + SamplesSumW'(s5_samples_q);
    if (s5_window_q.prev_valid) begin
      s5_sum.sum_cross = s5_window_q.sum_cross + CrossSumW'(s5_cross_q);
      s5_sum.sum_dot   = s5_window_q.sum_dot + DotSumW'(s5_dot_q);
    end
    s5_sum.prev_i = s5_i_q;
    s5_sum.prev_q = s5_q_q;
    s5_sum.prev_valid = 1'b1;
  end

  assign s5_complete = !s5_skip_q && s5_sum.count == (CountW'(1) << s5_window_log2_q);

  always_comb begin
    s5_next = s5_sum;
    if (s5_skip_q) begin
      s5_next = s5_window_q;
      s5_next.prev_valid = 1'b0;
    end else if (s5_complete) begin
      s5_next.count = '0;
      s5_next.sum_ii = '0;
      s5_next.sum_qq = '0;
      s5_next.sum_samples = '0;
      s5_next.sum_cross = '0;
      s5_next.sum_dot = '0;
    end
  end

  csh_ram_1r1w #(
      .Depth(NumChannels),
      .Width(WindowW)
  ) u_window_ram (
      .clk_i  (clk_i),
      .we_i   (s5_valid_q),
      .waddr_i(ChanAddrW'(s5_tag_q.chan)),
      .wdata_i(s5_next),
      .re_i   (dump_valid_i),
      .raddr_i(ChanAddrW'(dump_i.chan)),
      .rdata_o(window_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= '0;
    end else if (s5_valid_q) begin
      known_q[ChanAddrW'(s5_tag_q.chan)] <= 1'b1;
    end
  end

  // window results
  logic s6_valid_q;
  tag_t s6_tag_q;
  logic [WindowLog2W-1:0] s6_window_log2_q;
  logic [SquareW-1:0] s6_sum_ii_q;
  logic [SquareW-1:0] s6_sum_qq_q;
  logic [SamplesSumW-1:0] s6_sum_samples_q;
  logic signed [CrossSumW-1:0] s6_sum_cross_q;
  logic [DotSumW-1:0] s6_sum_dot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s5_valid_q) begin
      s6_tag_q <= s5_tag_q;
      s6_tag_q.complete <= s5_complete;
      s6_window_log2_q <= s5_window_log2_q;
      s6_sum_ii_q <= s5_sum.sum_ii;
      s6_sum_qq_q <= s5_sum.sum_qq;
      s6_sum_samples_q <= s5_sum.sum_samples;
      s6_sum_cross_q <= s5_sum.sum_cross;
      s6_sum_dot_q <= s5_sum.sum_dot;
    end
  end

  // signal power and detector operands
  logic s7_valid_q;
  tag_t s7_tag_q;
  logic [WindowLog2W-1:0] s7_window_log2_q;
  logic s7_signal_q;
  logic s7_no_signal_q;
  logic s7_noise_zero_q;
  logic [SquareW-1:0] s7_signal_power_q;
  logic [SquareW-1:0] s7_noise_power_q;
  logic [SamplesSumW-1:0] s7_sum_samples_q;
  logic [SquareW:0] s7_wide_power_q;
  logic [CrossSumW-1:0] s7_cross_abs_q;
  logic [DotSumW-1:0] s7_sum_dot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid_q <= 1'b0;
    end else begin
      s7_valid_q <= s6_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s6_valid_q) begin
      s7_tag_q <= s6_tag_q;
      s7_window_log2_q <= s6_window_log2_q;
      s7_signal_q <= s6_sum_ii_q > s6_sum_qq_q;
      s7_no_signal_q <= s6_sum_ii_q < s6_sum_qq_q;
      s7_noise_zero_q <= s6_sum_qq_q == '0;
      s7_signal_power_q <= s6_sum_ii_q > s6_sum_qq_q ? s6_sum_ii_q - s6_sum_qq_q : '0;
      s7_noise_power_q <= s6_sum_qq_q;
      s7_sum_samples_q <= s6_sum_samples_q;
      s7_wide_power_q <= {1'b0, s6_sum_ii_q} + {1'b0, s6_sum_qq_q};
      s7_cross_abs_q <= s6_sum_cross_q < 0 ? CrossSumW'(-s6_sum_cross_q) : CrossSumW'(s6_sum_cross_q);
      s7_sum_dot_q <= s6_sum_dot_q;
    end
  end

  // leading ones and threshold products
  logic s8_valid_q;
  tag_t s8_tag_q;
  logic [WindowLog2W-1:0] s8_window_log2_q;
  logic s8_signal_q;
  logic s8_no_signal_q;
  logic s8_noise_zero_q;
  logic [SquareW-1:0] s8_signal_power_q;
  logic [SquareW-1:0] s8_noise_power_q;
  logic [SamplesSumW-1:0] s8_sum_samples_q;
  logic [5:0] s8_signal_msb_q;
  logic [5:0] s8_noise_msb_q;
  logic [5:0] s8_samples_msb_q;
  logic [SquareW+ThreshW/2:0] s8_carr_low_q;
  logic [SquareW+ThreshW/2:0] s8_carr_high_q;
  logic [DotSumW+ThreshW/2-1:0] s8_freq_low_q;
  logic [DotSumW+ThreshW/2-1:0] s8_freq_high_q;
  logic [CrossSumW-1:0] s8_cross_abs_q;
  logic s8_dot_zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s8_valid_q <= 1'b0;
    end else begin
      s8_valid_q <= s7_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s7_valid_q) begin
      s8_tag_q <= s7_tag_q;
      s8_window_log2_q <= s7_window_log2_q;
      s8_signal_q <= s7_signal_q;
      s8_no_signal_q <= s7_no_signal_q;
      s8_noise_zero_q <= s7_noise_zero_q;
      s8_signal_power_q <= s7_signal_power_q;
      s8_noise_power_q <= s7_noise_power_q;
      s8_sum_samples_q <= s7_sum_samples_q;
      s8_signal_msb_q <= msb(s7_signal_power_q);
      s8_noise_msb_q <= msb(s7_noise_power_q);
      s8_samples_msb_q <= msb(SquareW'(s7_sum_samples_q));
      s8_carr_low_q <= s7_wide_power_q * carr_thresh_q[ThreshW/2-1:0];
      s8_carr_high_q <= s7_wide_power_q * carr_thresh_q[ThreshW-1:ThreshW/2];
      s8_freq_low_q <= s7_sum_dot_q * freq_thresh_q[ThreshW/2-1:0];
      s8_freq_high_q <= s7_sum_dot_q * freq_thresh_q[ThreshW-1:ThreshW/2];
      s8_cross_abs_q <= s7_cross_abs_q;
      s8_dot_zero_q <= s7_sum_dot_q == '0;
    end
  end

  // both detectors compare against threshold products added from their two halves
  logic signed [CompareW-1:0] s8_carr_margin;
  logic signed [CompareW-1:0] s8_freq_margin;

  assign s8_carr_margin = (CompareW'(s8_signal_power_q) <<< 8) - CompareW'(s8_carr_low_q) -
      (CompareW'(s8_carr_high_q) <<< ThreshW / 2);
  assign s8_freq_margin = CompareW'(s8_freq_low_q) + (CompareW'(s8_freq_high_q) <<< ThreshW / 2) -
      (CompareW'(s8_cross_abs_q) <<< 8);

  // mantissa indices and detector compares
  logic s9_valid_q;
  tag_t s9_tag_q;
  logic [WindowLog2W-1:0] s9_window_log2_q;
  logic s9_signal_q;
  logic s9_noise_zero_q;
  logic [5:0] s9_signal_msb_q;
  logic [5:0] s9_noise_msb_q;
  logic [5:0] s9_samples_msb_q;
  logic [7:0] s9_signal_index_q;
  logic [7:0] s9_noise_index_q;
  logic [7:0] s9_samples_index_q;
  logic s9_carr_pass_q;
  logic s9_freq_pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s9_valid_q <= 1'b0;
    end else begin
      s9_valid_q <= s8_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s8_valid_q) begin
      s9_tag_q <= s8_tag_q;
      s9_window_log2_q <= s8_window_log2_q;
      s9_signal_q <= s8_signal_q;
      s9_noise_zero_q <= s8_noise_zero_q;
      s9_signal_msb_q <= s8_signal_msb_q;
      s9_noise_msb_q <= s8_noise_msb_q;
      s9_samples_msb_q <= s8_samples_msb_q;
      s9_signal_index_q <= mantissa(s8_signal_power_q, s8_signal_msb_q);
      s9_noise_index_q <= mantissa(s8_noise_power_q, s8_noise_msb_q);
      s9_samples_index_q <= mantissa(SquareW'(s8_sum_samples_q), s8_samples_msb_q);
      s9_carr_pass_q <= !s8_no_signal_q && s8_carr_margin >= 0;
      s9_freq_pass_q <= !s8_dot_zero_q && s8_freq_margin >= 0;
    end
  end

  // logarithms
  logic [15:0] signal_fraction;
  logic [15:0] noise_fraction;
  logic [15:0] samples_fraction;

  csh_lock_log2_rom u_signal_rom (
      .index_i(s9_signal_index_q),
      .value_o(signal_fraction)
  );

  csh_lock_log2_rom u_noise_rom (
      .index_i(s9_noise_index_q),
      .value_o(noise_fraction)
  );

  csh_lock_log2_rom u_samples_rom (
      .index_i(s9_samples_index_q),
      .value_o(samples_fraction)
  );

  logic s10_valid_q;
  tag_t s10_tag_q;
  logic [WindowLog2W-1:0] s10_window_log2_q;
  logic s10_signal_q;
  logic s10_noise_zero_q;
  logic s10_carr_pass_q;
  logic s10_freq_pass_q;
  logic [LogW-1:0] s10_signal_log_q;
  logic [LogW-1:0] s10_noise_log_q;
  logic [LogW-1:0] s10_samples_log_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s10_valid_q <= 1'b0;
    end else begin
      s10_valid_q <= s9_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s9_valid_q) begin
      s10_tag_q <= s9_tag_q;
      s10_window_log2_q <= s9_window_log2_q;
      s10_signal_q <= s9_signal_q;
      s10_noise_zero_q <= s9_noise_zero_q;
      s10_carr_pass_q <= s9_carr_pass_q;
      s10_freq_pass_q <= s9_freq_pass_q;
      s10_signal_log_q <= {s9_signal_msb_q, signal_fraction};
      s10_noise_log_q <= {s9_noise_msb_q, noise_fraction};
      s10_samples_log_q <= {s9_samples_msb_q, samples_fraction};
    end
  end

  // log of C/N0 in units of 2^-16
  logic signed [DiffW-1:0] s10_log_cn0;

  assign s10_log_cn0 = DiffW'(s10_signal_log_q) - DiffW'(s10_noise_log_q) -
      DiffW'(s10_samples_log_q) + (DiffW'(s10_window_log2_q) <<< 16) - (DiffW'(1) <<< 16) +
      LogSampleRate;

  logic s11_valid_q;
  tag_t s11_tag_q;
  logic s11_signal_q;
  logic s11_noise_zero_q;
  logic s11_carr_pass_q;
  logic s11_freq_pass_q;
  logic signed [DiffW-1:0] s11_log_cn0_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s11_valid_q <= 1'b0;
    end else begin
      s11_valid_q <= s10_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s10_valid_q) begin
      s11_tag_q <= s10_tag_q;
      s11_signal_q <= s10_signal_q;
      s11_noise_zero_q <= s10_noise_zero_q;
      s11_carr_pass_q <= s10_carr_pass_q;
      s11_freq_pass_q <= s10_freq_pass_q;
      s11_log_cn0_q <= s10_log_cn0;
    end
  end

  // scale to dB, the constant split in two, 12330 = 12288 + 42
  localparam logic signed [15:0] DbScaleHigh = 16'sd12288;
  localparam logic signed [15:0] DbScaleLow = DbScale - DbScaleHigh;

  logic s12_valid_q;
  tag_t s12_tag_q;
  logic s12_signal_q;
  logic s12_noise_zero_q;
  logic s12_carr_pass_q;
  logic s12_freq_pass_q;
  logic signed [ProductW-1:0] s12_high_q;
  logic signed [ProductW-1:0] s12_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s12_valid_q <= 1'b0;
    end else begin
      s12_valid_q <= s11_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s11_valid_q) begin
      s12_tag_q <= s11_tag_q;
      s12_signal_q <= s11_signal_q;
      s12_noise_zero_q <= s11_noise_zero_q;
      s12_carr_pass_q <= s11_carr_pass_q;
      s12_freq_pass_q <= s11_freq_pass_q;
      s12_high_q <= ProductW'(s11_log_cn0_q) * ProductW'(DbScaleHigh);
      s12_low_q <= ProductW'(s11_log_cn0_q) * ProductW'(DbScaleLow);
    end
  end

  logic s13_valid_q;
  tag_t s13_tag_q;
  logic s13_signal_q;
  logic s13_noise_zero_q;
  logic s13_carr_pass_q;
  logic s13_freq_pass_q;
  logic signed [ProductW-1:0] s13_product_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s13_valid_q <= 1'b0;
    end else begin
      s13_valid_q <= s12_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s12_valid_q) begin
      s13_tag_q <= s12_tag_q;
      s13_signal_q <= s12_signal_q;
      s13_noise_zero_q <= s12_noise_zero_q;
      s13_carr_pass_q <= s12_carr_pass_q;
      s13_freq_pass_q <= s12_freq_pass_q;
      s13_product_q <= s12_high_q + s12_low_q;
    end
  end

  // round, clamp and evaluate the flags
  logic signed [ProductW-1:0] s13_rounded;
  logic [CN0_W-1:0] s13_cn0;
  logic s13_code_pass;
  logic s13_act;
  report_t s13_old;
  report_t s13_start;
  report_t s13_new;
  report_t status_read;
  record_t s13_record;
  logic [ChanAddrW-1:0] status_addr;

  assign s13_rounded = (s13_product_q + (ProductW'(1) <<< 19)) >>> 20;

  always_comb begin
    if (!s13_signal_q) begin
      s13_cn0 = '0;
    end else if (s13_noise_zero_q) begin
      s13_cn0 = '1;
    end else if (s13_rounded < 0) begin
      s13_cn0 = '0;
    end else if (s13_rounded > $signed(ProductW'(16'hffff))) begin
      s13_cn0 = '1;
    end else begin
      s13_cn0 = s13_rounded[CN0_W-1:0];
    end
  end

  assign s13_code_pass = s13_cn0 >= cn0_thresh_q;
  assign s13_act = s13_valid_q && (s13_tag_q.restart || s13_tag_q.complete);

  function automatic logic [LockCountW-1:0] step_count(logic [LockCountW-1:0] count,
                                                       logic [LockCountW-1:0] limit, logic pass);
    logic [LockCountW-1:0] held;
    held = count > limit ? limit : count;
    if (pass) begin
      return held == limit ? limit : held + 1'b1;
    end
    return held == '0 ? '0 : held - 1'b1;
  endfunction

  function automatic logic step_flag(logic [LockCountW-1:0] count, logic [LockCountW-1:0] limit,
                                     logic flag);
    if (count == limit) begin
      return 1'b1;
    end else if (count == '0) begin
      return 1'b0;
    end
    return flag;
  endfunction

  logic [1:0][ReportW-1:0] report_rdata;

  assign s13_old = report_t'(report_rdata[0]);

  always_comb begin
    s13_start = s13_tag_q.restart ? '0 : s13_old;
    s13_new   = s13_start;
    if (s13_tag_q.complete) begin
      s13_new.cn0 = s13_cn0;
      s13_new.code_count = step_count(s13_start.code_count, lock_count_q, s13_code_pass);
      s13_new.freq_count =
          step_count(s13_start.freq_count, lock_count_q, s13_freq_pass_q && s13_code_pass);
      s13_new.carr_count =
          step_count(s13_start.carr_count, lock_count_q, s13_carr_pass_q && s13_code_pass);
      s13_new.code_lock = step_flag(s13_new.code_count, lock_count_q, s13_start.code_lock);
      s13_new.freq_lock = step_flag(s13_new.freq_count, lock_count_q, s13_start.freq_lock);
      s13_new.carr_lock = step_flag(s13_new.carr_count, lock_count_q, s13_start.carr_lock);
    end
  end

  csh_regfile #(
      .Depth        (NumChannels),
      .Width        (ReportW),
      .ReadPorts    (2),
      .ResetContents(1'b1)
  ) u_report (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (s13_act),
      .waddr_i(ChanAddrW'(s13_tag_q.chan)),
      .wdata_i(s13_new),
      .raddr_i({status_addr, ChanAddrW'(s13_tag_q.chan)}),
      .rdata_o({report_rdata[1], report_rdata[0]})
  );

  assign status_read = report_t'(report_rdata[1]);

  always_comb begin
    s13_record.chan = s13_tag_q.chan;
    s13_record.gen = s13_tag_q.gen;
    s13_record.apply_index = s13_tag_q.apply_index;
    s13_record.cn0 = s13_new.cn0;
    s13_record.lock.sync = 1'b0;
    s13_record.lock.code_lock = s13_new.code_lock;
    s13_record.lock.freq_lock = s13_new.freq_lock;
    s13_record.lock.carr_lock = s13_new.carr_lock;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_lock_change_o <= 1'b0;
    end else begin
      irq_lock_change_o <= s13_act &&
          {s13_new.code_lock, s13_new.freq_lock, s13_new.carr_lock} !=
          {s13_old.code_lock, s13_old.freq_lock, s13_old.carr_lock};
    end
  end

  // update queue, at most one waiting record per channel
  logic [NumChannels-1:0] waiting_q;
  logic record_waiting;
  logic enqueue;
  logic replace;
  logic order_ready;
  logic order_valid;
  logic [ChanAddrW-1:0] order_head;
  logic [$clog2(OrderDepth+3):0] order_level;
  logic issue;
  logic upd_valid_q;
  record_t head_record;

  assign record_waiting = waiting_q[ChanAddrW'(s13_tag_q.chan)];
  assign enqueue = s13_act && !record_waiting;
  assign replace = s13_act && record_waiting;

  // A record is read out only when no new record of its channel is written in the same cycle,
  // because the RAM gives the old word on such a read and the newer record would be lost.
  assign issue = order_valid && (!upd_valid_q || upd_ready_i) &&
      !(s13_act && ChanAddrW'(s13_tag_q.chan) == order_head);

  csh_rec_fifo #(
      .Depth(OrderDepth),
      .Width(ChanAddrW)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (enqueue),
      .in_ready_o (order_ready),
      .in_data_i  (ChanAddrW'(s13_tag_q.chan)),
      .out_valid_o(order_valid),
      .out_ready_i(issue),
      .out_data_o (order_head),
      .level_o    (order_level)
  );

  csh_ram_1r1w #(
      .Depth(NumChannels),
      .Width(RecordW)
  ) u_record_ram (
      .clk_i  (clk_i),
      .we_i   (s13_act),
      .waddr_i(ChanAddrW'(s13_tag_q.chan)),
      .wdata_i(s13_record),
      .re_i   (issue),
      .raddr_i(order_head),
      .rdata_o(head_record)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q   <= '0;
      upd_valid_q <= 1'b0;
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (s13_act && ChanAddrW'(s13_tag_q.chan) == ChanAddrW'(c)) begin
          waiting_q[c] <= 1'b1;
        end else if (issue && order_head == ChanAddrW'(c)) begin
          waiting_q[c] <= 1'b0;
        end
      end
      if (issue) begin
        upd_valid_q <= 1'b1;
      end else if (upd_ready_i) begin
        upd_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    upd_o = '0;
    upd_o.chan = head_record.chan;
    upd_o.gen = head_record.gen;
    upd_o.apply_index = head_record.apply_index;
    upd_o.host = 1'b0;
    upd_o.cn0_vld = 1'b1;
    upd_o.cn0 = head_record.cn0;
    upd_o.lock_vld = 1'b1;
    upd_o.lock = head_record.lock;
  end

  assign upd_valid_o = upd_valid_q;

  // register access
  localparam logic [11:0] OffCtrl = 12'h000;
  localparam logic [11:0] OffCn0Thresh = 12'h004;
  localparam logic [11:0] OffCarrThresh = 12'h008;
  localparam logic [11:0] OffFreqThresh = 12'h00C;
  localparam logic [11:0] OffUpdates = 12'h010;
  localparam logic [11:0] OffSkipped = 12'h014;
  localparam logic [11:0] OffLost = 12'h018;
  localparam logic [11:0] OffStatus = 12'h100;

  logic [11:0] offset;
  logic [31:0] write_mask;
  logic [31:0] ctrl_value;
  logic [31:0] ctrl_written;
  logic [31:0] cn0_thresh_written;
  logic [31:0] carr_thresh_written;
  logic [31:0] freq_thresh_written;
  logic access;
  logic status_hit;
  logic [11:0] status_offset;
  reg_rsp_t rsp_d;
  reg_rsp_t rsp_q;
  logic write_ctrl;
  logic write_cn0;
  logic write_carr;
  logic write_freq;

  assign offset = reg_req_i.addr[11:0];
  assign access = reg_req_i.valid && !rsp_q.ready;
  assign status_offset = offset - OffStatus;
  assign status_hit = offset >= OffStatus && offset < OffStatus + 12'(4 * NumChannels);
  assign status_addr = ChanAddrW'(status_offset[11:2]);

  for (genvar b = 0; b < 4; b++) begin : g_mask
    assign write_mask[8*b+:8] = {8{reg_req_i.wstrb[b]}};
  end

  assign ctrl_value = {21'b0, lock_count_q, 5'b0, window_log2_q};
  assign ctrl_written = (ctrl_value & ~write_mask) | (reg_req_i.wdata & write_mask);
  assign cn0_thresh_written = ({16'b0, cn0_thresh_q} & ~write_mask) |
      (reg_req_i.wdata & write_mask);
  assign carr_thresh_written = ({24'b0, carr_thresh_q} & ~write_mask) |
      (reg_req_i.wdata & write_mask);
  assign freq_thresh_written = ({24'b0, freq_thresh_q} & ~write_mask) |
      (reg_req_i.wdata & write_mask);

  always_comb begin
    rsp_d = '0;
    write_ctrl = 1'b0;
    write_cn0 = 1'b0;
    write_carr = 1'b0;
    write_freq = 1'b0;
    if (access) begin
      rsp_d.ready = 1'b1;
      if (offset[1:0] != 2'b00) begin
        rsp_d.err = 1'b1;
      end else if (status_hit) begin
        rsp_d.err = reg_req_i.write;
        rsp_d.rdata = reg_req_i.write ? '0 :
            {12'b0, 1'b0, status_read.code_lock, status_read.freq_lock, status_read.carr_lock,
             status_read.cn0};
      end else begin
        unique case (offset)
          OffCtrl: begin
            if (reg_req_i.write) begin
              rsp_d.err  = ctrl_written[10:8] == '0;
              write_ctrl = !rsp_d.err;
            end else begin
              rsp_d.rdata = ctrl_value;
            end
          end
          OffCn0Thresh: begin
            write_cn0   = reg_req_i.write;
            rsp_d.rdata = reg_req_i.write ? '0 : {16'b0, cn0_thresh_q};
          end
          OffCarrThresh: begin
            write_carr  = reg_req_i.write;
            rsp_d.rdata = reg_req_i.write ? '0 : {24'b0, carr_thresh_q};
          end
          OffFreqThresh: begin
            write_freq  = reg_req_i.write;
            rsp_d.rdata = reg_req_i.write ? '0 : {24'b0, freq_thresh_q};
          end
          OffUpdates: begin
            rsp_d.err   = reg_req_i.write;
            rsp_d.rdata = reg_req_i.write ? '0 : updates_q;
          end
          OffSkipped: begin
            rsp_d.err   = reg_req_i.write;
            rsp_d.rdata = reg_req_i.write ? '0 : skipped_q;
          end
          OffLost: begin
            rsp_d.err   = reg_req_i.write;
            rsp_d.rdata = reg_req_i.write ? '0 : lost_q;
          end
          default: rsp_d.err = 1'b1;
        endcase
      end
    end
  end

  assign clear_stats = write_ctrl && ctrl_written[31];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
      window_log2_q <= WindowLog2W'(5);
      lock_count_q <= LockCountW'(3);
      cn0_thresh_q <= 16'h1C00;
      carr_thresh_q <= ThreshW'(64);
      freq_thresh_q <= ThreshW'(64);
    end else begin
      rsp_q <= rsp_d;
      if (write_ctrl) begin
        window_log2_q <= ctrl_written[2:0];
        lock_count_q  <= ctrl_written[10:8];
      end
      if (write_cn0) begin
        cn0_thresh_q <= cn0_thresh_written[15:0];
      end
      if (write_carr) begin
        carr_thresh_q <= carr_thresh_written[7:0];
      end
      if (write_freq) begin
        freq_thresh_q <= freq_thresh_written[7:0];
      end
    end
  end

  assign reg_rsp_o = rsp_q;

  // statistics
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      updates_q <= '0;
      skipped_q <= '0;
      lost_q <= '0;
    end else if (clear_stats) begin
      updates_q <= '0;
      skipped_q <= '0;
      lost_q <= '0;
    end else begin
      if (s13_act) begin
        updates_q <= updates_q + 1'b1;
      end
      if (replace) begin
        lost_q <= lost_q + 1'b1;
      end
      if (s5_valid_q && s5_skip_q) begin
        skipped_q <= skipped_q + 1'b1;
      end
    end
  end

  logic unused;
  assign unused = ^{round_i, order_level, dump_i.period_count, dump_i.carr_freq, dump_i.code_freq,
                    dump_i.acc[TapVe], dump_i.acc[TapE], dump_i.acc[TapL], dump_i.acc[TapVl],
                    dump_i.flags.slew, s1_flags_q.slew, status_offset[1:0],
                    status_offset[11:ChanAddrW+2], status_read.code_count, status_read.freq_count,
                    status_read.carr_count, ctrl_written[30:11], ctrl_written[7:3],
                    cn0_thresh_written[31:16], carr_thresh_written[31:8], freq_thresh_written[31:8]};

  `CSH_ASSERT_STATIC(ChannelsFitWidth, NumChannels <= 2 ** CHAN_W)
  `CSH_ASSERT_KNOWN(DumpValidKnown, dump_valid_i, clk_i, rst_ni)
  `CSH_ASSERT(DumpChannelInRange, dump_valid_i |-> 32'(dump_i.chan) < NumChannels, clk_i, rst_ni)
  `CSH_ASSERT_NEVER(
      ChannelTwiceInFlight,
      dump_valid_i && ((s1_valid_q && s1_chan_q == dump_i.chan) || (s2_valid_q && s2_tag_q.chan == dump_i.chan) || (s3_valid_q && s3_tag_q.chan == dump_i.chan) || (s4_valid_q && s4_tag_q.chan == dump_i.chan) || (s5_valid_q && s5_tag_q.chan == dump_i.chan)),
      clk_i, rst_ni)
  `CSH_ASSERT_NEVER(OrderQueueOverflow, enqueue && !order_ready, clk_i, rst_ni)
  `CSH_ASSERT(IssueWaiting, issue |-> waiting_q[order_head], clk_i, rst_ni)
  `CSH_ASSERT(IssuedChannelMatches, issue |=> upd_o.chan == chan_t'($past(order_head)), clk_i,
              rst_ni)
  `CSH_ASSERT(OrderHoldsWaiting, 32'(order_level) == 32'($countones(waiting_q)), clk_i, rst_ni)
  `CSH_ASSERT(UpdateHeld, upd_valid_o && !upd_ready_i |=> upd_valid_o && $stable(upd_o), clk_i,
              rst_ni)
  `CSH_ASSERT(CountBelowWindow,
              s5_valid_q && !s5_skip_q |-> s5_sum.count <= (CountW'(1) << s5_window_log2_q), clk_i,
              rst_ni)
  `CSH_ASSERT_KNOWN(UpdateValidKnown, upd_valid_o, clk_i, rst_ni)
  `CSH_ASSERT(RegisterAnswerOneCycle, rsp_q.ready |=> !rsp_q.ready, clk_i, rst_ni)

endmodule
