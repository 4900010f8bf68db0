`include "csh_assert.svh"

module csh_loop_norm
  import csh_loop_pkg::*;
#(
    parameter  int unsigned Count = 2,
    parameter  int unsigned InW   = 33,
    localparam int unsigned PosW  = $clog2(InW + 1)
) (
    input  logic                               clk_i,
    input  logic signed [Count-1:0][  InW-1:0] data_i,
    output logic signed [Count-1:0][SUM_W-1:0] data_o
);

  // one shift for all values, from the bit length of their magnitudes
  logic [ InW-1:0] mask;
  logic [PosW-1:0] length;
  logic [PosW-1:0] shift;

  always_comb begin
    mask = '0;
    for (int k = 0; k < Count; k++) begin
      mask |= data_i[k] ^ {InW{data_i[k][InW-1]}};
    end
    length = '0;
    for (int b = 0; b < InW; b++) begin
      if (mask[b]) begin
        length = PosW'(b + 1);
      end
    end
    shift = length > PosW'(SUM_W - 1) ? length - PosW'(SUM_W - 1) : '0;
  end

  logic signed [Count-1:0][  InW-1:0] data_q;
  logic        [ PosW-1:0]            shift_q;
  logic signed [Count-1:0][SUM_W-1:0] norm_q;

  always_ff @(posedge clk_i) begin
    data_q  <= data_i;
    shift_q <= shift;
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Count; k++) begin
      norm_q[k] <= SUM_W'($signed(data_q[k]) >>> shift_q);
    end
  end

  assign data_o = norm_q;

  `CSH_ASSERT_STATIC(WiderThanOutput, InW > SUM_W)

endmodule
