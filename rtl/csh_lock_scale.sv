`include "csh_assert.svh"

module csh_lock_scale
  import csh_pkg::*;
  import csh_lock_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    estimate_valid_i,
    input  outcome_t                outcome_i,
    input  logic        [DiffW-1:0] log_offset_i,
    output logic                    read_valid_o,
    output chan_t                   read_chan_o,
    output logic                    result_valid_o,
    output outcome_t                result_o,
    output logic signed [CodeW-1:0] code_o
);

  // scale to dB, summed in segments as well
  localparam int unsigned ScaleSegW = 14;
  localparam int unsigned ScaleRows = 6;
  localparam int unsigned RoundShift = 20;
  localparam int unsigned ScaleW = CodeW + RoundShift;
  localparam int unsigned CarryW = 4;
  localparam int unsigned DbScale = 12330;

  // D * G is summed from the offset value D + 2^24, so every row is positive, and the offset
  // comes back in the constant together with the rounding half
  localparam logic [ScaleW-1:0] ScaleConstant =
      (ScaleW'(1) << (RoundShift - 1)) - ScaleW'(DbScale) * (ScaleW'(1) << (DiffW - 1));

  // scale to dB: D * G + 2^19 summed in 14-bit segments from the offset D + 2^24
  function automatic logic [ScaleRows-1:0][ScaleW-1:0] scale_rows(logic [DiffW-1:0] offset);
    logic [ScaleRows-1:0][ScaleW-1:0] rows;
    int unsigned r;
    rows = '0;
    r = 0;
    for (int unsigned b = 0; b < 16; b++) begin
      if (DbScale[b]) begin
        rows[r] = ScaleW'(offset) << b;
        r++;
      end
    end
    rows[ScaleRows-1] = ScaleConstant;
    return rows;
  endfunction

  function automatic logic [ScaleSegW+CarryW-1:0] scale_segment(
      logic [ScaleRows-1:0][ScaleW-1:0] rows, int unsigned segment, logic [CarryW-1:0] carry);
    logic [ScaleSegW+CarryW-1:0] sum;
    sum = (ScaleSegW + CarryW)'(carry);
    for (int unsigned r = 0; r < ScaleRows; r++) begin
      sum = sum + (ScaleSegW + CarryW)'(ScaleSegW'(rows[r] >> (ScaleSegW * segment)));
    end
    return sum;
  endfunction

  logic [ScaleSegW+CarryW-1:0] s16_scale_segment;

  assign s16_scale_segment = scale_segment(scale_rows(log_offset_i), 0, '0);

  logic s17_valid_q;
  tag_t s17_tag_q;
  logic s17_signal_q;
  logic s17_noise_zero_q;
  logic s17_carr_pass_q;
  logic s17_freq_pass_q;
  logic [DiffW-1:0] s17_log_offset_q;
  logic [CarryW-1:0] s17_scale_carry_q;
  logic [ScaleSegW+CarryW-1:0] s17_scale_segment;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s17_valid_q <= 1'b0;
    end else begin
      s17_valid_q <= estimate_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (estimate_valid_i) begin
      s17_tag_q <= outcome_i.tag;
      s17_signal_q <= outcome_i.signal;
      s17_noise_zero_q <= outcome_i.noise_zero;
      s17_carr_pass_q <= outcome_i.carr_pass;
      s17_freq_pass_q <= outcome_i.freq_pass;
      s17_log_offset_q <= log_offset_i;
      s17_scale_carry_q <= s16_scale_segment[ScaleSegW+:CarryW];
    end
  end

  assign s17_scale_segment = scale_segment(scale_rows(s17_log_offset_q), 1, s17_scale_carry_q);

  // the result starts at bit 20, six bits into the middle segment
  localparam int unsigned CodeLowW = 2 * ScaleSegW - RoundShift;

  logic s18_valid_q;
  tag_t s18_tag_q;
  logic s18_signal_q;
  logic s18_noise_zero_q;
  logic s18_carr_pass_q;
  logic s18_freq_pass_q;
  logic [DiffW-1:0] s18_log_offset_q;
  logic [CarryW-1:0] s18_scale_carry_q;
  logic [CodeLowW-1:0] s18_code_low_q;
  logic [ScaleSegW+CarryW-1:0] s18_scale_segment;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s18_valid_q <= 1'b0;
    end else begin
      s18_valid_q <= s17_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s17_valid_q) begin
      s18_tag_q <= s17_tag_q;
      s18_signal_q <= s17_signal_q;
      s18_noise_zero_q <= s17_noise_zero_q;
      s18_carr_pass_q <= s17_carr_pass_q;
      s18_freq_pass_q <= s17_freq_pass_q;
      s18_log_offset_q <= s17_log_offset_q;
      s18_scale_carry_q <= s17_scale_segment[ScaleSegW+:CarryW];
      s18_code_low_q <= s17_scale_segment[ScaleSegW-1-:CodeLowW];
    end
  end

  assign s18_scale_segment = scale_segment(scale_rows(s18_log_offset_q), 2, s18_scale_carry_q);

  logic s19_valid_q;
  tag_t s19_tag_q;
  logic s19_signal_q;
  logic s19_noise_zero_q;
  logic s19_carr_pass_q;
  logic s19_freq_pass_q;
  logic signed [CodeW-1:0] s19_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s19_valid_q <= 1'b0;
    end else begin
      s19_valid_q <= s18_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s18_valid_q) begin
      s19_tag_q <= s18_tag_q;
      s19_signal_q <= s18_signal_q;
      s19_noise_zero_q <= s18_noise_zero_q;
      s19_carr_pass_q <= s18_carr_pass_q;
      s19_freq_pass_q <= s18_freq_pass_q;
      s19_code_q <= {s18_scale_segment[CodeW-CodeLowW-1:0], s18_code_low_q};
    end
  end


  // the channel is read from the counters and flags a stage ahead of the result
  assign read_valid_o = s18_valid_q;
  assign read_chan_o  = s18_tag_q.chan;

  always_comb begin
    result_o.tag = s19_tag_q;
    result_o.signal = s19_signal_q;
    result_o.noise_zero = s19_noise_zero_q;
    result_o.carr_pass = s19_carr_pass_q;
    result_o.freq_pass = s19_freq_pass_q;
  end

  assign result_valid_o = s19_valid_q;
  assign code_o = s19_code_q;

  logic unused;
  assign unused = ^{s16_scale_segment[ScaleSegW-1:0], s17_scale_segment, s18_scale_segment};

  // |D| < 2^24 and G < 2^14, so the code never reaches the top bit of its width
  `CSH_ASSERT(CodeInRange, result_valid_o |-> code_o[CodeW-1] == code_o[CodeW-2], clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(ResultValidKnown, result_valid_o, clk_i, rst_ni)

endmodule
