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

    // stage 9 of the pass
    output logic        [          31:0] carr_cycles_o,
    output logic        [     NCO_W-1:0] carr_frac_o,
    output logic        [    CHIP_W-1:0] chip_o,
    output logic        [     NCO_W-1:0] code_frac_o,
    output logic signed [SLEW_REM_W-1:0] slew_rem_o,
    output logic                         slew_busy_o,
    output logic                         advance_o,
    output logic                         wrap_o
);

  localparam logic [SLEW_REM_W-1:0] ExtraMax = SLEW_REM_W'(1) << SLEW_EXTRA_MAX_LOG2;

  typedef struct packed {
    logic                         hold;
    logic [31:0]                  carr_cycles;
    logic [NCO_W-1:0]             carr_frac;
    logic [NCO_W:0]               carr_inc;
    logic                         carr_carry;
    logic [CHIP_W-1:0]            chip;
    logic                         last_chip;
    logic [NCO_W-1:0]             code_frac;
    logic [NCO_W-1:0]             code_freq;
    logic signed [SLEW_REM_W-1:0] slew_rem;
    logic                         rem_pos;
    logic                         rem_neg;
    logic [NCO_W-1:0]             extra;
    logic [SLEW_REM_W-1:0]        rem_mag;
    logic [NCO_W-1:0]             reduce;
    logic [NCO_W-1:0]             step;
    logic                         code_carry;
    logic                         wrap;
  } nco_pipe_t;

  nco_pipe_t s4_d, s4_q;
  nco_pipe_t s5_d, s5_q;
  nco_pipe_t s6_d, s6_q;
  nco_pipe_t s7_d, s7_q;
  nco_pipe_t s8_d, s8_q;
  nco_pipe_t s9_d, s9_q;

  // carrier increment and slew remainder
  always_comb begin
    s4_d = '0;
    s4_d.hold = hold_i;
    s4_d.carr_cycles = carr_cycles_i;
    s4_d.carr_frac = carr_frac_i;
    s4_d.chip = chip_i;
    s4_d.last_chip = chip_i == len_m1_i;
    s4_d.code_frac = code_frac_i;
    s4_d.code_freq = code_freq_i;
    s4_d.slew_rem = slew_rem_i;
    if (!hold_i) begin
      s4_d.carr_inc = {carr_freq_i[NCO_W-1], carr_freq_i};
      if (carr_slew_apply_i) begin
        s4_d.carr_inc = {carr_freq_i[NCO_W-1], carr_freq_i} + {carr_slew_i[31], carr_slew_i};
      end
      if (code_slew_apply_i) begin
        s4_d.slew_rem = slew_rem_i + {code_slew_i, 8'd0};
      end
    end
  end

  // carrier fraction, slew limits
  always_comb begin
    s5_d = s4_q;
    {s5_d.carr_carry, s5_d.carr_frac} = {1'b0, s4_q.carr_frac} + {1'b0, s4_q.carr_inc[NCO_W-1:0]};
    s5_d.rem_neg = s4_q.slew_rem < 0;
    s5_d.rem_pos = s4_q.slew_rem > 0;
    s5_d.rem_mag = SLEW_REM_W'(-s4_q.slew_rem);
    if (SLEW_REM_W'(s4_q.slew_rem) >= ExtraMax) begin
      s5_d.extra = NCO_W'(ExtraMax);
    end else begin
      s5_d.extra = NCO_W'(s4_q.slew_rem);
    end
  end

  // carrier cycles, backward slew limit
  always_comb begin
    s6_d = s5_q;
    s6_d.carr_cycles = s5_q.carr_cycles + {NCO_W{s5_q.carr_inc[NCO_W]}} + NCO_W'(s5_q.carr_carry);
    if (s5_q.rem_mag[SLEW_REM_W-1:NCO_W] != '0 || s5_q.rem_mag[NCO_W-1:0] > s5_q.code_freq) begin
      s6_d.reduce = s5_q.code_freq;
    end else begin
      s6_d.reduce = s5_q.rem_mag[NCO_W-1:0];
    end
  end

  // code step and remainder
  always_comb begin
    s7_d = s6_q;
    s7_d.step = s6_q.hold ? '0 : s6_q.code_freq;
    if (!s6_q.hold && s6_q.rem_pos) begin
      s7_d.step = s6_q.code_freq + s6_q.extra;
      s7_d.slew_rem = s6_q.slew_rem - SLEW_REM_W'(s6_q.extra);
    end else if (!s6_q.hold && s6_q.rem_neg) begin
      s7_d.step = s6_q.code_freq - s6_q.reduce;
      s7_d.slew_rem = s6_q.slew_rem + SLEW_REM_W'(s6_q.reduce);
    end
  end

  // code fraction
  always_comb begin
    s8_d = s7_q;
    {s8_d.code_carry, s8_d.code_frac} = {1'b0, s7_q.code_frac} + {1'b0, s7_q.step};
  end

  // chip and epoch
  always_comb begin
    s9_d = s8_q;
    s9_d.wrap = s8_q.code_carry && s8_q.last_chip;
    if (s8_q.code_carry) begin
      s9_d.chip = s8_q.last_chip ? '0 : s8_q.chip + CHIP_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_q <= '0;
      s5_q <= '0;
      s6_q <= '0;
      s7_q <= '0;
      s8_q <= '0;
      s9_q <= '0;
    end else begin
      s4_q <= s4_d;
      s5_q <= s5_d;
      s6_q <= s6_d;
      s7_q <= s7_d;
      s8_q <= s8_d;
      s9_q <= s9_d;
    end
  end

  assign carr_cycles_o = s9_q.carr_cycles;
  assign carr_frac_o = s9_q.carr_frac;
  assign chip_o = s9_q.chip;
  assign code_frac_o = s9_q.code_frac;
  assign slew_rem_o = s9_q.slew_rem;
  assign slew_busy_o = !s9_q.hold && (s9_q.rem_pos || s9_q.rem_neg);
  assign advance_o = s9_q.code_carry;
  assign wrap_o = s9_q.wrap;

  // the step never carries past one chip
  `CSH_ASSERT_NEVER(StepOverflow, !s6_q.hold && s6_q.rem_pos && s7_d.step < s6_q.code_freq, clk_i,
                    rst_ni)
  `CSH_ASSERT(HoldNoAdvance, s9_q.hold |-> !s9_q.code_carry && s9_q.carr_inc == '0, clk_i, rst_ni)

endmodule
