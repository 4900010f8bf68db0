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

  // split product, high half signed and low half unsigned
  logic signed [31:0] high_q;
  logic        [31:0] low_q;

  always_ff @(posedge clk_i) begin
    high_q <= $signed(freq_i[NCO_W-1-:HalfW]) * $signed({1'b0, scale_i});
    low_q  <= freq_i[HalfW-1:0] * scale_i;
  end

  // floor(freq * scale / 2^22)
  logic signed [32:0] sum;
  logic signed [31:0] aid_q;

  assign sum = 33'(high_q) + $signed({17'd0, low_q[31:HalfW]});

  always_ff @(posedge clk_i) begin
    aid_q <= 32'(sum >>> (AID_SHIFT - HalfW));
  end

  assign aid_o = aid_q;

  logic unused_low;
  assign unused_low = ^low_q[HalfW-1:0];

  `CSH_ASSERT_STATIC(LatencyMatches, AID_LAT == 2)

endmodule
