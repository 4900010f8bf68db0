`include "csh_assert.svh"

module csh_lane_update_pass
  import csh_pkg::*;
  import csh_corr_lane_pkg::*;
  import csh_lane_update_pkg::*;
#(
    parameter int unsigned LaneIndex = 0,
    // stage in which the pass reports whether it took the integration-control record
    parameter int unsigned TakeStage = 9,
    parameter int unsigned MinPeriod = MIN_CODE_PERIOD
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
    input gen_t              reseed_gen_i,
    input logic [CHIP_W-1:0] len_m1_i,
    input logic [ NCO_W-1:0] code_freq_i,
    input logic              slewing_i,
    input logic              running_early_i,
    input logic              running_i,

    // stage 3 of the pass
    output upd_outcome_t outcome_o,

    // stage TakeStage of the pass
    input logic intctl_take_i,

    // write-back of the pass
    input logic  wb_valid_i,
    input slot_t wb_slot_i,
    input gen_t  wb_reseed_gen_i,

    // arrival decode for the slew sums
    output slot_t                                 upd_slot_o,
    output logic  [UPD_SLEW_KINDS-1:0]            slew_write_o,
    output logic  [UPD_SLEW_KINDS-1:0][SLOTS-1:0] slot_write_o,
    output logic  [         SLOTS-1:0]            slot_here_o,
    output logic  [         SLOTS-1:0]            slot_base_o,
    output logic  [         SLOTS-1:0]            slot_ahead_o,

    // reseed generations and the write-back that moved one, a cycle late
    output gen_t [SLOTS-1:0] reseed_o,
    output logic [SLOTS-1:0] moved_o,
    output gen_t             moved_gen_o,

    // pending bits and the pass in stages 1 and 2, for the slew sums
    output logic       [UPD_SLEW_KINDS-1:0][SLOTS-1:0] slew_pending_o,
    output slot_t                                      s1_slot_o,
    output logic       [UPD_SLEW_KINDS-1:0]            s1_current_o,
    output slot_t                                      s2_slot_o,
    output logic       [UPD_SLEW_KINDS-1:0]            s2_pending_o,
    output logic       [UPD_SLEW_KINDS-1:0]            take_o,
    output slew_wait_t [UPD_SLEW_KINDS-1:0]            s2_slew_o,
    output upd_tag_t   [UPD_SLEW_KINDS-1:0]            rest_writes_o,

    // slew sums at the head, and their drops at a write-back
    input slew_wait_t [UPD_SLEW_KINDS-1:0]            rd_slew_i,
    input logic       [UPD_SLEW_KINDS-1:0][SLOTS-1:0] wb_drop_i,
    input logic       [UPD_SLEW_KINDS-1:0][SLOTS-1:0] wb_empty_i
);

  localparam int unsigned G = UPD_GROUPS;
  localparam chan_t LaneBase = chan_t'(LaneIndex * SLOTS);
  localparam int unsigned TagPipe = TakeStage - 2;
  localparam int unsigned SlewKinds = UPD_SLEW_KINDS;
  localparam int unsigned SlewCode = UPD_SLEW_CODE;
  localparam int unsigned SlewCarr = UPD_SLEW_CARR;
  localparam int unsigned SlotCodes = 1 << SLOT_W;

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

  // Loop slews of an old generation are dropped as they arrive, so that they never join a sum,
  // against the reseed generation of the slot's last write-back. Each slot compares by itself,
  // and the port only selects. The next pass of the slot counts the discard.
  gen_t [    SLOTS-1:0]            reseed_q;
  logic [    SLOTS-1:0][    G-1:0] slot_write;
  logic [    SLOTS-1:0]            slot_here;
  logic [    SLOTS-1:0]            slot_base;
  logic [    SLOTS-1:0]            slot_ahead;
  logic [    SLOTS-1:0]            slot_dropped;
  logic [SlewKinds-1:0][SLOTS-1:0] wb_drop;
  logic [SlewKinds-1:0][SLOTS-1:0] wb_empty;
  logic [    SLOTS-1:0]            dropped_q;
  logic [    SLOTS-1:0]            dropped_d;
  logic [SlotCodes-1:0]            dropped_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reseed_q <= '0;
    end else if (wb_valid_i) begin
      reseed_q[wb_slot_i] <= wb_reseed_gen_i;
    end
  end

  // The waiting sums see a write-back a cycle late, from registers: a slot whose reseed
  // generation moved and the new generation. A loop slew taken in the write-back cycle is
  // therefore judged against the old generation and dropped with the others, and the slot's next
  // head read comes two cycles after that.
  gen_t [SlotCodes-1:0] reseed_read;
  logic [    SLOTS-1:0] moved_q;
  gen_t                 moved_gen_q;

  assign reseed_read = (SlotCodes * GEN_W)'(reseed_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moved_q <= '0;
      moved_gen_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        moved_q[s] <= wb_valid_i && wb_slot_i == slot_t'(s)
            && wb_reseed_gen_i != reseed_read[wb_slot_i];
      end
      moved_gen_q <= wb_reseed_gen_i;
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_arrive
    logic here;
    logic old;
    gen_t reseed;
    gen_t gen_diff;

    assign here = upd_slot == slot_t'(s);
    assign reseed = reseed_q[s];
    assign gen_diff = upd_i.gen - reseed;
    assign old = !upd_i.host && gen_diff[GEN_W-1];
    assign slot_here[s] = here;

    // The sums select each part by its own flag, and only the ahead part waits for the sign of
    // the difference. The base part needs equality alone, and the host part no compare.
    assign slot_base[s] = !upd_i.host && upd_i.gen == reseed;
    assign slot_ahead[s] = !upd_i.host && upd_i.gen != reseed && !gen_diff[GEN_W-1];

    for (genvar g = 0; g < G; g++) begin : g_group
      if (g == GrpCodeSl || g == GrpCarrSl) begin : g_slew_write
        assign slot_write[s][g] = here && upd_write[g] && !old;
      end else begin : g_record_write
        assign slot_write[s][g] = here && upd_write[g];
      end
    end

    assign slot_dropped[s] = here && old && (upd_write[GrpCodeSl] || upd_write[GrpCarrSl]);
    assign dropped_d[s] = slot_dropped[s] || wb_drop[SlewCode][s] || wb_drop[SlewCarr][s]
        || (dropped_q[s] && head_slot_i != slot_t'(s));
  end

  assign dropped_read = SlotCodes'(dropped_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= '0;
    end else begin
      dropped_q <= dropped_d;
    end
  end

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
  logic        [        G-1:0] s2_drop;
  logic        [        G-1:0] s2_apply;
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

  // slew sums of both kinds, one module each
  slew_wait_t [SlewKinds-1:0] rd_slew;

  assign rd_slew  = rd_slew_i;
  assign wb_drop  = wb_drop_i;
  assign wb_empty = wb_empty_i;

  for (genvar k = 0; k < SlewKinds; k++) begin : g_slew
    localparam int unsigned Group = k == SlewCode ? GrpCodeSl : GrpCarrSl;

    assign slew_write_o[k] = upd_write[Group];
    assign s1_current_o[k] = tag_read[s1_q.slot][Group] == s1_q.tag[Group];
    assign s2_pending_o[k] = s2_q.pending[Group];
    assign take_o[k] = s2_clear[Group];
    assign s2_slew_o[k] = s2_slew_q[k];
    assign rest_writes_o[k] = tag_read[s2_q.slot][Group] - s2_q.tag[Group];

    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      assign slot_write_o[k][s]   = slot_write[s][Group];
      assign slew_pending_o[k][s] = pending_q[s][Group];
    end
  end

  // the slew values go from the port straight to the sums
  logic unused_slew_values;
  assign unused_slew_values = ^{upd_i.code_slew, upd_i.carr_slew};

  assign upd_slot_o = upd_slot;
  assign slot_here_o = slot_here;
  assign slot_base_o = slot_base;
  assign slot_ahead_o = slot_ahead;
  assign reseed_o = reseed_q;
  assign moved_o = moved_q;
  assign moved_gen_o = moved_gen_q;
  assign s1_slot_o = s1_q.slot;
  assign s2_slot_o = s2_q.slot;

  // the take and the write-back drop never meet in one slot
  `CSH_ASSERT(WriteBackApartFromTake, wb_valid_i |-> wb_slot_i != s2_q.slot, clk_i, rst_ni)
  `CSH_ASSERT(DropApartFromTake, !moved_q[s2_q.slot], clk_i, rst_ni)
  `CSH_ASSERT(DropBeforeHead, !moved_q[head_slot_i], clk_i, rst_ni)

  // stage 1
  index_t s1_index_q;
  index_t s1_next_index_q;
  upd_freq_t s1_freq_q;
  slew_wait_t [SlewKinds-1:0] s1_slew_q;
  logic s1_dropped_q;
  upd_status_t s1_status_q;
  upd_intctl_t s1_intctl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s1_index_q <= '0;
      s1_next_index_q <= '0;
      s1_freq_q <= '0;
      s1_slew_q <= '0;
      s1_dropped_q <= 1'b0;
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
      s1_next_index_q <= index_next(head_index_i);
      s1_freq_q <= rd_freq;
      s1_slew_q <= rd_slew;
      s1_dropped_q <= dropped_read[head_slot_i];
      s1_status_q <= rd_status;
      s1_intctl_q <= rd_intctl;
    end
  end

  // low halves of the slew sums
  localparam int unsigned SlewHalf = SLEW_W / 2;

  logic [SlewKinds-1:0][SlewHalf:0] s1_both_lo;

  carry_save_t [SlewKinds-1:0] s1_loop;

  for (genvar k = 0; k < SlewKinds; k++) begin : g_slew_s1
    carry_save_t both;

    assign s1_loop[k] = add4(
        s1_slew_q[k].base.partial,
        s1_slew_q[k].base.carry,
        s1_slew_q[k].ahead.partial,
        s1_slew_q[k].ahead.carry
    );
    assign both = add4(
        s1_slew_q[k].host.partial, s1_slew_q[k].host.carry, s1_loop[k].partial, s1_loop[k].carry
    );
    assign s1_both_lo[k] = {1'b0, both.partial[SlewHalf-1:0]} + {1'b0, both.carry[SlewHalf-1:0]};

    `CSH_ASSERT(LoopCurrentAtPass, (s1_slew_q[k].base.count == '0 || !gen_older(
                s1_slew_q[k].base_gen, reseed_gen_i
                )) && (s1_slew_q[k].ahead.count == '0 || !gen_older(
                s1_slew_q[k].ahead_gen, reseed_gen_i)), clk_i, rst_ni)
  end

  // apply index and generation against the pass, decided in stage 1 for stage 2
  index_t [G-1:0] s1_apply;
  logic   [G-1:0] s1_due;
  logic   [G-1:0] s1_past;
  logic   [G-1:0] s1_older;

  assign s1_apply[GrpFreq]   = s1_freq_q.meta.apply_index;
  assign s1_apply[GrpCodeSl] = s1_slew_q[SlewCode].apply_index;
  assign s1_apply[GrpCarrSl] = s1_slew_q[SlewCarr].apply_index;
  assign s1_apply[GrpStatus] = s1_status_q.meta.apply_index;
  assign s1_apply[GrpIntCtl] = s1_intctl_q.meta.apply_index;

  for (genvar g = 0; g < G; g++) begin : g_when
    // A waiting loop part is never old here, because the update port and the write-back judge
    // every loop slew against the reseed generation this pass reads.
    if (g == GrpCodeSl || g == GrpCarrSl) begin : g_slew_older
      assign s1_older[g] = 1'b0;
    end else begin : g_record_older
      gen_t gen;
      gen_t gen_diff;
      assign gen = g == GrpFreq ? s1_freq_q.meta.gen
          : g == GrpStatus ? s1_status_q.meta.gen : s1_intctl_q.meta.gen;
      assign gen_diff = gen - reseed_gen_i;
      assign s1_older[g] = gen_diff[GEN_W-1];
    end

    // Integration control is compared with r + 1, formed at the head, because it acts at the
    // epoch after the pass. It waits for an epoch anyway, so it is never late.
    if (g == GrpIntCtl) begin : g_epoch_due
      assign s1_due[g]  = !index_before(s1_next_index_q, s1_apply[g]);
      assign s1_past[g] = 1'b0;
    end else begin : g_pass_due
      logic early;
      assign early = index_before(s1_index_q, s1_apply[g]);
      assign s1_due[g] = !early;
      assign s1_past[g] = !early && s1_index_q != s1_apply[g];
    end
  end

  // Code periods of the active bank shorter than MinPeriod samples, at a record's code word and,
  // for a pass that slews, at that word or the running one plus the largest slew step. As at the
  // commit check, chips * 2^32 + (256 - MinPeriod) * rate < 256 * rate, which for 255 needs no
  // adder beyond the carry of the slew step.
  localparam int unsigned MinPeriodLog2 = 8;
  localparam int unsigned Spare = (1 << MinPeriodLog2) - MinPeriod;
  localparam int unsigned ScaledW = CHIP_W + 2 + NCO_W + MinPeriodLog2;
  localparam logic [NCO_W:0] SlewStep = (NCO_W + 1)'(1) << SLEW_EXTRA_MAX_LOG2;

  function automatic logic period_short(logic [CHIP_W-1:0] len_m1, logic [NCO_W:0] rate);
    logic [ScaledW-1:0] chips;
    chips = ScaledW'({1'b0, len_m1} + (CHIP_W + 1)'(1));
    return (chips << NCO_W) + ScaledW'(Spare) * ScaledW'(rate) < ScaledW'(rate) << MinPeriodLog2;
  endfunction

  logic s1_word_short;
  logic s1_word_slew_short;
  logic s1_run_slew_short;

  assign s1_word_short = period_short(len_m1_i, {1'b0, s1_freq_q.code_freq});
  assign s1_word_slew_short = period_short(len_m1_i, {1'b0, s1_freq_q.code_freq} + SlewStep);
  assign s1_run_slew_short = period_short(len_m1_i, {1'b0, code_freq_i} + SlewStep);

  // stage 2
  logic                                    s2_word_short_q;
  logic                                    s2_word_slew_short_q;
  logic                                    s2_run_slew_short_q;
  logic                                    s2_slewing_q;
  logic                                    s2_running_q;
  upd_freq_t                               s2_freq_q;
  upd_status_t                             s2_status_q;
  upd_intctl_t                             s2_intctl_q;
  logic        [        G-1:0]             s2_due_q;
  logic        [        G-1:0]             s2_past_q;
  logic        [        G-1:0]             s2_older_q;
  logic        [SlewKinds-1:0][SlewHalf:0] s2_both_lo_q;
  logic                                    s2_dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q <= '0;
      s2_freq_q <= '0;
      s2_slew_q <= '0;
      s2_both_lo_q <= '0;
      s2_dropped_q <= 1'b0;
      s2_status_q <= '0;
      s2_intctl_q <= '0;
      s2_due_q <= '0;
      s2_past_q <= '0;
      s2_older_q <= '0;
      s2_word_short_q <= 1'b0;
      s2_word_slew_short_q <= 1'b0;
      s2_run_slew_short_q <= 1'b0;
      s2_slewing_q <= 1'b0;
      s2_running_q <= 1'b0;
    end else begin
      s2_word_short_q <= s1_word_short;
      s2_word_slew_short_q <= s1_word_slew_short;
      s2_run_slew_short_q <= s1_run_slew_short;
      s2_slewing_q <= slewing_i;
      s2_running_q <= running_early_i;
      s2_q <= s1_q;
      s2_freq_q <= s1_freq_q;
      s2_slew_q <= s1_slew_q;
      s2_both_lo_q <= s1_both_lo;
      s2_dropped_q <= s1_dropped_q;
      s2_status_q <= s1_status_q;
      s2_intctl_q <= s1_intctl_q;
      s2_due_q <= s1_due;
      s2_past_q <= s1_past;
      s2_older_q <= s1_older;
    end
  end

  // decisions
  logic [G-1:0] s2_host;
  logic [G-1:0] s2_keep;
  logic [G-1:0] s2_late;
  logic         s2_intctl_ready;

  assign s2_host[GrpFreq]   = s2_freq_q.meta.host;
  assign s2_host[GrpCodeSl] = s2_slew_q[SlewCode].host.count != '0;
  assign s2_host[GrpCarrSl] = s2_slew_q[SlewCarr].host.count != '0;
  assign s2_host[GrpStatus] = s2_status_q.meta.host;
  assign s2_host[GrpIntCtl] = s2_intctl_q.meta.host;

  // The running decode is taken from stage 1, so that the take reaches the sums from registers.
  `CSH_ASSERT(RunningDecodedEarly, s2_running_q == running_i, clk_i, rst_ni)

  for (genvar g = 0; g < G; g++) begin : g_decide
    assign s2_drop[g]  = s2_q.pending[g] && (!s2_running_q || (!s2_host[g] && s2_older_q[g]));
    assign s2_keep[g]  = s2_q.pending[g] && !s2_drop[g];
    assign s2_apply[g] = s2_keep[g] && s2_due_q[g];
    assign s2_late[g]  = s2_keep[g] && s2_q.unseen[g] && s2_past_q[g];
    assign s2_clear[g] = (s2_q.pending[g] && !s2_keep[g]) || (g != GrpIntCtl && s2_apply[g]);
  end

  assign s2_intctl_ready = s2_apply[GrpIntCtl];

  // refusals
  // A code word is refused when its period is short, or when it is short at the largest slew
  // step while a positive remainder drains or a code slew sum that is not negative applies here.
  // Such a sum is refused when the period at the word in force after that, plus the largest slew
  // step, is short. A refused record is taken as if applied.
  upd_slew_t [SlewKinds-1:0] s2_slew;
  logic                      s2_code_ahead;
  logic                      s2_word_due;
  logic                      s2_word_refused;
  logic                      s2_slew_refused;
  upd_freq_t                 s2_freq_used;

  assign s2_code_ahead = s2_apply[GrpCodeSl] && !s2_slew[SlewCode].slew[SLEW_W-1];
  assign s2_word_due = s2_apply[GrpFreq] && s2_freq_q.code_freq_vld;
  assign s2_word_refused = s2_word_due && (s2_word_short_q
      || ((s2_slewing_q || s2_code_ahead) && s2_word_slew_short_q));
  assign s2_slew_refused = s2_code_ahead
      && (s2_word_due && !s2_word_refused ? s2_word_slew_short_q : s2_run_slew_short_q);

  always_comb begin
    s2_freq_used = s2_freq_q;
    if (s2_word_refused) begin
      s2_freq_used.code_freq_vld = 1'b0;
    end
  end

  // high halves of the slew sums

  for (genvar k = 0; k < SlewKinds; k++) begin : g_slew_hi
    carry_save_t                loop;
    carry_save_t                both;
    logic        [SlewHalf-1:0] both_high;

    assign loop = add4(
        s2_slew_q[k].base.partial,
        s2_slew_q[k].base.carry,
        s2_slew_q[k].ahead.partial,
        s2_slew_q[k].ahead.carry
    );
    assign both = add4(
        s2_slew_q[k].host.partial, s2_slew_q[k].host.carry, loop.partial, loop.carry
    );
    assign both_high = both.partial[SLEW_W-1:SlewHalf] + both.carry[SLEW_W-1:SlewHalf]
                     + SlewHalf'(s2_both_lo_q[k][SlewHalf]);
    assign s2_slew[k] = '{
            slew: {both_high, s2_both_lo_q[k][SlewHalf-1:0]},
            count: s2_slew_q[k].host.count + s2_slew_q[k].base.count + s2_slew_q[k].ahead.count
        };
  end

  // stage 3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outcome_o <= '0;
    end else begin
      outcome_o <= '{
          freq_apply: s2_apply[GrpFreq],
          freq: s2_freq_used,
          code_slew_apply: s2_apply[GrpCodeSl] && !s2_slew_refused,
          code_slew: s2_slew[SlewCode],
          carr_slew_apply: s2_apply[GrpCarrSl],
          carr_slew: s2_slew[SlewCarr],
          status_apply: s2_apply[GrpStatus],
          status: s2_status_q,
          intctl_ready: s2_intctl_ready,
          intctl: s2_intctl_q,
          discarded: |s2_drop || s2_dropped_q,
          late: |s2_late,
          refused: s2_word_refused || s2_slew_refused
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

    // a write-back that drops a sum's only part ends it
    for (int s = 0; s < SLOTS; s++) begin
      if (wb_empty[SlewCode][s]) begin
        pending_d[s][GrpCodeSl] = 1'b0;
      end
      if (wb_empty[SlewCarr][s]) begin
        pending_d[s][GrpCarrSl] = 1'b0;
      end
    end

    for (int s = 0; s < SLOTS; s++) begin
      for (int g = 0; g < G; g++) begin
        if (slot_write[s][g]) begin
          pending_d[s][g] = 1'b1;
          unseen_d[s][g] = 1'b1;
          tag_d[s][g] = tag_q[s][g] + tag_t'(1);
        end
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

  `CSH_ASSERT(ReseedCopyMatches, reseed_gen_i == reseed_q[s1_q.slot], clk_i, rst_ni)
  `CSH_ASSERT(UpdateForThisLane, upd_valid_i |-> 32'(chan_t'(upd_i.chan - LaneBase)) < SLOTS,
              clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(UpdateValidKnown, upd_valid_i, clk_i, rst_ni)
  `CSH_ASSERT(
      TakeOnlyPending,
      intctl_take_i && tag_q[take_slot][GrpIntCtl] == take_tag |-> pending_q[take_slot][GrpIntCtl],
      clk_i, rst_ni)
  `CSH_ASSERT_STATIC(TakeAfterDecision, TakeStage > 3)
  `CSH_ASSERT_STATIC(MinPeriodInRange, MinPeriod >= 1 && MinPeriod <= (1 << MinPeriodLog2))
  `CSH_ASSERT_STATIC(TagOutlastsTake, 2 ** UPD_TAG_W > TakeStage)

endmodule
