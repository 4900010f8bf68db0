`include "csh_assert.svh"

module csh_acq
  import csh_pkg::*;
  import csh_acq_pkg::*;
  import csh_acq_ctrl_pkg::*;
#(
    parameter bit          LargeBuild  = 1'b1,
    parameter int unsigned NumBands    = build_bands(LargeBuild),
    parameter int unsigned NumChannels = build_lanes(LargeBuild) * SLOTS
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  round_t                         round_i,
    input  sample3_t        [NumBands-1:0] samples_i,
    input  reg_req_t                       reg_req_i,
    output reg_rsp_t                       reg_rsp_o,
    output logic                           rec_valid_o,
    output acq_rec_t                       rec_o,
    input  logic                           rec_ready_i,
    output logic                           handoff_valid_o,
    output handoff_req_t                   handoff_o,
    input  logic                           handoff_ready_i,
    input  handoff_status_e                handoff_status_i,
    output logic                           irq_done_o,
    output logic                           irq_handoff_o
);

  // registers
  acq_ctrl_cfg_t                         reg_cfg;
  logic                                  start;
  logic                                  abort;
  logic                                  code_wr_valid;
  logic            [ACQ_CODE_ADDR_W-1:0] code_wr_addr;
  logic            [               31:0] code_wr_data;
  acq_state_e                            state_q;
  acq_state_e                            state_d;
  logic                                  last_detected_q;
  logic                                  last_invalid_q;
  acq_ho_e                               last_handoff_q;
  logic            [               15:0] searches_q;
  acq_cap_status_t                       cap_status;
  acq_handoff_t                          ho_values;
  acq_handoff_t                          ho_values_q;

  csh_acq_regs #(
      .NumBands   (NumBands),
      .NumChannels(NumChannels)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reg_req_i      (reg_req_i),
      .reg_rsp_o      (reg_rsp_o),
      .cfg_o          (reg_cfg),
      .start_o        (start),
      .abort_o        (abort),
      .state_i        (state_q),
      .last_detected_i(last_detected_q),
      .last_invalid_i (last_invalid_q),
      .last_handoff_i (last_handoff_q),
      .searches_i     (searches_q),
      .cap_status_i   (cap_status),
      .handoff_i      (ho_values_q),
      .code_wr_valid_o(code_wr_valid),
      .code_wr_addr_o (code_wr_addr),
      .code_wr_data_o (code_wr_data)
  );

  // configuration of the running search, taken at its start
  acq_ctrl_cfg_t                  cfg_q;
  acq_dec_e                       dec_q;
  logic          [ACQ_SPMS_W-1:0] spms;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
      dec_q <= Dec20;
    end else if (start) begin
      cfg_q <= reg_cfg;
      dec_q <= dec_of(reg_cfg.code_len_m1, reg_cfg.boc);
    end
  end

  assign spms = spms_of(dec_q);

  // the snapshot write and the threshold multiplier load these bits many times, so they are
  // decoded and copied at the start rather than read from the configuration
  (* keep *) logic snap_narrow_q;
  (* keep *) logic [ACQ_THRESH_COPIES-1:0][ACQ_THRESH_W-1:0] threshold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_narrow_q <= 1'b0;
      threshold_q   <= '0;
    end else if (start) begin
      snap_narrow_q <= dec_of(reg_cfg.code_len_m1, reg_cfg.boc) == Dec2;
      threshold_q   <= {ACQ_THRESH_COPIES{reg_cfg.threshold}};
    end
  end

  // capture
  logic        capture_stop;
  logic        cap_start;
  logic        cap_valid;
  acq_sample_t cap_sample;
  logic        cap_done;

  assign capture_stop = abort && (state_q == AcqWait || state_q == AcqCapture);

  csh_acq_capture #(
      .NumBands(NumBands)
  ) u_capture (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_en_i   (1'b0),
      .round_i     (round_i),
      .samples_i   (samples_i),
      .arm_i       (start),
      .stop_i      (capture_stop),
      .cfg_i       (cfg_q.cap),
      .dec_i       (dec_q),
      .cap_start_o (cap_start),
      .cap_valid_o (cap_valid),
      .cap_sample_o(cap_sample),
      .done_o      (cap_done),
      .status_o    (cap_status)
  );

  // search core
  acq_search_cfg_t search_cfg;
  logic            search_start_q;
  logic            core_abort;
  logic            core_busy;
  logic            core_done;
  acq_result_t     core_result;

  assign search_cfg = '{
          code_len_m1: cfg_q.code_len_m1,
          boc: cfg_q.boc,
          spms: spms,
          snap_narrow: snap_narrow_q,
          noncoh_m1: cfg_q.cap.noncoh_m1,
          hyp_first: cfg_q.windowed ? cfg_q.hyp_first : '0,
          hyp_count_m1: cfg_q.windowed ? cfg_q.hyp_count_m1 : ACQ_HYP_W'(spms - ACQ_SPMS_W'(1)),
          drift_en: cfg_q.drift_en,
          drift_per_bin: cfg_q.drift_per_bin
      };

  assign core_abort = abort && (state_q == AcqWait || state_q == AcqCapture ||
      (state_q == AcqSearch && !core_done));

  csh_acq_search #(
      .NumHyp(acq_hypotheses(LargeBuild)),
      .NumFft(build_fft_pipes(LargeBuild))
  ) u_search (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .test_en_i      (1'b0),
      .code_wr_valid_i(code_wr_valid),
      .code_wr_addr_i (code_wr_addr),
      .code_wr_data_i (code_wr_data),
      .cap_start_i    (cap_start),
      .cap_valid_i    (cap_valid),
      .cap_sample_i   (cap_sample),
      .cfg_i          (search_cfg),
      .search_start_i (search_start_q),
      .abort_i        (core_abort),
      .busy_o         (core_busy),
      .done_o         (core_done),
      .result_o       (core_result)
  );

  acq_result_t result_q;
  (* keep *) logic [ACQ_MAG_W-1:0] detect_mag_q;
  (* keep *) logic [ACQ_CELLS_COPIES-1:0][ACQ_CELLS_W-1:0] detect_count_q;
  (* keep *) logic [ACQ_SUM_W-1:0] detect_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q       <= '0;
      detect_mag_q   <= '0;
      detect_count_q <= '0;
      detect_sum_q   <= '0;
    end else if (state_q == AcqSearch && core_done) begin
      result_q       <= core_result;
      detect_mag_q   <= core_result.peak_mag;
      detect_count_q <= {ACQ_CELLS_COPIES{core_result.cell_count}};
      detect_sum_q   <= core_result.cell_sum;
    end
  end

  // detection
  logic detect_start_q;
  logic detect_valid;
  logic detected;
  logic detected_q;

  csh_acq_detect u_detect (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (detect_start_q),
      .peak_mag_i  (detect_mag_q),
      .cell_count_i(detect_count_q),
      .cell_sum_i  (detect_sum_q),
      .threshold_i (threshold_q),
      .valid_o     (detect_valid),
      .detected_o  (detected)
  );

  // handoff
  logic    handoff_start;
  logic    handoff_done;
  acq_ho_e handoff_result;
  acq_ho_e ho_result_q;

  assign handoff_start = state_q == AcqDetect && detect_valid && cfg_q.handoff_en && detected &&
      !cap_status.invalid;

  csh_acq_handoff u_handoff (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .round_i         (round_i),
      .start_i         (handoff_start),
      .cfg_i           (cfg_q),
      .spms_i          (spms),
      .cap_index_i     (cap_status.start_index),
      .hyp_i           (result_q.peak_hyp),
      .bin_i           (result_q.peak_bin),
      .done_o          (handoff_done),
      .result_o        (handoff_result),
      .values_o        (ho_values),
      .handoff_valid_o (handoff_valid_o),
      .handoff_o       (handoff_o),
      .handoff_ready_i (handoff_ready_i),
      .handoff_status_i(handoff_status_i)
  );

  // sequence of one search
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      AcqIdle: if (start) state_d = AcqWait;
      AcqWait: begin
        if (abort) begin
          state_d = AcqAbort;
        end else if (cap_start) begin
          state_d = AcqCapture;
        end
      end
      AcqCapture: begin
        if (abort) begin
          state_d = AcqAbort;
        end else if (cap_done) begin
          state_d = AcqSearch;
        end
      end
      AcqSearch: begin
        if (core_done) begin
          state_d = AcqDetect;
        end else if (abort) begin
          state_d = AcqAbort;
        end
      end
      AcqDetect: begin
        if (detect_valid) begin
          state_d = handoff_start ? AcqHandoff : AcqRecord;
        end
      end
      AcqHandoff: if (handoff_done) state_d = AcqRecord;
      AcqRecord: if (rec_ready_i) state_d = AcqIdle;
      AcqAbort: if (!core_busy && !search_start_q) state_d = AcqIdle;
      default: state_d = AcqIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= AcqIdle;
      search_start_q  <= 1'b0;
      detect_start_q  <= 1'b0;
      detected_q      <= 1'b0;
      ho_result_q     <= HoNone;
      ho_values_q     <= '0;
      last_detected_q <= 1'b0;
      last_invalid_q  <= 1'b0;
      last_handoff_q  <= HoNone;
      searches_q      <= '0;
    end else begin
      state_q        <= state_d;
      search_start_q <= state_q == AcqCapture && cap_done && !abort;
      detect_start_q <= state_q == AcqSearch && core_done;
      if (state_q == AcqDetect && detect_valid) begin
        detected_q  <= detected;
        ho_result_q <= HoNone;
      end
      if (state_q == AcqHandoff && handoff_done) begin
        ho_result_q <= handoff_result;
        ho_values_q <= ho_values;
      end
      if (state_q == AcqRecord && rec_ready_i) begin
        last_detected_q <= detected_q;
        last_invalid_q  <= cap_status.invalid;
        last_handoff_q  <= ho_result_q;
        searches_q      <= searches_q + 16'd1;
      end
    end
  end

  // record
  acq_flags_t flags;

  assign flags = '{
          rsvd: 1'b0,
          narrow: dec_q == Dec2,
          handoff_en: cfg_q.handoff_en,
          windowed: cfg_q.windowed,
          blanked: cap_status.blanked != '0,
          late_start: cap_status.late,
          invalid: cap_status.invalid,
          detected: detected_q
      };

  assign rec_valid_o = state_q == AcqRecord;
  assign rec_o = '{
          rsvd4: '0,
          second_bin: result_q.second_bin,
          second_hyp: result_q.second_hyp,
          cell_sum: result_q.cell_sum,
          noncoh_m1: cfg_q.cap.noncoh_m1,
          ho_result: ho_result_q,
          cell_count: result_q.cell_count,
          second_mag: result_q.second_mag,
          ho_chan: cfg_q.handoff_chan,
          rsvd1: '0,
          peak_bin: result_q.peak_bin,
          peak_hyp: result_q.peak_hyp,
          peak_mag: result_q.peak_mag,
          rtype: RecAcq,
          flags: flags,
          index: cap_status.start_index
      };

  // interrupts
  logic irq_done_q;
  logic irq_handoff_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_done_q    <= 1'b0;
      irq_handoff_q <= 1'b0;
    end else begin
      irq_done_q <= state_q == AcqRecord && rec_ready_i;
      irq_handoff_q <= state_q == AcqRecord && rec_ready_i &&
          (ho_result_q == HoBusy || ho_result_q == HoRefused || ho_result_q == HoLate);
    end
  end

  assign irq_done_o    = irq_done_q;
  assign irq_handoff_o = irq_handoff_q;

  `CSH_ASSERT_STATIC(RecordWords, $bits(acq_rec_t) == 5 * 64)
  `CSH_ASSERT_STATIC(
      RecordWidths,
      ACQ_REC_MAG_W == ACQ_MAG_W && ACQ_REC_HYP_W == ACQ_HYP_W && ACQ_REC_BIN_W == ACQ_BIN_W && ACQ_REC_SUM_W == ACQ_SUM_W && ACQ_REC_CELLS_W == ACQ_CELLS_W && ACQ_REC_MS_W == ACQ_MS_W)
  `CSH_ASSERT(RecordHeld, rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(rec_o), clk_i,
              rst_ni)
  `CSH_ASSERT(SearchAfterCapture, search_start_q |-> state_q == AcqSearch, clk_i, rst_ni)
  `CSH_ASSERT(CaptureOnlyWhenRunning, cap_valid |-> state_q == AcqCapture || state_q == AcqSearch,
              clk_i, rst_ni)
  `CSH_ASSERT(DoneOnlyInSearch, core_done |-> state_q == AcqSearch || state_q == AcqAbort, clk_i,
              rst_ni)
  `CSH_ASSERT(NarrowCopy, state_q != AcqIdle |-> snap_narrow_q == (dec_q == Dec2), clk_i, rst_ni)
  `CSH_ASSERT(ThresholdCopies,
              state_q != AcqIdle |-> threshold_q == {ACQ_THRESH_COPIES{cfg_q.threshold}}, clk_i,
              rst_ni)
  `CSH_ASSERT(
      DetectCopies,
      detect_start_q |-> detect_mag_q == result_q.peak_mag && detect_sum_q == result_q.cell_sum && detect_count_q == {ACQ_CELLS_COPIES{result_q.cell_count}},
      clk_i, rst_ni)
  `CSH_ASSERT(ConfigStable, state_q != AcqIdle && !start |=> $stable(cfg_q), clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(RecordValidKnown, rec_valid_o, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(IrqKnown, {irq_done_o, irq_handoff_o}, clk_i, rst_ni)

endmodule
