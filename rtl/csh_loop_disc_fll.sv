`include "csh_assert.svh"

module csh_loop_disc_fll
  import csh_pkg::*;
  import csh_loop_pkg::*;
(
    input  logic                    clk_i,
    input  sum16_t                  prompt_i,
    input  sum16_t                  prev_i,
    input  logic                    costas_i,
    output logic signed [ERR_W-1:0] freq_err_o
);

  localparam int unsigned FllLat = FLL_PRE_LAT + NORM_LAT + CORDIC_LAT;
  localparam int unsigned ErrShift = ANGLE_W - ERR_W;
  localparam int unsigned FllW = 2 * SUM_W + 1;

  // Operands are registered once for each product and kept apart in synthesis, because the
  // prompt also feeds its cordic and the delay to the loop filter. Each product has two copies,
  // one per half of the other operand, so that every bit loads a single partial product.
  (* keep *)logic [1:0][SUM_W-1:0] prev_i_for_cross_q;
  (* keep *)logic [1:0][SUM_W-1:0] prev_q_for_cross_q;
  (* keep *)logic [1:0][SUM_W-1:0] prev_i_for_dot_q;
  (* keep *)logic [1:0][SUM_W-1:0] prev_q_for_dot_q;
  (* keep *)logic [1:0][SUM_W-1:0] cur_q_for_cross_q;
  (* keep *)logic [1:0][SUM_W-1:0] cur_i_for_cross_q;
  (* keep *)logic [1:0][SUM_W-1:0] cur_i_for_dot_q;
  (* keep *)logic [1:0][SUM_W-1:0] cur_q_for_dot_q;

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < 2; c++) begin
      prev_i_for_cross_q[c] <= prev_i.i;
      prev_q_for_cross_q[c] <= prev_i.q;
      prev_i_for_dot_q[c]   <= prev_i.i;
      prev_q_for_dot_q[c]   <= prev_i.q;
      cur_q_for_cross_q[c]  <= prompt_i.q;
      cur_i_for_cross_q[c]  <= prompt_i.i;
      cur_i_for_dot_q[c]    <= prompt_i.i;
      cur_q_for_dot_q[c]    <= prompt_i.q;
    end
  end

  // products of this and the previous prompt
  logic [2*SUM_W-1:0] prev_i_cur_q;
  logic [2*SUM_W-1:0] prev_q_cur_i;
  logic [2*SUM_W-1:0] prev_i_cur_i;
  logic [2*SUM_W-1:0] prev_q_cur_q;
  logic               costas_q     [FLL_PRE_LAT+NORM_LAT];

  csh_loop_mul #(
      .AW     (SUM_W),
      .BW     (SUM_W),
      .ASigned(1'b1),
      .BSigned(1'b1),
      .Copies (2)
  ) u_prev_i_cur_q (
      .clk_i (clk_i),
      .a_i   (prev_i_for_cross_q),
      .b_i   (cur_q_for_cross_q),
      .prod_o(prev_i_cur_q)
  );

  csh_loop_mul #(
      .AW     (SUM_W),
      .BW     (SUM_W),
      .ASigned(1'b1),
      .BSigned(1'b1),
      .Copies (2)
  ) u_prev_q_cur_i (
      .clk_i (clk_i),
      .a_i   (prev_q_for_cross_q),
      .b_i   (cur_i_for_cross_q),
      .prod_o(prev_q_cur_i)
  );

  csh_loop_mul #(
      .AW     (SUM_W),
      .BW     (SUM_W),
      .ASigned(1'b1),
      .BSigned(1'b1),
      .Copies (2)
  ) u_prev_i_cur_i (
      .clk_i (clk_i),
      .a_i   (prev_i_for_dot_q),
      .b_i   (cur_i_for_dot_q),
      .prod_o(prev_i_cur_i)
  );

  csh_loop_mul #(
      .AW     (SUM_W),
      .BW     (SUM_W),
      .ASigned(1'b1),
      .BSigned(1'b1),
      .Copies (2)
  ) u_prev_q_cur_q (
      .clk_i (clk_i),
      .a_i   (prev_q_for_dot_q),
      .b_i   (cur_q_for_dot_q),
      .prod_o(prev_q_cur_q)
  );

  always_ff @(posedge clk_i) begin
    costas_q[0] <= costas_i;
    for (int i = 1; i < FLL_PRE_LAT + NORM_LAT; i++) begin
      costas_q[i] <= costas_q[i-1];
    end
  end

  // cross = prev_i * cur_q - prev_q * cur_i and dot = prev_i * cur_i + prev_q * cur_q
  logic signed [1:0][ FllW-1:0] cross_dot;
  logic signed [1:0][SUM_W-1:0] cross_dot_norm;

  csh_loop_add48 #(
      .Width   (FllW),
      .Saturate(1'b0),
      .CarryIn (1)
  ) u_cross (
      .clk_i(clk_i),
      .a_i  (FllW'($signed(prev_i_cur_q))),
      .b_i  (~FllW'($signed(prev_q_cur_i))),
      .c_i  ('0),
      .sum_o(cross_dot[1])
  );

  csh_loop_add48 #(
      .Width   (FllW),
      .Saturate(1'b0)
  ) u_dot (
      .clk_i(clk_i),
      .a_i  (FllW'($signed(prev_i_cur_i))),
      .b_i  (FllW'($signed(prev_q_cur_q))),
      .c_i  ('0),
      .sum_o(cross_dot[0])
  );

  csh_loop_norm #(
      .Count(2),
      .InW  (FllW)
  ) u_fll_norm (
      .clk_i (clk_i),
      .data_i(cross_dot),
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

  // frequency error, delayed to the discriminator latency
  logic signed [ERR_W-1:0] freq_err;

  assign freq_err = ERR_W'(fll_angle >>> ErrShift);

  csh_loop_delay #(
      .Width(ERR_W),
      .Depth(DISC_LAT - FllLat)
  ) u_fll_delay (
      .clk_i (clk_i),
      .data_i(freq_err),
      .data_o(freq_err_o)
  );

  logic unused_outputs;
  assign unused_outputs = ^unused_fll_mag;

  `CSH_ASSERT_STATIC(FllFits, FllLat <= DISC_LAT)

endmodule
