`include "csh_assert.svh"

module csh_cordic
  import csh_loop_pkg::*;
(
    input  logic                      clk_i,
    input  logic signed [  SUM_W-1:0] x_i,
    input  logic signed [  SUM_W-1:0] y_i,
    input  logic                      four_quadrant_i,
    output logic signed [ANGLE_W-1:0] angle_o,
    output logic        [  MAG_W-1:0] mag_o
);

  localparam int unsigned GuardBits = 2;

  // atan(2^-i) in units of 2^-20 cycle
  localparam logic [CORDIC_ITERS-1:0][ANGLE_W-1:0] AtanTable = {
    20'd5,
    20'd10,
    20'd20,
    20'd41,
    20'd81,
    20'd163,
    20'd326,
    20'd652,
    20'd1304,
    20'd2607,
    20'd5213,
    20'd10417,
    20'd20753,
    20'd40884,
    20'd77376,
    20'd131072
  };

  logic signed [CORDIC_W-1:0] x_q         [CORDIC_ITERS+1];
  logic signed [CORDIC_W-1:0] y_q         [CORDIC_ITERS+1];
  logic        [ ANGLE_W-1:0] z_q         [CORDIC_ITERS+1];

  // The sign of y steers all three adders of an iteration and fills the top bits of the shifted
  // y, about 60 loads. Four copies of it split that load, and keep stops synthesis from joining
  // them again, because the load would otherwise sit in front of every adder.
  (* keep *)logic                       neg_x_q     [CORDIC_ITERS+1];
  (* keep *)logic                       neg_y_q     [CORDIC_ITERS+1];
  (* keep *)logic                       neg_z_q     [CORDIC_ITERS+1];
  (* keep *)logic                       neg_fill_q  [CORDIC_ITERS+1];

  // pre-rotation into the right half-plane
  logic signed [CORDIC_W-1:0] x_wide;
  logic signed [CORDIC_W-1:0] y_wide;
  logic                       y_neg_first;

  assign x_wide      = CORDIC_W'(x_i) <<< GuardBits;
  assign y_wide      = CORDIC_W'(y_i) <<< GuardBits;
  assign y_neg_first = x_i < 0 ? y_i > 0 : y_i < 0;

  always_ff @(posedge clk_i) begin
    if (x_i < 0) begin
      x_q[0] <= -x_wide;
      y_q[0] <= -y_wide;
      z_q[0] <= four_quadrant_i ? {1'b1, {(ANGLE_W - 1) {1'b0}}} : '0;
    end else begin
      x_q[0] <= x_wide;
      y_q[0] <= y_wide;
      z_q[0] <= '0;
    end
    neg_x_q[0]    <= y_neg_first;
    neg_y_q[0]    <= y_neg_first;
    neg_z_q[0]    <= y_neg_first;
    neg_fill_q[0] <= y_neg_first;
  end

  // vectoring iterations
  for (genvar i = 0; i < CORDIC_ITERS; i++) begin : g_iter
    logic signed [CORDIC_W-1:0] y_shift;
    logic signed [CORDIC_W-1:0] x_next;
    logic signed [CORDIC_W-1:0] y_next;
    logic        [ ANGLE_W-1:0] z_next;

    always_comb begin
      y_shift = y_q[i] >>> i;
      for (int b = CORDIC_W - 1 - i; b < CORDIC_W; b++) begin
        y_shift[b] = neg_fill_q[i];
      end
      x_next = neg_x_q[i] ? x_q[i] - y_shift : x_q[i] + y_shift;
      y_next = neg_y_q[i] ? y_q[i] + (x_q[i] >>> i) : y_q[i] - (x_q[i] >>> i);
      z_next = neg_z_q[i] ? z_q[i] - AtanTable[i] : z_q[i] + AtanTable[i];
    end

    always_ff @(posedge clk_i) begin
      x_q[i+1]        <= x_next;
      y_q[i+1]        <= y_next;
      z_q[i+1]        <= z_next;
      neg_x_q[i+1]    <= y_next[CORDIC_W-1];
      neg_y_q[i+1]    <= y_next[CORDIC_W-1];
      neg_z_q[i+1]    <= y_next[CORDIC_W-1];
      neg_fill_q[i+1] <= y_next[CORDIC_W-1];
    end
  end

  assign angle_o = $signed(z_q[CORDIC_ITERS]);
  assign mag_o   = MAG_W'(x_q[CORDIC_ITERS]);

  logic unused_y;
  assign unused_y = ^{y_q[CORDIC_ITERS], neg_x_q[CORDIC_ITERS], neg_y_q[CORDIC_ITERS],
                      neg_z_q[CORDIC_ITERS], neg_fill_q[CORDIC_ITERS]};

  `CSH_ASSERT_STATIC(MagFitsWidth, MAG_W == CORDIC_W)

endmodule
