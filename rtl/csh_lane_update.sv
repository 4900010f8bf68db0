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

    // stages 1 and 2 of the pass
    input gen_t reseed_gen_i,
    input logic running_i,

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

  // reads by slot go through copies padded to every slot code, so that no read passes the end
  localparam int unsigned SlotCodes = 1 << SLOT_W;

  logic [SlotCodes-1:0][G-1:0] pending_read;
  logic [SlotCodes-1:0][G-1:0] unseen_read;
  tag_t [SlotCodes-1:0][G-1:0] tag_read;

  assign pending_read = (SlotCodes * G)'(pending_q);
  assign unseen_read = (SlotCodes * G)'(unseen_q);
  assign tag_read = (SlotCodes * G * UPD_TAG_W)'(tag_q);

  // slot and bits of a pass in stages 1 and 2
  typedef struct packed {
    slot_t        slot;
    logic [G-1:0] pending;
    logic [G-1:0] unseen;
    tag_t [G-1:0] tag;
  } upd_pass_t;

  upd_pass_t                   s1_q;
  upd_pass_t                   s2_q;
  slew_wait_t  [SlewKinds-1:0] s2_slew_q;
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
    logic [SLEW_W-1:0] partial;
    logic [SLEW_W-1:0] carry;
  } carry_save_t;

  function automatic carry_save_t add3(logic [SLEW_W-1:0] a, logic [SLEW_W-1:0] b,
                                       logic [SLEW_W-1:0] c, logic carry_in);
    logic [SLEW_W-2:0] majority;
    majority = (a[SLEW_W-2:0] & b[SLEW_W-2:0]) | (a[SLEW_W-2:0] & c[SLEW_W-2:0])
             | (b[SLEW_W-2:0] & c[SLEW_W-2:0]);
    return '{partial: a ^ b ^ c, carry: {majority, carry_in}};
  endfunction

  slew_wait_t [SlewKinds-1:0] rd_slew;

  for (genvar k = 0; k < SlewKinds; k++) begin : g_slew
    localparam int unsigned Group = k == SlewCode ? GrpCodeSl : GrpCarrSl;

    logic       [   SLEW_W-1:0] wr_slew;
    logic       [    SLOTS-1:0] pending;
    logic                       take;
    logic                       take_rest;
    slew_wait_t [    SLOTS-1:0] wait_q;
    slew_wait_t [    SLOTS-1:0] wait_d;
    upd_meta_t  [    SLOTS-1:0] first_meta_q;
    upd_meta_t  [    SLOTS-1:0] first_meta_d;
    slew_wait_t [SlotCodes-1:0] wait_read;
    upd_meta_t  [SlotCodes-1:0] first_meta_read;

    assign wait_read = (SlotCodes * $bits(slew_wait_t))'(wait_q);
    assign first_meta_read = (SlotCodes * $bits(upd_meta_t))'(first_meta_q);

    assign wr_slew = k == SlewCode ? upd_i.code_slew : upd_i.carr_slew;

    always_comb begin
      for (int s = 0; s < SLOTS; s++) begin
        pending[s] = pending_q[s][Group];
      end
    end

    assign rd_slew[k] = wait_read[head_slot_i];

    // The take subtracts what the pass read at its head, leaving the records written since. Their
    // number is the step of the write tag since that read.
    tag_t        rest_writes;
    carry_save_t rest_part;
    carry_save_t rest_sum;
    carry_save_t rest_merged;
    slew_wait_t  rest;
    slew_wait_t  rest_added;
    slew_wait_t  fresh;

    assign take = s2_clear[Group];
    assign take_rest = tag_read[s2_q.slot][Group] != s2_q.tag[Group];
    assign rest_writes = tag_read[s2_q.slot][Group] - s2_q.tag[Group];
    assign rest_part = add3(
        wait_read[s2_q.slot].partial, wait_read[s2_q.slot].carry, ~s2_slew_q[k].partial, 1'b1
    );
    assign rest_sum = add3(rest_part.partial, rest_part.carry, ~s2_slew_q[k].carry, 1'b1);
    assign rest = '{
            meta: first_meta_read[s2_q.slot],
            partial: rest_sum.partial,
            carry: rest_sum.carry,
            count: SLEW_CNT_W'(rest_writes)
        };
    assign rest_merged = add3(rest.partial, rest.carry, wr_slew, 1'b0);
    assign rest_added = '{
            meta: rest.meta,
            partial: rest_merged.partial,
            carry: rest_merged.carry,
            count: rest.count + SLEW_CNT_W'(1)
        };
    assign fresh = '{meta: upd_meta, partial: wr_slew, carry: '0, count: SLEW_CNT_W'(1)};

    // Every slot adds a write to what it holds by itself, so the update port only selects the
    // slot. The sums are formed before the take decision, which arrives late and only selects.
    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      logic        write;
      logic        first;
      carry_save_t merged;
      slew_wait_t  added;

      assign write = upd_write[Group] && upd_slot == slot_t'(s);

      // the first write after the head read of a pass of this slot that may still take
      assign first = head_slot_i == slot_t'(s)
          || (s1_q.slot == slot_t'(s) && tag_q[s][Group] == s1_q.tag[Group])
          || (s2_q.slot == slot_t'(s) && tag_q[s][Group] == s2_q.tag[Group]);

      assign merged = add3(wait_q[s].partial, wait_q[s].carry, wr_slew, 1'b0);
      assign added = pending[s] ?
          '{
              meta: wait_q[s].meta,
              partial: merged.partial,
              carry: merged.carry,
              count: wait_q[s].count + SLEW_CNT_W'(1)
          }
          : fresh;

      always_comb begin
        if (take && s2_q.slot == slot_t'(s)) begin
          if (write) begin
            wait_d[s] = take_rest ? rest_added : fresh;
          end else begin
            wait_d[s] = take_rest ? rest : '0;
          end
        end else begin
          wait_d[s] = write ? added : wait_q[s];
        end
        first_meta_d[s] = write && first ? upd_meta : first_meta_q[s];
      end

      `CSH_ASSERT(EmptyWhenNotWaiting, !pending[s] |-> wait_q[s] == '0, clk_i, rst_ni)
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
    `CSH_ASSERT(RestOfTwoCycles, take && take_rest |-> 32'(rest_writes) <= 2, clk_i, rst_ni)
    `CSH_ASSERT(TakeAllWhenNoneAdded, take && !take_rest |-> wait_q[s2_q.slot] == s2_slew_q[k],
                clk_i, rst_ni)
    `CSH_COVER(SlewAdded, upd_write[Group] && pending[upd_slot], clk_i, rst_ni)
    `CSH_COVER(TakeLeavesRest, take && take_rest, clk_i, rst_ni)
    `CSH_COVER(WriteOnTakeWithRest, take && take_rest && upd_write[Group] && upd_slot == s2_q.slot,
               clk_i, rst_ni)
  end

  // stage 1
  index_t s1_index_q;
  upd_freq_t s1_freq_q;
  slew_wait_t [SlewKinds-1:0] s1_slew_q;
  upd_status_t s1_status_q;
  upd_intctl_t s1_intctl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s1_index_q <= '0;
      s1_freq_q <= '0;
      s1_slew_q <= '0;
      s1_status_q <= '0;
      s1_intctl_q <= '0;
    end else begin
      s1_q <= '{
          slot: head_slot_i,
          pending: pending_read[head_slot_i],
          unseen: unseen_read[head_slot_i],
          tag: tag_read[head_slot_i]
      };
      s1_index_q <= head_index_i;
      s1_freq_q <= rd_freq;
      s1_slew_q <= rd_slew;
      s1_status_q <= rd_status;
      s1_intctl_q <= rd_intctl;
    end
  end

  // low halves of the slew sums
  localparam int unsigned SlewHalf = SLEW_W / 2;

  logic [SlewKinds-1:0][SlewHalf:0] s1_slew_lo;

  for (genvar k = 0; k < SlewKinds; k++) begin : g_slew_lo
    assign s1_slew_lo[k] = {1'b0, s1_slew_q[k].partial[SlewHalf-1:0]}
                         + {1'b0, s1_slew_q[k].carry[SlewHalf-1:0]};
  end

  // apply index and generation against the pass, decided in stage 1 for stage 2
  index_t [G-1:0] s1_apply;
  gen_t   [G-1:0] s1_gen;
  logic   [G-1:0] s1_due;
  logic   [G-1:0] s1_past;
  logic   [G-1:0] s1_older;

  assign s1_apply[GrpFreq]   = s1_freq_q.meta.apply_index;
  assign s1_apply[GrpCodeSl] = s1_slew_q[SlewCode].meta.apply_index;
  assign s1_apply[GrpCarrSl] = s1_slew_q[SlewCarr].meta.apply_index;
  assign s1_apply[GrpStatus] = s1_status_q.meta.apply_index;
  assign s1_apply[GrpIntCtl] = s1_intctl_q.meta.apply_index;
  assign s1_gen[GrpFreq]     = s1_freq_q.meta.gen;
  assign s1_gen[GrpCodeSl]   = s1_slew_q[SlewCode].meta.gen;
  assign s1_gen[GrpCarrSl]   = s1_slew_q[SlewCarr].meta.gen;
  assign s1_gen[GrpStatus]   = s1_status_q.meta.gen;
  assign s1_gen[GrpIntCtl]   = s1_intctl_q.meta.gen;

  for (genvar g = 0; g < G; g++) begin : g_when
    logic early;
    gen_t gen_diff;

    assign early = index_before(s1_index_q, s1_apply[g]);
    assign gen_diff = s1_gen[g] - reseed_gen_i;
    assign s1_older[g] = gen_diff[GEN_W-1];

    // Integration control is ready one sample early because it acts at the epoch after the
    // pass. It waits for an epoch anyway, so it is never late.
    if (g == GrpIntCtl) begin : g_epoch_due
      assign s1_due[g]  = !early || index_just_before(s1_index_q, s1_apply[g]);
      assign s1_past[g] = 1'b0;
    end else begin : g_pass_due
      assign s1_due[g]  = !early;
      assign s1_past[g] = !early && s1_index_q != s1_apply[g];
    end
  end

  // stage 2
  upd_freq_t                               s2_freq_q;
  upd_status_t                             s2_status_q;
  upd_intctl_t                             s2_intctl_q;
  logic        [        G-1:0]             s2_due_q;
  logic        [        G-1:0]             s2_past_q;
  logic        [        G-1:0]             s2_older_q;
  logic        [SlewKinds-1:0][SlewHalf:0] s2_slew_lo_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q <= '0;
      s2_freq_q <= '0;
      s2_slew_q <= '0;
      s2_slew_lo_q <= '0;
      s2_status_q <= '0;
      s2_intctl_q <= '0;
      s2_due_q <= '0;
      s2_past_q <= '0;
      s2_older_q <= '0;
    end else begin
      s2_q <= s1_q;
      s2_freq_q <= s1_freq_q;
      s2_slew_q <= s1_slew_q;
      s2_slew_lo_q <= s1_slew_lo;
      s2_status_q <= s1_status_q;
      s2_intctl_q <= s1_intctl_q;
      s2_due_q <= s1_due;
      s2_past_q <= s1_past;
      s2_older_q <= s1_older;
    end
  end

  // decisions
  logic [G-1:0] s2_host;
  logic [G-1:0] s2_discard;
  logic [G-1:0] s2_apply;
  logic [G-1:0] s2_late;
  logic         s2_intctl_ready;

  assign s2_host[GrpFreq]   = s2_freq_q.meta.host;
  assign s2_host[GrpCodeSl] = s2_slew_q[SlewCode].meta.host;
  assign s2_host[GrpCarrSl] = s2_slew_q[SlewCarr].meta.host;
  assign s2_host[GrpStatus] = s2_status_q.meta.host;
  assign s2_host[GrpIntCtl] = s2_intctl_q.meta.host;

  for (genvar g = 0; g < G; g++) begin : g_decide
    assign s2_discard[g] = s2_q.pending[g] && (!running_i || (!s2_host[g] && s2_older_q[g]));
    assign s2_apply[g] = s2_q.pending[g] && !s2_discard[g] && s2_due_q[g];
    assign s2_late[g] = s2_q.pending[g] && !s2_discard[g] && s2_q.unseen[g] && s2_past_q[g];
    assign s2_clear[g] = s2_discard[g] || (g != GrpIntCtl && s2_apply[g]);
  end

  assign s2_intctl_ready = s2_apply[GrpIntCtl];

  // high halves of the slew sums
  upd_slew_t [SlewKinds-1:0] s2_slew;

  for (genvar k = 0; k < SlewKinds; k++) begin : g_slew_hi
    logic [SlewHalf-1:0] high;
    assign high = s2_slew_q[k].partial[SLEW_W-1:SlewHalf] + s2_slew_q[k].carry[SLEW_W-1:SlewHalf]
                + SlewHalf'(s2_slew_lo_q[k][SlewHalf]);
    assign s2_slew[k] = '{
            meta: s2_slew_q[k].meta,
            slew: {high, s2_slew_lo_q[k][SlewHalf-1:0]},
            count: s2_slew_q[k].count
        };
  end

  // stage 3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outcome_o <= '0;
    end else begin
      outcome_o <= '{
          freq_apply: s2_apply[GrpFreq],
          freq: s2_freq_q,
          code_slew_apply: s2_apply[GrpCodeSl],
          code_slew: s2_slew[SlewCode],
          carr_slew_apply: s2_apply[GrpCarrSl],
          carr_slew: s2_slew[SlewCarr],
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
      if (s2_q.pending[g] && tag_read[s2_q.slot][g] == s2_q.tag[g]) begin
        unseen_d[s2_q.slot][g] = 1'b0;
        if (s2_clear[g]) begin
          pending_d[s2_q.slot][g] = 1'b0;
        end
      end
    end

    if (intctl_take_i && tag_read[take_slot][GrpIntCtl] == take_tag) begin
      pending_d[take_slot][GrpIntCtl] = 1'b0;
    end

    for (int g = 0; g < G; g++) begin
      if (upd_write[g]) begin
        pending_d[upd_slot][g] = 1'b1;
        unseen_d[upd_slot][g] = 1'b1;
        tag_d[upd_slot][g] = tag_read[upd_slot][g] + tag_t'(1);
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
