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

  // Each of the four products (rr, ii, ri, ir) is formed from four sub-products of 9-bit data
  // halves by 8-bit and 7-bit twiddle parts. Every sub-product reads its own copy of the twiddle
  // and every product its own copy of the data, kept apart in synthesis, so that no operand bit
  // steers more than one row of partial products.
  localparam int unsigned Products = 4;
  localparam int unsigned Subs = 4;
  localparam int unsigned DataLowW = ACQ_FFT_W / 2;
  localparam int unsigned PartW = DataLowW + 1;
  localparam int unsigned SubW = 2 * PartW;

  typedef logic signed [PartW-1:0] part_t;
  typedef logic signed [SubW-1:0] sub_t;

  function automatic part_t data_part(data_t data, logic high);
    return high ? part_t'(data >>> DataLowW) : part_t'({1'b0, data[DataLowW-1:0]});
  endfunction

  function automatic part_t weight_part(twiddle_t weight, logic high);
    return high ? part_t'(weight >>> TwLowW) : part_t'({1'b0, weight[TwLowW-1:0]});
  endfunction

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

  // sub-product j takes data half j % 2 and twiddle part j / 2
  sub_t m2_q[Products][Subs];
  logic signed [LowW-1:0] m3_low_q[Products];
  logic signed [HighW-1:0] m3_high_q[Products];
  logic signed [ProductW-1:0] m4_q[Products];
  // The complex sums are split at bit 17, with the rounding half added to the low part, so that
  // no carry runs over more than 21 bits. The high part takes the carry of the low one when the
  // result is formed.
  localparam int unsigned SplitW = 17;
  localparam int unsigned SplitLowW = SplitW + 3;
  localparam int unsigned SplitHighW = ProductW - SplitW + 1;
  localparam int unsigned RoundW = SplitHighW + SplitW - ACQ_TW_FRAC;

  function automatic logic signed [SplitLowW-1:0] low_of(logic [SplitW-1:0] bits);
    return SplitLowW'({1'b0, bits});
  endfunction

  function automatic logic signed [SplitHighW-1:0] high_of(logic signed [ProductW-1:0] value);
    return SplitHighW'(value >>> SplitW);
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
      for (int j = 0; j < Subs; j++) begin
        m2_q[k][j] <= sub_t'(data_part(b1_data_q[k], j % 2 == 1)) *
            sub_t'(weight_part(b1_weight_q[k][j%2], j >= 2));
      end
      m3_low_q[k] <= (LowW'(m2_q[k][1]) <<< DataLowW) + LowW'(m2_q[k][0]);
      m3_high_q[k] <= (HighW'(m2_q[k][3]) <<< DataLowW) + HighW'(m2_q[k][2]);
      m4_q[k] <= (ProductW'(m3_high_q[k]) <<< TwLowW) + ProductW'(m3_low_q[k]);
    end
    a5_re_low_q <= low_of(m4_q[0][SplitW-1:0]) - low_of(m4_q[1][SplitW-1:0]) + SplitLowW'(Half);
    a5_im_low_q <= low_of(m4_q[2][SplitW-1:0]) + low_of(m4_q[3][SplitW-1:0]) + SplitLowW'(Half);
    a5_re_high_q <= high_of(m4_q[0]) - high_of(m4_q[1]);
    a5_im_high_q <= high_of(m4_q[2]) + high_of(m4_q[3]);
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
