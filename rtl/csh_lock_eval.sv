`include "csh_assert.svh"

module csh_lock_eval
  import csh_pkg::*;
  import csh_lock_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    sums_valid_i,
    input  tag_t                                    sums_tag_i,
    input  sums_t                                   sums_i,
    input  logic     [OperandSegs-1:0][ThreshW-1:0] carr_thresh_i,
    input  logic     [OperandSegs-1:0][ThreshW-1:0] freq_thresh_i,
    output logic                                    estimate_valid_o,
    output outcome_t                                outcome_o,
    output logic     [      DiffW-1:0]              log_offset_o
);

  localparam int unsigned LogW = 22;
  localparam int unsigned NibbleW = ThreshW / 2;
  localparam logic signed [DiffW-1:0] LogSampleRate = DiffW'(1657163);

  // evaluation widths
  localparam int unsigned PowerW = SquareW + 1;
  localparam int unsigned PowerLowW = 19;
  localparam int unsigned PowerHighW = PowerW - PowerLowW;
  localparam int unsigned OperandSegW = 12;
  localparam int unsigned NibbleProdW = OperandSegW + NibbleW;

  // detector margins, summed in segments with a carry word between stages
  localparam int unsigned MarginW = 48;
  localparam int unsigned MarginSegW = 16;
  localparam int unsigned CarryW = 4;
  localparam int unsigned MarginRows = 2 * OperandSegs + 2;

  // mantissa index: the eight bits below the leading one
  function automatic logic [7:0] mantissa(logic [SquareW-1:0] value, logic [5:0] position);
    return 8'((value << (6'(SquareW - 1) - position)) >> (SquareW - 9));
  endfunction

  // width of a nibble product, narrower for the top operand segment
  function automatic int unsigned part_width(int unsigned segment);
    return segment == OperandSegs - 1 ? PowerW - OperandSegW * segment + NibbleW : NibbleProdW;
  endfunction

  // A product of width w at shift s enters the carrier margin inverted, which is its negation
  // less 2^s and plus 2^(s + w), so the constant row adds 2^s and takes 2^(s + w) for each.
  function automatic logic [MarginW-1:0] margin_constant();
    logic [MarginW-1:0] sum;
    sum = '0;
    for (int unsigned j = 0; j < OperandSegs; j++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        sum = sum + (MarginW'(1) << (OperandSegW * j + NibbleW * h)) -
            (MarginW'(1) << (OperandSegW * j + NibbleW * h + part_width(j)));
      end
    end
    return sum;
  endfunction

  localparam logic [MarginW-1:0] CarrConstant = margin_constant();

  // signal and wideband power, low halves
  logic s11_valid_q;
  tag_t s11_tag_q;
  logic s11_noise_zero_q;
  logic s11_dot_zero_q;
  logic [PowerLowW:0] s11_diff_low_q;
  logic [PowerLowW:0] s11_wide_low_q;
  logic [SquareW-PowerLowW-1:0] s11_ii_high_q;
  logic [SquareW-PowerLowW-1:0] s11_qq_high_q;
  logic [SquareW-1:0] s11_noise_power_q;
  logic [SamplesSumW-1:0] s11_sum_samples_q;
  logic signed [CrossSumW-1:0] s11_sum_cross_q;
  logic [DotSumW-1:0] s11_sum_dot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s11_valid_q <= 1'b0;
    end else begin
      s11_valid_q <= sums_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sums_valid_i) begin
      s11_tag_q <= sums_tag_i;
      s11_noise_zero_q <= sums_i.sum_qq == '0;
      s11_dot_zero_q <= sums_i.sum_dot == '0;
      s11_diff_low_q <= (PowerLowW + 1)'(sums_i.sum_ii[PowerLowW-1:0]) +
          {1'b0, ~sums_i.sum_qq[PowerLowW-1:0]} + 1'b1;
      s11_wide_low_q <= (PowerLowW + 1)'(sums_i.sum_ii[PowerLowW-1:0]) +
          (PowerLowW + 1)'(sums_i.sum_qq[PowerLowW-1:0]);
      s11_ii_high_q <= sums_i.sum_ii[SquareW-1:PowerLowW];
      s11_qq_high_q <= sums_i.sum_qq[SquareW-1:PowerLowW];
      s11_noise_power_q <= sums_i.sum_qq;
      s11_sum_samples_q <= sums_i.sum_samples;
      s11_sum_cross_q <= sums_i.sum_cross;
      s11_sum_dot_q <= sums_i.sum_dot;
    end
  end

  // SI - SQ and SI + SQ
  logic s12_valid_q;
  tag_t s12_tag_q;
  logic s12_noise_zero_q;
  logic s12_dot_zero_q;
  logic signed [PowerW-1:0] s12_diff_q;
  logic [PowerW-1:0] s12_wide_power_q;
  logic [SquareW-1:0] s12_noise_power_q;
  logic [SamplesSumW-1:0] s12_sum_samples_q;
  logic signed [CrossSumW-1:0] s12_sum_cross_q;
  logic [DotSumW-1:0] s12_sum_dot_q;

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
      s12_noise_zero_q <= s11_noise_zero_q;
      s12_dot_zero_q <= s11_dot_zero_q;
      s12_diff_q <= {
        PowerHighW'(s11_ii_high_q) + ~PowerHighW'(s11_qq_high_q) +
            PowerHighW'(s11_diff_low_q[PowerLowW]),
        s11_diff_low_q[PowerLowW-1:0]
      };
      s12_wide_power_q <= {
        PowerHighW'(s11_ii_high_q) + PowerHighW'(s11_qq_high_q) +
            PowerHighW'(s11_wide_low_q[PowerLowW]),
        s11_wide_low_q[PowerLowW-1:0]
      };
      s12_noise_power_q <= s11_noise_power_q;
      s12_sum_samples_q <= s11_sum_samples_q;
      s12_sum_cross_q <= s11_sum_cross_q;
      s12_sum_dot_q <= s11_sum_dot_q;
    end
  end

  // leading ones and the nibble products of the detector thresholds
  logic [SquareW-1:0] s12_signal_power;

  assign s12_signal_power = s12_diff_q[PowerW-1] ? '0 : s12_diff_q[SquareW-1:0];

  logic s13_valid_q;
  tag_t s13_tag_q;
  logic s13_signal_q;
  logic s13_noise_zero_q;
  logic s13_dot_zero_q;
  logic [SquareW-1:0] s13_signal_power_q;
  logic [SquareW-1:0] s13_noise_power_q;
  logic [SamplesSumW-1:0] s13_sum_samples_q;
  logic [5:0] s13_signal_msb_q;
  logic [5:0] s13_noise_msb_q;
  logic [5:0] s13_samples_msb_q;
  logic signed [PowerW-1:0] s13_diff_q;
  logic signed [CrossSumW-1:0] s13_sum_cross_q;
  logic [OperandSegs-1:0][1:0][NibbleProdW-1:0] s13_carr_parts_q;
  logic [OperandSegs-1:0][1:0][NibbleProdW-1:0] s13_freq_parts_q;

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
      s13_signal_q <= s12_signal_power != '0;
      s13_noise_zero_q <= s12_noise_zero_q;
      s13_dot_zero_q <= s12_dot_zero_q;
      s13_signal_power_q <= s12_signal_power;
      s13_noise_power_q <= s12_noise_power_q;
      s13_sum_samples_q <= s12_sum_samples_q;
      s13_signal_msb_q <= msb(s12_signal_power);
      s13_noise_msb_q <= msb(s12_noise_power_q);
      s13_samples_msb_q <= msb(SquareW'(s12_sum_samples_q));
      s13_diff_q <= s12_diff_q;
      s13_sum_cross_q <= s12_sum_cross_q;
      for (int unsigned j = 0; j < OperandSegs; j++) begin
        for (int unsigned h = 0; h < 2; h++) begin
          s13_carr_parts_q[j][h] <=
              NibbleProdW'(OperandSegW'(s12_wide_power_q >> (OperandSegW * j))) *
              NibbleProdW'(carr_thresh_i[j][NibbleW*h+:NibbleW]);
          s13_freq_parts_q[j][h] <=
              NibbleProdW'(OperandSegW'(s12_sum_dot_q >> (OperandSegW * j))) *
              NibbleProdW'(freq_thresh_i[j][NibbleW*h+:NibbleW]);
        end
      end
    end
  end

  // Detector margins: carrier 256 (SI - SQ) - CARR_THRESH (SI + SQ), frequency
  // FREQ_THRESH FD - 256 |FC|, each passing when not negative. The rows are summed in 16-bit
  // segments, one a stage, and only the sign of the last is kept. Products enter the carrier
  // margin inverted, with their correction in a constant row.
  // rows of the two margins, from the registered nibble products
  function automatic logic [MarginRows-1:0][MarginW-1:0] carr_rows(
      logic [OperandSegs-1:0][1:0][NibbleProdW-1:0] parts, logic signed [PowerW-1:0] diff);
    logic [MarginRows-1:0][MarginW-1:0] rows;
    for (int unsigned j = 0; j < OperandSegs; j++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        rows[2*j+h] = (MarginW'(~parts[j][h]) & ((MarginW'(1) << part_width(j)) - 1'b1)) <<
            (OperandSegW * j + NibbleW * h);
      end
    end
    rows[2*OperandSegs]   = MarginW'(diff) << 8;
    rows[2*OperandSegs+1] = CarrConstant;
    return rows;
  endfunction

  function automatic logic [MarginRows-1:0][MarginW-1:0] freq_rows(
      logic [OperandSegs-1:0][1:0][NibbleProdW-1:0] parts, logic signed [CrossSumW-1:0] cross_sum);
    logic [MarginRows-1:0][MarginW-1:0] rows;
    logic positive;
    positive = !cross_sum[CrossSumW-1];
    for (int unsigned j = 0; j < OperandSegs; j++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        rows[2*j+h] = MarginW'(parts[j][h]) << (OperandSegW * j + NibbleW * h);
      end
    end
    rows[2*OperandSegs]   = MarginW'($signed(cross_sum ^ {CrossSumW{positive}})) << 8;
    rows[2*OperandSegs+1] = MarginW'(positive) << 8;
    return rows;
  endfunction

  // one segment of a margin, with the carry word of the segment below
  function automatic logic [MarginSegW+CarryW-1:0] margin_segment(
      logic [MarginRows-1:0][MarginW-1:0] rows, int unsigned segment, logic [CarryW-1:0] carry);
    logic [MarginSegW+CarryW-1:0] sum;
    sum = (MarginSegW + CarryW)'(carry);
    for (int unsigned r = 0; r < MarginRows; r++) begin
      sum = sum + (MarginSegW + CarryW)'(rows[r][MarginSegW*segment+:MarginSegW]);
    end
    return sum;
  endfunction

  logic [MarginSegW+CarryW-1:0] s13_carr_segment;
  logic [MarginSegW+CarryW-1:0] s13_freq_segment;
  logic [7:0] s13_signal_index;
  logic [7:0] s13_noise_index;
  logic [7:0] s13_samples_index;

  assign s13_carr_segment  = margin_segment(carr_rows(s13_carr_parts_q, s13_diff_q), 0, '0);
  assign s13_freq_segment  = margin_segment(freq_rows(s13_freq_parts_q, s13_sum_cross_q), 0, '0);
  assign s13_signal_index  = mantissa(s13_signal_power_q, s13_signal_msb_q);
  assign s13_noise_index   = mantissa(s13_noise_power_q, s13_noise_msb_q);
  assign s13_samples_index = mantissa(SquareW'(s13_sum_samples_q), s13_samples_msb_q);

  // mantissa indices and the first margin segments
  logic s14_valid_q;
  tag_t s14_tag_q;
  logic s14_signal_q;
  logic s14_noise_zero_q;
  logic s14_dot_zero_q;
  logic [5:0] s14_signal_msb_q;
  logic [5:0] s14_noise_msb_q;
  logic [5:0] s14_samples_msb_q;
  logic [7:0] s14_signal_index_q;
  logic [7:0] s14_noise_index_q;
  logic [7:0] s14_samples_index_q;
  logic signed [PowerW-1:0] s14_diff_q;
  logic signed [CrossSumW-1:0] s14_sum_cross_q;
  logic [OperandSegs-1:0][1:0][NibbleProdW-1:0] s14_carr_parts_q;
  logic [OperandSegs-1:0][1:0][NibbleProdW-1:0] s14_freq_parts_q;
  logic [CarryW-1:0] s14_carr_carry_q;
  logic [CarryW-1:0] s14_freq_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s14_valid_q <= 1'b0;
    end else begin
      s14_valid_q <= s13_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s13_valid_q) begin
      s14_tag_q <= s13_tag_q;
      s14_signal_q <= s13_signal_q;
      s14_noise_zero_q <= s13_noise_zero_q;
      s14_dot_zero_q <= s13_dot_zero_q;
      s14_signal_msb_q <= s13_signal_msb_q;
      s14_noise_msb_q <= s13_noise_msb_q;
      s14_samples_msb_q <= s13_samples_msb_q;
      s14_signal_index_q <= s13_signal_index;
      s14_noise_index_q <= s13_noise_index;
      s14_samples_index_q <= s13_samples_index;
      s14_diff_q <= s13_diff_q;
      s14_sum_cross_q <= s13_sum_cross_q;
      s14_carr_parts_q <= s13_carr_parts_q;
      s14_freq_parts_q <= s13_freq_parts_q;
      s14_carr_carry_q <= s13_carr_segment[MarginSegW+:CarryW];
      s14_freq_carry_q <= s13_freq_segment[MarginSegW+:CarryW];
    end
  end

  // logarithms and the second margin segments
  logic [15:0] signal_fraction;
  logic [15:0] noise_fraction;
  logic [15:0] samples_fraction;
  logic [MarginSegW+CarryW-1:0] s14_carr_segment;
  logic [MarginSegW+CarryW-1:0] s14_freq_segment;

  csh_lock_log2_rom u_signal_rom (
      .index_i(s14_signal_index_q),
      .value_o(signal_fraction)
  );

  csh_lock_log2_rom u_noise_rom (
      .index_i(s14_noise_index_q),
      .value_o(noise_fraction)
  );

  csh_lock_log2_rom u_samples_rom (
      .index_i(s14_samples_index_q),
      .value_o(samples_fraction)
  );

  assign s14_carr_segment = margin_segment(
      carr_rows(s14_carr_parts_q, s14_diff_q), 1, s14_carr_carry_q
  );
  assign s14_freq_segment = margin_segment(
      freq_rows(s14_freq_parts_q, s14_sum_cross_q), 1, s14_freq_carry_q
  );

  logic s15_valid_q;
  tag_t s15_tag_q;
  logic s15_signal_q;
  logic s15_noise_zero_q;
  logic s15_dot_zero_q;
  logic [LogW-1:0] s15_signal_log_q;
  logic [LogW-1:0] s15_noise_log_q;
  logic [LogW-1:0] s15_samples_log_q;
  logic signed [PowerW-1:0] s15_diff_q;
  logic signed [CrossSumW-1:0] s15_sum_cross_q;
  logic [OperandSegs-1:0][1:0][NibbleProdW-1:0] s15_carr_parts_q;
  logic [OperandSegs-1:0][1:0][NibbleProdW-1:0] s15_freq_parts_q;
  logic [CarryW-1:0] s15_carr_carry_q;
  logic [CarryW-1:0] s15_freq_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s15_valid_q <= 1'b0;
    end else begin
      s15_valid_q <= s14_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s14_valid_q) begin
      s15_tag_q <= s14_tag_q;
      s15_signal_q <= s14_signal_q;
      s15_noise_zero_q <= s14_noise_zero_q;
      s15_dot_zero_q <= s14_dot_zero_q;
      s15_signal_log_q <= {s14_signal_msb_q, signal_fraction};
      s15_noise_log_q <= {s14_noise_msb_q, noise_fraction};
      s15_samples_log_q <= {s14_samples_msb_q, samples_fraction};
      s15_diff_q <= s14_diff_q;
      s15_sum_cross_q <= s14_sum_cross_q;
      s15_carr_parts_q <= s14_carr_parts_q;
      s15_freq_parts_q <= s14_freq_parts_q;
      s15_carr_carry_q <= s14_carr_segment[MarginSegW+:CarryW];
      s15_freq_carry_q <= s14_freq_segment[MarginSegW+:CarryW];
    end
  end

  // log of C/N0 in units of 2^-16, and the signs of the margins
  logic signed [DiffW-1:0] s15_log_cn0;
  logic [MarginSegW+CarryW-1:0] s15_carr_segment;
  logic [MarginSegW+CarryW-1:0] s15_freq_segment;

  assign s15_log_cn0 = DiffW'(s15_signal_log_q) - DiffW'(s15_noise_log_q) -
      DiffW'(s15_samples_log_q) + (DiffW'(s15_tag_q.window_log2) <<< 16) - (DiffW'(1) <<< 16) +
      LogSampleRate;
  assign s15_carr_segment = margin_segment(
      carr_rows(s15_carr_parts_q, s15_diff_q), 2, s15_carr_carry_q
  );
  assign s15_freq_segment = margin_segment(
      freq_rows(s15_freq_parts_q, s15_sum_cross_q), 2, s15_freq_carry_q
  );

  logic s16_valid_q;
  tag_t s16_tag_q;
  logic s16_signal_q;
  logic s16_noise_zero_q;
  logic s16_carr_pass_q;
  logic s16_freq_pass_q;
  logic [DiffW-1:0] s16_log_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s16_valid_q <= 1'b0;
    end else begin
      s16_valid_q <= s15_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s15_valid_q) begin
      s16_tag_q <= s15_tag_q;
      s16_signal_q <= s15_signal_q;
      s16_noise_zero_q <= s15_noise_zero_q;
      s16_carr_pass_q <= !s15_carr_segment[MarginSegW-1];
      s16_freq_pass_q <= !s15_dot_zero_q && !s15_freq_segment[MarginSegW-1];
      s16_log_offset_q <= {!s15_log_cn0[DiffW-1], s15_log_cn0[DiffW-2:0]};
    end
  end


  // to the scale, with the flags that the detectors need
  always_comb begin
    outcome_o.tag = s16_tag_q;
    outcome_o.signal = s16_signal_q;
    outcome_o.noise_zero = s16_noise_zero_q;
    outcome_o.carr_pass = s16_carr_pass_q;
    outcome_o.freq_pass = s16_freq_pass_q;
  end

  assign estimate_valid_o = s16_valid_q;
  assign log_offset_o = s16_log_offset_q;

  logic unused;
  assign unused = ^{s13_carr_segment[MarginSegW-1:0], s13_freq_segment[MarginSegW-1:0],
                    s14_carr_segment[MarginSegW-1:0], s14_freq_segment[MarginSegW-1:0],
                    s15_carr_segment, s15_freq_segment};

  // the leading ones point at set bits, so the table indices are the bits below them
  `CSH_ASSERT(SignalMsbSet, s13_valid_q && s13_signal_q |-> s13_signal_power_q[s13_signal_msb_q],
              clk_i, rst_ni)
  `CSH_ASSERT(NoiseMsbSet, s13_valid_q && !s13_noise_zero_q |-> s13_noise_power_q[s13_noise_msb_q],
              clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(EstimateValidKnown, estimate_valid_o, clk_i, rst_ni)

endmodule
