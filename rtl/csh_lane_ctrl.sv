`include "csh_assert.svh"

module csh_lane_ctrl
  import csh_pkg::*;
  import csh_corr_lane_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // head of the pass pipeline
    input  slot_t                   head_slot_i,
    output slot_ctl_t               head_ctl_o,
    output logic       [BAND_W-1:0] head_active_band_o,
    output logic       [CHIP_W-1:0] head_active_len_m1_o,
    output lane_bank_t              head_standby_o,

    // commit port
    input  logic        commit_valid_i,
    input  commit_req_t commit_i,
    output logic        commit_ready_o,
    output logic        codegen_wr_valid_o,
    output codegen_wr_t codegen_wr_o,

    // write-back of a pass
    input logic        wb_valid_i,
    input slot_t       wb_slot_i,
    input chan_state_e wb_state_i,
    input gen_t        wb_gen_i,
    input logic        wb_flip_i,
    input logic        wb_arm_clear_i,
    input logic        wb_dnow_clear_i,

    output slot_status_t [SLOTS-1:0] slot_status_o
);

  slot_ctl_t [SLOTS-1:0] ctl_q;
  slot_ctl_t [SLOTS-1:0] ctl_d;

  // reads go through copies padded to every slot code, so that no read passes the end
  localparam int unsigned SlotCodes = 1 << SLOT_W;
  localparam int unsigned PaddedW = SlotCodes * $bits(slot_ctl_t);

  slot_ctl_t [SlotCodes-1:0] ctl_read;
  slot_ctl_t [SlotCodes-1:0] ctl_next_read;

  assign ctl_read = PaddedW'(ctl_q);
  assign ctl_next_read = PaddedW'(ctl_d);

  // commit window
  // A slot may take a commit only between its write-back and its next head read,
  // so no pass of the slot is in flight while its standby bank or arm bit changes.
  logic [SLOT_W:0] commit_distance;
  logic            commit_slot_free;
  logic            commit_take;
  logic            commit_bank;

  always_comb begin
    if (head_slot_i >= commit_i.slot) begin
      commit_distance = {1'b0, head_slot_i} - {1'b0, commit_i.slot};
    end else begin
      commit_distance = {1'b0, head_slot_i} + (SLOT_W + 1)'(SLOTS) - {1'b0, commit_i.slot};
    end
  end

  // nothing is taken while the core is in reset
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  assign commit_slot_free = commit_distance > (SLOT_W + 1)'(LANE_WB);
  assign commit_take = open_q && commit_valid_i && commit_slot_free;
  assign commit_ready_o = commit_take;
  assign commit_bank = ~ctl_read[commit_i.slot].bank;

  // bank files, written only by commits
  lane_bank_t commit_bank_data;
  lane_bank_t [1:0] head_bank;

  assign commit_bank_data = '{
          band: commit_i.cfg.band,
          disable_ch: commit_i.cfg.disable_ch,
          load_freq: commit_i.cfg.load_freq,
          loop_reset: commit_i.cfg.loop_reset,
          carr_freq: commit_i.cfg.carr_freq,
          code_freq: commit_i.cfg.code_freq,
          start_index: commit_i.cfg.start_index,
          start_chip: commit_i.cfg.start_chip,
          start_frac: commit_i.cfg.start_frac,
          len_m1: commit_i.cfg.code.len_m1
      };

  for (genvar b = 0; b < 2; b++) begin : g_bank
    csh_regfile #(
        .Depth        (SLOTS),
        .Width        ($bits(lane_bank_t)),
        .ReadPorts    (1),
        .ResetContents(1'b1)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (commit_take && commit_i.cmd == CmdCommit && commit_bank == 1'(b)),
        .waddr_i(commit_i.slot),
        .wdata_i(commit_bank_data),
        .raddr_i(head_slot_i),
        .rdata_o(head_bank[b])
    );
  end

  // The bank select of the next head slot is read a cycle early, so that the bank read does not
  // wait for the select read. Only a write-back flips it, and the write-back slot is never the
  // next head slot.
  slot_t next_slot;
  logic  head_bank_q;

  assign next_slot = head_slot_i == slot_t'(SLOTS - 1) ? '0 : head_slot_i + slot_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_bank_q <= 1'b0;
    end else begin
      head_bank_q <= ctl_next_read[next_slot].bank;
    end
  end

  assign head_ctl_o = ctl_read[head_slot_i];
  assign head_active_band_o = head_bank[head_bank_q].band;
  assign head_active_len_m1_o = head_bank[head_bank_q].len_m1;
  assign head_standby_o = head_bank[~head_bank_q];

  // code part goes to the generator in the same cycle
  assign codegen_wr_valid_o = commit_take && commit_i.cmd == CmdCommit;
  assign codegen_wr_o = '{slot: commit_i.slot, bank: commit_bank, cfg: commit_i.cfg.code};

  // control flops
  always_comb begin
    ctl_d = ctl_q;

    if (wb_valid_i) begin
      ctl_d[wb_slot_i].state = wb_state_i;
      ctl_d[wb_slot_i].gen   = wb_gen_i;
      if (wb_flip_i) begin
        ctl_d[wb_slot_i].bank = ~ctl_read[wb_slot_i].bank;
      end
      if (wb_arm_clear_i) begin
        ctl_d[wb_slot_i].arm = 1'b0;
      end
      if (wb_dnow_clear_i) begin
        ctl_d[wb_slot_i].dnow = 1'b0;
      end
    end

    if (commit_take) begin
      if (commit_i.cmd == CmdCommit) begin
        ctl_d[commit_i.slot].arm = 1'b1;
        if (ctl_read[commit_i.slot].state == ChIdle) begin
          ctl_d[commit_i.slot].state = ChArmed;
        end
      end else begin
        ctl_d[commit_i.slot].dnow = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SLOTS; s++) begin
        ctl_q[s] <= '{state: ChIdle, gen: '0, arm: 1'b0, bank: 1'b0, dnow: 1'b0};
      end
    end else begin
      ctl_q <= ctl_d;
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_status
    assign slot_status_o[s] = '{
            state: ctl_q[s].state,
            gen: ctl_q[s].gen,
            commit_pending: ctl_q[s].arm
        };
  end

  `CSH_ASSERT(HeadBankPrefetched, head_bank_q == ctl_q[head_slot_i].bank, clk_i, rst_ni)

  // commit atomicity
  `CSH_ASSERT_NEVER(CommitOnWriteBack, commit_take && wb_valid_i && commit_i.slot == wb_slot_i,
                    clk_i, rst_ni)
  `CSH_ASSERT_NEVER(CommitOnHead, commit_take && commit_i.slot == head_slot_i, clk_i, rst_ni)
  `CSH_ASSERT(CommitSlotInLane, commit_valid_i |-> 32'(commit_i.slot) < SLOTS, clk_i, rst_ni)
  `CSH_ASSERT(WriteBackSlotInLane, wb_valid_i |-> 32'(wb_slot_i) < SLOTS, clk_i, rst_ni)
  `CSH_ASSERT(ReadyOnlyWithValid, commit_ready_o |-> commit_valid_i, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(CommitReadyKnown, commit_ready_o, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(StatusKnown, slot_status_o, clk_i, rst_ni)

  // a flip always consumes the arm bit, and a slot is never flipped without one
  `CSH_ASSERT(FlipNeedsArm, wb_valid_i && wb_flip_i |-> ctl_q[wb_slot_i].arm && wb_arm_clear_i,
              clk_i, rst_ni)

`ifdef CSH_SVA_ON
  // worst case from request to answer
  localparam int unsigned CommitWaitMax = 28;
  logic [4:0] commit_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_wait_q <= '0;
    end else if (commit_valid_i && !commit_ready_o) begin
      commit_wait_q <= commit_wait_q + 5'd1;
    end else begin
      commit_wait_q <= '0;
    end
  end

  `CSH_ASSERT(CommitAnsweredInTime, 32'(commit_wait_q) < CommitWaitMax, clk_i, rst_ni)
`endif

endmodule
