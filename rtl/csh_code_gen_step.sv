`include "csh_assert.svh"

module csh_code_gen_step
  import csh_pkg::*;
  import csh_corr_lane_pkg::*;
  import csh_code_gen_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         req_valid_i,
    input  codegen_req_t req_i,
    output logic         rsp_valid_o,
    output codegen_rsp_t rsp_o,

    // configuration of the request's slot, registered with the request
    input lfsr_cfg_t                  cfg_a_i,
    input lfsr_cfg_t                  cfg_b_i,
    input seq_cfg_t                   cfg_seq_i,
    input logic      [     SEC_W-1:0] cfg_sec_i,
    input tap_cfg_t  [CODE_BANKS-1:0] cfg_tap_i,

    // configuration writes, checked against the requests in flight
    input logic  wr_valid_i,
    input slot_t wr_slot_i,

    // code RAM, read in stage 1 for the slot of stage 1, data in stage 2
    output logic        ram_rd_o,
    output slot_t       ram_slot_o,
    output code_word_t  ram_word_o,
    input  code_chips_t ram_rdata_i
);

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

  // one register of the bank as stage 2 needs it, initial states already masked
  typedef struct packed {
    logic                  galois;
    logic [LFSR_LEN_W-1:0] len_m1;
    logic [LFSR_W-1:0]     taps;
    logic [LFSR_W-1:0]     out_mask;
    logic [LFSR_W-1:0]     init0;
    logic [LFSR_W-1:0]     init1;
  } stage_lfsr_t;

  typedef struct packed {
    logic [LFSR_W-1:0] state;
    logic              out;
  } lfsr_gen_t;

  // candidate secondary index with its successor and both bits
  typedef struct packed {
    logic [SEC_IDX_W-1:0] index;
    logic [SEC_IDX_W-1:0] next;
    logic                 index_bit;
    logic                 next_bit;
  } sec_choice_t;

  typedef struct packed {
    slot_t                          slot;
    logic                           bank;
    logic                           advance;
    logic                           start;
    logic                           seed;
    logic                           memory;
    logic [CODE_BIT_W-1:0]          ahead_bit;
    logic [TAP_FRAC_W-1:0]          frac;
    chip_t [2:0]                    chips;
    lfsr_pair_t                     regs;
    stage_lfsr_t [1:0]              lfsr;
    logic                           load0;
    logic                           load1;
    logic [SEC_IDX_W-1:0]           sec_index;
    logic                           ahead_sec;
    logic                           prompt_sec;
    logic                           prompt_flip;
    logic                           boc;
    logic [TAPS-1:0][TAP_OFF_W-1:0] tap_off;
  } stage2_t;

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

  // load at chip 0 and at the segment chip, step otherwise
  function automatic lfsr_gen_t lfsr_next(stage_lfsr_t cfg, logic load0, logic load1,
                                          logic [LFSR_W-1:0] state);
    lfsr_gen_t gen;
    if (load0) begin
      gen.state = cfg.init0;
    end else if (load1) begin
      gen.state = cfg.init1;
    end else begin
      gen.state = lfsr_step(cfg.galois, cfg.len_m1, cfg.taps, state);
    end
    gen.out = ^(gen.state & cfg.out_mask);
    return gen;
  endfunction

  // b is a + 1 exactly when each bit of a ^ b is the carry into it, and that carry is taken from
  // the bit below of a and a ^ b, so no carry chain sits in front of the compare
  function automatic logic is_successor(logic [CHIP_W-1:0] a, logic [CHIP_W-1:0] b);
    logic [CHIP_W-1:0] flip;
    logic [CHIP_W-1:0] carry;
    flip  = a ^ b;
    carry = {flip[CHIP_W-2:0] & a[CHIP_W-2:0], 1'b1};
    return flip == carry;
  endfunction

  // the rotated copy of the code gives bit index + 1 without an adder in front of the lookup
  function automatic sec_choice_t sec_choice(
      logic [SEC_IDX_W-1:0] index, logic [SEC_IDX_W-1:0] sec_len_m1, logic [SEC_W-1:0] code);
    sec_choice_t             choice;
    logic        [SEC_W-1:0] code_next;
    logic                    wraps;
    code_next = {code[0], code[SEC_W-1:1]};
    wraps = index == sec_len_m1;
    choice.index = index;
    choice.next = wraps ? '0 : index + 1'b1;
    choice.index_bit = code[index];
    choice.next_bit = wraps ? code[0] : code_next[index];
    return choice;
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

  // slot state, read in stage 1 and written back at the end of stage 2

  logic       s2_valid_q;
  stage2_t    s2_q;
  logic       state_we;
  window_t    window_rdata;
  window_t    window_d;
  lfsr_pair_t regs_rdata;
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
      .waddr_i(s2_q.slot),
      .wdata_i(window_d),
      .raddr_i(req_i.slot),
      .rdata_o(window_rdata)
  );

  csh_regfile #(
      .Depth    (SLOTS),
      .Width    ($bits(lfsr_pair_t)),
      .ReadPorts(1)
  ) u_regs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (state_we),
      .waddr_i(s2_q.slot),
      .wdata_i(regs_d),
      .raddr_i(req_i.slot),
      .rdata_o(regs_rdata)
  );

  // slot state registered with the request
  window_t                     window_q;
  lfsr_pair_t                  regs_q;
  lfsr_cfg_t                   cfg_a;
  lfsr_cfg_t                   cfg_b;
  seq_cfg_t                    cfg_seq;
  logic       [     SEC_W-1:0] cfg_sec;
  tap_cfg_t   [CODE_BANKS-1:0] cfg_tap;

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      window_q <= window_rdata;
      regs_q   <= regs_rdata;
    end
  end

  assign cfg_a   = cfg_a_i;
  assign cfg_b   = cfg_b_i;
  assign cfg_seq = cfg_seq_i;
  assign cfg_sec = cfg_sec_i;
  assign cfg_tap = cfg_tap_i;

  // stage 1: chip index, period and tap offsets of the next chip

  logic                  s1_seed;
  logic     [CHIP_W-1:0] s1_ahead;
  logic                  s1_load0;
  logic                  s1_load1;
  logic                  s1_prompt_bank;
  tap_cfg_t              s1_tap;
  stage2_t               s2_d;

  assign s1_seed = s1_req_q.start | s1_req_q.reseed;

  // A seed generates chip 1 after chip 0, an advance the chip after the lane's prompt of r+1. The
  // compares and the increment all start from the registers and are selected last.
  logic              s1_single_chip;
  logic              s1_chip_last;
  logic              s1_wrap;
  logic [CHIP_W-1:0] s1_chip_inc;
  logic              s1_inc_is_seg;
  logic              s1_seg_next;

  assign s1_single_chip = cfg_seq.len_m1 == '0;
  assign s1_chip_last = s1_req_q.chip == cfg_seq.len_m1;
  assign s1_wrap = s1_seed ? s1_single_chip : s1_chip_last;
  assign s1_chip_inc = s1_req_q.chip + 1'b1;
  assign s1_ahead = s1_wrap ? '0 : s1_seed ? CHIP_W'(1) : s1_chip_inc;

  // the increment of the top chip index wraps to 0 as well
  assign s1_load0 = s1_wrap | (!s1_seed & (&s1_req_q.chip));
  assign s1_inc_is_seg = is_successor(s1_req_q.chip, cfg_seq.seg_chip);
  assign s1_seg_next = s1_seed ? cfg_seq.seg_chip == CHIP_W'(1) : s1_inc_is_seg;
  assign s1_load1 = !s1_load0 && cfg_seq.seg_en && s1_seg_next;

  // A memory code reads the word of the next chip in the slot's own RAM cycle. A seed reads word
  // 0, which holds chips 0 and 1. Bit 13 of the chip index is not part of the address, so a
  // longer code repeats the page.
  logic s1_memory;

  assign s1_memory  = cfg_seq.src == CodeMemory;
  assign ram_rd_o   = s1_valid_q && s1_memory && (s1_req_q.advance || s1_seed);
  assign ram_slot_o = s1_req_q.slot;
  assign ram_word_o = s1_ahead[CODE_BIT_W+:CODE_WORD_W];

  // Secondary index candidates: 0 for a seed or an alignment past the length, the alignment's
  // index and the window's index. Each is looked up with its successor while the chip index
  // settles.
  logic        s1_align;
  logic        s1_align_past;
  logic        s1_sec_zero;
  logic        s1_align_bit;
  sec_choice_t s1_sec_from_zero;
  sec_choice_t s1_sec_from_align;
  sec_choice_t s1_sec_from_window;
  sec_choice_t s1_sec;

  assign s1_align = s1_req_q.align && !s1_seed;
  assign s1_align_past = s1_req_q.sec_index > cfg_seq.sec_len_m1;
  assign s1_sec_from_zero = sec_choice('0, cfg_seq.sec_len_m1, cfg_sec);
  assign s1_sec_from_align = sec_choice(s1_req_q.sec_index, cfg_seq.sec_len_m1, cfg_sec);
  assign s1_sec_from_window = sec_choice(window_q.sec_index, cfg_seq.sec_len_m1, cfg_sec);

  // a seed restarts the secondary index, so it wins over an alignment of the same epoch
  assign s1_sec_zero = s1_seed | (s1_req_q.align & s1_align_past);
  assign s1_sec = s1_sec_zero ? s1_sec_from_zero :
      s1_req_q.align ? s1_sec_from_align : s1_sec_from_window;
  assign s1_align_bit = s1_align_past ? s1_sec_from_zero.index_bit : s1_sec_from_align.index_bit;

  // tap offsets are those of the bank of chip n
  assign s1_prompt_bank = window_q.chips[ChipPrompt].bank;
  assign s1_tap = cfg_tap[s1_prompt_bank];

  always_comb begin
    s2_d.slot = s1_req_q.slot;
    s2_d.bank = s1_req_q.bank;
    s2_d.advance = s1_req_q.advance;
    s2_d.start = s1_req_q.start;
    s2_d.seed = s1_seed;
    s2_d.memory = s1_memory;
    s2_d.ahead_bit = s1_ahead[CODE_BIT_W-1:0];
    s2_d.frac = s1_req_q.frac;
    s2_d.chips = window_q.chips;
    s2_d.regs = regs_q;
    s2_d.lfsr[0].galois = cfg_a.galois;
    s2_d.lfsr[0].len_m1 = cfg_a.len_m1;
    s2_d.lfsr[0].taps = cfg_a.taps;
    s2_d.lfsr[0].out_mask = cfg_a.out_mask;
    s2_d.lfsr[0].init0 = cfg_a.init0 & stage_mask(cfg_a.len_m1);
    s2_d.lfsr[0].init1 = cfg_a.init1 & stage_mask(cfg_a.len_m1);
    s2_d.lfsr[1].galois = cfg_b.galois;
    s2_d.lfsr[1].len_m1 = cfg_b.len_m1;
    s2_d.lfsr[1].taps = cfg_b.taps;
    s2_d.lfsr[1].out_mask = cfg_b.out_mask;
    s2_d.lfsr[1].init0 = cfg_b.init0 & stage_mask(cfg_b.len_m1);
    s2_d.lfsr[1].init1 = cfg_b.init1 & stage_mask(cfg_b.len_m1);
    s2_d.load0 = s1_load0;
    s2_d.load1 = s1_load1;
    s2_d.sec_index = s1_load0 ? s1_sec.next : s1_sec.index;
    s2_d.ahead_sec = cfg_seq.sec_en & (s1_load0 ? s1_sec.next_bit : s1_sec.index_bit);
    s2_d.prompt_sec = cfg_seq.sec_en & cfg_sec[0];
    // chip 0 was generated a chip early under the old index, so its secondary bit is swapped
    s2_d.prompt_flip = cfg_seq.sec_en & s1_align & (s1_sec_from_window.index_bit ^ s1_align_bit);
    s2_d.boc = s1_tap.boc;
    for (int k = 0; k < TAPS; k++) begin
      s2_d.tap_off[k] = clamp_offset(s1_tap.tap_off[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_q <= s2_d;
    end
  end

  // stage 2: next lookahead chip and state write-back

  lfsr_pair_t s2_init;
  lfsr_pair_t s2_base;
  lfsr_gen_t  s2_next_a;
  lfsr_gen_t  s2_next_b;
  chip_t      s2_seed_prompt;
  chip_t      s2_new_ahead;

  assign s2_init.a = s2_q.lfsr[0].init0;
  assign s2_init.b = s2_q.lfsr[1].init0;

  // a seed steps from chip 0, whose registers are init0
  assign s2_base   = s2_q.seed ? s2_init : s2_q.regs;
  assign s2_next_a = lfsr_next(s2_q.lfsr[0], s2_q.load0, s2_q.load1, s2_base.a);
  assign s2_next_b = lfsr_next(s2_q.lfsr[1], s2_q.load0, s2_q.load1, s2_base.b);

  // chip values from the registers or from the word read in stage 1
  logic s2_seed_chip;
  logic s2_ahead_chip;

  assign s2_seed_chip = s2_q.memory ? ram_rdata_i[0] :
      ^(s2_init.a & s2_q.lfsr[0].out_mask) ^ ^(s2_init.b & s2_q.lfsr[1].out_mask);
  assign s2_ahead_chip = s2_q.memory ? ram_rdata_i[s2_q.ahead_bit] : s2_next_a.out ^ s2_next_b.out;

  assign s2_seed_prompt.known = 1'b1;
  assign s2_seed_prompt.bank = s2_q.bank;
  assign s2_seed_prompt.value = s2_seed_chip ^ s2_q.prompt_sec;

  // an advance keeps a never seeded slot unknown
  assign s2_new_ahead.known = s2_q.seed | s2_q.chips[ChipAhead].known;
  assign s2_new_ahead.bank = s2_q.bank;
  assign s2_new_ahead.value = s2_ahead_chip ^ s2_q.ahead_sec;

  always_comb begin
    window_d.chips = s2_q.chips;
    window_d.sec_index = s2_q.sec_index;
    regs_d.a = s2_next_a.state;
    regs_d.b = s2_next_b.state;
    if (s2_q.seed) begin
      window_d.chips[ChipBehind] = s2_q.chips[ChipPrompt];
      if (s2_q.start) begin
        window_d.chips[ChipBehind].known = 1'b0;
      end
      window_d.chips[ChipPrompt] = s2_seed_prompt;
    end else begin
      window_d.chips[ChipBehind] = s2_q.chips[ChipPrompt];
      window_d.chips[ChipPrompt] = s2_q.chips[ChipAhead];
      window_d.chips[ChipPrompt].value = s2_q.chips[ChipAhead].value ^ s2_q.prompt_flip;
    end
    window_d.chips[ChipAhead] = s2_new_ahead;
  end

  assign state_we = s2_valid_q & (s2_q.advance | s2_q.seed);

  // stage 2: taps of sample r from the window before the update

  tap_val_t [TAPS-1:0] taps;
  logic                prompt_bank;

  assign prompt_bank = s2_q.chips[ChipPrompt].bank;

  always_comb begin
    for (int k = 0; k < TAPS; k++) begin
      logic signed [TAP_SUM_W-1:0] sum;
      chip_t                       chip;
      sum = $signed(TAP_SUM_W'(s2_q.frac)) + TAP_SUM_W'($signed(s2_q.tap_off[k]));
      if (sum[TAP_SUM_W-1]) begin
        chip = s2_q.chips[ChipBehind];
      end else if (sum[TAP_FRAC_W]) begin
        chip = s2_q.chips[ChipAhead];
      end else begin
        chip = s2_q.chips[ChipPrompt];
      end
      taps[k].on  = chip.known & (chip.bank == prompt_bank);
      taps[k].neg = taps[k].on & (chip.value ^ (s2_q.boc & sum[TAP_FRAC_W-1]));
    end
  end

  // response register

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
    end else begin
      rsp_valid_o <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      rsp_o.slot <= s2_q.slot;
      rsp_o.taps <= taps;
    end
  end

  // assertions

  `CSH_ASSERT_STATIC(LatencyIsThree, CODEGEN_LAT == 3)
  `CSH_ASSERT_STATIC(SecondaryIndexCoversCode, (1 << SEC_IDX_W) == SEC_W)
  `CSH_ASSERT_STATIC(OffsetFitsSum, TAP_FRAC_W + 2 <= TAP_SUM_W)

  `CSH_ASSERT_KNOWN(RspValidKnown, rsp_valid_o, clk_i, rst_ni)
  `CSH_ASSERT(RspKnown, rsp_valid_o |-> !$isunknown(rsp_o), clk_i, rst_ni)

  `CSH_ASSERT(ReqSlotInRange, req_valid_i |-> 32'(req_i.slot) < SLOTS, clk_i, rst_ni)

`ifdef CSH_SVA_ON
  // the state is read in the request cycle and written back at the edge that ends stage 2, two
  // cycles after the request, so the next request of the slot, a round later, reads its own write
  localparam int unsigned READ_TO_WRITE = 2;

  `CSH_ASSERT_STATIC(WriteBackInsideRound, READ_TO_WRITE < SLOTS)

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

  // the state written back is that of the slot requested READ_TO_WRITE cycles before
  `CSH_ASSERT(
      WriteBackOwnSlot,
      state_we |-> s2_valid_q && sva_seen_valid_q[READ_TO_WRITE-1] && s2_q.slot == sva_seen_slot_q[READ_TO_WRITE-1],
      clk_i, rst_ni)
