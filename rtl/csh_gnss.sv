`include "csh_assert.svh"

module csh_gnss
  import csh_pkg::*;
#(
  parameter bit LargeBuild = 1'b1,
  localparam int unsigned NumBands = build_bands(LargeBuild),
  localparam int unsigned NumLanes = build_lanes(LargeBuild)
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  // bands
  input  logic [NumBands-1:0]                   band_clk_i,
  input  logic [NumBands-1:0]                   band_rst_ni,
  input  logic [NumBands-1:0]                   band_valid_i,
  input  logic [NumBands-1:0][7:0]              band_i_i,
  input  logic [NumBands-1:0][7:0]              band_q_i,
  output logic [NumBands-1:0][5:0]              band_agc_o,

  // register slave
  input  logic                                  s_axil_awvalid_i,
  output logic                                  s_axil_awready_o,
  input  logic [REG_ADDR_W-1:0]                 s_axil_awaddr_i,
  input  logic [2:0]                            s_axil_awprot_i,
  input  logic                                  s_axil_wvalid_i,
  output logic                                  s_axil_wready_o,
  input  logic [REG_DATA_W-1:0]                 s_axil_wdata_i,
  input  logic [3:0]                            s_axil_wstrb_i,
  output logic                                  s_axil_bvalid_o,
  input  logic                                  s_axil_bready_i,
  output logic [1:0]                            s_axil_bresp_o,
  input  logic                                  s_axil_arvalid_i,
  output logic                                  s_axil_arready_o,
  input  logic [REG_ADDR_W-1:0]                 s_axil_araddr_i,
  input  logic [2:0]                            s_axil_arprot_i,
  output logic                                  s_axil_rvalid_o,
  input  logic                                  s_axil_rready_i,
  output logic [REG_DATA_W-1:0]                 s_axil_rdata_o,
  output logic [1:0]                            s_axil_rresp_o,

  // ring master, write channels only
  output logic                                  m_axi_awvalid_o,
  input  logic                                  m_axi_awready_i,
  output logic [AXI_ID_W-1:0]                   m_axi_awid_o,
  output logic [AXI_ADDR_W-1:0]                 m_axi_awaddr_o,
  output logic [7:0]                            m_axi_awlen_o,
  output logic [2:0]                            m_axi_awsize_o,
  output logic [1:0]                            m_axi_awburst_o,
  output logic [3:0]                            m_axi_awcache_o,
  output logic [2:0]                            m_axi_awprot_o,
  output logic                                  m_axi_wvalid_o,
  input  logic                                  m_axi_wready_i,
  output logic [AXI_DATA_W-1:0]                 m_axi_wdata_o,
  output logic [AXI_DATA_W/8-1:0]               m_axi_wstrb_o,
  output logic                                  m_axi_wlast_o,
  input  logic                                  m_axi_bvalid_i,
  output logic                                  m_axi_bready_o,
  input  logic [AXI_ID_W-1:0]                   m_axi_bid_i,
  input  logic [1:0]                            m_axi_bresp_i,

  // time
  input  logic                                  event_mark_i,
  output logic                                  pps_o,

  // level interrupts, one per group
  output logic [IRQ_GROUPS-1:0]                 irq_o
);

  // core reset
  logic core_rst_n;

  csh_rst_sync u_core_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (core_rst_n)
  );

  // register targets
  reg_req_t [REG_TARGETS-1:0] reg_req;
  reg_rsp_t [REG_TARGETS-1:0] reg_rsp;
  irq_src_t                   irq_src;

  csh_host_if #(
    .NumBands (NumBands),
    .NumLanes (NumLanes)
  ) u_host_if (
    .clk_i            (clk_i),
    .rst_ni           (core_rst_n),
    .s_axil_awvalid_i (s_axil_awvalid_i),
    .s_axil_awready_o (s_axil_awready_o),
    .s_axil_awaddr_i  (s_axil_awaddr_i),
    .s_axil_awprot_i  (s_axil_awprot_i),
    .s_axil_wvalid_i  (s_axil_wvalid_i),
    .s_axil_wready_o  (s_axil_wready_o),
    .s_axil_wdata_i   (s_axil_wdata_i),
    .s_axil_wstrb_i   (s_axil_wstrb_i),
    .s_axil_bvalid_o  (s_axil_bvalid_o),
    .s_axil_bready_i  (s_axil_bready_i),
    .s_axil_bresp_o   (s_axil_bresp_o),
    .s_axil_arvalid_i (s_axil_arvalid_i),
    .s_axil_arready_o (s_axil_arready_o),
    .s_axil_araddr_i  (s_axil_araddr_i),
    .s_axil_arprot_i  (s_axil_arprot_i),
    .s_axil_rvalid_o  (s_axil_rvalid_o),
    .s_axil_rready_i  (s_axil_rready_i),
    .s_axil_rdata_o   (s_axil_rdata_o),
    .s_axil_rresp_o   (s_axil_rresp_o),
    .reg_req_o        (reg_req),
    .reg_rsp_i        (reg_rsp),
    .irq_src_i        (irq_src),
    .irq_o            (irq_o)
  );

  // time base
  round_t      round;
  logic [31:0] epoch_count;

  csh_timebase u_timebase (
    .clk_i                (clk_i),
    .rst_ni               (core_rst_n),
    .reg_req_i            (reg_req[TgtTimebase]),
    .reg_rsp_o            (reg_rsp[TgtTimebase]),
    .round_o              (round),
    .epoch_count_o        (epoch_count),
    .event_mark_i         (event_mark_i),
    .pps_o                (pps_o),
    .irq_pps_o            (irq_src.pps),
    .irq_event_mark_o     (irq_src.event_mark),
    .irq_event_overflow_o (irq_src.event_overflow)
  );

  // band interfaces, with mitigation on every band but A
  sample3_t [NumBands-1:0] band_sample;
  logic     [NumBands-1:0] band_fault;
  logic     [NumBands-1:0] band_lockout;

  for (genvar b = 0; b < NumBands; b++) begin : g_band
    localparam bit Mitigated = b != 0;

    csh_band_if_pkg::sample8_t    mit_sample;
    logic [23:0]                  requant;
    csh_band_if_pkg::agc_sample_t mit_agc;
    logic        seed_valid;
    logic [15:0] seed;
    sample3_t    own_sample;

    csh_band_if #(
      .BandIndex     (b),
      .HasMitigation (Mitigated)
    ) u_band_if (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .band_clk_i   (band_clk_i[b]),
      .band_rst_ni  (band_rst_ni[b]),
      .band_valid_i (band_valid_i[b]),
      .band_i_i     (band_i_i[b]),
      .band_q_i     (band_q_i[b]),
      .band_agc_o   (band_agc_o[b]),
      .round_i      (round),
      .reg_req_i    (reg_req[int'(TgtBand0)+b]),
      .reg_rsp_o    (reg_rsp[int'(TgtBand0)+b]),
      .mit_sample_o (mit_sample),
      .requant_o    (requant),
      .mit_agc_i    (mit_agc),
      .seed_valid_o (seed_valid),
      .seed_o       (seed),
      .sample_o     (own_sample),
      .fault_o      (band_fault[b]),
      .lockout_o    (band_lockout[b])
    );

    if (Mitigated) begin : g_mit
      csh_mitigation u_mitigation (
        .clk_i        (clk_i),
        .rst_ni       (core_rst_n),
        .round_i      (round),
        .reg_req_i    (reg_req[int'(TgtMitB)+b-1]),
        .reg_rsp_o    (reg_rsp[int'(TgtMitB)+b-1]),
        .sample_i     (mit_sample),
        .requant_i    (requant),
        .seed_valid_i (seed_valid),
        .seed_i       (seed),
        .agc_o        (mit_agc),
        .sample_o     (band_sample[b])
      );

      logic unused_own_sample;
      assign unused_own_sample = ^own_sample;
    end else begin : g_no_mit
      assign mit_agc        = '0;
      assign band_sample[b] = own_sample;

      logic unused_mit;
      assign unused_mit = ^{mit_sample, requant, seed_valid, seed};
    end
  end

  // the host interface decodes bands outside the build as unmapped
  for (genvar b = NumBands; b < MAX_BANDS; b++) begin : g_no_band
    assign reg_rsp[int'(TgtBand0)+b] = '0;
    assign reg_rsp[int'(TgtMitB)+b-1] = '0;

    `CSH_ASSERT_NEVER(NoAbsentBandAccess, reg_req[int'(TgtBand0)+b].valid, clk_i, core_rst_n)
    `CSH_ASSERT_NEVER(NoAbsentMitAccess, reg_req[int'(TgtMitB)+b-1].valid, clk_i, core_rst_n)
  end

  assign irq_src.agc_lockout = |band_lockout;
  assign irq_src.band_fault = |band_fault;

  // a band that keeps delivering substitute samples shows in every record header
  logic [NumBands-1:0] band_invalid;

  for (genvar b = 0; b < NumBands; b++) begin : g_band_invalid
    assign band_invalid[b] = band_fault[b] | ~band_sample[b].valid;
  end

  // acquisition records and handoffs
  logic            acq_rec_valid;
  logic            acq_rec_ready;
  acq_rec_t        acq_rec;
  logic            handoff_valid;
  logic            handoff_ready;
  handoff_req_t    handoff;
  handoff_status_e handoff_status;

  // channel manager
  logic                                  loop_late_engine;
  logic                                  loop_late_lane;
  logic        [NumLanes-1:0]            commit_valid;
  logic        [NumLanes-1:0]            commit_ready;
  commit_req_t                           commit;
  slot_status_t [NumLanes-1:0][SLOTS-1:0] slot_status;
  lane_event_t [NumLanes-1:0]            lane_event;
  logic                                  chan_upd_valid;
  logic                                  chan_upd_ready;
  update_t                               chan_upd;

  csh_chan_mgr #(
    .NumLanes (NumLanes)
  ) u_chan_mgr (
    .clk_i              (clk_i),
    .rst_ni             (core_rst_n),
    .round_i            (round),
    .reg_req_i          (reg_req[TgtChan]),
    .reg_rsp_o          (reg_rsp[TgtChan]),
    .commit_valid_o     (commit_valid),
    .commit_o           (commit),
    .commit_ready_i     (commit_ready),
    .slot_status_i      (slot_status),
    .lane_event_i       (lane_event),
    .upd_valid_o        (chan_upd_valid),
    .upd_o              (chan_upd),
    .upd_ready_i        (chan_upd_ready),
    .irq_commit_error_o (irq_src.commit_error),
    .irq_loop_late_o    (loop_late_lane),
    .irq_dump_overflow_o(irq_src.dump_overflow),
    .handoff_valid_i    (handoff_valid),
    .handoff_i          (handoff),
    .handoff_ready_o    (handoff_ready),
    .handoff_status_o   (handoff_status)
  );

  // correlator lanes
  logic        [NumLanes-1:0] lane_upd_valid;
  update_t                    lane_upd;
  logic        [NumLanes-1:0] lane_dump_valid;
  logic        [NumLanes-1:0] lane_dump_ready;
  dump_t       [NumLanes-1:0] lane_dump;
  logic                       meas_hold;
  logic                       meas_rd_en;
  slot_t                      meas_rd_slot;
  meas_entry_t [NumLanes-1:0] meas_rd_data;
  reg_rsp_t    [NumLanes-1:0] code_ram_rsp;

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    csh_corr_lane #(
      .LaneIndex (l),
      .NumBands  (NumBands)
    ) u_corr_lane (
      .clk_i          (clk_i),
      .rst_ni         (core_rst_n),
      .round_i        (round),
      .samples_i      (band_sample),
      .commit_valid_i (commit_valid[l]),
      .commit_i       (commit),
      .commit_ready_o (commit_ready[l]),
      .slot_status_o  (slot_status[l]),
      .event_o        (lane_event[l]),
      .upd_valid_i    (lane_upd_valid[l]),
      .upd_i          (lane_upd),
      .dump_valid_o   (lane_dump_valid[l]),
      .dump_o         (lane_dump[l]),
      .dump_ready_i   (lane_dump_ready[l]),
      .meas_hold_i    (meas_hold),
      .meas_rd_en_i   (meas_rd_en),
      .meas_rd_slot_i (meas_rd_slot),
      .meas_rd_data_o (meas_rd_data[l]),
      .code_ram_req_i (reg_req[TgtCodeRam]),
      .code_ram_rsp_o (code_ram_rsp[l])
    );
  end

  // only the lane of the addressed channel answers, the others stay at zero
  reg_rsp_t code_ram_rsp_any;

  always_comb begin
    code_ram_rsp_any = '0;
    for (int l = 0; l < NumLanes; l++) begin
      code_ram_rsp_any = code_ram_rsp_any | code_ram_rsp[l];
    end
  end

  assign reg_rsp[TgtCodeRam] = code_ram_rsp_any;

  // dump manager
  logic        dump_valid;
  logic        dump_ready;
  dump_t       dump;
  logic        dump_sync;
  logic        prompt_valid;
  logic        prompt_ready;
  prompt_rec_t prompt;
  logic        intctl_upd_valid;
  logic        intctl_upd_ready;
  update_t     intctl_upd;

  csh_dump_mgr #(
    .NumLanes (NumLanes)
  ) u_dump_mgr (
    .clk_i                (clk_i),
    .rst_ni               (core_rst_n),
    .round_i              (round),
    .reg_req_i            (reg_req[TgtDump]),
    .reg_rsp_o            (reg_rsp[TgtDump]),
    .lane_dump_valid_i    (lane_dump_valid),
    .lane_dump_i          (lane_dump),
    .lane_dump_ready_o    (lane_dump_ready),
    .dump_valid_o         (dump_valid),
    .dump_o               (dump),
    .dump_sync_o          (dump_sync),
    .dump_ready_i         (dump_ready),
    .prompt_valid_o       (prompt_valid),
    .prompt_o             (prompt),
    .prompt_ready_i       (prompt_ready),
    .upd_valid_o          (intctl_upd_valid),
    .upd_o                (intctl_upd),
    .upd_ready_i          (intctl_upd_ready),
    .irq_prompt_dropped_o (irq_src.prompt_dropped)
  );

  // tracking loops and lock; the lock unit takes every dump the loop engine takes
  logic    loop_dump_ready;
  logic    lock_dump_ready;
  logic    loop_upd_valid;
  logic    loop_upd_ready;
  update_t loop_upd;
  logic    lock_upd_valid;
  logic    lock_upd_ready;
  update_t lock_upd;

  assign dump_ready = loop_dump_ready;
  assign irq_src.loop_late = loop_late_engine | loop_late_lane;

  csh_loop_engine #(
    .NumLanes (NumLanes)
  ) u_loop_engine (
    .clk_i          (clk_i),
    .rst_ni         (core_rst_n),
    .round_i        (round),
    .reg_req_i      (reg_req[TgtLoop]),
    .reg_rsp_o      (reg_rsp[TgtLoop]),
    .dump_valid_i   (dump_valid),
    .dump_i         (dump),
    .dump_ready_o   (loop_dump_ready),
    .upd_valid_o    (loop_upd_valid),
    .upd_o          (loop_upd),
    .upd_ready_i    (loop_upd_ready),
    .irq_loop_late_o(loop_late_engine)
  );

  csh_lock_cn0 #(
    .NumLanes (NumLanes)
  ) u_lock_cn0 (
    .clk_i              (clk_i),
    .rst_ni             (core_rst_n),
    .round_i            (round),
    .reg_req_i          (reg_req[TgtLock]),
    .reg_rsp_o          (reg_rsp[TgtLock]),
    .dump_valid_i       (dump_valid & loop_dump_ready),
    .dump_i             (dump),
    .dump_sync_i        (dump_sync),
    .dump_ready_o       (lock_dump_ready),
    .upd_valid_o        (lock_upd_valid),
    .upd_o              (lock_upd),
    .upd_ready_i        (lock_upd_ready),
    .irq_lock_change_o  (irq_src.lock_change)
  );

  `CSH_ASSERT(LockAlwaysReady, lock_dump_ready, clk_i, core_rst_n)

  // update routing to the lanes
  csh_update_arb #(
    .NumLanes (NumLanes)
  ) u_update_arb (
    .clk_i        (clk_i),
    .rst_ni       (core_rst_n),
    .src_valid_i  ({chan_upd_valid, intctl_upd_valid, lock_upd_valid, loop_upd_valid}),
    .src_i        ({chan_upd, intctl_upd, lock_upd, loop_upd}),
    .src_ready_o  ({chan_upd_ready, intctl_upd_ready, lock_upd_ready, loop_upd_ready}),
    .lane_valid_o (lane_upd_valid),
    .lane_upd_o   (lane_upd)
  );

  // rings
  csh_ring_dma #(
    .NumBands (NumBands),
    .NumLanes (NumLanes)
  ) u_ring_dma (
    .clk_i                (clk_i),
    .rst_ni               (core_rst_n),
    .round_i              (round),
    .epoch_count_i        (epoch_count),
    .band_fault_i         (band_invalid),
    .reg_req_i            (reg_req[TgtRing]),
    .reg_rsp_o            (reg_rsp[TgtRing]),
    .meas_hold_o          (meas_hold),
    .meas_rd_en_o         (meas_rd_en),
    .meas_rd_slot_o       (meas_rd_slot),
    .meas_rd_data_i       (meas_rd_data),
    .prompt_valid_i       (prompt_valid),
    .prompt_i             (prompt),
    .prompt_ready_o       (prompt_ready),
    .acq_valid_i          (acq_rec_valid),
    .acq_i                (acq_rec),
    .acq_ready_o          (acq_rec_ready),
    .m_axi_awvalid_o      (m_axi_awvalid_o),
    .m_axi_awready_i      (m_axi_awready_i),
    .m_axi_awid_o         (m_axi_awid_o),
    .m_axi_awaddr_o       (m_axi_awaddr_o),
    .m_axi_awlen_o        (m_axi_awlen_o),
    .m_axi_awsize_o       (m_axi_awsize_o),
    .m_axi_awburst_o      (m_axi_awburst_o),
    .m_axi_awcache_o      (m_axi_awcache_o),
    .m_axi_awprot_o       (m_axi_awprot_o),
    .m_axi_wvalid_o       (m_axi_wvalid_o),
    .m_axi_wready_i       (m_axi_wready_i),
    .m_axi_wdata_o        (m_axi_wdata_o),
    .m_axi_wstrb_o        (m_axi_wstrb_o),
    .m_axi_wlast_o        (m_axi_wlast_o),
    .m_axi_bvalid_i       (m_axi_bvalid_i),
    .m_axi_bready_o       (m_axi_bready_o),
    .m_axi_bid_i          (m_axi_bid_i),
    .m_axi_bresp_i        (m_axi_bresp_i),
    .irq_meas_written_o   (irq_src.meas_written),
    .irq_meas_skipped_o   (irq_src.meas_skipped),
    .irq_prompt_written_o (irq_src.prompt_written),
    .irq_ring_error_o     (irq_src.ring_error)
  );

  // acquisition, reading the round sample bus of every band
  csh_acq #(
    .LargeBuild  (LargeBuild),
    .NumBands    (NumBands),
    .NumChannels (NumLanes * SLOTS)
  ) u_acq (
    .clk_i            (clk_i),
    .rst_ni           (core_rst_n),
    .round_i          (round),
    .samples_i        (band_sample),
    .reg_req_i        (reg_req[TgtAcq]),
    .reg_rsp_o        (reg_rsp[TgtAcq]),
    .rec_valid_o      (acq_rec_valid),
    .rec_o            (acq_rec),
    .rec_ready_i      (acq_rec_ready),
    .handoff_valid_o  (handoff_valid),
    .handoff_o        (handoff),
    .handoff_ready_i  (handoff_ready),
    .handoff_status_i (handoff_status),
    .irq_done_o       (irq_src.acq_done),
    .irq_handoff_o    (irq_src.acq_handoff)
  );

endmodule
