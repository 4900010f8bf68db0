`include "csh_assert.svh"

module csh_acq_handoff
  import csh_pkg::*;
  import csh_acq_pkg::*;
  import csh_acq_ctrl_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  round_t                           round_i,
    input  logic                             start_i,
    input  acq_ctrl_cfg_t                    cfg_i,
    input  logic            [ACQ_SPMS_W-1:0] spms_i,
    input  index_t                           cap_index_i,
    input  logic            [ ACQ_HYP_W-1:0] hyp_i,
    input  logic signed     [ ACQ_BIN_W-1:0] bin_i,
    output logic                             done_o,
    output acq_ho_e                          result_o,
    output acq_handoff_t                     values_o,
    output logic                             handoff_valid_o,
    output handoff_req_t                     handoff_o,
    input  logic                             handoff_ready_i,
    input  handoff_status_e                  handoff_status_i
);

  localparam int unsigned IndexHalf = INDEX_W / 2;
  localparam int unsigned BinProdW = ACQ_BIN_W + ACQ_BIN_WORD_W + 1;
  localparam int unsigned CapRoundsW = 21;
  localparam int unsigned ProdW = ACQ_DELTA_W + NCO_W;
  localparam int unsigned IntW = ProdW - NCO_W + 1;
  localparam int unsigned RedSteps = 17;
  localparam int unsigned RedW = CHIP_W + RedSteps;
  localparam int unsigned StepW = $clog2(RedSteps + 1);
  localparam int unsigned MulCopies = 2;

  // the multipliers load every bit of an operand many times over, so each reads its own copies
  (* keep *) logic [MulCopies-1:0][NCO_W-1:0] aid_mul_q;
  (* keep *) logic [MulCopies-1:0][NCO_W-1:0] carr_mul_q;
  (* keep *) logic [MulCopies-1:0][ACQ_DELTA_W-1:0] delta_mul_q;
  (* keep *) logic [MulCopies-1:0][NCO_W-1:0] code_freq_mul_q;

  // sequence of the computation, one step per cycle
  typedef enum logic [3:0] {
    HoIdle       = 4'd0,
    HoBin        = 4'd1,
    HoCarrier    = 4'd2,
    HoAidStart   = 4'd3,
    HoAidMul     = 4'd4,
    HoAidRound   = 4'd5,
    HoCodeFreq   = 4'd6,
    HoPhaseStart = 4'd7,
    HoPhaseMul   = 4'd8,
    HoFrac       = 4'd9,
    HoReduce     = 4'd10,
    HoLateLow    = 4'd11,
    HoLateHigh   = 4'd12,
    HoRequest    = 4'd13,
    HoDone       = 4'd14
  } ho_state_e;

  ho_state_e                     state_q;
  ho_state_e                     state_d;

  // operands
  logic signed [  ACQ_BIN_W-1:0] bin_q;
  logic        [  ACQ_HYP_W-1:0] hyp_q;
  logic signed [   BinProdW-1:0] bin_prod_q;
  logic        [ CapRoundsW-1:0] cap_rounds_q;
  logic        [  ACQ_HYP_W-1:0] ahead_q;
  logic        [      NCO_W-1:0] carr_q;
  logic        [ACQ_DELTA_W-1:0] delta_q;
  logic        [    IndexHalf:0] start_low_q;
  index_t                        start_index_q;

  // carrier doppler times the aiding ratio
  logic                          aid_mul_start;
  logic                          aid_mul_valid;
  logic        [    2*NCO_W-1:0] aid_prod;
  logic        [      NCO_W-1:0] aid_fix_q;
  logic        [      NCO_W-1:0] aid_high_q;
  logic                          aid_round_q;
  logic        [      NCO_W-1:0] aid_term_q;
  logic        [      NCO_W-1:0] code_freq_q;

  csh_acq_mul #(
      .AW     (NCO_W),
      .BW     (NCO_W),
      .ACopies(MulCopies),
      .BCopies(MulCopies)
  ) u_aid_mul (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(aid_mul_start),
      .a_i    (carr_mul_q),
      .b_i    (aid_mul_q),
      .valid_o(aid_mul_valid),
      .prod_o (aid_prod)
  );

  // code phase advance over the interval
  logic             phase_mul_start;
  logic             phase_mul_valid;
  logic [ProdW-1:0] phase_prod;
  logic [  NCO_W:0] frac_sum_q;
  logic [ IntW-1:0] int_part_q;
  logic [ RedW-1:0] chips_q;
  logic [StepW-1:0] step_q;

  csh_acq_mul #(
      .AW     (ACQ_DELTA_W),
      .BW     (NCO_W),
      .ACopies(MulCopies),
      .BCopies(MulCopies)
  ) u_phase_mul (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(phase_mul_start),
      .a_i    (delta_mul_q),
      .b_i    (code_freq_mul_q),
      .valid_o(phase_mul_valid),
      .prod_o (phase_prod)
  );

  // samples from the epoch of the hypothesis to the next one, as chips and a fraction
  logic [CHIP_W-1:0] ahead_chips_q;
  logic [ NCO_W-1:0] ahead_frac_q;

  // one subtract step of the reduction modulo the code length, the high half for both borrows
  localparam int unsigned RedLowW = RedW / 2;
  localparam int unsigned RedHighW = RedW - RedLowW;

  logic [  RedW-1:0] len_shifted_q;
  logic [ RedLowW:0] reduced_low;
  logic [RedHighW:0] reduced_high;
  logic [RedHighW:0] reduced_high_borrow;
  logic [    RedW:0] reduced;

  assign reduced_low = {1'b0, chips_q[RedLowW-1:0]} - {1'b0, len_shifted_q[RedLowW-1:0]};
  assign reduced_high = {1'b0, chips_q[RedW-1:RedLowW]} - {1'b0, len_shifted_q[RedW-1:RedLowW]};
  assign reduced_high_borrow = {1'b0, chips_q[RedW-1:RedLowW]} +
      {1'b1, ~len_shifted_q[RedW-1:RedLowW]};
  assign reduced = {
    reduced_low[RedLowW] ? reduced_high_borrow : reduced_high, reduced_low[RedLowW-1:0]
  };

  // lateness against the current round, the high half for both borrows of the low half
  index_t                 round_q;
  logic                   late_q;
  logic   [  IndexHalf:0] late_low;
  logic   [IndexHalf-1:0] late_high;
  logic   [IndexHalf-1:0] late_high_borrow;
  logic                   late_low_small;
  logic                   late_no_borrow;
  logic                   late_borrow;
  logic                   late;

  assign late_low = {1'b0, start_index_q[IndexHalf-1:0]} - {1'b0, round_q[IndexHalf-1:0]};
  assign late_high = start_index_q[INDEX_W-1:IndexHalf] - round_q[INDEX_W-1:IndexHalf];
  assign late_high_borrow = start_index_q[INDEX_W-1:IndexHalf] + ~round_q[INDEX_W-1:IndexHalf];
  assign late_low_small = late_low[IndexHalf-1:0] < IndexHalf'(ACQ_HANDOFF_GUARD);
  assign late_no_borrow = late_high[IndexHalf-1] || (late_high == '0 && late_low_small);
  assign late_borrow = late_high_borrow[IndexHalf-1] || (late_high_borrow == '0 && late_low_small);
  assign late = late_low[IndexHalf] ? late_borrow : late_no_borrow;

  // request to the channel manager
  logic    req_valid_q;
  acq_ho_e result_q;
  logic    done_q;

  // the multipliers start once their operands are registered, and are read with their valid
  assign aid_mul_start   = state_q == HoAidStart;
  assign phase_mul_start = state_q == HoPhaseStart;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      HoIdle:       if (start_i) state_d = HoBin;
      HoBin:        state_d = HoCarrier;
      HoCarrier:    state_d = HoAidStart;
      HoAidStart:   state_d = HoAidMul;
      HoAidMul:     if (aid_mul_valid) state_d = HoAidRound;
      HoAidRound:   state_d = HoCodeFreq;
      HoCodeFreq:   state_d = HoPhaseStart;
      HoPhaseStart: state_d = HoPhaseMul;
      HoPhaseMul:   if (phase_mul_valid) state_d = HoFrac;
      HoFrac:       state_d = HoReduce;
      HoReduce:     if (step_q == StepW'(RedSteps - 1)) state_d = HoLateLow;
      HoLateLow:    state_d = HoLateHigh;
      HoLateHigh:   state_d = HoRequest;
      HoRequest:    if (late_q || handoff_ready_i) state_d = HoDone;
      HoDone:       state_d = HoIdle;
      default:      state_d = HoIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= HoIdle;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_q           <= '0;
      hyp_q           <= '0;
      bin_prod_q      <= '0;
      cap_rounds_q    <= '0;
      ahead_q         <= '0;
      ahead_chips_q   <= '0;
      ahead_frac_q    <= '0;
      carr_q          <= '0;
      delta_q         <= '0;
      start_low_q     <= '0;
      start_index_q   <= '0;
      aid_mul_q       <= '0;
      carr_mul_q      <= '0;
      delta_mul_q     <= '0;
      code_freq_mul_q <= '0;
      aid_fix_q       <= '0;
      aid_high_q      <= '0;
      aid_round_q     <= 1'b0;
      aid_term_q      <= '0;
      code_freq_q     <= '0;
      frac_sum_q      <= '0;
      int_part_q      <= '0;
      chips_q         <= '0;
      step_q          <= '0;
      len_shifted_q   <= '0;
      round_q         <= '0;
      late_q          <= 1'b0;
      req_valid_q     <= 1'b0;
      result_q        <= HoNone;
      done_q          <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        HoIdle: begin
          if (start_i) begin
            bin_q     <= bin_i;
            hyp_q     <= hyp_i;
            aid_mul_q <= {MulCopies{cfg_i.aid}};
          end
        end

        // bin offset, capture length and the distance to the next epoch
        HoBin: begin
          bin_prod_q <= BinProdW'(bin_q) * BinProdW'(ACQ_BIN_WORD);
          cap_rounds_q <= CapRoundsW'(32'(cfg_i.cap.noncoh_m1) + 2) * CapRoundsW'(ACQ_ROUNDS_PER_MS);
          ahead_q <= spms_i - hyp_q;
        end

        HoCarrier: begin
          carr_q        <= cfg_i.cap.centre + NCO_W'(bin_prod_q);
          ahead_chips_q <= cfg_i.boc ? CHIP_W'(ahead_q >> 2) : CHIP_W'(ahead_q >> 1);
          ahead_frac_q  <= cfg_i.boc ? {ahead_q[1:0], 30'b0} : {ahead_q[0], 31'b0};
          carr_mul_q    <= {MulCopies{cfg_i.cap.centre + NCO_W'(bin_prod_q)}};
          delta_q       <= ACQ_DELTA_W'(cap_rounds_q) + ACQ_DELTA_W'(cfg_i.margin);
          delta_mul_q   <= {MulCopies{ACQ_DELTA_W'(cap_rounds_q) + ACQ_DELTA_W'(cfg_i.margin)}};
        end

        HoAidStart: begin
          start_low_q <= {1'b0, cap_index_i[IndexHalf-1:0]} + (IndexHalf + 1)'(delta_q);
          aid_fix_q   <= carr_q[NCO_W-1] ? cfg_i.aid : '0;
        end

        // signed carrier: the unsigned product is corrected in its upper half
        HoAidMul: begin
          if (aid_mul_valid) begin
            aid_high_q  <= aid_prod[2*NCO_W-1:NCO_W] - aid_fix_q;
            aid_round_q <= aid_prod[NCO_W-1];
          end
          start_index_q <= {
            cap_index_i[INDEX_W-1:IndexHalf] + IndexHalf'(start_low_q[IndexHalf]),
            start_low_q[IndexHalf-1:0]
          };
        end

        HoAidRound: aid_term_q <= aid_high_q + NCO_W'(aid_round_q);

        HoCodeFreq: begin
          code_freq_q     <= cfg_i.code_freq + aid_term_q;
          code_freq_mul_q <= {MulCopies{cfg_i.code_freq + aid_term_q}};
        end

        HoPhaseMul: begin
          if (phase_mul_valid) begin
            frac_sum_q <= {1'b0, phase_prod[NCO_W-1:0]} + {1'b0, ahead_frac_q};
            int_part_q <= IntW'(phase_prod[ProdW-1:NCO_W]);
          end
        end

        HoFrac: begin
          chips_q       <= RedW'(int_part_q) + RedW'(ahead_chips_q) + RedW'(frac_sum_q[NCO_W]);
          step_q        <= '0;
          len_shifted_q <= RedW'(cfg_i.code_len_m1 + CHIP_W'(1)) << (RedSteps - 1);
        end

        HoReduce: begin
          if (!reduced[RedW]) begin
            chips_q <= reduced[RedW-1:0];
          end
          step_q        <= step_q + StepW'(1);
          len_shifted_q <= len_shifted_q >> 1;
        end

        // the round index is read here and compared in the next cycle
        HoLateLow: round_q <= round_i.index;

        HoLateHigh: begin
          late_q      <= late;
          req_valid_q <= !late;
        end

        HoRequest: begin
          if (late_q) begin
            result_q <= HoLate;
          end else if (handoff_ready_i) begin
            req_valid_q <= 1'b0;
            unique case (handoff_status_i)
              HandoffStarted: result_q <= HoStarted;
              HandoffBusy:    result_q <= HoBusy;
              default:        result_q <= HoRefused;
            endcase
          end
        end

        HoDone: done_q <= 1'b1;

        default: ;
      endcase
    end
  end

  assign values_o = '{
          start_index: start_index_q,
          start_chip: CHIP_W'(chips_q),
          start_frac: frac_sum_q[NCO_W-1:0],
          carr_freq: carr_q,
          code_freq: code_freq_q
      };

  assign handoff_valid_o = req_valid_q;
  assign handoff_o = '{
          chan: cfg_i.handoff_chan,
          start_index: start_index_q,
          start_chip: CHIP_W'(chips_q),
          start_frac: frac_sum_q[NCO_W-1:0],
          carr_freq: carr_q,
          code_freq: code_freq_q
      };

  assign done_o = done_q;
  assign result_o = result_q;

  logic unused_round;
  assign unused_round = ^{round_i.slot, round_i.start, round_i.meas_epoch};

  // search and capture fields belong to the other units
  logic unused_cfg;
  assign unused_cfg = ^{
    cfg_i.cap.band,
    cfg_i.cap.shift,
    cfg_i.cap.start_now,
    cfg_i.cap.start_index,
    cfg_i.windowed,
    cfg_i.hyp_first,
    cfg_i.hyp_count_m1,
    cfg_i.drift_en,
    cfg_i.drift_per_bin,
    cfg_i.threshold,
    cfg_i.handoff_en
  };

  `CSH_ASSERT(HandoffHeld, handoff_valid_o && !handoff_ready_i |=> handoff_valid_o && $stable
                           (handoff_o), clk_i, rst_ni)
  `CSH_ASSERT(ReadyOnlyWithValid, handoff_ready_i |-> handoff_valid_o, clk_i, rst_ni)
  `CSH_ASSERT(StartOnlyWhenIdle, start_i |-> state_q == HoIdle, clk_i, rst_ni)
  `CSH_ASSERT(HypInSnapshot, state_q == HoBin |-> hyp_q < ACQ_HYP_W'(spms_i), clk_i, rst_ni)
  `CSH_ASSERT(ReducedBelowLength,
              state_q == HoLateLow |-> chips_q < RedW'(cfg_i.code_len_m1 + CHIP_W'(1)), clk_i,
              rst_ni)
  `CSH_ASSERT_STATIC(GuardInLowHalf, ACQ_HANDOFF_GUARD > 0 && ACQ_HANDOFF_GUARD < 2 ** IndexHalf)
  `CSH_ASSERT(AidCopyHeld, state_q != HoIdle |-> aid_mul_q == {MulCopies{cfg_i.aid}}, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(HandoffValidKnown, {handoff_valid_o, done_o}, clk_i, rst_ni)

endmodule
