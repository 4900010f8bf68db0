`include "csh_assert.svh"

module csh_acq_regs
  import csh_pkg::*;
  import csh_acq_pkg::*;
  import csh_acq_ctrl_pkg::*;
#(
    parameter int unsigned NumBands    = 3,
    parameter int unsigned NumChannels = 84
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  reg_req_t                              reg_req_i,
    output reg_rsp_t                              reg_rsp_o,
    output acq_ctrl_cfg_t                         cfg_o,
    output logic                                  start_o,
    output logic                                  abort_o,
    input  acq_state_e                            state_i,
    input  logic                                  last_detected_i,
    input  logic                                  last_invalid_i,
    input  acq_ho_e                               last_handoff_i,
    input  logic            [               15:0] searches_i,
    input  acq_cap_status_t                       cap_status_i,
    input  acq_handoff_t                          handoff_i,
    output logic                                  code_wr_valid_o,
    output logic            [ACQ_CODE_ADDR_W-1:0] code_wr_addr_o,
    output logic            [               31:0] code_wr_data_o
);

  // register map
  localparam logic [11:0] OffCmd = 12'h000;
  localparam logic [11:0] OffStatus = 12'h004;
  localparam logic [11:0] OffCode = 12'h008;
  localparam logic [11:0] OffSearch = 12'h00C;
  localparam logic [11:0] OffWindow = 12'h010;
  localparam logic [11:0] OffDrift = 12'h014;
  localparam logic [11:0] OffCentre = 12'h018;
  localparam logic [11:0] OffThreshold = 12'h01C;
  localparam logic [11:0] OffStartLow = 12'h020;
  localparam logic [11:0] OffStartHigh = 12'h024;
  localparam logic [11:0] OffCodeFreq = 12'h028;
  localparam logic [11:0] OffAid = 12'h02C;
  localparam logic [11:0] OffHandoffChan = 12'h030;
  localparam logic [11:0] OffMargin = 12'h034;
  localparam logic [11:0] OffCapIndexLow = 12'h040;
  localparam logic [11:0] OffCapIndexHigh = 12'h044;
  localparam logic [11:0] OffCapBlanked = 12'h048;
  localparam logic [11:0] OffHoIndexLow = 12'h050;
  localparam logic [11:0] OffHoIndexHigh = 12'h054;
  localparam logic [11:0] OffHoChip = 12'h058;
  localparam logic [11:0] OffHoFrac = 12'h05C;
  localparam logic [11:0] OffHoCarr = 12'h060;
  localparam logic [11:0] OffHoCode = 12'h064;
  localparam logic [11:0] OffCodeMem = 12'h800;

  localparam int unsigned IndexHighW = INDEX_W - 32;
  localparam int unsigned NoncohMaxM1 = 19;

  // reset values
  localparam logic [CHIP_W-1:0] ResetLenM1 = CHIP_W'(1022);
  localparam logic [ACQ_SHIFT_W-1:0] ResetShift = ACQ_SHIFT_W'(6);
  localparam logic [ACQ_THRESH_W-1:0] ResetThreshold = ACQ_THRESH_W'(16'h0100);

  // register fields
  logic     [         CHIP_W-1:0] len_m1_q;
  logic                           boc_q;
  logic     [       ACQ_MS_W-1:0] noncoh_m1_q;
  logic                           windowed_q;
  logic                           handoff_en_q;
  logic                           drift_en_q;
  logic                           start_now_q;
  logic     [         BAND_W-1:0] band_q;
  logic     [    ACQ_SHIFT_W-1:0] shift_q;
  logic     [      ACQ_HYP_W-1:0] hyp_first_q;
  logic     [      ACQ_HYP_W-1:0] hyp_count_m1_q;
  logic     [    ACQ_DRIFT_W-1:0] drift_q;
  logic     [          NCO_W-1:0] centre_q;
  logic     [   ACQ_THRESH_W-1:0] threshold_q;
  index_t                         start_index_q;
  logic     [          NCO_W-1:0] code_freq_q;
  logic     [          NCO_W-1:0] aid_q;
  chan_t                          handoff_chan_q;
  logic     [   ACQ_MARGIN_W-1:0] margin_q;
  logic     [     IndexHighW-1:0] cap_high_latch_q;
  logic     [     IndexHighW-1:0] ho_high_latch_q;

  // request decode
  logic                           access;
  logic     [               11:0] offset;
  logic     [               31:0] write_mask;
  logic     [               31:0] wdata_strobed;
  reg_rsp_t                       rsp_d;
  reg_rsp_t                       rsp_q;
  logic                           code_page;
  logic                           code_hit;
  logic     [ACQ_CODE_ADDR_W-1:0] code_word;

  assign access        = reg_req_i.valid && !rsp_q.ready;
  assign offset        = reg_req_i.addr[11:0];
  assign code_word     = reg_req_i.addr[ACQ_CODE_ADDR_W+1:2];
  assign code_page     = offset >= OffCodeMem;
  assign code_hit      = code_page && 32'(offset[10:2]) < ACQ_CODE_WORDS;
  assign wdata_strobed = reg_req_i.wdata & write_mask;

  for (genvar b = 0; b < 4; b++) begin : g_mask
    assign write_mask[8*b+:8] = {8{reg_req_i.wstrb[b]}};
  end

  function automatic logic [31:0] merge(logic [31:0] value, logic [31:0] data, logic [31:0] mask);
    return (value & ~mask) | (data & mask);
  endfunction

  // register images
  logic [31:0] code_value;
  logic [31:0] search_value;
  logic [31:0] window_value;
  logic [31:0] status_value;

  assign code_value = {15'b0, boc_q, 2'b0, len_m1_q};
  assign search_value = {
    4'b0,
    shift_q,
    6'b0,
    band_q,
    4'b0,
    start_now_q,
    drift_en_q,
    handoff_en_q,
    windowed_q,
    3'b0,
    noncoh_m1_q
  };
  assign window_value = {hyp_count_m1_q, hyp_first_q};
  assign status_value = {
    searches_i, 7'b0, last_handoff_i, last_invalid_i, last_detected_i, state_i != AcqIdle, state_i
  };

  // a start is checked against the registers as they stand
  acq_dec_e                  dec;
  logic     [ACQ_SPMS_W-1:0] spms;
  logic                      window_ok;
  logic                      config_ok;

  assign dec = dec_of(len_m1_q, boc_q);
  assign spms = spms_of(dec);
  // a window may wrap from the last hypothesis to 0, and holds at most one millisecond
  assign window_ok = hyp_first_q < ACQ_HYP_W'(spms) && hyp_count_m1_q < ACQ_HYP_W'(spms);
  // The check is registered, and a write reaches it before the next access can. The reset
  // values form a supported configuration, so it resets to 1.
  logic config_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      config_ok_q <= 1'b1;
    end else begin
      config_ok_q <= config_ok;
    end
  end

  assign config_ok = 32'(band_q) < NumBands && case_supported(
      len_m1_q, boc_q
  ) && 32'(noncoh_m1_q) <= NoncohMaxM1 && (!windowed_q || window_ok) &&
      (!handoff_en_q || 32'(handoff_chan_q) < NumChannels);

  // register writes
  logic write_code;
  logic write_search;
  logic write_window;
  logic write_drift;
  logic write_centre;
  logic write_threshold;
  logic write_start_low;
  logic write_start_high;
  logic write_code_freq;
  logic write_aid;
  logic write_handoff_chan;
  logic write_margin;
  logic latch_cap_high;
  logic latch_ho_high;
  logic start_d;
  logic abort_d;
  logic code_wr_d;

  always_comb begin
    rsp_d              = '0;
    write_code         = 1'b0;
    write_search       = 1'b0;
    write_window       = 1'b0;
    write_drift        = 1'b0;
    write_centre       = 1'b0;
    write_threshold    = 1'b0;
    write_start_low    = 1'b0;
    write_start_high   = 1'b0;
    write_code_freq    = 1'b0;
    write_aid          = 1'b0;
    write_handoff_chan = 1'b0;
    write_margin       = 1'b0;
    latch_cap_high     = 1'b0;
    latch_ho_high      = 1'b0;
    start_d            = 1'b0;
    abort_d            = 1'b0;
    code_wr_d          = 1'b0;

    if (access) begin
      rsp_d.ready = 1'b1;
      if (offset[1:0] != 2'b00) begin
        rsp_d.err = 1'b1;
      end else if (code_page) begin
        // code memory is written only while the engine is idle, and never read
        rsp_d.err = !code_hit || !reg_req_i.write || state_i != AcqIdle;
        code_wr_d = !rsp_d.err;
      end else if (reg_req_i.write) begin
        unique case (offset)
          OffCmd: begin
            if (wdata_strobed[1]) begin
              abort_d = 1'b1;
            end else if (wdata_strobed[0]) begin
              rsp_d.err = state_i != AcqIdle || !config_ok_q;
              start_d   = !rsp_d.err;
            end
          end
          OffCode:        write_code = 1'b1;
          OffSearch:      write_search = 1'b1;
          OffWindow:      write_window = 1'b1;
          OffDrift:       write_drift = 1'b1;
          OffCentre:      write_centre = 1'b1;
          OffThreshold:   write_threshold = 1'b1;
          OffStartLow:    write_start_low = 1'b1;
          OffStartHigh:   write_start_high = 1'b1;
          OffCodeFreq:    write_code_freq = 1'b1;
          OffAid:         write_aid = 1'b1;
          OffHandoffChan: write_handoff_chan = 1'b1;
          OffMargin:      write_margin = 1'b1;
          default:        rsp_d.err = 1'b1;
        endcase
      end else begin
        unique case (offset)
          OffStatus:       rsp_d.rdata = status_value;
          OffCode:         rsp_d.rdata = code_value;
          OffSearch:       rsp_d.rdata = search_value;
          OffWindow:       rsp_d.rdata = window_value;
          OffDrift:        rsp_d.rdata = 32'(drift_q);
          OffCentre:       rsp_d.rdata = centre_q;
          OffThreshold:    rsp_d.rdata = 32'(threshold_q);
          OffStartLow:     rsp_d.rdata = start_index_q[31:0];
          OffStartHigh:    rsp_d.rdata = 32'(start_index_q[INDEX_W-1:32]);
          OffCodeFreq:     rsp_d.rdata = code_freq_q;
          OffAid:          rsp_d.rdata = aid_q;
          OffHandoffChan:  rsp_d.rdata = 32'(handoff_chan_q);
          OffMargin:       rsp_d.rdata = 32'(margin_q);
          OffCapIndexLow: begin
            rsp_d.rdata    = cap_status_i.start_index[31:0];
            latch_cap_high = 1'b1;
          end
          OffCapIndexHigh: rsp_d.rdata = 32'(cap_high_latch_q);
          OffCapBlanked:   rsp_d.rdata = 32'(cap_status_i.blanked);
          OffHoIndexLow: begin
            rsp_d.rdata   = handoff_i.start_index[31:0];
            latch_ho_high = 1'b1;
          end
          OffHoIndexHigh:  rsp_d.rdata = 32'(ho_high_latch_q);
          OffHoChip:       rsp_d.rdata = 32'(handoff_i.start_chip);
          OffHoFrac:       rsp_d.rdata = handoff_i.start_frac;
          OffHoCarr:       rsp_d.rdata = handoff_i.carr_freq;
          OffHoCode:       rsp_d.rdata = handoff_i.code_freq;
          default:         rsp_d.err = 1'b1;
        endcase
      end
    end
  end

  // merged values of the written registers
  logic [31:0] code_written;
  logic [31:0] search_written;
  logic [31:0] window_written;
  logic [31:0] drift_written;
  logic [31:0] threshold_written;
  logic [31:0] start_high_written;
  logic [31:0] handoff_chan_written;
  logic [31:0] margin_written;

  assign code_written = merge(code_value, reg_req_i.wdata, write_mask);
  assign search_written = merge(search_value, reg_req_i.wdata, write_mask);
  assign window_written = merge(window_value, reg_req_i.wdata, write_mask);
  assign drift_written = merge(32'(drift_q), reg_req_i.wdata, write_mask);
  assign threshold_written = merge(32'(threshold_q), reg_req_i.wdata, write_mask);
  assign start_high_written = merge(32'(start_index_q[INDEX_W-1:32]), reg_req_i.wdata, write_mask);
  assign handoff_chan_written = merge(32'(handoff_chan_q), reg_req_i.wdata, write_mask);
  assign margin_written = merge(32'(margin_q), reg_req_i.wdata, write_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q            <= '0;
      len_m1_q         <= ResetLenM1;
      boc_q            <= 1'b0;
      noncoh_m1_q      <= '0;
      windowed_q       <= 1'b0;
      handoff_en_q     <= 1'b0;
      drift_en_q       <= 1'b0;
      start_now_q      <= 1'b0;
      band_q           <= '0;
      shift_q          <= ResetShift;
      hyp_first_q      <= '0;
      hyp_count_m1_q   <= '0;
      drift_q          <= '0;
      centre_q         <= '0;
      threshold_q      <= ResetThreshold;
      start_index_q    <= '0;
      code_freq_q      <= '0;
      aid_q            <= '0;
      handoff_chan_q   <= '0;
      margin_q         <= '0;
      cap_high_latch_q <= '0;
      ho_high_latch_q  <= '0;
    end else begin
      rsp_q <= rsp_d;
      if (write_code) begin
        len_m1_q <= code_written[CHIP_W-1:0];
        boc_q    <= code_written[16];
      end
      if (write_search) begin
        noncoh_m1_q  <= search_written[4:0];
        windowed_q   <= search_written[8];
        handoff_en_q <= search_written[9];
        drift_en_q   <= search_written[10];
        start_now_q  <= search_written[11];
        band_q       <= search_written[17:16];
        shift_q      <= search_written[27:24];
      end
      if (write_window) begin
        hyp_first_q    <= window_written[15:0];
        hyp_count_m1_q <= window_written[31:16];
      end
      if (write_drift) begin
        drift_q <= drift_written[ACQ_DRIFT_W-1:0];
      end
      if (write_centre) begin
        centre_q <= merge(centre_q, reg_req_i.wdata, write_mask);
      end
      if (write_threshold) begin
        threshold_q <= threshold_written[ACQ_THRESH_W-1:0];
      end
      if (write_start_low) begin
        start_index_q[31:0] <= merge(start_index_q[31:0], reg_req_i.wdata, write_mask);
      end
      if (write_start_high) begin
        start_index_q[INDEX_W-1:32] <= start_high_written[IndexHighW-1:0];
      end
      if (write_code_freq) begin
        code_freq_q <= merge(code_freq_q, reg_req_i.wdata, write_mask);
      end
      if (write_aid) begin
        aid_q <= merge(aid_q, reg_req_i.wdata, write_mask);
      end
      if (write_handoff_chan) begin
        handoff_chan_q <= handoff_chan_written[CHAN_W-1:0];
      end
      if (write_margin) begin
        margin_q <= margin_written[ACQ_MARGIN_W-1:0];
      end
      if (latch_cap_high) begin
        cap_high_latch_q <= cap_status_i.start_index[INDEX_W-1:32];
      end
      if (latch_ho_high) begin
        ho_high_latch_q <= handoff_i.start_index[INDEX_W-1:32];
      end
    end
  end

  // commands and code words leave with the answer
  logic                       start_q;
  logic                       abort_q;
  logic                       code_wr_q;
  logic [ACQ_CODE_ADDR_W-1:0] code_addr_q;
  logic [               31:0] code_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q     <= 1'b0;
      abort_q     <= 1'b0;
      code_wr_q   <= 1'b0;
      code_addr_q <= '0;
      code_data_q <= '0;
    end else begin
      start_q   <= start_d;
      abort_q   <= abort_d;
      code_wr_q <= code_wr_d;
      if (code_wr_d) begin
        code_addr_q <= code_word;
        code_data_q <= wdata_strobed;
      end
    end
  end

  assign reg_rsp_o = rsp_q;
  assign start_o = start_q;
  assign abort_o = abort_q;
  assign code_wr_valid_o = code_wr_q;
  assign code_wr_addr_o = code_addr_q;
  assign code_wr_data_o = code_data_q;

  assign cfg_o = '{
          cap: '{
              band: band_q,
              noncoh_m1: noncoh_m1_q,
              shift: shift_q,
              start_now: start_now_q,
              start_index: start_index_q,
              centre: centre_q
          },
          code_len_m1: len_m1_q,
          boc: boc_q,
          windowed: windowed_q,
          hyp_first: hyp_first_q,
          hyp_count_m1: hyp_count_m1_q,
          drift_en: drift_en_q,
          drift_per_bin: drift_q,
          threshold: threshold_q,
          handoff_en: handoff_en_q,
          handoff_chan: handoff_chan_q,
          margin: margin_q,
          code_freq: code_freq_q,
          aid: aid_q
      };

  logic unused_written;
  assign unused_written = ^{
    code_written[31:17],
    code_written[15:CHIP_W],
    search_written[31:28],
    search_written[23:18],
    search_written[15:12],
    search_written[7:5],
    drift_written[31:ACQ_DRIFT_W],
    threshold_written[31:ACQ_THRESH_W],
    start_high_written[31:IndexHighW],
    handoff_chan_written[31:CHAN_W],
    margin_written[31:ACQ_MARGIN_W],
    cap_status_i.late,
    cap_status_i.invalid,
    reg_req_i.addr[REG_ADDR_W-1:12]
  };

  `CSH_ASSERT(CheckCurrent, access |-> config_ok_q == config_ok, clk_i, rst_ni)
  `CSH_ASSERT(RspPulse, reg_rsp_o.ready |=> !reg_rsp_o.ready, clk_i, rst_ni)
  `CSH_ASSERT(RspOnlyOnRequest, reg_rsp_o.ready |-> reg_req_i.valid, clk_i, rst_ni)
  `CSH_ASSERT(StartOnlyWhenIdle, start_o |-> state_i == AcqIdle, clk_i, rst_ni)
  `CSH_ASSERT(CodeWriteOnlyWhenIdle, code_wr_valid_o |-> state_i == AcqIdle, clk_i, rst_ni)
  `CSH_ASSERT(CodeAddrInRange, code_wr_valid_o |-> 32'(code_wr_addr_o) < ACQ_CODE_WORDS, clk_i,
              rst_ni)
  `CSH_ASSERT_KNOWN(RspReadyKnown, reg_rsp_o.ready, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(CommandKnown, {start_o, abort_o, code_wr_valid_o}, clk_i, rst_ni)

endmodule
