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

  // phase, code and bump-jump errors from the five taps
  csh_loop_disc_envelope u_envelope (
      .clk_i      (clk_i),
      .sums_i     (sums_i),
      .costas_i   (costas_i),
      .phase_err_o(phase_err_o),
      .code_err_o (code_err_o),
      .bump_up_o  (bump_up_o),
      .bump_down_o(bump_down_o)
  );

  // frequency error from this and the previous prompt
  csh_loop_disc_fll u_fll (
      .clk_i     (clk_i),
      .prompt_i  (sums_i[TapP]),
      .prev_i    (prev_i),
      .costas_i  (costas_i),
      .freq_err_o(freq_err_o)
  );

endmodule
