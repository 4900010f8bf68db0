`include "csh_assert.svh"

module csh_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic meta_q;
  logic sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  // The output is also cleared straight from the input. A flop whose reset input starts low
  // sees no falling edge in simulation, so a synchronizer fed by another one would otherwise
  // keep its start state until its first clock edge, where silicon holds it cleared.
  assign rst_no = sync_q & rst_ni;

  `CSH_ASSERT(ReleaseAfterTwo, $rose(rst_no) |-> $past(rst_ni), clk_i, rst_ni)
  `CSH_ASSERT(FollowsInput, !$past(rst_ni) |-> !rst_no, clk_i, rst_ni)

endmodule
