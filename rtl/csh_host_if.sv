`include "csh_assert.svh"

module csh_host_if
  import csh_pkg::*;
#(
    parameter int unsigned NumBands = 3,
    parameter int unsigned NumLanes = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // register slave
    input  logic                  s_axil_awvalid_i,
    output logic                  s_axil_awready_o,
    input  logic [REG_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic [           2:0] s_axil_awprot_i,
    input  logic                  s_axil_wvalid_i,
    output logic                  s_axil_wready_o,
    input  logic [REG_DATA_W-1:0] s_axil_wdata_i,
    input  logic [           3:0] s_axil_wstrb_i,
    output logic                  s_axil_bvalid_o,
    input  logic                  s_axil_bready_i,
    output logic [           1:0] s_axil_bresp_o,
    input  logic                  s_axil_arvalid_i,
    output logic                  s_axil_arready_o,
    input  logic [REG_ADDR_W-1:0] s_axil_araddr_i,
    input  logic [           2:0] s_axil_arprot_i,
    output logic                  s_axil_rvalid_o,
    input  logic                  s_axil_rready_i,
    output logic [REG_DATA_W-1:0] s_axil_rdata_o,
    output logic [           1:0] s_axil_rresp_o,

    // unit windows
    output reg_req_t [REG_TARGETS-1:0] reg_req_o,
    input  reg_rsp_t [REG_TARGETS-1:0] reg_rsp_i,

    // interrupts
    input  irq_src_t                  irq_src_i,
    output logic     [IRQ_GROUPS-1:0] irq_o
);

  localparam int unsigned NumChannels = NumLanes * SLOTS;
  localparam bit LargeBuild = NumLanes == build_lanes(1'b1);
  localparam int unsigned TargetW = $clog2(REG_TARGETS);
  localparam int unsigned TimerW = $clog2(REG_TIMEOUT);
  localparam int unsigned TimeoutCountW = 16;

  localparam logic [31:0] Version = 32'h0001_0000;
  localparam logic [31:0] BuildWord = {
    12'(build_mac_lanes(LargeBuild)),
    4'(build_fft_pipes(LargeBuild)),
    8'(NumChannels),
    4'(NumLanes),
    4'(NumBands)
  };

  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespExOkay = 2'b01,
    RespSlvErr = 2'b10,
    RespDecErr = 2'b11
  } axi_resp_e;

  // global register word offsets
  typedef enum logic [9:0] {
    GlobId          = 10'h000,
    GlobVersion     = 10'h001,
    GlobBuild       = 10'h002,
    GlobScratch     = 10'h003,
    GlobIrqPending  = 10'h004,
    GlobIrqEnable   = 10'h005,
    GlobIrqStatus   = 10'h006,
    GlobIrqSet      = 10'h007,
    GlobIrqOut      = 10'h008,
    GlobRegTimeouts = 10'h009
  } glob_reg_e;

  typedef enum logic [1:0] {
    StIdle,
    StLocal,
    StUnit,
    StResp
  } state_e;

  typedef enum logic [2:0] {
    OpLocal,
    OpUnit,
    OpNoop,
    OpSlvErr,
    OpDecErr
  } op_kind_e;

  // address channel holding registers
  logic                  aw_ready_q;
  logic                  aw_valid_d;
  logic                  aw_valid_q;
  logic [REG_ADDR_W-1:0] aw_addr_q;
  logic                  w_ready_q;
  logic                  w_valid_d;
  logic                  w_valid_q;
  logic [REG_DATA_W-1:0] w_data_q;
  logic [           3:0] w_strb_q;
  logic                  ar_ready_q;
  logic                  ar_valid_d;
  logic                  ar_valid_q;
  logic [REG_ADDR_W-1:0] ar_addr_q;

  logic                  aw_hs;
  logic                  w_hs;
  logic                  ar_hs;

  assign aw_hs = s_axil_awvalid_i && aw_ready_q;
  assign w_hs  = s_axil_wvalid_i && w_ready_q;
  assign ar_hs = s_axil_arvalid_i && ar_ready_q;

  // access in progress
  state_e                    state_d;
  state_e                    state_q;
  logic                      last_write_d;
  logic                      last_write_q;
  logic                      op_write_q;
  logic     [REG_ADDR_W-1:0] op_addr_q;
  logic     [REG_DATA_W-1:0] op_wdata_q;
  logic     [           3:0] op_wstrb_q;

  logic                      write_pending;
  logic                      read_pending;
  logic                      launch;
  logic                      launch_write;
  logic     [REG_ADDR_W-1:0] launch_addr;
  logic     [           3:0] launch_strb;
  op_kind_e                  launch_kind;
  logic     [   TargetW-1:0] launch_target;

  assign write_pending = aw_valid_q && w_valid_q;
  assign read_pending  = ar_valid_q;
  assign launch        = (state_q == StIdle) && (write_pending || read_pending);
  assign launch_write  = write_pending && (!read_pending || !last_write_q);
  assign launch_addr   = launch_write ? aw_addr_q : ar_addr_q;
  assign launch_strb   = launch_write ? w_strb_q : 4'h0;

  // window decode
  logic               dec_mapped;
  logic               dec_local;
  logic [TargetW-1:0] dec_target;

  always_comb begin
    dec_mapped = 1'b1;
    dec_local  = 1'b0;
    dec_target = '0;
    unique case (launch_addr[19:12])
      8'h00:   dec_local = 1'b1;
      8'h01:   dec_target = TargetW'(TgtTimebase);
      8'h02: begin
        dec_target = TargetW'(TgtBand0) + TargetW'(launch_addr[9:8]);
        dec_mapped = 32'(launch_addr[11:8]) < NumBands;
      end
      8'h03: begin
        dec_target = launch_addr[11] ? TargetW'(TgtMitC) : TargetW'(TgtMitB);
        dec_mapped = (32'(launch_addr[11]) + 1) < NumBands;
      end
      8'h04:   dec_target = TargetW'(TgtRing);
      8'h05:   dec_target = TargetW'(TgtDump);
      8'h06:   dec_target = TargetW'(TgtLock);
      8'h07:   dec_target = TargetW'(TgtAcq);
      8'h08:   dec_target = TargetW'(TgtChan);
      8'h10, 8'h11, 8'h12, 8'h13, 8'h14, 8'h15, 8'h16, 8'h17: begin
        dec_target = TargetW'(TgtChan);
        dec_mapped = 32'(launch_addr[14:8]) < NumChannels;
      end
      8'h2f:   dec_target = TargetW'(TgtLoop);
      8'h20, 8'h21, 8'h22, 8'h23, 8'h24, 8'h25, 8'h26, 8'h27,
      8'h28, 8'h29, 8'h2a, 8'h2b, 8'h2c, 8'h2d, 8'h2e: begin
        dec_target = TargetW'(TgtLoop);
        dec_mapped = 32'(launch_addr[15:9]) < NumChannels;
      end
      8'h40, 8'h41, 8'h42, 8'h43, 8'h44, 8'h45, 8'h46, 8'h47,
      8'h48, 8'h49, 8'h4a, 8'h4b, 8'h4c, 8'h4d, 8'h4e, 8'h4f,
      8'h50, 8'h51, 8'h52, 8'h53, 8'h54, 8'h55, 8'h56, 8'h57,
      8'h58, 8'h59, 8'h5a, 8'h5b, 8'h5c, 8'h5d, 8'h5e, 8'h5f: begin
        dec_target = TargetW'(TgtCodeRam);
        dec_mapped = 32'(launch_addr[16:10]) < NumChannels;
      end
      default: dec_mapped = 1'b0;
    endcase
  end

  // unmapped beats misaligned, and misaligned beats a strobe-free write
  always_comb begin
    if (!dec_mapped) begin
      launch_kind = OpDecErr;
    end else if (launch_addr[1:0] != 2'b00) begin
      launch_kind = OpSlvErr;
    end else if (launch_write && launch_strb == 4'h0) begin
      launch_kind = OpNoop;
    end else if (dec_local) begin
      launch_kind = OpLocal;
    end else begin
      launch_kind = OpUnit;
    end
  end

  assign launch_target = dec_target;

  // channel holding registers
  always_comb begin
    aw_valid_d = aw_valid_q;
    w_valid_d  = w_valid_q;
    ar_valid_d = ar_valid_q;
    if (aw_hs) begin
      aw_valid_d = 1'b1;
    end
    if (w_hs) begin
      w_valid_d = 1'b1;
    end
    if (ar_hs) begin
      ar_valid_d = 1'b1;
    end
    if (launch && launch_write) begin
      aw_valid_d = 1'b0;
      w_valid_d  = 1'b0;
    end
    if (launch && !launch_write) begin
      ar_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ready_q <= 1'b0;
      aw_valid_q <= 1'b0;
      w_ready_q  <= 1'b0;
      w_valid_q  <= 1'b0;
      ar_ready_q <= 1'b0;
      ar_valid_q <= 1'b0;
    end else begin
      aw_ready_q <= !aw_valid_d;
      aw_valid_q <= aw_valid_d;
      w_ready_q  <= !w_valid_d;
      w_valid_q  <= w_valid_d;
      ar_ready_q <= !ar_valid_d;
      ar_valid_q <= ar_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_hs) begin
      aw_addr_q <= s_axil_awaddr_i;
    end
    if (w_hs) begin
      w_data_q <= s_axil_wdata_i;
      w_strb_q <= s_axil_wstrb_i;
    end
    if (ar_hs) begin
      ar_addr_q <= s_axil_araddr_i;
    end
  end

  assign s_axil_awready_o = aw_ready_q;
  assign s_axil_wready_o  = w_ready_q;
  assign s_axil_arready_o = ar_ready_q;

  // unit request
  logic     [REG_TARGETS-1:0] req_valid_d;
  logic     [REG_TARGETS-1:0] req_valid_q;
  logic     [     TimerW-1:0] timer_q;
  reg_rsp_t                   unit_rsp;
  logic                       unit_done;
  logic                       unit_timeout;

  // the request valids are one-hot, so they select the answer
  always_comb begin
    unit_rsp = '0;
    for (int t = 0; t < REG_TARGETS; t++) begin
      unit_rsp = unit_rsp | (req_valid_q[t] ? reg_rsp_i[t] : '0);
    end
  end
  assign unit_done = (state_q == StUnit) && unit_rsp.ready;
  assign unit_timeout = (state_q == StUnit) && !unit_rsp.ready && (timer_q == TimerW'(REG_TIMEOUT - 1));

  always_comb begin
    req_valid_d = req_valid_q;
    if (launch && launch_kind == OpUnit) begin
      req_valid_d[launch_target] = 1'b1;
    end
    if (unit_done || unit_timeout) begin
      req_valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= '0;
      timer_q     <= '0;
    end else begin
      req_valid_q <= req_valid_d;
      if (state_q == StUnit) begin
        timer_q <= timer_q + 1'b1;
      end else begin
        timer_q <= '0;
      end
    end
  end

  for (genvar t = 0; t < REG_TARGETS; t++) begin : g_req
    assign reg_req_o[t].valid = req_valid_q[t];
    assign reg_req_o[t].write = op_write_q;
    assign reg_req_o[t].addr  = op_addr_q;
    assign reg_req_o[t].wdata = op_wdata_q;
    assign reg_req_o[t].wstrb = op_wstrb_q;
  end

  // global registers
  logic      [             31:0] scratch_q;
  logic      [  IRQ_SOURCES-1:0] irq_pending_d;
  logic      [  IRQ_SOURCES-1:0] irq_pending_q;
  logic      [  IRQ_SOURCES-1:0] irq_enable_q;
  logic      [   IRQ_GROUPS-1:0] irq_q;
  logic      [TimeoutCountW-1:0] timeouts_q;

  logic                          local_access;
  glob_reg_e                     local_reg;
  logic                          local_known;
  logic                          local_readable;
  logic                          local_writable;
  logic                          local_error;
  logic      [             31:0] local_rdata;
  logic      [             31:0] byte_mask;
  logic                          local_write;

  assign local_access = state_q == StLocal;
  assign local_reg    = glob_reg_e'(op_addr_q[11:2]);
  assign local_write  = local_access && op_write_q && !local_error;

  for (genvar i = 0; i < 4; i++) begin : g_byte_mask
    assign byte_mask[8*i+:8] = {8{op_wstrb_q[i]}};
  end

  always_comb begin
    local_known    = 1'b1;
    local_readable = 1'b1;
    local_writable = 1'b0;
    local_rdata    = '0;
    unique case (local_reg)
      GlobId:          local_rdata = BLOCK_ID;
      GlobVersion:     local_rdata = Version;
      GlobBuild:       local_rdata = BuildWord;
      GlobScratch: begin
        local_rdata    = scratch_q;
        local_writable = 1'b1;
      end
      GlobIrqPending: begin
        local_rdata    = 32'(irq_pending_q);
        local_writable = 1'b1;
      end
      GlobIrqEnable: begin
        local_rdata    = 32'(irq_enable_q);
        local_writable = 1'b1;
      end
      GlobIrqStatus:   local_rdata = 32'(irq_pending_q & irq_enable_q);
      GlobIrqSet: begin
        local_readable = 1'b0;
        local_writable = 1'b1;
      end
      GlobIrqOut:      local_rdata = 32'(irq_q);
      GlobRegTimeouts: local_rdata = 32'(timeouts_q);
      default:         local_known = 1'b0;
    endcase
  end

  assign local_error = !local_known || (op_write_q ? !local_writable : !local_readable);

  // pending bits, a source pulse beats a clearing write
  always_comb begin
    irq_pending_d = irq_pending_q;
    if (local_write && local_reg == GlobIrqPending) begin
      irq_pending_d = irq_pending_q & ~(IRQ_SOURCES'(op_wdata_q & byte_mask));
    end
    if (local_write && local_reg == GlobIrqSet) begin
      irq_pending_d = irq_pending_q | IRQ_SOURCES'(op_wdata_q & byte_mask);
    end
    irq_pending_d = irq_pending_d | irq_src_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scratch_q     <= '0;
      irq_pending_q <= '0;
      irq_enable_q  <= '0;
    end else begin
      irq_pending_q <= irq_pending_d;
      if (local_write && local_reg == GlobScratch) begin
        scratch_q <= (scratch_q & ~byte_mask) | (op_wdata_q & byte_mask);
      end
      if (local_write && local_reg == GlobIrqEnable) begin
        irq_enable_q <= IRQ_SOURCES'((32'(irq_enable_q) & ~byte_mask) | (op_wdata_q & byte_mask));
      end
    end
  end

  // group outputs
  logic [IRQ_GROUPS-1:0] irq_d;

  always_comb begin
    irq_d = '0;
    for (int s = 0; s < IRQ_SOURCES; s++) begin
      irq_d[IRQ_GROUP_OF[s]] = irq_d[IRQ_GROUP_OF[s]] | (irq_pending_q[s] & irq_enable_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= '0;
    end else begin
      irq_q <= irq_d;
    end
  end

  assign irq_o = irq_q;

  // timeout count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeouts_q <= '0;
    end else if (unit_timeout && timeouts_q != '1) begin
      timeouts_q <= timeouts_q + 1'b1;
    end
  end

  // response
  logic                       resp_valid_q;
  axi_resp_e                  resp_d;
  axi_resp_e                  resp_q;
  logic      [REG_DATA_W-1:0] rdata_d;
  logic      [REG_DATA_W-1:0] rdata_q;
  logic                       resp_load;
  logic                       resp_taken;

  always_comb begin
    resp_load = 1'b0;
    resp_d    = RespOkay;
    rdata_d   = '0;
    if (launch) begin
      unique case (launch_kind)
        OpNoop: begin
          resp_load = 1'b1;
        end
        OpSlvErr: begin
          resp_load = 1'b1;
          resp_d    = RespSlvErr;
        end
        OpDecErr: begin
          resp_load = 1'b1;
          resp_d    = RespDecErr;
        end
        default: ;
      endcase
    end
    if (local_access) begin
      resp_load = 1'b1;
      resp_d    = local_error ? RespSlvErr : RespOkay;
      rdata_d   = (op_write_q || local_error) ? '0 : local_rdata;
    end
    if (unit_done) begin
      resp_load = 1'b1;
      resp_d    = unit_rsp.err ? RespSlvErr : RespOkay;
      rdata_d   = (op_write_q || unit_rsp.err) ? '0 : unit_rsp.rdata;
    end
    if (unit_timeout) begin
      resp_load = 1'b1;
      resp_d    = RespSlvErr;
    end
  end

  assign resp_taken = resp_valid_q && (op_write_q ? s_axil_bready_i : s_axil_rready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= 1'b0;
      resp_q       <= RespOkay;
      rdata_q      <= '0;
    end else begin
      if (resp_load) begin
        resp_valid_q <= 1'b1;
        resp_q       <= resp_d;
        rdata_q      <= rdata_d;
      end else if (resp_taken) begin
        resp_valid_q <= 1'b0;
      end
    end
  end

  assign s_axil_bvalid_o = resp_valid_q && op_write_q;
  assign s_axil_bresp_o  = resp_q;
  assign s_axil_rvalid_o = resp_valid_q && !op_write_q;
  assign s_axil_rdata_o  = rdata_q;
  assign s_axil_rresp_o  = resp_q;

  // sequencing
  always_comb begin
    state_d      = state_q;
    last_write_d = last_write_q;
    unique case (state_q)
      StIdle: begin
        if (launch) begin
          last_write_d = launch_write;
          unique case (launch_kind)
            OpLocal: state_d = StLocal;
            OpUnit:  state_d = StUnit;
            default: state_d = StResp;
          endcase
        end
      end
      StLocal: state_d = StResp;
      StUnit: begin
        if (unit_done || unit_timeout) begin
          state_d = StResp;
        end
      end
      StResp: begin
        if (resp_taken) begin
          state_d = StIdle;
        end
      end
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      last_write_q <= 1'b0;
      op_write_q   <= 1'b0;
    end else begin
      state_q      <= state_d;
      last_write_q <= last_write_d;
      if (launch) begin
        op_write_q <= launch_write;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (launch) begin
      op_addr_q  <= launch_addr;
      op_wdata_q <= launch_write ? w_data_q : '0;
      op_wstrb_q <= launch_strb;
    end
  end

  logic [5:0] unused_prot;
  assign unused_prot = {s_axil_awprot_i, s_axil_arprot_i};

  // slave handshakes, as seen from the master
  `CSH_ASSERT(AwHeld, s_axil_awvalid_i && !s_axil_awready_o |=> s_axil_awvalid_i && $stable
                      (s_axil_awaddr_i), clk_i, rst_ni)
  `CSH_ASSERT(WHeld, s_axil_wvalid_i && !s_axil_wready_o |=> s_axil_wvalid_i && $stable
                     (s_axil_wdata_i) && $stable(s_axil_wstrb_i), clk_i, rst_ni)
  `CSH_ASSERT(ArHeld, s_axil_arvalid_i && !s_axil_arready_o |=> s_axil_arvalid_i && $stable
                      (s_axil_araddr_i), clk_i, rst_ni)
  `CSH_ASSERT(BStable, s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o && $stable
                       (s_axil_bresp_o), clk_i, rst_ni)
  `CSH_ASSERT(RStable, s_axil_rvalid_o && !s_axil_rready_i |=> s_axil_rvalid_o && $stable
                       (s_axil_rresp_o) && $stable(s_axil_rdata_o), clk_i, rst_ni)
  `CSH_ASSERT_NEVER(BothResponses, s_axil_bvalid_o && s_axil_rvalid_o, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(ReadyKnown, {s_axil_awready_o, s_axil_wready_o, s_axil_arready_o}, clk_i,
                    rst_ni)
  `CSH_ASSERT_KNOWN(RespValidKnown, {s_axil_bvalid_o, s_axil_rvalid_o}, clk_i, rst_ni)

  // unit requests
  `CSH_ASSERT(OneRequest, $onehot0(req_valid_q), clk_i, rst_ni)
  `CSH_ASSERT(RequestHeld,
              (state_q == StUnit) && !unit_done && !unit_timeout |=> (req_valid_q == $past
              (req_valid_q)) && $stable(op_addr_q) && $stable(op_wdata_q), clk_i, rst_ni)
  `CSH_ASSERT(RequestOnlyInUnit, (req_valid_q != '0) == (state_q == StUnit), clk_i, rst_ni)
  `CSH_ASSERT(DoneDropsValid, unit_done |=> req_valid_q == '0, clk_i, rst_ni)
  `CSH_ASSERT(IrqSourcesKnown, !$isunknown(irq_src_i), clk_i, rst_ni)

  // every target enum value has a request slot
  `CSH_ASSERT_STATIC(TargetsFit, REG_TARGETS <= 2 ** TargetW)
  `CSH_ASSERT_STATIC(BandsFit, NumBands <= MAX_BANDS)
  `CSH_ASSERT_STATIC(LanesFit, NumLanes <= MAX_LANES)

  `CSH_COVER(CoverTimeout, unit_timeout, clk_i, rst_ni)
  `CSH_COVER(CoverReadWriteTogether, launch && write_pending && read_pending, clk_i, rst_ni)

endmodule
