`include "csh_assert.svh"

module csh_lock_regs
  import csh_pkg::*;
  import csh_lock_pkg::*;
#(
    parameter  int unsigned NumChannels = 84,
    localparam int unsigned ChanAddrW   = $clog2(NumChannels)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  reg_req_t                                reg_req_i,
    output reg_rsp_t                                reg_rsp_o,
    output logic     [  ChanAddrW-1:0]              status_addr_o,
    input  report_t                                 status_i,
    output logic     [WindowLog2W-1:0]              window_log2_o,
    output logic     [ LockCountW-1:0]              lock_count_o,
    output logic     [      CN0_W-1:0]              cn0_thresh_o,
    output logic     [OperandSegs-1:0][ThreshW-1:0] carr_thresh_o,
    output logic     [OperandSegs-1:0][ThreshW-1:0] freq_thresh_o,
    input  logic                                    update_i,
    input  logic                                    lost_i,
    input  logic                                    skipped_i
);

  // registers
  logic [WindowLog2W-1:0] window_log2_q;
  logic [LockCountW-1:0] lock_count_q;
  logic [CN0_W-1:0] cn0_thresh_q;
  logic [ThreshW-1:0] carr_thresh_q;
  logic [ThreshW-1:0] freq_thresh_q;
  logic [31:0] updates_q;
  logic [31:0] skipped_q;
  logic [31:0] lost_q;
  logic clear_stats;

  // Each operand segment of the threshold products reads its own copy of the threshold, and keep
  // stops synthesis from joining the copies, because one register would load 38 bits of products.
  (* keep *) logic [OperandSegs-1:0][ThreshW-1:0] carr_thresh_copy_q;
  (* keep *) logic [OperandSegs-1:0][ThreshW-1:0] freq_thresh_copy_q;

  // register map
  localparam logic [11:0] OffCtrl = 12'h000;
  localparam logic [11:0] OffCn0Thresh = 12'h004;
  localparam logic [11:0] OffCarrThresh = 12'h008;
  localparam logic [11:0] OffFreqThresh = 12'h00C;
  localparam logic [11:0] OffUpdates = 12'h010;
  localparam logic [11:0] OffSkipped = 12'h014;
  localparam logic [11:0] OffLost = 12'h018;
  localparam logic [11:0] OffStatus = 12'h100;

  logic [11:0] offset;
  logic [31:0] write_mask;
  logic [31:0] ctrl_value;
  logic [31:0] ctrl_written;
  logic [31:0] cn0_thresh_written;
  logic [31:0] carr_thresh_written;
  logic [31:0] freq_thresh_written;
  logic access;
  logic status_hit;
  logic [11:0] status_offset;
  reg_rsp_t rsp_d;
  reg_rsp_t rsp_q;
  logic write_ctrl;
  logic write_cn0;
  logic write_carr;
  logic write_freq;

  assign offset = reg_req_i.addr[11:0];
  assign access = reg_req_i.valid && !rsp_q.ready;
  assign status_offset = offset - OffStatus;
  assign status_hit = offset >= OffStatus && offset < OffStatus + 12'(4 * NumChannels);
  assign status_addr_o = ChanAddrW'(status_offset[11:2]);

  for (genvar b = 0; b < 4; b++) begin : g_mask
    assign write_mask[8*b+:8] = {8{reg_req_i.wstrb[b]}};
  end

  assign ctrl_value = {21'b0, lock_count_q, 5'b0, window_log2_q};
  assign ctrl_written = (ctrl_value & ~write_mask) | (reg_req_i.wdata & write_mask);
  assign cn0_thresh_written = ({16'b0, cn0_thresh_q} & ~write_mask) |
      (reg_req_i.wdata & write_mask);
  assign carr_thresh_written = ({24'b0, carr_thresh_q} & ~write_mask) |
      (reg_req_i.wdata & write_mask);
  assign freq_thresh_written = ({24'b0, freq_thresh_q} & ~write_mask) |
      (reg_req_i.wdata & write_mask);

  always_comb begin
    rsp_d = '0;
    write_ctrl = 1'b0;
    write_cn0 = 1'b0;
    write_carr = 1'b0;
    write_freq = 1'b0;
    if (access) begin
      rsp_d.ready = 1'b1;
      if (offset[1:0] != 2'b00) begin
        rsp_d.err = 1'b1;
      end else if (status_hit) begin
        rsp_d.err = reg_req_i.write;
        rsp_d.rdata = reg_req_i.write ? '0 :
            {12'b0, status_i.sync, status_i.code_lock, status_i.freq_lock, status_i.carr_lock,
             status_i.cn0};
      end else begin
        unique case (offset)
          OffCtrl: begin
            if (reg_req_i.write) begin
              rsp_d.err  = ctrl_written[10:8] == '0;
              write_ctrl = !rsp_d.err;
            end else begin
              rsp_d.rdata = ctrl_value;
            end
          end
          OffCn0Thresh: begin
            write_cn0   = reg_req_i.write;
            rsp_d.rdata = reg_req_i.write ? '0 : {16'b0, cn0_thresh_q};
          end
          OffCarrThresh: begin
            write_carr  = reg_req_i.write;
            rsp_d.rdata = reg_req_i.write ? '0 : {24'b0, carr_thresh_q};
          end
          OffFreqThresh: begin
            write_freq  = reg_req_i.write;
            rsp_d.rdata = reg_req_i.write ? '0 : {24'b0, freq_thresh_q};
          end
          OffUpdates: begin
            rsp_d.err   = reg_req_i.write;
            rsp_d.rdata = reg_req_i.write ? '0 : updates_q;
          end
          OffSkipped: begin
            rsp_d.err   = reg_req_i.write;
            rsp_d.rdata = reg_req_i.write ? '0 : skipped_q;
          end
          OffLost: begin
            rsp_d.err   = reg_req_i.write;
            rsp_d.rdata = reg_req_i.write ? '0 : lost_q;
          end
          default: rsp_d.err = 1'b1;
        endcase
      end
    end
  end

  // the clear is registered, because the decode of a unit input would otherwise reach 96 counter
  // bits in the same cycle
  logic clear_stats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_stats_q <= 1'b0;
    end else begin
      clear_stats_q <= write_ctrl && ctrl_written[31];
    end
  end

  assign clear_stats = clear_stats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
      window_log2_q <= WindowLog2W'(5);
      lock_count_q <= LockCountW'(3);
      cn0_thresh_q <= 16'h1C00;
      carr_thresh_q <= ThreshW'(64);
      freq_thresh_q <= ThreshW'(64);
      carr_thresh_copy_q <= {OperandSegs{ThreshW'(64)}};
      freq_thresh_copy_q <= {OperandSegs{ThreshW'(64)}};
    end else begin
      rsp_q <= rsp_d;
      if (write_ctrl) begin
        window_log2_q <= ctrl_written[2:0];
        lock_count_q  <= ctrl_written[10:8];
      end
      if (write_cn0) begin
        cn0_thresh_q <= cn0_thresh_written[15:0];
      end
      if (write_carr) begin
        carr_thresh_q <= carr_thresh_written[7:0];
        carr_thresh_copy_q <= {OperandSegs{carr_thresh_written[7:0]}};
      end
      if (write_freq) begin
        freq_thresh_q <= freq_thresh_written[7:0];
        freq_thresh_copy_q <= {OperandSegs{freq_thresh_written[7:0]}};
      end
    end
  end

  assign reg_rsp_o = rsp_q;

  // The events are registered before they enter the counters, because the update event also
  // drives the queue and the window writes, and its load slowed the carry chains. The clear is
  // registered as well, so an event in the cycle of a clear write still reads 0 afterwards.
  logic update_event_q;
  logic lost_event_q;
  logic skipped_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_event_q  <= 1'b0;
      lost_event_q    <= 1'b0;
      skipped_event_q <= 1'b0;
    end else begin
      update_event_q  <= update_i;
      lost_event_q    <= lost_i;
      skipped_event_q <= skipped_i;
    end
  end

  // statistics
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      updates_q <= '0;
      skipped_q <= '0;
      lost_q <= '0;
    end else if (clear_stats) begin
      updates_q <= '0;
      skipped_q <= '0;
      lost_q <= '0;
    end else begin
      if (update_event_q) begin
        updates_q <= updates_q + 1'b1;
      end
      if (lost_event_q) begin
        lost_q <= lost_q + 1'b1;
      end
      if (skipped_event_q) begin
        skipped_q <= skipped_q + 1'b1;
      end
    end
  end


  assign window_log2_o = window_log2_q;
  assign lock_count_o  = lock_count_q;
  assign cn0_thresh_o  = cn0_thresh_q;
  assign carr_thresh_o = carr_thresh_copy_q;
  assign freq_thresh_o = freq_thresh_copy_q;

  logic unused;
  assign unused = ^{status_offset[1:0], status_offset[11:ChanAddrW+2], status_i.code_count,
                    status_i.freq_count, status_i.carr_count, ctrl_written[30:11],
                    ctrl_written[7:3], cn0_thresh_written[31:16], carr_thresh_written[31:8],
                    freq_thresh_written[31:8]};

  `CSH_ASSERT(
      ThresholdCopiesEqual,
      carr_thresh_copy_q == {OperandSegs{carr_thresh_q}} && freq_thresh_copy_q == {OperandSegs{freq_thresh_q}},
      clk_i, rst_ni)
  `CSH_ASSERT(RegisterAnswerOneCycle, rsp_q.ready |=> !rsp_q.ready, clk_i, rst_ni)

endmodule
