`include "csh_assert.svh"

module csh_lane_update_slew
  import csh_pkg::*;
  import csh_corr_lane_pkg::*;
  import csh_lane_update_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // record of this kind at the update port
    input logic                write_i,
    input slot_t               upd_slot_i,
    input logic                host_i,
    input gen_t                gen_i,
    input index_t              apply_index_i,
    input logic   [SLEW_W-1:0] value_i,

    // arrival decode of the update port by slot
    input logic [SLOTS-1:0] slot_write_i,
    input logic [SLOTS-1:0] slot_here_i,
    input logic [SLOTS-1:0] slot_base_i,
    input logic [SLOTS-1:0] slot_ahead_i,

    // reseed generations and the write-back that moved one, a cycle late
    input gen_t [SLOTS-1:0] reseed_i,
    input logic [SLOTS-1:0] moved_i,
    input gen_t             moved_gen_i,

    // pending bits of this kind and the pass in stages 0 to 2
    input  logic       [SLOTS-1:0] pending_i,
    input  slot_t                  head_slot_i,
    input  slot_t                  s1_slot_i,
    input  logic                   s1_current_i,
    input  slot_t                  s2_slot_i,
    input  logic                   s2_pending_i,
    input  logic                   take_i,
    output slew_wait_t             rd_slew_o,

    // drops at a write-back, and those that empty the sum
    output logic [SLOTS-1:0] wb_drop_o,
    output logic [SLOTS-1:0] wb_empty_o,

    // head read in stage 2 and the writes since it, for the checks of the rest
    input slew_wait_t s2_slew_i,
    input upd_tag_t   rest_writes_i
);

  localparam int unsigned SlotCodes = 1 << SLOT_W;

  // A slew that meets a waiting one of its kind is added to it, host and loop records in parts of
  // their own, so that a pass can discard the loop part alone. The sums sit in flops because both
  // the update port and the pass write them.
  function automatic slew_part_t part_add(slew_part_t part, logic [SLEW_W-1:0] value);
    carry_save_t sum;
    sum = add3(part.partial, part.carry, value, 1'b0);
    return '{partial: sum.partial, carry: sum.carry, count: part.count + SLEW_CNT_W'(1)};
  endfunction

  // what a part gained since the head read, all zero when it gained nothing
  function automatic slew_part_t part_rest(slew_part_t now, slew_part_t head);
    carry_save_t                  step;
    carry_save_t                  sum;
    logic        [SLEW_CNT_W-1:0] count;
    step  = add3(now.partial, now.carry, ~head.partial, 1'b1);
    sum   = add3(step.partial, step.carry, ~head.carry, 1'b1);
    count = now.count - head.count;
    return count == '0 ? '0 : '{partial: sum.partial, carry: sum.carry, count: count};
  endfunction

  // two parts of the same records and value, whatever their carry-save rows
  function automatic logic part_same(slew_part_t a, slew_part_t b);
    return a.count == b.count && a.partial + a.carry == b.partial + b.carry;
  endfunction

  // reads by slot go through copies padded to every slot code, so that no read passes the end
  gen_t [SlotCodes-1:0] reseed_read;

  assign reseed_read = (SlotCodes * GEN_W)'(reseed_i);

  logic                       take;
  logic                       take_rest;
  slew_wait_t [    SLOTS-1:0] wait_q;
  slew_wait_t [    SLOTS-1:0] wait_d;
  slew_wait_t [SlotCodes-1:0] wait_read;

  assign wait_read = (SlotCodes * $bits(slew_wait_t))'(wait_q);

  assign rd_slew_o = wait_read[head_slot_i];

  // first records since the head read
  // A take hands the apply index of the first record taken after its head read to what it
  // leaves, so the slots in stages 1 and 2 keep it, and the oldest generation of the ahead
  // records among them. Every slot also keeps the index of its first host record and of its
  // first host or ahead record until its next head read: a sum that no pass has kept yet takes
  // one of them when its write-back drops loop parts, because those records would have started
  // the sum.
  index_t                  first_s1_q;
  index_t                  first_s2_q;
  gen_t                    ahead_gen_s1_q;
  gen_t                    ahead_gen_s2_q;
  index_t      [SLOTS-1:0] host_first_q;
  index_t      [SLOTS-1:0] host_first_d;
  logic        [SLOTS-1:0] host_seen_q;
  logic        [SLOTS-1:0] host_seen_d;
  index_t      [SLOTS-1:0] kept_first_q;
  index_t      [SLOTS-1:0] kept_first;
  logic        [SLOTS-1:0] kept_load_q;
  logic        [SLOTS-1:0] kept_load_d;
  logic        [SLOTS-1:0] kept_seen_q;
  logic        [SLOTS-1:0] kept_seen_d;
  logic        [SLOTS-1:0] held_q;
  logic        [SLOTS-1:0] held_d;

  // Records for the slots in stages 0 and 1 are compared once more with the reseed generation
  // of that slot, so that what a take leaves comes from registers and stays off the fan-out of
  // the sums' selects.
  gen_t                    head_reseed;
  gen_t                    s1_reseed;
  slew_taken_t             taken_head;
  slew_taken_t             taken_s1;
  slew_taken_t             taken_s1_q;
  slew_taken_t             taken_first_q;
  slew_taken_t             taken_second_q;

  function automatic slew_taken_t taken_for(logic here, gen_t reseed);
    slew_taken_t taken;
    logic        loop;
    loop = here && write_i && !host_i;
    taken.host = here && write_i && host_i;
    taken.base = loop && gen_i == reseed;
    taken.ahead = loop && gen_i != reseed && !gen_older(gen_i, reseed);
    taken.value = value_i;
    return taken;
  endfunction

  assign head_reseed = reseed_read[head_slot_i];
  assign s1_reseed = reseed_read[s1_slot_i];
  assign taken_head = taken_for(upd_slot_i == head_slot_i, head_reseed);
  assign taken_s1 = taken_for(upd_slot_i == s1_slot_i, s1_reseed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_s1_q <= '0;
      taken_first_q <= '0;
      taken_second_q <= '0;
    end else begin
      taken_s1_q <= taken_head;
      taken_first_q <= taken_s1_q;
      taken_second_q <= taken_s1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_s1_q <= '0;
      first_s2_q <= '0;
      ahead_gen_s1_q <= '0;
      ahead_gen_s2_q <= '0;
    end else begin
      first_s1_q <= apply_index_i;
      first_s2_q <= s1_current_i ? apply_index_i : first_s1_q;
      ahead_gen_s1_q <= gen_i;
      ahead_gen_s2_q <= taken_s1_q.ahead && (!taken_s1.ahead || gen_older(
          ahead_gen_s1_q, gen_i
      )) ? ahead_gen_s1_q : gen_i;
    end
  end

  // The take leaves the records taken since its head read, at most one a cycle, each as one
  // row of a carry-save pair.
  function automatic slew_part_t taken_part(logic first, logic second);
    slew_part_t part;
    part.partial = first ? taken_first_q.value : '0;
    part.carry   = second ? taken_second_q.value : '0;
    part.count   = SLEW_CNT_W'(first) + SLEW_CNT_W'(second);
    return part;
  endfunction

  slew_part_t rest_host;
  slew_part_t rest_base;
  slew_part_t rest_ahead;
  slew_wait_t rest;

  assign take = take_i;
  assign take_rest = |{taken_first_q.host, taken_first_q.base, taken_first_q.ahead,
      taken_second_q.host, taken_second_q.base, taken_second_q.ahead};
  assign rest_host = taken_part(taken_first_q.host, taken_second_q.host);
  assign rest_base = taken_part(taken_first_q.base, taken_second_q.base);
  assign rest_ahead = taken_part(taken_first_q.ahead, taken_second_q.ahead);
  assign rest = '{
          apply_index: first_s2_q,
          base_gen: rest_base.count == '0 ? '0 : reseed_read[s2_slot_i],
          ahead_gen: rest_ahead.count == '0 ? '0 : ahead_gen_s2_q,
          host: rest_host,
          base: rest_base,
          ahead: rest_ahead
      };

  // Every slot adds a write to what it holds by itself, so the update port only selects the
  // slot. The take and the drops choose what the record joins from registers alone, and the
  // record then selects each part by a flag of its own.
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic       write;
    logic       host_add;
    logic       base_add;
    logic       ahead_add;
    logic       head;
    logic       take_here;
    logic       drop_base;
    logic       drop_ahead;
    logic       start;
    logic       ahead_older;
    slew_wait_t kept;
    slew_wait_t joined;
    slew_wait_t next;

    assign write = slot_write_i[s];
    assign head = head_slot_i == slot_t'(s);
    assign take_here = take && s2_slot_i == slot_t'(s);

    assign host_add = slot_here_i[s] && write_i && host_i;
    assign base_add = slot_here_i[s] && write_i && slot_base_i[s];
    assign ahead_add = slot_here_i[s] && write_i && slot_ahead_i[s];

    // A write-back that moves the reseed generation drops the loop parts it passes, in the
    // next cycle. Loop slews taken since the head read were judged against the generation
    // before that pass, so the base part holds that generation alone and every move passes
    // it. A move by one step passes no ahead record, and a reseed passes all of them.
    assign drop_base = moved_i[s] && wait_q[s].base.count != '0;
    assign drop_ahead = moved_i[s] && wait_q[s].ahead.count != '0 && gen_older(
        wait_q[s].ahead_gen, moved_gen_i
    );
    assign wb_drop_o[s] = drop_base || drop_ahead;
    assign wb_empty_o[s] = wb_drop_o[s] && wait_q[s].host.count == '0
        && (drop_base || wait_q[s].base.count == '0)
        && (drop_ahead || wait_q[s].ahead.count == '0);

    always_comb begin
      kept = wait_q[s];
      if (drop_base) begin
        kept.base = '0;
        kept.base_gen = '0;
      end
      if (drop_ahead) begin
        kept.ahead = '0;
        kept.ahead_gen = '0;
      end
      if (wb_drop_o[s] && !held_q[s]) begin
        kept.apply_index = drop_ahead ? host_first_q[s] : kept_first[s];
      end
      if (wb_empty_o[s]) begin
        kept = '0;
      end
    end

    // what the record joins, and whether it starts the sum
    // The ahead compare is formed apart from the drop and the take, to keep it off that path.
    always_comb begin
      if (take_here) begin
        joined = take_rest ? rest : '0;
        if (write) begin
          start = !take_rest;
        end else begin
          start = 1'b0;
        end
        ahead_older = rest_ahead.count == '0 || gen_older(gen_i, ahead_gen_s2_q);
      end else begin
        joined = kept;
        start = write && (!pending_i[s] || wb_empty_o[s]);
        ahead_older = drop_ahead || wait_q[s].ahead.count == '0 ||
            gen_older(gen_i, wait_q[s].ahead_gen);
      end
    end

    // record added to its own part
    always_comb begin
      next = joined;
      if (start) begin
        next.apply_index = apply_index_i;
      end
      if (host_add) begin
        next.host = part_add(joined.host, value_i);
      end
      if (base_add) begin
        next.base = part_add(joined.base, value_i);
        next.base_gen = gen_i;
      end
      if (ahead_add) begin
        next.ahead = part_add(joined.ahead, value_i);
        if (ahead_older) begin
          next.ahead_gen = gen_i;
        end
      end
    end

    always_comb begin
      wait_d[s] = next;
      held_d[s] = s2_slot_i == slot_t'(s) ? s2_pending_i && !take : held_q[s];
      host_seen_d[s] = host_add || (host_seen_q[s] && !head);
      host_first_d[s] = host_add && (head || !host_seen_q[s]) ? apply_index_i : host_first_q[s];
      kept_seen_d[s] = host_add || ahead_add || (kept_seen_q[s] && !head);
      kept_load_d[s] = (host_add || ahead_add) && (head || !kept_seen_q[s]);
    end

    // The first host or ahead index is loaded a cycle late from the registered port index
    // (first_s1_q), so that the generation compare stays off its select, and is read through
    // the late load.
    assign kept_first[s] = kept_load_q[s] ? first_s1_q : kept_first_q[s];

    `CSH_ASSERT(WriteInOnePart, write == $onehot({host_add, base_add, ahead_add}), clk_i, rst_ni)
    `CSH_ASSERT(EmptyWhenNotWaiting, !pending_i[s] |-> wait_q[s] == '0, clk_i, rst_ni)
    `CSH_ASSERT(BaseOfReseed,
                wait_q[s].base.count != '0 |-> wait_q[s].base_gen == reseed_i[s] || moved_i[s],
                clk_i, rst_ni)
    `CSH_ASSERT(PartCountNoWrap,
                write |-> (host_i ? wait_q[s].host.count
                    : slot_base_i[s] ? wait_q[s].base.count : wait_q[s].ahead.count) != '1,
                clk_i, rst_ni)
    `CSH_ASSERT(HostFirstSeen,
                wb_drop_o[s] && !wb_empty_o[s] && !held_q[s] |->
                    (drop_ahead ? host_seen_q[s] : kept_seen_q[s]),
                clk_i, rst_ni)
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      host_first_q <= '0;
      host_seen_q <= '0;
      kept_first_q <= '0;
      kept_load_q <= '0;
      kept_seen_q <= '0;
      held_q <= '0;
    end else begin
      wait_q <= wait_d;
      host_first_q <= host_first_d;
      host_seen_q <= host_seen_d;
      kept_first_q <= kept_first;
      kept_load_q <= kept_load_d;
      kept_seen_q <= kept_seen_d;
      held_q <= held_d;
    end
  end

  `CSH_ASSERT(TakeOnlyWaiting, take |-> pending_i[s2_slot_i], clk_i, rst_ni)

  // the rest checked against the difference of the sum and its head read
  slew_part_t rest_host_diff;
  slew_part_t rest_base_diff;
  slew_part_t rest_ahead_diff;

  assign rest_host_diff  = part_rest(wait_read[s2_slot_i].host, s2_slew_i.host);
  assign rest_base_diff  = part_rest(wait_read[s2_slot_i].base, s2_slew_i.base);
  assign rest_ahead_diff = part_rest(wait_read[s2_slot_i].ahead, s2_slew_i.ahead);

  `CSH_ASSERT(RestOfTwoCycles, take && take_rest |-> 32'(rest_writes_i) <= 2, clk_i, rst_ni)
  `CSH_ASSERT(RestIsDifference, part_same(rest_host, rest_host_diff) && part_same(
              rest_base, rest_base_diff) && part_same(rest_ahead, rest_ahead_diff
              ) && (rest_base.count == '0 || rest.base_gen == wait_read[s2_slot_i].base_gen),
              clk_i, rst_ni)
  `CSH_ASSERT(RestWhenWritten, take_rest == (rest_writes_i != '0), clk_i, rst_ni)
  `CSH_ASSERT(
      RestCountsWrites,
      32'(rest_host.count) + 32'(rest_base.count) + 32'(rest_ahead.count) == 32'(rest_writes_i),
      clk_i, rst_ni)
  `CSH_ASSERT(TakeAllWhenNoneAdded, take && !take_rest |-> wait_q[s2_slot_i] == s2_slew_i, clk_i,
              rst_ni)
  `CSH_COVER(SlewAdded, write_i && pending_i[upd_slot_i], clk_i, rst_ni)
  `CSH_COVER(TakeLeavesRest, take && take_rest, clk_i, rst_ni)
  `CSH_COVER(WriteOnTakeWithRest, take && take_rest && write_i && upd_slot_i == s2_slot_i, clk_i,
             rst_ni)
  `CSH_COVER(LoopDroppedAtWriteBack, |wb_drop_o, clk_i, rst_ni)
  `CSH_COVER(HostKeptAtWriteBack, |(wb_drop_o & ~wb_empty_o), clk_i, rst_ni)

endmodule
