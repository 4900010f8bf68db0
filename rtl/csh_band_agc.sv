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
  localparam int unsigned CountLowW = AGC_COUNT_W / 2;
  localparam int unsigned HighProdW = ProdW - CountLowW;
  localparam int unsigned ErrW = ProdW + 2;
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

  assign sum_all_next = sum_all_q + AGC_SUM_W'(take_mag_q);
  assign sum_incl_next = take_pulse_q ? sum_incl_q : sum_incl_q + AGC_SUM_W'(take_mag_q);
  assign count_incl_next = take_pulse_q ? count_incl_q : count_incl_q + AGC_COUNT_W'(1);
  assign count_flag_next = take_pulse_q ? count_flag_q + AGC_COUNT_W'(1) : count_flag_q;
  assign window_end      = take_valid_q &&
                           pos_q == (AGC_COUNT_W'(1) << cfg_i.window_log2) - AGC_COUNT_W'(1);

  // closed window, with the settings it closed under
  logic                       done_q;
  logic     [  AGC_SUM_W-1:0] done_all_q;
  logic     [  AGC_SUM_W-1:0] done_incl_q;
  logic     [AGC_COUNT_W-1:0] done_count_q;
  logic     [AGC_COUNT_W-1:0] done_flag_q;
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
      done_flag_q  <= '0;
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
        done_flag_q  <= count_flag_next;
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

  // stage a: lockout decision, floor seed and target times count
  logic                     lock;
  logic     [    SeedW-1:0] seed_wide;
  logic                     a_valid_q;
  logic                     a_lock_q;
  logic     [  FLOOR_W-1:0] a_seed_q;
  logic     [    ProdW-1:0] a_low_q;
  logic     [HighProdW-1:0] a_high_q;
  logic     [AGC_SUM_W-1:0] a_sum_q;
  agc_cfg_t                 a_cfg_q;
  logic     [    ProdW-1:0] prod_low;
  logic     [HighProdW-1:0] prod_high;

  assign lock = done_flag_q > AGC_COUNT_W'(done_cfg_q.lock_limit);
  assign seed_wide = (SeedW'(done_all_q) << FLOOR_FRAC_W) >> done_cfg_q.window_log2;

  // target times count in two halves of the count, added in stage b; under a lockout the
  // count is the window length
  assign prod_low = lock ? ProdW'(done_cfg_q.target) << done_cfg_q.window_log2 :
      ProdW'(done_cfg_q.target) * ProdW'(done_count_q[CountLowW-1:0]);
  assign prod_high = lock ? '0 :
      HighProdW'(done_cfg_q.target) * HighProdW'(done_count_q[AGC_COUNT_W-1:CountLowW]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_lock_q  <= 1'b0;
      a_seed_q  <= '0;
      a_low_q   <= '0;
      a_high_q  <= '0;
      a_sum_q   <= '0;
      a_cfg_q   <= '0;
    end else begin
      a_valid_q <= done_q;
      if (done_q) begin
        a_lock_q <= lock;
        a_seed_q <= FLOOR_W'(seed_wide);
        a_low_q  <= prod_low;
        a_high_q <= prod_high;
        a_sum_q  <= lock ? done_all_q : done_incl_q;
        a_cfg_q  <= done_cfg_q;
      end
    end
  end

  assign seed_valid_o = a_valid_q && a_lock_q;
  assign seed_o       = a_seed_q;
  assign lockout_o    = a_valid_q && a_lock_q;

  // stage b to d: error, error per sample, step
  logic                         b_valid_q;
  logic signed [      ErrW-1:0] b_err_q;
  agc_cfg_t                     b_cfg_q;
  logic                         c_valid_q;
  logic signed [ ErrShiftW-1:0] c_err_q;
  logic        [AGC_GAIN_W-1:0] c_gain_q;
  logic                         c_loop_q;
  logic                         d_valid_q;
  logic signed [     StepW-1:0] d_step_q;
  logic                         d_loop_q;
  logic signed [      ErrW-1:0] err_shifted;
  logic        [      ErrW-1:0] prod_sum;

  assign prod_sum = ErrW'({a_high_q, CountLowW'(0)}) + ErrW'(a_low_q);

  assign err_shifted = b_err_q >>> b_cfg_q.window_log2;

  // the seed is at most 256 in FLOOR_FRAC_W fraction bits, and the error per sample fits
  // ErrShiftW bits, because every sum is at most 256 times its count
  logic unused_high;
  assign unused_high = ^{seed_wide[SeedW-1:FLOOR_W], err_shifted[ErrW-1:ErrShiftW],
                         b_cfg_q.target, b_cfg_q.lock_limit};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_err_q   <= '0;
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
        b_err_q <= $signed(prod_sum) - $signed(ErrW'(a_sum_q));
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
  `CSH_ASSERT(InclusiveBelowAll, count_incl_q + count_flag_q == pos_q, clk_i, rst_ni)

endmodule