`endif

  // a bank is written only while no request of its slot is between request and bank read
  `CSH_ASSERT_NEVER(
      WriteToSlotInFlight,
      wr_valid_i && ((req_valid_i && req_i.slot == wr_slot_i) || (s1_valid_q && s1_req_q.slot == wr_slot_i)),
      clk_i, rst_ni)

  // request flags
  `CSH_ASSERT(SeedAtEpoch,
              req_valid_i && (req_i.start || req_i.reseed) |-> req_i.advance && req_i.epoch, clk_i,
              rst_ni)
  `CSH_ASSERT(EpochOnAdvance, req_valid_i && req_i.epoch |-> req_i.advance, clk_i, rst_ni)
  `CSH_ASSERT(AlignAtEpoch, req_valid_i && req_i.align |-> req_i.epoch, clk_i, rst_ni)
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
      state_we && s2_q.seed |-> window_d.chips[ChipPrompt].known && window_d.chips[ChipAhead].known && window_d.chips[ChipPrompt].bank == s2_q.bank && window_d.chips[ChipAhead].bank == s2_q.bank,
      clk_i, rst_ni)
  `CSH_ASSERT(
      ReseedKeepsOldChip,
      state_we && s2_q.seed && !s2_q.start |-> window_d.chips[ChipBehind] == s2_q.chips[ChipPrompt],
      clk_i, rst_ni)

  `CSH_COVER(CoverStart, s2_valid_q && s2_q.start, clk_i, rst_ni)
  `CSH_COVER(CoverReseed, s2_valid_q && s2_q.seed && !s2_q.start, clk_i, rst_ni)
  `CSH_COVER(CoverAlignFlip, s2_valid_q && s2_q.prompt_flip, clk_i, rst_ni)
  `CSH_COVER(
      CoverSegmentAtWrap,
      s1_valid_q && s1_req_q.advance && cfg_seq.seg_en && s1_ahead == cfg_seq.seg_chip && s1_ahead == cfg_seq.len_m1,
      clk_i, rst_ni)

endmodule
