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

  // The head entry sits in its own register, so that the dump manager's lane select reads flops
  // and not the storage read mux. Head and storage together hold SLOTS dumps.
  localparam int unsigned Depth = SLOTS;
  localparam int unsigned StoreDepth = Depth - 1;
  localparam int unsigned PtrW = $clog2(StoreDepth);
  localparam int unsigned CountW = $clog2(StoreDepth + 1);

  logic              head_valid_q;
  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic              store_empty;
  logic              store_full;
  logic              pop;
  logic              head_load;
  logic              store_read;
  logic              bypass;
  logic              store_write;

  assign store_empty = count_q == '0;
  assign store_full = count_q == CountW'(StoreDepth);
  assign valid_o = head_valid_q;
  assign pop = head_valid_q && ready_i;
  assign head_load = !head_valid_q || pop;
  assign store_read = head_load && !store_empty;
  assign bypass = head_load && store_empty && push_i;
  assign store_write = push_i && !bypass && (!store_full || store_read);
  assign overflow_o = push_i && !bypass && !store_write;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return ptr == PtrW'(StoreDepth - 1) ? '0 : ptr + PtrW'(1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (head_load) begin
        head_valid_q <= store_read || bypass;
      end
      if (store_write) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (store_read) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (store_write && !store_read) begin
        count_q <= count_q + CountW'(1);
      end else if (store_read && !store_write) begin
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
      .Depth(StoreDepth),
      .Width($bits(dump_head_t))
  ) u_head (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (store_write),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_head_i),
      .raddr_i(rd_ptr_q),
      .rdata_o(rd_head)
  );

  csh_regfile #(
      .Depth(StoreDepth),
      .Width(TAPS * ACC_W)
  ) u_sum_i (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (store_write),
      .waddr_i(wr_ptr_q),
      .wdata_i(wr_i),
      .raddr_i(rd_ptr_q),
      .rdata_o(rd_i)
  );

  csh_regfile #(
      .Depth(StoreDepth),
      .Width(TAPS * ACC_W)
  ) u_sum_q (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (store_write),
      .waddr_i(wr_ptr_q),
      .wdata_i(wr_q),
      .raddr_i(rd_ptr_q),
      .rdata_o(rd_q)
  );

  // head register, loaded from storage or straight from the push when storage is empty
  dump_t pushed;
  dump_t stored;
  dump_t head_q;

  always_comb begin
    pushed = '{
        chan: push_head_i.chan,
        gen: push_head_i.gen,
        index: push_head_i.index,
        samples: push_head_i.samples,
        flags: push_head_i.flags,
        period_count: push_head_i.period_count,
        carr_freq: push_head_i.carr_freq,
        code_freq: push_head_i.code_freq,
        acc: push_sum_i
    };
    stored = '{
        chan: rd_head.chan,
        gen: rd_head.gen,
        index: rd_head.index,
        samples: rd_head.samples,
        flags: rd_head.flags,
        period_count: rd_head.period_count,
        carr_freq: rd_head.carr_freq,
        code_freq: rd_head.code_freq,
        acc: '0
    };
    for (int k = 0; k < TAPS; k++) begin
      stored.acc[k].i = rd_i[k];
      stored.acc[k].q = rd_q[k];
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_read || bypass) begin
      head_q <= bypass ? pushed : stored;
    end
  end

  assign dump_o = head_q;

  `CSH_ASSERT_NEVER(DumpOverflow, overflow_o, clk_i, rst_ni)
  `CSH_ASSERT(CountInRange, 32'(count_q) <= StoreDepth, clk_i, rst_ni)
  `CSH_ASSERT(HeadFilledFirst, !store_empty |-> head_valid_q, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(ValidKnown, valid_o, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(DumpKnown, valid_o ? dump_o : '0, clk_i, rst_ni)
  `CSH_ASSERT(DumpStable, valid_o && !ready_i |=> valid_o && $stable(dump_o), clk_i, rst_ni)

endmodule
