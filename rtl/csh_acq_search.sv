`include "csh_assert.svh"

module csh_acq_search
  import csh_acq_pkg::*;
  import csh_acq_core_pkg::*;
#(
    parameter int unsigned NumHyp = 32,
    parameter int unsigned NumFft = 4
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  test_en_i,
    input  logic                                  code_wr_valid_i,
    input  logic            [ACQ_CODE_ADDR_W-1:0] code_wr_addr_i,
    input  logic            [               31:0] code_wr_data_i,
    input  logic                                  cap_start_i,
    input  logic                                  cap_valid_i,
    input  acq_sample_t                           cap_sample_i,
    input  acq_search_cfg_t                       cfg_i,
    input  logic                                  search_start_i,
    input  logic                                  abort_i,
    output logic                                  busy_o,
    output logic                                  done_o,
    output acq_result_t                           result_o
);

  localparam int unsigned RowW = NumHyp * 2 * ACQ_PART_W;
  localparam int unsigned UnitW = $clog2(NumHyp);

  logic busy;
  logic flush;
  logic clear;
  logic finish;
  logic [ACQ_HYP_W-1:0] span;
  logic [ACQ_SEG_CHUNKS_W-1:0] seg_chunks;
  logic [ACQ_CAP_W-1:0] cap_count;

  // The core clock keeps running for 255 edges after busy falls or reset ends, more than the
  // 174-cycle depth of the FFT and its power, so every pipeline has settled to its idle values
  // before the clock stops.
  localparam int unsigned DrainEdges = 255;
  localparam int unsigned DrainW = $clog2(DrainEdges + 1);

  logic [DrainW-1:0] drain_q;
  logic core_clk_en;
  logic snap_clk_en;
  logic core_clk;
  logic snap_clk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= DrainW'(DrainEdges);
    end else if (search_start_i || busy) begin
      drain_q <= DrainW'(DrainEdges);
    end else if (drain_q != '0) begin
      drain_q <= drain_q - 1'b1;
    end
  end

  assign core_clk_en = search_start_i || abort_i || busy || drain_q != '0;
  assign snap_clk_en = core_clk_en || cap_start_i || cap_valid_i;

  csh_clock_gate u_core_gate (
      .clk_i    (clk_i),
      .en_i     (core_clk_en),
      .test_en_i(test_en_i),
      .clk_o    (core_clk)
  );

  csh_clock_gate u_snap_gate (
      .clk_i    (clk_i),
      .en_i     (snap_clk_en),
      .test_en_i(test_en_i),
      .clk_o    (snap_clk)
  );

  // snapshot and code memories
  logic snap_rd_en;
  logic [ACQ_SNAP_ADDR_W-1:0] snap_rd_word;
  logic [2*ACQ_SNAP_WORD_W-1:0] snap_rd_data;
  logic code_rd_en;
  logic [ACQ_CHUNK_W-1:0] code_rd_chunk;
  logic [ACQ_CHUNK-1:0] replica;

  csh_acq_snapshot u_snapshot (
      .clk_i       (snap_clk),
      .rst_ni      (rst_ni),
      .cap_start_i (cap_start_i),
      .cap_valid_i (cap_valid_i),
      .cap_sample_i(cap_sample_i),
      .narrow_i    (cfg_i.snap_narrow),
      .hold_i      (busy),
      .cap_count_o (cap_count),
      .rd_en_i     (snap_rd_en),
      .rd_word_i   (snap_rd_word),
      .rd_data_o   (snap_rd_data)
  );

  csh_acq_code u_code (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(code_wr_valid_i),
      .wr_addr_i (code_wr_addr_i),
      .wr_data_i (code_wr_data_i),
      .hold_i    (busy),
      .boc_i     (cfg_i.boc),
      .rd_en_i   (code_rd_en),
      .rd_chunk_i(code_rd_chunk),
      .replica_o (replica)
  );

  // partial correlations into one half of the row memory
  logic mac_start;
  logic signed [ACQ_POS_W-1:0] mac_base;
  logic mac_half;
  logic mac_busy;
  logic mac_done;
  logic mac_done_half;
  logic row_we;
  logic [5:0] row_waddr;
  logic [RowW-1:0] row_wdata;
  logic row_re;
  logic [5:0] row_raddr;
  logic [RowW-1:0] row_rdata;

  csh_acq_mac #(
      .NumHyp(NumHyp)
  ) u_mac (
      .clk_i          (core_clk),
      .rst_ni         (rst_ni),
      .flush_i        (flush),
      .narrow_i       (cfg_i.snap_narrow),
      .spms_i         (cfg_i.spms),
      .seg_chunks_i   (seg_chunks),
      .cap_count_i    (cap_count),
      .start_i        (mac_start),
      .base_i         (mac_base),
      .half_i         (mac_half),
      .busy_o         (mac_busy),
      .snap_rd_en_o   (snap_rd_en),
      .snap_rd_word_o (snap_rd_word),
      .snap_rd_data_i (snap_rd_data),
      .code_rd_en_o   (code_rd_en),
      .code_rd_chunk_o(code_rd_chunk),
      .replica_i      (replica),
      .row_we_o       (row_we),
      .row_addr_o     (row_waddr),
      .row_data_o     (row_wdata),
      .done_o         (mac_done),
      .done_half_o    (mac_done_half)
  );

  csh_ram_1r1w #(
      .Depth(2 * ACQ_SEGMENTS),
      .Width(RowW)
  ) u_rows (
      .clk_i  (core_clk),
      .rst_ni (rst_ni),
      .we_i   (row_we),
      .waddr_i(row_waddr),
      .wdata_i(row_wdata),
      .re_i   (row_re),
      .raddr_i(row_raddr),
      .rdata_o(row_rdata)
  );

  // sequencing and fft feed
  logic peak_done;
  logic signed [ACQ_FFT_W-1:0] fft_re[NumFft];
  logic signed [ACQ_FFT_W-1:0] fft_im[NumFft];
  logic [ACQ_FFT_POS_W-1:0] fft_pos[NumFft];
  logic fft_start;
  logic tag_push;
  acq_frame_tag_t tag;

  csh_acq_seq #(
      .NumHyp(NumHyp),
      .NumFft(NumFft)
  ) u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .search_start_i (search_start_i),
      .abort_i        (abort_i),
      .peak_done_i    (peak_done),
      .busy_o         (busy),
      .flush_o        (flush),
      .clear_o        (clear),
      .finish_o       (finish),
      .span_o         (span),
      .seg_chunks_o   (seg_chunks),
      .mac_start_o    (mac_start),
      .mac_base_o     (mac_base),
      .mac_half_o     (mac_half),
      .mac_busy_i     (mac_busy),
      .mac_done_i     (mac_done),
      .mac_done_half_i(mac_done_half),
      .row_re_o       (row_re),
      .row_raddr_o    (row_raddr),
      .row_rdata_i    (row_rdata),
      .fft_re_o       (fft_re),
      .fft_im_o       (fft_im),
      .fft_pos_o      (fft_pos),
      .fft_start_o    (fft_start),
      .tag_push_o     (tag_push),
      .tag_o          (tag)
  );

  // fft pipelines in lockstep
  logic [ACQ_MAG_W-1:0] power[NumFft];
  logic [ACQ_FFT_POS_W-1:0] out_pos[NumFft];
  logic out_start[NumFft];

  for (genvar p = 0; p < NumFft; p++) begin : g_fft
    csh_acq_fft u_fft (
        .clk_i  (core_clk),
        .rst_ni (rst_ni),
        .flush_i(flush),
        .re_i   (fft_re[p]),
        .im_i   (fft_im[p]),
        .pos_i  (fft_pos[p]),
        .start_i(fft_start),
        .power_o(power[p]),
        .pos_o  (out_pos[p]),
        .start_o(out_start[p])
    );
  end

  // noncoherent sums and the peak search
  logic cell_valid[NumFft];
  logic [ACQ_MAG_W-1:0] cell_mag[NumFft];
  logic [UnitW-1:0] cell_unit[NumFft];
  logic signed [ACQ_BIN_W-1:0] cell_bin[NumFft];
  logic block_end;
  acq_block_t block;

  csh_acq_accum #(
      .NumHyp(NumHyp),
      .NumFft(NumFft)
  ) u_accum (
      .clk_i       (core_clk),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .span_i      (span),
      .tag_push_i  (tag_push),
      .tag_i       (tag),
      .power_i     (power),
      .pos_i       (out_pos[0]),
      .start_i     (out_start[0]),
      .cell_valid_o(cell_valid),
      .cell_mag_o  (cell_mag),
      .cell_unit_o (cell_unit),
      .cell_bin_o  (cell_bin),
      .block_end_o (block_end),
      .block_o     (block)
  );

  csh_acq_peak #(
      .NumHyp(NumHyp),
      .NumFft(NumFft)
  ) u_peak (
      .clk_i       (core_clk),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .clear_i     (clear),
      .finish_i    (finish),
      .span_i      (span),
      .spms_i      (cfg_i.spms),
      .boc_i       (cfg_i.boc),
      .cell_valid_i(cell_valid),
      .cell_mag_i  (cell_mag),
      .cell_unit_i (cell_unit),
      .cell_bin_i  (cell_bin),
      .block_end_i (block_end),
      .block_i     (block),
      .done_o      (peak_done),
      .result_o    (result_o)
  );

  assign busy_o = busy;
  assign done_o = peak_done;

  `CSH_ASSERT(DoneOnlyBusy, done_o |-> busy_o, clk_i, rst_ni)
  `CSH_ASSERT(CoreQuietWhenGated,
              !core_clk_en |-> !mac_busy && !mac_done && !row_we && !done_o && !snap_rd_en, clk_i,
              rst_ni)
  `CSH_ASSERT_KNOWN(BusyKnown, busy_o, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(DoneKnown, done_o, clk_i, rst_ni)
  `CSH_ASSERT_STATIC(HypothesesFill, NumHyp % NumFft == 0 && NumHyp <= 32 && NumHyp >= 2)

endmodule
