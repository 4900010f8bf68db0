`include "csh_assert.svh"

module csh_loop_add48 #(
    parameter  int unsigned Width    = 48,
    parameter  bit          Saturate = 1'b1,
    localparam int unsigned LowW     = Width / 2,
    localparam int unsigned HighW    = Width - LowW
) (
    input  logic                    clk_i,
    input  logic signed [Width-1:0] a_i,
    input  logic signed [Width-1:0] b_i,
    output logic signed [Width-1:0] sum_o
);

  // low half and carry
  logic [LowW:0] low_q;
  logic [HighW-1:0] a_high_q;
  logic [HighW-1:0] b_high_q;

  always_ff @(posedge clk_i) begin
    low_q    <= {1'b0, a_i[LowW-1:0]} + {1'b0, b_i[LowW-1:0]};
    a_high_q <= a_i[Width-1:LowW];
    b_high_q <= b_i[Width-1:LowW];
  end

  // high half, then the clamp
  logic signed [  HighW:0] high;
  logic                    overflow;
  logic signed [Width-1:0] sum_q;

  assign high = $signed(
      {a_high_q[HighW-1], a_high_q}
  ) + $signed(
      {b_high_q[HighW-1], b_high_q}
  ) + $signed(
      {{HighW{1'b0}}, low_q[LowW]}
  );
  assign overflow = Saturate && (high[HighW] != high[HighW-1]);

  always_ff @(posedge clk_i) begin
    if (overflow) begin
      sum_q <= high[HighW] ? {1'b1, {(Width - 1) {1'b0}}} : {1'b0, {(Width - 1) {1'b1}}};
    end else begin
      sum_q <= {high[HighW-1:0], low_q[LowW-1:0]};
    end
  end

  assign sum_o = sum_q;

  `CSH_ASSERT_STATIC(HalvesFitAnAdder, HighW <= 32)

endmodule
