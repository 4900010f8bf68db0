`include "csh_assert.svh"

module csh_dump_intctl
  import csh_pkg::*;
  import csh_dump_mgr_pkg::*;
#(
    parameter  int unsigned NumChannels = 84,
    localparam int unsigned ChanAddrW   = $clog2(NumChannels)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    accept_i,
    input  dump_t                   taken_i,
    input  logic                    t0_valid_i,
    output logic    [ChanAddrW-1:0] cfg_raddr_o,
    input  intcfg_t                 cfg_i,
    input  logic                    sync_valid_i,
    input  sync_result_t            sync_i,
    output logic                    upd_valid_o,
    output update_t                 upd_o,
    input  logic                    upd_ready_i,
    output logic                    post_o,
    output logic                    replace_o
);

  localparam int unsigned OrderDepth = 2 ** ChanAddrW;
  localparam int unsigned PeriodCountW = 32;
  localparam int unsigned ResidueW = 5;
  localparam int unsigned PartialW = 9;
  localparam int unsigned SumW = 10;
  localparam int unsigned TableRows = 2 ** PERIODS_W;

  // what the lane is known to run, from the last start or post of this generation
  typedef struct packed {
    logic                 known;
    gen_t                 gen;
    logic [PERIODS_W-1:0] periods_m1;
    logic [PERIODS_W-1:0] phase;
  } posted_t;

  typedef struct packed {
    chan_t                chan;
    gen_t                 gen;
    index_t               apply_index;
    logic                 periods_vld;
    logic [PERIODS_W-1:0] periods;
    logic                 sec_vld;
    logic [SEC_IDX_W-1:0] sec_index;
  } intctl_rec_t;

  typedef logic [PeriodCountW-1:0][ResidueW-1:0] weights_t;

  // weight of bit b of the period count is 2^b mod n
  function automatic weights_t [TableRows-1:0] residue_table();
    weights_t [TableRows-1:0] table_value;
    int unsigned residue;
    table_value = '0;
    for (int unsigned n = 1; n <= MAX_PERIODS; n++) begin
      residue = 1 % n;
      for (int unsigned b = 0; b < PeriodCountW; b++) begin
        table_value[n][b] = ResidueW'(residue);
        residue = (2 * residue) % n;
      end
    end
    return table_value;
  endfunction

  localparam weights_t [TableRows-1:0] ResidueTable = residue_table();

  // integration control, stage 0
  chan_t t0_chan_q;
  gen_t t0_gen_q;
  index_t t0_index_q;
  logic [DUMP_LEN_W-1:0] t0_samples_q;
  logic [PeriodCountW-1:0] t0_period_q;
  logic t0_first_q;

  // taken in every cycle and qualified by t0_valid_i, as in the synchronization pipeline
  always_ff @(posedge clk_i) begin
    t0_chan_q <= taken_i.chan;
    t0_gen_q <= taken_i.gen;
    t0_index_q <= taken_i.index;
    t0_samples_q <= taken_i.samples;
    t0_period_q <= taken_i.period_count;
    t0_first_q <= taken_i.flags.first;
  end

  // configuration read and apply index
  intcfg_t t0_cfg;
  logic [DUMP_LEN_W-1:0] t0_half;
  logic [8:0] t0_lead;

  assign cfg_raddr_o = ChanAddrW'(t0_chan_q);
  assign t0_cfg = cfg_i;
  assign t0_half = t0_samples_q >> 1;

  // apply one to T_APPLY rounds after the epoch, and before the next epoch of a one-period integration
  always_comb begin
    if (t0_half == '0) begin
      t0_lead = 9'd1;
    end else if (t0_half > DUMP_LEN_W'(T_APPLY)) begin
      t0_lead = 9'(T_APPLY);
    end else begin
      t0_lead = t0_half[8:0];
    end
  end

  logic t1_valid_q;
  chan_t t1_chan_q;
  gen_t t1_gen_q;
  index_t t1_apply_q;
  logic [PeriodCountW-1:0] t1_period_q;
  logic t1_first_q;
  intcfg_t t1_cfg_q;
  logic [PERIODS_W-1:0] t1_periods_q;
  weights_t t1_weights_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
    end else begin
      t1_valid_q <= t0_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t0_valid_i) begin
      t1_chan_q <= t0_chan_q;
      t1_gen_q <= t0_gen_q;
      t1_apply_q <= t0_index_q + INDEX_W'(t0_lead);
      t1_period_q <= t0_period_q;
      t1_first_q <= t0_first_q;
      t1_cfg_q <= t0_cfg;
      t1_periods_q <= t0_cfg.periods_m1 + 1'b1;
      t1_weights_q <= ResidueTable[t0_cfg.periods_m1+1'b1];
    end
  end

  // period count modulo N, weighted bit sums
  logic [PartialW-1:0] t1_low_sum;
  logic [PartialW-1:0] t1_high_sum;

  localparam int unsigned HalfBits = PeriodCountW / 2;

  // sixteen weights added as a balanced tree of pairs, so no carry chain runs through them all
  function automatic logic [PartialW-1:0] weighted_sum(logic [HalfBits-1:0] bits,
                                                       logic [HalfBits-1:0][ResidueW-1:0] weights);
    logic [HalfBits-1:0][PartialW-1:0] terms;
    for (int unsigned b = 0; b < HalfBits; b++) begin
      terms[b] = bits[b] ? PartialW'(weights[b]) : '0;
    end
    for (int unsigned width = HalfBits / 2; width >= 1; width = width / 2) begin
      for (int unsigned k = 0; k < width; k++) begin
        terms[k] = terms[2*k] + terms[2*k+1];
      end
    end
    return terms[0];
  endfunction

  assign t1_low_sum = weighted_sum(t1_period_q[HalfBits-1:0], t1_weights_q[HalfBits-1:0]);
  assign t1_high_sum = weighted_sum(
      t1_period_q[PeriodCountW-1:HalfBits], t1_weights_q[PeriodCountW-1:HalfBits]
  );

  logic t2_valid_q;
  chan_t t2_chan_q;
  gen_t t2_gen_q;
  index_t t2_apply_q;
  logic t2_first_q;
  intcfg_t t2_cfg_q;
  logic [PERIODS_W-1:0] t2_periods_q;
  logic [PartialW-1:0] t2_low_sum_q;
  logic [PartialW-1:0] t2_high_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_valid_q <= 1'b0;
    end else begin
      t2_valid_q <= t1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t1_valid_q) begin
      t2_chan_q <= t1_chan_q;
      t2_gen_q <= t1_gen_q;
      t2_apply_q <= t1_apply_q;
      t2_first_q <= t1_first_q;
      t2_cfg_q <= t1_cfg_q;
      t2_periods_q <= t1_periods_q;
      t2_low_sum_q <= t1_low_sum;
      t2_high_sum_q <= t1_high_sum;
    end
  end

  // every weight is below n, so the sum is below 32 * n and five conditional subtractions reduce it
  function automatic logic [SumW-1:0] reduce_steps(
      logic [SumW-1:0] value, logic [PERIODS_W-1:0] periods, int unsigned top, int unsigned bottom);
    logic [SumW+PERIODS_W-1:0] remainder;
    logic [SumW+PERIODS_W-1:0] multiple;
    remainder = (SumW + PERIODS_W)'(value);
    for (int k = top; k >= int'(bottom); k--) begin
      multiple = (SumW + PERIODS_W)'(periods) << k;
      if (remainder >= multiple) begin
        remainder = remainder - multiple;
      end
    end
    return remainder[SumW-1:0];
  endfunction

  // the sum and the first subtraction, then two subtractions in each of the next two stages
  logic [SumW-1:0] t2_sum;

  assign t2_sum = SumW'(t2_low_sum_q) + SumW'(t2_high_sum_q);

  logic t3_valid_q;
  chan_t t3_chan_q;
  gen_t t3_gen_q;
  index_t t3_apply_q;
  logic t3_first_q;
  intcfg_t t3_cfg_q;
  logic [PERIODS_W-1:0] t3_periods_q;
  logic [SumW-1:0] t3_partial_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t3_valid_q <= 1'b0;
    end else begin
      t3_valid_q <= t2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t2_valid_q) begin
      t3_chan_q <= t2_chan_q;
      t3_gen_q <= t2_gen_q;
      t3_apply_q <= t2_apply_q;
      t3_first_q <= t2_first_q;
      t3_cfg_q <= t2_cfg_q;
      t3_periods_q <= t2_periods_q;
      t3_partial_q <= reduce_steps(t2_sum, t2_periods_q, 4, 4);
    end
  end

  logic t4_valid_q;
  chan_t t4_chan_q;
  gen_t t4_gen_q;
  index_t t4_apply_q;
  logic t4_first_q;
  intcfg_t t4_cfg_q;
  logic [PERIODS_W-1:0] t4_periods_q;
  logic [SumW-1:0] t4_partial_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t4_valid_q <= 1'b0;
    end else begin
      t4_valid_q <= t3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t3_valid_q) begin
      t4_chan_q <= t3_chan_q;
      t4_gen_q <= t3_gen_q;
      t4_apply_q <= t3_apply_q;
      t4_first_q <= t3_first_q;
      t4_cfg_q <= t3_cfg_q;
      t4_periods_q <= t3_periods_q;
      t4_partial_q <= reduce_steps(t3_partial_q, t3_periods_q, 3, 2);
    end
  end

  logic t5_valid_q;
  chan_t t5_chan_q;
  gen_t t5_gen_q;
  index_t t5_apply_q;
  logic t5_first_q;
  intcfg_t t5_cfg_q;
  logic [ResidueW-1:0] t5_residue_q;
  logic [SumW-1:0] t4_residue;

  assign t4_residue = reduce_steps(t4_partial_q, t4_periods_q, 1, 0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t5_valid_q <= 1'b0;
    end else begin
      t5_valid_q <= t4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t4_valid_q) begin
      t5_chan_q <= t4_chan_q;
      t5_gen_q <= t4_gen_q;
      t5_apply_q <= t4_apply_q;
      t5_first_q <= t4_first_q;
      t5_cfg_q <= t4_cfg_q;
      t5_residue_q <= t4_residue[ResidueW-1:0];
    end
  end

  // decide and post
  posted_t posted_rdata;
  posted_t current;
  posted_t posted_next;
  logic target_known;
  logic want_one;
  logic want_target;
  logic [PERIODS_W-1:0] before_phase;
  logic post;
  intctl_rec_t post_rec;

  csh_regfile #(
      .Depth        (NumChannels),
      .Width        ($bits(posted_t)),
      .ReadPorts    (1),
      .ResetContents(1'b1)
  ) u_posted (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (t5_valid_q),
      .waddr_i(ChanAddrW'(t5_chan_q)),
      .wdata_i(posted_next),
      .raddr_i(ChanAddrW'(t4_chan_q)),
      .rdata_o(posted_rdata)
  );

  // The state is read a stage early, so that the last stage starts from a register. No write
  // can fall between the read and its use, because dumps of one channel are six cycles apart.
  posted_t t5_posted_q;

  always_ff @(posedge clk_i) begin
    if (t4_valid_q) begin
      t5_posted_q <= posted_rdata;
    end
  end

  always_comb begin
    current = t5_posted_q;
    if (t5_first_q) begin
      current.known = 1'b1;
      current.periods_m1 = '0;
      current.phase = '0;
    end else if (t5_posted_q.gen != t5_gen_q) begin
      current.known = 1'b0;
    end
    current.gen = t5_gen_q;
  end

  // With synchronization on, a channel runs one-period integrations until it is synced and
  // then the configured length, started where a secondary code or bit cycle begins. A synced
  // channel that verifies its sync runs one-period integrations for one cycle.
  logic [PERIODS_W-1:0] target_periods_m1;
  logic [PERIODS_W-1:0] target_phase;
  logic aligned_here;

  always_comb begin
    target_periods_m1 = t5_cfg_q.periods_m1;
    target_phase = t5_cfg_q.phase;
    aligned_here = t5_residue_q == before_phase;
    if (sync_i.on) begin
      target_periods_m1 = sync_i.synced && !sync_i.verify ? t5_cfg_q.periods_m1 : '0;
      target_phase = '0;
      aligned_here = sync_i.cycle_end;
    end
  end

  assign target_known = current.known && current.periods_m1 == target_periods_m1 &&
      current.phase == target_phase;
  assign before_phase = t5_cfg_q.phase == '0 ? t5_cfg_q.periods_m1 : t5_cfg_q.phase - 1'b1;

  // a channel changes length only from one-period integrations, at the epoch before its phase
  always_comb begin
    want_one = 1'b0;
    want_target = 1'b0;
    if (t5_cfg_q.enable && !target_known) begin
      if (current.known && current.periods_m1 == '0) begin
        want_target = aligned_here;
      end else begin
        want_one = 1'b1;
      end
    end
  end

  assign post = t5_valid_q && (want_one || want_target || sync_i.sec_post);

  always_comb begin
    posted_next = current;
    if (want_one || want_target) begin
      posted_next.known = 1'b1;
      posted_next.periods_m1 = want_target ? target_periods_m1 : '0;
      posted_next.phase = want_target ? target_phase : '0;
    end
  end

  always_comb begin
    post_rec.chan = t5_chan_q;
    post_rec.gen = t5_gen_q;
    post_rec.apply_index = t5_apply_q;
    post_rec.periods_vld = want_one || want_target;
    post_rec.periods = want_target ? target_periods_m1 + 1'b1 : PERIODS_W'(1);
    post_rec.sec_vld = sync_i.sec_post;
    post_rec.sec_index = sync_i.sec_index;
  end

  // update queue, at most one waiting record per channel
  logic [NumChannels-1:0] waiting_q;
  logic [OrderDepth-1:0] waiting_padded;
  logic post_waiting;
  logic enqueue;
  logic replace;
  logic order_ready;
  logic order_valid;
  logic [ChanAddrW-1:0] order_head;
  logic [$clog2(OrderDepth+3):0] order_level;
  logic issue;
  logic upd_valid_q;
  intctl_rec_t intctl_head;

  // whether the channel waits is taken a stage early too, with the issue of that cycle applied
  logic t5_waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t5_waiting_q <= 1'b0;
    end else begin
      t5_waiting_q <= waiting_padded[ChanAddrW'(t4_chan_q)] &&
          !(issue && order_head == ChanAddrW'(t4_chan_q));
    end
  end

  // channels past the build's count read as not waiting
  assign waiting_padded = OrderDepth'(waiting_q);
  assign post_waiting = t5_waiting_q;
  assign enqueue = post && !post_waiting;
  assign replace = post && post_waiting;

  // A record is read out only when no post writes its channel in the same cycle, because the
  // RAM gives the old word on such a read and the newer record would be lost.
  assign issue = order_valid && (!upd_valid_q || upd_ready_i) &&
      !(post && ChanAddrW'(t5_chan_q) == order_head);

  csh_rec_fifo #(
      .Depth(OrderDepth),
      .Width(ChanAddrW)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (enqueue),
      .in_ready_o (order_ready),
      .in_data_i  (ChanAddrW'(t5_chan_q)),
      .out_valid_o(order_valid),
      .out_ready_i(issue),
      .out_data_o (order_head),
      .level_o    (order_level)
  );

  csh_ram_1r1w #(
      .Depth(NumChannels),
      .Width($bits(intctl_rec_t))
  ) u_intctl_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (post),
      .waddr_i(ChanAddrW'(t5_chan_q)),
      .wdata_i(post_rec),
      .re_i   (issue),
      .raddr_i(order_head),
      .rdata_o(intctl_head)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q   <= '0;
      upd_valid_q <= 1'b0;
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (post && ChanAddrW'(t5_chan_q) == ChanAddrW'(c)) begin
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
    upd_o.chan = intctl_head.chan;
    upd_o.gen = intctl_head.gen;
    upd_o.apply_index = intctl_head.apply_index;
    upd_o.host = 1'b0;
    upd_o.intctl_vld = intctl_head.periods_vld;
    upd_o.int_periods = intctl_head.periods_vld ? intctl_head.periods : '0;
    upd_o.sec_vld = intctl_head.sec_vld;
    upd_o.sec_index = intctl_head.sec_index;
  end

  assign upd_valid_o = upd_valid_q;

  assign post_o = post;
  assign replace_o = replace;

  logic unused;
  assign unused = ^{order_level, t4_residue[SumW-1:ResidueW], taken_i.flags, taken_i.carr_freq,
                    taken_i.code_freq, taken_i.acc};

  `CSH_ASSERT(UpdateHeld, upd_valid_o && !upd_ready_i |=> upd_valid_o && $stable(upd_o), clk_i,
              rst_ni)
  `CSH_ASSERT(PostedPeriodsLegal,
              post |-> post_rec.periods >= 1 && 32'(post_rec.periods) <= MAX_PERIODS, clk_i, rst_ni)
  `CSH_ASSERT(SyncResultInStep, t5_valid_q == sync_valid_i, clk_i, rst_ni)
  `CSH_ASSERT(ResidueBelowPeriods, t4_valid_q |-> t4_residue <= SumW'(t4_cfg_q.periods_m1), clk_i,
              rst_ni)
  `CSH_ASSERT_NEVER(OrderQueueOverflow, enqueue && !order_ready, clk_i, rst_ni)
  `CSH_ASSERT(IssueWaiting, issue |-> waiting_padded[order_head], clk_i, rst_ni)
  `CSH_ASSERT(IssuedChannelMatches, issue |=> upd_o.chan == chan_t'($past(order_head)), clk_i,
              rst_ni)
  `CSH_ASSERT(OrderHoldsWaiting, 32'(order_level) == 32'($countones(waiting_q)), clk_i, rst_ni)
  `CSH_ASSERT_NEVER(
      ChannelTwiceInFlight,
      accept_i && ((t0_valid_i && t0_chan_q == taken_i.chan) || (t1_valid_q && t1_chan_q == taken_i.chan) || (t2_valid_q && t2_chan_q == taken_i.chan) || (t3_valid_q && t3_chan_q == taken_i.chan) || (t4_valid_q && t4_chan_q == taken_i.chan)),
      clk_i, rst_ni)
  `CSH_ASSERT(EarlyWaitingBit, t5_valid_q |-> t5_waiting_q == waiting_padded[ChanAddrW'(t5_chan_q)],
              clk_i, rst_ni)
  `CSH_ASSERT_NEVER(EarlyReadMeetsWrite, t4_valid_q && t5_valid_q && t4_chan_q == t5_chan_q, clk_i,
                    rst_ni)

endmodule
