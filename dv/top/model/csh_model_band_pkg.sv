package csh_model_band_pkg;
  import csh_pkg::*;
  import csh_model_mit_pkg::BAND_LATENCY;

  // levels of the band interface chapter, as the read side sees them
  localparam int FIFO_HALF = 8;
  localparam int FIFO_TOP = 12;
  // core clock edges from a band clock edge to the read side seeing its entry
  localparam int SEEN_EDGES = 3;
  // the write side drops from about 14 entries on, so no level near it is predicted
  localparam int DROP_NEAR = 13;

  localparam int CAUSE_UNDERFLOW = 0;
  localparam int CAUSE_OVERFLOW = 1;
  localparam int CAUSE_MISSING = 2;
  localparam int CAUSE_RESET = 3;
  localparam int CAUSE_RECENTRE = 4;

  typedef enum int {
    ReadWait,
    ReadRun,
    ReadEmpty
  } read_state_e;

  typedef struct {
    longint tag;
    longint pos;
    longint seen;
  } band_entry_t;

  // what one round start delivered, by pop round
  typedef struct {
    longint round;
    bit     valid;
    longint pos;
  } band_round_t;

  // a fault event, by the pop round of its first substitute
  typedef struct {
    longint round;
    int     cause;
  } band_event_t;

  // a recentring and the end of its wait
  typedef struct {
    longint round;
    bit     top;
    longint wait_end;
    longint shift;
  } band_recentre_t;

  // Read side of one band interface, cycle by cycle from the core cycle of every
  // band clock edge that wrote an entry. Tags count band clock edges.
  class csh_band_read_model;
    int             band;
    int             limit;
    longint         round0_cycle;
    longint         next_cycle;
    read_state_e    state;
    band_entry_t    fifo[$];
    int             seen;
    longint         expected;
    bit             head_before;
    longint         head_tag_before;
    longint         expected_before;
    bit             late_pop_before;
    int             run_count;
    bit             run_top;
    bit             in_event;
    int             level_max;
    int             start_level;
    int             bottom_run;
    int             bottom_runs[$];

    // registers
    bit             started;
    longint         start_index;
    longint         slip;
    int             recentres;
    longint         faults;
    longint         causes[4];

    band_round_t    rounds[$];
    band_event_t    events[$];
    band_recentre_t moves[$];
    longint         last_change;
    string          unspecified[$];

    function new(int b, int recentre_limit, longint first_cycle);
      band = b;
      limit = recentre_limit;
      round0_cycle = first_cycle;
      next_cycle = first_cycle;
      state = ReadWait;
      seen = 0;
      expected = 0;
      head_before = 1'b0;
      late_pop_before = 1'b0;
      run_count = 0;
      in_event = 1'b0;
      level_max = 0;
      start_level = 0;
      bottom_run = 0;
      started = 1'b0;
      slip = 0;
      recentres = 0;
      faults = 0;
      causes = '{0, 0, 0, 0};
      last_change = -1;
    endfunction

    // an entry written on the band clock edge with this tag in core cycle edge_cycle
    function void add_entry(longint tag, longint pos, longint edge_cycle);
      band_entry_t e;
      e.tag = tag;
      e.pos = pos;
      e.seen = edge_cycle + SEEN_EDGES;
      fifo.push_back(e);
    endfunction

    function void note(longint r, string what);
      unspecified.push_back($sformatf("band %0d round %0d: %s", band, r, what));
    endfunction

    function void pop();
      void'(fifo.pop_front());
      seen--;
    endfunction

    function void deliver(longint r, bit valid, longint pos);
      band_round_t x;
      x.round = r;
      x.valid = valid;
      x.pos = pos;
      rounds.push_back(x);
    endfunction

    function void add_event(longint r, int cause);
      band_event_t x;
      x.round = r;
      x.cause = cause;
      events.push_back(x);
      faults++;
      if (cause < CAUSE_RECENTRE) causes[cause]++;
      last_change = r;
    endfunction

    // every core cycle up to and including last
    function void run_to(longint last);
      while (next_cycle <= last) begin
        step(next_cycle);
        next_cycle++;
      end
    endfunction

    // pop round whose round start has been decided last
    function longint decided();
      if (next_cycle <= round0_cycle) return -1;
      return (next_cycle - 1 - round0_cycle) / longint'(SLOTS);
    endfunction

    function void step(longint c);
      longint r;
      int slot;
      bit head;
      longint head_tag;
      bit head_new;
      bit late_pop;
      longint expected_now;
      r = (c - round0_cycle) / longint'(SLOTS);
      slot = int'((c - round0_cycle) % longint'(SLOTS));
      while (seen < fifo.size() && fifo[seen].seen <= c) seen++;
      if (seen > level_max) level_max = seen;
      if (seen >= DROP_NEAR) note(r, $sformatf("%0d entries, near the level at which the write side drops", seen));
      head = (seen > 0);
      head_tag = head ? fifo[0].tag : 0;
      head_new = head && !(head_before && head_tag_before == head_tag);
      late_pop = 1'b0;
      expected_now = expected;

      if (slot == 0) begin
        round_start(r, head, head_tag, head_new);
      end else begin
        case (state)
          ReadRun: begin
            // a late head is popped on its lateness of the cycle before, at most every second cycle
            if (head && !head_new && head_tag_before < expected_before && !late_pop_before) begin
              pop();
              late_pop = 1'b1;
            end
          end
          ReadEmpty: begin
            if (seen > 0) pop();
            else state = ReadWait;
          end
          default: begin
            if (seen > FIFO_HALF) pop();
          end
        endcase
      end

      head_before = head;
      head_tag_before = head_tag;
      expected_before = expected_now;
      late_pop_before = late_pop;
    endfunction

    function void round_start(longint r, bit head, longint head_tag, bit head_new);
      start_level = seen;
      case (state)
        ReadRun: begin
          bit behind;
          bit top;
          bit bottom;
          // the lateness is registered a cycle ahead, so a new head without the expected tag counts as behind
          behind = head && (head_new ? (head_tag != expected) : (head_tag < expected));
          if (head && head_tag < expected) begin
            note(r, "a late entry at a round start, whose discard cycle is not given");
          end
          if (head && head_new && head_tag > expected) begin
            note(r, "a new head ahead of the expected tag, which counts as behind and may be discarded");
          end
          top = (seen >= FIFO_TOP);
          bottom = !head || behind;
          if (top || bottom) begin
            if (run_count > 0 && top != run_top) note(r, "a top round start next to a bottom one");
            run_count++;
            run_top = top;
          end else begin
            run_count = 0;
          end
          if (bottom) begin
            bottom_run++;
          end else if (bottom_run > 0) begin
            bottom_runs.push_back(bottom_run);
            bottom_run = 0;
          end

          if (run_count > limit) begin
            band_recentre_t m;
            m.round = r;
            m.top = top;
            m.wait_end = -1;
            m.shift = 0;
            moves.push_back(m);
            if (bottom_run > 0) bottom_runs.push_back(bottom_run);
            bottom_run = 0;
            recentres++;
            add_event(r, CAUSE_RECENTRE);
            in_event = 1'b1;
            run_count = 0;
            state = ReadEmpty;
            deliver(r, 1'b0, -1);
          end else if (head && !behind && head_tag == expected) begin
            deliver(r, 1'b1, fifo[0].pos);
            pop();
            in_event = 1'b0;
          end else begin
            if (!in_event) add_event(r, bottom ? CAUSE_UNDERFLOW : CAUSE_MISSING);
            in_event = 1'b1;
            deliver(r, 1'b0, -1);
          end
          expected++;
        end

        ReadEmpty: begin
          if (seen > 0) pop();
          else state = ReadWait;
          deliver(r, 1'b0, -1);
          expected++;
        end

        default: begin
          if (seen >= FIFO_HALF) begin
            longint shift;
            deliver(r, 1'b1, fifo[0].pos);
            if (!started) begin
              started = 1'b1;
              start_index = r + BAND_LATENCY;
            end else begin
              shift = head_tag - expected;
              slip = slip + shift;
              if (slip > 32767) slip = 32767;
              if (slip < -32768) slip = -32768;
              start_index = start_index - shift;
              moves[$].wait_end = r;
              moves[$].shift = shift;
            end
            expected = head_tag;
            pop();
            state = ReadRun;
            in_event = 1'b0;
            run_count = 0;
            last_change = r;
          end else begin
            deliver(r, 1'b0, -1);
          end
          expected++;
        end
      endcase
    endfunction
  endclass
endpackage
