module csh_tb_harness #(
  parameter bit LargeBuild = 1'b0,
  parameter bit Timekeeper = 1'b1
);
  import csh_pkg::*;
  import csh_tb_pkg::*;

  localparam int unsigned NumBands = build_bands(LargeBuild);

  logic clk;
  logic rst_n;

  // The core starts in reset with a falling edge ahead of the first clock edge, and tests
  // release it. A flop behind a reset synchronizer whose output starts low sees no edge and
  // takes its reset value at its first clock edge, while its assertions are still disabled.
  initial begin
    rst_n = 1'b1;
    #(0.1);
    rst_n = 1'b0;
  end

  csh_axil_if   axil (.clk(clk), .rst_n(rst_n));
  csh_axi_wr_if axi  (.clk(clk), .rst_n(rst_n));
  csh_band_io   band_io[NumBands] ();
  csh_misc_io   misc ();

  logic [NumBands-1:0]      band_clk;
  logic [NumBands-1:0]      band_rst_n;
  logic [NumBands-1:0]      band_valid;
  logic [NumBands-1:0][7:0] band_i;
  logic [NumBands-1:0][7:0] band_q;
  logic [NumBands-1:0][5:0] band_agc;

  // handles for the classes, set here because some tools take no hierarchical
  // reference to an element of an interface array
  virtual csh_band_io band_vif[NumBands];

  for (genvar b = 0; b < NumBands; b++) begin : g_band
    initial band_vif[b] = band_io[b];
    assign band_clk[b] = band_io[b].clk;
    assign band_rst_n[b] = band_io[b].rst_n;
    assign band_valid[b] = band_io[b].valid;
    assign band_i[b] = band_io[b].i;
    assign band_q[b] = band_io[b].q;
    assign band_io[b].agc = band_agc[b];
  end

  // core clock from absolute edge times, so it keeps its ratio to the band clocks
  initial begin
    real next;
    longint n;
    clk = 1'b0;
    n = 1;
    forever begin
      next = n * 0.5 * CORE_PERIOD_NS;
      if (next > $realtime) #(next - $realtime);
      clk = n[0] ? 1'b1 : 1'b0;
      n++;
    end
  end

  // cycle count and the round grid after each core reset
  // one harness keeps the shared cycle count; a second copy runs in step with it
  if (Timekeeper) begin : g_time
    initial begin
      csh_tb_pkg::cycle = 0;
      csh_tb_pkg::core_up = 1'b0;
    end

    always @(posedge clk) begin
      csh_tb_pkg::cycle <= csh_tb_pkg::cycle + 1;
    end

    // the block releases its reset two cycles after rst_ni rises and starts round 0 then
    always @(posedge clk) begin
      if (!rst_n) begin
        csh_tb_pkg::core_up <= 1'b0;
        csh_tb_pkg::round0_cycle <= csh_tb_pkg::cycle + 3;
      end else begin
        csh_tb_pkg::core_up <= 1'b1;
      end
    end
  end

  csh_gnss #(
    .LargeBuild (LargeBuild)
  ) u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .band_clk_i       (band_clk),
    .band_rst_ni      (band_rst_n),
    .band_valid_i     (band_valid),
    .band_i_i         (band_i),
    .band_q_i         (band_q),
    .band_agc_o       (band_agc),
    .s_axil_awvalid_i (axil.awvalid),
    .s_axil_awready_o (axil.awready),
    .s_axil_awaddr_i  (axil.awaddr),
    .s_axil_awprot_i  (3'b000),
    .s_axil_wvalid_i  (axil.wvalid),
    .s_axil_wready_o  (axil.wready),
    .s_axil_wdata_i   (axil.wdata),
    .s_axil_wstrb_i   (axil.wstrb),
    .s_axil_bvalid_o  (axil.bvalid),
    .s_axil_bready_i  (axil.bready),
    .s_axil_bresp_o   (axil.bresp),
    .s_axil_arvalid_i (axil.arvalid),
    .s_axil_arready_o (axil.arready),
    .s_axil_araddr_i  (axil.araddr),
    .s_axil_arprot_i  (3'b000),
    .s_axil_rvalid_o  (axil.rvalid),
    .s_axil_rready_i  (axil.rready),
    .s_axil_rdata_o   (axil.rdata),
    .s_axil_rresp_o   (axil.rresp),
    .m_axi_awvalid_o  (axi.awvalid),
    .m_axi_awready_i  (axi.awready),
    .m_axi_awid_o     (axi.awid),
    .m_axi_awaddr_o   (axi.awaddr),
    .m_axi_awlen_o    (axi.awlen),
    .m_axi_awsize_o   (axi.awsize),
    .m_axi_awburst_o  (axi.awburst),
    .m_axi_awcache_o  (axi.awcache),
    .m_axi_awprot_o   (axi.awprot),
    .m_axi_wvalid_o   (axi.wvalid),
    .m_axi_wready_i   (axi.wready),
    .m_axi_wdata_o    (axi.wdata),
    .m_axi_wstrb_o    (axi.wstrb),
    .m_axi_wlast_o    (axi.wlast),
    .m_axi_bvalid_i   (axi.bvalid),
    .m_axi_bready_o   (axi.bready),
    .m_axi_bid_i      (axi.bid),
    .m_axi_bresp_i    (axi.bresp),
    .event_mark_i     (misc.event_mark),
    .pps_o            (misc.pps),
    .irq_o            (misc.irq)
  );
endmodule
