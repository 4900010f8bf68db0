`include "csh_assert.svh"

module csh_loop_out
  import csh_pkg::*;
  import csh_loop_pkg::*;
#(
    parameter  int unsigned Depth = 16,
    localparam int unsigned PtrW  = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  index_t               round_index_i,
    input  logic                 push_i,
    input  loop_upd_t            entry_i,
    output logic                 upd_valid_o,
    output update_t              upd_o,
    input  logic                 upd_ready_i,
    output logic        [PtrW:0] count_o,
    output logic                 ev_update_o,
    output logic                 ev_late_o,
    output logic                 ev_jump_o,
    output logic signed [  15:0] ev_slack_o
);

  // queue
  logic      [PtrW-1:0] wr_q;
  logic      [PtrW-1:0] rd_q;
  logic      [  PtrW:0] count_q;
  loop_upd_t            head;
  logic                 upd_fire;

  assign upd_valid_o = count_q != '0;
  assign upd_fire    = upd_valid_o && upd_ready_i;
  assign count_o     = count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q    <= '0;
      rd_q    <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        wr_q <= wr_q + 1'b1;
      end
      if (upd_fire) begin
        rd_q <= rd_q + 1'b1;
      end
      count_q <= count_q + (PtrW + 1)'(push_i) - (PtrW + 1)'(upd_fire);
    end
  end

  csh_regfile #(
      .Depth        (Depth),
      .Width        ($bits(loop_upd_t)),
      .ReadPorts    (1),
      .ResetContents(1'b0)
  ) u_entries (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (push_i),
      .waddr_i(wr_q),
      .wdata_i(entry_i),
      .raddr_i(rd_q),
      .rdata_o(head)
  );

  always_comb begin
    upd_o               = '0;
    upd_o.chan          = head.chan;
    upd_o.gen           = head.gen;
    upd_o.apply_index   = head.apply_index;
    upd_o.host          = 1'b0;
    upd_o.carr_freq_vld = head.carr_vld;
    upd_o.carr_freq     = head.carr_freq;
    upd_o.code_freq_vld = head.code_vld;
    upd_o.code_freq     = head.code_freq;
    upd_o.code_slew_vld = head.slew_vld;
    if (head.slew_vld) begin
      upd_o.code_slew = head.slew_neg ? -HALF_CHIP_SLEW : HALF_CHIP_SLEW;
    end
  end

  // late check, round index past apply_index - 16 when the update is taken
  localparam int unsigned HalfW = INDEX_W / 2;

  // The compare is modular, so that it holds across the wrap of the round index. The high
  // halves are subtracted apart from the low compare, which is exact while the two indices
  // lie within 2^(INDEX_W - 1) rounds of each other.
  logic [HalfW-1:0] high_diff;
  logic             low_after;
  logic             late_now;

  assign high_diff = round_index_i[INDEX_W-1-:HalfW] - head.late_index[INDEX_W-1-:HalfW];
  assign low_after = round_index_i[HalfW-1:0] > head.late_index[HalfW-1:0];
  assign late_now  = high_diff == '0 ? low_after : !high_diff[HalfW-1];

  logic               late_q;
  logic               update_q;
  logic               jump_q;
  logic signed [15:0] slack_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q   <= 1'b0;
      update_q <= 1'b0;
      jump_q   <= 1'b0;
    end else begin
      late_q   <= upd_fire && late_now;
      update_q <= upd_fire;
      jump_q   <= upd_fire && head.slew_vld;
    end
  end

  always_ff @(posedge clk_i) begin
    slack_q <= $signed(head.apply_index[15:0] - round_index_i[15:0]);
  end

  assign ev_update_o = update_q;
  assign ev_late_o   = late_q;
  assign ev_jump_o   = jump_q;
  assign ev_slack_o  = slack_q;

  `CSH_ASSERT_NEVER(Overflow, push_i && count_q == (PtrW + 1)'(Depth), clk_i, rst_ni)
  `CSH_ASSERT(UpdateHeld, upd_valid_o && !upd_ready_i |=> upd_valid_o && $stable(upd_o), clk_i,
              rst_ni)
  `CSH_ASSERT_KNOWN(UpdateValidKnown, upd_valid_o, clk_i, rst_ni)

  // every update leaves by its deadline
  `CSH_ASSERT_NEVER(UpdateLate, upd_fire && late_now, clk_i, rst_ni)

endmodule
