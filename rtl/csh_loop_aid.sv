`include "csh_assert.svh"

module csh_loop_aid
  import csh_pkg::*;
  import csh_loop_pkg::*;
(
    input  logic                    clk_i,
    input  logic signed [NCO_W-1:0] freq_i,
    input  logic        [AID_W-1:0] scale_i,
    output logic signed [     31:0] aid_o
);

  localparam int unsigned HalfW = NCO_W / 2;

  // Inputs registered twice for each product, one copy per half of the other operand, and kept
  // apart in synthesis. The frequency would otherwise be merged with the caller's own delay of it.
  (* keep *)logic [1:0][HalfW-1:0] freq_high_q;
  (* keep *)logic [1:0][HalfW-1:0] freq_low_q;
  (* keep *)logic [1:0][AID_W-1:0] scale_upper_q;
  (* keep *)logic [1:0][AID_W-1:0] scale_lower_q;

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < 2; c++) begin
      freq_high_q[c]   <= freq_i[NCO_W-1-:HalfW];
      freq_low_q[c]    <= freq_i[HalfW-1:0];
      scale_upper_q[c] <= scale_i;
      scale_lower_q[c] <= scale_i;
    end
  end

  // freq_high * scale and freq_low * scale, each over 32 bits
  logic [NCO_W-1:0] upper_q;
  logic [NCO_W-1:0] lower_q;

  csh_loop_mul #(
      .AW     (HalfW),
      .BW     (AID_W),
      .ASigned(1'b1),
      .BSigned(1'b0),
      .Copies (2)
  ) u_upper (
      .clk_i (clk_i),
      .a_i   (freq_high_q),
      .b_i   (scale_upper_q),
      .prod_o(upper_q)
  );

  csh_loop_mul #(
      .AW     (HalfW),
      .BW     (AID_W),
      .ASigned(1'b0),
      .BSigned(1'b0),
      .Copies (2)
  ) u_lower (
      .clk_i (clk_i),
      .a_i   (freq_low_q),
      .b_i   (scale_lower_q),
      .prod_o(lower_q)
  );

  // bits 47 to 22 of upper * 2^16 + lower, the carry into the top half taken by selection
  logic [HalfW:0] middle;
  logic [HalfW-1:0] top;
  logic [HalfW-1:0] top_carry;
  logic signed [31:0] aid_q;

  assign middle    = {1'b0, upper_q[HalfW-1:0]} + {1'b0, lower_q[NCO_W-1-:HalfW]};
  assign top_carry = upper_q[NCO_W-1-:HalfW] + HalfW'(1);
  assign top       = middle[HalfW] ? top_carry : upper_q[NCO_W-1-:HalfW];

  always_ff @(posedge clk_i) begin
    aid_q <= 32'($signed({top, middle[HalfW-1:AID_SHIFT-HalfW]}));
  end

  assign aid_o = aid_q;

  logic unused_low;
  assign unused_low = ^{lower_q[HalfW-1:0], middle[AID_SHIFT-HalfW-1:0]};

  `CSH_ASSERT_STATIC(LatencyMatches, AID_LAT == MUL_LAT + 2)
  `CSH_ASSERT_STATIC(ShiftInMiddle, AID_SHIFT > HalfW && AID_SHIFT < NCO_W)

endmodule
