`include "csh_assert.svh"

module csh_corr_lane_fv
  import csh_pkg::*;
  import csh_corr_lane_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input round_t                   round_i,
    input logic                     commit_valid_i,
    input commit_req_t              commit_i,
    input logic                     commit_ready_o,
    input slot_status_t [SLOTS-1:0] slot_status_o
);

  // a proof tracks one free slot, a simulation every slot
`ifdef FORMAL
  localparam int unsigned Tracked = 1;
`else
  localparam int unsigned Tracked = SLOTS;
`endif

  // a pass read in cycle 0 is written back in cycle LANE_WB and its control is seen one cycle later
  localparam int unsigned HistDepth = LANE_WB + 1;

  function automatic slot_t next_slot(slot_t slot);
    return slot == slot_t'(SLOTS - 1) ? '0 : slot + 1'b1;
  endfunction

  // the slot read k cycles before one in slot `slot`, for k below SLOTS
  function automatic slot_t slot_back(slot_t slot, int k);
    logic [SLOT_W:0] back;
    back = {1'b0, slot} - (SLOT_W + 1)'(k);
    if (32'(slot) < k) begin
      back = back + (SLOT_W + 1)'(SLOTS);
    end
    return slot_t'(back);
  endfunction

  // bank contents as the interface defines them from a committed row
  function automatic lane_bank_t bank_of(chan_cfg_t cfg);
    lane_bank_t bank;
    bank.band = cfg.band;
    bank.disable_ch = cfg.disable_ch;
    bank.load_freq = cfg.load_freq;
    bank.loop_reset = cfg.loop_reset;
    bank.carr_freq = cfg.carr_freq;
    bank.code_freq = cfg.code_freq;
    bank.start_index = cfg.start_index;
    bank.start_chip = cfg.start_chip;
    bank.start_frac = cfg.start_frac;
    bank.len_m1 = cfg.code.len_m1;
    return bank;
  endfunction

  // design signals
  logic        [LANE_WB:1] pipe_valid;
  slot_t       [LANE_WB:1] pipe_slot;
  logic        [      1:0] bank_we;
  slot_t       [      1:0] bank_waddr;
  logic                    gen_wr_valid;
  codegen_wr_t             gen_wr;
  logic                    gen_req_valid;
  slot_t                   gen_req_slot;
  logic                    gen_req_bank;
  logic                    wb_valid;
  slot_t                   wb_slot;
  logic        [SLOTS-1:0] bank_sel;

  for (genvar k = 1; k <= LANE_WB; k++) begin : g_pipe
    assign pipe_valid[k] = csh_corr_lane.pipe_q[k].valid;
    assign pipe_slot[k]  = csh_corr_lane.pipe_q[k].slot;
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank_port
    assign bank_we[b]    = csh_corr_lane.u_ctrl.g_bank[b].u_bank.we_i;
    assign bank_waddr[b] = csh_corr_lane.u_ctrl.g_bank[b].u_bank.waddr_i;
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_sel
    assign bank_sel[s] = csh_corr_lane.u_ctrl.ctl_q[s].bank;
  end

  assign gen_wr_valid = csh_corr_lane.u_code_gen.wr_valid_i;
  assign gen_wr = csh_corr_lane.u_code_gen.wr_i;
  assign gen_req_valid = csh_corr_lane.u_code_gen.req_valid_i;
  assign gen_req_slot = csh_corr_lane.u_code_gen.req_i.slot;
  assign gen_req_bank = csh_corr_lane.u_code_gen.req_i.bank;
  assign wb_valid = csh_corr_lane.u_ctrl.wb_valid_i;
  assign wb_slot = csh_corr_lane.u_ctrl.wb_slot_i;

  // head reads of the last HistDepth cycles, and code generator requests
  logic  [          HistDepth:1] read_valid_q;
  slot_t [          HistDepth:1] read_slot_q;
  logic  [          HistDepth:1] read_arm_q;
  logic  [        CODEGEN_LAT:1] req_valid_q;
  slot_t [        CODEGEN_LAT:1] req_slot_q;
  logic  [HistDepth-REQ_STAGE:1] req_bank_q;
  logic                          head_arm;

  assign head_arm = slot_status_o[round_i.slot].commit_pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
      read_slot_q  <= '0;
      read_arm_q   <= '0;
      req_valid_q  <= '0;
      req_slot_q   <= '0;
      req_bank_q   <= '0;
    end else begin
      req_bank_q   <= {req_bank_q[HistDepth-REQ_STAGE-1:1], gen_req_bank};
      read_valid_q <= {read_valid_q[HistDepth-1:1], 1'b1};
      read_slot_q  <= {read_slot_q[HistDepth-1:1], round_i.slot};
      read_arm_q   <= {read_arm_q[HistDepth-1:1], head_arm};
      req_valid_q  <= {req_valid_q[CODEGEN_LAT-1:1], gen_req_valid};
      req_slot_q   <= {req_slot_q[CODEGEN_LAT-1:1], gen_req_slot};
    end
  end

  function automatic logic in_lane(slot_t slot, slot_t head, logic [HistDepth:1] valid,
                                   slot_t [HistDepth:1] slots);
    logic found;
    found = head == slot;
    for (int k = 1; k <= LANE_WB; k++) begin
      found |= valid[k] && slots[k] == slot;
    end
    return found;
  endfunction

  function automatic logic in_codegen(slot_t slot, logic valid_now, slot_t slot_now,
                                      logic [CODEGEN_LAT:1] valid, slot_t [CODEGEN_LAT:1] slots);
    logic found;
    found = valid_now && slot_now == slot;
    for (int k = 1; k <= CODEGEN_LAT; k++) begin
      found |= valid[k] && slots[k] == slot;
    end
    return found;
  endfunction

  // one operation per slot
  logic pipe_matches_reads;
  logic pipe_single;
  logic writeback_matches_read;
  logic request_matches_read;

  always_comb begin
    pipe_matches_reads = 1'b1;
    pipe_single = 1'b1;
    for (int k = 1; k <= LANE_WB; k++) begin
      pipe_matches_reads &= pipe_valid[k] == read_valid_q[k];
      pipe_matches_reads &= !pipe_valid[k] || pipe_slot[k] == read_slot_q[k];
      pipe_single &= !(pipe_valid[k] && pipe_slot[k] == round_i.slot);
      for (int j = k + 1; j <= LANE_WB; j++) begin
        pipe_single &= !(pipe_valid[k] && pipe_valid[j] && pipe_slot[k] == pipe_slot[j]);
      end
    end
  end

  assign writeback_matches_read = wb_valid == read_valid_q[LANE_WB]
      && (!wb_valid || wb_slot == read_slot_q[LANE_WB]);
  assign request_matches_read = gen_req_valid == read_valid_q[REQ_STAGE]
      && (!gen_req_valid || gen_req_slot == read_slot_q[REQ_STAGE]);

  // commit atomicity at the write ports
  logic lane_write_idle;
  logic codegen_write_idle;
  logic codegen_copy;
  logic commit_write;

  assign commit_write = commit_valid_i && commit_ready_o && commit_i.cmd == CmdCommit;

  always_comb begin
    lane_write_idle = 1'b1;
    for (int b = 0; b < 2; b++) begin
      lane_write_idle &=
          !(bank_we[b] && in_lane(bank_waddr[b], round_i.slot, read_valid_q, read_slot_q));
    end
  end

  assign codegen_write_idle = !(gen_wr_valid && (in_lane(
      gen_wr.slot, round_i.slot, read_valid_q, read_slot_q
  ) || in_codegen(
      gen_wr.slot, gen_req_valid, gen_req_slot, req_valid_q, req_slot_q
  )));

  assign codegen_copy = gen_wr_valid == (|bank_we) && (bank_we & (bank_we >> 1)) == '0
      && (!gen_wr_valid || (gen_wr.slot == commit_i.slot && commit_write
                            && bank_we[gen_wr.bank] && bank_waddr[gen_wr.bank] == gen_wr.slot
                            && gen_wr.cfg == commit_i.cfg.code));

  // tracked slots: the last commit, whether it was applied, and each flip
`ifdef FORMAL
  slot_t free_slot_q;

  always_ff @(posedge clk_i) begin
    free_slot_q <= free_slot_q;
  end
`endif

  slot_t      [Tracked-1:0] tracked;
  logic       [Tracked-1:0] last_valid_q;
  lane_bank_t [Tracked-1:0] last_bank_q;
  logic       [Tracked-1:0] applied_q;
  logic       [Tracked-1:0] sel_q;
  logic       [Tracked-1:0] wrote_q;
  logic       [Tracked-1:0] flipped;
  logic       [Tracked-1:0] flip_clean;
  logic       [Tracked-1:0] flip_armed;
  logic                     request_bank;

  // the code generator is asked for the bank that the pass leaves active
  assign request_bank = !read_valid_q[HistDepth]
      || bank_sel[read_slot_q[HistDepth]] == req_bank_q[HistDepth-REQ_STAGE];
  logic [Tracked-1:0] standby_holds_last;
  logic [Tracked-1:0] active_holds_last;

  for (genvar g = 0; g < Tracked; g++) begin : g_track
`ifdef FORMAL
    assign tracked[g] = free_slot_q;
`else
    assign tracked[g] = slot_t'(g);
`endif

    logic       committed;
    logic       written;
    logic       sel;
    logic       arm;
    lane_bank_t active;
    lane_bank_t standby;

    assign committed = commit_write && commit_i.slot == tracked[g];
    assign written = (bank_we[0] && bank_waddr[0] == tracked[g])
        || (bank_we[1] && bank_waddr[1] == tracked[g]);
    assign sel = bank_sel[tracked[g]];
    assign arm = slot_status_o[tracked[g]].commit_pending;
    assign active = sel ? csh_corr_lane.u_ctrl.g_bank[1].u_bank.mem_q[tracked[g]]
        : csh_corr_lane.u_ctrl.g_bank[0].u_bank.mem_q[tracked[g]];
    assign standby = sel ? csh_corr_lane.u_ctrl.g_bank[0].u_bank.mem_q[tracked[g]]
        : csh_corr_lane.u_ctrl.g_bank[1].u_bank.mem_q[tracked[g]];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_valid_q[g] <= 1'b0;
        applied_q[g] <= 1'b0;
        sel_q[g] <= 1'b0;
        wrote_q[g] <= 1'b0;
      end else begin
        sel_q[g]   <= sel;
        wrote_q[g] <= written;
        if (committed) begin
          last_valid_q[g] <= 1'b1;
          applied_q[g] <= 1'b0;
        end else if (flipped[g]) begin
          applied_q[g] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (committed) begin
        last_bank_q[g] <= bank_of(commit_i.cfg);
      end
    end

    // a flip is seen in the cycle after the write-back that made it
    assign flipped[g] = sel != sel_q[g];
    assign flip_clean[g] = !flipped[g] || !wrote_q[g];
    assign flip_armed[g] = !flipped[g] || (read_valid_q[HistDepth]
                                           && read_slot_q[HistDepth] == tracked[g]
                                           && read_arm_q[HistDepth]);
    assign standby_holds_last[g] = !arm || (last_valid_q[g] && standby == last_bank_q[g]);
    assign active_holds_last[g] = !applied_q[g] || active == last_bank_q[g];
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  logic open_q;
  slot_t slot_q;
  logic commit_wait_q;
  commit_req_t commit_held_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      commit_wait_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
      commit_wait_q <= commit_valid_i && !commit_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    slot_q <= round_i.slot;
    commit_held_q <= commit_i;
  end

  // input protocol: reset first, rounds of 14 slots, commits held until taken
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    protocol_free_slot : assume (32'(free_slot_q) < SLOTS);
    protocol_slot_range : assume (32'(round_i.slot) < SLOTS);
    protocol_round_start : assume (round_i.start == (round_i.slot == '0));
    if (rst_ni && open_q) begin
      protocol_slot_step : assume (round_i.slot == next_slot(slot_q));
    end else begin
      protocol_slot_first : assume (round_i.slot == '0);
    end
    if (commit_valid_i) begin
      protocol_commit_slot : assume (32'(commit_i.slot) < SLOTS);
    end
    if (rst_ni && commit_wait_q) begin
      protocol_commit_held : assume (commit_valid_i && commit_i == commit_held_q);
    end
  end

  // Invariants that make the proofs inductive at a small depth, proved with them: the lane's
  // own head count follows the round, the reads seen are consecutive slots, a pass keeps the
  // control it read while it is in flight, and a flip is only decided from an armed read.
  logic history_consecutive;
  logic copies_current;
  logic flip_decided_armed;

  always_comb begin
    history_consecutive = 1'b1;
    copies_current = 1'b1;
    for (int k = 1; k <= HistDepth; k++) begin
      if (read_valid_q[k]) begin
        history_consecutive &= read_slot_q[k] == slot_back(round_i.slot, k);
        if (k > 1) begin
          history_consecutive &= read_valid_q[k-1];
        end
      end
    end
    for (int k = 1; k <= LANE_WB; k++) begin
      if (pipe_valid[k] && pipe_slot[k] == tracked[0]) begin
        copies_current &= csh_corr_lane.pipe_q[k].ctl.arm == slot_status_o[tracked[0]].commit_pending;
        copies_current &= csh_corr_lane.pipe_q[k].ctl.bank == bank_sel[tracked[0]];
      end
    end
  end

  always_comb begin
    flip_decided_armed = !(csh_corr_lane.pipe_q[LANE_WB].valid
                           && csh_corr_lane.pipe_q[LANE_WB].wb_flip)
        || csh_corr_lane.pipe_q[LANE_WB].ctl.arm;
    for (int k = 3; k <= LANE_WB; k++) begin
      flip_decided_armed &= !(csh_corr_lane.pipe_q[k].valid && csh_corr_lane.pipe_q[k].start)
          || csh_corr_lane.pipe_q[k].ctl.arm;
    end
  end

  always_comb begin
    if (rst_ni) begin
      inv_head_slot : assert (csh_corr_lane.head_slot_q == round_i.slot);
      inv_history : assert (history_consecutive);
      inv_copies : assert (copies_current);
      inv_flip_decided : assert (flip_decided_armed);
    end
  end

  always_comb begin
    if (rst_ni) begin
      slot_pipe_reads : assert (pipe_matches_reads);
      slot_single : assert (pipe_single);
      slot_writeback : assert (writeback_matches_read);
      slot_request : assert (request_matches_read);
      atomic_write_lane_idle : assert (lane_write_idle);
      atomic_write_codegen_idle : assert (codegen_write_idle);
      atomic_write_codegen_copy : assert (codegen_copy);
      atomic_flip_clean : assert (flip_clean[0]);
      atomic_flip_armed : assert (flip_armed[0]);
      atomic_flip_codegen_bank : assert (request_bank);
      atomic_bank_standby_last : assert (standby_holds_last[0]);
      atomic_bank_active_last : assert (active_holds_last[0]);
    end else begin
      reset_no_commit : assert (!commit_ready_o);
    end
  end

  // a replacing commit and the flip that applies it are reachable under these assumptions
  logic replaced_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replaced_q <= 1'b0;
    end else if (commit_write && commit_i.slot == tracked[0]) begin
      replaced_q <= slot_status_o[tracked[0]].commit_pending;
    end
  end

  always_comb begin
    if (rst_ni) begin
      reach_flip : cover (flipped[0]);
      reach_replaced_flip : cover (flipped[0] && replaced_q && applied_q[0] == 1'b0);
    end
  end
`endif

  // simulation forms
  `CSH_ASSERT(LanePipeReads, pipe_matches_reads, clk_i, rst_ni)
  `CSH_ASSERT(LaneSlotSingle, pipe_single, clk_i, rst_ni)
  `CSH_ASSERT(LaneWriteBackSlot, wb_valid |-> wb_slot == $past(round_i.slot, LANE_WB), clk_i,
              rst_ni)
  `CSH_ASSERT(LaneWriteBackRead, writeback_matches_read, clk_i, rst_ni)
  `CSH_ASSERT(LaneRequestRead, request_matches_read, clk_i, rst_ni)
  `CSH_ASSERT(LaneWriteIdle, lane_write_idle, clk_i, rst_ni)
  `CSH_ASSERT(LaneCodegenWriteIdle, codegen_write_idle, clk_i, rst_ni)
  `CSH_ASSERT(LaneCodegenCopy, codegen_copy, clk_i, rst_ni)
  `CSH_ASSERT(LaneCodegenBank, request_bank, clk_i, rst_ni)
  for (genvar g = 0; g < Tracked; g++) begin : g_slot_sva
    `CSH_ASSERT(LaneFlipClean, flip_clean[g], clk_i, rst_ni)
    `CSH_ASSERT(LaneFlipArmed, flip_armed[g], clk_i, rst_ni)
    `CSH_ASSERT(LaneStandbyLast, standby_holds_last[g], clk_i, rst_ni)
    `CSH_ASSERT(LaneActiveLast, active_holds_last[g], clk_i, rst_ni)
  end
`ifdef CSH_SVA_ON
  LaneNoCommitInReset :
  assert property (@(posedge clk_i) !rst_ni |-> !commit_ready_o)
  else $error("%m: LaneNoCommitInReset");
`endif

endmodule

bind csh_corr_lane csh_corr_lane_fv u_fv (.*);
