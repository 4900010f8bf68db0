`include "csh_assert.svh"

module csh_lane_decide
  import csh_pkg::*;
  import csh_corr_lane_pkg::*;
#(
    parameter int unsigned LaneIndex = 0
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  pass_t pass_i,
    output pass_t pass_o,
    output logic  intctl_take_o
);

  localparam chan_t LaneBase = chan_t'(LaneIndex * SLOTS);

  pass_t        dec;
  logic         dec_ran;
  logic         dec_preroll;
  logic         dec_commit;
  logic         dec_int_close;
  logic         dec_natural;
  logic         dec_epoch_dump;
  logic         dec_now_dump;
  logic         dec_truncated;
  logic         dec_blank;
  meas_events_t dec_events;
  logic         intctl_take;
  index_t       dec_next_index;

  assign dec = pass_i;
  assign dec_ran = dec.running || dec.start_run;
  assign dec_preroll = dec.start_run || (dec.ctl.state == ChPreroll && !dec.ctl.dnow);
  assign dec_commit = dec.ctl.arm && dec.running && dec.nco.wrap;
  assign intctl_take = dec.upd.intctl_ready && dec.nco.wrap;
  assign dec_int_close = intctl_take && dec.upd.intctl.int_vld && dec.tracking;
  assign dec_natural = dec.periods_inc >= dec.misc.int_periods;
  assign dec_epoch_dump = dec.tracking && dec.nco.wrap && (dec_natural || dec_commit || dec_int_close);
  assign dec_now_dump = dec.ctl.state == ChTracking && dec.ctl.dnow;
  assign dec_truncated = dec_now_dump || !dec_natural;
  assign dec_blank = dec_ran && dec.sample_valid && dec.sample_blanked;

  // high half of the next index, after the low half of stage 9
  assign dec_next_index = {
    dec.index[INDEX_W-1:INDEX_HALF_W] + INDEX_HALF_W'(dec.next_index_lo[INDEX_HALF_W]),
    dec.next_index_lo[INDEX_HALF_W-1:0]
  };

  assign dec_events = '{
          late_start: dec.late_start,
          slew_active: dec_ran && dec.nco.slew_busy,
          band_fault: dec_ran && !dec.sample_valid,
          late_update: dec.upd.late,
          discarded: dec.upd.discarded
      };

  always_comb begin
    pass_o = dec;

    // control
    pass_o.wb_state = dec.ctl.state;
    pass_o.wb_gen = dec.ctl.gen;
    pass_o.wb_flip = 1'b0;
    pass_o.wb_arm_clear = 1'b0;
    pass_o.wb_dnow_clear = 1'b0;
    if (dec.ctl.dnow) begin
      pass_o.wb_state = ChIdle;
      pass_o.wb_arm_clear = 1'b1;
      pass_o.wb_dnow_clear = 1'b1;
    end else if (dec.start) begin
      pass_o.wb_flip = 1'b1;
      pass_o.wb_arm_clear = 1'b1;
      pass_o.wb_gen = dec.gen_inc;
      if (!dec.start_run) begin
        pass_o.wb_state = ChIdle;
      end else if (dec.nco.wrap) begin
        pass_o.wb_state = ChTracking;
      end else begin
        pass_o.wb_state = ChPreroll;
      end
    end else if (dec.running && dec.nco.wrap) begin
      if (dec_preroll) begin
        pass_o.wb_state = ChTracking;
      end
      if (dec_commit) begin
        pass_o.wb_flip = 1'b1;
        pass_o.wb_arm_clear = 1'b1;
        pass_o.wb_gen = dec.gen_inc;
        if (dec.standby.disable_ch) begin
          pass_o.wb_state = ChIdle;
        end
      end
    end

    // dump
    pass_o.dump = dec_epoch_dump || dec_now_dump;
    pass_o.acc_keep = dec.tracking && !pass_o.dump;
    pass_o.dump_head = '{
        chan: LaneBase + chan_t'(dec.slot),
        gen: dec.ctl.gen,
        index: dec_now_dump ? dec.index : dec_next_index,
        samples: dec.tracking ? dec.samples_inc : dec.misc.samples,
        flags: '{
            reseed: dec.misc.reseed,
            slew: dec.misc.slew || (dec.tracking && dec.nco.slew_busy),
            first: dec.misc.first,
            invalid: dec.misc.invalid || (dec.tracking && !dec.sample_valid),
            truncated: dec_truncated
        },
        period_count: dec_now_dump ? dec.misc.period_count : dec.period_count_inc,
        carr_freq: dec.carr_freq,
        code_freq: dec.code_freq
    };

    // integration, loop and measurement state
    pass_o.wb_misc = dec.misc;
    // reseed generation at most 64 behind
    if ((dec.start || dec_commit) && dec.reseed_lag_full) begin
      pass_o.wb_misc.reseed_gen = dec.reseed_gen_inc;
    end
    if (dec.tracking) begin
      pass_o.wb_misc.samples = dec.samples_inc;
      pass_o.wb_misc.invalid = dec.misc.invalid || !dec.sample_valid;
      pass_o.wb_misc.slew = dec.misc.slew || dec.nco.slew_busy;
      if (dec.nco.wrap) begin
        pass_o.wb_misc.period_count = dec.period_count_inc;
        pass_o.wb_misc.periods = dec.periods_inc;
      end
    end
    if (dec.start_run) begin
      pass_o.wb_misc.int_periods = PERIODS_W'(1);
      pass_o.wb_misc.reseed_gen = dec.gen_inc;
      pass_o.wb_misc.reseed = 1'b1;
    end
    if (dec_preroll && dec.nco.wrap) begin
      pass_o.wb_misc.period_count = '0;
      pass_o.wb_misc.periods = '0;
      pass_o.wb_misc.samples = '0;
      pass_o.wb_misc.invalid = 1'b0;
      pass_o.wb_misc.slew = 1'b0;
      pass_o.wb_misc.first = 1'b1;
    end
    if (pass_o.dump) begin
      pass_o.wb_misc.periods = '0;
      pass_o.wb_misc.samples = '0;
      pass_o.wb_misc.invalid = 1'b0;
      pass_o.wb_misc.slew = 1'b0;
      pass_o.wb_misc.first = 1'b0;
      if (!dec_truncated) begin
        pass_o.wb_misc.reseed = 1'b0;
      end
    end
    if (dec_commit && (dec.standby.load_freq || dec.standby.loop_reset)) begin
      pass_o.wb_misc.reseed_gen = dec.gen_inc;
      pass_o.wb_misc.reseed = 1'b1;
    end
    if (intctl_take && dec.upd.intctl.int_vld) begin
      pass_o.wb_misc.int_periods = dec.upd.intctl.int_periods;
    end
    if (dec.upd.status_apply && dec.upd.status.cn0_vld) begin
      pass_o.wb_misc.cn0 = dec.upd.status.cn0;
    end
    if (dec.upd.status_apply && dec.upd.status.lock_vld) begin
      pass_o.wb_misc.lock = dec.upd.status.lock;
    end
    pass_o.wb_misc.slew_count = dec.slew_count_inc;

    // measurement counters restart at a latched epoch, with this pass's sample
    pass_o.events = dec_events;
    if (dec.meas) begin
      pass_o.wb_misc.blanked = 32'(dec_blank);
      pass_o.wb_misc.events  = dec_events;
    end else begin
      pass_o.wb_misc.blanked = dec_blank ? dec.blanked_inc : dec.misc.blanked;
      pass_o.wb_misc.events  = dec.misc.events | dec_events;
    end
  end

  assign intctl_take_o = intctl_take;

  // records of the current generation are never taken for old ones
  `CSH_ASSERT(
      ReseedLagBounded,
      pass_o.valid |-> 32'(GEN_W'(pass_o.wb_gen - pass_o.wb_misc.reseed_gen)) <= RESEED_LAG_MAX,
      clk_i, rst_ni)
  `CSH_ASSERT(DumpOnlyTracking, pass_o.valid && pass_o.dump |-> pass_o.ctl.state == ChTracking,
              clk_i, rst_ni)

endmodule
