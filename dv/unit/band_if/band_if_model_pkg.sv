package band_if_model_pkg;

  localparam int Depth = 16;
  localparam int HalfLevel = 8;
  localparam int TopLevel = 12;
  // core clock edges from a band clock edge to the read side seeing its entry
  localparam int SeenCycles = 3;
  // the write side stores into a freed entry from the fourth band clock edge after the pop
  localparam int PopSeenEdges = 4;
  localparam int DropMax = 15;
  localparam longint Never = 64'h7FFF_FFFF_FFFF_FFFF;

  typedef enum int {
    CauseNone,
    CauseUnderflow,
    CauseOverflow,
    CauseMissing,
    CauseRecentre
  } cause_e;

  typedef struct {
    longint      edge_index;
    logic [47:0] tag;
    longint      seen;
    bit          gap;
    int          drops;
  } entry_t;

  typedef struct {
    longint cycle;
    int     edges;
  } pop_t;

  // what a round start decided
  typedef struct {
    bit     valid;
    longint edge_index;
    cause_e cause;
  } model_round_t;

  // placement compares the low 16 bits of the tag only
  function automatic bit behind(logic [47:0] tag, logic [47:0] expected);
    return shortint'(tag[15:0] - expected[15:0]) < 0;
  endfunction

  // The read side of the band interface chapter, cycle by cycle, with the write side that
  // stores and drops band samples against the pops it has seen.
  class band_read_model;
    // write side
    longint      first_edge;
    entry_t      fifo[$];
    pop_t        pops[$];
    longint      written;
    longint      pops_seen;
    int          dropping;

    // read side
    bit          running;
    bit          flush;
    bit          in_fault;
    bit          recentred;
    logic [47:0] expected;
    bit          head_valid;
    entry_t      head;
    int          top_count;
    int          bottom_count;
    int          level;

    // results
    bit          round_done;
    model_round_t      result;
    bit          top_at_start;
    bit          shift_done;
    int          shift;
    int          slip;
    bit          slip_saturated;
    longint      drop_total;
    int          causes[5];

    // cases reached and checks of the chapter's guarantees
    int          passed_late_head;
    int          new_ahead_at_start;
    int          new_behind_at_start;
    int          late_discards;
    int          lost_in_time;
    int          cause_errors;

    function new();
      reset();
      drop_total = 0;
      causes = '{0, 0, 0, 0, 0};
      passed_late_head = 0;
      new_ahead_at_start = 0;
      new_behind_at_start = 0;
      late_discards = 0;
      lost_in_time = 0;
      cause_errors = 0;
    endfunction

    // a core reset: the write side stores again from band edge first_edge, set once known
    function void reset();
      first_edge = Never;
      fifo.delete();
      pops.delete();
      written = 0;
      pops_seen = 0;
      dropping = 0;
      running = 1'b0;
      flush = 1'b0;
      in_fault = 1'b1;
      recentred = 1'b0;
      expected = '0;
      head_valid = 1'b0;
      top_count = 0;
      bottom_count = 0;
      level = 0;
      round_done = 1'b0;
      shift_done = 1'b0;
      drop_total = 0;
      slip = 0;
      slip_saturated = 1'b0;
      causes = '{0, 0, 0, 0, 0};
    endfunction

    // one rising band clock edge, falling in core cycle edge_cycle
    function void band_edge(longint edge_index, logic [47:0] tag, longint edge_cycle, bit valid);
      entry_t x;
      if (edge_index < first_edge) return;
      foreach (pops[k]) begin
        if (pops[k].cycle + 1 > edge_cycle) break;
        pops[k].edges++;
      end
      while (pops.size() > 0 && pops[0].edges >= PopSeenEdges) begin
        void'(pops.pop_front());
        pops_seen++;
      end
      if (!valid) return;
      if (written - pops_seen >= Depth) begin
        dropping++;
        return;
      end
      x.edge_index = edge_index;
      x.tag = tag;
      x.seen = edge_cycle + SeenCycles;
      x.gap = dropping > 0;
      x.drops = dropping > DropMax ? DropMax : dropping;
      fifo.push_back(x);
      written++;
      dropping = 0;
    endfunction

    function void pop(longint c);
      pop_t p;
      entry_t x;
      x = fifo.pop_front();
      p.cycle = c;
      p.edges = 0;
      pops.push_back(p);
      if (x.gap) drop_total += x.drops;
    endfunction

    // one core cycle c; start is the round start flag of the cycle and limit RECENTRE.LIMIT
    function void step(longint c, bit start, int limit);
      int     shown;
      bit     fifo_shown;
      entry_t first;
      bit     head_behind;
      bit     head_equal;
      bit     fifo_behind;
      bit     fifo_equal;
      bit     take_head;
      bit     take_fifo;
      bit     discard;
      bit     leaves;
      bit     load;
      bit     was_running;
      cause_e cause;

      shown = 0;
      while (shown < fifo.size() && fifo[shown].seen <= c) shown++;
      level = int'(head_valid) + shown;
      fifo_shown = shown > 0;
      first = '{default: 0};
      if (fifo_shown) first = fifo[0];
      head_behind = head_valid && behind(head.tag, expected);
      head_equal = head_valid && head.tag[15:0] == expected[15:0];
      fifo_behind = fifo_shown && behind(first.tag, expected);
      fifo_equal = fifo_shown && first.tag[15:0] == expected[15:0];

      take_head = 1'b0;
      take_fifo = 1'b0;
      discard = 1'b0;
      cause = CauseNone;
      round_done = start;
      shift_done = 1'b0;
      was_running = running;

      if (start) begin
        top_at_start = level >= TopLevel;
        if (running) begin
          bit look_fifo;
          bit found;
          bit found_gap;
          bit top;
          bit bottom;
          bit top_due;
          bit bottom_due;
          look_fifo = !head_valid || head_behind;
          found = (head_valid && !head_behind) || (look_fifo && fifo_shown && !fifo_behind);
          found_gap = head_valid && !head_behind ? head.gap : first.gap;
          top = level >= TopLevel;
          bottom = !found;
          top_due = top && top_count >= limit;
          bottom_due = bottom && bottom_count >= limit;
          discard = head_behind;
          if (head_equal && !top_due) begin
            take_head = 1'b1;
          end else if (look_fifo && fifo_equal && !top_due) begin
            take_fifo = 1'b1;
          end else if (top_due || bottom_due) begin
            cause = CauseRecentre;
          end else if (!in_fault) begin
            if (bottom) cause = CauseUnderflow;
            else if (found_gap) cause = CauseOverflow;
            else cause = CauseMissing;
          end
          if (cause == CauseRecentre) begin
            top_count = 0;
            bottom_count = 0;
            running = 1'b0;
            flush = 1'b1;
            recentred = 1'b1;
          end else begin
            top_count = top ? top_count + 1 : 0;
            bottom_count = bottom ? bottom_count + 1 : 0;
          end
          if (take_fifo && head_valid) passed_late_head++;
          if (!head_valid && fifo_shown && !fifo_equal) begin
            if (fifo_behind) new_behind_at_start++;
            else new_ahead_at_start++;
          end
          check_guarantees(shown, take_head || take_fifo, cause, top_due || bottom_due);
        end else begin
          top_count = 0;
          bottom_count = 0;
          if (flush) discard = head_valid;
          else if (head_valid && level >= HalfLevel) take_head = 1'b1;
        end
      end else if (!running) begin
        discard = head_valid && (flush || level > HalfLevel);
      end else begin
        discard = head_behind;
      end

      result.valid = take_head || take_fifo;
      result.edge_index = take_fifo ? first.edge_index : take_head ? head.edge_index : -1;
      result.cause = cause;
      if (cause != CauseNone) causes[int'(cause)]++;
      if (running && discard) late_discards++;

      if (start) begin
        in_fault = !(take_head || take_fifo);
        if (take_head && !was_running) begin
          if (recentred) begin
            shift = int'(longint'($signed(head.tag - expected)));
            shift_done = 1'b1;
            slip = slip + shift;
            if (slip > 32767 || slip < -32768) slip_saturated = 1'b1;
            if (slip > 32767) slip = 32767;
            if (slip < -32768) slip = -32768;
          end
          expected = head.tag + 48'd1;
          running = 1'b1;
        end else begin
          expected = expected + 48'd1;
        end
      end
      if (!(start && cause == CauseRecentre) && level == 0) flush = 1'b0;

      leaves = take_head || discard;
      load = fifo_shown && !take_fifo && (!head_valid || leaves);
      if (take_fifo) pop(c);
      if (load) begin
        head = first;
        pop(c);
      end
      head_valid = load || (head_valid && !leaves);
    endfunction

    // Every entry seen by a round start that carries the expected tag is delivered, and the
    // cause follows from every entry seen, not only the two that the read side looks at.
    function void check_guarantees(int shown, bit delivered, cause_e cause, bit recentres);
      bit own_seen;
      bit any_not_behind;
      bit first_gap;
      own_seen = head_valid && head.tag[15:0] == expected[15:0];
      any_not_behind = head_valid && !behind(head.tag, expected);
      first_gap = head.gap;
      for (int k = 0; k < shown; k++) begin
        if (fifo[k].tag[15:0] == expected[15:0]) own_seen = 1'b1;
        if (!any_not_behind && !behind(fifo[k].tag, expected)) begin
          any_not_behind = 1'b1;
          first_gap = fifo[k].gap;
        end
      end
      if (recentres) return;
      if (own_seen && !delivered) lost_in_time++;
      if (cause == CauseUnderflow && any_not_behind) cause_errors++;
      if (cause == CauseOverflow && !(any_not_behind && first_gap)) cause_errors++;
      if (cause == CauseMissing && !(any_not_behind && !first_gap)) cause_errors++;
    endfunction
  endclass

endpackage
