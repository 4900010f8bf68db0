`include "csh_assert.svh"

module csh_loop_add48 #(
    parameter  int unsigned             Width    = 48,
    parameter  bit                      Saturate = 1'b1,
    parameter  int unsigned             CarryIn  = 0,
    parameter  logic signed [Width-1:0] MinValue = {1'b1, {(Width - 1) {1'b0}}},
    parameter  logic signed [Width-1:0] MaxValue = {1'b0, {(Width - 1) {1'b1}}},
    localparam int unsigned             Segments = 3,
    localparam int unsigned             SegW     = (Width + 2 + Segments - 1) / Segments,
    localparam int unsigned             PadW     = Segments * SegW
) (
    input  logic                    clk_i,
    input  logic signed [Width-1:0] a_i,
    input  logic signed [Width-1:0] b_i,
    input  logic signed [Width-1:0] c_i,
    output logic signed [Width-1:0] sum_o
);

  // carry-save step, with up to two constant carries in its free bit and the carry input
  logic signed [PadW-1:0] a_full;
  logic signed [PadW-1:0] b_full;
  logic signed [PadW-1:0] c_full;
  logic        [PadW-1:0] save;
  logic        [PadW-1:0] carry;
  logic                   carry_low;

  assign a_full = PadW'(a_i);
  assign b_full = PadW'(b_i);
  assign c_full = PadW'(c_i);
  assign save = a_full ^ b_full ^ c_full;
  assign carry = {
    (a_full[PadW-2:0] & b_full[PadW-2:0]) | (a_full[PadW-2:0] & c_full[PadW-2:0]) |
                      (b_full[PadW-2:0] & c_full[PadW-2:0]),
    1'(CarryIn >= 2)
  };
  assign carry_low = CarryIn >= 1;

  // each segment summed for both carries into it, so no carry ripples across segments here
  logic [Segments-1:0][SegW:0] sum0_q;
  logic [Segments-1:0][SegW:0] sum1_q;

  always_ff @(posedge clk_i) begin
    sum0_q[0] <= {1'b0, save[SegW-1:0]} + {1'b0, carry[SegW-1:0]} + (SegW + 1)'(carry_low);
    sum1_q[0] <= '0;
  end

  for (genvar k = 1; k < Segments; k++) begin : g_segment
    always_ff @(posedge clk_i) begin
      sum0_q[k] <= {1'b0, save[k*SegW+:SegW]} + {1'b0, carry[k*SegW+:SegW]};
      sum1_q[k] <= {1'b0, save[k*SegW+:SegW]} + {1'b0, carry[k*SegW+:SegW]} + (SegW + 1)'(1);
    end
  end

  // segments picked by the carry from below, then the clamp
  logic signed [ PadW-1:0] full;
  logic                    carry_in;
  logic signed [Width-1:0] sum_q;

  always_comb begin
    full[SegW-1:0] = sum0_q[0][SegW-1:0];
    carry_in = sum0_q[0][SegW];
    for (int k = 1; k < Segments; k++) begin
      full[k*SegW+:SegW] = carry_in ? sum1_q[k][SegW-1:0] : sum0_q[k][SegW-1:0];
      carry_in = carry_in ? sum1_q[k][SegW] : sum0_q[k][SegW];
    end
  end

  always_ff @(posedge clk_i) begin
    if (Saturate && full < PadW'(MinValue)) begin
      sum_q <= MinValue;
    end else if (Saturate && full > PadW'(MaxValue)) begin
      sum_q <= MaxValue;
    end else begin
      sum_q <= Width'(full);
    end
  end

  assign sum_o = sum_q;

  logic unused_carry;
  assign unused_carry = ^{sum1_q[0], carry_in};

  `CSH_ASSERT_STATIC(CarryInRange, CarryIn <= 2)
  `CSH_ASSERT_STATIC(ClampOrdered, MinValue <= MaxValue)

endmodule
