`include "csh_assert.svh"

module csh_corr_lane
  import csh_pkg::*;
  import csh_corr_lane_pkg::*;
#(
    parameter int unsigned LaneIndex = 0,
    parameter int unsigned NumBands  = 3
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
    output meas_entry_t meas_rd_data_o
);

  localparam chan_t LaneBase = chan_t'(LaneIndex * SLOTS);
  localparam int unsigned MiscReadStage = 7;

  // everything a pass carries from its head to its write-back
  typedef struct packed {
    logic                  valid;
    slot_t                 slot;
    index_t                index;
    logic                  meas;
    slot_ctl_t             ctl;
    logic [BAND_W-1:0]     active_band;
    logic [CHIP_W-1:0]     active_len_m1;
    lane_bank_t            standby;
    carr_state_t           carr;
    code_state_t           code;
    misc_state_t           misc;
    logic [INDEX_HALF_W:0] start_diff_lo;
    logic [INDEX_HALF_W:0] next_index_lo;
    index_t                next_index;
    logic                  start;
    logic                  start_run;
    logic                  late_start;
    logic                  running;
    logic                  tracking;
    logic                  sample_valid;
    logic                  sample_blanked;
    logic [NCO_W-1:0]      carr_freq;
    logic [NCO_W-1:0]      code_freq;
    upd_outcome_t          upd;
    logic [31:0]           period_count_inc;
    logic [DUMP_LEN_W-1:0] samples_inc;
    logic [PERIODS_W-1:0]  periods_inc;
    logic [31:0]           blanked_inc;
    logic [SLEW_CNT_W-1:0] slew_count_inc;
    gen_t                  gen_inc;
    // write-back
    chan_state_e           wb_state;
    gen_t                  wb_gen;
    logic                  wb_flip;
    logic                  wb_arm_clear;
    logic                  wb_dnow_clear;
    carr_state_t           wb_carr;
    code_state_t           wb_code;
    misc_state_t           wb_misc;
    logic                  acc_keep;
    logic                  dump;
    dump_head_t            dump_head;
    meas_events_t          events;
  } pass_t;

  pass_t [LANE_WB-1:0] pipe_d;
  pass_t [LANE_WB:1] pipe_q;

  sample3_t [NumBands-1:0] s1_samples_q;
  sample3_t [NumBands-1:0] s2_samples_q;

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
      .head_slot_i         (round_i.slot),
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

  assign misc_raddr[0] = round_i.slot;
  assign misc_raddr[1] = pipe_q[MiscReadStage].slot;

  csh_regfile #(
      .Depth        (SLOTS),
      .Width        ($bits(carr_state_t)),
      .ResetContents(1'b1)
  ) u_carr_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (pipe_q[LANE_WB].valid),
      .waddr_i(pipe_q[LANE_WB].slot),
      .wdata_i(pipe_q[LANE_WB].wb_carr),
      .raddr_i(round_i.slot),
      .rdata_o(head_carr)
  );

  csh_regfile #(
      .Depth        (SLOTS),
      .Width        ($bits(code_state_t)),
      .ResetContents(1'b1)
  ) u_code_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (pipe_q[LANE_WB].valid),
      .waddr_i(pipe_q[LANE_WB].slot),
      .wdata_i(pipe_q[LANE_WB].wb_code),
      .raddr_i(round_i.slot),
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

  csh_lane_update #(
      .LaneIndex(LaneIndex),
      .TakeStage(9)
  ) u_update (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .upd_valid_i  (upd_valid_i),
      .upd_i        (upd_i),
      .head_slot_i  (round_i.slot),
      .head_index_i (round_i.index),
      .running_i    (pipe_d[2].running),
      .reseed_gen_i (pipe_q[2].misc.reseed_gen),
      .outcome_o    (upd_outcome),
      .intctl_take_i(intctl_take)
  );

  // code generator
  codegen_req_t codegen_req;
  codegen_rsp_t codegen_rsp;

  assign codegen_req = '{
          slot: pipe_q[REQ_STAGE].slot,
          bank: pipe_q[REQ_STAGE].ctl.bank,
          advance: pipe_q[REQ_STAGE].code.step.advance,
          epoch: pipe_q[REQ_STAGE].code.step.epoch,
          start: pipe_q[REQ_STAGE].code.step.start,
          reseed: pipe_q[REQ_STAGE].code.step.reseed,
          chip: pipe_q[REQ_STAGE].code.chip,
          frac: pipe_q[REQ_STAGE].code.code_frac[NCO_W-1-:TAP_FRAC_W]
      };

  csh_code_gen #(
      .LaneIndex(LaneIndex)
  ) u_code_gen (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(codegen_wr_valid),
      .wr_i      (codegen_wr),
      .req_i     (codegen_req),
      .rsp_o     (codegen_rsp)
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
      .acc_slot_i(pipe_q[9].slot),
      .wb_valid_i(pipe_q[LANE_WB].valid),
      .wb_slot_i (pipe_q[LANE_WB].slot),
      .wb_keep_i (pipe_q[LANE_WB].acc_keep),
      .sum_o     (acc_sum)
  );

  // NCOs
  logic        [          31:0] nco_carr_cycles;
  logic        [     NCO_W-1:0] nco_carr_frac;
  logic        [    CHIP_W-1:0] nco_chip;
  logic        [     NCO_W-1:0] nco_code_frac;
  logic signed [SLEW_REM_W-1:0] nco_slew_rem;
  logic                         nco_slew_busy;
  logic                         nco_advance;
  logic                         nco_wrap;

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
    pipe_d[0].slot = round_i.slot;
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

  // stage 1: low halves of the index arithmetic
  always_comb begin
    pipe_d[1] = pipe_q[1];
    pipe_d[1].start_diff_lo = {1'b0, pipe_q[1].index[INDEX_HALF_W-1:0]}
                            - {1'b0, pipe_q[1].standby.start_index[INDEX_HALF_W-1:0]};
    pipe_d[1].next_index_lo = {1'b0, pipe_q[1].index[INDEX_HALF_W-1:0]} + (INDEX_HALF_W + 1)'(1);
  end

  // stage 2: start decision and the pass's mode
  logic [INDEX_HALF_W-1:0] s2_start_diff_hi;
  logic                    s2_start_due;
  logic                    s2_start_late;
  logic                    s2_idle;
  logic [             1:0] s2_flags;

  assign s2_start_diff_hi = pipe_q[2].index[INDEX_W-1:INDEX_HALF_W]
                          - pipe_q[2].standby.start_index[INDEX_W-1:INDEX_HALF_W]
                          - INDEX_HALF_W'(pipe_q[2].start_diff_lo[INDEX_HALF_W]);
  assign s2_start_due = !s2_start_diff_hi[INDEX_HALF_W-1];
  assign s2_start_late = s2_start_diff_hi != '0 || pipe_q[2].start_diff_lo[INDEX_HALF_W-1:0] != '0;
  assign s2_idle = pipe_q[2].ctl.state == ChIdle || pipe_q[2].ctl.state == ChArmed;

  always_comb begin
    pipe_d[2] = pipe_q[2];
    pipe_d[2].next_index = {
      pipe_q[2].index[INDEX_W-1:INDEX_HALF_W] + INDEX_HALF_W'(pipe_q[2].next_index_lo[INDEX_HALF_W]),
      pipe_q[2].next_index_lo[INDEX_HALF_W-1:0]
    };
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

  // stages 4 to 6 carry, stage 7 reads the integration state
  for (genvar s = 4; s < MiscReadStage; s++) begin : g_carry
    assign pipe_d[s] = pipe_q[s];
  end

  always_comb begin
    pipe_d[MiscReadStage] = pipe_q[MiscReadStage];
    pipe_d[MiscReadStage].misc = misc_rd[1];
  end

  // stage 8: counter increments
  always_comb begin
    pipe_d[8] = pipe_q[8];
    pipe_d[8].period_count_inc = pipe_q[8].misc.period_count + 32'd1;
    pipe_d[8].samples_inc = pipe_q[8].misc.samples + DUMP_LEN_W'(1);
    pipe_d[8].periods_inc = pipe_q[8].misc.periods + PERIODS_W'(1);
    pipe_d[8].blanked_inc = pipe_q[8].misc.blanked + 32'd1;
    pipe_d[8].slew_count_inc = pipe_q[8].misc.slew_count
                             + SLEW_CNT_W'(pipe_q[8].upd.code_slew_apply)
                             + SLEW_CNT_W'(pipe_q[8].upd.carr_slew_apply);
    pipe_d[8].gen_inc = pipe_q[8].ctl.gen + GEN_W'(1);
  end

  // stage 9: epochs, dumps, commits and the write-back values
  pass_t        s9;
  logic         s9_ran;
  logic         s9_preroll;
  logic         s9_commit;
  logic         s9_int_close;
  logic         s9_natural;
  logic         s9_epoch_dump;
  logic         s9_now_dump;
  logic         s9_truncated;
  logic         s9_blank;
  meas_events_t s9_events;

  assign s9 = pipe_q[9];
  assign s9_ran = s9.running || s9.start_run;
  assign s9_preroll = s9.start_run || (s9.ctl.state == ChPreroll && !s9.ctl.dnow);
  assign s9_commit = s9.ctl.arm && s9.running && nco_wrap;
  assign intctl_take = s9.upd.intctl_ready && nco_wrap;
  assign s9_int_close = intctl_take && s9.upd.intctl.int_vld && s9.tracking;
  assign s9_natural = s9.periods_inc >= s9.misc.int_periods;
  assign s9_epoch_dump = s9.tracking && nco_wrap && (s9_natural || s9_commit || s9_int_close);
  assign s9_now_dump = s9.ctl.state == ChTracking && s9.ctl.dnow;
  assign s9_truncated = s9_now_dump || !s9_natural;
  assign s9_blank = s9_ran && s9.sample_valid && s9.sample_blanked;

  assign s9_events = '{
          late_start: s9.late_start,
          slew_active: s9_ran && nco_slew_busy,
          band_fault: s9_ran && !s9.sample_valid,
          late_update: s9.upd.late,
          discarded: s9.upd.discarded
      };

  always_comb begin
    pipe_d[9] = s9;

    // control
    pipe_d[9].wb_state = s9.ctl.state;
    pipe_d[9].wb_gen = s9.ctl.gen;
    pipe_d[9].wb_flip = 1'b0;
    pipe_d[9].wb_arm_clear = 1'b0;
    pipe_d[9].wb_dnow_clear = 1'b0;
    if (s9.ctl.dnow) begin
      pipe_d[9].wb_state = ChIdle;
      pipe_d[9].wb_arm_clear = 1'b1;
      pipe_d[9].wb_dnow_clear = 1'b1;
    end else if (s9.start) begin
      pipe_d[9].wb_flip = 1'b1;
      pipe_d[9].wb_arm_clear = 1'b1;
      pipe_d[9].wb_gen = s9.gen_inc;
      if (!s9.start_run) begin
        pipe_d[9].wb_state = ChIdle;
      end else if (nco_wrap) begin
        pipe_d[9].wb_state = ChTracking;
      end else begin
        pipe_d[9].wb_state = ChPreroll;
      end
    end else if (s9.running && nco_wrap) begin
      if (s9_preroll) begin
        pipe_d[9].wb_state = ChTracking;
      end
      if (s9_commit) begin
        pipe_d[9].wb_flip = 1'b1;
        pipe_d[9].wb_arm_clear = 1'b1;
        pipe_d[9].wb_gen = s9.gen_inc;
        if (s9.standby.disable_ch) begin
          pipe_d[9].wb_state = ChIdle;
        end
      end
    end

    // NCO state
    pipe_d[9].wb_carr = '{
        carr_cycles: nco_carr_cycles,
        carr_frac: nco_carr_frac,
        carr_freq: s9.carr_freq,
        code_freq: s9.code_freq
    };
    if (s9_commit && s9.standby.load_freq) begin
      pipe_d[9].wb_carr.carr_freq = s9.standby.carr_freq;
      pipe_d[9].wb_carr.code_freq = s9.standby.code_freq;
    end

    pipe_d[9].wb_code.chip = nco_chip;
    pipe_d[9].wb_code.code_frac = nco_code_frac;
    pipe_d[9].wb_code.slew_rem = nco_slew_rem;
    pipe_d[9].wb_code.step = '0;
    if (pipe_d[9].wb_state == ChTracking) begin
      pipe_d[9].wb_code.step = '{
          advance: nco_advance,
          epoch: nco_wrap,
          start: nco_wrap && s9_preroll,
          reseed: s9_commit
      };
    end

    // dump
    pipe_d[9].dump = s9_epoch_dump || s9_now_dump;
    pipe_d[9].acc_keep = s9.tracking && !pipe_d[9].dump;
    pipe_d[9].dump_head = '{
        chan: LaneBase + chan_t'(s9.slot),
        gen: s9.ctl.gen,
        index: s9_now_dump ? s9.index : s9.next_index,
        samples: s9.tracking ? s9.samples_inc : s9.misc.samples,
        flags: '{
            reseed: s9.misc.reseed,
            slew: s9.misc.slew || (s9.tracking && nco_slew_busy),
            first: s9.misc.first,
            invalid: s9.misc.invalid || (s9.tracking && !s9.sample_valid),
            truncated: s9_truncated
        },
        period_count: s9_now_dump ? s9.misc.period_count : s9.period_count_inc,
        carr_freq: s9.carr_freq,
        code_freq: s9.code_freq
    };

    // integration, loop and measurement state
    pipe_d[9].wb_misc = s9.misc;
    if (s9.tracking) begin
      pipe_d[9].wb_misc.samples = s9.samples_inc;
      pipe_d[9].wb_misc.invalid = s9.misc.invalid || !s9.sample_valid;
      pipe_d[9].wb_misc.slew = s9.misc.slew || nco_slew_busy;
      if (nco_wrap) begin
        pipe_d[9].wb_misc.period_count = s9.period_count_inc;
        pipe_d[9].wb_misc.periods = s9.periods_inc;
      end
    end
    if (s9.start_run) begin
      pipe_d[9].wb_misc.int_periods = PERIODS_W'(1);
      pipe_d[9].wb_misc.reseed_gen = s9.gen_inc;
      pipe_d[9].wb_misc.reseed = 1'b1;
    end
    if (s9_preroll && nco_wrap) begin
      pipe_d[9].wb_misc.period_count = '0;
      pipe_d[9].wb_misc.periods = '0;
      pipe_d[9].wb_misc.samples = '0;
      pipe_d[9].wb_misc.invalid = 1'b0;
      pipe_d[9].wb_misc.slew = 1'b0;
      pipe_d[9].wb_misc.first = 1'b1;
    end
    if (pipe_d[9].dump) begin
      pipe_d[9].wb_misc.periods = '0;
      pipe_d[9].wb_misc.samples = '0;
      pipe_d[9].wb_misc.invalid = 1'b0;
      pipe_d[9].wb_misc.slew = 1'b0;
      pipe_d[9].wb_misc.first = 1'b0;
      if (!s9_truncated) begin
        pipe_d[9].wb_misc.reseed = 1'b0;
      end
    end
    if (s9_commit && (s9.standby.load_freq || s9.standby.loop_reset)) begin
      pipe_d[9].wb_misc.reseed_gen = s9.gen_inc;
      pipe_d[9].wb_misc.reseed = 1'b1;
    end
    if (intctl_take && s9.upd.intctl.int_vld) begin
      pipe_d[9].wb_misc.int_periods = s9.upd.intctl.int_periods;
    end
    if (intctl_take && s9.upd.intctl.sec_vld) begin
      pipe_d[9].wb_misc.sec_index = s9.upd.intctl.sec_index;
    end
    if (s9.upd.status_apply && s9.upd.status.cn0_vld) begin
      pipe_d[9].wb_misc.cn0 = s9.upd.status.cn0;
    end
    if (s9.upd.status_apply && s9.upd.status.lock_vld) begin
      pipe_d[9].wb_misc.lock = s9.upd.status.lock;
    end
    pipe_d[9].wb_misc.slew_count = s9.slew_count_inc;

    // measurement counters restart at a latched epoch, with this pass's sample
    pipe_d[9].events = s9_events;
    if (s9.meas) begin
      pipe_d[9].wb_misc.blanked = 32'(s9_blank);
      pipe_d[9].wb_misc.events  = s9_events;
    end else begin
      pipe_d[9].wb_misc.blanked = s9_blank ? s9.blanked_inc : s9.misc.blanked;
      pipe_d[9].wb_misc.events  = s9.misc.events | s9_events;
    end
  end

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
          late_update: pipe_q[LANE_WB].valid && pipe_q[LANE_WB].events.late_update
      };
    end
  end

  // slot pipeline integrity
  `CSH_ASSERT_STATIC(WriteBackInRound, LANE_WB <= SLOTS - 1)
  `CSH_ASSERT(RoundAdvances, pipe_q[1].valid |-> round_i.slot == ($past(round_i.slot)
                             == slot_t'(SLOTS - 1) ? '0 : $past(round_i.slot) + 1'b1), clk_i,
              rst_ni)
  `CSH_ASSERT(WriteBackSlot, pipe_q[LANE_WB].valid |-> pipe_q[LANE_WB].slot == $past(round_i.slot,
                                                                                     LANE_WB),
              clk_i, rst_ni)
  for (genvar s = 1; s <= LANE_WB; s++) begin : g_no_bypass
    `CSH_ASSERT_NEVER(HeadSlotInFlight, pipe_q[s].valid && pipe_q[s].slot == round_i.slot, clk_i,
                      rst_ni)
  end
  `CSH_ASSERT(CodegenResponseSlot,
              pipe_q[RSP_STAGE].valid |-> codegen_rsp.slot == pipe_q[RSP_STAGE].slot, clk_i, rst_ni)

  // commit atomicity: a flip is written back only by the pass that read the arm bit
  `CSH_ASSERT_NEVER(
      FlipWhileBankWritten,
      pipe_q[LANE_WB].valid && pipe_q[LANE_WB].wb_flip && codegen_wr_valid && codegen_wr.slot == pipe_q[LANE_WB].slot,
      clk_i, rst_ni)

  // outputs
  `CSH_ASSERT_KNOWN(DumpValidKnown, dump_valid_o, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(EventKnown, event_o, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(CommitReadyKnown, commit_ready_o, clk_i, rst_ni)
  `CSH_ASSERT(
      DumpOnlyTracking,
      pipe_q[LANE_WB].valid && pipe_q[LANE_WB].dump |-> pipe_q[LANE_WB].ctl.state == ChTracking,
      clk_i, rst_ni)

endmodule
