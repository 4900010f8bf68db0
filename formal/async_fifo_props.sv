`include "csh_assert.svh"

module csh_async_fifo_fv #(
    parameter  int unsigned Width = 16,
    parameter  int unsigned Depth = 16,
    parameter  int unsigned DropW = 4,
    localparam int unsigned AddrW = $clog2(Depth),
    localparam int unsigned PtrW  = AddrW + 1
) (
    input logic             wr_clk_i,
    input logic             wr_rst_ni,
    input logic             wr_valid_i,
    input logic [Width-1:0] wr_data_i,
    input logic             wr_full_o,
    input logic             wr_drop_o,
    input logic             wr_in_reset_o,
    input logic             rd_clk_i,
    input logic             rd_rst_ni,
    input logic             rd_pop_i,
    input logic [Width-1:0] rd_data_o,
    input logic             rd_gap_o,
    input logic [DropW-1:0] rd_drop_count_o,
    input logic             rd_empty_o,
    input logic             rd_in_reset_o
);

  // transfer counts are two bits wider than the pointers, so the difference never aliases
  localparam int unsigned CountW = PtrW + 2;
  localparam logic [DropW-1:0] DropMax = '1;
  localparam int unsigned VisibleMax = 3;

  typedef logic [CountW-1:0] count_t;

  function automatic logic [PtrW-1:0] to_bin(logic [PtrW-1:0] gray);
    logic [PtrW-1:0] bin;
    bin[PtrW-1] = gray[PtrW-1];
    for (int i = PtrW - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  function automatic logic one_bit_step(logic [PtrW-1:0] current, logic [PtrW-1:0] previous);
    logic [PtrW-1:0] diff;
    diff = current ^ previous;
    return (diff & (diff - 1'b1)) == '0;
  endfunction

  logic   accepted;
  logic   dropped;
  logic   popped;
  count_t occupancy;

  assign accepted = wr_valid_i && !wr_full_o;
  assign dropped  = wr_valid_i && wr_full_o && !wr_in_reset_o;
  assign popped   = rd_pop_i && !rd_empty_o;

  // transfers are counted from the end of the last reset
  logic wr_rst_n;
  logic rd_rst_n;

  assign wr_rst_n = wr_rst_ni;
  assign rd_rst_n = rd_rst_ni;

  // Gray pointers inside the FIFO
  logic [PtrW-1:0] wr_gray_q;
  logic [PtrW-1:0] rd_gray_q;

  assign wr_gray_q = csh_async_fifo.wr_gray_q;
  assign rd_gray_q = csh_async_fifo.rd_gray_q;

  // write side: pushes, drops since the last push, the tracked entry
  count_t             push_count_q;
  count_t             pop_count_q;
  logic   [  DropW:0] drops_q;
  logic   [ PtrW-1:0] wr_gray_last_q;

  // A proof tracks the entry whose push number equals a free constant, and a
  // simulation keeps every entry of the last 2^CountW pushes.
  count_t             pick_q;
  logic   [Width-1:0] pick_data_q;
  logic               pick_gap_q;
  logic   [DropW-1:0] pick_count_q;
  logic               pick_at_head;
  logic   [Width-1:0] expected_data;
  logic               expected_gap;
  logic   [DropW-1:0] expected_count;

  always_ff @(posedge wr_clk_i or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      push_count_q <= '0;
      drops_q <= '0;
      wr_gray_last_q <= '0;
    end else begin
      wr_gray_last_q <= wr_gray_q;
      if (accepted) begin
        push_count_q <= push_count_q + 1'b1;
        drops_q <= '0;
      end else if (dropped && drops_q < (DropW + 1)'(DropMax)) begin
        drops_q <= drops_q + 1'b1;
      end
    end
  end

`ifdef FORMAL
  always_ff @(posedge wr_clk_i) begin
    pick_q <= pick_q;
  end

  always_ff @(posedge wr_clk_i) begin
    if (accepted && push_count_q == pick_q) begin
      pick_data_q  <= wr_data_i;
      pick_gap_q   <= drops_q != '0;
      pick_count_q <= DropW'(drops_q);
    end
  end

  assign pick_at_head   = popped && pop_count_q == pick_q;
  assign expected_data  = pick_data_q;
  assign expected_gap   = pick_gap_q;
  assign expected_count = pick_count_q;
