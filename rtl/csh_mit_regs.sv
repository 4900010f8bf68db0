`include "csh_assert.svh"

module csh_mit_regs
  import csh_pkg::*;
  import csh_band_if_pkg::*;
  import csh_mit_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  round_t                                round_i,
    input  reg_req_t                              reg_req_i,
    output reg_rsp_t                              reg_rsp_o,
    output detect_cfg_t                           detect_o,
    output logic                                  floor_wr_o,
    output logic        [FLOOR_W-1:0]             floor_wdata_o,
    input  logic        [FLOOR_W-1:0]             floor_i,
    output logic                                  swap_o,
    output mit_bank_t                             standby_o,
    input  mit_mode_e                             mode_i,
    input  logic        [NOTCHES-1:0][COEF_W-1:0] k_i,
    input  logic                                  pulse_i,
    input  logic                                  blanked_i
);

  localparam int unsigned OffW = 8;
  localparam int unsigned HalfW = INDEX_W / 2;
  localparam logic [OffW-1:0] OffStatus = 8'h00;
  localparam logic [OffW-1:0] OffSwap = 8'h04;
  localparam logic [OffW-1:0] OffSwapLo = 8'h08;
  localparam logic [OffW-1:0] OffSwapHi = 8'h0C;
  localparam logic [OffW-1:0] OffDetect = 8'h10;
  localparam logic [OffW-1:0] OffGuard = 8'h14;
  localparam logic [OffW-1:0] OffFloor = 8'h18;
  localparam logic [OffW-1:0] OffPulses = 8'h1C;
  localparam logic [OffW-1:0] OffBlanked = 8'h20;
  localparam logic [OffW-1:0] OffSwaps = 8'h24;
  localparam logic [OffW-1:0] OffLiveK = 8'h30;
  localparam logic [OffW-1:0] OffStandby = 8'h40;
  localparam logic [OffW-1:0] OffActive = 8'h80;
  localparam logic [OffW-1:0] BankSpan = 8'h24;
  localparam detect_cfg_t DetectReset = '{
      mult: MULT_W'(8'h40),
      full: 8'd127,
      floor_shift: SHIFT_W'(8),
      pre: PRE_W'(16),
      post: POST_W'(16)
  };
  localparam slot_t IndexSlot = slot_t'(0);
  localparam slot_t BorrowSlot = slot_t'(1);
  localparam slot_t DecideSlot = slot_t'(2);
  localparam slot_t FlipSlot = slot_t'(6);

  function automatic logic [31:0] merge_bytes(logic [31:0] old, logic [31:0] data,
                                              logic [3:0] strobe);
    logic [31:0] merged;
    for (int i = 0; i < 4; i++) begin
      merged[8*i+:8] = strobe[i] ? data[8*i+:8] : old[8*i+:8];
    end
    return merged;
  endfunction

  // word of a bank at a bank offset: 0 control, then K and G of each notch
  function automatic logic [31:0] bank_word(mit_bank_t bank, logic [OffW-1:0] off);
    logic [31:0] word;
    word = '0;
    if (off == '0) begin
      word = 32'(bank.ctrl);
    end else begin
      for (int j = 0; j < NOTCHES; j++) begin
        if (off == OffW'(4 + 8 * j)) begin
          word = {16'h0, bank.notch[j].k};
        end
        if (off == OffW'(8 + 8 * j)) begin
          word = {17'h0, bank.notch[j].g[COEF_W-2:0]};
        end
      end
    end
    return word;
  endfunction

  // request register, decoded a cycle later
  reg_req_t        req_q;
  logic            busy_q;
  logic            rsp_ready_q;
  logic            rsp_err_q;
  logic     [31:0] rsp_rdata_q;
  logic            take;

  assign take = reg_req_i.valid && !busy_q && !rsp_ready_q;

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

  logic [OffW-1:0] off;
  logic [OffW-1:0] bank_off;
  logic            in_window;
  logic            is_write;
  logic            is_read;

  assign off       = req_q.addr[OffW-1:0];
  assign in_window = req_q.addr[10:OffW] == '0;
  assign is_write  = busy_q && req_q.write;
  assign is_read   = busy_q && !req_q.write;
  assign bank_off  = off - OffStandby;

  // state
  mit_bank_t   [ 1:0] bank_q;
  logic               active_q;
  logic               armed_q;
  logic               late_q;
  logic               swap_q;
  logic               swap_old_q;
  logic               flip;
  index_t             swap_index_q;
  detect_cfg_t        detect_q;
  logic        [31:0] pulses_q;
  logic        [31:0] blanked_q;
  logic        [31:0] swaps_q;
  logic        [15:0] swap_hi_latch_q;

  // decode
  logic               err;
  logic        [31:0] rdata;
  logic               wr_swap;
  logic               wr_swap_lo;
  logic               wr_swap_hi;
  logic               wr_detect;
  logic               wr_guard;
  logic               wr_floor;
  logic               wr_bank;
  logic               standby_off;
  logic               active_off;
  logic               live_k_off;

  assign standby_off = off >= OffStandby && off <= OffStandby + BankSpan - OffW'(4);
  assign active_off  = off >= OffActive && off <= OffActive + BankSpan - OffW'(4);
  assign live_k_off  = off >= OffLiveK && off < OffLiveK + OffW'(4 * NOTCHES);

  always_comb begin
    err        = 1'b0;
    rdata      = '0;
    wr_swap    = 1'b0;
    wr_swap_lo = 1'b0;
    wr_swap_hi = 1'b0;
    wr_detect  = 1'b0;
    wr_guard   = 1'b0;
    wr_floor   = 1'b0;
    wr_bank    = 1'b0;
    if (!in_window || req_q.addr[1:0] != 2'b00) begin
      err = 1'b1;
    end else if (off == OffStatus) begin
      rdata = {26'h0, mode_i, 1'b0, late_q, armed_q, active_q};
      err   = req_q.write;
    end else if (off == OffSwap) begin
      rdata   = {31'h0, armed_q};
      wr_swap = req_q.write;
    end else if (off == OffSwapLo) begin
      rdata      = swap_index_q[31:0];
      wr_swap_lo = req_q.write && !armed_q;
      err        = req_q.write && armed_q;
    end else if (off == OffSwapHi) begin
      rdata      = {16'h0, swap_hi_latch_q};
      wr_swap_hi = req_q.write && !armed_q;
      err        = req_q.write && armed_q;
    end else if (off == OffDetect) begin
      rdata     = {12'h0, detect_q.floor_shift, detect_q.full, detect_q.mult};
      wr_detect = req_q.write;
    end else if (off == OffGuard) begin
      rdata    = {16'h0, detect_q.post, 3'h0, detect_q.pre};
      wr_guard = req_q.write;
    end else if (off == OffFloor) begin
      rdata    = {16'h0, floor_i};
      wr_floor = req_q.write;
    end else if (off == OffPulses) begin
      rdata = pulses_q;
      err   = req_q.write;
    end else if (off == OffBlanked) begin
      rdata = blanked_q;
      err   = req_q.write;
    end else if (off == OffSwaps) begin
      rdata = swaps_q;
      err   = req_q.write;
    end else if (live_k_off) begin
      rdata = {16'h0, k_i[off[3:2]]};
      err   = req_q.write;
    end else if (standby_off) begin
      rdata   = bank_word(bank_q[!active_q], bank_off);
      wr_bank = req_q.write && !armed_q;
      err     = req_q.write && armed_q;
    end else if (active_off) begin
      rdata = bank_word(bank_q[active_q], off - OffActive);
      err   = req_q.write;
    end else begin
      err = 1'b1;
    end
    if (err || req_q.write) begin
      rdata = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_ready_q <= 1'b0;
      rsp_err_q   <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      rsp_ready_q <= busy_q;
      rsp_err_q   <= busy_q && err;
      rsp_rdata_q <= busy_q ? rdata : '0;
    end
  end

  assign reg_rsp_o.ready = rsp_ready_q;
  assign reg_rsp_o.err   = rsp_err_q;
  assign reg_rsp_o.rdata = rsp_rdata_q;

  // reading SWAP_LO latches the high word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_hi_latch_q <= '0;
    end else if (is_read && in_window && off == OffSwapLo) begin
      swap_hi_latch_q <= swap_index_q[47:32];
    end
  end

  // live registers
  logic [31:0] wdata;
  logic [31:0] detect_word;
  logic [31:0] guard_word;

  logic unused_bits;
  assign unused_bits = ^{round_i.start, round_i.meas_epoch, req_q.valid, detect_word[31:20],
                         guard_word[31:16], guard_word[7:PRE_W]};

  assign wdata = req_q.wdata;
  assign detect_word = merge_bytes(
      {12'h0, detect_q.floor_shift, detect_q.full, detect_q.mult}, wdata, req_q.wstrb
  );
  assign guard_word = merge_bytes({16'h0, detect_q.post, 3'h0, detect_q.pre}, wdata, req_q.wstrb);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detect_q     <= DetectReset;
      swap_index_q <= '0;
    end else if (is_write) begin
      if (wr_detect) begin
        detect_q.mult        <= detect_word[7:0];
        detect_q.full        <= detect_word[15:8];
        detect_q.floor_shift <= detect_word[19:16];
      end
      if (wr_guard) begin
        detect_q.pre  <= guard_word[PRE_W-1:0];
        detect_q.post <= guard_word[15:8];
      end
      if (wr_swap_lo) begin
        swap_index_q[31:0] <= merge_bytes(swap_index_q[31:0], wdata, req_q.wstrb);
      end
      if (wr_swap_hi) begin
        swap_index_q[47:32] <= 16'(merge_bytes({16'h0, swap_index_q[47:32]}, wdata, req_q.wstrb));
      end
    end
  end

  assign floor_wr_o    = is_write && wr_floor;
  assign floor_wdata_o = FLOOR_W'(merge_bytes({16'h0, floor_i}, wdata, req_q.wstrb));
  assign detect_o      = detect_q;

  // standby bank writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < 2; b++) begin
        bank_q[b].ctrl <= BANK_CTRL_RESET;
        for (int j = 0; j < NOTCHES; j++) begin
          bank_q[b].notch[j].k <= '0;
          bank_q[b].notch[j].g <= NOTCH_G_RESET;
        end
      end
    end else if (is_write && wr_bank) begin
      if (bank_off == '0) begin
        bank_q[!active_q].ctrl <=
            bank_ctrl_t'(20'(merge_bytes(32'(bank_q[!active_q].ctrl), wdata, req_q.wstrb)));
      end
      for (int j = 0; j < NOTCHES; j++) begin
        if (bank_off == OffW'(4 + 8 * j)) begin
          bank_q[!active_q].notch[j].k <=
              16'(merge_bytes({16'h0, bank_q[!active_q].notch[j].k}, wdata, req_q.wstrb));
        end
        if (bank_off == OffW'(8 + 8 * j)) begin
          bank_q[!active_q].notch[j].g <= {
            1'b0, 15'(merge_bytes({16'h0, bank_q[!active_q].notch[j].g}, wdata, req_q.wstrb))
          };
        end
      end
    end
  end

  assign standby_o = bank_q[!active_q];

  // slot strobes, registered from the slot before; the round restarts at slot 0 after a reset,
  // and IndexSlot is slot 0
  logic index_slot_q;
  logic borrow_slot_q;
  logic decide_slot_q;
  logic flip_slot_q;
  logic last_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_slot_q  <= 1'b1;
      borrow_slot_q <= 1'b0;
      decide_slot_q <= 1'b0;
      flip_slot_q   <= 1'b0;
      last_slot_q   <= 1'b0;
    end else begin
      index_slot_q  <= round_i.slot == slot_t'(SLOTS - 1);
      borrow_slot_q <= round_i.slot == BorrowSlot - slot_t'(1);
      decide_slot_q <= round_i.slot == DecideSlot - slot_t'(1);
      flip_slot_q   <= round_i.slot == FlipSlot - slot_t'(1);
      last_slot_q   <= round_i.slot == slot_t'(SLOTS - 2);
    end
  end

  // swap: sample index of the sample entering the notches is the round index plus 2
  logic [  HalfW:0] low_q;
  logic [HalfW-1:0] high_q;
  logic [  HalfW:0] diff_low_q;
  logic [HalfW-1:0] diff_high_q;
  logic             borrow;
  logic             due;
  logic             exact;

  // the borrow of the low half is applied by comparing the high half with 0, 1 and the
  // sign boundary rather than by a subtraction in the decision slot
  assign borrow = diff_low_q[HalfW];
  assign due = borrow ? diff_high_q != '0 && (!diff_high_q[HalfW-1] ||
                                              diff_high_q == {1'b1, (HalfW - 1)'(0)}) :
      !diff_high_q[HalfW-1];
  assign exact = diff_high_q == HalfW'(borrow) && diff_low_q[HalfW-1:0] == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q       <= '0;
      high_q      <= '0;
      diff_low_q  <= '0;
      diff_high_q <= '0;
    end else begin
      if (index_slot_q) begin
        low_q  <= {1'b0, round_i.index[HalfW-1:0]} + (HalfW + 1)'(2);
        high_q <= round_i.index[INDEX_W-1:HalfW];
      end
      if (borrow_slot_q) begin
        diff_low_q  <= {1'b0, low_q[HalfW-1:0]} - {1'b0, swap_index_q[HalfW-1:0]};
        diff_high_q <= high_q + HalfW'(low_q[HalfW]) - swap_index_q[INDEX_W-1:HalfW];
      end
    end
  end

  // the flip comes in the round after the decision, once notch 3 has taken the new set
  assign flip = swap_old_q && flip_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_old_q <= 1'b0;
    end else if (flip) begin
      swap_old_q <= 1'b0;
    end else if (swap_q && last_slot_q) begin
      swap_old_q <= 1'b1;
    end
  end

  logic decide;

  assign decide = decide_slot_q && armed_q && !swap_q && due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      armed_q  <= 1'b0;
      late_q   <= 1'b0;
      swap_q   <= 1'b0;
      swaps_q  <= '0;
    end else begin
      if (decide) begin
        swap_q <= 1'b1;
        late_q <= !exact;
      end
      if (flip) begin
        swap_q   <= 1'b0;
        active_q <= !active_q;
        armed_q  <= 1'b0;
        swaps_q  <= swaps_q + 32'd1;
      end

      // An arm write in the cycle of the flip arms the next swap, and a disarm never stops a
      // swap. A disarm in the decision's own cycle is dropped too, because with ARM clear the
      // standby bank would take writes while the swap still loads from it, and an arm written
      // before the flip would be lost there.
      if (is_write && wr_swap && req_q.wstrb[0]) begin
        if (wdata[0] && (!armed_q || flip)) begin
          armed_q <= 1'b1;
          late_q  <= 1'b0;
        end else if (!wdata[0] && !swap_q && !decide) begin
          armed_q <= 1'b0;
        end
      end
    end
  end

  assign swap_o = swap_q;

  // counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulses_q  <= '0;
      blanked_q <= '0;
    end else begin
      pulses_q  <= pulses_q + 32'(pulse_i);
      blanked_q <= blanked_q + 32'(blanked_i);
    end
  end

  `CSH_ASSERT(RspOnlyOnRequest, reg_rsp_o.ready |-> reg_req_i.valid, clk_i, rst_ni)
  `CSH_ASSERT(RspPulse, reg_rsp_o.ready |=> !reg_rsp_o.ready, clk_i, rst_ni)
  `CSH_ASSERT(NoStandbyWriteWhileArmed, is_write && wr_bank |-> !armed_q, clk_i, rst_ni)
  `CSH_ASSERT(
      StrobesMatchSlot,
      {index_slot_q, borrow_slot_q, decide_slot_q, flip_slot_q, last_slot_q} == {round_i.slot == IndexSlot, round_i.slot == BorrowSlot, round_i.slot == DecideSlot, round_i.slot == FlipSlot, round_i.slot == slot_t'(SLOTS - 1)},
      clk_i, rst_ni)
  // the high half is compared a slot after it was formed, so SWAP_INDEX must not move between
  `CSH_ASSERT(IndexSettledAtDecision, decide_slot_q && armed_q |-> $stable(swap_index_q), clk_i,
              rst_ni)
  `CSH_ASSERT(SwapOnlyWhenArmed, $rose(swap_q) |-> $past(armed_q), clk_i, rst_ni)
  `CSH_ASSERT(SwapSpansLoads, $rose(swap_q) |-> swap_q [* SLOTS + 4] ##1 !swap_q, clk_i, rst_ni)

endmodule
