`include "csh_assert.svh"

module csh_loop_delay #(
    parameter int unsigned Width = 1,
    parameter int unsigned Depth = 1
) (
    input  logic             clk_i,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  if (Depth == 0) begin : g_wire
    logic unused_clk;
    assign unused_clk = clk_i;
    assign data_o = data_i;
  end else begin : g_regs
    logic [Width-1:0] stage_q[Depth];

    always_ff @(posedge clk_i) begin
      stage_q[0] <= data_i;
      for (int i = 1; i < Depth; i++) begin
        stage_q[i] <= stage_q[i-1];
      end
    end

    assign data_o = stage_q[Depth-1];
  end

  `CSH_ASSERT_STATIC(WidthNonZero, Width >= 1)

endmodule
