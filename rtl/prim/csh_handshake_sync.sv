`include "csh_assert.svh"

module csh_handshake_sync #(
    parameter int unsigned      Width      = 1,
    parameter logic [Width-1:0] ResetValue = '0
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

  // either reset holds both sides of the protocol, so request and acknowledge restart
  // equal, while the output word follows only its own reset
  logic both_rst_n;
  logic src_rst_n;
  logic dst_rst_n;
  logic dst_data_rst_n;

  assign both_rst_n = src_rst_ni & dst_rst_ni;

  csh_rst_sync u_src_rst_sync (
      .clk_i (src_clk_i),
      .rst_ni(both_rst_n),
      .rst_no(src_rst_n)
  );

  csh_rst_sync u_dst_rst_sync (
      .clk_i (dst_clk_i),
      .rst_ni(both_rst_n),
      .rst_no(dst_rst_n)
  );

  csh_rst_sync u_dst_data_rst_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .rst_no(dst_data_rst_n)
  );

  logic             src_live_q;
  logic             req_q;
  logic             ack_sync;
  logic [Width-1:0] src_data_q;
  logic             src_accept;
  logic             req_sync;
  logic             ack_q;
  logic             dst_valid_q;
  logic [Width-1:0] dst_data_q;
  logic             dst_take;

  // source side

  assign src_ready_o = src_live_q & (req_q == ack_sync);
  assign src_accept  = src_valid_i & src_ready_o;

  always_ff @(posedge src_clk_i or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_live_q <= 1'b0;
      req_q      <= 1'b0;
      src_data_q <= '0;
    end else begin
      src_live_q <= 1'b1;
      if (src_accept) begin
        req_q      <= ~req_q;
        src_data_q <= src_data_i;
      end
    end
  end

  csh_sync2 #(
      .Width(1)
  ) u_ack_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_n),
      .d_i   (ack_q),
      .q_o   (ack_sync)
  );

  // destination side
  assign dst_take = req_sync != ack_q;

  csh_sync2 #(
      .Width(1)
  ) u_req_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_n),
      .d_i   (req_q),
      .q_o   (req_sync)
  );

  always_ff @(posedge dst_clk_i or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      ack_q       <= 1'b0;
      dst_valid_q <= 1'b0;
    end else begin
      ack_q       <= req_sync;
      dst_valid_q <= dst_take;
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_data_rst_n) begin
    if (!dst_data_rst_n) begin
      dst_data_q <= ResetValue;
    end else if (dst_take) begin
      dst_data_q <= src_data_q;
    end
  end

  assign dst_valid_o = dst_valid_q;
  assign dst_data_o  = dst_data_q;

  `CSH_ASSERT(DataHeldInFlight, req_q != ack_sync |=> $stable(src_data_q), src_clk_i, src_rst_n)
  `CSH_ASSERT(NoReadyInReset, !src_live_q |-> !src_ready_o, src_clk_i, 1'b1)
  `CSH_ASSERT(DstPulse, dst_valid_o |=> !dst_valid_o, dst_clk_i, dst_rst_n)
  `CSH_ASSERT_KNOWN(ReadyKnown, src_ready_o, src_clk_i, src_rst_ni)
  `CSH_ASSERT_KNOWN(DstValidKnown, dst_valid_o, dst_clk_i, dst_rst_ni)

endmodule
