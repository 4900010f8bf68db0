`include "csh_assert.svh"

module csh_lock_queue
  import csh_pkg::*;
  import csh_lock_pkg::*;
#(
    parameter  int unsigned NumChannels = 84,
    localparam int unsigned ChanAddrW   = $clog2(NumChannels)
) (
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    record_valid_i,
    input  record_t record_i,
    input  logic    act_i,
    input  chan_t   act_chan_i,
    output logic    upd_valid_o,
    output update_t upd_o,
    input  logic    upd_ready_i,
    output logic    replace_o
);

  localparam int unsigned OrderDepth = 2 ** $clog2(NumChannels);
  localparam int unsigned RecordW = $bits(record_t);

  // The channel of the write-back loads the write decodes of two files of 84 words, so the queue
  // compares read their own copies, which keep stops synthesis from joining.
  (* keep *) chan_t s20_chan_order_q;
  (* keep *) chan_t s20_chan_waiting_q;
  record_t s20_record_q;
  logic s20_waiting_q;
  logic [NumChannels-1:0] waiting_q;
  logic issue;
  logic [ChanAddrW-1:0] order_head;
  logic [2**ChanAddrW-1:0] waiting_padded;

  // padded to the address range, so that a read of any channel number is defined
  assign waiting_padded = (2 ** ChanAddrW)'(waiting_q);

  // The waiting bit is read a stage early, with the issue of this cycle applied. A record of the
  // same channel cannot be written meanwhile, because dumps of one channel are three cycles apart.
  always_ff @(posedge clk_i) begin
    if (record_valid_i) begin
      s20_chan_order_q <= record_i.chan;
      s20_chan_waiting_q <= record_i.chan;
      s20_record_q <= record_i;
      s20_waiting_q <= waiting_padded[ChanAddrW'(record_i.chan)] &&
          !(issue && order_head == ChanAddrW'(record_i.chan));
    end
  end

  // update queue, at most one waiting record per channel
  logic enqueue;
  logic replace;
  logic order_ready;
  logic order_valid;
  logic [$clog2(OrderDepth+3):0] order_level;
  logic upd_valid_q;
  record_t head_record;

  assign enqueue = act_i && !s20_waiting_q;
  assign replace = act_i && s20_waiting_q;

  // A record is read out only when no new record of its channel is written in the same cycle,
  // because the RAM gives the old word on such a read and the newer record would be lost.
  assign issue = order_valid && (!upd_valid_q || upd_ready_i) &&
      !(act_i && ChanAddrW'(s20_chan_order_q) == order_head);

  csh_rec_fifo #(
      .Depth(OrderDepth),
      .Width(ChanAddrW)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (enqueue),
      .in_ready_o (order_ready),
      .in_data_i  (ChanAddrW'(s20_chan_order_q)),
      .out_valid_o(order_valid),
      .out_ready_i(issue),
      .out_data_o (order_head),
      .level_o    (order_level)
  );

  csh_ram_1r1w #(
      .Depth(NumChannels),
      .Width(RecordW)
  ) u_record_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (act_i),
      .waddr_i(ChanAddrW'(act_chan_i)),
      .wdata_i(s20_record_q),
      .re_i   (issue),
      .raddr_i(order_head),
      .rdata_o(head_record)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q   <= '0;
      upd_valid_q <= 1'b0;
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (act_i && ChanAddrW'(s20_chan_waiting_q) == ChanAddrW'(c)) begin
          waiting_q[c] <= 1'b1;
        end else if (issue && order_head == ChanAddrW'(c)) begin
          waiting_q[c] <= 1'b0;
        end
      end
      if (issue) begin
        upd_valid_q <= 1'b1;
      end else if (upd_ready_i) begin
        upd_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    upd_o = '0;
    upd_o.chan = head_record.chan;
    upd_o.gen = head_record.gen;
    upd_o.apply_index = head_record.apply_index;
    upd_o.host = 1'b0;
    upd_o.cn0_vld = 1'b1;
    upd_o.cn0 = head_record.cn0;
    upd_o.lock_vld = 1'b1;
    upd_o.lock = head_record.lock;
  end

  assign upd_valid_o = upd_valid_q;
  assign replace_o   = replace;

  logic unused;
  assign unused = ^{order_level};

  `CSH_ASSERT_NEVER(OrderQueueOverflow, enqueue && !order_ready, clk_i, rst_ni)
  `CSH_ASSERT(ChannelCopiesEqual,
              act_i |-> s20_chan_order_q == act_chan_i && s20_chan_waiting_q == act_chan_i, clk_i,
              rst_ni)
  `CSH_ASSERT(WaitingReadEarly, act_i |-> s20_waiting_q == waiting_q[ChanAddrW'(act_chan_i)],
              clk_i, rst_ni)
  `CSH_ASSERT(IssueWaiting, issue |-> waiting_q[order_head], clk_i, rst_ni)
  `CSH_ASSERT(IssuedChannelMatches, issue |=> upd_o.chan == chan_t'($past(order_head)), clk_i,
              rst_ni)
  `CSH_ASSERT(OrderHoldsWaiting, 32'(order_level) == 32'($countones(waiting_q)), clk_i, rst_ni)
  `CSH_ASSERT(UpdateHeld, upd_valid_o && !upd_ready_i |=> upd_valid_o && $stable(upd_o), clk_i,
              rst_ni)
  `CSH_ASSERT_KNOWN(UpdateValidKnown, upd_valid_o, clk_i, rst_ni)

endmodule
