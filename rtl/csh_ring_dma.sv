`include "csh_assert.svh"

module csh_ring_dma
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

    // registers
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    // lane measurement buffers
    output logic                       meas_hold_o,
    output logic                       meas_rd_en_o,
    output slot_t                      meas_rd_slot_o,
    input  meas_entry_t [NumLanes-1:0] meas_rd_data_i,

    // prompt and acquisition records
    input  logic        prompt_valid_i,
    input  prompt_rec_t prompt_i,
    output logic        prompt_ready_o,
    input  logic        acq_valid_i,
    input  acq_rec_t    acq_i,
    output logic        acq_ready_o,

    // ring master, write channels only
    output logic                    m_axi_awvalid_o,
    input  logic                    m_axi_awready_i,
    output logic [    AXI_ID_W-1:0] m_axi_awid_o,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [             7:0] m_axi_awlen_o,
    output logic [             2:0] m_axi_awsize_o,
    output logic [             1:0] m_axi_awburst_o,
    output logic [             3:0] m_axi_awcache_o,
    output logic [             2:0] m_axi_awprot_o,
    output logic                    m_axi_wvalid_o,
    input  logic                    m_axi_wready_i,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb_o,
    output logic                    m_axi_wlast_o,
    input  logic                    m_axi_bvalid_i,
    output logic                    m_axi_bready_o,
    input  logic [    AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [             1:0] m_axi_bresp_i,

    // interrupt pulses
    output logic irq_meas_written_o,
    output logic irq_meas_skipped_o,
    output logic irq_prompt_written_o,
    output logic irq_ring_error_o
);

  localparam int unsigned NumRings = 3;
  localparam int unsigned RingMeas = 0;
  localparam int unsigned RingPrompt = 1;
  localparam int unsigned RingAcq = 2;

  localparam int unsigned NumChannels = NumLanes * SLOTS;
  localparam int unsigned MeasWords = 2 + MEAS_ENTRY_WORDS * NumChannels;
  localparam int unsigned PromptWords = $bits(prompt_rec_t) / AXI_DATA_W;
  localparam int unsigned AcqWords = $bits(acq_rec_t) / AXI_DATA_W;
  localparam int unsigned SmallRecW =
      $bits(acq_rec_t) > $bits(prompt_rec_t) ? $bits(acq_rec_t) : $bits(prompt_rec_t);
  localparam int unsigned WordsW = 12;
  localparam int unsigned BeatBytes = AXI_DATA_W / 8;

  localparam int unsigned PromptJobs = 4;
  localparam int unsigned AcqJobs = 2;
  localparam int unsigned Bursts = 8;
  localparam int unsigned DataWords = 32;

  localparam int unsigned MinSize = 64;

  typedef enum logic [3:0] {
    RegBaseLo = 4'h0,
    RegBaseHi = 4'h1,
    RegSize   = 4'h2,
    RegWr     = 4'h3,
    RegRd     = 4'h4,
    RegCtrl   = 4'h5,
    RegStatus = 4'h6,
    RegDrops  = 4'h7
  } ring_reg_e;

  localparam logic [11:0] MeasSkipsOffset = 12'h0c0;

  typedef struct packed {
    logic [31:0]          offset;
    logic [SmallRecW-1:0] rec;
  } small_job_t;

  typedef struct packed {
    logic [1:0]  ring;
    logic        last;
    logic [31:0] end_offset;
  } track_t;

  // ring state
  logic   [NumRings-1:0]                 base_lo_we;
  logic   [NumRings-1:0]                 base_hi_we;
  logic   [NumRings-1:0]                 size_we;
  logic   [NumRings-1:0]                 rd_we;
  logic   [NumRings-1:0]                 ctrl_we;
  logic   [        31:0]                 reg_wdata;
  logic   [NumRings-1:0]                 base_lo_we_q;
  logic   [NumRings-1:0]                 base_hi_we_q;
  logic   [NumRings-1:0]                 size_we_q;
  logic   [NumRings-1:0]                 rd_we_q;
  logic   [NumRings-1:0]                 ctrl_we_q;
  logic   [        31:0]                 reg_wdata_q;
  logic   [NumRings-1:0]                 admit_ok;
  logic   [NumRings-1:0]                 writable;
  logic   [NumRings-1:0][          31:0] ring_start;
  logic   [NumRings-1:0]                 admit;
  logic   [NumRings-1:0][           1:0] drop;
  logic   [NumRings-1:0]                 abandon;
  logic   [NumRings-1:0]                 resp_valid;
  logic   [NumRings-1:0][AXI_ADDR_W-1:0] ring_base;
  logic   [NumRings-1:0][          31:0] ring_size;
  logic   [NumRings-1:0][          31:0] ring_wr;
  logic   [NumRings-1:0][          31:0] ring_rd;
  logic   [NumRings-1:0]                 ring_enable;
  logic   [NumRings-1:0]                 ring_stopped;
  logic   [NumRings-1:0][           1:0] ring_stop_resp;
  logic   [NumRings-1:0]                 ring_clear_pending;
  logic   [NumRings-1:0]                 ring_busy;
  logic   [NumRings-1:0][          31:0] ring_drops;
  logic   [NumRings-1:0]                 ring_written;
  logic   [NumRings-1:0]                 ring_error;
  track_t                                track_head;
  logic                                  b_handshake;

  localparam int unsigned RecBytes[NumRings] = '{
      MeasWords * BeatBytes,
      PromptWords * BeatBytes,
      AcqWords * BeatBytes
  };

  for (genvar r = 0; r < NumRings; r++) begin : g_ring
    csh_ring_ptr #(
        .RecBytes(RecBytes[r])
    ) u_ring_ptr (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .base_lo_we_i   (base_lo_we_q[r]),
        .base_hi_we_i   (base_hi_we_q[r]),
        .size_we_i      (size_we_q[r]),
        .rd_we_i        (rd_we_q[r]),
        .ctrl_we_i      (ctrl_we_q[r]),
        .wdata_i        (reg_wdata_q),
        .admit_ok_o     (admit_ok[r]),
        .writable_o     (writable[r]),
        .start_o        (ring_start[r]),
        .admit_i        (admit[r]),
        .drop_i         (drop[r]),
        .abandon_i      (abandon[r]),
        .resp_valid_i   (resp_valid[r]),
        .resp_i         (m_axi_bresp_i),
        .resp_last_i    (track_head.last),
        .resp_end_i     (track_head.end_offset),
        .base_o         (ring_base[r]),
        .size_o         (ring_size[r]),
        .wr_o           (ring_wr[r]),
        .rd_o           (ring_rd[r]),
        .enable_o       (ring_enable[r]),
        .stopped_o      (ring_stopped[r]),
        .stop_resp_o    (ring_stop_resp[r]),
        .clear_pending_o(ring_clear_pending[r]),
        .busy_o         (ring_busy[r]),
        .drops_o        (ring_drops[r]),
        .written_o      (ring_written[r]),
        .error_o        (ring_error[r])
    );

    assign resp_valid[r] = b_handshake && track_head.ring == 2'(r);
  end

  // measurement records
  logic                  meas_admit;
  logic                  meas_drop;
  logic                  meas_job_ready;
  logic                  meas_start;
  logic                  meas_abandon;
  logic                  meas_busy;
  logic                  meas_word_valid;
  logic [AXI_DATA_W-1:0] meas_word;
  logic                  meas_word_ready;
  logic [          31:0] meas_skips;

  csh_ring_meas #(
      .NumBands(NumBands),
      .NumLanes(NumLanes)
  ) u_ring_meas (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .round_i       (round_i),
      .epoch_count_i (epoch_count_i),
      .band_fault_i  (band_fault_i),
      .admit_ok_i    (admit_ok[RingMeas]),
      .writable_i    (writable[RingMeas]),
      .admit_o       (meas_admit),
      .drop_o        (meas_drop),
      .meas_hold_o   (meas_hold_o),
      .meas_rd_en_o  (meas_rd_en_o),
      .meas_rd_slot_o(meas_rd_slot_o),
      .meas_rd_data_i(meas_rd_data_i),
      .job_ready_o   (meas_job_ready),
      .start_i       (meas_start),
      .abandon_i     (meas_abandon),
      .busy_o        (meas_busy),
      .word_valid_o  (meas_word_valid),
      .word_o        (meas_word),
      .word_ready_i  (meas_word_ready),
      .skips_o       (meas_skips),
      .skipped_o     (irq_meas_skipped_o)
  );

  // prompt and acquisition admission; a record that cannot be written is taken and dropped
  logic       prompt_take;
  logic       prompt_admit;
  logic       prompt_pop;
  small_job_t prompt_job;
  logic       prompt_job_empty;
  logic       prompt_job_full;
  logic       acq_take;
  logic       acq_admit;
  logic       acq_pop;
  small_job_t acq_job;
  logic       acq_job_empty;
  logic       acq_job_full;

  assign prompt_ready_o = admit_ok[RingPrompt] && (!writable[RingPrompt] || !prompt_job_full);
  assign prompt_take    = prompt_valid_i && prompt_ready_o;
  assign prompt_admit   = prompt_take && writable[RingPrompt];

  assign acq_ready_o = admit_ok[RingAcq] && (!writable[RingAcq] || !acq_job_full);
  assign acq_take    = acq_valid_i && acq_ready_o;
  assign acq_admit   = acq_take && writable[RingAcq];

  csh_ring_fifo #(
      .Width($bits(small_job_t)),
      .Depth(PromptJobs)
  ) u_prompt_jobs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (prompt_admit),
      .data_i ({ring_start[RingPrompt], SmallRecW'(prompt_i)}),
      .pop_i  (prompt_pop),
      .data_o (prompt_job),
      .empty_o(prompt_job_empty),
      .full_o (prompt_job_full)
  );

  csh_ring_fifo #(
      .Width($bits(small_job_t)),
      .Depth(AcqJobs)
  ) u_acq_jobs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (acq_admit),
      .data_i ({ring_start[RingAcq], SmallRecW'(acq_i)}),
      .pop_i  (acq_pop),
      .data_o (acq_job),
      .empty_o(acq_job_empty),
      .full_o (acq_job_full)
  );

  // record selection, measurement first, then acquisition, then prompt
  logic                 burst_busy;
  logic                 small_busy_q;
  logic [SmallRecW-1:0] small_rec_q;
  logic [          2:0] small_words_q;
  logic                 select_free;
  logic                 select_meas;
  logic                 select_acq;
  logic                 select_prompt;
  logic                 job_start;
  logic [          1:0] job_ring;
  logic [         31:0] job_offset;
  logic [   WordsW-1:0] job_words;
  logic [SmallRecW-1:0] small_rec;

  assign select_free   = !burst_busy && !meas_busy && !small_busy_q;
  assign select_meas   = select_free && meas_job_ready;
  assign select_acq    = select_free && !meas_job_ready && !acq_job_empty;
  assign select_prompt = select_free && !meas_job_ready && acq_job_empty && !prompt_job_empty;

  // a ring stopped since admission writes none of its waiting records
  assign meas_start    = select_meas && !ring_stopped[RingMeas];
  assign meas_abandon  = select_meas && ring_stopped[RingMeas];
  assign acq_pop       = select_acq;
  assign prompt_pop    = select_prompt;
  assign small_rec     = select_acq ? acq_job.rec : prompt_job.rec;

  always_comb begin
    job_start  = 1'b0;
    job_ring   = 2'(RingMeas);
    job_offset = ring_start[RingMeas];
    job_words  = WordsW'(MeasWords);
    if (select_meas) begin
      job_start = !ring_stopped[RingMeas];
    end else if (select_acq) begin
      job_start  = !ring_stopped[RingAcq];
      job_ring   = 2'(RingAcq);
      job_offset = acq_job.offset;
      job_words  = WordsW'(AcqWords);
    end else if (select_prompt) begin
      job_start  = !ring_stopped[RingPrompt];
      job_ring   = 2'(RingPrompt);
      job_offset = prompt_job.offset;
      job_words  = WordsW'(PromptWords);
    end
  end

  // the measurement record starts where its admission put it
  logic [31:0] meas_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas_offset_q <= '0;
    end else if (meas_admit) begin
      meas_offset_q <= ring_start[RingMeas];
    end
  end

  logic [31:0] start_offset;

  assign start_offset = select_meas ? meas_offset_q : job_offset;

  assign abandon[RingMeas]   = meas_abandon;
  assign abandon[RingPrompt] = select_prompt && ring_stopped[RingPrompt];
  assign abandon[RingAcq]    = select_acq && ring_stopped[RingAcq];

  assign admit[RingMeas]   = meas_admit;
  assign admit[RingPrompt] = prompt_admit;
  assign admit[RingAcq]    = acq_admit;

  assign drop[RingMeas]   = 2'(meas_drop) + 2'(meas_abandon);
  assign drop[RingPrompt] = 2'(prompt_take && !writable[RingPrompt]) + 2'(abandon[RingPrompt]);
  assign drop[RingAcq]    = 2'(acq_take && !writable[RingAcq]) + 2'(abandon[RingAcq]);

  logic [AXI_ADDR_W-1:0] job_base;
  logic [          31:0] job_size;

  always_comb begin
    job_base = '0;
    job_size = '0;
    for (int r = 0; r < NumRings; r++) begin
      if (job_ring == 2'(r)) begin
        job_base = ring_base[r];
        job_size = ring_size[r];
      end
    end
  end

  // address channel
  logic         track_full;
  logic         track_push;
  track_t       track_in;
  logic   [4:0] track_beats;
  logic         track_empty;

  csh_ring_burst #(
      .WordsW(WordsW)
  ) u_ring_burst (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (job_start),
      .start_ring_i  (job_ring),
      .start_offset_i(start_offset),
      .start_words_i (job_words),
      .base_i        (job_base),
      .size_i        (job_size),
      .busy_o        (burst_busy),
      .track_full_i  (track_full),
      .track_push_o  (track_push),
      .track_ring_o  (track_in.ring),
      .track_last_o  (track_in.last),
      .track_end_o   (track_in.end_offset),
      .track_beats_o (track_beats),
      .awvalid_o     (m_axi_awvalid_o),
      .awready_i     (m_axi_awready_i),
      .awaddr_o      (m_axi_awaddr_o),
      .awlen_o       (m_axi_awlen_o)
  );

  assign m_axi_awid_o    = '0;
  assign m_axi_awsize_o  = 3'($clog2(BeatBytes));
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o  = 3'b000;

  // small record words
  logic                  data_push_ready;
  logic                  data_push;
  logic [AXI_DATA_W-1:0] data_in;
  logic                  data_full;
  logic                  data_empty;
  logic                  data_pop;
  logic [AXI_DATA_W-1:0] data_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      small_busy_q  <= 1'b0;
      small_words_q <= '0;
    end else begin
      if ((select_acq || select_prompt) && job_start) begin
        small_busy_q  <= 1'b1;
        small_words_q <= select_acq ? 3'(AcqWords) : 3'(PromptWords);
      end else if (small_busy_q && data_push_ready) begin
        small_words_q <= small_words_q - 1'b1;
        if (small_words_q == 3'd1) begin
          small_busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((select_acq || select_prompt) && job_start) begin
      small_rec_q <= small_rec;
    end else if (small_busy_q && data_push_ready) begin
      small_rec_q <= small_rec_q >> AXI_DATA_W;
    end
  end

  // record words into the data queue, in address order
  assign data_push_ready = !data_full;
  assign meas_word_ready = data_push_ready && !small_busy_q;
  assign data_push       = (small_busy_q || meas_word_valid) && data_push_ready;
  assign data_in         = small_busy_q ? small_rec_q[AXI_DATA_W-1:0] : meas_word;

  csh_ring_fifo #(
      .Width(AXI_DATA_W),
      .Depth(DataWords)
  ) u_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (data_push),
      .data_i (data_in),
      .pop_i  (data_pop),
      .data_o (data_out),
      .empty_o(data_empty),
      .full_o (data_full)
  );

  // write channel follows address order
  logic [4:0] wdesc_beats;
  logic       wdesc_empty;
  logic       wdesc_full;
  logic       wdesc_pop;
  logic [4:0] beat_q;
  logic       w_handshake;

  csh_ring_fifo #(
      .Width(5),
      .Depth(Bursts)
  ) u_wdesc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (track_push),
      .data_i (track_beats),
      .pop_i  (wdesc_pop),
      .data_o (wdesc_beats),
      .empty_o(wdesc_empty),
      .full_o (wdesc_full)
  );

  assign m_axi_wvalid_o = !wdesc_empty && !data_empty;
  assign m_axi_wdata_o  = data_out;
  assign m_axi_wstrb_o  = '1;
  assign m_axi_wlast_o  = beat_q == wdesc_beats - 1'b1;
  assign w_handshake    = m_axi_wvalid_o && m_axi_wready_i;
  assign data_pop       = w_handshake;
  assign wdesc_pop      = w_handshake && m_axi_wlast_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (w_handshake) begin
      beat_q <= m_axi_wlast_o ? '0 : beat_q + 1'b1;
    end
  end

  // write responses, one per burst in address order
  csh_ring_fifo #(
      .Width($bits(track_t)),
      .Depth(Bursts)
  ) u_track (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (track_push),
      .data_i (track_in),
      .pop_i  (b_handshake),
      .data_o (track_head),
      .empty_o(track_empty),
      .full_o (track_full)
  );

  assign m_axi_bready_o       = !track_empty;
  assign b_handshake          = m_axi_bvalid_i && m_axi_bready_o;

  assign irq_meas_written_o   = ring_written[RingMeas];
  assign irq_prompt_written_o = ring_written[RingPrompt];
  assign irq_ring_error_o     = |ring_error;

  // register window, decoded from a registered copy of the request
  reg_req_t         req_q;
  logic             req_valid_q;
  logic             reg_access;
  logic             rsp_ready_q;
  logic             rsp_err_q;
  logic      [31:0] rsp_rdata_q;
  logic      [31:0] byte_mask;
  logic      [ 1:0] reg_ring;
  ring_reg_e        reg_index;
  logic             reg_in_ring;
  logic             reg_is_skips;
  logic      [31:0] reg_old;
  logic             reg_err;
  logic      [31:0] reg_rdata;
  logic             reg_write;

  logic req_take;
  logic decided_q;
  logic dec_err_q;
  logic [31:0] dec_rdata_q;

  assign req_take = reg_req_i.valid && !req_valid_q && !decided_q && !rsp_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= req_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_take) begin
      req_q <= reg_req_i;
    end
  end

  assign reg_access = req_valid_q;
  assign reg_write = reg_access && req_q.write;
  assign reg_ring = req_q.addr[7:6];
  assign reg_index = ring_reg_e'({1'b0, req_q.addr[4:2]});
  assign reg_in_ring  = req_q.addr[11:8] == 4'h0 && req_q.addr[5] == 1'b0 &&
      32'(reg_ring) < NumRings;
  assign reg_is_skips = req_q.addr[11:0] == MeasSkipsOffset;

  for (genvar i = 0; i < 4; i++) begin : g_byte_mask
    assign byte_mask[8*i+:8] = {8{req_q.wstrb[i]}};
  end

  assign reg_wdata = (reg_old & ~byte_mask) | (req_q.wdata & byte_mask);

  // selected ring, by compare so that the unused fourth code reads nothing
  logic [AXI_ADDR_W-1:0] sel_base;
  logic [          31:0] sel_size;
  logic [          31:0] sel_wr;
  logic [          31:0] sel_rd;
  logic                  sel_enable;
  logic                  sel_busy;
  logic [          31:0] sel_status;
  logic [          31:0] sel_drops;

  always_comb begin
    sel_base   = '0;
    sel_size   = '0;
    sel_wr     = '0;
    sel_rd     = '0;
    sel_enable = 1'b0;
    sel_busy   = 1'b0;
    sel_status = '0;
    sel_drops  = '0;
    for (int r = 0; r < NumRings; r++) begin
      if (reg_ring == 2'(r)) begin
        sel_base = ring_base[r];
        sel_size = ring_size[r];
        sel_wr = ring_wr[r];
        sel_rd = ring_rd[r];
        sel_enable = ring_enable[r];
        sel_busy = ring_busy[r];
        sel_status = {
          27'd0, ring_busy[r], ring_clear_pending[r], ring_stop_resp[r], ring_stopped[r]
        };
        sel_drops = ring_drops[r];
      end
    end
  end

  always_comb begin
    reg_old   = '0;
    reg_rdata = '0;
    reg_err   = 1'b1;
    if (reg_in_ring) begin
      reg_err = 1'b0;
      unique case (reg_index)
        RegBaseLo: reg_old = sel_base[31:0];
        RegBaseHi: reg_old = 32'(sel_base[AXI_ADDR_W-1:32]);
        RegSize: reg_old = sel_size;
        RegWr: reg_old = sel_wr;
        RegRd: reg_old = sel_rd;
        RegCtrl: reg_old = 32'(sel_enable);
        RegStatus: reg_old = sel_status;
        RegDrops: reg_old = sel_drops;
        default: reg_err = 1'b1;
      endcase
      reg_rdata = reg_old;
      if (req_q.write) begin
        unique case (reg_index)
          RegBaseLo, RegBaseHi: begin
            reg_err = sel_enable || sel_busy;
          end
          RegSize: begin
            reg_err = sel_enable || sel_busy || reg_wdata < 32'(MinSize);
          end
          RegRd: begin
            reg_err = reg_wdata >= sel_size;
          end
          RegCtrl: reg_err = 1'b0;
          default: reg_err = 1'b1;
        endcase
      end
    end else if (reg_is_skips) begin
      reg_err   = req_q.write;
      reg_rdata = meas_skips;
    end
  end

  for (genvar r = 0; r < NumRings; r++) begin : g_reg_we
    logic selected;

    assign selected      = reg_write && reg_in_ring && !reg_err && reg_ring == 2'(r);
    assign base_lo_we[r] = selected && reg_index == RegBaseLo;
    assign base_hi_we[r] = selected && reg_index == RegBaseHi;
    assign size_we[r]    = selected && reg_index == RegSize;
    assign rd_we[r]      = selected && reg_index == RegRd;
    assign ctrl_we[r]    = selected && reg_index == RegCtrl;
  end

  // register writes reach the ring pointers a cycle after the decode, because the decode and
  // its fan-out into every pointer do not fit one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_lo_we_q <= '0;
      base_hi_we_q <= '0;
      size_we_q    <= '0;
      rd_we_q      <= '0;
      ctrl_we_q    <= '0;
      reg_wdata_q  <= '0;
    end else begin
      base_lo_we_q <= base_lo_we;
      base_hi_we_q <= base_hi_we;
      size_we_q    <= size_we;
      rd_we_q      <= rd_we;
      ctrl_we_q    <= ctrl_we;
      if (reg_write) begin
        reg_wdata_q <= reg_wdata;
      end
    end
  end

  // the answer rises with the edge that applies the registered write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q   <= 1'b0;
      dec_err_q   <= 1'b0;
      dec_rdata_q <= '0;
      rsp_ready_q <= 1'b0;
      rsp_err_q   <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      decided_q <= reg_access;
      if (reg_access) begin
        dec_err_q   <= reg_err;
        dec_rdata_q <= (req_q.write || reg_err) ? '0 : reg_rdata;
      end
      rsp_ready_q <= decided_q;
      if (decided_q) begin
        rsp_err_q   <= dec_err_q;
        rsp_rdata_q <= dec_rdata_q;
      end
    end
  end

  assign reg_rsp_o.ready = rsp_ready_q;
  assign reg_rsp_o.err   = rsp_err_q;
  assign reg_rsp_o.rdata = rsp_rdata_q;

  logic unused_reg;
  assign unused_reg = ^{req_q.valid, req_q.addr[19:12], req_q.addr[1:0], m_axi_bid_i, wdesc_full};

  // master handshakes
  `CSH_ASSERT(WHeld, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable(m_axi_wdata_o)
                     && $stable(m_axi_wlast_o), clk_i, rst_ni)
  `CSH_ASSERT_STATIC(SmallWordsFit, AcqWords < 8 && PromptWords < 8)
  `CSH_ASSERT(ResponseExpected, m_axi_bvalid_i |-> !track_empty, clk_i, rst_ni)
  `CSH_ASSERT(ResponseIdZero, m_axi_bvalid_i |-> m_axi_bid_i == '0, clk_i, rst_ni)
  `CSH_ASSERT_NEVER(WriteDescOverflow, track_push && wdesc_full, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(MasterValidKnown, {m_axi_awvalid_o, m_axi_wvalid_o, m_axi_bready_o}, clk_i,
                    rst_ni)
  `CSH_ASSERT_KNOWN(HoldKnown, {meas_hold_o, meas_rd_en_o}, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(ReadyKnown, {prompt_ready_o, acq_ready_o}, clk_i, rst_ni)

  // one record source feeds the data queue at a time
  `CSH_ASSERT_NEVER(TwoSources, small_busy_q && meas_busy, clk_i, rst_ni)
  `CSH_ASSERT(SelectOneSource, $onehot0({select_meas, select_acq, select_prompt}), clk_i, rst_ni)

  // register bus
  `CSH_ASSERT(AnswerOneCycle, reg_rsp_o.ready |=> !reg_rsp_o.ready, clk_i, rst_ni)
  `CSH_ASSERT(RequestHeldUntilAnswer, reg_req_i.valid && !reg_rsp_o.ready |=> reg_req_i.valid,
              clk_i, rst_ni)

  `CSH_COVER(CoverAllBurstsOut, track_full, clk_i, rst_ni)
  `CSH_COVER(CoverPromptDropWhileFull, prompt_take && !writable[RingPrompt], clk_i, rst_ni)

endmodule
