`include "csh_assert.svh"

module csh_corr_lane
  import csh_pkg::*;
  import csh_corr_lane_pkg::*;
#(
    parameter int unsigned LaneIndex = 0,
    parameter int unsigned NumBands  = 3,
    // the unit test lowers the period bound to run short codes
    parameter int unsigned MinPeriod = MIN_CODE_PERIOD
) (
    input logic clk_i,
    input logic rst_ni,

    // time base and samples
    input round_t                  round_i,
    input sample3_t [NumBands-1:0] samples_i,

    // commits
    input  logic                     commit_valid_i,
    input  commit_req_t              commit_i,
    output logic                     commit_ready_o,
    output slot_status_t [SLOTS-1:0] slot_status_o,
    output lane_event_t              event_o,

    // updates
    input logic    upd_valid_i,
    input update_t upd_i,

    // dumps
    output logic  dump_valid_o,
    output dump_t dump_o,
    input  logic  dump_ready_i,

    // measurement buffer
    input  logic        meas_hold_i,
    input  logic        meas_rd_en_i,
    input  slot_t       meas_rd_slot_i,
    output meas_entry_t meas_rd_data_o,

    // code RAM window
    input  reg_req_t code_ram_req_i,
    output reg_rsp_t code_ram_rsp_o
);

  localparam chan_t LaneBase = chan_t'(LaneIndex * SLOTS);
  localparam int unsigned MiscReadStage = 8;
  localparam int unsigned IncStage = 9;
  localparam int unsigned DecideStage = 10;


  pass_t       [   LANE_WB-1:0] pipe_d;
  pass_t       [     LANE_WB:1] pipe_q;

  sample3_t    [  NumBands-1:0] s1_samples_q;
  sample3_t    [  NumBands-1:0] s2_samples_q;

  // NCO results
  nco_out_t                     nco;
  logic        [          31:0] nco_carr_cycles;
  logic        [     NCO_W-1:0] nco_carr_frac;
  logic        [    CHIP_W-1:0] nco_chip;
  logic        [     NCO_W-1:0] nco_code_frac;
  logic signed [SLEW_REM_W-1:0] nco_slew_rem;
  logic                         nco_slew_busy;
  logic                         nco_advance;
  logic                         nco_wrap;

  // head slot
  // The round's slot counts 0 to 13 from the reset on and never stalls, so the lane keeps its own
  // count in step with it and reads its state files with that register instead of the input port.
  slot_t                        head_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_slot_q <= '0;
    end else begin
      head_slot_q <= head_slot_q == slot_t'(SLOTS - 1) ? '0 : head_slot_q + slot_t'(1);
    end
  end

  // measurement epoch, decided once at the round start for all lanes alike
  logic meas_round_q;
  logic meas_now;

  assign meas_now = round_i.start ? round_i.meas_epoch && !meas_hold_i : meas_round_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas_round_q <= 1'b0;
    end else if (round_i.start) begin
      meas_round_q <= round_i.meas_epoch && !meas_hold_i;
    end
  end

  // slot control, banks and commits
  slot_ctl_t                head_ctl;
  logic        [BAND_W-1:0] head_active_band;
  logic        [CHIP_W-1:0] head_active_len_m1;
  lane_bank_t               head_standby;
  logic                     codegen_wr_valid;
  codegen_wr_t              codegen_wr;

  csh_lane_ctrl u_ctrl (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .head_slot_i         (head_slot_q),
      .head_ctl_o          (head_ctl),
      .head_active_band_o  (head_active_band),
      .head_active_len_m1_o(head_active_len_m1),
      .head_standby_o      (head_standby),
      .commit_valid_i      (commit_valid_i),
      .commit_i            (commit_i),
      .commit_ready_o      (commit_ready_o),
      .codegen_wr_valid_o  (codegen_wr_valid),
      .codegen_wr_o        (codegen_wr),
      .wb_valid_i          (pipe_q[LANE_WB].valid),
      .wb_slot_i           (pipe_q[LANE_WB].slot),
      .wb_state_i          (pipe_q[LANE_WB].wb_state),
      .wb_gen_i            (pipe_q[LANE_WB].wb_gen),
      .wb_flip_i           (pipe_q[LANE_WB].wb_flip),
      .wb_arm_clear_i      (pipe_q[LANE_WB].wb_arm_clear),
      .wb_dnow_clear_i     (pipe_q[LANE_WB].wb_dnow_clear),
      .slot_status_o       (slot_status_o)
  );

  // live slot state
  carr_state_t       head_carr;
  code_state_t       head_code;
  misc_state_t [1:0] misc_rd;
  slot_t       [1:0] misc_raddr;
  carr_state_t       wb_carr;
  code_state_t       wb_code;
  logic              wb_commit;

  // NCO write-back, four stages before the rest, because only the frequency words of a commit
  // depend on the decisions and those are known once the epoch is
  assign wb_commit = pipe_q[NCO_WB_STAGE].ctl.arm && pipe_q[NCO_WB_STAGE].running
      && pipe_q[NCO_WB_STAGE].nco.wrap;

  always_comb begin
    wb_carr = '{
        carr_cycles: pipe_q[NCO_WB_STAGE].nco.carr_cycles,
        carr_frac: pipe_q[NCO_WB_STAGE].nco.carr_frac,
        carr_freq: pipe_q[NCO_WB_STAGE].carr_freq,
        code_freq: pipe_q[NCO_WB_STAGE].code_freq
    };
    if (wb_commit && pipe_q[NCO_WB_STAGE].standby.load_freq) begin
      wb_carr.carr_freq = pipe_q[NCO_WB_STAGE].standby.carr_freq;
      wb_carr.code_freq = pipe_q[NCO_WB_STAGE].standby.code_freq;
    end
    wb_code = '{
        chip: pipe_q[NCO_WB_STAGE].nco.chip,
        code_frac: pipe_q[NCO_WB_STAGE].nco.code_frac,
        slew_rem: pipe_q[NCO_WB_STAGE].nco.slew_rem
    };
  end

  assign misc_raddr[0] = head_slot_q;
  assign misc_raddr[1] = pipe_q[MiscReadStage].slot;

  csh_regfile #(
      .Depth        (SLOTS),
      .Width        ($bits(carr_state_t)),
      .ResetContents(1'b1)
  ) u_carr_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (pipe_q[NCO_WB_STAGE].valid),
      .waddr_i(pipe_q[NCO_WB_STAGE].slot),
      .wdata_i(wb_carr),
      .raddr_i(head_slot_q),
      .rdata_o(head_carr)
  );

  csh_regfile #(
      .Depth        (SLOTS),
      .Width        ($bits(code_state_t)),
      .ResetContents(1'b1)
  ) u_code_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (pipe_q[NCO_WB_STAGE].valid),
      .waddr_i(pipe_q[NCO_WB_STAGE].slot),
      .wdata_i(wb_code),
      .raddr_i(head_slot_q),
      .rdata_o(head_code)
  );

  csh_regfile #(
      .Depth        (SLOTS),
      .Width        ($bits(misc_state_t)),
      .ReadPorts    (2),
      .ResetContents(1'b1)
  ) u_misc_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (pipe_q[LANE_WB].valid),
      .waddr_i(pipe_q[LANE_WB].slot),
      .wdata_i(pipe_q[LANE_WB].wb_misc),
      .raddr_i(misc_raddr),
      .rdata_o(misc_rd)
  );

  // pending updates
  upd_outcome_t upd_outcome;
  logic         intctl_take;
  logic         s1_running;

  // stage 2's running decode, a cycle early for the take of the slew sums
  assign s1_running = !(pipe_q[1].ctl.state == ChIdle || pipe_q[1].ctl.state == ChArmed)
      && !pipe_q[1].ctl.dnow;

  csh_lane_update #(
      .LaneIndex(LaneIndex),
      .TakeStage(DecideStage),
      .MinPeriod(MinPeriod)
  ) u_update (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .upd_valid_i    (upd_valid_i),
      .upd_i          (upd_i),
      .head_slot_i    (head_slot_q),
      .head_index_i   (round_i.index),
      .running_early_i(s1_running),
      .running_i      (pipe_d[2].running),
      .reseed_gen_i   (pipe_q[1].misc.reseed_gen),
      .len_m1_i       (pipe_q[1].active_len_m1),
      .code_freq_i    (pipe_q[1].carr.code_freq),
      .slewing_i      (!pipe_q[1].code.slew_rem[SLEW_REM_W-1] && pipe_q[1].code.slew_rem != '0),
      .outcome_o      (upd_outcome),
      .intctl_take_i  (intctl_take),
      .wb_valid_i     (pipe_q[LANE_WB].valid),
      .wb_slot_i      (pipe_q[LANE_WB].slot),
      .wb_reseed_gen_i(pipe_q[LANE_WB].wb_misc.reseed_gen)
  );

  // code generator
  codegen_req_t codegen_req;
  codegen_rsp_t codegen_rsp;

  logic req_commit;
  logic req_start;

  assign req_commit = pipe_q[REQ_STAGE].ctl.arm && pipe_q[REQ_STAGE].running && nco_wrap;
  assign req_start = nco_wrap && (pipe_q[REQ_STAGE].start_run
                                  || (pipe_q[REQ_STAGE].ctl.state == ChPreroll
                                      && !pipe_q[REQ_STAGE].ctl.dnow));

  // the request carries the fraction of this sample and the advance of this pass
  assign codegen_req = '{
          slot: pipe_q[REQ_STAGE].slot,
          bank: pipe_q[REQ_STAGE].ctl.bank ^ (pipe_q[REQ_STAGE].start || req_commit),
          advance: nco_advance,
          epoch: nco_wrap,
          start: req_start,
          reseed: req_commit,
          align: pipe_q[REQ_STAGE].sec_align && nco_wrap,
          sec_index: pipe_q[REQ_STAGE].upd.intctl.sec_index,
          chip: nco_chip,
          frac: pipe_q[REQ_STAGE].code.code_frac[NCO_W-1-:TAP_FRAC_W]
      };

  logic        codegen_rsp_valid;
  logic        code_ram_rd;
  slot_t       code_ram_rd_slot;
  code_word_t  code_ram_rd_word;
  code_chips_t code_ram_rd_data;

  csh_code_gen u_code_gen (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_valid_i (codegen_wr_valid),
      .wr_i       (codegen_wr),
      .req_valid_i(pipe_q[REQ_STAGE].valid),
      .req_i      (codegen_req),
      .rsp_valid_o(codegen_rsp_valid),
      .rsp_o      (codegen_rsp),
      .ram_rd_o   (code_ram_rd),
      .ram_slot_o (code_ram_rd_slot),
      .ram_word_o (code_ram_rd_word),
      .ram_rdata_i(code_ram_rd_data)
  );

  // code RAM
  // Each slot owns the RAM in the cycle in which the generator's stage 1 holds it, so the slot
  // count of that cycle runs CODE_RAM_STAGE behind the head slot.
  localparam slot_t RamSlotReset = slot_t'(SLOTS - CODE_RAM_STAGE);

  slot_t             ram_slot_q;
  logic  [SLOTS-1:0] slot_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_slot_q <= RamSlotReset;
    end else begin
      ram_slot_q <= ram_slot_q == slot_t'(SLOTS - 1) ? '0 : ram_slot_q + slot_t'(1);
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_idle
    assign slot_idle[s] = slot_status_o[s].state == ChIdle;
  end

  csh_lane_code_ram #(
      .LaneIndex(LaneIndex)
  ) u_code_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cycle_slot_i(ram_slot_q),
      .slot_idle_i (slot_idle),
      .rd_en_i     (code_ram_rd),
      .rd_slot_i   (code_ram_rd_slot),
      .rd_word_i   (code_ram_rd_word),
      .rd_data_o   (code_ram_rd_data),
      .reg_req_i   (code_ram_req_i),
      .reg_rsp_o   (code_ram_rsp_o)
  );

  // band of a pass
  function automatic logic [1:0] pick_flags(sample3_t [NumBands-1:0] samples,
                                            logic [BAND_W-1:0] band);
    logic [1:0] flags;
    flags = '0;
    for (int b = 0; b < NumBands; b++) begin
      if (band == BAND_W'(b)) begin
        flags = {samples[b].valid, samples[b].blanked};
      end
    end
    return flags;
  endfunction

  function automatic sample3_t pick_sample(sample3_t [NumBands-1:0] samples,
                                           logic [BAND_W-1:0] band);
    sample3_t picked;
    picked = '0;
    for (int b = 0; b < NumBands; b++) begin
      if (band == BAND_W'(b)) begin
        picked = samples[b];
      end
    end
    return picked;
  endfunction

  // correlator
  acc_pair_t [TAPS-1:0] acc_sum;

  csh_lane_corr u_corr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .phase_i   (pipe_q[1].carr.carr_frac[NCO_W-1-:TRIG_ADDR_W]),
      .sample_i  (pick_sample(s1_samples_q, pipe_q[1].active_band)),
      .acc_en_i  (pipe_q[3].tracking),
      .taps_i    (codegen_rsp.taps),
      .acc_slot_i(pipe_q[IncStage].slot),
      .wb_valid_i(pipe_q[LANE_WB].valid),
      .wb_slot_i (pipe_q[LANE_WB].slot),
      .wb_keep_i (pipe_q[LANE_WB].acc_keep),
      .sum_o     (acc_sum)
  );

  // NCOs
  assign nco = '{
          carr_cycles: nco_carr_cycles,
          carr_frac: nco_carr_frac,
          chip: nco_chip,
          code_frac: nco_code_frac,
          slew_rem: nco_slew_rem,
          slew_busy: nco_slew_busy,
          advance: nco_advance,
          wrap: nco_wrap
      };

  csh_lane_nco u_nco (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .hold_i(!(pipe_q[3].running || pipe_q[3].start_run)),
      .carr_cycles_i(pipe_q[3].carr.carr_cycles),
      .carr_frac_i(pipe_q[3].carr.carr_frac),
      .carr_freq_i(pipe_d[3].carr_freq),
      .carr_slew_apply_i(upd_outcome.carr_slew_apply),
      .carr_slew_i(upd_outcome.carr_slew.slew),
      .chip_i(pipe_q[3].start_run ? pipe_q[3].standby.start_chip : pipe_q[3].code.chip),
      .code_frac_i(pipe_q[3].start_run ? pipe_q[3].standby.start_frac : pipe_q[3].code.code_frac),
      .code_freq_i(pipe_d[3].code_freq),
      .slew_rem_i(pipe_q[3].start_run ? '0 : pipe_q[3].code.slew_rem),
      .code_slew_apply_i(upd_outcome.code_slew_apply),
      .code_slew_i(upd_outcome.code_slew.slew),
      .len_m1_i(pipe_q[3].start_run ? pipe_q[3].standby.len_m1 : pipe_q[3].active_len_m1),
      .carr_cycles_o(nco_carr_cycles),
      .carr_frac_o(nco_carr_frac),
      .chip_o(nco_chip),
      .code_frac_o(nco_code_frac),
      .slew_rem_o(nco_slew_rem),
      .slew_busy_o(nco_slew_busy),
      .advance_o(nco_advance),
      .wrap_o(nco_wrap)
  );

  // stage 0: head read
  always_comb begin
    pipe_d[0] = '0;
    pipe_d[0].valid = 1'b1;
    pipe_d[0].slot = head_slot_q;
    pipe_d[0].index = round_i.index;
    pipe_d[0].meas = meas_now;
    pipe_d[0].ctl = head_ctl;
    pipe_d[0].active_band = head_active_band;
    pipe_d[0].active_len_m1 = head_active_len_m1;
    pipe_d[0].standby = head_standby;
    pipe_d[0].carr = head_carr;
    pipe_d[0].code = head_code;
    pipe_d[0].misc = misc_rd[0];
  end

  // stage 1: start index difference
  always_comb begin
    pipe_d[1] = pipe_q[1];
    pipe_d[1].start_reached = !index_before(pipe_q[1].index, pipe_q[1].standby.start_index);
    pipe_d[1].start_passed = pipe_q[1].index != pipe_q[1].standby.start_index;
  end

  // stage 2: start decision and the pass's mode
  logic       s2_start_due;
  logic       s2_start_late;
  logic       s2_idle;
  logic [1:0] s2_flags;

  assign s2_start_due = pipe_q[2].start_reached;
  assign s2_start_late = pipe_q[2].start_passed;
  assign s2_idle = pipe_q[2].ctl.state == ChIdle || pipe_q[2].ctl.state == ChArmed;

  always_comb begin
    pipe_d[2] = pipe_q[2];
    pipe_d[2].start = s2_idle && pipe_q[2].ctl.arm && !pipe_q[2].ctl.dnow && s2_start_due;
    pipe_d[2].start_run = pipe_d[2].start && !pipe_q[2].standby.disable_ch;
    pipe_d[2].late_start = pipe_d[2].start && s2_start_late;
    pipe_d[2].running = !s2_idle && !pipe_q[2].ctl.dnow;
    pipe_d[2].tracking = pipe_q[2].ctl.state == ChTracking && !pipe_q[2].ctl.dnow;

    // a band the build does not have delivers invalid samples
    s2_flags = pick_flags(s2_samples_q,
                          pipe_d[2].start_run ? pipe_q[2].standby.band : pipe_q[2].active_band);
    pipe_d[2].sample_valid = s2_flags[1];
    pipe_d[2].sample_blanked = s2_flags[0];
  end

  // stage 3: updates and effective frequency words
  always_comb begin
    pipe_d[3] = pipe_q[3];
    pipe_d[3].upd = upd_outcome;
    // an alignment holds only under the generation that sent it, before this pass's commit
    pipe_d[3].sec_align = upd_outcome.intctl_ready && upd_outcome.intctl.sec_vld
        && upd_outcome.intctl.meta.gen == pipe_q[3].ctl.gen;
    pipe_d[3].carr_freq = pipe_q[3].carr.carr_freq;
    pipe_d[3].code_freq = pipe_q[3].carr.code_freq;
    if (pipe_q[3].start_run) begin
      pipe_d[3].carr_freq = pipe_q[3].standby.carr_freq;
      pipe_d[3].code_freq = pipe_q[3].standby.code_freq;
    end else if (upd_outcome.freq_apply) begin
      if (upd_outcome.freq.carr_freq_vld) begin
        pipe_d[3].carr_freq = upd_outcome.freq.carr_freq;
      end
      if (upd_outcome.freq.code_freq_vld) begin
        pipe_d[3].code_freq = upd_outcome.freq.code_freq;
      end
    end
  end

  // stages 4, 5 and 7 carry, stage 6 takes the NCO results, stage 8 reads the integration state
  for (genvar s = 4; s < MiscReadStage; s++) begin : g_carry
    if (s == REQ_STAGE) begin : g_nco
      always_comb begin
        pipe_d[s] = pipe_q[s];
        pipe_d[s].nco = nco;
      end
    end else begin : g_plain
      assign pipe_d[s] = pipe_q[s];
    end
  end

  always_comb begin
    pipe_d[MiscReadStage] = pipe_q[MiscReadStage];
    pipe_d[MiscReadStage].misc = misc_rd[1];
  end

  // stage 9: counter increments and the low half of the next index
  always_comb begin
    pipe_d[IncStage] = pipe_q[IncStage];
    pipe_d[IncStage].next_index_lo = {1'b0, pipe_q[IncStage].index[INDEX_HALF_W-1:0]}
        + (INDEX_HALF_W + 1)'(1);
    pipe_d[IncStage].period_count_inc = pipe_q[IncStage].misc.period_count + 32'd1;
    pipe_d[IncStage].samples_inc = pipe_q[IncStage].misc.samples + DUMP_LEN_W'(1);
    pipe_d[IncStage].periods_inc = pipe_q[IncStage].misc.periods + PERIODS_W'(1);
    pipe_d[IncStage].blanked_inc = pipe_q[IncStage].misc.blanked + 32'd1;
    pipe_d[IncStage].slew_count_inc = pipe_q[IncStage].misc.slew_count
        + (pipe_q[IncStage].upd.code_slew_apply ? pipe_q[IncStage].upd.code_slew.count : '0)
        + (pipe_q[IncStage].upd.carr_slew_apply ? pipe_q[IncStage].upd.carr_slew.count : '0);
    pipe_d[IncStage].gen_inc = pipe_q[IncStage].ctl.gen + GEN_W'(1);
    pipe_d[IncStage].reseed_gen_inc = pipe_q[IncStage].misc.reseed_gen + GEN_W'(1);
    pipe_d[IncStage].reseed_lag_full = pipe_q[IncStage].ctl.gen - pipe_q[IncStage].misc.reseed_gen
                                     == GEN_W'(RESEED_LAG_MAX);
  end

  // stage 10: epochs, dumps, commits and the write-back values
  csh_lane_decide #(
      .LaneIndex(LaneIndex)
  ) u_decide (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pass_i       (pipe_q[DecideStage]),
      .pass_o       (pipe_d[DecideStage]),
      .intctl_take_o(intctl_take)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 1; s <= LANE_WB; s++) begin
        pipe_q[s] <= '0;
      end
      s1_samples_q <= '0;
      s2_samples_q <= '0;
    end else begin
      pipe_q[1] <= pipe_d[0];
      for (int s = 2; s <= LANE_WB; s++) begin
        pipe_q[s] <= pipe_d[s-1];
      end
      s1_samples_q <= samples_i;
      s2_samples_q <= s1_samples_q;
    end
  end

  // measurement entry, the state at the start of the pass
  meas_entry_t s1_entry;

  always_comb begin
    s1_entry = '0;
    s1_entry.gen = pipe_q[1].ctl.gen;
    s1_entry.slew_count = pipe_q[1].misc.slew_count;
    s1_entry.flags = '{
        late_start: pipe_q[1].misc.events.late_start,
        slew_active: pipe_q[1].misc.events.slew_active,
        band_fault: pipe_q[1].misc.events.band_fault,
        late_update: pipe_q[1].misc.events.late_update,
        discarded: pipe_q[1].misc.events.discarded,
        rsvd: '0
    };
    s1_entry.lock = pipe_q[1].misc.lock;
    s1_entry.state = pipe_q[1].ctl.state;
    s1_entry.chan = LaneBase + chan_t'(pipe_q[1].slot);
    s1_entry.chip = pipe_q[1].code.chip;
    s1_entry.cn0 = pipe_q[1].misc.cn0;
    s1_entry.blanked = pipe_q[1].misc.blanked;
    s1_entry.carr_freq = pipe_q[1].carr.carr_freq;
    s1_entry.code_freq = pipe_q[1].carr.code_freq;
    s1_entry.period_count = pipe_q[1].misc.period_count;
    s1_entry.chip_frac = pipe_q[1].code.code_frac;
    s1_entry.carr_cycles = pipe_q[1].carr.carr_cycles;
    s1_entry.carr_frac = pipe_q[1].carr.carr_frac;
  end

  csh_lane_meas u_meas (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_en_i   (pipe_q[1].valid && pipe_q[1].meas),
      .wr_slot_i (pipe_q[1].slot),
      .wr_entry_i(s1_entry),
      .rd_en_i   (meas_rd_en_i),
      .rd_slot_i (meas_rd_slot_i),
      .rd_data_o (meas_rd_data_o)
  );

  // dumps
  logic dump_overflow;

  csh_lane_dump_fifo u_dump_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (pipe_q[LANE_WB].valid && pipe_q[LANE_WB].dump),
      .push_head_i(pipe_q[LANE_WB].dump_head),
      .push_sum_i (acc_sum),
      .overflow_o (dump_overflow),
      .valid_o    (dump_valid_o),
      .dump_o     (dump_o),
      .ready_i    (dump_ready_i)
  );

  // events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_o <= '0;
    end else begin
      event_o <= '{
          late_start: pipe_q[LANE_WB].valid && pipe_q[LANE_WB].events.late_start,
          dump_overflow: dump_overflow,
          discarded: pipe_q[LANE_WB].valid && pipe_q[LANE_WB].events.discarded,
          late_update: pipe_q[LANE_WB].valid && pipe_q[LANE_WB].events.late_update,
          refused: pipe_q[LANE_WB].valid && pipe_q[LANE_WB].upd.refused
      };
    end
  end

  // slot pipeline integrity
  `CSH_ASSERT_STATIC(WriteBackInRound, LANE_WB <= SLOTS - 1)
  `CSH_ASSERT(HeadSlotFollowsRound, head_slot_q == round_i.slot, clk_i, rst_ni)
  `CSH_ASSERT(RoundAdvances, pipe_q[1].valid |-> round_i.slot == ($past(round_i.slot)
                             == slot_t'(SLOTS - 1) ? '0 : $past(round_i.slot) + 1'b1), clk_i,
              rst_ni)
`ifdef CSH_SVA_ON
  slot_t [LANE_WB-1:0] sva_head_slot_q;

  always_ff @(posedge clk_i) begin
    sva_head_slot_q <= {sva_head_slot_q[LANE_WB-2:0], round_i.slot};
  end

  `CSH_ASSERT(WriteBackSlot,
              pipe_q[LANE_WB].valid |-> pipe_q[LANE_WB].slot == sva_head_slot_q[LANE_WB-1], clk_i,
              rst_ni)
`else
  // the response slot and valid are only checked
  logic unused_codegen_rsp;
  assign unused_codegen_rsp = ^{codegen_rsp_valid, codegen_rsp.slot, round_i.slot};
`endif
  for (genvar s = 1; s <= LANE_WB; s++) begin : g_no_bypass
    `CSH_ASSERT_NEVER(HeadSlotInFlight, pipe_q[s].valid && pipe_q[s].slot == round_i.slot, clk_i,
                      rst_ni)
  end
  `CSH_ASSERT(RamSlotFollowsPass,
              pipe_q[CODE_RAM_STAGE].valid |-> ram_slot_q == pipe_q[CODE_RAM_STAGE].slot, clk_i,
              rst_ni)
  `CSH_ASSERT(
      CodegenResponseSlot,
      pipe_q[RSP_STAGE].valid |-> codegen_rsp_valid && codegen_rsp.slot == pipe_q[RSP_STAGE].slot,
      clk_i, rst_ni)

  // commit atomicity: a flip is written back only by the pass that read the arm bit
  `CSH_ASSERT_NEVER(
      FlipWhileBankWritten,
      pipe_q[LANE_WB].valid && pipe_q[LANE_WB].wb_flip && codegen_wr_valid && codegen_wr.slot == pipe_q[LANE_WB].slot,
      clk_i, rst_ni)

  // outputs
  `CSH_ASSERT_KNOWN(DumpValidKnown, dump_valid_o, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(EventKnown, event_o, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(CommitReadyKnown, commit_ready_o, clk_i, rst_ni)

endmodule
