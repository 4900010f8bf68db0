`include "csh_assert.svh"

module csh_loop_disc
  import csh_pkg::*;
  import csh_loop_pkg::*;
(
    input  logic                    clk_i,
    input  sum16_t      [ TAPS-1:0] sums_i,
    input  sum16_t                  prev_i,
    input  logic                    costas_i,
    output logic signed [ERR_W-1:0] phase_err_o,
    output logic signed [ERR_W-1:0] freq_err_o,
    output logic signed [ERR_W-1:0] code_err_o,
    output logic                    bump_up_o,
    output logic                    bump_down_o
);

  localparam int unsigned FllLat = FLL_PRE_LAT + NORM_LAT + CORDIC_LAT;
  localparam int unsigned AlignLat = FllLat - CORDIC_LAT;
  localparam int unsigned ErrShift = ANGLE_W - ERR_W;

  // prompt angle and all five magnitudes
  logic signed [ANGLE_W-1:0]              prompt_angle;
  logic        [   TAPS-1:0][  MAG_W-1:0] mag;
  logic        [   TAPS-1:0][ANGLE_W-1:0] unused_angle;

  for (genvar k = 0; k < TAPS; k++) begin : g_tap
    if (k == TapP) begin : g_prompt
      csh_cordic u_cordic (
          .clk_i          (clk_i),
          .x_i            (sums_i[k].i),
          .y_i            (sums_i[k].q),
          .four_quadrant_i(!costas_i),
          .angle_o        (prompt_angle),
          .mag_o          (mag[k])
      );
      assign unused_angle[k] = '0;
    end else begin : g_other
      csh_cordic u_cordic (
          .clk_i          (clk_i),
          .x_i            (sums_i[k].i),
          .y_i            (sums_i[k].q),
          .four_quadrant_i(1'b1),
          .angle_o        (unused_angle[k]),
          .mag_o          (mag[k])
      );
    end
  end

  // fll products of this and the previous prompt
  logic signed [31:0] prev_i_cur_q_q;
  logic signed [31:0] prev_q_cur_i_q;
  logic signed [31:0] prev_i_cur_i_q;
  logic signed [31:0] prev_q_cur_q_q;
  logic               costas_q       [FLL_PRE_LAT+NORM_LAT];

  always_ff @(posedge clk_i) begin
    prev_i_cur_q_q <= prev_i.i * sums_i[TapP].q;
    prev_q_cur_i_q <= prev_i.q * sums_i[TapP].i;
    prev_i_cur_i_q <= prev_i.i * sums_i[TapP].i;
    prev_q_cur_q_q <= prev_i.q * sums_i[TapP].q;
    costas_q[0]    <= costas_i;
    for (int i = 1; i < FLL_PRE_LAT + NORM_LAT; i++) begin
      costas_q[i] <= costas_q[i-1];
    end
  end

  logic signed [1:0][32:0] cross_dot_q;
  logic signed [1:0][SUM_W-1:0] cross_dot_norm;

  always_ff @(posedge clk_i) begin
    cross_dot_q[1] <= 33'(prev_i_cur_q_q) - 33'(prev_q_cur_i_q);
    cross_dot_q[0] <= 33'(prev_i_cur_i_q) + 33'(prev_q_cur_q_q);
  end

  csh_loop_norm #(
      .Count(2),
      .InW  (33)
  ) u_fll_norm (
      .clk_i (clk_i),
      .data_i(cross_dot_q),
      .data_o(cross_dot_norm)
  );

  logic signed [ANGLE_W-1:0] fll_angle;
  logic        [  MAG_W-1:0] unused_fll_mag;

  csh_cordic u_fll_cordic (
      .clk_i          (clk_i),
      .x_i            ($signed(cross_dot_norm[0])),
      .y_i            ($signed(cross_dot_norm[1])),
      .four_quadrant_i(!costas_q[FLL_PRE_LAT+NORM_LAT-1]),
      .angle_o        (fll_angle),
      .mag_o          (unused_fll_mag)
  );

  // align the prompt path to the fll
  logic signed [ANGLE_W-1:0] prompt_angle_al;
  logic [TAPS-1:0][MAG_W-1:0] mag_al;

  csh_loop_delay #(
      .Width(ANGLE_W + TAPS * MAG_W),
      .Depth(AlignLat)
  ) u_align (
      .clk_i (clk_i),
      .data_i({prompt_angle, mag}),
      .data_o({prompt_angle_al, mag_al})
  );

  // normalized early minus late envelope
  csh_recip u_recip (
      .clk_i  (clk_i),
      .early_i(mag_al[TapE]),
      .late_i (mag_al[TapL]),
      .ratio_o(code_err_o)
  );

  // bump-jump comparisons and the carrier errors, delayed to the code error
  logic                    up;
  logic                    down;
  logic signed [ERR_W-1:0] phase_err;
  logic signed [ERR_W-1:0] freq_err;

  assign up = mag_al[TapVe] > mag_al[TapP] && mag_al[TapVe] >= mag_al[TapVl];
  assign down = !up && mag_al[TapVl] > mag_al[TapP];
  assign phase_err = ERR_W'(prompt_angle_al >>> ErrShift);
  assign freq_err = ERR_W'(fll_angle >>> ErrShift);

  csh_loop_delay #(
      .Width(2 * ERR_W + 2),
      .Depth(RECIP_LAT)
  ) u_err_delay (
      .clk_i (clk_i),
      .data_i({phase_err, freq_err, up, down}),
      .data_o({phase_err_o, freq_err_o, bump_up_o, bump_down_o})
  );

  logic unused_outputs;
  assign unused_outputs = ^{unused_angle, unused_fll_mag};

  `CSH_ASSERT_STATIC(LatencySum, FllLat + RECIP_LAT == DISC_LAT)

endmodule
