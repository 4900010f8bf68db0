`include "csh_assert.svh"

module csh_band_if
  import csh_pkg::*;
  import csh_band_if_pkg::*;
#(
    parameter int unsigned BandIndex     = 0,
    parameter bit          HasMitigation = 1'b0
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      band_clk_i,
    input  logic                      band_rst_ni,
    input  logic                      band_valid_i,
    input  logic        [        7:0] band_i_i,
    input  logic        [        7:0] band_q_i,
    output logic        [        5:0] band_agc_o,
    input  round_t                    round_i,
    input  reg_req_t                  reg_req_i,
    output reg_rsp_t                  reg_rsp_o,
    output sample8_t                  mit_sample_o,
    output logic        [       23:0] requant_o,
    input  agc_sample_t               mit_agc_i,
    output logic                      seed_valid_o,
    output logic        [FLOOR_W-1:0] seed_o,
    output sample3_t                  sample_o,
    output logic                      fault_o,
    output logic                      lockout_o
);

  localparam int unsigned Depth = 16;
  localparam int unsigned PtrW = $clog2(Depth) + 1;
  localparam int unsigned TagW = 16;
  // the high part of the tag is only used for the shift of a recentring
  localparam int unsigned TagHighW = INDEX_W - TagW;
  localparam int unsigned DropW = 4;
  localparam int unsigned EntryW = INDEX_W + 16;
  localparam logic [PtrW-1:0] HalfLevel = PtrW'(Depth / 2);
  // the write side sees pops a few band clocks late and drops from about 14 entries on, 15 with
  // the head register
  localparam logic [PtrW-1:0] TopLevel = PtrW'(Depth - 4);
  localparam int unsigned HalfIndexW = INDEX_W / 2;
  localparam int unsigned ThirdW = INDEX_W / 3;
  localparam slot_t LastSlot = slot_t'(SLOTS - 1);
  // rounds between this unit's round output and the lanes, the rest of BAND_LATENCY
  localparam int unsigned PadRounds = BAND_LATENCY - 1;

  typedef enum logic {
    StWait = 1'b0,
    StRun  = 1'b1
  } read_state_e;

  typedef struct packed {
    logic reset;
    logic recentre;
    logic missing;
    logic overflow;
    logic underflow;
  } fault_cause_t;

  typedef struct packed {
    logic [TagHighW-1:0] tag_high;
    logic [TagW-1:0]     tag;
    logic [7:0]          i;
    logic [7:0]          q;
  } entry_t;

  // {sign, count of thresholds at or below |x|}
  function automatic logic [2:0] requantize(logic [7:0] x, logic [23:0] thresholds);
    logic [7:0] mag;
    logic [1:0] level;
    mag = magnitude(x);
    level = 2'(mag >= thresholds[7:0]) + 2'(mag >= thresholds[15:8]) + 2'(mag >= thresholds[23:16]);
    return {x[7], level};
  endfunction

  // sign of tag - reference in 16 bits; the high half is subtracted with and without the borrow
  // while the low half settles, because the compare sits behind the fifo's read mux
  function automatic logic tag_behind(logic [TagW-1:0] tag, logic [TagW-1:0] reference);
    localparam int unsigned HalfW = TagW / 2;
    logic [  HalfW:0] low;
    logic [HalfW-1:0] high;
    logic [HalfW-1:0] high_borrowed;
    low = {1'b0, tag[HalfW-1:0]} - {1'b0, reference[HalfW-1:0]};
    high = tag[TagW-1:HalfW] - reference[TagW-1:HalfW];
    high_borrowed = tag[TagW-1:HalfW] + ~reference[TagW-1:HalfW];
    return low[HalfW] ? high_borrowed[HalfW-1] : high[HalfW-1];
  endfunction

  // the sum in INDEX_W + 1 bits is in range when its bits above the slip's sign agree
  function automatic logic [SLIP_W:0] add_saturated(logic [SLIP_W-1:0] sum,
                                                    logic [INDEX_W-1:0] step);
    logic [INDEX_W:0] wide;
    logic             fits;
    wide = {{(INDEX_W + 1 - SLIP_W) {sum[SLIP_W-1]}}, sum} + {step[INDEX_W-1], step};
    fits = wide[INDEX_W:SLIP_W-1] == '0 || wide[INDEX_W:SLIP_W-1] == '1;
    if (!fits) begin
      return {1'b1, wide[INDEX_W] ? {1'b1, {(SLIP_W - 1) {1'b0}}} : {1'b0, {(SLIP_W - 1) {1'b1}}}};
    end
    return {1'b0, wide[SLIP_W-1:0]};
  endfunction

  // band domain: tag counts every band clock edge
  logic               band_rst_n;
  logic [INDEX_W-1:0] tag_q;

  csh_rst_sync u_band_rst_sync (
      .clk_i (band_clk_i),
      .rst_ni(band_rst_ni),
      .rst_no(band_rst_n)
  );

  always_ff @(posedge band_clk_i or negedge band_rst_n) begin
    if (!band_rst_n) begin
      tag_q <= '0;
    end else begin
      tag_q <= tag_q + INDEX_W'(1);
    end
  end

  // sample fifo
  entry_t             wr_entry;
  logic               wr_full;
  logic               wr_drop;
  logic               wr_in_reset;
  logic               rd_pop;
  entry_t             rd_entry;
  logic               rd_gap;
  logic   [DropW-1:0] rd_drop_count;
  logic               rd_empty;
  logic   [ PtrW-1:0] rd_level;
  logic               rd_in_reset;

  assign wr_entry = '{
          tag_high: tag_q[INDEX_W-1:TagW],
          tag: tag_q[TagW-1:0],
          i: band_i_i,
          q: band_q_i
      };

  csh_async_fifo #(
      .Width(EntryW),
      .Depth(Depth),
      .DropW(DropW)
  ) u_fifo (
      .wr_clk_i       (band_clk_i),
      .wr_rst_ni      (band_rst_ni),
      .wr_valid_i     (band_valid_i),
      .wr_data_i      (wr_entry),
      .wr_full_o      (wr_full),
      .wr_drop_o      (wr_drop),
      .wr_in_reset_o  (wr_in_reset),
      .rd_clk_i       (clk_i),
      .rd_rst_ni      (rst_ni),
      .rd_pop_i       (rd_pop),
      .rd_data_o      (rd_entry),
      .rd_gap_o       (rd_gap),
      .rd_drop_count_o(rd_drop_count),
      .rd_empty_o     (rd_empty),
      .rd_level_o     (rd_level),
      .rd_in_reset_o  (rd_in_reset)
  );

  // write-side flags are only observed by assertions
  logic unused_wr_flags;
  assign unused_wr_flags = wr_full ^ wr_drop ^ wr_in_reset;

  // host registers
  logic         [        23:0] requant;
  logic         [WINDOW_W-1:0] window_m1;
  logic         [ LIMIT_W-1:0] limit;
  logic                        window_write;
  logic                        stat_read;

  // read side: each round takes the entry whose tag it expects
  read_state_e                 state_q;
  logic                        recentre_q;
  logic                        flush_q;
  logic                        in_fault_q;
  logic                        round_start;
  logic                        last_slot;
  logic                        live_q;
  logic                        in_reset_q;
  logic                        reset_event;
  logic                        reset_pending_q;
  logic         [    TagW-1:0] expect_tag_q;
  logic         [TagHighW-1:0] expect_high_q;
  logic                        expect_carry_q;
  logic                        at_top;
  logic                        at_half;
  logic                        above_half;
  logic                        at_bottom;
  logic         [ LIMIT_W-1:0] top_count_q;
  logic         [ LIMIT_W-1:0] bottom_count_q;
  logic                        top_due;
  logic                        bottom_due;
  logic                        discard;
  logic                        take_head;
  logic                        take_fifo;
  logic                        take;
  logic                        load;
  fault_cause_t                cause;

  // head register: the oldest entry seen, with its compare against the expected tag kept current
  entry_t                      head_q;
  logic                        head_gap_q;
  logic                        head_valid_q;
  logic                        head_behind_q;
  logic                        head_behind_d;
  logic                        head_valid;
  logic                        head_behind;
  logic                        head_equal;
  logic         [    TagW-1:0] head_next_tag;
  logic                        head_leaves;

  // first entry of the fifo, behind the head register
  logic                        fifo_shown;
  logic                        fifo_equal;
  logic                        fifo_behind;
  logic                        look_fifo;
  logic                        first_found;
  logic                        first_gap;
  logic         [    PtrW-1:0] seen_level;

  // the index and epoch flag are not needed here
  logic                        unused_round;
  assign unused_round  = ^{round_i.index, round_i.meas_epoch};

  assign round_start   = round_i.start;
  assign last_slot     = round_i.slot == LastSlot;
  assign reset_event   = live_q & rd_in_reset & ~in_reset_q;

  // Only equality with the expected tag decides a delivery, because the full compare of the
  // fifo's entry sits behind its read mux. The head register carries its compare with it.
  assign head_valid    = head_valid_q && !rd_in_reset;
  assign head_behind   = head_valid && head_behind_q;
  assign head_equal    = head_valid && head_q.tag == expect_tag_q;
  assign head_next_tag = head_q.tag + TagW'(1);
  assign fifo_shown    = !rd_empty;
  assign fifo_equal    = fifo_shown && rd_entry.tag == expect_tag_q;
  assign fifo_behind   = tag_behind(rd_entry.tag, expect_tag_q);
  assign look_fifo     = !head_valid || head_behind;
  assign seen_level    = rd_level + PtrW'(head_valid);

  // first entry of the round that is not behind
  assign first_found   = (head_valid && !head_behind) || (look_fifo && fifo_shown && !fifo_behind);
  assign first_gap     = head_valid && !head_behind ? head_gap_q : rd_gap;

  // levels against the fifo's own count, to keep the adder of seen_level off the pop
  assign at_top        = head_valid ? rd_level >= TopLevel - PtrW'(1) : rd_level >= TopLevel;
  assign at_half       = head_valid ? rd_level >= HalfLevel - PtrW'(1) : rd_level >= HalfLevel;
  assign above_half    = head_valid ? rd_level >= HalfLevel : rd_level > HalfLevel;
  assign at_bottom     = !first_found;
  assign top_due       = at_top && top_count_q >= limit;
  assign bottom_due    = at_bottom && bottom_count_q >= limit;

  always_comb begin
    cause     = '0;
    take_head = 1'b0;
    take_fifo = 1'b0;
    discard   = 1'b0;
    if (round_start) begin
      if (reset_pending_q || reset_event) begin
        cause.reset = 1'b1;
      end else if (state_q == StRun) begin
        discard = head_behind;
        if (head_equal && !top_due) begin
          take_head = 1'b1;
        end else if (look_fifo && fifo_equal && !top_due) begin
          take_fifo = 1'b1;
        end else if (top_due || bottom_due) begin
          cause.recentre = 1'b1;
        end else if (!in_fault_q) begin
          if (at_bottom) begin
            cause.underflow = 1'b1;
          end else if (first_gap) begin
            cause.overflow = 1'b1;
          end else begin
            cause.missing = 1'b1;
          end
        end
      end else if (flush_q) begin
        discard = head_valid;
      end else if (head_valid && at_half) begin
        take_head = 1'b1;
      end
    end else if (state_q == StWait) begin
      discard = head_valid && (flush_q || above_half);
    end else begin
      discard = head_behind;
    end
  end

  // F is delivered only when the register is empty or gives up R, that is when F would move in
  // anyway, so the pop is decided without the entry read. The register takes F on every pop,
  // and after a delivery from the fifo it is empty, so that copy is never read.
  assign take        = take_head | take_fifo;
  assign head_leaves = take_head | discard;
  assign rd_pop      = fifo_shown && (!head_valid || head_leaves);
  assign load        = rd_pop && !take_fifo;

  // compare of the entry that the head register holds in the next cycle
  always_comb begin
    head_behind_d = head_behind_q;
    if (load) begin
      if (!round_start) begin
        head_behind_d = fifo_behind;
      end else if (take_head && state_q == StWait) begin
        head_behind_d = tag_behind(rd_entry.tag, head_next_tag);
      end else begin
        head_behind_d = fifo_behind || fifo_equal;
      end
    end else if (round_start) begin
      head_behind_d = head_behind_q || head_equal;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      head_gap_q    <= 1'b0;
      head_valid_q  <= 1'b0;
      head_behind_q <= 1'b0;
    end else begin
      head_valid_q  <= load || (head_valid && !head_leaves);
      head_behind_q <= head_behind_d;
      if (rd_pop) begin
        head_q     <= rd_entry;
        head_gap_q <= rd_gap;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= StWait;
      recentre_q      <= 1'b0;
      flush_q         <= 1'b0;
      in_fault_q      <= 1'b1;
      live_q          <= 1'b0;
      in_reset_q      <= 1'b1;
      reset_pending_q <= 1'b0;
      expect_tag_q    <= '0;
      expect_high_q   <= '0;
      expect_carry_q  <= 1'b0;
      top_count_q     <= '0;
      bottom_count_q  <= '0;
    end else begin
      in_reset_q <= rd_in_reset;
      if (!rd_in_reset) begin
        live_q <= 1'b1;
      end

      if (round_start) begin
        reset_pending_q <= 1'b0;
      end else if (reset_event) begin
        reset_pending_q <= 1'b1;
      end

      // a recentring empties the fifo once, so that the samples dropped while the band waited
      // at the top are not left behind as a gap
      if (round_start && cause.recentre) begin
        flush_q <= 1'b1;
      end else if ((!head_valid && rd_empty) || (round_start && cause.reset)) begin
        flush_q <= 1'b0;
      end

      // The carry into the upper tag is added in the cycle after the round start, so the take
      // of Wait only selects registers. Only a round start reads the upper tag, and round
      // starts are a round apart.
      if (round_start) begin
        if (take_head && state_q == StWait) begin
          expect_high_q  <= head_q.tag_high;
          expect_carry_q <= head_q.tag == '1;
        end else begin
          expect_carry_q <= expect_tag_q == '1;
        end
      end else begin
        expect_high_q  <= expect_high_q + TagHighW'(expect_carry_q);
        expect_carry_q <= 1'b0;
      end

      if (round_start) begin
        in_fault_q   <= !take;
        expect_tag_q <= take_head && state_q == StWait ? head_next_tag : expect_tag_q + TagW'(1);
        if (cause.reset || cause.recentre) begin
          state_q    <= StWait;
          recentre_q <= cause.recentre;
        end else if (take) begin
          state_q <= StRun;
        end

        if (state_q != StRun || cause.reset || cause.recentre) begin
          top_count_q    <= '0;
          bottom_count_q <= '0;
        end else begin
          top_count_q    <= at_top ? top_count_q + LIMIT_W'(1) : '0;
          bottom_count_q <= at_bottom ? bottom_count_q + LIMIT_W'(1) : '0;
        end
      end
    end
  end

  // START_INDEX: set by the first sample after a start, moved by every recentring
  logic                    seed_q;
  logic                    seed_add_q;
  logic   [  HalfIndexW:0] seed_low_q;
  logic   [HalfIndexW-1:0] seed_high_q;
  logic                    count_q;
  logic                    shift_valid_q;
  logic   [   INDEX_W-1:0] shift_q;
  logic                    move_valid_q;
  index_t                  move_q;
  logic                    sum_valid_q;
  logic   [      ThirdW:0] sum_low_q;
  logic   [      ThirdW:0] sum_mid_q;
  logic   [    ThirdW-1:0] sum_high_q;
  logic                    carry_mid;
  logic                    carry_high;
  index_t                  start_index_q;
  logic   [    SLIP_W-1:0] slip_q;
  logic                    slip_saturated_q;
  logic   [      SLIP_W:0] slip_next;

  assign slip_next  = add_saturated(slip_q, shift_q);
  assign carry_mid  = sum_low_q[ThirdW];
  assign carry_high = sum_mid_q[ThirdW] || (&sum_mid_q[ThirdW-1:0] && carry_mid);

  // the shift is registered, negated and added in three parts before it is
  // applied, to keep the tag compare and a 48-bit carry out of one cycle; the carries of the
  // parts are resolved in the cycle that applies the sum. the first index is the round index
  // plus the rest of the band latency, added in two halves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_q           <= 1'b0;
      seed_add_q       <= 1'b0;
      seed_low_q       <= '0;
      seed_high_q      <= '0;
      shift_valid_q    <= 1'b0;
      shift_q          <= '0;
      move_valid_q     <= 1'b0;
      move_q           <= '0;
      sum_valid_q      <= 1'b0;
      sum_low_q        <= '0;
      sum_mid_q        <= '0;
      sum_high_q       <= '0;
      start_index_q    <= '0;
      slip_q           <= '0;
      slip_saturated_q <= 1'b0;
    end else begin
      shift_valid_q <= round_start && take && state_q == StWait && recentre_q;
      shift_q       <= {head_q.tag_high, head_q.tag} - {expect_high_q, expect_tag_q};
      seed_add_q    <= round_start && seed_q;
      if (round_start) begin
        seed_q <= take && state_q == StWait && !recentre_q;
        if (seed_q) begin
          seed_low_q  <= {1'b0, round_i.index[HalfIndexW-1:0]} + (HalfIndexW + 1)'(PadRounds);
          seed_high_q <= round_i.index[INDEX_W-1:HalfIndexW];
        end
      end
      if (seed_add_q) begin
        start_index_q <= {
          seed_high_q + HalfIndexW'(seed_low_q[HalfIndexW]), seed_low_q[HalfIndexW-1:0]
        };
      end
      move_valid_q <= shift_valid_q;
      move_q       <= index_t'(-shift_q);
      if (shift_valid_q) begin
        slip_q <= slip_next[SLIP_W-1:0];
        slip_saturated_q <= slip_saturated_q | slip_next[SLIP_W];
      end
      sum_valid_q <= move_valid_q;
      sum_low_q   <= {1'b0, start_index_q[ThirdW-1:0]} + {1'b0, move_q[ThirdW-1:0]};
      sum_mid_q   <= {1'b0, start_index_q[ThirdW+:ThirdW]} + {1'b0, move_q[ThirdW+:ThirdW]};
      sum_high_q  <= start_index_q[INDEX_W-1:2*ThirdW] + move_q[INDEX_W-1:2*ThirdW];
      if (sum_valid_q) begin
        start_index_q <= {
          sum_high_q + ThirdW'(carry_high),
          sum_mid_q[ThirdW-1:0] + ThirdW'(carry_mid),
          sum_low_q[ThirdW-1:0]
        };
      end
    end
  end
  // stage a, captured at the round start

  iq_t                      ent_q;
  logic                     ent_valid_q;
  fault_cause_t             ent_cause_q;
  logic                     ent_gap_q;
  logic         [DropW-1:0] ent_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= 1'b0;
      ent_q       <= '0;
      ent_valid_q <= 1'b0;
      ent_cause_q <= '0;
      ent_gap_q   <= 1'b0;
      ent_drop_q  <= '0;
    end else begin
      count_q <= round_start;
      if (round_start) begin
        if (take_fifo) begin
          ent_q <= '{i: rd_entry.i, q: rd_entry.q};
        end else begin
          ent_q <= take_head ? '{i: head_q.i, q: head_q.q} : '0;
        end
        ent_valid_q <= take;
        ent_cause_q <= cause;
      end
      ent_gap_q  <= rd_pop & rd_gap;
      ent_drop_q <= rd_pop ? rd_drop_count : '0;
    end
  end

  // 8-bit sample of the round for mitigation, held from slot 1 to slot 0
  assign mit_sample_o = '{valid: ent_valid_q, iq: ent_q};
  assign requant_o    = requant;

  // fault flag of every round, delayed with the samples
  logic [PadRounds-1:0] fault_pad_q;
  logic                 fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_pad_q <= '0;
      fault_q     <= 1'b0;
    end else begin
      fault_q <= last_slot && fault_pad_q[PadRounds-1];
      if (last_slot) begin
        fault_pad_q <= {fault_pad_q[PadRounds-2:0], ent_cause_q != '0};
      end
    end
  end

  assign fault_o = fault_q;

  if (HasMitigation) begin : g_no_pad
    assign sample_o = '0;
  end else begin : g_pad
    // stage b: requantize
    logic [2:0] code_i_q;
    logic [2:0] code_q_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        code_i_q <= '0;
        code_q_q <= '0;
      end else begin
        if (round_i.slot == slot_t'(1)) begin
          code_i_q <= requantize(ent_q.i, requant);
          code_q_q <= requantize(ent_q.q, requant);
        end
      end
    end

    // padding to the latency of the mitigated bands, output changes only into slot 0
    sample3_t [PadRounds:0] pad_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pad_q <= '0;
      end else if (last_slot) begin
        pad_q[0].valid     <= ent_valid_q;
        pad_q[0].blanked   <= 1'b0;
        pad_q[0].i         <= ent_valid_q ? code_i_q : '0;
        pad_q[0].q         <= ent_valid_q ? code_q_q : '0;
        pad_q[PadRounds:1] <= pad_q[PadRounds-1:0];
      end
    end

    assign sample_o = pad_q[PadRounds];

    `CSH_ASSERT(SampleChangesAtStart, !round_i.start |-> $stable(sample_o), clk_i, rst_ni)
    `CSH_ASSERT(FaultGivesInvalid, fault_o |-> !sample_o.valid, clk_i, rst_ni)
  end

  // fault and drop counters
  logic [31:0] fault_count_q;
  logic [ 7:0] underflow_count_q;
  logic [ 7:0] overflow_count_q;
  logic [ 7:0] missing_count_q;
  logic [ 7:0] reset_count_q;
  logic [31:0] drop_count_q;
  logic [ 7:0] recentre_count_q;

  // counted in the cycle after the round start, from the registered cause
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_count_q     <= '0;
      underflow_count_q <= '0;
      overflow_count_q  <= '0;
      missing_count_q   <= '0;
      reset_count_q     <= '0;
      drop_count_q      <= '0;
      recentre_count_q  <= '0;
    end else begin
      if (count_q && ent_cause_q != '0) begin
        fault_count_q     <= fault_count_q + 32'd1;
        underflow_count_q <= underflow_count_q + 8'(ent_cause_q.underflow);
        overflow_count_q  <= overflow_count_q + 8'(ent_cause_q.overflow);
        missing_count_q   <= missing_count_q + 8'(ent_cause_q.missing);
        reset_count_q     <= reset_count_q + 8'(ent_cause_q.reset);
        recentre_count_q  <= recentre_count_q + 8'(ent_cause_q.recentre);
      end
      if (ent_gap_q) begin
        drop_count_q <= drop_count_q + 32'(ent_drop_q);
      end
    end
  end

  // power statistics over a window of valid samples
  logic [          31:0] stat_seq;
  logic [ MAG_SUM_W-1:0] stat_mag;
  logic [ POW_SUM_W-1:0] stat_pow;
  logic [FULL_SUM_W-1:0] stat_full;

  csh_band_stats u_stats (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_i        (round_i.slot == slot_t'(1)),
      .sample_i      (ent_q),
      .sample_valid_i(ent_valid_q),
      .window_m1_i   (window_m1),
      .restart_i     (window_write),
      .snapshot_i    (stat_read),
      .seq_o         (stat_seq),
      .mag_o         (stat_mag),
      .pow_o         (stat_pow),
      .full_o        (stat_full)
  );

  // agc loop on the samples of the band's own statistic point
  agc_sample_t                 agc_sample;
  agc_cfg_t                    agc_cfg;
  logic                        agc_restart;
  logic                        agc_word_wr;
  logic        [    AGC_W-1:0] agc_word_wdata;
  logic        [    AGC_W-1:0] agc_word;
  logic                        agc_changed;
  logic        [AGC_ACC_W-1:0] agc_acc;
  logic                        lockout;
  logic        [         31:0] lockout_count_q;

  if (HasMitigation) begin : g_mit_agc
    assign agc_sample = mit_agc_i;
  end else begin : g_own_agc
    assign agc_sample = '{valid: ent_valid_q, pulse: 1'b0, iq: ent_q};

    logic unused_mit_agc;
    assign unused_mit_agc = ^mit_agc_i;
  end

  csh_band_agc u_agc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slot_i        (round_i.slot),
      .sample_i      (agc_sample),
      .cfg_i         (agc_cfg),
      .restart_i     (agc_restart),
      .word_wr_i     (agc_word_wr),
      .word_wdata_i  (agc_word_wdata),
      .word_o        (agc_word),
      .word_changed_o(agc_changed),
      .acc_o         (agc_acc),
      .seed_valid_o  (seed_valid_o),
      .seed_o        (seed_o),
      .lockout_o     (lockout)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lockout_count_q <= '0;
    end else if (lockout) begin
      lockout_count_q <= lockout_count_q + 32'd1;
    end
  end

  assign lockout_o = lockout;

  // register block and the agc crossing
  csh_band_regs #(
      .BandIndex(BandIndex),
      .LevelW   (PtrW)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .band_clk_i       (band_clk_i),
      .band_rst_ni      (band_rst_ni),
      .band_agc_o       (band_agc_o),
      .reg_req_i        (reg_req_i),
      .reg_rsp_o        (reg_rsp_o),
      .requant_o        (requant),
      .agc_cfg_o        (agc_cfg),
      .agc_restart_o    (agc_restart),
      .agc_word_wr_o    (agc_word_wr),
      .agc_word_wdata_o (agc_word_wdata),
      .agc_word_i       (agc_word),
      .agc_changed_i    (agc_changed),
      .agc_acc_i        (agc_acc),
      .lockout_count_i  (lockout_count_q),
      .window_m1_o      (window_m1),
      .limit_o          (limit),
      .window_write_o   (window_write),
      .stat_read_o      (stat_read),
      .running_i        (state_q == StRun),
      .in_reset_i       (rd_in_reset),
      .level_i          (seen_level),
      .fault_count_i    (fault_count_q),
      .underflow_count_i(underflow_count_q),
      .overflow_count_i (overflow_count_q),
      .missing_count_i  (missing_count_q),
      .reset_count_i    (reset_count_q),
      .recentre_count_i (recentre_count_q),
      .drop_count_i     (drop_count_q),
      .stat_seq_i       (stat_seq),
      .stat_mag_i       (stat_mag),
      .stat_pow_i       (stat_pow),
      .stat_full_i      (stat_full),
      .start_index_i    (start_index_q),
      .slip_i           (slip_q),
      .slip_saturated_i (slip_saturated_q)
  );

  `CSH_ASSERT_STATIC(BandInRange, BandIndex < MAX_BANDS)
  `CSH_ASSERT_STATIC(TagOutlastsFifo, (1 << TagW) >= 2 * Depth)
  `CSH_ASSERT(RunDiscardsOnlyBehind, state_q == StRun && discard |-> head_behind, clk_i, rst_ni)
  `CSH_ASSERT(DeliverOnlyAtStart, take |-> round_start, clk_i, rst_ni)
  `CSH_ASSERT(DeliverOnExpectedTag,
              take && state_q == StRun |-> take_head ? head_equal : look_fifo && fifo_equal, clk_i,
              rst_ni)
  `CSH_ASSERT(HeadCompareCurrent,
              head_valid |-> head_behind_q == tag_behind(head_q.tag, expect_tag_q), clk_i, rst_ni)
  `CSH_ASSERT(PopCoversFifoTake, take_fifo |-> rd_pop, clk_i, rst_ni)
  // the sampled reset keeps the attempt that starts on the release edge out, because the
  // flops leave reset only one edge later
  `CSH_ASSERT(ExpectAdvancesEveryRound, rst_ni && round_start && !take |=> expect_tag_q == $past
                                        (expect_tag_q) + TagW'(1), clk_i, rst_ni)
  `CSH_ASSERT(RoundStartsApart, rst_ni && round_start |=> !round_start, clk_i, rst_ni)
  `CSH_ASSERT(NoPopWhenEmpty, rd_pop |-> !rd_empty, clk_i, rst_ni)
  `CSH_ASSERT(FaultAtStart, fault_o |-> round_i.start, clk_i, rst_ni)
  `CSH_ASSERT(OneCausePerEvent, $onehot0(cause), clk_i, rst_ni)
  `CSH_ASSERT(CauseOnlyAtStart, cause != '0 |-> round_start, clk_i, rst_ni)
  `CSH_ASSERT(WaitDiscardsAboveHalf,
              state_q == StWait && discard |-> flush_q || seen_level > HalfLevel, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(SampleKnown, sample_o, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(FaultKnown, fault_o, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(AgcKnown, band_agc_o, band_clk_i, band_rst_n)
  `CSH_COVER(SeenOverflow, cause.overflow, clk_i, rst_ni)
  `CSH_COVER(SeenMissing, cause.missing, clk_i, rst_ni)
  `CSH_COVER(SeenUnderflow, cause.underflow, clk_i, rst_ni)
  `CSH_COVER(SeenDiscard, discard, clk_i, rst_ni)
  `CSH_COVER(SeenRecentre, cause.recentre, clk_i, rst_ni)
  `CSH_COVER(SeenLateHead, head_behind && state_q == StRun, clk_i, rst_ni)
  `CSH_COVER(SeenTakePastLateHead, take_fifo && head_behind, clk_i, rst_ni)
  `CSH_COVER(
      SeenNewAheadAtStart,
      round_start && state_q == StRun && !head_valid && fifo_shown && !fifo_equal && !fifo_behind,
      clk_i, rst_ni)

endmodule
