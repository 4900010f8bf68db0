`include "csh_assert.svh"

module csh_band_agc
  import csh_pkg::*;
  import csh_band_if_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  slot_t                       slot_i,
    input  agc_sample_t                 sample_i,
    input  agc_cfg_t                    cfg_i,
    input  logic                        restart_i,
    input  logic                        word_wr_i,
    input  logic        [    AGC_W-1:0] word_wdata_i,
    output logic        [    AGC_W-1:0] word_o,
    output logic                        word_changed_o,
    output logic        [AGC_ACC_W-1:0] acc_o,
    output logic                        seed_valid_o,
    output logic        [  FLOOR_W-1:0] seed_o,
    output logic                        lockout_o
);

  localparam slot_t TakeSlot = slot_t'(3);
  localparam int unsigned ProdW = AGC_TARGET_W + AGC_COUNT_W;
  localparam int unsigned QuarterW = AGC_COUNT_W / 4;
  localparam int unsigned TopQuarterW = AGC_COUNT_W - 3 * QuarterW;
  localparam int unsigned PartW = AGC_TARGET_W + TopQuarterW;
  localparam int unsigned ErrW = ProdW + 2;
  localparam int unsigned ErrLowW = ErrW / 2;
  localparam int unsigned ErrHighW = ErrW - ErrLowW;
  localparam int unsigned ErrLowSumW = ErrLowW + 3;
  localparam int unsigned ErrCarryW = ErrLowSumW - ErrLowW;
  localparam int unsigned ErrShiftW = AGC_TARGET_W + 2;
  localparam int unsigned StepW = ErrShiftW + AGC_GAIN_W + 1;
  localparam int unsigned SeedW = AGC_SUM_W + FLOOR_FRAC_W;
  localparam logic [AGC_ACC_W-1:0] AccReset = AGC_ACC_W'(6'h20) << AGC_FRAC_W;

  // sample of the statistic
  logic             take_valid_q;
  logic             take_pulse_q;
  logic [ENV_W-1:0] take_mag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_valid_q <= 1'b0;
      take_pulse_q <= 1'b0;
      take_mag_q   <= '0;
    end else begin
      take_valid_q <= slot_i == TakeSlot && sample_i.valid;
      if (slot_i == TakeSlot) begin
        take_pulse_q <= sample_i.pulse;
        take_mag_q   <= envelope(sample_i.iq);
      end
    end
  end

  // window sums of all samples and of the samples outside pulses
  logic [AGC_COUNT_W-1:0] pos_q;
  logic [  AGC_SUM_W-1:0] sum_all_q;
  logic [  AGC_SUM_W-1:0] sum_incl_q;
  logic [AGC_COUNT_W-1:0] count_incl_q;
  logic [AGC_COUNT_W-1:0] count_flag_q;
  logic [  AGC_SUM_W-1:0] sum_all_next;
  logic [  AGC_SUM_W-1:0] sum_incl_next;
  logic [AGC_COUNT_W-1:0] count_incl_next;
  logic [AGC_COUNT_W-1:0] count_flag_next;
  logic                   window_end;
  logic                   lock_next;

  assign sum_all_next = sum_all_q + AGC_SUM_W'(take_mag_q);
  assign sum_incl_next = take_pulse_q ? sum_incl_q : sum_incl_q + AGC_SUM_W'(take_mag_q);
  assign count_incl_next = take_pulse_q ? count_incl_q : count_incl_q + AGC_COUNT_W'(1);
  assign count_flag_next = take_pulse_q ? count_flag_q + AGC_COUNT_W'(1) : count_flag_q;
  assign window_end      = take_valid_q &&
                           pos_q == (AGC_COUNT_W'(1) << cfg_i.window_log2) - AGC_COUNT_W'(1);

  // the lockout is decided as the window closes, from the count before its last sample, so
  // the compare stays out of the products
  assign lock_next = take_pulse_q ? count_flag_q >= AGC_COUNT_W'(cfg_i.lock_limit) :
      count_flag_q > AGC_COUNT_W'(cfg_i.lock_limit);

  // closed window, with the settings it closed under
  logic                       done_q;
  logic     [  AGC_SUM_W-1:0] done_all_q;
  logic     [  AGC_SUM_W-1:0] done_incl_q;
  logic     [AGC_COUNT_W-1:0] done_count_q;
  logic                       done_lock_q;
  agc_cfg_t                   done_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q        <= '0;
      sum_all_q    <= '0;
      sum_incl_q   <= '0;
      count_incl_q <= '0;
      count_flag_q <= '0;
      done_q       <= 1'b0;
      done_all_q   <= '0;
      done_incl_q  <= '0;
      done_count_q <= '0;
      done_lock_q  <= 1'b0;
      done_cfg_q   <= '0;
    end else begin
      done_q <= 1'b0;
      if (restart_i) begin
        pos_q        <= '0;
        sum_all_q    <= '0;
        sum_incl_q   <= '0;
        count_incl_q <= '0;
        count_flag_q <= '0;
      end else if (window_end) begin
        done_q       <= 1'b1;
        done_all_q   <= sum_all_next;
        done_incl_q  <= sum_incl_next;
        done_count_q <= count_incl_next;
        done_lock_q  <= lock_next;
        done_cfg_q   <= cfg_i;
        pos_q        <= '0;
        sum_all_q    <= '0;
        sum_incl_q   <= '0;
        count_incl_q <= '0;
        count_flag_q <= '0;
      end else if (take_valid_q) begin
        pos_q        <= pos_q + AGC_COUNT_W'(1);
        sum_all_q    <= sum_all_next;
        sum_incl_q   <= sum_incl_next;
        count_incl_q <= count_incl_next;
        count_flag_q <= count_flag_next;
      end
    end
  end

  // two copies of the target split its load over the four products
  (* keep *) logic [1:0][AGC_TARGET_W-1:0] done_target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_target_q <= '0;
    end else if (window_end && !restart_i) begin
      done_target_q <= {2{cfg_i.target}};
    end
  end

  // stage a: floor seed and target times count
  logic     [    SeedW-1:0] seed_wide;
  logic                     a_valid_q;
  logic                     a_lock_q;
  logic     [  FLOOR_W-1:0] a_seed_q;
  logic     [    ProdW-1:0] a_low_q;
  logic     [AGC_SUM_W-1:0] a_sum_q;
  agc_cfg_t                 a_cfg_q;
  logic     [    ProdW-1:0] prod_low;

  assign seed_wide = (SeedW'(done_all_q) << FLOOR_FRAC_W) >> done_cfg_q.window_log2;

  // target times count in four parts of the count, added in stage b; under a lockout the
  // count is the window length
  logic [2:0][PartW-1:0] prod_part;
  logic [2:0][PartW-1:0] a_part_q;

  assign prod_low = done_lock_q ? ProdW'(done_target_q[0]) << done_cfg_q.window_log2 :
      ProdW'(done_target_q[0]) * ProdW'(done_count_q[QuarterW-1:0]);
  assign prod_part[0] = PartW'(done_target_q[0]) * PartW'(done_count_q[QuarterW+:QuarterW]);
  assign prod_part[1] = PartW'(done_target_q[1]) * PartW'(done_count_q[2*QuarterW+:QuarterW]);
  assign prod_part[2] = PartW'(done_target_q[1]) * PartW'(done_count_q[AGC_COUNT_W-1:3*QuarterW]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_part_q <= '0;
    end else if (done_q) begin
      a_part_q <= done_lock_q ? '0 : prod_part;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_lock_q  <= 1'b0;
      a_seed_q  <= '0;
      a_low_q   <= '0;
      a_sum_q   <= '0;
      a_cfg_q   <= '0;
    end else begin
      a_valid_q <= done_q;
      if (done_q) begin
        a_lock_q <= done_lock_q;
        a_seed_q <= FLOOR_W'(seed_wide);
        a_low_q  <= prod_low;
        a_sum_q  <= done_lock_q ? done_all_q : done_incl_q;
        a_cfg_q  <= done_cfg_q;
      end
    end
  end

  assign seed_valid_o = a_valid_q && a_lock_q;
  assign seed_o       = a_seed_q;
  assign lockout_o    = a_valid_q && a_lock_q;

  // stage b to d: error, error per sample, step
  logic                         b_valid_q;
  agc_cfg_t                     b_cfg_q;
  logic                         c_valid_q;
  logic signed [ ErrShiftW-1:0] c_err_q;
  logic        [AGC_GAIN_W-1:0] c_gain_q;
  logic                         c_loop_q;
  logic                         d_valid_q;
  logic signed [     StepW-1:0] d_step_q;
  logic                         d_loop_q;
  logic signed [      ErrW-1:0] err_shifted;

  // the error is formed in a low and a high part, and the carry of the low part is added in
  // the next stage, before the shift
  logic        [      ErrW-1:0] prod_low_wide;
  logic        [      ErrW-1:0] part_wide     [3];
  logic        [      ErrW-1:0] sum_wide;
  logic signed [ErrLowSumW-1:0] err_low;
  logic        [  ErrHighW-1:0] err_high;
  logic        [   ErrLowW-1:0] b_err_low_q;
  logic signed [ ErrCarryW-1:0] b_err_carry_q;
  logic        [  ErrHighW-1:0] b_err_high_q;
  logic signed [      ErrW-1:0] err;

  function automatic logic signed [ErrLowSumW-1:0] low_sum(
      logic [ErrLowW-1:0] prod, logic [ErrLowW-1:0] part_a, logic [ErrLowW-1:0] part_b,
      logic [ErrLowW-1:0] part_c, logic [ErrLowW-1:0] sum);
    return $signed({ErrCarryW'(0), prod}) + $signed({ErrCarryW'(0), part_a}) + $signed(
        {ErrCarryW'(0), part_b}) + $signed({ErrCarryW'(0), part_c}) - $signed({ErrCarryW'(0), sum});
  endfunction

  assign prod_low_wide = ErrW'(a_low_q);
  assign part_wide[0] = ErrW'(a_part_q[0]) << QuarterW;
  assign part_wide[1] = ErrW'(a_part_q[1]) << (2 * QuarterW);
  assign part_wide[2] = ErrW'(a_part_q[2]) << (3 * QuarterW);
  assign sum_wide = ErrW'(a_sum_q);
  assign err_low = low_sum(
      prod_low_wide[ErrLowW-1:0],
      part_wide[0][ErrLowW-1:0],
      part_wide[1][ErrLowW-1:0],
      part_wide[2][ErrLowW-1:0],
      sum_wide[ErrLowW-1:0]
  );
  assign err_high = prod_low_wide[ErrW-1:ErrLowW] + part_wide[0][ErrW-1:ErrLowW] +
      part_wide[1][ErrW-1:ErrLowW] + part_wide[2][ErrW-1:ErrLowW] - sum_wide[ErrW-1:ErrLowW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_err_low_q   <= '0;
      b_err_carry_q <= '0;
      b_err_high_q  <= '0;
    end else if (a_valid_q) begin
      b_err_low_q   <= err_low[ErrLowW-1:0];
      b_err_carry_q <= err_low[ErrLowSumW-1:ErrLowW];
      b_err_high_q  <= err_high;
    end
  end

  assign err = $signed({b_err_high_q + ErrHighW'(b_err_carry_q), b_err_low_q});
  assign err_shifted = err >>> b_cfg_q.window_log2;

  // the seed is at most 256 in FLOOR_FRAC_W fraction bits, and the error per sample fits
  // ErrShiftW bits, because every sum is at most 256 times its count
  logic unused_high;
  assign unused_high = ^{seed_wide[SeedW-1:FLOOR_W], err_shifted[ErrW-1:ErrShiftW],
                         b_cfg_q.target, b_cfg_q.lock_limit};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_cfg_q   <= '0;
      c_valid_q <= 1'b0;
      c_err_q   <= '0;
      c_gain_q  <= '0;
      c_loop_q  <= 1'b0;
      d_valid_q <= 1'b0;
      d_step_q  <= '0;
      d_loop_q  <= 1'b0;
    end else begin
      b_valid_q <= a_valid_q;
      c_valid_q <= b_valid_q;
      d_valid_q <= c_valid_q;
      if (a_valid_q) begin
        b_cfg_q <= a_cfg_q;
      end
      if (b_valid_q) begin
        c_err_q  <= ErrShiftW'(err_shifted);
        c_gain_q <= b_cfg_q.gain;
        c_loop_q <= b_cfg_q.loop;
      end
      if (c_valid_q) begin
        d_step_q <= StepW'(c_err_q * $signed({1'b0, c_gain_q}));
        d_loop_q <= c_loop_q;
      end
    end
  end

  // stage e: integrator, clamped to the word range; a host write of the word wins
  logic        [AGC_ACC_W-1:0] acc_q;
  logic        [    AGC_W-1:0] word_q;
  logic                        changed_q;
  logic signed [AGC_ACC_W+1:0] acc_sum;
  logic        [AGC_ACC_W-1:0] acc_next;

  assign acc_sum = $signed({2'b00, acc_q}) + (AGC_ACC_W + 2)'(d_step_q);

  always_comb begin
    if (acc_sum < 0) begin
      acc_next = '0;
    end else if (acc_sum > $signed((AGC_ACC_W + 2)'({AGC_ACC_W{1'b1}}))) begin
      acc_next = '1;
    end else begin
      acc_next = AGC_ACC_W'(acc_sum);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q     <= AccReset;
      word_q    <= AGC_W'(6'h20);
      changed_q <= 1'b0;
    end else begin
      changed_q <= 1'b0;
      if (word_wr_i) begin
        acc_q     <= AGC_ACC_W'(word_wdata_i) << AGC_FRAC_W;
        word_q    <= word_wdata_i;
        changed_q <= 1'b1;
      end else if (d_valid_q && d_loop_q) begin
        acc_q     <= acc_next;
        word_q    <= acc_next[AGC_ACC_W-1:AGC_FRAC_W];
        changed_q <= acc_next[AGC_ACC_W-1:AGC_FRAC_W] != word_q;
      end
    end
  end

  assign word_o         = word_q;
  assign word_changed_o = changed_q;
  assign acc_o          = acc_q;

  `CSH_ASSERT(SeedInLateSlots, seed_valid_o |-> slot_i == slot_t'(6), clk_i, rst_ni)
  `CSH_ASSERT(PositionInWindow,
              pos_q < (AGC_COUNT_W'(1) << cfg_i.window_log2) || restart_i || $changed
              (cfg_i.window_log2), clk_i, rst_ni)
  `CSH_ASSERT(TargetCopies, done_target_q == {2{done_cfg_q.target}}, clk_i, rst_ni)
  `CSH_ASSERT(InclusiveBelowAll, count_incl_q + count_flag_q == pos_q, clk_i, rst_ni)

endmodule
