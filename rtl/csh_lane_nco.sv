`include "csh_assert.svh"

module csh_lane_nco
  import csh_pkg::*;
  import csh_corr_lane_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // stage 3 of the pass
    input logic                         hold_i,
    input logic        [          31:0] carr_cycles_i,
    input logic        [     NCO_W-1:0] carr_frac_i,
    input logic        [     NCO_W-1:0] carr_freq_i,
    input logic                         carr_slew_apply_i,
    input logic        [          31:0] carr_slew_i,
    input logic        [    CHIP_W-1:0] chip_i,
    input logic        [     NCO_W-1:0] code_frac_i,
    input logic        [     NCO_W-1:0] code_freq_i,
    input logic signed [SLEW_REM_W-1:0] slew_rem_i,
    input logic                         code_slew_apply_i,
    input logic        [          31:0] code_slew_i,
    input logic        [    CHIP_W-1:0] len_m1_i,

    // stage 6 of the pass
    output logic        [          31:0] carr_cycles_o,
    output logic        [     NCO_W-1:0] carr_frac_o,
    output logic        [    CHIP_W-1:0] chip_o,
    output logic        [     NCO_W-1:0] code_frac_o,
    output logic signed [SLEW_REM_W-1:0] slew_rem_o,
    output logic                         slew_busy_o,
    output logic                         advance_o,
    output logic                         wrap_o
);

  // carrier increment, slew remainder and the next chip index
  logic                         s4_hold_q;
  logic        [          31:0] s4_carr_cycles_q;
  logic        [     NCO_W-1:0] s4_carr_frac_q;
  logic        [       NCO_W:0] s4_carr_inc_q;
  logic        [    CHIP_W-1:0] s4_chip_q;
  logic        [    CHIP_W-1:0] s4_chip_next_q;
  logic                         s4_last_q;
  logic        [     NCO_W-1:0] s4_code_frac_q;
  logic        [     NCO_W-1:0] s4_code_freq_q;
  logic signed [SLEW_REM_W-1:0] s4_rem_q;

  logic        [       NCO_W:0] s3_carr_inc;
  logic signed [SLEW_REM_W-1:0] s3_rem;

  always_comb begin
    s3_carr_inc = '0;
    s3_rem = slew_rem_i;
    if (!hold_i) begin
      s3_carr_inc = {carr_freq_i[NCO_W-1], carr_freq_i};
      if (carr_slew_apply_i) begin
        s3_carr_inc = {carr_freq_i[NCO_W-1], carr_freq_i} + {carr_slew_i[31], carr_slew_i};
      end
      if (code_slew_apply_i) begin
        s3_rem = slew_rem_i + {code_slew_i, 8'd0};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_hold_q <= 1'b1;
      s4_carr_cycles_q <= '0;
      s4_carr_frac_q <= '0;
      s4_carr_inc_q <= '0;
      s4_chip_q <= '0;
      s4_chip_next_q <= '0;
      s4_last_q <= 1'b0;
      s4_code_frac_q <= '0;
      s4_code_freq_q <= '0;
      s4_rem_q <= '0;
    end else begin
      s4_hold_q <= hold_i;
      s4_carr_cycles_q <= carr_cycles_i;
      s4_carr_frac_q <= carr_frac_i;
      s4_carr_inc_q <= s3_carr_inc;
      s4_chip_q <= chip_i;
      s4_chip_next_q <= chip_i == len_m1_i ? '0 : chip_i + CHIP_W'(1);
      s4_last_q <= chip_i == len_m1_i;
      s4_code_frac_q <= code_frac_i;
      s4_code_freq_q <= code_freq_i;
      s4_rem_q <= s3_rem;
    end
  end

  // the carrier fraction is added in halves over stages 4 and 5
  localparam int unsigned CarrHalf = NCO_W / 2;

  // code step
  // The fraction is added to every candidate step here, and stage 5 only picks one. For a
  // remainder in (0, 2^30) the step is code_freq + rem. For a negative one above -2^32 the carry
  // of code_freq + rem tells whether that step is still positive, and the sum with the fraction
  // then carries one more. Larger remainders need no add.
  localparam int unsigned ExtraBit = SLEW_EXTRA_MAX_LOG2;

  logic [   NCO_W:0] s4_sum;
  logic [ NCO_W+1:0] s4_frac_rem;
  logic [   NCO_W:0] s4_frac_freq;
  logic              s4_rem_zero;
  logic              s4_rem_negative;
  logic              s4_rem_big;
  logic              s4_rem_near;
  logic              s4_back_positive;
  logic [CarrHalf:0] s4_carr_low;

  assign s4_sum = {1'b0, s4_code_freq_q} + {1'b0, s4_rem_q[NCO_W-1:0]};
  assign s4_frac_rem = {2'b0, s4_code_frac_q} + {2'b0, s4_code_freq_q} +
      {2'b0, s4_rem_q[NCO_W-1:0]};
  assign s4_frac_freq = {1'b0, s4_code_frac_q} + {1'b0, s4_code_freq_q};
  assign s4_rem_zero = s4_rem_q == '0;
  assign s4_rem_negative = s4_rem_q[SLEW_REM_W-1];
  assign s4_rem_big = !s4_rem_negative && s4_rem_q[SLEW_REM_W-2:ExtraBit] != '0;
  assign s4_rem_near = s4_rem_q[SLEW_REM_W-1:NCO_W] == '1;
  assign s4_back_positive = s4_rem_near && s4_sum[NCO_W];
  assign s4_carr_low = {1'b0, s4_carr_frac_q[CarrHalf-1:0]} + {1'b0, s4_carr_inc_q[CarrHalf-1:0]};

  logic        [            31:0] s5_carr_cycles_q;
  logic                           s5_carr_sign_q;
  logic        [NCO_W-1:CarrHalf] s5_carr_frac_high_q;
  logic        [NCO_W-1:CarrHalf] s5_carr_inc_high_q;
  logic        [      CarrHalf:0] s5_carr_low_q;
  logic        [      CHIP_W-1:0] s5_chip_q;
  logic        [      CHIP_W-1:0] s5_chip_next_q;
  logic                           s5_last_q;
  logic        [       NCO_W-1:0] s5_code_frac_q;
  logic        [       NCO_W+1:0] s5_frac_rem_q;
  logic        [         NCO_W:0] s5_frac_freq_q;
  logic signed [  SLEW_REM_W-1:0] s5_rem_q;
  logic        [         NCO_W:0] s5_sum_q;
  logic                           s5_hold_q;
  logic                           s5_rem_zero_q;
  logic                           s5_rem_negative_q;
  logic                           s5_rem_big_q;
  logic                           s5_back_positive_q;
  logic                           s5_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_carr_cycles_q <= '0;
      s5_carr_sign_q <= 1'b0;
      s5_carr_frac_high_q <= '0;
      s5_carr_inc_high_q <= '0;
      s5_carr_low_q <= '0;
      s5_chip_q <= '0;
      s5_chip_next_q <= '0;
      s5_last_q <= 1'b0;
      s5_code_frac_q <= '0;
      s5_frac_rem_q <= '0;
      s5_frac_freq_q <= '0;
      s5_rem_q <= '0;
      s5_sum_q <= '0;
      s5_hold_q <= 1'b1;
      s5_rem_zero_q <= 1'b1;
      s5_rem_negative_q <= 1'b0;
      s5_rem_big_q <= 1'b0;
      s5_back_positive_q <= 1'b0;
      s5_busy_q <= 1'b0;
    end else begin
      s5_carr_cycles_q <= s4_carr_cycles_q;
      s5_carr_sign_q <= s4_carr_inc_q[NCO_W];
      s5_carr_frac_high_q <= s4_carr_frac_q[NCO_W-1:CarrHalf];
      s5_carr_inc_high_q <= s4_carr_inc_q[NCO_W-1:CarrHalf];
      s5_carr_low_q <= s4_carr_low;
      s5_chip_q <= s4_chip_q;
      s5_chip_next_q <= s4_chip_next_q;
      s5_last_q <= s4_last_q;
      s5_code_frac_q <= s4_code_frac_q;
      s5_frac_rem_q <= s4_frac_rem;
      s5_frac_freq_q <= s4_frac_freq;
      s5_rem_q <= s4_rem_q;
      s5_sum_q <= s4_sum;
      s5_hold_q <= s4_hold_q;
      s5_rem_zero_q <= s4_rem_zero;
      s5_rem_negative_q <= s4_rem_negative;
      s5_rem_big_q <= s4_rem_big;
      s5_back_positive_q <= s4_back_positive;
      s5_busy_q <= !s4_hold_q && !s4_rem_zero;
    end
  end

  // remainder after the step, a stage after the step itself
  logic signed [SLEW_REM_W-1:0] s5_rem_next;

  always_comb begin
    if (s5_hold_q) begin
      s5_rem_next = s5_rem_q;
    end else if (s5_rem_zero_q) begin
      s5_rem_next = '0;
    end else if (s5_rem_negative_q) begin
      s5_rem_next = s5_back_positive_q ? '0 : {
        s5_rem_q[SLEW_REM_W-1:NCO_W] + (SLEW_REM_W - NCO_W)'(s5_sum_q[NCO_W]), s5_sum_q[NCO_W-1:0]
      };
    end else if (s5_rem_big_q) begin
      s5_rem_next = {s5_rem_q[SLEW_REM_W-1:ExtraBit] - 1'b1, s5_rem_q[ExtraBit-1:0]};
    end else begin
      s5_rem_next = '0;
    end
  end

  // High half of the carrier fraction. The cycle count then moves by at most one, so both
  // neighbours are formed beside the add and its carry picks one.
  logic [CarrHalf:0] s5_carr_high;
  logic [      31:0] s5_carr_cycles;

  assign s5_carr_high = {1'b0, s5_carr_frac_high_q} + {1'b0, s5_carr_inc_high_q}
                      + (CarrHalf + 1)'(s5_carr_low_q[CarrHalf]);

  always_comb begin
    if (s5_carr_high[CarrHalf] == s5_carr_sign_q) begin
      s5_carr_cycles = s5_carr_cycles_q;
    end else if (s5_carr_high[CarrHalf]) begin
      s5_carr_cycles = s5_carr_cycles_q + 32'd1;
    end else begin
      s5_carr_cycles = s5_carr_cycles_q - 32'd1;
    end
  end

  // code fraction, chip and carrier cycles
  logic [NCO_W:0] s5_code_sum;

  always_comb begin
    if (s5_hold_q) begin
      s5_code_sum = {1'b0, s5_code_frac_q};
    end else if (s5_rem_zero_q) begin
      s5_code_sum = s5_frac_freq_q;
    end else if (s5_rem_negative_q) begin
      s5_code_sum = s5_back_positive_q ? {s5_frac_rem_q[NCO_W+1], s5_frac_rem_q[NCO_W-1:0]} :
          {1'b0, s5_code_frac_q};
    end else if (s5_rem_big_q) begin
      s5_code_sum = {s5_frac_freq_q[NCO_W:ExtraBit] + 1'b1, s5_frac_freq_q[ExtraBit-1:0]};
    end else begin
      s5_code_sum = s5_frac_rem_q[NCO_W:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carr_cycles_o <= '0;
      carr_frac_o <= '0;
      chip_o <= '0;
      code_frac_o <= '0;
      slew_rem_o <= '0;
      slew_busy_o <= 1'b0;
      advance_o <= 1'b0;
      wrap_o <= 1'b0;
    end else begin
      carr_cycles_o <= s5_carr_cycles;
      carr_frac_o <= {s5_carr_high[CarrHalf-1:0], s5_carr_low_q[CarrHalf-1:0]};
      chip_o <= s5_code_sum[NCO_W] ? s5_chip_next_q : s5_chip_q;
      code_frac_o <= s5_code_sum[NCO_W-1:0];
      slew_rem_o <= s5_rem_next;
      slew_busy_o <= s5_busy_q;
      advance_o <= s5_code_sum[NCO_W];
      wrap_o <= s5_code_sum[NCO_W] && s5_last_q;
    end
  end

  // the step never carries past one chip
  `CSH_ASSERT_NEVER(
      StepOverflow,
      !s4_hold_q && s4_rem_q > 0 && (s4_rem_big ? s4_code_freq_q[NCO_W-1:ExtraBit] == '1 : s4_sum[NCO_W]),
      clk_i, rst_ni)
  `CSH_ASSERT(
      BackStepCarries,
      !s4_hold_q && !s4_rem_zero && s4_back_positive |-> s4_frac_rem[NCO_W+1:NCO_W] != 2'b00,
      clk_i, rst_ni)
  `CSH_ASSERT(HoldNoAdvance, s4_hold_q |-> s4_carr_inc_q == '0, clk_i, rst_ni)

endmodule
