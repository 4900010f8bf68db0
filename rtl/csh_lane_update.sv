`include "csh_assert.svh"

module csh_lane_update
  import csh_pkg::*;
  import csh_corr_lane_pkg::*;
#(
    parameter int unsigned LaneIndex = 0,
    // stage in which the pass reports whether it took the integration-control record
    parameter int unsigned TakeStage = 9
) (
    input logic clk_i,
    input logic rst_ni,

    // update port
    input logic    upd_valid_i,
    input update_t upd_i,

    // head of the pass
    input slot_t  head_slot_i,
    input index_t head_index_i,

    // stage 2 of the pass
    input logic running_i,
    input gen_t reseed_gen_i,

    // stage 3 of the pass
    output upd_outcome_t outcome_o,

    // stage TakeStage of the pass
    input logic intctl_take_i
);

  localparam int unsigned G = UPD_GROUPS;
  localparam chan_t LaneBase = chan_t'(LaneIndex * SLOTS);
  localparam int unsigned TagPipe = TakeStage - 2;

  // write side
  slot_t             upd_slot;
  logic      [G-1:0] upd_write;
  upd_meta_t         upd_meta;

  assign upd_slot = slot_t'(upd_i.chan - LaneBase);
  assign upd_meta = '{apply_index: upd_i.apply_index, gen: upd_i.gen, host: upd_i.host};

  assign upd_write[GrpFreq] = upd_valid_i && (upd_i.carr_freq_vld || upd_i.code_freq_vld);
  assign upd_write[GrpCodeSl] = upd_valid_i && upd_i.code_slew_vld;
  assign upd_write[GrpCarrSl] = upd_valid_i && upd_i.carr_slew_vld;
  assign upd_write[GrpStatus] = upd_valid_i && (upd_i.cn0_vld || upd_i.lock_vld);
  assign upd_write[GrpIntCtl] = upd_valid_i && (upd_i.intctl_vld || upd_i.sec_vld);

  upd_freq_t   wr_freq;
  upd_slew_t   wr_code_slew;
  upd_slew_t   wr_carr_slew;
  upd_status_t wr_status;
  upd_intctl_t wr_intctl;

  assign wr_freq = '{
          meta: upd_meta,
          carr_freq_vld: upd_i.carr_freq_vld,
          carr_freq: upd_i.carr_freq,
          code_freq_vld: upd_i.code_freq_vld,
          code_freq: upd_i.code_freq
      };
  assign wr_code_slew = '{meta: upd_meta, slew: upd_i.code_slew};
  assign wr_carr_slew = '{meta: upd_meta, slew: upd_i.carr_slew};
  assign wr_status = '{
          meta: upd_meta,
          cn0_vld: upd_i.cn0_vld,
          cn0: upd_i.cn0,
          lock_vld: upd_i.lock_vld,
          lock: upd_i.lock
      };
  assign wr_intctl = '{
          meta: upd_meta,
          int_vld: upd_i.intctl_vld,
          int_periods: upd_i.int_periods,
          sec_vld: upd_i.sec_vld,
          sec_index: upd_i.sec_index
      };

  // record files
  upd_freq_t   rd_freq;
  upd_slew_t   rd_code_slew;
  upd_slew_t   rd_carr_slew;
  upd_status_t rd_status;
  upd_intctl_t rd_intctl;

  csh_regfile #(
      .Depth        (SLOTS),
      .Width        ($bits(upd_freq_t)),
      .ResetContents(1'b1)
  ) u_freq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (upd_write[GrpFreq]),
      .waddr_i(upd_slot),
      .wdata_i(wr_freq),
      .raddr_i(head_slot_i),
      .rdata_o(rd_freq)
  );

  csh_regfile #(
      .Depth        (SLOTS),
      .Width        ($bits(upd_slew_t)),
      .ResetContents(1'b1)
  ) u_code_slew (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (upd_write[GrpCodeSl]),
      .waddr_i(upd_slot),
      .wdata_i(wr_code_slew),
      .raddr_i(head_slot_i),
      .rdata_o(rd_code_slew)
  );

  csh_regfile #(
      .Depth        (SLOTS),
      .Width        ($bits(upd_slew_t)),
      .ResetContents(1'b1)
  ) u_carr_slew (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (upd_write[GrpCarrSl]),
      .waddr_i(upd_slot),
      .wdata_i(wr_carr_slew),
      .raddr_i(head_slot_i),
      .rdata_o(rd_carr_slew)
  );

  csh_regfile #(
      .Depth        (SLOTS),
      .Width        ($bits(upd_status_t)),
      .ResetContents(1'b1)
  ) u_status (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (upd_write[GrpStatus]),
      .waddr_i(upd_slot),
      .wdata_i(wr_status),
      .raddr_i(head_slot_i),
      .rdata_o(rd_status)
  );

  csh_regfile #(
      .Depth        (SLOTS),
      .Width        ($bits(upd_intctl_t)),
      .ResetContents(1'b1)
  ) u_intctl (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (upd_write[GrpIntCtl]),
      .waddr_i(upd_slot),
      .wdata_i(wr_intctl),
      .raddr_i(head_slot_i),
      .rdata_o(rd_intctl)
  );

  // pending and unseen bits and write tags per slot and group
  // A pass clears a record only if the tag it read is still current, so a record
  // written while an older one of the same group is in flight is never lost.
  typedef logic [UPD_TAG_W-1:0] tag_t;

  logic [SLOTS-1:0][G-1:0] pending_q;
  logic [SLOTS-1:0][G-1:0] pending_d;
  logic [SLOTS-1:0][G-1:0] unseen_q;
  logic [SLOTS-1:0][G-1:0] unseen_d;
  tag_t [SLOTS-1:0][G-1:0] tag_q;
  tag_t [SLOTS-1:0][G-1:0] tag_d;

  // stage 1
  typedef struct packed {
    slot_t        slot;
    index_t       index;
    logic [G-1:0] pending;
    logic [G-1:0] unseen;
    tag_t [G-1:0] tag;
  } upd_pass_t;

  upd_pass_t   s1_q;
  upd_freq_t   s1_freq_q;
  upd_slew_t   s1_code_slew_q;
  upd_slew_t   s1_carr_slew_q;
  upd_status_t s1_status_q;
  upd_intctl_t s1_intctl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s1_freq_q <= '0;
      s1_code_slew_q <= '0;
      s1_carr_slew_q <= '0;
      s1_status_q <= '0;
      s1_intctl_q <= '0;
    end else begin
      s1_q <= '{
          slot: head_slot_i,
          index: head_index_i,
          pending: pending_q[head_slot_i],
          unseen: unseen_q[head_slot_i],
          tag: tag_q[head_slot_i]
      };
      s1_freq_q <= rd_freq;
      s1_code_slew_q <= rd_code_slew;
      s1_carr_slew_q <= rd_carr_slew;
      s1_status_q <= rd_status;
      s1_intctl_q <= rd_intctl;
    end
  end

  // low half of index minus apply index
  index_t [G-1:0] s1_apply;
  logic [G-1:0][INDEX_HALF_W:0] s1_diff_lo;

  assign s1_apply[GrpFreq]   = s1_freq_q.meta.apply_index;
  assign s1_apply[GrpCodeSl] = s1_code_slew_q.meta.apply_index;
  assign s1_apply[GrpCarrSl] = s1_carr_slew_q.meta.apply_index;
  assign s1_apply[GrpStatus] = s1_status_q.meta.apply_index;
  assign s1_apply[GrpIntCtl] = s1_intctl_q.meta.apply_index;

  for (genvar g = 0; g < G; g++) begin : g_diff_lo
    assign s1_diff_lo[g] = {1'b0, s1_q.index[INDEX_HALF_W-1:0]}
                         - {1'b0, s1_apply[g][INDEX_HALF_W-1:0]};
  end

  // stage 2
  upd_pass_t                           s2_q;
  upd_freq_t                           s2_freq_q;
  upd_slew_t                           s2_code_slew_q;
  upd_slew_t                           s2_carr_slew_q;
  upd_status_t                         s2_status_q;
  upd_intctl_t                         s2_intctl_q;
  logic        [G-1:0][INDEX_HALF_W:0] s2_diff_lo_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q <= '0;
      s2_freq_q <= '0;
      s2_code_slew_q <= '0;
      s2_carr_slew_q <= '0;
      s2_status_q <= '0;
      s2_intctl_q <= '0;
      s2_diff_lo_q <= '0;
    end else begin
      s2_q <= s1_q;
      s2_freq_q <= s1_freq_q;
      s2_code_slew_q <= s1_code_slew_q;
      s2_carr_slew_q <= s1_carr_slew_q;
      s2_status_q <= s1_status_q;
      s2_intctl_q <= s1_intctl_q;
      s2_diff_lo_q <= s1_diff_lo;
    end
  end

  // decisions
  upd_meta_t [G-1:0] s2_meta;
  logic      [G-1:0] s2_discard;
  logic      [G-1:0] s2_due;
  logic      [G-1:0] s2_past;
  logic      [G-1:0] s2_apply;
  logic      [G-1:0] s2_late;
  logic      [G-1:0] s2_clear;
  logic              s2_intctl_ready;

  assign s2_meta[GrpFreq]   = s2_freq_q.meta;
  assign s2_meta[GrpCodeSl] = s2_code_slew_q.meta;
  assign s2_meta[GrpCarrSl] = s2_carr_slew_q.meta;
  assign s2_meta[GrpStatus] = s2_status_q.meta;
  assign s2_meta[GrpIntCtl] = s2_intctl_q.meta;

  for (genvar g = 0; g < G; g++) begin : g_decide
    logic [INDEX_HALF_W-1:0] diff_hi;
    logic                    diff_neg;
    logic                    diff_zero;
    gen_t                    gen_diff;
    logic                    gen_older;

    assign diff_hi = s2_q.index[INDEX_W-1:INDEX_HALF_W] - s2_meta[g].apply_index[INDEX_W-1:INDEX_HALF_W]
                   - INDEX_HALF_W'(s2_diff_lo_q[g][INDEX_HALF_W]);
    assign diff_neg = diff_hi[INDEX_HALF_W-1];
    assign diff_zero = diff_hi == '0 && s2_diff_lo_q[g][INDEX_HALF_W-1:0] == '0;

    assign gen_diff = s2_meta[g].gen - reseed_gen_i;
    assign gen_older = gen_diff[GEN_W-1];

    assign s2_discard[g] = s2_q.pending[g] && (!running_i || (!s2_meta[g].host && gen_older));
    assign s2_past[g] = !diff_neg && !diff_zero;
    // integration control is ready one sample early because it acts at the epoch after the pass
    if (g == GrpIntCtl) begin : g_epoch_due
      logic diff_minus_one;
      assign diff_minus_one = diff_hi == '1 && s2_diff_lo_q[g][INDEX_HALF_W-1:0] == '1;
      assign s2_due[g] = !diff_neg || diff_minus_one;
    end else begin : g_pass_due
      assign s2_due[g] = !diff_neg;
    end
    assign s2_apply[g] = s2_q.pending[g] && !s2_discard[g] && s2_due[g];
    assign s2_late[g]  = s2_q.pending[g] && !s2_discard[g] && s2_q.unseen[g] && s2_past[g];
    assign s2_clear[g] = s2_discard[g] || (g != GrpIntCtl && s2_apply[g]);
  end

  assign s2_intctl_ready = s2_apply[GrpIntCtl];

  // stage 3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outcome_o <= '0;
    end else begin
      outcome_o <= '{
          freq_apply: s2_apply[GrpFreq],
          freq: s2_freq_q,
          code_slew_apply: s2_apply[GrpCodeSl],
          code_slew: s2_code_slew_q,
          carr_slew_apply: s2_apply[GrpCarrSl],
          carr_slew: s2_carr_slew_q,
          status_apply: s2_apply[GrpStatus],
          status: s2_status_q,
          intctl_ready: s2_intctl_ready,
          intctl: s2_intctl_q,
          discarded: |s2_discard,
          late: |s2_late
      };
    end
  end

  // slot and tag of the integration-control record, up to the stage that takes it
  slot_t [TagPipe-1:0] take_slot_q;
  tag_t  [TagPipe-1:0] take_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_slot_q <= '0;
      take_tag_q  <= '0;
    end else begin
      take_slot_q[0] <= s2_q.slot;
      take_tag_q[0]  <= s2_q.tag[GrpIntCtl];
      for (int i = 1; i < TagPipe; i++) begin
        take_slot_q[i] <= take_slot_q[i-1];
        take_tag_q[i]  <= take_tag_q[i-1];
      end
    end
  end

  slot_t take_slot;
  tag_t  take_tag;

  assign take_slot = take_slot_q[TagPipe-1];
  assign take_tag  = take_tag_q[TagPipe-1];

  // pending bits: a new write wins over a clear of the same cycle
  always_comb begin
    pending_d = pending_q;
    unseen_d = unseen_q;
    tag_d = tag_q;

    for (int g = 0; g < G; g++) begin
      if (s2_q.pending[g] && tag_q[s2_q.slot][g] == s2_q.tag[g]) begin
        unseen_d[s2_q.slot][g] = 1'b0;
        if (s2_clear[g]) begin
          pending_d[s2_q.slot][g] = 1'b0;
        end
      end
    end

    if (intctl_take_i && tag_q[take_slot][GrpIntCtl] == take_tag) begin
      pending_d[take_slot][GrpIntCtl] = 1'b0;
    end

    for (int g = 0; g < G; g++) begin
      if (upd_write[g]) begin
        pending_d[upd_slot][g] = 1'b1;
        unseen_d[upd_slot][g] = 1'b1;
        tag_d[upd_slot][g] = tag_q[upd_slot][g] + tag_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      unseen_q <= '0;
      tag_q <= '0;
    end else begin
      pending_q <= pending_d;
      unseen_q <= unseen_d;
      tag_q <= tag_d;
    end
  end

  `CSH_ASSERT(UpdateForThisLane, upd_valid_i |-> 32'(chan_t'(upd_i.chan - LaneBase)) < SLOTS,
              clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(UpdateValidKnown, upd_valid_i, clk_i, rst_ni)
  `CSH_ASSERT(
      TakeOnlyPending,
      intctl_take_i && tag_q[take_slot][GrpIntCtl] == take_tag |-> pending_q[take_slot][GrpIntCtl],
      clk_i, rst_ni)
  `CSH_ASSERT_STATIC(TakeAfterDecision, TakeStage > 3)
  `CSH_ASSERT_STATIC(TagOutlastsTake, 2 ** UPD_TAG_W > TakeStage)

endmodule
