package csh_model_band_pkg;
  import csh_pkg::*;
  import csh_model_mit_pkg::BAND_LATENCY;

  // FIFO levels of the band interface chapter
  localparam int FIFO_DEPTH = 16;
  localparam int FIFO_HALF = 8;
  localparam int FIFO_TOP = 12;
  // core clock edges from a band clock edge to the read side seeing its entry
  localparam int SEEN_EDGES = 3;
  // band clock edges from the core clock edge of a pop to the write side seeing it
  localparam int POP_SEEN_EDGES = 3;
  localparam int GAP_COUNT_MAX = 15;
  localparam int LIMIT_RESET = 63;

  // slots and delays from which the registers hold a new value
  localparam int SLOT_RUNNING = 1;
  localparam int SLOT_FAULTS = 2;
  localparam int SLOT_SLIP = 2;
  localparam int SLOT_START_FIRST = 2;
  localparam int SLOT_START_MOVED = 4;
  localparam int DROP_DELAY = 2;
  // a host write to RECENTRE holds its value from the fourth cycle after its handshake
  localparam int WRITE_DELAY = 4;

  localparam int CAUSE_UNDERFLOW = 0;
  localparam int CAUSE_OVERFLOW = 1;
  localparam int CAUSE_MISSING = 2;
  localparam int CAUSE_RESET = 3;
  localparam int CAUSE_RECENTRE = 4;

  typedef enum int {
    ReadWait,
    ReadRun,
    ReadDiscard
  } read_state_e;

  // registers kept with the cycle of every change
  typedef enum int {
    RegFaults,
    RegUnderflow,
    RegOverflow,
    RegMissing,
    RegResetCause,
    RegRecentres,
    RegSlip,
    RegStart,
    RegRunning,
    RegDrops,
    RegLimit,
    RegCount
  } band_reg_e;

  typedef struct {
    longint cycle;
    longint value;
  } band_change_t;

  typedef struct {
    band_reg_e reg_id;
    longint    cycle;
  } band_reg_change_t;

  typedef struct {
    longint tag;
    longint pos;
    longint seen;
    bit     gap;
    int     gap_count;
  } band_entry_t;

  typedef struct {
    longint cycle;
    longint pos;
  } band_edge_t;

  typedef struct {
    longint cycle;
    longint usable;
  } band_pop_t;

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
    bit     bottom;
    bit     late_discarded;
    longint wait_end;
    longint shift;
  } band_recentre_t;

  function automatic bit tag_behind(longint tag, longint expected);
    return shortint'(16'(tag - expected)) < 0;
  endfunction

  // Write and read side of one band interface, cycle by cycle from the core cycle of
  // every band clock edge. Tags count band clock edges. The read side holds the head
  // register R and the entries of the FIFO it sees, the first of which is F.
  class csh_band_read_model;
    int             band;
    longint         round0_cycle;
    longint         next_cycle;

    // write side
    band_edge_t     edges[$];
    longint         edge_index;
    band_pop_t      pops[$];
    longint         written;
    longint         pops_seen;
    int             dropping;
    longint         dropped;

    // read side
    read_state_e    state;
    band_entry_t    fifo[$];
    int             seen;
    bit             held;
    band_entry_t    head;
    longint         expected;
    int             top_count;
    int             bottom_count;
    bit             in_event;
    int             level_max;
    int             start_level;
    int             bottom_run;
    int             bottom_runs[$];
    int             top_runs_max;

    // cases reached at round starts in Run
    int             late_at_start;
    int             late_then_equal;
    int             late_then_other;
    int             late_late_equal;
    int             fresh_ahead;
    int             fresh_equal;
    int             fresh_behind;
    int             held_ahead;
    int             top_and_bottom;

    // registers
    bit             started;
    longint         start_index;
    longint         slip;
    bit             slip_saturated;
    int             recentres;
    longint         faults;
    longint         causes[4];
    longint         drop_count;
    band_change_t   history[RegCount][$];
    band_change_t   levels[$];
    band_reg_change_t changes[$];

    band_round_t    rounds[$];
    band_event_t    events[$];
    longint         pulses[$];
    band_recentre_t moves[$];

    function new(int b, longint first_cycle);
      band_change_t init;
      band = b;
      round0_cycle = first_cycle;
      next_cycle = first_cycle;
      edge_index = 0;
      written = 0;
      pops_seen = 0;
      dropping = 0;
      dropped = 0;
      state = ReadWait;
      seen = 0;
      held = 1'b0;
      expected = 0;
      top_count = 0;
      bottom_count = 0;
      in_event = 1'b0;
      level_max = 0;
      start_level = 0;
      bottom_run = 0;
      top_runs_max = 0;
      late_at_start = 0;
      late_then_equal = 0;
      late_then_other = 0;
      late_late_equal = 0;
      fresh_ahead = 0;
      fresh_equal = 0;
      fresh_behind = 0;
      held_ahead = 0;
      top_and_bottom = 0;
      started = 1'b0;
      start_index = 0;
      slip = 0;
      slip_saturated = 1'b0;
      recentres = 0;
      faults = 0;
      causes = '{0, 0, 0, 0};
      drop_count = 0;
      init.cycle = -1;
      init.value = 0;
      for (int k = 0; k < RegCount; k++) history[k].push_back(init);
      history[RegLimit][0].value = LIMIT_RESET;
      levels.push_back(init);
    endfunction

    // every rising band clock edge in order, with the core cycle in which it falls and the
    // file position of its sample (-1 for an edge without a valid sample)
    function void add_edge(longint edge_cycle, longint pos);
      band_edge_t e;
      e.cycle = edge_cycle;
      e.pos = pos;
      edges.push_back(e);
    endfunction

    function longint cycle_of(longint r, int slot);
      return round0_cycle + r * longint'(SLOTS) + longint'(slot);
    endfunction

    function void set_reg(band_reg_e id, longint from_cycle, longint value);
      band_change_t x;
      band_reg_change_t y;
      x.cycle = from_cycle;
      x.value = value;
      history[id].push_back(x);
      if (id != RegLimit) begin
        y.reg_id = id;
        y.cycle = from_cycle;
        changes.push_back(y);
      end
    endfunction

    // a RECENTRE write whose handshake was in cycle t0
    function void write_limit(longint t0, int value);
      set_reg(RegLimit, t0 + WRITE_DELAY, longint'(value));
    endfunction

    function longint value_at(band_reg_e id, longint c);
      for (int k = history[id].size() - 1; k >= 0; k--) begin
        if (history[id][k].cycle <= c) return history[id][k].value;
      end
      return 0;
    endfunction

    function int level_at(longint c);
      for (int k = levels.size() - 1; k >= 0; k--) begin
        if (levels[k].cycle <= c) return int'(levels[k].value);
      end
      return 0;
    endfunction

    // the registers as a read taken in cycle c returns them
    function logic [31:0] status_at(longint c);
      return {2'(band), 17'd0, 5'(level_at(c)), 6'd0, 1'b0, 1'(value_at(RegRunning, c))};
    endfunction

    function logic [31:0] causes_at(longint c);
      return {8'(value_at(RegResetCause, c)), 8'(value_at(RegMissing, c)),
              8'(value_at(RegOverflow, c)), 8'(value_at(RegUnderflow, c))};
    endfunction

    function logic [31:0] slip_at(longint c);
      longint value;
      value = value_at(RegSlip, c);
      return {8'(value_at(RegRecentres, c)), 7'd0, 1'(value >>> 16), 16'(value)};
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

    // entries the read side sees: R and the FIFO's level
    function int level();
      return int'(held) + seen;
    endfunction

    // write side at one band clock edge, once every pop it can have seen is known
    function void write_edge(band_edge_t e);
      band_entry_t x;
      foreach (pops[k]) begin
        if (pops[k].usable >= 0) continue;
        if (pops[k].cycle + 1 > e.cycle) break;
        pops[k].usable = edge_index + POP_SEEN_EDGES;
      end
      while (pops.size() > 0 && pops[0].usable >= 0 && pops[0].usable <= edge_index) begin
        void'(pops.pop_front());
        pops_seen++;
      end

      if (e.pos >= 0) begin
        if (written - pops_seen >= FIFO_DEPTH) begin
          dropping++;
          dropped++;
        end else begin
          x.tag = edge_index;
          x.pos = e.pos;
          x.seen = e.cycle + SEEN_EDGES;
          x.gap = (dropping > 0);
          x.gap_count = (dropping > GAP_COUNT_MAX) ? GAP_COUNT_MAX : dropping;
          fifo.push_back(x);
          written++;
          dropping = 0;
        end
      end
      edge_index++;
    endfunction

    // F leaves the FIFO in cycle c, into the register or delivered
    function band_entry_t pop(longint c);
      band_entry_t x;
      band_pop_t p;
      x = fifo.pop_front();
      seen--;
      p.cycle = c;
      p.usable = -1;
      pops.push_back(p);
      if (x.gap) begin
        drop_count += x.gap_count;
        set_reg(RegDrops, c + DROP_DELAY, drop_count);
      end
      return x;
    endfunction

    // F moves into an empty register
    function void fill(longint c);
      if (!held && seen > 0) begin
        head = pop(c);
        held = 1'b1;
      end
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
      set_reg(RegFaults, cycle_of(r, SLOT_FAULTS), faults);
      case (cause)
        CAUSE_UNDERFLOW: set_reg(RegUnderflow, cycle_of(r, SLOT_FAULTS), ++causes[CAUSE_UNDERFLOW]);
        CAUSE_OVERFLOW: set_reg(RegOverflow, cycle_of(r, SLOT_FAULTS), ++causes[CAUSE_OVERFLOW]);
        CAUSE_MISSING: set_reg(RegMissing, cycle_of(r, SLOT_FAULTS), ++causes[CAUSE_MISSING]);
        CAUSE_RESET: set_reg(RegResetCause, cycle_of(r, SLOT_FAULTS), ++causes[CAUSE_RESET]);
        default: ;
      endcase
      // band_fault source in slot 0 of the round that presents the first substitute
      pulses.push_back(cycle_of(r + BAND_LATENCY, 0));
    endfunction

    function void step(longint c);
      longint r;
      int slot;

      r = (c - round0_cycle) / longint'(SLOTS);
      slot = int'((c - round0_cycle) % longint'(SLOTS));
      while (edges.size() > 0 && edges[0].cycle + SEEN_EDGES <= c) write_edge(edges.pop_front());
      while (seen < fifo.size() && fifo[seen].seen <= c) seen++;
      if (level() > level_max) level_max = level();
      if (longint'(level()) != levels[$].value) begin
        band_change_t x;
        x.cycle = c;
        x.value = level();
        levels.push_back(x);
        if (levels.size() > 4096) void'(levels.pop_front());
      end

      // the discard after a recentring ends in the first cycle that sees no entry
      if (state == ReadDiscard && level() == 0) state = ReadWait;

      if (slot == 0) begin
        round_start(c, r);
      end else begin
        case (state)
          ReadRun: if (held && tag_behind(head.tag, expected)) held = 1'b0;
          ReadDiscard: held = 1'b0;
          default: if (level() > FIFO_HALF) held = 1'b0;
        endcase
        fill(c);
      end
    endfunction

    function void round_start(longint c, longint r);
      int limit;
      start_level = level();
      limit = int'(value_at(RegLimit, c));
      case (state)
        ReadRun: begin
          bit late;
          bit f_shown;
          bit f_behind;
          bit first;
          band_entry_t f;
          bit top;
          bit bottom;
          bit up;
          bit down;
          late = held && tag_behind(head.tag, expected);
          f_shown = seen > 0;
          f_behind = f_shown && tag_behind(fifo[0].tag, expected);

          // the first entry of the round: R unless it is behind, else F unless it is behind
          first = 1'b0;
          if (held && !late) begin
            first = 1'b1;
            f = head;
          end else if (f_shown && !f_behind) begin
            first = 1'b1;
            f = fifo[0];
          end
          top = (level() >= FIFO_TOP);
          bottom = !first;
          up = top && top_count >= limit;
          down = bottom && bottom_count >= limit;

          if (top && bottom) top_and_bottom++;
          if (late) begin
            late_at_start++;
            if (f_shown && fifo[0].tag == expected) late_then_equal++;
            else if (f_behind && seen > 1 && fifo[1].tag == expected) late_late_equal++;
            else late_then_other++;
          end else if (!held && f_shown && fifo[0].seen == c) begin
            if (fifo[0].tag == expected) fresh_equal++;
            else if (f_behind) fresh_behind++;
            else fresh_ahead++;
          end else if (held && head.tag != expected) begin
            held_ahead++;
          end

          top_count = top ? top_count + 1 : 0;
          bottom_count = bottom ? bottom_count + 1 : 0;
          if (top_count > top_runs_max) top_runs_max = top_count;
          if (bottom) begin
            bottom_run++;
          end else if (bottom_run > 0) begin
            bottom_runs.push_back(bottom_run);
            bottom_run = 0;
          end

          if (up || down) begin
            band_recentre_t m;
            m.round = r;
            m.top = up;
            m.bottom = down;
            m.late_discarded = late;
            m.wait_end = -1;
            m.shift = 0;
            moves.push_back(m);
            if (bottom_run > 0) bottom_runs.push_back(bottom_run);
            bottom_run = 0;
            recentres++;
            set_reg(RegRecentres, cycle_of(r, SLOT_FAULTS), recentres);
            add_event(r, CAUSE_RECENTRE);
            set_reg(RegRunning, cycle_of(r, SLOT_RUNNING), 0);
            in_event = 1'b1;
            top_count = 0;
            bottom_count = 0;
            state = ReadDiscard;
            deliver(r, 1'b0, -1);
            if (late) held = 1'b0;
            fill(c);
          end else if (held && head.tag == expected) begin
            deliver(r, 1'b1, head.pos);
            held = 1'b0;
            fill(c);
            in_event = 1'b0;
          end else if ((!held || late) && f_shown && fifo[0].tag == expected) begin
            band_entry_t x;
            x = pop(c);
            deliver(r, 1'b1, x.pos);
            held = 1'b0;
            in_event = 1'b0;
          end else begin
            if (!in_event) begin
              if (bottom) add_event(r, CAUSE_UNDERFLOW);
              else add_event(r, f.gap ? CAUSE_OVERFLOW : CAUSE_MISSING);
            end
            in_event = 1'b1;
            deliver(r, 1'b0, -1);
            if (late) held = 1'b0;
            fill(c);
          end
          expected++;
        end

        ReadDiscard: begin
          top_count = 0;
          bottom_count = 0;
          held = 1'b0;
          fill(c);
          deliver(r, 1'b0, -1);
          expected++;
        end

        default: begin
          top_count = 0;
          bottom_count = 0;
          if (held && level() >= FIFO_HALF) begin
            longint shift;
            deliver(r, 1'b1, head.pos);
            if (!started) begin
              started = 1'b1;
              start_index = r + BAND_LATENCY;
              set_reg(RegStart, cycle_of(r + 1, SLOT_START_FIRST), start_index);
            end else begin
              shift = longint'($signed(48'(head.tag - expected)));
              slip = slip + shift;
              if (slip > 32767 || slip < -32768) slip_saturated = 1'b1;
              if (slip > 32767) slip = 32767;
              if (slip < -32768) slip = -32768;
              start_index = start_index - shift;
              // SATURATED rides above the 16-bit sum
              set_reg(RegSlip, cycle_of(r, SLOT_SLIP), {47'd0, slip_saturated, 16'(slip)});
              set_reg(RegStart, cycle_of(r, SLOT_START_MOVED), start_index);
              moves[$].wait_end = r;
              moves[$].shift = shift;
            end
            set_reg(RegRunning, cycle_of(r, SLOT_RUNNING), 1);
            expected = head.tag;
            held = 1'b0;
            fill(c);
            state = ReadRun;
            in_event = 1'b0;
          end else begin
            deliver(r, 1'b0, -1);
            fill(c);
          end
          expected++;
        end
      endcase
    endfunction
  endclass
endpackage
