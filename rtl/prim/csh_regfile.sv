`include "csh_assert.svh"

module csh_regfile #(
    parameter  int unsigned Depth         = 14,
    parameter  int unsigned Width         = 32,
    parameter  int unsigned ReadPorts     = 1,
    parameter  bit          ResetContents = 1'b0,
    localparam int unsigned AddrW         = Depth > 1 ? $clog2(Depth) : 1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            we_i,
    input  logic [    AddrW-1:0]            waddr_i,
    input  logic [    Width-1:0]            wdata_i,
    input  logic [ReadPorts-1:0][AddrW-1:0] raddr_i,
    output logic [ReadPorts-1:0][Width-1:0] rdata_o
);

  logic [Width-1:0] mem_q[Depth];

  if (ResetContents) begin : g_reset
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int i = 0; i < Depth; i++) begin
          mem_q[i] <= '0;
        end
      end else if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end
  end else begin : g_no_reset
    logic unused_rst_n;
    assign unused_rst_n = rst_ni;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end
  end

  // addresses past the depth read zero, so no read passes the end of the array
  logic [Width-1:0] mem_read[2**AddrW];

  for (genvar a = 0; a < 2 ** AddrW; a++) begin : g_word
    if (a < Depth) begin : g_stored
      assign mem_read[a] = mem_q[a];
    end else begin : g_pad
      assign mem_read[a] = '0;
    end
  end

  for (genvar p = 0; p < ReadPorts; p++) begin : g_read
    assign rdata_o[p] = mem_read[raddr_i[p]];
  end

  // slot state must stay within what synthesis builds from flops
  `CSH_ASSERT_STATIC(FitsInFlops, Depth * Width <= 4096)
  `CSH_ASSERT_STATIC(ReadPortCount, ReadPorts >= 1)
  `CSH_ASSERT_KNOWN(WriteEnableKnown, we_i, clk_i, rst_ni)
  `CSH_ASSERT(WriteInRange, we_i |-> 32'(waddr_i) < Depth, clk_i, rst_ni)

endmodule
