`include "csh_assert.svh"

module csh_lock_detect
  import csh_pkg::*;
  import csh_lock_pkg::*;
#(
    parameter  int unsigned NumChannels = 84,
    localparam int unsigned ChanAddrW   = $clog2(NumChannels)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         read_valid_i,
    input  chan_t                        read_chan_i,
    input  logic                         result_valid_i,
    input  outcome_t                     result_i,
    input  logic signed [     CodeW-1:0] code_i,
    input  logic        [LockCountW-1:0] lock_count_i,
    input  logic        [     CN0_W-1:0] cn0_thresh_i,
    input  logic        [ ChanAddrW-1:0] status_addr_i,
    output report_t                      status_o,
    output logic                         record_valid_o,
    output record_t                      record_o,
    output logic                         act_o,
    output chan_t                        act_chan_o,
    output logic                         irq_lock_change_o
);

  localparam int unsigned ReportW = $bits(report_t);

  // the channel's counters and flags, read a stage ahead of their use
  logic [1:0][ReportW-1:0] report_rdata;
  report_t s19_old_q;

  always_ff @(posedge clk_i) begin
    if (read_valid_i) begin
      s19_old_q <= report_t'(report_rdata[0]);
    end
  end

  // clamp and evaluate the flags
  logic [CN0_W-1:0] s19_cn0;
  logic s19_code_pass;
  report_t s19_start;
  report_t s19_new;

  always_comb begin
    if (!result_i.signal) begin
      s19_cn0 = '0;
    end else if (result_i.noise_zero) begin
      s19_cn0 = '1;
    end else if (code_i < 0) begin
      s19_cn0 = '0;
    end else if (code_i > $signed(CodeW'(16'hffff))) begin
      s19_cn0 = '1;
    end else begin
      s19_cn0 = code_i[CN0_W-1:0];
    end
  end

  assign s19_code_pass = s19_cn0 >= cn0_thresh_i;

  function automatic logic [LockCountW-1:0] step_count(logic [LockCountW-1:0] count,
                                                       logic [LockCountW-1:0] limit, logic pass);
    logic [LockCountW-1:0] held;
    held = count > limit ? limit : count;
    if (pass) begin
      return held == limit ? limit : held + 1'b1;
    end
    return held == '0 ? '0 : held - 1'b1;
  endfunction

  function automatic logic step_flag(logic [LockCountW-1:0] count, logic [LockCountW-1:0] limit,
                                     logic flag);
    if (count == limit) begin
      return 1'b1;
    end else if (count == '0) begin
      return 1'b0;
    end
    return flag;
  endfunction

  always_comb begin
    s19_start = result_i.tag.restart ? '0 : s19_old_q;
    s19_new   = s19_start;
    if (result_i.tag.complete) begin
      s19_new.cn0 = s19_cn0;
      s19_new.sync = result_i.tag.sync;
      s19_new.code_count = step_count(s19_start.code_count, lock_count_i, s19_code_pass);
      s19_new.freq_count =
          step_count(s19_start.freq_count, lock_count_i, result_i.freq_pass && s19_code_pass);
      s19_new.carr_count =
          step_count(s19_start.carr_count, lock_count_i, result_i.carr_pass && s19_code_pass);
      s19_new.code_lock = step_flag(s19_new.code_count, lock_count_i, s19_start.code_lock);
      s19_new.freq_lock = step_flag(s19_new.freq_count, lock_count_i, s19_start.freq_lock);
      s19_new.carr_lock = step_flag(s19_new.carr_count, lock_count_i, s19_start.carr_lock);
    end
  end

  // the record, registered by the queue beside the write-back
  always_comb begin
    record_o.chan = result_i.tag.chan;
    record_o.gen = result_i.tag.gen;
    record_o.apply_index = result_i.tag.apply_index;
    record_o.cn0 = s19_new.cn0;
    record_o.lock.sync = s19_new.sync;
    record_o.lock.code_lock = s19_new.code_lock;
    record_o.lock.freq_lock = s19_new.freq_lock;
    record_o.lock.carr_lock = s19_new.carr_lock;
  end

  assign record_valid_o = result_valid_i;

  // write-back of the counters and flags
  logic s20_act_q;
  chan_t s20_chan_q;
  report_t s20_new_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s20_act_q <= 1'b0;
      irq_lock_change_o <= 1'b0;
    end else begin
      s20_act_q <= result_valid_i && (result_i.tag.restart || result_i.tag.complete);
      irq_lock_change_o <= result_valid_i && (result_i.tag.restart || result_i.tag.complete) &&
          {s19_new.sync, s19_new.code_lock, s19_new.freq_lock, s19_new.carr_lock} !=
          {s19_old_q.sync, s19_old_q.code_lock, s19_old_q.freq_lock, s19_old_q.carr_lock};
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_valid_i) begin
      s20_chan_q <= result_i.tag.chan;
      s20_new_q  <= s19_new;
    end
  end

  csh_regfile #(
      .Depth        (NumChannels),
      .Width        (ReportW),
      .ReadPorts    (2),
      .ResetContents(1'b1)
  ) u_report (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (s20_act_q),
      .waddr_i(ChanAddrW'(s20_chan_q)),
      .wdata_i(s20_new_q),
      .raddr_i({status_addr_i, ChanAddrW'(read_chan_i)}),
      .rdata_o({report_rdata[1], report_rdata[0]})
  );

  assign status_o = report_t'(report_rdata[1]);
  assign act_o = s20_act_q;
  assign act_chan_o = s20_chan_q;

  logic unused;
  assign unused = ^{result_i.tag.skip, result_i.tag.window_log2};

  // the read a stage ahead is of the channel of the result, and no write of it is pending
  `CSH_ASSERT(ReadAheadMatches, result_valid_i |-> $past(read_valid_i)
                                && result_i.tag.chan == $past(read_chan_i), clk_i, rst_ni)
  `CSH_ASSERT_NEVER(
      ReadBeforeWriteBack,
      read_valid_i && ((result_valid_i && result_i.tag.chan == read_chan_i) || (s20_act_q && s20_chan_q == read_chan_i)),
      clk_i, rst_ni)
  // a flag is cleared whenever its counter reaches zero
  `CSH_ASSERT(
      FlagNeedsCount,
      s20_act_q |-> (!s20_new_q.code_lock || s20_new_q.code_count != '0) && (!s20_new_q.freq_lock || s20_new_q.freq_count != '0) && (!s20_new_q.carr_lock || s20_new_q.carr_count != '0),
      clk_i, rst_ni)

endmodule
