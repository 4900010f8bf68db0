`include "csh_assert.svh"

module csh_lane_dump_fifo
  import csh_pkg::*;
  import csh_corr_lane_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                  push_i,
    input  dump_head_t            push_head_i,
    input  acc_pair_t  [TAPS-1:0] push_sum_i,
    output logic                  overflow_o,

    output logic  valid_o,
    output dump_t dump_o,
    input  logic  ready_i
);

  localparam int unsigned Depth = SLOTS;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic              full;
  logic              pop;
  logic              write;

  assign full = count_q == CountW'(Depth);
  assign valid_o = count_q != '0;
  assign pop = valid_o && ready_i;
  assign write = push_i && (!full || pop);
  assign overflow_o = push_i && !write;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return ptr == PtrW'(Depth - 1) ? '0 : ptr + PtrW'(1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (write) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (write && !pop) begin
        count_q <= count_q + CountW'(1);
      end else if (pop && !write) begin
        count_q <= count_q - CountW'(1);
      end
    end
  end

  // storage, split so that every file stays in flops
  logic       [TAPS-1:0][ACC_W-1:0] wr_i;
  logic       [TAPS-1:0][ACC_W-1:0] wr_q;
  logic       [TAPS-1:0][ACC_W-1:0] rd_i;
  logic       [TAPS-1:0][ACC_W-1:0] rd_q;
  dump_head_t                       rd_head;

  for (genvar k = 0; k < TAPS; k++) begin : g_split
    assign wr_i[k] = push_sum_i[k].i;
    assign wr_q[k] = push_sum_i[k].q;
  end

  csh_regfile #(
      .Depth(Depth),
      .Width($bits(dump_head_t))
  ) u_head (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_head_i),
      .raddr_i(rd_ptr_q),
      .rdata_o(rd_head)
  );

  csh_regfile #(
      .Depth(Depth),
      .Width(TAPS * ACC_W)
  ) u_sum_i (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write),
      .waddr_i(wr_ptr_q),
      .wdata_i(wr_i),
      .raddr_i(rd_ptr_q),
      .rdata_o(rd_i)
  );

  csh_regfile #(
      .Depth(Depth),
      .Width(TAPS * ACC_W)
  ) u_sum_q (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write),
      .waddr_i(wr_ptr_q),
      .wdata_i(wr_q),
      .raddr_i(rd_ptr_q),
      .rdata_o(rd_q)
  );

  always_comb begin
    dump_o = '0;
    dump_o.chan = rd_head.chan;
    dump_o.gen = rd_head.gen;
    dump_o.index = rd_head.index;
    dump_o.samples = rd_head.samples;
    dump_o.flags = rd_head.flags;
    dump_o.period_count = rd_head.period_count;
    dump_o.carr_freq = rd_head.carr_freq;
    dump_o.code_freq = rd_head.code_freq;
    for (int k = 0; k < TAPS; k++) begin
      dump_o.acc[k].i = rd_i[k];
      dump_o.acc[k].q = rd_q[k];
    end
  end

  `CSH_ASSERT_NEVER(DumpOverflow, overflow_o, clk_i, rst_ni)
  `CSH_ASSERT(CountInRange, 32'(count_q) <= Depth, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(ValidKnown, valid_o, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(DumpKnown, valid_o ? dump_o : '0, clk_i, rst_ni)
  `CSH_ASSERT(DumpStable, valid_o && !ready_i |=> valid_o && $stable(dump_o), clk_i, rst_ni)

endmodule
