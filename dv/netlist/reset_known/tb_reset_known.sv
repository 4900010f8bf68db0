module tb_reset_known;
  import csh_pkg::*;

  localparam int unsigned NumBands = 2;
  localparam real CorePeriodNs = 1.0e3 / 572.88;
  localparam real BandPeriodNs = 14.0 * CorePeriodNs;
  localparam int ResetCycles = 40;
  localparam int SettleCycles = 8;
  localparam int RunCycles = 2000;

  logic clk;
  logic rst_n;
  logic [NumBands-1:0] band_clk;
  logic [NumBands-1:0] band_rst_n;
  logic [NumBands-1:0][5:0] band_agc;

  logic awready;
  logic wready;
  logic bvalid;
  logic [1:0] bresp;
  logic arready;
  logic rvalid;
  logic [REG_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic awvalid_m;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic wvalid_m;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic wlast;
  logic bready_m;
  logic pps;
  logic [IRQ_GROUPS-1:0] irq;

  int cycle;
  int errors;

  // core clock and band clocks, the bands a little apart in phase
  initial begin
    clk = 1'b0;
    forever #(0.5 * CorePeriodNs) clk = ~clk;
  end

  for (genvar b = 0; b < NumBands; b++) begin : g_band_clk
    initial begin
      band_clk[b] = 1'b0;
      #(0.37 * (b + 1) * CorePeriodNs);
      forever #(0.5 * BandPeriodNs) band_clk[b] = ~band_clk[b];
    end
  end

  csh_gnss u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .band_clk_i      (band_clk),
      .band_rst_ni     (band_rst_n),
      .band_valid_i    ('0),
      .band_i_i        ('0),
      .band_q_i        ('0),
      .band_agc_o      (band_agc),
      .s_axil_awvalid_i(1'b0),
      .s_axil_awready_o(awready),
      .s_axil_awaddr_i ('0),
      .s_axil_awprot_i (3'b000),
      .s_axil_wvalid_i (1'b0),
      .s_axil_wready_o (wready),
      .s_axil_wdata_i  ('0),
      .s_axil_wstrb_i  ('0),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (1'b1),
      .s_axil_bresp_o  (bresp),
      .s_axil_arvalid_i(1'b0),
      .s_axil_arready_o(arready),
      .s_axil_araddr_i ('0),
      .s_axil_arprot_i (3'b000),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (1'b1),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .m_axi_awvalid_o (awvalid_m),
      .m_axi_awready_i (1'b1),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_awcache_o (awcache),
      .m_axi_awprot_o  (awprot),
      .m_axi_wvalid_o  (wvalid_m),
      .m_axi_wready_i  (1'b1),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_bvalid_i  (1'b0),
      .m_axi_bready_o  (bready_m),
      .m_axi_bid_i     ('0),
      .m_axi_bresp_i   (2'b00),
      .event_mark_i    (1'b0),
      .pps_o           (pps),
      .irq_o           (irq)
  );

  // control outputs of the core clock, checked at every edge once the reset has reached them
  logic [8+IRQ_GROUPS-1:0] core_controls;

  assign core_controls = {awready, wready, bvalid, arready, rvalid, awvalid_m, wvalid_m, bready_m,
                          irq};

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= SettleCycles) begin
      if ($isunknown(core_controls) || $isunknown(pps)) begin
        errors++;
        if (errors <= 20) begin
          $error("cycle %0d: unknown control output: awready %b wready %b bvalid %b arready %b rvalid %b awvalid %b wvalid %b bready %b irq %b pps %b",
                 cycle, awready, wready, bvalid, arready, rvalid, awvalid_m, wvalid_m, bready_m,
                 irq, pps);
        end
      end
    end
  end

  // the AGC word of a band, checked at its own clock once its reset has reached it
  for (genvar b = 0; b < NumBands; b++) begin : g_agc
    int band_cycle;

    always @(posedge band_clk[b]) begin
      band_cycle <= band_cycle + 1;
      if (band_cycle >= 4 && $isunknown(band_agc[b])) begin
        errors++;
        if (errors <= 20) begin
          $error("band %0d cycle %0d: unknown AGC word %b", b, band_cycle, band_agc[b]);
        end
      end
    end

    initial band_cycle = 0;
  end

  initial begin
    cycle = 0;
    errors = 0;
    rst_n = 1'b0;
    band_rst_n = '0;
    repeat (ResetCycles) @(posedge clk);
    band_rst_n = '1;
    repeat (4) @(posedge clk);
    #(0.25 * CorePeriodNs);
    rst_n = 1'b1;
    repeat (RunCycles) @(posedge clk);
    if (errors == 0) begin
      $display("checked %0d core cycles after the reset release", RunCycles);
      $display("TEST PASSED");
    end else begin
      $error("%0d unknown control outputs", errors);
    end
    $finish;
  end
endmodule
