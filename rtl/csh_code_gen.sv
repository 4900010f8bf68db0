`include "csh_assert.svh"

module csh_code_gen
  import csh_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         wr_valid_i,
    input  codegen_wr_t  wr_i,
    input  logic         req_valid_i,
    input  codegen_req_t req_i,
    output logic         rsp_valid_o,
    output codegen_rsp_t rsp_o
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned CFG_DEPTH = SLOTS * BANKS;
  localparam int unsigned CFG_ADDR_W = $clog2(CFG_DEPTH);
  localparam int unsigned TAP_SUM_W = TAP_OFF_W + 1;
  localparam logic signed [TAP_OFF_W-1:0] TAP_LIMIT_HI = TAP_OFF_W'(256);
  localparam logic signed [TAP_OFF_W-1:0] TAP_LIMIT_LO = -$signed(TAP_OFF_W'(256));

  typedef enum logic [1:0] {
    ChipBehind = 2'd0,
    ChipPrompt = 2'd1,
    ChipAhead  = 2'd2
  } window_pos_e;

  typedef struct packed {
    logic known;
    logic bank;
    logic value;
  } chip_t;

  // chips[ChipBehind] is n-1, chips[ChipPrompt] is n, chips[ChipAhead] is n+1
  typedef struct packed {
    chip_t [2:0]          chips;
    logic [SEC_IDX_W-1:0] sec_index;
  } window_t;

  typedef struct packed {
    logic [LFSR_W-1:0] a;
    logic [LFSR_W-1:0] b;
  } lfsr_pair_t;

  typedef struct packed {
    logic [CHIP_W-1:0]    len_m1;
    logic                 seg_en;
    logic [CHIP_W-1:0]    seg_chip;
    logic                 sec_en;
    logic [SEC_IDX_W-1:0] sec_len_m1;
  } seq_cfg_t;

  typedef struct packed {
    logic                           boc;
    logic [TAPS-1:0][TAP_OFF_W-1:0] tap_off;
  } tap_cfg_t;

  typedef struct packed {
    lfsr_pair_t           regs;
    logic [SEC_IDX_W-1:0] sec_index;
    logic                 value;
  } gen_t;

  // register helpers

  function automatic logic [LFSR_W-1:0] stage_mask(logic [LFSR_LEN_W-1:0] len_m1);
    logic [LFSR_W-1:0] mask;
    for (int i = 0; i < LFSR_W; i++) begin
      mask[i] = LFSR_LEN_W'(i) <= len_m1;
    end
    return mask;
  endfunction

  function automatic logic [LFSR_W-1:0] lfsr_step(logic galois, logic [LFSR_LEN_W-1:0] len_m1,
                                                  logic [LFSR_W-1:0] taps,
                                                  logic [LFSR_W-1:0] state);
    logic [LFSR_W-1:0] mask;
    logic [LFSR_W-1:0] top;
    logic              feedback;
    logic [LFSR_W-1:0] next;
    mask = stage_mask(len_m1);
    top  = mask & ~(mask >> 1);
    if (galois) begin
      feedback = |(state & top);
      next = {state[LFSR_W-2:0], 1'b0} ^ (feedback ? taps : '0);
    end else begin
      feedback = ^(state & taps);
      next = {state[LFSR_W-2:0], feedback};
    end
    return next & mask;
  endfunction

  function automatic logic lfsr_out(logic [LFSR_W-1:0] out_mask, logic [LFSR_W-1:0] state);
    return ^(state & out_mask);
  endfunction

  function automatic logic sec_bit(logic sec_en, logic [SEC_W-1:0] code,
                                   logic [SEC_IDX_W-1:0] index);
    return sec_en & code[index];
  endfunction

  function automatic logic [SEC_IDX_W-1:0] sec_next(logic [SEC_IDX_W-1:0] sec_len_m1,
                                                    logic [SEC_IDX_W-1:0] index);
    return (index == sec_len_m1) ? '0 : index + 1'b1;
  endfunction

  // the chip after `prompt`, from the registers and period of the chip at `prompt`
  function automatic gen_t gen_chip(lfsr_cfg_t cfg_a, lfsr_cfg_t cfg_b, seq_cfg_t seq,
                                    logic [SEC_W-1:0] code, lfsr_pair_t regs,
                                    logic [SEC_IDX_W-1:0] sec_index, logic [CHIP_W-1:0] prompt);
    gen_t              gen;
    logic [CHIP_W-1:0] chip;
    logic              first;
    logic              second;
    chip   = (prompt == seq.len_m1) ? '0 : prompt + 1'b1;
    first  = chip == '0;
    second = seq.seg_en && chip == seq.seg_chip;
    if (first) begin
      gen.regs.a = cfg_a.init0 & stage_mask(cfg_a.len_m1);
      gen.regs.b = cfg_b.init0 & stage_mask(cfg_b.len_m1);
      gen.sec_index = sec_next(seq.sec_len_m1, sec_index);
    end else if (second) begin
      gen.regs.a = cfg_a.init1 & stage_mask(cfg_a.len_m1);
      gen.regs.b = cfg_b.init1 & stage_mask(cfg_b.len_m1);
      gen.sec_index = sec_index;
    end else begin
      gen.regs.a = lfsr_step(cfg_a.galois, cfg_a.len_m1, cfg_a.taps, regs.a);
      gen.regs.b = lfsr_step(cfg_b.galois, cfg_b.len_m1, cfg_b.taps, regs.b);
      gen.sec_index = sec_index;
    end
    gen.value = lfsr_out(cfg_a.out_mask, gen.regs.a) ^ lfsr_out(cfg_b.out_mask, gen.regs.b) ^
        sec_bit(seq.sec_en, code, gen.sec_index);
    return gen;
  endfunction

  function automatic logic signed [TAP_OFF_W-1:0] clamp_offset(logic signed [TAP_OFF_W-1:0] offset);
    if (offset > TAP_LIMIT_HI) begin
      return TAP_LIMIT_HI;
    end
    if (offset < TAP_LIMIT_LO) begin
      return TAP_LIMIT_LO;
    end
    return offset;
  endfunction

  // request register

  logic         s1_valid_q;
  codegen_req_t s1_req_q;
  logic         unused_s1_epoch;

  // the lookahead chip 0 is generated before its epoch, so the epoch flag changes nothing here
  assign unused_s1_epoch = s1_req_q.epoch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= req_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      s1_req_q <= req_i;
    end
  end

  // configuration banks

  logic      [CFG_ADDR_W-1:0]                 cfg_waddr;
  logic      [CFG_ADDR_W-1:0]                 cfg_raddr;
  logic      [     BANKS-1:0][CFG_ADDR_W-1:0] tap_raddr;
  seq_cfg_t                                   wr_seq;
  tap_cfg_t                                   wr_tap;
  logic                                       unused_wr_src;

  lfsr_cfg_t                                  cfg_a;
  lfsr_cfg_t                                  cfg_b;
  seq_cfg_t                                   cfg_seq;
  logic      [     SEC_W-1:0]                 cfg_sec;
  tap_cfg_t  [     BANKS-1:0]                 cfg_tap;

  // memory codes are not built, so the source field is not stored
  assign unused_wr_src = wr_i.cfg.src;

  assign cfg_waddr = {wr_i.slot, wr_i.bank};
  assign cfg_raddr = {s1_req_q.slot, s1_req_q.bank};
  assign tap_raddr[0] = {s1_req_q.slot, 1'b0};
  assign tap_raddr[1] = {s1_req_q.slot, 1'b1};

  assign wr_seq.len_m1 = wr_i.cfg.len_m1;
  assign wr_seq.seg_en = wr_i.cfg.seg_en;
  assign wr_seq.seg_chip = wr_i.cfg.seg_chip;
  assign wr_seq.sec_en = wr_i.cfg.sec_en;
  assign wr_seq.sec_len_m1 = wr_i.cfg.sec_len_m1;
  assign wr_tap.boc = wr_i.cfg.boc;
  assign wr_tap.tap_off = wr_i.cfg.tap_off;

  csh_regfile #(
      .Depth    (CFG_DEPTH),
      .Width    ($bits(lfsr_cfg_t)),
      .ReadPorts(1)
  ) u_cfg_lfsr_a (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_valid_i),
      .waddr_i(cfg_waddr),
      .wdata_i(wr_i.cfg.lfsr[0]),
      .raddr_i(cfg_raddr),
      .rdata_o(cfg_a)
  );

  csh_regfile #(
      .Depth    (CFG_DEPTH),
      .Width    ($bits(lfsr_cfg_t)),
      .ReadPorts(1)
  ) u_cfg_lfsr_b (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_valid_i),
      .waddr_i(cfg_waddr),
      .wdata_i(wr_i.cfg.lfsr[1]),
      .raddr_i(cfg_raddr),
      .rdata_o(cfg_b)
  );

  csh_regfile #(
      .Depth    (CFG_DEPTH),
      .Width    ($bits(seq_cfg_t)),
      .ReadPorts(1)
  ) u_cfg_seq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_valid_i),
      .waddr_i(cfg_waddr),
      .wdata_i(wr_seq),
      .raddr_i(cfg_raddr),
      .rdata_o(cfg_seq)
  );

  csh_regfile #(
      .Depth    (CFG_DEPTH),
      .Width    (SEC_W),
      .ReadPorts(1)
  ) u_cfg_sec (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_valid_i),
      .waddr_i(cfg_waddr),
      .wdata_i(wr_i.cfg.sec_code),
      .raddr_i(cfg_raddr),
      .rdata_o(cfg_sec)
  );

  csh_regfile #(
      .Depth    (CFG_DEPTH),
      .Width    ($bits(tap_cfg_t)),
      .ReadPorts(BANKS)
  ) u_cfg_tap (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_valid_i),
      .waddr_i(cfg_waddr),
      .wdata_i(wr_tap),
      .raddr_i(tap_raddr),
      .rdata_o(cfg_tap)
  );

  // slot state

  logic       state_we;
  window_t    window_q;
  window_t    window_d;
  lfsr_pair_t regs_q;
  lfsr_pair_t regs_d;

  // the window flags are reset so that a slot never started reads as unknown chips
  csh_regfile #(
      .Depth        (SLOTS),
      .Width        ($bits(window_t)),
      .ReadPorts    (1),
      .ResetContents(1'b1)
  ) u_window (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (state_we),
      .waddr_i(s1_req_q.slot),
      .wdata_i(window_d),
      .raddr_i(s1_req_q.slot),
      .rdata_o(window_q)
  );

  csh_regfile #(
      .Depth    (SLOTS),
      .Width    ($bits(lfsr_pair_t)),
      .ReadPorts(1)
  ) u_regs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (state_we),
      .waddr_i(s1_req_q.slot),
      .wdata_i(regs_d),
      .raddr_i(s1_req_q.slot),
      .rdata_o(regs_q)
  );

  // next lookahead chip

  logic       seed;
  lfsr_pair_t init_regs;
  gen_t       step_gen;
  gen_t       seed_gen;
  chip_t      seed_prompt;
  chip_t      new_ahead;

  assign seed = s1_req_q.start | s1_req_q.reseed;

  assign init_regs.a = cfg_a.init0 & stage_mask(cfg_a.len_m1);
  assign init_regs.b = cfg_b.init0 & stage_mask(cfg_b.len_m1);

  // a seed takes two steps in this stage: chip 0 from init0, then chip 1
  assign seed_prompt.known = 1'b1;
  assign seed_prompt.bank = s1_req_q.bank;
  assign seed_prompt.value = lfsr_out(
      cfg_a.out_mask, init_regs.a
  ) ^ lfsr_out(
      cfg_b.out_mask, init_regs.b
  ) ^ sec_bit(
      cfg_seq.sec_en, cfg_sec, '0
  );

  // the new lookahead follows the lane's prompt index of sample r+1
  assign seed_gen = gen_chip(cfg_a, cfg_b, cfg_seq, cfg_sec, init_regs, '0, '0);
  assign step_gen = gen_chip(
      cfg_a, cfg_b, cfg_seq, cfg_sec, regs_q, window_q.sec_index, s1_req_q.chip
  );

  always_comb begin
    window_d = window_q;
    regs_d = regs_q;
    new_ahead.known = 1'b1;
    new_ahead.bank = s1_req_q.bank;
    new_ahead.value = seed_gen.value;

    if (seed) begin
      window_d.chips[ChipBehind] = window_q.chips[ChipPrompt];
      if (s1_req_q.start) begin
        window_d.chips[ChipBehind].known = 1'b0;
      end
      window_d.chips[ChipPrompt] = seed_prompt;
      window_d.chips[ChipAhead] = new_ahead;
      window_d.sec_index = seed_gen.sec_index;
      regs_d = seed_gen.regs;
    end else if (s1_req_q.advance) begin
      // a chip stays unknown until the slot has been seeded
      new_ahead.known = window_q.chips[ChipAhead].known;
      new_ahead.value = step_gen.value;
      window_d.chips[ChipBehind] = window_q.chips[ChipPrompt];
      window_d.chips[ChipPrompt] = window_q.chips[ChipAhead];
      window_d.chips[ChipAhead] = new_ahead;
      window_d.sec_index = step_gen.sec_index;
      regs_d = step_gen.regs;
    end
  end

  assign state_we = s1_valid_q & (s1_req_q.advance | seed);

  // taps of sample r from the window before the update

  tap_val_t [TAPS-1:0] taps;
  logic                prompt_bank;
  tap_cfg_t            prompt_tap;

  assign prompt_bank = window_q.chips[ChipPrompt].bank;
  assign prompt_tap  = cfg_tap[prompt_bank];

  always_comb begin
    for (int k = 0; k < TAPS; k++) begin
      logic signed [TAP_OFF_W-1:0] offset;
      logic signed [TAP_SUM_W-1:0] sum;
      chip_t                       chip;
      offset = clamp_offset(prompt_tap.tap_off[k]);
      sum = $signed({3'b000, s1_req_q.frac}) + TAP_SUM_W'(offset);
      if (sum[TAP_SUM_W-1]) begin
        chip = window_q.chips[ChipBehind];
      end else if (sum[TAP_FRAC_W]) begin
        chip = window_q.chips[ChipAhead];
      end else begin
        chip = window_q.chips[ChipPrompt];
      end
      taps[k].on  = chip.known & (chip.bank == prompt_bank);
      taps[k].neg = taps[k].on & (chip.value ^ (prompt_tap.boc & sum[TAP_FRAC_W-1]));
    end
  end

  // response pipeline

  logic                s2_valid_q;
  slot_t               s2_slot_q;
  tap_val_t [TAPS-1:0] s2_taps_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q  <= 1'b0;
      rsp_valid_o <= 1'b0;
    end else begin
      s2_valid_q  <= s1_valid_q;
      rsp_valid_o <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_slot_q <= s1_req_q.slot;
      s2_taps_q <= taps;
    end
    if (s2_valid_q) begin
      rsp_o.slot <= s2_slot_q;
      rsp_o.taps <= s2_taps_q;
    end
  end

  // assertions

  `CSH_ASSERT_STATIC(LatencyIsThree, CODEGEN_LAT == 3)
  `CSH_ASSERT_STATIC(SecondaryIndexCoversCode, (1 << SEC_IDX_W) == SEC_W)
  `CSH_ASSERT_STATIC(OffsetFitsSum, TAP_FRAC_W + 2 <= TAP_SUM_W)

  `CSH_ASSERT_KNOWN(ReqValidKnown, req_valid_i, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(WrValidKnown, wr_valid_i, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(RspValidKnown, rsp_valid_o, clk_i, rst_ni)
  `CSH_ASSERT(ReqKnown, req_valid_i |-> !$isunknown(req_i), clk_i, rst_ni)
  `CSH_ASSERT(WrKnown, wr_valid_i |-> !$isunknown(wr_i), clk_i, rst_ni)
  `CSH_ASSERT(RspKnown, rsp_valid_o |-> !$isunknown(rsp_o), clk_i, rst_ni)

  `CSH_ASSERT(ReqSlotInRange, req_valid_i |-> 32'(req_i.slot) < SLOTS, clk_i, rst_ni)
  `CSH_ASSERT(WrSlotInRange, wr_valid_i |-> 32'(wr_i.slot) < SLOTS, clk_i, rst_ni)

`ifdef CSH_SVA_ON
  // the state is read and written back in the same stage
  localparam int unsigned WRITE_BACK_DEPTH = 1;

  `CSH_ASSERT_STATIC(WriteBackInsideRound, WRITE_BACK_DEPTH < SLOTS)

  // history checks look back only as far as the end of the last reset
  logic  [ SLOT_W:0] sva_age_q;
  logic  [SLOTS-2:0] sva_seen_valid_q;
  slot_t [SLOTS-2:0] sva_seen_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_age_q <= '0;
      sva_seen_valid_q <= '0;
    end else begin
      if (sva_age_q != '1) begin
        sva_age_q <= sva_age_q + 1'b1;
      end
      sva_seen_valid_q <= {sva_seen_valid_q[SLOTS-3:0], req_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    sva_seen_slot_q <= {sva_seen_slot_q[SLOTS-3:0], req_i.slot};
  end

  // response timing and slot
  `CSH_ASSERT(RspIdleAfterReset, 32'(sva_age_q) < CODEGEN_LAT |-> !rsp_valid_o, clk_i, rst_ni)
  `CSH_ASSERT(RspValidFollowsReq, 32'(sva_age_q) >= CODEGEN_LAT |-> rsp_valid_o == $past
                                  (req_valid_i, CODEGEN_LAT), clk_i, rst_ni)
  `CSH_ASSERT(RspSlotFollowsReq, rsp_valid_o |-> rsp_o.slot == $past(req_i.slot, CODEGEN_LAT),
              clk_i, rst_ni)

  // one request per slot per round
  for (genvar d = 0; d < SLOTS - 1; d++) begin : g_once_per_round
    `CSH_ASSERT_NEVER(SlotTwiceInRound,
                      req_valid_i && sva_seen_valid_q[d] && req_i.slot == sva_seen_slot_q[d], clk_i,
                      rst_ni)
  end

  // the state of a slot is written back in the stage that read it
  `CSH_ASSERT(
      WriteBackOwnSlot,
      state_we |-> s1_valid_q && sva_seen_valid_q[WRITE_BACK_DEPTH-1] && s1_req_q.slot == sva_seen_slot_q[WRITE_BACK_DEPTH-1],
      clk_i, rst_ni)
`endif

  // a bank is written only while no request of its slot is between request and write-back
  `CSH_ASSERT_NEVER(
      WriteToSlotInFlight,
      wr_valid_i && ((req_valid_i && req_i.slot == wr_i.slot) || (s1_valid_q && s1_req_q.slot == wr_i.slot)),
      clk_i, rst_ni)

  // request flags
  `CSH_ASSERT(SeedAtEpoch,
              req_valid_i && (req_i.start || req_i.reseed) |-> req_i.advance && req_i.epoch, clk_i,
              rst_ni)
  `CSH_ASSERT(EpochOnAdvance, req_valid_i && req_i.epoch |-> req_i.advance, clk_i, rst_ni)
  `CSH_ASSERT(EpochAtChipZero, req_valid_i && req_i.advance |-> req_i.epoch == (req_i.chip == '0),
              clk_i, rst_ni)

  // window and lookahead consistency
  `CSH_ASSERT(AheadChipInCode, s1_valid_q && s1_req_q.advance |-> s1_req_q.chip <= cfg_seq.len_m1,
              clk_i, rst_ni)
  `CSH_ASSERT(
      WindowKnownInOrder,
      s1_valid_q |-> (!window_q.chips[ChipBehind].known || window_q.chips[ChipPrompt].known) && (!window_q.chips[ChipPrompt].known || window_q.chips[ChipAhead].known),
      clk_i, rst_ni)
  `CSH_ASSERT(
      SeedFillsWindow,
      s1_valid_q && seed |-> window_d.chips[ChipPrompt].bank == s1_req_q.bank && window_d.chips[ChipAhead].bank == s1_req_q.bank && window_d.sec_index == seed_gen.sec_index,
      clk_i, rst_ni)
  `CSH_ASSERT(
      ReseedKeepsOldChip,
      s1_valid_q && s1_req_q.reseed && !s1_req_q.start |-> window_d.chips[ChipBehind] == window_q.chips[ChipPrompt],
      clk_i, rst_ni)

  `CSH_COVER(CoverStart, s1_valid_q && s1_req_q.start, clk_i, rst_ni)
  `CSH_COVER(CoverReseed, s1_valid_q && s1_req_q.reseed && !s1_req_q.start, clk_i, rst_ni)
  `CSH_COVER(
      CoverSegmentAtWrap,
      s1_valid_q && s1_req_q.advance && cfg_seq.seg_en && cfg_seq.seg_chip == cfg_seq.len_m1 && s1_req_q.chip + 1'b1 == cfg_seq.len_m1,
      clk_i, rst_ni)

endmodule
