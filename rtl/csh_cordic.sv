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
  localparam int unsigned SignGroups = 4;
  localparam int unsigned GroupW = CORDIC_W / SignGroups;
  localparam int unsigned LowW = CORDIC_W / 2;
  localparam int unsigned HighW = CORDIC_W - LowW;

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

  logic signed [  CORDIC_W-1:0] x_q         [CORDIC_ITERS+1];
  logic signed [  CORDIC_W-1:0] y_q         [CORDIC_ITERS+1];
  logic        [   ANGLE_W-1:0] z_q         [CORDIC_ITERS+1];

  // The sign of y steers all three adders of an iteration and fills the top bits of the shifted
  // y, about 60 loads. Copies of it split that load, one for each group of five bits of the x
  // and y adders, and keep stops synthesis from joining them again, because the load would
  // otherwise sit in front of every adder.
  (* keep *)logic        [SignGroups-1:0] neg_x_q     [CORDIC_ITERS+1];
  (* keep *)logic        [SignGroups-1:0] neg_y_q     [CORDIC_ITERS+1];
  (* keep *)logic                         neg_z_q     [CORDIC_ITERS+1];
  (* keep *)logic                         neg_fill_q  [CORDIC_ITERS+1];

  // pre-rotation into the right half-plane
  logic signed [  CORDIC_W-1:0] x_wide;
  logic signed [  CORDIC_W-1:0] y_wide;
  logic                         y_neg_first;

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
    neg_x_q[0]    <= {SignGroups{y_neg_first}};
    neg_y_q[0]    <= {SignGroups{y_neg_first}};
    neg_z_q[0]    <= y_neg_first;
    neg_fill_q[0] <= y_neg_first;
  end

  // vectoring iterations
  // The adds and subtracts are written as an add of the operand XOR its group's sign copy, plus
  // the sign as carry in, which is the same sum. Each add is split in two halves with the upper
  // half formed for both carries, because synthesis otherwise builds one ripple chain whose end
  // is the sign that the next iteration needs first. The halves are kept wires, since synthesis
  // folds the choice back into the carry of one chain otherwise. The angle is formed both ways
  // and picked by the sign, so the sign copy does not load the start of that chain.
  for (genvar i = 0; i < CORDIC_ITERS; i++) begin : g_iter
    logic signed [CORDIC_W-1:0] y_shift;
    logic signed [CORDIC_W-1:0] x_shift;
    logic        [CORDIC_W-1:0] x_flip;
    logic        [CORDIC_W-1:0] y_flip;
    logic        [CORDIC_W-1:0] x_operand;
    logic        [CORDIC_W-1:0] y_operand;
    (* keep *)logic        [      LowW:0] x_low;
    (* keep *)logic        [      LowW:0] y_low;
    (* keep *)logic        [   HighW-1:0] x_high    [2];
    (* keep *)logic        [   HighW-1:0] y_high    [2];
    logic signed [CORDIC_W-1:0] x_next;
    logic signed [CORDIC_W-1:0] y_next;
    logic        [ ANGLE_W-1:0] z_next;
    (* keep *)logic        [ ANGLE_W-1:0] z_plus;
    (* keep *)logic        [ ANGLE_W-1:0] z_minus;

    always_comb begin
      y_shift = y_q[i] >>> i;
      for (int b = CORDIC_W - 1 - i; b < CORDIC_W; b++) begin
        y_shift[b] = neg_fill_q[i];
      end
      x_shift = x_q[i] >>> i;
      for (int b = 0; b < CORDIC_W; b++) begin
        x_flip[b] = neg_x_q[i][b/GroupW];
        y_flip[b] = !neg_y_q[i][b/GroupW];
      end
      x_operand = y_shift ^ x_flip;
      y_operand = x_shift ^ y_flip;

      x_low = {1'b0, x_q[i][LowW-1:0]} + {1'b0, x_operand[LowW-1:0]} + (LowW + 1)'(neg_x_q[i][0]);
      y_low = {1'b0, y_q[i][LowW-1:0]} + {1'b0, y_operand[LowW-1:0]} + (LowW + 1)'(!neg_y_q[i][0]);
      for (int c = 0; c < 2; c++) begin
        x_high[c] = x_q[i][CORDIC_W-1:LowW] + x_operand[CORDIC_W-1:LowW] + HighW'(c);
        y_high[c] = y_q[i][CORDIC_W-1:LowW] + y_operand[CORDIC_W-1:LowW] + HighW'(c);
      end

      x_next  = {x_high[x_low[LowW]], x_low[LowW-1:0]};
      y_next  = {y_high[y_low[LowW]], y_low[LowW-1:0]};
      z_plus  = z_q[i] + AtanTable[i];
      z_minus = z_q[i] - AtanTable[i];
      z_next  = neg_z_q[i] ? z_minus : z_plus;
    end

    always_ff @(posedge clk_i) begin
      x_q[i+1]        <= x_next;
      y_q[i+1]        <= y_next;
      z_q[i+1]        <= z_next;
      neg_x_q[i+1]    <= {SignGroups{y_next[CORDIC_W-1]}};
      neg_y_q[i+1]    <= {SignGroups{y_next[CORDIC_W-1]}};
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
  `CSH_ASSERT_STATIC(EvenSignGroups, CORDIC_W % SignGroups == 0)

endmodule
