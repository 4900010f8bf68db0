`include "csh_assert.svh"

module csh_loop_disc_envelope
  import csh_pkg::*;
  import csh_loop_pkg::*;
(
    input  logic                    clk_i,
    input  sum16_t      [ TAPS-1:0] sums_i,
    input  logic                    costas_i,
    output logic signed [ERR_W-1:0] phase_err_o,
    output logic signed [ERR_W-1:0] code_err_o,
    output logic                    bump_up_o,
    output logic                    bump_down_o
);

  localparam int unsigned CodeLat = CORDIC_LAT + RECIP_LAT;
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

  // normalized early minus late envelope, straight from the cordic
  logic signed [ERR_W-1:0] code_err;

  csh_recip u_recip (
      .clk_i  (clk_i),
      .early_i(mag[TapE]),
      .late_i (mag[TapL]),
      .ratio_o(code_err)
  );

  // bump-jump comparisons and the phase error, delayed to the discriminator latency
  logic                    up;
  logic                    down;
  logic signed [ERR_W-1:0] phase_err;

  assign up = mag[TapVe] > mag[TapP] && mag[TapVe] >= mag[TapVl];
  assign down = !up && mag[TapVl] > mag[TapP];
  assign phase_err = ERR_W'(prompt_angle >>> ErrShift);

  csh_loop_delay #(
      .Width(ERR_W + 2),
      .Depth(DISC_LAT - CORDIC_LAT)
  ) u_prompt_delay (
      .clk_i (clk_i),
      .data_i({phase_err, up, down}),
      .data_o({phase_err_o, bump_up_o, bump_down_o})
  );

  csh_loop_delay #(
      .Width(ERR_W),
      .Depth(DISC_LAT - CodeLat)
  ) u_code_delay (
      .clk_i (clk_i),
      .data_i(code_err),
      .data_o(code_err_o)
  );

  logic unused_outputs;
  assign unused_outputs = ^unused_angle;

  `CSH_ASSERT_STATIC(CodeFits, CodeLat <= DISC_LAT)

endmodule
