// The testbenches instantiate csh_gnss with its build parameter, which the netlist no longer
// has. This stand-in takes the parameter and passes every port to the small build's netlist,
// whose top the netlist run renames to csh_gnss_netlist.
module csh_gnss
  import csh_pkg::*;
#(
  parameter bit LargeBuild = 1'b0,
  localparam int unsigned NumBands = build_bands(LargeBuild)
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

  if (LargeBuild) begin : g_wrong_build
    $fatal(1, "the netlist is the small build");
  end

  csh_gnss_netlist u_netlist (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .band_clk_i       (band_clk_i),
      .band_rst_ni      (band_rst_ni),
      .band_valid_i     (band_valid_i),
      .band_i_i         (band_i_i),
      .band_q_i         (band_q_i),
      .band_agc_o       (band_agc_o),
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
      .m_axi_awvalid_o  (m_axi_awvalid_o),
      .m_axi_awready_i  (m_axi_awready_i),
      .m_axi_awid_o     (m_axi_awid_o),
      .m_axi_awaddr_o   (m_axi_awaddr_o),
      .m_axi_awlen_o    (m_axi_awlen_o),
      .m_axi_awsize_o   (m_axi_awsize_o),
      .m_axi_awburst_o  (m_axi_awburst_o),
      .m_axi_awcache_o  (m_axi_awcache_o),
      .m_axi_awprot_o   (m_axi_awprot_o),
      .m_axi_wvalid_o   (m_axi_wvalid_o),
      .m_axi_wready_i   (m_axi_wready_i),
      .m_axi_wdata_o    (m_axi_wdata_o),
      .m_axi_wstrb_o    (m_axi_wstrb_o),
      .m_axi_wlast_o    (m_axi_wlast_o),
      .m_axi_bvalid_i   (m_axi_bvalid_i),
      .m_axi_bready_o   (m_axi_bready_o),
      .m_axi_bid_i      (m_axi_bid_i),
      .m_axi_bresp_i    (m_axi_bresp_i),
      .event_mark_i     (event_mark_i),
      .pps_o            (pps_o),
      .irq_o            (irq_o)
  );
endmodule
