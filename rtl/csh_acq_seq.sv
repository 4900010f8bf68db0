`include "csh_assert.svh"

module csh_acq_seq
  import csh_acq_pkg::*;
  import csh_acq_core_pkg::*;
#(
    parameter  int unsigned NumHyp = 32,
    parameter  int unsigned NumFft = 4,
    localparam int unsigned RowW   = NumHyp * 2 * ACQ_PART_W
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  acq_search_cfg_t                        cfg_i,
    input  logic                                   search_start_i,
    input  logic                                   abort_i,
    input  logic                                   peak_done_i,
    output logic                                   busy_o,
    output logic                                   flush_o,
    output logic                                   clear_o,
    output logic                                   finish_o,
    output logic            [       ACQ_HYP_W-1:0] span_o,
    output logic            [ACQ_SEG_CHUNKS_W-1:0] seg_chunks_o,
    output logic                                   mac_start_o,
    output logic signed     [       ACQ_POS_W-1:0] mac_base_o,
    output logic                                   mac_half_o,
    input  logic                                   mac_busy_i,
    input  logic                                   mac_done_i,
    input  logic                                   mac_done_half_i,
    output logic                                   row_re_o,
    output logic            [                 5:0] row_raddr_o,
    input  logic            [            RowW-1:0] row_rdata_i,
    output logic signed     [       ACQ_FFT_W-1:0] fft_re_o       [NumFft],
    output logic signed     [       ACQ_FFT_W-1:0] fft_im_o       [NumFft],
    output logic            [   ACQ_FFT_POS_W-1:0] fft_pos_o      [NumFft],
    output logic                                   fft_start_o,
    output logic                                   tag_push_o,
    output acq_frame_tag_t                         tag_o
);

  localparam int unsigned Frames = NumHyp / NumFft;
  localparam int unsigned FrameW = Frames > 1 ? $clog2(Frames) : 1;
  localparam logic OneFrame = Frames == 1;
  localparam int unsigned RowPosW = $clog2(ACQ_SEGMENTS);
  localparam int unsigned AbsDriftW = ACQ_DRIFT_W + 1;
  localparam int unsigned LastDriftW = AbsDriftW + ACQ_MS_W;
  localparam int unsigned EdgeW = LastDriftW + 6;
  localparam logic [EdgeW-1:0] Half = EdgeW'(1) << 15;

  typedef enum logic [3:0] {
    Idle,
    SetupScale,
    SetupSum,
    SetupEdge,
    SetupRound,
    SetupSpan,
    SetupCells,
    SetupCheck,
    Run
  } state_e;

  typedef enum logic [1:0] {
    HalfEmpty,
    HalfWriting,
    HalfFull
  } half_e;

  state_e state_q;
  logic idle_q;
  logic run_q;
  logic [AbsDriftW-1:0] abs_drift_q;
  logic signed [ACQ_MD_W-1:0] drift_step_q;
  logic [ACQ_MS_W-1:0] noncoh_q;
  logic [LastDriftW-1:0] last_low_q;
  logic [LastDriftW-1:0] last_high_q;
  logic [LastDriftW-1:0] last_drift_q;
  logic [EdgeW-1:0] edge_q;
  logic [EdgeW-1:0] edge_up_q;
  logic [EdgeW-1:0] edge_down_q;
  logic [ACQ_HYP_W-1:0] span_q;
  logic signed [ACQ_HYP_W+1:0] block_cells_max_q;
  logic [EdgeW-1:0] edge_up;
  logic [EdgeW-1:0] edge_down;
  logic [AbsDriftW-1:0] abs_drift;
  logic start;

  assign start = search_start_i && !abort_i && idle_q;
  logic signed [AbsDriftW-1:0] wide_drift;

  assign wide_drift = AbsDriftW'(cfg_i.drift_per_bin);
  assign abs_drift = wide_drift < 0 ? AbsDriftW'(-wide_drift) : AbsDriftW'(wide_drift);

  // largest drift shift, at bins +40 and -40 of the last millisecond, rounding half up
  assign edge_up = (edge_q + Half) >> 16;
  assign edge_down = edge_q > Half ? (edge_q - Half + EdgeW'(16'hffff)) >> 16 : '0;

  // block items
  logic item_ready_q;
  acq_item_t item_q;
  logic [ACQ_HYP_W-1:0] next_pos_q;
  logic [ACQ_HYP_W-1:0] next_hyp_q;
  logic [ACQ_HYP_W:0] left_q;
  logic block_pending_q;
  logic [1:0] build_q;
  logic [ACQ_HYP_W:0] to_wrap_q;
  logic [ACQ_HYP_W:0] limit_q;
  logic [ACQ_HYP_W:0] cells_q;
  logic [ACQ_HYP_W-1:0] after_hyp_q;
  logic issue;
  half_e half_state_q[2];
  acq_item_t half_item_q[2];
  logic write_half_q;
  logic read_half_q;

  assign issue = item_ready_q && !mac_busy_i && half_state_q[write_half_q] == HalfEmpty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= Idle;
      idle_q <= 1'b1;
      run_q <= 1'b0;
      abs_drift_q <= '0;
      drift_step_q <= '0;
      noncoh_q <= '0;
      last_low_q <= '0;
      last_high_q <= '0;
      last_drift_q <= '0;
      edge_q <= '0;
      edge_up_q <= '0;
      edge_down_q <= '0;
      span_q <= '0;
      block_cells_max_q <= '0;
      item_ready_q <= 1'b0;
      item_q <= '0;
      next_pos_q <= '0;
      next_hyp_q <= '0;
      left_q <= '0;
      block_pending_q <= 1'b0;
      build_q <= '0;
    end else if (abort_i) begin
      state_q <= Idle;
      idle_q <= 1'b1;
      run_q <= 1'b0;
      item_ready_q <= 1'b0;
      block_pending_q <= 1'b0;
      build_q <= '0;
    end else begin
      // next state is Idle or Run
      idle_q <= 1'b0;
      run_q  <= state_q == SetupCheck || (state_q == Run && !peak_done_i);

      case (state_q)
        Idle: begin
          idle_q <= !search_start_i;
          if (start) begin
            state_q <= SetupScale;
            abs_drift_q <= cfg_i.drift_en ? abs_drift : '0;
            drift_step_q <= cfg_i.drift_en ? ACQ_MD_W'(cfg_i.drift_per_bin) : '0;
            noncoh_q <= cfg_i.noncoh_m1;
          end
        end
        SetupScale: begin
          last_low_q <= LastDriftW'(abs_drift_q) * LastDriftW'(noncoh_q[2:0]);
          last_high_q <= LastDriftW'(abs_drift_q) * LastDriftW'(noncoh_q[ACQ_MS_W-1:3]);
          state_q <= SetupSum;
        end
        SetupSum: begin
          last_drift_q <= last_low_q + (last_high_q << 3);
          state_q <= SetupEdge;
        end
        SetupEdge: begin
          edge_q  <= EdgeW'(last_drift_q) * EdgeW'(ACQ_BIN_HALF);
          state_q <= SetupRound;
        end
        SetupRound: begin
          edge_up_q <= edge_up;
          edge_down_q <= edge_down;
          state_q <= SetupSpan;
        end
        SetupSpan: begin
          span_q  <= edge_up_q >= edge_down_q ? ACQ_HYP_W'(edge_up_q) : ACQ_HYP_W'(edge_down_q);
          state_q <= SetupCells;
        end
        SetupCells: begin
          block_cells_max_q <= (ACQ_HYP_W + 2)'(NumHyp) - (ACQ_HYP_W + 2)'({span_q, 1'b0});
          state_q <= SetupCheck;
        end
        SetupCheck: begin
          state_q <= Run;
          next_pos_q <= '0;
          next_hyp_q <= cfg_i.hyp_first;
          left_q <= (ACQ_HYP_W + 1)'(cfg_i.hyp_count_m1) + 1'b1;
          block_pending_q <= block_cells_max_q > 0;
        end
        default: begin
          idle_q <= peak_done_i;
          if (peak_done_i) begin
            state_q <= Idle;
          end
        end
      endcase

      // next block once the last item of the current one is taken, its size over three cycles
      if (state_q == Run && block_pending_q && !item_ready_q) begin
        build_q <= build_q + 1'b1;
        if (build_q == 2'd2) begin
          build_q <= '0;
          item_ready_q <= 1'b1;
          block_pending_q <= 1'b0;
          item_q <= '{
              base: ACQ_POS_W'(next_hyp_q) - ACQ_POS_W'(span_q),
              ms: '0,
              last_ms: cfg_i.noncoh_m1 == '0,
              drift_ms: '0,
              first_pos: next_pos_q,
              first_hyp: next_hyp_q,
              cells: ACQ_HYP_W'(cells_q),
              last_block: left_q == cells_q
          };
        end
      end

      if (issue) begin
        item_q.ms <= item_q.ms + 1'b1;
        item_q.last_ms <= item_q.ms + 1'b1 == cfg_i.noncoh_m1;
        item_q.base <= item_q.base + ACQ_POS_W'(cfg_i.spms);
        item_q.drift_ms <= item_q.drift_ms + drift_step_q;
        if (item_q.last_ms) begin
          item_ready_q <= 1'b0;
          next_pos_q <= next_pos_q + item_q.cells;
          next_hyp_q <= after_hyp_q == ACQ_HYP_W'(cfg_i.spms) ? '0 : after_hyp_q;
          left_q <= left_q - (ACQ_HYP_W + 1)'(item_q.cells);
          block_pending_q <= !item_q.last_block;
        end
      end
    end
  end

  // block size words, read only in the build steps that follow their own, so an abort needs no
  // path to them
  always_ff @(posedge clk_i) begin
    to_wrap_q <= (ACQ_HYP_W + 1)'(cfg_i.spms) - (ACQ_HYP_W + 1)'(next_hyp_q);
    limit_q <= left_q < (ACQ_HYP_W + 1)'(block_cells_max_q) ?
        left_q : (ACQ_HYP_W + 1)'(block_cells_max_q);
    cells_q <= to_wrap_q < limit_q ? to_wrap_q : limit_q;
    after_hyp_q <= next_hyp_q + ACQ_HYP_W'(cells_q);
  end

  logic [$bits(cfg_i.code_len_m1)+1:0] unused_cfg;

  assign unused_cfg = {cfg_i.code_len_m1, cfg_i.boc, cfg_i.snap_narrow};
  assign busy_o = state_q != Idle;
  assign flush_o = abort_i;
  assign clear_o = start;
  assign finish_o = state_q == SetupCheck && block_cells_max_q <= 0;
  assign span_o = span_q;
  assign seg_chunks_o = ACQ_SEG_CHUNKS_W'((cfg_i.spms + 15'd1023) >> 10);

  assign mac_start_o = issue;
  assign mac_base_o = item_q.base;
  assign mac_half_o = write_half_q;

  // feeder, one frame of 128 positions per pipeline, 32 partials then zeros
  logic [ACQ_FFT_POS_W-1:0] pos_q;
  logic [ACQ_FFT_POS_W-1:0] pos_next;
  logic live_q;
  logic [FrameW-1:0] frame_q;
  logic frame_open;
  logic live;
  logic frame_step;
  logic release_half;

  // position and frame decodes, set in every cycle from the value their register takes next,
  // so that none of them can hold a stale value
  logic pos_zero_q;
  logic pos_row_end_q;
  logic pos_rows_q;
  logic frame_last_q;

  // the row memory and the tag take their own copies of the read half and position, so that
  // the loads of the memory's address pins and of the tag select stay off the frame control
  (* keep *) logic [RowPosW-1:0] row_pos_q;
  (* keep *) logic row_half_q;
  (* keep *) logic tag_half_q;

  assign pos_next = idle_q ? '0 : pos_q + 1'b1;
  assign frame_open = run_q && pos_zero_q && half_state_q[read_half_q] == HalfFull;
  assign live = pos_zero_q ? frame_open : live_q;
  assign frame_step = live && pos_row_end_q;
  assign release_half = frame_step && frame_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q <= '0;
      pos_zero_q <= 1'b1;
      pos_row_end_q <= 1'b0;
      pos_rows_q <= 1'b1;
      row_pos_q <= '0;
      live_q <= 1'b0;
      frame_q <= '0;
      frame_last_q <= OneFrame;
      write_half_q <= 1'b0;
      read_half_q <= 1'b0;
      row_half_q <= 1'b0;
      tag_half_q <= 1'b0;
      half_state_q[0] <= HalfEmpty;
      half_state_q[1] <= HalfEmpty;
      half_item_q[0] <= '0;
      half_item_q[1] <= '0;
    end else if (abort_i || start) begin
      pos_q <= '0;
      pos_zero_q <= 1'b1;
      pos_row_end_q <= 1'b0;
      pos_rows_q <= 1'b1;
      row_pos_q <= '0;
      live_q <= 1'b0;
      frame_q <= '0;
      frame_last_q <= OneFrame;
      write_half_q <= 1'b0;
      read_half_q <= 1'b0;
      row_half_q <= 1'b0;
      tag_half_q <= 1'b0;
      half_state_q[0] <= HalfEmpty;
      half_state_q[1] <= HalfEmpty;
    end else begin
      pos_q <= pos_next;
      row_pos_q <= pos_next[RowPosW-1:0];

      // decodes of pos_next, taken from pos_q, which wraps from all ones to zero
      pos_zero_q <= idle_q || pos_q == '1;
      pos_row_end_q <= !idle_q && pos_q == ACQ_FFT_POS_W'(ACQ_SEGMENTS - 2);
      pos_rows_q <= idle_q || pos_q == '1 || pos_q < ACQ_FFT_POS_W'(ACQ_SEGMENTS - 1);

      if (issue) begin
        half_state_q[write_half_q] <= HalfWriting;
        half_item_q[write_half_q] <= item_q;
        write_half_q <= !write_half_q;
      end
      if (mac_done_i) begin
        half_state_q[mac_done_half_i] <= HalfFull;
      end
      live_q <= live;
      row_half_q <= read_half_q ^ release_half;
      tag_half_q <= read_half_q ^ release_half;
      if (release_half) begin
        half_state_q[read_half_q] <= HalfEmpty;
        read_half_q <= !read_half_q;
        frame_q <= '0;
        frame_last_q <= OneFrame;
      end else if (frame_step) begin
        frame_q <= frame_q + 1'b1;
        frame_last_q <= 32'(frame_q) + 1 == Frames - 1;
      end else begin
        frame_last_q <= 32'(frame_q) == Frames - 1;
      end
    end
  end

  assign row_re_o = live && pos_rows_q;
  assign row_raddr_o = {row_half_q, row_pos_q};
  assign tag_push_o = frame_open;
  assign tag_o = '{item: half_item_q[tag_half_q], frame: 8'(frame_q)};

  // read data lands a cycle later and is registered once more before the fft
  logic read_q;
  logic [FrameW-1:0] read_frame_q;
  logic [ACQ_FFT_POS_W-1:0] read_pos_q;
  logic read_start_q;
  (* keep *) logic [ACQ_FFT_POS_W-1:0] feed_pos_q[NumFft];
  logic feed_start_q;
  logic signed [ACQ_FFT_W-1:0] feed_re_q[NumFft];
  logic signed [ACQ_FFT_W-1:0] feed_im_q[NumFft];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      read_frame_q <= '0;
      read_pos_q <= '0;
      read_start_q <= 1'b0;
      for (int p = 0; p < NumFft; p++) begin
        feed_pos_q[p] <= '0;
      end
      feed_start_q <= 1'b0;
    end else begin
      read_q <= row_re_o && !abort_i;
      read_frame_q <= frame_q;
      read_pos_q <= pos_q;
      read_start_q <= frame_open && !abort_i;
      for (int p = 0; p < NumFft; p++) begin
        feed_pos_q[p] <= read_pos_q;
      end
      feed_start_q <= read_start_q && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumFft; p++) begin
      if (read_q) begin
        feed_re_q[p] <= ACQ_FFT_W'($signed(
            row_rdata_i[2*(32'(read_frame_q)*NumFft+p)*ACQ_PART_W+:ACQ_PART_W]
        ));
        feed_im_q[p] <= ACQ_FFT_W'($signed(
            row_rdata_i[(2*(32'(read_frame_q)*NumFft+p)+1)*ACQ_PART_W+:ACQ_PART_W]
        ));
      end else begin
        feed_re_q[p] <= '0;
        feed_im_q[p] <= '0;
      end
    end
  end

  // each pipeline takes its own copy of the position, which steers all of its butterflies
  for (genvar p = 0; p < NumFft; p++) begin : g_feed
    assign fft_re_o[p]  = feed_re_q[p];
    assign fft_im_o[p]  = feed_im_q[p];
    assign fft_pos_o[p] = feed_pos_q[p];
  end

  assign fft_start_o = feed_start_q;

  `CSH_ASSERT_NEVER(WriteOverFull, issue && half_state_q[write_half_q] != HalfEmpty, clk_i, rst_ni)
  `CSH_ASSERT(DoneWhileWriting, mac_done_i |-> half_state_q[mac_done_half_i] == HalfWriting, clk_i,
              rst_ni)
  `CSH_ASSERT(DriftStepHeld,
              issue |-> drift_step_q == (cfg_i.drift_en ? ACQ_MD_W'(cfg_i.drift_per_bin) : '0),
              clk_i, rst_ni)
  `CSH_ASSERT(IdleFlag, idle_q == (state_q == Idle), clk_i, rst_ni)
  `CSH_ASSERT(RunFlag, run_q == (state_q == Run), clk_i, rst_ni)
  `CSH_ASSERT(PosZeroFlag, pos_zero_q == (pos_q == '0), clk_i, rst_ni)
  `CSH_ASSERT(PosRowEndFlag, pos_row_end_q == (pos_q == ACQ_FFT_POS_W'(ACQ_SEGMENTS - 1)), clk_i,
              rst_ni)
  `CSH_ASSERT(PosRowsFlag, pos_rows_q == (pos_q < ACQ_FFT_POS_W'(ACQ_SEGMENTS)), clk_i, rst_ni)
  `CSH_ASSERT(FrameLastFlag, frame_last_q == (32'(frame_q) == Frames - 1), clk_i, rst_ni)
  `CSH_ASSERT(RowCopies, row_pos_q == pos_q[RowPosW-1:0] && row_half_q == read_half_q, clk_i,
              rst_ni)
  `CSH_ASSERT(TagCopy, tag_half_q == read_half_q, clk_i, rst_ni)
  `CSH_ASSERT(
      WindowInCode,
      start |-> cfg_i.hyp_first < ACQ_HYP_W'(cfg_i.spms) && cfg_i.hyp_count_m1 < ACQ_HYP_W'(cfg_i.spms),
      clk_i, rst_ni)

endmodule
