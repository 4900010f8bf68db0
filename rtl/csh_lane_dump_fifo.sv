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

  // The take of the dump manager is registered before it moves the buffer, so its lane select
  // ends at one flop and not at the enables of the head register and the array. The buffer then
  // pops one cycle late, and until it has, the entry behind the head is offered instead. Two
  // registers, head and next, sit in front of the array, and the array keeps one more entry than
  // the 14 the buffer offers, for the dump that is taken but not yet popped.
  localparam int unsigned Depth = SLOTS;
  localparam int unsigned StoreDepth = Depth - 1;
  localparam int unsigned PtrW = $clog2(StoreDepth);
  localparam int unsigned CountW = $clog2(StoreDepth + 1);
  localparam int unsigned LevelW = $clog2(Depth + 2);

  logic              take_q;
  logic              head_valid_q;
  logic              next_valid_q;
  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic              store_empty;
  logic              pop;
  logic              head_from_next;
  logic              head_from_push;
  logic              next_from_store;
  logic              next_from_push;
  logic              store_read;
  logic              store_write;
  logic              store_advance;
  logic [LevelW-1:0] stored_level;
  logic              full;

  // physical pop of the dump taken in the last cycle
  assign pop = take_q;
  assign store_empty = count_q == '0;

  // refill of head and next after the pop, from the next stage back or from the push
  assign head_from_next = pop && next_valid_q;
  assign head_from_push = push_i && (pop ? !next_valid_q : !head_valid_q);
  assign next_from_store = pop && next_valid_q && !store_empty;
  assign next_from_push = push_i && (pop ? next_valid_q && store_empty :
                                           head_valid_q && !next_valid_q);
  assign store_read = next_from_store;
  assign store_write = push_i && !head_from_push && !next_from_push;

  // fill as offered, without the dump taken but not yet popped
  assign stored_level = LevelW'(head_valid_q) + LevelW'(next_valid_q) + LevelW'(count_q);
  assign full = stored_level == LevelW'(Depth) + LevelW'(take_q);

  // A dump that finds the buffer full without a take in the same cycle is dropped. Its row is
  // still written, beyond the tail, so that only the pointer and count follow the take.
  assign overflow_o = push_i && full && !ready_i;
  assign store_advance = store_write && !overflow_o;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return ptr == PtrW'(StoreDepth - 1) ? '0 : ptr + PtrW'(1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= 1'b0;
      head_valid_q <= 1'b0;
      next_valid_q <= 1'b0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
    end else begin
      take_q <= valid_o && ready_i;
      head_valid_q <= (pop ? next_valid_q : head_valid_q) || push_i;
      next_valid_q <= next_from_store || next_from_push || (!pop && next_valid_q);
      if (store_advance) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (store_read) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (store_advance && !store_read) begin
        count_q <= count_q + CountW'(1);
      end else if (store_read && !store_advance) begin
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

  // head and next registers
  dump_t pushed;
  dump_t stored;
  dump_t head_q;
  dump_t next_q;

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
    if (head_from_next || head_from_push) begin
      head_q <= head_from_next ? next_q : pushed;
    end
    if (next_from_store || next_from_push) begin
      next_q <= next_from_store ? stored : pushed;
    end
  end

  // offered entry
  assign valid_o = take_q ? next_valid_q : head_valid_q;
  assign dump_o  = take_q ? next_q : head_q;

  `CSH_ASSERT_NEVER(DumpOverflow, overflow_o, clk_i, rst_ni)
  `CSH_ASSERT(CountInRange, 32'(count_q) <= StoreDepth, clk_i, rst_ni)
  `CSH_ASSERT(OfferedInRange, 32'(stored_level) - 32'(take_q) <= Depth, clk_i, rst_ni)
  `CSH_ASSERT(HeadFilledFirst, next_valid_q |-> head_valid_q, clk_i, rst_ni)
  `CSH_ASSERT(NextFilledFirst, !store_empty |-> next_valid_q, clk_i, rst_ni)
  `CSH_ASSERT(TakenIsHead, take_q |-> head_valid_q, clk_i, rst_ni)
  `CSH_ASSERT(FullArrayRead, count_q == CountW'(StoreDepth) && store_write |-> store_read, clk_i,
              rst_ni)
  `CSH_ASSERT_KNOWN(ValidKnown, valid_o, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(DumpKnown, valid_o ? dump_o : '0, clk_i, rst_ni)
  `CSH_ASSERT(DumpStable, valid_o && !ready_i |=> valid_o && $stable(dump_o), clk_i, rst_ni)

endmodule
