`include "csh_assert.svh"

module csh_handshake_sync #(
    parameter int unsigned             Width      = 1,
    parameter logic        [Width-1:0] ResetValue = '0
) (
    input  logic             src_clk_i,
    input  logic             src_rst_ni,
    input  logic             src_valid_i,
    input  logic [Width-1:0] src_data_i,
    output logic             src_ready_o,

    input  logic             dst_clk_i,
    input  logic             dst_rst_ni,
    output logic             dst_valid_o,
    output logic [Width-1:0] dst_data_o
);

  // own reset of each side, asserted asynchronously in that side only
  logic src_rst_n;
  logic dst_rst_n;

  csh_rst_sync u_src_rst_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .rst_no(src_rst_n)
  );

  csh_rst_sync u_dst_rst_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .rst_no(dst_rst_n)
  );

  // Reset handshake, as in the asynchronous FIFO. A side in reset requests until the other
  // side answers busy, the other side flushes its toggle on its own clock, and a side is live
  // only while neither side requests nor is busy. The toggles cross through one flop more
  // than the flags, so a toggle that a reset clears is never taken for a transfer.
  logic src_req_q;
  logic src_busy_q;
  logic src_req_d;
  logic dst_req_q;
  logic dst_busy_q;
  logic dst_req_d;
  logic dst_req_sync;
  logic dst_busy_sync;
  logic src_req_sync;
  logic src_busy_sync;
  logic src_flush;
  logic dst_flush;
  logic src_live;
  logic dst_live;

  assign src_req_d = src_req_q & ~dst_busy_sync;
  assign dst_req_d = dst_req_q & ~src_busy_sync;
  assign src_flush = src_req_q | dst_req_sync;
  assign dst_flush = dst_req_q | src_req_sync;
  assign src_live  = ~src_busy_q & ~dst_req_sync & ~dst_busy_sync;
  assign dst_live  = ~dst_busy_q & ~src_req_sync & ~src_busy_sync;

  always_ff @(posedge src_clk_i or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_req_q  <= 1'b1;
      src_busy_q <= 1'b1;
    end else begin
      src_req_q  <= src_req_d;
      src_busy_q <= src_req_d | dst_req_sync;
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_req_q  <= 1'b1;
      dst_busy_q <= 1'b1;
    end else begin
      dst_req_q  <= dst_req_d;
      dst_busy_q <= dst_req_d | src_req_sync;
    end
  end

  csh_sync2 #(
      .Width(2)
  ) u_dst_flags_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_n),
      .d_i   ({dst_req_q, dst_busy_q}),
      .q_o   ({dst_req_sync, dst_busy_sync})
  );

  csh_sync2 #(
      .Width(2)
  ) u_src_flags_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_n),
      .d_i   ({src_req_q, src_busy_q}),
      .q_o   ({src_req_sync, src_busy_sync})
  );

  logic             toggle_q;
  logic             ack_meta;
  logic             ack_sync_q;
  logic [Width-1:0] src_data_q;
  logic             src_accept;
  logic             toggle_meta;
  logic             toggle_sync_q;
  logic             ack_q;
  logic             dst_valid_q;
  logic [Width-1:0] dst_data_q;
  logic             dst_take;

  // source side
  assign src_ready_o = src_live & (toggle_q == ack_sync_q);
  assign src_accept  = src_valid_i & src_ready_o;

  always_ff @(posedge src_clk_i or negedge src_rst_n) begin
    if (!src_rst_n) begin
      toggle_q <= 1'b0;
    end else if (src_flush) begin
      toggle_q <= 1'b0;
    end else if (src_accept) begin
      toggle_q <= ~toggle_q;
    end
  end

  // The word is not reset: the destination may still be taking it when the source reset
  // hits, and a word is only ever taken after an accept has loaded it.
  always_ff @(posedge src_clk_i) begin
    if (src_accept) begin
      src_data_q <= src_data_i;
    end
  end

  csh_sync2 #(
      .Width(1)
  ) u_ack_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_n),
      .d_i   (ack_q),
      .q_o   (ack_meta)
  );

  always_ff @(posedge src_clk_i or negedge src_rst_n) begin
    if (!src_rst_n) begin
      ack_sync_q <= 1'b0;
    end else begin
      ack_sync_q <= ack_meta;
    end
  end

  // destination side
  assign dst_take = dst_live & (toggle_sync_q != ack_q);

  csh_sync2 #(
      .Width(1)
  ) u_toggle_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_n),
      .d_i   (toggle_q),
      .q_o   (toggle_meta)
  );

  always_ff @(posedge dst_clk_i or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      toggle_sync_q <= 1'b0;
      ack_q         <= 1'b0;
      dst_valid_q   <= 1'b0;
    end else begin
      toggle_sync_q <= toggle_meta;
      dst_valid_q   <= dst_take;
      if (dst_flush) begin
        ack_q <= 1'b0;
      end else if (dst_take) begin
        ack_q <= toggle_sync_q;
      end
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_data_q <= ResetValue;
    end else if (dst_take) begin
      dst_data_q <= src_data_q;
    end
  end

  assign dst_valid_o = dst_valid_q;
  assign dst_data_o  = dst_data_q;

  `CSH_ASSERT(DataHeldInFlight, toggle_q != ack_sync_q |=> $stable(src_data_q), src_clk_i,
              src_rst_n)
  `CSH_ASSERT(NoReadyInReset, !src_live |-> !src_ready_o, src_clk_i, 1'b1)
  `CSH_ASSERT(NoTakeInReset, !dst_live |-> !dst_take, dst_clk_i, 1'b1)
  `CSH_ASSERT(DstPulse, dst_valid_o |=> !dst_valid_o, dst_clk_i, dst_rst_n)
  `CSH_ASSERT(SrcFlushedWhileBusy, src_busy_q |-> !toggle_q, src_clk_i, src_rst_n)
  `CSH_ASSERT(DstFlushedWhileBusy, dst_busy_q |-> !ack_q, dst_clk_i, dst_rst_n)
  `CSH_ASSERT_KNOWN(ReadyKnown, src_ready_o, src_clk_i, src_rst_ni)
  `CSH_ASSERT_KNOWN(DstValidKnown, dst_valid_o, dst_clk_i, dst_rst_ni)
  `CSH_ASSERT_KNOWN(TakenWordKnown, dst_take ? src_data_q : '0, dst_clk_i, dst_rst_n)
  `CSH_COVER(FlushedBySource, src_req_sync && !dst_req_q, dst_clk_i, dst_rst_n)
  `CSH_COVER(FlushedByDestination, dst_req_sync && !src_req_q, src_clk_i, src_rst_n)

endmodule
