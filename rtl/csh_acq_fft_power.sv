`include "csh_assert.svh"

module csh_acq_fft_power
  import csh_acq_pkg::*;
  import csh_acq_core_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            flush_i,
    input  logic signed [    ACQ_FFT_W-1:0] re_i,
    input  logic signed [    ACQ_FFT_W-1:0] im_i,
    input  logic        [ACQ_FFT_POS_W-1:0] pos_i,
    input  logic                            start_i,
    output logic        [    ACQ_MAG_W-1:0] power_o,
    output logic        [ACQ_FFT_POS_W-1:0] pos_o,
    output logic                            start_o
);

  localparam int unsigned SquareW = 2 * ACQ_FFT_W;

  // Power from three products of 9-bit halves of each part (high by high, high by low, low by
  // low), summed over both parts, then joined in two steps, so no carry runs over more than
  // about 20 bits. Each product is registered as two partial products, of the low and the high
  // bits of its second operand, and the pair sums add all four, because a whole 9-bit product
  // and its carry chain do not fit one cycle.
  localparam int unsigned PartW = ACQ_FFT_W / 2;
  localparam int unsigned ProductW = 2 * PartW;
  localparam int unsigned PairW = ProductW + 1;
  localparam int unsigned JoinW = PairW + PartW + 1;
  localparam int unsigned Latency = 5;
  localparam int unsigned HighSplit = 4;
  localparam int unsigned LowSplit = 5;
  localparam int unsigned HalfW = PartW + LowSplit + 1;

  typedef logic signed [HalfW-1:0] half_t;

  typedef struct packed {
    half_t high_low;
    half_t high_high;
    half_t mixed_low;
    half_t mixed_high;
    half_t low_low;
    half_t low_high;
  } parts_t;

  // each product reads its own registered copy of the value, kept apart in synthesis
  function automatic parts_t parts_of(logic signed [ACQ_FFT_W-1:0] value[3]);
    parts_t parts;
    logic signed [PartW-1:0] upper;
    logic signed [PartW-HighSplit-1:0] upper_top;
    logic signed [PartW-1:0] upper_mixed;
    logic [PartW-1:0] lower_mixed;
    logic [PartW-1:0] lower;
    upper = value[0][ACQ_FFT_W-1:PartW];
    upper_top = value[0][ACQ_FFT_W-1:PartW+HighSplit];
    upper_mixed = value[1][ACQ_FFT_W-1:PartW];
    lower_mixed = value[1][PartW-1:0];
    lower = value[2][PartW-1:0];
    parts.high_low = HalfW'(upper * $signed({1'b0, upper[HighSplit-1:0]}));
    parts.high_high = HalfW'(upper * upper_top);
    parts.mixed_low = HalfW'(upper_mixed * $signed({1'b0, lower_mixed[LowSplit-1:0]}));
    parts.mixed_high = HalfW'(upper_mixed * $signed({1'b0, lower_mixed[PartW-1:LowSplit]}));
    parts.low_low = HalfW'($signed({1'b0, lower}) * $signed({1'b0, lower[LowSplit-1:0]}));
    parts.low_high = HalfW'($signed({1'b0, lower}) * $signed({1'b0, lower[PartW-1:LowSplit]}));
    return parts;
  endfunction

  function automatic logic signed [PairW-1:0] whole(half_t low, half_t high, int unsigned split);
    return PairW'(low) + (PairW'(high) <<< split);
  endfunction

  (* keep *) logic signed [ACQ_FFT_W-1:0] value_re_q[3];
  (* keep *) logic signed [ACQ_FFT_W-1:0] value_im_q[3];
  parts_t parts_re_q;
  parts_t parts_im_q;
  logic [PairW-1:0] high_q;
  logic signed [PairW-1:0] mixed_q;
  logic [PairW-1:0] low_q;
  logic [PairW-1:0] join_high_q;
  logic signed [JoinW-1:0] join_low_q;
  logic [SquareW:0] power_sum;
  logic [ACQ_MAG_W-1:0] power_q;
  logic [ACQ_FFT_POS_W-1:0] pos_q[Latency];
  logic start_q[Latency];

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 3; k++) begin
      value_re_q[k] <= re_i;
      value_im_q[k] <= im_i;
    end
    parts_re_q <= parts_of(value_re_q);
    parts_im_q <= parts_of(value_im_q);
    high_q <= whole(
        parts_re_q.high_low, parts_re_q.high_high, HighSplit
    ) + whole(
        parts_im_q.high_low, parts_im_q.high_high, HighSplit
    );
    mixed_q <= whole(
        parts_re_q.mixed_low, parts_re_q.mixed_high, LowSplit
    ) + whole(
        parts_im_q.mixed_low, parts_im_q.mixed_high, LowSplit
    );
    low_q <= whole(
        parts_re_q.low_low, parts_re_q.low_high, LowSplit
    ) + whole(
        parts_im_q.low_low, parts_im_q.low_high, LowSplit
    );
    join_high_q <= high_q;
    join_low_q <= JoinW'(low_q) + (JoinW'(mixed_q) <<< (PartW + 1));
    power_q <= ACQ_MAG_W'(power_sum >> ACQ_POW_SHIFT);
  end

  // the low join can be negative, so it is sign-extended into the sum
  assign power_sum = ((SquareW + 1)'(join_high_q) << (2 * PartW)) + (SquareW + 1)'(join_low_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < Latency; k++) begin
        pos_q[k]   <= '0;
        start_q[k] <= 1'b0;
      end
    end else begin
      pos_q[0]   <= pos_i;
      start_q[0] <= start_i && !flush_i;
      for (int k = 1; k < Latency; k++) begin
        pos_q[k]   <= pos_q[k-1];
        start_q[k] <= start_q[k-1] && !flush_i;
      end
    end
  end

  assign power_o = power_q;
  assign pos_o   = pos_q[Latency-1];
  assign start_o = start_q[Latency-1];

endmodule
