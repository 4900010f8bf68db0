`include "csh_assert.svh"

module csh_loop_regs
  import csh_pkg::*;
  import csh_loop_pkg::*;
#(
    parameter  int unsigned NumChannels = 84,
    localparam int unsigned CoefDepth   = NumChannels * SETS,
    localparam int unsigned CoefAddrW   = $clog2(CoefDepth)
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    // datapath reads
    input  logic                       host_slot_i,
    input  chan_t                      dp_chan_i,
    output loop_ctrl_t                 dp_ctrl_o,
    output logic       [    AID_W-1:0] dp_aid_o,
    output logic       [    NCO_W-1:0] dp_nominal_o,
    input  logic                       dp_coef_re_i,
    input  logic       [CoefAddrW-1:0] dp_coef_addr_i,
    output coef_set_t                  dp_coef_o,

    // status and events
    input logic        [ 6:0] queue_count_i,
    input logic        [ 4:0] pipe_count_i,
    input logic        [ 4:0] out_count_i,
    input logic               ev_update_i,
    input logic               ev_skip_i,
    input logic               ev_late_i,
    input logic               ev_jump_i,
    input logic               ev_slack_valid_i,
    input logic signed [15:0] ev_slack_i
);

  localparam int unsigned ChanAddrW = $clog2(NumChannels);

  typedef enum logic [3:0] {
    RegNone,
    RegCtrl,
    RegAid,
    RegNominal,
    RegCoef,
    RegStatus,
    RegError,
    RegUpdates,
    RegSkipped,
    RegLateCount,
    RegJumps,
    RegSlackMin,
    RegQueueMax
  } reg_sel_e;

  // address decode
  logic     [     15:0] offset;
  logic                 global_page;
  logic     [      6:0] req_chan;
  logic     [      8:0] chan_offset;
  logic                 chan_ok;
  reg_sel_e             sel;
  logic     [SET_W-1:0] coef_set;
  logic     [      2:0] coef_index;

  assign offset      = reg_req_i.addr[15:0];
  assign global_page = offset[15:12] == 4'hf;
  assign req_chan    = offset[15:9];
  assign chan_offset = offset[8:0];
  assign chan_ok     = !global_page && 32'(req_chan) < NumChannels;
  assign coef_set    = chan_offset[6:5];
  assign coef_index  = chan_offset[4:2];

  always_comb begin
    sel = RegNone;
    if (reg_req_i.addr[19:16] != WIN_LOOP[19:16] || reg_req_i.addr[1:0] != 2'b00) begin
      sel = RegNone;
    end else if (global_page) begin
      case (offset[11:0])
        12'h000: sel = RegStatus;
        12'h004: sel = RegError;
        12'h008: sel = RegUpdates;
        12'h00c: sel = RegSkipped;
        12'h010: sel = RegLateCount;
        12'h014: sel = RegJumps;
        12'h018: sel = RegSlackMin;
        12'h01c: sel = RegQueueMax;
        default: sel = RegNone;
      endcase
    end else if (chan_ok) begin
      if (chan_offset == 9'h000) begin
        sel = RegCtrl;
      end else if (chan_offset == 9'h004) begin
        sel = RegAid;
      end else if (chan_offset == 9'h008) begin
        sel = RegNominal;
      end else if (chan_offset[8:7] == 2'b10 && coef_index != 3'd7) begin
        sel = RegCoef;
      end
    end
  end

  // Each per-channel register has its own write decode, apart from the response's select, so
  // that the encoded select stays off the write enables of the register files.
  logic chan_page;
  logic ctrl_hit;
  logic aid_hit;
  logic nominal_hit;

  assign chan_page = reg_req_i.addr[19:16] == WIN_LOOP[19:16] && reg_req_i.addr[1:0] == 2'b00
      && chan_ok;
  assign ctrl_hit = chan_page && chan_offset == 9'h000;
  assign aid_hit = chan_page && chan_offset == 9'h004;
  assign nominal_hit = chan_page && chan_offset == 9'h008;

  // write mask from the byte strobes
  logic [31:0] wmask;

  for (genvar b = 0; b < 4; b++) begin : g_wmask
    assign wmask[8*b+:8] = {8{reg_req_i.wstrb[b]}};
  end

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] wdata, logic [31:0] mask);
    return (old & ~mask) | (wdata & mask);
  endfunction

  // request sequencing
  logic rsp_ready_q;
  logic coef_wait_q;
  logic coef_data_q;
  logic accept;
  logic coef_host_read;

  assign accept = reg_req_i.valid && !rsp_ready_q && !coef_wait_q && !coef_data_q;
  assign coef_host_read = coef_wait_q && host_slot_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_wait_q <= 1'b0;
      coef_data_q <= 1'b0;
    end else begin
      coef_data_q <= coef_host_read;
      if (accept && sel == RegCoef) begin
        coef_wait_q <= 1'b1;
      end else if (coef_host_read) begin
        coef_wait_q <= 1'b0;
      end
    end
  end

  // control, aiding and nominal registers
  logic                                      chan_we;
  logic       [ChanAddrW-1:0]                chan_waddr;
  logic       [          1:0][ChanAddrW-1:0] chan_raddr;
  logic       [          1:0][   CTRL_W-1:0] ctrl_rdata;
  logic       [          1:0][    AID_W-1:0] aid_rdata;
  logic       [          1:0][    NCO_W-1:0] nominal_rdata;
  logic       [  NCO_W/8-1:0]                nominal_we;
  logic       [         31:0]                ctrl_old;
  logic       [         31:0]                aid_old;
  logic       [         31:0]                ctrl_new;
  logic       [         31:0]                aid_new;
  loop_ctrl_t                                ctrl_write;

  assign chan_waddr    = ChanAddrW'(req_chan);
  assign chan_raddr[0] = ChanAddrW'(dp_chan_i);
  assign chan_raddr[1] = ChanAddrW'(req_chan);
  assign chan_we       = accept && reg_req_i.write;
  assign ctrl_old      = 32'(ctrl_rdata[1]);
  assign aid_old       = 32'(aid_rdata[1]);
  assign ctrl_new      = merge(ctrl_old, reg_req_i.wdata, wmask);
  assign aid_new       = merge(aid_old, reg_req_i.wdata, wmask);

  always_comb begin
    ctrl_write      = loop_ctrl_t'(ctrl_new[CTRL_W-1:0]);
    ctrl_write.rsvd = 1'b0;
  end

  csh_regfile #(
      .Depth        (NumChannels),
      .Width        (CTRL_W),
      .ReadPorts    (2),
      .ResetContents(1'b1)
  ) u_ctrl (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (chan_we && ctrl_hit),
      .waddr_i(chan_waddr),
      .wdata_i(ctrl_write),
      .raddr_i(chan_raddr),
      .rdata_o(ctrl_rdata)
  );

  csh_regfile #(
      .Depth        (NumChannels),
      .Width        (AID_W),
      .ReadPorts    (2),
      .ResetContents(1'b0)
  ) u_aid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (chan_we && aid_hit),
      .waddr_i(chan_waddr),
      .wdata_i(aid_new[AID_W-1:0]),
      .raddr_i(chan_raddr),
      .rdata_o(aid_rdata)
  );

  // The nominal code word is stored a byte to a register file and written by the strobes, so
  // that a write needs no read of the old word.
  for (genvar b = 0; b < NCO_W / 8; b++) begin : g_nominal
    logic [1:0][7:0] byte_rdata;

    assign nominal_we[b] = chan_we && nominal_hit && reg_req_i.wstrb[b];

    csh_regfile #(
        .Depth        (NumChannels),
        .Width        (8),
        .ReadPorts    (2),
        .ResetContents(1'b0)
    ) u_nominal (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (nominal_we[b]),
        .waddr_i(chan_waddr),
        .wdata_i(reg_req_i.wdata[8*b+:8]),
        .raddr_i(chan_raddr),
        .rdata_o(byte_rdata)
    );

    assign nominal_rdata[0][8*b+:8] = byte_rdata[0];
    assign nominal_rdata[1][8*b+:8] = byte_rdata[1];
  end

  assign dp_ctrl_o    = loop_ctrl_t'(ctrl_rdata[0]);
  assign dp_aid_o     = aid_rdata[0];
  assign dp_nominal_o = nominal_rdata[0];

  // coefficient sets, written by read-modify-write in the host slot
  logic      [   CoefAddrW-1:0] host_coef_addr;
  logic                         coef_re;
  logic      [   CoefAddrW-1:0] coef_raddr;
  logic      [COEFS*COEF_W-1:0] coef_rdata;
  coef_set_t                    coef_row;
  coef_set_t                    coef_row_new;
  coef_t     [             7:0] coef_padded;
  coef_t     [             7:0] coef_padded_new;
  logic      [            31:0] coef_old;
  logic      [            31:0] coef_merged;

  assign host_coef_addr = CoefAddrW'({req_chan, coef_set});
  assign coef_re        = coef_host_read || dp_coef_re_i;
  assign coef_raddr     = coef_host_read ? host_coef_addr : dp_coef_addr_i;
  assign coef_row       = coef_set_t'(coef_rdata);
  assign coef_padded    = {coef_t'(0), coef_row};
  assign coef_old       = 32'(coef_padded[coef_index]);
  assign coef_merged    = merge(coef_old, reg_req_i.wdata, wmask);

  // the unused eighth word pads the row, so that every coefficient index is defined
  always_comb begin
    coef_padded_new = coef_padded;
    coef_padded_new[coef_index] = coef_t'(coef_merged[COEF_W-1:0]);
    coef_row_new = coef_padded_new[COEFS-1:0];
  end

  csh_ram_1r1w #(
      .Depth(CoefDepth),
      .Width(COEFS * COEF_W)
  ) u_coef (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (coef_data_q && reg_req_i.write),
      .waddr_i(host_coef_addr),
      .wdata_i(coef_row_new),
      .re_i   (coef_re),
      .raddr_i(coef_raddr),
      .rdata_o(coef_rdata)
  );

  assign dp_coef_o = coef_row;

  logic unused_merge;
  assign unused_merge = ^{dp_chan_i, ctrl_new[31:CTRL_W], aid_new[31:AID_W], coef_merged[31:COEF_W],
                          coef_padded_new[7]};

  // global registers
  logic               late_q;
  logic        [31:0] updates_q;
  logic        [31:0] skipped_q;
  logic        [31:0] late_count_q;
  logic        [31:0] jumps_q;
  logic signed [15:0] slack_min_q;
  logic        [ 6:0] queue_max_q;
  logic               global_write;

  assign global_write = accept && reg_req_i.write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q       <= 1'b0;
      updates_q    <= '0;
      skipped_q    <= '0;
      late_count_q <= '0;
      jumps_q      <= '0;
      slack_min_q  <= 16'sh7fff;
      queue_max_q  <= '0;
    end else begin
      if (ev_late_i) begin
        late_q <= 1'b1;
      end else if (global_write && sel == RegError && reg_req_i.wstrb[0] && reg_req_i.wdata[0]) begin
        late_q <= 1'b0;
      end
      updates_q    <= updates_q + 32'(ev_update_i);
      skipped_q    <= skipped_q + 32'(ev_skip_i);
      late_count_q <= late_count_q + 32'(ev_late_i);
      jumps_q      <= jumps_q + 32'(ev_jump_i);
      if (global_write && sel == RegSlackMin) begin
        slack_min_q <= 16'sh7fff;
      end else if (ev_slack_valid_i && ev_slack_i < slack_min_q) begin
        slack_min_q <= ev_slack_i;
      end
      if (global_write && sel == RegQueueMax) begin
        queue_max_q <= '0;
      end else if (queue_count_i > queue_max_q) begin
        queue_max_q <= queue_count_i;
      end
    end
  end

  // response
  logic            read_only;
  logic            err;
  logic     [31:0] rdata;
  reg_rsp_t        rsp_q;

  assign read_only = sel inside {RegStatus, RegUpdates, RegSkipped, RegLateCount, RegJumps};
  assign err = sel == RegNone || (reg_req_i.write && read_only);

  always_comb begin
    rdata = '0;
    case (sel)
      RegCtrl:      rdata = ctrl_old;
      RegAid:       rdata = aid_old;
      RegNominal:   rdata = nominal_rdata[1];
      RegCoef:      rdata = coef_old;
      RegStatus:    rdata = {11'd0, out_count_i, 3'd0, pipe_count_i, 1'b0, queue_count_i};
      RegError:     rdata = {31'd0, late_q};
      RegUpdates:   rdata = updates_q;
      RegSkipped:   rdata = skipped_q;
      RegLateCount: rdata = late_count_q;
      RegJumps:     rdata = jumps_q;
      RegSlackMin:  rdata = {16'd0, slack_min_q};
      RegQueueMax:  rdata = {25'd0, queue_max_q};
      default:      rdata = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_ready_q <= 1'b0;
      rsp_q       <= '0;
    end else begin
      rsp_ready_q <= (accept && sel != RegCoef) || coef_data_q;
      rsp_q.ready <= (accept && sel != RegCoef) || coef_data_q;
      rsp_q.err   <= accept && err;
      rsp_q.rdata <= (accept || coef_data_q) && !reg_req_i.write && !err ? rdata : '0;
    end
  end

  assign reg_rsp_o = rsp_q;

  `CSH_ASSERT(HostHeldDuringAccess, (coef_wait_q || coef_data_q) |-> reg_req_i.valid, clk_i, rst_ni)
  `CSH_ASSERT_NEVER(DatapathInHostSlot, dp_coef_re_i && host_slot_i, clk_i, rst_ni)
  `CSH_ASSERT(OnePulse, rsp_q.ready |=> !rsp_q.ready, clk_i, rst_ni)
  `CSH_ASSERT(CtrlDecode, chan_we |-> ctrl_hit == (sel == RegCtrl), clk_i, rst_ni)
  `CSH_ASSERT(AidDecode, chan_we |-> aid_hit == (sel == RegAid), clk_i, rst_ni)
  `CSH_ASSERT(NominalDecode, chan_we |-> nominal_hit == (sel == RegNominal), clk_i, rst_ni)

endmodule
