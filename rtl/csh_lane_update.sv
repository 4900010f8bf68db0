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
  localparam int unsigned SlewKinds = 2;
  localparam int unsigned SlewCode = 0;
  localparam int unsigned SlewCarr = 1;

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
  upd_status_t wr_status;
  upd_intctl_t wr_intctl;

  assign wr_freq = '{
          meta: upd_meta,
          carr_freq_vld: upd_i.carr_freq_vld,
          carr_freq: upd_i.carr_freq,
          code_freq_vld: upd_i.code_freq_vld,
          code_freq: upd_i.code_freq
      };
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

  // slot, index and bits of a pass in stages 1 and 2
  typedef struct packed {
    slot_t        slot;
    index_t       index;
    logic [G-1:0] pending;
    logic [G-1:0] unseen;
    tag_t [G-1:0] tag;
  } upd_pass_t;

  upd_pass_t                   s1_q;
  upd_pass_t                   s2_q;
  upd_slew_t   [SlewKinds-1:0] s2_slew_q;
  logic        [        G-1:0] s2_clear;

  // record files
  upd_freq_t                   rd_freq;
  upd_status_t                 rd_status;
  upd_intctl_t                 rd_intctl;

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

  // slew records
  // A slew that meets a waiting one of its kind is added to it. The sum is kept in carry-save
  // form so that the update port adds a record without a carry chain, and it sits in flops
  // because both the update port and the pass write it.
  typedef struct packed {
    logic [SLEW_W-1:0] sum;
    logic [SLEW_W-1:0] carry;
  } carry_save_t;

  function automatic carry_save_t add3(logic [SLEW_W-1:0] a, logic [SLEW_W-1:0] b,
                                       logic [SLEW_W-1:0] c, logic carry_in);
    logic [SLEW_W-2:0] majority;
    majority = (a[SLEW_W-2:0] & b[SLEW_W-2:0]) | (a[SLEW_W-2:0] & c[SLEW_W-2:0])
             | (b[SLEW_W-2:0] & c[SLEW_W-2:0]);
    return '{sum: a ^ b ^ c, carry: {majority, carry_in}};
  endfunction

  slew_wait_t [SlewKinds-1:0] rd_slew;

  for (genvar k = 0; k < SlewKinds; k++) begin : g_slew
    localparam int unsigned Group = k == SlewCode ? GrpCodeSl : GrpCarrSl;

    logic       [SLEW_W-1:0] wr_slew;
    logic       [ SLOTS-1:0] pending;
    logic                    first;
    logic                    take;
    logic                    take_rest;
    slew_wait_t [ SLOTS-1:0] wait_q;
    slew_wait_t [ SLOTS-1:0] wait_d;
    upd_meta_t  [ SLOTS-1:0] first_meta_q;
    upd_meta_t  [ SLOTS-1:0] first_meta_d;

    assign wr_slew = k == SlewCode ? upd_i.code_slew : upd_i.carr_slew;

    always_comb begin
      for (int s = 0; s < SLOTS; s++) begin
        pending[s] = pending_q[s][Group];
      end
    end

    assign rd_slew[k] = wait_q[head_slot_i];

    // The pass of a slot in stages 0 to 2 may still take the record it read, so the first write
    // after its head read keeps its metadata aside for what the take leaves.
    assign first = upd_slot == head_slot_i
        || (upd_slot == s1_q.slot && tag_q[upd_slot][Group] == s1_q.tag[Group])
        || (upd_slot == s2_q.slot && tag_q[upd_slot][Group] == s2_q.tag[Group]);

    // the take subtracts what the pass read, leaving the records written after its head read
    carry_save_t                  taken;
    logic        [SLEW_CNT_W-1:0] taken_count;
    carry_save_t                  rest_sum;
    slew_wait_t                   rest;

    assign take = s2_clear[Group];
    assign take_rest = tag_q[s2_q.slot][Group] != s2_q.tag[Group];
    assign taken = '{sum: wait_q[s2_q.slot].sum, carry: wait_q[s2_q.slot].carry};
    assign taken_count = wait_q[s2_q.slot].count;
    assign rest_sum = add3(taken.sum, taken.carry, ~s2_slew_q[k].slew, 1'b1);
    assign rest = '{
            meta: first_meta_q[s2_q.slot],
            sum: rest_sum.sum,
            carry: rest_sum.carry,
            count: taken_count - s2_slew_q[k].count
        };

    // the record that a write adds to
    logic        base_valid;
    slew_wait_t  base;
    carry_save_t merged;
    slew_wait_t  written;

    always_comb begin
      if (take && s2_q.slot == upd_slot) begin
        base_valid = take_rest;
        base = rest;
      end else begin
        base_valid = pending[upd_slot];
        base = wait_q[upd_slot];
      end
    end

    assign merged = add3(base.sum, base.carry, wr_slew, 1'b0);

    always_comb begin
      if (base_valid) begin
        written = '{
            meta: base.meta,
            sum: merged.sum,
            carry: merged.carry,
            count: base.count + SLEW_CNT_W'(1)
        };
      end else begin
        written = '{meta: upd_meta, sum: wr_slew, carry: '0, count: SLEW_CNT_W'(1)};
      end
    end

    // a write of the taken slot adds to what the take left
    always_comb begin
      wait_d = wait_q;
      first_meta_d = first_meta_q;
      if (take) begin
        wait_d[s2_q.slot] = take_rest ? rest : '0;
      end
      if (upd_write[Group]) begin
        wait_d[upd_slot] = written;
        if (first) begin
          first_meta_d[upd_slot] = upd_meta;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
        first_meta_q <= '0;
      end else begin
        wait_q <= wait_d;
        first_meta_q <= first_meta_d;
      end
    end

    `CSH_ASSERT(TakeOnlyWaiting, take |-> pending[s2_q.slot], clk_i, rst_ni)
    `CSH_ASSERT(TakeAllWhenNoneAdded,
                take && !take_rest |-> taken_count == s2_slew_q[k].count
                && taken.sum + taken.carry == s2_slew_q[k].slew,
                clk_i, rst_ni)
    `CSH_COVER(SlewAdded, upd_write[Group] && base_valid, clk_i, rst_ni)
    `CSH_COVER(TakeLeavesRest, take && take_rest, clk_i, rst_ni)
    `CSH_COVER(WriteOnTakeWithRest, take && take_rest && upd_write[Group] && upd_slot == s2_q.slot,
               clk_i, rst_ni)
    for (genvar s = 0; s < SLOTS; s++) begin : g_empty
      `CSH_ASSERT(EmptyWhenNotWaiting, !pending[s] |-> wait_q[s] == '0, clk_i, rst_ni)
    end
  end

  // stage 1
  upd_freq_t s1_freq_q;
  slew_wait_t [SlewKinds-1:0] s1_slew_q;
  upd_status_t s1_status_q;
  upd_intctl_t s1_intctl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s1_freq_q <= '0;
      s1_slew_q <= '0;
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
      s1_slew_q <= rd_slew;
      s1_status_q <= rd_status;
      s1_intctl_q <= rd_intctl;
    end
  end

  // slew sums out of carry-save form
  upd_slew_t [SlewKinds-1:0] s1_slew;

  for (genvar k = 0; k < SlewKinds; k++) begin : g_slew_sum
    assign s1_slew[k] = '{
            meta: s1_slew_q[k].meta,
            slew: s1_slew_q[k].sum + s1_slew_q[k].carry,
            count: s1_slew_q[k].count
        };
  end

  // low half of index minus apply index
  index_t [G-1:0] s1_apply;
  logic [G-1:0][INDEX_HALF_W:0] s1_diff_lo;

  assign s1_apply[GrpFreq]   = s1_freq_q.meta.apply_index;
  assign s1_apply[GrpCodeSl] = s1_slew_q[SlewCode].meta.apply_index;
  assign s1_apply[GrpCarrSl] = s1_slew_q[SlewCarr].meta.apply_index;
  assign s1_apply[GrpStatus] = s1_status_q.meta.apply_index;
  assign s1_apply[GrpIntCtl] = s1_intctl_q.meta.apply_index;

  for (genvar g = 0; g < G; g++) begin : g_diff_lo
    assign s1_diff_lo[g] = {1'b0, s1_q.index[INDEX_HALF_W-1:0]}
                         - {1'b0, s1_apply[g][INDEX_HALF_W-1:0]};
  end

  // stage 2
  upd_freq_t                           s2_freq_q;
  upd_status_t                         s2_status_q;
  upd_intctl_t                         s2_intctl_q;
  logic        [G-1:0][INDEX_HALF_W:0] s2_diff_lo_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q <= '0;
      s2_freq_q <= '0;
      s2_slew_q <= '0;
      s2_status_q <= '0;
      s2_intctl_q <= '0;
      s2_diff_lo_q <= '0;
    end else begin
      s2_q <= s1_q;
      s2_freq_q <= s1_freq_q;
      s2_slew_q <= s1_slew;
      s2_status_q <= s1_status_q;
      s2_intctl_q <= s1_intctl_q;
      s2_diff_lo_q <= s1_diff_lo;
    end
  end

  // decisions
  upd_meta_t [G-1:0] s2_meta;
  logic      [G-1:0] s2_discard;
  logic      [G-1:0] s2_due;
  logic      [G-1:0] s2_apply;
  logic      [G-1:0] s2_late;
  logic              s2_intctl_ready;

  assign s2_meta[GrpFreq]   = s2_freq_q.meta;
  assign s2_meta[GrpCodeSl] = s2_slew_q[SlewCode].meta;
  assign s2_meta[GrpCarrSl] = s2_slew_q[SlewCarr].meta;
  assign s2_meta[GrpStatus] = s2_status_q.meta;
  assign s2_meta[GrpIntCtl] = s2_intctl_q.meta;

  for (genvar g = 0; g < G; g++) begin : g_decide
    logic [INDEX_HALF_W-1:0] diff_hi;
    logic                    diff_neg;
    gen_t                    gen_diff;
    logic                    gen_older;

    assign diff_hi = s2_q.index[INDEX_W-1:INDEX_HALF_W] - s2_meta[g].apply_index[INDEX_W-1:INDEX_HALF_W]
                   - INDEX_HALF_W'(s2_diff_lo_q[g][INDEX_HALF_W]);
    assign diff_neg = diff_hi[INDEX_HALF_W-1];

    assign gen_diff = s2_meta[g].gen - reseed_gen_i;
    assign gen_older = gen_diff[GEN_W-1];

    assign s2_discard[g] = s2_q.pending[g] && (!running_i || (!s2_meta[g].host && gen_older));
    // Integration control is ready one sample early because it acts at the epoch after the
    // pass. It waits for an epoch anyway, so it is never late.
    if (g == GrpIntCtl) begin : g_epoch_due
      logic diff_minus_one;
      assign diff_minus_one = diff_hi == '1 && s2_diff_lo_q[g][INDEX_HALF_W-1:0] == '1;
      assign s2_due[g] = !diff_neg || diff_minus_one;
      assign s2_late[g] = 1'b0;
    end else begin : g_pass_due
      logic diff_zero;
      assign diff_zero = diff_hi == '0 && s2_diff_lo_q[g][INDEX_HALF_W-1:0] == '0;
      assign s2_due[g] = !diff_neg;
      assign s2_late[g] = s2_q.pending[g] && !s2_discard[g] && s2_q.unseen[g] && !diff_neg
                        && !diff_zero;
    end
    assign s2_apply[g] = s2_q.pending[g] && !s2_discard[g] && s2_due[g];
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
          code_slew: s2_slew_q[SlewCode],
          carr_slew_apply: s2_apply[GrpCarrSl],
          carr_slew: s2_slew_q[SlewCarr],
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
