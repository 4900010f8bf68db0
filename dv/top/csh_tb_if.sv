interface csh_axil_if (
  input logic clk,
  input logic rst_n
);
  import csh_pkg::*;

  logic                  awvalid;
  logic                  awready;
  logic [REG_ADDR_W-1:0] awaddr;
  logic                  wvalid;
  logic                  wready;
  logic [REG_DATA_W-1:0] wdata;
  logic [3:0]            wstrb;
  logic                  bvalid;
  logic                  bready;
  logic [1:0]            bresp;
  logic                  arvalid;
  logic                  arready;
  logic [REG_ADDR_W-1:0] araddr;
  logic                  rvalid;
  logic                  rready;
  logic [REG_DATA_W-1:0] rdata;
  logic [1:0]            rresp;

  // slave outputs hold until taken
  bvalid_held: assert property (@(posedge clk) disable iff (!rst_n)
    bvalid && !bready |=> bvalid && $stable(bresp))
    else $error("axil: bvalid or bresp changed before bready");
  rvalid_held: assert property (@(posedge clk) disable iff (!rst_n)
    rvalid && !rready |=> rvalid && $stable(rdata) && $stable(rresp))
    else $error("axil: rvalid or read data changed before rready");
  // flops held in reset from power-on take their reset value at the first edge, not before
  logic after_first_edge;
  initial after_first_edge = 1'b0;
  always @(posedge clk) after_first_edge <= 1'b1;

  ready_in_reset: assert property (@(posedge clk)
    after_first_edge && !rst_n |-> !awready && !wready && !arready && !bvalid && !rvalid)
    else $error("axil: slave active while the core is in reset");
endinterface

interface csh_axi_wr_if (
  input logic clk,
  input logic rst_n
);
  import csh_pkg::*;

  logic                    awvalid;
  logic                    awready;
  logic [AXI_ID_W-1:0]     awid;
  logic [AXI_ADDR_W-1:0]   awaddr;
  logic [7:0]              awlen;
  logic [2:0]              awsize;
  logic [1:0]              awburst;
  logic [3:0]              awcache;
  logic [2:0]              awprot;
  logic                    wvalid;
  logic                    wready;
  logic [AXI_DATA_W-1:0]   wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic                    wlast;
  logic                    bvalid;
  logic                    bready;
  logic [AXI_ID_W-1:0]     bid;
  logic [1:0]              bresp;

  // master outputs hold until taken
  aw_held: assert property (@(posedge clk) disable iff (!rst_n)
    awvalid && !awready |=> awvalid && $stable({awid, awaddr, awlen, awsize, awburst, awcache, awprot}))
    else $error("axi: aw channel changed before awready");
  w_held: assert property (@(posedge clk) disable iff (!rst_n)
    wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
    else $error("axi: w channel changed before wready");
  logic after_first_edge;
  initial after_first_edge = 1'b0;
  always @(posedge clk) after_first_edge <= 1'b1;

  no_valid_in_reset: assert property (@(posedge clk)
    after_first_edge && !rst_n |-> !awvalid && !wvalid)
    else $error("axi: master valid while the core is in reset");
  aw_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({awvalid, wvalid, bready}))
    else $error("axi: unknown handshake signal");
endinterface

interface csh_band_io;
  logic       clk;
  logic       rst_n;
  logic       valid;
  logic [7:0] i;
  logic [7:0] q;
  logic [5:0] agc;

  // the band starts in reset with a falling edge, as the core does in the harness
  initial begin
    clk = 1'b0;
    rst_n = 1'b1;
    #(0.1);
    rst_n = 1'b0;
  end
endinterface

interface csh_misc_io;
  import csh_pkg::*;

  logic                  event_mark;
  logic                  pps;
  logic [IRQ_GROUPS-1:0] irq;
endinterface
