`include "csh_assert.svh"

module csh_dump_mgr
  import csh_pkg::*;
#(
    parameter int unsigned  NumLanes    = 6,
    localparam int unsigned NumChannels = NumLanes * SLOTS
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  round_t                     round_i,
    input  reg_req_t                   reg_req_i,
    output reg_rsp_t                   reg_rsp_o,
    input  logic        [NumLanes-1:0] lane_dump_valid_i,
    input  dump_t       [NumLanes-1:0] lane_dump_i,
    output logic        [NumLanes-1:0] lane_dump_ready_o,
    output logic                       dump_valid_o,
    output dump_t                      dump_o,
    input  logic                       dump_ready_i,
    output logic                       prompt_valid_o,
    output prompt_rec_t                prompt_o,
    input  logic                       prompt_ready_i,
    output logic                       upd_valid_o,
    output update_t                    upd_o,
    input  logic                       upd_ready_i,
    output logic                       irq_prompt_dropped_o
);

  localparam int unsigned LaneW = NumLanes > 1 ? $clog2(NumLanes) : 1;
  localparam int unsigned ChanAddrW = $clog2(NumChannels);
  localparam int unsigned PromptDepth = 32;
  localparam int unsigned OrderDepth = 2 ** ChanAddrW;
  localparam int unsigned HazardCycles = 6;
  localparam int unsigned HistoryDepth = HazardCycles - 1;
  localparam int unsigned MaxPeriods = 20;
  localparam int unsigned PeriodCountW = 32;
  localparam int unsigned ResidueW = 5;
  localparam int unsigned PartialW = 9;
  localparam int unsigned SumW = 10;
  localparam int unsigned MaskWords = 3;
  localparam int unsigned TableRows = 2 ** PERIODS_W;

  typedef struct packed {
    index_t                index;
    gen_t                  gen;
    logic [DUMP_LEN_W-1:0] samples;
    dump_flags_t           flags;
    chan_t                 chan;
    acc_pair_t             prompt;
    logic [31:0]           period_count;
  } prompt_entry_t;

  typedef struct packed {
    logic                 enable;
    logic [PERIODS_W-1:0] periods_m1;
    logic [PERIODS_W-1:0] phase;
  } intcfg_t;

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
    logic [PERIODS_W-1:0] periods;
  } intctl_rec_t;

  typedef logic [PeriodCountW-1:0][ResidueW-1:0] weights_t;

  // weight of bit b of the period count is 2^b mod n
  function automatic weights_t [TableRows-1:0] residue_table();
    weights_t [TableRows-1:0] table_value;
    int unsigned residue;
    table_value = '0;
    for (int unsigned n = 1; n <= MaxPeriods; n++) begin
      residue = 1 % n;
      for (int unsigned b = 0; b < PeriodCountW; b++) begin
        table_value[n][b] = ResidueW'(residue);
        residue = (2 * residue) % n;
      end
    end
    return table_value;
  endfunction

  localparam weights_t [TableRows-1:0] ResidueTable = residue_table();

  // registers
  logic prompt_enable_q;
  logic [NumChannels-1:0] prompt_mask_q;
  logic [4*32-1:0] mask_wide;
  logic [31:0] forwarded_q;
  logic [31:0] drops_q;
  logic [31:0] posts_q;
  logic [31:0] replaced_q;
  logic clear_stats;

  assign mask_wide = (4 * 32)'(prompt_mask_q);

  // round-robin collection
  logic [LaneW-1:0] pointer_q;
  logic [LaneW-1:0] grant;
  logic [NumLanes-1:0] lane_blocked;
  logic [NumLanes-1:0] lane_eligible;
  logic [2**LaneW-1:0] eligible_padded;
  logic any_valid;
  logic active_q;
  logic can_accept;
  logic accept;
  dump_t taken;
  logic t0_valid_q;
  logic [HistoryDepth-1:0] history_valid_q;
  chan_t [HistoryDepth-1:0] history_chan_q;

  // A lane whose head dump belongs to a channel forwarded in the last HazardCycles - 1 cycles
  // waits, so that the loop engine, the lock unit and the integration control never see two
  // dumps of one channel closer than HazardCycles. The register being forwarded now counts too.
  for (genvar l = 0; l < NumLanes; l++) begin : g_hazard
    always_comb begin
      lane_blocked[l] = dump_valid_o && dump_o.chan == lane_dump_i[l].chan;
      for (int unsigned h = 0; h < HazardCycles - 2; h++) begin
        if (history_valid_q[h] && history_chan_q[h] == lane_dump_i[l].chan) begin
          lane_blocked[l] = 1'b1;
        end
      end
    end
  end

  assign lane_eligible   = lane_dump_valid_i & ~lane_blocked;
  assign eligible_padded = (2 ** LaneW)'(lane_eligible);

  always_comb begin
    logic [LaneW:0] lane;
    grant = pointer_q;
    any_valid = 1'b0;
    for (int unsigned o = 0; o < NumLanes; o++) begin
      lane = (LaneW + 1)'(pointer_q) + (LaneW + 1)'(o);
      if (lane >= (LaneW + 1)'(NumLanes)) begin
        lane = lane - (LaneW + 1)'(NumLanes);
      end
      if (!any_valid && eligible_padded[lane[LaneW-1:0]]) begin
        any_valid = 1'b1;
        grant = lane[LaneW-1:0];
      end
    end
  end

  assign can_accept = !dump_valid_o || dump_ready_i;
  // nothing is taken from a lane until the first cycle after reset
  assign accept = active_q && can_accept && any_valid;
  always_comb begin
    taken = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (grant == LaneW'(l)) begin
        taken = lane_dump_i[l];
      end
    end
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_ready
    assign lane_dump_ready_o[l] = accept && grant == LaneW'(l);

    `CSH_ASSERT(LaneDumpHeld,
                lane_dump_valid_i[l] && !lane_dump_ready_o[l] |=> lane_dump_valid_i[l] && $stable(
                    lane_dump_i[l]
                ),
                clk_i, rst_ni)
  end

  // channels forwarded in the last cycles, newest first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_valid_q <= '0;
    end else begin
      history_valid_q <= {history_valid_q[HistoryDepth-2:0], dump_valid_o && dump_ready_i};
    end
  end

  always_ff @(posedge clk_i) begin
    history_chan_q <= {history_chan_q[HistoryDepth-2:0], dump_o.chan};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      pointer_q <= '0;
      dump_valid_o <= 1'b0;
    end else begin
      active_q <= 1'b1;
      if (accept) begin
        pointer_q <= 32'(grant) == NumLanes - 1 ? '0 : grant + 1'b1;
      end
      if (can_accept) begin
        dump_valid_o <= accept;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      dump_o <= taken;
    end
  end

  // prompt records
  logic prompt_pending_q;
  prompt_entry_t prompt_pending_entry_q;
  logic prompt_fifo_ready;
  logic prompt_fifo_valid;
  prompt_entry_t prompt_head;
  logic [$clog2(PromptDepth+3):0] prompt_level;
  logic prompt_drop;

  // The record is formed from the output register in the cycle after the take, because the
  // mask lookup behind the lane arbitration does not fit in the take cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prompt_pending_q <= 1'b0;
    end else begin
      prompt_pending_q <= t0_valid_q && prompt_enable_q && mask_wide[dump_o.chan];
    end
  end

  always_ff @(posedge clk_i) begin
    if (t0_valid_q) begin
      prompt_pending_entry_q.index <= dump_o.index;
      prompt_pending_entry_q.gen <= dump_o.gen;
      prompt_pending_entry_q.samples <= dump_o.samples;
      prompt_pending_entry_q.flags <= dump_o.flags;
      prompt_pending_entry_q.chan <= dump_o.chan;
      prompt_pending_entry_q.prompt <= dump_o.acc[TapP];
      prompt_pending_entry_q.period_count <= dump_o.period_count;
    end
  end

  assign prompt_drop = prompt_pending_q && !prompt_fifo_ready;

  csh_rec_fifo #(
      .Depth(PromptDepth),
      .Width($bits(prompt_entry_t))
  ) u_prompt_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (prompt_pending_q),
      .in_ready_o (prompt_fifo_ready),
      .in_data_i  (prompt_pending_entry_q),
      .out_valid_o(prompt_fifo_valid),
      .out_ready_i(prompt_ready_i),
      .out_data_o (prompt_head),
      .level_o    (prompt_level)
  );

  always_comb begin
    prompt_o = '0;
    prompt_o.index = prompt_head.index;
    prompt_o.gen = prompt_head.gen;
    prompt_o.rtype = RecPrompt;
    prompt_o.samples = prompt_head.samples;
    prompt_o.flags = prompt_head.flags;
    prompt_o.chan = prompt_head.chan;
    prompt_o.p_i = prompt_head.prompt.i;
    prompt_o.p_q = prompt_head.prompt.q;
    prompt_o.period_count = prompt_head.period_count;
  end

  assign prompt_valid_o = prompt_fifo_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_prompt_dropped_o <= 1'b0;
    end else begin
      irq_prompt_dropped_o <= prompt_drop;
    end
  end

  // integration control, stage 0
  chan_t t0_chan_q;
  gen_t t0_gen_q;
  index_t t0_index_q;
  logic [DUMP_LEN_W-1:0] t0_samples_q;
  logic [PeriodCountW-1:0] t0_period_q;
  logic t0_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t0_valid_q <= 1'b0;
    end else begin
      t0_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      t0_chan_q <= taken.chan;
      t0_gen_q <= taken.gen;
      t0_index_q <= taken.index;
      t0_samples_q <= taken.samples;
      t0_period_q <= taken.period_count;
      t0_first_q <= taken.flags.first;
    end
  end

  // configuration read and apply index
  logic [1:0][ChanAddrW-1:0] cfg_raddr;
  logic [1:0][$bits(intcfg_t)-1:0] cfg_rdata;
  intcfg_t t0_cfg;
  logic [DUMP_LEN_W-1:0] t0_half;
  logic [8:0] t0_lead;

  assign t0_cfg  = intcfg_t'(cfg_rdata[0]);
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
      t1_valid_q <= t0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t0_valid_q) begin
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

  assign target_known = current.known && current.periods_m1 == t5_cfg_q.periods_m1 &&
      current.phase == t5_cfg_q.phase;
  assign before_phase = t5_cfg_q.phase == '0 ? t5_cfg_q.periods_m1 : t5_cfg_q.phase - 1'b1;

  // a channel changes length only from one-period integrations, at the epoch before its phase
  always_comb begin
    want_one = 1'b0;
    want_target = 1'b0;
    if (t5_cfg_q.enable && !target_known) begin
      if (current.known && current.periods_m1 == '0) begin
        want_target = t5_residue_q == before_phase;
      end else begin
        want_one = 1'b1;
      end
    end
  end

  assign post = t5_valid_q && (want_one || want_target);

  always_comb begin
    posted_next = current;
    if (post) begin
      posted_next.known = 1'b1;
      posted_next.periods_m1 = want_target ? t5_cfg_q.periods_m1 : '0;
      posted_next.phase = want_target ? t5_cfg_q.phase : '0;
    end
  end

  always_comb begin
    post_rec.chan = t5_chan_q;
    post_rec.gen = t5_gen_q;
    post_rec.apply_index = t5_apply_q;
    post_rec.periods = want_target ? t5_cfg_q.periods_m1 + 1'b1 : PERIODS_W'(1);
  end

  // update queue, at most one waiting record per channel
  logic [NumChannels-1:0] waiting_q;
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
      t5_waiting_q <= waiting_q[ChanAddrW'(t4_chan_q)] &&
          !(issue && order_head == ChanAddrW'(t4_chan_q));
    end
  end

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
    upd_o.intctl_vld = 1'b1;
    upd_o.int_periods = intctl_head.periods;
  end

  assign upd_valid_o = upd_valid_q;

  // register access
  localparam logic [11:0] OffCtrl = 12'h000;
  localparam logic [11:0] OffStatus = 12'h004;
  localparam logic [11:0] OffForwarded = 12'h008;
  localparam logic [11:0] OffDrops = 12'h00C;
  localparam logic [11:0] OffPosts = 12'h010;
  localparam logic [11:0] OffReplaced = 12'h014;
  localparam logic [11:0] OffMask = 12'h020;
  localparam logic [11:0] OffIntcfg = 12'h100;

  logic [11:0] offset;
  logic access;
  logic [31:0] write_mask;
  logic [31:0] ctrl_written;
  logic [31:0] mask_word;
  logic [31:0] mask_written;
  logic [1:0] mask_index;
  logic mask_hit;
  logic [11:0] intcfg_offset;
  logic intcfg_hit;
  intcfg_t intcfg_read;
  logic [31:0] intcfg_value;
  logic [31:0] intcfg_written;
  logic intcfg_legal;
  logic write_ctrl;
  logic write_mask_word;
  logic write_intcfg;
  intcfg_t intcfg_wdata;
  reg_rsp_t rsp_d;
  reg_rsp_t rsp_q;
  reg_req_t req_q;

  // The request is registered before it is decoded, because the decode, the INTCFG merge and
  // its legality check do not fit behind the port in one cycle. The port's valid is still
  // required, so a request that the host has already dropped is not answered twice.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else begin
      req_q <= reg_req_i;
    end
  end

  assign offset = req_q.addr[11:0];
  assign access = req_q.valid && reg_req_i.valid && !rsp_q.ready;

  for (genvar b = 0; b < 4; b++) begin : g_mask
    assign write_mask[8*b+:8] = {8{req_q.wstrb[b]}};
  end

  assign ctrl_written = ({31'b0, prompt_enable_q} & ~write_mask) | (req_q.wdata & write_mask);

  assign mask_index = offset[3:2];
  assign mask_hit = offset >= OffMask && offset < OffMask + 12'(4 * MaskWords);
  assign mask_word = mask_wide[32*mask_index+:32];
  assign mask_written = (mask_word & ~write_mask) | (req_q.wdata & write_mask);

  assign intcfg_offset = offset - OffIntcfg;
  assign intcfg_hit = offset >= OffIntcfg && offset < OffIntcfg + 12'(4 * NumChannels);
  assign cfg_raddr[0] = ChanAddrW'(t0_chan_q);
  assign cfg_raddr[1] = ChanAddrW'(intcfg_offset[11:2]);
  assign intcfg_read = intcfg_t'(cfg_rdata[1]);
  assign intcfg_value = {
    15'b0, intcfg_read.enable, 3'b0, intcfg_read.phase, 3'b0, intcfg_read.periods_m1 + 1'b1
  };
  assign intcfg_written = (intcfg_value & ~write_mask) | (req_q.wdata & write_mask);
  assign intcfg_legal = intcfg_written[4:0] >= 5'd1 && intcfg_written[4:0] <= 5'(MaxPeriods) &&
      intcfg_written[12:8] < intcfg_written[4:0];

  always_comb begin
    intcfg_wdata.enable = intcfg_written[16];
    intcfg_wdata.periods_m1 = intcfg_written[4:0] - 1'b1;
    intcfg_wdata.phase = intcfg_written[12:8];
  end

  always_comb begin
    rsp_d = '0;
    write_ctrl = 1'b0;
    write_mask_word = 1'b0;
    write_intcfg = 1'b0;
    if (access) begin
      rsp_d.ready = 1'b1;
      if (offset[1:0] != 2'b00) begin
        rsp_d.err = 1'b1;
      end else if (intcfg_hit) begin
        if (req_q.write) begin
          rsp_d.err = !intcfg_legal;
          write_intcfg = intcfg_legal;
        end else begin
          rsp_d.rdata = intcfg_value;
        end
      end else if (mask_hit) begin
        write_mask_word = req_q.write;
        rsp_d.rdata = req_q.write ? '0 : mask_word;
      end else begin
        unique case (offset)
          OffCtrl: begin
            write_ctrl  = req_q.write;
            rsp_d.rdata = req_q.write ? '0 : {31'b0, prompt_enable_q};
          end
          OffStatus: begin
            rsp_d.err   = req_q.write;
            rsp_d.rdata = req_q.write ? '0 : 32'(prompt_level);
          end
          OffForwarded: begin
            rsp_d.err   = req_q.write;
            rsp_d.rdata = req_q.write ? '0 : forwarded_q;
          end
          OffDrops: begin
            rsp_d.err   = req_q.write;
            rsp_d.rdata = req_q.write ? '0 : drops_q;
          end
          OffPosts: begin
            rsp_d.err   = req_q.write;
            rsp_d.rdata = req_q.write ? '0 : posts_q;
          end
          OffReplaced: begin
            rsp_d.err   = req_q.write;
            rsp_d.rdata = req_q.write ? '0 : replaced_q;
          end
          default: rsp_d.err = 1'b1;
        endcase
      end
    end
  end

  csh_regfile #(
      .Depth        (NumChannels),
      .Width        ($bits(intcfg_t)),
      .ReadPorts    (2),
      .ResetContents(1'b1)
  ) u_intcfg (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write_intcfg),
      .waddr_i(ChanAddrW'(intcfg_offset[11:2])),
      .wdata_i(intcfg_wdata),
      .raddr_i(cfg_raddr),
      .rdata_o(cfg_rdata)
  );

  assign clear_stats = write_ctrl && ctrl_written[31];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
      prompt_enable_q <= 1'b0;
      prompt_mask_q <= '1;
    end else begin
      rsp_q <= rsp_d;
      if (write_ctrl) begin
        prompt_enable_q <= ctrl_written[0];
      end
      if (write_mask_word) begin
        for (int unsigned c = 0; c < NumChannels; c++) begin
          if (c / 32 == 32'(mask_index)) begin
            prompt_mask_q[c] <= mask_written[c%32];
          end
        end
      end
    end
  end

  assign reg_rsp_o = rsp_q;

  // statistics
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forwarded_q <= '0;
      drops_q <= '0;
      posts_q <= '0;
      replaced_q <= '0;
    end else if (clear_stats) begin
      forwarded_q <= '0;
      drops_q <= '0;
      posts_q <= '0;
      replaced_q <= '0;
    end else begin
      if (dump_valid_o && dump_ready_i) begin
        forwarded_q <= forwarded_q + 1'b1;
      end
      if (prompt_drop) begin
        drops_q <= drops_q + 1'b1;
      end
      if (post) begin
        posts_q <= posts_q + 1'b1;
      end
      if (replace) begin
        replaced_q <= replaced_q + 1'b1;
      end
    end
  end

  logic unused;
  assign unused = ^{round_i, order_level, ctrl_written[30:1], intcfg_written[31:17],
                    intcfg_written[15:13], intcfg_written[7:5], intcfg_offset[1:0],
                    intcfg_offset[11:ChanAddrW+2], t4_residue[SumW-1:ResidueW],
                    req_q.addr[REG_ADDR_W-1:12]};

  `CSH_ASSERT_STATIC(ChannelsFitWidth, NumChannels <= 2 ** CHAN_W)
  `CSH_ASSERT_STATIC(MaskWordsCover, NumChannels <= 32 * MaskWords)
  `CSH_ASSERT(OneLaneTaken, $onehot0(lane_dump_ready_o), clk_i, rst_ni)
  `CSH_ASSERT(DumpHeld, dump_valid_o && !dump_ready_i |=> dump_valid_o && $stable(dump_o), clk_i,
              rst_ni)
  `CSH_ASSERT(DumpChannelInRange, dump_valid_o |-> 32'(dump_o.chan) < NumChannels, clk_i, rst_ni)
  `CSH_ASSERT(PromptHeld, prompt_valid_o && !prompt_ready_i |=> prompt_valid_o && $stable(prompt_o),
              clk_i, rst_ni)
  `CSH_ASSERT(UpdateHeld, upd_valid_o && !upd_ready_i |=> upd_valid_o && $stable(upd_o), clk_i,
              rst_ni)
  `CSH_ASSERT(DropRaisesInterrupt, prompt_drop |=> irq_prompt_dropped_o, clk_i, rst_ni)
  `CSH_ASSERT(PostedPeriodsLegal,
              post |-> post_rec.periods >= 1 && 32'(post_rec.periods) <= MaxPeriods, clk_i, rst_ni)
  `CSH_ASSERT(ResidueBelowPeriods, t4_valid_q |-> t4_residue <= SumW'(t4_cfg_q.periods_m1), clk_i,
              rst_ni)
  `CSH_ASSERT_NEVER(OrderQueueOverflow, enqueue && !order_ready, clk_i, rst_ni)
  `CSH_ASSERT(IssueWaiting, issue |-> waiting_q[order_head], clk_i, rst_ni)
  `CSH_ASSERT(IssuedChannelMatches, issue |=> upd_o.chan == chan_t'($past(order_head)), clk_i,
              rst_ni)
  `CSH_ASSERT(OrderHoldsWaiting, 32'(order_level) == 32'($countones(waiting_q)), clk_i, rst_ni)
  for (genvar h = 0; h < HistoryDepth; h++) begin : g_spacing
    `CSH_ASSERT_NEVER(
        ForwardSpacing,
        dump_valid_o && dump_ready_i && history_valid_q[h] && history_chan_q[h] == dump_o.chan,
        clk_i, rst_ni)
  end
  `CSH_ASSERT_NEVER(
      ChannelTwiceInFlight,
      accept && ((t0_valid_q && t0_chan_q == taken.chan) || (t1_valid_q && t1_chan_q == taken.chan) || (t2_valid_q && t2_chan_q == taken.chan) || (t3_valid_q && t3_chan_q == taken.chan) || (t4_valid_q && t4_chan_q == taken.chan)),
      clk_i, rst_ni)
  `CSH_ASSERT(EarlyWaitingBit, t5_valid_q |-> t5_waiting_q == waiting_q[ChanAddrW'(t5_chan_q)],
              clk_i, rst_ni)
  `CSH_ASSERT_NEVER(EarlyReadMeetsWrite, t4_valid_q && t5_valid_q && t4_chan_q == t5_chan_q, clk_i,
                    rst_ni)
  `CSH_COVER(AllLanesBusy, &lane_dump_valid_i, clk_i, rst_ni)
  `CSH_COVER(PromptDropped, prompt_drop, clk_i, rst_ni)

endmodule
