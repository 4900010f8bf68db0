`include "csh_assert.svh"

module csh_timebase
  import csh_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  reg_req_t        reg_req_i,
    output reg_rsp_t        reg_rsp_o,
    output round_t          round_o,
    output logic     [31:0] epoch_count_o,
    input  logic            event_mark_i,
    output logic            pps_o,
    output logic            irq_pps_o,
    output logic            irq_event_mark_o,
    output logic            irq_event_overflow_o
);

  localparam int unsigned ChunkW = 16;
  localparam int unsigned Chunks = INDEX_W / ChunkW;
  localparam int unsigned EventDepth = 4;
  localparam int unsigned EventPtrW = $clog2(EventDepth);
  localparam int unsigned EventW = INDEX_W + SLOT_W;
  localparam slot_t LastSlot = slot_t'(SLOTS - 1);
  // the next index is complete after slot Chunks, the compares run here
  localparam slot_t CompareSlot = slot_t'(SLOTS - 2);
  localparam logic [31:0] MinPeriod = 32'd2;

  // register offsets
  localparam logic [11:0] OffIndexLo = 12'h000;
  localparam logic [11:0] OffIndexHi = 12'h004;
  localparam logic [11:0] OffCtrl = 12'h008;
  localparam logic [11:0] OffPresetLo = 12'h00C;
  localparam logic [11:0] OffPresetHi = 12'h010;
  localparam logic [11:0] OffEpochFirstLo = 12'h014;
  localparam logic [11:0] OffEpochFirstHi = 12'h018;
  localparam logic [11:0] OffEpochPeriod = 12'h01C;
  localparam logic [11:0] OffEpochCount = 12'h020;
  localparam logic [11:0] OffPpsFirstLo = 12'h024;
  localparam logic [11:0] OffPpsFirstHi = 12'h028;
  localparam logic [11:0] OffPpsSlot = 12'h02C;
  localparam logic [11:0] OffPpsPeriod = 12'h030;
  localparam logic [11:0] OffPpsWidth = 12'h034;
  localparam logic [11:0] OffEventStatus = 12'h038;
  localparam logic [11:0] OffEventLo = 12'h03C;
  localparam logic [11:0] OffEventHi = 12'h040;

  // reset values
  localparam logic [31:0] EpochPeriodReset = 32'd4_092_000;
  localparam logic [31:0] PpsPeriodReset = 32'd40_920_000;
  localparam logic [31:0] PpsWidthReset = 32'd57_288_000;

  typedef enum logic [1:0] {
    SchedOff   = 2'd0,
    SchedFirst = 2'd1,
    SchedCount = 2'd2
  } sched_e;

  function automatic logic [31:0] merge_bytes(logic [31:0] old, logic [31:0] data,
                                              logic [3:0] strobe);
    logic [31:0] merged;
    for (int i = 0; i < 4; i++) begin
      merged[8*i+:8] = strobe[i] ? data[8*i+:8] : old[8*i+:8];
    end
    return merged;
  endfunction

  // slot and round counters
  slot_t                         slot_q;
  logic                          start_q;
  index_t                        index_q;
  logic   [Chunks-2:0]           chunk_carry_q;
  logic   [Chunks-1:0][ChunkW:0] chunk_sum;
  logic   [Chunks-1:0]           chunk_carry_in;
  index_t                        next_index_q;
  index_t                        next_sel_q;
  logic                          take_preset_q;
  logic                          last_slot;
  logic                          compare_slot;

  assign last_slot    = slot_q == LastSlot;
  assign compare_slot = slot_q == CompareSlot;

  // registers
  logic          epoch_en_q;
  logic          pps_en_q;
  logic          preset_armed_q;
  index_t        preset_q;
  index_t        epoch_first_q;
  logic   [31:0] epoch_period_q;
  index_t        pps_first_q;
  slot_t         pps_slot_q;
  logic   [31:0] pps_period_q;
  logic   [31:0] pps_width_q;
  logic   [15:0] index_hi_latch_q;

  // register access decode
  logic          req_new;
  logic          req_write;
  logic          req_read;
  logic   [11:0] req_off;
  logic   [31:0] wdata;
  logic          rsp_ready_q;
  logic          rsp_err_q;
  logic   [31:0] rsp_rdata_q;
  logic          rsp_err_d;
  logic   [31:0] rsp_rdata_d;
  logic          wr_ctrl;
  logic          wr_preset_lo;
  logic          wr_preset_hi;
  logic          wr_epoch_first_lo;
  logic          wr_epoch_first_hi;
  logic          wr_epoch_period;
  logic          wr_pps_first_lo;
  logic          wr_pps_first_hi;
  logic          wr_pps_slot;
  logic          wr_pps_period;
  logic          wr_pps_width;
  logic          wr_event_status;
  logic          rd_index_lo;
  logic          rd_event_lo;

  assign req_new   = reg_req_i.valid & ~rsp_ready_q;
  assign req_write = req_new & reg_req_i.write;
  assign req_read  = req_new & ~reg_req_i.write;
  assign req_off   = reg_req_i.addr[11:0];
  assign wdata     = reg_req_i.wdata;

  // schedules of epochs and pulses
  sched_e        epoch_sched_q;
  logic   [31:0] epoch_left_q;
  logic          epoch_hit_q;
  logic          epoch_q;
  logic   [31:0] epoch_next_num_q;
  logic   [31:0] epoch_count_q;
  sched_e        pps_sched_q;
  logic   [31:0] pps_left_q;
  logic          pps_hit_q;
  logic          pps_round_q;
  logic          pps_fire;
  logic          pps_q;
  logic   [31:0] pps_hold_q;
  logic          irq_pps_q;
  logic   [31:0] epoch_period_m1;
  logic   [31:0] pps_period_m1;

  // reload values, the decrement beside the short-period test rather than behind it
  logic [31:0] epoch_reload;
  logic [31:0] pps_reload;

  assign epoch_period_m1 = epoch_period_q - 32'd1;
  assign pps_period_m1   = pps_period_q - 32'd1;
  assign epoch_reload = epoch_period_q < MinPeriod ? MinPeriod - 32'd1 : epoch_period_m1;
  assign pps_reload = pps_period_q < MinPeriod ? MinPeriod - 32'd1 : pps_period_m1;

  // event marks
  logic                 mark_sync;
  logic                 mark_q;
  logic                 mark_rise;
  logic [EventPtrW-1:0] event_wr_ptr_q;
  logic [EventPtrW-1:0] event_rd_ptr_q;
  logic [  EventPtrW:0] event_count_q;
  logic                 event_full;
  logic                 event_empty;
  logic                 event_push;
  logic                 event_pop;
  logic                 event_overflow_q;
  logic                 irq_mark_q;
  logic                 irq_overflow_q;
  logic [   EventW-1:0] event_head;
  logic [         20:0] event_hi_latch_q;

  // round counter, next index built one 16-bit chunk per slot
  assign chunk_carry_in = {chunk_carry_q[Chunks-2:0], 1'b1};

  always_comb begin
    for (int unsigned c = 0; c < Chunks; c++) begin
      chunk_sum[c] = {1'b0, index_q[c*ChunkW+:ChunkW]} + (ChunkW + 1)'(chunk_carry_in[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q        <= '0;
      start_q       <= 1'b1;
      index_q       <= '0;
      chunk_carry_q <= '0;
      next_index_q  <= '0;
      next_sel_q    <= '0;
      take_preset_q <= 1'b0;
    end else begin
      slot_q  <= last_slot ? '0 : slot_q + slot_t'(1);
      start_q <= last_slot;

      for (int unsigned c = 0; c < Chunks; c++) begin
        if (slot_q == slot_t'(c)) begin
          next_index_q[c*ChunkW+:ChunkW] <= chunk_sum[c][ChunkW-1:0];
          if (c < Chunks - 1) begin
            chunk_carry_q[c] <= chunk_sum[c][ChunkW];
          end
        end
      end

      if (compare_slot) begin
        next_sel_q    <= preset_armed_q ? preset_q : next_index_q;
        take_preset_q <= preset_armed_q;
      end

      if (last_slot) begin
        index_q <= next_sel_q;
      end
    end
  end

  // measurement epochs: the first by compare, the rest by counting rounds down
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_sched_q    <= SchedOff;
      epoch_left_q     <= '0;
      epoch_hit_q      <= 1'b0;
      epoch_q          <= 1'b0;
      epoch_next_num_q <= '0;
      epoch_count_q    <= '0;
    end else begin
      if (compare_slot) begin
        unique case (epoch_sched_q)
          SchedFirst: epoch_hit_q <= (preset_armed_q ? preset_q : next_index_q) == epoch_first_q;
          SchedCount: epoch_hit_q <= epoch_left_q == '0;
          default:    epoch_hit_q <= 1'b0;
        endcase
      end

      if (last_slot) begin
        epoch_q <= epoch_hit_q && epoch_sched_q != SchedOff;
        if (epoch_sched_q != SchedOff) begin
          if (epoch_hit_q) begin
            epoch_sched_q    <= SchedCount;
            epoch_left_q     <= epoch_reload;
            epoch_count_q    <= epoch_next_num_q;
            epoch_next_num_q <= epoch_next_num_q + 32'd1;
          end else if (epoch_sched_q == SchedCount) begin
            epoch_left_q <= epoch_left_q - 32'd1;
          end
        end
      end

      // enable from off restarts the schedule, a write of zero stops it
      if (wr_ctrl && reg_req_i.wstrb[0]) begin
        if (!wdata[0]) begin
          epoch_sched_q <= SchedOff;
        end else if (!epoch_en_q) begin
          epoch_sched_q    <= SchedFirst;
          epoch_next_num_q <= '0;
        end
      end
    end
  end

  // 1pps schedule, same scheme, then placed on its slot
  assign pps_fire = last_slot ? (pps_hit_q && pps_sched_q != SchedOff && pps_slot_q == '0) :
      (pps_round_q && slot_q + slot_t'(1) == pps_slot_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pps_sched_q <= SchedOff;
      pps_left_q  <= '0;
      pps_hit_q   <= 1'b0;
      pps_round_q <= 1'b0;
      pps_q       <= 1'b0;
      pps_hold_q  <= '0;
      irq_pps_q   <= 1'b0;
    end else begin
      if (compare_slot) begin
        unique case (pps_sched_q)
          SchedFirst: pps_hit_q <= (preset_armed_q ? preset_q : next_index_q) == pps_first_q;
          SchedCount: pps_hit_q <= pps_left_q == '0;
          default:    pps_hit_q <= 1'b0;
        endcase
      end

      if (last_slot) begin
        pps_round_q <= pps_hit_q && pps_sched_q != SchedOff;
        if (pps_sched_q != SchedOff) begin
          if (pps_hit_q) begin
            pps_sched_q <= SchedCount;
            pps_left_q  <= pps_reload;
          end else if (pps_sched_q == SchedCount) begin
            pps_left_q <= pps_left_q - 32'd1;
          end
        end
      end

      if (wr_ctrl && reg_req_i.wstrb[0]) begin
        if (!wdata[1]) begin
          pps_sched_q <= SchedOff;
        end else if (!pps_en_q) begin
          pps_sched_q <= SchedFirst;
        end
      end

      irq_pps_q <= pps_fire;
      if (pps_fire) begin
        pps_q      <= 1'b1;
        pps_hold_q <= pps_width_q;
      end else if (pps_q) begin
        if (pps_hold_q <= 32'd1) begin
          pps_q <= 1'b0;
        end else begin
          pps_hold_q <= pps_hold_q - 32'd1;
        end
      end
    end
  end

  // event mark synchronizer and edge detect
  csh_sync2 #(
      .Width(1)
  ) u_mark_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (event_mark_i),
      .q_o   (mark_sync)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= 1'b0;
    end else begin
      mark_q <= mark_sync;
    end
  end

  assign mark_rise   = mark_sync & ~mark_q;
  assign event_full  = event_count_q == (EventPtrW + 1)'(EventDepth);
  assign event_empty = event_count_q == '0;
  assign event_push  = mark_rise & ~event_full;
  assign event_pop   = req_read && req_off == OffEventLo && !event_empty;

  // mark queue
  csh_regfile #(
      .Depth    (EventDepth),
      .Width    (EventW),
      .ReadPorts(1)
  ) u_event_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (event_push),
      .waddr_i(event_wr_ptr_q),
      .wdata_i({index_q, slot_q}),
      .raddr_i(event_rd_ptr_q),
      .rdata_o(event_head)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_wr_ptr_q   <= '0;
      event_rd_ptr_q   <= '0;
      event_count_q    <= '0;
      event_overflow_q <= 1'b0;
      irq_mark_q       <= 1'b0;
      irq_overflow_q   <= 1'b0;
    end else begin
      irq_mark_q     <= event_push;
      irq_overflow_q <= mark_rise & event_full;
      if (event_push) begin
        event_wr_ptr_q <= event_wr_ptr_q + EventPtrW'(1);
      end
      if (event_pop) begin
        event_rd_ptr_q <= event_rd_ptr_q + EventPtrW'(1);
      end
      if (event_push && !event_pop) begin
        event_count_q <= event_count_q + (EventPtrW + 1)'(1);
      end else if (!event_push && event_pop) begin
        event_count_q <= event_count_q - (EventPtrW + 1)'(1);
      end

      // a lost mark outranks a clear in the same cycle
      if (mark_rise && event_full) begin
        event_overflow_q <= 1'b1;
      end else if (wr_event_status && reg_req_i.wstrb[1] && wdata[8]) begin
        event_overflow_q <= 1'b0;
      end
    end
  end

  // register writes
  assign wr_ctrl           = req_write && req_off == OffCtrl;
  assign wr_preset_lo      = req_write && req_off == OffPresetLo;
  assign wr_preset_hi      = req_write && req_off == OffPresetHi;
  assign wr_epoch_first_lo = req_write && req_off == OffEpochFirstLo;
  assign wr_epoch_first_hi = req_write && req_off == OffEpochFirstHi;
  assign wr_epoch_period   = req_write && req_off == OffEpochPeriod;
  assign wr_pps_first_lo   = req_write && req_off == OffPpsFirstLo;
  assign wr_pps_first_hi   = req_write && req_off == OffPpsFirstHi;
  assign wr_pps_slot       = req_write && req_off == OffPpsSlot;
  assign wr_pps_period     = req_write && req_off == OffPpsPeriod;
  assign wr_pps_width      = req_write && req_off == OffPpsWidth;
  assign wr_event_status   = req_write && req_off == OffEventStatus;
  assign rd_index_lo       = req_read && req_off == OffIndexLo;
  assign rd_event_lo       = req_read && req_off == OffEventLo;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_en_q       <= 1'b0;
      pps_en_q         <= 1'b0;
      preset_armed_q   <= 1'b0;
      preset_q         <= '0;
      epoch_first_q    <= '0;
      epoch_period_q   <= EpochPeriodReset;
      pps_first_q      <= '0;
      pps_slot_q       <= '0;
      pps_period_q     <= PpsPeriodReset;
      pps_width_q      <= PpsWidthReset;
      index_hi_latch_q <= '0;
      event_hi_latch_q <= '0;
    end else begin
      if (wr_ctrl && reg_req_i.wstrb[0]) begin
        epoch_en_q <= wdata[0];
        pps_en_q   <= wdata[1];
      end

      // a new arm in the boundary cycle survives, the taken one clears
      if (wr_ctrl && reg_req_i.wstrb[0] && wdata[2]) begin
        preset_armed_q <= 1'b1;
      end else if (last_slot && take_preset_q) begin
        preset_armed_q <= 1'b0;
      end

      if (wr_preset_lo) begin
        preset_q[31:0] <= merge_bytes(preset_q[31:0], wdata, reg_req_i.wstrb);
      end
      if (wr_preset_hi) begin
        preset_q[47:32] <= 16'(merge_bytes({16'h0, preset_q[47:32]}, wdata, reg_req_i.wstrb));
      end
      if (wr_epoch_first_lo) begin
        epoch_first_q[31:0] <= merge_bytes(epoch_first_q[31:0], wdata, reg_req_i.wstrb);
      end
      if (wr_epoch_first_hi) begin
        epoch_first_q[47:32] <=
            16'(merge_bytes({16'h0, epoch_first_q[47:32]}, wdata, reg_req_i.wstrb));
      end
      if (wr_epoch_period) begin
        epoch_period_q <= merge_bytes(epoch_period_q, wdata, reg_req_i.wstrb);
      end
      if (wr_pps_first_lo) begin
        pps_first_q[31:0] <= merge_bytes(pps_first_q[31:0], wdata, reg_req_i.wstrb);
      end
      if (wr_pps_first_hi) begin
        pps_first_q[47:32] <= 16'(merge_bytes({16'h0, pps_first_q[47:32]}, wdata, reg_req_i.wstrb));
      end
      if (wr_pps_slot && reg_req_i.wstrb[0]) begin
        pps_slot_q <= wdata[SLOT_W-1:0];
      end
      if (wr_pps_period) begin
        pps_period_q <= merge_bytes(pps_period_q, wdata, reg_req_i.wstrb);
      end
      if (wr_pps_width) begin
        pps_width_q <= merge_bytes(pps_width_q, wdata, reg_req_i.wstrb);
      end

      if (rd_index_lo) begin
        index_hi_latch_q <= index_q[47:32];
      end
      if (rd_event_lo) begin
        event_hi_latch_q <= event_empty ? '0 : {1'b1, event_head[SLOT_W-1:0],
                                                event_head[SLOT_W+32+:16]};
      end
    end
  end

  // register reads and errors
  always_comb begin
    rsp_err_d   = 1'b0;
    rsp_rdata_d = '0;
    unique case (req_off)
      OffIndexLo: begin
        rsp_rdata_d = index_q[31:0];
        rsp_err_d   = reg_req_i.write;
      end
      OffIndexHi: begin
        rsp_rdata_d = {16'h0, index_hi_latch_q};
        rsp_err_d   = reg_req_i.write;
      end
      OffCtrl:         rsp_rdata_d = {29'h0, preset_armed_q, pps_en_q, epoch_en_q};
      OffPresetLo:     rsp_rdata_d = preset_q[31:0];
      OffPresetHi:     rsp_rdata_d = {16'h0, preset_q[47:32]};
      OffEpochFirstLo: rsp_rdata_d = epoch_first_q[31:0];
      OffEpochFirstHi: rsp_rdata_d = {16'h0, epoch_first_q[47:32]};
      OffEpochPeriod:  rsp_rdata_d = epoch_period_q;
      OffEpochCount: begin
        rsp_rdata_d = epoch_count_q;
        rsp_err_d   = reg_req_i.write;
      end
      OffPpsFirstLo:   rsp_rdata_d = pps_first_q[31:0];
      OffPpsFirstHi:   rsp_rdata_d = {16'h0, pps_first_q[47:32]};
      OffPpsSlot:      rsp_rdata_d = {28'h0, pps_slot_q};
      OffPpsPeriod:    rsp_rdata_d = pps_period_q;
      OffPpsWidth:     rsp_rdata_d = pps_width_q;
      OffEventStatus:  rsp_rdata_d = {23'h0, event_overflow_q, 5'h0, event_count_q};
      OffEventLo: begin
        rsp_rdata_d = event_empty ? '0 : event_head[SLOT_W+:32];
        rsp_err_d   = reg_req_i.write;
      end
      OffEventHi: begin
        rsp_rdata_d = {event_hi_latch_q[20], 11'h0, event_hi_latch_q[19:0]};
        rsp_err_d   = reg_req_i.write;
      end
      default:         rsp_err_d = 1'b1;
    endcase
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

  assign reg_rsp_o.ready      = rsp_ready_q;
  assign reg_rsp_o.err        = rsp_err_q;
  assign reg_rsp_o.rdata      = rsp_rdata_q;

  // outputs
  assign round_o.index        = index_q;
  assign round_o.slot         = slot_q;
  assign round_o.start        = start_q;
  assign round_o.meas_epoch   = epoch_q;
  assign epoch_count_o        = epoch_count_q;
  assign pps_o                = pps_q;
  assign irq_pps_o            = irq_pps_q;
  assign irq_event_mark_o     = irq_mark_q;
  assign irq_event_overflow_o = irq_overflow_q;

  `CSH_ASSERT_STATIC(ChunksCoverIndex, Chunks * ChunkW == INDEX_W)
  `CSH_ASSERT_STATIC(ChunksBeforeCompare, Chunks < SLOTS - 2)
  `CSH_ASSERT(SlotInRange, 32'(slot_q) < SLOTS, clk_i, rst_ni)
  `CSH_ASSERT(StartIsSlotZero, start_q == (slot_q == '0), clk_i, rst_ni)
  `CSH_ASSERT(IndexStableInRound, !start_q |-> $stable(index_q), clk_i, rst_ni)
  `CSH_ASSERT(EpochStableInRound, !start_q |-> $stable(epoch_q), clk_i, rst_ni)
  `CSH_ASSERT(EpochCountStable, !(start_q && epoch_q) |-> $stable(epoch_count_q), clk_i, rst_ni)
  `CSH_ASSERT(IndexSteps, start_q && $past(last_slot) && !$past(take_preset_q) |-> index_q == $past
                          (index_q) + 48'd1, clk_i, rst_ni)
  `CSH_ASSERT(EventCountBounded, event_count_q <= (EventPtrW + 1)'(EventDepth), clk_i, rst_ni)
  `CSH_ASSERT(EventPointers, event_wr_ptr_q == EventPtrW'(event_rd_ptr_q + event_count_q), clk_i,
              rst_ni)
  `CSH_ASSERT(RspOnlyOnRequest, reg_rsp_o.ready |-> reg_req_i.valid, clk_i, rst_ni)
  `CSH_ASSERT(RspPulse, reg_rsp_o.ready |=> !reg_rsp_o.ready, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(RoundKnown, round_o, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(PpsKnown, pps_o, clk_i, rst_ni)

endmodule
