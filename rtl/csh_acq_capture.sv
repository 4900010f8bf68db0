`include "csh_assert.svh"

module csh_acq_capture
  import csh_pkg::*;
  import csh_acq_pkg::*;
  import csh_acq_ctrl_pkg::*;
  import csh_corr_lane_pkg::*;
#(
    parameter int unsigned NumBands = 3
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           test_en_i,
    input  round_t                         round_i,
    input  sample3_t        [NumBands-1:0] samples_i,
    input  logic                           arm_i,
    input  logic                           stop_i,
    input  acq_cap_cfg_t                   cfg_i,
    input  acq_dec_e                       dec_i,
    output logic                           cap_start_o,
    output logic                           cap_valid_o,
    output acq_sample_t                    cap_sample_o,
    output logic                           done_o,
    output acq_cap_status_t                status_o
);

  localparam int unsigned Stages = 8;
  localparam int unsigned IndexHalf = INDEX_W / 2;
  localparam int unsigned ReqW = 16;

  typedef logic signed [3:0] level_t;
  typedef logic signed [WIPE_W-1:0] wipe_t;
  typedef logic signed [ACQ_CAP_SUM_W-1:0] sum_t;
  typedef logic signed [ReqW-1:0] req_t;

  function automatic level_t level(logic [2:0] code);
    level_t magnitude;
    magnitude = level_t'({code[1:0], 1'b1});
    return code[2] ? -magnitude : magnitude;
  endfunction

  // one step of the round pipeline per cycle after the round start
  logic [Stages-1:0] tick_q;
  logic              waiting_q;
  logic              active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q <= '0;
    end else begin
      tick_q <= {tick_q[Stages-2:0], round_i.start};
    end
  end

  // Everything but the round pipeline runs on a clock that stops 15 edges after the capture ends,
  // once the last sample has left. The round pipeline stays on the free clock, so a capture armed
  // in mid-round never sees the steps of a round that started while the clock was stopped.
  localparam int unsigned DrainEdges = 15;
  localparam int unsigned DrainW = $clog2(DrainEdges + 1);

  logic [DrainW-1:0] drain_q;
  logic              clk_en;
  logic              cap_clk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= DrainW'(DrainEdges);
    end else if (arm_i || waiting_q || active_q) begin
      drain_q <= DrainW'(DrainEdges);
    end else if (drain_q != '0) begin
      drain_q <= drain_q - 1'b1;
    end
  end

  assign clk_en = arm_i || waiting_q || active_q || drain_q != '0;

  csh_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en),
      .test_en_i(test_en_i),
      .clk_o    (cap_clk)
  );

  // round sample of the selected band
  sample3_t sample_q;
  logic     bad_q;
  index_t   index_q;
  logic     round_armed_q;

  // validity travels in bad_q, and a band fault always comes with invalid samples
  logic     unused_valid;
  assign unused_valid = sample_q.valid;

  always_ff @(posedge cap_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q      <= '0;
      bad_q         <= 1'b0;
      index_q       <= '0;
      round_armed_q <= 1'b0;
    end else if (round_i.start) begin
      round_armed_q <= waiting_q && !arm_i && !stop_i;
      sample_q <= '0;
      bad_q    <= 1'b1;
      for (int b = 0; b < NumBands; b++) begin
        if (cfg_i.band == BAND_W'(b)) begin
          sample_q <= samples_i[b];
          bad_q    <= ~samples_i[b].valid;
        end
      end
      index_q <= round_i.index;
    end else if (stop_i) begin
      round_armed_q <= 1'b0;
    end
  end

  // start compare in two halves
  logic [  IndexHalf:0] diff_low_q;
  logic                 go_q;
  logic                 past_q;

  logic [IndexHalf-1:0] diff_high;

  assign diff_high = index_q[INDEX_W-1:IndexHalf] - cfg_i.start_index[INDEX_W-1:IndexHalf] -
      IndexHalf'(diff_low_q[IndexHalf]);

  always_ff @(posedge cap_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_low_q <= '0;
      go_q       <= 1'b0;
      past_q     <= 1'b0;
    end else begin
      if (tick_q[0]) begin
        diff_low_q <= {1'b0, index_q[IndexHalf-1:0]} - {1'b0, cfg_i.start_index[IndexHalf-1:0]};
      end
      if (tick_q[1]) begin
        go_q   <= cfg_i.start_now || !diff_high[IndexHalf-1];
        past_q <= !cfg_i.start_now && (diff_high != '0 || diff_low_q[IndexHalf-1:0] != '0);
      end
    end
  end

  // sample, millisecond and round counters
  logic                  begin_now;
  logic                  use_round;
  logic [ ACQ_DEC_W-1:0] sub_q;
  logic [ACQ_SPMS_W-1:0] samp_q;
  logic [  ACQ_MS_W-1:0] ms_q;
  logic                  last_sub;
  logic                  last_samp;
  logic                  last_ms;
  logic [ ACQ_DEC_W-1:0] rounds;
  logic [ACQ_SPMS_W-1:0] spms;

  assign rounds    = rounds_of(dec_i);
  assign spms      = spms_of(dec_i);
  // only rounds that start after the arming cycle are compared, so the compare sees the new index
  assign begin_now = tick_q[2] && waiting_q && round_armed_q && go_q && !stop_i;
  assign use_round = begin_now || (tick_q[2] && active_q && !stop_i);
  assign last_sub  = sub_q == rounds - ACQ_DEC_W'(1);
  assign last_samp = samp_q == spms - ACQ_SPMS_W'(1);
  assign last_ms   = ms_q == cfg_i.noncoh_m1 + ACQ_MS_W'(1);

  logic last_round;
  assign last_round = last_sub && last_samp && last_ms;

  always_ff @(posedge cap_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      active_q  <= 1'b0;
      sub_q     <= '0;
      samp_q    <= '0;
      ms_q      <= '0;
    end else if (stop_i) begin
      waiting_q <= 1'b0;
      active_q  <= 1'b0;
    end else if (arm_i) begin
      waiting_q <= 1'b1;
      active_q  <= 1'b0;
      sub_q     <= '0;
      samp_q    <= '0;
      ms_q      <= '0;
    end else if (use_round) begin
      waiting_q <= 1'b0;
      active_q  <= !last_round;
      sub_q     <= last_sub ? '0 : sub_q + ACQ_DEC_W'(1);
      if (last_sub) begin
        samp_q <= last_samp ? '0 : samp_q + ACQ_SPMS_W'(1);
        if (last_samp) begin
          ms_q <= ms_q + ACQ_MS_W'(1);
        end
      end
    end
  end

  // capture status
  acq_cap_status_t status_q;

  always_ff @(posedge cap_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else if (arm_i) begin
      status_q <= '0;
    end else if (use_round) begin
      if (begin_now) begin
        status_q.start_index <= index_q;
        status_q.late        <= past_q;
      end
      if (bad_q) begin
        status_q.invalid <= 1'b1;
      end
      if (sample_q.blanked) begin
        status_q.blanked <= status_q.blanked + ACQ_BLANK_W'(1);
      end
    end
  end

  // mixing to the centre frequency
  logic        [ NCO_W-1:0] phase_q;
  logic signed [TRIG_W-1:0] cos_value;
  logic signed [TRIG_W-1:0] sin_value;

  csh_lane_carrier_table u_table (
      .phase_i(phase_q[NCO_W-1-:TRIG_ADDR_W]),
      .cos_o  (cos_value),
      .sin_o  (sin_value)
  );

  logic                     use_q;
  logic                     zero_q;
  logic                     dump_q;
  logic                     first_q;
  logic                     last_q;
  level_t                   level_i_q;
  level_t                   level_q_q;
  logic signed [TRIG_W-1:0] cos_q;
  logic signed [TRIG_W-1:0] sin_q;

  always_ff @(posedge cap_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_q    <= 1'b0;
      dump_q    <= 1'b0;
      first_q   <= 1'b0;
      last_q    <= 1'b0;
      level_i_q <= '0;
      level_q_q <= '0;
      cos_q     <= '0;
      sin_q     <= '0;
    end else if (tick_q[2]) begin
      zero_q    <= bad_q || sample_q.blanked;
      dump_q    <= last_sub;
      first_q   <= sub_q == '0;
      last_q    <= last_round;
      level_i_q <= level(sample_q.i);
      level_q_q <= level(sample_q.q);
    end else if (tick_q[3]) begin
      cos_q <= cos_value;
      sin_q <= sin_value;
    end
  end

  // a stop clears the round's use in every cycle of the pipeline
  always_ff @(posedge cap_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      use_q <= 1'b0;
    end else if (stop_i) begin
      use_q <= 1'b0;
    end else if (tick_q[2]) begin
      use_q <= use_round;
    end
  end

  always_ff @(posedge cap_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (arm_i) begin
      phase_q <= '0;
    end else if (tick_q[3] && use_q) begin
      phase_q <= phase_q + cfg_i.centre;
    end
  end

  // products, then the wiped sample
  wipe_t ic_q;
  wipe_t qs_q;
  wipe_t qc_q;
  wipe_t is_q;
  wipe_t iw_q;
  wipe_t qw_q;

  always_ff @(posedge cap_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ic_q <= '0;
      qs_q <= '0;
      qc_q <= '0;
      is_q <= '0;
      iw_q <= '0;
      qw_q <= '0;
    end else begin
      if (tick_q[4]) begin
        ic_q <= wipe_t'(level_i_q) * wipe_t'(cos_q);
        qs_q <= wipe_t'(level_q_q) * wipe_t'(sin_q);
        qc_q <= wipe_t'(level_q_q) * wipe_t'(cos_q);
        is_q <= wipe_t'(level_i_q) * wipe_t'(sin_q);
      end
      if (tick_q[5]) begin
        iw_q <= zero_q ? '0 : ic_q + qs_q;
        qw_q <= zero_q ? '0 : qc_q - is_q;
      end
    end
  end

  // integrate and dump
  sum_t sum_i_q;
  sum_t sum_q_q;
  sum_t next_i;
  sum_t next_q;

  assign next_i = (first_q ? sum_t'(0) : sum_i_q) + sum_t'(iw_q);
  assign next_q = (first_q ? sum_t'(0) : sum_q_q) + sum_t'(qw_q);

  logic dump_valid_q;
  logic dump_last_q;

  always_ff @(posedge cap_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_i_q      <= '0;
      sum_q_q      <= '0;
      dump_valid_q <= 1'b0;
      dump_last_q  <= 1'b0;
    end else begin
      dump_valid_q <= 1'b0;
      dump_last_q  <= 1'b0;
      if (tick_q[6] && use_q && !stop_i) begin
        sum_i_q      <= next_i;
        sum_q_q      <= next_q;
        dump_valid_q <= dump_q;
        dump_last_q  <= last_q;
      end
    end
  end

  // requantization to four bits, rounding half up and saturating
  function automatic logic signed [ACQ_SAMP_W-1:0] requantize(
      sum_t sum, logic [ACQ_SHIFT_W-1:0] shift, req_t half);
    req_t rounded;
    req_t shifted;
    rounded = req_t'(sum) + half;
    shifted = rounded >>> shift;
    if (shifted > req_t'(ACQ_SAMP_MAX)) begin
      return ACQ_SAMP_W'(ACQ_SAMP_MAX);
    end
    if (shifted < req_t'(ACQ_SAMP_MIN)) begin
      return ACQ_SAMP_W'(ACQ_SAMP_MIN);
    end
    return shifted[ACQ_SAMP_W-1:0];
  endfunction

  // the requantizers load every shift bit many times, so each reads its own copy of the shift and
  // of its rounding half, taken from the configuration a cycle late and long before the first sum
  (* keep *) logic [ACQ_SHIFT_W-1:0] shift_i_q;
  (* keep *) logic [ACQ_SHIFT_W-1:0] shift_q_q;
  (* keep *) req_t half_i_q;
  (* keep *) req_t half_q_q;
  req_t half;

  assign half = cfg_i.shift == '0 ? '0 : req_t'(1) <<< (cfg_i.shift - ACQ_SHIFT_W'(1));

  always_ff @(posedge cap_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_i_q <= '0;
      shift_q_q <= '0;
      half_i_q  <= '0;
      half_q_q  <= '0;
    end else begin
      shift_i_q <= cfg_i.shift;
      shift_q_q <= cfg_i.shift;
      half_i_q  <= half;
      half_q_q  <= half;
    end
  end

  logic        cap_valid_q;
  logic        done_q;
  acq_sample_t cap_sample_q;
  logic        cap_start_q;

  always_ff @(posedge cap_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_valid_q  <= 1'b0;
      done_q       <= 1'b0;
      cap_sample_q <= '0;
      cap_start_q  <= 1'b0;
    end else begin
      cap_valid_q <= dump_valid_q && !stop_i;
      done_q      <= dump_last_q && !stop_i;
      cap_start_q <= begin_now;
      if (dump_valid_q) begin
        cap_sample_q.i <= requantize(sum_i_q, shift_i_q, half_i_q);
        cap_sample_q.q <= requantize(sum_q_q, shift_q_q, half_q_q);
      end
    end
  end

  assign cap_start_o  = cap_start_q;
  assign cap_valid_o  = cap_valid_q;
  assign cap_sample_o = cap_sample_q;
  assign done_o       = done_q;
  assign status_o     = status_q;

  logic unused_round;
  assign unused_round = ^{round_i.slot, round_i.meas_epoch};

  `CSH_ASSERT(RoundPipelineDrained, round_i.start |-> tick_q == '0, clk_i, rst_ni)
  `CSH_ASSERT(ShiftCopies, dump_valid_q |-> shift_i_q == cfg_i.shift && shift_q_q == cfg_i.shift,
              clk_i, rst_ni)
  `CSH_ASSERT(HalfCopies, dump_valid_q |-> half_i_q == half && half_q_q == half, clk_i, rst_ni)
  `CSH_ASSERT(DoneWithLastSample, done_o |-> cap_valid_o, clk_i, rst_ni)
  `CSH_ASSERT(SamplesSpaced, cap_valid_o |=> !cap_valid_o [* 27], clk_i, rst_ni)
  `CSH_ASSERT(BandInBuild, (waiting_q || active_q) |-> 32'(cfg_i.band) < NumBands, clk_i, rst_ni)
  `CSH_ASSERT(NotArmedTwice, arm_i |-> !waiting_q && !active_q, clk_i, rst_ni)
  `CSH_ASSERT(QuietWhenGated,
              !clk_en |-> !use_q && !dump_valid_q && !cap_valid_o && !cap_start_o && !done_o,
              clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(CapValidKnown, {cap_start_o, cap_valid_o, done_o}, clk_i, rst_ni)

endmodule
