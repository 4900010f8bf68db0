`include "csh_assert.svh"

module csh_loop_mul
  import csh_loop_pkg::*;
#(
    parameter  int unsigned AW      = 16,
    parameter  int unsigned BW      = 16,
    parameter  bit          ASigned = 1'b0,
    parameter  bit          BSigned = 1'b0,
    parameter  int unsigned Copies  = 1,
    localparam int unsigned LowW    = AW / 2,
    localparam int unsigned ProdW   = AW + BW,
    localparam int unsigned UpperW  = ProdW - LowW
) (
    input  logic                      clk_i,
    input  logic [Copies-1:0][AW-1:0] a_i,
    input  logic [Copies-1:0][BW-1:0] b_i,
    output logic [ ProdW-1:0]         prod_o
);

  // Halves one bit wider, so that every partial product is signed. With two copies of an operand,
  // copy 0 feeds the products with the low half of the other operand and copy 1 the rest.
  localparam int unsigned Second = Copies - 1;

  logic signed [   LowW:0] a_low [2];
  logic signed [AW-LowW:0] a_high[2];
  logic signed [   LowW:0] b_low [2];
  logic signed [BW-LowW:0] b_high[2];

  for (genvar c = 0; c < 2; c++) begin : g_copy
    localparam int unsigned Pick = c == 0 ? 0 : Second;

    assign a_low[c]  = {1'b0, a_i[Pick][LowW-1:0]};
    assign a_high[c] = {ASigned && a_i[Pick][AW-1], a_i[Pick][AW-1:LowW]};
    assign b_low[c]  = {1'b0, b_i[Pick][LowW-1:0]};
    assign b_high[c] = {BSigned && b_i[Pick][BW-1], b_i[Pick][BW-1:LowW]};
  end

  // four partial products of the halves, each at its own width
  localparam int unsigned PartW = AW + 2;

  logic signed [ PartW-1:0] low_low;
  logic signed [ PartW-1:0] low_high;
  logic signed [ PartW-1:0] high_low;
  logic signed [ PartW-1:0] high_high;
  logic        [2*LowW-1:0] low_low_q;
  logic signed [ PartW-1:0] low_high_q;
  logic signed [ PartW-1:0] high_low_q;
  logic signed [ PartW-1:0] high_high_q;

  assign low_low   = a_low[0] * b_low[0];
  assign low_high  = a_low[1] * b_high[0];
  assign high_low  = a_high[0] * b_low[1];
  assign high_high = a_high[1] * b_high[1];

  always_ff @(posedge clk_i) begin
    low_low_q   <= low_low[2*LowW-1:0];
    low_high_q  <= low_high;
    high_low_q  <= high_low;
    high_high_q <= high_high;
  end

  // the low bits of the low product pass through
  logic [UpperW-1:0] upper;
  logic [ ProdW-1:0] prod_q;

  assign upper = (UpperW'(high_high_q) << LowW) + UpperW'(low_high_q) + UpperW'(high_low_q) +
      UpperW'(low_low_q[2*LowW-1:LowW]);

  always_ff @(posedge clk_i) begin
    prod_q <= {upper, low_low_q[LowW-1:0]};
  end

  assign prod_o = prod_q;

  logic unused_low;
  assign unused_low = ^low_low[PartW-1:2*LowW];

  `CSH_ASSERT_STATIC(LatencyMatches, MUL_LAT == 2)
  `CSH_ASSERT_STATIC(EvenSplit, AW == BW && AW % 2 == 0)
  `CSH_ASSERT_STATIC(OneOrTwoCopies, Copies == 1 || Copies == 2)

endmodule
