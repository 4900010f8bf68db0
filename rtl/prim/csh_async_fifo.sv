`include "csh_assert.svh"

module csh_async_fifo #(
    parameter  int unsigned Width = 16,
    parameter  int unsigned Depth = 16,
    parameter  int unsigned DropW = 4,
    localparam int unsigned AddrW = $clog2(Depth),
    localparam int unsigned PtrW  = AddrW + 1
) (
    input  logic             wr_clk_i,
    input  logic             wr_rst_ni,
    input  logic             wr_valid_i,
    input  logic [Width-1:0] wr_data_i,
    output logic             wr_full_o,
    output logic             wr_drop_o,
    output logic             wr_in_reset_o,

    input  logic             rd_clk_i,
    input  logic             rd_rst_ni,
    input  logic             rd_pop_i,
    output logic [Width-1:0] rd_data_o,
    output logic             rd_gap_o,
    output logic [DropW-1:0] rd_drop_count_o,
    output logic             rd_empty_o,
    output logic [ PtrW-1:0] rd_level_o,
    output logic             rd_in_reset_o
);

  typedef struct packed {
    logic             gap;
    logic [DropW-1:0] drop_count;
    logic [Width-1:0] data;
  } entry_t;

  localparam logic [DropW-1:0] DropMax = '1;

  function automatic logic [PtrW-1:0] bin2gray(logic [PtrW-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [PtrW-1:0] gray2bin(logic [PtrW-1:0] gray);
    logic [PtrW-1:0] bin;
    bin[PtrW-1] = gray[PtrW-1];
    for (int i = PtrW - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // own reset of each side, asserted asynchronously in that side only
  logic wr_rst_n;
  logic rd_rst_n;

  csh_rst_sync u_wr_rst_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .rst_no(wr_rst_n)
  );

  csh_rst_sync u_rd_rst_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .rst_no(rd_rst_n)
  );

  // Reset handshake. A side in reset raises its request until the other side answers busy.
  // The other side sees the request through a synchronizer and flushes itself on its own
  // clock, and a side is live only while neither side requests nor is busy. The pointers
  // cross through one flop more than the flags, so a pointer that a reset clears is never
  // seen before the flag that closes the side looking at it.
  logic wr_req_q;
  logic wr_busy_q;
  logic wr_req_d;
  logic rd_req_q;
  logic rd_busy_q;
  logic rd_req_d;
  logic rd_req_sync;
  logic rd_busy_sync;
  logic wr_req_sync;
  logic wr_busy_sync;
  logic wr_flush;
  logic rd_flush;
  logic wr_live;
  logic rd_live;

  assign wr_req_d = wr_req_q & ~rd_busy_sync;
  assign rd_req_d = rd_req_q & ~wr_busy_sync;
  assign wr_flush = wr_req_q | rd_req_sync;
  assign rd_flush = rd_req_q | wr_req_sync;
  assign wr_live  = ~wr_busy_q & ~rd_req_sync & ~rd_busy_sync;
  assign rd_live  = ~rd_busy_q & ~wr_req_sync & ~wr_busy_sync;

  always_ff @(posedge wr_clk_i or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_req_q  <= 1'b1;
      wr_busy_q <= 1'b1;
    end else begin
      wr_req_q  <= wr_req_d;
      wr_busy_q <= wr_req_d | rd_req_sync;
    end
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_req_q  <= 1'b1;
      rd_busy_q <= 1'b1;
    end else begin
      rd_req_q  <= rd_req_d;
      rd_busy_q <= rd_req_d | wr_req_sync;
    end
  end

  csh_sync2 #(
      .Width(2)
  ) u_rd_flags_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_n),
      .d_i   ({rd_req_q, rd_busy_q}),
      .q_o   ({rd_req_sync, rd_busy_sync})
  );

  csh_sync2 #(
      .Width(2)
  ) u_wr_flags_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_n),
      .d_i   ({wr_req_q, wr_busy_q}),
      .q_o   ({wr_req_sync, wr_busy_sync})
  );

  entry_t             mem_q          [Depth];
  logic   [ PtrW-1:0] wr_bin_q;
  logic   [ PtrW-1:0] wr_gray_q;
  logic   [ PtrW-1:0] wr_gray_meta;
  logic   [ PtrW-1:0] wr_gray_sync_q;
  logic   [ PtrW-1:0] rd_bin_q;
  logic   [ PtrW-1:0] rd_gray_q;
  logic   [ PtrW-1:0] rd_bin_next_q;
  logic   [ PtrW-1:0] rd_gray_next_q;
  logic   [Depth-1:0] rd_slot_q;
  logic   [ PtrW-1:0] wr_bin_seen;
  logic   [ PtrW-1:0] level_q;
  logic   [ PtrW-1:0] rd_gray_meta;
  logic   [ PtrW-1:0] rd_gray_sync_q;
  logic               full;
  logic               push;
  logic               drop;
  logic               gap_q;
  logic   [DropW-1:0] drop_count_q;
  logic   [ PtrW-1:0] wr_bin_next;
  logic               empty;
  logic               pop;
  entry_t             rd_entry;

  // write side
  assign full = wr_gray_q == {~rd_gray_sync_q[PtrW-1-:2], rd_gray_sync_q[PtrW-3:0]};
  assign push = wr_valid_i & ~full & wr_live;
  assign drop = wr_valid_i & full & wr_live;
  assign wr_bin_next = wr_bin_q + PtrW'(1);

  always_ff @(posedge wr_clk_i or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_bin_q     <= '0;
      wr_gray_q    <= '0;
      gap_q        <= 1'b0;
      drop_count_q <= '0;
    end else if (wr_flush) begin
      wr_bin_q     <= '0;
      wr_gray_q    <= '0;
      gap_q        <= 1'b0;
      drop_count_q <= '0;
    end else if (push) begin
      wr_bin_q     <= wr_bin_next;
      wr_gray_q    <= bin2gray(wr_bin_next);
      gap_q        <= 1'b0;
      drop_count_q <= '0;
    end else if (drop) begin
      gap_q <= 1'b1;
      if (drop_count_q != DropMax) begin
        drop_count_q <= drop_count_q + DropW'(1);
      end
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (push) begin
      mem_q[wr_bin_q[AddrW-1:0]] <= '{gap: gap_q, drop_count: drop_count_q, data: wr_data_i};
    end
  end

  csh_sync2 #(
      .Width(PtrW)
  ) u_rd_ptr_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_n),
      .d_i   (rd_gray_q),
      .q_o   (rd_gray_meta)
  );

  always_ff @(posedge wr_clk_i or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      rd_gray_sync_q <= '0;
    end else begin
      rd_gray_sync_q <= rd_gray_meta;
    end
  end

  assign wr_full_o     = full | ~wr_live;
  assign wr_drop_o     = drop;
  assign wr_in_reset_o = ~wr_live;

  // read side
  assign empty         = rd_gray_q == wr_gray_sync_q;
  assign pop           = rd_pop_i & ~empty & rd_live;

  // The incremented pointer and a one-hot select of the head entry are held ready, so a pop
  // only selects them and the entry read needs no decode of the pointer. This keeps the read
  // mux and the increment out of the loop through the consumer's pop decision.
  always_ff @(posedge rd_clk_i or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_bin_q       <= '0;
      rd_gray_q      <= '0;
      rd_bin_next_q  <= PtrW'(1);
      rd_gray_next_q <= bin2gray(PtrW'(1));
      rd_slot_q      <= Depth'(1);
    end else if (rd_flush) begin
      rd_bin_q       <= '0;
      rd_gray_q      <= '0;
      rd_bin_next_q  <= PtrW'(1);
      rd_gray_next_q <= bin2gray(PtrW'(1));
      rd_slot_q      <= Depth'(1);
    end else if (pop) begin
      rd_bin_q       <= rd_bin_next_q;
      rd_gray_q      <= rd_gray_next_q;
      rd_bin_next_q  <= rd_bin_next_q + PtrW'(1);
      rd_gray_next_q <= bin2gray(rd_bin_next_q + PtrW'(1));
      rd_slot_q      <= {rd_slot_q[Depth-2:0], rd_slot_q[Depth-1]};
    end
  end

  csh_sync2 #(
      .Width(PtrW)
  ) u_wr_ptr_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_n),
      .d_i   (wr_gray_q),
      .q_o   (wr_gray_meta)
  );

  always_ff @(posedge rd_clk_i or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      wr_gray_sync_q <= '0;
    end else begin
      wr_gray_sync_q <= wr_gray_meta;
    end
  end

  // The level is registered from the pointers of the next cycle, with the pop selecting
  // between the two differences, so a consumer that decides its pop from the level does not
  // loop through the subtraction.
  assign wr_bin_seen = gray2bin(wr_gray_meta);

  always_ff @(posedge rd_clk_i or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      level_q <= '0;
    end else if (rd_flush) begin
      level_q <= wr_bin_seen;
    end else if (pop) begin
      level_q <= wr_bin_seen - rd_bin_next_q;
    end else begin
      level_q <= wr_bin_seen - rd_bin_q;
    end
  end

  // and-or read mux on the one-hot select
  always_comb begin
    rd_entry = '0;
    for (int slot = 0; slot < Depth; slot++) begin
      rd_entry = rd_entry | (mem_q[slot] & {$bits(entry_t) {rd_slot_q[slot]}});
    end
  end

  assign rd_data_o       = rd_entry.data;
  assign rd_gap_o        = rd_entry.gap;
  assign rd_drop_count_o = rd_entry.drop_count;
  assign rd_empty_o      = empty | ~rd_live;
  assign rd_level_o      = rd_live ? level_q : '0;
  assign rd_in_reset_o   = ~rd_live;

  `CSH_ASSERT_STATIC(DepthPowerOfTwo, Depth >= 4 && (Depth & (Depth - 1)) == 0)
  `CSH_ASSERT_STATIC(DropWidth, DropW >= 1)
  `CSH_ASSERT_NEVER(PopWhenEmpty, rd_pop_i && rd_empty_o, rd_clk_i, rd_rst_n)
  `CSH_ASSERT(WrGrayStep, $past(wr_flush) || $countones(wr_gray_q ^ $past(wr_gray_q)) <= 1,
              wr_clk_i, wr_rst_n)
  `CSH_ASSERT(RdGrayStep, $past(rd_flush) || $countones(rd_gray_q ^ $past(rd_gray_q)) <= 1,
              rd_clk_i, rd_rst_n)
  `CSH_ASSERT(WrGrayMatchesBin, wr_gray_q == bin2gray(wr_bin_q), wr_clk_i, wr_rst_n)
  `CSH_ASSERT(RdGrayMatchesBin, rd_gray_q == bin2gray(rd_bin_q), rd_clk_i, rd_rst_n)
  `CSH_ASSERT(RdNextAhead, rd_bin_next_q == rd_bin_q + PtrW'(1), rd_clk_i, rd_rst_n)
  `CSH_ASSERT(RdNextGray, rd_gray_next_q == bin2gray(rd_bin_next_q), rd_clk_i, rd_rst_n)
  `CSH_ASSERT(RdSlotMatchesBin, rd_slot_q == Depth'(1) << rd_bin_q[AddrW-1:0], rd_clk_i, rd_rst_n)
  `CSH_ASSERT(LevelMatchesPointers, level_q == gray2bin(wr_gray_sync_q) - rd_bin_q, rd_clk_i,
              rd_rst_n)
  `CSH_ASSERT(WrEmptyWhileBusy, wr_busy_q |-> wr_bin_q == '0 && !gap_q, wr_clk_i, wr_rst_n)
  `CSH_ASSERT(RdEmptyWhileBusy, rd_busy_q |-> rd_bin_q == '0, rd_clk_i, rd_rst_n)
  `CSH_ASSERT(WrReqHeldForAnswer, wr_req_q && !rd_busy_sync |=> wr_req_q, wr_clk_i, wr_rst_n)
  `CSH_ASSERT(RdReqHeldForAnswer, rd_req_q && !wr_busy_sync |=> rd_req_q, rd_clk_i, rd_rst_n)
  `CSH_ASSERT(LevelBounded, rd_level_o <= PtrW'(Depth), rd_clk_i, rd_rst_n)
  `CSH_ASSERT(FullLevel, wr_live && full |-> wr_bin_q - gray2bin(rd_gray_sync_q) == PtrW'(Depth),
              wr_clk_i, wr_rst_n)
  `CSH_ASSERT_KNOWN(EmptyKnown, rd_empty_o, rd_clk_i, rd_rst_ni)
  `CSH_ASSERT_KNOWN(FullKnown, wr_full_o, wr_clk_i, wr_rst_ni)
  `CSH_COVER(Dropped, drop, wr_clk_i, wr_rst_n)
  `CSH_COVER(FlushedByRead, rd_req_sync && !wr_req_q, wr_clk_i, wr_rst_n)
  `CSH_COVER(FlushedByWrite, wr_req_sync && !rd_req_q, rd_clk_i, rd_rst_n)

endmodule
