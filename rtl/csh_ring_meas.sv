`include "csh_assert.svh"

module csh_ring_meas
  import csh_pkg::*;
#(
    parameter int unsigned NumBands = 3,
    parameter int unsigned NumLanes = 6
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input round_t                round_i,
    input logic   [        31:0] epoch_count_i,
    input logic   [NumBands-1:0] band_fault_i,

    // admission against the measurement ring
    input  logic admit_ok_i,
    input  logic writable_i,
    output logic admit_o,
    output logic drop_o,

    // lane buffers
    output logic                       meas_hold_o,
    output logic                       meas_rd_en_o,
    output slot_t                      meas_rd_slot_o,
    input  meas_entry_t [NumLanes-1:0] meas_rd_data_i,

    // record words
    output logic                  job_ready_o,
    input  logic                  start_i,
    input  logic                  abandon_i,
    output logic                  busy_o,
    output logic                  word_valid_o,
    output logic [AXI_DATA_W-1:0] word_o,
    input  logic                  word_ready_i,

    // skipped epochs
    output logic [31:0] skips_o,
    output logic        skipped_o
);

  localparam int unsigned NumChannels = NumLanes * SLOTS;
  localparam int unsigned EntryW = $bits(meas_entry_t);
  localparam int unsigned LaneIdxW = NumLanes > 1 ? $clog2(NumLanes) : 1;
  localparam int unsigned SkipW = 16;

  logic epoch;

  assign epoch = round_i.start && round_i.meas_epoch;

  slot_t unused_slot;
  assign unused_slot = round_i.slot;

  // epoch decision
  logic                     hold_d;
  logic                     hold_q;
  logic                     job_d;
  logic                     job_q;
  logic                     pending_d;
  logic                     pending_q;
  logic                     decide;
  logic                     skip;
  logic         [      1:0] wait_q;
  logic         [SkipW-1:0] skip_count_q;
  logic         [     31:0] skips_total_q;
  meas_header_t             header_q;
  logic                     last_capture;

  // band faults since the previous epoch that was not skipped
  logic [NumBands-1:0] fault_acc_q;
  logic [NumBands-1:0] fault_seen;

  assign fault_seen = fault_acc_q | band_fault_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_acc_q <= '0;
    end else if (epoch && !hold_q) begin
      fault_acc_q <= '0;
    end else begin
      fault_acc_q <= fault_seen;
    end
  end

  assign skip = epoch && hold_q;
  assign decide = ((epoch && !hold_q) || pending_q) && admit_ok_i;

  assign admit_o = decide && writable_i;
  assign drop_o = decide && !writable_i;

  always_comb begin
    hold_d    = hold_q;
    job_d     = job_q;
    pending_d = pending_q;
    if ((epoch && !hold_q) || pending_q) begin
      pending_d = !admit_ok_i;
    end
    if (admit_o) begin
      hold_d = 1'b1;
      job_d  = 1'b1;
    end
    if (start_i || abandon_i) begin
      job_d = 1'b0;
    end
    if (last_capture || abandon_i) begin
      hold_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q        <= 1'b0;
      job_q         <= 1'b0;
      pending_q     <= 1'b0;
      wait_q        <= '0;
      skip_count_q  <= '0;
      skips_total_q <= '0;
      header_q      <= '0;
    end else begin
      hold_q    <= hold_d;
      job_q     <= job_d;
      pending_q <= pending_d;

      // entries are stable from the second round after the epoch
      if (epoch && !hold_q) begin
        wait_q <= 2'd2;
      end else if (round_i.start && wait_q != '0) begin
        wait_q <= wait_q - 1'b1;
      end

      if (epoch && !hold_q) begin
        header_q.index       <= round_i.index;
        header_q.epoch_count <= epoch_count_i;
        header_q.band_fault  <= 8'(fault_seen);
        header_q.channels    <= 8'(NumChannels);
        header_q.rtype       <= RecMeas;
        header_q.rsvd        <= '0;
      end

      if (admit_o) begin
        header_q.skipped <= skip_count_q;
        skip_count_q     <= '0;
      end else if (skip && skip_count_q != '1) begin
        skip_count_q <= skip_count_q + 1'b1;
      end

      if (skip && skips_total_q != '1) begin
        skips_total_q <= skips_total_q + 1'b1;
      end
    end
  end

  assign meas_hold_o = hold_q;
  assign skips_o     = skips_total_q;
  assign skipped_o   = skip;

  // lane reads, lane by lane, slots in order
  typedef enum logic {
    MeasIdle,
    MeasRun
  } meas_state_e;

  meas_state_e                state_q;
  logic        [  EntryW-1:0] shift_q;
  logic        [         2:0] words_q;
  logic        [LaneIdxW-1:0] lane_q;
  slot_t                      slot_q;
  logic                       reads_left_q;
  logic                       capture_q;
  logic        [LaneIdxW-1:0] capture_lane_q;
  logic                       capture_last_q;
  logic                       read;
  logic                       read_last;
  logic                       pop;

  assign pop = (state_q == MeasRun) && words_q != '0 && word_ready_i;
  assign read      = (state_q == MeasRun) && reads_left_q && !capture_q &&
      (words_q == '0 || (words_q == 3'd1 && word_ready_i));
  assign read_last = (32'(lane_q) == NumLanes - 1) && (slot_q == slot_t'(SLOTS - 1));
  assign last_capture = capture_q && capture_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= MeasIdle;
      words_q        <= '0;
      lane_q         <= '0;
      slot_q         <= '0;
      reads_left_q   <= 1'b0;
      capture_q      <= 1'b0;
      capture_lane_q <= '0;
      capture_last_q <= 1'b0;
    end else begin
      capture_q <= read;
      if (read) begin
        capture_lane_q <= lane_q;
        capture_last_q <= read_last;
        if (read_last) begin
          reads_left_q <= 1'b0;
        end else if (slot_q == slot_t'(SLOTS - 1)) begin
          slot_q <= '0;
          lane_q <= lane_q + 1'b1;
        end else begin
          slot_q <= slot_q + 1'b1;
        end
      end

      if (start_i) begin
        state_q      <= MeasRun;
        words_q      <= 3'd2;
        lane_q       <= '0;
        slot_q       <= '0;
        reads_left_q <= 1'b1;
      end else if (capture_q) begin
        words_q <= 3'(MEAS_ENTRY_WORDS);
      end else if (pop) begin
        words_q <= words_q - 1'b1;
        if (words_q == 3'd1 && !reads_left_q) begin
          state_q <= MeasIdle;
        end
      end
    end
  end

  meas_entry_t captured;

  always_comb begin
    captured = '0;
    for (int l = 0; l < NumLanes; l++) begin
      if (capture_lane_q == LaneIdxW'(l)) begin
        captured = meas_rd_data_i[l];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      shift_q <= EntryW'(header_q);
    end else if (capture_q) begin
      shift_q <= captured;
    end else if (pop) begin
      shift_q <= shift_q >> AXI_DATA_W;
    end
  end

  assign meas_rd_en_o   = read;
  assign meas_rd_slot_o = slot_q;
  assign job_ready_o    = job_q && wait_q == '0 && state_q == MeasIdle;
  assign busy_o         = state_q == MeasRun;
  assign word_valid_o   = (state_q == MeasRun) && words_q != '0;
  assign word_o         = shift_q[AXI_DATA_W-1:0];

  `CSH_ASSERT_STATIC(HeaderFitsShift, $bits(meas_header_t) <= EntryW)
  `CSH_ASSERT_STATIC(ChannelsFitHeader, NumChannels < 256)
  `CSH_ASSERT(ReadOnlyWhileHeld, meas_rd_en_o |-> meas_hold_o, clk_i, rst_ni)
  `CSH_ASSERT(StartOnlyWhenReady, start_i |-> job_ready_o && !abandon_i, clk_i, rst_ni)
  `CSH_ASSERT(AbandonOnlyWhenReady, abandon_i |-> job_ready_o, clk_i, rst_ni)
  `CSH_ASSERT_NEVER(SkipAndAdmit, skip && admit_o, clk_i, rst_ni)
  `CSH_ASSERT_NEVER(EpochWhileDeciding, epoch && pending_q, clk_i, rst_ni)
  `CSH_ASSERT(HoldRisesAfterAdmit, admit_o |=> meas_hold_o, clk_i, rst_ni)
  `CSH_ASSERT_NEVER(CaptureOverWords, capture_q && words_q != '0, clk_i, rst_ni)
  `CSH_ASSERT(CaptureOnlyRunning, capture_q |-> state_q == MeasRun, clk_i, rst_ni)
  `CSH_COVER(CoverSkip, skip, clk_i, rst_ni)

endmodule
