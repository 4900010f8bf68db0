`include "csh_assert.svh"

module csh_ring_fifo #(
    parameter  int unsigned Width  = 64,
    parameter  int unsigned Depth  = 8,
    localparam int unsigned AddrW  = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             push_i,
    input  logic [Width-1:0] data_i,
    input  logic             pop_i,
    output logic [Width-1:0] data_o,
    output logic             empty_o,
    output logic             full_o
);

  logic [ AddrW-1:0] wr_ptr_q;
  logic [ AddrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;

  csh_regfile #(
      .Depth        (Depth),
      .Width        (Width),
      .ReadPorts    (1),
      .ResetContents(1'b0)
  ) u_storage (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (push_i),
      .waddr_i(wr_ptr_q),
      .wdata_i(data_i),
      .raddr_i(rd_ptr_q),
      .rdata_o(data_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop_i) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  assign empty_o = count_q == '0;
  assign full_o  = count_q == CountW'(Depth);

  `CSH_ASSERT_STATIC(DepthPowerOfTwo, Depth == 2 ** AddrW)
  `CSH_ASSERT_NEVER(PushWhenFull, push_i && full_o, clk_i, rst_ni)
  `CSH_ASSERT_NEVER(PopWhenEmpty, pop_i && empty_o, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(ControlKnown, {push_i, pop_i}, clk_i, rst_ni)

endmodule