`else
  logic [DropW+Width:0] pushed_q[2**CountW];

  always_ff @(posedge wr_clk_i) begin
    if (accepted) begin
      pushed_q[push_count_q] <= {drops_q != '0, DropW'(drops_q), wr_data_i};
    end
  end

  assign pick_q = pop_count_q;
  assign pick_at_head = popped;
  assign {expected_gap, expected_count, expected_data} = pushed_q[pop_count_q];
  assign pick_data_q = expected_data;
  assign pick_gap_q = expected_gap;
  assign pick_count_q = expected_count;
`endif

  // read side: pops and how long a written entry stays unseen
  logic [PtrW-1:0] rd_gray_last_q;
  logic [     2:0] unseen_q;

  always_ff @(posedge rd_clk_i or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      pop_count_q <= '0;
      rd_gray_last_q <= '0;
      unseen_q <= '0;
    end else begin
      rd_gray_last_q <= rd_gray_q;
      if (popped) begin
        pop_count_q <= pop_count_q + 1'b1;
      end
      if (occupancy != '0 && rd_empty_o && !rd_in_reset_o) begin
        unseen_q <= unseen_q + 1'b1;
      end else begin
        unseen_q <= '0;
      end
    end
  end

  assign occupancy = push_count_q - pop_count_q;

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge wr_clk_i) begin
    init_q <= 1'b0;
  end

  // both resets at the start, pops only as the port allows
  always_comb begin
    // The proof starts from the open, empty FIFO that the reset handshake leaves, because the
    // handshake alone takes some 25 steps of a bounded run, and no reset follows.
    protocol_no_reset : assume (wr_rst_ni && rd_rst_ni);
    if (init_q) begin
      protocol_open_start :
      assume (csh_async_fifo.u_wr_rst_sync.meta_q
                                    && csh_async_fifo.u_wr_rst_sync.sync_q
                                    && csh_async_fifo.u_rd_rst_sync.meta_q
                                    && csh_async_fifo.u_rd_rst_sync.sync_q
                                    && !csh_async_fifo.wr_req_q && !csh_async_fifo.wr_busy_q
                                    && !csh_async_fifo.rd_req_q && !csh_async_fifo.rd_busy_q
                                    && csh_async_fifo.u_rd_flags_sync.meta_q == '0
                                    && csh_async_fifo.u_rd_flags_sync.sync_q == '0
                                    && csh_async_fifo.u_wr_flags_sync.meta_q == '0
                                    && csh_async_fifo.u_wr_flags_sync.sync_q == '0
                                    && csh_async_fifo.wr_bin_q == '0 && csh_async_fifo.wr_gray_q == '0
                                    && csh_async_fifo.rd_bin_q == '0 && csh_async_fifo.rd_gray_q == '0
                                    && csh_async_fifo.rd_bin_next_q == PtrW'(1)
                                    && csh_async_fifo.rd_gray_next_q == PtrW'(1)
                                    && csh_async_fifo.rd_slot_q == Depth'(1)
                                    && csh_async_fifo.level_q == '0
                                    && csh_async_fifo.u_wr_ptr_sync.meta_q == '0
                                    && csh_async_fifo.u_wr_ptr_sync.sync_q == '0
                                    && csh_async_fifo.wr_gray_sync_q == '0
                                    && csh_async_fifo.u_rd_ptr_sync.meta_q == '0
                                    && csh_async_fifo.u_rd_ptr_sync.sync_q == '0
                                    && csh_async_fifo.rd_gray_sync_q == '0
                                    && !csh_async_fifo.gap_q && csh_async_fifo.drop_count_q == '0
                                    && push_count_q == '0 && pop_count_q == '0 && drops_q == '0
                                    && wr_gray_last_q == '0 && rd_gray_last_q == '0
                                    && unseen_q == '0);
    end
    if (rd_pop_i) begin
      protocol_pop_not_empty : assume (!rd_empty_o);
    end
  end

  // invariants that make the order and gap proofs inductive, proved with them
  logic [PtrW-1:0] wr_bin;
  logic [PtrW-1:0] rd_bin;
  logic [PtrW-1:0] seen_wr_1;
  logic [PtrW-1:0] seen_wr_2;
  logic [PtrW-1:0] seen_wr_3;
  logic [PtrW-1:0] seen_rd_1;
  logic [PtrW-1:0] seen_rd_2;
  logic [PtrW-1:0] seen_rd_3;

  assign wr_bin = csh_async_fifo.wr_bin_q;
  assign rd_bin = csh_async_fifo.rd_bin_q;
  assign seen_wr_1 = to_bin(csh_async_fifo.u_wr_ptr_sync.meta_q);
  assign seen_wr_2 = to_bin(csh_async_fifo.u_wr_ptr_sync.sync_q);
  assign seen_wr_3 = to_bin(csh_async_fifo.wr_gray_sync_q);
  assign seen_rd_1 = to_bin(csh_async_fifo.u_rd_ptr_sync.meta_q);
  assign seen_rd_2 = to_bin(csh_async_fifo.u_rd_ptr_sync.sync_q);
  assign seen_rd_3 = to_bin(csh_async_fifo.rd_gray_sync_q);

  always_comb begin
    inv_open :
    assert (csh_async_fifo.u_wr_rst_sync.sync_q && csh_async_fifo.u_rd_rst_sync.sync_q
                       && csh_async_fifo.u_wr_rst_sync.meta_q
                       && csh_async_fifo.u_rd_rst_sync.meta_q
                       && !csh_async_fifo.wr_req_q && !csh_async_fifo.wr_busy_q
                       && !csh_async_fifo.rd_req_q && !csh_async_fifo.rd_busy_q
                       && csh_async_fifo.u_rd_flags_sync.meta_q == '0
                       && csh_async_fifo.u_rd_flags_sync.sync_q == '0
                       && csh_async_fifo.u_wr_flags_sync.meta_q == '0
                       && csh_async_fifo.u_wr_flags_sync.sync_q == '0);
    inv_gray :
    assert (wr_gray_q == (wr_bin ^ (wr_bin >> 1)) && rd_gray_q == (rd_bin ^ (rd_bin >> 1)));
    inv_read_ahead :
    assert (csh_async_fifo.rd_bin_next_q == rd_bin + 1'b1
            && csh_async_fifo.rd_gray_next_q
               == ((rd_bin + 1'b1) ^ ((rd_bin + 1'b1) >> 1))
            && csh_async_fifo.rd_slot_q == Depth'(1) << rd_bin[AddrW-1:0]
            && csh_async_fifo.level_q == PtrW'(seen_wr_3 - rd_bin));
    inv_counts : assert (PtrW'(push_count_q) == wr_bin && PtrW'(pop_count_q) == rd_bin);
    inv_read_view :
    assert (PtrW'(seen_wr_3 - rd_bin) <= PtrW'(seen_wr_2 - rd_bin)
                            && PtrW'(seen_wr_2 - rd_bin) <= PtrW'(seen_wr_1 - rd_bin)
                            && PtrW'(seen_wr_1 - rd_bin) <= PtrW'(wr_bin - rd_bin));
    inv_write_view :
    assert (PtrW'(rd_bin - seen_rd_1) <= PtrW'(rd_bin - seen_rd_2)
                             && PtrW'(rd_bin - seen_rd_2) <= PtrW'(rd_bin - seen_rd_3)
                             && PtrW'(rd_bin - seen_rd_3) <= PtrW'(wr_bin - seen_rd_3)
                             && PtrW'(wr_bin - seen_rd_3) <= PtrW'(Depth));
    inv_gap_state :
    assert (drops_q <= (DropW + 1)'(DropMax)
                            && csh_async_fifo.gap_q == (drops_q != '0)
                            && csh_async_fifo.drop_count_q == DropW'(drops_q));
    inv_gray_last : assert ((wr_gray_last_q == wr_gray_q
                             || wr_gray_last_q == ((wr_bin - 1'b1) ^ ((wr_bin - 1'b1) >> 1)))
                            && (rd_gray_last_q == rd_gray_q
                                || rd_gray_last_q == ((rd_bin - 1'b1) ^ ((rd_bin - 1'b1) >> 1))));
    inv_unseen : assert ((unseen_q < 3'd1 || seen_wr_1 != rd_bin)
                         && (unseen_q < 3'd2 || seen_wr_2 != rd_bin)
                         && (unseen_q < 3'd3 || seen_wr_3 != rd_bin));
    if (count_t'(pick_q - pop_count_q) < occupancy) begin
      inv_pick_stored :
      assert (csh_async_fifo.mem_q[pick_q[AddrW-1:0]] == {pick_gap_q, pick_count_q, pick_data_q});
    end
  end

  always_comb begin
    order_no_overflow : assert (occupancy <= count_t'(Depth));
    if (pick_at_head) begin
      order_data : assert (rd_data_o == expected_data);
    end
    gray_write_step : assert (!wr_rst_n || one_bit_step(wr_gray_q, wr_gray_last_q));
    gray_read_step : assert (!rd_rst_n || one_bit_step(rd_gray_q, rd_gray_last_q));
    if (pick_at_head) begin
      gap_flag : assert (rd_gap_o == expected_gap);
      gap_count : assert (rd_drop_count_o == expected_count);
    end
    gap_drop_port : assert (wr_drop_o == dropped);
    progress_visible : assert (32'(unseen_q) <= VisibleMax);
  end

  // the bounded runs reach a full FIFO, a dropped write and its gap entry read back
  always_comb begin
    reach_full : cover (occupancy == count_t'(Depth));
    reach_gap_read : cover (pick_at_head && expected_gap && expected_count == DropW'(2));
    reach_after_wrap : cover (popped && pop_count_q == count_t'(Depth + 1));
  end
`endif

  // simulation forms, each clocked in the domain of its registers
  `CSH_ASSERT(FifoNoOverflow, occupancy <= count_t'(Depth), wr_clk_i, wr_rst_n)
  `CSH_ASSERT(FifoNoUnderflow, occupancy <= count_t'(Depth), rd_clk_i, rd_rst_n)
  `CSH_ASSERT(FifoOrderData, pick_at_head |-> rd_data_o == expected_data, rd_clk_i, rd_rst_n)
  `CSH_ASSERT(FifoGrayWriteStep, one_bit_step(wr_gray_q, $past(wr_gray_q)), wr_clk_i, wr_rst_n)
  `CSH_ASSERT(FifoGrayReadStep, one_bit_step(rd_gray_q, $past(rd_gray_q)), rd_clk_i, rd_rst_n)
  `CSH_ASSERT(FifoGapFlag,
              pick_at_head |-> rd_gap_o == expected_gap && rd_drop_count_o == expected_count,
              rd_clk_i, rd_rst_n)
  `CSH_ASSERT(FifoDropPort, wr_drop_o == dropped, wr_clk_i, wr_rst_n)
  `CSH_ASSERT(
      FifoVisible,
      occupancy != '0 && rd_empty_o && !rd_in_reset_o |-> ##[1:VisibleMax+1] !rd_empty_o || occupancy == '0,
      rd_clk_i, rd_rst_n)

endmodule

bind csh_async_fifo csh_async_fifo_fv #(
    .Width(Width),
    .Depth(Depth),
    .DropW(DropW)
) u_fv (.*);
