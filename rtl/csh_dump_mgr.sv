`include "csh_assert.svh"

module csh_dump_mgr
  import csh_pkg::*;
  import csh_dump_mgr_pkg::*;
#(
    parameter int unsigned  NumLanes    = 6,
    localparam int unsigned NumChannels = NumLanes * SLOTS
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  round_t                     round_i,
    input  reg_req_t                   reg_req_i,
    output reg_rsp_t                   reg_rsp_o,
    input  logic        [NumLanes-1:0] lane_dump_valid_i,
    input  dump_t       [NumLanes-1:0] lane_dump_i,
    output logic        [NumLanes-1:0] lane_dump_ready_o,
    output logic                       dump_valid_o,
    output dump_t                      dump_o,
    output logic                       dump_sync_o,
    input  logic                       dump_ready_i,
    output logic                       prompt_valid_o,
    output prompt_rec_t                prompt_o,
    input  logic                       prompt_ready_i,
    output logic                       upd_valid_o,
    output update_t                    upd_o,
    input  logic                       upd_ready_i,
    output logic                       irq_prompt_dropped_o
);

  localparam int unsigned LaneW = NumLanes > 1 ? $clog2(NumLanes) : 1;
  localparam int unsigned ChanAddrW = $clog2(NumChannels);
  localparam int unsigned PromptDepth = 32;
  localparam int unsigned HazardCycles = 6;
  localparam int unsigned HistoryDepth = HazardCycles - 1;
  localparam int unsigned MaskWords = 3;

  // registers
  logic prompt_enable_q;
  logic [NumChannels-1:0] prompt_mask_q;
  logic [4*32-1:0] mask_wide;
  logic [31:0] forwarded_q;
  logic [31:0] drops_q;
  logic [31:0] posts_q;
  logic [31:0] replaced_q;
  logic [31:0] gained_q;
  logic [31:0] lost_q;
  logic clear_stats;

  assign mask_wide = (4 * 32)'(prompt_mask_q);

  // round-robin collection
  logic [LaneW-1:0] pointer_q;
  logic [LaneW-1:0] grant;
  logic [NumLanes-1:0] lane_blocked;
  logic [NumLanes-1:0] lane_eligible;
  logic [2**LaneW-1:0] eligible_padded;
  logic any_valid;
  logic active_q;
  logic can_accept;
  logic accept;
  dump_t taken;
  logic t0_valid_q;
  logic [HistoryDepth-1:0] history_valid_q;
  chan_t [HistoryDepth-1:0] history_chan_q;

  // A lane whose head dump belongs to a channel forwarded in the last HazardCycles - 1 cycles
  // waits, so that the loop engine, the lock unit and the integration control never see two
  // dumps of one channel closer than HazardCycles. The register being forwarded now counts too.
  for (genvar l = 0; l < NumLanes; l++) begin : g_hazard
    always_comb begin
      lane_blocked[l] = dump_valid_o && dump_o.chan == lane_dump_i[l].chan;
      for (int unsigned h = 0; h < HazardCycles - 2; h++) begin
        if (history_valid_q[h] && history_chan_q[h] == lane_dump_i[l].chan) begin
          lane_blocked[l] = 1'b1;
        end
      end
    end
  end

  assign lane_eligible   = lane_dump_valid_i & ~lane_blocked;
  assign eligible_padded = (2 ** LaneW)'(lane_eligible);

  always_comb begin
    logic [LaneW:0] lane;
    grant = pointer_q;
    any_valid = 1'b0;
    for (int unsigned o = 0; o < NumLanes; o++) begin
      lane = (LaneW + 1)'(pointer_q) + (LaneW + 1)'(o);
      if (lane >= (LaneW + 1)'(NumLanes)) begin
        lane = lane - (LaneW + 1)'(NumLanes);
      end
      if (!any_valid && eligible_padded[lane[LaneW-1:0]]) begin
        any_valid = 1'b1;
        grant = lane[LaneW-1:0];
      end
    end
  end

  assign can_accept = !dump_valid_o || dump_ready_i;
  // nothing is taken from a lane until the first cycle after reset
  assign accept = active_q && can_accept && any_valid;
  always_comb begin
    taken = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (grant == LaneW'(l)) begin
        taken = lane_dump_i[l];
      end
    end
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_ready
    assign lane_dump_ready_o[l] = accept && grant == LaneW'(l);

    `CSH_ASSERT(LaneDumpHeld,
                lane_dump_valid_i[l] && !lane_dump_ready_o[l] |=> lane_dump_valid_i[l] && $stable(
                    lane_dump_i[l]
                ),
                clk_i, rst_ni)
  end

  // channels forwarded in the last cycles, newest first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_valid_q <= '0;
    end else begin
      history_valid_q <= {history_valid_q[HistoryDepth-2:0], dump_valid_o && dump_ready_i};
    end
  end

  always_ff @(posedge clk_i) begin
    history_chan_q <= {history_chan_q[HistoryDepth-2:0], dump_o.chan};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      pointer_q <= '0;
      dump_valid_o <= 1'b0;
    end else begin
      active_q <= 1'b1;
      if (accept) begin
        pointer_q <= 32'(grant) == NumLanes - 1 ? '0 : grant + 1'b1;
      end
      if (can_accept) begin
        dump_valid_o <= accept;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      dump_o <= taken;
    end
  end

  // the output register was loaded in the last cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t0_valid_q <= 1'b0;
    end else begin
      t0_valid_q <= accept;
    end
  end

  // prompt records
  logic [$clog2(PromptDepth+3):0] prompt_level;
  logic prompt_drop;

  csh_dump_prompt #(
      .NumChannels(NumChannels),
      .Depth      (PromptDepth)
  ) u_prompt (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .load_valid_i        (t0_valid_q),
      .dump_i              (dump_o),
      .enable_i            (prompt_enable_q),
      .mask_i              (prompt_mask_q),
      .prompt_valid_o      (prompt_valid_o),
      .prompt_o            (prompt_o),
      .prompt_ready_i      (prompt_ready_i),
      .level_o             (prompt_level),
      .drop_o              (prompt_drop),
      .irq_prompt_dropped_o(irq_prompt_dropped_o)
  );

  // synchronization
  localparam int unsigned PaddedChannels = 2 ** ChanAddrW;

  logic sync_cfg_we;
  logic [ChanAddrW-1:0] sync_cfg_addr;
  logic [ChanAddrW-1:0] sync_cfg_raddr;
  synccfg_t sync_cfg_wdata;
  synccfg_t sync_cfg_rdata;
  logic sync_code_we;
  logic [ChanAddrW-1:0] sync_code_addr;
  logic [$clog2(SEC_WORDS)-1:0] sync_code_word;
  logic [31:0] sync_code_wdata;
  logic sync_valid;
  sync_result_t sync_result;
  logic [NumChannels-1:0] synced;
  logic [NumChannels-1:0] sync_pol;
  logic [PaddedChannels-1:0] synced_padded;
  logic [PaddedChannels-1:0] pol_padded;
  logic sync_gained;
  logic sync_lost;

  csh_dump_sync #(
      .NumChannels(NumChannels)
  ) u_sync (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .accept_i      (accept),
      .taken_i       (taken),
      .cfg_we_i      (sync_cfg_we),
      .cfg_waddr_i   (sync_cfg_addr),
      .cfg_wdata_i   (sync_cfg_wdata),
      .cfg_raddr_i   (sync_cfg_raddr),
      .cfg_rdata_o   (sync_cfg_rdata),
      .code_we_i     (sync_code_we),
      .code_waddr_i  (sync_code_addr),
      .code_word_i   (sync_code_word),
      .code_wdata_i  (sync_code_wdata),
      .result_valid_o(sync_valid),
      .result_o      (sync_result),
      .synced_o      (synced),
      .pol_o         (sync_pol),
      .gained_o      (sync_gained),
      .lost_o        (sync_lost)
  );

  // The flag of a forwarded dump is read from the channel's flag after its previous dump. That
  // dump was taken six or more cycles earlier, so its write-back is already done.
  assign synced_padded = PaddedChannels'(synced);
  assign pol_padded = PaddedChannels'(sync_pol);
  assign dump_sync_o = synced_padded[ChanAddrW'(dump_o.chan)];

  // integration control
  logic [1:0][ChanAddrW-1:0] cfg_raddr;
  logic [1:0][$bits(intcfg_t)-1:0] cfg_rdata;
  logic post;
  logic replace;

  csh_dump_intctl #(
      .NumChannels(NumChannels)
  ) u_intctl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .accept_i    (accept),
      .taken_i     (taken),
      .t0_valid_i  (t0_valid_q),
      .cfg_raddr_o (cfg_raddr[0]),
      .cfg_i       (intcfg_t'(cfg_rdata[0])),
      .sync_valid_i(sync_valid),
      .sync_i      (sync_result),
      .upd_valid_o (upd_valid_o),
      .upd_o       (upd_o),
      .upd_ready_i (upd_ready_i),
      .post_o      (post),
      .replace_o   (replace)
  );

  // register access
  localparam logic [11:0] OffCtrl = 12'h000;
  localparam logic [11:0] OffStatus = 12'h004;
  localparam logic [11:0] OffForwarded = 12'h008;
  localparam logic [11:0] OffDrops = 12'h00C;
  localparam logic [11:0] OffPosts = 12'h010;
  localparam logic [11:0] OffReplaced = 12'h014;
  localparam logic [11:0] OffGained = 12'h018;
  localparam logic [11:0] OffLost = 12'h01C;
  localparam logic [11:0] OffSyncCfg = 12'h300;
  localparam logic [11:0] OffSyncStatus = 12'h500;
  localparam logic [11:0] OffSecCode = 12'h800;
  localparam logic [11:0] OffMask = 12'h020;
  localparam logic [11:0] OffIntcfg = 12'h100;

  logic [11:0] offset;
  logic access;
  logic [31:0] write_mask;
  logic [31:0] ctrl_written;
  logic [31:0] mask_word;
  logic [31:0] mask_written;
  logic [1:0] mask_index;
  logic mask_hit;
  logic [11:0] ahead_offset;
  logic [11:0] intcfg_offset;
  logic intcfg_hit;
  logic intcfg_hit_q;
  logic [ChanAddrW-1:0] intcfg_addr_q;
  intcfg_t intcfg_read;
  intcfg_t intcfg_read_q;
  logic [31:0] intcfg_value;
  logic [31:0] intcfg_written;
  logic intcfg_legal;
  logic write_ctrl;
  logic write_mask_word;
  logic write_intcfg;
  intcfg_t intcfg_wdata;
  logic [11:0] synccfg_offset;
  logic synccfg_hit;
  logic synccfg_hit_q;
  logic [ChanAddrW-1:0] sync_cfg_addr_q;
  synccfg_t sync_cfg_read_q;
  logic [31:0] synccfg_value;
  logic [31:0] synccfg_written;
  logic synccfg_legal;
  logic [11:0] status_offset;
  logic status_hit;
  logic [ChanAddrW-1:0] status_chan;
  logic [11:0] seccode_offset;
  logic seccode_hit;
  reg_rsp_t rsp_d;
  reg_rsp_t rsp_q;
  reg_req_t req_q;

  // The request is registered before it is decoded, because the decode, the INTCFG merge and
  // its legality check do not fit behind the port in one cycle. The port's valid is still
  // required, so a request that the host has already dropped is not answered twice.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else begin
      req_q <= reg_req_i;
    end
  end

  assign offset = req_q.addr[11:0];
  assign access = req_q.valid && reg_req_i.valid && !rsp_q.ready;

  for (genvar b = 0; b < 4; b++) begin : g_mask
    assign write_mask[8*b+:8] = {8{req_q.wstrb[b]}};
  end

  assign ctrl_written = ({31'b0, prompt_enable_q} & ~write_mask) | (req_q.wdata & write_mask);

  assign mask_index = offset[3:2];
  assign mask_hit = offset >= OffMask && offset < OffMask + 12'(4 * MaskWords);
  assign mask_word = mask_wide[32*mask_index+:32];
  assign mask_written = (mask_word & ~write_mask) | (req_q.wdata & write_mask);

  // The INTCFG and SYNCCFG windows are decoded and their files read from the request at the port,
  // a cycle ahead of its access, so that the merge and legality check of a write start at flops.
  // The host holds a request until it is answered and a write is made in its access cycle, so a
  // row read ahead is never one that a write changes before the access that uses it.
  assign ahead_offset = reg_req_i.addr[11:0];
  assign intcfg_offset = ahead_offset - OffIntcfg;
  assign intcfg_hit = ahead_offset >= OffIntcfg && ahead_offset < OffIntcfg + 12'(4 * NumChannels);
  assign cfg_raddr[1] = ChanAddrW'(intcfg_offset[11:2]);
  assign intcfg_read = intcfg_t'(cfg_rdata[1]);
  assign synccfg_offset = ahead_offset - OffSyncCfg;
  assign synccfg_hit = ahead_offset >= OffSyncCfg &&
      ahead_offset < OffSyncCfg + 12'(4 * NumChannels);
  assign sync_cfg_raddr = ChanAddrW'(synccfg_offset[11:2]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intcfg_hit_q <= 1'b0;
      synccfg_hit_q <= 1'b0;
      intcfg_addr_q <= '0;
      sync_cfg_addr_q <= '0;
    end else begin
      intcfg_hit_q <= intcfg_hit;
      synccfg_hit_q <= synccfg_hit;
      intcfg_addr_q <= cfg_raddr[1];
      sync_cfg_addr_q <= sync_cfg_raddr;
    end
  end

  always_ff @(posedge clk_i) begin
    intcfg_read_q   <= intcfg_read;
    sync_cfg_read_q <= sync_cfg_rdata;
  end

  assign intcfg_value = {
    15'b0, intcfg_read_q.enable, 3'b0, intcfg_read_q.phase, 3'b0, intcfg_read_q.periods_m1 + 1'b1
  };
  assign intcfg_written = (intcfg_value & ~write_mask) | (req_q.wdata & write_mask);
  assign intcfg_legal = intcfg_written[4:0] >= 5'd1 && intcfg_written[4:0] <= 5'(MAX_PERIODS) &&
      intcfg_written[12:8] < intcfg_written[4:0];

  // synchronization settings, status flags and secondary codes
  assign sync_cfg_addr = sync_cfg_addr_q;
  assign synccfg_value = {
    sync_cfg_read_q.thresh,
    sync_cfg_read_q.bits,
    sync_cfg_read_q.loss,
    1'b0,
    sync_cfg_read_q.len_m1,
    sync_cfg_read_q.confirm,
    1'b0,
    sync_cfg_read_q.data,
    sync_cfg_read_q.mode
  };
  assign synccfg_written = (synccfg_value & ~write_mask) | (req_q.wdata & write_mask);

  always_comb begin
    sync_cfg_wdata.mode = sync_mode_e'(synccfg_written[1:0]);
    sync_cfg_wdata.data = synccfg_written[2];
    sync_cfg_wdata.confirm = synccfg_written[7:4];
    sync_cfg_wdata.len_m1 = synccfg_written[14:8];
    sync_cfg_wdata.loss = synccfg_written[19:16];
    sync_cfg_wdata.bits = synccfg_written[25:20];
    sync_cfg_wdata.thresh = synccfg_written[31:26];
    unique case (synccfg_written[1:0])
      2'd0: synccfg_legal = 1'b1;
      2'd1:
      synccfg_legal = synccfg_written[14:8] != '0 && synccfg_written[7:4] != '0 &&
          synccfg_written[19:16] != '0;
      2'd2:
      synccfg_legal = synccfg_written[14:8] != '0 &&
          synccfg_written[14:8] < 7'(MAX_BIT_PERIODS) && synccfg_written[19:16] != '0 &&
          synccfg_written[25:20] != '0 && synccfg_written[31:26] != '0;
      default: synccfg_legal = 1'b0;
    endcase
  end

  assign status_offset = offset - OffSyncStatus;
  assign status_hit = offset >= OffSyncStatus && offset < OffSyncStatus + 12'(4 * NumChannels);
  assign status_chan = ChanAddrW'(status_offset[11:2]);

  assign seccode_offset = offset - OffSecCode;
  assign seccode_hit = offset >= OffSecCode && offset < OffSecCode + 12'(16 * NumChannels);
  assign sync_code_addr = ChanAddrW'(seccode_offset[11:4]);
  assign sync_code_word = seccode_offset[3:2];
  assign sync_code_wdata = req_q.wdata;

  always_comb begin
    intcfg_wdata.enable = intcfg_written[16];
    intcfg_wdata.periods_m1 = intcfg_written[4:0] - 1'b1;
    intcfg_wdata.phase = intcfg_written[12:8];
  end

  always_comb begin
    rsp_d = '0;
    write_ctrl = 1'b0;
    write_mask_word = 1'b0;
    write_intcfg = 1'b0;
    sync_cfg_we = 1'b0;
    sync_code_we = 1'b0;
    if (access) begin
      rsp_d.ready = 1'b1;
      if (offset[1:0] != 2'b00) begin
        rsp_d.err = 1'b1;
      end else if (intcfg_hit_q) begin
        if (req_q.write) begin
          rsp_d.err = !intcfg_legal;
          write_intcfg = intcfg_legal;
        end else begin
          rsp_d.rdata = intcfg_value;
        end
      end else if (synccfg_hit_q) begin
        if (req_q.write) begin
          rsp_d.err   = !synccfg_legal;
          sync_cfg_we = synccfg_legal;
        end else begin
          rsp_d.rdata = synccfg_value;
        end
      end else if (status_hit) begin
        rsp_d.err = req_q.write;
        rsp_d.rdata = req_q.write ? '0 : {30'b0, pol_padded[status_chan], synced_padded[status_chan]};
      end else if (seccode_hit) begin
        // the codes are write-only, their read port belongs to the synchronization pipeline
        rsp_d.err = !req_q.write || req_q.wstrb != 4'hF;
        sync_code_we = req_q.write && req_q.wstrb == 4'hF;
      end else if (mask_hit) begin
        write_mask_word = req_q.write;
        rsp_d.rdata = req_q.write ? '0 : mask_word;
      end else begin
        unique case (offset)
          OffCtrl: begin
            write_ctrl  = req_q.write;
            rsp_d.rdata = req_q.write ? '0 : {31'b0, prompt_enable_q};
          end
          OffStatus: begin
            rsp_d.err   = req_q.write;
            rsp_d.rdata = req_q.write ? '0 : 32'(prompt_level);
          end
          OffForwarded: begin
            rsp_d.err   = req_q.write;
            rsp_d.rdata = req_q.write ? '0 : forwarded_q;
          end
          OffDrops: begin
            rsp_d.err   = req_q.write;
            rsp_d.rdata = req_q.write ? '0 : drops_q;
          end
          OffPosts: begin
            rsp_d.err   = req_q.write;
            rsp_d.rdata = req_q.write ? '0 : posts_q;
          end
          OffReplaced: begin
            rsp_d.err   = req_q.write;
            rsp_d.rdata = req_q.write ? '0 : replaced_q;
          end
          OffGained: begin
            rsp_d.err   = req_q.write;
            rsp_d.rdata = req_q.write ? '0 : gained_q;
          end
          OffLost: begin
            rsp_d.err   = req_q.write;
            rsp_d.rdata = req_q.write ? '0 : lost_q;
          end
          default: rsp_d.err = 1'b1;
        endcase
      end
    end
  end

  csh_regfile #(
      .Depth        (NumChannels),
      .Width        ($bits(intcfg_t)),
      .ReadPorts    (2),
      .ResetContents(1'b1)
  ) u_intcfg (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write_intcfg),
      .waddr_i(intcfg_addr_q),
      .wdata_i(intcfg_wdata),
      .raddr_i(cfg_raddr),
      .rdata_o(cfg_rdata)
  );

  assign clear_stats = write_ctrl && ctrl_written[31];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
      prompt_enable_q <= 1'b0;
      prompt_mask_q <= '1;
    end else begin
      rsp_q <= rsp_d;
      if (write_ctrl) begin
        prompt_enable_q <= ctrl_written[0];
      end
      if (write_mask_word) begin
        for (int unsigned c = 0; c < NumChannels; c++) begin
          if (c / 32 == 32'(mask_index)) begin
            prompt_mask_q[c] <= mask_written[c%32];
          end
        end
      end
    end
  end

  assign reg_rsp_o = rsp_q;

  // statistics
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forwarded_q <= '0;
      drops_q <= '0;
      posts_q <= '0;
      replaced_q <= '0;
      gained_q <= '0;
      lost_q <= '0;
    end else if (clear_stats) begin
      forwarded_q <= '0;
      drops_q <= '0;
      posts_q <= '0;
      replaced_q <= '0;
      gained_q <= '0;
      lost_q <= '0;
    end else begin
      if (sync_gained) begin
        gained_q <= gained_q + 1'b1;
      end
      if (sync_lost) begin
        lost_q <= lost_q + 1'b1;
      end
      if (dump_valid_o && dump_ready_i) begin
        forwarded_q <= forwarded_q + 1'b1;
      end
      if (prompt_drop) begin
        drops_q <= drops_q + 1'b1;
      end
      if (post) begin
        posts_q <= posts_q + 1'b1;
      end
      if (replace) begin
        replaced_q <= replaced_q + 1'b1;
      end
    end
  end

  logic unused;
  assign unused = ^{round_i, ctrl_written[30:1], intcfg_written[31:17], intcfg_written[15:13],
                    intcfg_written[7:5], intcfg_offset[1:0], intcfg_offset[11:ChanAddrW+2],
                    synccfg_offset[1:0], synccfg_offset[11:ChanAddrW+2], synccfg_written[15],
                    synccfg_written[3], status_offset[1:0], status_offset[11:ChanAddrW+2],
                    seccode_offset[1:0], seccode_offset[11:ChanAddrW+4],
                    req_q.addr[REG_ADDR_W-1:12]};

  `CSH_ASSERT_STATIC(ChannelsFitWidth, NumChannels <= 2 ** CHAN_W)
  `CSH_ASSERT_STATIC(MaskWordsCover, NumChannels <= 32 * MaskWords)
  `CSH_ASSERT(OneLaneTaken, $onehot0(lane_dump_ready_o), clk_i, rst_ni)
  `CSH_ASSERT(DumpHeld, dump_valid_o && !dump_ready_i |=> dump_valid_o && $stable(dump_o), clk_i,
              rst_ni)
  `CSH_ASSERT(DumpChannelInRange, dump_valid_o |-> 32'(dump_o.chan) < NumChannels, clk_i, rst_ni)
  for (genvar h = 0; h < HistoryDepth; h++) begin : g_spacing
    `CSH_ASSERT_NEVER(
        ForwardSpacing,
        dump_valid_o && dump_ready_i && history_valid_q[h] && history_chan_q[h] == dump_o.chan,
        clk_i, rst_ni)
  end
  `CSH_COVER(AllLanesBusy, &lane_dump_valid_i, clk_i, rst_ni)
  `CSH_ASSERT(ConfigReadAhead, write_intcfg || sync_cfg_we |=> !access, clk_i, rst_ni)
  `CSH_ASSERT(DumpSyncHeld, dump_valid_o && !dump_ready_i |=> $stable(dump_sync_o), clk_i, rst_ni)

endmodule
