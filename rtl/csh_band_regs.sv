`include "csh_assert.svh"

module csh_band_regs
  import csh_pkg::*;
  import csh_band_if_pkg::*;
#(
    parameter int unsigned BandIndex = 0,
    parameter int unsigned LevelW    = 5
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      band_clk_i,
    input  logic                      band_rst_ni,
    output logic     [     AGC_W-1:0] band_agc_o,
    input  reg_req_t                  reg_req_i,
    output reg_rsp_t                  reg_rsp_o,
    output logic     [          23:0] requant_o,
    output logic     [  WINDOW_W-1:0] window_m1_o,
    output logic     [   LIMIT_W-1:0] limit_o,
    output logic                      window_write_o,
    output logic                      stat_read_o,
    input  logic                      running_i,
    input  logic                      in_reset_i,
    input  logic     [    LevelW-1:0] level_i,
    input  logic     [          31:0] fault_count_i,
    input  logic     [           7:0] underflow_count_i,
    input  logic     [           7:0] overflow_count_i,
    input  logic     [           7:0] missing_count_i,
    input  logic     [           7:0] reset_count_i,
    input  logic     [           7:0] recentre_count_i,
    input  logic     [          31:0] drop_count_i,
    input  logic     [          31:0] stat_seq_i,
    input  logic     [ MAG_SUM_W-1:0] stat_mag_i,
    input  logic     [ POW_SUM_W-1:0] stat_pow_i,
    input  logic     [FULL_SUM_W-1:0] stat_full_i,
    input  index_t                    start_index_i,
    input  logic     [    SLIP_W-1:0] slip_i
);

  // register offsets
  localparam logic [7:0] OffStatus = 8'h00;
  localparam logic [7:0] OffFaultCount = 8'h04;
  localparam logic [7:0] OffFaultCause = 8'h08;
  localparam logic [7:0] OffDropCount = 8'h0C;
  localparam logic [7:0] OffAgc = 8'h10;
  localparam logic [7:0] OffRequant = 8'h14;
  localparam logic [7:0] OffStatWindow = 8'h18;
  localparam logic [7:0] OffStatSeq = 8'h1C;
  localparam logic [7:0] OffStatMag = 8'h20;
  localparam logic [7:0] OffStatPow = 8'h24;
  localparam logic [7:0] OffStatFull = 8'h28;
  localparam logic [7:0] OffStartLo = 8'h2C;
  localparam logic [7:0] OffStartHi = 8'h30;
  localparam logic [7:0] OffSlip = 8'h34;
  localparam logic [7:0] OffRecentre = 8'h38;

  localparam logic [23:0] RequantReset = 24'h30_20_10;
  localparam logic [WINDOW_W-1:0] WindowReset = WINDOW_W'(4092 - 1);
  localparam logic [LIMIT_W-1:0] LimitReset = 8'd63;
  localparam logic [AGC_W-1:0] AgcReset = 6'h20;

  function automatic logic [31:0] merge_bytes(logic [31:0] old, logic [31:0] data,
                                              logic [3:0] strobe);
    logic [31:0] merged;
    for (int i = 0; i < 4; i++) begin
      merged[8*i+:8] = strobe[i] ? data[8*i+:8] : old[8*i+:8];
    end
    return merged;
  endfunction

  // register access
  logic        req_new;
  logic        req_write;
  logic        req_read;
  logic [ 7:0] req_off;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;

  assign req_new   = reg_req_i.valid & ~reg_rsp_o.ready;
  assign req_write = req_new & reg_req_i.write;
  assign req_read  = req_new & ~reg_req_i.write;
  assign req_off   = reg_req_i.addr[7:0];
  assign wdata     = reg_req_i.wdata;
  assign wstrb     = reg_req_i.wstrb;

  logic                wr_agc;
  logic                wr_requant;
  logic                wr_window;
  logic                wr_limit;
  logic                rd_stat_seq;
  logic [   AGC_W-1:0] agc_q;
  logic                agc_pending_q;
  logic                agc_src_ready;
  logic                agc_dst_valid;
  logic [        23:0] requant_q;
  logic [WINDOW_W-1:0] window_m1_q;
  logic [ LIMIT_W-1:0] limit_q;
  logic [        15:0] start_hi_latch_q;

  assign wr_agc      = req_write && req_off == OffAgc;
  assign wr_requant  = req_write && req_off == OffRequant;
  assign wr_window   = req_write && req_off == OffStatWindow;
  assign wr_limit    = req_write && req_off == OffRecentre;
  assign rd_stat_seq = req_read && req_off == OffStatSeq;

  // host registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agc_q       <= AgcReset;
      requant_q   <= RequantReset;
      window_m1_q <= WindowReset;
      limit_q     <= LimitReset;
    end else begin
      if (wr_agc && wstrb[0]) begin
        agc_q <= wdata[AGC_W-1:0];
      end
      if (wr_requant) begin
        requant_q <= 24'(merge_bytes({8'h0, requant_q}, wdata, wstrb));
      end
      if (wr_window) begin
        window_m1_q <= WINDOW_W'(merge_bytes({16'h0, window_m1_q}, wdata, wstrb));
      end
      if (wr_limit && wstrb[0]) begin
        limit_q <= wdata[LIMIT_W-1:0];
      end
    end
  end

  // agc word into the band domain, sent again after either reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agc_pending_q <= 1'b1;
    end else if ((wr_agc && wstrb[0]) || in_reset_i) begin
      agc_pending_q <= 1'b1;
    end else if (agc_src_ready) begin
      agc_pending_q <= 1'b0;
    end
  end

  // the output word keeps its value through a core reset
  csh_handshake_sync #(
      .Width     (AGC_W),
      .ResetValue(AgcReset)
  ) u_agc_sync (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_ni),
      .src_valid_i(agc_pending_q),
      .src_data_i (agc_q),
      .src_ready_o(agc_src_ready),
      .dst_clk_i  (band_clk_i),
      .dst_rst_ni (band_rst_ni),
      .dst_valid_o(agc_dst_valid),
      .dst_data_o (band_agc_o)
  );

  logic unused_agc_valid;
  assign unused_agc_valid = agc_dst_valid;

  // reading the low word of START_INDEX latches the high word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_hi_latch_q <= '0;
    end else if (req_read && req_off == OffStartLo) begin
      start_hi_latch_q <= start_index_i[47:32];
    end
  end

  // register reads
  logic        rsp_ready_q;
  logic        rsp_err_q;
  logic [31:0] rsp_rdata_q;
  logic        rsp_err_d;
  logic [31:0] rsp_rdata_d;
  logic        read_only;

  always_comb begin
    rsp_rdata_d = '0;
    read_only   = 1'b1;
    rsp_err_d   = 1'b0;
    unique case (req_off)
      OffStatus: rsp_rdata_d = {2'(BandIndex), 17'h0, level_i, 6'h0, in_reset_i, running_i};
      OffFaultCount: rsp_rdata_d = fault_count_i;
      OffFaultCause:
      rsp_rdata_d = {reset_count_i, missing_count_i, overflow_count_i, underflow_count_i};
      OffDropCount: rsp_rdata_d = drop_count_i;
      OffAgc: begin
        rsp_rdata_d = {26'h0, agc_q};
        read_only   = 1'b0;
      end
      OffRequant: begin
        rsp_rdata_d = {8'h0, requant_q};
        read_only   = 1'b0;
      end
      OffStatWindow: begin
        rsp_rdata_d = {16'h0, window_m1_q};
        read_only   = 1'b0;
      end
      OffStatSeq: rsp_rdata_d = stat_seq_i;
      OffStatMag: rsp_rdata_d = 32'(stat_mag_i);
      OffStatPow: rsp_rdata_d = stat_pow_i;
      OffStatFull: rsp_rdata_d = 32'(stat_full_i);
      OffStartLo: rsp_rdata_d = start_index_i[31:0];
      OffStartHi: rsp_rdata_d = {16'h0, start_hi_latch_q};
      OffSlip: rsp_rdata_d = {recentre_count_i, 8'h0, slip_i};
      OffRecentre: begin
        rsp_rdata_d = {24'h0, limit_q};
        read_only   = 1'b0;
      end
      default: rsp_err_d = 1'b1;
    endcase
    if (reg_req_i.write && read_only) begin
      rsp_err_d = 1'b1;
    end
    if (reg_req_i.addr[1:0] != 2'b00) begin
      rsp_err_d = 1'b1;
    end
    if (rsp_err_d || reg_req_i.write) begin
      rsp_rdata_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_ready_q <= 1'b0;
      rsp_err_q   <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      rsp_ready_q <= req_new;
      rsp_err_q   <= req_new & rsp_err_d;
      rsp_rdata_q <= req_new ? rsp_rdata_d : '0;
    end
  end

  assign reg_rsp_o.ready = rsp_ready_q;
  assign reg_rsp_o.err   = rsp_err_q;
  assign reg_rsp_o.rdata = rsp_rdata_q;

  assign requant_o       = requant_q;
  assign window_m1_o     = window_m1_q;
  assign limit_o         = limit_q;
  assign window_write_o  = wr_window;
  assign stat_read_o     = rd_stat_seq;

  `CSH_ASSERT(RspOnlyOnRequest, reg_rsp_o.ready |-> reg_req_i.valid, clk_i, rst_ni)
  `CSH_ASSERT(RspPulse, reg_rsp_o.ready |=> !reg_rsp_o.ready, clk_i, rst_ni)

endmodule
