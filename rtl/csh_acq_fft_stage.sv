`include "csh_assert.svh"

module csh_acq_fft_stage
  import csh_acq_pkg::*;
  import csh_acq_core_pkg::*;
  import csh_acq_twiddle_pkg::*;
#(
    parameter int unsigned Stage = 0
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            flush_i,
    input  logic signed [    ACQ_FFT_W-1:0] re_i,
    input  logic signed [    ACQ_FFT_W-1:0] im_i,
    input  logic        [ACQ_FFT_POS_W-1:0] pos_i,
    input  logic                            start_i,
    output logic signed [    ACQ_FFT_W-1:0] re_o,
    output logic signed [    ACQ_FFT_W-1:0] im_o,
    output logic        [ACQ_FFT_POS_W-1:0] pos_o,
    output logic                            start_o
);

  localparam int unsigned Span = (ACQ_FFT_N / 2) >> Stage;
  localparam int unsigned IndexW = Span > 1 ? $clog2(Span) : 1;
  localparam int unsigned Latency = 6;
  localparam int unsigned TwLowW = ACQ_TW_W / 2 + 1;
  localparam int unsigned TwHighW = ACQ_TW_W - TwLowW;
  localparam int unsigned LowW = ACQ_FFT_W + TwLowW + 1;
  localparam int unsigned HighW = ACQ_FFT_W + TwHighW;
  localparam int unsigned ProductW = ACQ_FFT_W + ACQ_TW_W;
  localparam int unsigned SumW = ProductW + 1;
  localparam logic signed [SumW-1:0] Half = SumW'(1) <<< (ACQ_TW_FRAC - 1);
  localparam logic signed [ACQ_TW_W-1:0] One = ACQ_TW_W'(1) <<< ACQ_TW_FRAC;

  typedef logic signed [ACQ_FFT_W-1:0] data_t;
  typedef logic signed [ACQ_TW_W-1:0] twiddle_t;

  // The delay line shifts every cycle, which equals a line addressed by the position because
  // the position steps by one in every cycle of a frame (FrameSteps).
  data_t delay_re_q[Span];
  data_t delay_im_q[Span];
  logic [IndexW-1:0] index;
  logic second_half;
  data_t held_re;
  data_t held_im;
  data_t out_re;
  data_t out_im;
  data_t push_re;
  data_t push_im;
  logic [2*ACQ_TW_W-1:0] twiddle;
  logic [5:0] twiddle_index;

  if (Span > 1) begin : g_index
    assign index = pos_i[IndexW-1:0];
  end else begin : g_single
    assign index = 1'b0;
  end

  assign second_half = pos_i[$clog2(Span)];
  assign held_re = delay_re_q[Span-1];
  assign held_im = delay_im_q[Span-1];

  // butterfly, sum out now and difference held for a span
  always_comb begin
    if (second_half) begin
      out_re  = held_re + re_i;
      out_im  = held_im + im_i;
      push_re = held_re - re_i;
      push_im = held_im - im_i;
    end else begin
      out_re  = held_re;
      out_im  = held_im;
      push_re = re_i;
      push_im = im_i;
    end
  end

  always_ff @(posedge clk_i) begin
    delay_re_q[0] <= push_re;
    delay_im_q[0] <= push_im;
    for (int k = 1; k < Span; k++) begin
      delay_re_q[k] <= delay_re_q[k-1];
      delay_im_q[k] <= delay_im_q[k-1];
    end
  end

  // a held difference leaves in the first half and takes the twiddle of its index
  assign twiddle_index = second_half ? 6'd0 : 6'(32'(index) << Stage);
  assign twiddle = acq_twiddle(twiddle_index);

  // Each of the four products (rr, ii, ri, ir) is formed from sub-products of the data halves
  // (10-bit low with a zero sign, 9-bit high) by unsigned twiddle parts, each at its own width:
  // the low 8 twiddle bits in two nibbles and the next 6 bits whole. The twiddle's sign bit, of
  // weight -2^14, selects a copy of the data half that the next stage subtracts. A product of a
  // data half by a wider or signed twiddle part and its carry chain do not fit one cycle. Every
  // product reads its own copy of the data, and data half d its own copy of the twiddle, kept
  // apart in synthesis, so that no operand bit steers more than one row of partial products.
  localparam int unsigned Products = 4;
  localparam int unsigned DataLowW = ACQ_FFT_W / 2;
  localparam int unsigned DataHighW = ACQ_FFT_W - DataLowW;
  localparam int unsigned NibbleW = TwLowW / 2;
  localparam int unsigned NibbleSubW = DataLowW + NibbleW + 1;
  localparam int unsigned HighMagW = TwHighW - 1;
  localparam int unsigned HighSubW = DataLowW + HighMagW + 1;

  typedef logic signed [DataLowW:0] data_low_t;
  typedef logic signed [DataHighW-1:0] data_high_t;
  typedef logic signed [NibbleW:0] nibble_t;
  typedef logic signed [HighMagW:0] weight_high_t;
  typedef logic signed [NibbleSubW-1:0] nibble_sub_t;
  typedef logic signed [HighSubW-1:0] high_sub_t;

  (* keep *) data_t b1_data_q[Products];
  (* keep *) twiddle_t b1_weight_q[Products][2];

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Products; k++) begin
      b1_data_q[k] <= k % 2 == 0 ? out_re : out_im;
      for (int h = 0; h < 2; h++) begin
        b1_weight_q[k][h] <= k == 0 || k == 3 ? twiddle[2*ACQ_TW_W-1:ACQ_TW_W] :
            twiddle[ACQ_TW_W-1:0];
      end
    end
  end

  // nibble sub-product 2*d + n is data half d by low nibble n, high sub-product d by the high part
  data_low_t data_low[Products];
  data_high_t data_high[Products];
  nibble_t nibble[Products][2][2];
  weight_high_t weight_high[Products][2];
  nibble_sub_t nibble_sub[Products][4];
  high_sub_t high_sub[Products][2];
  data_low_t sign_low[Products];
  data_high_t sign_high[Products];

  always_comb begin
    for (int k = 0; k < Products; k++) begin
      data_low[k]  = {1'b0, b1_data_q[k][DataLowW-1:0]};
      data_high[k] = b1_data_q[k][ACQ_FFT_W-1:DataLowW];
      for (int d = 0; d < 2; d++) begin
        for (int n = 0; n < 2; n++) begin
          nibble[k][d][n] = {1'b0, b1_weight_q[k][d][NibbleW*n+:NibbleW]};
        end
        weight_high[k][d] = {1'b0, b1_weight_q[k][d][ACQ_TW_W-2:TwLowW]};
      end
      for (int n = 0; n < 2; n++) begin
        nibble_sub[k][n]   = data_low[k] * nibble[k][0][n];
        nibble_sub[k][2+n] = data_high[k] * nibble[k][1][n];
      end
      high_sub[k][0] = data_low[k] * weight_high[k][0];
      high_sub[k][1] = data_high[k] * weight_high[k][1];
      sign_low[k] = b1_weight_q[k][0][ACQ_TW_W-1] ? data_low[k] : '0;
      sign_high[k] = b1_weight_q[k][1][ACQ_TW_W-1] ? data_high[k] : '0;
    end
  end

  nibble_sub_t m2_low_q[Products][4];
  high_sub_t m2_high_q[Products][2];
  data_low_t m2_sign_low_q[Products];
  data_high_t m2_sign_high_q[Products];
  logic signed [LowW-1:0] m3_low_q[Products];
  logic signed [HighW-1:0] m3_high_q[Products];

  // The sum of the two parts is split at bit 17 as it is formed. The low word keeps its carry in
  // bit 17 and the high word leaves it out, so no carry runs over more than 18 bits; the next
  // stage adds the carries into the high sums.
  localparam int unsigned SplitW = 17;
  localparam int unsigned SplitLowW = SplitW + 3;
  localparam int unsigned SplitHighW = ProductW - SplitW + 1;
  localparam int unsigned RoundW = SplitHighW + SplitW - ACQ_TW_FRAC;
  localparam int unsigned HighLowW = SplitW - TwLowW;

  logic [SplitW:0] m4_low_q[Products];
  logic signed [SplitHighW-1:0] m4_high_q[Products];

  function automatic logic signed [SplitLowW-1:0] low_of(logic [SplitW-1:0] bits);
    return SplitLowW'({1'b0, bits});
  endfunction

  function automatic logic signed [SplitHighW-1:0] carry_of(logic [SplitW:0] low);
    return SplitHighW'({1'b0, low[SplitW]});
  endfunction

  function automatic data_t join_of(logic signed [SplitHighW-1:0] high,
                                    logic signed [SplitLowW-1:0] low);
    return ACQ_FFT_W'((RoundW'(high) <<< (SplitW - ACQ_TW_FRAC)) + RoundW'(low >>> ACQ_TW_FRAC));
  endfunction

  logic signed [SplitLowW-1:0] a5_re_low_q;
  logic signed [SplitLowW-1:0] a5_im_low_q;
  logic signed [SplitHighW-1:0] a5_re_high_q;
  logic signed [SplitHighW-1:0] a5_im_high_q;
  data_t r6_re_q;
  data_t r6_im_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Products; k++) begin
      m2_low_q[k] <= nibble_sub[k];
      m2_high_q[k] <= high_sub[k];
      m2_sign_low_q[k] <= sign_low[k];
      m2_sign_high_q[k] <= sign_high[k];
      m3_low_q[k] <= LowW'(m2_low_q[k][0]) + (LowW'(m2_low_q[k][1]) <<< NibbleW) +
          (LowW'(m2_low_q[k][2]) <<< DataLowW) + (LowW'(m2_low_q[k][3]) <<< (DataLowW + NibbleW));
      m3_high_q[k] <= HighW'(m2_high_q[k][0]) + (HighW'(m2_high_q[k][1]) <<< DataLowW) -
          (HighW'(m2_sign_low_q[k]) <<< HighMagW) -
          (HighW'(m2_sign_high_q[k]) <<< (DataLowW + HighMagW));
      m4_low_q[k] <= (SplitW + 1)'({m3_high_q[k][HighLowW-1:0], TwLowW'(0)}) +
          (SplitW + 1)'(m3_low_q[k][SplitW-1:0]);
      m4_high_q[k] <= SplitHighW'(m3_high_q[k] >>> HighLowW) + SplitHighW'(m3_low_q[k] >>> SplitW);
    end
    a5_re_low_q <= low_of(
        m4_low_q[0][SplitW-1:0]
    ) - low_of(
        m4_low_q[1][SplitW-1:0]
    ) + SplitLowW'(Half);
    a5_im_low_q <= low_of(
        m4_low_q[2][SplitW-1:0]
    ) + low_of(
        m4_low_q[3][SplitW-1:0]
    ) + SplitLowW'(Half);
    a5_re_high_q <= m4_high_q[0] - m4_high_q[1] + carry_of(m4_low_q[0]) - carry_of(m4_low_q[1]);
    a5_im_high_q <= m4_high_q[2] + m4_high_q[3] + carry_of(m4_low_q[2]) + carry_of(m4_low_q[3]);
    r6_re_q <= join_of(a5_re_high_q, a5_re_low_q);
    r6_im_q <= join_of(a5_im_high_q, a5_im_low_q);
  end

  // position and frame start follow the data, a span later
  logic start_line_q[Span];
  logic [ACQ_FFT_POS_W-1:0] pos_q[Latency];
  logic start_q[Latency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < Span; k++) begin
        start_line_q[k] <= 1'b0;
      end
      for (int k = 0; k < Latency; k++) begin
        pos_q[k]   <= '0;
        start_q[k] <= 1'b0;
      end
    end else if (flush_i) begin
      for (int k = 0; k < Span; k++) begin
        start_line_q[k] <= 1'b0;
      end
      for (int k = 0; k < Latency; k++) begin
        start_q[k] <= 1'b0;
      end
    end else begin
      start_line_q[0] <= start_i;
      for (int k = 1; k < Span; k++) begin
        start_line_q[k] <= start_line_q[k-1];
      end
      pos_q[0]   <= pos_i - ACQ_FFT_POS_W'(Span);
      start_q[0] <= start_line_q[Span-1];
      for (int k = 1; k < Latency; k++) begin
        pos_q[k]   <= pos_q[k-1];
        start_q[k] <= start_q[k-1];
      end
    end
  end

  assign re_o = r6_re_q;
  assign im_o = r6_im_q;
  assign pos_o = pos_q[Latency-1];
  assign start_o = start_q[Latency-1];

  `CSH_ASSERT(FrameSteps, start_i |=> (pos_i == $past(pos_i) + 1'b1) [* ACQ_FFT_N - 1], clk_i,
              rst_ni && !flush_i)
  `CSH_ASSERT(FrameStartsAtZero, start_i |-> pos_i == '0, clk_i, rst_ni)
  `CSH_ASSERT_STATIC(TwiddleOneExact, One == ACQ_TW_W'(acq_twiddle(6'd0) >> ACQ_TW_W))

endmodule
