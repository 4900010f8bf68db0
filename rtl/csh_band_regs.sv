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
    output agc_cfg_t                  agc_cfg_o,
    output logic                      agc_restart_o,
    output logic                      agc_word_wr_o,
    output logic     [     AGC_W-1:0] agc_word_wdata_o,
    input  logic     [     AGC_W-1:0] agc_word_i,
    input  logic                      agc_changed_i,
    input  logic     [ AGC_ACC_W-1:0] agc_acc_i,
    input  logic     [          31:0] lockout_count_i,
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
    input  logic     [    SLIP_W-1:0] slip_i,
    input  logic                      slip_saturated_i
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
  localparam logic [7:0] OffAgcCtrl = 8'h3C;
  localparam logic [7:0] OffAgcTarget = 8'h40;
  localparam logic [7:0] OffLockout = 8'h44;
  localparam logic [7:0] OffLockouts = 8'h48;
  localparam logic [7:0] OffAgcAcc = 8'h4C;

  localparam logic [23:0] RequantReset = 24'h30_20_10;
  localparam logic [WINDOW_W-1:0] WindowReset = WINDOW_W'(4092 - 1);
  localparam logic [LIMIT_W-1:0] LimitReset = 8'd63;
  localparam logic [AGC_W-1:0] AgcReset = 6'h20;
  localparam agc_cfg_t AgcCfgReset = '{
      loop: 1'b0,
      window_log2: AGC_LOG_W'(12),
      target: AGC_TARGET_W'(40),
      gain: AGC_GAIN_W'(16),
      lock_limit: LOCK_LIMIT_W'(2048)
  };

  function automatic logic [31:0] merge_bytes(logic [31:0] old, logic [31:0] data,
                                              logic [3:0] strobe);
    logic [31:0] merged;
    for (int i = 0; i < 4; i++) begin
      merged[8*i+:8] = strobe[i] ? data[8*i+:8] : old[8*i+:8];
    end
    return merged;
  endfunction

  // register access: the request is registered and decoded a cycle later
  reg_req_t        req_q;
  logic            busy_q;
  logic            take;
  logic            req_new;
  logic            req_write;
  logic            req_read;
  logic     [ 7:0] req_off;
  logic     [31:0] wdata;
  logic     [ 3:0] wstrb;
  logic            window_write_q;
  logic            stat_read_q;

  assign take = reg_req_i.valid && !busy_q && !reg_rsp_o.ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q  <= '0;
      busy_q <= 1'b0;
    end else begin
      busy_q <= take;
      if (take) begin
        req_q <= reg_req_i;
      end
    end
  end

  // the STAT_WINDOW write and the STAT_SEQ read enable wide registers in the statistics, so
  // they are decoded from the incoming request and registered beside it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_write_q <= 1'b0;
      stat_read_q    <= 1'b0;
    end else begin
      window_write_q <= take && reg_req_i.write && reg_req_i.addr[7:0] == OffStatWindow;
      stat_read_q    <= take && !reg_req_i.write && reg_req_i.addr[7:0] == OffStatSeq;
    end
  end

  assign req_new   = busy_q;
  assign req_write = req_new & req_q.write;
  assign req_read  = req_new & ~req_q.write;
  assign req_off   = req_q.addr[7:0];
  assign wdata     = req_q.wdata;
  assign wstrb     = req_q.wstrb;

  logic                    wr_agc;
  logic                    wr_requant;
  logic                    wr_window;
  logic                    wr_limit;
  logic                    wr_agc_ctrl;
  logic                    wr_agc_target;
  logic                    wr_lockout;
  logic                    rd_stat_seq;
  agc_cfg_t                agc_cfg_q;
  logic     [        31:0] agc_ctrl_word;
  logic     [        31:0] lockout_word;
  logic                    agc_pending_q;
  logic                    agc_src_ready;
  logic                    agc_dst_valid;
  logic     [        23:0] requant_q;
  logic     [WINDOW_W-1:0] window_m1_q;
  logic     [ LIMIT_W-1:0] limit_q;
  logic     [        15:0] start_hi_latch_q;

  assign wr_agc        = req_write && req_off == OffAgc;
  assign wr_requant    = req_write && req_off == OffRequant;
  assign wr_window     = window_write_q;
  assign wr_limit      = req_write && req_off == OffRecentre;
  assign wr_agc_ctrl   = req_write && req_off == OffAgcCtrl;
  assign wr_agc_target = req_write && req_off == OffAgcTarget;
  assign wr_lockout    = req_write && req_off == OffLockout;
  // only the fields of the merged words are kept
  logic unused_bits;
  assign unused_bits = ^{req_q.valid, agc_ctrl_word[31:24], agc_ctrl_word[15:12], agc_ctrl_word[7:1],
                         lockout_word[31:16]};

  assign agc_ctrl_word = merge_bytes(
      {8'h0, agc_cfg_q.gain, 4'h0, agc_cfg_q.window_log2, 7'h0, agc_cfg_q.loop}, wdata, wstrb
  );
  assign lockout_word = merge_bytes({16'h0, agc_cfg_q.lock_limit}, wdata, wstrb);
  assign rd_stat_seq = stat_read_q;

  // host registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agc_cfg_q   <= AgcCfgReset;
      requant_q   <= RequantReset;
      window_m1_q <= WindowReset;
      limit_q     <= LimitReset;
    end else begin
      if (wr_agc_ctrl) begin
        agc_cfg_q.loop        <= agc_ctrl_word[0];
        agc_cfg_q.window_log2 <= agc_ctrl_word[11:8];
        agc_cfg_q.gain        <= agc_ctrl_word[23:16];
      end
      if (wr_agc_target) begin
        agc_cfg_q.target <= AGC_TARGET_W'(merge_bytes({23'h0, agc_cfg_q.target}, wdata, wstrb));
      end
      if (wr_lockout) begin
        agc_cfg_q.lock_limit <= lockout_word[LOCK_LIMIT_W-1:0];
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
    end else if (agc_changed_i || in_reset_i) begin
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
      .src_data_i (agc_word_i),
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
    end else if (req_read && req_off == OffStartLo && req_q.addr[1:0] == 2'b00) begin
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
        rsp_rdata_d = {26'h0, agc_word_i};
        read_only   = 1'b0;
      end
      OffAgcCtrl: begin
        rsp_rdata_d = {8'h0, agc_cfg_q.gain, 4'h0, agc_cfg_q.window_log2, 7'h0, agc_cfg_q.loop};
        read_only   = 1'b0;
      end
      OffAgcTarget: begin
        rsp_rdata_d = {23'h0, agc_cfg_q.target};
        read_only   = 1'b0;
      end
      OffLockout: begin
        rsp_rdata_d = {16'h0, agc_cfg_q.lock_limit};
        read_only   = 1'b0;
      end
      OffLockouts: rsp_rdata_d = lockout_count_i;
      OffAgcAcc: rsp_rdata_d = 32'(agc_acc_i);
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
      OffSlip: rsp_rdata_d = {recentre_count_i, 7'h0, slip_saturated_i, slip_i};
      OffRecentre: begin
        rsp_rdata_d = {24'h0, limit_q};
        read_only   = 1'b0;
      end
      default: rsp_err_d = 1'b1;
    endcase
    if (req_q.write && read_only) begin
      rsp_err_d = 1'b1;
    end
    if (req_q.addr[1:0] != 2'b00) begin
      rsp_err_d = 1'b1;
    end
    if (rsp_err_d || req_q.write) begin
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

  assign reg_rsp_o.ready  = rsp_ready_q;
  assign reg_rsp_o.err    = rsp_err_q;
  assign reg_rsp_o.rdata  = rsp_rdata_q;

  assign requant_o        = requant_q;
  assign agc_cfg_o        = agc_cfg_q;
  assign agc_restart_o    = wr_agc_ctrl | wr_agc_target | wr_lockout;
  assign agc_word_wr_o    = wr_agc && wstrb[0];
  assign agc_word_wdata_o = wdata[AGC_W-1:0];
  assign window_m1_o      = window_m1_q;
  assign limit_o          = limit_q;
  assign window_write_o   = wr_window;
  assign stat_read_o      = rd_stat_seq;

  `CSH_ASSERT(RspOnlyOnRequest, reg_rsp_o.ready |-> reg_req_i.valid, clk_i, rst_ni)
  `CSH_ASSERT(RspPulse, reg_rsp_o.ready |=> !reg_rsp_o.ready, clk_i, rst_ni)
  `CSH_ASSERT(WindowWriteDecoded, wr_window == (req_write && req_off == OffStatWindow), clk_i,
              rst_ni)
  `CSH_ASSERT(StatReadDecoded, rd_stat_seq == (req_read && req_off == OffStatSeq), clk_i, rst_ni)

endmodule
