`include "csh_assert.svh"

module csh_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

  // transparent-low enable latch, the one intended latch of the design
  logic en_latch;

  always_latch begin
    if (!clk_i) begin
      en_latch = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & en_latch;

  // checked only while the enable is known, since the gate has no reset of its own
  `CSH_ASSERT(LatchFollowsEnable, en_latch == (en_i | test_en_i), clk_i, !$isunknown
              (en_i | test_en_i))

endmodule
