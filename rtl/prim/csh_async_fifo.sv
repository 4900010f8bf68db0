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

  // either reset holds both sides, so the pointers always restart together
  logic both_rst_n;
  logic wr_rst_n;
  logic rd_rst_n;

  assign both_rst_n = wr_rst_ni & rd_rst_ni;

  csh_rst_sync u_wr_rst_sync (
      .clk_i (wr_clk_i),
      .rst_ni(both_rst_n),
      .rst_no(wr_rst_n)
  );

  csh_rst_sync u_rd_rst_sync (
      .clk_i (rd_clk_i),
      .rst_ni(both_rst_n),
      .rst_no(rd_rst_n)
  );

  entry_t             mem_q        [Depth];
  logic   [ PtrW-1:0] wr_bin_q;
  logic   [ PtrW-1:0] wr_gray_q;
  logic   [ PtrW-1:0] wr_gray_sync;
  logic   [ PtrW-1:0] rd_bin_q;
  logic   [ PtrW-1:0] rd_gray_q;
  logic   [ PtrW-1:0] rd_gray_sync;
  logic               full;
  logic               push;
  logic               drop;
  logic               gap_q;
  logic   [DropW-1:0] drop_count_q;
  logic   [ PtrW-1:0] wr_bin_next;
  logic   [ PtrW-1:0] rd_bin_next;
  logic               empty;
  logic               pop;
  logic               wr_live_q;
  logic               rd_live_q;

  // write side
  assign full = wr_gray_q == {~rd_gray_sync[PtrW-1-:2], rd_gray_sync[PtrW-3:0]};
  assign push = wr_valid_i & ~full & wr_live_q;
  assign drop = wr_valid_i & full & wr_live_q;
  assign wr_bin_next = wr_bin_q + PtrW'(1);

  always_ff @(posedge wr_clk_i or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_live_q <= 1'b0;
    end else begin
      wr_live_q <= 1'b1;
    end
  end

  always_ff @(posedge wr_clk_i or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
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
      .q_o   (rd_gray_sync)
  );

  assign wr_full_o     = full | ~wr_live_q;
  assign wr_drop_o     = drop;
  assign wr_in_reset_o = ~wr_live_q;

  // read side
  assign empty         = rd_gray_q == wr_gray_sync;
  assign pop           = rd_pop_i & ~empty & rd_live_q;
  assign rd_bin_next   = rd_bin_q + PtrW'(1);

  always_ff @(posedge rd_clk_i or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_live_q <= 1'b0;
    end else begin
      rd_live_q <= 1'b1;
    end
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else if (pop) begin
      rd_bin_q  <= rd_bin_next;
      rd_gray_q <= bin2gray(rd_bin_next);
    end
  end

  csh_sync2 #(
      .Width(PtrW)
  ) u_wr_ptr_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_n),
      .d_i   (wr_gray_q),
      .q_o   (wr_gray_sync)
  );

  assign rd_data_o       = mem_q[rd_bin_q[AddrW-1:0]].data;
  assign rd_gap_o        = mem_q[rd_bin_q[AddrW-1:0]].gap;
  assign rd_drop_count_o = mem_q[rd_bin_q[AddrW-1:0]].drop_count;
  assign rd_empty_o      = empty | ~rd_live_q;
  assign rd_level_o      = rd_live_q ? gray2bin(wr_gray_sync) - rd_bin_q : '0;
  assign rd_in_reset_o   = ~rd_live_q;

  `CSH_ASSERT_STATIC(DepthPowerOfTwo, Depth >= 4 && (Depth & (Depth - 1)) == 0)
  `CSH_ASSERT_STATIC(DropWidth, DropW >= 1)
  `CSH_ASSERT_NEVER(PopWhenEmpty, rd_pop_i && rd_empty_o, rd_clk_i, rd_rst_n)
  `CSH_ASSERT(WrGrayStep, $countones(wr_gray_q ^ $past(wr_gray_q)) <= 1, wr_clk_i, wr_rst_n)
  `CSH_ASSERT(RdGrayStep, $countones(rd_gray_q ^ $past(rd_gray_q)) <= 1, rd_clk_i, rd_rst_n)
  `CSH_ASSERT(WrGrayMatchesBin, wr_gray_q == bin2gray(wr_bin_q), wr_clk_i, wr_rst_n)
  `CSH_ASSERT(RdGrayMatchesBin, rd_gray_q == bin2gray(rd_bin_q), rd_clk_i, rd_rst_n)
  `CSH_ASSERT(LevelBounded, rd_level_o <= PtrW'(Depth), rd_clk_i, rd_rst_n)
  `CSH_ASSERT(FullLevel, full |-> wr_bin_q - gray2bin(rd_gray_sync) == PtrW'(Depth), wr_clk_i,
              wr_rst_n)
  `CSH_ASSERT_KNOWN(EmptyKnown, rd_empty_o, rd_clk_i, rd_rst_ni)
  `CSH_ASSERT_KNOWN(FullKnown, wr_full_o, wr_clk_i, wr_rst_ni)
  `CSH_COVER(Dropped, drop, wr_clk_i, wr_rst_n)

endmodule
